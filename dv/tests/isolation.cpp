#include "traffic.h"

#include <array>
#include <cstdio>
#include <set>

#include "Vwdw_top.h"
#include "spill.h"

namespace wdw {
namespace {

constexpr int kFaultyQueue = 27;
constexpr uint8_t kFaultyTenant = 0x0F;

struct Honest {
  int queue;
  uint8_t tenant;
  int ec_handle;
  int rsa_handle;
  int churn_handle;
  Bn ec_key;
  Bn rsa_n;
  bool churn_busy = false;
  bool churn_present = false;
};

Bn random_scalar(Bench& bench, int class_code) {
  return bn_random_range(bench.rng, bn_word(1).get(), curve_for_class(class_code).n.get());
}

Bytes point_bytes(Bench& bench, int class_code) {
  const Curve& curve = curve_for_class(class_code);
  Point peer = scalar_mult(curve, random_scalar(bench, class_code).get(), generator(curve));
  const size_t b = class_info(class_code).bytes;
  return concat({bn_to_be(peer.x.get(), b), bn_to_be(peer.y.get(), b)});
}

Bn rsa_modulus(Bench& bench) {
  Bn e = bn_word(65537), n = bn_new();
  Bn p = prime_of_bits(bench, 1024, e.get());
  Bn q = prime_of_bits(bench, 1024, e.get());
  BN_mul(n.get(), p.get(), q.get(), bn_ctx());
  return n;
}

// one job of an operation that passes today, valid unless the caller breaks it
Descriptor valid_job(World& world, const Honest& owner, bool use_slots) {
  Bench& bench = world.bench;
  // mostly short jobs, so the traffic stays affordable
  const uint32_t draw = bench.rng.below(16);
  const int pick = draw < 7 ? 2 : draw < 11 ? 1 : draw < 13 ? 0 : draw < 15 ? (kHasX25519 ? 6 : 2) : 5;
  const Curve& p256 = curve_for_class(C256);
  switch (pick) {
    case 0: {
      Descriptor desc = world.job(OP_ECDH, C256, point_bytes(bench, C256), 32);
      if (use_slots) desc.handle = static_cast<uint16_t>(owner.ec_handle);
      else {
        desc = world.job(OP_ECDH, C256, concat({bn_to_be(random_scalar(bench, C256).get(), 32), point_bytes(bench, C256)}),
                         32);
        desc.flags = kFlagKeyInBuffer;
      }
      return desc;
    }
    case 1: {
      Descriptor desc = world.job(OP_RSA_PUB, C2048, bn_to_be(bn_random_below(bench.rng, owner.rsa_n.get()).get(), 256),
                                  256);
      desc.handle = static_cast<uint16_t>(owner.rsa_handle);
      return desc;
    }
    case 6: {
      Descriptor desc = world.job(OP_X25519, C256, concat({bench.rng.bytes(32), bench.rng.bytes(32)}), 32);
      desc.flags = kFlagKeyInBuffer;
      return desc;
    }
    case 5: {
      Descriptor desc = world.job(OP_ECDH, C384, concat({bn_to_be(random_scalar(bench, C384).get(), 48), point_bytes(bench, C384)}),
                                  48);
      desc.flags = kFlagKeyInBuffer;
      return desc;
    }
    default: {
      Bn base = bn_random_below(bench.rng, p256.p.get());
      Bn exponent = bn_word(bench.rng.next() | 1ull << 63);
      return modexp_job(world, C256, 89, base.get(), exponent.get(), 64);
    }
  }
}

struct Sent {
  int queue;
  Descriptor desc;
  uint64_t cycle;
  std::string fault;
};

std::string describe(const Descriptor& desc) {
  char text[128];
  std::snprintf(text, sizeof text, "cookie %llu %s class %d handle %u flags 0x%02x",
                static_cast<unsigned long long>(desc.cookie), opcode_name(desc.opcode), desc.class_byte, desc.handle,
                desc.flags);
  return text;
}

// what the ports show of jobs that never completed
void print_stall(Bench& bench, const std::vector<std::string>& journal, const std::map<uint64_t, Sent>& pending,
                 const std::vector<uint64_t>& aborts, const std::vector<int>& queues) {
  std::printf("doorbells and completion records:\n");
  for (const std::string& line : journal) std::printf("  %s\n", line.c_str());
  std::printf("jobs without a completion record at cycle %llu:\n", static_cast<unsigned long long>(bench.cycle()));
  for (const auto& entry : pending)
    std::printf("  queue %d %s, doorbell at cycle %llu%s%s\n", entry.second.queue, describe(entry.second.desc).c_str(),
                static_cast<unsigned long long>(entry.second.cycle), entry.second.fault.empty() ? "" : ", fault ",
                entry.second.fault.c_str());
  std::printf("aborts of the faulty queue at cycles:");
  for (uint64_t cycle : aborts) std::printf(" %llu", static_cast<unsigned long long>(cycle));
  std::printf("\n");

  for (int q : queues) {
    const uint32_t head = bench.read(reg::queue(q, reg::Q_HEAD)), tail = bench.read(reg::queue(q, reg::Q_TAIL));
    const uint32_t cpl_tail = bench.read(reg::queue(q, reg::Q_CPL_TAIL));
    const uint32_t cpl_head = bench.read(reg::queue(q, reg::Q_CPL_HEAD));
    const uint32_t ctrl = bench.read(reg::queue(q, reg::Q_CTRL)), error = bench.read(reg::queue(q, reg::Q_ERROR));
    const uint32_t irq = bench.read(reg::queue(q, reg::Q_IRQ_STATUS));
    std::printf("  queue %d HEAD %u TAIL %u CPL_TAIL %u CPL_HEAD %u CTRL 0x%x ERROR 0x%x IRQ_STATUS 0x%x", q, head, tail,
                cpl_tail, cpl_head, ctrl, error, irq);
    std::printf(" LANE_CYCLES %llu JOBS_OK %llu JOBS_ERROR %llu\n",
                static_cast<unsigned long long>(read_counter(bench, stats::lane_cycles(q))),
                static_cast<unsigned long long>(read_counter(bench, stats::jobs_ok(q))),
                static_cast<unsigned long long>(read_counter(bench, stats::jobs_error(q))));
  }
  const Counters before = read_counters(bench);

  // observation outputs over 4,096 cycles
  std::array<uint32_t, kSegments> busy{};
  std::array<std::set<int>, kSegments> seen;
  for (int i = 0; i < 4096; i++) {
    for (int s = 0; s < kSegments; s++)
      if (bench.top->o_dbg_seg_valid >> s & 1) {
        busy[s]++;
        seen[s].insert(static_cast<int>(bench.top->o_dbg_seg_queue >> (6 * s) & 63));
      }
    bench.tick();
  }
  const Counters after = read_counters(bench);
  for (int s = 0; s < kSegments; s++) {
    std::printf("  segment %d: valid %u of 4096 cycles, queues", s, busy[s]);
    for (int q : seen[s]) std::printf(" %d", q);
    std::printf(", SEG_BUSY %llu then %llu\n", static_cast<unsigned long long>(before.seg_busy[s]),
                static_cast<unsigned long long>(after.seg_busy[s]));
  }
  std::printf("  SWAPS %llu then %llu, DMA_ERRORS %llu\n", static_cast<unsigned long long>(before.swaps),
              static_cast<unsigned long long>(after.swaps), static_cast<unsigned long long>(after.dma_errors));
}

constexpr int kFaultyModulus = 64;

// honest tenants run mixed traffic while one tenant sends every kind of fault. With spill the
// faulty tenant also sends C2048 exponentiations, which are long enough to be spilled
void isolation_case(Bench& bench, bool spill, const std::string& name) {
  World world(bench);
  world.start();
  std::vector<Honest> honest;
  for (int i = 0; i < 3; i++) {
    Honest tenant{24 + i, static_cast<uint8_t>(0x21 + i), 2 + 12 * i, 3 + 12 * i, 10 + 12 * i,
                  random_scalar(bench, C256), rsa_modulus(bench)};
    world.queue(tenant.queue, tenant.tenant, 6);
    world.submit(tenant.queue, world.key_setup(KEY_EC_PRIV, C256, tenant.ec_handle, bn_to_be(tenant.ec_key.get(), 32)));
    world.submit(tenant.queue,
                 world.key_setup(KEY_RSA_PUB, C2048, tenant.rsa_handle,
                                 concat({bn_to_be(tenant.rsa_n.get(), 256), bn_to_be(bn_word(65537).get(), 8)})));
    honest.push_back(std::move(tenant));
  }

  // the tenants' key setups run side by side
  for (const Honest& tenant : honest)
    for (int i = 0; i < 2; i++) expect_status(world.finish(tenant.queue, 1500000), ST_OK);
  world.queue(kFaultyQueue, kFaultyTenant, 6);
  Honest faulty{kFaultyQueue, kFaultyTenant, 60, 61, 80, random_scalar(bench, C256), bn_copy(honest[0].rsa_n.get())};
  Bn faulty_modulus;
  SpillWatch spill_watch;
  if (spill) {
    faulty_modulus = modulus_of_bits(bench, 2048);
    setup_modulus(world, kFaultyQueue, C2048, kFaultyModulus, faulty_modulus.get());
    enable_spill(world, 8, 1);
    spill_watch.begin(bench);
  }

  // the faulty tenant's jobs, each with its fault
  const char* fault_names[] = {"SLVERR on input",    "DECERR on output",   "malformed",
                               "unsupported size",   "foreign key use",    "foreign key setup",
                               "foreign key delete", "system key setup",   "clean",
                               "C2048 exponentiation"};
  const uint32_t kinds = spill ? 10 : 9;
  std::map<std::string, int> injected;
  std::vector<uint32_t> deck;
  std::string last_fault;
  auto faulty_job = [&]() {
    const Honest& victim = honest[bench.rng.below(3)];

    // kinds are dealt in shuffled rounds, so one seed meets each of them
    if (deck.empty()) {
      for (uint32_t kind = 0; kind < kinds; kind++) deck.push_back(kind);
      for (uint32_t i = kinds - 1; i > 0; i--) std::swap(deck[i], deck[bench.rng.below(i + 1)]);
    }
    const uint32_t kind = deck.back();
    deck.pop_back();
    injected[fault_names[kind]]++;
    last_fault = fault_names[kind];
    Descriptor desc;
    switch (kind) {
      case 0:
        desc = valid_job(world, victim, false);
        bench.axi.faults.push_back(FaultRange{desc.in_addr, desc.in_addr + 16, kRespSlverr, true, false});
        break;
      case 1: {
        const Curve& p256 = curve_for_class(C256);
        desc = modexp_job(world, C256, 89, bn_random_below(bench.rng, p256.p.get()).get(), bn_word(0x8001).get(), 16);
        bench.axi.faults.push_back(FaultRange{desc.out_addr, desc.out_addr + 32, kRespDecerr, false, true});
        break;
      }
      case 2:
        desc = valid_job(world, victim, false);
        desc.tail[bench.rng.below(24)] = 1;
        break;
      case 3:
        desc = valid_job(world, victim, false);
        desc.class_byte = desc.opcode == OP_RSA_PUB ? C256 : C1024;
        break;
      case 4:
        desc = valid_job(world, victim, true);
        if (desc.opcode == OP_MODEXP || desc.flags) {
          desc = world.job(OP_ECDH, C256, point_bytes(bench, C256), 32);
          desc.handle = static_cast<uint16_t>(victim.ec_handle);
        }
        break;
      case 5:
        desc = world.key_setup(KEY_EC_PRIV, C256, victim.ec_handle, bn_to_be(faulty.ec_key.get(), 32));
        break;
      case 6:
        desc = world.key_delete(victim.rsa_handle);
        break;
      case 7:
        desc = world.key_setup(KEY_EC_PRIV, C256, kFirstSystemGranule + bench.rng.below(7),
                               bn_to_be(faulty.ec_key.get(), 32));
        break;
      case 9: {
        Bn base = bn_random_below(bench.rng, faulty_modulus.get());
        desc = modexp_job(world, C2048, kFaultyModulus, base.get(), bn_word(bench.rng.next() | 1ull << 63).get(), 64);
        break;
      }
      default:
        desc = valid_job(world, victim, false);
        break;
    }
    return desc;
  };

  // honest key churn runs one operation at a time on granules that no other job names
  auto churn_job = [&](Honest& tenant) {
    tenant.churn_busy = true;
    if (tenant.churn_present) return world.key_delete(tenant.churn_handle);
    return world.key_setup(KEY_EC_PRIV, C256, tenant.churn_handle, bn_to_be(random_scalar(bench, C256).get(), 32));
  };

  std::map<uint64_t, uint64_t> faulty_submitted;
  std::map<uint64_t, Sent> pending;
  std::vector<std::string> journal;
  auto note_sent = [&](const Sent& sent) {
    pending[sent.desc.cookie] = sent;
    journal.push_back("cycle " + std::to_string(sent.cycle) + " queue " + std::to_string(sent.queue) + " doorbell " +
                      describe(sent.desc) + (sent.fault.empty() ? "" : ", fault " + sent.fault));
  };
  uint64_t last_record = bench.cycle();
  auto note_done = [&](const Done& done) {
    last_record = bench.cycle();
    pending.erase(done.desc.cookie);
    journal.push_back("cycle " + std::to_string(done.done_cycle) + " queue " + std::to_string(done.queue) +
                      " record cookie " + std::to_string(done.desc.cookie) + " " + status_name(done.record.status));
  };
  std::vector<uint64_t> aborts;
  std::map<int, size_t> outstanding;
  std::map<uint64_t, bool> churn_cookies;
  const int honest_total = 24, faulty_total = 18;
  int honest_sent = 0, faulty_sent = 0, honest_done = 0, faulty_done = 0, aborted = 0;
  const uint64_t start = bench.cycle();

  while (honest_done < honest_total || faulty_done < faulty_total) {
    for (Honest& tenant : honest) {
      if (honest_sent < honest_total && outstanding[tenant.queue] < 4) {
        Descriptor desc = !tenant.churn_busy && bench.rng.percent(25) ? churn_job(tenant)
                                                                     : valid_job(world, tenant, bench.rng.percent(50));
        if (desc.opcode == OP_KEY_SETUP || desc.opcode == OP_KEY_DELETE) churn_cookies[desc.cookie] = true;
        world.submit(tenant.queue, desc);
        note_sent(Sent{tenant.queue, desc, bench.cycle(), ""});
        outstanding[tenant.queue]++;
        honest_sent++;
      }
      Done done;
      while (world.host.poll(tenant.queue, done)) {
        note_done(done);
        world.check(done);
        if (churn_cookies.count(done.desc.cookie)) {
          tenant.churn_busy = false;
          tenant.churn_present = done.desc.opcode == OP_KEY_SETUP && done.record.status == ST_OK;
        }
        outstanding[tenant.queue]--;
        honest_done++;
      }
    }

    if (faulty_sent < faulty_total && outstanding[kFaultyQueue] < 4) {
      Descriptor desc = faulty_job();
      faulty_submitted[desc.cookie] = bench.cycle();
      world.submit(kFaultyQueue, desc);
      note_sent(Sent{kFaultyQueue, desc, bench.cycle(), last_fault});
      outstanding[kFaultyQueue]++;
      faulty_sent++;
    }
    if (bench.rng.percent(1) && outstanding[kFaultyQueue]) {
      aborts.push_back(bench.cycle());
      journal.push_back("cycle " + std::to_string(bench.cycle()) + " queue 27 ABORT");
      bench.write(reg::queue(kFaultyQueue, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
    }
    Done done;
    while (world.host.poll(kFaultyQueue, done)) {
      note_done(done);
      outstanding[kFaultyQueue]--;
      faulty_done++;
      bool abort_met = false;
      for (uint64_t cycle : aborts) abort_met |= cycle >= faulty_submitted[done.desc.cookie];
      if (done.record.status == ST_ABORTED && abort_met) {
        expect(world.output_of(done.desc) == world.guard[done.desc.out_addr], "an aborted job wrote its output");
        aborted++;
        continue;
      }
      world.check(done);
    }
    bench.tick(64);
    if (bench.cycle() - start > 5000000 || bench.cycle() - last_record > 1500000) {
      print_stall(bench, journal, pending, aborts, {24, 25, 26, kFaultyQueue});
      fail("the mixed traffic did not finish");
    }
  }

  expect(bench.read(reg::queue(kFaultyQueue, reg::Q_ERROR)) == 0, "job faults halted the faulty queue");
  for (const Honest& tenant : honest)
    expect(bench.read(reg::queue(tenant.queue, reg::Q_ERROR)) == 0, "an honest queue shows an error");
  std::printf("%s: %d honest and %d faulty jobs, %d aborted by %zu aborts; faults:", name.c_str(), honest_done,
              faulty_done, aborted, aborts.size());
  for (const auto& entry : injected) std::printf(" %s %d,", entry.first.c_str(), entry.second);
  std::printf("\n");
  for (uint32_t kind = 0; kind < kinds; kind++)
    expect(injected.count(fault_names[kind]), std::string("no faulty job had the fault ") + fault_names[kind]);
  if (spill) {
    const SpillHistory history = spill_watch.history();
    spill_watch.print(history);
    spill_watch.check(history);
    spill_watch.check_counters(bench, history, {24, 25, 26, kFaultyQueue});
    if (!history.ok_spills(kFaultyQueue)) fail("no job of the faulty tenant was spilled");
  }
  world.finish_test();
  print_cycles(bench, name);
}

}  // namespace

WDW_TEST(top_isolation) { isolation_case(bench, false, "top_isolation"); }
WDW_TEST(top_isolation_spill) { isolation_case(bench, true, "top_isolation_spill"); }

}  // namespace wdw
