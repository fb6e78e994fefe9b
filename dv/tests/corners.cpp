#include <cstdio>
#include <cstdlib>

#include "support.h"
#include "traffic.h"
#include "watch.h"

namespace wdw {
namespace {

constexpr int kExponentBits = 64;

struct Tenant {
  int queue;
  uint8_t id;
  int handle;
  int class_code;
  Bn modulus;
};

Tenant add_tenant(World& world, int queue, uint8_t id, int handle, int class_code, int quota = 4) {
  world.queue(queue, id, quota);
  Tenant tenant{queue, id, handle, class_code, modulus_of_bits(world.bench, class_info(class_code).bits)};
  world.submit(queue, world.key_setup(KEY_MOD, class_code, handle,
                                      bn_to_be(tenant.modulus.get(), class_info(class_code).bytes)));
  return tenant;
}

Descriptor tenant_job(World& world, const Tenant& tenant) {
  Bn base = bn_random_below(world.bench.rng, tenant.modulus.get());
  Bn exponent = bn_word(world.bench.rng.next() | (1ull << 63));
  return modexp_job(world, tenant.class_code, tenant.handle, base.get(), exponent.get(), kExponentBits);
}

// short C2048 MODEXP, for rounds that must stay short
Descriptor short_job(World& world, const Tenant& tenant) {
  Bn base = bn_random_below(world.bench.rng, tenant.modulus.get());
  Bn exponent = bn_word(0xB5);
  return modexp_job(world, tenant.class_code, tenant.handle, base.get(), exponent.get(), 8);
}

}  // namespace

// A C2048 job runs alone until an expiry placed inside its last multiplication, when a job of
// another tenant waits ready in the other bank. The expiry grid is moved with SLICE, which takes
// effect at the expiry after the write, and the job's timing comes from a first run of the same
// job alone under fixed memory timing.
WDW_TEST(top_preempt_last_mm_aimed) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  Watch watch;
  watch.begin();
  Tenant first = add_tenant(world, 24, 0x44, 0, C2048);
  Tenant second = add_tenant(world, 25, 0x45, 7, C2048);
  for (const Tenant* tenant : {&first, &second}) expect_status(world.finish(tenant->queue), ST_OK);
  bench.write(reg::QUANTUM, 0xFFFFFF);
  watch.expect_present();

  // the job alone: start, last multiplication accepted, and its end
  size_t mark = watch.size();
  world.submit(first.queue, tenant_job(world, first));
  const size_t start = wait_event(bench, watch, mark, started_for(first.queue, kJobModexp), 200000, "the first start");
  const int slot = watch.events()[start].slot;
  const size_t last = wait_event(bench, watch, start, of_slot(EV_LAST_RISE, slot), 400000, "the last multiplication");
  const size_t landed = wait_event(bench, watch, last, of_slot(EV_UNFINISHED_FALL, slot), 20000, "its completion");
  const uint64_t start_cycle = watch.events()[start].cycle;
  const uint64_t to_last = watch.events()[last].cycle - start_cycle;
  const uint64_t flight = watch.events()[landed].cycle - watch.events()[last].cycle;
  std::printf("top_preempt_last_mm_aimed: alone, the last multiplication of slot %d is accepted %llu cycles after "
              "its start and completes %llu cycles later\n",
              slot, static_cast<unsigned long long>(to_last), static_cast<unsigned long long>(flight));
  Done alone = world.finish(first.queue);
  expect_status(alone, ST_OK);

  // the aimed run, with the expiry in the middle of the last multiplication
  const uint64_t aim = flight / 2;
  const uint64_t swaps_before = read_counter(bench, stats::SWAPS);
  mark = watch.size();
  Descriptor aimed = tenant_job(world, first);
  world.submit(first.queue, aimed);
  const size_t again = wait_event(bench, watch, mark, started_for(first.queue, kJobModexp), 200000, "the aimed start");
  const int aimed_slot = watch.events()[again].slot;
  const uint64_t target = watch.events()[again].cycle + to_last + aim;

  // Two expiries give the period of the timer for the current SLICE. The expiry before the one
  // that takes the new SLICE must leave at least 20,000 cycles for the second job to load.
  auto is_expiry = [](const WatchEvent& event) { return event.kind == EV_EXPIRY; };
  size_t expiry = wait_event(bench, watch, again, is_expiry, 20000, "an expiry");
  size_t following = wait_event(bench, watch, expiry + 1, is_expiry, 20000, "the next expiry");
  const uint64_t period = watch.events()[following].cycle - watch.events()[expiry].cycle;
  const int64_t extra = static_cast<int64_t>(period) - 4096;
  expiry = following;
  uint64_t slice = 0;
  while (true) {
    const uint64_t next = watch.events()[expiry].cycle + period;
    if (target < next + 20000) fail("the aimed expiry cannot be placed, the job is too short");
    if (target < next + period + 20000) {
      slice = target - next - static_cast<uint64_t>(extra);
      bench.write(reg::SLICE, static_cast<uint32_t>(slice));
      expiry = wait_event(bench, watch, expiry + 1, is_expiry, period + 100, "the expiry that takes the slice");
      expect(watch.events()[expiry].cycle == next, "the expiry before the aimed one came at cycle " +
                                                       std::to_string(watch.events()[expiry].cycle) + ", not " +
                                                       std::to_string(next));
      break;
    }
    expiry = wait_event(bench, watch, expiry + 1, is_expiry, period + 100, "the next expiry");
  }

  // the other tenant's job loads into the other bank and waits ready for the expiry
  Descriptor waiting = tenant_job(world, second);
  world.submit(second.queue, waiting);
  bench.write(reg::SLICE, 0xFFFFFF);
  const size_t hit = wait_event(bench, watch, expiry + 1, is_expiry, slice + 1000, "the aimed expiry");
  expect(watch.events()[hit].cycle == target, "the aimed expiry came at cycle " +
                                                  std::to_string(watch.events()[hit].cycle) + ", not " +
                                                  std::to_string(target));
  for (const Done& done : world.host.wait_all({first.queue, second.queue}, 2, 600000)) {
    world.check(done);
    expect_status(done, ST_OK);
  }

  // the aimed job left its segments with its last multiplication in flight and never ran again
  const std::vector<WatchEvent>& events = watch.events();
  const size_t accepted = find_event(watch, again, of_slot(EV_LAST_RISE, aimed_slot));
  expect(accepted < events.size(), "the aimed job reported no last multiplication");
  const size_t fall = find_event(watch, accepted, of_slot(EV_RUN_FALL, aimed_slot));
  const size_t retire = find_event(watch, accepted, of_slot(EV_RETIRE, aimed_slot));
  expect(fall < retire, "the aimed job did not stop running before it retired");
  const uint32_t flags = events[fall].value;
  std::printf("top_preempt_last_mm_aimed: last multiplication accepted at cycle %llu, expiry at %llu, run fell at "
              "%llu with flags %s\n",
              static_cast<unsigned long long>(events[accepted].cycle), static_cast<unsigned long long>(target),
              static_cast<unsigned long long>(events[fall].cycle), hex(flags).c_str());
  expect(events[accepted].cycle < target && events[fall].cycle > target,
         "the aimed expiry did not fall between the last multiplication and the departure");
  expect((flags & kFallLast) && (flags & kFallUnfinished),
         "the aimed job did not leave with its last multiplication in flight");
  expect(!(flags & kFallDone) && !(flags & kFallStop), "the aimed job had ended or was stopped when it left");
  const size_t resumed = find_event(watch, fall, of_slot(EV_RUN_RISE, aimed_slot));
  if (resumed < retire) {
    const size_t ended = find_event(watch, fall, of_slot(EV_DONE_RISE, aimed_slot));
    fail("the aimed job left its segments at cycle " + std::to_string(events[fall].cycle) + " and ran again from cycle " +
         std::to_string(events[resumed].cycle) + ", its program ended at cycle " +
         (ended < events.size() ? std::to_string(events[ended].cycle) : std::string("never")) + " and it retired at " +
         std::to_string(events[retire].cycle));
  }
  const uint64_t swaps = read_counter(bench, stats::SWAPS) - swaps_before;
  expect(swaps == 0, "SWAPS counted " + std::to_string(swaps) + " departures after the last multiplication");
  world.finish_test();
  print_cycles(bench, "top_preempt_last_mm_aimed");
}

}  // namespace wdw

namespace wdw {

// A job of one tenant is preempted while some of its operand bursts are still in flight, and one
// of them is answered with SLVERR or DECERR. Only that job fails, with DMA_READ, and a job of the
// other tenant then runs in the same bank. The rounds vary the failing burst, the response and the
// read latency until the monitors show the error meeting the victim in standby twice.
WDW_TEST(top_dma_error_preempted) {
  World world(bench);
  world.start();
  Watch watch;
  watch.begin();
  Tenant victim = add_tenant(world, 26, 0x46, 0, C2048);
  Tenant other = add_tenant(world, 27, 0x47, 7, C2048);
  for (const Tenant* tenant : {&victim, &other}) expect_status(world.finish(tenant->queue), ST_OK);
  bench.write(reg::QUANTUM, 0xFFFFFF);
  bench.write(reg::SLICE, 256);
  watch.expect_present();

  int standby_hits = 0;
  int round = 0;
  for (; round < 8 && standby_hits < 2; round++) {
    // the other tenant's job runs first, so the victim loads into the other bank
    size_t mark = watch.size();
    world.submit(other.queue, tenant_job(world, other));
    wait_event(bench, watch, mark, started_for(other.queue, kJobModexp), 200000, "the other tenant's start");

    // slow and spread read responses keep some of the victim's bursts in flight after it first runs
    bench.axi.timing.min_latency = 200;
    bench.axi.timing.max_latency = 2500 + 500 * static_cast<uint32_t>(round);
    Descriptor failing = tenant_job(world, victim);
    const uint64_t offset = failing.in_len - 16 * (1 + bench.rng.below(4));
    const uint8_t resp = round % 2 ? kRespDecerr : kRespSlverr;
    bench.axi.faults.push_back(FaultRange{failing.in_addr + offset, failing.in_addr + offset + 16, resp, true, false});
    mark = watch.size();
    world.submit(victim.queue, failing);
    const size_t start = wait_event(bench, watch, mark, started_for(victim.queue, kJobModexp), 200000, "the victim's start");
    const int slot = watch.events()[start].slot;
    Done failed = world.host.wait(victim.queue, 600000);
    world.check(failed);
    expect_status(failed, ST_DMA_READ);
    bench.axi.faults.clear();
    bench.axi.timing = MemoryTiming();

    // the victim's state when its error reached the scheduler
    const size_t error = find_event(watch, start, [slot](const WatchEvent& event) {
      return event.kind == EV_DMA_ERROR && event.slot == slot && !(event.value & 1) && (event.value >> 5 & 1);
    });
    expect(error < watch.size(), "no read error of the victim's slot reached the scheduler");
    const SlotView state = watch.replay(error)[slot];
    const char* label = !state.ran ? "loading" : state.running ? "running" : "standby";
    if (state.ran && !state.running) standby_hits++;
    std::printf("top_dma_error_preempted: round %d, %s on input bytes %llu to %llu, slot %d %s at cycle %llu\n",
                round, resp == kRespSlverr ? "SLVERR" : "DECERR", static_cast<unsigned long long>(offset),
                static_cast<unsigned long long>(offset + 15), slot, label,
                static_cast<unsigned long long>(watch.events()[error].cycle));

    // a short job of the other tenant takes the victim's bank while its first job holds the other
    mark = watch.size();
    world.submit(other.queue, short_job(world, other));
    const size_t reuse = wait_event(bench, watch, mark, started_for(other.queue, kJobModexp), 200000, "the reuse");
    expect(watch.events()[reuse].slot == slot, "the other tenant's second job went to slot " +
                                                   std::to_string(watch.events()[reuse].slot) + ", not the victim's " +
                                                   std::to_string(slot));
    for (const Done& done : world.host.wait_all({other.queue}, 2, 800000)) {
      world.check(done);
      expect_status(done, ST_OK);
    }
  }
  std::printf("top_dma_error_preempted: %d of %d errors met the victim in standby\n", standby_hits, round);
  expect(standby_hits > 0, "no read error met a preempted job");
  world.finish_test();
  print_cycles(bench, "top_dma_error_preempted");
}

}  // namespace wdw

namespace wdw {
namespace {

// The MM engine takes the next macro-instruction of a context in the cycle after an MO_CHINV, so
// no port or context signal shows how long the MO_CHINV runs. It is taken as in flight for the
// 447 cycles that it was measured to take at C1024 (442 at C256).
constexpr uint64_t kChinvCycles = 447;

// first MO_CHINV of the job of queue q at or after event index from, or the log size
size_t first_chinv(const Watch& watch, size_t from, int q) {
  std::vector<SlotView> slots = watch.replay(from);
  for (size_t i = from; i < watch.size(); i++) {
    const WatchEvent& event = watch.events()[i];
    if (event.kind == EV_CHINV_TAKE && slots[event.slot].job.queue == q) return i;
    apply_event(slots, event);
  }
  return watch.size();
}

// rings the two queues gap cycles apart, the one with the larger offset first
void ring_pair(World& world, int first, int second, uint64_t gap) {
  Bench& bench = world.bench;
  const uint64_t bell = bench.cycle();
  world.host.doorbell(first);
  if (bell + gap > bench.cycle()) bench.tick(bell + gap - bench.cycle());
  world.host.doorbell(second);
}

void abort_queue(World& world, int q, const Descriptor& desc) {
  world.bench.write(reg::queue(q, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
  Done done = world.host.wait(q, 400000);
  expect_status(done, ST_ABORTED);
  if (desc.out_len) expect(world.output_of(desc) == world.guard[desc.out_addr], "an aborted job wrote its output");
}

}  // namespace

// A P-256 ECDH job and a C1024 key setup of two tenants are started so that their first MO_CHINV
// are taken close together, and five C256 MODEXP jobs of a third tenant then fill every other
// bank, so that an expiry placed 150 to 230 cycles after the later MO_CHINV swaps both out while
// each MO_CHINV is in flight. The doorbell gap and the time to the MO_CHINV come from runs of the
// pair alone, each aborted after its MO_CHINV, and the expiry grid is found from the monitor.
// Every displaced job must run again within the bounded wait, which a_bounded_wait checks in the
// design, and every result is checked.
WDW_TEST(top_expiry_chinv) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  Watch watch;
  watch.begin();
  const int curve_queue = 32, setup_queue = 34;
  const int contenders[5] = {35, 38, 39, 40, 41};
  world.queue(curve_queue, 0x61, 4);
  world.queue(setup_queue, 0x63, 1);
  for (int q : contenders) world.queue(q, 0x64, 2);
  bench.write(reg::QUANTUM, 0xFFFFFF);
  bench.write(reg::SLICE, 256);
  const Curve& p256 = curve_for_class(C256);

  Bn scalar = random_scalar(bench, C256);
  Point peer = random_point(bench, C256);
  auto curve_job = [&]() { return ecdh_job(world, C256, scalar.get(), 0, peer.x.get(), peer.y.get()); };
  auto setup_job = [&]() {
    Bn modulus = modulus_of_bits(bench, 1024);
    return world.key_setup(KEY_MOD, C1024, 0, bn_to_be(modulus.get(), 128));
  };

  // The pair alone, the key setup rung first and the ECDH job at once, then with the gap that this
  // first run shows between their MO_CHINV. The run with the closer MO_CHINV gives the gap and the
  // time to the later MO_CHINV. Both jobs of each run are aborted after their MO_CHINV.
  int64_t gap = 0, best_gap = 0, best_apart = 0;
  uint64_t latest = 0;
  for (int trial = 0; trial < 2; trial++) {
    Descriptor curve = curve_job();
    Descriptor setup = setup_job();
    world.submit(curve_queue, curve, false);
    world.submit(setup_queue, setup, false);
    const size_t mark = watch.size();
    const uint64_t bell = bench.cycle();
    if (gap >= 0) ring_pair(world, setup_queue, curve_queue, static_cast<uint64_t>(gap));
    else ring_pair(world, curve_queue, setup_queue, static_cast<uint64_t>(-gap));
    size_t curve_take = watch.size(), setup_take = watch.size();
    bench.wait_until([&] {
      curve_take = first_chinv(watch, mark, curve_queue);
      setup_take = first_chinv(watch, mark, setup_queue);
      return curve_take < watch.size() && setup_take < watch.size();
    }, 50000, "the first MO_CHINV of the pair");
    abort_queue(world, curve_queue, curve);
    abort_queue(world, setup_queue, setup);
    const int64_t apart = static_cast<int64_t>(watch.events()[curve_take].cycle) -
                          static_cast<int64_t>(watch.events()[setup_take].cycle);
    std::printf("top_expiry_chinv: ECDH rung %lld cycles after the key setup, MO_CHINV %lld cycles apart\n",
                static_cast<long long>(gap), static_cast<long long>(apart));
    if (trial == 0 || std::llabs(apart) < std::llabs(best_apart)) {
      best_gap = gap;
      best_apart = apart;
      latest = std::max(watch.events()[curve_take].cycle, watch.events()[setup_take].cycle) - bell;
    }
    if (std::llabs(apart) < 100) break;
    gap -= apart;
  }
  gap = best_gap;

  auto is_expiry = [](const WatchEvent& event) { return event.kind == EV_EXPIRY; };
  int hits = 0;
  std::vector<int> queues = {curve_queue, setup_queue};
  queues.insert(queues.end(), contenders, contenders + 5);
  for (int shot = 0; shot < 3 && !hits; shot++) {
    Descriptor curve = curve_job();
    Descriptor setup = setup_job();
    world.submit(curve_queue, curve, false);
    world.submit(setup_queue, setup, false);
    for (int q : contenders) {
      Bn base = bn_random_below(bench.rng, p256.p.get());
      Bn exponent = bn_word(bench.rng.next() | (1ull << 63));
      world.submit(q, modexp_job(world, C256, 89, base.get(), exponent.get(), kExponentBits), false);
    }

    // The period of the expiry grid, then doorbells placed so that an expiry follows the later
    // MO_CHINV by 150 to 230 cycles. The contenders are rung once both MO_CHINV are taken, so that
    // no swap comes before them.
    size_t expiry = wait_event(bench, watch, watch.size(), is_expiry, 2000, "an expiry");
    const size_t following = wait_event(bench, watch, expiry + 1, is_expiry, 2000, "the next expiry");
    const uint64_t period = watch.events()[following].cycle - watch.events()[expiry].cycle;
    const uint64_t lead = latest + 150 + 40 * static_cast<uint64_t>(shot);
    const uint64_t grid = watch.events()[following].cycle;
    const uint64_t aimed = grid + period * ((lead + 64) / period + 1);
    const uint64_t meet = aimed - 150 - 40 * static_cast<uint64_t>(shot);
    bench.tick(meet - latest - bench.cycle());
    const size_t mark = watch.size();
    if (gap >= 0) ring_pair(world, setup_queue, curve_queue, static_cast<uint64_t>(gap));
    else ring_pair(world, curve_queue, setup_queue, static_cast<uint64_t>(-gap));
    bench.wait_until([&] {
      return first_chinv(watch, mark, curve_queue) < watch.size() &&
             first_chinv(watch, mark, setup_queue) < watch.size();
    }, 5000, "the first MO_CHINV of the aimed pair");
    for (int q : contenders) world.host.doorbell(q);

    // each expiry of the shot, tested against the slot states
    bench.tick(aimed + 200 - bench.cycle());
    std::vector<SlotView> slots = watch.replay(mark);
    for (size_t i = mark; i < watch.size(); i++) {
      const WatchEvent& event = watch.events()[i];
      if (event.kind == EV_EXPIRY) {
        bool curve_busy = false, setup_busy = false;
        for (const SlotView& slot : slots) {
          if (!slot.resident || !slot.running || !slot.chinv_taken || event.cycle - slot.chinv_cycle >= kChinvCycles)
            continue;
          curve_busy |= slot.job.op == kJobEcdh;
          setup_busy |= slot.job.op == kJobKeySetup;
        }
        if (curve_busy && setup_busy && !hits++)
          std::printf("top_expiry_chinv: shot %d, the expiry at cycle %llu met the ECDH job and the key setup with "
                      "MO_CHINV in flight\n",
                      shot, static_cast<unsigned long long>(event.cycle));
      }
      apply_event(slots, event);
    }
    if (!hits) {
      for (size_t i = mark; i < watch.size(); i++)
        if (watch.events()[i].kind == EV_CHINV_TAKE || watch.events()[i].kind == EV_EXPIRY ||
            watch.events()[i].kind == EV_START)
          std::printf("  %s\n", watch.describe(watch.events()[i]).c_str());
    }

    // every job of the shot ends with the model's result, the ECDH also with OpenSSL's
    for (const Done& done : world.host.wait_all(queues, 7, 2000000)) {
      world.check(done);
      expect_status(done, ST_OK);
      if (done.queue == curve_queue) expect_shared(world, done, C256, scalar.get(), peer);
    }
    world.run(setup_queue, world.key_delete(0), ST_OK);
  }
  watch.expect_present();
  expect(hits > 0, "no expiry met an ECDH job and a key setup that both had MO_CHINV in flight");
  world.finish_test();
  print_cycles(bench, "top_expiry_chinv");
}

}  // namespace wdw

namespace wdw {
namespace {


// Two C2048 jobs hold both bank sets of the ring while a queue's C2048 head waits for a reserved
// bank set. The queue is then disabled, or halted by a failed completion write, near the cycle the
// head is admitted. A first round without the fault measures the admission from the retirement of
// the first blocker, and the later rounds move the fault by bisection between an early cycle,
// where the head is dropped, and a late one, where it is taken, so the last rounds land on the
// admission itself.
//
// For a halt, the first blocker is a job of the halted queue, and its completion record meets an
// SLVERR. The memory holds every read and write response from that blocker's retirement until the
// aimed cycle, so the failed record reaches the engine exactly then. The head is taken with three
// completion entries to spare, so the take rule never holds it back.
void admission_drop_case(Bench& bench, bool halt, const std::string& name) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  Watch watch;
  watch.begin();
  // the blockers are two queues of one tenant, which share its key
  Tenant blockers[2] = {add_tenant(world, 36, 0x71, 0, C2048),
                        Tenant{37, 0x71, 0, C2048, bn_word(0)}};
  Tenant large = add_tenant(world, 38, 0x73, 14, C2048);
  for (const Tenant* tenant : {&blockers[0], &large}) expect_status(world.finish(tenant->queue), ST_OK);
  world.queue(blockers[1].queue, blockers[1].id, 4);
  blockers[1].modulus = bn_copy(blockers[0].modulus.get());
  bench.write(reg::QUANTUM, 0xFFFFFF);
  watch.expect_present();

  // a halt is placed by the response hold to the cycle, so its search starts narrower
  const int rounds = halt ? 6 : 8;
  constexpr int64_t kInside = 4;
  int64_t admission = 0, early = halt ? -16 : -300, late = halt ? 16 : 60;
  int taken_rounds = 0, dropped_rounds = 0, inside_rounds = 0;
  for (int round = 0; round < rounds; round++) {
    // sixteen descriptors and four completion records
    const int q = 40 + round;
    QueueConfig config;
    config.index = q;
    config.tenant = large.id;
    config.requester = static_cast<uint16_t>(0x1000 + q * 0x11 + large.id);
    config.ring_log2 = 4;
    config.cpl_log2 = 2;
    config.quota = 16;
    world.host.configure(config);
    config = world.host.config(q);
    world.claim(config.ring_base, 64u << config.ring_log2, config.requester);
    world.claim(config.cpl_base, 16u << config.cpl_log2, config.requester);
    const Bytes empty_records = bench.memory.read(config.cpl_base, 16u << config.cpl_log2);
    if (halt && round > 0) bench.axi.faults.push_back(FaultRange{config.cpl_base, config.cpl_base + 16, kRespSlverr, false, true});

    // for a halt, the first blocker runs on the halted queue
    const Tenant* first = halt ? &large : &blockers[0];
    const int blocker_queues[2] = {halt ? q : blockers[0].queue, blockers[1].queue};
    size_t mark = watch.size();
    int blocker_slots[2];
    Descriptor blocker_jobs[2];
    for (int i = 0; i < 2; i++) {
      blocker_jobs[i] = short_job(world, i == 0 ? *first : blockers[1]);
      world.submit(blocker_queues[i], blocker_jobs[i]);
      blocker_slots[i] = watch.events()[wait_event(bench, watch, mark, started_for(blocker_queues[i], kJobModexp),
                                                   200000, "a blocker's start")]
                             .slot;
      // three default slices of lead, so the halted queue's blocker retires first
      if (halt && i == 0) bench.tick(3 * 4096);
    }
    Descriptor head = short_job(world, large);
    const uint16_t index = world.submit(q, head);
    const uint16_t head_before = static_cast<uint16_t>(bench.read(reg::queue(q, reg::Q_HEAD)));
    const size_t retire = wait_event(
        bench, watch, mark,
        [&](const WatchEvent& event) {
          return event.kind == EV_RETIRE && (event.slot == blocker_slots[0] || event.slot == blocker_slots[1]);
        },
        400000, "a blocker to retire");
    const uint64_t retired = watch.events()[retire].cycle;
    if (halt) {
      expect(watch.events()[retire].slot == blocker_slots[0], "the other tenant's blocker retired before the halted queue's own");
      if (round > 0) {
        bench.axi.timing.valid_percent = 0;
        expect(bench.cycle() < retired + 8, "the response hold started late");
      }
    }

    // the fault, placed relative to the retirement
    const int64_t offset = round == 0 ? 0 : (early + late) / 2;
    if (round > 0) {
      const int64_t when = static_cast<int64_t>(retired) + admission + offset;
      if (when > static_cast<int64_t>(bench.cycle())) bench.tick(static_cast<uint64_t>(when - static_cast<int64_t>(bench.cycle())));
      if (halt) bench.axi.timing.valid_percent = 100;
      else bench.write(reg::queue(q, reg::Q_CTRL), 0);
    }
    const uint64_t written = bench.cycle();

    // the other tenant's blockers finish whatever happened to the head
    const std::vector<int> others = halt ? std::vector<int>{blockers[1].queue}
                                         : std::vector<int>{blockers[0].queue, blockers[1].queue};
    for (const Done& done : world.host.wait_all(others, others.size(), 400000)) {
      world.check(done);
      expect_status(done, ST_OK);
    }
    const size_t admit = find_event(watch, retire, [q](const WatchEvent& event) {
      return event.kind == EV_ADMIT && static_cast<int>(event.value) == q;
    });
    const bool taken = admit < watch.size();
    if (round == 0) {
      expect(taken, "the head was not admitted after the blocker retired");
      admission = static_cast<int64_t>(watch.events()[admit].cycle - retired);
      for (const Done& done : world.host.wait_all({q}, halt ? 2 : 1, 400000)) {
        world.check(done);
        expect_status(done, ST_OK);
      }
      std::printf("%s: the head is admitted %lld cycles after the first blocker retires\n", name.c_str(),
                  static_cast<long long>(admission));
      continue;
    }
    std::printf("%s: round %d, %s %lld cycles from the expected admission, head %s", name.c_str(), round,
                halt ? "responses released" : "CTRL written",
                static_cast<long long>(written) - static_cast<long long>(retired + admission),
                taken ? "taken" : "dropped");
    if (taken) {
      const int64_t gap = static_cast<int64_t>(watch.events()[admit].cycle) - static_cast<int64_t>(written);
      std::printf(", admitted at %+lld cycles from the fault", static_cast<long long>(gap));
      inside_rounds += halt && gap >= -kInside && gap <= kInside;
    }
    std::printf("\n");
    (taken ? late : early) = offset;
    taken ? taken_rounds++ : dropped_rounds++;

    // the outcome the specification gives the queue's jobs, for a halt once the queue is idle
    if (halt) {
      const uint64_t limit = bench.cycle() + 200000;
      while (bench.read(reg::queue(q, reg::Q_CTRL)) & reg::QCTRL_BUSY) {
        expect(bench.cycle() < limit, "the halted queue stayed busy");
        bench.tick(100);
      }
    } else {
      bench.tick(20000);
    }
    const uint16_t head_after = static_cast<uint16_t>(bench.read(reg::queue(q, reg::Q_HEAD)));
    const Bytes records = bench.memory.read(config.cpl_base, 16u << config.cpl_log2);
    if (halt) {
      expect(bench.read(reg::queue(q, reg::Q_ERROR)) & reg::QERR_CPL_WRITE, "the failed record write set no CPL_WRITE_FAIL");
      expect(bench.read(reg::queue(q, reg::Q_CPL_TAIL)) == 0, "a halted queue advanced CPL_TAIL");
      expect(records == empty_records, "a halted queue wrote a record");
      expect(head_after == static_cast<uint16_t>(taken ? index + 1 : index),
             taken ? "HEAD did not advance past an admitted head" : "HEAD advanced past a discarded head");
      expect(world.output_of(head) == world.guard[head.out_addr], "the head of a halted queue wrote its output");

      // the queue's own blocker ended with OK before its record failed, so its output stands
      const Descriptor& own = blocker_jobs[0];
      const size_t bytes = class_info(C2048).bytes;
      Bn base = bn_from_be(bench.memory.read(own.in_addr, bytes));
      Bn exponent = bn_from_be(bench.memory.read(own.in_addr + bytes, bytes));
      Bn expected = bn_new();
      BN_mod_exp(expected.get(), base.get(), exponent.get(), large.modulus.get(), bn_ctx());
      expect(world.output_of(own) == bn_to_be(expected.get(), bytes), "the halted queue's blocker wrote a wrong output");
    } else if (head_after != head_before) {
      expect(taken && head_after == static_cast<uint16_t>(index + 1), "HEAD moved without an admission");
      Done done = world.finish(q, 400000);
      expect_status(done, ST_OK);
    } else {
      expect(!taken, "the head was admitted but HEAD did not advance");
      expect(world.output_of(head) == world.guard[head.out_addr], "a dropped head wrote its output");
      expect(records == empty_records, "a dropped head wrote a record");
      size_t reads = 0;
      for (const Transfer& transfer : bench.axi.log)
        reads += !transfer.write && transfer.address < head.in_addr + head.in_len &&
                 head.in_addr < transfer.address + 16ull * transfer.beats;
      expect(reads == 0, "a dropped head read its input");
    }
    bench.axi.faults.clear();
  }
  std::printf("%s: head taken in %d rounds and dropped in %d, boundary between %lld and %lld cycles\n", name.c_str(),
              taken_rounds, dropped_rounds, static_cast<long long>(early), static_cast<long long>(late));
  expect(taken_rounds > 0 && dropped_rounds > 0, "the fault never crossed the admission");
  if (halt) expect(inside_rounds > 0, "no failed record reached the engine within four cycles of the admission");
  world.finish_test();
  print_cycles(bench, name);
}

}  // namespace

WDW_TEST(top_disable_admission) { admission_drop_case(bench, false, "top_disable_admission"); }

WDW_TEST(top_halt_admission) { admission_drop_case(bench, true, "top_halt_admission"); }

}  // namespace wdw
