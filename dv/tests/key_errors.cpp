#include <cstdio>

#include "support.h"
#include "traffic.h"

namespace wdw {
namespace {

Bytes pub_blob(const BIGNUM* n, uint64_t e, size_t b) {
  Bn exponent = bn_word(e);
  return concat({bn_to_be(n, b), bn_to_be(exponent.get(), 8)});
}

// the half-size fields of an RSA_CRT blob, in blob order after n and e
size_t crt_field(size_t b, int index) { return b + 8 + static_cast<size_t>(index) * (b / 2); }

Bytes with_field(Bytes blob, size_t offset, const Bytes& value) {
  std::copy(value.begin(), value.end(), blob.begin() + static_cast<long>(offset));
  return blob;
}

}  // namespace

// handles past granule 95, blob read errors and blobs that break a key check, each followed by a
// use of the handle that finds no key
WDW_TEST(key_setup_errors) {
  World world(bench);
  world.start();
  world.queue(44, 0x74);
  const Curve& curve = curve_for_class(C256);
  Bn d = random_scalar(bench, C256);
  Point peer = random_point(bench, C256);

  // handles 96 to 127
  for (int handle : {96, 101, 127}) {
    std::printf("  EC_PRIV setup at handle %d\n", handle);
    world.run(44, world.key_setup(KEY_EC_PRIV, C256, handle, bn_to_be(d.get(), 32)), ST_KEY_INVALID);
  }
  world.run(44, world.key_setup(KEY_MOD, C1024, 100, bn_to_be(modulus_of_bits(bench, 1024).get(), 128)),
            ST_KEY_INVALID);

  // SLVERR and DECERR on the blob read, on its first and on its last beat
  RsaKey rsa = case_rsa_key(C2048, 0);
  const Bytes crt = rsa_crt_blob(rsa, 256);
  struct ReadFault {
    Descriptor desc;
    size_t beat;
    uint8_t resp;
  };
  const std::vector<ReadFault> faults = {
      {world.key_setup(KEY_EC_PRIV, C256, 8, bn_to_be(d.get(), 32)), 1, kRespDecerr},
      {world.key_setup(KEY_MOD, C1024, 8, bn_to_be(modulus_of_bits(bench, 1024).get(), 128)), 0, kRespSlverr},
      {world.key_setup(KEY_RSA_CRT, C2048, 8, crt), crt.size() / 16 - 1, kRespSlverr},
      {world.key_setup(KEY_RSA_CRT, C2048, 8, crt), 20, kRespDecerr},
  };
  for (const ReadFault& fault : faults) {
    const uint64_t at = fault.desc.in_addr + 16 * fault.beat;
    bench.axi.faults.push_back(FaultRange{at, at + 16, fault.resp, true, false});
    std::printf("  %s on beat %zu of a type %d blob\n", fault.resp == kRespSlverr ? "SLVERR" : "DECERR", fault.beat,
                fault.desc.flags >> 4);
    world.run(44, fault.desc, ST_DMA_READ);
    bench.axi.faults.clear();
  }
  world.run(44, ecdh_job(world, C256, nullptr, 8, peer.x.get(), peer.y.get()), ST_KEY_INVALID);

  // blobs that fail the checks of the key store
  Bn even_n = modulus_of_bits(bench, 1024);
  BN_clear_bit(even_n.get(), 0);
  Bn n2048 = bn_copy(rsa.n.get());
  Bn even_p = bn_copy(rsa.p.get());
  BN_clear_bit(even_p.get(), 0);
  Bn even_q = bn_copy(rsa.q.get());
  BN_clear_bit(even_q.get(), 0);
  Bn even_crt_n = bn_copy(rsa.n.get());
  BN_clear_bit(even_crt_n.get(), 0);
  Bn ones = bn_new();
  BN_set_bit(ones.get(), 1024);
  BN_sub_word(ones.get(), 1);
  Bn p_above = bn_plus(rsa.p.get(), 1);
  Bn q_above = bn_plus(rsa.q.get(), 2);
  Bn e_even = bn_word(65536);
  struct BadBlob {
    const char* what;
    Descriptor desc;
  };
  const std::vector<BadBlob> blobs = {
      {"even MOD modulus", world.key_setup(KEY_MOD, C1024, 8, bn_to_be(even_n.get(), 128))},
      {"RSA_PUB e even", world.key_setup(KEY_RSA_PUB, C2048, 8, pub_blob(n2048.get(), 65536, 256))},
      {"RSA_PUB e of 1", world.key_setup(KEY_RSA_PUB, C2048, 8, pub_blob(n2048.get(), 1, 256))},
      {"RSA_CRT n even", world.key_setup(KEY_RSA_CRT, C2048, 8, with_field(crt, 0, bn_to_be(even_crt_n.get(), 256)))},
      {"RSA_CRT e even", world.key_setup(KEY_RSA_CRT, C2048, 8, with_field(crt, 256, bn_to_be(e_even.get(), 8)))},
      {"RSA_CRT p even",
       world.key_setup(KEY_RSA_CRT, C2048, 8, with_field(crt, crt_field(256, 0), bn_to_be(even_p.get(), 128)))},
      {"RSA_CRT q even",
       world.key_setup(KEY_RSA_CRT, C2048, 8, with_field(crt, crt_field(256, 1), bn_to_be(even_q.get(), 128)))},
      {"RSA_CRT dp of all ones",
       world.key_setup(KEY_RSA_CRT, C2048, 8, with_field(crt, crt_field(256, 2), bn_to_be(ones.get(), 128)))},
      {"RSA_CRT dp of p + 1",
       world.key_setup(KEY_RSA_CRT, C2048, 8, with_field(crt, crt_field(256, 2), bn_to_be(p_above.get(), 128)))},
      {"RSA_CRT dq of q + 2",
       world.key_setup(KEY_RSA_CRT, C2048, 8, with_field(crt, crt_field(256, 3), bn_to_be(q_above.get(), 128)))},
      {"RSA_CRT qinv of all ones",
       world.key_setup(KEY_RSA_CRT, C2048, 8, with_field(crt, crt_field(256, 4), bn_to_be(ones.get(), 128)))},
      {"EC_PRIV d of n + 1",
       world.key_setup(KEY_EC_PRIV, C256, 8, bn_to_be(bn_plus(curve.n.get(), 1).get(), 32))},
      {"EC_PRIV d of 2^256 - 1", world.key_setup(KEY_EC_PRIV, C256, 8, Bytes(32, 0xff))},
  };
  for (const BadBlob& blob : blobs) {
    std::printf("  %s\n", blob.what);
    world.run(44, blob.desc, ST_KEY_INVALID);
  }
  world.run(44, ecdh_job(world, C256, nullptr, 8, peer.x.get(), peer.y.get()), ST_KEY_INVALID);
  setup_ec_key(world, 44, C256, 8, d.get());
  world.finish_test();
}

// a second KEY_SETUP of a key whose replacement is under way fails with KEY_INVALID. The model
// does not track keys under change, so that status comes from the key checks of the specification
WDW_TEST(key_setup_under_change) {
  World world(bench);
  world.start();
  world.queue(45, 0x75);
  world.queue(46, 0x75);
  Bn first = modulus_of_bits(bench, 1024), second = modulus_of_bits(bench, 1024);
  world.run(45, world.key_setup(KEY_MOD, C1024, 4, bn_to_be(first.get(), 128)), ST_OK);

  Descriptor replace = world.key_setup(KEY_MOD, C1024, 4, bn_to_be(second.get(), 128));
  Descriptor late = world.key_setup(KEY_MOD, C1024, 4, bn_to_be(first.get(), 128));
  world.submit(45, replace);
  const uint64_t start = bench.cycle();
  bench.tick(1500);
  world.submit(46, late);
  Done refused = world.host.wait(46);
  expect_status(refused, ST_KEY_INVALID);
  Done done = world.finish(45);
  expect_status(done, ST_OK);
  std::printf("  replacing setup %llu cycles, second setup refused at %llu cycles\n",
              static_cast<unsigned long long>(done.done_cycle - start),
              static_cast<unsigned long long>(refused.done_cycle - start));

  // the key that stays is the replacement
  Bn base = bn_random_below(bench.rng, second.get()), exponent = bn_word(65537);
  world.run(45, modexp_job(world, C1024, 4, base.get(), exponent.get(), 17), ST_OK);
  world.finish_test();
}

// a KEY_SETUP head that claimed free granules and waits for a bank is dropped when its queue is
// disabled, and another tenant then sets up a key in those granules. A MOD key is used because
// EC_PRIV and X25519_PRIV setups need no bank and never wait
WDW_TEST(key_setup_dropped_claim) {
  World world(bench);
  world.start();
  world.queue(47, 0x76);
  world.queue(48, 0x77);
  world.queue(49, 0x76);
  Bn d = random_scalar(bench, C256);
  Point peer = random_point(bench, C256);

  // two jobs per segment hold every bank
  for (int i = 0; i < 8; i++) world.submit(47, ecdh_job(world, C256, d.get(), 0, peer.x.get(), peer.y.get()));
  bench.tick(3000);
  Bn modulus = modulus_of_bits(bench, 256);
  world.submit(48, world.key_setup(KEY_MOD, C256, 60, bn_to_be(modulus.get(), 32)));
  bench.tick(3000);
  bench.write(reg::queue(48, reg::Q_CTRL), 0);
  for (int i = 0; i < 1000 && (bench.read(reg::queue(48, reg::Q_CTRL)) & reg::QCTRL_BUSY); i++) bench.tick(10);
  expect(!(bench.read(reg::queue(48, reg::Q_CTRL)) & reg::QCTRL_BUSY), "the disabled queue stayed busy");
  const uint32_t head = bench.read(reg::queue(48, reg::Q_HEAD));
  std::printf("  HEAD of the disabled queue %u at cycle %llu\n", head, static_cast<unsigned long long>(bench.cycle()));
  expect(head == 0, "the setup was taken before its queue was disabled");

  world.submit(49, world.key_setup(KEY_MOD, C256, 60, bn_to_be(modulus.get(), 32)));
  for (const Done& done : world.host.wait_all({47, 49}, 9, 2000000)) {
    world.check(done);
    if (done.desc.opcode == OP_ECDH) expect_shared(world, done, C256, d.get(), peer);
  }
  Done dropped;
  expect(!world.host.poll(48, dropped), "the disabled queue wrote a record");
  world.finish_test();
}

// an abort that meets a job writing its output has no effect, so the job ends OK
WDW_TEST(abort_during_write_back) {
  World world(bench);
  world.start();
  world.queue(43, 0x73);
  Bn d = random_scalar(bench, C256);
  Point peer = random_point(bench, C256);
  Descriptor job = ecdh_job(world, C256, d.get(), 0, peer.x.get(), peer.y.get());
  world.submit(43, job);

  // abort as soon as the output write is addressed
  size_t seen = bench.axi.log.size();
  bool writing = false;
  for (uint64_t i = 0; i < 1000000 && !writing; i++) {
    bench.tick();
    for (; seen < bench.axi.log.size(); seen++) {
      const Transfer& transfer = bench.axi.log[seen];
      if (transfer.write && transfer.address >= job.out_addr && transfer.address < job.out_addr + job.out_len)
        writing = true;
    }
  }
  expect(writing, "the job never wrote its output");
  bench.write(reg::queue(43, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
  Done done = world.finish(43);
  expect_status(done, ST_OK);
  expect_shared(world, done, C256, d.get(), peer);
  world.finish_test();
}

}  // namespace wdw
