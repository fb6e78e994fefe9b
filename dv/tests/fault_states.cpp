#include <cstdio>

#include "support.h"
#include "traffic.h"
#include "watch.h"

namespace wdw {
namespace {

struct Tenant {
  int queue;
  uint8_t id;
  int handle;
  int class_code;
  Bn modulus;
};

Tenant add_tenant(World& world, int queue, uint8_t id, int handle, int class_code) {
  world.queue(queue, id, 4);
  Tenant tenant{queue, id, handle, class_code, modulus_of_bits(world.bench, class_info(class_code).bits)};
  world.submit(queue, world.key_setup(KEY_MOD, class_code, handle,
                                      bn_to_be(tenant.modulus.get(), class_info(class_code).bytes)));
  return tenant;
}

Descriptor tenant_job(World& world, const Tenant& tenant) {
  Bn base = bn_random_below(world.bench.rng, tenant.modulus.get());
  Bn exponent = bn_word(world.bench.rng.next() | (1ull << 63));
  return modexp_job(world, tenant.class_code, tenant.handle, base.get(), exponent.get(), 64);
}

// the faults of one source that the monitor saw for a slot between two event indices
std::vector<FaultSeen> faults_between(const Watch& watch, size_t from, size_t to, int slot, int source) {
  std::vector<FaultSeen> found;
  for (size_t i = from; i < to && i < watch.size(); i++) {
    const WatchEvent& event = watch.events()[i];
    if (event.kind == EV_FAULT && event.slot == slot && fault_seen(event).source == source)
      found.push_back(fault_seen(event));
  }
  return found;
}

std::string state_list(const std::vector<FaultSeen>& faults) {
  std::string text;
  for (const FaultSeen& fault : faults) text += std::string(text.empty() ? "" : ", ") + job_state_name(fault.state);
  return text.empty() ? "none" : text;
}

void expect_untouched(World& world, const Done& done) {
  expect(world.output_of(done.desc) == world.guard[done.desc.out_addr],
         std::string("a job that ended with ") + status_name(done.record.status) + " wrote its output buffer");
}

// one more job of every tenant, each checked against the model
void later_jobs(World& world, const std::vector<const Tenant*>& tenants) {
  std::vector<int> queues;
  for (const Tenant* tenant : tenants) {
    world.submit(tenant->queue, tenant_job(world, *tenant));
    queues.push_back(tenant->queue);
  }
  for (const Done& done : world.host.wait_all(queues, tenants.size(), 1500000)) {
    world.check(done);
    expect_status(done, ST_OK);
  }
}

// A MODEXP of the victim fails on its operand reads while a job of another tenant holds the other
// bank and a C256 job of a third tenant waits. Slow and spread read responses keep the victim's
// later bursts in flight after it first runs. With a 256-cycle slice the victim and the other job
// take turns on the segments, so the failing response can meet the victim in standby. With the
// longest slice the victim starts first and keeps its segments, so the response meets it running.
// The rounds vary the failing burst until the monitors place the finding in the state aimed at.
enum class ReadFault { DmaError, Range };

void operand_fault_case(Bench& bench, ReadFault fault, int aim, const std::string& name) {
  World world(bench);
  world.start();
  Watch watch;
  watch.begin();
  const bool standby = aim == kStateStandby;
  const uint32_t slice = standby ? 256 : 0xFFFFFF;
  bench.write(reg::SLICE, slice);
  bench.write(reg::QUANTUM, 0xFFFFFF);
  Tenant victim = add_tenant(world, 44, 0x71, 0, C2048);
  Tenant other = add_tenant(world, 45, 0x72, 7, C2048);
  Tenant third = add_tenant(world, 46, 0x73, 14, C256);
  for (const Tenant* tenant : {&victim, &other, &third}) expect_status(world.finish(tenant->queue), ST_OK);
  watch.expect_present();

  const uint8_t expected = fault == ReadFault::DmaError ? ST_DMA_READ : ST_RANGE;
  const int source = fault == ReadFault::DmaError ? kFoundDma : kFoundLoad;
  int hits = 0;
  int round = 0;
  for (; round < 10 && hits == 0; round++) {
    size_t mark = watch.size();
    if (standby) {
      world.submit(other.queue, tenant_job(world, other));
      wait_event(bench, watch, mark, started_for(other.queue, kJobModexp), 200000, "the other tenant's start");
    }

    bench.axi.timing.min_latency = 200;
    bench.axi.timing.max_latency = 2500 + 400 * static_cast<uint32_t>(round);
    Descriptor failing = tenant_job(world, victim);
    const size_t bytes = class_info(C2048).bytes;
    uint64_t offset = 0;
    if (fault == ReadFault::DmaError) {
      offset = failing.in_len - 16 * (1 + bench.rng.below(8));
      const uint8_t resp = round % 2 ? kRespDecerr : kRespSlverr;
      bench.axi.faults.push_back(FaultRange{failing.in_addr + offset, failing.in_addr + offset + 16, resp, true, false});
    } else {
      // the base at or just above N fails its check below N once its last word arrives
      Bn base = bn_plus(victim.modulus.get(), bench.rng.below(2));
      bench.memory.write(failing.in_addr, bn_to_be(base.get(), bytes));
    }
    mark = watch.size();
    world.submit(victim.queue, failing);
    const size_t start = wait_event(bench, watch, mark, started_for(victim.queue, kJobModexp), 200000, "the victim's start");
    const int slot = watch.events()[start].slot;
    if (!standby) {
      // the others come once the victim holds the segments, which it then keeps
      wait_event(bench, watch, start, of_slot(EV_RUN_RISE, slot), 100000, "the victim's first run");
      world.submit(other.queue, tenant_job(world, other));
    }
    world.submit(third.queue, tenant_job(world, third));

    for (const Done& done : world.host.wait_all({victim.queue, other.queue, third.queue}, 3, 1500000)) {
      world.check(done);
      if (done.queue == victim.queue) {
        expect_status(done, expected);
        expect_untouched(world, done);
      } else {
        expect_status(done, ST_OK);
      }
    }
    bench.axi.faults.clear();
    bench.axi.timing = MemoryTiming();

    const size_t retire = find_event(watch, start, of_slot(EV_RETIRE, slot));
    const std::vector<FaultSeen> found = faults_between(watch, start, retire, slot, source);
    const std::vector<FaultSeen> done = faults_between(watch, start, retire, slot, kFoundDone);
    expect(!found.empty(), std::string("no ") + fault_source_name(source) + " of the victim's slot was seen");
    for (size_t i = start; i < retire; i++) {
      const WatchEvent& event = watch.events()[i];
      if (event.kind != EV_FAULT || event.slot != slot || fault_seen(event).source != source) continue;
      if (fault_seen(event).state != aim || (fault == ReadFault::DmaError && fault_seen(event).status != 0)) continue;
      hits++;
      const size_t resumed = find_event(watch, i, of_slot(EV_RUN_RISE, slot));
      if (standby) expect(resumed > retire, "the victim ran again after its fault was found in standby");
      break;
    }
    std::printf("%s: round %d, slot %d, fault at input byte %llu, %s found in %s, context done in %s\n", name.c_str(),
                round, slot, static_cast<unsigned long long>(offset), fault_source_name(source),
                state_list(found).c_str(), state_list(done).c_str());
  }
  std::printf("%s: %d of %d rounds met the victim in %s\n", name.c_str(), hits, round, job_state_name(aim));
  expect(hits > 0, std::string("no round met the victim in ") + job_state_name(aim));

  later_jobs(world, {&victim, &other, &third});
  world.finish_test();
  print_cycles(bench, name);
}

}  // namespace

WDW_TEST(top_fault_states_dma_read_running) {
  operand_fault_case(bench, ReadFault::DmaError, kStateRunning, "top_fault_states_dma_read_running");
}

WDW_TEST(top_fault_states_dma_read_standby) {
  operand_fault_case(bench, ReadFault::DmaError, kStateStandby, "top_fault_states_dma_read_standby");
}

WDW_TEST(top_fault_states_range_standby) {
  operand_fault_case(bench, ReadFault::Range, kStateStandby, "top_fault_states_range_standby");
}

// A P-256 ECDH of the victim with a point off the curve fails its on-curve test a few thousand
// cycles after it first runs. It loads in the other bank of a segment that a C2048 MODEXP of
// another tenant holds and takes the segments at the next expiry. SLICE, written just before that
// expiry, places the following one shortly before the victim's program reports done, so that the
// victim leaves between the last multiplication of the test and the failing check. The other job
// starts at the same offset from the expiry in every round, so the victim's swap-in and its time
// to done repeat, and both come from a first round whose slice outlasts the victim. The rounds
// then move the second expiry earlier until the failure is reported in standby.
WDW_TEST(top_fault_states_point_invalid_standby) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  Watch watch;
  watch.begin();
  const uint32_t slice = 0x4000;
  bench.write(reg::SLICE, slice);
  bench.write(reg::QUANTUM, 0xFFFFFF);
  const int queue = 48;
  world.queue(queue, 0x74, 4);
  Tenant other = add_tenant(world, 49, 0x75, 7, C2048);
  expect_status(world.finish(other.queue), ST_OK);
  watch.expect_present();

  auto is_expiry = [](const WatchEvent& event) { return event.kind == EV_EXPIRY; };
  const Curve& p256 = curve_for_class(C256);
  const uint64_t leads[] = {0, 40, 80, 130, 190, 260, 350, 460, 600};
  uint64_t swap_in = 0;
  uint64_t run_to_done = 0;
  bool hit = false;
  int round = 0;
  auto tick_to = [&](uint64_t cycle, const std::string& what) {
    if (bench.cycle() > cycle) fail("cycle " + std::to_string(cycle) + " for " + what + " has passed");
    bench.tick(cycle - bench.cycle());
  };
  for (; round < 9 && !hit; round++) {
    const bool calibration = round == 0;

    // the other tenant's job runs alone from 9,000 cycles before an expiry
    size_t mark = watch.size();
    const size_t grid = wait_event(bench, watch, mark, is_expiry, 2 * slice, "an expiry");
    const uint64_t next = watch.events()[grid].cycle + slice;
    tick_to(next - 9000, "the other tenant's job");
    mark = watch.size();
    world.submit(other.queue, tenant_job(world, other));
    const size_t other_start =
        wait_event(bench, watch, mark, started_for(other.queue, kJobModexp), 4000, "the other tenant's start");
    wait_event(bench, watch, other_start, of_slot(EV_RUN_RISE, watch.events()[other_start].slot), 4000,
               "the other tenant's run");

    // the victim loads in the other bank and waits for the expiry
    tick_to(next - 5000, "the victim's job");
    Bn scalar = random_scalar(bench, C256);
    Bn x = bn_random_below(bench.rng, p256.p.get());
    Bn y = bn_random_below(bench.rng, p256.p.get());
    mark = watch.size();
    world.submit(queue, ecdh_job(world, C256, scalar.get(), 0, x.get(), y.get()));
    const size_t start = wait_event(bench, watch, mark, started_for(queue, kJobEcdh), 4000, "the victim's start");
    const int slot = watch.events()[start].slot;

    // the slice that the expiry starts
    uint64_t length = slice;
    if (!calibration) length = swap_in + run_to_done - leads[round];
    tick_to(next - 200, "the SLICE write");
    expect(find_event(watch, start, of_slot(EV_RUN_RISE, slot)) == watch.size(), "the victim ran before the expiry");
    bench.write(reg::SLICE, static_cast<uint32_t>(length));
    const size_t first = wait_event(bench, watch, start, is_expiry, 1000, "the expiry that starts the victim");
    expect(watch.events()[first].cycle == next, "the expiry came at cycle " +
                                                    std::to_string(watch.events()[first].cycle) + ", not " +
                                                    std::to_string(next));
    const size_t rise = wait_event(bench, watch, first, of_slot(EV_RUN_RISE, slot), 2000, "the victim's first run");
    const uint64_t run_cycle = watch.events()[rise].cycle;
    const uint64_t target = next + length;
    if (calibration) {
      const size_t done = wait_event(bench, watch, rise, of_slot(EV_DONE_RISE, slot), slice, "the victim's done");
      swap_in = run_cycle - next;
      run_to_done = watch.events()[done].cycle - run_cycle;
    }

    for (const Done& done : world.host.wait_all({queue, other.queue}, 2, 1500000)) {
      world.check(done);
      if (done.queue == queue) {
        expect_status(done, ST_POINT_INVALID);
        expect_untouched(world, done);
      } else {
        expect_status(done, ST_OK);
      }
    }

    bench.write(reg::SLICE, slice);

    // the state in which the context reported done with POINT_INVALID
    const size_t retire = find_event(watch, start, of_slot(EV_RETIRE, slot));
    const std::vector<FaultSeen> done = faults_between(watch, start, retire, slot, kFoundDone);
    expect(done.size() == 1 && done[0].status == ST_POINT_INVALID,
           "the victim's context did not end once with POINT_INVALID");
    const size_t fall = find_event(watch, rise, of_slot(EV_RUN_FALL, slot));
    const size_t aimed = find_event(watch, first + 1, is_expiry);
    const uint64_t aimed_cycle = aimed < watch.size() ? watch.events()[aimed].cycle : 0;
    std::printf("top_fault_states_point_invalid_standby: round %d, slot %d, first run at cycle %llu, expiry at %llu "
                "(aimed at %llu), run fell at %llu, POINT_INVALID reported in %s\n",
                round, slot, static_cast<unsigned long long>(run_cycle), static_cast<unsigned long long>(aimed_cycle),
                static_cast<unsigned long long>(target),
                static_cast<unsigned long long>(fall < watch.size() ? watch.events()[fall].cycle : 0),
                job_state_name(done[0].state));
    if (calibration) {
      expect(done[0].state == kStateRunning, "without a second expiry the victim did not end running");
      std::printf("top_fault_states_point_invalid_standby: the victim runs %llu cycles after the expiry and is done "
                  "%llu cycles later\n",
                  static_cast<unsigned long long>(swap_in), static_cast<unsigned long long>(run_to_done));
      continue;
    }
    expect(aimed_cycle == target, "the aimed expiry came at cycle " + std::to_string(aimed_cycle) + ", not " +
                                      std::to_string(target));
    expect(run_cycle - next == swap_in, "the victim ran " + std::to_string(run_cycle - next) +
                                            " cycles after the expiry, not " + std::to_string(swap_in));
    if (done[0].state == kStateStandby) {
      const size_t resumed = find_event(watch, fall, of_slot(EV_RUN_RISE, slot));
      expect(resumed > retire, "the victim ran again after it ended in standby");
      hit = true;
    }
  }
  expect(hit, "no round ended the victim's on-curve test in standby");

  // both tenants are served afterwards
  Point peer = random_point(bench, C256);
  Bn scalar = random_scalar(bench, C256);
  world.submit(queue, ecdh_job(world, C256, scalar.get(), 0, peer.x.get(), peer.y.get()));
  world.submit(other.queue, tenant_job(world, other));
  for (const Done& done : world.host.wait_all({queue, other.queue}, 2, 1500000)) {
    world.check(done);
    if (done.queue == queue) expect_shared(world, done, C256, scalar.get(), peer);
    expect_status(done, ST_OK);
  }
  world.finish_test();
  print_cycles(bench, "top_fault_states_point_invalid_standby");
}

namespace {

// operations and classes as the operation-code and key-type tables list them
bool listed(uint8_t opcode, int class_code, int key_type) {
  if (class_code == 7) return false;
  if (class_code == C4096 && !kHas4096) return false;
  switch (opcode) {
    case OP_MODEXP:
      return true;
    case OP_RSA_PUB:
    case OP_RSA_SIGN:
      return class_code >= C2048;
    case OP_ECDSA_SIGN:
    case OP_ECDSA_VERIFY:
    case OP_ECDH:
      return class_code == C256 || class_code == C384;
    case OP_X25519:
      return class_code == C256 && kHasX25519;
    case OP_KEY_SETUP:
      if (key_type == KEY_MOD) return true;
      if (key_type == KEY_RSA_PUB || key_type == KEY_RSA_CRT) return class_code >= C2048;
      if (key_type == KEY_EC_PRIV) return class_code == C256 || class_code == C384;
      return class_code == C256 && kHasX25519;
    case OP_KEY_DELETE:
      return class_code == C256;
    default:
      return false;
  }
}

// a descriptor whose lengths, fields and flags agree with the buffer table for its class
Descriptor well_formed(World& world, uint8_t opcode, int class_code, int key_type) {
  const size_t b = class_code == 7 ? 32 : class_info(class_code).bytes;
  Rng& rng = world.bench.rng;
  switch (opcode) {
    case OP_MODEXP: {
      Descriptor desc = world.job(opcode, class_code, rng.bytes(2 * b), b);
      desc.exp_bits = static_cast<uint16_t>(8 * b);
      return desc;
    }
    case OP_RSA_PUB:
    case OP_RSA_SIGN:
      return world.job(opcode, class_code, rng.bytes(b), b);
    case OP_ECDSA_SIGN:
      return world.job(opcode, class_code, rng.bytes(2 * b), 2 * b);
    case OP_ECDSA_VERIFY:
      return world.job(opcode, class_code, rng.bytes(5 * b), 0);
    case OP_ECDH:
      return world.job(opcode, class_code, rng.bytes(2 * b), b);
    case OP_X25519:
      return world.job(opcode, class_code, rng.bytes(32), 32);
    case OP_KEY_SETUP: {
      size_t blob = b;
      if (key_type == KEY_RSA_PUB) blob = b + 8;
      if (key_type == KEY_RSA_CRT) blob = 7 * b / 2 + 8;
      if (key_type == KEY_X25519_PRIV) blob = 32;
      return world.key_setup(key_type, class_code, 0, rng.bytes(blob));
    }
    case OP_KEY_DELETE: {
      Descriptor desc = world.key_delete(0);
      desc.class_byte = static_cast<uint8_t>(class_code);
      return desc;
    }
    default:
      return world.job(opcode, class_code, {}, 0);
  }
}

}  // namespace

// Before the engine is booted every descriptor ends at its take checks. One descriptor for each
// operation and class code, and for KEY_SETUP each key type, reaches NOT_READY when the class is
// listed, UNSUPPORTED when it is not and MALFORMED for class code 7, an unknown opcode or
// KEY_DELETE with a class field other than 0, and a copy with its reserved byte set reaches
// MALFORMED. Each status is checked against the listing above and the model. The booted engine
// then runs a key setup and a job of the same tenant.
WDW_TEST(top_fault_states_completion_take) {
  World world(bench);
  world.start(false);
  const int queue = 50;
  world.queue(queue, 0x76, 16, 4);

  struct Case {
    std::string name;
    Descriptor desc;
    uint8_t expected;
  };
  std::vector<Case> cases;
  const uint8_t opcodes[] = {0x7F,           OP_MODEXP, OP_RSA_PUB, OP_RSA_SIGN,  OP_ECDSA_SIGN,
                             OP_ECDSA_VERIFY, OP_ECDH,   OP_X25519,  OP_KEY_SETUP, OP_KEY_DELETE};
  for (uint8_t opcode : opcodes) {
    for (int class_code = 0; class_code < 8; class_code++) {
      std::vector<int> types = {0};
      if (opcode == OP_KEY_SETUP) types = {KEY_MOD, KEY_RSA_PUB, KEY_RSA_CRT, KEY_EC_PRIV, KEY_X25519_PRIV};
      for (int key_type : types) {
        const std::string name = std::string(opcode_name(opcode)) + " class " + std::to_string(class_code) +
                                 (key_type ? " key type " + std::to_string(key_type) : std::string());
        const bool known = opcode != 0x7F && class_code != 7 && (opcode != OP_KEY_DELETE || class_code == 0);
        Descriptor desc = well_formed(world, opcode, class_code, key_type);
        cases.push_back({name, desc, !known ? ST_MALFORMED : listed(opcode, class_code, key_type) ? ST_NOT_READY
                                                                                                   : ST_UNSUPPORTED});
        Descriptor reserved = well_formed(world, opcode, class_code, key_type);
        reserved.reserved3 = 1;
        cases.push_back({name + " with its reserved byte set", reserved, ST_MALFORMED});
      }
    }
  }

  // batches of 8 within the ring of 16
  std::map<uint8_t, int> counts;
  for (size_t first = 0; first < cases.size(); first += 8) {
    const size_t last = std::min(cases.size(), first + 8);
    std::map<uint64_t, const Case*> by_cookie;
    for (size_t i = first; i < last; i++) {
      world.submit(queue, cases[i].desc);
      by_cookie[cases[i].desc.cookie] = &cases[i];
    }
    for (const Done& done : world.host.wait_all({queue}, last - first, 100000)) {
      const Case& entry = *by_cookie.at(done.desc.cookie);
      if (done.record.status != entry.expected)
        fail(entry.name + " ended with " + status_name(done.record.status) + ", expected " +
             status_name(entry.expected));
      world.check(done);
      if (done.desc.out_len) expect_untouched(world, done);
      counts[done.record.status]++;
    }
  }
  std::printf("top_fault_states_completion_take: %zu descriptors, %d NOT_READY, %d UNSUPPORTED, %d MALFORMED\n",
              cases.size(), counts[ST_NOT_READY], counts[ST_UNSUPPORTED], counts[ST_MALFORMED]);

  world.boot();
  Tenant tenant{queue, 0x76, 0, C256, modulus_of_bits(bench, 256)};
  world.submit(queue, world.key_setup(KEY_MOD, C256, 0, bn_to_be(tenant.modulus.get(), 32)));
  expect_status(world.finish(queue), ST_OK);
  world.submit(queue, tenant_job(world, tenant));
  expect_status(world.finish(queue), ST_OK);
  world.finish_test();
  print_cycles(bench, "top_fault_states_completion_take");
}

// The key checks of the take for every operation and listed class that name a key. Another
// tenant owns the C256 MOD key at granule 0, so naming it ends with KEY_OWNER, and a free granule
// ends with KEY_INVALID. KEY_SETUP and KEY_DELETE reach KEY_OWNER at granule 0 and KEY_INVALID at
// a handle above 95 and at a free granule. Each status is checked against the model, and the
// owner's key then serves a job of its own tenant.
WDW_TEST(top_fault_states_completion_keys) {
  World world(bench);
  world.start();
  const int owner_queue = 51, queue = 52;
  world.queue(owner_queue, 0x77, 4);
  world.queue(queue, 0x78, 16, 4);
  Tenant owner{owner_queue, 0x77, 0, C256, modulus_of_bits(bench, 256)};
  world.submit(owner_queue, world.key_setup(KEY_MOD, C256, 0, bn_to_be(owner.modulus.get(), 32)));
  expect_status(world.finish(owner_queue), ST_OK);

  struct Case {
    std::string name;
    Descriptor desc;
    uint8_t expected;
  };
  std::vector<Case> cases;
  const uint8_t named[] = {OP_MODEXP, OP_RSA_PUB, OP_RSA_SIGN, OP_ECDSA_SIGN, OP_ECDH, OP_X25519};
  for (int class_code = 0; class_code < 7; class_code++) {
    for (uint8_t opcode : named) {
      if (!listed(opcode, class_code, 0)) continue;
      const std::string name = std::string(opcode_name(opcode)) + " class " + std::to_string(class_code);
      Descriptor owned = well_formed(world, opcode, class_code, 0);
      owned.handle = 0;
      cases.push_back({name + " naming the other tenant's key", owned, ST_KEY_OWNER});
      Descriptor free = well_formed(world, opcode, class_code, 0);
      free.handle = 40;
      cases.push_back({name + " naming a free granule", free, ST_KEY_INVALID});
    }
    if (!listed(OP_KEY_SETUP, class_code, KEY_MOD)) continue;
    const std::string name = "KEY_SETUP MOD class " + std::to_string(class_code);
    Descriptor over = well_formed(world, OP_KEY_SETUP, class_code, KEY_MOD);
    over.handle = 0;
    cases.push_back({name + " over the other tenant's key", over, ST_KEY_OWNER});
    Descriptor beyond = well_formed(world, OP_KEY_SETUP, class_code, KEY_MOD);
    beyond.handle = 100;
    cases.push_back({name + " at handle 100", beyond, ST_KEY_INVALID});
  }
  cases.push_back({"KEY_DELETE of the other tenant's key", world.key_delete(0), ST_KEY_OWNER});
  cases.push_back({"KEY_DELETE of a free granule", world.key_delete(40), ST_KEY_INVALID});

  std::map<uint8_t, int> counts;
  for (size_t first = 0; first < cases.size(); first += 8) {
    const size_t last = std::min(cases.size(), first + 8);
    std::map<uint64_t, const Case*> by_cookie;
    for (size_t i = first; i < last; i++) {
      world.submit(queue, cases[i].desc);
      by_cookie[cases[i].desc.cookie] = &cases[i];
    }
    for (const Done& done : world.host.wait_all({queue}, last - first, 100000)) {
      const Case& entry = *by_cookie.at(done.desc.cookie);
      if (done.record.status != entry.expected)
        fail(entry.name + " ended with " + status_name(done.record.status) + ", expected " +
             status_name(entry.expected));
      world.check(done);
      if (done.desc.out_len) expect_untouched(world, done);
      counts[done.record.status]++;
    }
  }
  std::printf("top_fault_states_completion_keys: %zu descriptors, %d KEY_OWNER, %d KEY_INVALID\n", cases.size(),
              counts[ST_KEY_OWNER], counts[ST_KEY_INVALID]);

  world.submit(owner_queue, tenant_job(world, owner));
  expect_status(world.finish(owner_queue), ST_OK);
  world.finish_test();
  print_cycles(bench, "top_fault_states_completion_keys");
}

// Run-time statuses over the classes of the operations whose jobs end early or are short. Each
// job ends with DMA_READ from an error on its first input burst, with ABORTED from a queue abort
// while its operands load, and with RANGE from an operand at or above its modulus. MODEXP with an
// 8-bit exponent also ends with OK and with DMA_WRITE from an error on its first output burst, and
// KEY_SETUP of a MOD key ends with DMA_READ and ABORTED. MODEXP runs at C256 to C2048 only,
// because the key setups of C3072 and C4096 would take most of the run. Every status but ABORTED
// and every output is checked against the model, and no failed job writes its output.
WDW_TEST(top_fault_states_completion_run) {
  World world(bench);
  world.start();
  Watch watch;
  watch.begin();
  const int queue = 53;
  world.queue(queue, 0x79, 4);

  // a MOD key of each class up to C2048
  std::map<int, Bn> moduli;
  std::map<int, int> mod_handles;
  const int granules[5] = {1, 2, 4, 5, 7};
  int handle = 0;
  for (int class_code = 0; class_code <= C2048; class_code++) {
    const size_t b = class_info(class_code).bytes;
    moduli.emplace(class_code, modulus_of_bits(bench, class_info(class_code).bits));
    mod_handles[class_code] = handle;
    world.run(queue, world.key_setup(KEY_MOD, class_code, handle, bn_to_be(moduli.at(class_code).get(), b)), ST_OK);
    handle += granules[class_code];
  }

  enum Fault { kNone, kRead, kWrite, kAbort, kRange };
  auto make = [&](uint8_t opcode, int class_code, Fault fault) {
    const size_t b = class_info(class_code).bytes;
    const bool range = fault == kRange;
    switch (opcode) {
      case OP_MODEXP: {
        const BIGNUM* n = moduli.at(class_code).get();
        Bn base = range ? bn_copy(n) : bn_random_below(bench.rng, n);
        return modexp_job(world, class_code, mod_handles.at(class_code), base.get(), bn_word(0xB5).get(), 8);
      }
      case OP_ECDH: {
        Point peer = random_point(bench, class_code);
        Bn scalar = random_scalar(bench, class_code);
        Bn x = range ? bn_copy(curve_for_class(class_code).p.get()) : bn_copy(peer.x.get());
        return ecdh_job(world, class_code, scalar.get(), 0, x.get(), peer.y.get());
      }
      case OP_ECDSA_SIGN: {
        Bn d = random_scalar(bench, class_code);
        Bn nonce = range ? bn_word(0) : random_scalar(bench, class_code);
        return ecdsa_sign_job(world, class_code, 0, bench.rng.bytes(b), nonce.get(), d.get());
      }
      case OP_ECDSA_VERIFY: {
        Point key = random_point(bench, class_code);
        Bn x = range ? bn_copy(curve_for_class(class_code).p.get()) : bn_copy(key.x.get());
        return ecdsa_verify_job(world, class_code, bench.rng.bytes(b), bench.rng.bytes(b), bench.rng.bytes(b), x.get(),
                                key.y.get());
      }
      case OP_X25519: {
        const Bytes scalar = bench.rng.bytes(32);
        return x25519_job(world, &scalar, 0, bench.rng.bytes(32));
      }
      default: {
        Bn modulus = modulus_of_bits(bench, class_info(class_code).bits);
        return world.key_setup(KEY_MOD, class_code, handle, bn_to_be(modulus.get(), b));
      }
    }
  };

  struct Plan {
    uint8_t opcode;
    std::vector<Fault> faults;
  };
  const std::vector<Plan> plans = {
      {OP_MODEXP, {kNone, kRead, kWrite, kAbort, kRange}},
      {OP_ECDH, {kRead, kAbort, kRange}},
      {OP_ECDSA_SIGN, {kRead, kAbort, kRange}},
      {OP_ECDSA_VERIFY, {kRead, kAbort, kRange}},
      {OP_X25519, {kRead, kAbort}},
      {OP_KEY_SETUP, {kRead, kAbort}},
  };
  const uint8_t expected_of[] = {ST_OK, ST_DMA_READ, ST_DMA_WRITE, ST_ABORTED, ST_RANGE};
  int count = 0;
  for (const Plan& plan : plans) {
    for (int class_code = 0; class_code < 7; class_code++) {
      if (!listed(plan.opcode, class_code, plan.opcode == OP_KEY_SETUP ? KEY_MOD : 0)) continue;
      if (plan.opcode == OP_MODEXP && class_code > C2048) continue;
      for (Fault fault : plan.faults) {
        Descriptor desc = make(plan.opcode, class_code, fault);
        if (fault == kRead) bench.axi.faults.push_back(FaultRange{desc.in_addr, desc.in_addr + 16, kRespSlverr, true, false});
        if (fault == kWrite)
          bench.axi.faults.push_back(FaultRange{desc.out_addr, desc.out_addr + 16, kRespDecerr, false, true});
        if (fault == kAbort) {
          bench.axi.timing.min_latency = 3000;
          bench.axi.timing.max_latency = 3000;
        }
        const size_t mark = watch.size();
        world.submit(queue, desc);
        if (fault == kAbort) {
          wait_event(bench, watch, mark,
                     [&](const WatchEvent& event) { return event.kind == EV_START && watch_job(event).queue == queue; },
                     100000, "the start of the job to abort");
          bench.write(reg::queue(queue, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
        }
        Done done = world.host.wait(queue, 1500000);
        const std::string what = std::string(opcode_name(plan.opcode)) + " class " + std::to_string(class_code);
        if (fault != kAbort) world.check(done);
        if (done.record.status != expected_of[fault])
          fail(what + " ended with " + status_name(done.record.status) + ", expected " + status_name(expected_of[fault]));
        if (fault != kNone && fault != kWrite && desc.out_len) expect_untouched(world, done);
        std::printf("top_fault_states_completion_run: %s ended with %s at cycle %llu\n", what.c_str(),
                    status_name(done.record.status), static_cast<unsigned long long>(bench.cycle()));
        bench.axi.faults.clear();
        bench.axi.timing = MemoryTiming();
        count++;
      }
    }
  }
  std::printf("top_fault_states_completion_run: %d jobs ended as planned\n", count);
  watch.expect_present();
  world.finish_test();
  print_cycles(bench, "top_fault_states_completion_run");
}

}  // namespace wdw
