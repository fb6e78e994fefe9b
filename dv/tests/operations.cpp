#include "common.h"

namespace wdw {
namespace {

struct RsaKey {
  Bn n, e, p, q, dp, dq, qinv, d;
};

Bn random_prime(Bench& bench, int bits, const BIGNUM* e) {
  for (;;) {
    Bytes data = bench.rng.bytes(bits / 8);
    data[0] |= 0xC0;
    data.back() |= 1;
    Bn candidate = bn_from_be(data);
    Bn gcd = bn_new(), minus = bn_copy(candidate.get());
    BN_sub_word(minus.get(), 1);
    BN_gcd(gcd.get(), minus.get(), e, bn_ctx());
    if (BN_is_one(gcd.get()) && BN_check_prime(candidate.get(), bn_ctx(), nullptr) == 1) return candidate;
  }
}

RsaKey rsa_key(Bench& bench, int class_code) {
  const int bits = class_info(class_code).bits;
  RsaKey key{bn_new(), bn_word(65537), nullptr, nullptr, bn_new(), bn_new(), bn_new(), bn_new()};
  do {
    key.p = random_prime(bench, bits / 2, key.e.get());
    key.q = random_prime(bench, bits / 2, key.e.get());
  } while (BN_cmp(key.p.get(), key.q.get()) == 0);
  BN_mul(key.n.get(), key.p.get(), key.q.get(), bn_ctx());
  Bn p1 = bn_copy(key.p.get()), q1 = bn_copy(key.q.get()), phi = bn_new();
  BN_sub_word(p1.get(), 1);
  BN_sub_word(q1.get(), 1);
  BN_mul(phi.get(), p1.get(), q1.get(), bn_ctx());
  BN_mod_inverse(key.d.get(), key.e.get(), phi.get(), bn_ctx());
  BN_mod(key.dp.get(), key.d.get(), p1.get(), bn_ctx());
  BN_mod(key.dq.get(), key.d.get(), q1.get(), bn_ctx());
  BN_mod_inverse(key.qinv.get(), key.q.get(), key.p.get(), bn_ctx());
  return key;
}

Bytes rsa_pub_blob(const RsaKey& key, size_t b) { return concat({bn_to_be(key.n.get(), b), bn_to_be(key.e.get(), 8)}); }

Bytes rsa_crt_blob(const RsaKey& key, size_t b) {
  const size_t half = b / 2;
  return concat({bn_to_be(key.n.get(), b), bn_to_be(key.e.get(), 8), bn_to_be(key.p.get(), half),
                 bn_to_be(key.q.get(), half), bn_to_be(key.dp.get(), half), bn_to_be(key.dq.get(), half),
                 bn_to_be(key.qinv.get(), half)});
}

Bn mod_exp(const BIGNUM* base, const BIGNUM* exponent, const BIGNUM* modulus) {
  Bn out = bn_new();
  BN_mod_exp(out.get(), base, exponent, modulus, bn_ctx());
  return out;
}

Descriptor modexp_job(World& world, int class_code, int handle, const BIGNUM* base, const BIGNUM* exponent, int bits) {
  const size_t b = class_info(class_code).bytes;
  Descriptor desc = world.job(OP_MODEXP, class_code, concat({bn_to_be(base, b), bn_to_be(exponent, b)}), b);
  desc.handle = static_cast<uint16_t>(handle);
  desc.exp_bits = static_cast<uint16_t>(bits);
  return desc;
}

Bn random_below(Bench& bench, const BIGNUM* limit) { return bn_random_below(bench.rng, limit); }

}  // namespace

// the model and the boot table against OpenSSL and the published section offsets
WDW_TEST(model_selfcheck) {
  const std::vector<uint32_t>& primes = rns_primes();
  expect(primes.size() == 258 && primes[0] == 0xFFFFFFFBu, "prime table");
  for (size_t i = 1; i < primes.size(); i++) expect(primes[i] < primes[i - 1], "primes not in descending order");
  std::vector<uint32_t> words = boot_table_words();
  expect(words.size() == 70012, "boot table size");
  const size_t sections[kClassCount] = {0, 208, 612, 2956, 8004, 16780, 36084};
  const size_t parameters[kClassCount] = {207, 611, 2955, 8003, 16779, 36083, 70011};
  for (int code = 0; code < kClassCount; code++) {
    expect(words[parameters[code]] == 0x0200000Au, "parameter word of class " + std::to_string(code));
    expect(class_boot_words(code).size() == (code + 1 < kClassCount ? sections[code + 1] : words.size()) - sections[code],
           "section size of class " + std::to_string(code));
    Basis basis = class_basis(code);
    expect(BN_num_bits(basis.m1.get()) > 32 * class_info(code).channels - 1, "M1 below 2^(32h-1)");
  }

  for (int class_code : {C256, C384}) {
    const Curve& curve = curve_for_class(class_code);
    const size_t b = class_info(class_code).bytes;
    for (int i = 0; i < 4; i++) {
      Bn d = bn_random_range(bench.rng, bn_word(1).get(), curve.n.get());
      Bn k = bn_random_range(bench.rng, bn_word(1).get(), curve.n.get());
      Point peer = scalar_mult(curve, k.get(), generator(curve));
      expect(on_curve(curve, peer.x.get(), peer.y.get()), "model point off the curve");
      Point shared = scalar_mult(curve, d.get(), peer);
      expect(bn_to_be(shared.x.get(), b) == evp_ecdh(class_code, d.get(), peer.x.get(), peer.y.get()),
             "model ECDH differs from OpenSSL");

      Bytes digest = bench.rng.bytes(b);
      Signature sig = ecdsa_sign(curve, d.get(), bn_from_be(digest).get(), k.get());
      Point key = scalar_mult(curve, d.get(), generator(curve));
      expect(evp_ecdsa_verify(class_code, digest, bn_to_be(sig.r.get(), b), bn_to_be(sig.s.get(), b), key),
             "model ECDSA signature refused by OpenSSL");
      expect(ecdsa_verify(curve, bn_from_be(digest).get(), sig, key), "model ECDSA verify refused its own signature");

      // blinding changes no signature
      Bn rho = bn_word(bench.rng.next());
      Bn beta = bn_random_range(bench.rng, bn_word(1).get(), curve.n.get());
      Signature blinded = ecdsa_sign_blinded(curve, d.get(), bn_from_be(digest).get(), k.get(), rho.get(), beta.get());
      expect(BN_cmp(blinded.r.get(), sig.r.get()) == 0 && BN_cmp(blinded.s.get(), sig.s.get()) == 0,
             "blinded ECDSA signature differs");
    }
  }

  for (int i = 0; i < 4; i++) {
    Bytes scalar = bench.rng.bytes(32), u = bench.rng.bytes(32);
    if (i == 1) u[31] |= 0x80;
    Bn out = x25519(bn_from_le(scalar.data(), 32).get(), bn_from_le(u.data(), 32).get());
    expect(bn_to_le(out.get(), 32) == evp_x25519(scalar, u), "model X25519 differs from OpenSSL");
  }

  RsaKey key = rsa_key(bench, C2048);
  Model model(true, true);
  model.set_ready(true);
  Bytes message = bn_to_be(random_below(bench, key.n.get()).get(), 256);
  std::map<uint64_t, Bytes> memory = {{0x1000, rsa_crt_blob(key, 256)}, {0x2000, message}};
  HostView view;
  view.read = [&](uint64_t address, size_t length) { return Bytes(memory[address].begin(), memory[address].begin() + length); };
  Descriptor setup;
  setup.opcode = OP_KEY_SETUP;
  setup.class_byte = C2048;
  setup.flags = KEY_RSA_CRT << 4;
  setup.handle = 3;
  setup.in_addr = 0x1000;
  setup.in_len = static_cast<uint32_t>(key_blob_bytes(KEY_RSA_CRT, C2048));
  expect(model.execute(setup, 9, view).status == ST_OK, "model refused an RSA_CRT key");
  Descriptor sign;
  sign.opcode = OP_RSA_SIGN;
  sign.class_byte = C2048;
  sign.handle = 3;
  sign.in_addr = 0x2000;
  sign.in_len = 256;
  sign.out_addr = 0x3000;
  sign.out_len = 256;
  Prediction signature = model.execute(sign, 9, view);
  expect(signature.status == ST_OK, "model RSA_SIGN failed");
  expect(signature.output == bn_to_be(mod_exp(bn_from_be(message).get(), key.d.get(), key.n.get()).get(), 256),
         "model CRT signature differs from m^d mod n");
  expect(model.execute(sign, 10, view).status == ST_KEY_OWNER, "model let another tenant use a key");
}

// small operands whose results a reader can check by hand
WDW_TEST(modexp_basic) {
  World world(bench);
  world.start();
  world.queue(32, 0x60);
  struct Case {
    int handle;
    uint64_t base;
    uint64_t exponent;
    int bits;
  };
  const Case cases[] = {{89, 2, 1, 1}, {89, 2, 2, 2}, {89, 5, 3, 2}, {89, 0, 0, 1}, {89, 3, 0x10001, 17},
                        {91, 2, 1, 1}, {91, 7, 5, 3}, {90, 1, 0xFFFF, 16}};
  for (const Case& entry : cases) {
    const int class_code = entry.handle < 91 ? C256 : C384;
    Descriptor desc =
        modexp_job(world, class_code, entry.handle, bn_word(entry.base).get(), bn_word(entry.exponent).get(), entry.bits);
    world.submit(32, desc);
    Done done = world.host.wait(32);
    expect_status(done, ST_OK);
    world.check(done);
  }
  world.finish_test();
}

WDW_TEST(modexp_keys) {
  World world(bench);
  world.start();
  world.queue(33, 0x61);

  // system moduli are open to every tenant
  for (int handle : {89, 90, 91, 93}) {
    const int class_code = handle < 91 ? C256 : C384;
    const Curve& curve = curve_for_class(class_code);
    const BIGNUM* modulus = handle == 89 || handle == 91 ? curve.p.get() : curve.n.get();
    const int bits = static_cast<int>(bench.rng.range(1, class_info(class_code).bits));
    Bn exponent = random_below(bench, modulus);
    BN_mask_bits(exponent.get(), bits);
    Bn base = random_below(bench, modulus);
    Done done = world.run(33, modexp_job(world, class_code, handle, base.get(), exponent.get(), bits), ST_OK);
    expect(world.output_of(done.desc) == bn_to_be(mod_exp(base.get(), exponent.get(), modulus).get(),
                                                   class_info(class_code).bytes),
           "MODEXP differs from BN_mod_exp");
  }

  // a tenant modulus of C1024, with range failures and 0^0
  RsaKey key = rsa_key(bench, C1024);
  world.run(33, world.key_setup(KEY_MOD, C1024, 6, bn_to_be(key.n.get(), 128)), ST_OK);
  Bn base = random_below(bench, key.n.get());
  Done done = world.run(33, modexp_job(world, C1024, 6, base.get(), key.d.get(), 1024), ST_OK);
  expect(world.output_of(done.desc) == bn_to_be(mod_exp(base.get(), key.d.get(), key.n.get()).get(), 128),
         "C1024 MODEXP differs from BN_mod_exp");
  world.run(33, modexp_job(world, C1024, 6, key.n.get(), bn_word(3).get(), 2), ST_RANGE);
  world.run(33, modexp_job(world, C1024, 6, base.get(), bn_word(0x20000).get(), 17), ST_RANGE);
  done = world.run(33, modexp_job(world, C1024, 6, bn_word(0).get(), bn_word(0).get(), 5), ST_OK);
  expect(world.output_of(done.desc) == bn_to_be(bn_word(1).get(), 128), "0^0 is not 1");
  world.run(33, world.key_setup(KEY_MOD, C1024, 20, bn_to_be(bn_word(0x10000).get(), 128)), ST_KEY_INVALID);
  world.finish_test();
}

WDW_TEST(rsa_pub_2048) {
  World world(bench);
  world.start();
  world.queue(34, 0x62);
  RsaKey key = rsa_key(bench, C2048);
  world.run(34, world.key_setup(KEY_RSA_PUB, C2048, 0, rsa_pub_blob(key, 256)), ST_OK);
  Bn x = random_below(bench, key.n.get());
  Done done = world.run(34, world.job(OP_RSA_PUB, C2048, bn_to_be(x.get(), 256), 256), ST_OK);
  expect(world.output_of(done.desc) == bn_to_be(mod_exp(x.get(), key.e.get(), key.n.get()).get(), 256),
         "RSA_PUB differs from BN_mod_exp");
  world.run(34, world.job(OP_RSA_PUB, C2048, bn_to_be(key.n.get(), 256), 256), ST_RANGE);
  world.finish_test();
}

WDW_TEST(x25519) {
  World world(bench);
  world.start();
  world.queue(37, 0x65);
  if (!kHasX25519) {
    Descriptor desc = world.job(OP_X25519, C256, bench.rng.bytes(64), 32);
    desc.flags = kFlagKeyInBuffer;
    world.run(37, desc, ST_UNSUPPORTED);
    world.finish_test();
    return;
  }
  Bytes scalar = bench.rng.bytes(32), u = bench.rng.bytes(32);
  Descriptor buffer = world.job(OP_X25519, C256, concat({scalar, u}), 32);
  buffer.flags = kFlagKeyInBuffer;
  Done done = world.run(37, buffer, ST_OK);
  expect(world.output_of(done.desc) == evp_x25519(scalar, u), "X25519 differs from OpenSSL");
  world.finish_test();
}

}  // namespace wdw
