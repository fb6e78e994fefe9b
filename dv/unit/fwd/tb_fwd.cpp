#include <openssl/bn.h>

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "Vwdw_fwd.h"
#include "bits.h"
#include "verilated.h"

namespace {

// class table: channels, segments, slots per lane, operand bytes
struct ClassInfo {
  int h;
  int segs;
  int slots;
  int bytes;
};

constexpr ClassInfo kClasses[7] = {{9, 1, 1, 32},    {13, 1, 1, 48},   {33, 2, 2, 128}, {49, 2, 2, 192},
                                   {65, 4, 2, 256},  {97, 4, 2, 384},  {129, 4, 3, 512}};
constexpr int kBootWords = 70012;
constexpr uint32_t kParamWord = 0x0200000a;

// packed field positions, least significant bit first
constexpr int kBootRid = 0, kBootLen = 16, kBootBase = 48;
constexpr int kLdToBits = 0, kLdComp = 1, kLdKey = 4, kLdCheck = 11, kLdRid = 13, kLdNbytes = 29, kLdAddr = 45,
              kLdLittle = 109, kLdSrc = 110, kLdDst = 112, kLdSegMask = 119, kLdCls = 123, kLdGen = 126,
              kLdSlot = 130;
constexpr int kFwLe = 0, kFwToBits = 1, kFwComp = 2, kFwKey = 5, kFwCls = 12, kFwCheck = 15, kFwLast = 17,
              kFwFirst = 18, kFwData = 19, kFwSlot = 147;
constexpr int kXfSrc = 0, kXfData = 2, kXfHalf = 66, kXfAddr = 68, kXfLane = 79, kXfBank = 83, kXfMask = 84,
              kXfSeg = 88, kXfOp = 90;
constexpr int kReqTag = 0, kReqRid = 8, kReqNbytes = 24, kReqAddr = 40;
constexpr int kRdTag = 0, kRdErr = 8, kRdLast = 9, kRdData = 10;

enum Source { kInput = 0, kEntropy = 1, kRev = 2 };
enum Check { kChkNone = 0, kChkBelow = 1, kChkScalar = 2, kChkResidue = 3 };
enum XferOp { kWrite = 0, kCwrite = 3 };

std::mt19937_64 rng(4096);
uint32_t pick(uint32_t n) { return uint32_t(rng() % n); }
bool chance(uint32_t percent) { return pick(100) < percent; }

std::vector<uint32_t> prime_offsets;

// the 258 primes 2^32 - c with the smallest c
void make_primes() {
  BIGNUM* p = BN_new();
  BN_CTX* ctx = BN_CTX_new();
  for (uint32_t c = 1; prime_offsets.size() < 258; c += 2) {
    BN_set_word(p, (uint64_t(1) << 32) - c);
    if (BN_check_prime(p, ctx, nullptr) == 1) prime_offsets.push_back(c);
  }
  BN_free(p);
  BN_CTX_free(ctx);
}

uint32_t modulus(int prime) { return uint32_t((uint64_t(1) << 32) - prime_offsets[prime]); }

uint32_t bn_mod(const std::vector<uint8_t>& big_endian, uint32_t m) {
  BIGNUM* x = BN_bin2bn(big_endian.data(), int(big_endian.size()), nullptr);
  uint32_t r = uint32_t(BN_mod_word(x, m));
  BN_free(x);
  return r;
}

// round a big-endian value down to a multiple of m, keeping its length
void round_to_multiple(std::vector<uint8_t>& big_endian, uint32_t m) {
  BIGNUM* x = BN_bin2bn(big_endian.data(), int(big_endian.size()), nullptr);
  BN_sub_word(x, BN_mod_word(x, m));
  BN_bn2binpad(x, big_endian.data(), int(big_endian.size()));
  BN_free(x);
}

int cslice_base(int cls, int slot) {
  int base = 0;
  for (int c = 0; c < cls; c++) base += kClasses[c].slots * (2 * kClasses[c].h + 5);
  return base + slot * (2 * kClasses[cls].h + 5);
}

struct Load {
  int id;
  int slot;
  int gen;
  int cls;
  int dst;
  Source src;
  bool little_endian;
  uint64_t addr;
  uint32_t nbytes;
  int check;
  bool to_bits;
  bool killed = false;
  // value, most significant byte first
  std::vector<uint8_t> value;
  std::vector<uint32_t> rev_words;
  std::vector<uint64_t> entropy;
  bool range_fail = false;
  // entropy redraws and the zero-residue check
  bool zero_first = false;
  bool force_residue = false;
  bool redraw_pending = false;
  int draws = 0;
  std::map<std::tuple<int, int, int>, uint64_t> expect_writes;
  int beats_to_rev = 0;
  int copies = 0;
  uint64_t rev_ready_at = 0;
  uint64_t issue_cycle = 0;
  uint64_t done_cycle = 0;
};

struct DmaBeat {
  uint64_t due;
  uint32_t w[4];
  bool last;
  bool err;
  uint8_t tag;
};

class Bench {
 public:
  explicit Bench(bool has_4096) : top(new Vwdw_fwd), has_4096(has_4096) {}

  std::unique_ptr<Vwdw_fwd> top;
  bool has_4096;
  uint64_t cycle = 0;
  std::vector<std::string> failures;

  std::map<uint64_t, uint8_t> memory;
  std::deque<Load> loads;  // issued, not yet retired by the bench
  std::deque<Load> to_issue;
  int next_id = 0;
  uint32_t xfer_ready_percent = 80;
  uint32_t rev_ready_percent = 80;
  uint32_t entropy_percent = 70;
  std::set<uint64_t> error_beats;

  // dma client models
  std::deque<DmaBeat> op_beats;
  std::deque<DmaBeat> boot_beats;
  bool op_req_ready = false;
  bool boot_req_ready = false;

  // reverse converter model
  std::deque<std::tuple<int, int, uint32_t>> rev_stream;  // load id, slot, word
  std::map<int, uint64_t> rev_ready_at;                   // load id -> first cycle its stream is out
  int rev_offer = -1;                                     // index into rev_stream offered this cycle
  int active_id = -1;                                     // load in the pipeline
  std::map<int, uint64_t> done_at;                        // load id -> cycle of its done
  std::deque<std::pair<uint64_t, std::pair<int, bool>>> chk_due;
  int rev_load_index = 0;
  uint64_t entropy_next = 0;
  bool entropy_taken = false;

  // boot checks
  std::deque<std::tuple<int, int, int, uint32_t>> boot_expect;  // seg mask, lane, addr, data
  uint64_t boot_writes = 0;

  void fail(const std::string& why) {
    if (failures.size() < 20) failures.push_back("cycle " + std::to_string(cycle) + ": " + why);
  }

  void tick() {
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();
  }

  void reset() {
    top->i_rst_n = 0;
    for (int i = 0; i < 5; i++) tick();
    top->i_rst_n = 1;
  }

  void set_boot_cfg(uint64_t base, uint32_t len) {
    set_bits(top->i_boot_cfg, kBootBase, 64, base);
    set_bits(top->i_boot_cfg, kBootLen, 32, len);
    set_bits(top->i_boot_cfg, kBootRid, 16, 0x5151);
  }

  // loads

  void prepare(Load& l) {
    const ClassInfo& ci = kClasses[l.cls];
    if (l.src == kInput) {
      std::vector<uint8_t> bytes(l.nbytes);
      for (auto& b : bytes) b = uint8_t(rng());
      if (chance(10)) bytes[0] |= 0x80;
      if (l.little_endian && chance(50)) bytes[l.nbytes - 1] |= 0x80;
      if (l.force_residue && !l.little_endian) round_to_multiple(bytes, zero_channel_modulus(l.cls));
      for (uint32_t i = 0; i < l.nbytes; i++) memory[l.addr + i] = bytes[i];
      l.value = bytes;
      // the top bit of a little-endian operand is cleared, as for an X25519 u-coordinate
      if (l.little_endian) {
        l.value.assign(bytes.rbegin(), bytes.rend());
        l.value[0] &= 0x7f;
      }
      l.beats_to_rev = int(l.nbytes / 16);
    } else if (l.src == kRev) {
      int words = 1 + int(pick(2 * ci.bytes / 4));
      std::vector<uint8_t> bytes;
      for (int i = 0; i < words; i++) {
        uint32_t w = chance(5) ? 0xffffffffu : uint32_t(rng());
        for (int k = 3; k >= 0; k--) bytes.push_back(uint8_t(w >> (8 * k)));
      }
      if (l.force_residue) round_to_multiple(bytes, zero_channel_modulus(l.cls));
      l.value = bytes;
      for (int i = 0; i < words; i++) {
        uint32_t w = (uint32_t(bytes[4 * i]) << 24) | (bytes[4 * i + 1] << 16) | (bytes[4 * i + 2] << 8) | bytes[4 * i + 3];
        l.rev_words.push_back(w);
        rev_stream.push_back({l.id, l.slot, w});
      }
      rev_ready_at[l.id] = l.issue_cycle + l.rev_ready_at;
    }
    if (!l.to_bits) fill_expect(l);
  }

  // a prime of either basis among the class's channels
  uint32_t zero_channel_modulus(int cls) { return modulus(int(pick(2 * kClasses[cls].h))); }

  // true when some channel of the class has a zero residue in either basis
  bool residue_zero(const Load& l) {
    std::vector<uint8_t> v = l.value;
    if (v.empty()) v.push_back(0);
    for (int prime = 0; prime < 2 * kClasses[l.cls].h; prime++)
      if (bn_mod(v, modulus(prime)) == 0) return true;
    return false;
  }

  void fill_expect(Load& l) {
    const ClassInfo& ci = kClasses[l.cls];
    int lanes = 16 * ci.segs;
    int lead = l.slot >> 1;
    for (int e = 0; e < ci.h; e++) {
      int seg = lead + (e % lanes) / 16;
      int lane = e % 16;
      int addr = l.dst * ci.slots + e / lanes;
      l.expect_writes[{seg, lane, addr}] = 0;
    }
  }

  void finish_values(Load& l) {
    // entropy values are known only once the words are taken
    if (l.src == kEntropy) {
      uint32_t words = l.nbytes / 4;
      std::vector<uint32_t> seq;
      for (uint64_t e : l.entropy) {
        if (words - seq.size() >= 2) {
          seq.push_back(uint32_t(e >> 32));
          seq.push_back(uint32_t(e));
        } else {
          seq.push_back(uint32_t(e));
        }
      }
      l.value.clear();
      for (uint32_t w : seq)
        for (int k = 3; k >= 0; k--) l.value.push_back(uint8_t(w >> (8 * k)));
    }
  }

  uint64_t expected_word(const Load& l, int seg, int lane, int addr) {
    const ClassInfo& ci = kClasses[l.cls];
    int lanes = 16 * ci.segs;
    int lead = l.slot >> 1;
    int e = (addr - l.dst * ci.slots) * lanes + (seg - lead) * 16 + lane;
    std::vector<uint8_t> v = l.value;
    if (v.empty()) v.push_back(0);
    uint64_t b1 = bn_mod(v, modulus(2 * e));
    uint64_t b2 = bn_mod(v, modulus(2 * e + 1));
    return (b2 << 32) | b1;
  }

  void drive_ld() {
    bool valid = !to_issue.empty() && to_issue.front().issue_cycle <= cycle;
    if (!top->i_ld_valid && valid && flush_slot >= 0 && cycle + 4 >= flush_cycle &&
        to_issue.front().slot == flush_slot)
      valid = false;
    top->i_ld_valid = valid;
    if (!valid) return;
    const Load& l = to_issue.front();
    set_bits(top->i_ld, kLdToBits, 1, l.to_bits);
    set_bits(top->i_ld, kLdComp, 3, 2);
    set_bits(top->i_ld, kLdKey, 7, 0x11);
    set_bits(top->i_ld, kLdCheck, 2, l.check);
    set_bits(top->i_ld, kLdRid, 16, 0x7000 + l.slot);
    set_bits(top->i_ld, kLdNbytes, 16, l.nbytes);
    set_bits(top->i_ld, kLdAddr, 64, l.addr);
    set_bits(top->i_ld, kLdLittle, 1, l.little_endian);
    set_bits(top->i_ld, kLdSrc, 2, l.src);
    set_bits(top->i_ld, kLdDst, 7, l.dst);
    set_bits(top->i_ld, kLdSegMask, 4, 0);
    set_bits(top->i_ld, kLdCls, 3, l.cls);
    set_bits(top->i_ld, kLdGen, 4, l.gen);
    set_bits(top->i_ld, kLdSlot, 3, l.slot);
  }

  void drive() {
    drive_ld();
    top->i_flush_valid = 0;
    if (flush_slot >= 0 && cycle == flush_cycle) {
      // a retiring slot has no load on offer, so the flush waits for one still stalled
      if (top->i_ld_valid && to_issue.front().slot == flush_slot) {
        flush_cycle++;
      } else {
        top->i_flush_valid = 1;
        top->i_flush_slot = flush_slot;
      }
    }

    // operand and boot reads answer after a few cycles, with gaps
    // the dma buffers at most 16 operand beats ahead of the client
    op_req_ready = chance(70) && op_beats.size() < 16;
    boot_req_ready = chance(70);
    top->i_op_req_ready = op_req_ready;
    top->i_boot_req_ready = boot_req_ready;
    drive_beat(op_beats, top->i_op_valid, top->i_op_data);
    drive_beat(boot_beats, top->i_boot_valid, top->i_boot_data);

    if (entropy_taken) top->i_ent_valid = 0;
    entropy_taken = false;
    if (!top->i_ent_valid && chance(entropy_percent)) {
      entropy_next = rng();
      top->i_ent_valid = 1;
    }
    // a word on offer may change until it is taken
    if (top->i_ent_valid) {
      const Load* l = peek_load();
      if (l && l->src == kEntropy && l->zero_first && l->draws == 0 && !l->redraw_pending) entropy_next = 0;
    }
    top->i_ent_data = entropy_next;

    // the reverse converter offers only the wanted slot's stream, once it is out
    top->eval();
    rev_offer = -1;
    if (top->o_rev_want_valid) {
      for (size_t i = 0; i < rev_stream.size(); i++) {
        if (std::get<1>(rev_stream[i]) != int(top->o_rev_want_slot)) continue;
        if (rev_ready_at[std::get<0>(rev_stream[i])] <= cycle) rev_offer = int(i);
        break;
      }
    }
    top->i_rev_word_valid = rev_offer >= 0;
    if (rev_offer >= 0) {
      auto& w = rev_stream[rev_offer];
      bool last = size_t(rev_offer) + 1 == rev_stream.size() || std::get<0>(rev_stream[rev_offer + 1]) != std::get<0>(w);
      set_bits(top->i_rev_word, 0, 1, last);
      set_bits(top->i_rev_word, 1, 32, std::get<2>(w));
      set_bits(top->i_rev_word, 33, 3, std::get<1>(w));
    }

    top->i_fwd_word_ready = chance(rev_ready_percent);
    top->i_xfer_ready = chance(xfer_ready_percent);

    top->i_chk_valid = 0;
    if (!chk_due.empty() && chk_due.front().first <= cycle) {
      top->i_chk_valid = 1;
      set_bits(top->i_chk, 0, 1, chk_due.front().second.second);
      set_bits(top->i_chk, 1, 7, 0);
      set_bits(top->i_chk, 8, 3, chk_due.front().second.first);
      chk_due.pop_front();
    }
  }

  template <typename W>
  void drive_beat(std::deque<DmaBeat>& q, uint8_t& valid, W& data) {
    valid = !q.empty() && q.front().due <= cycle;
    if (!valid) return;
    const DmaBeat& b = q.front();
    set_bits(data, kRdTag, 8, b.tag);
    set_bits(data, kRdErr, 1, b.err);
    set_bits(data, kRdLast, 1, b.last);
    for (int k = 0; k < 4; k++) set_bits(data, kRdData + 32 * k, 32, b.w[k]);
  }

  template <typename R>
  void accept_request(const R& req, std::deque<DmaBeat>& q) {
    uint64_t addr = get_bits(req, kReqAddr, 64);
    uint32_t nbytes = uint32_t(get_bits(req, kReqNbytes, 16));
    uint8_t tag = uint8_t(get_bits(req, kReqTag, 8));
    if (addr % 16 || nbytes % 16 || nbytes == 0) fail("dma request not in whole beats");
    uint64_t due = cycle + 3 + pick(20);
    if (!q.empty() && q.back().due > due) due = q.back().due;
    for (uint32_t i = 0; i < nbytes / 16; i++) {
      DmaBeat b;
      b.due = due + i;
      uint64_t a = addr + 16ull * i;
      b.err = error_beats.count(a) != 0;
      for (int k = 0; k < 4; k++) {
        uint32_t w = 0;
        for (int j = 0; j < 4; j++) w |= uint32_t(memory[a + 4 * k + j]) << (8 * j);
        b.w[k] = b.err ? 0 : w;
      }
      b.last = (i + 1 == nbytes / 16);
      b.tag = tag;
      q.push_back(b);
    }
  }

  void sample() {
    if (top->i_ld_valid && top->o_ld_ready) {
      Load l = to_issue.front();
      to_issue.pop_front();
      l.issue_cycle = cycle;
      loads.push_back(l);
    }
    if (top->o_op_req_valid && op_req_ready) {
      uint8_t tag = uint8_t(get_bits(top->o_op_req, kReqTag, 8));
      if (!(tag & 0x80)) fail("operand request without a job tag");
      accept_request(top->o_op_req, op_beats);
    }
    if (top->o_boot_req_valid && boot_req_ready) {
      if (get_bits(top->o_boot_req, kReqRid, 16) != 0x5151) fail("boot read without SYS_RID");
      accept_request(top->o_boot_req, boot_beats);
    }
    if (top->i_op_valid && top->o_op_ready) op_beats.pop_front();
    if (top->i_boot_valid && top->o_boot_ready) boot_beats.pop_front();

    if (top->i_ent_valid && top->o_ent_ready) {
      entropy_taken = true;
      Load* l = current_load();
      if (!l || l->src != kEntropy) {
        fail("entropy taken outside an entropy load");
      } else {
        if (l->redraw_pending) start_redraw(*l);
        l->entropy.push_back(entropy_next);
        if (entropy_draw_complete(*l) && !l->to_bits) {
          bool zero = true;
          for (uint64_t e : l->entropy) zero &= e == 0;
          if (zero) l->redraw_pending = true;
        }
      }
    }
    if (top->i_rev_word_valid && top->o_rev_word_ready) {
      Load* l = current_load(std::get<1>(rev_stream[rev_offer]));
      if (!l || l->src != kRev || l->id != std::get<0>(rev_stream[rev_offer])) fail("rev word taken by the wrong load");
      rev_stream.erase(rev_stream.begin() + rev_offer);
    }

    if (top->o_fwd_word_valid && top->i_fwd_word_ready) check_fwd_word();
    if (top->o_xfer_valid && top->i_xfer_ready) check_xfer();
    if (top->o_ld_done_valid) check_done();
    if (top->i_flush_valid) apply_flush(top->i_flush_slot);
  }

  int flush_slot = -1;
  uint64_t flush_cycle = 0;
  int killed_loads = 0;

  // the flushed slot's loads leave the bench's books; nothing of them may appear afterwards
  void apply_flush(int slot) {
    for (auto it = loads.begin(); it != loads.end();) {
      if (it->slot == slot) {
        it = loads.erase(it);
        killed_loads++;
      } else {
        ++it;
      }
    }
    for (auto it = to_issue.begin(); it != to_issue.end();)
      it = (it->slot == slot) ? to_issue.erase(it) : it + 1;
    for (auto it = rev_stream.begin(); it != rev_stream.end();)
      it = (std::get<1>(*it) == slot) ? rev_stream.erase(it) : it + 1;
    for (auto it = chk_due.begin(); it != chk_due.end();)
      it = (it->second.first == slot) ? chk_due.erase(it) : it + 1;
    flush_slot = -1;
  }

  // engine and fabric reset together, checked while held
  void reset_mid_traffic() {
    top->i_rst_n = 0;
    for (int i = 0; i < 4; i++) {
      top->i_ld_valid = 0;
      top->i_op_valid = 0;
      top->i_boot_valid = 0;
      top->i_rev_word_valid = 0;
      top->i_chk_valid = 0;
      top->i_boot_start = 0;
      top->i_clk = 0;
      top->eval();
      if (top->o_ld_ready || top->o_op_ready || top->o_boot_ready || top->o_ent_ready || top->o_rev_word_ready)
        fail("a port is ready in reset");
      top->i_clk = 1;
      top->eval();
      cycle++;
    }
    top->i_rst_n = 1;
    loads.clear();
    to_issue.clear();
    rev_stream.clear();
    chk_due.clear();
    op_beats.clear();
    boot_beats.clear();
    boot_expect.clear();
    entropy_taken = false;
    active_id = -1;
    if (top->o_boot_status != 0 || top->o_xfer_valid || top->o_op_req_valid || top->o_boot_req_valid ||
        top->o_fwd_word_valid || top->o_ld_done_valid)
      fail("state left over after reset");
  }

  // The pipeline runs one load at a time. A rev word starts the oldest open LS_REV load of its
  // slot, and anything else the oldest open load of another source, because LS_REV loads wait
  // aside for their streams.
  // the load current_load() would pick next, without choosing it
  const Load* peek_load() const {
    for (auto& l : loads)
      if (l.id == active_id) return &l;
    for (auto& l : loads)
      if (!l.killed && l.src != kRev) return &l;
    return nullptr;
  }

  Load* current_load(int rev_slot = -1) {
    for (auto& l : loads)
      if (l.id == active_id) return &l;
    active_id = -1;
    for (auto& l : loads) {
      if (l.killed) continue;
      if (rev_slot >= 0 ? (l.src == kRev && l.slot == rev_slot) : l.src != kRev) {
        active_id = l.id;
        return &l;
      }
    }
    return nullptr;
  }

  // copy beats of an entropy or rev load, most significant word first; an entropy operand is
  // padded at the top of its first beat, a short last rev beat is filled with zero words
  std::vector<uint32_t> copy_words(const Load& l) {
    std::vector<uint32_t> seq;
    if (l.src == kRev) {
      seq = l.rev_words;
      while (seq.size() % 4) seq.push_back(0);
      return seq;
    }
    uint32_t words = l.nbytes / 4;
    seq.assign((4 - words % 4) % 4, 0);
    uint32_t got = 0;
    for (uint64_t e : l.entropy) {
      if (words - got >= 2) {
        seq.push_back(uint32_t(e >> 32));
        seq.push_back(uint32_t(e));
        got += 2;
      } else {
        seq.push_back(uint32_t(e));
        got++;
      }
    }
    return seq;
  }

  bool entropy_draw_complete(const Load& l) {
    uint32_t words = l.nbytes / 4;
    return l.entropy.size() == (words + 1) / 2;
  }

  // the previous draw has been written out completely before the first word of the next
  void start_redraw(Load& l) {
    for (auto& kv : l.expect_writes)
      if (!kv.second) {
        fail("entropy redraw before every bank word of the draw was written");
        break;
      }
    if (l.copies != copy_total(l)) fail("entropy redraw before the draw reached rev");
    l.entropy.clear();
    l.copies = 0;
    l.redraw_pending = false;
    l.draws++;
    redraws++;
    fill_expect(l);
  }

  int redraws = 0;

  int copy_total(const Load& l) {
    if (l.src == kInput) return int(l.nbytes / 16);
    if (l.src == kRev) return int((l.rev_words.size() + 3) / 4);
    uint32_t words = l.nbytes / 4;
    return int((words + (4 - words % 4) % 4) / 4);
  }

  void check_fwd_word() {
    Load* l = current_load();
    if (!l) {
      fail("operand copy without a load");
      return;
    }
    if (get_bits(top->o_fwd_word, kFwToBits, 1) != l->to_bits ||
        get_bits(top->o_fwd_word, kFwLe, 1) != l->little_endian)
      fail("operand copy to_bits or little_endian flag");
    if (l->src != kInput) {
      check_copy(*l);
      return;
    }
    int total = int(l->nbytes / 16);
    int index = total - l->beats_to_rev;
    bool first = get_bits(top->o_fwd_word, kFwFirst, 1);
    bool last = get_bits(top->o_fwd_word, kFwLast, 1);
    if (first != (index == 0) || last != (index == total - 1)) fail("operand copy first or last flag");
    if (int(get_bits(top->o_fwd_word, kFwSlot, 3)) != l->slot) fail("operand copy slot");
    if (int(get_bits(top->o_fwd_word, kFwCheck, 2)) != (l->check == kChkResidue ? kChkNone : l->check))
      fail("operand copy check mode");
    if (int(get_bits(top->o_fwd_word, kFwCls, 3)) != l->cls) fail("operand copy class");
    for (int k = 0; k < 16; k++) {
      uint8_t got = uint8_t(get_bits(top->o_fwd_word, kFwData + 8 * (15 - k), 8));
      if (got != l->value[16 * index + k]) {
        fail("operand copy data, load " + std::to_string(l->id) + " beat " + std::to_string(index));
        break;
      }
    }
    l->beats_to_rev--;
    if (l->beats_to_rev == 0 && l->check != kChkNone && l->check != kChkResidue) {
      l->range_fail = chance(30);
      chk_due.push_back({cycle + 1 + pick(25), {l->slot, l->range_fail}});
    }
  }

  void check_copy(Load& l) {
    int index = l.copies++;
    int total = copy_total(l);
    std::vector<uint32_t> seq = copy_words(l);
    bool first = get_bits(top->o_fwd_word, kFwFirst, 1);
    bool last = get_bits(top->o_fwd_word, kFwLast, 1);
    if (first != (index == 0) || last != (index == total - 1)) fail("entropy or rev copy first or last flag");
    if (int(get_bits(top->o_fwd_word, kFwSlot, 3)) != l.slot) fail("entropy or rev copy slot");
    int want_check = (l.src == kEntropy && l.check != kChkResidue) ? l.check : kChkNone;
    if (int(get_bits(top->o_fwd_word, kFwCheck, 2)) != want_check) fail("entropy or rev copy check mode");
    if (seq.size() < size_t(4 * index + 4)) {
      fail("entropy or rev copy ahead of its words");
      return;
    }
    for (int q = 0; q < 4; q++)
      if (uint32_t(get_bits(top->o_fwd_word, kFwData + 32 * (3 - q), 32)) != seq[4 * index + q]) {
        fail("entropy or rev copy data, load " + std::to_string(l.id) + " beat " + std::to_string(index));
        break;
      }
    // a range check that fails sends the entropy load round again
    if (l.src == kEntropy && want_check != kChkNone && index == total - 1) {
      bool fails = chance(40);
      chk_due.push_back({cycle + 1 + pick(25), {l.slot, fails}});
      if (fails) l.redraw_pending = true;
    }
  }

  void check_xfer() {
    int op = int(get_bits(top->o_xfer, kXfOp, 2));
    int seg = int(get_bits(top->o_xfer, kXfSeg, 2));
    int mask = int(get_bits(top->o_xfer, kXfMask, 4));
    int lane = int(get_bits(top->o_xfer, kXfLane, 4));
    int addr = int(get_bits(top->o_xfer, kXfAddr, 11));
    int bank = int(get_bits(top->o_xfer, kXfBank, 1));
    uint64_t data = get_bits(top->o_xfer, kXfData, 64);
    if (get_bits(top->o_xfer, kXfSrc, 2) != 0) fail("transfer source is not fwd");
    if (op == kCwrite) {
      boot_writes++;
      if (boot_expect.empty()) {
        fail("unexpected constant write");
        return;
      }
      auto e = boot_expect.front();
      boot_expect.pop_front();
      if (std::get<0>(e) != mask || std::get<1>(e) != lane || std::get<2>(e) != addr ||
          std::get<3>(e) != uint32_t(data)) {
        char buf[160];
        snprintf(buf, sizeof buf, "constant write %x/%x lane %d/%d addr %d/%d data %08x/%08x", mask,
                 std::get<0>(e), lane, std::get<1>(e), addr, std::get<2>(e), uint32_t(data), std::get<3>(e));
        fail(buf);
      }
      return;
    }
    if (op != kWrite || get_bits(top->o_xfer, kXfHalf, 2) != 3 || mask != (1 << seg)) {
      fail("bank write with a bad op, half enable or segment mask");
      return;
    }
    Load* l = current_load();
    if (!l || l->to_bits) {
      fail("bank write without a converting load");
      return;
    }
    if (bank != (l->slot & 1)) fail("bank write to the wrong bank");
    if (top->i_flush_valid && l->slot == top->i_flush_slot) fail("bank write in the flush cycle of its slot");
    auto it = l->expect_writes.find({seg, lane, addr});
    if (it == l->expect_writes.end()) {
      fail("bank write to seg " + std::to_string(seg) + " lane " + std::to_string(lane) + " addr " +
           std::to_string(addr) + " outside load " + std::to_string(l->id));
      return;
    }
    if (it->second != 0) fail("bank word written twice");
    finish_values(*l);
    uint64_t want = expected_word(*l, seg, lane, addr);
    if (data != want) {
      char buf[160];
      snprintf(buf, sizeof buf, "load %d cls %d src %d le %d: residues %016llx, expected %016llx", l->id, l->cls,
               l->src, l->little_endian, (unsigned long long)data, (unsigned long long)want);
      fail(buf);
    }
    it->second = 1;
  }

  void check_done() {
    int slot = int(get_bits(top->o_ld_done, 8, 3));
    int dst = int(get_bits(top->o_ld_done, 1, 7));
    bool range_fail = get_bits(top->o_ld_done, 0, 1);
    Load* l = current_load();
    if (!l) {
      fail("load done without a load");
      return;
    }
    if (slot != l->slot || dst != l->dst) fail("load done out of order");
    if (l->src != kInput && l->copies != copy_total(*l)) fail("load done before its words reached rev");
    if (l->redraw_pending) fail("entropy load done although it had to be drawn again");
    bool want_fail = false;
    if (l->check == kChkResidue) want_fail = residue_zero(*l);
    else if (l->check != kChkNone && l->src == kInput) want_fail = l->range_fail;
    if (range_fail != want_fail) fail("load " + std::to_string(l->id) + " range result " + std::to_string(range_fail));
    for (auto& kv : l->expect_writes)
      if (!kv.second) {
        fail("load " + std::to_string(l->id) + " done before all bank words were written");
        break;
      }
    if (l->src == kInput && l->beats_to_rev != 0) fail("load done before its operand reached rev");
    l->done_cycle = cycle;
    done_at[l->id] = cycle;
    active_id = -1;
    last_latency = cycle - l->issue_cycle;
    done_count++;
    for (auto it = loads.begin(); it != loads.end(); ++it)
      if (&*it == l) {
        loads.erase(it);
        break;
      }
  }

  uint64_t last_latency = 0;
  int done_count = 0;

  void step() {
    drive();
    top->i_clk = 0;
    top->eval();
    sample();
    top->i_clk = 1;
    top->eval();
    cycle++;
    // busy, done, dma error, len error, param error
    if ((top->o_boot_status & 0x8) && (top->o_boot_status & 0x17)) fail("boot load ended or failed while busy");
  }

  Load make_load(int cls, Source src, bool little_endian, bool longer, bool to_bits) {
    const ClassInfo& ci = kClasses[cls];
    Load l;
    l.id = next_id++;
    l.cls = cls;
    int lead = (ci.segs == 1) ? int(pick(4)) : (ci.segs == 2 ? 2 * int(pick(2)) : 0);
    l.slot = (lead << 1) | int(pick(2));
    l.gen = int(pick(16));
    l.dst = int(pick(256 / ci.slots < 128 ? 256 / ci.slots : 128));
    l.src = src;
    l.little_endian = little_endian;
    l.addr = 0x10000000ull + uint64_t(l.id) * 0x1000 + 16ull * pick(200);
    l.nbytes = ci.bytes;
    if (longer) l.nbytes = std::min<uint32_t>(512, 2 * ci.bytes + 16 * pick(4));
    if (src == kEntropy) l.nbytes = chance(30) ? 8 + 4 * pick(3) : ci.bytes;
    if (src == kRev) l.rev_ready_at = pick(400);
    l.check = (src == kInput && chance(50)) ? 1 + int(pick(2)) : 0;
    if (src == kEntropy && !to_bits && chance(30)) l.check = 1 + int(pick(2));
    if (src != kEntropy && !to_bits && !little_endian && chance(15)) {
      l.check = kChkResidue;
      l.force_residue = chance(50);
    }
    l.to_bits = to_bits;
    l.issue_cycle = cycle + pick(30);
    return l;
  }

  void queue_load(Load l) {
    prepare(l);
    to_issue.push_back(l);
  }

  bool quiet() const { return to_issue.empty() && loads.empty() && rev_stream.empty() && op_beats.empty(); }

  bool run_until_quiet(uint64_t limit) {
    uint64_t end = cycle + limit;
    while (!quiet() && cycle < end) step();
    for (int i = 0; i < 30; i++) step();
    if (!quiet()) {
      char buf[200];
      snprintf(buf, sizeof buf, "loads did not finish: %zu to issue, %zu open (first id %d src %d cls %d bits %d), %zu rev words, %zu beats",
               to_issue.size(), loads.size(), loads.empty() ? -1 : loads.front().id, loads.empty() ? -1 : loads.front().src,
               loads.empty() ? -1 : loads.front().cls, loads.empty() ? -1 : loads.front().to_bits, rev_stream.size(), op_beats.size());
      fail(buf);
    }
    return failures.empty();
  }

  // boot table

  void build_boot_table(uint64_t base, bool bad_param) {
    boot_expect.clear();
    int word = 0;
    auto put = [&](uint32_t v) {
      for (int j = 0; j < 4; j++) memory[base + 4ull * word + j] = uint8_t(v >> (8 * j));
      word++;
    };
    for (int cls = 0; cls < 7; cls++) {
      const ClassInfo& ci = kClasses[cls];
      int lanes = 16 * ci.segs;
      bool writes = cls != 6 || has_4096;
      auto target = [&](int e, int offset, uint32_t v) {
        int l = e % lanes;
        int mask = ci.segs == 1 ? 0xf : (ci.segs == 2 ? (l < 16 ? 0x5 : 0xa) : 1 << (l / 16));
        int addr = cslice_base(cls, e / lanes) + offset;
        if (writes) boot_expect.push_back({mask, l % 16, addr, v});
      };
      for (int part = 0; part < 2; part++)
        for (int e = 0; e < ci.h; e++)
          for (int j = 0; j < ci.h; j++) {
            uint32_t v = uint32_t(rng());
            put(v);
            target(e, part * ci.h + j, v);
          }
      for (int e = 0; e < ci.h; e++)
        for (int i = 0; i < 5; i++) {
          uint32_t v = uint32_t(rng());
          put(v);
          target(e, 2 * ci.h + i, v);
        }
      put((bad_param && cls == 3) ? kParamWord + 1 : kParamWord);
    }
    if (word != kBootWords) fail("bench boot table has the wrong size");
  }

  uint32_t boot_status() const { return top->o_boot_status; }

  // busy, done, dma error, len error
  bool boot(uint64_t base, uint32_t len, uint32_t expect_status, uint64_t limit) {
    set_boot_cfg(base, len);
    top->i_boot_start = 1;
    step();
    top->i_boot_start = 0;
    uint64_t end = cycle + limit;
    while ((boot_status() & 8) && cycle < end) step();
    for (int i = 0; i < 10; i++) step();
    if (boot_status() != expect_status) {
      char buf[80];
      snprintf(buf, sizeof buf, "boot status %x, expected %x", boot_status(), expect_status);
      fail(buf);
    }
    return failures.empty();
  }
};

bool report(const char* name, Bench& b, bool ok) {
  if (ok && b.failures.empty()) {
    printf("  ok   %s (cycle %llu)\n", name, (unsigned long long)b.cycle);
    return true;
  }
  printf("  fail %s\n", name);
  for (auto& f : b.failures) printf("       %s\n", f.c_str());
  b.failures.clear();
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) rng.seed(std::stoull(argv[i] + 6));
  bool has_4096 = true;
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]) == "+no4096") has_4096 = false;
  make_primes();
  Bench b(has_4096);
  b.reset();
  bool pass = true;
  const char* name = has_4096 ? "fwd" : "fwd_no4096";

  // boot table: a wrong length, a wrong parameter word, a read error, then a good load
  uint64_t base = 0x80000000ull;
  b.build_boot_table(base, false);
  pass &= report("boot length error", b, b.boot(base, 4096, 0x1, 1000));
  b.build_boot_table(base, true);
  uint64_t before = b.boot_writes;
  pass &= report("boot parameter error", b, b.boot(base, kBootWords * 4, 0x10, 200000));
  b.boot_expect.clear();
  b.build_boot_table(base, false);
  b.error_beats.insert(base + 16 * 3000);
  b.boot(base, kBootWords * 4, 0x2, 200000);
  b.boot_expect.clear();
  pass &= report("boot read error", b, b.failures.empty());

  // the driver restarts as soon as it sees the error, while beats of the failed load may still be due
  for (bool bad_param : {false, true}) {
    b.build_boot_table(base, bad_param);
    if (!bad_param) b.error_beats.insert(base + 16 * 40);
    b.set_boot_cfg(base, kBootWords * 4);
    b.top->i_boot_start = 1;
    b.step();
    b.top->i_boot_start = 0;
    uint64_t end = b.cycle + 200000;
    while (!(b.boot_status() & 0x12) && b.cycle < end) b.step();
    if (b.boot_status() != (bad_param ? 0x10u : 0x2u)) b.fail("no error after a failed load");
    b.error_beats.clear();
    b.build_boot_table(base, false);
    b.set_boot_cfg(base, kBootWords * 4);
    b.top->i_boot_start = 1;
    b.step();
    b.top->i_boot_start = 0;
    b.step();
    if (b.boot_status() != 0x8) b.fail("START after the error did not start a load");
    end = b.cycle + 400000;
    while ((b.boot_status() & 8) && b.cycle < end) b.step();
    if (b.boot_status() != 0x4 || !b.boot_expect.empty()) b.fail("load after the error did not complete");
    pass &= report(bad_param ? "boot restart after a parameter error" : "boot restart after a read error", b,
                   b.failures.empty());
    // the good load leaves DONE set, so the next load starts from a reset
    b.reset_mid_traffic();
  }
  b.error_beats.clear();
  b.build_boot_table(base, false);
  before = b.boot_writes;
  uint64_t start = b.cycle;
  bool ok = b.boot(base, kBootWords * 4, 0x4, 400000);
  if (!b.boot_expect.empty()) b.fail("constant writes missing");
  printf("  boot table: %llu constant writes in %llu cycles\n", (unsigned long long)(b.boot_writes - before),
         (unsigned long long)(b.cycle - start));
  pass &= report("boot table", b, ok);
  b.boot(base, kBootWords * 4, 0x4, 100);
  pass &= report("start ignored once done", b, b.failures.empty());

  // every class, both octet orders, each source
  int top_class = has_4096 ? 7 : 6;
  for (int cls = 0; cls < top_class; cls++) {
    b.queue_load(b.make_load(cls, kInput, false, false, false));
    b.queue_load(b.make_load(cls, kInput, true, false, false));
    b.queue_load(b.make_load(cls, kEntropy, false, false, false));
    b.queue_load(b.make_load(cls, kRev, false, false, false));
  }
  pass &= report("every class", b, b.run_until_quiet(400000));

  // an all-zero entropy draw and draws that fail their range check are drawn again
  {
    int before_redraws = b.redraws;
    int zero_loads = 0;
    for (int cls = 0; cls < top_class; cls++) {
      Load l = b.make_load(cls, kEntropy, false, false, false);
      l.zero_first = true;
      l.check = kChkNone;
      zero_loads++;
      b.queue_load(l);
      Load checked = b.make_load(cls, kEntropy, false, false, false);
      checked.check = 1 + int(pick(2));
      b.queue_load(checked);
    }
    ok = b.run_until_quiet(400000);
    if (b.redraws - before_redraws < zero_loads) b.fail("an all-zero entropy draw was kept");
    printf("  %d entropy redraws\n", b.redraws - before_redraws);
    pass &= report("entropy redraw", b, ok);
  }

  // a modulus with a zero residue in some channel is reported
  for (int cls = 0; cls < top_class; cls++) {
    for (Source src : {kInput, kRev}) {
      Load l = b.make_load(cls, src, false, false, false);
      l.check = kChkResidue;
      l.force_residue = true;
      b.queue_load(l);
      Load clean = b.make_load(cls, src, false, false, false);
      clean.check = kChkResidue;
      b.queue_load(clean);
    }
  }
  pass &= report("zero residue check", b, b.run_until_quiet(400000));

  // operands longer than the class, such as a CRT message
  for (int cls = 2; cls < top_class; cls++) {
    b.queue_load(b.make_load(cls, kInput, false, true, false));
    b.queue_load(b.make_load(cls, kInput, false, true, true));
  }
  for (int cls = 0; cls < 2; cls++) {
    Load rho = b.make_load(cls, kEntropy, false, false, true);
    rho.nbytes = 8;
    b.queue_load(rho);
    b.queue_load(b.make_load(cls, kEntropy, false, false, true));
  }
  pass &= report("longer operands and bit loads", b, b.run_until_quiet(400000));

  // random mix under backpressure
  b.xfer_ready_percent = 50;
  b.rev_ready_percent = 50;
  b.entropy_percent = 30;
  for (int n = 0; n < 40; n++) {
    int cls = int(pick(top_class));
    Source src = Source(pick(3));
    b.queue_load(b.make_load(cls, src, chance(30), src == kInput && chance(20), chance(15)));
  }
  pass &= report("random loads", b, b.run_until_quiet(800000));

  // Slot 2 waits long for its stream while slot 5's comes at once. Slot 5 and the other slots'
  // loads must finish first, each stream must reach only its own load, and slot 2's next load
  // must follow its own.
  {
    b.xfer_ready_percent = 80;
    b.rev_ready_percent = 80;
    b.entropy_percent = 70;
    Load slow = b.make_load(0, kRev, false, false, false);
    slow.slot = 2;
    slow.issue_cycle = b.cycle;
    slow.rev_ready_at = 6000;
    b.queue_load(slow);
    Load fast = b.make_load(1, kRev, false, false, false);
    fast.slot = 5;
    fast.issue_cycle = b.cycle + 2;
    fast.rev_ready_at = 0;
    b.queue_load(fast);
    std::vector<int> others;
    for (int slot : {0, 1, 3, 6}) {
      Load l = b.make_load(int(pick(2)), chance(50) ? kInput : kEntropy, false, false, false);
      l.slot = slot;
      l.issue_cycle = b.cycle + 4;
      others.push_back(l.id);
      b.queue_load(l);
    }
    Load next = b.make_load(0, kInput, false, false, false);
    next.slot = 2;
    next.issue_cycle = b.cycle + 4;
    b.queue_load(next);
    ok = b.run_until_quiet(100000);
    if (ok) {
      if (b.done_at[fast.id] >= b.done_at[slow.id]) b.fail("slot 5 waited for slot 2's stream");
      for (int id : others)
        if (b.done_at[id] >= b.done_at[slow.id]) b.fail("another slot's load waited for slot 2's stream");
      if (b.done_at[next.id] <= b.done_at[slow.id]) b.fail("slot 2's loads completed out of order");
    }
    pass &= report("rev streams out of order", b, ok);
  }

  // a flush in the middle of a slot's loads drops them and leaves the other slots alone
  b.xfer_ready_percent = 70;
  b.rev_ready_percent = 70;
  b.entropy_percent = 60;
  for (int round = 0; round < 6; round++) {
    int victim = -1;
    for (int n = 0; n < 8; n++) {
      int cls = int(pick(top_class));
      Source src = Source(pick(3));
      Load l = b.make_load(cls, src, chance(20), false, false);
      if (victim < 0) victim = l.slot;
      b.queue_load(l);
    }
    b.flush_slot = victim;
    b.flush_cycle = b.cycle + 200 + pick(3000);
    uint64_t end = b.cycle + 400000;
    while ((b.flush_slot >= 0 || !b.quiet()) && b.cycle < end) b.step();
    for (int i = 0; i < 30; i++) b.step();
    if (!b.quiet()) {
      b.run_until_quiet(0);
      break;
    }
  }
  printf("  %d loads dropped by flushes\n", b.killed_loads);
  pass &= report("flush", b, b.failures.empty());

  // reset in the middle of loads and of a boot-table load, then a load in the first cycle after it
  for (int n = 0; n < 6; n++) b.queue_load(b.make_load(int(pick(top_class)), Source(pick(3)), false, false, false));
  for (int i = 0; i < 1500; i++) b.step();
  b.reset_mid_traffic();
  Load first = b.make_load(2, kInput, false, false, false);
  first.issue_cycle = b.cycle;
  b.queue_load(first);
  pass &= report("reset in mid load", b, b.run_until_quiet(100000));
  b.build_boot_table(base, false);
  b.set_boot_cfg(base, kBootWords * 4);
  b.top->i_boot_start = 1;
  b.step();
  b.top->i_boot_start = 0;
  for (int i = 0; i < 3000; i++) b.step();
  b.reset_mid_traffic();
  b.build_boot_table(base, false);
  pass &= report("reset in mid boot", b, b.boot(base, kBootWords * 4, 0x4, 400000));

  // conversion time of a 4096-bit operand with a free transfer bus
  if (has_4096) {
    b.xfer_ready_percent = 100;
    b.rev_ready_percent = 100;
    Load l = b.make_load(6, kInput, false, false, false);
    l.issue_cycle = b.cycle;
    l.check = 0;
    b.queue_load(l);
    ok = b.run_until_quiet(20000);
    printf("  4096-bit load: %llu cycles from request to done\n", (unsigned long long)b.last_latency);
    pass &= report("4096-bit conversion time", b, ok);
  }

  if (pass) {
    printf("PASS %s\n", name);
    return 0;
  }
  printf("FAIL %s: see the failed checks above\n", name);
  return 1;
}
