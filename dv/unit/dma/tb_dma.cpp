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

// packed field positions
constexpr int kReqBits = 104;   // addr 64, nbytes 16, rid 16, tag 8
constexpr int kRdataBits = 138; // data 128, last, err, tag 8
constexpr int kWdataBits = 129; // data 128, last
constexpr int kWrspBits = 9;    // err, tag 8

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
};

struct SlaveBurst {
  uint64_t addr;
  int beats;
  int done;
  uint64_t ready;
  bool err_any;
};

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
  std::deque<Cursor> rd_cursor[kReadClients];
  std::deque<Cursor> wr_cursor[kWriteClients];
  std::map<std::pair<bool, uint8_t>, int> err_expect;
  int live_open[kSlots] = {};
  int dead_open[kSlots] = {};
  std::map<uint64_t, Beat> written;
  std::map<uint64_t, Beat> memory_image;

  // write client progress
  bool wr_active[kWriteClients] = {};
  Request wr_current[kWriteClients];
  uint32_t wr_sent[kWriteClients] = {};

  // slave model
  uint32_t min_latency = 2;
  uint32_t max_latency = 30;
  uint32_t ar_ready_percent = 70;
  uint32_t r_valid_percent = 85;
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

    // slave address and data channels
    top->i_axi_arready = chance(ar_ready_percent);
    top->i_axi_awready = chance(aw_ready_percent);
    top->i_axi_wready = !aw_order.empty() && chance(w_ready_percent);

    if (r_current < 0 && chance(r_valid_percent)) {
      std::vector<int> ready;
      for (int id = 0; id < 16; id++)
        if (!r_bursts[id].empty() && r_bursts[id].front().ready <= cycle) ready.push_back(id);
      if (!ready.empty()) r_current = ready[pick(ready.size())];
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
    rd_cursor[c].push_back({r.addr, beats, r.rid});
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
        wr_cursor[c].push_back({r.addr, r.nbytes / 16, r.rid});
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

  void sample_slave() {
    if (top->o_axi_arvalid && top->i_axi_arready) {
      int id = top->o_axi_arid;
      int beats = top->o_axi_arlen + 1;
      if (top->o_axi_arsize != 4 || top->o_axi_arburst != 1) fail("AR size or burst type");
      if (id >= kReadClients) fail("ARID out of range");
      else check_cursor(rd_cursor[id], top->o_axi_araddr, beats, top->o_axi_aruser, "read");
      r_bursts[id & 15].push_back({top->o_axi_araddr, beats, 0, cycle + latency(), false});
      if (++reads_in_flight > kMaxReads) fail("more than 16 reads in flight");
      if (reads_in_flight > peak_reads) peak_reads = reads_in_flight;
    }
    if (top->i_axi_rvalid && top->o_axi_rready) {
      SlaveBurst& b = r_bursts[r_current].front();
      if (++b.done == b.beats) {
        r_bursts[r_current].pop_front();
        reads_in_flight--;
      }
      r_current = -1;
    }
    if (top->o_axi_awvalid && top->i_axi_awready) {
      int id = top->o_axi_awid;
      int beats = top->o_axi_awlen + 1;
      if (top->o_axi_awsize != 4 || top->o_axi_awburst != 1) fail("AW size or burst type");
      if (id >= kWriteClients) fail("AWID out of range");
      else check_cursor(wr_cursor[id], top->o_axi_awaddr, beats, top->o_axi_awuser, "write");
      aw_order.push_back({top->o_axi_awaddr, beats, 0, 0, false});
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
      top->i_axi_rvalid = 0;
      top->i_axi_bvalid = 0;
      top->i_clk = 0;
      top->eval();
      if (top->o_rd_req_ready || top->o_wr_req_ready || top->o_wr_ready || top->o_axi_rready || top->o_axi_bready)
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
      wr_cursor[c].clear();
      wr_active[c] = false;
    }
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

  if (pass) {
    printf("PASS dma\n");
    return 0;
  }
  printf("FAIL dma: see the failed checks above\n");
  return 1;
}
