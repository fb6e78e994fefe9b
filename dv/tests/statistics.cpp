#include "traffic.h"

#include <cstdio>

#include "Vwdw_top.h"

namespace wdw {
namespace {

constexpr uint64_t kBootBase = 0x40000000ull;

Descriptor cheap_job(World& world, bool malformed) {
  const Curve& curve = curve_for_class(C256);
  Bytes input = concat({bn_to_be(bn_word(5).get(), 32), bn_to_be(curve.gx.get(), 32), bn_to_be(curve.gy.get(), 32)});
  Descriptor desc = world.job(OP_ECDH, C256, input, 32);
  desc.flags = kFlagKeyInBuffer;
  if (malformed) desc.reserved3 = 1;
  return desc;
}

void expect_counters(Bench& bench, const StatisticsModel& model, bool quiet, const std::string& when) {
  const std::string difference = model.compare(read_counters(bench), quiet);
  if (!difference.empty()) fail(when + ": " + difference);
}

void expect_all_zero(Bench& bench, const std::string& when) {
  for (uint16_t low : stats::counter_addresses()) {
    const uint64_t value = read_counter(bench, low);
    if (value) fail("counter at " + hex(low) + " reads " + hex(value) + " " + when);
  }
}

// a counter read as LO then HI, with the cycles of the read around it
struct Sample {
  uint64_t before;
  uint64_t after;
  uint64_t value;
};

Sample sample(Bench& bench, uint16_t low) {
  Sample out;
  out.before = bench.cycle();
  out.value = read_counter(bench, low);
  out.after = bench.cycle();
  return out;
}

// the observation outputs tallied in every cycle, with the slack that each start and stop
// allows between a job's run, its charge and the busy count of its segments
struct RunTally {
  std::array<uint64_t, 64> cycles{};
  std::array<uint64_t, 64> starts{};
  std::array<uint64_t, 64> slack{};
  std::array<uint64_t, kSegments> segment_cycles{};
  std::array<uint64_t, kSegments> segment_starts{};
  std::array<uint64_t, kSegments> segment_slack{};
  std::array<uint64_t, kSegments> swap_in_slack{};
  std::array<uint64_t, kSegments> last_stop{};
  std::array<uint64_t, kSegments> last_drain{};
  std::array<int, kSegments> queue_on{};
  uint32_t valid = 0;

  void sample(const Vwdw_top& top, uint64_t now, const std::array<int, 64>& class_of) {
    const uint32_t seen = top.o_dbg_seg_valid;
    for (int s = 0; s < kSegments; s++) {
      const bool was = valid >> s & 1;
      const bool runs = seen >> s & 1;
      const int q = static_cast<int>(top.o_dbg_seg_queue >> (6 * s) & 63);
      if (was && (!runs || q != queue_on[s])) {
        // a drain may finish a second multiplication that was waiting to issue
        const uint64_t drain = 2 * mm_latency(class_of[queue_on[s]]) + kSwapCycles + 8;
        last_stop[s] = now;
        last_drain[s] = drain;
        slack[queue_on[s]] += drain;
        segment_slack[s] += drain;
      }
      if (!runs) continue;
      if (class_of[q] < 0) fail("queue " + std::to_string(q) + " runs on segment " + std::to_string(s));
      if (!was || q != queue_on[s]) {
        // a charge starts at the swap decision, no later than the stop of the job it displaces
        const uint64_t handover = last_stop[s] && now - last_stop[s] <= last_drain[s] ? now - last_stop[s] : 0;
        const uint64_t lead = handover + kSwapCycles + 16;
        starts[q]++;
        slack[q] += lead;
        segment_starts[s]++;
        segment_slack[s] += lead;
        swap_in_slack[s] += lead;
      }
      cycles[q]++;
      segment_cycles[s]++;
      queue_on[s] = q;
    }
    valid = seen;
  }
};

// register writes that keep the tally going while the port answers
class Driver {
 public:
  Driver(World& world, const std::array<int, 64>& class_of) : world_(world), class_of_(class_of) {
    world.host.release_records = false;
  }
  ~Driver() { world_.host.release_records = true; }

  void tick(uint64_t count = 1) {
    for (uint64_t i = 0; i < count; i++) {
      world_.bench.tick();
      tally.sample(*world_.bench.top, world_.bench.cycle(), class_of_);
    }
  }

  void write(uint16_t address, uint32_t data) {
    Bench& bench = world_.bench;
    bench.lite.start_write(address, data, 0xF);
    const uint64_t limit = bench.cycle() + 2000;
    while (bench.lite.busy()) {
      if (bench.cycle() > limit) fail("write of " + hex(address) + " got no response");
      tick();
    }
    if (bench.lite.write_resp) fail("write of " + hex(address) + " answered " + std::to_string(bench.lite.write_resp));
  }

  void submit(int queue, const Descriptor& desc) {
    const uint16_t index = world_.submit(queue, desc, false);
    write(reg::queue(queue, reg::Q_TAIL), static_cast<uint16_t>(index + 1));
  }

  bool poll(int queue, Done& done) {
    if (!world_.host.poll(queue, done)) return false;
    write(reg::queue(queue, reg::Q_CPL_HEAD), world_.host.cpl_head(queue));
    return true;
  }

  RunTally tally;

 private:
  World& world_;
  const std::array<int, 64>& class_of_;
};

}  // namespace

WDW_TEST(stats_reset_values) {
  bench.reset(8);

  // a reset starts a clear, and the counters stand still during the scrub
  expect(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING, "STATUS.SCRUBBING not set after reset");
  const uint32_t after_reset = bench.read(stats::CTRL);
  expect(!(after_reset & ~stats::CTRL_CLEARING), "STATS_CTRL after reset reads " + hex(after_reset));
  expect(bench.read(stats::seg_busy(0) + 4) == 0, "a HI word before any LO read is not 0");
  bench.wait_until([&] { return !(bench.read(stats::CTRL) & stats::CTRL_CLEARING); }, stats::CLEAR_CYCLES,
                   "the clear of reset to end within 256 cycles");
  expect_all_zero(bench, "during the scrub");

  // read-only counters and the holes of the window answer OKAY and keep 0
  for (uint16_t address : {stats::seg_busy(2), static_cast<uint16_t>(stats::SWAPS + 4), stats::lane_cycles(63),
                           stats::jobs_error(17)}) {
    uint8_t resp = 0xFF;
    bench.write(address, 0xFFFFFFFF, &resp);
    expect(resp == 0, "write to counter " + hex(address) + " answered " + std::to_string(resp));
    expect(bench.read(address) == 0, "write to counter " + hex(address) + " changed it");
  }
  std::vector<uint16_t> holes = {0x0104, 0x01FC, 0x0230, 0x03FC, 0x0418, 0x0BF8, 0x0C00, 0x0FFC};
  for (int i = 0; i < 16; i++) {
    const uint16_t address = static_cast<uint16_t>(bench.rng.range(0x0100, 0x0FFF) & ~3u);
    if (address != stats::CTRL && !stats::is_counter_word(address)) holes.push_back(address);
  }
  for (uint16_t address : holes) {
    uint8_t resp = 0xFF;
    bench.write(address, 0xFFFFFFFF, &resp);
    expect(resp == 0, "write to the hole at " + hex(address) + " answered " + std::to_string(resp));
    const uint32_t value = bench.read(address, &resp);
    if (resp != 0 || value != 0)
      fail("hole at " + hex(address) + " reads " + hex(value) + " response " + std::to_string(resp));
  }

  // a clear with nothing counted
  bench.write(stats::CTRL, stats::CTRL_CLEAR);
  const uint32_t ctrl = bench.read(stats::CTRL);
  expect(!(ctrl & stats::CTRL_CLEAR), "STATS_CTRL.CLEAR reads 1");
  bench.wait_until([&] { return !(bench.read(stats::CTRL) & stats::CTRL_CLEARING); }, stats::CLEAR_CYCLES + 64,
                   "CLEARING to fall");
  bench.wait_until([&] { return !(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING); }, 16384 + 200, "the scrub");
  expect_all_zero(bench, "after the scrub");
  print_cycles(bench, "stats_reset_values");
}

// record and error counts before boot: NOT_READY and MALFORMED records, a failed
// descriptor read, a failed record write and error beats of a boot-table load
WDW_TEST(stats_records) {
  World world(bench);
  world.start(false);
  StatisticsModel model;

  for (int q : {4, 11, 62}) world.queue(q, static_cast<uint8_t>(q + 1), 16, 3);
  QueueConfig fetch = world.queue(20, 9, 16, 3);
  QueueConfig record = world.queue(21, 9, 16, 3);
  bench.axi.faults.push_back(FaultRange{fetch.ring_base + 64, fetch.ring_base + 128, kRespSlverr, true, false});
  bench.axi.faults.push_back(FaultRange{record.cpl_base + 32, record.cpl_base + 48, kRespDecerr, false, true});

  size_t expected = 0;
  for (int q : {4, 11, 62})
    for (int i = 0; i < 5; i++, expected++) world.submit(q, cheap_job(world, bench.rng.percent(40)));
  for (int i = 0; i < 3; i++) world.submit(20, cheap_job(world, false));
  for (int i = 0; i < 4; i++) world.submit(21, cheap_job(world, i == 1));
  expected += 1 + 2;
  for (const Done& done : world.host.wait_all({4, 11, 62, 20, 21}, expected, 400000)) {
    world.check(done);
    model.completion(done.queue, done.record.status);
  }
  bench.tick(3000);
  expect(bench.read(reg::queue(20, reg::Q_ERROR)) == reg::QERR_FETCH, "queue 20 did not halt on its fetch");
  expect(bench.read(reg::queue(21, reg::Q_ERROR)) & reg::QERR_CPL_WRITE, "queue 21 did not halt on its record");

  // a boot-table load with error beats in three bursts, of which the load may read only the first
  bench.memory.write(kBootBase, boot_table_bytes());
  world.claim(kBootBase, reg::BOOT_TABLE_BYTES, 0x0ABC);
  for (uint64_t offset : {0x100ull, 0x9000ull, 0x40000ull})
    bench.axi.faults.push_back(FaultRange{kBootBase + offset, kBootBase + offset + 16, kRespSlverr, true, false});
  bench.write(reg::SYS_RID, 0x0ABC);
  bench.write(reg::BOOT_BASE_LO, static_cast<uint32_t>(kBootBase));
  bench.write(reg::BOOT_LEN, reg::BOOT_TABLE_BYTES);
  bench.write(reg::BOOT_CTRL, 1);
  bench.wait_until([&] { bench.tick(16); return !(bench.read(reg::BOOT_STATUS) & reg::BOOT_BUSY); }, 400000,
                   "the boot-table load to end");
  count_transfers(model, bench, 0);
  expect(model.expected().dma_errors >= 3, "the memory model answered only " +
                                               std::to_string(model.expected().dma_errors) +
                                               " transfers with an error, the test meant at least 3");
  expect_counters(bench, model, true, "after the faults");

  // the clear, then one record more
  clear_counters(bench);
  expect_all_zero(bench, "after the clear");
  model.clear();
  const size_t logged = bench.axi.log.size();
  world.run(4, cheap_job(world, false), ST_NOT_READY);
  model.completion(4, ST_NOT_READY);
  count_transfers(model, bench, logged);
  expect_counters(bench, model, true, "after the clear and one record");
  world.finish_test();
  print_cycles(bench, "stats_records");
}

// lane-cycles and busy segments of single jobs, reads while they move, and a clear in mid-job
WDW_TEST(stats_jobs) {
  World world(bench);
  world.start();
  world.queue(1, 0x21, 4);
  world.queue(2, 0x22, 4);
  world.queue(3, 0x23, 4);
  Bn n2048 = modulus_of_bits(bench, 2048);
  setup_modulus(world, 2, C2048, 10, n2048.get());
  const Curve& p256 = curve_for_class(C256);
  bench.write(reg::SLICE, 0x100000);
  clear_counters(bench);
  StatisticsModel model;
  size_t logged = bench.axi.log.size();

  // each job alone: a C256 job moves one segment, a C2048 job all four, and jobs that fail
  // while loading are charged and counted busy alike
  Bn exponent = bn_random_below(bench.rng, bn_word(~0ull).get());
  for (int round = 0; round < 4; round++) {
    const int class_code = round == 1 ? C2048 : C256;
    const int q = round == 0 ? 1 : round == 1 ? 2 : 3;
    const BIGNUM* modulus = class_code == C256 ? p256.p.get() : n2048.get();
    Bn base = bn_random_below(bench.rng, modulus);
    Descriptor desc = modexp_job(world, class_code, class_code == C256 ? 89 : 10, base.get(), exponent.get(), 64);
    uint8_t status = ST_OK;
    if (round == 2) {
      bench.axi.faults.push_back(FaultRange{desc.in_addr, desc.in_addr + 16, kRespSlverr, true, false});
      status = ST_DMA_READ;
    }
    if (round == 3) {
      bench.memory.write(desc.in_addr, bn_to_be(p256.p.get(), 32));
      status = ST_RANGE;
    }
    const Counters before = read_counters(bench);
    Done done = world.run(q, desc, status);
    model.completion(q, status);
    bench.tick(200);
    const Counters after = read_counters(bench);
    const uint64_t charged = after.lane_cycles[q] - before.lane_cycles[q];
    const uint64_t lanes = static_cast<uint64_t>(job_lanes(class_code));
    if (charged % lanes) fail("a job of " + std::to_string(lanes) + " lanes was charged " + std::to_string(charged));
    if (charged / lanes > done.done_cycle - done.submit_cycle)
      fail("a job active for " + std::to_string(charged / lanes) + " cycles took only " +
           std::to_string(done.done_cycle - done.submit_cycle) + " from doorbell to record");

    // the charge also covers the start of the context, which SEG_BUSY does not
    int moved = 0;
    uint64_t busiest = 0;
    for (int s = 0; s < kSegments; s++) {
      const uint64_t busy = after.seg_busy[s] - before.seg_busy[s];
      busiest = std::max(busiest, busy);
      if (!busy) continue;
      moved++;
      if (busy > charged / lanes || busy + kSwapCycles + 8 < charged / lanes)
        fail(std::string(status_name(status)) + " job: SEG_BUSY[" + std::to_string(s) + "] moved " +
             std::to_string(busy) + " while the job was charged " + std::to_string(charged / lanes) + " cycles");
    }
    std::printf("%s %d-bit job: %llu cycles charged, %llu busy, %llu from doorbell to record\n", status_name(status),
                class_info(class_code).bits, static_cast<unsigned long long>(charged / lanes),
                static_cast<unsigned long long>(busiest),
                static_cast<unsigned long long>(done.done_cycle - done.submit_cycle));
    if (charged && moved != class_info(class_code).segments)
      fail(std::to_string(moved) + " segments busy for a job of " + std::to_string(class_info(class_code).segments));
    if (status == ST_OK && !charged) fail("a job that ran was not charged");
  }
  bench.tick(200);
  count_transfers(model, bench, logged);
  expect_counters(bench, model, true, "after single jobs");

  // LO then HI while a C2048 job runs on a short slice, so the charges move too
  bench.write(reg::SLICE, 256);
  Bn base = bn_random_below(bench.rng, n2048.get());
  const uint64_t idle = read_counter(bench, stats::seg_busy(0));
  world.submit(2, modexp_job(world, C2048, 10, base.get(), exponent.get(), 64));
  bench.wait_until([&] { return read_counter(bench, stats::seg_busy(0)) != idle; }, 200000, "the C2048 job to start");
  Sample last = sample(bench, stats::seg_busy(0));
  uint64_t charge_last = read_counter(bench, stats::lane_cycles(2));
  int charge_moves = 0;
  for (int i = 0; i < 60; i++) {
    bench.tick(bench.rng.range(0, 40));
    Sample now = sample(bench, stats::seg_busy(0));
    if (now.value < last.value) fail("SEG_BUSY[0] went back from " + hex(last.value) + " to " + hex(now.value));
    if (now.value - last.value > now.after - last.before)
      fail("SEG_BUSY[0] moved " + std::to_string(now.value - last.value) + " in " +
           std::to_string(now.after - last.before) + " cycles");
    const uint64_t charge = read_counter(bench, stats::lane_cycles(2));
    if (charge < charge_last) fail("Q_LANE_CYCLES[2] went back");
    if (charge % 64) fail("Q_LANE_CYCLES[2] is not a multiple of 64 lanes");
    charge_moves += charge != charge_last;
    charge_last = charge;
    last = now;
  }
  expect(charge_moves > 0, "Q_LANE_CYCLES[2] did not move at the slice expiries of a running job");

  // a clear in mid-job leaves only what came after it, except that a charge reaching the counter
  // after the clear may cover up to 256 cycles of activity before it
  bench.write(stats::CTRL, stats::CTRL_CLEAR);
  const uint64_t cleared = bench.cycle();
  bench.wait_until([&] { return !(bench.read(stats::CTRL) & stats::CTRL_CLEARING); }, stats::CLEAR_CYCLES + 64,
                   "CLEARING to fall in mid-job");
  expect(bench.read(stats::seg_busy(1) + 4) == 0, "the snapshot survived the clear");
  Sample after_clear = sample(bench, stats::seg_busy(1));
  if (after_clear.value > after_clear.after - cleared)
    fail("SEG_BUSY[1] reads " + std::to_string(after_clear.value) + " only " +
         std::to_string(after_clear.after - cleared) + " cycles after the clear");
  const uint64_t charge = read_counter(bench, stats::lane_cycles(2));
  if (charge > 64 * (bench.cycle() - cleared + kChargePeriod + kSwapCycles))
    fail("Q_LANE_CYCLES[2] holds charges from before the clear");
  Done done = world.finish(2, 400000);
  expect_status(done, ST_OK);
  bench.tick(200);
  const Counters final = read_counters(bench);
  expect(final.jobs_ok[2] == 1, "Q_JOBS_OK[2] after the clear is " + std::to_string(final.jobs_ok[2]));
  const uint64_t busy = kLanesPerSegment * final.total_seg_busy();
  const uint64_t slack = 64ull * (kChargePeriod + stats::CLEAR_CYCLES + kSwapCycles + mm_latency(C4096));
  if (final.total_lane_cycles() < busy || final.total_lane_cycles() > busy + slack)
    fail("after the clear " + std::to_string(final.total_lane_cycles()) + " lane-cycles were charged for " +
         std::to_string(busy) + " busy lane-cycles");
  world.finish_test();
  print_cycles(bench, "stats_jobs");
}

// good jobs beside DMA_READ, DMA_WRITE, RANGE, KEY_OWNER and ABORTED ones on six queues and
// three classes, then every counter against the records, the memory log and the observation outputs
WDW_TEST(stats_mixed) {
  World world(bench);
  world.start();

  struct Source {
    int queue;
    uint8_t tenant;
    int class_code;
    int handle;
    const BIGNUM* modulus;
    int jobs;
    int outstanding = 0;
    uint64_t abort_at = 0;
  };
  const Curve& p256 = curve_for_class(C256);
  const Curve& p384 = curve_for_class(C384);
  Bn n1024 = modulus_of_bits(bench, 1024);
  std::vector<Source> sources = {
      {1, 0x61, C256, 89, p256.p.get(), 8},  {2, 0x62, C384, 91, p384.p.get(), 6},
      {3, 0x63, C1024, 20, n1024.get(), 5},  {4, 0x63, C1024, 20, n1024.get(), 5},
      {5, 0x65, C256, 90, p256.n.get(), 8},  {6, 0x66, C384, 93, p384.n.get(), 5},
  };
  constexpr int kForeignQueue = 5;
  constexpr int kAbortQueue = 6;
  std::array<int, 64> class_of;
  class_of.fill(-1);
  for (const Source& source : sources) {
    world.queue(source.queue, source.tenant, 4);
    class_of[source.queue] = source.class_code;
  }
  setup_modulus(world, 3, C1024, 20, n1024.get());
  const uint32_t slice = 256u << bench.rng.below(4);
  bench.write(reg::SLICE, slice);
  clear_counters(bench);
  StatisticsModel model;
  const size_t logged = bench.axi.log.size();
  Driver driver(world, class_of);
  const uint64_t traffic_start = bench.cycle();

  // each job draws its fault, and the abort queue holds one job at a time
  std::map<uint8_t, int> drawn;
  auto next_job = [&](Source& source) {
    const size_t b = class_info(source.class_code).bytes;
    Bn base = bn_random_below(bench.rng, source.modulus);
    Bn exponent = bn_word(bench.rng.next() | 1ull << 63);
    uint8_t kind = ST_OK;
    const uint32_t draw = bench.rng.below(100);
    if (source.queue == kForeignQueue) kind = draw < 35 ? ST_KEY_OWNER : ST_OK;
    else if (source.queue != kAbortQueue && draw >= 55)
      kind = draw < 70 ? ST_DMA_READ : draw < 85 ? ST_DMA_WRITE : ST_RANGE;
    if (kind == ST_RANGE) base = bn_copy(source.modulus);
    if (kind == ST_KEY_OWNER) base = bn_word(3);
    Descriptor desc = kind == ST_KEY_OWNER
                          ? modexp_job(world, C1024, 20, base.get(), exponent.get(), 64)
                          : modexp_job(world, source.class_code, source.handle, base.get(), exponent.get(), 64);
    if (kind == ST_DMA_READ)
      bench.axi.faults.push_back(FaultRange{desc.in_addr, desc.in_addr + 16, kRespSlverr, true, false});
    if (kind == ST_DMA_WRITE)
      bench.axi.faults.push_back(FaultRange{desc.out_addr + 16 * bench.rng.below(static_cast<uint32_t>(b / 16)),
                                            desc.out_addr + b, kRespDecerr, false, true});
    drawn[kind]++;
    driver.submit(source.queue, desc);
    source.jobs--;
    source.outstanding++;
    if (source.queue == kAbortQueue) source.abort_at = bench.cycle() + bench.rng.range(0, 12000);
  };

  // traffic until every queue has sent its jobs and every record is in
  int aborted = 0;
  const uint64_t limit = bench.cycle() + 600000;
  for (;;) {
    bool busy = false;
    for (Source& source : sources) {
      const int depth = source.queue == kAbortQueue ? 1 : 2;
      while (source.jobs > 0 && source.outstanding < depth) next_job(source);
      if (source.queue == kAbortQueue && source.abort_at && bench.cycle() >= source.abort_at) {
        driver.write(reg::queue(kAbortQueue, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
        source.abort_at = 0;
      }
      Done done;
      while (driver.poll(source.queue, done)) {
        source.outstanding--;
        source.abort_at = 0;
        model.completion(source.queue, done.record.status);
        if (source.queue == kAbortQueue && done.record.status == ST_ABORTED) {
          aborted++;
          expect(world.output_of(done.desc) == world.guard[done.desc.out_addr], "an aborted job wrote its output");
          continue;
        }
        world.check(done);
      }
      busy |= source.jobs > 0 || source.outstanding > 0;
    }
    if (!busy) break;
    if (bench.cycle() > limit) fail("the traffic did not end within 600,000 cycles");
    driver.tick(64);
  }
  std::printf("traffic from cycle %llu to %llu\n", static_cast<unsigned long long>(traffic_start),
              static_cast<unsigned long long>(bench.cycle()));
  driver.tick(1000);
  count_transfers(model, bench, logged);
  const Counters seen = read_counters(bench);
  const RunTally& tally = driver.tally;
  std::printf("slice %u, jobs OK %d, DMA_READ %d, DMA_WRITE %d, RANGE %d, KEY_OWNER %d, aborts met %d\n", slice,
              drawn[ST_OK], drawn[ST_DMA_READ], drawn[ST_DMA_WRITE], drawn[ST_RANGE], drawn[ST_KEY_OWNER], aborted);

  // records and DMA errors are exact
  std::vector<std::string> problems;
  const std::string difference = model.compare(seen, true);
  if (!difference.empty()) problems.push_back(difference);

  // a queue is charged for at least the cycles it ran and at most the swaps around them
  for (const Source& source : sources) {
    const int q = source.queue;
    const std::string name = "queue " + std::to_string(q);
    const uint64_t segments = static_cast<uint64_t>(class_info(source.class_code).segments);
    const uint64_t lanes = static_cast<uint64_t>(job_lanes(source.class_code));
    const uint64_t charged = seen.lane_cycles[q] / kLanesPerSegment;
    const uint64_t ran = tally.cycles[q];
    std::printf("%s: charged %llu segment-cycles, ran %llu in %llu starts, slack %llu\n", name.c_str(),
                static_cast<unsigned long long>(charged), static_cast<unsigned long long>(ran),
                static_cast<unsigned long long>(tally.starts[q] / segments),
                static_cast<unsigned long long>(tally.slack[q]));
    if (seen.lane_cycles[q] % lanes)
      problems.push_back("Q_LANE_CYCLES[" + std::to_string(q) + "] is " + std::to_string(seen.lane_cycles[q]) +
                         ", not a multiple of " + std::to_string(lanes) + " lanes");
    if (charged + tally.starts[q] < ran)
      problems.push_back(name + " ran " + std::to_string(ran) + " segment-cycles and was charged " +
                         std::to_string(charged));
    if (charged > ran + tally.slack[q])
      problems.push_back(name + " was charged " + std::to_string(charged) + " segment-cycles, " +
                         std::to_string(charged - ran) + " more than it ran in " +
                         std::to_string(tally.starts[q] / segments) + " starts, over their slack of " +
                         std::to_string(tally.slack[q]));
  }

  // every segment is busy for the cycles it shows a job, and the drains after them
  uint64_t swap_in = 0, starts = 0;
  for (int s = 0; s < kSegments; s++) {
    std::printf("segment %d: busy %llu, ran %llu in %llu starts\n", s,
                static_cast<unsigned long long>(seen.seg_busy[s]),
                static_cast<unsigned long long>(tally.segment_cycles[s]),
                static_cast<unsigned long long>(tally.segment_starts[s]));
    if (seen.seg_busy[s] + tally.segment_starts[s] < tally.segment_cycles[s] ||
        seen.seg_busy[s] > tally.segment_cycles[s] + tally.segment_slack[s])
      problems.push_back("SEG_BUSY[" + std::to_string(s) + "] is " + std::to_string(seen.seg_busy[s]) + " for " +
                         std::to_string(tally.segment_cycles[s]) + " cycles shown in " +
                         std::to_string(tally.segment_starts[s]) + " starts");
    swap_in += tally.swap_in_slack[s];
    starts += tally.segment_starts[s];
  }

  // the charges exceed the busy cycles only by the swap-in of each start
  const uint64_t busy = seen.total_seg_busy();
  const uint64_t charged = seen.total_lane_cycles() / kLanesPerSegment;
  std::printf("charged %llu segment-cycles, busy %llu, swap-in slack %llu over %llu segment starts\n",
              static_cast<unsigned long long>(charged), static_cast<unsigned long long>(busy),
              static_cast<unsigned long long>(swap_in), static_cast<unsigned long long>(starts));
  if (charged < busy || charged > busy + swap_in)
    problems.push_back(std::to_string(charged) + " segment-cycles were charged for " + std::to_string(busy) +
                       " busy ones, against a swap-in slack of " + std::to_string(swap_in) + " over " +
                       std::to_string(starts) + " segment starts");

  // each start that is not a job's first follows a swap
  uint64_t activations = 0, admitted = 0, completed = 0;
  for (const Source& source : sources) {
    const int q = source.queue;
    activations += tally.starts[q] / static_cast<uint64_t>(class_info(source.class_code).segments);
    admitted += seen.jobs_ok[q] + seen.jobs_error[q];
    completed += seen.jobs_ok[q];
  }
  admitted -= static_cast<uint64_t>(drawn[ST_KEY_OWNER]);
  completed += static_cast<uint64_t>(drawn[ST_DMA_WRITE]);
  std::printf("%llu activations, %llu swaps\n", static_cast<unsigned long long>(activations),
              static_cast<unsigned long long>(seen.swaps));
  if (seen.swaps + completed > activations || seen.swaps + admitted < activations)
    problems.push_back("SWAPS is " + std::to_string(seen.swaps) + " for " + std::to_string(activations) +
                       " activations of " + std::to_string(completed) + " to " + std::to_string(admitted) +
                       " jobs that ran");
  for (const std::string& problem : problems) std::printf("%s\n", problem.c_str());
  if (!problems.empty()) fail(problems.front());
  world.finish_test();
  print_cycles(bench, "stats_mixed");
}

// the first jobs in both banks of every segment after start-up, two C256 jobs on each of four queues
WDW_TEST(stats_startup_charge) {
  World world(bench);
  world.start();
  std::array<int, 64> class_of;
  class_of.fill(-1);
  for (int q = 1; q <= kSegments; q++) {
    world.queue(q, static_cast<uint8_t>(0x70 + q), 4);
    class_of[q] = C256;
  }
  clear_counters(bench);
  StatisticsModel model;
  const size_t logged = bench.axi.log.size();
  Driver driver(world, class_of);
  const Curve& p256 = curve_for_class(C256);
  for (int round = 0; round < 2; round++)
    for (int q = 1; q <= kSegments; q++) {
      Bn base = bn_random_below(bench.rng, p256.p.get());
      Bn exponent = bn_word(bench.rng.next() | 1ull << 63);
      driver.submit(q, modexp_job(world, C256, 89, base.get(), exponent.get(), 64));
    }
  int left = 2 * kSegments;
  const uint64_t limit = bench.cycle() + 100000;
  while (left) {
    if (bench.cycle() > limit) fail("the eight jobs did not end within 100,000 cycles");
    driver.tick(64);
    for (int q = 1; q <= kSegments; q++) {
      Done done;
      if (!driver.poll(q, done)) continue;
      world.check(done);
      expect_status(done, ST_OK);
      model.completion(q, ST_OK);
      left--;
    }
  }
  driver.tick(300);
  count_transfers(model, bench, logged);
  const Counters seen = read_counters(bench);
  std::vector<std::string> problems;
  const std::string difference = model.compare(seen, true);
  if (!difference.empty()) problems.push_back(difference);
  const RunTally& tally = driver.tally;
  for (int q = 1; q <= kSegments; q++) {
    const uint64_t charged = seen.lane_cycles[q] / kLanesPerSegment;
    std::printf("queue %d: charged %llu segment-cycles, ran %llu\n", q, static_cast<unsigned long long>(charged),
                static_cast<unsigned long long>(tally.cycles[q]));
    if (charged + tally.starts[q] < tally.cycles[q] || charged > tally.cycles[q] + tally.slack[q])
      problems.push_back("queue " + std::to_string(q) + " was charged " + std::to_string(charged) +
                         " segment-cycles for jobs that ran " + std::to_string(tally.cycles[q]));
  }
  for (int s = 0; s < kSegments; s++) {
    std::printf("segment %d: busy %llu, ran %llu\n", s, static_cast<unsigned long long>(seen.seg_busy[s]),
                static_cast<unsigned long long>(tally.segment_cycles[s]));
    if (seen.seg_busy[s] + tally.segment_starts[s] < tally.segment_cycles[s] ||
        seen.seg_busy[s] > tally.segment_cycles[s] + tally.segment_slack[s])
      problems.push_back("SEG_BUSY[" + std::to_string(s) + "] is " + std::to_string(seen.seg_busy[s]) + " for " +
                         std::to_string(tally.segment_cycles[s]) + " cycles shown");
  }
  for (const std::string& problem : problems) std::printf("%s\n", problem.c_str());
  if (!problems.empty()) fail(problems.front());
  world.finish_test();
  print_cycles(bench, "stats_startup_charge");
}

}  // namespace wdw
