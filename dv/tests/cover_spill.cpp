#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "spill.h"
#include "support.h"
#include "traffic.h"
#include "watch.h"

namespace wdw {
namespace {

constexpr uint64_t kArea = 0x2C0000000ull;
constexpr uint32_t kQuantum = 256;

struct QueuedJob {
  int queue;
  Descriptor desc;
};

// An engine booted from reset with the spill tracker on, and a load whose jobs are checked against
// the model as they complete. The queues of a load are enabled just before it is submitted, so that
// the debt of earlier key setups does not hold them back.
class SpillBench {
 public:
  SpillBench(Bench& bench_ref, uint32_t slice, int records = 8)
      : bench(bench_ref), world(bench_ref), tracker(world, kArea, records) {
    tracker.begin();
    world.start();
    tracker.poll();
    bench.write(reg::SLICE, slice);
    bench.write(reg::QUANTUM, kQuantum);
    expect(tracker.status() & spill::STATUS_KEY_READY, "SPILL_STATUS.KEY_READY is 0 after the boot");
  }

  // A register access ticks the bench through the tracker, so that no spill event is handled after
  // the transfers that follow it, which the record checks would miss.
  void write(uint16_t address, uint32_t data) {
    bench.start_write(address, data, false);
    while (bench.lite.busy()) tracker.tick(1);
    bench.finish_write();
  }

  uint32_t status() {
    bench.start_read(spill::STATUS, false);
    while (bench.lite.busy()) tracker.tick(1);
    return bench.finish_read();
  }

  int mod_key(int queue, uint8_t tenant, int class_code, const BIGNUM* modulus) {
    world.queue(queue, tenant, 1);
    const int handle = next_handle;
    next_handle += key_granules(KEY_MOD, class_code);
    setup_modulus(world, queue, class_code, handle, modulus);
    return handle;
  }

  void add(int queue, uint8_t tenant, const Descriptor& desc) {
    tenants[queue] = tenant;
    load.push_back({queue, desc});
  }

  // short C256 exponentiations on the system key beside the load, so that one-segment jobs wait too
  void add_system_modexp(int queue, uint8_t tenant, int count) {
    for (int i = 0; i < count; i++) {
      Bn base = bn_random_below(bench.rng, curve_for_class(C256).p.get());
      Bn exponent = random_exponent(256);
      add(queue, tenant, modexp_job(world, C256, kSystemC256, base.get(), exponent.get(), 256));
    }
  }

  Bn random_exponent(int bits) {
    Bytes secret = bench.rng.bytes(static_cast<size_t>(bits / 8));
    secret[0] |= 0x80;
    return bn_from_be(secret);
  }

  // eleven queues of tenants of their own with two C256 exponentiations each, QUOTA 2, spill enabled
  void c256_load() {
    for (int q = 0; q < 11; q++) add_system_modexp(q, static_cast<uint8_t>(0x20 + q), 2);
    tracker.program(true, 1);
    submit(2);
  }

  void submit(int quota = 1) {
    for (const auto& queue : tenants) world.queue(queue.first, queue.second, quota);
    for (const QueuedJob& job : load) tracker.submit(job.queue, job.desc);
    submitted += load.size();
    load.clear();
  }

  // One cycle, and the completions it brought checked against the model. A job of an aborted
  // queue may also end ABORTED, with its output buffer untouched.
  void step() {
    tracker.tick(1);
    Done done;
    for (const auto& queue : tenants)
      while (world.host.poll(queue.first, done)) {
        if (aborted.count(done.queue) && done.record.status == ST_ABORTED) {
          if (done.desc.out_len && world.output_of(done.desc) != world.guard[done.desc.out_addr])
            fail("an aborted job of queue " + std::to_string(done.queue) + " wrote its output buffer");
        } else {
          world.check(done);
        }
        finished.push_back(done);
      }
  }

  void run(const std::function<void()>& each_cycle = nullptr) {
    while (finished.size() < submitted) {
      if (bench.cycle() >= bench.watchdog - 1)
        fail("timeout with " + std::to_string(finished.size()) + " of " + std::to_string(submitted) +
             " jobs completed");
      step();
      if (each_cycle) each_cycle();
    }
  }

  void close(bool check_counters = true) {
    const uint64_t end = bench.cycle() + 20000;
    while (status() & spill::STATUS_IN_USE) {
      if (bench.cycle() >= end) fail("SPILL_STATUS.IN_USE still set 20,000 cycles after the last completion");
      tracker.tick(64);
    }
    tracker.finish(check_counters);
  }

  // spills whose tag was stored, by operation and class of the job
  void print_spills(const std::string& test) const {
    std::map<std::string, int> kinds;
    for (const SpillRecord& record : tracker.stored)
      for (const Done& done : finished)
        if (done.desc.cookie == record.cookie)
          kinds[std::string(opcode_name(done.desc.opcode)) + " class " + std::to_string(done.desc.class_code())]++;
    for (const auto& kind : kinds) std::printf("%s: %s spilled %d times\n", test.c_str(), kind.first.c_str(), kind.second);
    if (tracker.stored.empty()) fail("no job was spilled");
  }

  static constexpr int kSystemC256 = 89;
  static constexpr int kSystemC384 = 91;

  Bench& bench;
  World world;
  SpillTracker tracker;
  std::vector<QueuedJob> load;
  std::map<int, uint8_t> tenants;
  std::vector<Done> finished;
  std::set<int> aborted;
  size_t submitted = 0;
  int next_handle = 0;
};

// Three whole-ring or five two-segment jobs of one tenant, one to a queue with QUOTA 1, beside two
// C256 queues of another tenant, so that a job always waits for a bank set that residents hold.
void large_case(Bench& bench, int class_code, bool rsa_pub, const std::string& name) {
  bench.watchdog = 6000000;
  SpillBench spill(bench, 1024);
  const uint8_t owner = 0x6A;
  const int queues = class_code == C1024 || class_code == C1536 ? 5 : 3;
  const int bits = class_info(class_code).bytes * 8;
  Bn modulus = modulus_of_bits(bench, bits);
  const int handle = spill.mod_key(50, owner, class_code, modulus.get());
  for (int q = 50; q < 50 + queues; q++) {
    Bn base = bn_random_below(bench.rng, modulus.get());
    Bn exponent = spill.random_exponent(128);
    spill.add(q, owner, modexp_job(spill.world, class_code, handle, base.get(), exponent.get(), 128));
  }

  // RSA_PUB with a 64-bit exponent, and a key setup of the class that runs beside the load
  if (rsa_pub) {
    Bn n = modulus_of_bits(bench, bits);
    Bn e = spill.random_exponent(64);
    BN_set_bit(e.get(), 0);
    const int pub = spill.next_handle;
    spill.next_handle += key_granules(KEY_RSA_PUB, class_code);
    const Bytes blob = concat({bn_to_be(n.get(), bits / 8), bn_to_be(e.get(), 8)});
    spill.world.run(50, spill.world.key_setup(KEY_RSA_PUB, class_code, pub, blob), ST_OK, 2000000);
    for (int i = 0; i < 2; i++) {
      Bn x = bn_random_below(bench.rng, n.get());
      Descriptor desc = spill.world.job(OP_RSA_PUB, class_code, bn_to_be(x.get(), bits / 8), bits / 8);
      desc.handle = static_cast<uint16_t>(pub);
      spill.add(50 + queues + i, owner, desc);
    }
  }
  Bn other = modulus_of_bits(bench, bits);
  spill.add(50 + queues + 2, owner,
            spill.world.key_setup(KEY_MOD, class_code, spill.next_handle, bn_to_be(other.get(), bits / 8)));
  spill.add_system_modexp(58, 0x6B, 2);
  spill.add_system_modexp(59, 0x6C, 2);

  spill.tracker.program(true, 1);
  spill.submit();
  spill.run();
  spill.close();
  spill.print_spills(name);
  print_cycles(bench, name);
}

bool restoring(const SpillTracker& tracker) {
  int ended = 0;
  for (const auto& queue : tracker.restores_ok) ended += queue.second;
  for (const auto& queue : tracker.restores_failed) ended += queue.second;
  return tracker.restore_requests > ended;
}

}  // namespace

// One-segment jobs of every curve operation on ten queues of their own tenants, two jobs more
// than the eight bank sets hold, at SLICE 256.
WDW_TEST(cover_spill_curves) {
  bench.watchdog = 6000000;
  SpillBench spill(bench, 256);
  int queue = 20;
  auto next = [&] {
    const int q = queue++;
    return std::make_pair(q, static_cast<uint8_t>(0x30 + q));
  };
  for (int class_code : {C384, C256}) {
    const size_t b = class_info(class_code).bytes;
    auto [sign_queue, sign_tenant] = next();
    Bn d = random_scalar(bench, class_code), nonce = random_scalar(bench, class_code);
    spill.add(sign_queue, sign_tenant,
              ecdsa_sign_job(spill.world, class_code, 0, bench.rng.bytes(b), nonce.get(), d.get()));

    auto [verify_queue, verify_tenant] = next();
    Point key = random_point(bench, class_code);
    Bn r = random_scalar(bench, class_code), s = random_scalar(bench, class_code);
    spill.add(verify_queue, verify_tenant,
              ecdsa_verify_job(spill.world, class_code, bench.rng.bytes(b), bn_to_be(r.get(), b),
                               bn_to_be(s.get(), b), key.x.get(), key.y.get()));

    auto [ecdh_queue, ecdh_tenant] = next();
    Bn scalar = random_scalar(bench, class_code);
    Point peer = random_point(bench, class_code);
    spill.add(ecdh_queue, ecdh_tenant, ecdh_job(spill.world, class_code, scalar.get(), 0, peer.x.get(), peer.y.get()));

    auto [modexp_queue, modexp_tenant] = next();
    const int handle = class_code == C256 ? SpillBench::kSystemC256 : SpillBench::kSystemC384;
    Bn base = bn_random_below(bench.rng, curve_for_class(class_code).p.get());
    Bn exponent = spill.random_exponent(static_cast<int>(b * 8));
    spill.add(modexp_queue, modexp_tenant,
              modexp_job(spill.world, class_code, handle, base.get(), exponent.get(), static_cast<int>(b * 8)));
  }
  for (int i = 0; i < 2; i++) {
    auto [x_queue, x_tenant] = next();
    Bytes x_scalar = bench.rng.bytes(32), u = bench.rng.bytes(32);
    u[31] &= 0x7F;
    spill.add(x_queue, x_tenant, x25519_job(spill.world, &x_scalar, 0, u));
  }

  spill.tracker.program(true, 1);
  spill.submit();
  spill.run();
  spill.close();
  spill.print_spills("cover_spill_curves");
  print_cycles(bench, "cover_spill_curves");
}

WDW_TEST(cover_spill_c1024) { large_case(bench, C1024, false, "cover_spill_c1024"); }
WDW_TEST(cover_spill_c1536) { large_case(bench, C1536, false, "cover_spill_c1536"); }
WDW_TEST(cover_spill_c2048) { large_case(bench, C2048, true, "cover_spill_c2048"); }
WDW_TEST(cover_spill_c3072) { large_case(bench, C3072, true, "cover_spill_c3072"); }
WDW_TEST(cover_spill_c4096) { large_case(bench, C4096, true, "cover_spill_c4096"); }

// SPILL_CTRL.ENABLE is cleared and set again at random times under a C256 load that spills often,
// without waiting for IN_USE, so that the changes meet held records, spills and restores.
WDW_TEST(cover_spill_enable_toggle) {
  bench.watchdog = 4000000;
  SpillBench spill(bench, 256);
  spill.c256_load();

  bool enabled = true;
  uint64_t change = bench.cycle() + 2000;
  std::map<std::string, int> met;
  spill.run([&] {
    if (bench.cycle() < change) return;
    const int in_use = spill.tracker.in_use_count(), held = spill.tracker.held_count();
    met[std::string(enabled ? "clear" : "set") + (in_use == 0 ? " idle" : in_use > held ? " in transfer" : " held")]++;
    enabled = !enabled;
    spill.write(spill::CTRL, spill::ctrl_value(enabled, 1, 8));
    change = bench.cycle() + 200 + bench.rng.below(enabled ? 6000 : 2000);
  });
  if (!enabled) spill.write(spill::CTRL, spill::ctrl_value(true, 1, 8));
  for (const auto& kind : met) std::printf("ENABLE %s: %d\n", kind.first.c_str(), kind.second);
  spill.close();
  spill.print_spills("cover_spill_enable_toggle");
  if (!met.count("clear in transfer") && !met.count("clear held")) fail("no clear of ENABLE met a record in use");
  print_cycles(bench, "cover_spill_enable_toggle");
}

// A queue abort of a spilled job, one that meets a spill in transfer and one that meets a restore in
// transfer, each on a queue of its own. Not shown: which of ABORTED or a failed restore is
// reported when both apply.
WDW_TEST(cover_spill_aborts) {
  bench.watchdog = 4000000;
  SpillBench spill(bench, 256);
  spill.c256_load();

  // the events that the aborts are aimed at, taken from the tracker and written in the main loop
  std::map<int, int> holder;  // record to queue
  int pending = -1;
  const char* pending_what = "";
  std::vector<std::string> met;
  spill.tracker.on_store = [&](const SpillRecord& record) {
    holder[record.record] = record.queue;
    if (met.empty() && pending < 0 && !spill.aborted.count(record.queue)) {
      pending = record.queue;
      pending_what = "a spilled job";
    }
  };
  spill.tracker.on_spill_request = [&](int queue) {
    if (met.size() == 1 && pending < 0 && !spill.aborted.count(queue)) {
      pending = queue;
      pending_what = "a spill in transfer";
    }
  };
  size_t seen = spill_events().size();
  spill.run([&] {
    for (; seen < spill_events().size(); seen++) {
      const SpillEvent& event = spill_events()[seen];
      if (event.kind == SC_RESTORE_REQ && met.size() == 2 && pending < 0 && holder.count(event.record) &&
          !spill.aborted.count(holder[event.record])) {
        pending = holder[event.record];
        pending_what = "a restore in transfer";
      }
    }
    if (pending < 0) return;
    spill.write(reg::queue(pending, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
    std::printf("abort of queue %d at cycle %llu, aimed at %s\n", pending, static_cast<unsigned long long>(bench.cycle()),
                pending_what);
    spill.aborted.insert(pending);
    met.push_back(pending_what);
    pending = -1;
  });
  int ended_aborted = 0;
  for (const Done& done : spill.finished) ended_aborted += done.record.status == ST_ABORTED;
  std::printf("%zu aborts, %d jobs ended ABORTED\n", met.size(), ended_aborted);
  spill.close(false);
  spill.print_spills("cover_spill_aborts");
  if (met.size() < 3) fail("only " + std::to_string(met.size()) + " of the three aborts found their event");
  print_cycles(bench, "cover_spill_aborts");
}

// Reset in the middle of a restore with INTEGRITY set, then in the middle of a spill. After each the
// status reads 0 with a new key, and a load after the last reset spills and completes correctly.
WDW_TEST(cover_spill_reset_transfers) {
  bench.watchdog = 6000000;
  Bytes keys[3];
  auto after_reset = [&](SpillBench& spill, int index) {
    keys[index] = spill.tracker.key;
    for (int earlier = 0; earlier < index; earlier++)
      if (keys[earlier] == keys[index]) fail("the spill key drawn after reset " + std::to_string(index) + " is an earlier one");
    const uint32_t status = spill.status();
    if (status & (spill::STATUS_IN_USE | spill::STATUS_WRITE_ERROR | spill::STATUS_INTEGRITY))
      fail("SPILL_STATUS reads " + hex(status) + " after reset " + std::to_string(index));
  };

  // a tampered record fails its restore and sets INTEGRITY, and the next restore meets the reset
  {
    SpillBench spill(bench, 256);
    after_reset(spill, 0);
    spill.c256_load();
    bool flipped = false;
    spill.tracker.on_store = [&](const SpillRecord& record) {
      if (flipped) return;
      const uint64_t at = kArea + spill::STRIDE * record.record + bench.rng.below(static_cast<uint32_t>(record.length));
      bench.memory.write8(at, bench.memory.read8(at) ^ 0x10);
      flipped = true;
    };
    const uint64_t end = bench.cycle() + 2000000;
    while (spill.tracker.restores_failed.empty() || !restoring(spill.tracker)) {
      if (bench.cycle() >= end) fail("no restore came after the failed one");
      spill.tracker.tick(1);
    }
    expect(spill.status() & spill::STATUS_INTEGRITY, "SPILL_STATUS.INTEGRITY is 0 after the failed restore");
    std::printf("reset at cycle %llu with INTEGRITY set and a restore under way\n",
                static_cast<unsigned long long>(bench.cycle()));
    spill.tracker.finish(false);
  }
  bench.axi.log.clear();

  // the first spill start after the scrub meets the reset
  {
    SpillBench spill(bench, 256);
    after_reset(spill, 1);
    spill.c256_load();
    const uint64_t end = bench.cycle() + 2000000;
    while (spill.tracker.spill_starts == 0) {
      if (bench.cycle() >= end) fail("no spill started");
      spill.tracker.tick(1);
    }
    spill.tracker.tick(200);
    std::printf("reset at cycle %llu with a spill under way\n", static_cast<unsigned long long>(bench.cycle()));
    spill.tracker.finish(false);
  }
  bench.axi.log.clear();

  SpillBench spill(bench, 256);
  after_reset(spill, 2);
  spill.c256_load();
  spill.run();
  spill.close();
  spill.print_spills("cover_spill_reset_transfers");
  print_cycles(bench, "cover_spill_reset_transfers");
}

}  // namespace wdw
