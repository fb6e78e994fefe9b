#include "support.h"

namespace wdw {
namespace {

Bn odd_number(Bench& bench, int bits) {
  Bytes data = bench.rng.bytes(bits / 8);
  data[0] |= 0xC0;
  data.back() |= 1;
  return bn_from_be(data);
}

Bn mod_exp(const BIGNUM* base, const BIGNUM* exponent, const BIGNUM* modulus) {
  Bn out = bn_new();
  BN_mod_exp(out.get(), base, exponent, modulus, bn_ctx());
  return out;
}

}  // namespace

// One job of every operation, with a 3072-bit modulus in its constant slice. The operations
// that fail at the time of writing come last, so that the others are reached.
WDW_TEST(every_operation) {
  World world(bench);
  world.start();
  world.queue(40, 0x70);
  const Bn e = bn_word(65537);

  // MODEXP on a 3072-bit tenant modulus
  Bn n3072 = odd_number(bench, 3072);
  world.run(40, world.key_setup(KEY_MOD, C3072, 0, bn_to_be(n3072.get(), 384)), ST_OK);
  Bn base = bn_random_below(bench.rng, n3072.get());
  auto modexp = [&] {
    Descriptor desc = world.job(OP_MODEXP, C3072, concat({bn_to_be(base.get(), 384), bn_to_be(e.get(), 384)}), 384);
    desc.handle = 0;
    desc.exp_bits = 17;
    return desc;
  };
  Done done = world.run(40, modexp(), ST_OK);
  expect(world.output_of(done.desc) == bn_to_be(mod_exp(base.get(), e.get(), n3072.get()).get(), 384),
         "C3072 MODEXP differs from BN_mod_exp");

  // RSA_PUB at 2048 bits
  Bn n2048 = odd_number(bench, 2048);
  world.run(40, world.key_setup(KEY_RSA_PUB, C2048, 20, concat({bn_to_be(n2048.get(), 256), bn_to_be(e.get(), 8)})),
            ST_OK);
  Bn x = bn_random_below(bench.rng, n2048.get());
  Descriptor rsa_pub = world.job(OP_RSA_PUB, C2048, bn_to_be(x.get(), 256), 256);
  rsa_pub.handle = 20;
  done = world.run(40, rsa_pub, ST_OK);
  expect(world.output_of(done.desc) == bn_to_be(mod_exp(x.get(), e.get(), n2048.get()).get(), 256),
         "RSA_PUB differs from BN_mod_exp");

  // ECDH on P-256 with the scalar in the buffer
  const Curve& curve = curve_for_class(C256);
  Bn d = random_scalar(bench, C256);
  Point peer = random_point(bench, C256);
  done = world.run(40, ecdh_job(world, C256, d.get(), 0, peer.x.get(), peer.y.get()), ST_OK);
  expect_shared(world, done, C256, d.get(), peer);

  // X25519, refused where the build leaves it out
  Bytes scalar = bench.rng.bytes(32);
  Bytes u = bench.rng.bytes(32);
  done = world.run(40, x25519_job(world, &scalar, 0, u), kHasX25519 ? ST_OK : ST_UNSUPPORTED);
  if (kHasX25519) expect(world.output_of(done.desc) == evp_x25519(scalar, u), "X25519 differs from OpenSSL");

  // KEY_DELETE of the 3072-bit modulus, after which it is gone
  world.run(40, world.key_delete(0), ST_OK);
  world.run(40, modexp(), ST_KEY_INVALID);

  // ECDSA_VERIFY of a signature made by the model
  Point key = scalar_mult(curve, d.get(), generator(curve));
  Bytes digest = bench.rng.bytes(32);
  Bn nonce = random_scalar(bench, C256);
  Signature signature = ecdsa_sign(curve, d.get(), bn_from_be(digest).get(), nonce.get());
  Bytes r = bn_to_be(signature.r.get(), 32), s = bn_to_be(signature.s.get(), 32);
  expect(evp_ecdsa_verify(C256, digest, r, s, key), "OpenSSL refuses the model's ECDSA signature");
  world.run(40, ecdsa_verify_job(world, C256, digest, r, s, key.x.get(), key.y.get()), ST_OK);

  // ECDSA_SIGN on P-256 from a key slot
  setup_ec_key(world, 40, C256, 40, d.get());
  done = world.run(40, ecdsa_sign_job(world, C256, 40, digest, nonce.get()), ST_OK);
  expect_valid_signature(world, done, C256, digest, key);

  // RSA_SIGN with CRT at 2048 bits
  RsaKey rsa = case_rsa_key(C2048, 0);
  world.run(40, world.key_setup(KEY_RSA_CRT, C2048, 60, rsa_crt_blob(rsa, 256)), ST_OK);
  Bn message = bn_random_below(bench.rng, rsa.n.get());
  Descriptor rsa_sign = world.job(OP_RSA_SIGN, C2048, bn_to_be(message.get(), 256), 256);
  rsa_sign.handle = 60;
  done = world.run(40, rsa_sign, ST_OK);
  expect(evp_rsa_public(rsa, world.output_of(done.desc)) == bn_to_be(message.get(), 256),
         "RSA signature does not verify with OpenSSL");
  world.finish_test();
}

}  // namespace wdw
