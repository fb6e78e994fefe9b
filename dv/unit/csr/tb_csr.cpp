#include <cstdio>
#include <array>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vwdw_csr.h"
#include "Vwdw_csr___024root.h"
#include "bits.h"
#include "verilated.h"

namespace {

const int kQueues = 64;
const uint32_t OKAY = 0;
const uint32_t SLVERR = 2;

// packed field positions, least significant first
const int kQueueCfgBits = 207;
const int kQueueStateBits = 35;

enum Global : uint32_t {
  G_ID = 0x000, G_VERSION = 0x004, G_BUILD = 0x008, G_CTRL = 0x00c, G_STATUS = 0x010,
  G_BOOT_BASE_LO = 0x020, G_BOOT_BASE_HI = 0x024, G_BOOT_LEN = 0x028, G_BOOT_CTRL = 0x02c,
  G_BOOT_STATUS = 0x030, G_SYS_RID = 0x034, G_SLICE = 0x040, G_QUANTUM = 0x044,
  G_SPILL_BASE_LO = 0x050, G_SPILL_BASE_HI = 0x054, G_SPILL_CTRL = 0x058, G_SPILL_STATUS = 0x05c
};

enum QueueReg {
  Q_RING_BASE_LO, Q_RING_BASE_HI, Q_RING_SIZE, Q_TAIL, Q_HEAD, Q_CPL_BASE_LO, Q_CPL_BASE_HI,
  Q_CPL_SIZE, Q_CPL_TAIL, Q_CPL_HEAD, Q_WEIGHT, Q_QUOTA, Q_TENANT, Q_CTRL, Q_IRQ_STATUS, Q_ERROR
};

const uint32_t kGlobalMapped[] = {G_ID, G_VERSION, G_BUILD, G_CTRL, G_STATUS,
                                  G_BOOT_BASE_LO, G_BOOT_BASE_HI, G_BOOT_LEN, G_BOOT_CTRL,
                                  G_BOOT_STATUS, G_SYS_RID, G_SLICE, G_QUANTUM,
                                  G_SPILL_BASE_LO, G_SPILL_BASE_HI, G_SPILL_CTRL, G_SPILL_STATUS};
const int kGlobalCount = sizeof kGlobalMapped / sizeof kGlobalMapped[0];

uint32_t queue_addr(int q, int reg) { return 0x1000 + q * 0x40 + reg * 4; }

// statistics window
const uint32_t S_CTRL = 0x100;
const int kEngineStats = 6;
const int kQueueStats = 6;
const uint64_t kStatMask = (uint64_t(1) << 48) - 1;

// queue counters: lane-cycles, jobs OK, jobs in error, restore failures, spills, restores
enum QueueStat { QS_LANES, QS_JOBS_OK, QS_JOBS_ERROR, QS_RESTORE_FAILS, QS_SPILLS, QS_RESTORES };

// spill event kinds as spill_event_e
enum SpillKind { SPE_SPILL, SPE_RESTORE, SPE_RESTORE_FAIL };

uint32_t engine_stat_addr(int c) { return 0x200 + c * 8; }
uint32_t queue_stat_addr(int q, int field) {
  if (field >= QS_SPILLS) return 0xc00 + q * 0x10 + (field - QS_SPILLS) * 8;
  return 0x400 + q * 0x20 + field * 8;
}

int spill_stat(int kind) {
  if (kind == SPE_SPILL) return QS_SPILLS;
  return kind == SPE_RESTORE ? QS_RESTORES : QS_RESTORE_FAILS;
}

// one cycle of events, packed as i_stat_events
struct StatEvents {
  int seg_busy = 0;
  int swapped = 0;
  int dma_errors = 0;
  bool charge = false;
  int charge_queue = 0;
  uint32_t amount = 0;
  bool record = false;
  int record_queue = 0;
  bool record_ok = false;
  bool spill = false;
  int spill_kind = SPE_SPILL;
  int spill_queue = 0;

  uint64_t packed() const {
    return uint64_t(record_ok) | (uint64_t(record_queue) << 1) | (uint64_t(record) << 7) |
           (uint64_t(amount) << 8) | (uint64_t(charge_queue) << 40) | (uint64_t(charge) << 46) |
           (uint64_t(dma_errors) << 47) | (uint64_t(swapped) << 49) | (uint64_t(seg_busy) << 57);
  }
};

// counters as the host should read them
struct Stats {
  uint64_t engine[kEngineStats] = {};
  uint64_t queue[kQueues][kQueueStats] = {};

  void count(const StatEvents& e) {
    for (int s = 0; s < 4; s++) engine[s] += (e.seg_busy >> s) & 1;
    engine[4] += __builtin_popcount(e.swapped);
    engine[5] += e.dma_errors;
    if (e.charge) queue[e.charge_queue][0] += e.amount;
    if (e.record) queue[e.record_queue][e.record_ok ? QS_JOBS_OK : QS_JOBS_ERROR]++;
    if (e.spill) queue[e.spill_queue][spill_stat(e.spill_kind)]++;
  }
};

struct QueueState {
  uint16_t head = 0;
  uint16_t cpl_tail = 0;
  bool cpl_write_fail = false;
  bool fetch_fail = false;
  bool busy = false;
};

struct BootStatus {
  bool busy = false, done = false, dma_error = false, len_error = false, param_error = false;
};

// The sticky bits and the record table are held by wdw_spill, and the records of decided spills
// by the scheduler. The bench stands in for both.
struct SpillStatus {
  bool key_ready = false, write_error = false, integrity = false;
  uint32_t in_use = 0;
  uint32_t reserved = 0;

  uint32_t packed() const {
    return in_use | (integrity << 8) | (write_error << 9) | (key_ready << 10);
  }

  uint32_t records() const { return in_use | reserved; }

  uint32_t value() const { return (records() << 8) | (integrity << 2) | (write_error << 1) | key_ready; }
};

struct Inputs {
  QueueState queue[kQueues];
  BootStatus boot;
  SpillStatus spill;
  bool scrubbing = true;
  bool sys_ready = false;
  bool sys_error = false;
};

struct Queue {
  uint64_t ring_base = 0;
  uint32_t ring_size = 2;
  uint32_t tail = 0;
  uint64_t cpl_base = 0;
  uint32_t cpl_size = 2;
  uint32_t cpl_head = 0;
  uint32_t weight = 1;
  uint32_t quota = 16;
  uint32_t tenant = 0;
  uint32_t rid = 0;
  bool enable = false;
  bool irq_en = false;
  uint32_t irq_status = 0;
};

// register file as a host sees it
struct Model {
  bool enable = false;
  uint64_t boot_base = 0;
  uint32_t boot_len = 0;
  uint32_t sys_rid = 0;
  uint32_t slice = 4096;
  uint32_t quantum = 65536;
  uint64_t spill_base = 0;
  bool spill_enable = false;
  uint32_t spill_hold = 1;
  uint32_t spill_records = 8;
  Queue queue[kQueues];
  long aborts[kQueues] = {};
  long boot_starts = 0;
  bool boot_pending = false;

  // boot registers as the accepted START write found them, one entry per start issued
  std::array<uint64_t, 3> start_cfg = {};
  std::deque<std::array<uint64_t, 3>> started_cfg;

  // WRITE_ERROR (bit 0) and INTEGRITY (bit 1) clears owed to wdw_spill
  std::deque<uint32_t> status_clears;

  bool boot_busy(const Inputs& in) const { return in.boot.busy || boot_pending; }

  // a start held through the scrub is issued when the scrub ends
  void release_boot(const Inputs& in) {
    if (boot_pending && !in.scrubbing) {
      boot_pending = false;
      boot_starts++;
      started_cfg.push_back(start_cfg);
    }
  }

  static bool global_mapped(uint32_t offset) {
    for (uint32_t a : kGlobalMapped)
      if (a == offset) return true;
    return false;
  }

  uint32_t read(uint32_t addr, const Inputs& in, uint32_t* resp) const {
    *resp = OKAY;
    if (addr >= 0x2000) {
      *resp = SLVERR;
      return 0;
    }
    if (addr >= 0x1000) {
      const Queue& r = queue[(addr - 0x1000) / 0x40];
      const QueueState& s = in.queue[(addr - 0x1000) / 0x40];
      switch ((addr & 0x3f) / 4) {
        case Q_RING_BASE_LO: return uint32_t(r.ring_base);
        case Q_RING_BASE_HI: return uint32_t(r.ring_base >> 32);
        case Q_RING_SIZE: return r.ring_size;
        case Q_TAIL: return r.tail;
        case Q_HEAD: return s.head;
        case Q_CPL_BASE_LO: return uint32_t(r.cpl_base);
        case Q_CPL_BASE_HI: return uint32_t(r.cpl_base >> 32);
        case Q_CPL_SIZE: return r.cpl_size;
        case Q_CPL_TAIL: return s.cpl_tail;
        case Q_CPL_HEAD: return r.cpl_head;
        case Q_WEIGHT: return r.weight;
        case Q_QUOTA: return r.quota;
        case Q_TENANT: return (r.rid << 16) | r.tenant;
        case Q_CTRL: return (s.busy << 3) | (r.irq_en << 2) | r.enable;
        case Q_IRQ_STATUS: return r.irq_status;
        default: return (s.fetch_fail << 1) | s.cpl_write_fail;
      }
    }
    if (addr >= 0x100) return 0;
    const BootStatus& b = in.boot;
    switch (addr) {
      case G_ID: return 0x5744504b;
      case G_VERSION: return 0x00010000;
      case G_BUILD: return 0x00003f03;
      case G_CTRL: return enable;
      case G_STATUS:
        return in.scrubbing | (b.done << 1) | (in.sys_ready << 2) |
               ((in.sys_ready && b.done && !in.scrubbing) << 3) |
               ((b.dma_error || b.len_error || b.param_error) << 4) | (in.sys_error << 5);
      case G_BOOT_BASE_LO: return uint32_t(boot_base);
      case G_BOOT_BASE_HI: return uint32_t(boot_base >> 32);
      case G_BOOT_LEN: return boot_len;
      case G_BOOT_CTRL: return 0;
      case G_BOOT_STATUS:
        return boot_busy(in) | (b.done << 1) | (b.dma_error << 2) | (b.len_error << 3) |
               (b.param_error << 4);
      case G_SYS_RID: return sys_rid;
      case G_SLICE: return slice;
      case G_QUANTUM: return quantum;
      case G_SPILL_BASE_LO: return uint32_t(spill_base);
      case G_SPILL_BASE_HI: return uint32_t(spill_base >> 32);
      case G_SPILL_CTRL: return (spill_records << 16) | (spill_hold << 8) | spill_enable;
      case G_SPILL_STATUS: return in.spill.value();
      default: *resp = SLVERR; return 0;
    }
  }

  uint32_t write(uint32_t addr, uint32_t data, uint32_t strb, const Inputs& in) {
    if (addr >= 0x2000) return SLVERR;
    if (strb != 0xf) return SLVERR;
    if (addr >= 0x1000) return write_queue((addr - 0x1000) / 0x40, (addr & 0x3f) / 4, data, in);
    if (addr >= 0x100) return OKAY;
    if (!global_mapped(addr)) return SLVERR;
    uint32_t low24 = data & 0xffffff;
    switch (addr) {
      case G_CTRL: enable = data & 1; break;
      case G_BOOT_BASE_LO: boot_base = (boot_base & ~0xffffffffull) | (data & ~0xfu); break;
      case G_BOOT_BASE_HI: boot_base = (boot_base & 0xffffffffull) | (uint64_t(data) << 32); break;
      case G_BOOT_LEN: boot_len = data; break;
      case G_BOOT_CTRL:
        if ((data & 1) && !boot_busy(in) && !in.boot.done) {
          start_cfg = {boot_base, boot_len, sys_rid};
          if (in.scrubbing) {
            boot_pending = true;
          } else {
            boot_starts++;
            started_cfg.push_back(start_cfg);
          }
        }
        break;
      case G_SYS_RID: sys_rid = data & 0xffff; break;
      case G_SLICE: slice = low24 < 256 ? 256 : low24; break;
      case G_QUANTUM: quantum = low24 < 256 ? 256 : low24; break;
      case G_SPILL_BASE_LO:
      case G_SPILL_BASE_HI:
      case G_SPILL_CTRL:
      case G_SPILL_STATUS: return write_spill(addr, data, in);
      default: break;
    }
    return OKAY;
  }

  // in is the state of the cycle in which the write is applied
  uint32_t write_spill(uint32_t addr, uint32_t data, const Inputs& in) {
    bool idle = !spill_enable && in.spill.records() == 0;
    uint32_t hold = (data >> 8) & 0xf;
    uint32_t records = (data >> 16) & 0xf;
    switch (addr) {
      case G_SPILL_BASE_LO:
        if (!idle) return SLVERR;
        spill_base = (spill_base & ~0xffffffffull) | (data & 0xfffe0000u);
        break;
      case G_SPILL_BASE_HI:
        if (!idle) return SLVERR;
        spill_base = (spill_base & 0xffffffffull) | (uint64_t(data) << 32);
        break;
      case G_SPILL_CTRL:
        if (hold == 0 || records == 0 || records > 8) return SLVERR;
        if (records != spill_records && !idle) return SLVERR;
        spill_enable = data & 1;
        spill_hold = hold;
        spill_records = records;
        break;
      default:
        if ((data >> 1) & 3) status_clears.push_back((data >> 1) & 3);
        break;
    }
    return OKAY;
  }

  uint32_t write_queue(int q, int reg, uint32_t data, const Inputs& in) {
    Queue& r = queue[q];
    bool idle = !r.enable && !in.queue[q].busy;
    uint32_t size = data & 0xf;
    switch (reg) {
      case Q_RING_BASE_LO:
        if (!idle) return SLVERR;
        r.ring_base = (r.ring_base & ~0xffffffffull) | (data & ~0x3fu);
        break;
      case Q_RING_BASE_HI:
        if (!idle) return SLVERR;
        r.ring_base = (r.ring_base & 0xffffffffull) | (uint64_t(data) << 32);
        break;
      case Q_RING_SIZE:
        if (!idle || size < 2 || size > 12) return SLVERR;
        r.ring_size = size;
        break;
      case Q_TAIL: r.tail = data & 0xffff; break;
      case Q_CPL_BASE_LO:
        if (!idle) return SLVERR;
        r.cpl_base = (r.cpl_base & ~0xffffffffull) | (data & ~0xfu);
        break;
      case Q_CPL_BASE_HI:
        if (!idle) return SLVERR;
        r.cpl_base = (r.cpl_base & 0xffffffffull) | (uint64_t(data) << 32);
        break;
      case Q_CPL_SIZE:
        if (!idle || size < 2 || size > 12) return SLVERR;
        r.cpl_size = size;
        break;
      case Q_CPL_HEAD: r.cpl_head = data & 0xffff; break;
      case Q_WEIGHT:
        if ((data & 0xff) == 0) return SLVERR;
        r.weight = data & 0xff;
        break;
      case Q_QUOTA:
        if ((data & 0x1f) == 0 || (data & 0x1f) > 16) return SLVERR;
        r.quota = data & 0x1f;
        break;
      case Q_TENANT:
        if (!idle || (data & 0xff) == 0xff) return SLVERR;
        r.tenant = data & 0xff;
        r.rid = data >> 16;
        break;
      case Q_CTRL:
        if ((data & 1) && !r.enable && in.queue[q].busy) return SLVERR;
        if ((data & 1) && !r.enable) {
          r.tail = 0;
          r.cpl_head = 0;
        }
        r.enable = data & 1;
        r.irq_en = (data >> 2) & 1;
        if (data & 2) aborts[q]++;
        break;
      case Q_IRQ_STATUS: r.irq_status &= ~data & 3; break;
      default: break;
    }
    return OKAY;
  }
};

struct Write {
  uint32_t addr, data, strb;
};

struct Read {
  uint32_t addr;
  std::vector<uint32_t> values;  // every value the register held while the read was open
  uint32_t resp;
  bool checked = true;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    dut_ = new Vwdw_csr;
    for (int q = 0; q < kQueues; q++) cpl_fail_seen_[q] = false;
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  bool ok() const { return errors_ == 0; }

  void fail(const std::string& why) {
    if (errors_++ < 10) printf("FAIL csr: cycle %ld: %s\n", cycle_, why.c_str());
  }

  // clock

  void drive_inputs() {
    for (int q = 0; q < kQueues; q++) {
      const QueueState& s = in_.queue[q];
      uint64_t word = uint64_t(s.busy) | (uint64_t(s.fetch_fail) << 1) |
                      (uint64_t(s.cpl_write_fail) << 2) | (uint64_t(s.cpl_tail) << 3) |
                      (uint64_t(s.head) << 19);
      set_bits(dut_->i_queue_state, q * kQueueStateBits, kQueueStateBits, word);
    }
    const BootStatus& b = in_.boot;
    dut_->i_boot_status = b.len_error | (b.dma_error << 1) | (b.done << 2) | (b.busy << 3) |
                          (b.param_error << 4);
    dut_->i_scrubbing = in_.scrubbing;
    dut_->i_sys_ready = in_.sys_ready;
    dut_->i_sys_error = in_.sys_error;
    dut_->i_irq_cpl = irq_cpl_;
    dut_->i_irq_err = irq_err_;
    dut_->i_stat_events = events_.packed();
    dut_->i_spill_status = in_.spill.packed();
    dut_->i_spill_reserved = in_.spill.reserved;
    dut_->i_spill_event_valid = events_.spill;
    dut_->i_spill_event = (events_.spill_kind << 6) | events_.spill_queue;
  }

  void drive_bus() {
    dut_->i_axil_awvalid = !aw_.empty() && aw_wait_ == 0;
    dut_->i_axil_awaddr = aw_.empty() ? 0 : aw_.front().addr;
    dut_->i_axil_wvalid = !w_.empty() && w_wait_ == 0;
    dut_->i_axil_wdata = w_.empty() ? 0 : w_.front().data;
    dut_->i_axil_wstrb = w_.empty() ? 0 : w_.front().strb;
    dut_->i_axil_arvalid = !ar_.empty() && ar_wait_ == 0;
    dut_->i_axil_araddr = ar_.empty() ? 0 : ar_.front();
    dut_->i_axil_bready = bready_;
    dut_->i_axil_rready = rready_;
  }

  void tick() {
    drive_inputs();
    drive_bus();
    dut_->i_rst_n = !in_reset_;
    dut_->i_clk = 0;
    dut_->eval();

    if (in_reset_) check_reset_outputs();
    bool aw = dut_->i_axil_awvalid && dut_->o_axil_awready;
    bool w = dut_->i_axil_wvalid && dut_->o_axil_wready;
    bool ar = dut_->i_axil_arvalid && dut_->o_axil_arready;
    bool b = dut_->o_axil_bvalid && dut_->i_axil_bready;
    bool r = dut_->o_axil_rvalid && dut_->i_axil_rready;
    bool bvalid_before = dut_->o_axil_bvalid;
    uint32_t driven_in_use = in_.spill.records();
    uint32_t clears = dut_->o_spill_status_clear;
    if (!in_reset_) {
      check_stable();
      count_pulses();
    }

    dut_->i_clk = 1;
    dut_->eval();
    cycle_++;
    if (counting_) stats_.count(events_);
    if (traffic_) next_events();
    if (in_reset_) {
      reset_edges_++;
      return;
    }

    // the write is applied in the cycle before its response rises
    if (!bvalid_before && dut_->o_axil_bvalid) apply_in_use_ = driven_in_use;

    // wdw_spill takes the clears on this edge, and a set in the same cycle wins
    SpillStatus& spill = in_.spill;
    spill.write_error = (spill.write_error && !(clears & 1)) || (spill_set_ & 1);
    spill.integrity = (spill.integrity && !(clears & 2)) || (spill_set_ & 2);

    // hardware interrupt sets land on this edge
    for (int q = 0; q < kQueues; q++) {
      model_.queue[q].irq_status |= ((irq_cpl_ >> q) & 1) | (((irq_err_ >> q) & 1) << 1);
      bool fail = in_.queue[q].cpl_write_fail;
      if (fail && !cpl_fail_seen_[q]) model_.aborts[q]++;
      cpl_fail_seen_[q] = fail;
    }

    if (aw) {
      open_aw_.push_back(aw_.front().addr);
      aw_.pop_front();
      aw_wait_ = pick_wait();
    } else if (aw_wait_ > 0) {
      aw_wait_--;
    }
    if (w) {
      open_w_.push_back(w_.front());
      w_.pop_front();
      w_wait_ = pick_wait();
    } else if (w_wait_ > 0) {
      w_wait_--;
    }
    if (ar) {
      Read read{ar_.front(), {}, OKAY};
      read.values.push_back(model_.read(read.addr, in_, &read.resp));
      if (read.addr == S_CTRL) read.values.push_back(2);
      read.checked = !(stats_free_ && read.addr >= 0x200 && read.addr < 0x1000);
      open_r_.push_back(read);
      ar_.pop_front();
      ar_wait_ = pick_wait();
    } else if (ar_wait_ > 0) {
      ar_wait_--;
    }
    if (b) finish_write();
    if (r) finish_read();
    model_.release_boot(in_);
    bready_ = chance(bready_percent_);
    rready_ = chance(rready_percent_);
  }

  void finish_write() {
    if (open_aw_.empty() || open_w_.empty()) {
      fail("write response without a complete write");
      return;
    }
    Write wr = open_w_.front();
    wr.addr = open_aw_.front();
    open_aw_.pop_front();
    open_w_.pop_front();
    Inputs at_apply = in_;
    at_apply.spill.in_use = apply_in_use_;
    at_apply.spill.reserved = 0;
    uint32_t expect = model_.write(wr.addr, wr.data, wr.strb, at_apply);
    write_resp_ = dut_->o_axil_bresp;
    if (dut_->o_axil_bresp != expect) {
      char text[160];
      snprintf(text, sizeof text, "write %04x data %08x strb %x: bresp %u, expected %u", wr.addr,
               wr.data, wr.strb, dut_->o_axil_bresp, expect);
      fail(text);
    }
    for (Read& read : open_r_) {
      uint32_t resp;
      read.values.push_back(model_.read(read.addr, in_, &resp));
    }
    writes_done_++;
  }

  void finish_read() {
    if (open_r_.empty()) {
      fail("read data without a read address");
      return;
    }
    Read read = open_r_.front();
    open_r_.pop_front();

    // a write held at the same time may land before the read
    if (!open_aw_.empty() && !open_w_.empty()) {
      Model ahead = model_;
      ahead.write(open_aw_.front(), open_w_.front().data, open_w_.front().strb, in_);
      uint32_t resp;
      read.values.push_back(ahead.read(read.addr, in_, &resp));
    }
    bool match = false;
    for (uint32_t v : read.values) match |= v == dut_->o_axil_rdata;
    if (!read.checked) match = true;
    if (!match || dut_->o_axil_rresp != read.resp) {
      char text[160];
      snprintf(text, sizeof text, "read %04x: data %08x resp %u, expected %08x resp %u", read.addr,
               dut_->o_axil_rdata, dut_->o_axil_rresp, read.values.back(), read.resp);
      fail(text);
    }
    reads_done_++;
  }

  // checks

  void check_reset_outputs() {
    if (reset_edges_ == 0) return;
    bool busy = dut_->o_axil_awready || dut_->o_axil_wready || dut_->o_axil_arready ||
                dut_->o_axil_bvalid || dut_->o_axil_rvalid || dut_->o_boot_start;
    if (busy) fail("a handshake output is set in reset");
    if (dut_->o_irq || dut_->o_queue_abort) fail("an interrupt or abort is set in reset");
  }

  void check_stable() {
    if (held_b_ && !(dut_->o_axil_bvalid && dut_->o_axil_bresp == last_bresp_))
      fail("write response dropped or changed before its handshake");
    if (held_r_ && !(dut_->o_axil_rvalid && dut_->o_axil_rdata == last_rdata_ &&
                     dut_->o_axil_rresp == last_rresp_))
      fail("read data dropped or changed before its handshake");
    held_b_ = dut_->o_axil_bvalid && !dut_->i_axil_bready;
    held_r_ = dut_->o_axil_rvalid && !dut_->i_axil_rready;
    last_bresp_ = dut_->o_axil_bresp;
    last_rdata_ = dut_->o_axil_rdata;
    last_rresp_ = dut_->o_axil_rresp;
    if (dut_->o_axil_bvalid && (open_aw_.empty() || open_w_.empty()))
      fail("write response before both address and data");
    if (dut_->o_axil_rvalid && open_r_.empty()) fail("read data before a read address");
  }

  void count_pulses() {
    for (int q = 0; q < kQueues; q++) seen_aborts_[q] += (dut_->o_queue_abort >> q) & 1;
    seen_boot_starts_ += dut_->o_boot_start;

    // every accepted SPILL_STATUS write with bit 1 or 2 set clears in exactly one cycle
    if (dut_->o_spill_status_clear) {
      seen_clears_.push_back(dut_->o_spill_status_clear);
      seen_clear_cycles_++;
    }
    while (!seen_clears_.empty() && !model_.status_clears.empty()) {
      if (seen_clears_.front() != model_.status_clears.front()) {
        char text[120];
        snprintf(text, sizeof text, "SPILL_STATUS clear pulse %u, expected %u", seen_clears_.front(),
                 model_.status_clears.front());
        fail(text);
      }
      seen_clears_.pop_front();
      model_.status_clears.pop_front();
    }

    // the load takes the boot registers of its START write, whatever was written since
    if (dut_->o_boot_start)
      seen_boot_cfg_.push_back({get_bits(dut_->o_boot_cfg, 48, 64), get_bits(dut_->o_boot_cfg, 16, 32),
                                get_bits(dut_->o_boot_cfg, 0, 16)});
    while (!seen_boot_cfg_.empty() && !model_.started_cfg.empty()) {
      const auto& got = seen_boot_cfg_.front();
      const auto& want = model_.started_cfg.front();
      for (int i = 0; i < 3; i++) {
        if (got[i] != want[i]) {
          char text[160];
          snprintf(text, sizeof text, "boot start: captured field %d is %llx, expected %llx", i,
                   (unsigned long long)got[i], (unsigned long long)want[i]);
          fail(text);
        }
      }
      seen_boot_cfg_.pop_front();
      model_.started_cfg.pop_front();
    }
  }

  // configuration outputs, pulse counts and interrupts against the model
  void check_outputs(const char* where) {
    char text[200];
    uint64_t g[6] = {get_bits(dut_->o_global_cfg, 0, 32), get_bits(dut_->o_global_cfg, 32, 32),
                     get_bits(dut_->o_global_cfg, 64, 16), get_bits(dut_->o_global_cfg, 80, 32),
                     get_bits(dut_->o_global_cfg, 112, 64), get_bits(dut_->o_global_cfg, 176, 1)};
    uint64_t e[6] = {model_.quantum, model_.slice, model_.sys_rid, model_.boot_len,
                     model_.boot_base, model_.enable};
    for (int i = 0; i < 6; i++) {
      if (g[i] != e[i]) {
        snprintf(text, sizeof text, "%s: global field %d is %llx, expected %llx", where, i,
                 (unsigned long long)g[i], (unsigned long long)e[i]);
        fail(text);
      }
    }
    for (int q = 0; q < kQueues; q++) {
      const Queue& r = model_.queue[q];
      int at = q * kQueueCfgBits;
      uint64_t f[12] = {get_bits(dut_->o_queue_cfg, at, 1),       get_bits(dut_->o_queue_cfg, at + 1, 1),
                        get_bits(dut_->o_queue_cfg, at + 2, 16),  get_bits(dut_->o_queue_cfg, at + 18, 8),
                        get_bits(dut_->o_queue_cfg, at + 26, 5),  get_bits(dut_->o_queue_cfg, at + 31, 8),
                        get_bits(dut_->o_queue_cfg, at + 39, 16), get_bits(dut_->o_queue_cfg, at + 55, 4),
                        get_bits(dut_->o_queue_cfg, at + 59, 64), get_bits(dut_->o_queue_cfg, at + 123, 16),
                        get_bits(dut_->o_queue_cfg, at + 139, 4), get_bits(dut_->o_queue_cfg, at + 143, 64)};
      uint64_t x[12] = {r.irq_en,   r.enable,  r.rid,      r.tenant,   r.quota,     r.weight,
                        r.cpl_head, r.cpl_size, r.cpl_base, r.tail,     r.ring_size, r.ring_base};
      for (int i = 0; i < 12; i++) {
        if (f[i] != x[i]) {
          snprintf(text, sizeof text, "%s: queue %d field %d is %llx, expected %llx", where, q, i,
                   (unsigned long long)f[i], (unsigned long long)x[i]);
          fail(text);
        }
      }
      if (seen_aborts_[q] != model_.aborts[q]) {
        snprintf(text, sizeof text, "%s: queue %d saw %ld abort pulses, expected %ld", where, q,
                 seen_aborts_[q], model_.aborts[q]);
        fail(text);
      }
      bool irq = (dut_->o_irq >> q) & 1;
      if (irq != (r.irq_en && r.irq_status != 0)) {
        snprintf(text, sizeof text, "%s: o_irq[%d] is %d", where, q, irq);
        fail(text);
      }
    }
    if (seen_boot_starts_ != model_.boot_starts) {
      snprintf(text, sizeof text, "%s: %ld boot start pulses, expected %ld", where,
               seen_boot_starts_, model_.boot_starts);
      fail(text);
    }
    if (!seen_clears_.empty() || !model_.status_clears.empty()) {
      snprintf(text, sizeof text, "%s: %zu SPILL_STATUS clear pulses not written, %zu not seen", where,
               seen_clears_.size(), model_.status_clears.size());
      fail(text);
      seen_clears_.clear();
      model_.status_clears.clear();
    }

    // spill_cfg_t: base, enable, hold, records, sys_rid
    uint64_t c[5] = {get_bits(dut_->o_spill_cfg, 25, 64), get_bits(dut_->o_spill_cfg, 24, 1),
                     get_bits(dut_->o_spill_cfg, 20, 4), get_bits(dut_->o_spill_cfg, 16, 4),
                     get_bits(dut_->o_spill_cfg, 0, 16)};
    uint64_t m[5] = {model_.spill_base, model_.spill_enable, model_.spill_hold, model_.spill_records,
                     model_.sys_rid};
    for (int i = 0; i < 5; i++) {
      if (c[i] != m[i]) {
        snprintf(text, sizeof text, "%s: spill field %d is %llx, expected %llx", where, i,
                 (unsigned long long)c[i], (unsigned long long)m[i]);
        fail(text);
      }
    }
  }

  // host side

  bool chance(int percent) { return int(rng_() % 100) < percent; }
  int pick_wait() { return chance(wait_percent_) ? int(rng_() % 4) : 0; }

  bool idle() const {
    return aw_.empty() && w_.empty() && ar_.empty() && open_aw_.empty() && open_w_.empty() &&
           open_r_.empty();
  }

  void drain(const char* where) {
    for (int i = 0; i < 2000 && !idle(); i++) tick();
    if (!idle()) fail(std::string(where) + ": bus did not drain");
    tick();
    tick();
    check_outputs(where);
  }

  void post_write(uint32_t addr, uint32_t data, uint32_t strb = 0xf) {
    aw_.push_back({addr, data, strb});
    w_.push_back({addr, data, strb});
  }

  void post_read(uint32_t addr) { ar_.push_back(addr); }

  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xf) {
    post_write(addr, data, strb);
    drain("write");
  }

  uint32_t read(uint32_t addr, uint32_t* resp = nullptr) {
    post_read(addr);
    for (int i = 0; i < 2000 && !idle(); i++) {
      if (dut_->o_axil_rvalid && rready_) {
        last_read_ = dut_->o_axil_rdata;
        if (resp) *resp = dut_->o_axil_rresp;
      }
      tick();
    }
    if (!idle()) fail("read did not finish");
    return last_read_;
  }

  void idle_cycles(int count) {
    for (int i = 0; i < count; i++) tick();
  }

  void reset(int cycles) {
    // the host and the units behind the inputs are reset with the block
    in_reset_ = true;
    reset_edges_ = 0;
    for (int q = 0; q < kQueues; q++) in_.queue[q].cpl_write_fail = false;
    in_.spill = SpillStatus();
    apply_in_use_ = 0;
    aw_.clear();
    w_.clear();
    ar_.clear();
    idle_cycles(cycles);
    in_reset_ = false;
    aw_.clear();
    w_.clear();
    ar_.clear();
    open_aw_.clear();
    open_w_.clear();
    open_r_.clear();
    aw_wait_ = w_wait_ = ar_wait_ = 0;
    held_b_ = held_r_ = false;
    Model fresh;
    for (int q = 0; q < kQueues; q++) {
      fresh.aborts[q] = seen_aborts_[q];
      cpl_fail_seen_[q] = false;
    }
    fresh.boot_starts = seen_boot_starts_;
    seen_boot_cfg_.clear();
    seen_clears_.clear();
    model_ = fresh;
  }

  // tests

  void test_reset_values() {
    reset(10);
    drain("reset");
    for (uint32_t a = 0; a < 0x60; a += 4) read(a);
    for (int q = 0; q < kQueues; q++)
      for (int reg = 0; reg < 16; reg++) read(queue_addr(q, reg));
    drain("reset values");
  }

  void test_every_register() {
    const uint32_t patterns[] = {0xffffffff, 0x00000000, 0xa5a5a5a5, 0x5a5a5a5a, 0x00000007,
                                 0x12345678, 0x0000000c, 0x000000ff};
    for (uint32_t a = 0; a < 0x60; a += 4) {
      if (a == G_BOOT_CTRL) continue;
      for (uint32_t p : patterns) {
        write(a, p);
        read(a);
      }
    }
    for (int q : {0, 1, 31, 62, 63}) {
      for (int reg = 0; reg < 16; reg++) {
        for (uint32_t p : patterns) {
          write(queue_addr(q, reg), p);
          read(queue_addr(q, reg));
        }
      }
      write(queue_addr(q, Q_CTRL), 0);
    }
    drain("every register");
  }

  void test_unmapped() {
    for (uint32_t a : {0x014u, 0x018u, 0x01cu, 0x038u, 0x03cu, 0x048u, 0x0fcu, 0x2000u, 0x3ffcu,
                       0x8000u, 0xfffcu, 0x0100u, 0x0800u, 0x0ffcu}) {
      write(a, 0xffffffff);
      read(a);
    }
    for (uint32_t strb = 0; strb < 15; strb++) {
      write(G_BOOT_LEN, 0x11111111 * strb, strb);
      write(queue_addr(5, Q_WEIGHT), 0x40 + strb, strb);
      write(queue_addr(5, Q_CTRL), 0x7, strb);
      write(G_BOOT_CTRL, 1, strb);
      read(G_BOOT_LEN);
      read(queue_addr(5, Q_WEIGHT));
    }
    drain("unmapped");
  }

  void test_irq() {
    int q = 9;
    write(queue_addr(q, Q_CTRL), 4);
    irq_cpl_ = uint64_t(1) << q;
    tick();
    irq_cpl_ = 0;
    drain("irq cpl");
    read(queue_addr(q, Q_IRQ_STATUS));
    irq_err_ = uint64_t(1) << q;
    tick();
    irq_err_ = 0;
    drain("irq err");
    write(queue_addr(q, Q_IRQ_STATUS), 1);
    read(queue_addr(q, Q_IRQ_STATUS));
    write(queue_addr(q, Q_IRQ_STATUS), 2);
    read(queue_addr(q, Q_IRQ_STATUS));

    // a set held until the clearing write responds must win
    irq_cpl_ = uint64_t(1) << q;
    irq_err_ = uint64_t(1) << q;
    post_write(queue_addr(q, Q_IRQ_STATUS), 3);
    for (int i = 0; i < 2000 && !dut_->o_axil_bvalid; i++) tick();
    irq_cpl_ = irq_err_ = 0;
    for (int i = 0; i < 2000 && !idle(); i++) tick();
    model_.queue[q].irq_status = 3;
    drain("irq set over clear");
    read(queue_addr(q, Q_IRQ_STATUS));
    write(queue_addr(q, Q_CTRL), 0);
    write(queue_addr(q, Q_IRQ_STATUS), 3);
    write(queue_addr(q, Q_CTRL), 4);
    read(queue_addr(q, Q_IRQ_STATUS));
    write(queue_addr(q, Q_CTRL), 0);
  }

  void test_pulses() {
    for (int q : {0, 17, 63}) {
      write(queue_addr(q, Q_CTRL), 2);
      write(queue_addr(q, Q_CTRL), 3);
      write(queue_addr(q, Q_CTRL), 3);
      read(queue_addr(q, Q_CTRL));
      write(queue_addr(q, Q_CTRL), 0);
      write(queue_addr(q, Q_WEIGHT), 0x2);
      write(queue_addr(q, Q_TAIL), 0xffff);
      write(G_BOOT_LEN, 0xffffffff);
    }

    // a rising completion write failure aborts once
    in_.queue[4].cpl_write_fail = true;
    idle_cycles(5);
    drain("failure abort");
    in_.queue[4].cpl_write_fail = false;
    idle_cycles(2);

    for (int busy = 0; busy < 2; busy++) {
      for (int done = 0; done < 2; done++) {
        in_.boot.busy = busy;
        in_.boot.done = done;
        write(G_BOOT_CTRL, 1);
        write(G_BOOT_CTRL, 0);
        write(G_BOOT_CTRL, 0xfffffffe);
        read(G_BOOT_CTRL);
      }
    }
    in_.boot = BootStatus();
    drain("pulses");

    // a start during the scrub shows BUSY, refuses a second start and is issued once at its end
    for (int scrub = 1; scrub >= 0; scrub--) {
      in_.scrubbing = scrub;
      write(G_BOOT_CTRL, 1);
      read(G_BOOT_STATUS);
      write(G_BOOT_CTRL, 1);
      idle_cycles(20);
      drain("start during the scrub");
      in_.scrubbing = false;
      idle_cycles(3);
      read(G_BOOT_STATUS);
      in_.boot.busy = true;
      idle_cycles(3);
      in_.boot.busy = false;
      drain("start after the scrub");
    }
  }

  void test_idle_registers() {
    int q = 12;
    const int idle_regs[] = {Q_RING_BASE_LO, Q_RING_BASE_HI, Q_RING_SIZE, Q_CPL_BASE_LO,
                             Q_CPL_BASE_HI,  Q_CPL_SIZE,     Q_TENANT};
    for (int state = 0; state < 4; state++) {
      bool enable = state & 1;
      in_.queue[q].busy = state & 2;
      write(queue_addr(q, Q_CTRL), enable);
      for (int reg : idle_regs) {
        write(queue_addr(q, reg), 0x00a30007 + state);
        read(queue_addr(q, reg));
      }
      write(queue_addr(q, Q_TENANT), 0x123400ff);
      write(queue_addr(q, Q_TENANT), 0x123400fe);
      read(queue_addr(q, Q_TENANT));
      write(queue_addr(q, Q_CTRL), 0);
    }

    // enabling while busy is refused, enabling while idle restarts the indices
    write(queue_addr(q, Q_TAIL), 0x55);
    write(queue_addr(q, Q_CPL_HEAD), 0x66);
    in_.queue[q].busy = true;
    write(queue_addr(q, Q_CTRL), 1);
    read(queue_addr(q, Q_TAIL));
    in_.queue[q].busy = false;
    write(queue_addr(q, Q_CTRL), 1);
    read(queue_addr(q, Q_TAIL));
    read(queue_addr(q, Q_CPL_HEAD));
    write(queue_addr(q, Q_TAIL), 0x77);
    write(queue_addr(q, Q_CTRL), 5);
    read(queue_addr(q, Q_TAIL));
    write(queue_addr(q, Q_CTRL), 0);
    drain("idle registers");
  }

  // context spill

  void expect_write(uint32_t addr, uint32_t data, uint32_t resp, const char* what) {
    write(addr, data);
    if (write_resp_ != resp) {
      char text[160];
      snprintf(text, sizeof text, "%s: write %04x data %08x answered %u, expected %u", what, addr, data,
               write_resp_, resp);
      fail(text);
    }
  }

  void expect_read(uint32_t addr, uint32_t value, const char* what) {
    uint32_t got = read(addr);
    if (got != value) {
      char text[160];
      snprintf(text, sizeof text, "%s: read %04x gave %08x, expected %08x", what, addr, got, value);
      fail(text);
    }
  }

  void set_in_use(uint32_t in_use) {
    in_.spill.in_use = in_use;
    idle_cycles(2);
  }

  void set_reserved(uint32_t reserved) {
    in_.spill.reserved = reserved;
    idle_cycles(2);
  }

  // A spill decided before ENABLE was cleared holds its record reserved in the scheduler until
  // wdw_spill opens it. IN_USE shows it, and the area and RECORDS stay locked, through the
  // hand-over and until the record is freed.
  void test_spill_decided() {
    write(G_SPILL_BASE_LO, 0x00040000);
    write(G_SPILL_CTRL, 0x00040101);
    set_reserved(0x06);
    expect_write(G_SPILL_CTRL, 0x00040100, OKAY, "disable after a decision");
    expect_read(G_SPILL_STATUS, 0x0600, "decided spills");
    expect_write(G_SPILL_BASE_LO, 0x00080000, SLVERR, "decided base");
    expect_write(G_SPILL_BASE_HI, 0x00000001, SLVERR, "decided base");
    expect_write(G_SPILL_CTRL, 0x00020100, SLVERR, "decided records");

    // record 1 opened in the table, record 2 cancelled
    in_.spill.in_use = 0x02;
    in_.spill.reserved = 0x02;
    idle_cycles(1);
    set_reserved(0);
    expect_read(G_SPILL_STATUS, 0x0200, "record opened");
    expect_write(G_SPILL_BASE_LO, 0x00080000, SLVERR, "opened base");
    set_in_use(0);
    expect_read(G_SPILL_STATUS, 0, "record freed");
    expect_read(G_SPILL_BASE_LO, 0x00040000, "decided base kept");
    expect_read(G_SPILL_CTRL, 0x00040100, "decided records kept");
    expect_write(G_SPILL_BASE_LO, 0x00080000, OKAY, "freed base");
    expect_write(G_SPILL_CTRL, 0x00080100, OKAY, "freed records");
    drain("decided spills");
  }

  void test_spill_registers() {
    reset(8);
    drain("spill reset");
    expect_read(G_SPILL_BASE_LO, 0, "reset");
    expect_read(G_SPILL_BASE_HI, 0, "reset");
    expect_read(G_SPILL_CTRL, 0x00080100, "reset");
    expect_read(G_SPILL_STATUS, 0, "reset");

    // idle: the area and the record count can be written
    expect_write(G_SPILL_BASE_LO, 0x12345678, OKAY, "idle base");
    expect_read(G_SPILL_BASE_LO, 0x12340000, "idle base");
    expect_write(G_SPILL_BASE_HI, 0x80000001, OKAY, "idle base");
    expect_write(G_SPILL_CTRL, 0x00030200, OKAY, "idle records");
    expect_read(G_SPILL_CTRL, 0x00030200, "idle records");
    expect_write(G_SPILL_CTRL, 0x00050301, OKAY, "enable with new records");
    expect_read(G_SPILL_CTRL, 0x00050301, "enable with new records");

    // enabled: both refused as a whole, HOLD and ENABLE accepted
    expect_write(G_SPILL_BASE_LO, 0xfffe0000, SLVERR, "enabled base");
    expect_write(G_SPILL_BASE_HI, 0x00000000, SLVERR, "enabled base");
    expect_write(G_SPILL_CTRL, 0x00060301, SLVERR, "enabled records");
    expect_write(G_SPILL_CTRL, 0x00010f00, SLVERR, "enabled records with disable");
    expect_read(G_SPILL_BASE_LO, 0x12340000, "enabled base kept");
    expect_read(G_SPILL_BASE_HI, 0x80000001, "enabled base kept");
    expect_read(G_SPILL_CTRL, 0x00050301, "enabled records kept");
    expect_write(G_SPILL_CTRL, 0x00050f01, OKAY, "enabled hold");
    expect_write(G_SPILL_CTRL, 0x00050f00, OKAY, "disable");
    expect_read(G_SPILL_CTRL, 0x00050f00, "disable");

    // a record in use: the same, whichever record it is
    for (int record = 0; record < 8; record++) {
      set_in_use(1u << record);
      expect_write(G_SPILL_BASE_LO, 0x00020000, SLVERR, "in use base");
      expect_write(G_SPILL_BASE_HI, 0x00000002, SLVERR, "in use base");
      expect_write(G_SPILL_CTRL, 0x00010f00, SLVERR, "in use records");
      expect_write(G_SPILL_CTRL, 0x00050100 | ((record + 1) << 8), OKAY, "in use hold");
      expect_write(G_SPILL_CTRL, 0x00050101, OKAY, "in use enable");
      expect_write(G_SPILL_CTRL, 0x00070101, SLVERR, "in use and enabled records");
      expect_write(G_SPILL_CTRL, 0x00050100, OKAY, "in use disable");
    }
    expect_read(G_SPILL_BASE_LO, 0x12340000, "in use base kept");
    expect_read(G_SPILL_BASE_HI, 0x80000001, "in use base kept");
    set_in_use(0xff);
    expect_write(G_SPILL_CTRL, 0x00080101, SLVERR, "all in use");
    set_in_use(0);

    // idle again, and ENABLE = 1 with a new RECORDS in one write
    expect_write(G_SPILL_BASE_LO, 0xfffe0000, OKAY, "idle again");
    expect_write(G_SPILL_CTRL, 0x00010201, OKAY, "enable with new records");
    expect_read(G_SPILL_CTRL, 0x00010201, "enable with new records");
    expect_write(G_SPILL_CTRL, 0x00010200, OKAY, "disable");

    // out of range fields are refused at any time, reserved bits are ignored
    for (int busy = 0; busy < 3; busy++) {
      if (busy == 1) set_in_use(0x20);
      if (busy == 2) expect_write(G_SPILL_CTRL, 0x00010201, OKAY, "enable");
      expect_write(G_SPILL_CTRL, 0x00010000 | busy, SLVERR, "SPILL_HOLD 0");
      expect_write(G_SPILL_CTRL, 0x00000100 | busy, SLVERR, "RECORDS 0");
      expect_write(G_SPILL_CTRL, 0x00090100 | busy, SLVERR, "RECORDS 9");
      expect_write(G_SPILL_CTRL, 0x000f0f00 | busy, SLVERR, "RECORDS 15");
      expect_read(G_SPILL_CTRL, 0x00010200 | (busy == 2), "out of range kept");
      expect_write(G_SPILL_CTRL, 0xfff1f3fe | (busy == 2), OKAY, "reserved bits");
      expect_read(G_SPILL_CTRL, 0x00010300 | (busy == 2), "reserved bits");
      set_in_use(0);
      expect_write(G_SPILL_CTRL, 0x00010200, OKAY, "disable");
    }
    expect_write(G_SPILL_CTRL, 0x00080f00, OKAY, "eight records");
    expect_write(G_SPILL_CTRL, 0x00080101, OKAY, "enable");

    // sys_rid of the spill follows SYS_RID
    for (uint32_t rid : {0x0000abcdu, 0x1234ffffu, 0x00000001u, 0x00000000u}) {
      write(G_SYS_RID, rid);
      if (get_bits(dut_->o_spill_cfg, 0, 16) != (rid & 0xffff)) fail("spill sys_rid does not follow SYS_RID");
    }
    expect_write(G_SPILL_CTRL, 0x00080100, OKAY, "disable");
    drain("spill registers");
  }

  // in_use changes a chosen number of cycles after the write is posted, the write must see the
  // state of its apply cycle
  void spill_race(bool rising, int delay, uint32_t addr, uint32_t data, bool reserved = false) {
    uint32_t& records = reserved ? in_.spill.reserved : in_.spill.in_use;
    records = rising ? 0 : 0x40;
    idle_cycles(2);
    post_write(addr, data);
    int apply = -1;
    for (int i = 0; i < 2000 && !idle(); i++) {
      if (i == delay) records = rising ? 0x40 : 0;
      bool before = dut_->o_axil_bvalid;
      tick();
      if (apply < 0 && !before && dut_->o_axil_bvalid) apply = i;
    }
    drain("spill race");
    bool busy = rising ? delay <= apply : delay > apply;
    if (write_resp_ != (busy ? SLVERR : OKAY)) {
      char text[160];
      snprintf(text, sizeof text, "%s %s %d cycles after the write, applied at %d: answered %u",
               reserved ? "reserved" : "in_use", rising ? "rising" : "falling", delay, apply, write_resp_);
      fail(text);
    }
    records = 0;
    idle_cycles(2);
  }

  void test_spill_races() {
    set_traffic(0, 100, 100);
    write(G_SPILL_CTRL, 0x00080100);
    for (int delay = 0; delay < 10; delay++) {
      for (int rising = 0; rising < 2; rising++) {
        spill_race(rising, delay, G_SPILL_BASE_LO, 0x00020000u * (delay + 1));
        spill_race(rising, delay, G_SPILL_CTRL, 0x00000100 | ((model_.spill_records % 8 + 1) << 16));
        spill_race(rising, delay, G_SPILL_BASE_HI, delay + 1, true);
      }
    }
    write(G_SPILL_CTRL, 0x00080100);
    drain("spill races");
  }

  void test_spill_clears() {
    // the clears reach wdw_spill as one-cycle pulses of bits 1 and 2
    in_.spill.key_ready = true;
    for (uint32_t data : {0x2u, 0x4u, 0x6u, 0x0u, 0x1u, 0xffffffffu, 0xfffffff9u, 0x00ff0001u, 0x0000ff02u}) {
      in_.spill.write_error = in_.spill.integrity = true;
      in_.spill.in_use = 0x81;
      idle_cycles(2);
      expect_read(G_SPILL_STATUS, 0x8107, "before clear");
      size_t before = seen_clear_cycles_;
      expect_write(G_SPILL_STATUS, data, OKAY, "clear");
      size_t pulses = seen_clear_cycles_ - before;
      if (pulses != ((data & 6) ? 1u : 0u)) fail("SPILL_STATUS write gave " + std::to_string(pulses) + " clear cycles");
      expect_read(G_SPILL_STATUS, 0x8101 | (~data & 6), "after clear");
    }

    // no clear from a partial write or a write elsewhere
    in_.spill.write_error = in_.spill.integrity = true;
    size_t before = seen_clear_cycles_;
    write(G_SPILL_STATUS, 0x6, 0x7);
    if (write_resp_ != SLVERR) fail("partial SPILL_STATUS write not answered with SLVERR");
    write(G_SPILL_STATUS, 0x6, 0x1);
    write(G_SPILL_CTRL, 0x00080106);
    write(G_SPILL_BASE_LO, 0x6);
    write(queue_addr(3, Q_IRQ_STATUS), 0x6);
    write(S_CTRL + 0x100, 0x6);
    if (seen_clear_cycles_ != before) fail("SPILL_STATUS clear from another write");
    expect_read(G_SPILL_STATUS, 0x8107, "no clear");
    write(G_SPILL_CTRL, 0x00080100);
    in_.spill = SpillStatus();
    drain("spill clears");
  }

  // back-to-back spill events of several queues, each count through its RAM
  void test_spill_counters() {
    start_stats("spill counters after reset");

    struct Step {
      int kind, queue, gap;
    };
    const Step steps[] = {
        {SPE_SPILL, 5, 0},        {SPE_SPILL, 5, 0},        {SPE_SPILL, 5, 0},
        {SPE_RESTORE, 5, 0},      {SPE_RESTORE, 5, 0},      {SPE_RESTORE_FAIL, 5, 0},
        {SPE_RESTORE_FAIL, 5, 0}, {SPE_SPILL, 0, 0},        {SPE_SPILL, 63, 0},
        {SPE_SPILL, 0, 0},        {SPE_RESTORE, 63, 0},     {SPE_RESTORE_FAIL, 0, 0},
        {SPE_SPILL, 5, 1},        {SPE_RESTORE, 5, 1},      {SPE_SPILL, 5, 2},
        {SPE_RESTORE_FAIL, 63, 1}, {SPE_RESTORE_FAIL, 63, 0}, {SPE_SPILL, 31, 0},
        {SPE_RESTORE, 32, 0},     {SPE_RESTORE_FAIL, 33, 0}};
    counting_ = true;
    for (int round = 0; round < 3; round++) {
      for (const Step& step : steps) {
        StatEvents e;
        e.spill = true;
        e.spill_kind = step.kind;
        e.spill_queue = step.queue;
        events_ = e;
        tick();
        events_ = StatEvents();
        idle_cycles(step.gap);
      }
      idle_cycles(4);
      if (stats_.queue[5][QS_SPILLS] != uint64_t(5 * (round + 1))) fail("spill model miscounted");
      check_counters("spill counters");
    }

    // spill events on top of the other queue events, every cycle
    stat_queue_ = 9;
    traffic_ = true;
    for (int i = 0; i < 200; i++) {
      next_events();
      events_.spill = true;
      tick();
    }
    stop_events();
    check_counters("spill counters under traffic");
    write(S_CTRL, 1);
    wait_clear("spill counters clear");
    stats_ = Stats();
    check_counters("spill counters after clear");
    end_stats("spill counters");
  }

  void random_inputs() {
    for (int q = 0; q < kQueues; q++) {
      QueueState& s = in_.queue[q];
      s.head = rng_();
      s.cpl_tail = rng_();
      s.cpl_write_fail = chance(10);
      s.fetch_fail = chance(10);
      s.busy = chance(30);
    }
    BootStatus& b = in_.boot;
    b.busy = chance(30);
    b.done = chance(40);
    b.dma_error = chance(15);
    b.len_error = chance(15);
    b.param_error = chance(15);
    in_.scrubbing = chance(30);
    in_.sys_ready = chance(50);
    in_.sys_error = chance(15);
    in_.spill.key_ready = chance(70);
    in_.spill.write_error = chance(30);
    in_.spill.integrity = chance(30);
    in_.spill.in_use = chance(50) ? 0 : rng_() & 0xff;
    in_.spill.reserved = chance(50) ? 0 : rng_() & ~in_.spill.in_use & 0xff;
  }

  void test_status() {
    for (int i = 0; i < 200; i++) {
      random_inputs();
      idle_cycles(2);
      read(G_STATUS);
      read(G_BOOT_STATUS);
      int q = rng_() % kQueues;
      read(queue_addr(q, Q_HEAD));
      read(queue_addr(q, Q_CPL_TAIL));
      read(queue_addr(q, Q_ERROR));
      read(queue_addr(q, Q_CTRL));
    }
    drain("status");
  }

  uint32_t random_value(uint32_t addr) {
    static const uint32_t edges[] = {0, 1, 2, 3, 7, 12, 13, 15, 16, 17, 31, 0xfe, 0xff, 0x100,
                                     0xffffff, 0x1000000, 0xffffffff, 0x123400fe};
    if (chance(40)) return edges[rng_() % (sizeof edges / sizeof edges[0])];
    uint32_t v = rng_();
    if ((addr & 0x3f) == Q_CTRL * 4 && addr >= 0x1000 && chance(70)) v &= 0x5;
    if (addr == G_SPILL_CTRL && chance(70)) {
      uint32_t records = chance(50) ? model_.spill_records : 1 + rng_() % 8;
      v = (v & 0xfff0f0ff) | (records << 16) | ((1 + rng_() % 15) << 8);
    }
    return v;
  }

  uint32_t random_addr() {
    static const int hot[] = {0, 1, 2, 62, 63};
    int pick = rng_() % 100;
    if (pick < 55) {
      int q = chance(70) ? hot[rng_() % 5] : int(rng_() % kQueues);
      return queue_addr(q, rng_() % 16);
    }
    if (pick < 85) return kGlobalMapped[rng_() % kGlobalCount];
    if (pick < 92) return (rng_() % 0x40) * 4;
    if (pick < 96) return 0x100 + (rng_() % 0x3c0) * 4;
    return 0x2000 + (rng_() % 0x3800) * 4;
  }

  void test_random(int accesses, bool with_resets) {
    for (int i = 0; i < accesses; i++) {
      if (idle() && chance(5)) {
        random_inputs();
        if (chance(50)) irq_cpl_ = (uint64_t(rng_()) << 32) | rng_();
        if (chance(50)) irq_err_ = (uint64_t(rng_()) << 32) | rng_();
        tick();
        irq_cpl_ = irq_err_ = 0;
        idle_cycles(2);
        check_outputs("random inputs");
      }
      if (chance(60)) {
        uint32_t a = random_addr();
        post_write(a, random_value(a), chance(8) ? rng_() % 16 : 0xf);
      } else {
        post_read(random_addr());
      }
      int steps = rng_() % 6;
      for (int s = 0; s < steps; s++) tick();
      if (with_resets && chance(3)) {
        reset(8 + rng_() % 6);
        first_cycle_access();
      }
      if (chance(10)) drain("random");
    }
    drain("random end");
  }

  // an access presented in the first cycle after reset must be taken at once
  void first_cycle_access() {
    uint32_t a = random_addr();
    post_write(a, random_value(a));
    post_read(kGlobalMapped[rng_() % kGlobalCount]);
    drive_bus();
    dut_->i_rst_n = 1;
    dut_->i_clk = 0;
    dut_->eval();
    if (!dut_->o_axil_awready || !dut_->o_axil_wready || !dut_->o_axil_arready)
      fail("an access in the first cycle after reset was not taken");
    drain("after reset");
  }

  // statistics

  void next_events() {
    StatEvents e;
    e.seg_busy = rng_() % 16;
    int slots[4] = {int(rng_() % 8), int(rng_() % 8), int(rng_() % 8), int(rng_() % 8)};
    for (int i = 0; i < int(rng_() % 5); i++) e.swapped |= 1 << slots[i];
    e.dma_errors = rng_() % 3;
    e.charge = chance(60);
    e.charge_queue = chance(50) ? stat_queue_ : int(rng_() % kQueues);
    e.amount = chance(30) ? 0xffffffffu - rng_() % 16 : rng_() % 0x4000;
    e.record = chance(40);
    e.record_queue = chance(50) ? stat_queue_ : int(rng_() % kQueues);
    e.record_ok = chance(50);
    e.spill = chance(30);
    e.spill_kind = rng_() % 3;
    e.spill_queue = chance(50) ? stat_queue_ : int(rng_() % kQueues);
    events_ = e;
  }

  void stop_events() {
    traffic_ = false;
    events_ = StatEvents();
    tick();
    counting_ = false;
    tick();
  }

  uint64_t read_counter(uint32_t addr) {
    uint64_t low = read(addr);
    uint64_t high = read(addr + 4);
    if (high >> 16) fail("statistics high word has bits above 15");
    return low | (high << 32);
  }

  // a counter read as LO then HI while it moves
  void read_moving(uint32_t addr, const uint64_t& counter) {
    uint64_t before = counter & kStatMask;
    uint64_t got = read_counter(addr);
    uint64_t after = counter & kStatMask;
    if (got < before || got > after) {
      char text[160];
      snprintf(text, sizeof text, "moving counter %x read %llx outside %llx to %llx", addr,
               (unsigned long long)got, (unsigned long long)before, (unsigned long long)after);
      fail(text);
    }
  }

  // presets through the public attributes of tb_csr.vlt, with the bus and the events idle
  void preset_engine(int c, uint64_t value) {
    set_bits(dut_->rootp->wdw_csr__DOT__u_stats__DOT__engine_r, c * 48, 48, value);
    stats_.engine[c] = value;
  }

  void preset_queue(int q, int field, uint64_t value) {
    Vwdw_csr___024root* root = dut_->rootp;
    switch (field) {
      case QS_LANES: root->wdw_csr__DOT__u_stats__DOT__u_lanes__DOT__u_ram__DOT__mem[q] = value; break;
      case QS_JOBS_OK:
      case QS_JOBS_ERROR:
        root->wdw_csr__DOT__u_stats__DOT__u_jobs__DOT__u_ram__DOT__mem[q * 2 + field - 1] = value;
        break;
      case QS_RESTORE_FAILS: root->wdw_csr__DOT__u_stats__DOT__u_fails__DOT__u_ram__DOT__mem[q] = value; break;
      default:
        root->wdw_csr__DOT__u_stats__DOT__u_spills__DOT__u_ram__DOT__mem[q * 2 + field - QS_SPILLS] = value;
        break;
    }
    stats_.queue[q][field] = value;
  }

  void pulse(const StatEvents& e) {
    counting_ = true;
    events_ = e;
    tick();
    events_ = StatEvents();
    idle_cycles(4);
    counting_ = false;
  }

  void wait_clear(const char* where) {
    int polls = 0;
    while (read(S_CTRL) & 2) {
      if (++polls > 300) {
        fail(std::string(where) + ": CLEARING stayed set");
        return;
      }
    }
  }

  void check_counters(const char* where) {
    char text[160];
    for (int c = 0; c < kEngineStats; c++) {
      uint64_t got = read_counter(engine_stat_addr(c));
      if (got != (stats_.engine[c] & kStatMask)) {
        snprintf(text, sizeof text, "%s: engine counter %d is %llx, expected %llx", where, c,
                 (unsigned long long)got, (unsigned long long)stats_.engine[c]);
        fail(text);
      }
    }
    for (int q = 0; q < kQueues; q++) {
      for (int f = 0; f < kQueueStats; f++) {
        uint64_t got = read_counter(queue_stat_addr(q, f));
        if (got != (stats_.queue[q][f] & kStatMask)) {
          snprintf(text, sizeof text, "%s: queue %d counter %d is %llx, expected %llx", where, q, f,
                   (unsigned long long)got, (unsigned long long)stats_.queue[q][f]);
          fail(text);
        }
      }
    }
  }

  void start_stats(const char* where) {
    in_.scrubbing = false;
    stats_free_ = true;
    reset(8);
    wait_clear(where);
    stats_ = Stats();
  }

  void end_stats(const char* where) {
    in_.scrubbing = true;
    drain(where);
    stats_free_ = false;
  }

  void test_stats() {
    start_stats("statistics after reset");
    check_counters("statistics after reset");

    // counting, with repeated charges of one queue to exercise the forwarding
    for (int round = 0; round < 3; round++) {
      stat_queue_ = int(rng_() % kQueues);
      counting_ = traffic_ = true;
      next_events();
      idle_cycles(400 + 300 * round);
      stop_events();
      check_counters("statistics");
    }

    // a counter read as low then high while it moves is one value between the two reads
    stat_queue_ = 7;
    counting_ = traffic_ = true;
    for (int i = 0; i < 60; i++) {
      read_moving(queue_stat_addr(7, 0), stats_.queue[7][0]);
      uint64_t seg = read_counter(engine_stat_addr(i % kEngineStats));
      if (seg > (stats_.engine[i % kEngineStats] & kStatMask)) fail("engine counter ahead of its events");
    }
    stop_events();
    check_counters("statistics after moving reads");

    // holes read as zero, and writes other than CLEAR change nothing
    for (uint32_t a : {0x104u, 0x1fcu, 0x230u, 0x234u, 0x3fcu}) {
      write(a, 0xffffffff);
      if (read(a) != 0) fail("statistics hole reads non-zero");
    }
    for (uint32_t a : {0x418u, 0x41cu, 0xbf8u, 0xbfcu, 0xc00u, 0xc0cu, 0xff8u, 0xffcu}) write(a, 0xffffffff);
    write(S_CTRL, 0xfffffffe);
    check_counters("statistics after other writes");

    // the counters stop while the engine scrubs
    in_.scrubbing = true;
    traffic_ = true;
    idle_cycles(300);
    stop_events();
    in_.scrubbing = false;
    check_counters("statistics during the scrub");

    // clear, with events running through it
    read(queue_stat_addr(7, 0));
    traffic_ = true;
    write(S_CTRL, 1);
    if (!(read(S_CTRL) & 2)) fail("CLEARING not set after the clear write");
    wait_clear("statistics clear");
    if (read(queue_stat_addr(0, 0) + 4) != 0) fail("snapshot not cleared");
    stop_events();
    stats_ = Stats();
    write(S_CTRL, 1);
    wait_clear("statistics clear");
    check_counters("statistics after clear");
    end_stats("statistics");
  }

  // one event across bit 32, between the LO and the HI read
  void check_carry(uint32_t addr, const uint64_t& counter, const StatEvents& event, const char* name) {
    const uint64_t top = uint64_t(1) << 32;
    std::string where = std::string(name) + " at 2^32: ";
    if (read_counter(addr) != top - 1) fail(where + "preset value not read back");
    uint32_t low = read(addr);
    pulse(event);
    uint32_t high = read(addr + 4);
    if (low != 0xffffffffu || high != 0) fail(where + "HI is not the snapshot of the LO read");
    if (counter != top) fail(where + "model missed the event");
    if (read_counter(addr) != top) fail(where + "no carry into HI");
    if (read(engine_stat_addr(5) + 4) != 1 || read(queue_stat_addr(63, 2) + 4) != 1)
      fail(where + "another HI word does not return the snapshot");
  }

  void test_stats_carry() {
    const uint64_t top = uint64_t(1) << 32;
    start_stats("carry after reset");

    // single carries of an engine counter and of each queue counter
    int q = int(rng_() % 63);
    StatEvents busy, charge, ok, error;
    busy.seg_busy = 2;
    charge.charge = true;
    charge.charge_queue = q;
    charge.amount = 1;
    ok.record = error.record = true;
    ok.record_queue = error.record_queue = q;
    ok.record_ok = true;
    preset_engine(1, top - 1);
    check_carry(engine_stat_addr(1), stats_.engine[1], busy, "SEG_BUSY[1]");
    preset_queue(q, 0, top - 1);
    check_carry(queue_stat_addr(q, 0), stats_.queue[q][0], charge, "Q_LANE_CYCLES");
    preset_queue(q, 1, top - 1);
    check_carry(queue_stat_addr(q, 1), stats_.queue[q][1], ok, "Q_JOBS_OK");
    preset_queue(q, 2, top - 1);
    check_carry(queue_stat_addr(q, 2), stats_.queue[q][2], error, "Q_JOBS_ERROR");
    const char* spill_names[] = {"Q_SPILLS", "Q_RESTORES", "Q_RESTORE_FAILS"};
    for (int kind = SPE_SPILL; kind <= SPE_RESTORE_FAIL; kind++) {
      StatEvents spill;
      spill.spill = true;
      spill.spill_kind = kind;
      spill.spill_queue = q;
      int field = spill_stat(kind);
      preset_queue(q, field, top - 1);
      check_carry(queue_stat_addr(q, field), stats_.queue[q][field], spill, spill_names[kind]);
    }
    check_counters("after the single carries");

    // every engine counter and one queue's job counters carry under traffic
    for (int c = 0; c < kEngineStats; c++) preset_engine(c, top - 1 - 40 * c);
    for (int f = QS_JOBS_OK; f < kQueueStats; f++) preset_queue(q, f, top - 12);
    stat_queue_ = q;
    counting_ = traffic_ = true;
    next_events();
    for (int i = 0; i < 60; i++) {
      int f = QS_JOBS_OK + i % (kQueueStats - 1);
      read_moving(engine_stat_addr(i % kEngineStats), stats_.engine[i % kEngineStats]);
      read_moving(queue_stat_addr(q, f), stats_.queue[q][f]);
    }
    stop_events();
    for (int c = 0; c < kEngineStats; c++)
      if (stats_.engine[c] < top) fail("engine counter " + std::to_string(c) + " did not reach 2^32");
    for (int f = QS_JOBS_OK; f < kQueueStats; f++)
      if (stats_.queue[q][f] < top) fail("queue counter " + std::to_string(f) + " did not reach 2^32");
    check_counters("counters past 2^32");

    // the snapshot returns to 0 at reset and at a clear
    read(engine_stat_addr(0));
    if (read(queue_stat_addr(0, 0) + 4) != 1) fail("snapshot of SEG_BUSY[0] is not 1");
    reset(8);
    if (read(engine_stat_addr(0) + 4) != 0) fail("snapshot not 0 after reset");
    wait_clear("carry second reset");
    preset_engine(2, top);
    read(engine_stat_addr(2));
    write(S_CTRL, 1);
    wait_clear("carry clear");
    if (read(engine_stat_addr(2) + 4) != 0) fail("snapshot not 0 after a clear");
    stats_ = Stats();
    check_counters("after the clear");
    end_stats("carry");
  }

  void set_traffic(int wait, int bready, int rready) {
    wait_percent_ = wait;
    bready_percent_ = bready;
    rready_percent_ = rready;
  }

  void run() {
    test_reset_values();
    test_every_register();
    test_unmapped();
    test_irq();
    test_pulses();
    test_idle_registers();
    test_status();
    test_spill_registers();
    test_spill_decided();
    test_spill_races();
    test_spill_clears();
    test_stats();
    test_stats_carry();
    test_spill_counters();
    set_traffic(0, 100, 100);
    test_random(3000, false);
    set_traffic(40, 30, 30);
    test_random(6000, false);
    set_traffic(20, 60, 60);
    test_random(6000, true);
    in_ = Inputs();
    reset(8);
    first_cycle_access();
    test_reset_values();
    printf("csr: %ld writes, %ld reads, %ld cycles\n", writes_done_, reads_done_, cycle_);
  }

 private:
  Vwdw_csr* dut_;
  std::mt19937 rng_;
  Model model_;
  Inputs in_;
  uint64_t irq_cpl_ = 0;
  uint64_t irq_err_ = 0;
  StatEvents events_;
  Stats stats_;
  uint32_t spill_set_ = 0;
  uint32_t apply_in_use_ = 0;
  uint32_t write_resp_ = 0;
  std::deque<uint32_t> seen_clears_;
  size_t seen_clear_cycles_ = 0;
  bool counting_ = false;
  bool traffic_ = false;
  bool stats_free_ = false;
  int stat_queue_ = 0;
  bool cpl_fail_seen_[kQueues];
  long seen_aborts_[kQueues] = {};
  long seen_boot_starts_ = 0;
  std::deque<std::array<uint64_t, 3>> seen_boot_cfg_;

  std::deque<Write> aw_, w_;
  std::deque<uint32_t> ar_;
  std::deque<uint32_t> open_aw_;
  std::deque<Write> open_w_;
  std::deque<Read> open_r_;
  int aw_wait_ = 0, w_wait_ = 0, ar_wait_ = 0;
  bool bready_ = true, rready_ = true;
  int wait_percent_ = 0, bready_percent_ = 100, rready_percent_ = 100;
  bool held_b_ = false, held_r_ = false;
  uint32_t last_bresp_ = 0, last_rdata_ = 0, last_rresp_ = 0, last_read_ = 0;

  bool in_reset_ = false;
  int reset_edges_ = 0;
  long cycle_ = 0;
  long writes_done_ = 0, reads_done_ = 0;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(11);
  bench.run();
  if (!bench.ok()) return 1;
  printf("PASS csr\n");
  return 0;
}
