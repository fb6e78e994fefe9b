#include <cstdio>
#include <functional>
#include <optional>

#include "spill_check.h"
#include "support.h"
#include "traffic.h"
#include "watch.h"

namespace wdw {
namespace {

// bits 63:32 of the base are set so that SPILL_BASE_HI is used
constexpr uint64_t kSpillBase = 0x3C0000000ull;

// every resident job of a reserved set is overdrawn at the next expiry, so spills are frequent
constexpr uint32_t kSlice = 1024;
constexpr uint32_t kQuantum = 256;

enum class Kind { Modexp, RsaSign, Ecdh, X25519 };

// one job of a load with what checks its result beside the model
struct LoadJob {
  int queue;
  Kind kind;
  Descriptor desc;
  int rsa_handle;
  Bn message;
  Bn scalar;
  Point peer;
  Bytes x_scalar;
  Bytes x_u;
};

struct QueuePlan {
  int queue;
  uint8_t tenant;
  int weight;
  int quota = 1;
};

class Bed {
 public:
  Bed(Bench& bench_ref, int records, uint64_t watchdog)
      : bench(bench_ref), world(bench_ref), tracker(world, kSpillBase, records) {
    bench.watchdog = watchdog;
  }

  // boots from reset, so that the monitor sees the key drawn after the scrub
  void start(bool monitor = true, uint32_t slice = kSlice) {
    tracker.begin();
    world.start();
    tracker.poll();
    bench.write(reg::SLICE, slice);
    bench.write(reg::QUANTUM, kQuantum);
    if (!monitor) return;
    tracker.expect_present();
    expect(tracker.status() & spill::STATUS_KEY_READY, "SPILL_STATUS.KEY_READY is 0 after the boot");
  }

  void close(bool check_counters = true) {
    const uint64_t end = bench.cycle() + 20000;
    while (tracker.status() >> spill::STATUS_IN_USE_SHIFT & 0xFF) {
      if (bench.cycle() >= end) fail("SPILL_STATUS.IN_USE still set 20,000 cycles after the last completion");
      tracker.tick(64);
    }
    tracker.finish(check_counters);
  }

  void queues(const std::vector<QueuePlan>& plans) {
    for (const QueuePlan& plan : plans) {
      world.queue(plan.queue, plan.tenant, plan.quota);
      bench.write(reg::queue(plan.queue, reg::Q_WEIGHT), static_cast<uint32_t>(plan.weight));
    }
  }

  // MOD keys take their handles from 0 in steps of 8 granules, RSA_CRT keys from 48
  int modulus_key(int queue, int class_code, int bits) {
    const int handle = next_mod_handle;
    next_mod_handle += 8;
    moduli[handle] = modulus_of_bits(bench, bits);
    setup_modulus(world, queue, class_code, handle, moduli[handle].get());
    return handle;
  }

  // system keys are open to every tenant, so a queue needs no key setup of its own
  int system_key(int class_code) {
    const int handle = class_code == C256 ? 89 : 91;
    if (!moduli.count(handle)) moduli[handle] = bn_copy(curve_for_class(class_code).p.get());
    return handle;
  }

  int rsa_key(int queue, int index) {
    const int handle = next_rsa_handle;
    next_rsa_handle += key_granules(KEY_RSA_CRT, C2048);
    rsa_keys[handle] = case_rsa_key(C2048, index);
    const RsaKey& key = rsa_keys[handle];
    world.run(queue, world.key_setup(KEY_RSA_CRT, C2048, handle, rsa_crt_blob(key, 256)), ST_OK, 2000000);
    return handle;
  }

  void modexp(int queue, int class_code, int handle, int exponent_bits) {
    LoadJob job{queue, Kind::Modexp, {}, -1, {}, {}, {}, {}, {}};
    Bn base = bn_random_below(bench.rng, moduli.at(handle).get());
    Bn exponent = bn_random_below(bench.rng, bn_shifted_one(exponent_bits).get());
    BN_set_bit(exponent.get(), exponent_bits - 1);
    job.desc = modexp_job(world, class_code, handle, base.get(), exponent.get(), exponent_bits);
    load.push_back(std::move(job));
  }

  void rsa_sign(int queue, int handle) {
    LoadJob job{queue, Kind::RsaSign, {}, handle, {}, {}, {}, {}, {}};
    job.message = bn_random_below(bench.rng, rsa_keys.at(handle).n.get());
    job.desc = world.job(OP_RSA_SIGN, C2048, bn_to_be(job.message.get(), 256), 256);
    job.desc.handle = static_cast<uint16_t>(handle);
    load.push_back(std::move(job));
  }

  void ecdh(int queue) {
    LoadJob job{queue, Kind::Ecdh, {}, -1, {}, {}, {}, {}, {}};
    job.scalar = random_scalar(bench, C256);
    job.peer = random_point(bench, C256);
    job.desc = ecdh_job(world, C256, job.scalar.get(), 0, job.peer.x.get(), job.peer.y.get());
    load.push_back(std::move(job));
  }

  void x25519(int queue) {
    LoadJob job{queue, Kind::X25519, {}, -1, {}, {}, {}, {}, {}};
    job.x_scalar = bench.rng.bytes(32);
    job.x_u = bench.rng.bytes(32);
    job.x_u[31] &= 0x7F;
    job.desc = x25519_job(world, &job.x_scalar, 0, job.x_u);
    load.push_back(std::move(job));
  }

  void submit_all() {
    for (const LoadJob& job : load) tracker.submit(job.queue, job.desc);
  }

  void submit(const LoadJob& job) { tracker.submit(job.queue, job.desc); }

  // the deficit of a queue that is not backlogged stays at or below 0, and its jobs run to completion
  void disable(int queue) { bench.write(reg::queue(queue, reg::Q_CTRL), 0); }

  bool spilled(const LoadJob& job) const { return spill_count(job) > 0; }

  int spill_count(const LoadJob& job) const {
    auto found = tracker.spills_of_job.find(job.desc.cookie);
    return found == tracker.spills_of_job.end() ? 0 : found->second;
  }

  // ticks with the record checks until done holds, and fails with the case not reached after limit cycles
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& missed) {
    const uint64_t end = bench.cycle() + limit;
    while (!done()) {
      if (bench.cycle() >= end) fail(missed + " within " + std::to_string(limit) + " cycles");
      tracker.tick(1);
    }
  }

  std::vector<int> queue_list() const {
    std::vector<int> out;
    for (const LoadJob& job : load)
      if (std::find(out.begin(), out.end(), job.queue) == out.end()) out.push_back(job.queue);
    return out;
  }

  const LoadJob& job_of(const Done& done) const { return job_of(done.desc.cookie); }

  const LoadJob& job_of(uint64_t cookie) const {
    for (const LoadJob& job : load)
      if (job.desc.cookie == cookie) return job;
    fail("completion of a job that the load does not hold");
  }

  // status and output against the model, and against OpenSSL where it has the operation
  void check_ok(const Done& done) {
    world.check(done);
    expect_status(done, ST_OK);
    const LoadJob& job = job_of(done);
    switch (job.kind) {
      case Kind::RsaSign: {
        Bytes recovered = evp_rsa_public(rsa_keys.at(job.rsa_handle), world.output_of(done.desc));
        if (recovered.empty() || BN_cmp(bn_from_be(recovered).get(), job.message.get()) != 0)
          fail("RSA-2048 signature of a spilled sign does not verify with OpenSSL");
        break;
      }
      case Kind::Ecdh: expect_shared(world, done, C256, job.scalar.get(), job.peer); break;
      case Kind::X25519: {
        std::optional<Bytes> shared = evp_x25519_derive(job.x_scalar, job.x_u);
        if (!shared || *shared != world.output_of(done.desc)) fail("X25519 of a spilled job differs from OpenSSL");
        break;
      }
      case Kind::Modexp: break;
    }
  }

  // a job that must end with a failure leaves its output buffer as it was
  void check_failed(const Done& done, uint8_t status) {
    if (done.record.status != status)
      fail(std::string(opcode_name(done.desc.opcode)) + " on queue " + std::to_string(done.queue) + " ended with " +
           std::to_string(done.record.status) + ", expected " + std::to_string(status));
    if (done.desc.out_len && world.output_of(done.desc) != world.guard[done.desc.out_addr])
      fail("a job that ended with status " + std::to_string(status) + " wrote its output buffer");
  }

  // the watchdog is the one limit, so a slow run reports how many jobs were still missing
  std::vector<Done> run_all() { return tracker.wait(queue_list(), load.size(), bench.watchdog - bench.cycle() - 1); }

  // each completion is checked as it comes, so that a wrong result ends the run at once
  void run_all(const std::function<void(const Done&)>& check) {
    const std::vector<int> queues = queue_list();
    size_t count = 0;
    while (count < load.size()) {
      if (bench.cycle() >= bench.watchdog - 1)
        fail("timeout with " + std::to_string(count) + " of " + std::to_string(load.size()) + " jobs completed");
      tracker.tick(1);
      Done done;
      for (int q : queues)
        while (world.host.poll(q, done)) {
          check(done);
          count++;
        }
    }
  }

  static Bn bn_shifted_one(int bits) {
    Bn out = bn_new();
    BN_set_bit(out.get(), bits);
    return out;
  }

  Bench& bench;
  World world;
  SpillTracker tracker;
  std::vector<LoadJob> load;
  std::map<int, Bn> moduli;
  std::map<int, RsaKey> rsa_keys;
  int next_mod_handle = 0;
  int next_rsa_handle = 48;
};

// Three queues of one tenant with one C2048 MODEXP each on two whole-ring bank sets. Every
// queue has QUOTA 1, so a waiting queue has no resident job that would drive its D below 0 and
// drop its reservation before the expiry.
void c2048_churn(Bed& bed, int first_queue) {
  bed.queues({{first_queue, 0x41, 1}, {first_queue + 1, 0x41, 1}, {first_queue + 2, 0x41, 1}});
  const int handle = bed.modulus_key(first_queue, C2048, 2048);
  for (int q = first_queue; q < first_queue + 3; q++) bed.modexp(q, C2048, handle, 256);
}

void c256_queues(Bed& bed, int first_queue, int count, uint8_t tenant);

// Four queues of one tenant with one C2048 MODEXP each and QUOTA 1, enabled again after the key
// setup so that every deficit starts at 0. Two jobs fill the two whole-ring bank sets and two
// wait, and a waiting queue holds no job that could charge its deficit, so it keeps its reservation
// until the set is spilled. With one job gone, three still need the two sets and a spill follows.
void c2048_waiting(Bed& bed, int first_queue) {
  std::vector<QueuePlan> plans;
  for (int q = first_queue; q < first_queue + 4; q++) plans.push_back({q, 0x41, 1});
  bed.queues(plans);
  const int handle = bed.modulus_key(first_queue, C2048, 2048);
  bed.queues(plans);
  for (int q = first_queue; q < first_queue + 4; q++) bed.modexp(q, C2048, handle, 256);
}

// The churn with two C256 queues beside it. Three whole-ring queues alone gave no spill on the
// RTL of 829c8e3, while every load with one-segment jobs beside them did.
void mixed_churn(Bed& bed, int first_queue) {
  c2048_churn(bed, first_queue);
  c256_queues(bed, first_queue + 3, 2, 0x44);
}

// the first odd value at or below the given one with no zero residue in the 258 primes
Bn clean_modulus(Bn n) {
  BN_set_bit(n.get(), 0);
  for (;;) {
    bool clean = true;
    for (uint32_t prime : rns_primes()) clean &= bn_mod_word(n.get(), prime) != 0;
    if (clean) return n;
    BN_sub_word(n.get(), 2);
  }
}

// the top bits of a modulus as a smaller one
Bn bn_rshift_bits(const BIGNUM* value, int bits) {
  Bn out = bn_new();
  BN_rshift(out.get(), value, bits);
  return clean_modulus(std::move(out));
}

// the first odd value down from 2^2048 - 189 with no zero residue in the 258 primes
Bn fixed_modulus() {
  Bn n = bn_from_be(bytes_from_hex(std::string(512, 'f')));
  BN_sub_word(n.get(), 188);
  return clean_modulus(std::move(n));
}

// one C256 MODEXP on each of count queues, so that a reserved C2048 set can hold several
// one-segment jobs of different queues
void c256_queues(Bed& bed, int first_queue, int count, uint8_t tenant) {
  for (int q = first_queue; q < first_queue + count; q++) bed.queues({{q, tenant, 1}});
  const int handle = bed.modulus_key(first_queue, C256, 256);
  for (int q = first_queue; q < first_queue + count; q++) bed.modexp(q, C256, handle, 256);
}

// Short C256 exponentiations on the system key from queues of different tenants, several to a
// queue, so that with SLICE 256 more jobs wait than the eight one-segment bank sets hold
void system_queues(Bed& bed, int first_queue, int count, int jobs) {
  const int handle = bed.system_key(C256);
  for (int q = first_queue; q < first_queue + count; q++) bed.queues({{q, static_cast<uint8_t>(0x70 + q), 1}});
  for (int round = 0; round < jobs; round++)
    for (int q = first_queue; q < first_queue + count; q++) bed.modexp(q, C256, handle, 256);
}

void expect_spilled(const SpillTracker& tracker, const Descriptor& desc, const std::string& label) {
  auto found = tracker.spills_of_job.find(desc.cookie);
  if (found == tracker.spills_of_job.end() || found->second == 0)
    fail(label + " was never spilled, so its record was not checked");
  std::printf("%s: %d spills\n", label.c_str(), found->second);
}

std::string kind_label(const LoadJob& job) {
  switch (job.kind) {
    case Kind::Modexp: return job.desc.class_code() == C2048 ? "MODEXP C2048" : "MODEXP C256";
    case Kind::RsaSign: return "RSA_SIGN C2048";
    case Kind::Ecdh: return "ECDH P-256";
    case Kind::X25519: return "X25519";
  }
  return "";
}

bool started(const Watch& watch, int queue, int op) {
  return find_event(watch, watch.first(), started_for(queue, op)) < watch.size();
}

}  // namespace

// Every record is decrypted at its tag store and checked, and the load is built so that every
// record kind must be spilled. Queue 10 has WEIGHT 255 with QUANTUM 1,024, so a refill gives it
// four slices of a whole-ring job, and when its next job reserves a bank set, a set that holds its
// resident job has D > 0 and is not preferred. Every other queue is disabled once its job is
// resident, so its deficit stays at or below 0 and its set is preferred. Not shown: C384, C1024,
// C1536, C3072 and C4096 records, ECDSA, RSA_PUB and key-setup records, and a record whose bank
// words equal small integers, which the search of host memory leaves out.
WDW_TEST(top_spill_records) {
  Bed bed(bench, 8, 9000000);
  bed.start();
  const std::vector<QueuePlan> plans = {{10, 0x1A, 255, 2}, {11, 0x2B, 1}, {13, 0x3C, 1},
                                        {14, 0x4D, 1},      {15, 0x5E, 1}, {16, 0x5E, 1}};
  bed.queues(plans);
  const int big = bed.modulus_key(10, C2048, 2048);
  const int small = bed.modulus_key(13, C256, 256);
  const int signer = bed.rsa_key(11, 5);
  bed.queues(plans);
  bench.write(reg::QUANTUM, 1024);
  bed.tracker.program(true, 1);
  Watch watch;
  watch.begin();

  bed.modexp(10, C2048, big, 256);
  bed.modexp(13, C256, small, 256);
  bed.ecdh(14);
  bed.x25519(15);
  bed.x25519(16);
  bed.modexp(10, C2048, big, 256);
  bed.rsa_sign(11, signer);
  const LoadJob& first = bed.load[0];
  const std::vector<const LoadJob*> one_segment = {&bed.load[1], &bed.load[2], &bed.load[3], &bed.load[4]};
  const LoadJob& second = bed.load[5];
  const LoadJob& sign = bed.load[6];

  // the one-segment jobs fill the bank set that the first job leaves free
  bed.submit(first);
  bed.run_until([&] { return started(watch, 10, kJobModexp); }, 100000, "the first C2048 MODEXP did not start");
  for (const LoadJob* job : one_segment) bed.submit(*job);
  bed.run_until(
      [&] {
        return started(watch, 13, kJobModexp) && started(watch, 14, kJobEcdh) && started(watch, 15, kJobX25519) &&
               started(watch, 16, kJobX25519);
      },
      200000, "the four one-segment jobs did not all start");
  for (int q : {13, 14, 15, 16}) bed.disable(q);

  // the second job of queue 10 reserves their set and spills all four
  bed.submit(second);
  bed.run_until(
      [&] {
        for (const LoadJob* job : one_segment)
          if (!bed.spilled(*job)) return false;
        return true;
      },
      300000, "the one-segment jobs were not all spilled for the second C2048 MODEXP of queue 10");

  // both bank sets now hold jobs of queue 10, so the sign spills one of them
  const int modexp_spills = bed.spill_count(first) + bed.spill_count(second);
  bed.submit(sign);
  bed.run_until([&] { return bed.spill_count(first) + bed.spill_count(second) > modexp_spills; }, 300000,
                "no C2048 MODEXP of queue 10 was spilled for the RSA_SIGN");

  // the spilled job of queue 10 then reserves the set of the sign
  bed.run_until([&] { return started(watch, 11, kJobRsaSign); }, 300000, "the RSA_SIGN did not start");
  bed.disable(11);
  bed.run_until([&] { return bed.spilled(sign); }, 600000,
                "the RSA_SIGN was not spilled for the spilled C2048 MODEXP of queue 10");

  for (const Done& done : bed.run_all()) bed.check_ok(done);
  bed.close();

  std::map<std::string, int> kinds;
  for (const LoadJob& job : bed.load) kinds[kind_label(job)] += bed.spill_count(job);
  for (const auto& kind : kinds) {
    std::printf("%s: %d records checked\n", kind.first.c_str(), kind.second);
    if (!kind.second) fail(kind.first + " was never spilled, so no record of it was checked");
  }
}

// The same load with SPILL_CTRL.ENABLE left at 0: no transfer reaches the area and no record is
// in use. Not shown: that the cycle counts equal those of a build without the spill unit.
WDW_TEST(top_spill_disabled) {
  Bed bed(bench, 8, 5000000);
  bed.start(false);
  c2048_churn(bed, 14);
  c256_queues(bed, 17, 3, 0x3D);
  bed.tracker.program(false, 1);
  bed.submit_all();
  for (const Done& done : bed.run_all()) {
    bed.check_ok(done);
    expect(!(bed.tracker.status() >> spill::STATUS_IN_USE_SHIFT & 0xFF), "a record is in use with ENABLE at 0");
  }
  for (const Transfer& transfer : bench.axi.log)
    if (transfer.address + 16ull * transfer.beats > kSpillBase && transfer.address < kSpillBase + 8 * spill::STRIDE)
      fail("transfer at " + hex(transfer.address) + " in the spill area with ENABLE at 0");
  expect(bed.tracker.spill_starts == 0, "the spill monitor saw a spill with ENABLE at 0");
  bed.tracker.finish();
}

// SLVERR on every spill write until the first spill is abandoned. Not shown: DECERR, an error on
// a later beat than the first burst that meets it, and an abandoned spill of a split job.
WDW_TEST(top_spill_write_error) {
  Bed bed(bench, 8, 7000000);
  bed.start();
  mixed_churn(bed, 20);
  bed.tracker.program(true, 1);
  bench.axi.faults.push_back(FaultRange{kSpillBase, kSpillBase + 8 * spill::STRIDE, kRespSlverr, false, true});
  bed.submit_all();

  // the first spill is abandoned
  const uint64_t end = bench.cycle() + 1500000;
  while (bed.tracker.failed_spills == 0) {
    if (bench.cycle() >= end) fail("no spill was abandoned");
    if (!bed.tracker.stored.empty()) fail("a spill stored its tag although every write failed");
    bed.tracker.tick(1);
  }
  bench.axi.faults.clear();
  const int starts = bed.tracker.spill_starts;
  expect(bed.tracker.status() & spill::STATUS_WRITE_ERROR, "SPILL_STATUS.WRITE_ERROR is 0 after the failed spill");

  // nothing spills while WRITE_ERROR stays set
  bed.tracker.tick(12 * 1024);
  expect(bed.tracker.spill_starts == starts, "a spill started while WRITE_ERROR was set");
  expect(bed.tracker.status() & spill::STATUS_WRITE_ERROR, "WRITE_ERROR cleared itself");

  // W1C, and spills resume
  bench.write(spill::STATUS, spill::STATUS_WRITE_ERROR);
  expect(!(bed.tracker.status() & spill::STATUS_WRITE_ERROR), "WRITE_ERROR still set after its W1C");
  for (const Done& done : bed.run_all()) bed.check_ok(done);
  if (bed.tracker.stored.empty()) fail("no spill ended after WRITE_ERROR was cleared");
  bed.close();
}

// SLVERR on one beat of the first record read back. Not shown: DECERR, and an error on a
// restore of a split job.
WDW_TEST(top_spill_restore_error) {
  Bed bed(bench, 8, 7000000);
  bed.start();
  mixed_churn(bed, 24);
  bed.tracker.program(true, 1);

  uint64_t victim = 0;
  int victim_queue = -1;
  int victim_record = -1;
  bed.tracker.on_store = [&](const SpillRecord& record) {
    if (victim) return;
    victim = record.cookie;
    victim_queue = record.queue;
    victim_record = record.record;
    const uint64_t beat = kSpillBase + spill::STRIDE * record.record + 16 * bench.rng.below(record.length / 16);
    bench.axi.faults.push_back(FaultRange{beat, beat + 16, kRespSlverr, true, false});
  };
  bed.tracker.on_restore_done = [&](int record, int) {
    if (record == victim_record) bench.axi.faults.clear();
  };
  bed.submit_all();
  for (const Done& done : bed.run_all()) {
    if (done.desc.cookie == victim) bed.check_failed(done, ST_DMA_READ);
    else bed.check_ok(done);
  }
  if (!victim) fail("no job was spilled");
  expect(bed.tracker.restores_failed[victim_queue] == 1, "the restore of the faulted record did not fail");
  bed.close();
}

namespace {

enum class Tamper { Flip, Replay, SwapClass, SwapShapes };

// Two C1024 queues of one tenant beside eight C256 queues, so that one- and two-segment records
// are held together. The queues are enabled again after the key setup to zero its debt.
void shapes_load(Bed& bed, int first_queue) {
  bed.queues({{first_queue, 0x5A, 1}, {first_queue + 1, 0x5A, 1}});
  const int handle = bed.modulus_key(first_queue, C1024, 1024);
  bed.queues({{first_queue, 0x5A, 1}, {first_queue + 1, 0x5A, 1}});
  for (int round = 0; round < 2; round++)
    for (int q = first_queue; q < first_queue + 2; q++) bed.modexp(q, C1024, handle, 256);
  system_queues(bed, first_queue + 3, 8, 2);
}

void tamper_case(Bench& bench, Tamper mode, const std::string& name) {
  Bed bed(bench, mode == Tamper::Replay ? 1 : 8, mode == Tamper::Flip ? 7000000 : 3000000);
  if (mode == Tamper::Flip) {
    bed.start();
    c2048_churn(bed, 30);
    c256_queues(bed, 33, 4, 0x52);
  } else {
    bed.start(true, 256);
    if (mode == Tamper::SwapShapes) shapes_load(bed, 30);
    else system_queues(bed, 30, 11, mode == Tamper::Replay ? 4 : 2);
  }
  bed.tracker.program(true, 1);

  std::set<uint64_t> victims;
  std::map<uint64_t, int> victim_queues;
  std::map<std::pair<int, uint64_t>, Bytes> earlier;  // record and job to its first ciphertext
  bool done_tamper = false;
  bed.tracker.on_store = [&](const SpillRecord& record) {
    if (done_tamper) return;
    const uint64_t start = kSpillBase + spill::STRIDE * record.record;
    auto mark = [&](const SpillRecord& victim) {
      victims.insert(victim.cookie);
      victim_queues[victim.cookie] = victim.queue;
      done_tamper = true;
    };
    if (mode == Tamper::Flip) {
      const uint64_t bit = bench.rng.below(static_cast<uint32_t>(record.length * 8));
      bench.memory.write8(start + bit / 8, bench.memory.read8(start + bit / 8) ^ static_cast<uint8_t>(1u << (bit % 8)));
      mark(record);
      return;
    }
    if (mode == Tamper::Replay) {
      auto key = std::make_pair(record.record, record.cookie);
      auto found = earlier.find(key);
      if (found == earlier.end()) {
        earlier[key] = record.ciphertext;
        return;
      }
      bench.memory.write(start, found->second);
      std::printf("record %d of queue %d replaced by the ciphertext of its spill before\n", record.record,
                  record.queue);
      mark(record);
      return;
    }
    const int own_class = bed.job_of(record.cookie).desc.class_code();
    for (int other = 0; other < 8; other++) {
      const SpillRecord* held = bed.tracker.held(other);
      if (other == record.record || !held) continue;
      const bool same = bed.job_of(held->cookie).desc.class_code() == own_class;
      if (same != (mode == Tamper::SwapClass)) continue;
      const uint64_t other_start = kSpillBase + spill::STRIDE * other;
      Bytes mine = bench.memory.read(start, spill::STRIDE), theirs = bench.memory.read(other_start, spill::STRIDE);
      bench.memory.write(start, theirs);
      bench.memory.write(other_start, mine);
      std::printf("records %d (queue %d, %zu bytes) and %d (queue %d, %zu bytes) exchanged\n", record.record,
                  record.queue, record.length, other, held->queue, held->length);
      mark(record);
      mark(*held);
      return;
    }
  };

  bed.submit_all();
  bool integrity_seen = false;
  bed.run_all([&](const Done& done) {
    if (victims.count(done.desc.cookie)) {
      bed.check_failed(done, kStatusContextInvalid);
      integrity_seen |= (bed.tracker.status() & spill::STATUS_INTEGRITY) != 0;
    } else {
      bed.check_ok(done);
    }
  });
  if (!done_tamper)
    fail(mode == Tamper::Replay ? "no job was spilled twice into one record, so no replay was made"
         : mode == Tamper::SwapClass ? "no two records of one class were held at once, so none was exchanged"
         : mode == Tamper::SwapShapes ? "no two records of different shapes were held at once, so none was exchanged"
                                      : "no job was spilled");
  expect(integrity_seen, "SPILL_STATUS.INTEGRITY was 0 after the failed restore");
  for (const auto& victim : victim_queues)
    if (bed.tracker.restores_failed[victim.second] < 1)
      fail("no failed restore was reported for queue " + std::to_string(victim.second));

  // the tracker checked every later record for cleared banks, so at least one must have come
  if (mode != Tamper::Flip) {
    uint64_t failed_end = 0;
    for (const SpillEvent& event : spill_events())
      if (event.kind == SC_RESTORE_DONE && event.words[1] == kStatusContextInvalid) failed_end = event.cycle;
    size_t later = 0;
    for (const SpillRecord& record : bed.tracker.stored)
      later += record.store_cycle > failed_end && !victims.count(record.cookie);
    std::printf("%zu records of other jobs stored after the last failed restore at cycle %llu\n", later,
                static_cast<unsigned long long>(failed_end));
    if (!later) fail("no other job was spilled after the failed restores, so no bank of a third job was checked");
  }
  bench.write(spill::STATUS, spill::STATUS_INTEGRITY);
  expect(!(bed.tracker.status() & spill::STATUS_INTEGRITY), "INTEGRITY still set after its W1C");
  bed.close();
  print_cycles(bench, name);
}

}  // namespace

// Not shown: a change in the last beat alone, which the flip reaches only by chance.
WDW_TEST(top_spill_tamper_flip) { tamper_case(bench, Tamper::Flip, "top_spill_tamper_flip"); }
// With RECORDS 1, so that a job spilled twice uses the same record. Not shown: a replay under
// another record number.
WDW_TEST(top_spill_tamper_replay) { tamper_case(bench, Tamper::Replay, "top_spill_tamper_replay"); }
// Two C256 MODEXP records exchanged, and a C256 and a C1024 record. Not shown: records of one
// shape and different lengths, such as MODEXP and ECDH.
WDW_TEST(top_spill_tamper_swap) { tamper_case(bench, Tamper::SwapClass, "top_spill_tamper_swap"); }
WDW_TEST(top_spill_tamper_swap_shapes) { tamper_case(bench, Tamper::SwapShapes, "top_spill_tamper_swap_shapes"); }

// A queue abort aimed at the first spilled job, then one written as the next spill request is taken. Not shown: an abort
// that meets a restore, and which of ABORTED or a restore failure is reported when both apply.
WDW_TEST(top_spill_abort) {
  Bed bed(bench, 8, 7000000);
  bed.start();
  c2048_waiting(bed, 40);
  bed.tracker.program(true, 1);

  // the queue of the first spilled job
  int aborted_queue = -1, aborted_record = -1;
  uint64_t abort_cycle = 0;
  bed.tracker.on_store = [&](const SpillRecord& record) {
    if (aborted_record >= 0) return;
    aborted_queue = record.queue;
    aborted_record = record.record;
    bench.write(reg::queue(aborted_queue, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
    abort_cycle = bench.cycle();
  };

  // the queue of the next job whose spill request is taken
  int mid_queue = -1;
  uint64_t mid_cycle = 0;
  bed.tracker.on_spill_request = [&](int queue) {
    if (aborted_record < 0 || mid_queue >= 0 || queue == aborted_queue) return;
    mid_queue = queue;
    bench.write(reg::queue(queue, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
    mid_cycle = bench.cycle();
  };

  bed.submit_all();
  int aborted = 0;
  for (const Done& done : bed.run_all()) {
    if (done.record.status == ST_ABORTED && (done.queue == aborted_queue || done.queue == mid_queue)) {
      aborted++;
      bed.check_failed(done, ST_ABORTED);
    } else {
      bed.check_ok(done);
    }
  }
  if (aborted_record < 0) fail("no job was spilled, so no spilled job was aborted");
  std::printf("aborts of queue %d at cycle %llu and of queue %d at cycle %llu, %d jobs ended ABORTED\n", aborted_queue,
              static_cast<unsigned long long>(abort_cycle), mid_queue, static_cast<unsigned long long>(mid_cycle),
              aborted);
  if (aborted < 1) fail("the spilled job did not end ABORTED");

  // the spilled job is never read back
  for (const SpillEvent& event : spill_events())
    if (event.kind == SC_RESTORE_REQ && event.record == aborted_record && event.cycle > abort_cycle + 200) {
      const SpillRecord* held = nullptr;
      for (const SpillRecord& record : bed.tracker.stored)
        if (record.record == aborted_record && record.store_cycle > abort_cycle) held = &record;
      if (!held) fail("record " + std::to_string(aborted_record) + " of the aborted job was restored");
    }
  bed.close(false);
  if (mid_queue < 0) fail("no second spill request came, so no abort met a spill in progress");
  if (aborted < 2) fail("the job aborted in mid-spill did not end ABORTED");
}

// ENABLE is cleared after every slice expiry at which no record is in use, so that a spill decided
// at that expiry meets the clear. Once IN_USE reads 0 the area moves to the other of two, and no
// spill transfer may come until ENABLE is set again. Not shown: a clear while another record is held.
WDW_TEST(top_spill_enable_clear) {
  Bed bed(bench, 8, 3000000);
  bed.start(true, 256);
  system_queues(bed, 40, 11, 2);
  bed.tracker.program(true, 1);
  const uint64_t areas[2] = {kSpillBase, kSpillBase + 8 * spill::STRIDE};
  bed.world.claim(areas[1], 8 * spill::STRIDE, bed.world.host.system_requester);
  Watch watch;
  watch.begin();
  bed.submit_all();

  const std::vector<int> queues = bed.queue_list();
  std::vector<Done> finished;
  auto step = [&](uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      if (bench.cycle() >= bench.watchdog - 1)
        fail("timeout with " + std::to_string(finished.size()) + " of " + std::to_string(bed.load.size()) +
             " jobs completed");
      bed.tracker.tick(1);
      Done done;
      for (int q : queues)
        while (bed.world.host.poll(q, done)) finished.push_back(done);
    }
  };
  auto spill_transfer = [&](size_t from) -> const Transfer* {
    for (size_t i = from; i < bench.axi.log.size(); i++) {
      const Transfer& transfer = bench.axi.log[i];
      for (uint64_t area : areas)
        if (transfer.address >= area && transfer.address < area + 8 * spill::STRIDE) return &transfer;
    }
    return nullptr;
  };

  int current = 0, clears = 0, met = 0;
  std::vector<std::pair<uint64_t, int>> moves = {{0, 0}};  // cycle of each SPILL_BASE move and the area it chose
  size_t seen = watch.size();
  while (finished.size() < bed.load.size()) {
    step(1);
    bool expiry = false;
    for (; seen < watch.size(); seen++) expiry |= watch.events()[seen].kind == EV_EXPIRY;
    if (!expiry || bed.tracker.in_use_count()) continue;

    // past the charges of the expiry, so that its spill decision has been made
    const uint64_t expired = bench.cycle();
    step(24);
    const uint64_t cleared = bench.cycle();
    const int starts = bed.tracker.spill_starts;
    bench.write(spill::CTRL, spill::ctrl_value(false, 1, 8));
    while (bed.tracker.status() & spill::STATUS_IN_USE) step(64);
    const uint64_t idle = bench.cycle();
    const size_t logged = bench.axi.log.size();
    clears++;

    // the old area is released, and nothing may reach either area while ENABLE is 0
    current ^= 1;
    uint8_t resp = 0;
    bench.write(spill::BASE_LO, static_cast<uint32_t>(areas[current]), &resp);
    expect(resp == kRespOkay, "SPILL_BASE_LO write answered " + std::to_string(resp) + " after IN_USE read 0");
    bench.write(spill::BASE_HI, static_cast<uint32_t>(areas[current] >> 32), &resp);
    expect(resp == kRespOkay, "SPILL_BASE_HI write answered " + std::to_string(resp) + " after IN_USE read 0");
    bed.tracker.base = areas[current];
    moves.push_back({bench.cycle(), current});
    step(2000);
    if (const Transfer* transfer = spill_transfer(logged))
      fail(std::string(transfer->write ? "spill write" : "restore read") + " of " + std::to_string(transfer->beats) +
           " beats at " + hex(transfer->address) + " in cycle " + std::to_string(transfer->cycle) +
           ", after SPILL_STATUS.IN_USE read 0 in cycle " + std::to_string(idle) + " with ENABLE cleared in cycle " +
           std::to_string(cleared) + " after the slice expiry of cycle " + std::to_string(expired));
    met += bed.tracker.spill_starts > starts;
    bench.write(spill::CTRL, spill::ctrl_value(true, 1, 8));
    seen = watch.size();
  }
  for (const Done& done : finished) bed.check_ok(done);

  // nothing reaches an area once it has been released
  for (size_t i = 0; i < bench.axi.log.size(); i++) {
    const Transfer& transfer = bench.axi.log[i];
    int chosen = 0;
    for (const auto& move : moves)
      if (move.first <= transfer.cycle) chosen = move.second;
    const uint64_t released = areas[chosen ^ 1];
    if (transfer.address >= released && transfer.address < released + 8 * spill::STRIDE)
      fail(std::string(transfer.write ? "write" : "read") + " at " + hex(transfer.address) + " in cycle " +
           std::to_string(transfer.cycle) + ", in a spill area released before that cycle");
  }
  std::printf("%d clears of ENABLE, %d met a decided spill, %zu records stored\n", clears, met,
              bed.tracker.stored.size());
  if (!met) fail("no spill was decided at an expiry just before a clear of ENABLE");
  bed.close();
  print_cycles(bench, "top_spill_enable_clear");
}

namespace {

// the parts of a one-section plaintext in which two records differ, as offsets of 16-byte context
// and operand words and of 8-byte bank words
std::string record_difference(const Bytes& before, const Bytes& after) {
  if (before.size() != after.size())
    return "lengths " + std::to_string(before.size()) + " and " + std::to_string(after.size());
  std::map<std::string, std::vector<size_t>> words;
  for (size_t i = 0; i < before.size(); i++) {
    if (before[i] == after[i]) continue;
    std::string part = "bank word";
    size_t word = (i - spill::FIXED_BYTES) / 8;
    if (i < spill::CONTEXT_BYTES) part = "context word", word = i / 16;
    else if (i < spill::CONTEXT_BYTES + spill::OPERAND_BYTES) part = "operand beat", word = (i - spill::CONTEXT_BYTES) / 16;
    else if (i < spill::FIXED_BYTES) part = "operand status", word = 0;
    std::vector<size_t>& list = words[part];
    if (list.empty() || list.back() != word) list.push_back(word);
  }
  std::string out;
  for (const auto& part : words) {
    const size_t count = part.second.size();
    out += (out.empty() ? "" : ", ") + std::to_string(count) + " " + part.first + (count > 1 ? "s" : "") +
           ", the first at " + std::to_string(part.second.front());
  }
  return out;
}

}  // namespace

// The same load before and after a reset, up to its first stored tag. A record holds the job's
// buffer addresses (context word 1), which the harness draws from the generator that also gives
// the entropy words, so the generator is copied once the key is drawn and put back at the same
// point after the reset. The first record then holds the same context under a new key and the
// same IV. Not shown: WRITE_ERROR and INTEGRITY set before the reset, and a reset during a restore.
WDW_TEST(top_spill_reset) {
  fixed_timing(bench);
  Bytes first_plain, first_cipher, first_key;
  Rng after_key;

  auto first_spill = [&](Bed& bed, Bytes& plain, Bytes& cipher, bool replay) {
    bed.start();
    if (replay) bench.rng = after_key;
    else after_key = bench.rng;
    const std::vector<QueuePlan> plans = {{60, 0x61, 1}, {61, 0x61, 1}, {62, 0x61, 1}, {63, 0x62, 1}};
    bed.queues(plans);
    Bn modulus = fixed_modulus();
    bed.moduli[0] = bn_copy(modulus.get());
    setup_modulus(bed.world, 60, C2048, 0, modulus.get());
    Bn small = bn_rshift_bits(modulus.get(), 1792);
    bed.moduli[8] = bn_copy(small.get());
    setup_modulus(bed.world, 63, C256, 8, small.get());
    bed.queues(plans);
    bed.tracker.program(true, 1);
    for (int q : {60, 61, 62}) {
      Bn base = bn_word(0x1234567u + static_cast<uint32_t>(q));
      Bn exponent = bn_from_be(bytes_from_hex(std::string(64, 'a')));
      bed.tracker.submit(q, modexp_job(bed.world, C2048, 0, base.get(), exponent.get(), 256));
    }
    Bn exponent = bn_from_be(bytes_from_hex(std::string(64, 'a')));
    bed.tracker.submit(63, modexp_job(bed.world, C256, 8, bn_word(0x765).get(), exponent.get(), 256));
    const uint64_t end = bench.cycle() + 1500000;
    while (bed.tracker.stored.empty()) {
      if (bench.cycle() >= end) fail("no spill ended");
      bed.tracker.tick(1);
    }
    const SpillRecord& record = bed.tracker.stored.front();
    std::printf("first record: queue %d, record %d, IV %llu, tag stored at cycle %llu\n", record.queue, record.record,
                static_cast<unsigned long long>(record.iv), static_cast<unsigned long long>(record.store_cycle));
    plain = record.plaintext;
    cipher = record.ciphertext;
    expect(bed.tracker.status() >> spill::STATUS_IN_USE_SHIFT & 0xFF, "no record in use after a stored tag");
  };

  {
    Bed bed(bench, 8, 4000000);
    first_spill(bed, first_plain, first_cipher, false);
    first_key = bed.tracker.key;
    bed.tracker.finish(false);
  }
  // the transfers before the reset were checked against the buffers of that world
  bench.axi.log.clear();
  {
    Bed bed(bench, 8, 4000000);
    bed.tracker.begin();
    bench.reset(8);
    bench.wait_until([&] { return !(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING); }, 400000, "scrub to finish");
    const uint32_t status = bench.read(spill::STATUS);
    if (status & (spill::STATUS_WRITE_ERROR | spill::STATUS_INTEGRITY | 0xFF00u))
      fail("SPILL_STATUS reads " + hex(status) + " after reset");
    Bytes plain, cipher;
    first_spill(bed, plain, cipher, true);
    if (bed.tracker.key == first_key) fail("the same spill key was drawn after the reset");
    if (plain != first_plain)
      fail("the first record after the reset holds another context, so the load was not deterministic (" +
           record_difference(first_plain, plain) + ")");
    if (cipher == first_cipher) fail("the same context gave the same ciphertext after the reset");
    bed.tracker.finish(false);
  }
}

// SYS_RID changed after the first stored tag. Not shown: a change during a spill or restore.
WDW_TEST(top_spill_sys_rid) {
  Bed bed(bench, 8, 7000000);
  bed.start();
  mixed_churn(bed, 4);
  bed.tracker.program(true, 1);
  uint64_t changed = 0;
  bed.tracker.on_store = [&](const SpillRecord&) {
    if (changed) return;
    bed.tracker.set_sys_rid(0xABC1);
    changed = bench.cycle();
  };
  bed.submit_all();
  for (const Done& done : bed.run_all()) bed.check_ok(done);
  int spills_after = 0, restores_after = 0;
  for (const SpillEvent& event : spill_events()) {
    spills_after += event.kind == SC_SPILL_START && event.cycle > changed;
    restores_after += event.kind == SC_RESTORE_REQ && event.cycle > changed;
  }
  if (!changed || !spills_after || !restores_after)
    fail("no spill and restore came after the SYS_RID change, so the new value was not seen on AxUSER");
  bed.close();
}

}  // namespace wdw
