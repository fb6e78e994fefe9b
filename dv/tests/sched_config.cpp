#include "traffic.h"

#include <cmath>
#include <cstdio>
#include <functional>

#include "support.h"
#include "watch.h"

#include "Vwdw_top.h"

namespace wdw {
namespace {

constexpr int kExponentBits = 64;
constexpr uint32_t kFieldMask24 = 0xFFFFFF;
constexpr uint32_t kRegisterFloor = 256;

using Maker = std::function<Descriptor(World&)>;

Maker modexp_maker(int class_code, int handle, const BIGNUM* modulus) {
  return [=](World& world) {
    Bn base = bn_random_below(world.bench.rng, modulus);
    Bn exponent = bn_word(world.bench.rng.next() | 1ull << 63);
    return modexp_job(world, class_code, handle, base.get(), exponent.get(), kExponentBits);
  };
}

// one job in two is C256 on the P-256 prime, the other C384 on the P-384 prime
Maker small_maker() {
  return [](World& world) {
    const bool wide = world.bench.rng.below(2);
    const Curve& curve = curve_for_class(wide ? C384 : C256);
    return modexp_maker(wide ? C384 : C256, wide ? 91 : 89, curve.p.get())(world);
  };
}

Maker ecdh_maker() {
  return [](World& world) {
    Bn d = random_scalar(world.bench, C256);
    Point peer = random_point(world.bench, C256);
    return ecdh_job(world, C256, d.get(), 0, peer.x.get(), peer.y.get());
  };
}

Maker x25519_maker() {
  return [](World& world) {
    const Bytes scalar = world.bench.rng.bytes(32);
    return x25519_job(world, &scalar, 0, world.bench.rng.bytes(32));
  };
}

// one queue of a tenant that keeps depth jobs without a record
struct Flow {
  int queue = 0;
  uint8_t tenant = 0;
  int class_code = C256;
  Maker make;
  int depth = 2;
  int budget = -1;  // jobs left to send, -1 for no limit
  bool feeding = true;
  int records = 0;
  std::map<uint16_t, Descriptor> pending;  // ring index to the job without a record
};

Flow make_flow(int queue, uint8_t tenant, int class_code, Maker make, int depth, int budget = -1) {
  Flow flow;
  flow.queue = queue;
  flow.tenant = tenant;
  flow.class_code = class_code;
  flow.make = std::move(make);
  flow.depth = depth;
  flow.budget = budget;
  return flow;
}

// an own modulus of the class, set up on the tenant's queue
Bn own_modulus(World& world, int queue, int class_code, int handle) {
  Bn modulus = modulus_of_bits(world.bench, class_info(class_code).bits);
  world.submit(queue, world.key_setup(KEY_MOD, class_code, handle, bn_to_be(modulus.get(), class_info(class_code).bytes)));
  return modulus;
}

void submit_job(World& world, Flow& flow, bool doorbell = true) {
  const Descriptor desc = flow.make(world);
  const uint16_t index = world.submit(flow.queue, desc, doorbell);
  flow.pending[index] = desc;
  if (flow.budget > 0) flow.budget--;
}

bool take_record(World& world, Flow& flow, Done& done) {
  if (!world.host.poll(flow.queue, done)) return false;
  if (!flow.pending.erase(done.record.index))
    fail("queue " + std::to_string(flow.queue) + " wrote a second record for index " +
         std::to_string(done.record.index));
  flow.records++;
  return true;
}

// every record against the model, then the backlogs topped up
void serve(World& world, std::vector<Flow>& flows, bool feed = true) {
  for (Flow& flow : flows) {
    Done done;
    while (take_record(world, flow, done)) {
      world.check(done);
      if (done.desc.opcode != OP_KEY_SETUP) continue;
      expect_status(done, ST_OK);
      for (Flow& other : flows) other.feeding |= other.tenant == flow.tenant;
    }
    while (feed && flow.feeding && flow.budget != 0 && static_cast<int>(flow.pending.size()) < flow.depth)
      submit_job(world, flow);
  }
}

size_t jobs_left(const std::vector<Flow>& flows) {
  size_t left = 0;
  for (const Flow& flow : flows) left += flow.pending.size();
  return left;
}

void drain(World& world, std::vector<Flow>& flows, uint64_t limit, const std::string& when) {
  const uint64_t end = world.bench.cycle() + limit;
  for (;;) {
    serve(world, flows, false);
    if (!jobs_left(flows)) return;
    if (world.bench.cycle() > end) {
      std::string left;
      for (const Flow& flow : flows)
        if (!flow.pending.empty())
          left += " queue " + std::to_string(flow.queue) + " " + std::to_string(flow.pending.size());
      fail(std::to_string(jobs_left(flows)) + " jobs had no record " + std::to_string(limit) + " cycles after " +
           when + ":" + left);
    }
    world.bench.tick(256);
  }
}

uint32_t queue_read(Bench& bench, int queue, uint16_t offset) { return bench.read(reg::queue(queue, offset)); }

// no record beyond the last job, and the indices of every queue agree with the host
void expect_quiet(World& world, std::vector<Flow>& flows) {
  world.bench.tick(3000);
  for (Flow& flow : flows) {
    Done extra;
    if (take_record(world, flow, extra))
      fail("queue " + std::to_string(flow.queue) + " wrote a record for index " +
           std::to_string(extra.record.index) + " after its last job was done");
    const uint32_t head = queue_read(world.bench, flow.queue, reg::Q_HEAD);
    const uint32_t tail = queue_read(world.bench, flow.queue, reg::Q_TAIL);
    const uint32_t cpl_tail = queue_read(world.bench, flow.queue, reg::Q_CPL_TAIL);
    if (head != tail || cpl_tail != world.host.cpl_head(flow.queue))
      fail("queue " + std::to_string(flow.queue) + " ends with HEAD " + std::to_string(head) + ", TAIL " +
           std::to_string(tail) + " and CPL_TAIL " + std::to_string(cpl_tail) + " against " +
           std::to_string(world.host.cpl_head(flow.queue)) + " records read");
    if (queue_read(world.bench, flow.queue, reg::Q_ERROR))
      fail("queue " + std::to_string(flow.queue) + " ends with ERROR set");
  }
}

// a register write, its response and the value read back
void expect_write(Bench& bench, uint16_t address, uint32_t data, uint8_t response, uint32_t readback,
                  const std::string& what) {
  uint8_t resp = 0xFF;
  bench.write(address, data, &resp);
  if (resp != response)
    fail(what + ": write of " + hex(data) + " answered " + std::to_string(resp) + ", expected " +
         std::to_string(response));
  const uint32_t seen = bench.read(address);
  if (seen != readback) fail(what + ": write of " + hex(data) + " reads back " + hex(seen) + ", expected " + hex(readback));
}

uint32_t stored_24(uint32_t value) { return std::max(value & kFieldMask24, kRegisterFloor); }

}  // namespace

// Eight tenants or more of mixed operations and classes while WEIGHT and QUANTUM change under
// them, then eight queues of one-segment MODEXP jobs whose lane-cycles over a window after the
// last change must follow the new weights within the fair-share bound of the architecture
// document.
WDW_TEST(sched_config_weights) {
  World world(bench);
  world.start();
  Watch watch;
  watch.begin();
  const Curve& p256 = curve_for_class(C256);
  const Curve& p384 = curve_for_class(C384);

  // mixed traffic of eight tenants, queue 9 sharing the C1024 key of queue 3's tenant
  Bn n1024 = modulus_of_bits(bench, 1024);
  Bn n2048 = modulus_of_bits(bench, 2048);
  std::vector<Flow> mixed;
  mixed.push_back(make_flow(1, 0x11, C256, modexp_maker(C256, 89, p256.p.get()), 3));
  mixed.push_back(make_flow(2, 0x12, C384, modexp_maker(C384, 91, p384.p.get()), 3));
  mixed.push_back(make_flow(3, 0x13, C1024, modexp_maker(C1024, 0, n1024.get()), 2));
  mixed.push_back(make_flow(4, 0x14, C2048, modexp_maker(C2048, 10, n2048.get()), 2));
  mixed.push_back(make_flow(5, 0x15, C256, ecdh_maker(), 1, 1));
  mixed.push_back(make_flow(6, 0x16, C256, x25519_maker(), 1, 1));
  mixed.push_back(make_flow(7, 0x17, C256, modexp_maker(C256, 90, p256.n.get()), 3));
  mixed.push_back(make_flow(8, 0x18, C384, modexp_maker(C384, 93, p384.n.get()), 3));
  mixed.push_back(make_flow(9, 0x13, C1024, modexp_maker(C1024, 0, n1024.get()), 2));
  for (const Flow& flow : mixed) world.queue(flow.queue, flow.tenant, 4);

  // the own keys are set up under the traffic of the others, whose jobs need none
  auto setup = [&](Flow& flow, int class_code, int handle, const BIGNUM* modulus) {
    const Descriptor desc =
        world.key_setup(KEY_MOD, class_code, handle, bn_to_be(modulus, class_info(class_code).bytes));
    flow.pending[world.submit(flow.queue, desc)] = desc;
  };
  setup(mixed[2], C1024, 0, n1024.get());
  setup(mixed[3], C2048, 10, n2048.get());
  for (Flow& flow : mixed) flow.feeding = flow.tenant != 0x13 && flow.tenant != 0x14;

  // WEIGHT and QUANTUM rewritten at random times, the edges of both fields included
  const std::vector<uint32_t> weight_values = {1, 255, 0, 256, 2, 128};
  const std::vector<uint32_t> quantum_values = {0, 255, 256, kFieldMask24, 65536, 4096};
  std::map<int, uint32_t> weight;
  for (const Flow& flow : mixed) weight[flow.queue] = 1;
  uint32_t quantum = 65536;
  int changes = 0;
  serve(world, mixed);
  const uint64_t mixed_start = bench.cycle();
  uint64_t mixed_end = 0;
  constexpr uint64_t kAfterSetup = 60000;
  uint64_t next_change = bench.cycle() + bench.rng.range(2000, 20000);
  while (!mixed_end || bench.cycle() < mixed_end) {
    bench.tick(256);
    serve(world, mixed);
    if (!mixed_end && mixed[2].feeding && mixed[3].feeding) mixed_end = bench.cycle() + kAfterSetup;
    if (bench.cycle() - mixed_start > 1000000) fail("the key setups of queues 3 and 4 did not end");
    if (bench.cycle() < next_change) continue;
    next_change = bench.cycle() + bench.rng.range(5000, 25000);
    const size_t pick = changes < 12 ? static_cast<size_t>(changes / 2) : bench.rng.below(6);
    if (changes % 2 == 0) {
      const int q = mixed[bench.rng.below(static_cast<uint32_t>(mixed.size()))].queue;
      uint32_t value = weight_values[pick];
      if (pick >= 4) value = bench.rng.range(1, 255);
      const bool valid = value >= 1 && value <= 255;
      if (valid) weight[q] = value;
      expect_write(bench, reg::queue(q, reg::Q_WEIGHT), value, valid ? 0 : kRespSlverr, weight[q],
                   "WEIGHT of queue " + std::to_string(q));
    } else {
      uint32_t value = quantum_values[pick];
      if (pick >= 5) value = bench.rng.range(1, kFieldMask24);
      quantum = stored_24(value);
      expect_write(bench, reg::QUANTUM, value, 0, quantum, "QUANTUM");
    }
    changes++;
  }
  for (Flow& flow : mixed) flow.feeding = false;
  drain(world, mixed, 1200000, "the mixed traffic stopped");
  std::printf("sched_config_weights: %d changes of WEIGHT and QUANTUM under mixed traffic from cycle %llu, keys set up "
              "by cycle %llu, drained at cycle %llu\n",
              changes, static_cast<unsigned long long>(mixed_start), static_cast<unsigned long long>(mixed_end - kAfterSetup),
              static_cast<unsigned long long>(bench.cycle()));
  expect_quiet(world, mixed);

  // Eight queues of one-segment jobs in the eight bank sets. Six submitted under a QUOTA of 16
  // leave a waiting head while a queue holds fewer than six of the bank sets.
  constexpr int kQueues = 8;
  constexpr uint32_t kSlice = 1024;
  constexpr uint32_t kFinalQuantum = 65536;
  const int final_weights[kQueues] = {1, 1, 2, 2, 3, 4, 6, 8};
  std::vector<Flow> small;
  for (int i = 0; i < kQueues; i++) {
    small.push_back(make_flow(20 + i, static_cast<uint8_t>(0x20 + i), C384, small_maker(), 6));
    world.queue(20 + i, static_cast<uint8_t>(0x20 + i), 16, 5);
  }
  bench.write(reg::SLICE, kSlice);
  for (Flow& flow : small) {
    weight[flow.queue] = bench.rng.range(1, 16);
    bench.write(reg::queue(flow.queue, reg::Q_WEIGHT), weight[flow.queue]);
  }
  quantum = 4096u << bench.rng.below(4);
  bench.write(reg::QUANTUM, quantum);
  serve(world, small);

  // three rounds of changes of running queues, then the final weights all at one time
  for (int round = 0; round < 3; round++) {
    const uint64_t until = bench.cycle() + bench.rng.range(10000, 20000);
    while (bench.cycle() < until) {
      bench.tick(128);
      serve(world, small);
    }
    for (int i = 0; i < 3; i++) {
      const int q = small[bench.rng.below(kQueues)].queue;
      weight[q] = bench.rng.range(1, 16);
      bench.write(reg::queue(q, reg::Q_WEIGHT), weight[q]);
    }
    if (bench.rng.below(2)) {
      quantum = 4096u << bench.rng.below(4);
      bench.write(reg::QUANTUM, quantum);
    }
  }

  // the credit given before the change is used up before the window starts, at 48 of the 64
  // lanes in every cycle at the least
  uint64_t old_credit = 0;
  for (const Flow& flow : small) old_credit += static_cast<uint64_t>(weight[flow.queue]) * quantum;
  std::vector<int> order = {0, 1, 2, 3, 4, 5, 6, 7};
  for (int i = kQueues - 1; i > 0; i--) std::swap(order[i], order[bench.rng.below(static_cast<uint32_t>(i + 1))]);
  std::map<int, int> final_weight;
  for (int i = 0; i < kQueues; i++) {
    final_weight[small[i].queue] = final_weights[order[i]];
    bench.write(reg::queue(small[i].queue, reg::Q_WEIGHT), static_cast<uint32_t>(final_weights[order[i]]));
  }
  bench.write(reg::QUANTUM, kFinalQuantum);
  const uint64_t settle = 20000 + old_credit / 48;
  std::printf("sched_config_weights: final weights at cycle %llu, window after %llu cycles\n",
              static_cast<unsigned long long>(bench.cycle()), static_cast<unsigned long long>(settle));
  const uint64_t settle_end = bench.cycle() + settle;
  while (bench.cycle() < settle_end) {
    bench.tick(128);
    serve(world, small);
  }

  // the window
  constexpr uint64_t kWindow = 450000;
  std::map<int, uint64_t> start;
  for (const Flow& flow : small) start[flow.queue] = read_counter(bench, stats::lane_cycles(flow.queue));
  const size_t window_events = watch.size();
  const uint64_t window_start = bench.cycle();
  while (bench.cycle() - window_start < kWindow) {
    bench.tick(128);
    serve(world, small);
  }
  std::map<int, uint64_t> received;
  uint64_t used = 0;
  for (const Flow& flow : small) {
    received[flow.queue] = read_counter(bench, stats::lane_cycles(flow.queue)) - start[flow.queue];
    used += received[flow.queue];
  }
  for (Flow& flow : small) flow.feeding = false;
  drain(world, small, 600000, "the window");
  expect_quiet(world, small);

  // J is the largest charge of one job that ran in the window: its active cycles and, for every
  // start, the swap allowance and one C384 multiplication, because a charge begins at the swap
  // decision while the displaced job still drains
  struct Span {
    int class_code = C256;
    uint64_t rise = 0;
    uint64_t active = 0;
    uint64_t starts = 0;
  };
  std::map<int, Span> spans;
  uint64_t largest_job = 0;
  for (size_t i = 0; i < watch.size(); i++) {
    const WatchEvent& event = watch.events()[i];
    if (event.slot < 0) continue;
    Span& span = spans[event.slot];
    if (event.kind == EV_START) span = Span{watch_job(event).class_code, 0, 0, 0};
    if (event.kind == EV_RUN_RISE) {
      span.rise = event.cycle;
      span.starts++;
    }
    if (event.kind == EV_RUN_FALL) span.active += event.cycle - span.rise;
    if (event.kind == EV_RETIRE && i >= window_events) {
      const uint64_t charge = static_cast<uint64_t>(job_lanes(span.class_code)) *
                              (span.active + span.starts * (mm_latency(C384) + kSwapCycles));
      largest_job = std::max(largest_job, charge);
    }
  }
  expect(largest_job > 0, "no job retired in the window");

  // the bound of the architecture document (section Fair-share bound), per queue:
  // WEIGHT * QUANTUM + 64 (SLICE + L_MM + 40) + J, with L_MM of C384, the largest class of the
  // mix, and 64 lanes times one charge period at each end of the window, because a periodic
  // charge may land between the reads of two counters
  const uint64_t ring_term = 64ull * (kSlice + mm_latency(C384) + kSwapCycles);
  const uint64_t read_term = 2ull * 64 * kChargePeriod;
  int total_weight = 0;
  for (const auto& entry : final_weight) total_weight += entry.second;
  std::printf("sched_config_weights: window of %llu cycles, %llu lane-cycles used, QUANTUM %u, SLICE %u, J %llu, "
              "ring term %llu\n",
              static_cast<unsigned long long>(kWindow), static_cast<unsigned long long>(used), kFinalQuantum, kSlice,
              static_cast<unsigned long long>(largest_job), static_cast<unsigned long long>(ring_term));
  std::string worst;
  double worst_ratio = 0;
  for (const Flow& flow : small) {
    const int q = flow.queue;
    const double share = static_cast<double>(used) * final_weight[q] / total_weight;
    const double deviation = static_cast<double>(received[q]) - share;
    const uint64_t bound = static_cast<uint64_t>(final_weight[q]) * kFinalQuantum + ring_term + largest_job + read_term;
    const double ratio = std::fabs(deviation) / static_cast<double>(bound);
    std::printf("sched_config_weights seed=%llu queue %d weight %d received %llu share %.0f deviation %+.0f bound "
                "%llu (%.2f of it)\n",
                static_cast<unsigned long long>(bench.seed), q, final_weight[q],
                static_cast<unsigned long long>(received[q]), share, deviation,
                static_cast<unsigned long long>(bound), ratio);
    if (ratio > worst_ratio) {
      worst_ratio = ratio;
      worst = "queue " + std::to_string(q) + " of weight " + std::to_string(final_weight[q]) + " received " +
              std::to_string(received[q]) + " lane-cycles against a share of " + std::to_string(share) +
              ", off by more than its bound of " + std::to_string(bound);
    }
  }

  if (worst_ratio > 1) fail(worst);
  world.finish_test();
  print_cycles(bench, "sched_config_weights");
}

namespace {

// the observation outputs sampled in every cycle, register accesses included
class Observer {
 public:
  Observer(World& world, const std::map<int, int>& class_of) : world_(world), class_of_(class_of) {
    world.host.release_records = false;
  }
  ~Observer() { world_.host.release_records = true; }

  void tick(uint64_t count = 1) {
    for (uint64_t i = 0; i < count; i++) {
      world_.bench.tick();
      sample();
    }
  }

  uint8_t write(uint16_t address, uint32_t data) {
    Bench& bench = world_.bench;
    bench.start_write(address, data, false);
    const uint64_t limit = bench.cycle() + 2000;
    while (bench.lite.busy()) {
      if (bench.cycle() > limit) fail("write of " + hex(address) + " got no response");
      tick();
    }
    return bench.lite.write_resp;
  }

  uint32_t read(uint16_t address) {
    Bench& bench = world_.bench;
    bench.start_read(address, false);
    const uint64_t limit = bench.cycle() + 2000;
    while (bench.lite.busy()) {
      if (bench.cycle() > limit) fail("read of " + hex(address) + " got no response");
      tick();
    }
    if (bench.lite.read_resp) fail("read of " + hex(address) + " answered " + std::to_string(bench.lite.read_resp));
    return bench.lite.read_data;
  }

  // a gap runs from the cycle a queue's job stops to the cycle a job of that queue runs again,
  // with the largest class that ran on the job's segments in between
  struct Gap {
    uint64_t stopped = 0;
    uint64_t resumed = 0;
    uint32_t segments = 0;
    int largest = -1;
  };
  std::map<int, std::vector<Gap>> gaps;

 private:
  void sample() {
    const uint64_t now = world_.bench.cycle();
    const Vwdw_top& top = *world_.bench.top;
    std::map<int, uint32_t> seen;
    for (int s = 0; s < kSegments; s++)
      if (top.o_dbg_seg_valid >> s & 1) seen[static_cast<int>(top.o_dbg_seg_queue >> (6 * s) & 63)] |= 1u << s;
    for (const auto& entry : seen) {
      const std::string where = "queue " + std::to_string(entry.first) + " at cycle " + std::to_string(now);
      if (!class_of_.count(entry.first)) fail("a job of " + where + " runs on the ring");
      const uint32_t mask = entry.second;
      const int wanted = class_info(class_of_.at(entry.first)).segments;
      const bool whole = wanted == 4   ? mask == 0xF
                         : wanted == 2 ? mask == 0x3 || mask == 0xC
                                       : __builtin_popcount(mask) == 1;
      if (!whole) fail("the job of " + where + " runs on segments " + hex(mask));
    }
    for (const auto& entry : running_)
      if (!seen.count(entry.first)) open_[entry.first] = Gap{now, 0, entry.second, -1};
    for (const auto& entry : seen) {
      auto waiting = open_.find(entry.first);
      if (waiting == open_.end()) continue;
      waiting->second.resumed = now;
      gaps[entry.first].push_back(waiting->second);
      open_.erase(waiting);
    }
    for (auto& entry : open_)
      for (const auto& other : seen)
        if (other.second & entry.second.segments)
          entry.second.largest = std::max(entry.second.largest, class_of_.at(other.first));
    running_ = seen;
  }

  World& world_;
  std::map<int, int> class_of_;
  std::map<int, Gap> open_;
  std::map<int, uint32_t> running_;
};

// a SLICE write, from the cycle it was issued to the cycle its response came back
struct SliceWrite {
  uint64_t issued;
  uint64_t answered;
  uint32_t before;
  uint32_t after;
};

}  // namespace

// SLICE raised and lowered at random times under traffic of seven tenants, one job per queue
// at a time, and the wait of every preempted job from its eligibility checked against the bound
// of the SLICE in force
WDW_TEST(sched_config_slice) {
  World world(bench);
  world.start();
  const Curve& p384 = curve_for_class(C384);
  const Curve& p256 = curve_for_class(C256);

  // the two C2048 queues belong to one tenant and share its key
  world.queue(60, 0x40, 1);
  world.queue(61, 0x40, 1);
  world.queue(62, 0x42, 1);
  Bn n2048 = own_modulus(world, 60, C2048, 0);
  Bn n1024 = own_modulus(world, 62, C1024, 10);
  for (int q : {60, 62}) expect_status(world.finish(q, 1500000), ST_OK);
  std::vector<Flow> flows;
  flows.push_back(make_flow(60, 0x40, C2048, modexp_maker(C2048, 0, n2048.get()), 2));
  flows.push_back(make_flow(61, 0x40, C2048, modexp_maker(C2048, 0, n2048.get()), 2));
  flows.push_back(make_flow(62, 0x42, C1024, modexp_maker(C1024, 10, n1024.get()), 2));
  flows.push_back(make_flow(63, 0x43, C256, modexp_maker(C256, 89, p256.p.get()), 2));
  flows.push_back(make_flow(56, 0x44, C384, modexp_maker(C384, 91, p384.p.get()), 2));
  flows.push_back(make_flow(57, 0x45, C256, ecdh_maker(), 1, 1));
  flows.push_back(make_flow(58, 0x46, C256, x25519_maker(), 1, 2));
  std::map<int, int> class_of;
  for (const Flow& flow : flows) {
    if (flow.queue != 60 && flow.queue != 61 && flow.queue != 62) world.queue(flow.queue, flow.tenant, 1);
    world.bench.write(reg::queue(flow.queue, reg::Q_WEIGHT), 8);
    class_of[flow.queue] = flow.class_code;
  }

  // a quantum this large keeps every backlogged deficit positive, so a preempted job stays eligible
  bench.write(reg::QUANTUM, kFieldMask24);
  Watch watch;
  watch.begin();
  uint32_t slice = 2048;
  bench.write(reg::SLICE, slice);
  const uint64_t swaps_before = read_counter(bench, stats::SWAPS);
  const size_t logged = bench.axi.log.size();
  Observer observer(world, class_of);

  // records checked and released, doorbells and SLICE writes through the observer
  auto serve_observed = [&](bool feed) {
    for (Flow& flow : flows) {
      Done done;
      bool released = false;
      while (take_record(world, flow, done)) {
        world.check(done);
        released = true;
      }
      if (released) {
        const uint8_t resp = observer.write(reg::queue(flow.queue, reg::Q_CPL_HEAD), world.host.cpl_head(flow.queue));
        if (resp) fail("CPL_HEAD write answered " + std::to_string(resp));
      }
      bool rung = false;
      while (feed && flow.budget != 0 && static_cast<int>(flow.pending.size()) < flow.depth) {
        submit_job(world, flow, false);
        rung = true;
      }
      if (rung) {
        const uint16_t tail = static_cast<uint16_t>(flow.pending.rbegin()->first + 1);
        if (observer.write(reg::queue(flow.queue, reg::Q_TAIL), tail)) fail("TAIL write answered an error");
      }
    }
  };

  // the smallest value, written as 0, 255 and 256, the largest, raises and cuts
  const std::vector<uint32_t> plan = {256,    8192, 0,      4096, kFieldMask24, 300, 65536, 255,
                                      1024,   2048, 100000, 256,  512,          6000};
  std::vector<SliceWrite> writes;
  size_t step = 0;
  uint64_t next_change = bench.cycle() + bench.rng.range(10000, 30000);
  const uint64_t run_start = bench.cycle();
  for (;;) {
    observer.tick(kChargePeriod);
    const bool feeding = step < plan.size();
    serve_observed(feeding);
    if (feeding && bench.cycle() >= next_change) {
      const uint32_t value = plan[step++];
      SliceWrite write{bench.cycle(), 0, slice, stored_24(value)};
      const uint8_t resp = observer.write(reg::SLICE, value);
      write.answered = bench.cycle();
      if (resp) fail("SLICE write of " + hex(value) + " answered " + std::to_string(resp));
      slice = write.after;
      const uint32_t seen = observer.read(reg::SLICE);
      if (seen != slice) fail("SLICE write of " + hex(value) + " reads back " + hex(seen));
      writes.push_back(write);
      // a long slice is held for as long as a short one, so the cut that follows meets jobs waiting
      next_change = bench.cycle() + bench.rng.range(15000, 45000);
    }
    if (!feeding && !jobs_left(flows)) break;
    if (bench.cycle() - run_start > 1300000) fail("the traffic did not drain");
  }
  expect_quiet(world, flows);

  // a gap that holds a completion record write of its queue ends one job, it is no preemption
  std::map<int, std::vector<uint64_t>> records;
  for (size_t i = logged; i < bench.axi.log.size(); i++) {
    const Transfer& transfer = bench.axi.log[i];
    if (!transfer.write) continue;
    for (const Flow& flow : flows) {
      const QueueConfig& ring = world.host.config(flow.queue);
      if (transfer.address >= ring.cpl_base && transfer.address < ring.cpl_base + (16ull << ring.cpl_log2))
        records[flow.queue].push_back(transfer.cycle);
    }
  }

  // The wait is counted from the cycle the job is eligible again, as the bounded-wait monitor
  // reports it, because a preempted job is not eligible while its own drain runs or while the
  // operands of its next instruction are missing (interface specification, Slices and swaps).
  // Its bound is SLICE + L_MM + 40, with the SLICE the timer was loaded with at the last expiry
  // before that cycle, so a raise that lands at an expiry inside the drain counts. A cut ends
  // the slice under way SLICE cycles after its write.
  watch.expect_present();
  std::vector<uint64_t> expiries;
  std::map<int, std::vector<std::pair<uint64_t, uint64_t>>> eligible_waits;
  std::vector<int> slot_queue(8, -1);
  for (size_t i = 0; i < watch.size(); i++) {
    const WatchEvent& event = watch.events()[i];
    const bool in_slots = event.slot >= 0 && event.slot < 8;
    if (event.kind == EV_START && in_slots) slot_queue[event.slot] = watch_job(event).queue;
    if (i < watch.first()) continue;
    // monitor events are sampled one cycle before the observer sees the outputs
    if (event.kind == EV_EXPIRY) expiries.push_back(event.cycle + 1);
    if (event.kind == EV_WAIT_END && in_slots && slot_queue[event.slot] >= 0)
      eligible_waits[slot_queue[event.slot]].push_back({event.cycle + 1, event.value});
  }
  auto slice_at = [&](uint64_t cycle) {
    uint32_t value = 2048;
    for (const SliceWrite& write : writes)
      if (write.issued <= cycle) value = write.answered <= cycle ? write.after : std::max(write.before, write.after);
    return value;
  };

  uint64_t preemptions = 0, never_eligible = 0, over = 0, worst = 0, worst_bound = 0;
  std::string first_over;
  std::map<uint32_t, uint64_t> returns_at, over_at;
  size_t replayed = 0;
  std::fill(slot_queue.begin(), slot_queue.end(), -1);

  // the monitor events around a late return: expiries, and the run edges with the fall flags
  auto print_events = [&](uint64_t from, uint64_t to) {
    for (; replayed < watch.size() && watch.events()[replayed].cycle <= to; replayed++) {
      const WatchEvent& event = watch.events()[replayed];
      if (event.kind == EV_START && event.slot >= 0 && event.slot < 8) slot_queue[event.slot] = watch_job(event).queue;
      if (event.cycle < from) continue;
      if (event.kind == EV_EXPIRY)
        std::printf("  cycle %llu expiry\n", static_cast<unsigned long long>(event.cycle));
      if ((event.kind == EV_RUN_RISE || event.kind == EV_RUN_FALL || event.kind == EV_LAST_RISE) && event.slot >= 0 &&
          event.slot < 8)
        std::printf("  cycle %llu slot %d queue %d %s flags %x\n", static_cast<unsigned long long>(event.cycle),
                    event.slot, slot_queue[event.slot],
                    event.kind == EV_RUN_RISE ? "run rise" : event.kind == EV_RUN_FALL ? "run fall" : "last rise",
                    event.value);
    }
  };
  int printed = 0;
  for (const auto& entry : observer.gaps)
    for (const Observer::Gap& gap : entry.second) {
      bool boundary = false;
      for (uint64_t cycle : records[entry.first]) boundary |= gap.stopped <= cycle && cycle <= gap.resumed;
      if (boundary) continue;
      preemptions++;

      // a return with no eligible wait came while the job was not eligible, so no bound applies
      uint64_t eligible = 0;
      bool found = false;
      for (const auto& wait : eligible_waits[entry.first])
        if (wait.first + 1 >= gap.resumed && wait.first <= gap.resumed + 1) {
          eligible = wait.first - wait.second;
          found = true;
        }
      if (!found) {
        never_eligible++;
        continue;
      }
      if (eligible + 1 < gap.stopped)
        fail("queue " + std::to_string(entry.first) + " was eligible from cycle " + std::to_string(eligible) +
             " but ran until cycle " + std::to_string(gap.stopped));

      const int largest = gap.largest < 0 ? class_of.at(entry.first) : gap.largest;
      uint64_t loaded = 0;
      for (uint64_t cycle : expiries)
        if (cycle <= eligible) loaded = cycle;
      const uint32_t in_force = slice_at(loaded ? loaded : eligible);
      uint64_t deadline = eligible + wait_bound(in_force, largest);
      for (const SliceWrite& write : writes)
        if (write.answered > loaded && write.issued < deadline && write.after < in_force)
          deadline = std::min(deadline, std::max(write.answered, eligible) + wait_bound(write.after, largest));
      returns_at[in_force]++;
      const uint64_t wait = gap.resumed - eligible;
      if (wait > worst) {
        worst = wait;
        worst_bound = deadline - eligible;
      }
      if (gap.resumed > deadline && printed < 4) {
        printed++;
        std::printf("sched_config_slice: queue %d stopped at cycle %llu, eligible from cycle %llu, ran again at cycle "
                    "%llu, bound %llu with SLICE %u, segments %x\n",
                    entry.first, static_cast<unsigned long long>(gap.stopped),
                    static_cast<unsigned long long>(eligible), static_cast<unsigned long long>(gap.resumed),
                    static_cast<unsigned long long>(deadline - eligible), in_force, gap.segments);
        replayed = 0;
        std::fill(slot_queue.begin(), slot_queue.end(), -1);
        print_events(gap.stopped - in_force - 700, gap.resumed + 10);
      }
      if (gap.resumed > deadline) over_at[in_force]++;
      if (gap.resumed > deadline && !over++)
        first_over = "queue " + std::to_string(entry.first) + " eligible from cycle " + std::to_string(eligible) +
                     " and ran again at cycle " + std::to_string(gap.resumed) + ", " +
                     std::to_string(gap.resumed - deadline) + " cycles past its bound with SLICE " +
                     std::to_string(in_force);
    }
  const uint64_t swaps = read_counter(bench, stats::SWAPS) - swaps_before;
  std::printf("sched_config_slice: %zu SLICE writes, %llu returns of preempted jobs, %llu of them not eligible before "
              "they ran, %llu over the bound, longest wait %llu cycles against %llu, SWAPS %llu\n",
              writes.size(), static_cast<unsigned long long>(preemptions),
              static_cast<unsigned long long>(never_eligible), static_cast<unsigned long long>(over),
              static_cast<unsigned long long>(worst), static_cast<unsigned long long>(worst_bound),
              static_cast<unsigned long long>(swaps));
  for (const auto& entry : returns_at)
    std::printf("sched_config_slice: SLICE %u in force at %llu eligible waits, %llu over the bound\n", entry.first,
                static_cast<unsigned long long>(entry.second), static_cast<unsigned long long>(over_at[entry.first]));
  if (over) fail(first_over + ", the first of " + std::to_string(over) + " returns over the bound");
  expect(returns_at.count(256) && returns_at[256] > 0, "no preempted job returned while SLICE was 256");
  expect(swaps == preemptions, "SWAPS counted " + std::to_string(swaps) + " but the observation outputs show " +
                                   std::to_string(preemptions) + " preemptions");
  world.finish_test();
  print_cycles(bench, "sched_config_slice");
}

namespace {

// states of a queue's jobs at one moment, from the monitors and the queue registers
struct Held {
  int in_ring = 0;
  int loading = 0;
  int active = 0;
  int standby = 0;
  int finishing = 0;
  int awaiting_record = 0;
};

// A job is loading from its admission to its first run, active while it runs, standby while
// preempted, and finishing from the end of its program to its retirement.
Held held_jobs(World& world, const Watch& watch, int queue, const Flow& flow, uint64_t enabled) {
  std::vector<SlotView> slots(8);
  std::vector<bool> done(8, false);
  int admitted = 0, started = 0;
  for (const WatchEvent& event : watch.events()) {
    apply_event(slots, event);
    if (event.kind == EV_ADMIT && static_cast<int>(event.value) == queue && event.cycle >= enabled) admitted++;
    if (event.slot < 0 || event.slot >= 8) continue;
    if (event.kind == EV_START) {
      done[event.slot] = false;
      started += watch_job(event).queue == queue && event.cycle >= enabled;
    }
    if (event.kind == EV_DONE_RISE) done[event.slot] = true;
  }
  Held held;
  held.loading = std::max(0, admitted - started);
  int resident = held.loading;
  for (size_t s = 0; s < slots.size(); s++) {
    if (!slots[s].resident || slots[s].job.queue != queue || slots[s].job.sys) continue;
    resident++;
    if (done[s]) held.finishing++;
    else if (slots[s].running) held.active++;
    else if (slots[s].ran) held.standby++;
    else held.loading++;
  }
  const uint32_t head = queue_read(world.bench, queue, reg::Q_HEAD);
  const uint32_t cpl_tail = queue_read(world.bench, queue, reg::Q_CPL_TAIL);
  const int taken = static_cast<int>((head - cpl_tail) & 0xFFFF);
  held.awaiting_record = std::max(0, taken - resident);
  held.in_ring = flow.pending.empty() ? 0 : static_cast<int>((flow.pending.rbegin()->first + 1 - head) & 0xFFFF);
  return held;
}

std::string describe(const Held& held) {
  return std::to_string(held.in_ring) + " in the ring or head buffer, " + std::to_string(held.loading) +
         " loading, " + std::to_string(held.active) + " active, " + std::to_string(held.standby) + " standby, " +
         std::to_string(held.finishing) + " finishing, " + std::to_string(held.awaiting_record) +
         " awaiting their record";
}

}  // namespace

// Queues disabled, halted on a descriptor read and on a completion write, re-enabled and given
// a new QUOTA while they hold jobs in every state, beside other tenants that keep running
WDW_TEST(sched_config_queue_churn) {
  World world(bench);
  world.start();
  Watch watch;
  watch.begin();
  const Curve& p256 = curve_for_class(C256);
  const Curve& p384 = curve_for_class(C384);
  world.queue(32, 0x53, 4);
  Bn n1024 = own_modulus(world, 32, C1024, 0);
  expect_status(world.finish(32, 1500000), ST_OK);

  std::vector<Flow> flows;
  flows.push_back(make_flow(30, 0x51, C256, modexp_maker(C256, 89, p256.p.get()), 6));
  flows.push_back(make_flow(31, 0x52, C384, modexp_maker(C384, 91, p384.p.get()), 6));
  flows.push_back(make_flow(32, 0x53, C1024, modexp_maker(C1024, 0, n1024.get()), 6));
  flows.push_back(make_flow(33, 0x54, C256, modexp_maker(C256, 90, p256.n.get()), 6));
  flows.push_back(make_flow(34, 0x55, C384, modexp_maker(C384, 93, p384.n.get()), 6));
  flows.push_back(make_flow(36, 0x53, C1024, modexp_maker(C1024, 0, n1024.get()), 6));
  flows.push_back(make_flow(35, 0x56, C256, ecdh_maker(), 1, 1));
  flows.push_back(make_flow(37, 0x57, C256, x25519_maker(), 2, 2));
  constexpr size_t kTargets = 6;
  for (const Flow& flow : flows)
    if (flow.queue != 32) world.queue(flow.queue, flow.tenant, 4);
  bench.write(reg::SLICE, 1024);

  // a C1024 job takes about four times the lane-cycles of a C256 one, so its queues get four
  // times the weight and every target takes jobs at a similar rate
  std::map<int, int> weight_of;
  for (const Flow& flow : flows) {
    weight_of[flow.queue] = flow.class_code == C1024 ? 4 : 1;
    bench.write(reg::queue(flow.queue, reg::Q_WEIGHT), static_cast<uint32_t>(weight_of[flow.queue]));
  }
  std::map<int, uint64_t> enabled_at;
  for (const Flow& flow : flows) enabled_at[flow.queue] = bench.cycle();
  std::map<int, int> quota;
  for (const Flow& flow : flows) quota[flow.queue] = 4;

  auto run_for = [&](uint64_t cycles) {
    const uint64_t end = bench.cycle() + cycles;
    while (bench.cycle() < end) {
      bench.tick(128);
      serve(world, flows);
    }
  };

  // the target stays idle or disabled while the others run, for at most limit cycles of traffic
  // and then with their backlogs drained, because the jobs of a disabled queue have no credit
  auto wait_idle = [&](Flow& target, uint64_t limit, const std::string& what) {
    const uint64_t start = bench.cycle();
    for (;;) {
      serve(world, flows, bench.cycle() - start < limit);
      if (!(queue_read(bench, target.queue, reg::Q_CTRL) & reg::QCTRL_BUSY)) {
        std::printf("sched_config_queue_churn: queue %d idle %llu cycles %s%s\n", target.queue,
                    static_cast<unsigned long long>(bench.cycle() - start), what.c_str(),
                    limit && bench.cycle() - start > limit ? ", once the other queues were drained" : "");
        return;
      }
      if (bench.cycle() - start > limit + 600000) fail("queue " + std::to_string(target.queue) + " stayed busy " + what);
      bench.tick(256);
    }
  };

  // after BUSY falls: the taken jobs hold their records, the others are dropped untouched
  auto expect_dropped_untouched = [&](Flow& target, uint32_t head) {
    for (const auto& entry : target.pending) {
      if (entry.first < head) continue;
      expect(world.output_of(entry.second) == world.guard[entry.second.out_addr],
             "a job of queue " + std::to_string(target.queue) + " that was never taken wrote its output");
    }
  };

  // ring and completion ring kept, indices back at 0, the queue enabled again
  auto reenable = [&](Flow& target, int new_quota) {
    QueueConfig config = world.host.config(target.queue);
    config.quota = new_quota;
    config.weight = weight_of[target.queue];
    world.host.configure(config);
    quota[target.queue] = new_quota;
    target.pending.clear();
    target.feeding = true;
    enabled_at[target.queue] = bench.cycle();
  };

  // takes after a QUOTA write, from the admissions the monitors saw and the record writes of the log
  struct QuotaCheck {
    int queue;
    int quota;
    uint64_t enabled;
    uint64_t from;
    uint64_t until;
  };
  std::vector<QuotaCheck> quota_checks;

  // each kind of change meets two of the four moments below, each moment comes twice
  std::vector<std::string> kinds = {"disable", "fetch halt", "record halt", "quota",
                                    "disable", "fetch halt", "record halt", "quota"};
  std::vector<int> moments = {0, 1, 2, 3, 2, 3, 0, 1};
  for (size_t i = kinds.size() - 1; i > 0; i--) {
    const uint32_t other = bench.rng.below(static_cast<uint32_t>(i + 1));
    std::swap(kinds[i], kinds[other]);
    std::swap(moments[i], moments[other]);
  }
  const char* const moment_names[4] = {"at a random time", "after an admission", "after a program end",
                                       "after a retirement"};

  // one cycle after an admission, the end of a program or a retirement of a job of the queue
  auto wait_moment = [&](int q, int moment) {
    if (moment == 0) {
      run_for(bench.rng.range(1000, 12000));
      return;
    }
    std::vector<int> slot_queue(8, -1);
    for (const WatchEvent& event : watch.events())
      if (event.kind == EV_START && event.slot >= 0 && event.slot < 8) slot_queue[event.slot] = watch_job(event).queue;
    size_t mark = watch.size();
    const uint64_t limit = bench.cycle() + 200000;
    for (;;) {
      for (; mark < watch.size(); mark++) {
        const WatchEvent& event = watch.events()[mark];
        const bool own = event.slot >= 0 && event.slot < 8 && slot_queue[event.slot] == q;
        if (event.kind == EV_START && event.slot >= 0 && event.slot < 8) slot_queue[event.slot] = watch_job(event).queue;
        if ((moment == 1 && event.kind == EV_ADMIT && static_cast<int>(event.value) == q) ||
            (moment == 2 && event.kind == EV_DONE_RISE && own) || (moment == 3 && event.kind == EV_RETIRE && own))
          return;
      }
      if (bench.cycle() > limit) fail("queue " + std::to_string(q) + " reached no moment " + moment_names[moment]);
      bench.tick();
      if (bench.cycle() % 128 == 0) serve(world, flows);
    }
  };
  std::map<std::string, Held> reached;
  std::map<std::string, int> aborted_or_unrecorded;

  run_for(20000);
  for (size_t round = 0; round < kinds.size(); round++) {
    const std::string& kind = kinds[round];
    Flow& target = flows[bench.rng.below(kTargets)];
    const int q = target.queue;
    run_for(bench.rng.range(1000, 5000));
    wait_moment(q, moments[round]);
    const Held held = held_jobs(world, watch, q, target, enabled_at[q]);
    std::printf("sched_config_queue_churn: %s of queue %d %s at cycle %llu with %s\n", kind.c_str(), q,
                moment_names[moments[round]], static_cast<unsigned long long>(bench.cycle()), describe(held).c_str());
    Held& tally = reached[kind];
    tally.in_ring += held.in_ring > 0;
    tally.loading += held.loading > 0;
    tally.active += held.active > 0;
    tally.standby += held.standby > 0;
    tally.finishing += held.finishing > 0;
    tally.awaiting_record += held.awaiting_record > 0;

    if (kind == "disable") {
      bench.write(reg::queue(q, reg::Q_CTRL), 0);
      // a job that is loading or preempted keeps BUSY high, so enabling again must be refused
      if (held.loading + held.standby > 0) {
        uint8_t resp = 0;
        bench.write(reg::queue(q, reg::Q_CTRL), reg::QCTRL_ENABLE, &resp);
        expect(resp == kRespSlverr, "enabling busy queue " + std::to_string(q) + " was answered " + std::to_string(resp));
        expect(!(queue_read(bench, q, reg::Q_CTRL) & reg::QCTRL_ENABLE), "a refused enable set ENABLE");
      }
      target.feeding = false;
      wait_idle(target, 40000, "after it was disabled");
      const uint32_t head = queue_read(bench, q, reg::Q_HEAD);
      const uint32_t cpl_tail = queue_read(bench, q, reg::Q_CPL_TAIL);
      serve(world, flows, false);
      expect(head == cpl_tail, "disabled queue " + std::to_string(q) + " went idle with HEAD " +
                                   std::to_string(head) + " and CPL_TAIL " + std::to_string(cpl_tail));
      for (const auto& entry : target.pending)
        expect(entry.first >= head, "job " + std::to_string(entry.first) + " of disabled queue " + std::to_string(q) +
                                        " was taken and has no record");
      expect(queue_read(bench, q, reg::Q_ERROR) == 0, "disabling set ERROR");
      expect_dropped_untouched(target, head);
      reenable(target, bench.rng.range(1, 16));
    } else if (kind == "fetch halt") {
      // The ring entry two after HEAD answers its read with an error, or the next one submitted
      // when the ring holds fewer. The descriptor at HEAD may be in the head buffer and the one
      // after it may be read while the fault is placed, so neither is chosen.
      const QueueConfig& config = world.host.config(q);
      const uint16_t head_now = static_cast<uint16_t>(queue_read(bench, q, reg::Q_HEAD));
      const uint16_t next = target.pending.empty() ? static_cast<uint16_t>(queue_read(bench, q, reg::Q_TAIL))
                                                   : static_cast<uint16_t>(target.pending.rbegin()->first + 1);
      const uint16_t index = static_cast<uint16_t>(next - head_now) > 2 ? static_cast<uint16_t>(head_now + 2) : next;
      const uint64_t entry = config.ring_base + 64ull * (index & ((1u << config.ring_log2) - 1));
      bench.axi.faults.push_back(FaultRange{entry, entry + 64, bench.rng.below(2) ? kRespSlverr : kRespDecerr, true, false});
      for (int i = 0; i < 2; i++) submit_job(world, target);
      target.feeding = false;
      const uint64_t start = bench.cycle();
      while (!(queue_read(bench, q, reg::Q_ERROR) & reg::QERR_FETCH)) {
        if (bench.cycle() - start > 400000) {
          for (const Transfer& transfer : bench.axi.log)
            if (!transfer.write && transfer.address >= config.ring_base &&
                transfer.address < config.ring_base + (64ull << config.ring_log2) && transfer.cycle + 500000 > bench.cycle())
              std::printf("  cycle %llu read of entry %llu, %u beats, response %u\n",
                          static_cast<unsigned long long>(transfer.cycle),
                          static_cast<unsigned long long>((transfer.address - config.ring_base) / 64), transfer.beats,
                          transfer.resp);
          fail("the failed descriptor read of queue " + std::to_string(q) + " at index " + std::to_string(index) +
               " set no FETCH_FAIL, HEAD " + std::to_string(queue_read(bench, q, reg::Q_HEAD)) + ", TAIL " +
               std::to_string(queue_read(bench, q, reg::Q_TAIL)) + ", CPL_TAIL " +
               std::to_string(queue_read(bench, q, reg::Q_CPL_TAIL)) + ", CTRL " +
               hex(queue_read(bench, q, reg::Q_CTRL)) + ", ERROR " + hex(queue_read(bench, q, reg::Q_ERROR)));
        }
        bench.tick(256);
        serve(world, flows);
      }
      expect(queue_read(bench, q, reg::Q_IRQ_STATUS) & reg::QIRQ_ERROR, "FETCH_FAIL set no IRQ_STATUS.ERROR");

      // the jobs taken before the failed entry complete and write their records
      const uint64_t halted = bench.cycle();
      for (;;) {
        serve(world, flows);
        if (target.pending.empty() || target.pending.begin()->first >= index) break;
        if (bench.cycle() - halted > 600000) fail("a job of halted queue " + std::to_string(q) + " had no record");
        bench.tick(256);
      }
      const uint32_t head = queue_read(bench, q, reg::Q_HEAD);
      expect(head == index, "HEAD of the halted queue is " + std::to_string(head) + ", the failed entry " +
                                std::to_string(index));
      bench.write(reg::queue(q, reg::Q_CTRL), 0);
      wait_idle(target, 0, "after its fetch halt");
      expect(queue_read(bench, q, reg::Q_HEAD) == index, "HEAD moved past the failed entry");
      expect(queue_read(bench, q, reg::Q_CPL_TAIL) == index, "CPL_TAIL of the halted queue is not at HEAD");
      expect_dropped_untouched(target, index);
      bench.axi.faults.clear();
      reenable(target, quota[q]);
      expect(queue_read(bench, q, reg::Q_ERROR) == 0, "enabling did not clear ERROR");
    } else if (kind == "record halt") {
      // a record two or three places after the last one written fails
      const QueueConfig& config = world.host.config(q);
      const uint16_t cpl_tail = static_cast<uint16_t>(queue_read(bench, q, reg::Q_CPL_TAIL));
      const uint16_t failing = static_cast<uint16_t>(cpl_tail + 2 + bench.rng.below(2));
      const uint64_t entry = config.cpl_base + 16ull * (failing & ((1u << config.cpl_log2) - 1));
      const uint32_t entries = 1u << config.cpl_log2;
      const Bytes ring_before = bench.memory.read(config.cpl_base, 16u * entries);
      bench.axi.faults.push_back(FaultRange{entry, entry + 16, bench.rng.below(2) ? kRespSlverr : kRespDecerr, false, true});
      const uint64_t start = bench.cycle();
      while (!(queue_read(bench, q, reg::Q_ERROR) & reg::QERR_CPL_WRITE)) {
        if (bench.cycle() - start > 400000) fail("the failed record write of queue " + std::to_string(q) + " set no CPL_WRITE_FAIL");
        bench.tick(256);
        serve(world, flows);
      }
      target.feeding = false;
      expect(queue_read(bench, q, reg::Q_IRQ_STATUS) & reg::QIRQ_ERROR, "CPL_WRITE_FAIL set no IRQ_STATUS.ERROR");
      serve(world, flows, true);
      bench.write(reg::queue(q, reg::Q_CTRL), 0);
      wait_idle(target, 0, "after its record halt");
      serve(world, flows, false);
      const uint32_t head = queue_read(bench, q, reg::Q_HEAD);
      const uint32_t tail_after = queue_read(bench, q, reg::Q_CPL_TAIL);
      expect(tail_after == failing, "CPL_TAIL of the halted queue is " + std::to_string(tail_after) +
                                        ", the failed record " + std::to_string(failing));
      expect(world.host.cpl_head(q) == failing, "the host read " + std::to_string(world.host.cpl_head(q)) +
                                                    " records of a queue whose record " + std::to_string(failing) +
                                                    " failed");
      // the failed entry and those after it, up to the records kept before the fault, are unchanged
      const Bytes ring_after = bench.memory.read(config.cpl_base, 16u * entries);
      for (uint16_t j = failing; j != static_cast<uint16_t>(cpl_tail + entries); j++) {
        const size_t at = 16u * (j & (entries - 1));
        expect(std::equal(ring_after.begin() + at, ring_after.begin() + at + 16, ring_before.begin() + at),
               "queue " + std::to_string(q) + " wrote record " + std::to_string(j) + " after its record " +
                   std::to_string(failing) + " failed");
      }

      // a taken job without a record was stopped or ended, so its output is untouched or exact
      for (const auto& job : target.pending) {
        if (job.first >= head) continue;
        aborted_or_unrecorded[kind]++;
        const Bytes seen = world.output_of(job.second);
        if (seen == world.guard[job.second.out_addr]) continue;
        const Prediction expected = world.model.execute(job.second, target.tenant, world.view());
        expect(expected.status == ST_OK && seen == expected.output,
               "a stopped job of halted queue " + std::to_string(q) + " left a wrong output");
      }
      expect_dropped_untouched(target, head);
      bench.axi.faults.clear();
      reenable(target, quota[q]);
      expect(queue_read(bench, q, reg::Q_ERROR) == 0, "enabling did not clear ERROR");
    } else {
      // an invalid QUOTA is refused whole, then a valid one applies from the next take
      const uint32_t invalid[3] = {0, 17, 32};
      expect_write(bench, reg::queue(q, reg::Q_QUOTA), invalid[bench.rng.below(3)], kRespSlverr,
                   static_cast<uint32_t>(quota[q]), "QUOTA of queue " + std::to_string(q));
      const uint32_t values[5] = {1, 2, 3, 8, 16};
      const int value = static_cast<int>(values[bench.rng.below(5)]);
      expect_write(bench, reg::queue(q, reg::Q_QUOTA), static_cast<uint32_t>(value), 0, static_cast<uint32_t>(value),
                   "QUOTA of queue " + std::to_string(q));
      // the 16-entry ring must hold every job not yet taken, or TAIL would be a host error
      target.depth = std::min(value + 3, 12);
      if (!quota_checks.empty() && quota_checks.back().queue == q && quota_checks.back().until == 0)
        quota_checks.back().until = bench.cycle();
      quota_checks.push_back(QuotaCheck{q, value, enabled_at[q], bench.cycle(), 0});
      quota[q] = value;
      // until the queue takes a job under the new QUOTA, for at most 150,000 cycles, because a
      // QUOTA below the jobs outstanding may hold the next take for longer
      const size_t mark = watch.size();
      const uint64_t limit = bench.cycle() + 150000;
      for (size_t seen = mark; bench.cycle() < limit;) {
        run_for(2048);
        bool taken = false;
        for (; seen < watch.size(); seen++)
          taken |= watch.events()[seen].kind == EV_ADMIT && static_cast<int>(watch.events()[seen].value) == q;
        if (taken) break;
      }
      quota_checks.back().until = bench.cycle();
    }
  }
  for (Flow& flow : flows) flow.feeding = false;
  drain(world, flows, 800000, "the last change");
  expect_quiet(world, flows);

  // A take is allowed only below QUOTA. Counting a record at its write request rather than its
  // response gives no more outstanding jobs than the queue had, so any excess is real.
  int quota_takes = 0;
  for (const QuotaCheck& check : quota_checks) {
    const QueueConfig& config = world.host.config(check.queue);
    std::vector<uint64_t> record_cycles;
    for (const Transfer& transfer : bench.axi.log)
      if (transfer.write && transfer.cycle >= check.enabled && transfer.address >= config.cpl_base &&
          transfer.address < config.cpl_base + (16ull << config.cpl_log2))
        record_cycles.push_back(transfer.cycle);
    std::vector<uint64_t> admit_cycles;
    for (const WatchEvent& event : watch.events())
      if (event.kind == EV_ADMIT && static_cast<int>(event.value) == check.queue &&
          event.cycle >= check.enabled)
        admit_cycles.push_back(event.cycle);
    for (size_t i = 0; i < admit_cycles.size(); i++) {
      const uint64_t cycle = admit_cycles[i];
      if (cycle <= check.from || cycle > check.until) continue;
      const long recorded = std::count_if(record_cycles.begin(), record_cycles.end(), [&](uint64_t c) { return c < cycle; });
      const long outstanding = static_cast<long>(i) - recorded;
      quota_takes++;
      if (outstanding >= check.quota)
        fail("queue " + std::to_string(check.queue) + " took a job at cycle " + std::to_string(cycle) + " with " +
             std::to_string(outstanding) + " outstanding against a QUOTA of " + std::to_string(check.quota));
    }
  }

  for (const auto& entry : reached)
    std::printf("sched_config_queue_churn: %s met jobs in the ring %d times, loading %d, active %d, standby %d, "
                "finishing %d, awaiting a record %d\n",
                entry.first.c_str(), entry.second.in_ring, entry.second.loading, entry.second.active,
                entry.second.standby, entry.second.finishing, entry.second.awaiting_record);
  std::printf("sched_config_queue_churn: %d takes checked against a new QUOTA, %d taken jobs stopped without a record\n",
              quota_takes, aborted_or_unrecorded["record halt"]);
  Held any;
  for (const auto& entry : reached) {
    any.in_ring += entry.second.in_ring;
    any.loading += entry.second.loading;
    any.active += entry.second.active + entry.second.standby;
    any.finishing += entry.second.finishing;
  }
  expect(any.in_ring && any.loading && any.active && any.finishing,
         "the changes did not meet jobs in the ring, loading, running or preempted, and finishing");
  expect(quota_takes > 0, "no take followed a QUOTA change");
  world.finish_test();
  print_cycles(bench, "sched_config_queue_churn");
}

}  // namespace wdw
