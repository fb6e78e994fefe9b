#include <cstdio>

#include "support.h"

namespace wdw {
namespace {

struct Kind {
  const char* name;
  uint8_t opcode;
  int class_code;
};

const Kind kKinds[] = {
    {"rsa2048", OP_RSA_SIGN, C2048}, {"rsa3072", OP_RSA_SIGN, C3072}, {"rsa4096", OP_RSA_SIGN, C4096},
    {"p256", OP_ECDSA_SIGN, C256},   {"p384", OP_ECDSA_SIGN, C384},
};

uint64_t rsa_sign(World& world, const Kind& kind, int index) {
  const size_t b = class_info(kind.class_code).bytes;
  RsaKey key = case_rsa_key(kind.class_code, index);
  // the C4096 key setup takes about 3.1 million cycles, past the default wait
  world.run(0, world.key_setup(KEY_RSA_CRT, kind.class_code, 0, rsa_crt_blob(key, b)), ST_OK, 4000000);
  Bn m = bn_random_below(world.bench.rng, key.n.get());
  Descriptor desc = world.job(OP_RSA_SIGN, kind.class_code, bn_to_be(m.get(), b), b);
  const uint64_t cycles = timed_job(world, 0, desc);
  Bytes recovered = evp_rsa_public(key, world.output_of(desc));
  if (recovered.empty() || BN_cmp(bn_from_be(recovered).get(), m.get()) != 0)
    fail("the signature does not verify with OpenSSL");
  return cycles;
}

uint64_t ecdsa_sign(World& world, const Kind& kind, int index) {
  const size_t b = class_info(kind.class_code).bytes;
  EcKey key = case_ec_key(kind.class_code, index);
  world.run(0, world.key_setup(KEY_EC_PRIV, kind.class_code, 0, bn_to_be(key.d.get(), b)), ST_OK);
  Bytes digest = world.bench.rng.bytes(b);
  Bn nonce = bn_random_range(world.bench.rng, bn_word(1).get(), curve_for_class(kind.class_code).n.get());
  Descriptor desc = world.job(OP_ECDSA_SIGN, kind.class_code, concat({digest, bn_to_be(nonce.get(), b)}), 2 * b);
  const uint64_t cycles = timed_job(world, 0, desc);
  Bytes out = world.output_of(desc);
  Bytes r(out.begin(), out.begin() + static_cast<long>(b)), s(out.begin() + static_cast<long>(b), out.end());
  if (!evp_ecdsa_accepts(kind.class_code, digest, r, s, key.q.x.get(), key.q.y.get()))
    fail("the signature does not verify with OpenSSL");
  return cycles;
}

// one key per run, so that dv/run_acceptance.sh can spread the keys over the cores
void accept(Bench& bench, const Kind& kind, int index) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  bench.watchdog = 20000000;
  world.queue(0, 1);
  const uint64_t cycles = kind.opcode == OP_RSA_SIGN ? rsa_sign(world, kind, index) : ecdsa_sign(world, kind, index);
  world.finish_test();
  std::printf("ACCEPT %s %02d %llu cycles\n", kind.name, index, static_cast<unsigned long long>(cycles));
}

const bool kRegistered = [] {
  for (const Kind& kind : kKinds)
    for (int index = 0; index < kCaseKeys; index++) {
      char name[32];
      std::snprintf(name, sizeof name, "accept_%s_%02d", kind.name, index);
      test_registry()[name] = [&kind, index](Bench& bench) { accept(bench, kind, index); };
    }
  return true;
}();

}  // namespace
}  // namespace wdw
