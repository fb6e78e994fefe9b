#include "traffic.h"

#include <cstdio>

#include "spill.h"
#include "watch.h"

#include "Vwdw_top.h"

namespace wdw {
namespace {

constexpr int kExponentBits = 64;

Bn exponent64(Bench& bench) {
  Bn out = bn_word(bench.rng.next() | (1ull << 63));
  return out;
}

// a tenant with its own queue and C2048 modulus
struct Tenant {
  int queue;
  uint8_t id;
  int handle;
  Bn modulus;
};

Tenant add_tenant(World& world, int queue, uint8_t id, int handle, int quota = 4, int class_code = C2048) {
  world.queue(queue, id, quota);
  Tenant tenant{queue, id, handle, modulus_of_bits(world.bench, class_info(class_code).bits)};
  const size_t b = class_info(class_code).bytes;
  world.submit(queue, world.key_setup(KEY_MOD, class_code, handle, bn_to_be(tenant.modulus.get(), b)));
  return tenant;
}

// key setups of different tenants run side by side
void finish_setups(World& world, std::initializer_list<const Tenant*> tenants) {
  for (const Tenant* tenant : tenants) expect_status(world.finish(tenant->queue, 1500000), ST_OK);
}

// C2048 tenants on consecutive queues and IDs, their keys set up, then the slice
std::vector<Tenant> start_tenants(World& world, int first_queue, uint8_t first_id, int count, uint32_t slice) {
  world.start();
  std::vector<Tenant> tenants;
  for (int i = 0; i < count; i++)
    tenants.push_back(add_tenant(world, first_queue + i, static_cast<uint8_t>(first_id + i), 7 * i));
  for (const Tenant& tenant : tenants) expect_status(world.finish(tenant.queue, 1500000), ST_OK);
  world.bench.write(reg::SLICE, slice);
  return tenants;
}

Descriptor tenant_job(World& world, const Tenant& tenant, int class_code = C2048) {
  Bn base = bn_random_below(world.bench.rng, tenant.modulus.get());
  Bn exponent = exponent64(world.bench);
  return modexp_job(world, class_code, tenant.handle, base.get(), exponent.get(), kExponentBits);
}

bool read_seen(const Bench& bench, uint64_t address, size_t from = 0, uint64_t* cycle = nullptr) {
  for (size_t i = from; i < bench.axi.log.size(); i++) {
    const Transfer& transfer = bench.axi.log[i];
    if (!transfer.write && transfer.address <= address && address < transfer.address + 16ull * transfer.beats) {
      if (cycle) *cycle = transfer.cycle;
      return true;
    }
  }
  return false;
}

void wait_read(Bench& bench, uint64_t address, uint64_t limit, const std::string& what) {
  size_t from = bench.axi.log.size();
  bench.wait_until(
      [&] {
        if (read_seen(bench, address, from)) return true;
        from = bench.axi.log.size();
        return false;
      },
      limit, what);
}

// poll the lane-cycle counters of some queues for a number of cycles
void poll_charges(Bench& bench, std::map<int, ChargeTrace>& traces, uint64_t cycles) {
  const uint64_t end = bench.cycle() + cycles;
  while (bench.cycle() < end)
    for (auto& entry : traces) entry.second.sample(bench.cycle(), bench.read(stats::lane_cycles(entry.first)));
}

// A fails while loading in the bank next to X's running job, then B reuses the bank
enum class LoadFault { DmaError, Abort, Range, ExponentRange };

void bank_reuse_case(Bench& bench, LoadFault fault, const std::string& name) {
  World world(bench);
  const std::vector<Tenant> tenants = start_tenants(world, 10, 0x31, 3, 1024);
  const Tenant& x = tenants[0];
  const Tenant& a = tenants[1];
  const Tenant& b = tenants[2];

  for (int round = 0; round < 2; round++) {
    Descriptor running = tenant_job(world, x);
    world.submit(x.queue, running);
    wait_read(bench, running.in_addr, 200000, "X's operand reads");

    // long read latency keeps A's later bursts in flight when its first one fails
    bench.axi.timing.min_latency = 300;
    bench.axi.timing.max_latency = 700;
    Descriptor failing = tenant_job(world, a);
    uint8_t expected = ST_RANGE;
    switch (fault) {
      case LoadFault::DmaError:
        bench.axi.faults.push_back(FaultRange{failing.in_addr, failing.in_addr + 16, kRespSlverr, true, false});
        expected = ST_DMA_READ;
        break;
      case LoadFault::Range:
        bench.memory.write(failing.in_addr, bn_to_be(a.modulus.get(), 256));
        break;
      case LoadFault::ExponentRange: {
        Bn big = bn_word(1);
        BN_lshift(big.get(), big.get(), 1000);
        bench.memory.write(failing.in_addr + 256, bn_to_be(big.get(), 256));
        break;
      }
      case LoadFault::Abort:
        expected = ST_ABORTED;
        break;
    }

    // B is submitted once A holds the bank, so B is the job that takes it next
    world.submit(a.queue, failing);
    wait_read(bench, failing.in_addr, 200000, "A's operand reads");
    if (fault == LoadFault::Abort) bench.write(reg::queue(a.queue, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
    world.submit(b.queue, tenant_job(world, b));

    for (const Done& done : world.host.wait_all({x.queue, a.queue, b.queue}, 3, 1500000)) {
      if (done.queue == a.queue) {
        if (fault != LoadFault::Abort) world.check(done);
        expect_status(done, expected);
        expect(world.output_of(done.desc) == world.guard[done.desc.out_addr], "the failed job wrote its output");
        continue;
      }
      world.check(done);
      expect_status(done, ST_OK);
    }
    bench.axi.timing = MemoryTiming();
    bench.axi.faults.clear();
  }
  world.finish_test();
  print_cycles(bench, name);
}

}  // namespace

WDW_TEST(top_abort_loading) {
  bank_reuse_case(bench, LoadFault::DmaError, "top_abort_loading");
}

WDW_TEST(top_abort_loading_abort) { bank_reuse_case(bench, LoadFault::Abort, "top_abort_loading_abort"); }

WDW_TEST(top_range_reuse) { bank_reuse_case(bench, LoadFault::Range, "top_range_reuse"); }

WDW_TEST(top_range_reuse_exponent) { bank_reuse_case(bench, LoadFault::ExponentRange, "top_range_reuse_exponent"); }

// with the shortest slice every C2048 multiplication spans an expiry, including each job's last one
WDW_TEST(top_preempt_last_mm) {
  World world(bench);
  const std::vector<Tenant> tenants = start_tenants(world, 5, 0x41, 2, 256);
  const Tenant& first = tenants[0];
  const Tenant& second = tenants[1];
  world.queue(7, 0x43, 4);
  const uint64_t swaps_before = read_counter(bench, stats::SWAPS);

  const Curve& p256 = curve_for_class(C256);
  size_t count = 0;
  for (int i = 0; i < 2; i++) {
    world.submit(first.queue, tenant_job(world, first));
    world.submit(second.queue, tenant_job(world, second));
    count += 2;
  }
  for (int i = 0; i < 6; i++) {
    Bn base = bn_random_below(bench.rng, p256.p.get());
    world.submit(7, modexp_job(world, C256, 89, base.get(), exponent64(bench).get(), kExponentBits));
    count++;
  }
  for (const Done& done : world.host.wait_all({5, 6, 7}, count, 2500000)) {
    world.check(done);
    expect_status(done, ST_OK);
  }
  const uint64_t swaps = read_counter(bench, stats::SWAPS) - swaps_before;
  std::printf("top_preempt_last_mm: %llu swaps\n", static_cast<unsigned long long>(swaps));
  expect(swaps > 0, "no job left its segments at an expiry");
  world.finish_test();
  print_cycles(bench, "top_preempt_last_mm");
}

// an abort that meets a job while it is preempted
WDW_TEST(top_abort_preempted) {
  World world(bench);
  const uint32_t slice = 2048;
  const std::vector<Tenant> tenants = start_tenants(world, 8, 0x51, 2, slice);
  const Tenant& victim = tenants[0];
  const Tenant& other = tenants[1];

  int standby_hits = 0;
  for (int round = 0; round < 6; round++) {
    std::map<int, ChargeTrace> traces;
    traces.emplace(victim.queue, ChargeTrace(64));
    traces.emplace(other.queue, ChargeTrace(64));
    Descriptor aborted = tenant_job(world, victim);
    world.submit(victim.queue, aborted);
    world.submit(other.queue, tenant_job(world, other));
    poll_charges(bench, traces, 3 * slice + bench.rng.range(0, 4 * slice));
    const uint64_t abort_cycle = bench.cycle();
    bench.write(reg::queue(victim.queue, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
    poll_charges(bench, traces, 2 * slice);

    Done done = world.host.wait(victim.queue, 400000);
    if (done.record.status == ST_ABORTED) {
      expect(world.output_of(done.desc) == world.guard[done.desc.out_addr], "an aborted job wrote its output");
      world.model.execute(done.desc, victim.id, world.view());
    } else {
      world.check(done);
    }
    Done rest = world.finish(other.queue, 400000);
    expect_status(rest, ST_OK);

    // standby at the abort when it falls in a gap between two of the victim's spans
    std::vector<ChargeTrace::Step> steps;
    for (auto& entry : traces) steps.insert(steps.end(), entry.second.steps().begin(), entry.second.steps().end());
    const uint64_t phase = charge_phase(steps);
    const std::vector<ActiveSpan> spans = traces.at(victim.queue).spans(phase, 40);
    bool before = false, inside = false;
    for (const ActiveSpan& span : spans) {
      before |= span.end < abort_cycle;
      inside |= span.start <= abort_cycle && abort_cycle <= span.end;
    }
    if (before && !inside && done.record.status == ST_ABORTED) standby_hits++;
  }
  std::printf("top_abort_preempted: %d of 6 aborts met a preempted job\n", standby_hits);
  expect(standby_hits > 0, "no abort met a preempted job");
  world.finish_test();
  print_cycles(bench, "top_abort_preempted");
}

// both banks of every segment hold a running C2048 job when reset comes
WDW_TEST(top_reset_both_banks) {
  World world(bench);
  const std::vector<Tenant> tenants = start_tenants(world, 12, 0x61, 2, 1024);
  const Tenant& first = tenants[0];
  const Tenant& second = tenants[1];
  Descriptor jobs[2] = {tenant_job(world, first), tenant_job(world, second)};
  world.submit(first.queue, jobs[0]);
  wait_read(bench, jobs[0].in_addr, 400000, "the first job's operand reads");
  world.submit(second.queue, jobs[1]);
  wait_read(bench, jobs[1].in_addr, 400000, "the second job's operand reads");
  bench.tick(bench.rng.range(2000, 12000));
  const QueueConfig rings[2] = {world.host.config(12), world.host.config(13)};
  const Bytes records[2] = {bench.memory.read(rings[0].cpl_base, 16u << rings[0].cpl_log2),
                            bench.memory.read(rings[1].cpl_base, 16u << rings[1].cpl_log2)};
  world.check_requesters();

  // reset, then a counter read in the first cycle after it
  bench.assert_reset();
  bench.axi.log.clear();
  bench.tick(bench.rng.range(8, 16));
  bench.start_read(stats::seg_busy(bench.rng.below(4)), true);
  bench.release_reset();
  uint8_t resp = 0xFF;
  const uint32_t value = bench.finish_read(&resp);
  if (resp != 0 || value != 0)
    fail("SEG_BUSY read in the first cycle after reset gave " + hex(value) + " response " + std::to_string(resp));
  for (uint16_t low : stats::counter_addresses())
    if (read_counter(bench, low)) fail("counter at " + hex(low) + " survived reset");
  expect(bench.read(reg::queue(12, reg::Q_CTRL)) == 0, "queue CTRL survived reset");
  bench.wait_until([&] { return !(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING); }, 16384 + 200, "the scrub");
  bench.tick(20000);
  for (int i = 0; i < 2; i++) {
    expect(bench.memory.read(rings[i].cpl_base, 16u << rings[i].cpl_log2) == records[i],
           "a completion record was written for a job lost in reset");
    expect(world.output_of(jobs[i]) == world.guard[jobs[i].out_addr], "a job lost in reset wrote its output");
  }
  expect(bench.axi.log.empty(), "the engine used the memory port before boot");

  // a third tenant's job in the scrubbed banks
  World after(bench);
  after.boot();
  after.host.enable_engine(true);
  Tenant third = add_tenant(after, 14, 0x63, 0);
  finish_setups(after, {&third});
  Done done = after.run(third.queue, tenant_job(after, third), ST_OK);
  after.check(done);
  after.finish_test();
  print_cycles(bench, "top_reset_both_banks");
}

// a new tenant's head is refilled and admitted into the idle bank while a job with a positive deficit runs
WDW_TEST(top_refill_idle_bank) {
  World world(bench);
  world.start();
  Tenant busy = add_tenant(world, 20, 0x71, 0, 1);
  finish_setups(world, {&busy});
  bench.write(reg::queue(20, reg::Q_WEIGHT), 255);
  bench.write(reg::QUANTUM, 0xFFFFFF);
  Descriptor first = tenant_job(world, busy);
  world.submit(busy.queue, first);
  for (int i = 0; i < 2; i++) world.submit(busy.queue, tenant_job(world, busy));
  wait_read(bench, first.in_addr, 400000, "the first busy job's operands");
  bench.tick(4000);

  // the new queue starts with D = 0 and a C256 head that fits into the other bank
  const QueueConfig fresh = world.queue(21, 0x72, 4);
  const size_t logged = bench.axi.log.size();
  const Curve& p256 = curve_for_class(C256);
  Bn base = bn_random_below(bench.rng, p256.p.get());
  Descriptor small = modexp_job(world, C256, 89, base.get(), exponent64(bench).get(), kExponentBits);
  world.submit(21, small);
  uint64_t fetched = 0, loaded = 0;
  bench.wait_until([&] { return read_seen(bench, fresh.ring_base, logged, &fetched); }, 20000, "the descriptor read");
  bench.wait_until([&] { return read_seen(bench, small.in_addr, logged, &loaded); }, 20000, "the new job's operands");
  const uint64_t delay = loaded - fetched;
  std::printf("top_refill_idle_bank: operands read %llu cycles after the descriptor\n",
              static_cast<unsigned long long>(delay));
  expect(delay <= 2000, "the new tenant's job waited " + std::to_string(delay) + " cycles for admission");

  Done done = world.finish(21, 200000);
  expect_status(done, ST_OK);
  std::vector<Done> busy_done;
  Done seen;
  while (world.host.poll(20, seen)) busy_done.push_back(seen);
  expect(busy_done.size() <= 1, "the new tenant's job finished only after the busy queue's second job");
  for (const Done& rest : world.host.wait_all({20}, 3 - busy_done.size(), 1500000)) busy_done.push_back(rest);
  for (const Done& entry : busy_done) world.check(entry);
  world.finish_test();
  print_cycles(bench, "top_refill_idle_bank");
}

// the reduced build keeps 2,048 constant words per lane, enough for C3072
WDW_TEST(top_modexp_c3072) {
  World world(bench);
  world.start();
  Tenant tenant = add_tenant(world, 30, 0x35, 0, 4, C3072);
  finish_setups(world, {&tenant});
  for (int bits : {64, 300}) {
    Bn base = bn_random_below(bench.rng, tenant.modulus.get());
    Bn exponent = bn_from_be(bench.rng.bytes(static_cast<size_t>((bits + 7) / 8)));
    BN_mask_bits(exponent.get(), bits);
    BN_set_bit(exponent.get(), bits - 1);
    Done done = world.run(30, modexp_job(world, C3072, 0, base.get(), exponent.get(), bits), ST_OK);
    Bn expected = bn_new();
    BN_mod_exp(expected.get(), base.get(), exponent.get(), tenant.modulus.get(), bn_ctx());
    expect(world.output_of(done.desc) == bn_to_be(expected.get(), 384), "C3072 MODEXP differs from BN_mod_exp");
  }
  world.finish_test();
  print_cycles(bench, "top_modexp_c3072");
}

namespace {

bool residues_clean(const BIGNUM* n) {
  for (uint32_t prime : rns_primes())
    if (bn_mod_word(n, prime) == 0) return false;
  return true;
}

// the lowest or highest odd modulus of a bit length that key setup accepts
Bn edge_modulus(int bits, bool top) {
  Bn n = bn_word(0);
  if (top) {
    BN_set_bit(n.get(), bits);
    BN_sub_word(n.get(), 1);
  } else {
    BN_set_bit(n.get(), bits - 1);
    BN_add_word(n.get(), 1);
  }
  while (!residues_clean(n.get())) top ? BN_sub_word(n.get(), 2) : BN_add_word(n.get(), 2);
  return n;
}

const int kLowestBits[kClassCount] = {129, 257, 385, 1025, 1537, 2049, 3073};

// moduli at the bottom and the top of each class, with bases N - 1 and random; the
// classes are split over three tests because key setup of the large classes is long
void edges_case(Bench& bench, const std::vector<int>& classes, const std::string& name) {
  World world(bench);
  world.start();
  world.queue(40, 0x36, 4);
  for (int code : classes) {
    for (bool top : {false, true}) {
      Bn modulus = edge_modulus(top ? class_info(code).bits : kLowestBits[code], top);
      const size_t b = class_info(code).bytes;
      Descriptor setup = world.key_setup(KEY_MOD, code, 0, bn_to_be(modulus.get(), b));
      if (code == C4096 && !kHas4096) {
        world.run(40, setup, ST_UNSUPPORTED);
        continue;
      }
      world.run(40, setup, ST_OK);
      Bn minus = bn_copy(modulus.get());
      BN_sub_word(minus.get(), 1);
      Bn random = bn_random_below(bench.rng, modulus.get());
      for (const BIGNUM* base : {minus.get(), random.get()}) {
        Bn exponent = exponent64(bench);
        Done done = world.run(40, modexp_job(world, code, 0, base, exponent.get(), kExponentBits), ST_OK);
        Bn expected = bn_new();
        BN_mod_exp(expected.get(), base, exponent.get(), modulus.get(), bn_ctx());
        if (world.output_of(done.desc) != bn_to_be(expected.get(), b))
          fail("MODEXP with the " + std::string(top ? "top" : "bottom") + " modulus of class " + std::to_string(code) +
               " differs from BN_mod_exp");
      }
      world.run(40, modexp_job(world, code, 0, modulus.get(), bn_word(1).get(), 1), ST_RANGE);
      world.run(40, world.key_delete(0), ST_OK);
      std::printf("%s: %d-bit %s modulus passed at cycle %llu\n", name.c_str(), BN_num_bits(modulus.get()),
                  top ? "top" : "bottom", static_cast<unsigned long long>(bench.cycle()));
    }
  }
  world.finish_test();
  print_cycles(bench, name);
}

}  // namespace

WDW_TEST(top_modexp_edges) { edges_case(bench, {C256, C384, C1024, C1536}, "top_modexp_edges"); }

WDW_TEST(top_modexp_edges_large) { edges_case(bench, {C2048, C3072}, "top_modexp_edges_large"); }

WDW_TEST(top_modexp_edges_c4096) {
  bench.watchdog = 8000000;
  edges_case(bench, {C4096}, "top_modexp_edges_c4096");
}

}  // namespace wdw

namespace wdw {
namespace {

// spills and restores of each queue, checked against the monitors
void spill_totals(Bench& bench, const SpillWatch& spill_watch, const std::vector<int>& queues,
                  const std::string& name) {
  const SpillHistory history = spill_watch.history();
  spill_watch.check(history);
  spill_watch.check_counters(bench, history, queues);
  size_t spills = 0;
  for (int q : queues) {
    std::printf("%s seed=%llu queue %d spills %zu restores %zu\n", name.c_str(),
                static_cast<unsigned long long>(bench.seed), q, history.ok_spills(q), history.ok_restores(q));
    spills += history.ok_spills(q);
  }
  if (!spills) fail("no job was spilled");
  const uint32_t status = bench.read(spill::STATUS);
  if (status & (spill::STATUS_IN_USE | spill::STATUS_WRITE_ERROR | spill::STATUS_INTEGRITY))
    fail("SPILL_STATUS reads " + hex(status) + " after the drain");
}

// a queue that keeps a backlog of MODEXP jobs of its classes
struct Source {
  int queue;
  uint8_t tenant;
  int weight;
  std::vector<int> classes;
  std::map<int, int> handles;
  std::map<int, Bn> moduli;
  int setup_queue = -1;
  size_t outstanding = 0;
};

Source make_source(int queue, uint8_t tenant, int weight, std::vector<int> classes) {
  Source source;
  source.queue = queue;
  source.tenant = tenant;
  source.weight = weight;
  source.classes = std::move(classes);
  return source;
}

Descriptor source_job(World& world, Source& source) {
  const int code = source.classes[world.bench.rng.below(static_cast<uint32_t>(source.classes.size()))];
  const BIGNUM* modulus = source.moduli.at(code).get();
  Bn base = bn_random_below(world.bench.rng, modulus);
  return modexp_job(world, code, source.handles.at(code), base.get(), exponent64(world.bench).get(), kExponentBits);
}

// key setups go to setup_queue when one is given, so that their charges stay off the source's deficit
void add_source(World& world, Source& source, int quota, int& next_handle, int setup_queue = -1) {
  world.queue(source.queue, source.tenant, quota);
  world.bench.write(reg::queue(source.queue, reg::Q_WEIGHT), static_cast<uint32_t>(source.weight));
  source.setup_queue = setup_queue < 0 ? source.queue : setup_queue;
  if (setup_queue >= 0) world.queue(setup_queue, source.tenant, 4);
  for (int code : source.classes) {
    if (source.moduli.count(code)) continue;
    if (code == C256 || code == C384) {
      const Curve& curve = curve_for_class(code);
      source.moduli[code] = bn_copy(curve.p.get());
      source.handles[code] = code == C256 ? 89 : 91;
      continue;
    }
    source.moduli[code] = modulus_of_bits(world.bench, class_info(code).bits);
    source.handles[code] = next_handle;
    const Bytes blob = bn_to_be(source.moduli[code].get(), class_info(code).bytes);
    world.submit(source.setup_queue, world.key_setup(KEY_MOD, code, next_handle, blob));
    source.outstanding++;
    next_handle += key_granules(KEY_MOD, code);
  }
}

// the key setups of all sources run side by side in different banks
void finish_setups(World& world, std::vector<Source>& sources) {
  for (Source& source : sources)
    for (; source.outstanding; source.outstanding--) {
      Done done = world.finish(source.setup_queue, 1500000);
      expect_status(done, ST_OK);
    }
}

// another queue of the same tenant names the key that source set up for the class
void share_key(Source& queue, const Source& source, int class_code) {
  queue.moduli[class_code] = bn_copy(source.moduli.at(class_code).get());
  queue.handles[class_code] = source.handles.at(class_code);
}

void top_up(World& world, Source& source, size_t depth) {
  while (source.outstanding < depth) {
    world.submit(source.queue, source_job(world, source));
    source.outstanding++;
  }
}

// records checked and counted, then each backlog topped up to depth
void serve_sources(World& world, std::vector<Source>& sources, size_t depth, std::map<int, int>* jobs = nullptr) {
  for (Source& source : sources) {
    Done done;
    while (world.host.poll(source.queue, done)) {
      world.check(done);
      expect_status(done, ST_OK);
      source.outstanding--;
      if (jobs) (*jobs)[source.queue]++;
    }
    top_up(world, source, depth);
  }
}

void fairness_case(Bench& bench, bool small_only, const std::string& name, bool spill = false) {
  World world(bench);
  world.start();
  std::vector<Source> sources;
  const int weights_in_order[4] = {1, 1, 2, 4};
  for (int i = 0; i < 4; i++) {
    std::vector<int> classes = {C256, C2048};
    if (small_only && i == 0) classes = {C256};
    sources.push_back(make_source(50 + i, 0x81, weights_in_order[i], classes));
  }

  // one tenant owns the four queues and a C2048 key, which a fifth queue sets up
  int next_handle = 0;
  Source& holder = sources[3];
  add_source(world, holder, 4, next_handle, 60);
  for (int i = 0; i < 3; i++) {
    if (std::count(sources[i].classes.begin(), sources[i].classes.end(), C2048)) share_key(sources[i], holder, C2048);
    add_source(world, sources[i], 4, next_handle);
  }
  finish_setups(world, sources);
  clear_counters(bench);
  SpillWatch spill_watch;
  if (spill) {
    enable_spill(world, 8, 1);
    spill_watch.begin(bench);
  }
  StatisticsModel model;
  const size_t logged = bench.axi.log.size();

  std::vector<int> queues;
  std::map<int, int> weights;
  for (const Source& source : sources) {
    queues.push_back(source.queue);
    weights[source.queue] = source.weight;
  }
  auto serve = [&](bool refill) {
    for (Source& source : sources) {
      Done done;
      while (world.host.poll(source.queue, done)) {
        world.check(done);
        expect_status(done, ST_OK);
        model.completion(source.queue, done.record.status);
        source.outstanding--;
      }
      if (refill) top_up(world, source, 5);
    }
  };

  // warm up until every queue has been charged, then measure over the window
  serve(true);
  bench.wait_until(
      [&] {
        bench.tick(256);
        serve(true);
        for (int q : queues)
          if (!read_counter(bench, stats::lane_cycles(q))) return false;
        return true;
      },
      400000, "every queue to be charged");
  std::map<int, uint64_t> start;
  for (int q : queues) start[q] = read_counter(bench, stats::lane_cycles(q));
  const uint64_t window_start = bench.cycle();
  while (bench.cycle() - window_start < 2000000) {
    bench.tick(128);
    serve(true);
  }
  std::map<int, uint64_t> received;
  uint64_t used = 0;
  for (int q : queues) {
    received[q] = read_counter(bench, stats::lane_cycles(q)) - start[q];
    used += received[q];
  }

  const std::map<int, double> expected = weight_shares(weights);
  std::string worst;
  double worst_error = 0;
  for (int q : queues) {
    const double share = static_cast<double>(received[q]) / static_cast<double>(used);
    const double error = share_error(share, expected.at(q));
    std::printf("%s seed=%llu queue %d weight %d share %.4f expected %.4f error %.2f%%\n", name.c_str(),
                static_cast<unsigned long long>(bench.seed), q, weights[q], share, expected.at(q), 100 * error);
    if (error > worst_error) {
      worst_error = error;
      worst = "queue " + std::to_string(q) + " got share " + std::to_string(share) + " against " +
              std::to_string(expected.at(q));
    }
  }

  // drain, then the counters against the records the host saw
  while (true) {
    serve(false);
    size_t left = 0;
    for (const Source& source : sources) left += source.outstanding;
    if (!left) break;
    if (bench.cycle() - window_start > 3500000) fail("the backlog did not drain");
    bench.tick(256);
  }
  bench.tick(500);
  count_transfers(model, bench, logged);
  const std::string difference = model.compare(read_counters(bench), true);
  if (!difference.empty()) fail(difference);
  if (spill) spill_totals(bench, spill_watch, queues, name);
  world.finish_test();
  if (worst_error > 0.05) fail(worst + ", more than 5 percent off over 2,000,000 cycles");
  print_cycles(bench, name);
}

}  // namespace

WDW_TEST(top_fairness) { fairness_case(bench, false, "top_fairness"); }

// the weight-1 queue sends only C256 jobs, whose short multiplications a fixed charge would overcharge
WDW_TEST(top_fairness_small) { fairness_case(bench, true, "top_fairness_small"); }

// the same mixes with context spill enabled
WDW_TEST(top_fairness_spill) { fairness_case(bench, false, "top_fairness_spill", true); }
WDW_TEST(top_fairness_small_spill) { fairness_case(bench, true, "top_fairness_small_spill", true); }

// every preempted job that stays eligible must run again within the bound; the
// observation outputs show which queue runs on each segment
WDW_TEST(top_bounded_wait) {
  World world(bench);
  world.start();
  const uint32_t slice = 2048;
  std::vector<Source> sources;
  const int classes[6] = {C2048, C2048, C1024, C256, C256, C384};
  for (int i = 0; i < 6; i++) sources.push_back(make_source(56 + i, static_cast<uint8_t>(0x91 + i), 8, {classes[i]}));

  // the two C2048 queues belong to one tenant and share its key
  sources[1].tenant = sources[0].tenant;
  int next_handle = 0;
  add_source(world, sources[0], 1, next_handle);
  share_key(sources[1], sources[0], C2048);
  for (size_t i = 1; i < sources.size(); i++) add_source(world, sources[i], 1, next_handle);
  finish_setups(world, sources);

  // a quantum this large keeps every backlogged deficit positive for the whole run
  bench.write(reg::QUANTUM, 0xFFFFFF);
  bench.write(reg::SLICE, slice);
  const uint64_t swaps_before = read_counter(bench, stats::SWAPS);
  const size_t logged = bench.axi.log.size();
  std::map<int, int> class_of;
  for (const Source& source : sources) class_of[source.queue] = source.classes[0];

  // a gap runs from the cycle a queue's job stops to the cycle a job of that queue runs again,
  // and its bound takes the largest class that ran on the job's segments in between
  struct Gap {
    uint64_t stopped = 0;
    uint64_t resumed = 0;
    uint32_t segments = 0;
    int largest = 0;
  };
  std::map<int, std::vector<Gap>> gaps;
  std::map<int, Gap> open;
  std::map<int, uint32_t> running;
  uint64_t previous = bench.cycle(), widest = 0;

  // a stop is placed at its latest possible cycle and a start at its earliest
  auto sample = [&]() {
    const uint64_t now = bench.cycle();
    widest = std::max(widest, now - previous);
    std::map<int, uint32_t> seen;
    for (int s = 0; s < kSegments; s++)
      if (bench.top->o_dbg_seg_valid >> s & 1)
        seen[static_cast<int>(bench.top->o_dbg_seg_queue >> (6 * s) & 63)] |= 1u << s;

    // a job runs on all of its segments or on none
    for (const auto& entry : seen) {
      const std::string where = "queue " + std::to_string(entry.first) + " at cycle " + std::to_string(now);
      if (!class_of.count(entry.first)) fail("a job of " + where + " runs on the ring");
      const uint32_t mask = entry.second;
      const int wanted = class_info(class_of.at(entry.first)).segments;
      const bool whole = wanted == 4   ? mask == 0xF
                         : wanted == 2 ? mask == 0x3 || mask == 0xC
                                       : __builtin_popcount(mask) == 1;
      if (!whole) fail("the job of " + where + " runs on segments " + hex(mask));
    }
    for (const auto& entry : running)
      if (!seen.count(entry.first)) open[entry.first] = Gap{now, 0, entry.second, -1};
    for (const auto& entry : seen) {
      auto waiting = open.find(entry.first);
      if (waiting == open.end()) continue;
      waiting->second.resumed = previous + 1;
      gaps[entry.first].push_back(waiting->second);
      open.erase(waiting);
    }
    for (auto& entry : open)
      for (const auto& other : seen)
        if (other.second & entry.second.segments)
          entry.second.largest = std::max(entry.second.largest, class_of.at(other.first));
    running = seen;
    previous = now;
  };

  for (Source& source : sources) top_up(world, source, 2);
  const uint64_t run_start = bench.cycle();
  const uint64_t run_cycles = 200000;
  bool draining = false;
  while (true) {
    for (uint32_t i = 0; i < kChargePeriod; i++) {
      bench.tick();
      sample();
    }
    serve_sources(world, sources, draining ? 0 : 2);
    sample();
    draining = bench.cycle() - run_start > run_cycles;
    size_t left = 0;
    for (const Source& source : sources) left += source.outstanding;
    if (draining && !left) break;
    if (bench.cycle() - run_start > run_cycles + 600000) fail("the backlog did not drain");
  }

  // a gap that holds a completion record write of its queue ends one job, it is no preemption
  std::map<int, std::vector<uint64_t>> records;
  for (size_t i = logged; i < bench.axi.log.size(); i++) {
    const Transfer& transfer = bench.axi.log[i];
    if (!transfer.write) continue;
    for (const Source& source : sources) {
      const QueueConfig& ring = world.host.config(source.queue);
      if (transfer.address >= ring.cpl_base && transfer.address < ring.cpl_base + (16ull << ring.cpl_log2))
        records[source.queue].push_back(transfer.cycle);
    }
  }

  uint64_t worst = 0, worst_bound = 0, preemptions = 0, over = 0;
  int worst_queue = -1;
  std::string first_over;
  for (const auto& entry : gaps)
    for (const Gap& gap : entry.second) {
      bool boundary = false;
      for (uint64_t cycle : records[entry.first]) boundary |= gap.stopped <= cycle && cycle <= gap.resumed;
      if (boundary) continue;
      preemptions++;
      const uint64_t wait = gap.resumed - gap.stopped;
      const uint64_t bound = wait_bound(slice, gap.largest < 0 ? class_of.at(entry.first) : gap.largest);
      if (wait > worst) {
        worst = wait;
        worst_bound = bound;
        worst_queue = entry.first;
      }
      if (wait > bound && !over++)
        first_over = "queue " + std::to_string(entry.first) + " stopped at cycle " + std::to_string(gap.stopped) +
                     " and ran again at cycle " + std::to_string(gap.resumed) + ", a wait of " + std::to_string(wait) +
                     " cycles against a bound of " + std::to_string(bound);
    }
  const uint64_t swaps = read_counter(bench, stats::SWAPS) - swaps_before;
  std::printf("top_bounded_wait: worst wait %llu cycles on queue %d, bound %llu, %llu of %llu preemptions over, "
              "SWAPS %llu, widest sampling gap %llu cycles\n",
              static_cast<unsigned long long>(worst), worst_queue, static_cast<unsigned long long>(worst_bound),
              static_cast<unsigned long long>(over), static_cast<unsigned long long>(preemptions),
              static_cast<unsigned long long>(swaps), static_cast<unsigned long long>(widest));
  if (over) fail(first_over + ", the first of " + std::to_string(over) + " waits over the bound");
  expect(preemptions > 0, "no job was preempted, so the bound was never exercised");
  expect(swaps == preemptions, "SWAPS counted " + std::to_string(swaps) + " but the observation outputs show " +
                                   std::to_string(preemptions) + " preemptions");
  world.finish_test();
  print_cycles(bench, "top_bounded_wait");
}

}  // namespace wdw

namespace wdw {

// C256 jobs from four queues keep every bank busy while one C2048 job waits for all four segments
WDW_TEST(top_admission_large) {
  World world(bench);
  world.start();
  std::vector<Source> sources;
  int next_handle = 0;
  for (int i = 0; i < 5; i++) {
    sources.push_back(make_source(40 + i, static_cast<uint8_t>(0xA1 + i), 1, {i < 4 ? C256 : C2048}));
    add_source(world, sources.back(), 4, next_handle);
  }
  finish_setups(world, sources);
  Source& large = sources.back();

  auto serve = [&]() {
    for (int i = 0; i < 4; i++) {
      Source& source = sources[i];
      Done done;
      while (world.host.poll(source.queue, done)) {
        world.check(done);
        source.outstanding--;
      }
      top_up(world, source, 6);
    }
  };
  const uint64_t start = bench.cycle();
  while (bench.cycle() - start < 20000) {
    serve();
    bench.tick(64);
  }

  world.submit(large.queue, source_job(world, large));
  const uint64_t submitted = bench.cycle();
  Done done;
  while (!world.host.poll(large.queue, done)) {
    serve();
    bench.tick(64);
    if (bench.cycle() - submitted > 400000) fail("the C2048 job was not done 400,000 cycles after its doorbell");
  }
  world.check(done);
  expect_status(done, ST_OK);
  std::printf("top_admission_large: C2048 job done %llu cycles after its doorbell beside four saturating queues\n",
              static_cast<unsigned long long>(bench.cycle() - submitted));
  for (int i = 0; i < 4; i++)
    for (Source& source = sources[i]; source.outstanding;) {
      Done rest = world.host.wait(source.queue, 200000);
      world.check(rest);
      source.outstanding--;
    }
  world.finish_test();
  print_cycles(bench, "top_admission_large");
}

}  // namespace wdw

namespace wdw {
namespace {

// lane-cycles and records of the running queues over one window, with their backlog kept up
struct Throughput {
  uint64_t lane_cycles = 0;
  std::map<int, uint64_t> per_queue;
  std::map<int, int> jobs;
};

Throughput measure_window(World& world, std::vector<Source>& sources, uint64_t cycles) {
  Bench& bench = world.bench;
  Throughput out;
  std::map<int, uint64_t> start;
  for (const Source& source : sources) start[source.queue] = read_counter(bench, stats::lane_cycles(source.queue));
  const uint64_t window_start = bench.cycle();
  while (bench.cycle() - window_start < cycles) {
    bench.tick(128);
    serve_sources(world, sources, 5, &out.jobs);
  }
  for (const Source& source : sources) {
    const uint64_t received = read_counter(bench, stats::lane_cycles(source.queue)) - start[source.queue];
    out.per_queue[source.queue] = received;
    out.lane_cycles += received;
  }
  return out;
}

void print_window(const char* label, const Throughput& window) {
  std::printf("top_stuck_queue %s: %llu lane-cycles", label, static_cast<unsigned long long>(window.lane_cycles));
  for (const auto& entry : window.per_queue)
    std::printf(", queue %d %llu in %d jobs", entry.first, static_cast<unsigned long long>(entry.second),
                window.jobs.count(entry.first) ? window.jobs.at(entry.first) : 0);
  std::printf("\n");
}

}  // namespace

// Four queues of one tenant fill their completion rings and stop draining them beside four busy
// tenants. Once the rings are full none of the stuck tenant's jobs may hold a bank, which the
// monitors show, and the others must keep their lane-cycles. The margin is 5 percent, the
// fair-share tolerance of the specification, which also covers the jobs that the window edges cut.
WDW_TEST(top_stuck_queue) {
  World world(bench);
  world.start();
  Watch watch;
  watch.begin();
  constexpr uint64_t kWindow = 250000;
  constexpr int kStuckQueues = 4;
  constexpr int kStuckJobs = 16;
  std::vector<Source> sources;
  int next_handle = 0;
  for (int i = 0; i < 4; i++) {
    sources.push_back(make_source(40 + i, static_cast<uint8_t>(0x21 + i), 1, {C256}));
    add_source(world, sources.back(), 4, next_handle);
  }

  // the stuck tenant owes up to 48 records, more than the completion buffer holds outside its reserve
  std::vector<int> stuck;
  for (int i = 0; i < kStuckQueues; i++) {
    QueueConfig config;
    config.index = 48 + i;
    config.tenant = 0x30;
    config.requester = static_cast<uint16_t>(0x3030 + i);
    config.ring_log2 = 5;
    config.cpl_log2 = 2;
    config.quota = kStuckJobs;
    world.host.configure(config);
    config = world.host.config(config.index);
    world.claim(config.ring_base, 64u << config.ring_log2, config.requester);
    world.claim(config.cpl_base, 16u << config.cpl_log2, config.requester);
    stuck.push_back(config.index);
  }

  // baseline without the stuck tenant, after a warm-up
  measure_window(world, sources, 20000);
  const Throughput baseline = measure_window(world, sources, kWindow);
  print_window("alone", baseline);

  // the stuck tenant fills its rings and is never polled, so CPL_HEAD stays at 0
  for (int q : stuck)
    for (int i = 0; i < kStuckJobs; i++) world.submit(q, source_job(world, sources[0]));
  const uint64_t filling = bench.cycle();
  auto rings_full = [&] {
    for (int q : stuck)
      if (bench.read(reg::queue(q, reg::Q_CPL_TAIL)) != (1u << 2)) return false;
    return true;
  };
  while (!rings_full()) {
    bench.tick(512);
    serve_sources(world, sources, 5);
    if (bench.cycle() - filling > 400000) fail("the stuck rings did not fill within 400,000 cycles");
  }
  std::printf("top_stuck_queue: the stuck rings were full %llu cycles after the doorbells\n",
              static_cast<unsigned long long>(bench.cycle() - filling));
  const uint64_t full_cycle = bench.cycle();
  const size_t full_index = watch.size();
  measure_window(world, sources, 20000);
  const Throughput beside = measure_window(world, sources, kWindow);
  print_window("beside the stuck tenant", beside);
  for (int q : stuck)
    std::printf("top_stuck_queue: stuck queue %d HEAD %u CPL_TAIL %u lane-cycles %llu\n", q,
                bench.read(reg::queue(q, reg::Q_HEAD)), bench.read(reg::queue(q, reg::Q_CPL_TAIL)),
                static_cast<unsigned long long>(read_counter(bench, stats::lane_cycles(q))));

  // no bank held by a stuck job from the cycle the rings were seen full to the end of the window
  watch.expect_present();
  std::vector<SlotView> slots = watch.replay(full_index);
  std::string held;
  auto check_slots = [&](uint64_t cycle) {
    for (size_t s = 0; s < slots.size() && held.empty(); s++)
      if (slots[s].resident && std::count(stuck.begin(), stuck.end(), slots[s].job.queue))
        held = "a job of stuck queue " + std::to_string(slots[s].job.queue) + " held slot " + std::to_string(s) +
               " at cycle " + std::to_string(cycle) + ", after the rings were full at cycle " +
               std::to_string(full_cycle);
  };
  check_slots(full_cycle);
  for (size_t i = full_index; i < watch.size() && held.empty(); i++) {
    apply_event(slots, watch.events()[i]);
    check_slots(watch.events()[i].cycle);
  }

  // drain both, every record checked against the model
  const uint64_t draining = bench.cycle();
  size_t stuck_left = kStuckQueues * kStuckJobs;
  while (true) {
    serve_sources(world, sources, 0);
    for (int q : stuck) {
      Done done;
      while (world.host.poll(q, done)) {
        world.check(done);
        expect_status(done, ST_OK);
        stuck_left--;
      }
    }
    size_t left = stuck_left;
    for (const Source& source : sources) left += source.outstanding;
    if (!left) break;
    if (bench.cycle() - draining > 600000)
      fail(std::to_string(left) + " jobs were not done 600,000 cycles after the stuck rings were drained");
    bench.tick(256);
  }
  std::printf("top_stuck_queue: every job done %llu cycles after the drain began\n",
              static_cast<unsigned long long>(bench.cycle() - draining));

  const double ratio = static_cast<double>(beside.lane_cycles) / static_cast<double>(baseline.lane_cycles);
  std::printf("top_stuck_queue: the other tenants kept %.4f of their lane-cycles\n", ratio);
  // both checks are reported when both fail
  std::string problems = held;
  if (ratio < 0.95)
    problems += std::string(problems.empty() ? "" : "; ") + "the other tenants received " +
                std::to_string(beside.lane_cycles) + " lane-cycles beside the stuck tenant against " +
                std::to_string(baseline.lane_cycles) + " alone, more than 5 percent less";
  if (!problems.empty()) fail(problems);
  for (const auto& entry : beside.per_queue)
    expect(beside.jobs.count(entry.first),
           "queue " + std::to_string(entry.first) + " finished no job beside the stuck tenant");
  world.finish_test();
  print_cycles(bench, "top_stuck_queue");
}

}  // namespace wdw
