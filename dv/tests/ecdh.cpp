#include "support.h"

namespace wdw {
namespace {

int random_handle(Bench& bench) { return static_cast<int>(bench.rng.below(kFirstSystemGranule)); }

// scalar n - 1 in the buffer
void ecdh_buffer_case(Bench& bench, int class_code) {
  World world(bench);
  world.start();
  world.queue(2, 11);
  Bn d = bn_minus(curve_for_class(class_code).n.get(), 1);
  Point peer = random_point(bench, class_code);
  Done done = world.run(2, ecdh_job(world, class_code, d.get(), 0, peer.x.get(), peer.y.get()), ST_OK);
  expect_shared(world, done, class_code, d.get(), peer);
  world.finish_test();
}

// key 1 in a slot
void ecdh_slot_case(Bench& bench, int class_code) {
  World world(bench);
  world.start();
  world.queue(7, 21);
  const int handle = random_handle(bench);
  Bn d = bn_word(1);
  setup_ec_key(world, 7, class_code, handle, d.get());
  Point peer = random_point(bench, class_code);
  Done done = world.run(7, ecdh_job(world, class_code, nullptr, handle, peer.x.get(), peer.y.get()), ST_OK);
  expect_shared(world, done, class_code, d.get(), peer);
  world.run(7, world.key_delete(handle), ST_OK);
  world.finish_test();
}

}  // namespace

WDW_TEST(ecdh_p256_buffer) { ecdh_buffer_case(bench, C256); }
WDW_TEST(ecdh_p384_buffer) { ecdh_buffer_case(bench, C384); }
WDW_TEST(ecdh_p256_slot) { ecdh_slot_case(bench, C256); }
WDW_TEST(ecdh_p384_slot) { ecdh_slot_case(bench, C384); }

// scalars 0 and n from the buffer and at key setup (1 and n - 1 run in the slot and buffer runs)
WDW_TEST(ecdh_scalar_edges) {
  World world(bench);
  world.start();
  world.queue(1, 30);
  for (int class_code : {C256, C384}) {
    const BIGNUM* n = curve_for_class(class_code).n.get();
    Point peer = random_point(bench, class_code);
    world.run(1, ecdh_job(world, class_code, bn_word(0).get(), 0, peer.x.get(), peer.y.get()), ST_RANGE);
    world.run(1, ecdh_job(world, class_code, n, 0, peer.x.get(), peer.y.get()), ST_RANGE);
    const int handle = random_handle(bench);
    setup_ec_key(world, 1, class_code, handle, bn_word(0).get(), ST_KEY_INVALID);
    setup_ec_key(world, 1, class_code, handle, n, ST_KEY_INVALID);
    world.run(1, ecdh_job(world, class_code, nullptr, handle, peer.x.get(), peer.y.get()), ST_KEY_INVALID);
  }
  world.finish_test();
}

WDW_TEST(ecdh_point_invalid) {
  World world(bench);
  world.start();
  world.queue(4, 12);
  for (int class_code : {C256, C384}) {
    const Curve& curve = curve_for_class(class_code);
    Point peer = random_point(bench, class_code);
    Bn d = random_scalar(bench, class_code);
    Bn y = bn_copy(peer.y.get());
    BN_mod_add(y.get(), y.get(), bn_word(1).get(), curve.p.get(), bn_ctx());
    world.run(4, ecdh_job(world, class_code, d.get(), 0, peer.x.get(), y.get()), ST_POINT_INVALID);
    world.run(4, ecdh_job(world, class_code, d.get(), 0, bn_word(0).get(), bn_word(0).get()), ST_POINT_INVALID);
    world.run(4, ecdh_job(world, class_code, d.get(), 0, curve.gx.get(), bn_word(0).get()), ST_POINT_INVALID);

    // the same scalar still works on the next valid point
    if (class_code != C256) continue;
    Done done = world.run(4, ecdh_job(world, class_code, d.get(), 0, peer.x.get(), peer.y.get()), ST_OK);
    expect_shared(world, done, class_code, d.get(), peer);
  }
  world.finish_test();
}

WDW_TEST(ecdh_range) {
  World world(bench);
  world.start();
  world.queue(8, 13);
  for (int class_code : {C256, C384}) {
    const Curve& curve = curve_for_class(class_code);
    const size_t b = class_info(class_code).bytes;
    Point peer = random_point(bench, class_code);
    Bn d = random_scalar(bench, class_code);
    Bn above = bn_copy(curve.p.get());
    BN_add_word(above.get(), 1);
    Bn top = bn_new();
    BN_set_bit(top.get(), static_cast<int>(8 * b));
    BN_sub_word(top.get(), 1);

    // RANGE comes before the on-curve test
    world.run(8, ecdh_job(world, class_code, d.get(), 0, curve.p.get(), peer.y.get()), ST_RANGE);
    world.run(8, ecdh_job(world, class_code, d.get(), 0, peer.x.get(), above.get()), ST_RANGE);
    world.run(8, ecdh_job(world, class_code, d.get(), 0, top.get(), top.get()), ST_RANGE);
    Bn wrapped = bn_new();
    BN_add(wrapped.get(), peer.x.get(), curve.p.get());
    if (BN_num_bytes(wrapped.get()) <= static_cast<int>(b))
      world.run(8, ecdh_job(world, class_code, d.get(), 0, wrapped.get(), peer.y.get()), ST_RANGE);

    // a scalar out of range is reported before a point off the curve
    Bn off = bn_new();
    BN_mod_add(off.get(), peer.y.get(), bn_word(1).get(), curve.p.get(), bn_ctx());
    world.run(8, ecdh_job(world, class_code, bn_word(0).get(), 0, peer.x.get(), off.get()), ST_RANGE);
    world.run(8, ecdh_job(world, class_code, curve.n.get(), 0, peer.x.get(), off.get()), ST_RANGE);
  }
  world.finish_test();
}

WDW_TEST(ecdh_key_owner) {
  World world(bench);
  world.start();
  world.queue(10, 0x21);
  world.queue(11, 0x22);
  world.queue(12, 0x21);
  const int handle = 40 + static_cast<int>(bench.rng.below(40));
  Bn d = random_scalar(bench, C256);
  Point peer = random_point(bench, C256);
  setup_ec_key(world, 10, C256, handle, d.get());

  // the other tenant can neither use, replace nor delete it
  world.run(11, ecdh_job(world, C256, nullptr, handle, peer.x.get(), peer.y.get()), ST_KEY_OWNER);
  world.run(11, ecdsa_sign_job(world, C256, handle, bench.rng.bytes(32), bn_word(1).get()), ST_KEY_OWNER);
  if (kHasX25519) world.run(11, x25519_job(world, nullptr, handle, bench.rng.bytes(32)), ST_KEY_OWNER);
  world.run(11, world.key_delete(handle), ST_KEY_OWNER);
  setup_ec_key(world, 11, C256, handle, d.get(), ST_KEY_OWNER);
  world.run(11, world.key_setup(KEY_MOD, C384, handle - 1, bn_to_be(curve_for_class(C384).p.get(), 48)),
            ST_KEY_OWNER);

  // a second queue of the owner may use it
  Done done = world.run(12, ecdh_job(world, C256, nullptr, handle, peer.x.get(), peer.y.get()), ST_OK);
  expect_shared(world, done, C256, d.get(), peer);

  // system granules
  world.run(11, ecdh_job(world, C256, nullptr, 89, peer.x.get(), peer.y.get()), ST_KEY_INVALID);
  world.run(11, world.key_delete(89), ST_KEY_OWNER);
  world.run(11, world.key_delete(95), ST_KEY_OWNER);
  setup_ec_key(world, 11, C256, 90, d.get(), ST_KEY_OWNER);
  world.run(11, world.key_setup(KEY_MOD, C384, 88, bn_to_be(curve_for_class(C384).p.get(), 48)), ST_KEY_OWNER);
  world.run(10, world.key_delete(handle), ST_OK);
  world.finish_test();
}

WDW_TEST(ecdh_key_deleted) {
  World world(bench);
  world.start();
  world.queue(14, 0x31);
  world.queue(15, 0x32);
  const int handle = random_handle(bench);
  Bn d = random_scalar(bench, C256);
  Point peer = random_point(bench, C256);
  Point other = random_point(bench, C384);
  setup_ec_key(world, 14, C256, handle, d.get());

  // a key of the wrong class or type
  world.run(14, ecdh_job(world, C384, nullptr, handle, other.x.get(), other.y.get()), ST_KEY_INVALID);
  world.run(14, ecdsa_sign_job(world, C384, handle, bench.rng.bytes(48), bn_word(1).get()), ST_KEY_INVALID);
  const Bytes digest = bench.rng.bytes(32);
  world.run(14, ecdsa_sign_job(world, C256, 90, digest, bn_word(1).get()), ST_KEY_INVALID);
  if (kHasX25519) {
    const int x25519_handle = (handle + 1) % kFirstSystemGranule;
    world.run(14, world.key_setup(KEY_X25519_PRIV, C256, x25519_handle, bench.rng.bytes(32)), ST_OK);
    world.run(14, ecdh_job(world, C256, nullptr, x25519_handle, peer.x.get(), peer.y.get()), ST_KEY_INVALID);
    world.run(14, ecdsa_sign_job(world, C256, x25519_handle, digest, bn_word(1).get()), ST_KEY_INVALID);
    world.run(14, x25519_job(world, nullptr, handle, bench.rng.bytes(32)), ST_KEY_INVALID);
    world.run(14, world.key_delete(x25519_handle), ST_OK);
  }

  // deleted
  world.run(14, world.key_delete(handle), ST_OK);
  world.run(14, ecdh_job(world, C256, nullptr, handle, peer.x.get(), peer.y.get()), ST_KEY_INVALID);
  world.run(14, world.key_delete(handle), ST_KEY_INVALID);
  world.run(14, ecdh_job(world, C256, nullptr, 96 + bench.rng.below(32), peer.x.get(), peer.y.get()), ST_KEY_INVALID);

  // a failed setup over a key leaves the granule free for any tenant
  setup_ec_key(world, 14, C256, handle, d.get());
  setup_ec_key(world, 14, C256, handle, curve_for_class(C256).n.get(), ST_KEY_INVALID);
  world.run(14, ecdh_job(world, C256, nullptr, handle, peer.x.get(), peer.y.get()), ST_KEY_INVALID);
  Bn fresh = random_scalar(bench, C256);
  setup_ec_key(world, 15, C256, handle, fresh.get());
  Done done = world.run(15, ecdh_job(world, C256, nullptr, handle, peer.x.get(), peer.y.get()), ST_OK);
  expect_shared(world, done, C256, fresh.get(), peer);
  world.finish_test();
}

WDW_TEST(ecdh_dma_errors) {
  World world(bench);
  world.start();
  world.queue(50, 0x41);
  world.queue(51, 0x42);
  Bn d = random_scalar(bench, C256);
  Point peer = random_point(bench, C256);

  // an error beat in the operand, an error on the result, and a clean job beside them
  Descriptor read_fault = ecdh_job(world, C256, d.get(), 0, peer.x.get(), peer.y.get());
  const uint64_t beat = read_fault.in_addr + 16 * bench.rng.below(6);
  const uint8_t read_resp = bench.rng.percent(50) ? kRespSlverr : kRespDecerr;
  bench.axi.faults.push_back(FaultRange{beat, beat + 16, read_resp, true, false});
  Descriptor write_fault = ecdh_job(world, C256, d.get(), 0, peer.x.get(), peer.y.get());
  const uint8_t write_resp = bench.rng.percent(50) ? kRespSlverr : kRespDecerr;
  bench.axi.faults.push_back(FaultRange{write_fault.out_addr, write_fault.out_addr + 32, write_resp, false, true});
  Descriptor clean = ecdh_job(world, C256, d.get(), 0, peer.x.get(), peer.y.get());

  world.submit(50, read_fault);
  world.submit(50, write_fault);
  world.submit(51, clean);
  for (const Done& done : world.host.wait_all({50, 51}, 3)) {
    world.check(done);
    if (done.desc.cookie == clean.cookie) expect_shared(world, done, C256, d.get(), peer);
  }
  bench.axi.faults.clear();
  expect(bench.read(reg::queue(50, reg::Q_ERROR)) == 0, "a job error halted the queue");

  // an error on the key blob fails the setup and leaves the granule free, also where it replaced a key
  const int handle = random_handle(bench);
  for (bool replacing : {false, true}) {
    if (replacing) setup_ec_key(world, 50, C256, handle, d.get());
    Descriptor setup = world.key_setup(KEY_EC_PRIV, C256, handle, bn_to_be(d.get(), 32));
    bench.axi.faults.push_back(FaultRange{setup.in_addr + 16, setup.in_addr + 32, kRespSlverr, true, false});
    world.run(50, setup, ST_DMA_READ);
    bench.axi.faults.clear();
    world.run(50, ecdh_job(world, C256, nullptr, handle, peer.x.get(), peer.y.get()), ST_KEY_INVALID);
  }
  setup_ec_key(world, 51, C256, handle, d.get());
  world.finish_test();
}

WDW_TEST(ecdh_multi_tenant) {
  World world(bench);
  world.start();
  struct Tenant {
    int queue;
    int class_code;
    int handle;
    Bn d;
  };
  std::vector<Tenant> tenants;
  for (int i = 0; i < 4; i++) {
    const int q = 8 * i + 3;
    const int class_code = i % 2 ? C384 : C256;
    world.queue(q, static_cast<uint8_t>(0x50 + i), 4);
    bench.write(reg::queue(q, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_IRQ_EN);
    Tenant tenant{q, class_code, 10 * i + 2, random_scalar(bench, class_code)};
    setup_ec_key(world, q, class_code, tenant.handle, tenant.d.get());
    tenants.push_back(std::move(tenant));
  }

  // every tenant runs a job, from the buffer on P-256 and P-384 once each, while tenant 3 also names the keys
  // of the others
  std::map<uint64_t, std::pair<int, Point>> expected;
  size_t total = 0;
  for (int i = 0; i < 4; i++) {
    const Tenant& tenant = tenants[static_cast<size_t>(i)];
    Point peer = random_point(bench, tenant.class_code);
    const bool in_buffer = i == 0 || i == 3;
    Descriptor desc = ecdh_job(world, tenant.class_code, in_buffer ? tenant.d.get() : nullptr, tenant.handle,
                               peer.x.get(), peer.y.get());
    world.submit(tenant.queue, desc);
    expected.emplace(desc.cookie, std::make_pair(i, std::move(peer)));
    total++;
  }
  for (int i = 0; i < 3; i++) {
    Point peer = random_point(bench, tenants[i].class_code);
    world.submit(tenants[3].queue, ecdh_job(world, tenants[i].class_code, nullptr, tenants[i].handle, peer.x.get(),
                                            peer.y.get()));
    total++;
  }
  std::vector<int> queues;
  for (const Tenant& tenant : tenants) queues.push_back(tenant.queue);
  for (const Done& done : world.host.wait_interrupts(queues, total, 6000000)) {
    world.check(done);
    auto it = expected.find(done.desc.cookie);
    if (it != expected.end()) {
      const Tenant& tenant = tenants[it->second.first];
      expect_shared(world, done, tenant.class_code, tenant.d.get(), it->second.second);
    } else if (done.record.status != ST_KEY_OWNER) {
      fail("a foreign key use ended with " + std::string(status_name(done.record.status)));
    }
  }
  world.finish_test();
}

namespace {

uint64_t timed_ecdh(World& world, int class_code, const BIGNUM* scalar, const Point& peer) {
  Descriptor desc = ecdh_job(world, class_code, scalar, 0, peer.x.get(), peer.y.get());
  const uint64_t cycles = timed_job(world, 0, desc);
  expect_shared(world, Done{{}, desc, 0, 0, 0}, class_code, scalar, peer);
  return cycles;
}

void expect_equal(uint64_t first, uint64_t second, const std::string& what) {
  if (first != second)
    fail(what + " took " + std::to_string(first) + " and " + std::to_string(second) + " cycles");
}

// a random key and then the chosen key in slot 5 of queue 0, against one peer point
void expect_slot_keys_same_time(World& world, int class_code, const BIGNUM* chosen, const std::string& what) {
  Point peer = random_point(world.bench, class_code);
  uint64_t cycles[2];
  for (int i = 0; i < 2; i++) {
    Bn d = i ? bn_copy(chosen) : random_scalar(world.bench, class_code);
    setup_ec_key(world, 0, class_code, 5, d.get());
    Descriptor desc = ecdh_job(world, class_code, nullptr, 5, peer.x.get(), peer.y.get());
    cycles[i] = timed_job(world, 0, desc);
    expect_shared(world, Done{{}, desc, 0, 0, 0}, class_code, d.get(), peer);
    world.run(0, world.key_delete(5), ST_OK);
  }
  expect_equal(cycles[0], cycles[1], what);
}

}  // namespace

// two P-256 keys in a slot with no slice expiry inside a job, so that only the data could change the time
WDW_TEST(ecdh_constant_time_no_slice) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  world.queue(0, 1);

  // a new SLICE applies from the next expiry, which is at most one default slice away
  bench.write(reg::SLICE, 0xFFFFFF);
  bench.tick(4096 + 64);
  expect_slot_keys_same_time(world, C256, bn_word(2).get(), "P-256 ECDH with a random key and key 2 in a slot");
  world.finish_test();
}

// a random P-384 key and n - 1 in a slot, which must take the same time
WDW_TEST(ecdh_constant_time_p384_slot) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  world.queue(0, 1);
  expect_slot_keys_same_time(world, C384, bn_minus(curve_for_class(C384).n.get(), 1).get(),
                             "P-384 ECDH with a random key and key n - 1 in a slot");
  world.finish_test();
}

// a random scalar and n - 1 from the buffer on each curve, which must take the same time
WDW_TEST(measure_ecdh) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  world.queue(0, 1);
  for (int class_code : {C256, C384}) {
    Point peer = random_point(bench, class_code);
    Bn d = random_scalar(bench, class_code);
    const uint64_t cycles = timed_ecdh(world, class_code, d.get(), peer);
    std::printf("%s ECDH: %llu cycles from TAIL write to completion record\n", curve_label(class_code),
                static_cast<unsigned long long>(cycles));
    Bn last = bn_minus(curve_for_class(class_code).n.get(), 1);
    expect_equal(cycles, timed_ecdh(world, class_code, last.get(), peer),
                 std::string(curve_label(class_code)) + " ECDH of a random scalar and of n - 1");
  }
  std::printf("reads in flight at most: %u\n", bench.axi.peak_reads());
  world.finish_test();
}


namespace {

// the engine, the model and EVP_PKEY_derive agree, and an all-zero output is RESULT_ZERO where OpenSSL refuses
void x25519_against_openssl(World& world, int q, const Bytes& scalar, const Bytes* in_buffer, int handle,
                            const Bytes& u) {
  std::optional<Bytes> reference = evp_x25519_derive(scalar, u);
  Done done = world.run(q, x25519_job(world, in_buffer, handle, u), reference ? ST_OK : ST_RESULT_ZERO);
  if (reference && world.output_of(done.desc) != *reference)
    fail("X25519 of u=" + to_hex(u) + " gave " + to_hex(world.output_of(done.desc)) + ", OpenSSL " +
         to_hex(*reference));
}

bool x25519_left_out(World& world, int q) {
  if (kHasX25519) return false;
  world.run(q, x25519_job(world, nullptr, 0, Bytes(32, 9)), ST_UNSUPPORTED);
  world.run(q, world.key_setup(KEY_X25519_PRIV, C256, 3, Bytes(32, 1)), ST_UNSUPPORTED);
  world.finish_test();
  return true;
}

Bytes little_endian(const BIGNUM* value) { return bn_to_le(value, 32); }

}  // namespace

// RFC 7748, section 5.2 (the two single vectors) and section 6.1 (Alice's public key)
WDW_TEST(x25519_rfc7748) {
  World world(bench);
  world.start();
  world.queue(9, 0x19);
  if (x25519_left_out(world, 9)) return;
  struct Vector {
    const char* scalar;
    const char* u;
    const char* output;
  };
  const Vector vectors[] = {
      {"a546e36bf0527c9d3b16154b82465edd62144c0ac1fc5a18506a2244ba449ac4",
       "e6db6867583030db3594c1a424b15f7c726624ec26b3353b10a903a6d0ab1c4c",
       "c3da55379de9c6908e94ea4df28d084f32eccf03491c71f754b4075577a28552"},
      {"4b66e9d4d1b4673c5ad22691957d6af5c11b6421e0ea01d42ca4169e7918ba0d",
       "e5210f12786811d3f4b7959d0538ae2c31dbe7106fc03c3efc4cd549c715a493",
       "95cbde9476e8907d7aade45cb4b873f88b595a68799fa152e6f8f7647aac7957"},
      {"77076d0a7318a57d3c16c17251b26645df4c2f87ebc0992ab177fba51db92c2a",
       "0900000000000000000000000000000000000000000000000000000000000000",
       "8520f0098930a754748b7ddcb43ef75a0dbf3a0d26381af4eba4a98eaa9b4e6a"},
  };

  // odd entries take the scalar from a key slot
  int entry = 0;
  for (const Vector& vector : vectors) {
    const Bytes scalar = bytes_from_hex(vector.scalar), u = bytes_from_hex(vector.u);
    const Bytes expected = bytes_from_hex(vector.output);
    std::optional<Bytes> reference = evp_x25519_derive(scalar, u);
    if (!reference || *reference != expected) fail("OpenSSL disagrees with RFC 7748 on u=" + to_hex(u));
    const bool in_slot = entry++ % 2;
    if (in_slot) world.run(9, world.key_setup(KEY_X25519_PRIV, C256, 17, scalar), ST_OK);
    Done done = world.run(9, x25519_job(world, in_slot ? nullptr : &scalar, 17, u), ST_OK);
    if (world.output_of(done.desc) != expected)
      fail("X25519 of RFC 7748 u=" + to_hex(u) + " gave " + to_hex(world.output_of(done.desc)));
  }
  world.finish_test();
}

// u at and above 2^255 - 19, and with bit 255 set, which is cleared before use
WDW_TEST(x25519_u_edges) {
  World world(bench);
  world.start();
  world.queue(15, 0x1F);
  if (x25519_left_out(world, 15)) return;
  Bytes scalar = bench.rng.bytes(32);
  world.run(15, world.key_setup(KEY_X25519_PRIV, C256, 60, scalar), ST_OK);
  Bn p = x25519_prime();
  Bytes high_bit = bench.rng.bytes(32);
  high_bit[31] |= 0x80;

  const Bytes cases[] = {little_endian(bn_plus(p.get(), 2).get()), high_bit, Bytes(32, 0xFF)};
  bool in_buffer = false;
  for (const Bytes& u : cases) {
    x25519_against_openssl(world, 15, scalar, in_buffer ? &scalar : nullptr, 60, u);
    in_buffer = !in_buffer;
  }
  world.finish_test();
}

// points of order 1 (as p + 1), 2, 4 and 8 give an all-zero output
WDW_TEST(x25519_low_order) {
  World world(bench);
  world.start();
  world.queue(16, 0x20);
  if (x25519_left_out(world, 16)) return;
  Bytes scalar = bench.rng.bytes(32);
  world.run(16, world.key_setup(KEY_X25519_PRIV, C256, 61, scalar), ST_OK);
  Bn p = x25519_prime();
  std::vector<Bytes> cases = {Bytes(32, 0),
                              bytes_from_hex("e0eb7a7c3b41b8ae1656e3faf19fc46ada098deb9c32b1fd866205165f49b800"),
                              bytes_from_hex("5f9c95bca3508c24b1d0b1559c83ef5b04445cc4581c8e86d8224eddd09f1157"),
                              little_endian(bn_minus(p.get(), 1).get()),
                              little_endian(bn_plus(p.get(), 1).get())};
  bool in_buffer = false;
  for (const Bytes& u : cases) {
    Bn out = x25519(bn_from_le(scalar.data(), 32).get(), bn_from_le(u.data(), 32).get());
    if (!BN_is_zero(out.get())) fail("u=" + to_hex(u) + " is not of low order in the model");
    x25519_against_openssl(world, 16, scalar, in_buffer ? &scalar : nullptr, 61, u);
    in_buffer = !in_buffer;
  }
  world.finish_test();
}

// clamped scalars at the bottom and top of their range
WDW_TEST(x25519_constant_time) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  world.queue(0, 1);
  if (x25519_left_out(world, 0)) return;
  const Bytes u = bench.rng.bytes(32);
  const Bytes scalars[] = {Bytes(32, 0), Bytes(32, 0xFF)};
  for (bool in_slot : {false, true}) {
    uint64_t reference = 0;
    for (const Bytes& scalar : scalars) {
      if (in_slot) world.run(0, world.key_setup(KEY_X25519_PRIV, C256, 5, scalar), ST_OK);
      Descriptor desc = x25519_job(world, in_slot ? nullptr : &scalar, 5, u);
      const uint64_t cycles = timed_job(world, 0, desc);
      if (world.output_of(desc) != evp_x25519(scalar, u)) fail("X25519 of scalar " + to_hex(scalar) + " differs");
      if (!reference) reference = cycles;
      else if (cycles != reference)
        fail(std::string("X25519 with the scalar ") + (in_slot ? "in a slot" : "in the buffer") + " took " +
             std::to_string(cycles) + " cycles for " + to_hex(scalar) + ", " + std::to_string(reference) +
             " for the first");
      if (in_slot) world.run(0, world.key_delete(5), ST_OK);
    }
  }
  world.finish_test();
}

}  // namespace wdw
