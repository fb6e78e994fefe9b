#include <cstdio>

#include "traffic.h"

namespace wdw {
namespace {

Bytes seeded_crt_blob(Bench& bench, int bits) {
  Bn e = bn_word(65537), p, q;
  do {
    p = prime_of_bits(bench, bits / 2, e.get());
    q = prime_of_bits(bench, bits / 2, e.get());
  } while (BN_cmp(p.get(), q.get()) == 0);
  Bn n = bn_new(), p1 = bn_copy(p.get()), q1 = bn_copy(q.get()), phi = bn_new(), d = bn_new();
  Bn dp = bn_new(), dq = bn_new(), qinv = bn_new();
  BN_mul(n.get(), p.get(), q.get(), bn_ctx());
  BN_sub_word(p1.get(), 1);
  BN_sub_word(q1.get(), 1);
  BN_mul(phi.get(), p1.get(), q1.get(), bn_ctx());
  if (!BN_mod_inverse(d.get(), e.get(), phi.get(), bn_ctx())) fail("e has no inverse");
  BN_mod(dp.get(), d.get(), p1.get(), bn_ctx());
  BN_mod(dq.get(), d.get(), q1.get(), bn_ctx());
  BN_mod_inverse(qinv.get(), q.get(), p.get(), bn_ctx());

  const size_t b = static_cast<size_t>(bits / 8), half = b / 2;
  return concat({bn_to_be(n.get(), b), bn_to_be(e.get(), 8), bn_to_be(p.get(), half), bn_to_be(q.get(), half),
                 bn_to_be(dp.get(), half), bn_to_be(dq.get(), half), bn_to_be(qinv.get(), half)});
}

}  // namespace

// The C4096 RSA_CRT key setup runs both halves in one context, with the gap word between
// them, which no other setup of the make test list reaches.
WDW_TEST(cover_key_setup_rsa_crt_c4096) {
  World world(bench);
  world.start();
  world.queue(44, 0x74);
  Bytes blob = seeded_crt_blob(bench, 4096);
  world.submit(44, world.key_setup(KEY_RSA_CRT, C4096, 40, blob));
  Done done = world.finish(44, 4000000);
  expect_status(done, ST_OK);
  std::printf("  RSA-4096 key setup: %llu cycles from TAIL to completion\n",
              static_cast<unsigned long long>(done.done_cycle - done.submit_cycle));
  world.run(44, world.key_delete(40), ST_OK);
  world.finish_test();
}

}  // namespace wdw
