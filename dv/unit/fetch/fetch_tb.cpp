#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vtb_fetch.h"
#include "verilated.h"

namespace {

constexpr int kQueues = 64;
constexpr uint8_t kMalformed = 1;
constexpr uint8_t kUnsupported = 2;
constexpr uint8_t kNotReady = 3;
constexpr uint8_t kScheduled = 0xff;

#ifndef HAS_4096
#define HAS_4096 1
#endif
#ifndef HAS_X25519
#define HAS_X25519 1
#endif

struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed) {}
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }

  uint32_t below(uint32_t n) { return static_cast<uint32_t>(next() % n); }
  bool chance(int percent) { return below(100) < static_cast<uint32_t>(percent); }
};

[[noreturn]] void fail(const std::string& why) {
  std::printf("FAIL fetch: %s\n", why.c_str());
  std::exit(1);
}

uint64_t get_le(const uint8_t* p, int count) {
  uint64_t v = 0;
  for (int i = count - 1; i >= 0; i--) v = (v << 8) | p[i];
  return v;
}

void put_le(uint8_t* p, uint64_t v, int count) {
  for (int i = 0; i < count; i++) p[i] = static_cast<uint8_t>(v >> (8 * i));
}

using Desc = std::array<uint8_t, 64>;

// descriptor rules of the interface specification, written apart from the RTL
const uint32_t kClassBytes[7] = {32, 48, 128, 192, 256, 384, 512};

bool known_op(int op) {
  return op == 0x01 || op == 0x02 || op == 0x03 || op == 0x10 || op == 0x11 || op == 0x12 || op == 0x20 ||
         op == 0x30 || op == 0x31;
}

uint32_t blob_bytes(int type, uint32_t b) {
  switch (type) {
    case 1: return b;
    case 2: return b + 8;
    case 3: return 7 * b / 2 + 8;
    case 4: return b;
    case 5: return 32;
    default: return 0;
  }
}

bool rsa(int cls) { return cls >= 4 && cls <= 6; }
bool curve(int cls) { return cls == 0 || cls == 1; }

uint8_t expected_status(const Desc& d) {
  const int op = d[0];
  const int cls = d[1] & 7;
  const int flags = d[2];
  const int type = flags >> 4;
  const bool kib = flags & 1;
  const uint64_t handle = get_le(&d[4], 2);
  const uint64_t exp_bits = get_le(&d[6], 2);
  const uint64_t in_addr = get_le(&d[8], 8);
  const uint64_t out_addr = get_le(&d[16], 8);
  const uint64_t in_len = get_le(&d[24], 4);
  const uint64_t out_len = get_le(&d[28], 4);
  const uint32_t b = cls < 7 ? kClassBytes[cls] : 0;

  bool names_key = true;
  int allowed = 0;
  uint32_t in_bytes = 0, out_bytes = 0;
  switch (op) {
    case 0x01: in_bytes = 2 * b; out_bytes = b; break;
    case 0x02:
    case 0x03: in_bytes = b; out_bytes = b; break;
    case 0x10: names_key = !kib; allowed = 1; in_bytes = (kib ? 3 : 2) * b; out_bytes = 2 * b; break;
    case 0x11: names_key = false; in_bytes = 5 * b; break;
    case 0x12: names_key = !kib; allowed = 1; in_bytes = (kib ? 3 : 2) * b; out_bytes = b; break;
    case 0x20: names_key = !kib; allowed = 1; in_bytes = kib ? 64 : 32; out_bytes = 32; break;
    case 0x30: allowed = 0xf0; in_bytes = blob_bytes(type, b); break;
    case 0x31: break;
    default: names_key = false;
  }

  bool reserved = false;
  for (int i = 40; i < 64; i++) reserved |= d[i] != 0;
  if (!known_op(op) || cls == 7 || (d[1] & 0xf8) || d[3] || reserved) return kMalformed;
  if (op == 0x31 && cls != 0) return kMalformed;
  if (handle & 0xff80) return kMalformed;
  if (flags & ~allowed) return kMalformed;
  if (op == 0x30 && (type < 1 || type > 5)) return kMalformed;
  if (!names_key && handle) return kMalformed;
  if (op != 0x01 && exp_bits) return kMalformed;
  if ((in_addr & 15) || (out_addr & 15)) return kMalformed;
  if (in_bytes == 0 && in_addr) return kMalformed;
  if (out_bytes == 0 && out_addr) return kMalformed;

  bool class_ok = true;
  switch (op) {
    case 0x02:
    case 0x03: class_ok = rsa(cls); break;
    case 0x10:
    case 0x11:
    case 0x12: class_ok = curve(cls); break;
    case 0x20: class_ok = cls == 0 && HAS_X25519; break;
    case 0x30:
      if (type == 2 || type == 3) class_ok = rsa(cls);
      if (type == 4) class_ok = curve(cls);
      if (type == 5) class_ok = cls == 0 && HAS_X25519;
      break;
    default: break;
  }

  if (cls == 6 && !HAS_4096) class_ok = false;
  if (!class_ok) return kUnsupported;

  if (in_len != in_bytes || out_len != out_bytes) return kMalformed;
  if (op == 0x01 && (exp_bits == 0 || exp_bits > 8 * b)) return kMalformed;
  return 0;
}

Desc good_descriptor(Rng& rng) {
  static const int ops[] = {0x01, 0x02, 0x03, 0x10, 0x11, 0x12, 0x20, 0x30, 0x31};
  for (;;) {
    Desc d{};
    const int op = ops[rng.below(9)];
    int cls = static_cast<int>(rng.below(7));
    int flags = 0;
    if (op == 0x02 || op == 0x03) cls = 4 + rng.below(3);
    if (op >= 0x10 && op <= 0x12) cls = rng.below(2);
    if (op == 0x20 || op == 0x31) cls = 0;
    if ((op == 0x10 || op == 0x12 || op == 0x20) && rng.chance(50)) flags = 1;
    if (op == 0x30) {
      const int type = 1 + rng.below(5);
      if (type == 2 || type == 3) cls = 4 + rng.below(3);
      if (type == 4) cls = rng.below(2);
      if (type == 5) cls = 0;
      flags = type << 4;
    }
    d[0] = op;
    d[1] = cls;
    d[2] = flags;
    const uint32_t b = kClassBytes[cls];
    uint32_t in_bytes = 0, out_bytes = 0;
    bool names_key = true;
    switch (op) {
      case 0x01: in_bytes = 2 * b; out_bytes = b; break;
      case 0x02:
      case 0x03: in_bytes = b; out_bytes = b; break;
      case 0x10: in_bytes = (flags ? 3 : 2) * b; out_bytes = 2 * b; names_key = !flags; break;
      case 0x11: in_bytes = 5 * b; names_key = false; break;
      case 0x12: in_bytes = (flags ? 3 : 2) * b; out_bytes = b; names_key = !flags; break;
      case 0x20: in_bytes = flags ? 64 : 32; out_bytes = 32; names_key = !flags; break;
      case 0x30: in_bytes = blob_bytes(flags >> 4, b); break;
      default: break;
    }
    if (names_key) put_le(&d[4], rng.below(96), 2);
    if (op == 0x01) put_le(&d[6], 1 + rng.below(8 * b), 2);
    if (in_bytes) put_le(&d[8], (rng.next() & 0xffffffffff0ull) | 0x10, 8);
    if (out_bytes) put_le(&d[16], (rng.next() & 0xffffffffff0ull) | 0x10, 8);
    put_le(&d[24], in_bytes, 4);
    put_le(&d[28], out_bytes, 4);
    put_le(&d[32], rng.next(), 8);
    if (expected_status(d) == 0) return d;
  }
}

Desc faulty_descriptor(Rng& rng) {
  Desc d = good_descriptor(rng);
  switch (rng.below(12)) {
    case 0: d[0] = static_cast<uint8_t>(rng.next()); break;
    case 1: d[1] = static_cast<uint8_t>(rng.below(8)); break;
    case 2: d[1] |= 8 << rng.below(5); break;
    case 3: d[2] = static_cast<uint8_t>(rng.next()); break;
    case 4: d[3] = 1 + rng.below(255); break;
    case 5: d[40 + rng.below(24)] = 1 + rng.below(255); break;
    case 6: d[5] |= 1 << rng.below(8); break;
    case 7: put_le(&d[6], rng.below(5000), 2); break;
    case 8: d[8 + 8 * rng.below(2)] |= 1 << rng.below(4); break;
    case 9: d[24 + 4 * rng.below(2)] += 16; break;
    case 10: d[27] = 1; break;
    default: d[1] = static_cast<uint8_t>(rng.below(7)); break;
  }

  return d;
}

// host memory holding the rings
struct Memory {
  std::map<uint64_t, uint8_t> bytes;
  uint8_t get(uint64_t a) const {
    auto it = bytes.find(a);
    return it == bytes.end() ? 0 : it->second;
  }

  void set(uint64_t a, uint8_t v) { bytes[a] = v; }
};

struct Expect {
  Desc desc{};
  uint64_t cookie = 0;
  uint8_t status = 0;
  bool admitted = false;
  bool recorded = false;
  uint64_t retired = 0;
};

struct HostQueue {
  bool enabled = false;
  uint64_t ring_base = 0;
  uint64_t cpl_base = 0;
  int ring_size = 4;
  int cpl_size = 3;
  int quota = 16;
  uint16_t tail = 0;
  uint16_t head = 0;
  uint16_t cpl_head = 0;
  uint16_t cpl_tail = 0;
  bool read_in_flight = false;
  bool halted_cpl = false;
  bool halted_fetch = false;
  bool hw_enabled = false;
  bool resync = false;
  int irq_err_expected = 0;
  int irq_err_seen = 0;
  std::map<uint16_t, Expect> expect;
  uint64_t last_retired = 0;
  std::set<uint16_t> fail_reads;
  std::set<uint16_t> fail_cpls;
  std::vector<bool> unconsumed;
  uint64_t reads = 0;
  bool consume = true;
  uint64_t admits = 0;
  uint64_t written = 0;
};

struct Read {
  int queue;
  uint64_t addr;
  uint64_t ready_at;
  bool err;
};

struct Response {
  int queue;
  uint64_t ready_at;
  bool err;
};

struct Job {
  int queue;
  uint16_t index;
  uint64_t cookie;
  uint8_t status;
  uint64_t done_at;
};

struct Admission {
  int queue;
  uint16_t index;
  uint64_t at;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), top_(new Vtb_fetch) {
    for (int q = 0; q < kQueues; q++) {
      queues_[q].ring_base = 0x100000000ull + 0x100000ull * q;
      queues_[q].cpl_base = 0x200000000ull + 0x10000ull * q;
    }
  }

  ~Bench() { top_->final(); }

  Rng& rng() { return rng_; }
  HostQueue& queue(int q) { return queues_[q]; }
  uint64_t now() const { return now_; }

  // knobs
  int admit_percent = 60;
  int consume_percent = 50;
  int job_min = 4;
  int job_max = 60;
  int ready_percent = 70;
  int beat_percent = 80;
  int abort_percent = 0;
  int max_read_latency = 40;
  bool engine_ready = true;
  bool global_enable = true;

  // counters
  uint64_t records = 0;
  uint64_t local_records = 0;
  uint64_t admissions = 0;
  uint64_t ring_kept = 0;
  std::array<uint64_t, 16> status_count{};

  void reset() {
    top_->i_rst_n = 0;
    top_->i_global_enable = 0;
    top_->i_cfg_write = 0;
    top_->i_queue_abort = 0;
    top_->i_engine_ready = 0;
    top_->i_rd_req_ready = 0;
    top_->i_rd_valid = 0;
    top_->i_wr_req_ready = 0;
    top_->i_wr_ready = 0;
    top_->i_wr_rsp_valid = 0;
    top_->i_admit_valid = 0;
    top_->i_cpl_valid = 0;
    for (int i = 0; i < 10; i++) {
      top_->i_clk = 0;
      top_->eval();
      top_->i_clk = 1;
      top_->eval();
    }
    top_->i_rst_n = 1;
    top_->eval();
    check_space_after_reset();
    // the head buffer scrub takes one cycle per queue
    run(70);
  }

  // every completion ring is empty after reset, so every queue has space at once
  void check_space_after_reset() {
    if (top_->o_cpl_space != ~uint64_t(0)) fail("completion space not all set after reset");
  }

  void enable_queue(int q, int ring_size, int cpl_size, int quota) {
    HostQueue& h = queues_[q];
    if (state(q).busy) fail("enable of a busy queue " + std::to_string(q));
    h.enabled = true;
    h.ring_size = ring_size;
    h.cpl_size = cpl_size;
    h.quota = quota;
    h.tail = h.head = h.cpl_head = h.cpl_tail = 0;
    h.halted_cpl = h.halted_fetch = false;
    h.resync = true;
    h.irq_err_expected = h.irq_err_seen = 0;
    h.expect.clear();
    h.unconsumed.assign(1u << cpl_size, false);
    for (uint32_t i = 0; i < (16u << cpl_size); i++) memory_.set(h.cpl_base + i, 0);
    dirty_.insert(q);
  }

  void set_tail(int q, uint16_t tail) {
    queues_[q].tail = tail;
    dirty_.insert(q);
  }

  // reset in mid traffic, checking that no port offers a transfer while it is held
  void reset_midway() {
    // the other units are held in reset too, so their valids drop
    top_->i_rst_n = 0;
    top_->i_rd_valid = 0;
    top_->i_wr_rsp_valid = 0;
    top_->i_admit_valid = 0;
    top_->i_cpl_valid = 0;
    top_->i_cfg_write = 0;
    top_->i_queue_abort = 0;
    for (int i = 0; i < 8; i++) {
      top_->i_clk = 0;
      top_->eval();
      if (i > 0 && (top_->o_rd_req_valid || top_->o_rd_ready || top_->o_wr_req_valid || top_->o_wr_valid ||
                    top_->o_cpl_ready || top_->o_desc_valid || top_->o_head_valid || top_->o_irq_cpl ||
                    top_->o_irq_err))
        fail("port active during reset");
      top_->i_clk = 1;
      top_->eval();
    }
    for (int q = 0; q < kQueues; q++) {
      HostQueue& h = queues_[q];
      h.enabled = h.hw_enabled = h.resync = false;
      h.halted_cpl = h.halted_fetch = h.read_in_flight = false;
      h.tail = h.head = h.cpl_head = h.cpl_tail = 0;
      h.irq_err_expected = h.irq_err_seen = 0;
      h.expect.clear();
      h.fail_reads.clear();
      h.fail_cpls.clear();
    }
    dirty_.clear();
    reads_.clear();
    responses_.clear();
    jobs_.clear();
    admissions_.clear();
    beat_ = 0;
    cpl_valid_ = false;
    wr_pending_ = false;
    rd_req_presented_ = false;
    top_->i_rst_n = 1;
    top_->eval();
    check_space_after_reset();
    for (int i = 0; i < 70; i++) {
      step();
      if (top_->o_rd_req_valid || top_->o_wr_req_valid) fail("transfer during the head buffer scrub");
    }
    for (int q = 0; q < kQueues; q++) {
      const State s = state(q);
      if (s.busy || s.head || s.cpl_tail || s.fetch_fail || s.cpl_write_fail) fail("queue state after reset");
    }
  }

  void disable_queue(int q) {
    queues_[q].enabled = false;
    dirty_.insert(q);
  }

  void set_quota(int q, int quota) {
    queues_[q].quota = quota;
    dirty_.insert(q);
  }

  int room(int q) const {
    const HostQueue& h = queues_[q];
    return (1 << h.ring_size) - static_cast<uint16_t>(h.tail - h.head);
  }

  void post(int q, const Desc& d) {
    HostQueue& h = queues_[q];
    const uint32_t entries = 1u << h.ring_size;
    const uint64_t addr = h.ring_base + 64ull * (h.tail & (entries - 1));
    for (int i = 0; i < 64; i++) memory_.set(addr + i, d[i]);
    Expect e;
    e.desc = d;
    e.cookie = get_le(&d[32], 8);
    e.status = expected_status(d);
    if (e.status == 0) e.status = kScheduled;
    h.expect[h.tail] = e;
    h.tail++;
    dirty_.insert(q);
  }

  // keep the rings of the given queues filled
  void feed(const std::vector<int>& list, int faulty_percent) {
    for (int q : list) {
      const HostQueue& h = queues_[q];
      if (!h.enabled || h.halted_cpl || h.halted_fetch) continue;
      while (room(q) > 0 && rng_.chance(50))
        post(q, rng_.chance(faulty_percent) ? faulty_descriptor(rng_) : good_descriptor(rng_));
    }
  }

  void step() {
    top_->i_clk = 0;
    top_->eval();
    observe_heads();
    drive();
    top_->eval();
    sample();
    top_->i_clk = 1;
    top_->eval();
    if (top_->i_cfg_write) queues_[top_->i_cfg_queue].hw_enabled = top_->i_cfg_enable;
    now_++;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) step();
  }

  bool idle() {
    if (!jobs_.empty() || !admissions_.empty() || !reads_.empty() || !responses_.empty() || cpl_valid_)
      return false;
    for (int q = 0; q < kQueues; q++) {
      const HostQueue& h = queues_[q];
      if (state(q).busy) return false;
      if (h.enabled && !h.halted_fetch && !h.halted_cpl && h.head != h.tail) return false;
    }
    return true;
  }

  void drain(const char* phase, uint64_t limit = 200000) {
    // let every configuration write reach the engine first
    while (!dirty_.empty()) step();
    run(4);
    for (uint64_t i = 0; i < limit; i++) {
      if (idle()) return;
      step();
    }
    std::printf("jobs %zu admissions %zu reads %zu responses %zu cpl %d\n", jobs_.size(), admissions_.size(),
                reads_.size(), responses_.size(), cpl_valid_);
    for (int q = 0; q < kQueues; q++) {
      const State s = state(q);
      const HostQueue& h = queues_[q];
      if (s.busy || (h.enabled && h.head != h.tail))
        std::printf("queue %d busy %d head %u tail %u hw head %u cpl_tail %u halted %d %d\n", q, s.busy, h.head,
                    h.tail, s.head, s.cpl_tail, h.halted_fetch, h.halted_cpl);
    }
    fail(std::string(phase) + ": queues did not drain");
  }

  // every taken descriptor has exactly one record, nothing else has one
  void audit(const char* phase) {
    for (int q = 0; q < kQueues; q++) {
      HostQueue& h = queues_[q];
      const uint16_t head = state(q).head;
      if (head != h.head) fail(std::string(phase) + ": HEAD mismatch on queue " + std::to_string(q));
      for (auto& [index, e] : h.expect) {
        const bool taken = static_cast<uint16_t>(head - index - 1) < 0x8000;
        if (taken && !e.recorded && !h.halted_cpl)
          fail(std::string(phase) + ": no record on queue " + std::to_string(q) + " index " +
               std::to_string(index));
        if (!taken && e.recorded)
          fail(std::string(phase) + ": record of an untaken descriptor on queue " + std::to_string(q));
      }
      if (h.irq_err_seen != h.irq_err_expected)
        fail(std::string(phase) + ": error interrupts on queue " + std::to_string(q));
      const auto s = state(q);
      if (s.fetch_fail != h.halted_fetch || s.cpl_write_fail != h.halted_cpl)
        fail(std::string(phase) + ": ERROR bits on queue " + std::to_string(q));
    }
  }

  // every descriptor posted on these queues completed
  void audit_all_done(const char* phase, const std::vector<int>& list) {
    for (int q : list)
      for (auto& [index, e] : queues_[q].expect)
        if (!e.recorded) fail(std::string(phase) + ": descriptor left without a record");
  }

  struct State {
    uint16_t head;
    uint16_t cpl_tail;
    bool cpl_write_fail;
    bool fetch_fail;
    bool busy;
  };

  State state(int q) {
    top_->i_state_queue = q;
    top_->eval();
    return State{static_cast<uint16_t>(top_->o_state_head), static_cast<uint16_t>(top_->o_state_cpl_tail),
                 top_->o_state_cpl_write_fail != 0, top_->o_state_fetch_fail != 0, top_->o_state_busy != 0};
  }

  std::vector<int> read_order;

 private:
  // the engine's HEAD is the take counter of the reference
  void observe_heads() {
    for (int q = 0; q < kQueues; q++) {
      HostQueue& h = queues_[q];
      if (!h.enabled && h.head == 0 && h.expect.empty()) continue;
      const State s = state(q);
      if (h.resync) {
        if (s.head != 0 || !h.hw_enabled) continue;
        h.resync = false;
      }
      const uint16_t moved = static_cast<uint16_t>(s.head - h.head);
      if (moved > 1) fail("HEAD of queue " + std::to_string(q) + " jumped");
      if (moved == 1) {
        auto it = h.expect.find(h.head);
        if (it == h.expect.end()) fail("take of an unposted descriptor on queue " + std::to_string(q));
        if (!it->second.admitted) it->second.retired = ++retire_count_;
        h.head = s.head;
      }
      if (h.enabled && !h.halted_cpl) {
        const uint16_t outstanding = static_cast<uint16_t>(s.head - s.cpl_tail);
        if (outstanding > h.quota) fail("queue " + std::to_string(q) + " above its quota");
        // every taken descriptor has an entry of the completion ring for its record
        if (static_cast<uint16_t>(s.head - h.cpl_head) > (1u << h.cpl_size))
          fail("queue " + std::to_string(q) + " took a descriptor without a completion entry for it");
      }
    }
  }

  void drive() {
    top_->i_global_enable = global_enable;
    top_->i_engine_ready = engine_ready;

    top_->i_cfg_write = 0;
    if (!dirty_.empty()) {
      const int q = *dirty_.begin();
      dirty_.erase(dirty_.begin());
      const HostQueue& h = queues_[q];
      top_->i_cfg_write = 1;
      top_->i_cfg_queue = q;
      top_->i_cfg_ring_base = h.ring_base;
      top_->i_cfg_ring_size = h.ring_size;
      top_->i_cfg_tail = h.tail;
      top_->i_cfg_cpl_base = h.cpl_base;
      top_->i_cfg_cpl_size = h.cpl_size;
      top_->i_cfg_cpl_head = h.cpl_head;
      top_->i_cfg_quota = h.quota;
      top_->i_cfg_rid = 0x100 + q;
      top_->i_cfg_enable = h.enabled;
    }

    top_->i_queue_abort = 0;
    if (abort_percent && rng_.chance(abort_percent)) top_->i_queue_abort = 1ull << rng_.below(kQueues);

    top_->i_rd_req_ready = rng_.chance(ready_percent);
    top_->i_wr_req_ready = rng_.chance(ready_percent);
    top_->i_wr_ready = rng_.chance(ready_percent);

    // read beats in request order, zero data on an error
    top_->i_rd_valid = 0;
    if (!reads_.empty() && reads_.front().ready_at <= now_ && rng_.chance(beat_percent)) {
      const Read& r = reads_.front();
      top_->i_rd_valid = 1;
      top_->i_rd_last = beat_ == 3;
      top_->i_rd_err = r.err;
      top_->i_rd_tag = r.queue;
      for (int w = 0; w < 4; w++) {
        uint32_t word = 0;
        for (int b = 3; b >= 0; b--) word = (word << 8) | (r.err ? 0 : memory_.get(r.addr + 16 * beat_ + 4 * w + b));
        top_->i_rd_data[w] = word;
      }
    }

    // write responses in any order
    top_->i_wr_rsp_valid = 0;
    response_ = -1;
    const size_t first = responses_.empty() ? 0 : rng_.below(responses_.size());
    for (size_t k = 0; k < responses_.size(); k++) {
      const size_t i = (first + k) % responses_.size();
      if (responses_[i].ready_at <= now_) {
        top_->i_wr_rsp_valid = 1;
        top_->i_wr_rsp_err = responses_[i].err;
        top_->i_wr_rsp_tag = responses_[i].queue;
        response_ = static_cast<int>(i);
        break;
      }
    }

    // scheduler stub, one admission at most per cycle
    top_->i_admit_valid = 0;
    const uint64_t heads = top_->o_head_valid;
    if (heads && rng_.chance(admit_percent)) {
      const int start = rng_.below(kQueues);
      for (int k = 0; k < kQueues; k++) {
        const int q = (start + k) % kQueues;
        if (heads >> q & 1) {
          top_->i_admit_valid = 1;
          top_->i_admit_queue = q;
          break;
        }
      }
    }

    top_->i_cpl_valid = cpl_valid_;
    if (cpl_valid_) {
      top_->i_cpl_queue = cpl_job_.queue;
      top_->i_cpl_index = cpl_job_.index;
      top_->i_cpl_cookie = cpl_job_.cookie;
      top_->i_cpl_status = cpl_job_.status;
    }
  }

  void sample() {
    const uint64_t heads = top_->o_head_valid;

    // head_valid only for a checked, good descriptor at HEAD of a running queue
    for (int q = 0; q < kQueues; q++) {
      if (!(heads >> q & 1)) continue;
      const HostQueue& h = queues_[q];
      auto it = h.expect.find(h.head);
      if (!h.hw_enabled || h.halted_cpl || h.halted_fetch || !engine_ready || it == h.expect.end() ||
          it->second.status != kScheduled || h.head == h.tail)
        fail("head offered for admission on queue " + std::to_string(q));
      if (static_cast<uint16_t>(h.head - h.cpl_head) >= (1u << h.cpl_size))
        fail("head offered on queue " + std::to_string(q) + " with every completion entry kept or used");
    }

    // cycles in which a queue has descriptors to take and every entry of its completion ring is
    // kept for a job or holds a record
    for (int q = 0; q < kQueues; q++) {
      const HostQueue& h = queues_[q];
      if (h.enabled && h.tail != h.head && static_cast<uint16_t>(h.head - h.cpl_head) >= (1u << h.cpl_size))
        ring_kept++;
    }

    // a request presented before its queue halted must still be taken
    if (top_->o_rd_req_valid && !rd_req_presented_) {
      const HostQueue& h = queues_[top_->o_rd_req_tag & 0x3f];
      rd_req_presented_ = true;
      rd_req_halted_ = h.halted_fetch || h.halted_cpl;
      if (getenv("FETCH_DEBUG")) std::printf("cycle %llu read presented for %d halted %d\n", (unsigned long long)now_, top_->o_rd_req_tag & 0x3f, rd_req_halted_);
    }

    // descriptor read requests
    if (top_->o_rd_req_valid && top_->i_rd_req_ready) {
      rd_req_presented_ = false;
      const int tag = top_->o_rd_req_tag;
      const int q = tag & 0x3f;
      HostQueue& h = queues_[q];
      if (tag & 0xc0) fail("descriptor read with a job tag");
      if (top_->o_rd_req_nbytes != 64) fail("descriptor read length");
      if (top_->o_rd_req_rid != 0x100 + q) fail("descriptor read requester ID");
      if (h.read_in_flight) fail("two descriptor reads in flight on queue " + std::to_string(q));
      if (rd_req_halted_) fail("descriptor read on a halted queue " + std::to_string(q));
      const uint64_t expect = h.ring_base + 64ull * (h.head & ((1u << h.ring_size) - 1));
      if (top_->o_rd_req_addr != expect) fail("descriptor read address on queue " + std::to_string(q));
      h.read_in_flight = true;
      h.reads++;
      const bool err = h.fail_reads.count(h.head) != 0;
      if (err) h.fail_reads.erase(h.head);
      reads_.push_back(Read{q, expect, now_ + 2 + rng_.below(max_read_latency), err});
      read_order.push_back(q);
    }

    // read beats
    if (top_->i_rd_valid && top_->o_rd_ready) {
      if (++beat_ == 4) {
        const Read r = reads_.front();
        reads_.pop_front();
        beat_ = 0;
        HostQueue& h = queues_[r.queue];
        h.read_in_flight = false;
        if (r.err) {
          h.halted_fetch = true;
          h.irq_err_expected++;
        }
      }
    }

    // admission and the descriptor handed over two cycles later
    if (top_->i_admit_valid) {
      const int q = top_->i_admit_queue;
      HostQueue& h = queues_[q];
      h.expect[h.head].admitted = true;
      h.admits++;
      admissions_.push_back(Admission{q, h.head, now_});
      admissions++;
    }

    if (top_->o_desc_valid) {
      if (admissions_.empty()) fail("descriptor without an admission");
      const Admission a = admissions_.front();
      admissions_.pop_front();
      if (now_ - a.at != 2) fail("descriptor latency after admission");
      HostQueue& h = queues_[a.queue];
      if (top_->o_desc_index != a.index) fail("descriptor index on queue " + std::to_string(a.queue));

      // the host may already reuse the entry, so compare against what it posted
      for (int i = 0; i < 64; i++) {
        const uint8_t byte = static_cast<uint8_t>(top_->o_desc[i / 4] >> (8 * (i % 4)));
        if (byte != h.expect[a.index].desc[i]) fail("descriptor content on queue " + std::to_string(a.queue));
      }
      static const uint8_t statuses[] = {0, 0, 0, 4, 5, 6, 7, 10, 11, 12};
      const uint8_t status = statuses[rng_.below(10)];
      h.expect[a.index].status = status;
      jobs_.push_back(Job{a.queue, a.index, h.expect[a.index].cookie, status,
                          now_ + job_min + rng_.below(job_max - job_min + 1)});
    }
    if (!admissions_.empty() && now_ - admissions_.front().at > 2) fail("admission without a descriptor");

    // the scheduler registers its pick, made while its request is empty, among the finished jobs
    // whose queue shows space, and holds it until taken
    const bool presented = cpl_valid_;
    if (cpl_valid_ && top_->o_cpl_ready) cpl_valid_ = false;
    if (!presented && !jobs_.empty()) {
      const uint64_t space = top_->o_cpl_space;
      const size_t first_job = rng_.below(jobs_.size());
      for (size_t k = 0; k < jobs_.size(); k++) {
        const size_t i = (first_job + k) % jobs_.size();
        if (jobs_[i].done_at > now_) continue;
        if (!(space >> jobs_[i].queue & 1)) continue;
        cpl_job_ = jobs_[i];
        jobs_.erase(jobs_.begin() + i);
        cpl_valid_ = true;
        queues_[cpl_job_.queue].expect[cpl_job_.index].retired = ++retire_count_;
        break;
      }
    }

    // completion writes
    if (top_->o_wr_req_valid && top_->i_wr_req_ready) {
      const int tag = top_->o_wr_req_tag;
      const int q = tag & 0x3f;
      if (tag & 0xc0) fail("completion write with a job tag");
      if (top_->o_wr_req_nbytes != 16) fail("completion write length");
      if (top_->o_wr_req_rid != 0x100 + q) fail("completion write requester ID");
      if (queues_[q].halted_cpl) fail("completion write on a queue halted by a write error");
      if (wr_pending_) fail("second completion request before its data");
      wr_pending_ = true;
      wr_queue_ = q;
      wr_addr_ = top_->o_wr_req_addr;
    }
    if (top_->o_wr_valid && top_->i_wr_ready) {
      if (!wr_pending_) fail("completion data without a request");
      if (!top_->o_wr_last) fail("completion beat not marked last");
      wr_pending_ = false;
      record(wr_queue_, wr_addr_);
    }

    // completion responses and their interrupt pulses, in the same cycle
    uint64_t irq_cpl = 0;
    uint64_t irq_err = 0;
    if (response_ >= 0) {
      const Response r = responses_[response_];
      responses_.erase(responses_.begin() + response_);
      HostQueue& h = queues_[r.queue];
      if (r.err) {
        h.halted_cpl = true;
        if (getenv("FETCH_DEBUG")) std::printf("cycle %llu halt of %d\n", (unsigned long long)now_, r.queue);
        h.irq_err_expected++;
        irq_err = 1ull << r.queue;
      } else {
        h.cpl_tail++;
        irq_cpl = 1ull << r.queue;
      }
    }
    if (top_->o_irq_cpl != irq_cpl) fail("completion interrupt pulse");
    if ((top_->o_irq_err & irq_err) != irq_err) fail("error interrupt pulse of a write error");
    for (int q = 0; q < kQueues; q++)
      if (top_->o_irq_err >> q & 1) queues_[q].irq_err_seen++;

    // host consumes records at its own pace
    for (int q = 0; q < kQueues; q++) {
      HostQueue& h = queues_[q];
      if (!h.enabled || !h.consume || !rng_.chance(consume_percent)) continue;
      const uint32_t entries = 1u << h.cpl_size;
      const uint32_t slot = h.cpl_head & (entries - 1);
      const uint8_t phase = memory_.get(h.cpl_base + 16ull * slot + 12);
      const uint8_t want = ((h.cpl_head >> h.cpl_size) & 1) ? 0 : 1;
      if (phase != want || !h.unconsumed[slot]) continue;
      h.unconsumed[slot] = false;
      h.cpl_head++;
      dirty_.insert(q);
    }
  }

  void record(int q, uint64_t addr) {
    HostQueue& h = queues_[q];
    const uint32_t entries = 1u << h.cpl_size;
    const uint32_t slot = h.cpl_tail & (entries - 1);
    if (addr != h.cpl_base + 16ull * slot) fail("completion address on queue " + std::to_string(q));
    if (h.unconsumed[slot]) fail("record written over an unconsumed one on queue " + std::to_string(q));
    uint8_t rec[16];
    for (int i = 0; i < 16; i++) rec[i] = static_cast<uint8_t>(top_->o_wr_data[i / 4] >> (8 * (i % 4)));
    const uint64_t cookie = get_le(rec, 8);
    const uint16_t index = static_cast<uint16_t>(get_le(rec + 10, 2));
    const uint8_t want_phase = ((h.cpl_tail >> h.cpl_size) & 1) ? 0 : 1;
    if (rec[9] != q) fail("record queue field");
    if (rec[12] != want_phase) fail("record phase on queue " + std::to_string(q));
    if (rec[13] || rec[14] || rec[15]) fail("record reserved bytes");
    auto it = h.expect.find(index);
    if (it == h.expect.end()) fail("record of an unknown descriptor on queue " + std::to_string(q));
    Expect& e = it->second;
    if (static_cast<uint16_t>(h.head - index - 1) >= 0x8000)
      fail("record of an untaken descriptor on queue " + std::to_string(q));
    if (e.recorded) fail("second record of one descriptor on queue " + std::to_string(q));
    if (e.cookie != cookie) fail("record cookie on queue " + std::to_string(q));
    uint8_t want = e.status;
    if (!e.admitted && want == kScheduled) want = kNotReady;
    if (rec[8] != want)
      fail("record status on queue " + std::to_string(q) + " index " + std::to_string(index) + ": got " +
           std::to_string(rec[8]) + ", expected " + std::to_string(want));
           if (e.retired < h.last_retired) fail("records out of retirement order on queue " + std::to_string(q));
    h.last_retired = e.retired;
    e.recorded = true;
    records++;
    h.written++;
    if (rec[8] < 16) status_count[rec[8]]++;
    if (!e.admitted) local_records++;
    const bool err = h.fail_cpls.count(h.cpl_tail) != 0;
    if (err) {
      h.fail_cpls.erase(h.cpl_tail);
    } else {
      for (int i = 0; i < 16; i++) memory_.set(addr + i, rec[i]);
      h.unconsumed[slot] = true;
    }
    responses_.push_back(Response{q, now_ + 1 + rng_.below(30), err});
  }

 private:
  Rng rng_;
  std::unique_ptr<Vtb_fetch> top_;
  Memory memory_;
  std::array<HostQueue, kQueues> queues_;
  std::set<int> dirty_;
  std::deque<Read> reads_;
  std::vector<Response> responses_;
  std::vector<Job> jobs_;
  std::deque<Admission> admissions_;
  int beat_ = 0;
  int response_ = -1;
  bool cpl_valid_ = false;
  Job cpl_job_{};
  bool wr_pending_ = false;
  int wr_queue_ = 0;
  uint64_t wr_addr_ = 0;
  uint64_t now_ = 0;
  uint64_t retire_count_ = 0;
  bool rd_req_presented_ = false;
  bool rd_req_halted_ = false;
};


void enable_all(Bench& bench, const std::vector<int>& list, int ring_size, int cpl_size, int quota) {
  for (int q : list) bench.enable_queue(q, ring_size, cpl_size, quota);
}

void traffic(Bench& bench, const std::vector<int>& list, uint64_t cycles, int faulty_percent) {
  for (uint64_t i = 0; i < cycles; i++) {
    if (i % 8 == 0) bench.feed(list, faulty_percent);
    bench.step();
  }
}

void restore_knobs(Bench& bench) {
  bench.admit_percent = 60;
  bench.consume_percent = 50;
  bench.job_min = 4;
  bench.job_max = 60;
  bench.ready_percent = 70;
  bench.beat_percent = 80;
  bench.abort_percent = 0;
  bench.max_read_latency = 40;
  bench.engine_ready = true;
  bench.global_enable = true;
}

void recover(Bench& bench, int q) {
  bench.disable_queue(q);
  bench.drain("recover");
  bench.audit("recover");
  const HostQueue& h = bench.queue(q);
  bench.enable_queue(q, h.ring_size, h.cpl_size, h.quota);
}

}

// namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 0x5eed1234abcdull;
  for (int i = 1; i + 1 < argc; i++)
    if (std::string(argv[i]) == "--seed") seed = std::strtoull(argv[i + 1], nullptr, 0);
  Bench bench(seed);
  bench.reset();

  // mixed good and faulty descriptors, random backpressure, abort pulses that fetch ignores
  const std::vector<int> mixed = {0, 1, 2, 3, 5, 17, 40, 63};
  for (int q : mixed) bench.enable_queue(q, 2 + bench.rng().below(5), 2 + bench.rng().below(4), 1 + bench.rng().below(16));
  bench.abort_percent = 2;
  traffic(bench, mixed, 30000, 35);
  bench.drain("mixed");
  bench.audit("mixed");
  bench.audit_all_done("mixed", mixed);
  const uint64_t mixed_local = bench.local_records;
  if (mixed_local < 200 || bench.admissions < 400) fail("mixed traffic too thin");
  restore_knobs(bench);
  std::printf("mixed: %llu records, %llu completed by fetch, %llu admitted\n",
              static_cast<unsigned long long>(bench.records), static_cast<unsigned long long>(mixed_local),
              static_cast<unsigned long long>(bench.admissions));

  // rotation: queues made eligible in one cycle are read in cyclic order after the last one read
  const std::vector<int> rotation = {8, 9, 10, 11, 12, 13, 14, 15, 16, 60};
  enable_all(bench, rotation, 6, 6, 16);
  bench.job_min = 1;
  bench.job_max = 4;
  bench.consume_percent = 100;
  int last = bench.read_order.empty() ? -1 : bench.read_order.back();
  for (int round = 0; round < 12; round++) {
    bench.global_enable = false;
    bench.admit_percent = 100;
    bench.run(300);
    for (int q : rotation)
      if (bench.rng().chance(60)) bench.post(q, good_descriptor(bench.rng()));
    std::vector<int> subset;
    for (int q : rotation)
      if (bench.queue(q).tail != bench.queue(q).head) subset.push_back(q);
    bench.run(20);
    bench.read_order.clear();
    bench.admit_percent = 0;
    bench.global_enable = true;
    bench.run(300);
    if (bench.read_order.size() != subset.size()) fail("rotation read count");
    size_t first = 0;
    while (first < subset.size() && subset[first] <= last) first++;
    for (size_t k = 0; k < subset.size(); k++)
      if (bench.read_order[k] != subset[(first + k) % subset.size()]) {
        for (int x : bench.read_order) std::printf("%d ", x);
        std::printf("/ last %d subset", last);
        for (int x : subset) std::printf(" %d", x);
        std::printf("\n");
        fail("rotation order");
      }
    if (!subset.empty()) last = bench.read_order.back();
  }

  bench.admit_percent = 100;
  bench.drain("rotation");
  bench.audit("rotation");
  bench.audit_all_done("rotation", rotation);
  restore_knobs(bench);

  // quota with long jobs
  const std::vector<int> quota = {20, 21, 22};
  bench.enable_queue(20, 4, 4, 1);
  bench.enable_queue(21, 4, 4, 2);
  bench.enable_queue(22, 4, 4, 3);
  bench.admit_percent = 100;
  bench.job_min = 300;
  bench.job_max = 500;
  traffic(bench, quota, 6000, 20);
  bench.drain("quota");
  bench.audit("quota");
  bench.audit_all_done("quota", quota);
  restore_knobs(bench);

  // completion rings of four entries drained slowly by the host
  const std::vector<int> full = {30, 31};
  enable_all(bench, full, 4, 2, 16);
  bench.consume_percent = 1;
  bench.job_min = 1;
  bench.job_max = 10;
  const uint64_t kept = bench.ring_kept;
  traffic(bench, full, 8000, 30);
  bench.consume_percent = 50;
  bench.drain("full ring");
  bench.audit("full ring");
  bench.audit_all_done("full ring", full);
  if (bench.ring_kept - kept < 100) fail("completion ring never filled");
  restore_knobs(bench);

  // a ring the host never drains holds only its own records, and its queue takes no descriptor
  // beyond the ring's entries
  const std::vector<int> stuck = {24, 25};
  bench.enable_queue(24, 5, 2, 16);
  bench.enable_queue(25, 4, 2, 4);
  bench.queue(24).consume = false;
  bench.admit_percent = 100;
  bench.job_min = 1;
  bench.job_max = 20;
  traffic(bench, stuck, 2000, 20);
  const uint64_t written = bench.queue(25).written;
  const uint64_t admits = bench.queue(25).admits;
  traffic(bench, stuck, 6000, 20);
  if (bench.state(24).cpl_tail != 4 || bench.queue(24).written != 4) fail("stuck ring not filled");
  if (bench.queue(25).written - written < 40) fail("records of another queue held by a full ring");
  if (bench.queue(25).admits - admits < 40) fail("admission of another queue held by a full ring");
  if (bench.state(24).head != 4) fail("stuck queue took " + std::to_string(bench.state(24).head) + " descriptors");
  bench.queue(24).consume = true;
  bench.drain("stuck ring");
  bench.audit("stuck ring");
  bench.audit_all_done("stuck ring", stuck);
  restore_knobs(bench);

  // engine not ready
  const std::vector<int> early = {33, 34};
  enable_all(bench, early, 3, 3, 4);
  bench.engine_ready = false;
  const uint64_t admitted = bench.admissions;
  traffic(bench, early, 3000, 30);
  bench.drain("not ready");
  bench.audit("not ready");
  bench.audit_all_done("not ready", early);
  if (bench.admissions != admitted) fail("admission while not ready");
  restore_knobs(bench);

  // records that fetch owes wait in its store, and no more descriptors are taken than the ring
  // has entries for
  const std::vector<int> owed = {35, 36};
  bench.enable_queue(35, 4, 2, 3);
  bench.enable_queue(36, 4, 2, 16);
  bench.engine_ready = false;
  bench.consume_percent = 0;
  for (int i = 0; i < 12; i++) bench.post(35, bench.rng().chance(50) ? faulty_descriptor(bench.rng()) : good_descriptor(bench.rng()));
  for (int i = 0; i < 16; i++) bench.post(36, faulty_descriptor(bench.rng()));
  bench.run(3000);
  if (bench.state(35).head != 4 || bench.state(35).cpl_tail != 4) fail("owed records with QUOTA 3");
  if (bench.state(36).head != 4 || bench.state(36).cpl_tail != 4) fail("owed records with QUOTA 16");
  bench.consume_percent = 50;
  bench.drain("owed");
  bench.audit("owed");
  bench.audit_all_done("owed", owed);
  restore_knobs(bench);

  // descriptor read error halts one queue
  const std::vector<int> fetch_error = {44, 45};
  enable_all(bench, fetch_error, 3, 3, 4);
  bench.queue(44).fail_reads.insert(5);
  traffic(bench, fetch_error, 3000, 10);
  bench.drain("fetch error");
  bench.audit("fetch error");
  if (!bench.queue(44).halted_fetch || bench.state(44).head != 5) fail("queue not halted at the failed read");
  if (bench.queue(45).halted_fetch) fail("error reached another queue");
  recover(bench, 44);
  traffic(bench, fetch_error, 2000, 10);
  bench.drain("fetch error recovery");
  bench.audit("fetch error recovery");
  bench.audit_all_done("fetch error recovery", fetch_error);

  // completion write error halts one queue
  const std::vector<int> cpl_error = {46, 47};
  enable_all(bench, cpl_error, 3, 3, 4);
  bench.queue(46).fail_cpls.insert(3);
  traffic(bench, cpl_error, 3000, 10);
  bench.drain("write error");
  bench.audit("write error");
  if (!bench.queue(46).halted_cpl || bench.state(46).cpl_tail != 3) fail("queue not halted at the failed write");
  if (bench.queue(47).halted_cpl) fail("write error reached another queue");
  recover(bench, 46);
  traffic(bench, cpl_error, 2000, 10);
  bench.drain("write error recovery");
  bench.audit("write error recovery");
  bench.audit_all_done("write error recovery", cpl_error);

  // disable and global enable in mid traffic
  const std::vector<int> toggled = {50, 51, 52};
  enable_all(bench, toggled, 4, 4, 8);
  for (int round = 0; round < 6; round++) {
    traffic(bench, toggled, 400 + bench.rng().below(400), 20);
    const int q = toggled[bench.rng().below(3)];
    bench.disable_queue(q);
    bench.global_enable = round % 2;
    traffic(bench, toggled, 300, 20);
    bench.global_enable = true;
    bench.drain("disable");
    bench.audit("disable");
    bench.enable_queue(q, 4, 4, 8);
  }

  bench.drain("disable");
  bench.audit("disable");
  restore_knobs(bench);

  // TAIL out of range holds the queue without losing or repeating a descriptor
  const std::vector<int> range = {55};
  bench.enable_queue(55, 2, 3, 4);
  for (int round = 0; round < 10; round++) {
    bench.admit_percent = 0;
    for (int k = 0; k < 2; k++) bench.post(55, good_descriptor(bench.rng()));
    bench.run(100);
    const uint16_t tail = bench.queue(55).tail;
    const uint64_t admitted = bench.admissions;
    const size_t reads = bench.read_order.size();
    bench.set_tail(55, static_cast<uint16_t>(tail + (round % 2 ? 3 : 0x8000)));
    bench.run(10);
    bench.admit_percent = 100;
    bench.run(200);
    if (bench.admissions != admitted || bench.read_order.size() != reads) fail("queue moved with TAIL out of range");
    bench.set_tail(55, tail);
    bench.drain("tail range");
  }

  bench.audit("tail range");
  bench.audit_all_done("tail range", range);
  restore_knobs(bench);

  // reset in mid traffic, then traffic again
  const std::vector<int> again = {0, 7, 33, 63};
  enable_all(bench, again, 3, 2, 3);
  traffic(bench, again, 2000, 30);
  bench.reset_midway();
  enable_all(bench, again, 3, 2, 3);
  traffic(bench, again, 4000, 30);
  bench.drain("after reset");
  bench.audit("after reset");
  bench.audit_all_done("after reset", again);
  std::printf("records: %llu malformed, %llu unsupported, %llu not ready\n",
              static_cast<unsigned long long>(bench.status_count[kMalformed]),
              static_cast<unsigned long long>(bench.status_count[kUnsupported]),
              static_cast<unsigned long long>(bench.status_count[kNotReady]));
  if (!bench.status_count[kMalformed] || !bench.status_count[kUnsupported] || !bench.status_count[kNotReady])
    fail("a check status never occurred");
  std::printf("PASS fetch\n");
  return 0;
}
