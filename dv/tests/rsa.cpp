#include <cstdio>

#include "support.h"
#include "watch.h"

namespace wdw {
namespace {

constexpr uint16_t kStatsCtrl = 0x100;
constexpr uint32_t kStatsClear = 1u << 0;
constexpr uint32_t kStatsClearing = 1u << 1;
constexpr uint16_t kSwaps = 0x220;
constexpr uint16_t seg_busy(int segment) { return static_cast<uint16_t>(0x200 + 8 * segment); }

// LO first, which latches the HI word
uint64_t read_counter(Bench& bench, uint16_t offset) {
  const uint64_t low = bench.read(offset);
  const uint64_t high = bench.read(static_cast<uint16_t>(offset + 4)) & 0xFFFF;
  return high << 32 | low;
}

void clear_statistics(Bench& bench) {
  bench.write(kStatsCtrl, kStatsClear);
  bench.wait_until([&] { return !(bench.read(kStatsCtrl) & kStatsClearing); }, 2000, "statistics clear");
}

const char* size_label(int class_code) {
  return class_code == C2048 ? "RSA-2048" : class_code == C3072 ? "RSA-3072" : "RSA-4096";
}

Descriptor sign_job(World& world, int class_code, int handle, const BIGNUM* m) {
  const size_t b = class_info(class_code).bytes;
  Descriptor desc = world.job(OP_RSA_SIGN, class_code, bn_to_be(m, b), b);
  desc.handle = static_cast<uint16_t>(handle);
  return desc;
}

// a C4096 key setup takes about 3.1 million cycles, above the usual wait for one job
void setup_rsa_key(World& world, int q, int class_code, int handle, const RsaKey& key,
                   uint8_t expected = ST_OK) {
  Done done = world.run(
      q, world.key_setup(KEY_RSA_CRT, class_code, handle, rsa_crt_blob(key, class_info(class_code).bytes)), expected,
      4000000);
  if (expected == ST_OK)
    std::printf("%s key setup: %llu cycles from TAIL to completion\n", size_label(class_code),
                static_cast<unsigned long long>(done.done_cycle - done.submit_cycle));
}

// enables queue q for the tenant and stores C2048 case key `index` at the handle
RsaKey keyed_queue(World& world, int q, uint8_t tenant, int index, int handle) {
  world.queue(q, tenant);
  RsaKey key = case_rsa_key(C2048, index);
  setup_rsa_key(world, q, C2048, handle, key);
  return key;
}

// the signature raised to e by OpenSSL gives m back
void expect_verifies(World& world, const Done& done, const RsaKey& key, const BIGNUM* m) {
  expect_status(done, ST_OK);
  Bytes signature = world.output_of(done.desc);
  Bytes recovered = evp_rsa_public(key, signature);
  if (recovered.empty() || BN_cmp(bn_from_be(recovered).get(), m) != 0)
    fail(std::string(size_label(done.desc.class_code())) + " signature " + to_hex(signature) + " of m=" +
         bn_to_hex(m) + " does not verify with OpenSSL");
}

// a C4096 sign takes about 1.6 million cycles, also above the usual wait
Done sign_and_check(World& world, int q, int class_code, int handle, const RsaKey& key, const BIGNUM* m) {
  Done done = world.run(q, sign_job(world, class_code, handle, m), ST_OK, 2500000);
  expect_verifies(world, done, key, m);
  return done;
}

bool class_left_out(World& world, int q, int class_code) {
  if (class_code != C4096 || kHas4096) return false;
  RsaKey key = case_rsa_key(class_code, 0);
  setup_rsa_key(world, q, class_code, 0, key, ST_UNSUPPORTED);
  world.run(q, sign_job(world, class_code, 0, bn_word(5).get()), ST_UNSUPPORTED);
  world.finish_test();
  return true;
}

// another tenant's P-256 ECDH with its private scalar in the input buffer
Descriptor p256_ecdh(World& world, const BIGNUM* d, const Point& peer) {
  Descriptor desc =
      world.job(OP_ECDH, C256, concat({bn_to_be(d, 32), bn_to_be(peer.x.get(), 32), bn_to_be(peer.y.get(), 32)}), 32);
  desc.flags = kFlagKeyInBuffer;
  return desc;
}

int key_granules_of(int class_code) { return key_granules(KEY_RSA_CRT, class_code); }

void rsa_sign_case(Bench& bench, int class_code) {
  World world(bench);
  world.start();
  world.queue(35, 0x63);
  if (class_left_out(world, 35, class_code)) return;
  const int second = key_granules_of(class_code);

  // n - 1 and 0 with the first key and a random m with the second. C3072 takes the random m on
  // its one key, and the slow 4096 class keeps only n - 1
  RsaKey first = case_rsa_key(class_code, 0), other = case_rsa_key(class_code, 1);
  const bool two_keys = class_code == C2048;
  setup_rsa_key(world, 35, class_code, 0, first);
  if (two_keys) setup_rsa_key(world, 35, class_code, second, other);
  std::vector<Bn> messages;
  messages.push_back(bn_minus(first.n.get(), 1));
  if (class_code != C4096) messages.push_back(bn_word(0));
  if (class_code == C3072) messages.push_back(bn_random_below(bench.rng, first.n.get()));
  for (const Bn& m : messages) sign_and_check(world, 35, class_code, 0, first, m.get());
  if (two_keys) {
    Bn m = bn_random_below(bench.rng, other.n.get());
    sign_and_check(world, 35, class_code, second, other, m.get());
  }

  // m at and above n
  world.run(35, sign_job(world, class_code, 0, first.n.get()), ST_RANGE);
  Bn above = bn_new();
  BN_set_bit(above.get(), class_info(class_code).bits);
  BN_sub_word(above.get(), 1);
  world.run(35, sign_job(world, class_code, two_keys ? second : 0, above.get()), ST_RANGE);
  world.finish_test();
}

void rsa_edges_case(Bench& bench, int class_code) {
  World world(bench);
  world.start();
  world.queue(45, 0x2D);
  if (class_left_out(world, 45, class_code)) return;
  if (class_code == C4096) bench.watchdog = 12000000;
  RsaKey bottom = edge_rsa_key(class_code, false), top = edge_rsa_key(class_code, true);
  setup_rsa_key(world, 45, class_code, 10, bottom);
  setup_rsa_key(world, 45, class_code, 40, top);
  Bn m = bn_random_below(bench.rng, bottom.n.get());
  sign_and_check(world, 45, class_code, 10, bottom, m.get());
  sign_and_check(world, 45, class_code, 40, top, bn_minus(top.n.get(), 1).get());
  world.run(45, sign_job(world, class_code, 10, bottom.n.get()), ST_RANGE);
  world.finish_test();
}

}  // namespace

WDW_TEST(rsa_sign_2048) { rsa_sign_case(bench, C2048); }
WDW_TEST(rsa_sign_3072) { rsa_sign_case(bench, C3072); }
WDW_TEST(rsa_sign_4096) { rsa_sign_case(bench, C4096); }
WDW_TEST(rsa_sign_edges_2048) { rsa_edges_case(bench, C2048); }
WDW_TEST(rsa_sign_edges_3072) { rsa_edges_case(bench, C3072); }
WDW_TEST(rsa_sign_edges_4096) { rsa_edges_case(bench, C4096); }

WDW_TEST(rsa_sign_key_checks) {
  World world(bench);
  world.start();
  RsaKey key = keyed_queue(world, 5, 0x15, 2, 20);
  world.queue(6, 0x16);
  Bn m = bn_random_below(bench.rng, key.n.get());

  // another tenant, another class, a key that does not start there, then the deleted key
  world.run(6, sign_job(world, C2048, 20, m.get()), ST_KEY_OWNER);
  world.run(5, sign_job(world, C3072, 20, m.get()), ST_KEY_INVALID);
  world.run(5, sign_job(world, C2048, 21, m.get()), ST_KEY_INVALID);
  world.run(5, world.key_delete(20), ST_OK);
  world.run(5, sign_job(world, C2048, 20, m.get()), ST_KEY_INVALID);

  // an RSA_PUB key of the same modulus is not a signing key
  Bytes public_blob = concat({bn_to_be(key.n.get(), 256), bn_to_be(key.e.get(), 8)});
  world.run(5, world.key_setup(KEY_RSA_PUB, C2048, 20, public_blob), ST_OK);
  world.run(5, sign_job(world, C2048, 20, m.get()), ST_KEY_INVALID);
  world.finish_test();
}

WDW_TEST(rsa_sign_dma_errors) {
  World world(bench);
  world.start();
  RsaKey mine = keyed_queue(world, 52, 0x43, 3, 0), other = keyed_queue(world, 53, 0x44, 4, 30);

  // an error beat in m, which both halves read, and an error on the signature write
  Bn m = bn_random_below(bench.rng, mine.n.get());
  Descriptor read_fault = sign_job(world, C2048, 0, m.get());
  const uint64_t beat = read_fault.in_addr + 16 * bench.rng.below(16);
  bench.axi.faults.push_back(FaultRange{beat, beat + 16, kRespDecerr, true, false});
  Descriptor write_fault = sign_job(world, C2048, 0, m.get());
  bench.axi.faults.push_back(
      FaultRange{write_fault.out_addr + 16 * bench.rng.below(16), write_fault.out_addr + 256, kRespSlverr, false, true});
  Bn clean_m = bn_random_below(bench.rng, other.n.get());
  Descriptor clean = sign_job(world, C2048, 30, clean_m.get());
  world.submit(52, read_fault);
  world.submit(52, write_fault);
  world.submit(53, clean);
  for (const Done& done : world.host.wait_all({52, 53}, 3, 5000000)) {
    world.check(done);
    if (done.desc.cookie == read_fault.cookie) expect_status(done, ST_DMA_READ);
    if (done.desc.cookie == write_fault.cookie) expect_status(done, ST_DMA_WRITE);
    if (done.desc.cookie == clean.cookie) expect_verifies(world, done, other, clean_m.get());
  }
  bench.axi.faults.clear();
  expect(bench.read(reg::queue(52, reg::Q_ERROR)) == 0, "a job error halted the queue");

  // a wrong blinding pair would show as a wrong signature here
  sign_and_check(world, 52, C2048, 0, mine, m.get());
  world.finish_test();
}

namespace {

// Stores C2048 case key index for the queue's tenant and aborts a sign with it in the
// blinding-pair write-back of the half whose store of A the key store takes first. The abort is
// written in the cycle after the event aim (EV_PAIR_TAKE or EV_PAIR_END) of that store, so it
// reaches the half's context after the take of A and before the end of B.
RsaKey abort_in_pair_store(World& world, int queue, uint8_t tenant, int index, int handle, int aim,
                           const char* test) {
  Bench& bench = world.bench;
  Watch watch;
  watch.begin();
  RsaKey key = keyed_queue(world, queue, tenant, index, handle);
  watch.expect_present();
  Bn m = bn_random_below(bench.rng, key.n.get());
  Descriptor desc = sign_job(world, C2048, handle, m.get());
  const size_t mark = watch.size();
  world.submit(queue, desc);
  const size_t start = wait_event(bench, watch, mark, started_for(queue, kJobRsaSign), 200000, "the sign's start");
  const size_t peer = wait_event(bench, watch, start + 1, started_for(queue, kJobRsaSign), 20000, "its q half's start");
  const uint64_t start_cycle = watch.events()[start].cycle;
  const std::vector<int> slots = {watch.events()[start].slot, watch.events()[peer].slot};
  const Match a_of_first = pair_of_slot(aim, slots[0], kVecBlindA);
  const Match a_of_second = pair_of_slot(aim, slots[1], kVecBlindA);
  auto first_a = [&](const WatchEvent& event) { return a_of_first(event) || a_of_second(event); };
  const size_t hit = wait_event(bench, watch, start, first_a, 400000, "the first store of A");
  const int slot = watch.events()[hit].slot;
  const uint64_t written = bench.cycle();
  bench.write(reg::queue(queue, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
  Done aborted = world.host.wait(queue, 100000);
  expect_status(aborted, ST_ABORTED);
  if (world.output_of(desc) != world.guard[desc.out_addr]) fail("the aborted sign wrote its output");

  // the stop reached the half inside its write-back
  const std::vector<WatchEvent> events = watch.events();
  const size_t stop = find_event(watch, start, of_slot(EV_STOP_RISE, slot));
  const size_t take = find_event(watch, start, pair_of_slot(EV_PAIR_TAKE, slot, kVecBlindA));
  const size_t end = find_event(watch, take, pair_of_slot(EV_PAIR_END, slot, kVecBlindB));
  if (stop == events.size()) fail("the abort never reached the context of slot " + std::to_string(slot));
  if (end == events.size()) fail("the store of B of slot " + std::to_string(slot) + " never ended");
  auto at = [&](size_t index) { return static_cast<unsigned long long>(events[index].cycle - start_cycle); };
  std::printf("%s: abort written at cycle %llu, reached slot %d at %llu with flags %s, its pair store taken at %llu "
              "and ended at %llu\n",
              test, static_cast<unsigned long long>(written - start_cycle), slot, at(stop),
              hex(events[stop].value).c_str(), at(take), at(end));
  expect(events[take].cycle < events[stop].cycle && events[stop].cycle < events[end].cycle,
         "the abort reached slot " + std::to_string(slot) + " outside its blinding-pair store");

  // each half stored both members of its pair, or neither, before it retired
  for (int half_slot : slots) {
    const size_t retired = find_event(watch, start, of_slot(EV_RETIRE, half_slot));
    if (retired == events.size()) fail("slot " + std::to_string(half_slot) + " never retired");
    std::string seen, order;
    for (size_t i = start; i < retired; i++) {
      if ((events[i].kind != EV_PAIR_TAKE && events[i].kind != EV_PAIR_END) || events[i].slot != half_slot) continue;
      const bool taken = events[i].kind == EV_PAIR_TAKE, member_a = pair_store(events[i]).vec == kVecBlindA;
      order += taken ? (member_a ? 'a' : 'b') : (member_a ? 'A' : 'B');
      seen += std::string(seen.empty() ? "" : ", ") + (member_a ? "A " : "B ") + (taken ? "taken at " : "ended at ") +
              std::to_string(at(i));
    }
    std::printf("%s: slot %d %s, retired at %llu\n", test, half_slot, seen.empty() ? "stored no pair" : seen.c_str(),
                at(retired));
    const bool whole = order == "aAbB";
    if (!order.empty() && !whole)
      fail("slot " + std::to_string(half_slot) + " retired without a whole blinding pair stored");
    if (half_slot == slot && !whole) fail("the aborted half stored no pair");
  }
  return key;
}

}  // namespace

// The abort is written as the key store ends the first store of A, so it meets a half whose A
// is stored and whose B is not. The sign must end ABORTED without output, the half must finish
// B before it retires, and two further signs must verify with the pair left in the key.
WDW_TEST(top_rsa_sign_abort_window) {
  World world(bench);
  world.start();
  RsaKey key = abort_in_pair_store(world, 25, 0x35, 8, 40, EV_PAIR_END, "top_rsa_sign_abort_window");
  for (int i = 0; i < 2; i++) {
    Bn m = bn_random_below(bench.rng, key.n.get());
    sign_and_check(world, 25, C2048, 40, key, m.get());
  }
  world.finish_test();
}

// The abort is written as the key store takes the first store of A, so it meets a half whose A
// is being written. An output write error follows, then a sign that must verify with the pair
// that the aborted sign left.
WDW_TEST(top_rsa_sign_abort_pair) {
  World world(bench);
  world.start();
  RsaKey key = abort_in_pair_store(world, 24, 0x34, 5, 50, EV_PAIR_TAKE, "top_rsa_sign_abort_pair");

  Bn m = bn_random_below(bench.rng, key.n.get());
  Descriptor write_fault = sign_job(world, C2048, 50, m.get());
  bench.axi.faults.push_back(FaultRange{write_fault.out_addr, write_fault.out_addr + 256, kRespSlverr, false, true});
  world.run(24, write_fault, ST_DMA_WRITE);
  bench.axi.faults.clear();
  Bn message = bn_random_below(bench.rng, key.n.get());
  sign_and_check(world, 24, C2048, 50, key, message.get());
  world.finish_test();
}

// a second sign on a locked key waits while another tenant's P-256 job keeps running
WDW_TEST(top_rsa_sign_same_key) {
  World world(bench);
  world.start();
  RsaKey key = keyed_queue(world, 26, 0x36, 6, 60);
  world.queue(27, 0x37);
  const Curve& curve = curve_for_class(C256);
  Bn d = bn_random_range(bench.rng, bn_word(1).get(), curve.n.get());
  Bn k = bn_random_range(bench.rng, bn_word(1).get(), curve.n.get());
  Point peer = scalar_mult(curve, k.get(), generator(curve));

  Descriptor lone = p256_ecdh(world, d.get(), peer);
  world.submit(27, lone);
  const uint64_t lone_start = bench.cycle();
  Done lone_done = world.host.wait(27);
  world.check(lone_done);
  const uint64_t alone = lone_done.done_cycle - lone_start;

  Bn m1 = bn_random_below(bench.rng, key.n.get()), m2 = bn_random_below(bench.rng, key.n.get());
  Descriptor first = sign_job(world, C2048, 60, m1.get()), second = sign_job(world, C2048, 60, m2.get());
  world.submit(26, first, false);
  world.submit(26, second);
  bench.tick(2000);
  Descriptor shared = p256_ecdh(world, d.get(), peer);
  world.submit(27, shared);
  const uint64_t shared_start = bench.cycle();
  std::vector<Done> dones = world.host.wait_all({26, 27}, 3, 5000000);
  uint64_t first_done = 0, shared_cycles = 0;
  for (const Done& done : dones) {
    world.check(done);
    if (done.desc.cookie == first.cookie) {
      expect_verifies(world, done, key, m1.get());
      first_done = done.done_cycle;
    }
    if (done.desc.cookie == second.cookie) expect_verifies(world, done, key, m2.get());
    if (done.desc.cookie == shared.cookie) shared_cycles = done.done_cycle - shared_start;
  }

  // the second sign reads m only after every write of the first has been answered
  uint64_t last_write = 0, second_read = 0;
  for (const Transfer& transfer : bench.axi.log) {
    if (transfer.write && transfer.address >= first.out_addr && transfer.address < first.out_addr + 256)
      last_write = std::max(last_write, transfer.cycle);
    if (!transfer.write && transfer.address >= second.in_addr && transfer.address < second.in_addr + 256 &&
        !second_read)
      second_read = transfer.cycle;
  }
  expect(first_done && second_read > last_write, "the second sign on a locked key read m before the first retired");
  std::printf("P-256 ECDH alone %llu cycles, beside the two signs %llu cycles, limit %llu\n",
              static_cast<unsigned long long>(alone), static_cast<unsigned long long>(shared_cycles),
              static_cast<unsigned long long>(2 * alone));
  if (shared_cycles > 2 * alone) fail("the P-256 job lost its share to the signs");
  world.finish_test();
}

// RSA_CRT key setup beside other tenants' curve jobs, which must not wait for it. The curve
// queues get weight 8, so the setup takes about one slice per refill and a longer delay comes
// from a shared unit.
WDW_TEST(top_key_setup_concurrent) {
  World world(bench);
  world.start();
  world.queue(28, 0x38);
  world.queue(29, 0x39);
  world.queue(30, 0x3A);
  const Curve& curve = curve_for_class(C256);
  Bn d = bn_random_range(bench.rng, bn_word(1).get(), curve.n.get());
  Point peer = scalar_mult(curve, bn_word(7).get(), generator(curve));
  world.submit(29, p256_ecdh(world, d.get(), peer));
  uint64_t start = bench.cycle();
  Done done = world.host.wait(29);
  world.check(done);
  const uint64_t alone = done.done_cycle - start;

  RsaKey key = case_rsa_key(C3072, 0);
  Descriptor setup = world.key_setup(KEY_RSA_CRT, C3072, 70, rsa_crt_blob(key, 384));
  world.submit(28, setup);
  bench.tick(500);
  const Descriptor left = p256_ecdh(world, d.get(), peer), right = p256_ecdh(world, d.get(), peer);
  for (int q : {29, 30}) bench.write(reg::queue(q, reg::Q_WEIGHT), 8);
  world.submit(29, left);
  world.submit(30, right);
  start = bench.cycle();
  uint64_t worst = 0;
  for (const Done& entry : world.host.wait_all({28, 29, 30}, 3, 6000000)) {
    world.check(entry);
    expect_status(entry, ST_OK);
    if (entry.desc.opcode == OP_ECDH) worst = std::max(worst, entry.done_cycle - start);
  }
  std::printf("P-256 ECDH alone %llu cycles, beside an RSA-3072 key setup at most %llu cycles, limit %llu\n",
              static_cast<unsigned long long>(alone), static_cast<unsigned long long>(worst),
              static_cast<unsigned long long>(alone + alone / 4));
  if (worst > alone + alone / 4) fail("the key setup held up other tenants' jobs");
  Bn m = bn_random_below(bench.rng, key.n.get());
  sign_and_check(world, 28, C3072, 70, key, m.get());
  world.finish_test();
}

WDW_TEST(rsa_sign_preempted) {
  World world(bench);
  world.start();
  RsaKey key = keyed_queue(world, 31, 0x3B, 7, 0);
  world.queue(32, 0x3C);
  bench.write(reg::SLICE, 256);
  clear_statistics(bench);

  // curve jobs of another tenant on every segment take the ring at each expiry
  const Curve& curve = curve_for_class(C256);
  std::vector<Descriptor> others;
  for (int i = 0; i < 4; i++) {
    Bn d = bn_random_range(bench.rng, bn_word(1).get(), curve.n.get());
    others.push_back(p256_ecdh(world, d.get(), scalar_mult(curve, bn_word(5 + i).get(), generator(curve))));
  }
  Bn m = bn_random_below(bench.rng, key.n.get());
  Descriptor sign = sign_job(world, C2048, 0, m.get());
  world.submit(31, sign);
  bench.tick(3000);
  for (const Descriptor& desc : others) world.submit(32, desc);
  for (const Done& done : world.host.wait_all({31, 32}, 5, 6000000)) {
    world.check(done);
    if (done.desc.cookie == sign.cookie) expect_verifies(world, done, key, m.get());
    else expect_status(done, ST_OK);
  }
  const uint64_t swaps = read_counter(bench, kSwaps);
  std::printf("slice expiries that swapped a job out: %llu\n", static_cast<unsigned long long>(swaps));
  expect(swaps > 0, "no job was preempted");
  world.finish_test();
}

namespace {

void rsa_constant_time_case(Bench& bench, int class_code) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  world.queue(0, 1);
  if (class_left_out(world, 0, class_code)) return;
  if (class_code == C4096) bench.watchdog = 12000000;
  std::vector<RsaKey> keys;
  keys.push_back(case_rsa_key(class_code, 8));
  keys.push_back(edge_rsa_key(class_code, true));

  uint64_t reference = 0;
  for (size_t i = 0; i < keys.size(); i++) {
    setup_rsa_key(world, 0, class_code, 0, keys[i]);
    Bn m = i == 0 ? bn_word(0) : bn_minus(keys[i].n.get(), 1);
    const uint64_t cycles = timed_job(world, 0, sign_job(world, class_code, 0, m.get()));
    std::printf("%s sign with key %zu: %llu cycles\n", size_label(class_code), i,
                static_cast<unsigned long long>(cycles));
    if (!reference) reference = cycles;
    else if (cycles != reference)
      fail(std::string(size_label(class_code)) + " sign took " + std::to_string(cycles) + " cycles, the first " +
           std::to_string(reference));
    world.run(0, world.key_delete(0), ST_OK);
  }
  world.finish_test();
}

}  // namespace

WDW_TEST(rsa_constant_time_2048) { rsa_constant_time_case(bench, C2048); }
WDW_TEST(rsa_constant_time_3072) { rsa_constant_time_case(bench, C3072); }
WDW_TEST(rsa_constant_time_4096) { rsa_constant_time_case(bench, C4096); }

// segment time above the job time shows that the two halves ran at once
WDW_TEST(top_rsa2048_sign_cycles) {
  World world(bench);
  world.start();
  fixed_timing(bench, 100);
  RsaKey key = keyed_queue(world, 0, 1, 10, 0);
  Bn m = bn_random_below(bench.rng, key.n.get());
  Descriptor desc = sign_job(world, C2048, 0, m.get());
  world.queue(0, 1);
  clear_statistics(bench);
  world.submit(0, desc);
  const uint64_t start = bench.cycle();
  Done done = world.host.wait(0, 3000000);
  world.check(done);
  expect_verifies(world, done, key, m.get());
  const uint64_t cycles = done.done_cycle - start;

  uint64_t busy[4];
  for (int segment = 0; segment < 4; segment++) busy[segment] = read_counter(bench, seg_busy(segment));
  std::printf("RSA-2048 CRT sign: %llu cycles from TAIL write to completion record, target at most 300000\n",
              static_cast<unsigned long long>(cycles));
  std::printf("SEG_BUSY during the sign: %llu %llu %llu %llu cycles\n", static_cast<unsigned long long>(busy[0]),
              static_cast<unsigned long long>(busy[1]), static_cast<unsigned long long>(busy[2]),
              static_cast<unsigned long long>(busy[3]));
  if (cycles > 300000) fail("RSA-2048 sign took " + std::to_string(cycles) + " cycles");
  if (busy[0] + busy[2] <= cycles) fail("the two halves did not overlap");
  world.finish_test();
}

}  // namespace wdw
