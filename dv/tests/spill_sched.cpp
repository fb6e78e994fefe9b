#include "spill.h"

#include <algorithm>
#include <cstdio>

#include "support.h"
#include "traffic.h"
#include "verilated.h"

#include "Vwdw_top.h"

namespace wdw {

SpillArea enable_spill(World& world, int records, int hold) {
  Bench& bench = world.bench;
  SpillArea area;
  area.records = records;
  area.base = world.host.alloc(spill::STRIDE * records, spill::STRIDE);
  world.claim(area.base, spill::STRIDE * records, world.host.system_requester);

  uint8_t resp = 0;
  bench.write(spill::BASE_LO, static_cast<uint32_t>(area.base), &resp);
  expect(resp == kRespOkay, "SPILL_BASE_LO write answered " + std::to_string(resp));
  bench.write(spill::BASE_HI, static_cast<uint32_t>(area.base >> 32), &resp);
  expect(resp == kRespOkay, "SPILL_BASE_HI write answered " + std::to_string(resp));
  const uint32_t ctrl =
      spill::CTRL_ENABLE | static_cast<uint32_t>(hold) << 8 | static_cast<uint32_t>(records) << 16;
  bench.write(spill::CTRL, ctrl, &resp);
  expect(resp == kRespOkay, "SPILL_CTRL write answered " + std::to_string(resp));

  const uint64_t base = bench.read(spill::BASE_LO) | static_cast<uint64_t>(bench.read(spill::BASE_HI)) << 32;
  if (base != area.base) fail("SPILL_BASE reads " + hex(base) + " after a write of " + hex(area.base));
  if (bench.read(spill::CTRL) != ctrl) fail("SPILL_CTRL reads " + hex(bench.read(spill::CTRL)));

  // the key is drawn as the scrub ends, so it is ready long before any test starts
  if (!(bench.read(spill::STATUS) & spill::STATUS_KEY_READY)) fail("SPILL_STATUS.KEY_READY is 0");
  return area;
}

void disable_spill(Bench& bench) {
  const uint32_t ctrl = bench.read(spill::CTRL);
  bench.write(spill::CTRL, ctrl & ~spill::CTRL_ENABLE);
}

size_t SpillHistory::ok_spills(int queue) const {
  size_t count = 0;
  for (const RecordMove& spill : spills) count += spill.ok && spill.queue == queue;
  return count;
}

size_t SpillHistory::ok_restores(int queue) const {
  size_t count = 0;
  for (const RecordMove& restore : restores) count += restore.ok && restore.queue == queue;
  return count;
}

void SpillWatch::begin(Bench& bench) {
  watch.begin();
  offset_ = bench.cycle() - bench.context->time();
  seg_valid_ = bench.top->o_dbg_seg_valid;
  for (int s = 0; s < kSegments; s++) seg_queue_[s] = bench.top->o_dbg_seg_queue >> (6 * s) & 63;
}

SpillHistory SpillWatch::history() const {
  SpillHistory out;
  std::map<int, int> queue_of_job;
  std::map<int, bool> split_job;
  std::map<int, size_t> open_spill, open_restore;
  const std::vector<WatchEvent>& events = watch.events();
  for (size_t i = watch.first(); i < events.size(); i++) {
    const WatchEvent& event = events[i];
    const uint32_t value = event.value;
    const int job = static_cast<int>(value >> 8 & 15), record = static_cast<int>(value >> 12 & 7);
    switch (event.kind) {
      case EV_SPILL_TAKE: {
        RecordMove spill;
        spill.take = event.cycle;
        spill.queue = static_cast<int>(value & 0xFF);
        spill.job = job;
        spill.record = record;
        spill.slots.push_back(event.slot);
        if (value >> 15 & 1) spill.slots.push_back(static_cast<int>(value >> 16 & 7));
        queue_of_job[job] = spill.queue;
        split_job[job] = spill.slots.size() == 2;
        open_spill[record] = out.spills.size();
        out.spills.push_back(spill);
        break;
      }
      case EV_SPILL_END: {
        const int ended = static_cast<int>(value >> 4 & 7);
        if (!open_spill.count(ended)) fail("spill done for record " + std::to_string(ended) + " without its request");
        RecordMove& spill = out.spills[open_spill[ended]];
        open_spill.erase(ended);
        spill.end = event.cycle;
        spill.ended = true;
        spill.ok = value >> 8 & 1;
        if (static_cast<int>(value & 15) != spill.job) fail("spill done names another job than its request");
        break;
      }
      case EV_RESTORE_TAKE: {
        RecordMove restore;
        restore.take = event.cycle;
        restore.job = static_cast<int>(value & 15);
        restore.record = static_cast<int>(value >> 4 & 7);
        restore.queue = queue_of_job.count(restore.job) ? queue_of_job[restore.job] : -1;
        restore.slots.push_back(event.slot);
        if (split_job.count(restore.job) && split_job[restore.job])
          restore.slots.push_back(static_cast<int>(value >> 8 & 7));
        open_restore[restore.record] = out.restores.size();
        out.restores.push_back(restore);
        break;
      }
      case EV_RESTORE_END: {
        const int ended = static_cast<int>(value >> 4 & 7);
        if (!open_restore.count(ended))
          fail("restore done for record " + std::to_string(ended) + " without its request");
        RecordMove& restore = out.restores[open_restore[ended]];
        open_restore.erase(ended);
        restore.end = event.cycle;
        restore.ended = true;
        restore.status = static_cast<int>(value >> 8 & 0xFF);
        restore.ok = restore.status == ST_OK;
        break;
      }
      default:
        break;
    }
  }
  return out;
}

uint64_t SpillWatch::queue_on_segments(int queue, uint64_t from, uint64_t to) const {
  uint32_t valid = seg_valid_;
  uint32_t queues[4] = {seg_queue_[0], seg_queue_[1], seg_queue_[2], seg_queue_[3]};
  auto holds = [&] {
    for (int s = 0; s < kSegments; s++)
      if ((valid >> s & 1) && static_cast<int>(queues[s]) == queue) return true;
    return false;
  };
  const std::vector<WatchEvent>& events = watch.events();
  for (size_t i = watch.first(); i < events.size(); i++) {
    const WatchEvent& event = events[i];
    if (event.cycle > to) break;
    if (event.cycle >= from && holds()) return event.cycle;
    if (event.kind != EV_SEG_QUEUE) continue;
    valid = (valid & ~(1u << event.slot)) | (event.value >> 8 & 1) << event.slot;
    queues[event.slot] = event.value & 0xFF;
    if (event.cycle >= from && holds()) return event.cycle;
  }
  return holds() ? std::max<uint64_t>(from, 1) : 0;
}

void SpillWatch::check(const SpillHistory& history) const {
  const std::vector<WatchEvent>& events = watch.events();
  auto next_of_slot = [&](int kind, int slot, uint64_t after) -> const WatchEvent* {
    for (size_t i = watch.first(); i < events.size(); i++)
      if (events[i].kind == kind && events[i].slot == slot && events[i].cycle >= after) return &events[i];
    return nullptr;
  };
  auto run_between = [&](int slot, uint64_t from, uint64_t to) -> const WatchEvent* {
    const WatchEvent* rise = next_of_slot(EV_RUN_RISE, slot, from);
    return rise && rise->cycle <= to ? rise : nullptr;
  };

  for (const RecordMove& spill : history.spills) {
    const std::string what = "the spill of queue " + std::to_string(spill.queue) + " at cycle " +
                             std::to_string(spill.take) + " (record " + std::to_string(spill.record) + ")";
    if (!spill.ended) fail(what + " never ended");
    for (int slot : spill.slots) {
      if (const WatchEvent* rise = run_between(slot, spill.take, spill.end))
        fail("slot " + std::to_string(slot) + " ran at cycle " + std::to_string(rise->cycle) + " during " + what);
      if (!spill.ok) continue;

      // the freed slot and its operand entry before the next job or restore in it
      const WatchEvent* start = next_of_slot(EV_START, slot, spill.end);
      uint64_t reuse = start ? start->cycle : ~uint64_t{0};
      for (const RecordMove& restore : history.restores)
        if (restore.take >= spill.end && std::count(restore.slots.begin(), restore.slots.end(), slot))
          reuse = std::min(reuse, restore.take);
      const WatchEvent* free = next_of_slot(EV_CTX_FREE_RISE, slot, spill.end);
      const WatchEvent* clear = next_of_slot(EV_OB_CLEAR, slot, spill.take);
      const WatchEvent* retire = next_of_slot(EV_RETIRE, slot, spill.end);
      if (!retire || retire->cycle > reuse) fail("slot " + std::to_string(slot) + " was not retired after " + what);
      if (!free || free->cycle > reuse)
        fail("slot " + std::to_string(slot) + " did not read free and zeroized (o_ctx_free) after " + what);
      if (!clear || clear->cycle > reuse)
        fail("the operand entry of slot " + std::to_string(slot) + " was not cleared after " + what);
      if (reuse != ~uint64_t{0} && run_between(slot, spill.end, reuse))
        fail("slot " + std::to_string(slot) + " ran between " + what + " and its next job");
    }
  }

  for (const RecordMove& restore : history.restores) {
    const std::string what = "the restore of queue " + std::to_string(restore.queue) + " at cycle " +
                             std::to_string(restore.take) + " (record " + std::to_string(restore.record) + ")";
    if (!restore.ended) fail(what + " never ended");
    for (int slot : restore.slots)
      if (const WatchEvent* rise = run_between(slot, restore.take, restore.end))
        fail("slot " + std::to_string(slot) + " ran at cycle " + std::to_string(rise->cycle) + " during " + what);
  }
}

void SpillWatch::check_counters(Bench& bench, const SpillHistory& history, const std::vector<int>& queues) const {
  for (int q : queues) {
    size_t fails = 0;
    for (const RecordMove& restore : history.restores) fails += restore.queue == q && !restore.ok;
    const uint64_t spills = read_counter(bench, stats::spills(q));
    const uint64_t restores = read_counter(bench, stats::restores(q));
    const uint64_t failed = read_counter(bench, stats::restore_fails(q));
    if (spills != history.ok_spills(q) || restores != history.ok_restores(q) || failed != fails)
      fail("queue " + std::to_string(q) + " counts " + std::to_string(spills) + " spills, " +
           std::to_string(restores) + " restores and " + std::to_string(failed) + " failed restores, the monitor saw " +
           std::to_string(history.ok_spills(q)) + ", " + std::to_string(history.ok_restores(q)) + " and " +
           std::to_string(fails));
  }
}

void SpillWatch::print(const SpillHistory& history) const {
  for (const RecordMove& spill : history.spills) {
    std::printf("spill of queue %d job %d into record %d: cycles %llu to %llu, %s, slots", spill.queue, spill.job,
                spill.record, static_cast<unsigned long long>(spill.take), static_cast<unsigned long long>(spill.end),
                spill.ok ? "ok" : "abandoned");
    for (int slot : spill.slots) std::printf(" %d", slot);
    std::printf("\n");
  }
  for (const RecordMove& restore : history.restores) {
    std::printf("restore of queue %d job %d from record %d: cycles %llu to %llu, status %d, slots", restore.queue,
                restore.job, restore.record, static_cast<unsigned long long>(restore.take),
                static_cast<unsigned long long>(restore.end), restore.status);
    for (int slot : restore.slots) std::printf(" %d", slot);
    std::printf("\n");
  }
}

namespace {

constexpr int kModexpBits = 64;

// C2048 MODEXP record, one section of 64 variables on the whole ring
constexpr uint64_t kModexpRecordBytes = 66640;

struct Tenant {
  int queue;
  uint8_t id;
  int handle;
  Bn modulus;
};

Tenant modexp_tenant(World& world, int queue, uint8_t id, int handle, int quota = 4) {
  world.queue(queue, id, quota);
  Tenant tenant{queue, id, handle, modulus_of_bits(world.bench, 2048)};
  world.submit(queue, world.key_setup(KEY_MOD, C2048, handle, bn_to_be(tenant.modulus.get(), 256)));
  return tenant;
}

Descriptor modexp(World& world, const Tenant& tenant, int exponent_bits = kModexpBits) {
  Bn base = bn_random_below(world.bench.rng, tenant.modulus.get());
  Bytes secret = world.bench.rng.bytes(static_cast<size_t>(exponent_bits / 8));
  secret[0] |= 0x80;
  Bn exponent = bn_from_be(secret);
  return modexp_job(world, C2048, tenant.handle, base.get(), exponent.get(), exponent_bits);
}

// three tenants on the whole ring: two jobs resident, the third waits for a bank set and so
// holds a reservation against them
struct Crowd {
  Tenant first;
  Tenant second;
  Tenant waiting;
  SpillArea area;

  std::vector<int> queues() const { return {first.queue, second.queue, waiting.queue}; }
};

Crowd start_crowd(World& world, uint32_t slice, int quota = 4) {
  world.start();
  Crowd crowd{modexp_tenant(world, 40, 0x41, 0, quota), modexp_tenant(world, 42, 0x43, 8, quota),
              modexp_tenant(world, 41, 0x42, 16, quota), SpillArea()};
  for (const Tenant* tenant : {&crowd.first, &crowd.second, &crowd.waiting})
    expect_status(world.finish(tenant->queue, 1500000), ST_OK);

  // enabling a queue again zeroes its deficit, which its key setup has driven far below zero
  for (const Tenant* tenant : {&crowd.first, &crowd.second, &crowd.waiting})
    world.queue(tenant->queue, tenant->id, quota);
  world.bench.write(reg::SLICE, slice);
  clear_counters(world.bench);
  crowd.area = enable_spill(world, 8, 1);
  return crowd;
}

// records checked against the model as they come, until count have arrived
std::map<uint64_t, Done> collect(World& world, const std::vector<int>& queues, size_t count, uint64_t limit) {
  std::map<uint64_t, Done> out;
  world.bench.wait_until(
      [&] {
        world.bench.tick(64);
        Done done;
        for (int q : queues)
          while (world.host.poll(q, done)) {
            world.check(done);
            expect_status(done, ST_OK);
            out[done.desc.cookie] = done;
          }
        return out.size() >= count;
      },
      limit, std::to_string(count) + " completion records");
  return out;
}

// one job of each resident tenant, then the waiting tenant's job, each checked against the model
SpillHistory run_crowd(World& world, const Crowd& crowd, SpillWatch& spill_watch) {
  spill_watch.begin(world.bench);
  world.submit(crowd.first.queue, modexp(world, crowd.first));
  world.submit(crowd.second.queue, modexp(world, crowd.second));
  world.bench.tick(3000);
  world.submit(crowd.waiting.queue, modexp(world, crowd.waiting));
  collect(world, crowd.queues(), 3, 1500000);
  world.bench.tick(200);

  const SpillHistory history = spill_watch.history();
  spill_watch.print(history);
  spill_watch.check(history);
  return history;
}

size_t expiries_between(const Watch& watch, uint64_t from, uint64_t to) {
  size_t count = 0;
  for (size_t i = watch.first(); i < watch.size(); i++) {
    const WatchEvent& event = watch.events()[i];
    count += event.kind == EV_EXPIRY && event.cycle > from && event.cycle < to;
  }
  return count;
}

// the restore that brought the job of a spill back
const RecordMove* restore_after(const SpillHistory& history, const RecordMove& spill) {
  for (const RecordMove& restore : history.restores)
    if (restore.job == spill.job && restore.take > spill.end) return &restore;
  return nullptr;
}

void expect_spill_quiet(Bench& bench) {
  const uint32_t status = bench.read(spill::STATUS);
  if (status & (spill::STATUS_IN_USE | spill::STATUS_WRITE_ERROR | spill::STATUS_INTEGRITY))
    fail("SPILL_STATUS reads " + hex(status) + " once every job has ended");
}

void wait_idle(Bench& bench, int queue, uint64_t limit) {
  bench.wait_until([&] { return !(bench.read(reg::queue(queue, reg::Q_CTRL)) & reg::QCTRL_BUSY); }, limit,
                   "BUSY of queue " + std::to_string(queue) + " to fall");
}

}  // namespace

// a spill that spans two slice expiries, and the job off the segments until its restore has ended
WDW_TEST(top_spill_across_expiries) {
  World world(bench);
  Crowd crowd = start_crowd(world, 1024);
  SpillWatch spill_watch;
  const SpillHistory history = run_crowd(world, crowd, spill_watch);
  spill_watch.check_counters(bench, history, crowd.queues());

  // each queue has one job, so its queue on a segment is that job
  size_t long_spills = 0;
  for (const RecordMove& spill : history.spills) {
    if (!spill.ok) fail("a spill was abandoned without a write error");
    const RecordMove* restore = restore_after(history, spill);
    if (!restore) fail("the job of queue " + std::to_string(spill.queue) + " was never restored");
    if (!restore->ok) fail("a restore ended with status " + std::to_string(restore->status));
    if (const uint64_t seen = spill_watch.queue_on_segments(spill.queue, spill.take, restore->end))
      fail("queue " + std::to_string(spill.queue) + " held a segment at cycle " + std::to_string(seen) +
           ", between its spill at " + std::to_string(spill.take) + " and its restore's end at " +
           std::to_string(restore->end));
    const size_t expiries = expiries_between(spill_watch.watch, spill.take, spill.end);
    std::printf("spill of queue %d: %llu cycles, %zu slice expiries, restored %llu cycles after its end\n",
                spill.queue, static_cast<unsigned long long>(spill.end - spill.take), expiries,
                static_cast<unsigned long long>(restore->take - spill.end));
    long_spills += expiries >= 2;
  }
  if (!long_spills) fail("no spill of a resident queue spanned two slice expiries");
  expect_spill_quiet(bench);
  world.finish_test();
  print_cycles(bench, "top_spill_across_expiries");
}

namespace {

// a queue's only job is spilled and then the queue is disabled, or every queue holds QUOTA 1
// with a second descriptor in its ring
void lone_job_case(Bench& bench, bool quota_one, const std::string& name) {
  World world(bench);
  Crowd crowd = start_crowd(world, 1024, quota_one ? 1 : 4);
  SpillWatch spill_watch;
  spill_watch.begin(bench);

  std::map<int, uint64_t> first_job, second_job;
  auto submit = [&](const Tenant& tenant) {
    Descriptor desc = modexp(world, tenant);
    first_job[tenant.queue] = desc.cookie;
    world.submit(tenant.queue, desc);
    if (quota_one) {
      Descriptor next = modexp(world, tenant);
      second_job[tenant.queue] = next.cookie;
      world.submit(tenant.queue, next);
    }
  };
  submit(crowd.first);
  submit(crowd.second);
  bench.tick(3000);
  submit(crowd.waiting);

  const size_t spilled =
      wait_event(bench, spill_watch.watch, spill_watch.watch.first(),
                 [](const WatchEvent& event) { return event.kind == EV_SPILL_END && (event.value >> 8 & 1); }, 400000,
                 "a spill that ends with its record written");
  const uint64_t spill_end = spill_watch.watch.events()[spilled].cycle;
  RecordMove spill;
  for (const RecordMove& seen : spill_watch.history().spills)
    if (seen.ended && seen.end == spill_end) spill = seen;
  const int queue = spill.queue;
  std::printf("%s: queue %d spilled at cycle %llu\n", name.c_str(), queue, static_cast<unsigned long long>(spill_end));
  if (!quota_one) bench.write(reg::queue(queue, reg::Q_CTRL), 0);

  const size_t expected = quota_one ? 6 : 3;
  const std::vector<int> queues = crowd.queues();
  std::map<uint64_t, Done> done = collect(world, queues, expected, 1500000);
  wait_idle(bench, queue, 20000);
  if (!quota_one)
    for (const Tenant* tenant : {&crowd.first, &crowd.second, &crowd.waiting}) wait_idle(bench, tenant->queue, 20000);

  const SpillHistory history = spill_watch.history();
  spill_watch.print(history);
  spill_watch.check(history);
  spill_watch.check_counters(bench, history, queues);

  // the spilled job keeps its place against QUOTA, so no other job of its queue starts while it is out
  if (quota_one) {
    if (done.at(first_job[queue]).done_cycle > done.at(second_job[queue]).done_cycle)
      fail("the second job of queue " + std::to_string(queue) + " completed before the spilled one");
    const RecordMove* restore = restore_after(history, spill);
    for (size_t i = spill_watch.watch.first(); i < spill_watch.watch.size(); i++) {
      const WatchEvent& event = spill_watch.watch.events()[i];
      if (event.kind == EV_START && watch_job(event).queue == queue && event.cycle > spill.end &&
          (!restore || event.cycle < restore->take))
        fail("a job of queue " + std::to_string(queue) + " started at cycle " + std::to_string(event.cycle) +
             " while its only admitted job was spilled");
    }
  }
  expect_spill_quiet(bench);
  world.finish_test();
  print_cycles(bench, name);
}

}  // namespace

WDW_TEST(top_spill_disabled_queue) { lone_job_case(bench, false, "top_spill_disabled_queue"); }
WDW_TEST(top_spill_quota_one) { lone_job_case(bench, true, "top_spill_quota_one"); }

// every restore of a C2048 MODEXP record at a memory latency of 100 cycles, from the address
// handshake of its first read at the AXI4 port to the restore done of wdw_spill
WDW_TEST(top_restore_rate) {
  World world(bench);
  Crowd crowd = start_crowd(world, 1024);
  fixed_timing(bench, 100);
  SpillWatch spill_watch;
  const size_t logged = bench.axi.log.size();
  const SpillHistory history = run_crowd(world, crowd, spill_watch);
  if (history.restores.empty()) fail("no job was restored");
  double slowest = 1e9;
  for (const RecordMove& restore : history.restores) {
    const uint64_t low = crowd.area.base + spill::STRIDE * restore.record, high = low + spill::STRIDE;
    uint64_t bytes = 0, first = 0;
    for (size_t i = logged; i < bench.axi.log.size(); i++) {
      const Transfer& transfer = bench.axi.log[i];
      const uint64_t cycle = spill_watch.event_cycle(transfer.cycle);
      if (transfer.write || transfer.address < low || transfer.address >= high) continue;
      if (cycle < restore.take || cycle > restore.end) continue;
      if (!first) first = cycle;
      bytes += 16ull * transfer.beats;
    }
    if (bytes != kModexpRecordBytes)
      fail("the restore from record " + std::to_string(restore.record) + " read " + std::to_string(bytes) +
           " bytes, a C2048 MODEXP record holds " + std::to_string(kModexpRecordBytes));
    const double rate = static_cast<double>(bytes) / static_cast<double>(restore.end - first);
    std::printf("restore of queue %d: %llu bytes in %llu cycles, %.2f bytes per cycle, target at least 12\n",
                restore.queue, static_cast<unsigned long long>(bytes),
                static_cast<unsigned long long>(restore.end - first), rate);
    slowest = std::min(slowest, rate);
  }
  if (slowest < 12.0) fail("a restore reached " + std::to_string(slowest) + " bytes per cycle, below 12");
  world.finish_test();
  print_cycles(bench, "top_restore_rate");
}

namespace {

int rsa_key_granules(int class_code) { return key_granules(KEY_RSA_CRT, class_code); }

Descriptor rsa_sign(World& world, int class_code, int handle, const BIGNUM* m) {
  const size_t b = class_info(class_code).bytes;
  Descriptor desc = world.job(OP_RSA_SIGN, class_code, bn_to_be(m, b), b);
  desc.handle = static_cast<uint16_t>(handle);
  return desc;
}

void expect_rsa_signature(World& world, const Done& done, const RsaKey& key, const BIGNUM* m) {
  expect_status(done, ST_OK);
  Bytes signature = world.output_of(done.desc);
  Bytes recovered = evp_rsa_public(key, signature);
  if (recovered.empty() || BN_cmp(bn_from_be(recovered).get(), m) != 0)
    fail("signature " + to_hex(signature) + " does not verify with OpenSSL");
}

// cycle of each read burst that covers the address, as the memory log has them
std::vector<uint64_t> reads_of(const Bench& bench, uint64_t address, size_t from) {
  std::vector<uint64_t> out;
  for (size_t i = from; i < bench.axi.log.size(); i++) {
    const Transfer& transfer = bench.axi.log[i];
    if (!transfer.write && transfer.address <= address && address < transfer.address + 16ull * transfer.beats)
      out.push_back(transfer.cycle);
  }
  return out;
}

}  // namespace

// A C4096 sign spilled during its second half while another tenant's exponentiation with a
// secret exponent takes the freed slot. The other tenant keeps one job on each of two queues
// with QUOTA 1, so the one that waits has no resident job charging its deficit and holds its
// reservation until the set it reserved is spilled and admits it.
WDW_TEST(top_spill_rsa4096_halves) {
  World world(bench);
  world.start();
  if (!kHas4096) fail("the C4096 class is left out of this build");
  bench.watchdog = 16000000;
  const int signer = 30;
  const std::vector<int> others = {31, 32};
  world.queue(signer, 0x31);
  RsaKey key = case_rsa_key(C4096, 3);
  world.run(signer, world.key_setup(KEY_RSA_CRT, C4096, 0, rsa_crt_blob(key, 512)), ST_OK, 4000000);
  Tenant tenant = modexp_tenant(world, others[0], 0x32, rsa_key_granules(C4096), 1);
  expect_status(world.finish(others[0], 1500000), ST_OK);
  world.queue(signer, 0x31);
  for (int q : others) world.queue(q, 0x32, 1);
  clear_counters(bench);
  enable_spill(world, 8, 1);
  SpillWatch spill_watch;
  spill_watch.begin(bench);
  const size_t logged = bench.axi.log.size();

  Bn m = bn_random_below(bench.rng, key.n.get());
  Descriptor sign = rsa_sign(world, C4096, 0, m.get());
  world.submit(signer, sign);
  std::map<int, bool> outstanding;
  size_t other_done = 0;
  Done signed_done;
  bool have_sign = false;
  bench.wait_until(
      [&] {
        for (int q : others)
          if (!outstanding[q]) {
            world.submit(q, modexp(world, tenant, 256));
            outstanding[q] = true;
          }
        bench.tick(256);
        Done done;
        for (int q : others)
          while (world.host.poll(q, done)) {
            world.check(done);
            expect_status(done, ST_OK);
            outstanding[q] = false;
            other_done++;
          }
        if (world.host.poll(signer, done)) {
          signed_done = done;
          have_sign = true;
        }
        return have_sign;
      },
      12000000, "the C4096 sign to complete");
  world.check(signed_done);
  expect_rsa_signature(world, signed_done, key, m.get());
  for (int q : others)
    if (outstanding[q]) collect(world, {q}, 1, 1500000);

  const SpillHistory history = spill_watch.history();
  spill_watch.print(history);
  spill_watch.check(history);
  spill_watch.check_counters(bench, history, {signer, others[0], others[1]});

  // the second read of m starts the second half
  const std::vector<uint64_t> reads = reads_of(bench, sign.in_addr, logged);
  if (reads.size() < 2)
    fail("the sign read its input " + std::to_string(reads.size()) + " times, once per half expected");
  const uint64_t second_half = spill_watch.event_cycle(reads.back());
  size_t between = 0, taken_over = 0;
  for (const RecordMove& spill : history.spills) {
    if (spill.queue != signer || !spill.ok || spill.take < second_half) continue;
    between++;
    const RecordMove* restore = restore_after(history, spill);
    const uint64_t back = restore ? restore->take : ~uint64_t{0};
    for (int slot : spill.slots) {
      const size_t start = find_event(spill_watch.watch, spill_watch.watch.first(), [&](const WatchEvent& event) {
        return event.kind == EV_START && event.slot == slot && event.cycle > spill.end && event.cycle < back &&
               std::count(others.begin(), others.end(), watch_job(event).queue);
      });
      taken_over += start < spill_watch.watch.size();
    }
    std::printf("spill of the sign at cycle %llu in its second half, restored into slot %d from slot %d\n",
                static_cast<unsigned long long>(spill.take), restore ? restore->slots[0] : -1, spill.slots[0]);
  }
  std::printf("top_spill_rsa4096_halves: %zu spills of the sign in its second half, %zu with the other tenant in its "
              "slot, %zu exponentiations of the other tenant\n",
              between, taken_over, other_done);
  if (!between) fail("the sign was never spilled in its second half");
  if (!taken_over) fail("no job of the other tenant ran in a slot the sign was spilled from");
  expect_spill_quiet(bench);
  world.finish_test();
  print_cycles(bench, "top_spill_rsa4096_halves");
}

namespace {

// a job alone takes as many cycles with ENABLE set as with it clear, for every key
void alone_case(Bench& bench, bool rsa, const std::string& name) {
  World world(bench);
  world.start();
  fixed_timing(bench, 100);
  const int q = 0;
  world.queue(q, 1);
  clear_counters(bench);

  std::vector<RsaKey> rsa_keys;
  std::vector<EcKey> ec_keys;
  for (int i = 0; i < 2; i++) {
    if (rsa) {
      rsa_keys.push_back(case_rsa_key(C2048, 10 + i));
      world.run(q,
                world.key_setup(KEY_RSA_CRT, C2048, i * rsa_key_granules(C2048), rsa_crt_blob(rsa_keys.back(), 256)),
                ST_OK, 4000000);
    } else {
      ec_keys.push_back(case_ec_key(C256, 7 + i));
      setup_ec_key(world, q, C256, 8 + i, ec_keys.back().d.get());
    }
  }

  auto measure = [&](int index) {
    if (rsa) {
      Bn m = bn_random_below(bench.rng, rsa_keys[index].n.get());
      const Descriptor desc = rsa_sign(world, C2048, index * rsa_key_granules(C2048), m.get());
      const uint64_t cycles = timed_job(world, q, desc);
      Done done;
      done.desc = desc;
      done.record.status = ST_OK;
      expect_rsa_signature(world, done, rsa_keys[index], m.get());
      return cycles;
    }
    const Bytes digest = bench.rng.bytes(32);
    Bn nonce = random_scalar(bench, C256);
    const Descriptor desc = ecdsa_sign_job(world, C256, 8 + index, digest, nonce.get());
    const uint64_t cycles = timed_job(world, q, desc);
    Done done;
    done.desc = desc;
    done.record.status = ST_OK;
    expect_valid_signature(world, done, C256, digest, ec_keys[index].q);
    return cycles;
  };

  const uint64_t limit = rsa ? 300000 : 450000;
  const uint64_t clear = measure(0);
  const size_t logged = bench.axi.log.size();
  const SpillArea area = enable_spill(world, 8, 1);
  const uint64_t enabled[2] = {measure(0), measure(1)};
  std::printf("%s: %llu cycles with SPILL_CTRL.ENABLE clear, %llu and %llu with it set (two keys), target at most "
              "%llu\n",
              name.c_str(), static_cast<unsigned long long>(clear), static_cast<unsigned long long>(enabled[0]),
              static_cast<unsigned long long>(enabled[1]), static_cast<unsigned long long>(limit));
  for (uint64_t cycles : enabled) {
    if (cycles != clear)
      fail("a job alone took " + std::to_string(cycles) + " cycles with spilling enabled and " + std::to_string(clear) +
           " without");
    if (cycles > limit) fail("a job alone took " + std::to_string(cycles) + " cycles");
  }

  const uint64_t spills = read_counter(bench, stats::spills(q));
  if (spills) fail("a job that ran alone was spilled " + std::to_string(spills) + " times");
  for (size_t i = logged; i < bench.axi.log.size(); i++)
    if (area.holds(bench.axi.log[i].address))
      fail("a transfer reached the spill area at " + hex(bench.axi.log[i].address));
  expect_spill_quiet(bench);
  world.finish_test();
}

}  // namespace

WDW_TEST(top_rsa2048_sign_cycles_spill) { alone_case(bench, true, "top_rsa2048_sign_cycles_spill"); }
WDW_TEST(top_p256_sign_cycles_spill) { alone_case(bench, false, "top_p256_sign_cycles_spill"); }

}  // namespace wdw
