#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vwdw_dma.h"
#include "bits.h"
#include "verilated.h"

namespace {

constexpr int kReadClients = 4;
constexpr int kWriteClients = 2;
constexpr int kSlots = 8;
constexpr int kMaxReads = 16;
constexpr int kMaxBurst = 16;
constexpr int kRestoreId = 4;
constexpr int kSpillId = 2;
constexpr int kRestoreReads = 8;
constexpr int kRestoreBeats = 128;
// beats that can leave the restore buffer for its output queue ahead of the client
constexpr int kRestoreQueue = 3;

// packed field positions
constexpr int kReqBits = 104;   // addr 64, nbytes 16, rid 16, tag 8
constexpr int kRdataBits = 138; // data 128, last, err, tag 8
constexpr int kWdataBits = 129; // data 128, last
constexpr int kWrspBits = 9;    // err, tag 8
constexpr int kSpillReqBits = 77;  // addr 64, beats 13

constexpr uint8_t kOkay = 0;
constexpr uint8_t kSlverr = 2;
constexpr uint8_t kDecerr = 3;

// faulty regions: SLVERR on every fifth beat, DECERR on every beat
constexpr uint64_t kSlverrRegion = 0x4;
constexpr uint64_t kDecerrRegion = 0x5;

std::mt19937_64 rng(20261220);

uint32_t pick(uint32_t n) { return uint32_t(rng() % n); }
bool chance(uint32_t percent) { return pick(100) < percent; }

uint8_t fault_of(uint64_t addr) {
  uint64_t region = addr >> 28;
  if (region == kDecerrRegion) return kDecerr;
  if (region == kSlverrRegion && ((addr >> 4) % 5) == 2) return kSlverr;
  return kOkay;
}

uint32_t pattern(uint64_t addr, int word) {
  uint64_t x = (addr + uint64_t(word) * 4) * 0x9e3779b97f4a7c15ull;
  x ^= x >> 29;
  return uint32_t(x ^ (x >> 32));
}

struct Beat {
  uint32_t w[4];
  bool operator==(const Beat& o) const {
    return w[0] == o.w[0] && w[1] == o.w[1] && w[2] == o.w[2] && w[3] == o.w[3];
  }
};

struct Request {
  uint64_t addr;
  uint32_t nbytes;
  uint16_t rid;
  uint8_t tag;
  bool kill;
  uint32_t delay;
};

struct ExpectBeat {
  Beat data;
  bool last;
  bool err;
  uint8_t tag;
};

struct Cursor {
  uint64_t addr;
  uint32_t beats;
  uint16_t rid;
  int serial;
};

struct SlaveBurst {
  uint64_t addr;
  int beats;
  int done;
  uint64_t ready;
  bool err_any;
  int owner;
};

// a spill or restore transfer
struct Bulk {
  uint64_t addr;
  uint32_t beats;
  uint32_t delay;
};

struct ExpectRestore {
  Beat data;
  bool last;
  bool err;
};

uint32_t spill_word(uint64_t addr, int word) { return pattern(addr, word) ^ 0x5a5a0f0fu; }

bool is_job(uint8_t tag) { return tag & 0x80; }
int slot_of(uint8_t tag) { return (tag >> 4) & 7; }
int gen_of(uint8_t tag) { return tag & 15; }

class Bench {
 public:
  Bench() : top(new Vwdw_dma) {}

  std::unique_ptr<Vwdw_dma> top;
  uint64_t cycle = 0;
  std::vector<std::string> failures;

  // stimulus
  std::deque<Request> rd_pending[kReadClients];
  std::deque<Request> wr_pending[kWriteClients];
  uint32_t rd_ready_percent[kReadClients] = {100, 100, 100, 100};
  bool rd_stalled[kReadClients] = {};
  int slot_gen[kSlots] = {};

  // expectations
  std::deque<ExpectBeat> rd_expect[kReadClients];
  std::deque<std::pair<bool, uint8_t>> wr_expect[kWriteClients];
  std::deque<Cursor> rd_cursor[kReadClients + 1];
  std::deque<Cursor> wr_cursor[kWriteClients + 1];
  std::map<std::pair<bool, uint8_t>, int> err_expect;
  int live_open[kSlots] = {};
  int dead_open[kSlots] = {};
  std::map<uint64_t, Beat> written;
  std::map<uint64_t, Beat> memory_image;

  // spill and restore clients
  uint16_t sys_rid = 0x0def;
  std::deque<Bulk> spill_pending;
  std::deque<Bulk> restore_pending;
  bool spill_active = false;
  Bulk spill_current{};
  uint32_t spill_sent = 0;
  uint32_t spill_valid_percent = 70;
  uint32_t restore_ready_percent = 100;
  bool restore_stalled = false;
  std::deque<std::pair<int, bool>> spill_expect;  // serial, error
  std::map<int, int> spill_bursts;
  std::map<int, int> spill_responses;
  int spill_serial = 0;
  uint64_t spill_done = 0;
  uint64_t spill_errors = 0;
  std::deque<ExpectRestore> restore_expect;
  uint64_t restore_delivered = 0;
  uint64_t restore_accept_cycle = 0;
  uint64_t restore_first_ar = 0;
  uint64_t restore_first_r = 0;
  uint64_t restore_first_out = 0;
  uint64_t restore_last_out = 0;
  int restore_reads = 0;
  int peak_restore_reads = 0;
  int64_t restore_owed = 0;  // beats requested on AR and not yet taken by the client
  int64_t peak_restore_owed = 0;
  uint64_t job_beats = 0;
  // cycles of the restore request's acceptance and of its last R beat, and the first AR cycle
  uint64_t restore_since = 0;
  uint64_t restore_until = 0;
  bool restore_open = false;
  uint64_t ar_shown = 0;
  bool ar_waiting = false;
  int peak_shared_reads = 0;

  // write client progress
  bool wr_active[kWriteClients] = {};
  Request wr_current[kWriteClients];
  uint32_t wr_sent[kWriteClients] = {};

  // slave model
  uint32_t min_latency = 2;
  uint32_t max_latency = 30;
  uint32_t ar_ready_percent = 70;
  uint32_t r_valid_percent = 85;
  bool r_jobs_first = false;  // R serves the lowest ready ID instead of a random one
  uint32_t aw_ready_percent = 70;
  uint32_t w_ready_percent = 80;
  std::deque<SlaveBurst> r_bursts[16];
  std::deque<SlaveBurst> aw_order;
  std::deque<std::pair<int, SlaveBurst>> w_queue;
  std::deque<SlaveBurst> b_bursts[16];
  int reads_in_flight = 0;
  int peak_reads = 0;
  int r_current = -1;
  int b_current = -1;
  uint64_t rd_delivered[kReadClients] = {};
  uint64_t r_beats = 0;
  uint64_t errors_seen = 0;
  uint64_t killed = 0;

  void fail(const std::string& why) {
    if (failures.size() < 20) failures.push_back("cycle " + std::to_string(cycle) + ": " + why);
  }

  void reset() {
    top->i_rst_n = 0;
    for (int i = 0; i < 5; i++) tick_raw();
    top->i_rst_n = 1;
  }

  void tick_raw() {
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();
  }

  uint32_t slot_gen_word() const {
    uint32_t v = 0;
    for (int s = 0; s < kSlots; s++) v |= uint32_t(slot_gen[s] & 15) << (4 * s);
    return v;
  }

  // one clock: drive, settle, sample the handshakes, edge, check
  void step() {
    drive();
    top->i_clk = 0;
    top->eval();
    sample();
    top->i_clk = 1;
    top->eval();
    cycle++;
    check_busy();
  }

  void drive() {
    top->i_slot_gen = slot_gen_word();

    // read requests
    for (int c = 0; c < kReadClients; c++) {
      bool valid = !rd_pending[c].empty() && rd_pending[c].front().delay == 0;
      set_bits(top->i_rd_req_valid, c, 1, valid);
      if (valid) {
        Request& r = rd_pending[c].front();
        // a killed request carries the slot's current generation, which moves on at acceptance
        if (r.kill) r.tag = job_tag(7);
        int base = c * kReqBits;
        set_bits(top->i_rd_req, base, 8, r.tag);
        set_bits(top->i_rd_req, base + 8, 16, r.rid);
        set_bits(top->i_rd_req, base + 24, 16, r.nbytes);
        set_bits(top->i_rd_req, base + 40, 64, r.addr);
      } else if (!rd_pending[c].empty()) {
        rd_pending[c].front().delay--;
      }
      set_bits(top->i_rd_ready, c, 1, !rd_stalled[c] && chance(rd_ready_percent[c]));
    }

    // write requests and data
    for (int c = 0; c < kWriteClients; c++) {
      bool valid = !wr_active[c] && !wr_pending[c].empty() && wr_pending[c].front().delay == 0;
      set_bits(top->i_wr_req_valid, c, 1, valid);
      if (valid) {
        const Request& r = wr_pending[c].front();
        int base = c * kReqBits;
        set_bits(top->i_wr_req, base, 8, r.tag);
        set_bits(top->i_wr_req, base + 8, 16, r.rid);
        set_bits(top->i_wr_req, base + 24, 16, r.nbytes);
        set_bits(top->i_wr_req, base + 40, 64, r.addr);
      } else if (!wr_active[c] && !wr_pending[c].empty()) {
        wr_pending[c].front().delay--;
      }
      bool data_valid = wr_active[c] && (get_bits(top->i_wr_valid, c, 1) || chance(70));
      set_bits(top->i_wr_valid, c, 1, data_valid);
      if (data_valid) {
        uint64_t addr = wr_current[c].addr + 16ull * wr_sent[c];
        int base = c * kWdataBits;
        set_bits(top->i_wr_data, base, 1, wr_sent[c] + 1 == wr_current[c].nbytes / 16);
        for (int k = 0; k < 4; k++) set_bits(top->i_wr_data, base + 1 + 32 * k, 32, ~pattern(addr, k));
      }
    }

    // spill client
    top->i_sys_rid = sys_rid;
    bool spill_req = !spill_active && !spill_pending.empty() && spill_pending.front().delay == 0;
    top->i_spill_req_valid = spill_req;
    if (spill_req) {
      set_bits(top->i_spill_req, 0, 13, spill_pending.front().beats);
      set_bits(top->i_spill_req, 13, 64, spill_pending.front().addr);
    } else if (!spill_active && !spill_pending.empty()) {
      spill_pending.front().delay--;
    }
    bool spill_valid = spill_active && (top->i_spill_valid || chance(spill_valid_percent));
    top->i_spill_valid = spill_valid;
    if (spill_valid) {
      uint64_t addr = spill_current.addr + 16ull * spill_sent;
      set_bits(top->i_spill_data, 0, 1, spill_sent + 1 == spill_current.beats);
      for (int k = 0; k < 4; k++) set_bits(top->i_spill_data, 1 + 32 * k, 32, spill_word(addr, k));
    }

    // restore client
    bool restore_req = !restore_pending.empty() && restore_pending.front().delay == 0;
    top->i_restore_req_valid = restore_req;
    if (restore_req) {
      set_bits(top->i_restore_req, 0, 13, restore_pending.front().beats);
      set_bits(top->i_restore_req, 13, 64, restore_pending.front().addr);
    } else if (!restore_pending.empty()) {
      restore_pending.front().delay--;
    }
    top->i_restore_ready = !restore_stalled && chance(restore_ready_percent);

    // slave address and data channels
    top->i_axi_arready = chance(ar_ready_percent);
    top->i_axi_awready = chance(aw_ready_percent);
    top->i_axi_wready = !aw_order.empty() && chance(w_ready_percent);

    if (r_current < 0 && chance(r_valid_percent)) {
      std::vector<int> ready;
      for (int id = 0; id < 16; id++)
        if (!r_bursts[id].empty() && r_bursts[id].front().ready <= cycle) ready.push_back(id);
      if (!ready.empty()) r_current = r_jobs_first ? ready.front() : ready[pick(ready.size())];
    }
    top->i_axi_rvalid = r_current >= 0;
    if (r_current >= 0) {
      const SlaveBurst& b = r_bursts[r_current].front();
      uint64_t addr = b.addr + 16ull * b.done;
      uint8_t resp = fault_of(addr);
      top->i_axi_rid = r_current;
      top->i_axi_rresp = resp;
      top->i_axi_rlast = (b.done + 1 == b.beats);
      for (int k = 0; k < 4; k++) top->i_axi_rdata[k] = resp ? 0xdeadbeef : pattern(addr, k);
    }

    if (b_current < 0 && chance(80)) {
      std::vector<int> ready;
      for (int id = 0; id < 16; id++)
        if (!b_bursts[id].empty() && b_bursts[id].front().ready <= cycle) ready.push_back(id);
      if (!ready.empty()) b_current = ready[pick(ready.size())];
    }
    top->i_axi_bvalid = b_current >= 0;
    if (b_current >= 0) {
      top->i_axi_bid = b_current;
      top->i_axi_bresp = b_bursts[b_current].front().err_any ? kSlverr : kOkay;
    }
  }

  void accept_read_request(int c, const Request& r) {
    uint8_t tag = r.tag;
    bool job = is_job(tag);
    bool dead = false;
    if (r.kill) {
      // the generation moves on before any beat can return, so the request is dead
      slot_gen[slot_of(tag)] = (slot_gen[slot_of(tag)] + 1) & 15;
      dead = true;
      killed++;
    }
    bool err_any = false;
    uint32_t beats = r.nbytes / 16;
    for (uint32_t i = 0; i < beats; i++) {
      uint64_t addr = r.addr + 16ull * i;
      bool err = fault_of(addr) != kOkay;
      err_any |= err;
      if (dead) continue;
      ExpectBeat e;
      for (int k = 0; k < 4; k++) e.data.w[k] = err ? 0 : pattern(addr, k);
      e.last = (i + 1 == beats);
      e.err = err;
      e.tag = tag;
      rd_expect[c].push_back(e);
    }
    if (job && err_any && !dead) err_expect[{false, tag}]++;
    if (job) (dead ? dead_open : live_open)[slot_of(tag)]++;
    rd_cursor[c].push_back({r.addr, beats, r.rid, 0});
  }

  void sample() {
    // requests
    for (int c = 0; c < kReadClients; c++) {
      if (get_bits(top->i_rd_req_valid, c, 1) && get_bits(top->o_rd_req_ready, c, 1)) {
        accept_read_request(c, rd_pending[c].front());
        rd_pending[c].pop_front();
      }
    }
    for (int c = 0; c < kWriteClients; c++) {
      if (get_bits(top->i_wr_req_valid, c, 1) && get_bits(top->o_wr_req_ready, c, 1)) {
        const Request& r = wr_pending[c].front();
        bool err_any = false;
        for (uint32_t i = 0; i < r.nbytes / 16; i++) err_any |= fault_of(r.addr + 16ull * i) != kOkay;
        wr_expect[c].push_back({err_any, r.tag});
        if (is_job(r.tag)) {
          live_open[slot_of(r.tag)]++;
          if (err_any) err_expect[{true, r.tag}]++;
        }
        wr_cursor[c].push_back({r.addr, r.nbytes / 16, r.rid, 0});
        wr_current[c] = r;
        wr_active[c] = true;
        wr_sent[c] = 0;
        wr_pending[c].pop_front();
      }
      if (get_bits(top->i_wr_valid, c, 1) && get_bits(top->o_wr_ready, c, 1)) {
        uint64_t addr = wr_current[c].addr + 16ull * wr_sent[c];
        Beat b;
        for (int k = 0; k < 4; k++) b.w[k] = ~pattern(addr, k);
        if (fault_of(addr) == kOkay) memory_image[addr] = b;
        if (++wr_sent[c] == wr_current[c].nbytes / 16) wr_active[c] = false;
      }
    }

    sample_bulk();

    // beats delivered to read clients
    for (int c = 0; c < kReadClients; c++) {
      if (!(get_bits(top->o_rd_valid, c, 1) && get_bits(top->i_rd_ready, c, 1))) continue;
      int base = c * kRdataBits;
      ExpectBeat got;
      got.tag = get_bits(top->o_rd_data, base, 8);
      got.err = get_bits(top->o_rd_data, base + 8, 1);
      got.last = get_bits(top->o_rd_data, base + 9, 1);
      for (int k = 0; k < 4; k++) got.data.w[k] = get_bits(top->o_rd_data, base + 10 + 32 * k, 32);
      if (rd_expect[c].empty()) {
        fail("client " + std::to_string(c) + " got an unexpected beat");
        continue;
      }
      ExpectBeat e = rd_expect[c].front();
      rd_expect[c].pop_front();
      if (!(e.data == got.data) || e.last != got.last || e.err != got.err || e.tag != got.tag) {
        char buf[160];
        snprintf(buf, sizeof buf, "client %d beat mismatch: tag %02x/%02x err %d/%d last %d/%d data %08x/%08x", c,
                 got.tag, e.tag, got.err, e.err, got.last, e.last, got.data.w[0], e.data.w[0]);
        fail(buf);
      }
      rd_delivered[c]++;
      job_beats++;
      if (got.last && is_job(got.tag)) live_open[slot_of(got.tag)]--;
    }

    // write responses
    for (int c = 0; c < kWriteClients; c++) {
      if (!get_bits(top->o_wr_rsp_valid, c, 1)) continue;
      uint64_t rsp = get_bits(top->o_wr_rsp, c * kWrspBits, kWrspBits);
      if (wr_expect[c].empty()) {
        fail("unexpected write response on client " + std::to_string(c));
        continue;
      }
      auto e = wr_expect[c].front();
      wr_expect[c].pop_front();
      if (bool(rsp >> 8) != e.first || uint8_t(rsp) != e.second) fail("write response mismatch");
      if (is_job(e.second)) live_open[slot_of(e.second)]--;
    }

    // error events
    if (top->o_err_valid) {
      std::pair<bool, uint8_t> key{bool((top->o_err >> 8) & 1), uint8_t(top->o_err & 0xff)};
      if (err_expect[key] == 0) {
        char buf[80];
        snprintf(buf, sizeof buf, "unexpected error event write=%d tag=%02x", key.first, key.second);
        fail(buf);
      } else {
        err_expect[key]--;
        errors_seen++;
      }
    }

    sample_slave();
  }

  void sample_bulk() {
    if (top->i_spill_req_valid && top->o_spill_req_ready) {
      const Bulk& r = spill_pending.front();
      bool err_any = false;
      for (uint32_t i = 0; i < r.beats; i++) err_any |= fault_of(r.addr + 16ull * i) != kOkay;
      int serial = spill_serial++;
      spill_expect.push_back({serial, err_any});
      wr_cursor[kSpillId].push_back({r.addr, r.beats, sys_rid, serial});
      spill_current = r;
      spill_active = true;
      spill_sent = 0;
      spill_pending.pop_front();
    }
    if (top->i_spill_valid && top->o_spill_ready) {
      uint64_t addr = spill_current.addr + 16ull * spill_sent;
      Beat b;
      for (int k = 0; k < 4; k++) b.w[k] = spill_word(addr, k);
      if (fault_of(addr) == kOkay) memory_image[addr] = b;
      if (++spill_sent == spill_current.beats) spill_active = false;
    }
    if (top->o_spill_done) {
      if (spill_expect.empty()) {
        fail("spill response without a transfer");
      } else {
        auto e = spill_expect.front();
        spill_expect.pop_front();
        if (bool(top->o_spill_err) != e.second) fail("spill error flag " + std::to_string(top->o_spill_err));
        bool issued = wr_cursor[kSpillId].empty() || wr_cursor[kSpillId].front().serial != e.first;
        if (!issued || spill_responses[e.first] != spill_bursts[e.first])
          fail("spill ended before every write response returned");
        spill_done++;
        spill_errors += e.second;
      }
    }

    if (top->i_restore_req_valid && top->o_restore_req_ready) {
      const Bulk& r = restore_pending.front();
      bool err = false;
      for (uint32_t i = 0; i < r.beats; i++) {
        uint64_t addr = r.addr + 16ull * i;
        bool bad = fault_of(addr) != kOkay;
        err |= bad;
        ExpectRestore e;
        for (int k = 0; k < 4; k++) e.data.w[k] = bad ? 0 : pattern(addr, k);
        e.last = (i + 1 == r.beats);
        e.err = err;
        restore_expect.push_back(e);
      }
      rd_cursor[kRestoreId].push_back({r.addr, r.beats, sys_rid, 0});
      restore_accept_cycle = cycle;
      restore_first_ar = restore_first_r = restore_first_out = 0;
      restore_since = cycle;
      restore_open = true;
      restore_pending.pop_front();
    }
    if (top->o_restore_valid && top->i_restore_ready) {
      ExpectRestore got;
      got.err = get_bits(top->o_restore_data, 0, 1);
      got.last = get_bits(top->o_restore_data, 1, 1);
      for (int k = 0; k < 4; k++) got.data.w[k] = get_bits(top->o_restore_data, 2 + 32 * k, 32);
      if (restore_expect.empty()) {
        fail("restore beat without a transfer");
      } else {
        ExpectRestore e = restore_expect.front();
        restore_expect.pop_front();
        if (!(e.data == got.data) || e.last != got.last || e.err != got.err) {
          char buf[160];
          snprintf(buf, sizeof buf, "restore beat mismatch: err %d/%d last %d/%d data %08x/%08x", got.err, e.err,
                   got.last, e.last, got.data.w[0], e.data.w[0]);
          fail(buf);
        }
      }
      if (restore_first_out == 0) restore_first_out = cycle;
      restore_last_out = cycle;
      restore_delivered++;
      restore_owed--;
    }
  }

  void check_cursor(std::deque<Cursor>& q, uint64_t addr, int beats, uint16_t user, const char* what) {
    if (q.empty()) {
      fail(std::string(what) + " burst without a request");
      return;
    }
    Cursor& cur = q.front();
    if (addr != cur.addr || user != cur.rid || uint32_t(beats) > cur.beats)
      fail(std::string(what) + " burst does not continue its request");
    if ((addr & 0xfff) + 16ull * beats > 0x1000) fail(std::string(what) + " burst crosses 4 KB");
    if (beats > kMaxBurst) fail(std::string(what) + " burst longer than 16 beats");
    cur.addr += 16ull * beats;
    cur.beats -= beats;
    if (cur.beats == 0) q.pop_front();
  }

  uint32_t latency() { return min_latency + pick(max_latency - min_latency + 1); }

  // the AR was granted the cycle before it showed, and a grant sees the restore from the cycle
  // after its acceptance until the cycle after its last beat
  bool granted_in_restore(uint64_t shown) const {
    if (restore_since == 0 || shown < restore_since + 2) return false;
    return restore_open || shown <= restore_until + 2;
  }

  void sample_slave() {
    if (top->o_axi_arvalid && !ar_waiting) {
      ar_shown = cycle;
      ar_waiting = true;
    }
    if (top->o_axi_arvalid && top->i_axi_arready) {
      int id = top->o_axi_arid;
      int beats = top->o_axi_arlen + 1;
      ar_waiting = false;
      if (id != kRestoreId && granted_in_restore(ar_shown)) {
        int others = reads_in_flight - restore_reads;
        if (others != 0)
          fail("read of client " + std::to_string(id) + " issued during a restore beside " + std::to_string(others) +
               " other reads in flight");
        peak_shared_reads = std::max(peak_shared_reads, others + 1);
      }
      if (top->o_axi_arsize != 4 || top->o_axi_arburst != 1) fail("AR size or burst type");
      if (id > kRestoreId) fail("ARID out of range");
      else check_cursor(rd_cursor[id], top->o_axi_araddr, beats, top->o_axi_aruser, "read");
      r_bursts[id & 15].push_back({top->o_axi_araddr, beats, 0, cycle + latency(), false, 0});
      if (++reads_in_flight > kMaxReads) fail("more than 16 reads in flight");
      if (reads_in_flight > peak_reads) peak_reads = reads_in_flight;
      if (id == kRestoreId) {
        if (++restore_reads > kRestoreReads) fail("more than 8 restore reads in flight");
        peak_restore_reads = std::max(peak_restore_reads, restore_reads);
        restore_owed += beats;
        if (restore_owed > kRestoreBeats + kRestoreQueue) fail("restore requested beats it has no room for");
        peak_restore_owed = std::max(peak_restore_owed, restore_owed);
        if (restore_first_ar == 0) restore_first_ar = cycle;
      }
    }
    if (top->i_axi_rvalid && top->o_axi_rready) {
      SlaveBurst& b = r_bursts[r_current].front();
      r_beats++;
      if (r_current == kRestoreId && restore_first_r == 0) restore_first_r = cycle;
      if (++b.done == b.beats) {
        r_bursts[r_current].pop_front();
        reads_in_flight--;
        if (r_current == kRestoreId) {
          restore_reads--;
          if (restore_reads == 0 && rd_cursor[kRestoreId].empty() && restore_open) {
            restore_open = false;
            restore_until = cycle;
          }
        }
      }
      r_current = -1;
    }
    if (top->o_axi_awvalid && top->i_axi_awready) {
      int id = top->o_axi_awid;
      int beats = top->o_axi_awlen + 1;
      if (top->o_axi_awsize != 4 || top->o_axi_awburst != 1) fail("AW size or burst type");
      int owner = 0;
      if (id == kSpillId && !wr_cursor[id].empty()) {
        owner = wr_cursor[id].front().serial;
        spill_bursts[owner]++;
      }
      if (id > kSpillId) fail("AWID out of range");
      else check_cursor(wr_cursor[id], top->o_axi_awaddr, beats, top->o_axi_awuser, "write");
      aw_order.push_back({top->o_axi_awaddr, beats, 0, 0, false, owner});
      w_queue.push_back({id, aw_order.back()});
    }
    if (top->o_axi_wvalid && top->i_axi_wready) {
      SlaveBurst& b = aw_order.front();
      uint64_t addr = b.addr + 16ull * b.done;
      if (top->o_axi_wstrb != 0xffff) fail("partial write strobe");
      Beat d;
      for (int k = 0; k < 4; k++) d.w[k] = top->o_axi_wdata[k];
      if (fault_of(addr) != kOkay) b.err_any = true;
      else written[addr] = d;
      b.done++;
      if (bool(top->o_axi_wlast) != (b.done == b.beats)) fail("WLAST misplaced");
      if (b.done == b.beats) {
        int id = w_queue.front().first;
        SlaveBurst done = b;
        uint64_t ready = cycle + latency();
        if (!b_bursts[id].empty() && b_bursts[id].back().ready > ready) ready = b_bursts[id].back().ready;
        done.ready = ready;
        b_bursts[id].push_back(done);
        aw_order.pop_front();
        w_queue.pop_front();
      }
    }
    if (top->i_axi_bvalid && top->o_axi_bready) {
      if (b_current == kSpillId) spill_responses[b_bursts[b_current].front().owner]++;
      b_bursts[b_current].pop_front();
      b_current = -1;
    }
  }

  void check_busy() {
    uint32_t busy = top->o_slot_busy;
    for (int s = 0; s < kSlots; s++) {
      if (live_open[s] > 0 && !((busy >> s) & 1)) fail("slot " + std::to_string(s) + " not busy with requests open");
      if (live_open[s] == 0 && dead_open[s] == 0 && ((busy >> s) & 1))
        fail("slot " + std::to_string(s) + " busy with nothing open");
    }
  }

  bool idle() const {
    for (int c = 0; c < kReadClients; c++)
      if (!rd_pending[c].empty() || !rd_expect[c].empty()) return false;
    for (int c = 0; c < kWriteClients; c++)
      if (!wr_pending[c].empty() || !wr_expect[c].empty() || wr_active[c]) return false;
    if (!spill_pending.empty() || !spill_expect.empty() || spill_active) return false;
    if (!restore_pending.empty() || !restore_expect.empty()) return false;
    for (int id = 0; id < 16; id++)
      if (!r_bursts[id].empty() || !b_bursts[id].empty()) return false;
    return true;
  }

  bool run_until_idle(uint64_t limit) {
    uint64_t end = cycle + limit;
    while (!idle() && cycle < end) step();
    for (int i = 0; i < 40; i++) step();
    if (!idle()) {
      fail("traffic did not drain");
      return false;
    }
    for (int s = 0; s < kSlots; s++) dead_open[s] = 0;
    if (top->o_slot_busy != 0) fail("slots busy after the traffic drained");
    for (auto& e : err_expect)
      if (e.second != 0) {
        char buf[80];
        snprintf(buf, sizeof buf, "missing error event write=%d tag=%02x", e.first.first, e.first.second);
        fail(buf);
      }
    err_expect.clear();
    return failures.empty();
  }

  // reset of the engine and the fabric together, with the request ports checked while it is held
  void reset_mid_traffic() {
    top->i_rst_n = 0;
    for (int i = 0; i < 4; i++) {
      top->i_rd_req_valid = 0;
      top->i_wr_req_valid = 0;
      top->i_wr_valid = 0;
      top->i_spill_req_valid = 0;
      top->i_spill_valid = 0;
      top->i_restore_req_valid = 0;
      top->i_axi_rvalid = 0;
      top->i_axi_bvalid = 0;
      top->i_clk = 0;
      top->eval();
      if (top->o_rd_req_ready || top->o_wr_req_ready || top->o_wr_ready || top->o_axi_rready || top->o_axi_bready ||
          top->o_spill_req_ready || top->o_spill_ready || top->o_restore_req_ready)
        fail("a port is ready in reset");
      top->i_clk = 1;
      top->eval();
      cycle++;
    }
    top->i_rst_n = 1;
    for (int c = 0; c < kReadClients; c++) {
      rd_pending[c].clear();
      rd_expect[c].clear();
      rd_cursor[c].clear();
    }
    for (int c = 0; c < kWriteClients; c++) {
      wr_pending[c].clear();
      wr_expect[c].clear();
      wr_active[c] = false;
    }
    for (auto& q : wr_cursor) q.clear();
    rd_cursor[kRestoreId].clear();
    spill_pending.clear();
    spill_expect.clear();
    spill_active = false;
    restore_pending.clear();
    restore_expect.clear();
    restore_reads = 0;
    restore_owed = 0;
    restore_open = ar_waiting = false;
    restore_since = restore_until = 0;
    for (int id = 0; id < 16; id++) {
      r_bursts[id].clear();
      b_bursts[id].clear();
    }
    aw_order.clear();
    w_queue.clear();
    err_expect.clear();
    for (int s = 0; s < kSlots; s++) live_open[s] = dead_open[s] = 0;
    reads_in_flight = 0;
    r_current = b_current = -1;
    written.clear();
    memory_image.clear();
  }

  uint8_t job_tag(int slot) const { return uint8_t(0x80 | (slot << 4) | slot_gen[slot]); }

  bool memory_matches() const {
    if (written.size() != memory_image.size()) return false;
    for (auto& kv : memory_image) {
      auto it = written.find(kv.first);
      if (it == written.end() || !(it->second == kv.second)) return false;
    }
    return true;
  }

  // a memory of fixed latency that never stalls a channel
  void fixed_latency(uint32_t cycles) {
    min_latency = max_latency = cycles;
    ar_ready_percent = 100;
    r_valid_percent = 100;
  }

  void random_latency() {
    min_latency = 2;
    max_latency = 30;
    ar_ready_percent = 70;
    r_valid_percent = 85;
  }

  double restore_rate() const {
    return 16.0 * restore_delivered / double(restore_last_out - restore_accept_cycle + 1);
  }
};

uint64_t random_address(uint64_t region) {
  uint64_t page = pick(64);
  uint64_t offset;
  switch (pick(4)) {
    case 0: offset = 0x1000 - 16ull * (1 + pick(8)); break;  // close below a 4 KB boundary
    case 1: offset = 0; break;
    default: offset = 16ull * pick(256); break;
  }
  return (region << 28) | (page << 12) | offset;
}

Request read_request(Bench& b, int client, uint64_t region, uint32_t max_beats, bool kill) {
  Request r;
  r.addr = random_address(region);
  r.nbytes = 16 * (1 + pick(max_beats));
  r.rid = uint16_t(rng());
  // descriptor reads carry a queue tag, every other client a job tag of slots 0 to 6
  r.tag = (client == 0) ? uint8_t(pick(64)) : b.job_tag(kill ? 7 : int(pick(7)));
  r.kill = kill;
  r.delay = pick(4);
  return r;
}

Request write_request(Bench& b, int client, uint64_t region, uint32_t max_beats) {
  Request r;
  r.addr = random_address(region) + (uint64_t(client) << 20);
  r.nbytes = 16 * (1 + pick(max_beats));
  r.rid = uint16_t(rng());
  r.tag = (client == 0) ? uint8_t(pick(64)) : b.job_tag(int(pick(7)));
  r.kill = false;
  r.delay = pick(6);
  return r;
}

bool report(const char* name, Bench& b, bool ok) {
  if (ok && b.failures.empty()) {
    printf("  ok   %s (cycle %llu)\n", name, (unsigned long long)b.cycle);
    return true;
  }
  printf("  fail %s\n", name);
  for (auto& f : b.failures) printf("       %s\n", f.c_str());
  return false;
}

// a restore of 4,096 beats while every job read client requests back to back
bool restore_beside_jobs(Bench& b, const char* name, uint64_t offset, bool whole_bursts) {
  b.restore_pending.push_back({(1ull << 28) | offset, 4096, 0});
  for (int n = 0; n < 60; n++)
    for (int c = 0; c < kReadClients; c++) {
      Request r = read_request(b, c, 1, 64, !whole_bursts && c == 1 && chance(30));
      if (whole_bursts) {
        r.addr &= ~0x3ffull;
        r.nbytes = 1024;
      }
      r.delay = 0;
      b.rd_pending[c].push_back(r);
    }
  b.restore_delivered = 0;
  b.job_beats = 0;
  b.peak_reads = b.peak_restore_reads = b.peak_shared_reads = 0;
  uint64_t start = b.cycle;
  uint64_t r_start = b.r_beats;
  uint64_t restore_seen = 0;
  uint64_t job_seen = 0;
  while (!b.restore_expect.empty() || !b.restore_pending.empty()) {
    for (int i = 0; i < 1000; i++) b.step();
    bool jobs_waiting = false;
    for (int c = 0; c < kReadClients; c++) jobs_waiting |= !b.rd_pending[c].empty() || !b.rd_expect[c].empty();
    if (b.restore_delivered == restore_seen) b.fail("restore made no progress in 1000 cycles");
    if (jobs_waiting && b.job_beats == job_seen) b.fail("job reads made no progress in 1000 cycles");
    restore_seen = b.restore_delivered;
    job_seen = b.job_beats;
    if (b.cycle - start > 60000) break;
  }
  uint64_t span = b.restore_last_out - b.restore_accept_cycle + 1;
  double shared = b.restore_rate();
  double jobs = 16.0 * b.job_beats / double(b.cycle - start);
  double used = 16.0 * (b.r_beats - r_start) / double(b.cycle - start);
  bool ok = b.run_until_idle(200000);
  printf("  %s: restore %.2f bytes per cycle over %llu cycles, job clients %.2f, R channel %.2f, peak reads %d "
         "(restore %d, others issued beside it %d)\n",
         name, shared, (unsigned long long)span, jobs, used, b.peak_reads, b.peak_restore_reads, b.peak_shared_reads);
  if (shared < 12.0) b.fail(std::string(name) + ": restore below 12 bytes per cycle");
  if (b.peak_restore_reads != kRestoreReads) b.fail("restore peak reads " + std::to_string(b.peak_restore_reads));
  return report(name, b, ok);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) rng.seed(std::stoull(argv[i] + 6));
  Bench b;
  b.reset();
  bool pass = true;

  // random traffic on every client, bursts at and across 4 KB boundaries
  for (int n = 0; n < 60; n++) {
    for (int c = 0; c < kReadClients; c++) b.rd_pending[c].push_back(read_request(b, c, 1, 64, false));
    for (int c = 0; c < kWriteClients; c++) b.wr_pending[c].push_back(write_request(b, c, 2, 40));
  }
  for (int c = 0; c < kReadClients; c++) b.rd_ready_percent[c] = 60 + 10 * c;
  pass &= report("random reads and writes", b, b.run_until_idle(400000));

  // exactly 16 reads in flight under long latency
  b.min_latency = 150;
  b.max_latency = 200;
  b.ar_ready_percent = 100;
  for (int c = 0; c < kReadClients; c++) {
    b.rd_ready_percent[c] = 100;
    for (int n = 0; n < 40; n++) b.rd_pending[c].push_back(read_request(b, c, 1, 2, false));
    for (auto& r : b.rd_pending[c]) r.delay = 0;
  }
  b.peak_reads = 0;
  bool ok = b.run_until_idle(200000);
  if (b.peak_reads != kMaxReads) b.fail("peak reads in flight " + std::to_string(b.peak_reads) + ", expected 16");
  pass &= report("16 reads in flight", b, ok);

  // a stalled client does not hold the others
  b.min_latency = 2;
  b.max_latency = 30;
  b.ar_ready_percent = 70;
  for (int c = 0; c < kReadClients; c++)
    for (int n = 0; n < 30; n++) b.rd_pending[c].push_back(read_request(b, c, 1, 32, false));
  b.rd_stalled[2] = true;
  uint64_t before[kReadClients];
  for (int c = 0; c < kReadClients; c++) before[c] = b.rd_delivered[c];
  for (int i = 0; i < 30000; i++) b.step();
  for (int c = 0; c < kReadClients; c++) {
    if (c == 2) continue;
    if (!b.rd_pending[c].empty() || !b.rd_expect[c].empty())
      b.fail("client " + std::to_string(c) + " did not finish while client 2 stalled");
  }
  if (b.rd_delivered[2] != before[2]) b.fail("stalled client received beats");
  b.rd_stalled[2] = false;
  pass &= report("stalled client", b, b.run_until_idle(200000));

  // errors reach only the failing request's tag
  for (int n = 0; n < 50; n++) {
    for (int c = 0; c < kReadClients; c++) {
      uint64_t region = chance(40) ? (chance(50) ? kSlverrRegion : kDecerrRegion) : 1;
      b.rd_pending[c].push_back(read_request(b, c, region, 24, false));
    }
    for (int c = 0; c < kWriteClients; c++) {
      uint64_t region = chance(40) ? (chance(50) ? kSlverrRegion : kDecerrRegion) : 2;
      b.wr_pending[c].push_back(write_request(b, c, region, 24));
    }
  }
  pass &= report("error responses", b, b.run_until_idle(400000));

  // beats of a dead generation are dropped, and the slot still drains
  for (int n = 0; n < 40; n++) {
    for (int c = 1; c < kReadClients; c++) {
      bool kill = (c == 1) && chance(50);
      uint64_t region = chance(20) ? kSlverrRegion : 1;
      b.rd_pending[c].push_back(read_request(b, c, region, 20, kill));
    }
  }
  pass &= report("dead generation", b, b.run_until_idle(400000));

  // reset in mid traffic, then requests in the first cycle after it
  for (int n = 0; n < 20; n++) {
    for (int c = 0; c < kReadClients; c++) b.rd_pending[c].push_back(read_request(b, c, 1, 32, false));
    for (int c = 0; c < kWriteClients; c++) b.wr_pending[c].push_back(write_request(b, c, 2, 16));
  }
  for (int i = 0; i < 300; i++) b.step();
  b.reset_mid_traffic();
  if (b.top->o_slot_busy != 0 || b.top->o_axi_arvalid || b.top->o_axi_awvalid || b.top->o_axi_wvalid)
    b.fail("state left over after reset");
  for (int c = 0; c < kReadClients; c++) {
    b.rd_pending[c].push_back(read_request(b, c, 1, 32, false));
    b.rd_pending[c].front().delay = 0;
  }
  for (int c = 0; c < kWriteClients; c++) {
    b.wr_pending[c].push_back(write_request(b, c, 2, 16));
    b.wr_pending[c].front().delay = 0;
  }
  pass &= report("reset in mid traffic", b, b.run_until_idle(100000));

  // written memory matches what the clients sent
  bool memory_ok = true;
  for (auto& kv : b.memory_image) {
    auto it = b.written.find(kv.first);
    if (it == b.written.end() || !(it->second == kv.second)) memory_ok = false;
  }
  if (b.written.size() != b.memory_image.size()) memory_ok = false;
  if (!memory_ok) b.fail("written memory differs from the client data");
  pass &= report("write data", b, memory_ok);
  printf("  %llu error events, %llu dead requests, %zu beats written\n", (unsigned long long)b.errors_seen,
         (unsigned long long)b.killed, b.written.size());

  // spill records across 4 KB boundaries beside job writes, one of them failing
  b.sys_rid = 0x0d1e;
  b.spill_valid_percent = 60;
  const uint32_t record_beats[] = {700, 1300, 4200, 520, 960, 333};
  for (int r = 0; r < 6; r++) {
    uint64_t region = (r == 3) ? kSlverrRegion : 6;
    b.spill_pending.push_back({(region << 28) | (uint64_t(r) << 17) | 0x0f30, record_beats[r], pick(20)});
  }
  for (int n = 0; n < 40; n++)
    for (int c = 0; c < kWriteClients; c++) b.wr_pending[c].push_back(write_request(b, c, 2, 32));
  ok = b.run_until_idle(400000);
  if (b.spill_done != 6 || b.spill_errors != 1)
    b.fail("spill transfers ended " + std::to_string(b.spill_done) + ", failed " + std::to_string(b.spill_errors));
  if (!b.memory_matches()) b.fail("written memory differs from the spill data");
  pass &= report("spill writes", b, ok);

  // restore alone at a memory latency of 100 cycles
  b.fixed_latency(100);
  b.restore_pending.push_back({(1ull << 28) | 0x300000, 4096, 0});
  b.restore_delivered = 0;
  b.peak_restore_reads = 0;
  ok = b.run_until_idle(100000);
  double alone = b.restore_rate();
  printf("  restore of 4096 beats at latency 100: %.2f bytes per cycle, %llu cycles, first AR %llu cycles after "
         "the request, first beat out %llu cycles after its R\n",
         alone, (unsigned long long)(b.restore_last_out - b.restore_accept_cycle + 1),
         (unsigned long long)(b.restore_first_ar - b.restore_accept_cycle),
         (unsigned long long)(b.restore_first_out - b.restore_first_r));
  if (alone < 12.0) b.fail("restore below 12 bytes per cycle");
  if (b.peak_restore_reads != kRestoreReads) b.fail("restore peak reads " + std::to_string(b.peak_restore_reads));
  pass &= report("restore throughput", b, ok);

  // restore beside busy job read clients, with dead generations on client 1, then beside whole
  // job bursts that the memory answers ahead of the restore's
  pass &= restore_beside_jobs(b, "restore beside job reads", 0x380000, false);
  b.r_jobs_first = true;
  pass &= restore_beside_jobs(b, "restore beside job reads served first", 0x3a0000, true);
  b.r_jobs_first = false;

  // a stalled restore client holds no more than its buffer
  b.random_latency();
  b.restore_ready_percent = 40;
  b.restore_pending.push_back({(1ull << 28) | 0x400f80, 2000, 0});
  for (int n = 0; n < 20; n++)
    for (int c = 0; c < kReadClients; c++) b.rd_pending[c].push_back(read_request(b, c, 1, 32, false));
  b.peak_restore_owed = 0;
  for (int i = 0; i < 300; i++) b.step();
  b.restore_stalled = true;
  for (int i = 0; i < 3000; i++) b.step();
  // the buffer and output queue end up too full for another burst, and nothing is left in flight
  if (b.peak_restore_owed <= kRestoreBeats + kRestoreQueue - kMaxBurst || b.restore_reads != 0)
    b.fail("stalled restore holds " + std::to_string(b.peak_restore_owed) + " beats with " +
           std::to_string(b.restore_reads) + " reads in flight");
  b.restore_stalled = false;
  pass &= report("restore backpressure", b, b.run_until_idle(200000));

  // read errors in a restore end it with its error flag and reach no job
  b.restore_ready_percent = 80;
  b.restore_pending.push_back({(kSlverrRegion << 28) | 0x10040, 600, 0});
  b.restore_pending.push_back({(kDecerrRegion << 28) | 0x20000, 200, 5});
  b.restore_pending.push_back({(1ull << 28) | 0x500000, 300, 5});
  for (int n = 0; n < 20; n++)
    for (int c = 0; c < kReadClients; c++)
      b.rd_pending[c].push_back(read_request(b, c, chance(20) ? kSlverrRegion : 1, 24, false));
  uint64_t errors_before = b.errors_seen;
  ok = b.run_until_idle(200000);
  printf("  %llu job error events beside the failed restores\n", (unsigned long long)(b.errors_seen - errors_before));
  pass &= report("restore read errors", b, ok);

  // reset in mid restore and mid spill, then both requested in the first cycle after it
  b.restore_ready_percent = 100;
  b.restore_delivered = 0;
  b.restore_pending.push_back({(1ull << 28) | 0x600000, 4096, 0});
  b.spill_pending.push_back({(6ull << 28) | 0x700f00, 2000, 0});
  for (int n = 0; n < 10; n++)
    for (int c = 0; c < kReadClients; c++) b.rd_pending[c].push_back(read_request(b, c, 1, 32, false));
  for (int i = 0; i < 700; i++) b.step();
  if (b.restore_delivered == 0 || b.spill_sent == 0) b.fail("restore or spill not under way at the reset");
  b.reset_mid_traffic();
  if (b.top->o_restore_valid || b.top->o_axi_arvalid || b.top->o_axi_awvalid || b.top->o_axi_wvalid)
    b.fail("restore or spill state left over after reset");
  b.sys_rid = 0x0abc;
  b.restore_pending.push_back({(1ull << 28) | 0x680100, 700, 0});
  b.spill_pending.push_back({(6ull << 28) | 0x780ff0, 300, 0});
  uint64_t done_before = b.spill_done;
  ok = b.run_until_idle(100000);
  if (b.spill_done != done_before + 1) b.fail("spill after reset did not end");
  if (!b.memory_matches()) b.fail("written memory differs from the spill data");
  pass &= report("reset in mid restore", b, ok);

  if (pass) {
    printf("PASS dma\n");
    return 0;
  }
  printf("FAIL dma: see the failed checks above\n");
  return 1;
}
