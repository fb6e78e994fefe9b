#include <cstdio>
#include <functional>

#include "support.h"
#include "traffic.h"
#include "watch.h"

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

enum class Fault { None, Read, Write, Abort, Range };

uint8_t status_of(Fault fault) {
  switch (fault) {
    case Fault::Read: return ST_DMA_READ;
    case Fault::Write: return ST_DMA_WRITE;
    case Fault::Abort: return ST_ABORTED;
    case Fault::Range: return ST_RANGE;
    default: return ST_OK;
  }
}

// a started engine with its event monitors on and one queue of a tenant of its own
struct FaultQueue {
  FaultQueue(Bench& bench, int index, uint8_t tenant) : world(bench), queue(index) {
    world.start();
    watch.begin();
    world.queue(queue, tenant, 4);
  }

  // One job after another, each ending with the status of its fault. A read or write error
  // answers the first beat of the buffer. The abort is written at the job's start while every
  // read takes 3,000 cycles, so it meets the job before its operands are in.
  void series(const std::string& what, const std::vector<Fault>& faults, const std::function<Descriptor(bool range)>& make,
              uint64_t limit) {
    Bench& bench = world.bench;
    for (Fault fault : faults) {
      Descriptor desc = make(fault == Fault::Range);
      if (fault == Fault::Read)
        bench.axi.faults.push_back(FaultRange{desc.in_addr, desc.in_addr + 16, kRespDecerr, true, false});
      if (fault == Fault::Write)
        bench.axi.faults.push_back(FaultRange{desc.out_addr, desc.out_addr + 16, kRespSlverr, false, true});
      if (fault == Fault::Abort) bench.axi.timing.min_latency = bench.axi.timing.max_latency = 3000;

      const size_t mark = watch.size();
      world.submit(queue, desc);
      if (fault == Fault::Abort) {
        const int q = queue;
        wait_event(bench, watch, mark,
                   [q](const WatchEvent& event) { return event.kind == EV_START && watch_job(event).queue == q; },
                   limit, "the start of the " + what + " to abort");
        bench.write(reg::queue(queue, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
      }
      Done done = world.host.wait(queue, limit);

      // the model cannot place an abort, so only the untouched output is checked then
      if (fault == Fault::Abort)
        expect(world.output_of(desc) == world.guard[desc.out_addr], what + " wrote its output after an abort");
      else
        world.check(done);
      if (done.record.status != status_of(fault))
        fail(what + " ended with " + status_name(done.record.status) + ", expected " + status_name(status_of(fault)));
      std::printf("  %s ended with %s at cycle %llu\n", what.c_str(), status_name(done.record.status),
                  static_cast<unsigned long long>(bench.cycle()));
      bench.axi.faults.clear();
      bench.axi.timing = MemoryTiming();
    }
  }

  void finish(const std::string& name) {
    watch.expect_present();
    world.finish_test();
    print_cycles(world.bench, name);
  }

  World world;
  Watch watch;
  int queue;
};

Bytes rsa_pub_key_blob(const BIGNUM* n, size_t b) { return concat({bn_to_be(n, b), bn_to_be(bn_word(65537).get(), 8)}); }

Descriptor rsa_pub_job(World& world, int class_code, int handle, const BIGNUM* n, bool range) {
  const size_t b = class_info(class_code).bytes;
  Bn x = range ? bn_copy(n) : bn_random_below(world.bench.rng, n);
  Descriptor desc = world.job(OP_RSA_PUB, class_code, bn_to_be(x.get(), b), b);
  desc.handle = static_cast<uint16_t>(handle);
  return desc;
}

// MODEXP and RSA_PUB of a large class with the statuses that no other test gives them
void large_class_faults(Bench& bench, int class_code, const std::string& name) {
  FaultQueue run(bench, 45, 0x7A);
  World& world = run.world;
  const int bits = class_info(class_code).bits;
  const size_t b = class_info(class_code).bytes;
  const uint64_t limit = 6000000;
  bench.watchdog = 12000000;

  Bn modulus = modulus_of_bits(bench, bits), n = modulus_of_bits(bench, bits);
  world.run(run.queue, world.key_setup(KEY_MOD, class_code, 0, bn_to_be(modulus.get(), b)), ST_OK, limit);
  world.run(run.queue, world.key_setup(KEY_RSA_PUB, class_code, 20, rsa_pub_key_blob(n.get(), b)), ST_OK, limit);
  std::printf("%s: both keys set up at cycle %llu\n", name.c_str(), static_cast<unsigned long long>(bench.cycle()));

  const std::string label = "C" + std::to_string(bits);
  run.series("MODEXP " + label, {Fault::Read, Fault::Write, Fault::Abort, Fault::Range},
             [&](bool range) {
               Bn base = range ? bn_copy(modulus.get()) : bn_random_below(bench.rng, modulus.get());
               return modexp_job(world, class_code, 0, base.get(), bn_word(0xB5).get(), 8);
             }, limit);
  run.series("RSA_PUB " + label, {Fault::None, Fault::Read, Fault::Write, Fault::Abort, Fault::Range},
             [&](bool range) { return rsa_pub_job(world, class_code, 20, n.get(), range); }, limit);
  run.finish(name);
}

// RSA_SIGN of one class with each fault, on a case key of the class
void rsa_sign_faults(Bench& bench, int class_code, const std::vector<Fault>& faults, const std::string& name) {
  FaultQueue run(bench, 44, 0x7E);
  World& world = run.world;
  const size_t b = class_info(class_code).bytes;
  const uint64_t limit = 4000000;
  bench.watchdog = 16000000;

  RsaKey key = case_rsa_key(class_code, 2);
  world.run(run.queue, world.key_setup(KEY_RSA_CRT, class_code, 50, rsa_crt_blob(key, b)), ST_OK, limit);
  std::printf("%s: key set up at cycle %llu\n", name.c_str(), static_cast<unsigned long long>(bench.cycle()));
  run.series("RSA_SIGN C" + std::to_string(class_info(class_code).bits), faults,
             [&](bool range) {
               Bn m = range ? bn_copy(key.n.get()) : bn_random_below(bench.rng, key.n.get());
               Descriptor desc = world.job(OP_RSA_SIGN, class_code, bn_to_be(m.get(), b), b);
               desc.handle = 50;
               return desc;
             }, limit);
  run.finish(name);
}

}  // namespace

// RSA_PUB at C2048 ends with DMA_READ, DMA_WRITE and ABORTED, and the key then serves a job
// that the model checks.
WDW_TEST(cover_rsa_pub_faults) {
  FaultQueue run(bench, 46, 0x7B);
  World& world = run.world;
  Bn n = modulus_of_bits(bench, 2048);
  world.run(run.queue, world.key_setup(KEY_RSA_PUB, C2048, 0, rsa_pub_key_blob(n.get(), 256)), ST_OK);
  run.series("RSA_PUB C2048", {Fault::Read, Fault::Write, Fault::Abort, Fault::None},
             [&](bool range) { return rsa_pub_job(world, C2048, 0, n.get(), range); }, 1500000);
  run.finish("cover_rsa_pub_faults");
}

// A C256 MODEXP of one tenant ends with DMA_READ, ABORTED and RANGE while its context waits in
// the bank next to a C2048 MODEXP of another tenant. The slice and quantum are at their largest,
// so the other job keeps every segment until it ends, and the monitor events show that the C256
// jobs never ran and that their faults were found while they were loading.
WDW_TEST(cover_faults_while_loading) {
  FaultQueue run(bench, 47, 0x7C);
  World& world = run.world;
  const Watch& watch = run.watch;
  bench.write(reg::SLICE, 0xFFFFFF);
  bench.write(reg::QUANTUM, 0xFFFFFF);
  const int other = 48;
  world.queue(other, 0x7D, 4);
  Bn modulus = modulus_of_bits(bench, 2048);
  setup_modulus(world, other, C2048, 0, modulus.get());

  // the other tenant's job holds every segment from its first run on
  Bn base = bn_random_below(bench.rng, modulus.get());
  Bn exponent = bn_from_be(bench.rng.bytes(16));
  BN_set_bit(exponent.get(), 127);
  const size_t mark = watch.size();
  world.submit(other, modexp_job(world, C2048, 0, base.get(), exponent.get(), 128));
  const size_t start = wait_event(bench, watch, mark, started_for(other, kJobModexp), 200000, "the C2048 start");
  const int holder = watch.events()[start].slot;
  wait_event(bench, watch, start, of_slot(EV_RUN_RISE, holder), 200000, "the C2048 run");

  const size_t from = watch.size();
  const BIGNUM* p = curve_for_class(C256).p.get();
  run.series("MODEXP C256 beside a running C2048 job", {Fault::Read, Fault::Abort, Fault::Range},
             [&](bool range) {
               Bn value = range ? bn_copy(p) : bn_random_below(bench.rng, p);
               return modexp_job(world, C256, 89, value.get(), bn_word(0xB5).get(), 8);
             }, 200000);
  const size_t to = watch.size();
  expect(find_event(watch, from, of_slot(EV_RETIRE, holder)) >= to, "the C2048 job ended before the faults");
  Done done = world.host.wait(other, 1500000);
  world.check(done);
  expect_status(done, ST_OK);

  // every C256 job stayed in its bank without running, and its faults were found there
  int found = 0;
  for (size_t i = from; i < to; i++) {
    const WatchEvent& event = watch.events()[i];
    if (event.kind != EV_START || watch_job(event).queue != run.queue) continue;
    const size_t retire = find_event(watch, i, of_slot(EV_RETIRE, event.slot));
    expect(find_event(watch, i, of_slot(EV_RUN_RISE, event.slot)) > retire, "a C256 job ran before it retired");
    for (size_t j = i; j < retire; j++) {
      const WatchEvent& fault = watch.events()[j];
      if (fault.kind != EV_FAULT || fault.slot != event.slot || fault_seen(fault).source == kFoundDone) continue;
      expect(fault_seen(fault).state == kStateLoading,
             std::string("a fault of a C256 job was found in ") + job_state_name(fault_seen(fault).state));
      found++;
    }
  }
  std::printf("cover_faults_while_loading: %d faults found while loading\n", found);
  expect(found >= 2, "the read error and the range failure were not both found");
  run.finish("cover_faults_while_loading");
}

// Output write errors of the curve operations that the DMA tests run at C256 only, and an
// ECDSA_SIGN on P-384 whose digest z = -r d makes s zero. The four jobs run side by side on
// queues of their own, and each is checked against the model.
WDW_TEST(cover_curve_statuses) {
  World world(bench);
  world.start();
  const int queues[] = {47, 48, 49, 50};
  for (int i = 0; i < 4; i++) world.queue(queues[i], static_cast<uint8_t>(0x7C + i), 4);

  const Curve& curve = curve_for_class(C384);
  const BIGNUM* order = curve.n.get();
  Point peer = random_point(bench, C384);
  Bn scalar = random_scalar(bench, C384), d = random_scalar(bench, C384), k = random_scalar(bench, C384);
  const Bytes x25519_scalar = bench.rng.bytes(32);

  std::vector<Descriptor> jobs = {
      ecdh_job(world, C384, scalar.get(), 0, peer.x.get(), peer.y.get()),
      ecdsa_sign_job(world, C384, 0, bench.rng.bytes(48), k.get(), d.get()),
      x25519_job(world, &x25519_scalar, 0, bench.rng.bytes(32)),
  };
  for (const Descriptor& desc : jobs)
    bench.axi.faults.push_back(FaultRange{desc.out_addr, desc.out_addr + 16, kRespDecerr, false, true});

  // r = x(kG) mod n, so z = n - r d mod n leaves z + r d = 0
  Bn r = bn_new(), rd = bn_new(), z = bn_new();
  BN_nnmod(r.get(), scalar_mult(curve, k.get(), generator(curve)).x.get(), order, bn_ctx());
  BN_mod_mul(rd.get(), r.get(), d.get(), order, bn_ctx());
  BN_mod_sub(z.get(), order, rd.get(), order, bn_ctx());
  jobs.push_back(ecdsa_sign_job(world, C384, 0, bn_to_be(z.get(), 48), k.get(), d.get()));

  std::map<uint64_t, uint8_t> expected;
  for (int i = 0; i < 4; i++) {
    world.submit(queues[i], jobs[i]);
    expected[jobs[i].cookie] = i < 3 ? ST_DMA_WRITE : ST_RESULT_ZERO;
  }
  for (const Done& done : world.host.wait_all({queues[0], queues[1], queues[2], queues[3]}, 4, 3000000)) {
    world.check(done);
    expect_status(done, expected.at(done.desc.cookie));
    std::printf("  %s on queue %d ended with %s at cycle %llu\n", opcode_name(done.desc.opcode), done.queue,
                status_name(done.record.status), static_cast<unsigned long long>(bench.cycle()));
  }
  bench.axi.faults.clear();
  world.finish_test();
  print_cycles(bench, "cover_curve_statuses");
}

// RSA_PUB at C4096 before boot, which waits for boot in the full build and is refused without
// WDW_HAS_4096
WDW_TEST(cover_rsa_pub_left_out) {
  World world(bench);
  world.start(false);
  world.queue(46, 0x7B, 4);
  world.run(46, world.job(OP_RSA_PUB, C4096, bench.rng.bytes(512), 512), kHas4096 ? ST_NOT_READY : ST_UNSUPPORTED);
  world.finish_test();
}

WDW_TEST(cover_large_faults_c3072) { large_class_faults(bench, C3072, "cover_large_faults_c3072"); }

WDW_TEST(cover_large_faults_c4096) { large_class_faults(bench, C4096, "cover_large_faults_c4096"); }

WDW_TEST(cover_rsa_sign_faults_c2048) { rsa_sign_faults(bench, C2048, {Fault::Abort}, "cover_rsa_sign_faults_c2048"); }

WDW_TEST(cover_rsa_sign_faults_c3072) {
  rsa_sign_faults(bench, C3072, {Fault::Read, Fault::Abort, Fault::Write}, "cover_rsa_sign_faults_c3072");
}

WDW_TEST(cover_rsa_sign_faults_c4096) {
  rsa_sign_faults(bench, C4096, {Fault::Read, Fault::Abort, Fault::Write}, "cover_rsa_sign_faults_c4096");
}

// A C2048 RSA_SIGN fails the first beat of its signature while a C2048 MODEXP of another tenant
// shares the segments with it on a 256-cycle slice. At the first expiry after the sign's last
// multiplication the MODEXP takes the segments, and the sign's lead half ends from its bank, so
// the Garner write-back and its error meet that half in standby. The monitor events must show
// the write error found there and no later run of the half.
WDW_TEST(cover_rsa_sign_write_standby) {
  FaultQueue run(bench, 44, 0x7E);
  World& world = run.world;
  const Watch& watch = run.watch;
  const uint64_t limit = 4000000;
  bench.watchdog = 12000000;
  bench.write(reg::SLICE, 256);
  bench.write(reg::QUANTUM, 0xFFFFFF);
  const int other = 48;
  world.queue(other, 0x7D, 4);

  // Both queues get a weight of 16, so that neither is overdrawn before the sign ends. An
  // overdrawn MODEXP is not eligible at an expiry and would leave the sign on its segments.
  for (int q : {run.queue, other}) bench.write(reg::queue(q, reg::Q_WEIGHT), 16);

  RsaKey key = case_rsa_key(C2048, 3);
  world.run(run.queue, world.key_setup(KEY_RSA_CRT, C2048, 50, rsa_crt_blob(key, 256)), ST_OK, limit);
  Bn modulus = modulus_of_bits(bench, 2048);
  setup_modulus(world, other, C2048, 0, modulus.get());

  // A MODEXP with a 2048-bit exponent outlasts the sign's last multiplication when the two share
  // the segments, while one with a 1024-bit exponent ends about 1,300 cycles before it.
  int hits = 0;
  int round = 0;
  for (; round < 3 && hits == 0; round++) {
    Bn base = bn_random_below(bench.rng, modulus.get());
    Bn exponent = bn_from_be(bench.rng.bytes(256));
    BN_set_bit(exponent.get(), 2047);
    size_t mark = watch.size();
    world.submit(other, modexp_job(world, C2048, 0, base.get(), exponent.get(), 2048));
    const size_t modexp = wait_event(bench, watch, mark, started_for(other, kJobModexp), 200000, "the MODEXP start");

    Bn m = bn_random_below(bench.rng, key.n.get());
    Descriptor sign = world.job(OP_RSA_SIGN, C2048, bn_to_be(m.get(), 256), 256);
    sign.handle = 50;
    bench.axi.faults.push_back(FaultRange{sign.out_addr, sign.out_addr + 16, kRespSlverr, false, true});
    mark = watch.size();
    world.submit(run.queue, sign);
    const size_t start = wait_event(bench, watch, mark, started_for(run.queue, kJobRsaSign), 200000, "the sign's start");
    const int slot = watch.events()[start].slot;

    for (const Done& done : world.host.wait_all({run.queue, other}, 2, limit)) {
      world.check(done);
      expect_status(done, done.queue == run.queue ? ST_DMA_WRITE : ST_OK);
    }
    bench.axi.faults.clear();

    // the write error of the lead half and where the monitor placed it
    const size_t retire = find_event(watch, start, of_slot(EV_RETIRE, slot));
    const size_t last = find_event(watch, start, of_slot(EV_LAST_RISE, slot));
    const size_t fall = find_event(watch, last, of_slot(EV_RUN_FALL, slot));
    const size_t error = find_event(watch, last, of_slot(EV_DMA_ERROR, slot));
    const size_t done = find_event(watch, mark, of_slot(EV_RETIRE, watch.events()[modexp].slot));
    auto at = [&](size_t index) {
      return index < watch.size() ? std::to_string(watch.events()[index].cycle - watch.events()[start].cycle) : "never";
    };
    std::printf("cover_rsa_sign_write_standby: round %d, from the sign's start: last multiplication %s, run fall %s, "
                "write error %s, MODEXP retired %s\n",
                round, at(last).c_str(), at(fall).c_str(), at(error).c_str(), at(done).c_str());
    std::string states;
    for (size_t i = start; i < retire; i++) {
      const WatchEvent& event = watch.events()[i];
      if (event.kind != EV_FAULT || event.slot != slot || fault_seen(event).source != kFoundDma) continue;
      if (fault_seen(event).status != 1) continue;
      states += std::string(states.empty() ? "" : ", ") + job_state_name(fault_seen(event).state);
      if (fault_seen(event).state != kStateStandby) continue;
      hits++;
      expect(find_event(watch, i, of_slot(EV_RUN_RISE, slot)) > retire,
             "the lead half ran again after its write error was found in standby");
      break;
    }
    std::printf("cover_rsa_sign_write_standby: round %d, lead half in slot %d, write error found in %s\n", round, slot,
                states.empty() ? "no state" : states.c_str());
  }
  expect(hits > 0, "no round met the lead half of the sign in standby");

  // the key still signs once the faults are gone
  Bn m = bn_random_below(bench.rng, key.n.get());
  Descriptor clean = world.job(OP_RSA_SIGN, C2048, bn_to_be(m.get(), 256), 256);
  clean.handle = 50;
  world.submit(run.queue, clean);
  Done done = world.host.wait(run.queue, limit);
  world.check(done);
  expect_status(done, ST_OK);
  run.finish("cover_rsa_sign_write_standby");
}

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
