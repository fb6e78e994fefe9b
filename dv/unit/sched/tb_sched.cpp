#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vwdw_sched.h"
#include "Vwdw_sched___024root.h"
#include "bits.h"
#include "verilated.h"

namespace {

enum Op { OP_MODEXP = 1, OP_RSA_PUB = 2, OP_RSA_SIGN = 3, OP_ECDSA_SIGN = 4, OP_ECDSA_VERIFY = 5,
          OP_ECDH = 6, OP_X25519 = 7, OP_KEY_SETUP = 8, OP_KEY_DELETE = 9, OP_SYS_SETUP = 10 };
enum Status { ST_OK = 0, ST_KEY_OWNER = 4, ST_KEY_INVALID = 5, ST_DMA_READ = 10, ST_DMA_WRITE = 11,
              ST_ABORTED = 12, ST_CONTEXT_INVALID = 13 };
enum KeyType { KT_NONE = 0, KT_MOD = 1, KT_RSA_PUB = 2, KT_RSA_CRT = 3, KT_EC_PRIV = 4 };
enum Check { KCHK_OK = 0, KCHK_OWNER = 1, KCHK_INVALID = 2, KCHK_WAIT = 3 };

const int kQueues = 64;
const int kSlots = 8;
const int kMmLatency[7] = {88, 112, 178, 276, 306, 500, 828};

int cls_segs(int op, int cls) {
  if (op == OP_RSA_SIGN) return 4;
  return cls <= 1 ? 1 : cls <= 3 ? 2 : 4;
}

// a C2048 or C3072 sign runs its halves in two contexts on the two segment pairs
bool split_sign(int op, int cls) { return op == OP_RSA_SIGN && (cls == 4 || cls == 5); }

struct Job {
  int queue = 0;
  int op = OP_MODEXP;
  int cls = 0;
  int key_type = KT_NONE;
  bool key_in_buffer = false;
  int handle = 0;
  uint64_t cookie = 0;
  uint16_t index = 0;
  int work = 1000;
  int load = 50;
  bool dma_error = false;
  int expect = ST_OK;
};

struct Key {
  int owner = -1;
  int type = KT_NONE;
  int cls = 0;
  bool valid = false;
  int uses = 0;
  bool lock = false;
  // marked by a KEY_SETUP or KEY_DELETE check until its job is admitted or the mark released
  bool marked = false;
};

struct Context {
  enum { FREE, RESIDENT, RETIRING } state = FREE;
  Job job;
  int seg_mask = 0;
  int gen = 0;
  bool sys = false;
  int load = 0;
  int remaining = 0;
  bool done = false;
  int status = ST_OK;
  bool running = false;
  // past the issue of its last MM, after which the job ends without the engine
  bool finishing = false;
  bool drained = true;
  int drain_timer = 0;
  int free_timer = 0;
  int out_timer = 0;
  int stop_budget = -1;
  bool error_sent = false;
  long eligible_since = -1;
  bool peer = false;  // q half of a split RSA sign
  bool ran = false;   // ran since its start or restore
};

// spill records as the wdw_spill model keeps them
enum RecState { REC_FREE, REC_SPILL, REC_HELD, REC_RESTORE };

struct Record {
  RecState state = REC_FREE;
  int job = -1;
  uint64_t cookie = 0;
  long held_at = 0;
  std::vector<Context> ctx;
};

// record sizes in bytes by class, as the interface specification gives them for MODEXP
const int kRecordBytes[7] = {9296, 9296, 33872, 33872, 66640, 66640, 99408};

struct Pending {
  int countdown;
  Job job;
};

struct Scenario {
  std::string name;
  long cycles = 200000;
  int slice = 4096;
  int quantum = 65536;
  bool fairness = false;
  bool sys_startup = false;
};

class Bench {
 public:
  explicit Bench(const Scenario& scenario, unsigned seed) : sc_(scenario), rng_(seed) {
    ctx_ = new VerilatedContext;
    dut_ = new Vwdw_sched(ctx_);
    for (auto& q : quota_) q = 4;
    for (auto& w : weight_) w = 1;
    for (auto& r : cpl_room_) r = -1;
  }
  ~Bench() {
    dut_->final();
    delete dut_;
    delete ctx_;
  }

  int rand(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  void fail(const std::string& why) {
    if (failure_.empty()) failure_ = why + " (cycle " + std::to_string(cycle_) + ")";
  }

  // configuration and traffic
  std::deque<Job> ring_[kQueues];
  int weight_[kQueues];
  int quota_[kQueues];
  int tenant_[kQueues] = {};
  bool enable_[kQueues] = {};
  Key keys_[96];
  std::vector<int> abort_at_;
  std::map<int, long> abort_cycle_;
  bool sys_valid_ = false;
  int sys_handles_[5] = {89, 90, 91, 93, 95};
  int sys_sent_ = 0;
  int sys_done_ = 0;

  // results
  std::map<uint64_t, int> completed_;
  std::map<uint64_t, Job> issued_;
  long lane_cycles_[kQueues] = {};
  long cycle_ = 0;
  std::string failure_;
  long max_wait_ = 0;
  int rsa_in_flight_[96] = {};
  long admissions_ = 0;
  std::vector<int> admit_order_;
  std::vector<long> admit_cycle_;
  long preemptions_ = 0;
  long first_run_[kSlots] = {};
  long done_at_[kSlots] = {};

  // completion rings as fetch reports them: records the host leaves room for (-1 without limit),
  // and the cycles a taken record stays in flight
  int cpl_room_[kQueues];
  int cpl_busy_[kQueues] = {};
  // cycles before which the completion writer takes no record
  long cpl_stall_until_ = 0;
  int cpl_buffer_most_ = 0;
  // a ready job left on idle segments, checked in one-segment traffic
  bool idle_start_check_ = false;
  long idle_since_[kSlots] = {};
  // queues whose enable falls for a few cycles at random, and admissions that lost their head
  std::vector<int> flicker_;
  int flicker_off_[kQueues] = {};
  long lost_at_answer_ = 0;
  long lost_at_take_ = 0;
  long reserved_in_flight_ = 0;
  // a key command that ends in the cycle a WAIT is answered, and the head that answer left unheld
  bool stale_hook_ = false;
  bool stale_now_ = false;
  int stale_queue_ = -1;
  long stale_at_ = 0;
  long stale_answers_ = 0;
  long finish_wait_[kSlots] = {};
  long finish_wait_most_ = 0;
  long cpl_count_[kQueues] = {};
  std::map<int, std::vector<uint64_t>> retire_order_;
  std::map<int, std::vector<uint64_t>> cpl_order_;

  // wdw_spill model: SPILL_CTRL and SPILL_STATUS, records, one transfer at a time taking a time
  // proportional to the record size, and faults injected into the next transfers
  bool spill_enable_ = false;
  // the driver has read IN_USE = 0 with ENABLE clear and taken the area back
  bool area_released_ = false;
  // a spill was decided in the last cycle while no record was in use
  bool decided_idle_ = false;
  int spill_hold_ = 1;
  int records_ = 8;
  bool key_ready_ = true;
  bool write_error_ = false;
  Record rec_[8];
  int write_faults_ = 0;
  int read_faults_ = 0;
  int tag_faults_ = 0;
  long spills_ = 0;
  long spill_fails_ = 0;
  long restores_ = 0;
  long restore_fails_ = 0;
  long drops_ = 0;
  long spilled_running_ = 0;
  std::map<uint64_t, int> spill_count_;
  std::map<uint64_t, int> restore_fault_;
  // expiries with a reservation: decided, spill under way, a resident not spillable, records short, other
  long spill_why_[5] = {};
  // residents not spillable: not running their program, queue on credit, not run yet, too few expiries, draining, other
  long why_slot_[6] = {};

  void reset() {
    dut_->i_rst_n = 0;
    dut_->i_clk = 0;
    drive();
    for (int i = 0; i < 4; i++) step();
    dut_->i_rst_n = 1;
  }

  void run(long cycles) {
    for (long i = 0; i < cycles && failure_.empty(); i++) {
      drive();
      dut_->i_clk = 0;
      dut_->eval();
      observe();
      step();
    }
  }

  void dump() {
    auto* r = dut_->rootp;
    std::printf("adm_state %d kind %d queue %d head_valid %016lx took %016lx held %016lx probed %016lx "
                "positive %016lx cand %d/%d\n",
                r->wdw_sched__DOT__adm_state_r, r->wdw_sched__DOT__adm_kind_r, r->wdw_sched__DOT__adm_queue_r,
                (unsigned long)dut_->i_head_valid, (unsigned long)r->wdw_sched__DOT__took_r,
                (unsigned long)r->wdw_sched__DOT__held_r, (unsigned long)r->wdw_sched__DOT__u_admit__DOT__probed_r,
                (unsigned long)r->wdw_sched__DOT__positive, r->wdw_sched__DOT__cand_valid,
                r->wdw_sched__DOT__cand_queue);
    std::printf("bl_state %d committed %016lx kc_busy %d kc_valid %d settle %d\n", r->wdw_sched__DOT__u_keycmd__DOT__u_bankless__DOT__state_r,
                (unsigned long)r->wdw_sched__DOT__u_admit__DOT__committed_r, r->wdw_sched__DOT__kc_busy,
                r->wdw_sched__DOT__u_keycmd__DOT__kc_valid_r, r->wdw_sched__DOT__u_admit__DOT__adm_settle_r);
    for (int s = 0; s < kSlots; s++)
      std::printf("slot %d state %d stub %d done %d load %d rem %d run %d\n", s,
                  r->wdw_sched__DOT__slot_state[s], slot_[s].state, slot_[s].done, slot_[s].load,
                  slot_[s].remaining, (dut_->o_ctx_run >> s) & 1);
    for (int q = 0; q < 8; q++)
      std::printf("queue %d ring %zu outstanding %d\n", q, ring_[q].size(), outstanding_[q]);
    std::printf("completion buffer %d request %d\n", r->wdw_sched__DOT__u_retire__DOT__u_cpl__DOT__count_r,
                r->wdw_sched__DOT__u_retire__DOT__u_cpl__DOT__out_valid_r);
    std::printf("run %02x drain %02x claim %02x ready %02x eligible %02x expiry %d live %02x ctx ready %02x\n",
                r->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__run_r, r->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__drain_r,
                r->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__claim_r, r->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__ready,
                r->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__eligible, r->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__expiry_r,
                r->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__i_live, dut_->i_ctx_ready);
  }

  void deficits() {
    for (int q = 0; q < 4; q++) {
      int64_t d = int64_t(dut_->rootp->wdw_sched__DOT__u_drr__DOT__deficit_r[q] << 24) >> 24;
      std::printf("queue %d deficit %ld lane-cycles %ld\n", q, (long)d, lane_cycles_[q]);
    }
  }

  int slot_state(int s) const { return dut_->rootp->wdw_sched__DOT__slot_state[s]; }
  int segs_of_slot(int s) const { return slot_[s].seg_mask; }

  // SPILL_STATUS.IN_USE as wdw_csr shows it: the records of the model's table and the records the
  // scheduler holds for decided spills
  int spill_in_use() const {
    int in_use = dut_->o_record_reserved;
    for (int r = 0; r < 8; r++)
      if (rec_[r].state != REC_FREE) in_use |= 1 << r;
    return in_use;
  }


  // Segments of the job a queue presents to admission: its oldest spilled job, else its head. A
  // spilled job leaves the queue when its restore is admitted, before the request is taken.
  int waiting_segs(int q) const {
    auto* root = dut_->rootp;
    int restoring = root->wdw_sched__DOT__restore_pending ? int(get_bits(root->wdw_sched__DOT__o_restore_req, 22, 3)) : -1;
    const Record* oldest = nullptr;
    for (int r = 0; r < 8; r++) {
      const Record& rec = rec_[r];
      if (rec.state == REC_HELD && r != restoring && rec.ctx[0].job.queue == q &&
          (!oldest || rec.held_at < oldest->held_at))
        oldest = &rec;
    }
    if (oldest) return cls_segs(oldest->ctx[0].job.op, oldest->ctx[0].job.cls);
    if (!head_seen_[q] || ring_[q].empty()) return 0;
    return cls_segs(ring_[q].front().op, ring_[q].front().cls);
  }

  bool idle() const {
    for (int q = 0; q < kQueues; q++)
      if (!ring_[q].empty() || outstanding_[q]) return false;
    return true;
  }

 private:
  Scenario sc_;
  std::mt19937 rng_;
  VerilatedContext* ctx_;
  Vwdw_sched* dut_;
  Context slot_[kSlots];
  int outstanding_[kQueues] = {};
  int gap_[kQueues] = {};
  std::vector<Pending> desc_pending_;
  bool desc_now_ = false;
  Job desc_job_;
  bool chk_pending_ = false;
  int chk_answer_ = KCHK_OK;
  int cmd_timer_ = -1;
  bool cmd_busy_ = false;
  bool cmd_ready_ = false;
  uint16_t next_index_[kQueues] = {};
  bool cpl_ready_ = false;
  bool dma_err_now_ = false;
  int dma_err_tag_ = 0;
  int head_seen_[kQueues] = {};
  int head_written_[kQueues] = {};
  int weight_written_[kQueues] = {};
  int write_pointer_ = 0;
  bool weights_written_ = false;
  long reserve_free_since_ = -1;
  int shape_miss_ = 0;

 public:
  // queue of the first job of the last spill decision, and spills that ended while their queue
  // held a reservation for a job of another shape
  int decided_queue_ = -1;
  long shape_turns_ = 0;

 private:
  bool refilling_seen_ = false;
  bool first_refill_checked_ = false;
  int xfer_timer_ = -1;
  bool xfer_spill_ = false;
  int xfer_record_ = 0;
  int xfer_status_ = ST_OK;
  bool spill_ready_ = false;
  bool restore_ready_ = false;
  bool spill_done_now_ = false;
  bool restore_done_now_ = false;
  uint32_t done_word_ = 0;
  uint8_t restoring_slots_ = 0;
  std::mt19937 spill_rng_{7};

 public:
  long debt_cycles_[3] = {};

  // per-queue ledger of the fairness window, printed with SCHED_DUMP
  struct Ledger {
    long run = 0, drain = 0, claim = 0, charged = 0, gain = 0, refills = 0, earned = 0;
    long credit_wait = 0, spilled = 0, spills = 0, restores = 0;
    // running lane-cycles on credit, and overdrawn in the reserved set, beside it during a
    // transfer, beside it otherwise and with no reservation
    long kind[5] = {};
    int64_t low = 0, high = 0, start = 0, last = 0;
  };
  bool ledger_on_ = false;
  Ledger ledger_[4];
  int refill_pending_ = 0;
  // turnovers of a reserved set, from the spill decision to the first run of another job there
  long turn_since_ = -1, turn_cells_ = 0, turn_beside_ = 0;
  std::vector<uint64_t> turn_cookies_;
  long turns_ = 0, turn_cycles_ = 0, turn_most_ = 0, turn_lanes_ = 0, turn_lanes_most_ = 0;

  int64_t deficit_of(int q) const {
    return int64_t(dut_->rootp->wdw_sched__DOT__u_drr__DOT__deficit_r[q] << 24) >> 24;
  }

  // bank cells {segment, bank} of a slot's job
  int cells_of(int s) const {
    int cells = 0;
    for (int seg = 0; seg < 4; seg++)
      if ((slot_[s].seg_mask >> seg) & 1) cells |= 1 << (seg * 2 + (s & 1));
    return cells;
  }

  void ledger_start() {
    ledger_on_ = true;
    for (int q = 0; q < 4; q++) {
      ledger_[q] = Ledger();
      ledger_[q].start = ledger_[q].last = ledger_[q].low = ledger_[q].high = deficit_of(q);
    }
  }

  void end_turnover(long beside) {
    long length = cycle_ - turn_since_;
    turns_++;
    turn_cycles_ += length;
    turn_most_ = std::max(turn_most_, length);
    turn_lanes_ += beside;
    turn_lanes_most_ = std::max(turn_lanes_most_, beside);
    turn_since_ = -1;
  }

  void ledger_step() {
    auto* root = dut_->rootp;
    uint64_t positive = root->wdw_sched__DOT__positive;
    bool res = root->wdw_sched__DOT__u_drr__DOT__res_valid_r;
    int res_cells = root->wdw_sched__DOT__u_drr__DOT__res_cells_r;
    int drain = root->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__drain_r;
    int claim = root->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__claim_r;
    for (int s = 0; s < kSlots; s++) {
      const Context& c = slot_[s];
      if (c.state == Context::FREE || c.sys || c.job.queue >= 4) continue;
      Ledger& l = ledger_[c.job.queue];
      int lanes = 16 * __builtin_popcount(c.seg_mask);
      if ((drain >> s) & 1) l.drain += lanes;
      if ((claim >> s) & 1) l.claim += lanes;
      if (!c.running) continue;
      l.run += lanes;
      int kind = ((positive >> c.job.queue) & 1) ? 0 : res && (res_cells & cells_of(s)) ? 1 : !res ? 4
                 : xfer_timer_ >= 0 ? 2 : 3;
      l.kind[kind] += lanes;
    }

    if (turn_since_ < 0 && root->wdw_sched__DOT__swap_now && root->wdw_sched__DOT__u_spill__DOT__decide) {
      turn_since_ = cycle_;
      turn_cells_ = res_cells;
      turn_beside_ = 0;
      turn_cookies_.clear();
      for (int s = 0; s < kSlots; s++)
        if ((root->wdw_sched__DOT__u_spill__DOT__in_set >> s) & 1) turn_cookies_.push_back(slot_[s].job.cookie);
    } else if (turn_since_ >= 0) {
      for (int s = 0; s < kSlots && turn_since_ >= 0; s++) {
        const Context& c = slot_[s];
        if (c.state == Context::FREE || !c.running) continue;
        bool left = std::count(turn_cookies_.begin(), turn_cookies_.end(), c.job.cookie) > 0;
        if ((cells_of(s) & turn_cells_) && !left) end_turnover(turn_beside_);
        else if (!(cells_of(s) & turn_cells_) && !((positive >> c.job.queue) & 1))
          turn_beside_ += 16 * __builtin_popcount(c.seg_mask);
      }
    }

    if (dut_->o_stat_charge_valid && dut_->o_stat_charge_queue < 4)
      ledger_[dut_->o_stat_charge_queue].charged += dut_->o_stat_charge_amount;
    if (root->wdw_sched__DOT__u_drr__DOT__refill_start)
      for (int q = 0; q < 4; q++) ledger_[q].refills++;
    // a refill step is written a cycle after it is seen
    refill_pending_ = 0;
    if (root->wdw_sched__DOT__u_drr__DOT__product_valid_r && root->wdw_sched__DOT__u_drr__DOT__product_group_r == 0)
      refill_pending_ = int(root->wdw_sched__DOT__u_drr__DOT__backlogged_r & 15);
    for (int q = 0; q < 4; q++) ledger_[q].earned += (refill_pending_ >> q) & 1;
    for (int q = 0; q < 4; q++) {
      Ledger& l = ledger_[q];
      int64_t d = deficit_of(q);
      if (d > l.last) l.gain += d - l.last;
      l.last = d;
      l.low = std::min(l.low, d);
      l.high = std::max(l.high, d);
      if (((root->wdw_sched__DOT__waiting & positive) >> q) & 1) l.credit_wait++;
      if ((root->wdw_sched__DOT__spilled >> q) & 1) l.spilled++;
    }
    if (std::getenv("SCHED_WATCH") && root->wdw_sched__DOT__swap_now) watch();
  }

  // one line an expiry while some queue is more than SCHED_WATCH lane-cycles in debt
  void watch() {
    auto* root = dut_->rootp;
    bool deep = false;
    for (int q = 0; q < 4; q++) deep = deep || deficit_of(q) < -std::atol(std::getenv("SCHED_WATCH"));
    if (!deep) return;
    std::printf("%ld D", cycle_);
    for (int q = 0; q < 4; q++) std::printf(" %ld", (long)deficit_of(q));
    std::printf(" spilled %lx res %d:q%d/%02x |", (unsigned long)(root->wdw_sched__DOT__spilled & 15),
                root->wdw_sched__DOT__u_drr__DOT__res_valid_r, root->wdw_sched__DOT__u_drr__DOT__res_queue_r,
                root->wdw_sched__DOT__u_drr__DOT__res_cells_r);
    int run = root->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__run_r;
    int elig = root->wdw_sched__DOT__u_slices__DOT__u_swap__DOT__eligible;
    int able = root->wdw_sched__DOT__u_spill__DOT__spillable;
    for (int s = 0; s < kSlots; s++) {
      const Context& c = slot_[s];
      if (c.state == Context::FREE) continue;
      std::printf(" %d:q%d/c%d/%c%s%s%s", s, c.job.queue, c.job.cls, ((run >> s) & 1) ? 'R' : 'w',
                  ((elig >> s) & 1) ? "e" : "", ((able >> s) & 1) ? "s" : "", ((dut_->o_ctx_hold >> s) & 1) ? "h" : "");
    }
    std::printf(" decide %d\n", root->wdw_sched__DOT__u_spill__DOT__decide);
  }

  // Each queue is charged the lane-cycles its jobs held their segments, and a refill gives a
  // backlogged queue WEIGHT x QUANTUM, spilled jobs or not. A charge reaches the deficit up to
  // 256 cycles late, and a draining and a claiming job hold the same lanes, so the sums may differ
  // by twice the ring for 256 cycles at each end of the window.
  void ledger_check() {
    for (int q = 0; q < 4; q++) {
      const Ledger& l = ledger_[q];
      long held = l.run + l.drain + l.claim;
      if (std::labs(l.charged - held) > 2 * 2 * 64 * 256)
        fail("queue " + std::to_string(q) + " charged " + std::to_string(l.charged) + " lane-cycles for " +
             std::to_string(held) + " held");
      if (l.gain != (l.earned - ((refill_pending_ >> q) & 1)) * weight_[q] * sc_.quantum)
        fail("queue " + std::to_string(q) + " gained " + std::to_string(l.gain) + " in " + std::to_string(l.earned) +
             " refills");
    }
  }

  void ledger_print() const {
    std::printf("queue       run    drain    claim   charged refills earned      gain     lost   d-start     d-end"
                "     d-low    d-high credit-wait spilled spills restores\n");
    for (int q = 0; q < 4; q++) {
      const Ledger& l = ledger_[q];
      long lost = l.gain - l.charged - long(l.last - l.start);
      std::printf("%5d %9ld %8ld %8ld %9ld %7ld %6ld %9ld %8ld %9ld %9ld %9ld %9ld %11ld %7ld %6ld %8ld\n", q, l.run,
                  l.drain, l.claim, l.charged, l.refills, l.earned, l.gain, lost, (long)l.start, (long)l.last,
                  (long)l.low, (long)l.high, l.credit_wait, l.spilled, l.spills, l.restores);
    }
    std::printf("queue    credit  reserved  transfer    beside      none\n");
    for (int q = 0; q < 4; q++)
      std::printf("%5d %9ld %9ld %9ld %9ld %9ld\n", q, ledger_[q].kind[0], ledger_[q].kind[1], ledger_[q].kind[2],
                  ledger_[q].kind[3], ledger_[q].kind[4]);
    if (turns_)
      std::printf("turnovers %ld, decision to first run mean %ld most %ld cycles, overdrawn lane-cycles beside "
                  "mean %ld most %ld\n",
                  turns_, turn_cycles_ / turns_, turn_most_, turn_lanes_ / turns_, turn_lanes_most_);
  }

 private:
  bool res_valid_seen_ = false;

 public:
  long reservations_ = 0;

 private:
  int reserve_queue_ = -1;

  // fetch offers a head only while its queue's completion ring has an entry left for the record
  // of every job taken from it and of this one
  // The driver writes every weight before it enables a queue. Fetch offers a head once it has
  // written the head's summary, and only while its queue's completion ring has an entry left for
  // the record of every job taken from it and of this one.
  bool queue_enabled(int q) const {
    return enable_[q] && flicker_off_[q] == 0 && weights_written_;
  }

  bool head_valid(int q) const {
    bool room = cpl_room_[q] < 0 || outstanding_[q] < cpl_room_[q];
    return queue_enabled(q) && !ring_[q].empty() && gap_[q] == 0 &&
           outstanding_[q] < quota_[q] && room && head_written_[q] == head_info(q);
  }

  int head_info(int q) const {
    if (ring_[q].empty()) return 0;
    const Job& j = ring_[q].front();
    return (j.op << 15) | (j.cls << 12) | (j.key_type << 8) | (j.key_in_buffer << 7) | j.handle;
  }

  void drive() {
    dut_->i_quantum = sc_.quantum;
    dut_->i_slice = sc_.slice;
    dut_->i_sys_rid = 0x55aa;

    // one weight and one head summary written a cycle, as wdw_csr and fetch write them
    dut_->i_weight_valid = 0;
    dut_->i_head_write_valid = 0;
    bool weight_sent = false, head_sent = false;
    for (int i = 0; i < kQueues; i++) {
      int q = (write_pointer_ + i) % kQueues;
      if (!weight_sent && cycle_ >= 2 && weight_written_[q] != weight_[q]) {
        dut_->i_weight_valid = 1;
        dut_->i_weight_queue = q;
        dut_->i_weight = weight_[q];
        weight_written_[q] = weight_[q];
        weight_sent = true;
      }
      if (!head_sent && cycle_ >= 2 && head_written_[q] != head_info(q) && !head_valid(q)) {
        int info = head_info(q);
        dut_->i_head_write_valid = 1;
        dut_->i_head_write_queue = q;
        dut_->i_head_write_op = (info >> 15) & 0xf;
        dut_->i_head_write_cls = (info >> 12) & 0x7;
        dut_->i_head_write_key_type = (info >> 8) & 0xf;
        head_written_[q] = info;
        head_sent = true;
      }
    }
    write_pointer_ = (write_pointer_ + 1) % kQueues;
    if (!weights_written_ && !weight_sent && cycle_ >= 2) weights_written_ = true;

    for (int q = 0; q < kQueues; q++) {
      set_bits(dut_->i_queue_enable, q, 1, queue_enabled(q));
      bool hv = head_valid(q);
      set_bits(dut_->i_head_valid, q, 1, hv);
      head_seen_[q] = hv;
    }

    // the summary and queue identity of the queue the scheduler reads
    int read_queue = dut_->o_head_queue;
    dut_->i_head_info = head_info(read_queue);
    dut_->i_head_tenant = tenant_[read_queue];
    dut_->i_head_rid = 0x1000 + read_queue;
    uint64_t abort = 0;
    for (int q : abort_at_) abort |= uint64_t(1) << q;
    dut_->i_queue_abort = abort;
    abort_at_.clear();
    dut_->i_engine_ready = !sc_.sys_startup || sys_done_ == 5;

    dut_->i_desc_valid = desc_now_;
    if (desc_now_) {
      dut_->i_desc_flags = 0;
      dut_->i_desc_exp_bits = 0;
      dut_->i_desc_in_addr = desc_job_.cookie << 4;
      dut_->i_desc_out_addr = 0;
      dut_->i_desc_cookie = desc_job_.cookie;
      dut_->i_desc_index = desc_job_.index;
    }

    dut_->i_key_chk_valid = chk_pending_;
    dut_->i_key_chk = chk_answer_;
    stale_now_ = stale_hook_ && chk_pending_ && chk_answer_ == KCHK_WAIT && cmd_timer_ > 0;
    if (stale_now_) cmd_timer_ = 0;
    cmd_ready_ = !cmd_busy_ && rand(0, 3) != 0;
    dut_->i_key_cmd_ready = cmd_ready_;
    dut_->i_key_cmd_done_valid = cmd_timer_ == 0;
    dut_->i_key_cmd_done_status = ST_OK;
    dut_->i_sys_req_valid = sc_.sys_startup && sys_sent_ < 5;
    dut_->i_sys_req_handle = sys_sent_ < 5 ? sys_handles_[sys_sent_] : 0;
    dut_->i_sys_req_cls = (sys_sent_ == 2 || sys_sent_ == 3) ? 1 : 0;

    cpl_ready_ = rand(0, 4) != 0 && cycle_ >= cpl_stall_until_;
    dut_->i_cpl_ready = cpl_ready_;
    uint64_t space = 0;
    for (int q = 0; q < kQueues; q++) {
      if (cpl_busy_[q] > 0) cpl_busy_[q]--;
      if (cpl_busy_[q] == 0 && cpl_room_[q] != 0) space |= uint64_t(1) << q;
    }
    dut_->i_cpl_space = space;

    uint8_t done = 0, drained = 0, ready = 0, last = 0, free = 0, busy = 0;
    uint64_t status = 0;
    for (int s = 0; s < kSlots; s++) {
      const Context& c = slot_[s];
      bool resident = c.state == Context::RESIDENT;
      if (resident && c.done) done |= 1 << s;
      if (c.drained) drained |= 1 << s;
      if (resident && !c.done && c.load == 0) ready |= 1 << s;
      if (resident && c.finishing && !c.done) last |= 1 << s;
      if (c.state == Context::FREE) free |= 1 << s;
      if (resident && (c.load > 0 || c.out_timer > 0)) busy |= 1 << s;
      status |= uint64_t(c.status) << (8 * s);
    }
    dut_->i_ctx_done = done;
    dut_->i_ctx_drained = drained;
    dut_->i_ctx_ready = ready;
    dut_->i_ctx_last = last;
    dut_->i_ctx_free = free;
    dut_->i_ctx_status = status;
    dut_->i_slot_busy = busy;
    dut_->i_dma_err_valid = dma_err_now_;
    dut_->i_dma_err = dma_err_tag_;
    dma_err_now_ = false;
    drive_spill();
  }

  // a held context is parked once it is drained, quiet and neither stopped nor finished
  bool parked(int s) const {
    const Context& c = slot_[s];
    return c.state == Context::RESIDENT && ((dut_->o_ctx_hold >> s) & 1) && !c.done && !c.running &&
           c.drained && c.load == 0 && c.out_timer == 0 && c.stop_budget < 0 && !c.finishing;
  }

  void drive_spill() {
    dut_->i_spill_enable = spill_enable_;
    dut_->i_spill_hold = spill_hold_;
    dut_->i_spill_key_ready = key_ready_;
    dut_->i_spill_write_error = write_error_;
    int free = 0;
    for (int r = 0; r < records_; r++)
      if (rec_[r].state == REC_FREE) free |= 1 << r;
    dut_->i_record_free = free;
    uint8_t parked_bits = 0;
    for (int s = 0; s < kSlots; s++)
      if (parked(s)) parked_bits |= 1 << s;
    dut_->i_ctx_parked = parked_bits;
    uint8_t quiet_bits = 0;
    for (int s = 0; s < kSlots; s++) {
      const Context& c = slot_[s];
      if (c.state == Context::RESIDENT && !c.done && c.stop_budget < 0) quiet_bits |= 1 << s;
    }
    dut_->i_ctx_quiet = quiet_bits;
    bool idle = xfer_timer_ < 0 && !spill_done_now_ && !restore_done_now_;
    // the model draws from its own generator, so the traffic of the other cases is as before
    std::uniform_int_distribution<int> ready(0, 3);
    spill_ready_ = idle && ready(spill_rng_) != 0;
    restore_ready_ = idle && ready(spill_rng_) != 0 && !(dut_->o_spill_req_valid && spill_ready_);
    dut_->i_spill_req_ready = spill_ready_;
    dut_->i_restore_req_ready = restore_ready_;
    dut_->i_spill_done_valid = spill_done_now_;
    dut_->i_restore_done_valid = restore_done_now_;
    dut_->i_spill_done = done_word_;
    dut_->i_restore_done = done_word_;
  }

  int transfer_cycles(const Context& c) const {
    int bytes = split_sign(c.job.op, c.job.cls) ? 72864 : kRecordBytes[c.job.cls];
    return bytes / (__builtin_popcount(c.seg_mask) == 1 ? 8 : 16) + 100;
  }

  void take_spill() {
    uint64_t req = dut_->o_spill_req;
    int job = int(get_bits(req, 51, 4)), r = int(get_bits(req, 48, 3));
    bool split = get_bits(req, 47, 1);
    int slots[2] = {int(get_bits(req, 37, 3)), int(get_bits(req, 44, 3))};
    int masks[2] = {int(get_bits(req, 33, 4)), int(get_bits(req, 40, 4))};
    int queue = int(get_bits(req, 27, 6)), tenant = int(get_bits(req, 19, 8));
    if (r >= records_ || rec_[r].state != REC_FREE) fail("spill into a record in use");
    if (!((dut_->o_record_reserved >> r) & 1)) fail("spill into record " + std::to_string(r) + " not reserved");
    if (area_released_) fail("spill request after IN_USE read 0 with ENABLE clear");
    Record& rec = rec_[r];
    rec = Record();
    rec.state = REC_SPILL;
    rec.job = job;
    for (int i = 0; i < (split ? 2 : 1); i++) {
      const Context& c = slot_[slots[i]];
      if (!parked(slots[i])) fail("spill of slot " + std::to_string(slots[i]) + " that is not parked");
      if (c.seg_mask != masks[i]) fail("spill section with the wrong segments");
      if (c.job.queue != queue || tenant_[queue] != tenant) fail("spill identity");
      if (!c.ran) fail("spill of a job that has not run since its start or restore");
      if (c.job.op == OP_RSA_SIGN && c.peer != (i == 1)) fail("spill sections out of order");
      rec.ctx.push_back(c);
    }
    if (split != split_sign(rec.ctx[0].job.op, rec.ctx[0].job.cls)) fail("spill split flag");
    rec.cookie = rec.ctx[0].job.cookie;
    spill_count_[rec.cookie]++;
    spills_++;
    if (ledger_on_ && queue < 4) ledger_[queue].spills++;
    xfer_spill_ = true;
    xfer_record_ = r;
    xfer_status_ = ST_OK;
    if (write_faults_ > 0) {
      write_faults_--;
      xfer_status_ = ST_DMA_WRITE;
    }
    xfer_timer_ = transfer_cycles(rec.ctx[0]);
    if (std::getenv("SCHED_TRACE"))
      std::printf("%ld spill job %d cookie %lu record %d\n", cycle_, job, (unsigned long)rec.cookie, r);
  }

  void take_restore() {
    uint32_t req = dut_->o_restore_req;
    int job = int(get_bits(req, 25, 4)), r = int(get_bits(req, 22, 3));
    int slots[2] = {int(get_bits(req, 12, 3)), int(get_bits(req, 19, 3))};
    int masks[2] = {int(get_bits(req, 8, 4)), int(get_bits(req, 15, 4))};
    int gens[2] = {int(get_bits(req, 0, 4)), int(get_bits(req, 4, 4))};
    Record& rec = rec_[r];
    if (rec.state != REC_HELD || rec.job != job) {
      fail("restore of a record that holds no spilled job");
      return;
    }
    rec.state = REC_RESTORE;
    for (size_t i = 0; i < rec.ctx.size(); i++) {
      Context& c = slot_[slots[i]];
      if (c.state != Context::FREE) fail("restore into a busy slot " + std::to_string(slots[i]));
      if (__builtin_popcount(masks[i]) != __builtin_popcount(rec.ctx[i].seg_mask))
        fail("restore into a set of another shape");
      c = rec.ctx[i];
      c.seg_mask = masks[i];
      c.gen = gens[i];
      c.running = false;
      c.drained = true;
      c.ran = false;
      c.eligible_since = -1;
      restoring_slots_ |= 1 << slots[i];
    }
    restores_++;
    if (ledger_on_ && rec.ctx[0].job.queue < 4) ledger_[rec.ctx[0].job.queue].restores++;
    xfer_spill_ = false;
    xfer_record_ = r;
    xfer_status_ = ST_OK;
    if (read_faults_ > 0) {
      read_faults_--;
      xfer_status_ = ST_DMA_READ;
    } else if (tag_faults_ > 0) {
      tag_faults_--;
      xfer_status_ = ST_CONTEXT_INVALID;
    }
    if (xfer_status_ != ST_OK) restore_fault_[rec.cookie] = xfer_status_;
    xfer_timer_ = transfer_cycles(rec.ctx[0]);
    if (std::getenv("SCHED_TRACE"))
      std::printf("%ld restore job %d cookie %lu record %d slot %d\n", cycle_, job, (unsigned long)rec.cookie, r,
                  slots[0]);
  }

  void observe_spill(uint8_t run) {
    spill_done_now_ = false;
    restore_done_now_ = false;
    uint8_t hold = dut_->o_ctx_hold;
    if (run & hold) fail("hold and run of one slot together");
    if (run & restoring_slots_) fail("a context runs before its restore has ended");
    if (dut_->o_spill_req_valid && spill_ready_) take_spill();
    if (dut_->o_restore_req_valid && restore_ready_) take_restore();
    if (dut_->o_record_release_valid) {
      Record& rec = rec_[dut_->o_record_release];
      if (rec.state != REC_HELD) fail("release of a record that holds no spilled job");
      const Context& c = rec.ctx[0];
      if (c.job.op == OP_RSA_SIGN) rsa_in_flight_[c.job.handle]--;
      retire_order_[c.job.queue].push_back(c.job.cookie);
      rec = Record();
      drops_++;
    }
    if (xfer_timer_ > 0) {
      xfer_timer_--;
    } else if (xfer_timer_ == 0) {
      xfer_timer_ = -1;
      Record& rec = rec_[xfer_record_];
      if (xfer_spill_) {
        bool ok = xfer_status_ == ST_OK;
        spill_done_now_ = true;
        done_word_ = (rec.job << 4) | (xfer_record_ << 1) | ok;
        if (ok) {
          auto* root = dut_->rootp;
          int queue = rec.ctx[0].job.queue;
          if (root->wdw_sched__DOT__u_drr__DOT__res_valid_r && root->wdw_sched__DOT__u_drr__DOT__res_queue_r == queue &&
              __builtin_popcount(root->wdw_sched__DOT__u_drr__DOT__res_cells_r) !=
                  cls_segs(rec.ctx[0].job.op, rec.ctx[0].job.cls) &&
              waiting_segs(queue) != 0)
            shape_turns_++;
          rec.state = REC_HELD;
          rec.held_at = cycle_;
        } else {
          rec = Record();
          write_error_ = true;
          spill_fails_++;
        }
      } else {
        restore_done_now_ = true;
        done_word_ = (rec.job << 11) | (xfer_record_ << 8) | xfer_status_;
        if (xfer_status_ != ST_OK) restore_fails_++;
        rec = Record();
        restoring_slots_ = 0;
      }
    }
  }

  // a context retired while held was saved by a spill that has ended, unless its restore failed
  bool spilled_out(const Context& c) const {
    for (int r = 0; r < 8; r++)
      if (rec_[r].state == REC_HELD && rec_[r].cookie == c.job.cookie) return true;
    return false;
  }

  void step() {
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    cycle_++;
  }


  void observe() {
    auto* root = dut_->rootp;
    (void)root;
    decided_idle_ = spill_enable_ && root->wdw_sched__DOT__u_spill__DOT__decide && spill_in_use() == 0;
    if (root->wdw_sched__DOT__u_spill__DOT__decide) {
      int in_set = root->wdw_sched__DOT__u_spill__DOT__in_set;
      for (int s = kSlots - 1; s >= 0; s--)
        if ((in_set >> s) & 1) decided_queue_ = slot_[s].job.queue;
    }

    // descriptor delivery
    desc_now_ = false;
    for (auto it = desc_pending_.begin(); it != desc_pending_.end();) {
      if (--it->countdown == 0) {
        desc_now_ = true;
        desc_job_ = it->job;
        it = desc_pending_.erase(it);
      } else {
        ++it;
      }
    }
    for (int q = 0; q < kQueues; q++)
      if (gap_[q] > 0) gap_[q]--;

    // admission
    if (dut_->o_admit_valid) {
      int q = dut_->o_admit_queue;
      if (!head_seen_[q]) fail("admit of queue " + std::to_string(q) + " without a head");
      if (ring_[q].empty()) {
        fail("admit of an empty queue");
      } else {
        Job j = ring_[q].front();
        ring_[q].pop_front();
        if ((j.op == OP_KEY_SETUP || j.op == OP_KEY_DELETE) && j.handle < 96) keys_[j.handle].marked = false;
        j.index = next_index_[q]++;
        issued_[j.cookie] = j;
        outstanding_[q]++;
        gap_[q] = 3;
        desc_pending_.push_back({2, j});
        admissions_++;
        admit_order_.push_back(q);
        admit_cycle_.push_back(cycle_);
        if (std::getenv("SCHED_TRACE"))
          std::printf("%ld admit q%d cookie %lu slot %d\n", cycle_, q, (unsigned long)j.cookie,
                      dut_->rootp->wdw_sched__DOT__adm_slot_r);
      }
    }

    // A head whose WAIT was made stale by a key event is probed again before it is offered for
    // admission or keeps a reservation, so more key events cannot keep a reserved set waiting.
    int check_queue = root->wdw_sched__DOT__adm_queue_r;
    if (chk_pending_ && stale_now_) {
      stale_queue_ = check_queue;
      stale_at_ = cycle_;
      stale_answers_++;
    } else if (chk_pending_ && check_queue == stale_queue_) {
      stale_queue_ = -1;
    }
    if (stale_queue_ >= 0 && cycle_ > stale_at_) {
      if (root->wdw_sched__DOT__adm_state_r == 1 && root->wdw_sched__DOT__adm_kind_r == 0 && check_queue == stale_queue_)
        fail("queue " + std::to_string(stale_queue_) + " offered for admission after a stale WAIT");
      if (cycle_ > stale_at_ + 3 && root->wdw_sched__DOT__u_drr__DOT__res_valid_r &&
          root->wdw_sched__DOT__u_drr__DOT__res_queue_r == stale_queue_)
        fail("queue " + std::to_string(stale_queue_) + " reserves a set after a stale WAIT");
    }

    // key store model
    chk_pending_ = false;
    if (dut_->o_key_chk_valid) {
      uint32_t req = dut_->o_key_chk;
      int tenant = req & 0xff, handle = (req >> 8) & 0x7f, kib = (req >> 15) & 1;
      int op = (req >> 23) & 0xf, cls = (req >> 20) & 7;
      if (op != 0) {
        chk_pending_ = true;
        chk_answer_ = key_check(op, cls, handle, tenant, kib);
      } else if (handle < 96) {
        keys_[handle].marked = false;
      }
    }
    if (dut_->o_key_use_valid) {
      int use = dut_->o_key_use;
      int handle = use & 0x7f;
      bool lock = (use >> 7) & 1, acquire = (use >> 8) & 1;
      Key& k = keys_[handle];
      if (acquire) {
        if (lock && k.lock) fail("blinding-pair lock taken twice on key " + std::to_string(handle));
        k.uses++;
        if (lock) k.lock = true;
      } else {
        if (k.uses == 0) fail("release of an unused key");
        k.uses--;
        if (lock) k.lock = false;
      }
    }
    if (cmd_timer_ == 0) {
      cmd_timer_ = -1;
      cmd_busy_ = false;
    } else if (cmd_timer_ > 0) {
      cmd_timer_--;
    }
    if (dut_->o_key_cmd_valid && cmd_ready_) {
      cmd_busy_ = true;
      cmd_timer_ = rand(3, 40);
    }
    if (dut_->o_sys_req_ready && dut_->i_sys_req_valid) sys_sent_++;
    if (dut_->o_sys_done_valid) {
      if (!dut_->o_sys_done_ok) fail("system setup reported failure");
      sys_done_++;
    }

    // completions
    if (dut_->o_cpl_valid && cpl_ready_) {
      int q = int(get_bits(dut_->o_cpl, 88, 6));
      uint64_t cookie = get_bits(dut_->o_cpl, 8, 64);
      int status = int(get_bits(dut_->o_cpl, 0, 8));
      int index = int(get_bits(dut_->o_cpl, 72, 16));
      auto it = issued_.find(cookie);
      if (it == issued_.end()) {
        fail("completion for an unknown cookie");
      } else {
        if (completed_.count(cookie)) fail("second completion for one job");
        if (it->second.queue != q || it->second.index != index) fail("completion record fields");
        int expect = restore_fault_.count(cookie) ? restore_fault_[cookie] : it->second.expect;
        bool aborted = abort_cycle_.count(q) && status == ST_ABORTED;
        if (status != expect && !aborted)
          fail("job " + std::to_string(cookie) + " status " + std::to_string(status) + " expected " +
               std::to_string(expect));
        completed_[cookie] = status;
        if (cpl_room_[q] == 0 || cpl_busy_[q] > 0) fail("completion taken for a queue without space");
        if (cpl_room_[q] > 0) cpl_room_[q]--;
        cpl_busy_[q] = rand(3, 12);
        cpl_count_[q]++;
        cpl_order_[q].push_back(cookie);
        if (std::getenv("SCHED_TRACE"))
          std::printf("%ld complete q%d cookie %lu status %d\n", cycle_, q, (unsigned long)cookie, status);
        outstanding_[q]--;
      }
    }

    // sequencer contexts
    uint8_t run = dut_->o_ctx_run, stop = dut_->o_ctx_stop, retire = dut_->o_ctx_retire;
    uint8_t hold = dut_->o_ctx_hold;
    observe_spill(run);
    if (dut_->o_job_start_valid) start_context();
    for (int s = 0; s < kSlots; s++) {
      Context& c = slot_[s];
      bool r = (run >> s) & 1, st = (stop >> s) & 1;
      if ((retire >> s) & 1) {
        bool held = (hold >> s) & 1;
        bool out = held && spilled_out(c);
        if (c.state != Context::RESIDENT || (!c.done && !held)) fail("retire of a context that is not done");
        if (c.load > 0 || c.out_timer > 0) fail("retire with transfers outstanding");
        if (c.job.op == OP_RSA_SIGN && !c.sys && !c.peer && !out) rsa_in_flight_[c.job.handle]--;
        if (std::getenv("SCHED_TRACE")) std::printf("%ld retire slot %d cookie %lu\n", cycle_, s, (unsigned long)c.job.cookie);
        if (!c.sys && !c.peer && !out) retire_order_[c.job.queue].push_back(c.job.cookie);
        c.state = Context::RETIRING;
        c.free_timer = rand(4, 40);
        c.running = false;
      }
      if (c.state == Context::RETIRING) {
        if (--c.free_timer <= 0) c.state = Context::FREE;
        continue;
      }
      if (c.state != Context::RESIDENT) {
        if (r) fail("run on an empty slot");
        continue;
      }
      if (r && !c.running) {
        for (int o = 0; o < kSlots; o++) {
          if (o == s || slot_[o].state == Context::FREE) continue;
          if ((slot_[o].seg_mask & c.seg_mask) && (((run >> o) & 1) || !slot_[o].drained))
            fail("run raised on a segment still held by slot " + std::to_string(o));
        }
        if (c.done) fail("run raised on a finished context");
        if (first_run_[s] == 0) first_run_[s] = cycle_;
        c.running = true;
        c.ran = true;
        c.drained = false;
      }
      if (!r && c.running) {
        if (!c.done && !c.finishing) preemptions_++;
        c.running = false;
        c.drain_timer = rand(1, kMmLatency[c.job.cls] + 20);
      }
      if (!c.running && !c.drained && --c.drain_timer <= 0) c.drained = true;
      if (c.load > 0) {
        c.load--;
        if (c.job.dma_error && !c.error_sent && c.load == 3) {
          c.error_sent = true;
          dma_err_now_ = true;
          dma_err_tag_ = 0x80 | (s << 4) | c.gen;
        }
      }
      if (c.out_timer > 0) c.out_timer--;
      if (c.done) continue;
      if (st && c.stop_budget < 0) c.stop_budget = c.running ? rand(1, kMmLatency[c.job.cls]) : 0;
      if (c.stop_budget == 0 && !c.running) {
        c.done = true;
        c.status = ST_ABORTED;
        continue;
      }
      if (c.running && c.remaining <= kMmLatency[c.job.cls] && c.load == 0) c.finishing = true;
      if ((c.running || c.finishing) && c.load == 0) {
        if (c.stop_budget > 0) c.stop_budget--;
        if (--c.remaining <= 0 || c.stop_budget == 0) {
          c.done = true;
          done_at_[s] = cycle_;
          c.status = c.stop_budget == 0 ? ST_ABORTED : ST_OK;
          c.out_timer = c.stop_budget == 0 ? 0 : rand(5, 120);
        }
      }
    }

    // lane-cycle shares and exclusive banks
    int cells = 0;
    for (int s = 0; s < kSlots; s++) {
      const Context& c = slot_[s];
      if (c.state == Context::FREE) continue;
      for (int seg = 0; seg < 4; seg++) {
        if (!((c.seg_mask >> seg) & 1)) continue;
        int cell = seg * 2 + (s & 1);
        if ((cells >> cell) & 1) fail("two contexts share a bank");
        cells |= 1 << cell;
      }
      if (c.running && !c.sys) {
        lane_cycles_[c.job.queue] += 16 * __builtin_popcount(c.seg_mask);
        bool pos = (root->wdw_sched__DOT__positive >> c.job.queue) & 1;
        bool reserved = root->wdw_sched__DOT__u_drr__DOT__res_valid_r &&
                        (root->wdw_sched__DOT__u_drr__DOT__res_cells_r & cells_of(s));
        debt_cycles_[pos ? 0 : reserved ? 1 : 2] += 16 * __builtin_popcount(c.seg_mask);
      }
    }
    if (ledger_on_) ledger_step();

    // the first refill gives every backlogged queue weight times quantum
    bool refilling = root->wdw_sched__DOT__refilling;
    if (refilling_seen_ && !refilling && !first_refill_checked_) {
      first_refill_checked_ = true;
      for (int q = 0; q < kQueues; q++) {
        int64_t d = int64_t(root->wdw_sched__DOT__u_drr__DOT__deficit_r[q] << 24) >> 24;
        int64_t want = enable_[q] && !ring_[q].empty() ? int64_t(weight_[q]) * sc_.quantum : 0;
        if (d != want) fail("first refill gave queue " + std::to_string(q) + " " + std::to_string(d));
      }
    }
    refilling_seen_ = refilling;

    // why expiries with a reservation decide no spill
    if (spill_enable_ && root->wdw_sched__DOT__swap_now && root->wdw_sched__DOT__u_drr__DOT__res_valid_r) {
      auto* sp = root;
      int in_set = sp->wdw_sched__DOT__u_spill__DOT__in_set, able = sp->wdw_sched__DOT__u_spill__DOT__spillable;
      if (sp->wdw_sched__DOT__u_spill__DOT__decide) spill_why_[0]++;
      else if (sp->wdw_sched__DOT__u_spill__DOT__spill_r) spill_why_[1]++;
      else if (in_set & ~able) {
        spill_why_[2]++;
        for (int s = 0; s < kSlots; s++) {
          if (!(((in_set & ~able) >> s) & 1)) continue;
          int q = int((root->wdw_sched__DOT__slot_queue >> (6 * s)) & 63);
          if (slot_state(s) != 3) why_slot_[0]++;
          else if ((root->wdw_sched__DOT__positive >> q) & 1) why_slot_[1]++;
          else if (!((root->wdw_sched__DOT__u_spill__DOT__ran_r >> s) & 1)) why_slot_[2]++;
          else if (root->wdw_sched__DOT__u_spill__DOT__expiries_r[s] < spill_hold_) why_slot_[3]++;
          else if ((root->wdw_sched__DOT__drain >> s) & 1) why_slot_[4]++;
          else why_slot_[5]++;
        }
      }
      else if (!sp->wdw_sched__DOT__u_spill__DOT__records_enough) spill_why_[3]++;
      else spill_why_[4]++;
    }

    // a head that reserved a bank set is admitted soon after the set empties
    bool res_valid = root->wdw_sched__DOT__u_drr__DOT__res_valid_r;
    int res_cells = root->wdw_sched__DOT__u_drr__DOT__res_cells_r;
    int res_queue = root->wdw_sched__DOT__u_drr__DOT__res_queue_r;
    if (res_valid && !res_valid_seen_) reservations_++;
    res_valid_seen_ = res_valid;
    if (res_valid && (root->wdw_sched__DOT__cell_busy & res_cells) == 0) {
      if (reserve_free_since_ < 0 || reserve_queue_ != res_queue) reserve_free_since_ = cycle_;
      reserve_queue_ = res_queue;
      if (cycle_ - reserve_free_since_ > 512) fail("reserved bank set stayed empty for 512 cycles");
    } else {
      reserve_free_since_ = -1;
    }

    // The reserved set has the shape of the job its queue presents, and a spilled job that comes
    // ahead of the head changes that shape. The flags reach the reservation a few cycles late.
    int want = res_valid && !abort_cycle_.count(res_queue) ? waiting_segs(res_queue) : 0;
    if (want > 0 && __builtin_popcount(res_cells) != want) {
      if (++shape_miss_ > 8)
        fail("reservation of queue " + std::to_string(res_queue) + " covers " +
             std::to_string(__builtin_popcount(res_cells)) + " cells for a job of " + std::to_string(want) +
             " segments");
    } else {
      shape_miss_ = 0;
    }

    uint8_t active = run;
    for (int s = 0; s < kSlots; s++) {
      Context& c = slot_[s];
      if (c.state != Context::RESIDENT || c.sys) {
        c.eligible_since = -1;
        continue;
      }
      bool positive = (root->wdw_sched__DOT__positive >> c.job.queue) & 1;
      bool eligible = !c.done && c.load == 0 && !((active >> s) & 1) && !((stop >> s) & 1) && positive &&
                      !((hold >> s) & 1);
      if (!eligible) {
        c.eligible_since = -1;
        continue;
      }
      if (c.eligible_since < 0) c.eligible_since = cycle_;
      long wait = cycle_ - c.eligible_since;
      if (wait > max_wait_) max_wait_ = wait;
      long bound = (cycle_ < 8192 ? 4096 : sc_.slice) + kMmLatency[6] + 40 + 16;
      if (wait > bound) fail("eligible job of slot " + std::to_string(s) + " waited " + std::to_string(wait));
    }

    // A resident ready job whose segments hold no running or draining context starts within
    // a few cycles, eligible or not. With jobs of one segment only, no claim can hold such a
    // segment unseen, which a job of more segments waiting for its other segments would.
    for (int s = 0; s < kSlots && idle_start_check_; s++) {
      const Context& c = slot_[s];
      bool ready = c.state == Context::RESIDENT && !c.done && c.load == 0 && !c.finishing && !c.running &&
                   c.drained && !((stop >> s) & 1) && !((hold >> s) & 1);
      for (int o = 0; o < kSlots && ready; o++) {
        if (o == s || slot_[o].state == Context::FREE || !(slot_[o].seg_mask & c.seg_mask)) continue;
        if (((run >> o) & 1) || !slot_[o].drained) ready = false;
      }
      if (!ready) {
        idle_since_[s] = -1;
        continue;
      }
      if (idle_since_[s] < 0) idle_since_[s] = cycle_;
      if (cycle_ - idle_since_[s] >= 64)
        fail("ready job of slot " + std::to_string(s) + " left 64 cycles on idle segments");
    }

    // finished jobs that could retire but stay in their slots
    uint8_t busy_slots = dut_->i_slot_busy;
    for (int s = 0; s < kSlots; s++) {
      if (slot_state(s) == 5 && !((busy_slots >> s) & 1)) {
        finish_wait_[s]++;
        finish_wait_most_ = std::max(finish_wait_most_, finish_wait_[s]);
      } else {
        finish_wait_[s] = 0;
      }
    }
    cpl_buffer_most_ = std::max(cpl_buffer_most_, int(root->wdw_sched__DOT__u_retire__DOT__u_cpl__DOT__count_r));

    // admissions whose head fell during the key check or in the cycle of the take
    int adm_queue = root->wdw_sched__DOT__adm_queue_r;
    bool head = (dut_->i_head_valid >> adm_queue) & 1;
    if (root->wdw_sched__DOT__adm_state_r == 1 && root->wdw_sched__DOT__adm_kind_r != 2 && !head) lost_at_answer_++;
    if (root->wdw_sched__DOT__u_admit__DOT__take_r && !head) lost_at_take_++;
    // admissions whose bank set another queue reserved while they were checked
    if ((root->wdw_sched__DOT__adm_state_r == 1 || root->wdw_sched__DOT__u_admit__DOT__take_r) &&
        root->wdw_sched__DOT__u_admit__DOT__set_reserved && !root->wdw_sched__DOT__u_admit__DOT__adm_lost_r)
      reserved_in_flight_++;
    for (int q : flicker_) {
      if (flicker_off_[q] > 0) flicker_off_[q]--;
      else if (rand(0, 39) == 0) flicker_off_[q] = rand(1, 4);
    }
  }

  void start_context() {
    uint32_t w[7];
    for (int i = 0; i < 7; i++) w[i] = dut_->o_job_start[i];
    VlWide<7> job;
    for (int i = 0; i < 7; i++) job[i] = w[i];
    int s = int(get_bits(job, 205, 3));
    int gen = int(get_bits(job, 201, 4));
    int mask = int(get_bits(job, 197, 4));
    int queue = int(get_bits(job, 184, 6));
    int op = int(get_bits(job, 190, 4));
    bool sys = get_bits(job, 0, 1);
    Context& c = slot_[s];
    if (c.state != Context::FREE) fail("job start into a busy slot " + std::to_string(s));
    if (uint32_t(((dut_->o_slot_gen >> (4 * s)) & 0xf)) != uint32_t(gen)) fail("slot generation");
    c = Context();
    c.state = Context::RESIDENT;
    c.seg_mask = mask;
    c.gen = gen;
    c.sys = sys;
    if (sys) {
      c.job.cls = int(get_bits(job, 194, 3));
      c.job.op = OP_SYS_SETUP;
      c.remaining = 3000;
      c.load = 20;
      if (op != OP_SYS_SETUP) fail("system job with a tenant operation");
      return;
    }
    uint64_t cookie = get_bits(job, 65, 64) >> 4;
    bool peer = issued_.count(cookie) && started_.count(cookie) &&
                split_sign(issued_[cookie].op, issued_[cookie].cls) && (s & 4) && !half_started_[cookie];
    if (peer) half_started_[cookie] = true;
    if (!issued_.count(cookie) || (started_.count(cookie) && !peer)) {
      fail("job start without an admitted job");
      return;
    }
    if (issued_[cookie].queue != queue) fail("job start with the wrong queue");
    started_[cookie] = true;
    if (std::getenv("SCHED_TRACE")) std::printf("%ld start slot %d cookie %lu\n", cycle_, s, (unsigned long)cookie);
    c.job = issued_[cookie];
    c.remaining = c.job.work;
    c.load = c.job.load;
    c.peer = peer;
    if (split_sign(c.job.op, c.job.cls)) {
      if (mask != ((s & 4) ? 0xc : 0x3)) fail("segments of an RSA sign half");
    } else if (__builtin_popcount(mask) != cls_segs(c.job.op, c.job.cls)) {
      fail("segment count of a job");
    }
    if (c.job.op == OP_RSA_SIGN && !peer) {
      if (rsa_in_flight_[c.job.handle]++) fail("two jobs hold one blinding pair");
    }
    (void)op;
  }

  std::map<uint64_t, bool> started_;
  std::map<uint64_t, bool> half_started_;

  int key_check(int op, int cls, int handle, int tenant, int kib) {
    if (op == OP_ECDSA_VERIFY || ((op == OP_ECDH || op == OP_X25519) && kib)) return KCHK_OK;
    if (handle >= 96) return KCHK_INVALID;
    Key& k = keys_[handle];
    if (k.owner >= 0 && k.owner != tenant && k.owner != 0xff) return KCHK_OWNER;
    if (op == OP_KEY_DELETE || op == OP_KEY_SETUP) {
      if (k.marked) return KCHK_INVALID;
      if (k.uses) return KCHK_WAIT;
      k.marked = true;
      return KCHK_OK;
    }
    if (k.marked) return KCHK_INVALID;
    int type = op == OP_RSA_SIGN ? KT_RSA_CRT : op == OP_RSA_PUB ? KT_RSA_PUB : KT_MOD;
    if (!k.valid || k.type != type || k.cls != cls) return KCHK_INVALID;
    if (k.lock) return KCHK_WAIT;
    return KCHK_OK;
  }

};

uint64_t g_cookie = 1;

Job make_job(int queue, int op, int cls, int handle, int work) {
  Job j;
  j.queue = queue;
  j.op = op;
  j.cls = cls;
  j.handle = handle;
  j.work = work;
  j.cookie = g_cookie++;
  j.load = 30;
  return j;
}

void valid_key(Bench& b, int handle, int tenant, int type, int cls) {
  b.keys_[handle].owner = tenant;
  b.keys_[handle].type = type;
  b.keys_[handle].cls = cls;
  b.keys_[handle].valid = true;
}

bool finish(Bench& b, const char* name, long limit) {
  for (long i = 0; i < limit && b.failure_.empty() && !b.idle(); i += 100) {
    b.run(100);
  }
  if (b.failure_.empty() && !b.idle()) b.fail("jobs still outstanding");
  // every mark and use count is given back once the queues are idle
  for (int h = 0; h < 96 && b.failure_.empty(); h++) {
    if (b.keys_[h].marked) b.fail("key " + std::to_string(h) + " left marked");
    if (b.keys_[h].uses) b.fail("key " + std::to_string(h) + " left with uses");
  }
  if (!b.failure_.empty()) {
    if (std::getenv("SCHED_DUMP")) b.dump();
    std::printf("FAIL %s: %s\n", name, b.failure_.c_str());
    return false;
  }
  std::printf("PASS %s (%ld cycles, %ld admissions, %ld reservations, longest eligible wait %ld)\n", name,
              b.cycle_, b.admissions_, b.reservations_, b.max_wait_);
  return true;
}

// one-segment traffic from a few queues
bool test_basic() {
  Scenario sc;
  Bench b(sc, 1);
  b.reset();
  b.idle_start_check_ = true;
  for (int q = 0; q < 4; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = q + 1;
    valid_key(b, 10 + q, q + 1, KT_MOD, 0);
    for (int i = 0; i < 12; i++) b.ring_[q].push_back(make_job(q, OP_MODEXP, 0, 10 + q, b.rand(2000, 9000)));
  }

  // with every bank free the pointer takes the queues in turn
  b.run(2000);
  for (int i = 0; i < 8 && b.failure_.empty(); i++)
    if (i >= int(b.admit_order_.size()) || b.admit_order_[i] != i % 4) b.fail("admission order");
  return finish(b, "sched_basic", 400000);
}

// one, two and four segment jobs and crt signs mixed
bool test_mixed() {
  Scenario sc;
  sc.slice = 1024;
  Bench b(sc, 2);
  b.reset();
  const int classes[] = {0, 1, 2, 3, 4, 5};
  for (int q = 0; q < 6; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = 7;
    b.weight_[q] = 1 + q % 3;
  }
  for (int c = 0; c < 7; c++) valid_key(b, 1 + c * 3, 7, KT_MOD, c);
  valid_key(b, 40, 7, KT_RSA_CRT, 4);
  for (int i = 0; i < 10; i++) {
    for (int q = 0; q < 6; q++) {
      int cls = classes[b.rand(0, 5)];
      if (q == 5 && i % 2 == 0) {
        b.ring_[q].push_back(make_job(q, OP_RSA_SIGN, 4, 40, b.rand(5000, 20000)));
      } else {
        b.ring_[q].push_back(make_job(q, OP_MODEXP, cls, 1 + cls * 3, b.rand(3000, 25000)));
      }
    }
  }
  return finish(b, "sched_mixed", 3000000);
}

// weights 1:1:2:4 with 256-bit and 2048-bit exponentiations over two million cycles, each share
// within 5% of its weight. With small_queue set, that queue sends 256-bit jobs only.
bool fairness_case(unsigned seed, int small_queue) {
  Scenario sc;
  sc.fairness = true;
  Bench b(sc, seed);
  b.reset();
  // context spill with SPILL_HOLD 1 and eight records, unless SCHED_SPILL=0 asks for the first release
  b.spill_enable_ = !std::getenv("SCHED_SPILL") || std::atoi(std::getenv("SCHED_SPILL")) != 0;
  const int weights[4] = {1, 1, 2, 4};
  valid_key(b, 1, 9, KT_MOD, 0);
  valid_key(b, 10, 9, KT_MOD, 4);
  for (int q = 0; q < 4; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = 9;
    b.weight_[q] = weights[q];
    b.quota_[q] = 8;
  }
  long total = 2000000;
  long start_lanes[4] = {};
  for (long t = 0; t < total + 200000 && b.failure_.empty(); t += 1000) {
    for (int q = 0; q < 4; q++) {
      while (b.ring_[q].size() < 8) {
        bool big = b.rand(0, 1) && q != small_queue;
        b.ring_[q].push_back(make_job(q, OP_MODEXP, big ? 4 : 0, big ? 10 : 1,
                                      big ? b.rand(25000, 35000) : b.rand(7000, 11000)));
      }
    }
    if (t == 0 && std::getenv("SCHED_WATCH")) b.ledger_start();
    if (t == 200000) {
      for (int q = 0; q < 4; q++) start_lanes[q] = b.lane_cycles_[q];
      b.ledger_start();
    }
    if (std::getenv("SCHED_DUMP") && t % 100000 == 0) b.deficits();
    b.run(1000);
  }
  double sum = 0;
  double got[4];
  for (int q = 0; q < 4; q++) {
    got[q] = double(b.lane_cycles_[q] - start_lanes[q]);
    sum += got[q];
  }
  b.ledger_check();
  bool ok = b.failure_.empty();
  std::string detail;
  for (int q = 0; q < 4; q++) {
    double share = got[q] / sum, want = weights[q] / 8.0;
    char text[64];
    std::snprintf(text, sizeof text, " q%d %.4f/%.4f", q, share, want);
    detail += text;
    if (std::abs(share - want) > 0.05 * want) ok = false;
  }
  char name[64];
  std::snprintf(name, sizeof name, "sched_fairness%s seed %u", small_queue >= 0 ? "_small" : "", seed);
  if (std::getenv("SCHED_DUMP")) {
    b.deficits();
    b.ledger_print();
    std::printf("lane-cycles with positive deficit %ld, overdrawn in a reservation %ld, overdrawn otherwise %ld\n",
                b.debt_cycles_[0], b.debt_cycles_[1], b.debt_cycles_[2]);
    std::printf("expiries with a reservation: %ld decided, %ld with a spill under way, %ld with a resident not "
                "spillable, %ld short of records, %ld other\n",
                b.spill_why_[0], b.spill_why_[1], b.spill_why_[2], b.spill_why_[3], b.spill_why_[4]);
    std::printf("residents not spillable: %ld not in SLOT_RUN, %ld on credit, %ld not run, %ld too few expiries, "
                "%ld draining, %ld other\n",
                b.why_slot_[0], b.why_slot_[1], b.why_slot_[2], b.why_slot_[3], b.why_slot_[4], b.why_slot_[5]);
  }
  if (!ok) {
    const std::string why = b.failure_.empty() ? "a share more than 5 percent off its weight," : b.failure_;
    std::printf("FAIL %s: %s%s (%ld spills)\n", name, why.c_str(), detail.c_str(), b.spills_);
    return false;
  }
  std::printf("PASS %s (%s, longest eligible wait %ld, %ld spills)\n", name, detail.c_str(), b.max_wait_, b.spills_);
  return true;
}

bool test_fairness() {
  // seeds 4 and 5 give one weight-1 queue 256-bit jobs only
  auto small = [](unsigned seed) { return seed == 4 || seed == 5 || std::getenv("SCHED_SMALL") ? 0 : -1; };
  if (std::getenv("SCHED_SEED")) {
    unsigned seed = unsigned(std::atoi(std::getenv("SCHED_SEED")));
    return fairness_case(seed, small(seed));
  }
  bool ok = true;
  for (unsigned seed = 1; seed <= 8; seed++) ok = fairness_case(seed, small(seed)) && ok;
  return ok;
}


// Spill traffic: C2048 exponentiations of weight-1 and weight-2 queues against a weight-4 queue,
// so reserved bank sets hold overdrawn jobs that are spilled and restored.
void spill_traffic(Bench& b, int jobs, int sign_queue) {
  const int weights[4] = {1, 1, 2, 4};
  valid_key(b, 10, 9, KT_MOD, 4);
  valid_key(b, 1, 9, KT_MOD, 0);
  valid_key(b, 40, 9, KT_RSA_CRT, 4);
  for (int q = 0; q < 4; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = 9;
    b.weight_[q] = weights[q];
    b.quota_[q] = 4;
    for (int i = 0; i < jobs; i++) {
      if (q == sign_queue && i % 2 == 0) {
        b.ring_[q].push_back(make_job(q, OP_RSA_SIGN, 4, 40, b.rand(15000, 25000)));
      } else {
        bool big = q < 3 || b.rand(0, 1);
        b.ring_[q].push_back(make_job(q, OP_MODEXP, big ? 4 : 0, big ? 10 : 1,
                                      big ? b.rand(25000, 35000) : b.rand(7000, 11000)));
      }
    }
  }
  b.spill_enable_ = true;
}

bool spill_finish(Bench& b, const char* name, long limit) {
  bool ok = finish(b, name, limit);
  for (int r = 0; r < 8 && ok; r++) {
    if (b.rec_[r].state != REC_FREE) {
      std::printf("FAIL %s: record %d left in use\n", name, r);
      ok = false;
    }
  }
  std::printf("%s: %ld spills (%ld failed), %ld restores (%ld failed), %ld spilled jobs aborted\n", name, b.spills_,
              b.spill_fails_, b.restores_, b.restore_fails_, b.drops_);
  return ok;
}

// spills and restores of whole jobs, every result as without them
bool test_spill_basic() {
  Scenario sc;
  Bench b(sc, 21);
  b.reset();
  spill_traffic(b, 12, -1);
  b.run(300000);
  if (b.failure_.empty() && (b.spills_ < 4 || b.restores_ < 4))
    b.fail("only " + std::to_string(b.spills_) + " spills and " + std::to_string(b.restores_) + " restores");
  bool respilled = false;
  for (auto& c : b.spill_count_) respilled |= c.second > 1;
  if (b.failure_.empty() && !respilled) b.fail("no job was spilled twice");
  return spill_finish(b, "sched_spill_basic", 3000000);
}

// the halves of a split RSA sign spill and restore as one job of two sections
bool test_spill_sign() {
  Scenario sc;
  Bench b(sc, 22);
  b.reset();
  spill_traffic(b, 10, 0);
  bool sign = false;
  for (long t = 0; t < 1500000 && b.failure_.empty() && !sign; t += 1000) {
    b.run(1000);
    for (auto& c : b.spill_count_) sign |= b.issued_[c.first].op == OP_RSA_SIGN;
  }
  if (b.failure_.empty() && !sign) b.fail("no RSA sign was spilled");
  return spill_finish(b, "sched_spill_sign", 3000000);
}

// The driver clears ENABLE in the cycle after a spill decision made with no record in use, reads
// SPILL_STATUS every eight cycles until IN_USE is 0, then takes the area back for 20,000 cycles
// before it enables spilling again. The decided spill must show in IN_USE from the cycle after
// the decision, and no spill may be requested while the area is taken back.
bool test_spill_enable_clear() {
  Scenario sc;
  Bench b(sc, 27);
  b.reset();
  spill_traffic(b, 12, -1);
  int windows = 0;
  long released_until = -1;
  bool clearing = false;
  for (long t = 0; t < 2000000 && b.failure_.empty() && windows < 3; t++) {
    b.run(1);
    if (b.decided_idle_) {
      b.spill_enable_ = false;
      clearing = true;
      windows++;
      if (b.spill_in_use() == 0) b.fail("a decided spill is not in IN_USE");
    } else if (clearing && b.cycle_ % 8 == 0 && b.spill_in_use() == 0) {
      clearing = false;
      b.area_released_ = true;
      released_until = b.cycle_ + 20000;
    } else if (b.area_released_ && b.cycle_ >= released_until) {
      b.area_released_ = false;
      b.spill_enable_ = true;
    }
  }
  if (b.failure_.empty() && windows < 3) b.fail("only " + std::to_string(windows) + " decisions with no record in use");
  std::printf("sched_spill_enable_clear: ENABLE cleared after %d decisions\n", windows);
  b.area_released_ = false;
  b.spill_enable_ = true;
  return spill_finish(b, "sched_spill_enable_clear", 3000000);
}

// A write error abandons its spill and the job runs on from its banks. No spill starts until
// WRITE_ERROR is cleared. A read error ends the job with DMA_READ and a tag mismatch with
// CONTEXT_INVALID.
bool test_spill_faults() {
  Scenario sc;
  Bench b(sc, 23);
  b.reset();
  spill_traffic(b, 12, -1);
  b.run(50000);
  b.write_faults_ = 1;
  for (int i = 0; i < 200 && b.failure_.empty() && !b.write_error_; i++) b.run(1000);
  if (b.failure_.empty() && !b.write_error_) b.fail("no spill met the write error");
  long spills = b.spills_;
  b.run(30000);
  if (b.failure_.empty() && b.spills_ != spills) b.fail("a spill started with WRITE_ERROR set");
  b.write_error_ = false;
  b.read_faults_ = 1;
  b.tag_faults_ = 1;
  b.run(300000);
  if (b.failure_.empty() && (b.spill_fails_ != 1 || b.restore_fails_ != 2))
    b.fail(std::to_string(b.spill_fails_) + " failed spills and " + std::to_string(b.restore_fails_) +
           " failed restores");
  return spill_finish(b, "sched_spill_faults", 3000000);
}

// Queue aborts meet a spilled job, which retires ABORTED without a restore and releases its
// record, and jobs whose spill or restore is under way, which stop once the transfer ends.
bool test_spill_abort() {
  Scenario sc;
  Bench b(sc, 24);
  b.reset();
  spill_traffic(b, 12, 1);
  int spilled_aborts = 0, transfer_aborts = 0;
  for (long t = 0; t < 600000 && b.failure_.empty(); t += 100) {
    b.run(100);
    int queue = -1;
    for (int r = 0; r < 8; r++) {
      const Record& rec = b.rec_[r];
      if (rec.state == REC_HELD && spilled_aborts < 2 && !b.abort_cycle_.count(rec.ctx[0].job.queue)) {
        queue = rec.ctx[0].job.queue;
        spilled_aborts++;
      } else if ((rec.state == REC_SPILL || rec.state == REC_RESTORE) && transfer_aborts < 2 &&
                 !b.abort_cycle_.count(rec.ctx[0].job.queue) && queue < 0) {
        queue = rec.ctx[0].job.queue;
        transfer_aborts++;
      }
    }
    if (queue >= 0) {
      b.abort_at_.push_back(queue);
      b.abort_cycle_[queue] = b.cycle_;
    }
  }
  if (b.failure_.empty() && (b.drops_ == 0 || transfer_aborts == 0))
    b.fail(std::to_string(b.drops_) + " spilled jobs aborted, " + std::to_string(transfer_aborts) +
           " aborts during a transfer");
  return spill_finish(b, "sched_spill_abort", 3000000);
}

// A C2048 job is spilled for the reservation of another queue, which then leaves, and its own
// queue gets a C256 head that reserves one cell while the spill runs. When the spill ends, the
// spilled job comes ahead of that head, and the reservation must take its shape.
bool test_spill_shape() {
  Scenario sc;
  Bench b(sc, 28);
  b.reset();
  valid_key(b, 1, 9, KT_MOD, 0);
  valid_key(b, 10, 9, KT_MOD, 4);
  const int weights[3] = {1, 4, 1};
  for (int q = 0; q < 3; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = 9;
    b.weight_[q] = weights[q];
  }
  b.spill_enable_ = true;
  b.ring_[0].push_back(make_job(0, OP_MODEXP, 4, 10, 200000));
  b.ring_[2].push_back(make_job(2, OP_MODEXP, 4, 10, 200000));
  b.run(30000);
  b.ring_[1].push_back(make_job(1, OP_MODEXP, 4, 10, 20000));
  for (long t = 0; t < 200000 && b.failure_.empty() && b.decided_queue_ < 0; t++) b.run(1);
  if (b.failure_.empty() && b.decided_queue_ < 0) b.fail("no spill was decided");
  int queue = b.decided_queue_ < 0 ? 0 : b.decided_queue_;
  b.enable_[1] = false;
  b.ring_[1].clear();
  b.ring_[queue].push_back(make_job(queue, OP_MODEXP, 0, 1, 8000));
  b.run(20000);
  if (b.failure_.empty() && b.shape_turns_ == 0)
    b.fail("no spill ended while its queue held a reservation of another shape");
  b.enable_[1] = true;
  std::printf("sched_spill_shape: queue %d spilled, %ld spills ended under a reservation of another shape\n",
              queue, b.shape_turns_);
  return spill_finish(b, "sched_spill_shape", 3000000);
}

// A spilled job keeps its queue backlogged and is restored while the queue is disabled, and
// while the queue holds its QUOTA.
bool test_spill_disabled(bool quota) {
  Scenario sc;
  Bench b(sc, quota ? 26 : 25);
  b.reset();
  spill_traffic(b, 8, -1);
  if (quota) b.quota_[0] = 1;
  bool seen = false;
  for (long t = 0; t < 1000000 && b.failure_.empty() && !seen; t += 100) {
    b.run(100);
    for (int r = 0; r < 8; r++) seen |= b.rec_[r].state == REC_HELD && b.rec_[r].ctx[0].job.queue == 0;
  }
  if (b.failure_.empty() && !seen) b.fail("the job of queue 0 was never spilled");
  // the host stops queue 0 with jobs in flight, one of them spilled
  if (!quota) {
    b.enable_[0] = false;
    b.ring_[0].clear();
  }
  return spill_finish(b, quota ? "sched_spill_quota" : "sched_spill_disabled", 3000000);
}

bool test_spill_disabled_queue() { return test_spill_disabled(false); }
bool test_spill_quota() { return test_spill_disabled(true); }

// a four-segment queue against saturating one-segment traffic must drain its reservation
bool test_reservation() {
  Scenario sc;
  Bench b(sc, 4);
  b.reset();
  valid_key(b, 1, 3, KT_MOD, 0);
  valid_key(b, 20, 3, KT_RSA_CRT, 4);
  for (int q = 0; q < 4; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = 3;
    b.weight_[q] = q == 3 ? 4 : 1;
    b.quota_[q] = 8;
  }
  for (int i = 0; i < 30; i++)
    for (int q = 0; q < 3; q++) b.ring_[q].push_back(make_job(q, OP_MODEXP, 0, 1, b.rand(8000, 20000)));
  for (int i = 0; i < 3; i++) b.ring_[3].push_back(make_job(3, OP_RSA_SIGN, 4, 20, 15000));
  b.run(150000);
  if (b.failure_.empty() && !b.ring_[3].empty()) b.fail("four-segment head starved behind one-segment traffic");
  return finish(b, "sched_reservation", 2000000);
}

// two queues share one crt key; the second sign waits for the lock
bool test_lock() {
  Scenario sc;
  Bench b(sc, 5);
  b.reset();
  valid_key(b, 30, 4, KT_RSA_CRT, 4);
  for (int q = 0; q < 3; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = 4;
    for (int i = 0; i < 4; i++) b.ring_[q].push_back(make_job(q, OP_RSA_SIGN, 4, 30, b.rand(3000, 6000)));
  }
  return finish(b, "sched_lock", 1000000);
}

// key check failures complete at once, dma errors and an abort stop only their jobs
bool test_errors() {
  Scenario sc;
  Bench b(sc, 6);
  b.reset();
  b.idle_start_check_ = true;
  valid_key(b, 5, 1, KT_MOD, 0);
  valid_key(b, 6, 2, KT_MOD, 0);
  for (int q = 0; q < 4; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = q < 2 ? 1 : 2;
  }
  for (int i = 0; i < 6; i++) {
    Job good = make_job(0, OP_MODEXP, 0, 5, 4000);
    b.ring_[0].push_back(good);
    Job owner = make_job(1, OP_MODEXP, 0, 6, 4000);
    owner.expect = ST_KEY_OWNER;
    b.ring_[1].push_back(owner);
    Job invalid = make_job(1, OP_MODEXP, 1, 5, 4000);
    invalid.expect = ST_KEY_INVALID;
    b.ring_[1].push_back(invalid);
    Job error = make_job(2, OP_MODEXP, 0, 6, 4000);
    error.dma_error = i % 2 == 0;
    error.expect = error.dma_error ? ST_DMA_READ : ST_OK;
    b.ring_[2].push_back(error);
    Job aborted = make_job(3, OP_MODEXP, 0, 6, 60000);
    aborted.expect = ST_ABORTED;
    b.ring_[3].push_back(aborted);
  }
  b.run(20000);
  b.abort_at_.push_back(3);
  b.abort_cycle_[3] = b.cycle_;
  for (int i = 0; i < 60 && b.failure_.empty(); i++) {
    b.run(4000);
    b.abort_at_.push_back(3);
  }
  return finish(b, "sched_errors", 2000000);
}

// bankless key commands, and the start-up system setups
bool test_keys() {
  Scenario sc;
  sc.sys_startup = true;
  Bench b(sc, 7);
  b.reset();
  b.run(20000);
  if (b.sys_done_ != 5) b.fail("system setups did not finish");
  b.enable_[0] = true;
  b.tenant_[0] = 8;
  valid_key(b, 12, 8, KT_MOD, 0);
  for (int i = 0; i < 4; i++) {
    b.ring_[0].push_back(make_job(0, OP_KEY_DELETE, 0, 12, 1));
    Job setup = make_job(0, OP_KEY_SETUP, 0, 14, 1);
    setup.key_type = KT_EC_PRIV;
    b.ring_[0].push_back(setup);
    Job banked = make_job(0, OP_KEY_SETUP, 2, 20, 5000);
    banked.key_type = KT_MOD;
    b.ring_[0].push_back(banked);
    b.ring_[0].push_back(make_job(0, OP_MODEXP, 0, 12, 3000));
  }
  return finish(b, "sched_keys", 1000000);
}

// queues whose completion rings fill and stay full are offered no head once the entries left are
// kept for their jobs, so every finished job retires at once, while another queue keeps
// completing and being admitted
bool test_stuck_ring() {
  Scenario sc;
  Bench b(sc, 8);
  b.reset();
  b.idle_start_check_ = true;
  const int quota[4] = {16, 4, 16, 4};
  const int room[4] = {2, -1, 3, 1};
  for (int q = 0; q < 4; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = q + 1;
    b.quota_[q] = quota[q];
    b.cpl_room_[q] = room[q];
    valid_key(b, 10 + q, q + 1, KT_MOD, 0);
    for (int i = 0; i < 40; i++) b.ring_[q].push_back(make_job(q, OP_MODEXP, 0, 10 + q, b.rand(2000, 4000)));
  }
  b.run(250000);
  int parked = 0;
  for (int s = 0; s < kSlots; s++) parked += b.slot_state(s) != 0;
  if (b.failure_.empty() && parked) b.fail("jobs left in " + std::to_string(parked) + " slots");
  if (b.failure_.empty() && b.finish_wait_most_ > 64)
    b.fail("a finished job waited " + std::to_string(b.finish_wait_most_) + " cycles to retire");
  long admitted = 0;
  for (int q : b.admit_order_) admitted += q == 1;
  if (b.failure_.empty() && (b.cpl_count_[1] != 40 || admitted != 40))
    b.fail("queue 1 held by full rings: " + std::to_string(b.cpl_count_[1]) + " records, " +
           std::to_string(admitted) + " admissions");
  for (int q = 0; q < 4; q++)
    if (b.failure_.empty() && q != 1 && b.cpl_count_[q] != room[q]) b.fail("record written into a full ring");
  for (int q = 0; q < 4; q++) b.cpl_room_[q] = -1;
  bool ok = finish(b, "sched_stuck_ring", 2000000);
  for (int q = 0; q < 4 && ok; q++) {
    if (b.cpl_order_[q] != b.retire_order_[q] || b.cpl_count_[q] != 40) {
      std::printf("FAIL sched_stuck_ring: records of queue %d lost or out of retirement order\n", q);
      ok = false;
    }
  }
  return ok;
}

// A completion writer that takes no record for 40,000 cycles fills the 40 records of the
// completion buffer with the records of key-owner failures and finished jobs. Admissions and
// retirements then wait, and every record leaves intact once the writer runs.
bool test_cpl_full() {
  Scenario sc;
  Bench b(sc, 11);
  b.reset();
  b.cpl_stall_until_ = 40000;
  valid_key(b, 10, 1, KT_MOD, 0);
  for (int q = 0; q < 4; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = q + 1;
    b.quota_[q] = 16;
    for (int i = 0; i < 20; i++) {
      Job job = make_job(q, OP_MODEXP, 0, 10, b.rand(2000, 4000));
      if (q) job.expect = ST_KEY_OWNER;
      b.ring_[q].push_back(job);
    }
  }
  b.run(40000);
  if (b.failure_.empty() && b.cpl_buffer_most_ != 40)
    b.fail("completion buffer held at most " + std::to_string(b.cpl_buffer_most_) + " records");
  return finish(b, "sched_cpl_full", 1000000);
}

// a banked KEY_SETUP that waits for a bank set is checked once, and its probe's mark carries it
// to its admission
bool test_setup_waits() {
  Scenario sc;
  Bench b(sc, 12);
  b.reset();
  b.enable_[0] = true;
  b.tenant_[0] = 2;
  b.enable_[1] = true;
  b.tenant_[1] = 3;
  b.quota_[1] = 8;
  valid_key(b, 11, 3, KT_MOD, 0);
  for (int i = 0; i < 8; i++) b.ring_[1].push_back(make_job(1, OP_MODEXP, 0, 11, 40000));
  b.run(2000);
  int resident = 0;
  for (int s = 0; s < kSlots; s++) resident += b.slot_state(s) != 0;
  if (b.failure_.empty() && resident != kSlots) b.fail("queue 1 holds " + std::to_string(resident) + " slots");
  Job setup = make_job(0, OP_KEY_SETUP, 2, 20, 5000);
  setup.key_type = KT_MOD;
  b.ring_[0].push_back(setup);
  return finish(b, "sched_setup_waits", 1000000);
}

// Heads fall when their queue's enable drops for one to four cycles, at random, which meets
// admissions in their key check and in the cycle of the take. Such an admission is dropped with
// its bank set and acquires nothing, and the mark that a KEY_SETUP or KEY_DELETE check left is
// released.
bool test_dropped_heads() {
  Scenario sc;
  Bench b(sc, 13);
  b.reset();
  for (int q = 0; q < 4; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = q + 1;
    b.quota_[q] = 4;
    valid_key(b, 10 + q, q + 1, KT_MOD, 0);
    // a bankless head earns no credit, so each queue starts with an exponentiation for the
    // check of the first refill
    for (int i = 0; i < 30; i++) {
      int kind = i ? b.rand(0, 3) : 2;
      if (kind == 0) {
        Job setup = make_job(q, OP_KEY_SETUP, 0, 30 + q, b.rand(1000, 3000));
        setup.key_type = KT_MOD;
        b.ring_[q].push_back(setup);
      } else if (kind == 1) {
        Job setup = make_job(q, OP_KEY_SETUP, 0, 40 + q, 1);
        setup.key_type = KT_EC_PRIV;
        b.ring_[q].push_back(setup);
      } else {
        b.ring_[q].push_back(make_job(q, OP_MODEXP, 0, 10 + q, b.rand(1000, 3000)));
      }
    }
  }
  // the first refill is checked with every queue enabled
  b.run(2000);
  for (int q = 0; q < 4; q++) b.flicker_.push_back(q);
  b.run(400000);
  for (int q = 0; q < 4; q++) b.flicker_off_[q] = 0;
  b.flicker_.clear();
  if (b.failure_.empty() && (b.lost_at_answer_ == 0 || b.lost_at_take_ == 0))
    b.fail("heads fell in " + std::to_string(b.lost_at_answer_) + " key-check cycles and " +
           std::to_string(b.lost_at_take_) + " takes");
  bool ok = finish(b, "sched_dropped_heads", 1000000);
  if (ok)
    std::printf("sched_dropped_heads: heads fell in %ld key-check cycles and %ld takes\n", b.lost_at_answer_,
                b.lost_at_take_);
  return ok;
}

// A reservation can land on the bank set of an admission whose key check is in flight, when the
// head that held the last reservation stops being eligible. Jobs of one, two and four segments, a
// small quantum and heads that fall at random bring that about, and the admission must then be
// dropped, which a_reservation_kept checks.
bool test_reserved_in_flight() {
  Scenario sc;
  sc.slice = 256;
  sc.quantum = 256;
  Bench b(sc, 14);
  b.reset();
  for (int q = 0; q < 8; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = q + 1;
    b.weight_[q] = 1 + q % 3;
    b.quota_[q] = 4;
    for (int cls = 0; cls < 6; cls++) valid_key(b, 8 * q + cls, q + 1, KT_MOD, cls);
    for (int i = 0; i < 60; i++) {
      int cls = b.rand(0, 5);
      b.ring_[q].push_back(make_job(q, OP_MODEXP, cls, 8 * q + cls, b.rand(200, 1500)));
    }
  }
  b.run(2000);
  for (int q = 0; q < 8; q++) b.flicker_.push_back(q);
  b.run(300000);
  for (int q = 0; q < 8; q++) b.flicker_off_[q] = 0;
  b.flicker_.clear();
  if (b.failure_.empty() && b.reserved_in_flight_ == 0) b.fail("no reservation met an admission in flight");
  bool ok = finish(b, "sched_reserved_in_flight", 2000000);
  if (ok) std::printf("sched_reserved_in_flight: %ld admissions met a reservation\n", b.reserved_in_flight_);
  return ok;
}

// Key setups of queue 2 keep key commands running while the setup at the head of queue 0 waits
// for the uses of its key by queue 1. A command that ends in the cycle a check of that head is
// answered WAIT makes the answer stale.
bool test_stale_wait() {
  Scenario sc;
  Bench b(sc, 15);
  b.reset();
  b.stale_hook_ = true;
  valid_key(b, 20, 1, KT_MOD, 0);
  for (int q = 0; q < 3; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = 1;
  }
  for (int i = 0; i < 4; i++) b.ring_[1].push_back(make_job(1, OP_MODEXP, 0, 20, 60000));
  for (int i = 0; i < 60; i++) {
    Job setup = make_job(2, OP_KEY_SETUP, 0, 40 + i % 8, b.rand(300, 1500));
    setup.key_type = KT_MOD;
    b.ring_[2].push_back(setup);
  }
  b.run(1000);
  for (int i = 0; i < 2; i++) {
    Job setup = make_job(0, OP_KEY_SETUP, 0, 20, 1000);
    setup.key_type = KT_MOD;
    b.ring_[0].push_back(setup);
  }
  bool ok = finish(b, "sched_stale_wait", 2000000);
  if (ok && b.stale_answers_ == 0) {
    std::printf("FAIL sched_stale_wait: no WAIT answer was made stale\n");
    ok = false;
  }
  if (ok) std::printf("sched_stale_wait: %ld WAIT answers made stale\n", b.stale_answers_);
  return ok;
}

// a lone job keeps its segment through every slice expiry, so its time depends on its program only
bool lone_job(bool spill) {
  Scenario sc;
  sc.slice = 256;
  bool ok = true;
  long runs[2] = {};
  for (int phase = 0; phase < 2 && ok; phase++) {
    Bench b(sc, 9);
    b.reset();
    b.spill_enable_ = spill;
    b.enable_[0] = true;
    b.tenant_[0] = 1;
    b.run(100 + 77 * phase);
    Job job = make_job(0, OP_ECDH, 0, 0, 60000);
    job.key_in_buffer = true;
    b.ring_[0].push_back(job);
    b.run(70000);
    int slot = -1;
    for (int s = 0; s < kSlots; s++)
      if (b.first_run_[s]) slot = s;
    if (b.failure_.empty() && b.preemptions_) b.fail(std::to_string(b.preemptions_) + " preemptions");
    if (b.failure_.empty() && b.spills_) b.fail("a job that runs alone was spilled");
    if (b.failure_.empty() && slot < 0) b.fail("job never ran");
    if (slot >= 0) runs[phase] = b.done_at_[slot] - b.first_run_[slot];
    if (b.failure_.empty() && phase && runs[phase] != runs[0])
      b.fail("job ran " + std::to_string(runs[phase]) + " cycles, " + std::to_string(runs[0]) + " from another phase");
    ok = finish(b, spill ? (phase ? "sched_spill_lone_job_late" : "sched_spill_lone_job")
                         : (phase ? "sched_lone_job_late" : "sched_lone_job"), 200000);
  }
  return ok;
}

bool test_lone_job() { return lone_job(false); }
bool test_spill_lone_job() { return lone_job(true); }

// queues that join while another queue runs on credit are refilled and admitted at once
bool test_late_joiners() {
  Scenario sc;
  Bench b(sc, 10);
  b.reset();
  for (int q = 1; q <= 4; q++) {
    b.enable_[q] = true;
    b.tenant_[q] = q;
    valid_key(b, 10 + q, q, KT_MOD, 0);
  }
  Job big = make_job(1, OP_ECDH, 0, 0, 280000);
  big.key_in_buffer = true;
  b.ring_[1].push_back(big);
  b.run(1000);
  long arrival = b.cycle_;
  for (int q = 2; q <= 4; q++) b.ring_[q].push_back(make_job(q, OP_MODEXP, 0, 10 + q, 20000));
  b.run(2000);
  for (int q = 2; q <= 4 && b.failure_.empty(); q++) {
    long admitted = -1;
    for (size_t i = 0; i < b.admit_order_.size(); i++)
      if (b.admit_order_[i] == q) admitted = b.admit_cycle_[i];
    if (admitted < 0 || admitted - arrival > 300)
      b.fail("queue " + std::to_string(q) + " admitted " +
             (admitted < 0 ? std::string("not yet") : std::to_string(admitted - arrival) + " cycles") +
             " after its arrival");
  }
  int segs = 0;
  for (int s = 0; s < kSlots; s++)
    if (b.slot_state(s) != 0) segs |= b.segs_of_slot(s);
  if (b.failure_.empty() && segs != 0xf) b.fail("late jobs share a segment while another stands idle");
  return finish(b, "sched_late_joiners", 600000);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string only = argc > 1 && argv[argc - 1][0] != '+' ? argv[argc - 1] : "";
  bool ok = true;
  struct {
    const char* name;
    bool (*fn)();
  } tests[] = {{"basic", test_basic},   {"mixed", test_mixed},   {"reservation", test_reservation},
               {"lock", test_lock},     {"errors", test_errors}, {"keys", test_keys},
               {"stuck_ring", test_stuck_ring}, {"fairness", test_fairness}, {"lone_job", test_lone_job},
               {"late_joiners", test_late_joiners}, {"cpl_full", test_cpl_full},
               {"setup_waits", test_setup_waits}, {"dropped_heads", test_dropped_heads},
               {"reserved_in_flight", test_reserved_in_flight}, {"stale_wait", test_stale_wait},
               {"spill_basic", test_spill_basic}, {"spill_sign", test_spill_sign},
               {"spill_faults", test_spill_faults}, {"spill_abort", test_spill_abort},
               {"spill_enable_clear", test_spill_enable_clear},
               {"spill_disabled", test_spill_disabled_queue}, {"spill_quota", test_spill_quota},
               {"spill_lone_job", test_spill_lone_job}, {"spill_shape", test_spill_shape}};
  // A leading '-' runs every case but the one named, and "spill" runs the spill cases.
  bool except = !only.empty() && only[0] == '-';
  for (auto& t : tests) {
    std::string name = t.name;
    bool spill = name.rfind("spill_", 0) == 0;
    bool pick = only.empty() || (except ? only.substr(1) != name : only == name);
    if (only == "spill") pick = spill;
    if (pick) ok = t.fn() && ok;
  }
  return ok ? 0 : 1;
}
