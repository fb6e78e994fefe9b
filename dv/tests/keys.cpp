#include <cstdio>

#include "traffic.h"

namespace wdw {
namespace {

struct CrtKey {
  Bn n, e, p, q, dp, dq, qinv;
};

// a key from primes the bench seed picks, so a run repeats with its seed
CrtKey seeded_key(Bench& bench, int bits) {
  CrtKey key{bn_new(), bn_word(65537), nullptr, nullptr, bn_new(), bn_new(), bn_new()};
  do {
    key.p = prime_of_bits(bench, bits / 2, key.e.get());
    key.q = prime_of_bits(bench, bits / 2, key.e.get());
  } while (BN_cmp(key.p.get(), key.q.get()) == 0);
  BN_mul(key.n.get(), key.p.get(), key.q.get(), bn_ctx());

  Bn p1 = bn_copy(key.p.get()), q1 = bn_copy(key.q.get()), phi = bn_new(), d = bn_new();
  BN_sub_word(p1.get(), 1);
  BN_sub_word(q1.get(), 1);
  BN_mul(phi.get(), p1.get(), q1.get(), bn_ctx());
  if (!BN_mod_inverse(d.get(), key.e.get(), phi.get(), bn_ctx())) fail("e has no inverse");
  BN_mod(key.dp.get(), d.get(), p1.get(), bn_ctx());
  BN_mod(key.dq.get(), d.get(), q1.get(), bn_ctx());
  BN_mod_inverse(key.qinv.get(), key.q.get(), key.p.get(), bn_ctx());
  return key;
}

Bytes crt_blob(const CrtKey& key, size_t b) {
  const size_t half = b / 2;
  return concat({bn_to_be(key.n.get(), b), bn_to_be(key.e.get(), 8), bn_to_be(key.p.get(), half),
                 bn_to_be(key.q.get(), half), bn_to_be(key.dp.get(), half), bn_to_be(key.dq.get(), half),
                 bn_to_be(key.qinv.get(), half)});
}

// an odd value of the given bit length that is a multiple of the prime 2^32 - c
Bn multiple_of_channel(Bench& bench, int bits, uint32_t c) {
  const uint64_t prime = (1ull << 32) - c;
  for (;;) {
    Bn k = bn_from_be(bench.rng.bytes(static_cast<size_t>((bits - 32 + 7) / 8)));
    BN_mask_bits(k.get(), bits - 32);
    BN_set_bit(k.get(), bits - 33);
    BN_set_bit(k.get(), 0);
    Bn value = bn_copy(k.get());
    BN_mul_word(value.get(), static_cast<BN_ULONG>(prime));
    if (BN_num_bits(value.get()) == bits) return value;
  }
}

Done run_long(World& world, int queue, const Descriptor& desc, uint8_t expected, uint64_t limit) {
  world.submit(queue, desc);
  Done done = world.finish(queue, limit);
  expect_status(done, expected);
  return done;
}

}  // namespace

// seeded keys of two sizes, the second placed after the first. rsa_sign_4096 sets up and
// times the C4096 key, which alone takes about 3.1 million cycles
WDW_TEST(key_setup_rsa_crt) {
  World world(bench);
  world.start();
  world.queue(40, 0x70);
  const int classes[] = {C2048, C3072};
  const int handles[] = {0, 11};
  for (int index = 0; index < 2; index++) {
    const int code = classes[index];
    const size_t b = class_info(code).bytes;
    CrtKey key = seeded_key(bench, class_info(code).bits);
    Done done = run_long(world, 40, world.key_setup(KEY_RSA_CRT, code, handles[index], crt_blob(key, b)), ST_OK,
                         3000000);
    std::printf("  RSA-%d key setup: %llu cycles from TAIL to completion\n", class_info(code).bits,
                static_cast<unsigned long long>(done.done_cycle - done.submit_cycle));
  }

  // a second setup replaces the key in place, and a delete frees it
  CrtKey again = seeded_key(bench, 2048);
  world.run(40, world.key_setup(KEY_RSA_CRT, C2048, 0, crt_blob(again, 256)), ST_OK);
  world.run(40, world.key_delete(0), ST_OK);
  world.finish_test();
}

// blobs that fail their checks, then a good key in the granules they left free
WDW_TEST(key_setup_rsa_crt_bad) {
  World world(bench);
  world.start();
  world.queue(41, 0x71);
  CrtKey good = seeded_key(bench, 2048);
  const size_t b = 256, half = 128;

  struct Case {
    const char* what;
    size_t offset;
    Bytes value;
  };
  Bn even_p = bn_copy(good.p.get());
  BN_clear_bit(even_p.get(), 0);
  Bn short_q = bn_word(0);
  BN_set_bit(short_q.get(), 383);
  BN_set_bit(short_q.get(), 0);
  Bn e_even = bn_word(65536);
  Bn e_one = bn_word(1);
  Bn p_zero = multiple_of_channel(bench, 1024, 5);
  Bn q_zero = multiple_of_channel(bench, 1024, 17);
  const size_t p_at = b + 8, q_at = p_at + half, dp_at = q_at + half, dq_at = dp_at + half, qinv_at = dq_at + half;
  const std::vector<Case> cases = {
      {"even p", p_at, bn_to_be(even_p.get(), half)},
      {"q below its class", q_at, bn_to_be(short_q.get(), half)},
      {"even e", b, bn_to_be(e_even.get(), 8)},
      {"e of 1", b, bn_to_be(e_one.get(), 8)},
      {"dp equal to p", dp_at, bn_to_be(good.p.get(), half)},
      {"dq equal to q", dq_at, bn_to_be(good.q.get(), half)},
      {"qinv equal to p", qinv_at, bn_to_be(good.p.get(), half)},
      {"p with a zero residue in channel 0", p_at, bn_to_be(p_zero.get(), half)},
      {"q with a zero residue in a B2 channel", q_at, bn_to_be(q_zero.get(), half)},
  };
  for (const Case& c : cases) {
    Bytes blob = crt_blob(good, b);
    std::copy(c.value.begin(), c.value.end(), blob.begin() + static_cast<long>(c.offset));
    std::printf("  %s\n", c.what);
    world.run(41, world.key_setup(KEY_RSA_CRT, C2048, 30, blob), ST_KEY_INVALID);
  }
  world.run(41, world.key_setup(KEY_RSA_CRT, C2048, 30, crt_blob(good, b)), ST_OK);
  world.finish_test();
}

// a modulus with a zero residue fails in every key type that sets one up
WDW_TEST(key_setup_zero_residue) {
  World world(bench);
  world.start();
  world.queue(42, 0x72);
  Bn n1024 = multiple_of_channel(bench, 1024, 5);
  world.run(42, world.key_setup(KEY_MOD, C1024, 0, bn_to_be(n1024.get(), 128)), ST_KEY_INVALID);
  Bn n256 = multiple_of_channel(bench, 256, 65);
  world.run(42, world.key_setup(KEY_MOD, C256, 4, bn_to_be(n256.get(), 32)), ST_KEY_INVALID);
  Bn n2048 = multiple_of_channel(bench, 2048, 17);
  Bn e = bn_word(65537);
  world.run(42, world.key_setup(KEY_RSA_PUB, C2048, 8, concat({bn_to_be(n2048.get(), 256), bn_to_be(e.get(), 8)})),
            ST_KEY_INVALID);
  CrtKey good = seeded_key(bench, 2048);
  world.run(42, world.key_setup(KEY_RSA_PUB, C2048, 8, concat({bn_to_be(good.n.get(), 256), bn_to_be(e.get(), 8)})),
            ST_OK);
  world.finish_test();
}

}  // namespace wdw
