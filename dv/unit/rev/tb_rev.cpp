#include <openssl/bn.h>

#include <cstdint>
#include <cstdio>
#include <algorithm>
#include <array>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vwdw_rev.h"
#include "bits.h"
#include "verilated.h"

namespace {

// packed field positions, least significant bit first
namespace req_f {
constexpr int kComp = 0, kKey = 3, kLe = 10, kRid = 11, kAddr = 27, kSrc = 91, kSegMask = 98,
              kCls = 102, kGen = 105, kSlot = 109, kOp = 112;
}
namespace fwd_f {
constexpr int kLe = 0, kToBits = 1, kComp = 2, kKey = 5, kCls = 12, kCheck = 15, kLast = 17, kFirst = 18,
              kData = 19, kSlot = 147;
}
namespace xfer_f {
constexpr int kSrc = 0, kData = 2, kHalf = 66, kAddr = 68, kLane = 79, kBank = 83, kSegMask = 84,
              kSeg = 88, kOp = 90;
}
constexpr int kXferRspBits = 66;

enum RevOp {
  kStore = 0,
  kToFwd = 1,
  kZeroTest = 2,
  kCompare = 3,
  kM1ModN = 4,
  kKeyToFwd = 5,
  kModN = 6,
  kBlind = 7,
  kGarner = 8,
  kBits = 9
};
enum Comp { kN = 0, kE = 1, kP = 2, kQ = 3, kDp = 4, kDq = 5, kQinv = 6, kD = 7 };
enum Check { kNone = 0, kBelow = 1, kScalar = 2 };
constexpr int kXsRev = 2;
constexpr int kXsKeys = 1;
constexpr int kStOk = 0;
constexpr int kStDmaWrite = 11;
constexpr int kXferLatency = 6;

struct ClassInfo {
  int bits, h, lanes, slots, min_bits;
};
const ClassInfo kClasses[7] = {{256, 9, 16, 1, 129},      {384, 13, 16, 1, 257},
                               {1024, 33, 32, 2, 385},    {1536, 49, 32, 2, 1025},
                               {2048, 65, 64, 2, 1537},   {3072, 97, 64, 2, 2049},
                               {4096, 129, 64, 3, 3073}};

std::mt19937_64 rng(20261220);
uint32_t pick(uint32_t n) { return uint32_t(rng() % n); }
bool chance(uint32_t percent) { return pick(100) < percent; }

// BIGNUM helpers
struct Num {
  BIGNUM* b;
  Num() : b(BN_new()) {}
  explicit Num(uint64_t v) : b(BN_new()) { BN_set_word(b, v); }
  Num(const Num& o) : b(BN_dup(o.b)) {}
  Num& operator=(const Num& o) {
    BN_copy(b, o.b);
    return *this;
  }
  ~Num() { BN_free(b); }
};

BN_CTX* ctx() {
  static BN_CTX* c = BN_CTX_new();
  return c;
}

Num add(const Num& a, const Num& b) {
  Num r;
  BN_add(r.b, a.b, b.b);
  return r;
}
Num sub(const Num& a, const Num& b) {
  Num r;
  BN_sub(r.b, a.b, b.b);
  return r;
}
Num mul(const Num& a, const Num& b) {
  Num r;
  BN_mul(r.b, a.b, b.b, ctx());
  return r;
}
Num mod(const Num& a, const Num& m) {
  Num r;
  BN_nnmod(r.b, a.b, m.b, ctx());
  return r;
}
Num shl(const Num& a, int n) {
  Num r;
  BN_lshift(r.b, a.b, n);
  return r;
}
Num rand_below(const Num& m) {
  Num r;
  BN_rand_range(r.b, m.b);
  return r;
}
Num rand_bits(int bits, bool top) {
  Num r;
  BN_rand(r.b, bits, top ? BN_RAND_TOP_ONE : BN_RAND_TOP_ANY, BN_RAND_BOTTOM_ODD);
  return r;
}
bool equal(const Num& a, const Num& b) { return BN_cmp(a.b, b.b) == 0; }
std::string hex(const Num& a) {
  char* s = BN_bn2hex(a.b);
  std::string r(s);
  OPENSSL_free(s);
  return r;
}
uint32_t word_of(const Num& a, int w) {
  Num t;
  BN_rshift(t.b, a.b, 32 * w);
  BN_mask_bits(t.b, 32);
  return uint32_t(BN_get_word(t.b));
}
Num from_words(const std::vector<uint32_t>& msw_first) {
  Num r;
  for (uint32_t w : msw_first) {
    BN_lshift(r.b, r.b, 32);
    BN_add_word(r.b, w);
  }
  return r;
}

// primes 2^32 - c with c ascending, found independently of the RTL table
bool is_prime64(uint64_t n) {
  if (n < 2) return false;
  for (uint64_t p : {2ull, 3ull, 5ull, 7ull, 11ull, 13ull, 17ull, 19ull, 23ull, 29ull, 31ull, 37ull})
    if (n % p == 0) return n == p;
  uint64_t d = n - 1;
  int s = 0;
  while ((d & 1) == 0) d >>= 1, s++;
  auto mulmod = [n](uint64_t a, uint64_t b) { return uint64_t((unsigned __int128)a * b % n); };
  auto powmod = [&](uint64_t a, uint64_t e) {
    uint64_t r = 1;
    while (e) {
      if (e & 1) r = mulmod(r, a);
      a = mulmod(a, a);
      e >>= 1;
    }
    return r;
  };
  for (uint64_t a : {2ull, 3ull, 5ull, 7ull, 11ull, 13ull, 17ull, 19ull, 23ull, 29ull, 31ull, 37ull}) {
    uint64_t x = powmod(a, d);
    if (x == 1 || x == n - 1) continue;
    bool composite = true;
    for (int r = 1; r < s; r++) {
      x = mulmod(x, x);
      if (x == n - 1) {
        composite = false;
        break;
      }
    }
    if (composite) return false;
  }
  return true;
}

std::vector<uint32_t> primes() {
  static std::vector<uint32_t> list;
  if (list.empty()) {
    for (uint64_t c = 1; list.size() < 258; c += 2)
      if (is_prime64((uint64_t(1) << 32) - c)) list.push_back(uint32_t((uint64_t(1) << 32) - c));
  }
  return list;
}

uint32_t inverse_mod(uint64_t a, uint64_t m) {
  int64_t t = 0, new_t = 1;
  int64_t r = int64_t(m), new_r = int64_t(a % m);
  while (new_r != 0) {
    int64_t q = r / new_r;
    int64_t tmp = t - q * new_t;
    t = new_t;
    new_t = tmp;
    tmp = r - q * new_r;
    r = new_r;
    new_r = tmp;
  }
  if (t < 0) t += int64_t(m);
  return uint32_t(t);
}

struct Basis {
  Num m1;
  std::vector<uint32_t> m, inv;
};

const Basis& basis(int cls) {
  static std::map<int, Basis> cache;
  auto it = cache.find(cls);
  if (it != cache.end()) return it->second;
  Basis b;
  b.m1 = Num(1);
  int h = kClasses[cls].h;
  for (int e = 0; e < h; e++) {
    b.m.push_back(primes()[2 * e]);
    b.m1 = mul(b.m1, Num(primes()[2 * e]));
  }
  for (int e = 0; e < h; e++) {
    Num other;
    BN_div(other.b, nullptr, b.m1.b, Num(b.m[e]).b, ctx());
    uint64_t r = BN_mod_word(other.b, b.m[e]);
    b.inv.push_back(inverse_mod(r, b.m[e]));
  }
  return cache[cls] = b;
}

// CRT weight of channel e for the value v
uint32_t weight(int cls, const Num& v, int e) {
  const Basis& b = basis(cls);
  uint64_t residue = BN_mod_word(v.b, b.m[e]);
  return uint32_t(residue * b.inv[e] % b.m[e]);
}

struct Request {
  int op, slot, gen, cls, src;
  uint64_t addr;
  int rid;
  bool le;
  int key, comp;
};

struct Done {
  int slot;
  bool flag;
  int status;
  uint64_t cycle;
};

struct Beat {
  int slot;
  std::vector<uint32_t> words;  // most significant first
  bool first, last;
  int check, cls, key, comp;
  bool to_bits = false;
};

// one beat of an operand entry at the spill port, words most significant first
struct EntryBeat {
  int slot, index;
  std::array<uint32_t, 4> words;
  int count;
  bool fresh;
  uint64_t cycle;
};

struct WriteReq {
  uint64_t addr;
  int nbytes, tag;
  std::vector<uint8_t> bytes;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vwdw_rev> top;
  uint64_t cycle = 0;
  int ready_percent = 75;

  // models
  std::map<int, std::map<int, Num>> keys;         // handle -> comp -> value
  std::map<std::pair<int, int>, Num> variables;    // (slot, var) -> value
  std::map<int, int> slot_class;
  std::deque<Request> requests;
  std::vector<Done> dones;
  std::map<int, std::vector<uint32_t>> rev_words;  // slot -> words
  std::map<int, int> rev_word_lasts;
  std::map<int, std::vector<uint32_t>> bit_words;
  std::map<int, int> bit_lasts;
  std::deque<Beat> beats;
  std::vector<std::pair<int, bool>> checks;
  std::vector<WriteReq> writes;
  bool write_error = false;
  std::map<uint64_t, uint8_t> memory;
  std::string failure;

  struct XferRsp {
    uint64_t due;
    int seg;
    uint32_t data;
  };
  std::deque<XferRsp> xfer_rsps;
  struct KeyRd {
    uint64_t due;
    uint32_t data;
  };
  std::deque<KeyRd> key_rds;
  bool wr_active = false;
  WriteReq wr_current;
  int wr_beats_left = 0;
  std::deque<std::pair<uint64_t, int>> wr_rsps;  // due, tag
  std::map<int, Request> active_by_slot;

  // spill port: read-out requests, beats received, restore beats to send and a pending clear
  std::deque<int> entry_reads;
  std::vector<EntryBeat> entry_beats;
  std::deque<EntryBeat> entry_loads;
  int entry_ready_percent = 75;
  int entry_load_percent = 75;
  bool entry_load_offered = false;
  uint64_t entry_read_cycle = 0;

  // forward converter model: LS_REV loads parked per slot, one wanted slot at a time, and the
  // received streams copied back as operand beats
  bool auto_park = true;
  std::map<int, int> parked;
  int want_slot = 0;
  std::map<int, std::vector<uint32_t>> stream_in;
  std::map<int, std::vector<int>> take_order;  // slot -> cycles its words were taken
  std::vector<int> last_order;                 // slots in the order their streams ended

  Bench() : context(new VerilatedContext), top(new Vwdw_rev(context.get())) {}

  void fail(const std::string& why) {
    if (failure.empty()) failure = why;
  }

  void reset() {
    top->i_rst_n = 0;
    for (int i = 0; i < 8; i++) tick();
    top->i_rst_n = 1;
    while (top->o_scrubbing) tick();
  }

  void drive() {
    // request
    top->i_rev_valid = !requests.empty();
    if (!requests.empty()) {
      const Request& r = requests.front();
      for (int i = 0; i < 4; i++) top->i_rev[i] = 0;
      set_bits(top->i_rev, req_f::kOp, 4, r.op);
      set_bits(top->i_rev, req_f::kSlot, 3, r.slot);
      set_bits(top->i_rev, req_f::kGen, 4, r.gen);
      set_bits(top->i_rev, req_f::kCls, 3, r.cls);
      set_bits(top->i_rev, req_f::kSegMask, 4, 1);
      set_bits(top->i_rev, req_f::kSrc, 7, r.src);
      set_bits(top->i_rev, req_f::kAddr, 64, r.addr);
      set_bits(top->i_rev, req_f::kRid, 16, r.rid);
      set_bits(top->i_rev, req_f::kLe, 1, r.le);
      set_bits(top->i_rev, req_f::kKey, 7, r.key);
      set_bits(top->i_rev, req_f::kComp, 3, r.comp);
    }

    // transfer bus: read responses after a fixed latency, and responses of other sources
    top->i_xfer_ready = chance(ready_percent);
    top->i_xfer_rsp_valid = 0;
    for (int i = 0; i < 9; i++) top->i_xfer_rsp[i] = 0;
    int rev_seg = -1;
    if (!xfer_rsps.empty() && xfer_rsps.front().due <= cycle) {
      const XferRsp& x = xfer_rsps.front();
      rev_seg = x.seg;
      top->i_xfer_rsp_valid |= 1u << x.seg;
      uint64_t data = (uint64_t(rng()) << 32) | x.data;
      set_bits(top->i_xfer_rsp, x.seg * kXferRspBits + 2, 64, data);
      set_bits(top->i_xfer_rsp, x.seg * kXferRspBits, 2, kXsRev);
    }
    if (chance(10)) {
      int seg = pick(4);
      if (seg != rev_seg) {
        top->i_xfer_rsp_valid |= 1u << seg;
        set_bits(top->i_xfer_rsp, seg * kXferRspBits + 2, 64, rng());
        set_bits(top->i_xfer_rsp, seg * kXferRspBits, 2, kXsKeys);
      }
    }

    // key store read port
    top->i_krd_valid = 0;
    top->i_krd_data = 0;
    if (!key_rds.empty() && key_rds.front().due <= cycle) {
      top->i_krd_valid = 1;
      top->i_krd_data = key_rds.front().data;
    }

    // forward converter beats
    top->i_fwd_word_valid = !beats.empty();
    if (!beats.empty()) {
      const Beat& b = beats.front();
      for (int i = 0; i < 5; i++) top->i_fwd_word[i] = 0;
      set_bits(top->i_fwd_word, fwd_f::kSlot, 3, b.slot);
      for (int q = 0; q < 4; q++) set_bits(top->i_fwd_word, fwd_f::kData + 32 * (3 - q), 32, b.words[q]);
      set_bits(top->i_fwd_word, fwd_f::kFirst, 1, b.first);
      set_bits(top->i_fwd_word, fwd_f::kLast, 1, b.last);
      set_bits(top->i_fwd_word, fwd_f::kCheck, 2, b.check);
      set_bits(top->i_fwd_word, fwd_f::kCls, 3, b.cls);
      set_bits(top->i_fwd_word, fwd_f::kKey, 7, b.key);
      set_bits(top->i_fwd_word, fwd_f::kComp, 3, b.comp);
      set_bits(top->i_fwd_word, fwd_f::kToBits, 1, b.to_bits);
    }

    // spill port
    top->i_ob_read_valid = !entry_reads.empty();
    top->i_ob_read_slot = entry_reads.empty() ? 0 : entry_reads.front();
    top->i_ob_beat_ready = chance(entry_ready_percent);
    entry_load_offered = !entry_loads.empty() && (entry_load_offered || chance(entry_load_percent));
    top->i_ob_load_valid = entry_load_offered;
    if (!entry_loads.empty()) {
      const EntryBeat& b = entry_loads.front();
      top->i_ob_load_slot = b.slot;
      top->i_ob_load_index = b.index;
      for (int q = 0; q < 4; q++) top->i_ob_load_data[3 - q] = b.words[q];
      top->i_ob_load_words = b.count;
      top->i_ob_load_fresh = b.fresh;
    }

    // a flush drops the slot's parked loads and copies in its own cycle
    if (top->i_flush_valid) drop_slot(top->i_flush_slot);

    // the wanted slot moves on only while no word is offered
    bool offered = top->o_rev_word_valid;
    if (!offered && !(parked.count(want_slot) && parked[want_slot] > 0)) {
      for (int step = 1; step <= 8; step++) {
        int slot = (want_slot + step) % 8;
        if (parked.count(slot) && parked[slot] > 0) {
          want_slot = slot;
          break;
        }
      }
    } else if (!offered && chance(30)) {
      for (int step = 1; step <= 8; step++) {
        int slot = (want_slot + step) % 8;
        if (parked.count(slot) && parked[slot] > 0) {
          want_slot = slot;
          break;
        }
      }
    }
    top->i_rev_want_valid = parked.count(want_slot) && parked[want_slot] > 0;
    top->i_rev_want_slot = want_slot;

    // sinks
    top->i_rev_word_ready = chance(ready_percent);
    top->i_bits_ready = chance(ready_percent);
    top->i_wr_req_ready = chance(ready_percent);
    top->i_wr_ready = chance(ready_percent);
    top->i_wr_rsp_valid = 0;
    top->i_wr_rsp = 0;
    if (!wr_rsps.empty() && wr_rsps.front().first <= cycle) {
      top->i_wr_rsp_valid = 1;
      top->i_wr_rsp = uint32_t(wr_rsps.front().second) | (write_error ? 0x100u : 0u);
    }
  }

  void observe() {
    if (top->i_rev_valid && top->o_rev_ready) {
      active_by_slot[requests.front().slot] = requests.front();
      requests.pop_front();
    }
    if (!xfer_rsps.empty() && xfer_rsps.front().due <= cycle) xfer_rsps.pop_front();
    if (top->o_xfer_valid && top->i_xfer_ready) take_xfer();
    if (top->i_krd_valid) key_rds.pop_front();
    if (top->o_krd_valid) {
      int word = int(get_bits(top->o_krd, 0, 7));
      int comp = int(get_bits(top->o_krd, 7, 3));
      int handle = int(get_bits(top->o_krd, 10, 7));
      if (key_rds.size() >= 8) fail("more than eight key reads outstanding");
      uint64_t due = cycle + 2 + pick(6);
      if (!key_rds.empty() && key_rds.back().due >= due) due = key_rds.back().due + 1;
      uint32_t data = keys.count(handle) && keys[handle].count(comp) ? word_of(keys[handle][comp], word) : 0;
      key_rds.push_back({due, data});
    }
    if (top->i_fwd_word_valid && top->o_fwd_word_ready) beats.pop_front();
    if (top->o_chk_valid) checks.push_back({int(get_bits(top->o_chk, 8, 3)), bool(top->o_chk & 1)});
    if (top->o_rev_word_valid) {
      int slot = int(get_bits(top->o_rev_word, 33, 3));
      if (!top->i_rev_want_valid || slot != int(top->i_rev_want_slot)) fail("rev word for a slot not wanted");
    }
    if (top->o_rev_word_valid && top->i_rev_word_ready) {
      int slot = int(get_bits(top->o_rev_word, 33, 3));
      uint32_t word = uint32_t(get_bits(top->o_rev_word, 1, 32));
      rev_words[slot].push_back(word);
      stream_in[slot].push_back(word);
      take_order[slot].push_back(int(cycle));
      if (top->o_rev_word & 1) {
        rev_word_lasts[slot]++;
        last_order.push_back(slot);
        if (parked[slot] > 0) parked[slot]--;
        copy_stream(slot);
      }
    }
    if (top->o_bits_valid && top->i_bits_ready) {
      int slot = int(get_bits(top->o_bits, 33, 3));
      bit_words[slot].push_back(uint32_t(get_bits(top->o_bits, 1, 32)));
      if (top->o_bits & 1) bit_lasts[slot]++;
    }
    if (top->o_rev_done_valid) {
      dones.push_back({int(get_bits(top->o_rev_done, 9, 3)), bool(get_bits(top->o_rev_done, 8, 1)),
                       int(get_bits(top->o_rev_done, 0, 8)), cycle});
    }

    // result writes
    if (top->o_wr_req_valid && top->i_wr_req_ready) {
      if (wr_active) fail("second write request before the first finished");
      wr_active = true;
      wr_current = WriteReq{get_bits(top->o_wr_req, 40, 64), int(get_bits(top->o_wr_req, 24, 16)),
                            int(get_bits(top->o_wr_req, 0, 8)), {}};
      wr_beats_left = wr_current.nbytes / 16;
    }
    if (top->o_wr_valid && top->i_wr_ready) {
      if (!wr_active) fail("write beat without a request");
      for (int b = 0; b < 16; b++) {
        uint8_t byte = uint8_t(get_bits(top->o_wr_data, 1 + 8 * b, 8));
        wr_current.bytes.push_back(byte);
        memory[wr_current.addr + wr_current.bytes.size() - 1] = byte;
      }
      wr_beats_left--;
      bool last = top->o_wr_data[0] & 1;
      if (last != (wr_beats_left == 0)) fail("write last flag misplaced");
      if (wr_beats_left == 0) {
        wr_active = false;
        writes.push_back(wr_current);
        wr_rsps.push_back({cycle + 3 + pick(20), wr_current.tag});
      }
    }
    if (top->i_wr_rsp_valid) wr_rsps.pop_front();

    if (top->i_ob_read_valid && top->o_ob_read_ready) {
      entry_reads.pop_front();
      entry_read_cycle = cycle;
    }
    if (top->o_ob_beat_valid && top->i_ob_beat_ready) {
      EntryBeat b{int(top->o_ob_beat_slot), int(top->o_ob_beat_index), {}, int(top->o_ob_beat_words),
                  bool(top->o_ob_beat_fresh), cycle};
      for (int q = 0; q < 4; q++) b.words[q] = top->o_ob_beat_data[3 - q];
      entry_beats.push_back(b);
    }
    if (top->i_ob_load_valid && top->o_ob_load_ready) {
      entry_loads.pop_front();
      entry_load_offered = false;
    }
  }

  void take_xfer() {
    int op = int(get_bits(top->o_xfer, xfer_f::kOp, 2));
    int seg = int(get_bits(top->o_xfer, xfer_f::kSeg, 2));
    int bank = int(get_bits(top->o_xfer, xfer_f::kBank, 1));
    int lane = int(get_bits(top->o_xfer, xfer_f::kLane, 4));
    int addr = int(get_bits(top->o_xfer, xfer_f::kAddr, 11));
    int src = int(get_bits(top->o_xfer, xfer_f::kSrc, 2));
    int half = int(get_bits(top->o_xfer, xfer_f::kHalf, 2));
    if (op != 1 || src != kXsRev || half != 1) fail("transfer request is not a B1 read of rev");
    // find the job whose bank this is
    int found = -1;
    for (auto& [slot, r] : active_by_slot) {
      if ((slot & 1) != bank) continue;
      int lead = slot >> 1;
      const ClassInfo& c = kClasses[r.cls];
      int lane_in_job = ((seg - lead) & 3) * 16 + lane;
      if (lane_in_job >= c.lanes) continue;
      // the variable comes from the address, since later requests of the slot may be queued
      int var = addr / c.slots;
      int fslot = addr - var * c.slots;
      int e = fslot * c.lanes + lane_in_job;
      if (e >= c.h) continue;
      if (!variables.count({slot, var})) continue;
      found = slot;
      uint32_t xi = weight(r.cls, variables[{slot, var}], e);
      uint64_t due = cycle + kXferLatency;
      xfer_rsps.push_back({due, seg, xi});
      break;
    }
    if (found < 0) fail("transfer read of an unknown channel");
  }

  void tick() {
    drive();
    top->i_clk = 0;
    top->eval();
    if (top->i_rst_n) observe();
    top->i_clk = 1;
    top->eval();
    cycle++;
  }

  bool run_until(std::function<bool()> done, uint64_t limit) {
    uint64_t end = cycle + limit;
    while (!done()) {
      if (cycle >= end) return false;
      tick();
      if (!failure.empty()) return false;
    }
    return true;
  }

  static bool forwards(int op) { return op == kToFwd || op == kM1ModN || op == kKeyToFwd || op == kModN; }

  void submit(const Request& r) {
    requests.push_back(r);
    if (auto_park && forwards(r.op)) parked[r.slot]++;
  }

  // the forward converter copies a taken stream back, four words to a beat
  void copy_stream(int slot) {
    std::vector<uint32_t>& w = stream_in[slot];
    int cls = slot_class.count(slot) ? slot_class[slot] : 0;
    size_t count = (w.size() + 3) / 4;
    for (size_t b = 0; b < count; b++) {
      Beat beat{slot, {0, 0, 0, 0}, b == 0, b + 1 == count, kNone, cls, 0, kN};
      for (size_t q = 0; q < 4 && 4 * b + q < w.size(); q++) beat.words[q] = w[4 * b + q];
      beats.push_back(beat);
    }
    w.clear();
  }

  void drop_slot(int slot) {
    parked.erase(slot);
    stream_in.erase(slot);
    for (auto it = beats.begin(); it != beats.end();) it = (it->slot == slot) ? beats.erase(it) : it + 1;
  }

  bool wait_done(int slot, Done* out, uint64_t limit) {
    size_t seen = dones.size();
    bool ok = run_until(
        [&] {
          for (size_t i = seen; i < dones.size(); i++)
            if (dones[i].slot == slot) return true;
          return false;
        },
        limit);
    if (!ok) return false;
    for (size_t i = seen; i < dones.size(); i++)
      if (dones[i].slot == slot) {
        *out = dones[i];
        active_by_slot.erase(slot);
        return true;
      }
    return false;
  }

  void load_operand(int slot, int cls, const Num& value, int check, int key, int comp, bool to_bits = false) {
    int words = kClasses[cls].bits / 32;
    std::vector<uint32_t> w;
    for (int i = words - 1; i >= 0; i--) w.push_back(word_of(value, i));
    for (int b = 0; b < words / 4; b++) {
      Beat beat{slot, {w[4 * b], w[4 * b + 1], w[4 * b + 2], w[4 * b + 3]}, b == 0,
                b == words / 4 - 1, check, cls, key, comp, to_bits};
      beats.push_back(beat);
    }
  }
};

int g_failures = 0;
void report(const std::string& name, bool ok, const std::string& why) {
  if (ok) {
    std::printf("PASS %s\n", name.c_str());
  } else {
    std::printf("FAIL %s: %s\n", name.c_str(), why.c_str());
    g_failures++;
  }
}

Num modulus_of(int cls) { return rand_bits(kClasses[cls].bits, true); }

Num value_from_bytes(const std::vector<uint8_t>& bytes, bool le) {
  Num r;
  std::vector<uint8_t> be(bytes);
  if (le) std::reverse(be.begin(), be.end());
  BN_bin2bn(be.data(), int(be.size()), r.b);
  return r;
}

// STORE, ZERO_TEST and TO_FWD at the reduction corners
void test_conversion(Bench& tb, int cls) {
  std::string name = "conversion_c" + std::to_string(kClasses[cls].bits);
  std::string why;
  Num n = modulus_of(cls);
  const int handle = 10 + cls;
  tb.keys[handle][kN] = n;
  int slot = (cls * 3) % 8;
  std::vector<Num> values = {Num(0), sub(n, Num(1)), n, add(n, n), sub(add(add(n, n), n), Num(1)),
                             rand_below(add(add(n, n), n))};
  int var = 5 + cls;
  for (size_t i = 0; i < values.size() && why.empty(); i++) {
    tb.variables[{slot, var}] = values[i];
    Num expect = mod(values[i], n);
    bool le = (i % 2) == 1;
    uint64_t addr = 0x10000ull * (cls + 1) + 0x1000 * i;
    tb.submit({kStore, slot, int(i & 15), cls, var, addr, 0x1234, le, handle, kN});
    Done d;
    if (!tb.wait_done(slot, &d, 400000)) {
      why = "store did not finish " + tb.failure;
      break;
    }
    const WriteReq& w = tb.writes.back();
    int expect_tag = 0x80 | (slot << 4) | int(i & 15);
    if (d.status != kStOk) why = "store status " + std::to_string(d.status);
    else if (w.addr != addr || w.nbytes != kClasses[cls].bits / 8 || w.tag != expect_tag)
      why = "write request fields";
    else if (!equal(value_from_bytes(w.bytes, le), expect))
      why = "store of value " + std::to_string(i) + " gave " + hex(value_from_bytes(w.bytes, le)) +
            " expected " + hex(expect);
    if (!why.empty()) break;

    tb.submit({kZeroTest, slot, 0, cls, var, 0, 0, false, handle, kN});
    if (!tb.wait_done(slot, &d, 400000)) {
      why = "zero test did not finish";
      break;
    }
    if (d.flag != BN_is_zero(expect.b)) why = "zero flag of value " + std::to_string(i);
  }
  if (why.empty()) {
    Num v = rand_below(add(add(n, n), n));
    tb.variables[{slot, var}] = v;
    tb.rev_words[slot].clear();
    tb.submit({kToFwd, slot, 0, cls, var, 0, 0, false, handle, kN});
    Done d;
    if (!tb.wait_done(slot, &d, 400000)) why = "to_fwd did not finish";
    else if (tb.rev_words[slot].size() != size_t(kClasses[cls].bits / 32))
      why = "to_fwd word count";
    else if (!equal(from_words(tb.rev_words[slot]), mod(v, n)))
      why = "to_fwd value";
  }
  report(name, why.empty() && tb.failure.empty(), why + tb.failure);
}

void test_m1(Bench& tb, int cls, const Num& n, const std::string& label) {
  std::string name = "m1_mod_n_c" + std::to_string(kClasses[cls].bits) + "_" + label;
  std::string why;
  const int handle = 30;
  tb.keys[handle][kN] = n;
  int slot = 6;
  tb.rev_words[slot].clear();
  tb.rev_word_lasts[slot] = 0;
  tb.submit({kM1ModN, slot, 0, cls, 0, 0, 0, false, handle, kN});
  Done d;
  if (!tb.wait_done(slot, &d, 2000000)) why = "did not finish " + tb.failure;
  else if (tb.rev_words[slot].size() != size_t(kClasses[cls].bits / 32) || tb.rev_word_lasts[slot] != 1)
    why = "word count";
  else if (!equal(from_words(tb.rev_words[slot]), mod(basis(cls).m1, n)))
    why = "value " + hex(from_words(tb.rev_words[slot])) + " expected " + hex(mod(basis(cls).m1, n));
  report(name, why.empty() && tb.failure.empty(), why + tb.failure);
}

void test_range(Bench& tb, int cls) {
  std::string name = "range_c" + std::to_string(kClasses[cls].bits);
  std::string why;
  Num n = modulus_of(cls);
  const int handle = 40;
  tb.keys[handle][kN] = n;
  struct Case {
    Num value;
    int check;
    bool fail;
  };
  std::vector<Case> cases = {{sub(n, Num(1)), kBelow, false}, {n, kBelow, true},
                             {Num(0), kBelow, false},          {Num(0), kScalar, true},
                             {Num(1), kScalar, false},         {sub(n, Num(1)), kScalar, false},
                             {n, kScalar, true},               {add(n, Num(1)), kBelow, true}};
  tb.checks.clear();
  for (auto& c : cases) tb.load_operand(1, cls, c.value, c.check, handle, kN);
  tb.load_operand(1, cls, Num(7), kNone, 0, kN);
  if (!tb.run_until([&] { return tb.checks.size() == cases.size() && tb.beats.empty(); }, 20000))
    why = "checks missing";
  for (size_t i = 0; i < cases.size() && why.empty(); i++) {
    if (tb.checks[i].first != 1 || tb.checks[i].second != cases[i].fail) why = "case " + std::to_string(i);
  }
  tb.run_until([] { return false; }, 50);
  if (why.empty() && tb.checks.size() != cases.size()) why = "check answered for an unchecked load";
  report(name, why.empty() && tb.failure.empty(), why + tb.failure);
}

void test_key_to_fwd(Bench& tb) {
  std::string why;
  Num n = modulus_of(4);
  Num p = rand_bits(1024, true);
  tb.keys[50][kN] = n;
  tb.keys[50][kP] = p;
  for (int comp : {int(kN), int(kP)}) {
    int slot = 3;
    tb.rev_words[slot].clear();
    tb.submit({kKeyToFwd, slot, 0, 4, 0, 0, 0, false, 50, comp});
    Done d;
    if (!tb.wait_done(slot, &d, 20000)) why = "did not finish";
    else if (!equal(from_words(tb.rev_words[slot]), tb.keys[50][comp]) ||
             tb.rev_words[slot].size() != 64)
      why = "words of component " + std::to_string(comp);
    if (!why.empty()) break;
  }

  // the generator of a curve-prime system key is held whole in P and Q
  for (int cls : {0, 1}) {
    int handle = cls == 0 ? 89 : 91;
    int bits = kClasses[cls].bits;
    tb.keys[handle][kP] = rand_bits(bits, false);
    tb.keys[handle][kQ] = rand_bits(bits, false);
    for (int comp : {int(kP), int(kQ)}) {
      if (!why.empty()) break;
      int slot = 2 * cls;
      tb.rev_words[slot].clear();
      tb.submit({kKeyToFwd, slot, 0, cls, 0, 0, 0, false, handle, comp});
      Done d;
      if (!tb.wait_done(slot, &d, 20000)) why = "generator read did not finish";
      else if (!equal(from_words(tb.rev_words[slot]), tb.keys[handle][comp]) ||
               tb.rev_words[slot].size() != size_t(bits / 32))
        why = "generator component " + std::to_string(comp) + " of class " + std::to_string(cls);
    }
  }
  report("key_to_fwd", why.empty() && tb.failure.empty(), why + tb.failure);
}

void test_bits(Bench& tb) {
  std::string why;
  for (int cls : {0, 6}) {
    int slot = 5;
    Num v = rand_bits(kClasses[cls].bits, false);
    tb.load_operand(slot, cls, v, kNone, 0, kN, true);
    tb.run_until([&] { return tb.beats.empty(); }, 10000);
    tb.bit_words[slot].clear();
    tb.bit_lasts[slot] = 0;
    tb.submit({kBits, slot, 0, cls, 0, 0, 0, false, 0, kN});
    Done d;
    if (!tb.wait_done(slot, &d, 20000)) why = "did not finish";
    else if (!equal(from_words(tb.bit_words[slot]), v) || tb.bit_lasts[slot] != 1 ||
             tb.bit_words[slot].size() != size_t(kClasses[cls].bits / 32))
      why = "bit words";
    if (!why.empty()) break;
  }
  report("bits", why.empty() && tb.failure.empty(), why + tb.failure);
}

void flush(Bench& tb, int slot) {
  tb.top->i_flush_valid = 1;
  tb.top->i_flush_slot = slot;
  tb.tick();
  tb.top->i_flush_valid = 0;
  tb.active_by_slot.erase(slot);
  tb.run_until([] { return false; }, 40);
}

// RV_BITS before its load arrives, a later load of the slot, and bits of a forwarded stream
void test_bits_order(Bench& tb) {
  std::string why;
  int slot = 5, cls = 1;
  flush(tb, slot);
  tb.bit_words[slot].clear();
  tb.bit_lasts[slot] = 0;
  size_t dones = tb.dones.size();
  tb.submit({kBits, slot, 0, cls, 0, 0, 0, false, 0, kN});
  tb.run_until([] { return false; }, 300);
  if (tb.dones.size() != dones || !tb.bit_words[slot].empty()) why = "bits sent before the load";
  Num d = rand_bits(384, false), qx = rand_bits(384, false);
  tb.load_operand(slot, cls, d, kScalar, 0, kN, true);
  tb.load_operand(slot, cls, qx, kNone, 0, kN);
  Done done;
  if (why.empty() && !tb.wait_done(slot, &done, 20000)) why = "bits did not finish";
  else if (why.empty() && (!equal(from_words(tb.bit_words[slot]), d) || tb.bit_lasts[slot] != 1))
    why = "bits of the wrong load";
  tb.run_until([&] { return tb.beats.empty(); }, 10000);
  if (why.empty()) {
    int setup_slot = 6;
    Num n = add(shl(Num(1), 383), Num(12345));
    tb.keys[120][kN] = n;
    tb.rev_words[setup_slot].clear();
    tb.bit_words[setup_slot].clear();
    tb.submit({kM1ModN, setup_slot, 0, cls, 0, 0, 0, false, 120, kN});
    tb.submit({kBits, setup_slot, 0, cls, 0, 0, 0, false, 0, kN});
    Done d1, d2;
    if (!tb.wait_done(setup_slot, &d1, 200000) || !tb.wait_done(setup_slot, &d2, 20000))
      why = "m1 and bits did not finish";
    else if (!equal(from_words(tb.bit_words[setup_slot]), mod(basis(cls).m1, n)))
      why = "bits of the forwarded stream " + hex(from_words(tb.bit_words[setup_slot])) + " rev " +
            hex(from_words(tb.rev_words[setup_slot])) + " expected " + hex(mod(basis(cls).m1, n));
  }
  // two forwarded values, each followed by its RV_BITS, all queued at once as ECDSA verify does
  if (why.empty()) {
    int verify_slot = 7;
    Num n = modulus_of(cls);
    tb.keys[121][kN] = n;
    Num first = rand_below(n), second = rand_below(n);
    tb.variables[{verify_slot, 20}] = first;
    tb.variables[{verify_slot, 21}] = second;
    tb.bit_words[verify_slot].clear();
    tb.submit({kToFwd, verify_slot, 0, cls, 20, 0, 0, false, 121, kN});
    tb.submit({kBits, verify_slot, 0, cls, 0, 0, 0, false, 0, kN});
    tb.submit({kToFwd, verify_slot, 0, cls, 21, 0, 0, false, 121, kN});
    tb.submit({kBits, verify_slot, 0, cls, 0, 0, 0, false, 0, kN});
    Done done_bits;
    for (int index = 0; index < 4 && why.empty(); index++) {
      if (!tb.wait_done(verify_slot, &done_bits, 200000)) why = "second value and its bits did not finish";
      // the queued requests of the slot are still active for the weight reads
      tb.active_by_slot[verify_slot] = Request{kToFwd, verify_slot, 0, cls, 21, 0, 0, false, 121, kN};
    }
    size_t words = size_t(kClasses[cls].bits / 32);
    std::vector<uint32_t>& got = tb.bit_words[verify_slot];
    if (why.empty() && got.size() != 2 * words) why = "bit words of two values";
    if (why.empty() &&
        (!equal(from_words(std::vector<uint32_t>(got.begin(), got.begin() + words)), first) ||
         !equal(from_words(std::vector<uint32_t>(got.begin() + words, got.end())), second)))
      why = "second RV_BITS streamed the first value again";
  }
  report("bits_order", why.empty() && tb.failure.empty(), why + tb.failure);
}

void test_compare_mod(Bench& tb) {
  std::string why;
  int cls = 1;
  Num n = modulus_of(cls);
  tb.keys[60][kN] = n;
  int slot = 2;
  Num v = rand_below(add(add(n, n), n));
  tb.variables[{slot, 9}] = v;
  for (bool same : {true, false}) {
    Num operand = same ? mod(v, n) : add(mod(v, n), Num(1));
    tb.load_operand(slot, cls, operand, kNone, 0, kN);
    tb.run_until([&] { return tb.beats.empty(); }, 10000);
    tb.submit({kCompare, slot, 0, cls, 9, 0, 0, false, 60, kN});
    Done d;
    if (!tb.wait_done(slot, &d, 100000)) why = "compare did not finish";
    else if (d.flag != same) why = "compare flag";
    if (!why.empty()) break;
  }
  if (why.empty()) {
    Num w = sub(shl(n, 2), Num(1));
    tb.variables[{slot, 9}] = w;
    tb.rev_words[slot].clear();
    tb.submit({kModN, slot, 0, cls, 9, 0, 0, false, 60, kN});
    Done d;
    if (!tb.wait_done(slot, &d, 100000)) why = "mod_n did not finish";
    else if (!equal(from_words(tb.rev_words[slot]), mod(w, n))) why = "mod_n value";
  }
  report("compare_mod_n", why.empty() && tb.failure.empty(), why + tb.failure);
}

void test_blind_garner(Bench& tb) {
  std::string why;
  {
    int cls = 0, slot = 4;
    Num n = modulus_of(cls);
    tb.keys[70][kN] = n;
    Num rho = rand_bits(64, false);
    Num k = rand_below(n);
    tb.variables[{slot, 11}] = k;
    tb.bit_words[slot].clear();

    // The request comes first, in a slot fresh from a flush as at the start of a job, and must
    // wait for rho. Rho arrives as the fwd unit sends an 8-byte entropy bit load, one beat with
    // two zero words on top.
    flush(tb, slot);
    tb.submit({kBlind, slot, 0, cls, 11, 0, 0, false, 70, kN});
    for (int i = 0; i < 300; i++) tb.tick();
    if (!tb.bit_words[slot].empty()) why = "blind ran before rho arrived";
    tb.beats.push_back(Beat{slot, {0, 0, word_of(rho, 1), word_of(rho, 0)}, true, true, kNone, cls, 0, kN, true});
    Done d;
    Num expect = add(k, mul(rho, n));
    if (!why.empty()) {
    } else if (!tb.wait_done(slot, &d, 100000)) why = "blind did not finish";
    else if (!equal(from_words(tb.bit_words[slot]), expect) ||
             tb.bit_words[slot].size() != size_t(kClasses[cls].bits / 32 + 2))
      why = "blind value " + hex(from_words(tb.bit_words[slot])) + " expected " + hex(expect);
  }
  if (why.empty()) {
    int cls = 2, slot = 0;
    Num p = rand_bits(1024, true), q = rand_bits(1024, true);
    tb.keys[80][kP] = p;
    tb.keys[80][kQ] = q;
    Num h = rand_below(p);
    Num sq = rand_below(q);
    tb.variables[{slot, 12}] = add(h, p);
    tb.load_operand(slot, cls, sq, kNone, 0, kN);
    tb.run_until([&] { return tb.beats.empty(); }, 10000);
    tb.submit({kGarner, slot, 3, cls, 12, 0x900000, 7, false, 80, kP});
    Done d;
    Num expect = add(mul(q, h), sq);
    if (!tb.wait_done(slot, &d, 200000)) why = "garner did not finish";
    else if (d.status != kStOk || tb.writes.back().nbytes != 256) why = "garner write";
    else if (!equal(value_from_bytes(tb.writes.back().bytes, false), expect))
      why = "garner value " + hex(value_from_bytes(tb.writes.back().bytes, false)) + " expected " +
            hex(expect);
  }
  report("blind_garner", why.empty() && tb.failure.empty(), why + tb.failure);
}

// Slot 4 asks for M1 mod N and slot 3 then for a forwarded value, with both loads waiting in the
// forward converter. Slot 3's stream must reach only slot 3's load, whichever ends first, and
// a stream whose load has not arrived yet must wait in rev.
void test_wanted_slot(Bench& tb) {
  std::string why;
  int cls = 4;
  Num n = modulus_of(cls);
  tb.keys[70][kN] = n;
  Num v = rand_below(add(n, n));
  tb.variables[{3, 12}] = v;
  tb.rev_words[4].clear();
  tb.rev_words[3].clear();
  tb.last_order.clear();
  tb.submit({kM1ModN, 4, 0, cls, 0, 0, 0, false, 70, kN});
  tb.submit({kToFwd, 3, 0, cls, 12, 0, 0, false, 70, kN});
  Done d4, d3;
  if (!tb.wait_done(3, &d3, 100000)) why = "forwarded value did not finish";
  else if (!tb.wait_done(4, &d4, 400000)) why = "m1 mod n did not finish";
  else if (tb.last_order.size() != 2 || tb.last_order[0] != 3) why = "the shorter stream did not end first";
  else if (!equal(from_words(tb.rev_words[3]), mod(v, n))) why = "slot 3 stream";
  else if (!equal(from_words(tb.rev_words[4]), mod(basis(cls).m1, n))) why = "slot 4 stream";

  // a stream waits until its load is parked
  if (why.empty()) {
    tb.run_until([&] { return tb.beats.empty(); }, 10000);
    tb.auto_park = false;
    tb.rev_words[3].clear();
    size_t dones = tb.dones.size();
    tb.submit({kToFwd, 3, 0, cls, 12, 0, 0, false, 70, kN});
    tb.run_until([] { return false; }, 20000);
    if (!tb.rev_words[3].empty() || tb.dones.size() != dones) why = "stream sent without a waiting load";
    tb.parked[3]++;
    tb.auto_park = true;
    if (why.empty() && !tb.wait_done(3, &d3, 100000)) why = "stream did not follow its load";
    else if (why.empty() && !equal(from_words(tb.rev_words[3]), mod(v, n))) why = "late stream value";
  }
  report("wanted_slot", why.empty() && tb.failure.empty(), why + tb.failure);
}

// flush in the middle of a conversion and of M1 mod N, then the slots work again
void test_flush(Bench& tb) {
  std::string why;
  int cls = 6;
  Num n = modulus_of(cls);
  tb.keys[90][kN] = n;
  tb.variables[{7, 20}] = rand_below(n);
  size_t writes = tb.writes.size(), dones = tb.dones.size();
  tb.submit({kStore, 7, 1, cls, 20, 0x700000, 0, false, 90, kN});
  tb.submit({kM1ModN, 6, 1, 4, 0, 0, 0, false, 90, kN});
  tb.run_until([] { return false; }, 3000);
  tb.top->i_flush_valid = 1;
  tb.top->i_flush_slot = 7;
  tb.tick();
  tb.top->i_flush_slot = 6;
  tb.tick();
  tb.top->i_flush_valid = 0;
  tb.active_by_slot.erase(7);
  tb.active_by_slot.erase(6);
  tb.run_until([] { return false; }, 20000);
  if (tb.dones.size() != dones || tb.writes.size() != writes) why = "flushed request completed";
  if (why.empty()) {
    Num v = rand_below(add(n, n));
    tb.variables[{7, 21}] = v;
    tb.submit({kStore, 7, 2, cls, 21, 0x710000, 0, false, 90, kN});
    Done d;
    if (!tb.wait_done(7, &d, 400000)) why = "store after flush did not finish";
    else if (!equal(value_from_bytes(tb.writes.back().bytes, false), mod(v, n))) why = "store after flush";
  }
  report("flush", why.empty() && tb.failure.empty(), why + tb.failure);
}

// key setup beside conversions of other slots, and a failed result write
void test_overlap(Bench& tb) {
  std::string why;
  int cls = 2;
  Num n = modulus_of(cls);
  tb.keys[100][kN] = n;
  tb.keys[31][kN] = rand_bits(1024, true);
  tb.rev_words[6].clear();
  tb.submit({kM1ModN, 6, 0, cls, 0, 0, 0, false, 31, kN});
  std::vector<Num> values;
  for (int s : {0, 1, 4, 5}) {
    values.push_back(rand_below(add(n, n)));
    tb.variables[{s, 30 + s}] = values.back();
    tb.submit({kStore, s, 0, cls, 30 + s, 0x200000ull + 0x1000ull * s, 0, false, 100, kN});
  }
  size_t first = tb.dones.size();
  if (!tb.run_until([&] { return tb.dones.size() >= first + 5; }, 3000000)) why = "requests did not finish";
  if (why.empty() && tb.dones.back().slot != 6) why = "key setup finished before the conversions";
  for (int i = 0; i < 4 && why.empty(); i++) {
    const WriteReq* w = nullptr;
    for (auto& x : tb.writes)
      if (x.addr == 0x200000ull + 0x1000ull * std::vector<int>{0, 1, 4, 5}[i]) w = &x;
    if (!w || !equal(value_from_bytes(w->bytes, false), mod(values[i], n))) why = "conversion beside key setup";
  }
  if (why.empty() && !equal(from_words(tb.rev_words[6]), mod(basis(cls).m1, tb.keys[31][kN])))
    why = "key setup beside conversions";
  for (int s : {0, 1, 4, 5, 6}) tb.active_by_slot.erase(s);
  if (why.empty()) {
    tb.write_error = true;
    tb.variables[{1, 40}] = Num(5);
    tb.submit({kStore, 1, 0, cls, 40, 0x300000, 0, false, 100, kN});
    Done d;
    if (!tb.wait_done(1, &d, 100000)) why = "store with write error did not finish";
    else if (d.status != kStDmaWrite) why = "write error status";
    tb.write_error = false;
  }
  report("overlap_and_write_error", why.empty() && tb.failure.empty(), why + tb.failure);
}

// reset in the middle of a conversion and of M1 mod N, then a request in the first cycle after
// the scrub
void test_reset(Bench& tb) {
  std::string why;
  int cls = 3;
  Num n = modulus_of(cls);
  tb.keys[77][kN] = n;
  tb.variables[{0, 60}] = rand_below(n);
  tb.submit({kStore, 0, 0, cls, 60, 0x500000, 0, false, 77, kN});
  tb.submit({kM1ModN, 6, 0, cls, 0, 0, 0, false, 77, kN});
  tb.load_operand(1, cls, n, kBelow, 77, kN);
  tb.run_until([] { return false; }, 700);

  tb.requests.clear();
  tb.beats.clear();
  tb.xfer_rsps.clear();
  tb.key_rds.clear();
  tb.wr_rsps.clear();
  tb.wr_active = false;
  tb.active_by_slot.clear();
  tb.parked.clear();
  tb.stream_in.clear();
  tb.top->i_rst_n = 0;
  for (int i = 0; i < 8; i++) tb.tick();
  tb.top->i_rst_n = 1;
  size_t dones = tb.dones.size(), writes = tb.writes.size(), checks = tb.checks.size();
  bool quiet = true;
  uint64_t scrub_cycles = 0;
  tb.top->i_rev_valid = 0;
  while (tb.top->o_scrubbing) {
    if (tb.top->o_rev_ready || tb.top->o_fwd_word_ready || tb.top->o_xfer_valid ||
        tb.top->o_krd_valid || tb.top->o_wr_req_valid || tb.top->o_wr_valid ||
        tb.top->o_rev_word_valid || tb.top->o_bits_valid || tb.top->o_rev_done_valid)
      quiet = false;
    tb.tick();
    scrub_cycles++;
  }
  if (!quiet) why = "port active during the scrub";
  if (why.empty()) {
    Num v = rand_below(add(add(n, n), n));
    tb.variables[{2, 61}] = v;
    tb.submit({kStore, 2, 0, cls, 61, 0x510000, 0, false, 77, kN});
    tb.drive();
    tb.top->i_clk = 0;
    tb.top->eval();
    if (!tb.top->o_rev_ready) why = "request refused in the first cycle after the scrub";
    Done d;
    if (why.empty() && !tb.wait_done(2, &d, 100000)) why = "store after reset did not finish";
    else if (why.empty() && (tb.dones.size() != dones + 1 || tb.writes.size() != writes + 1 ||
                             tb.checks.size() != checks))
      why = "work from before the reset completed";
    else if (why.empty() && !equal(value_from_bytes(tb.writes.back().bytes, false), mod(v, n)))
            why = "store after reset " + hex(value_from_bytes(tb.writes.back().bytes, false)) + " expected " + hex(mod(v, n));
  }
  report("reset", why.empty() && tb.failure.empty(), why + tb.failure);
}

// The entry the model expects after a load of value in class cls: its words most significant
// first in beats of four, zero past the operand.
std::vector<std::array<uint32_t, 4>> entry_of(const Num& value, int cls) {
  int words = kClasses[cls].bits / 32;
  std::vector<std::array<uint32_t, 4>> beats(32, std::array<uint32_t, 4>{0, 0, 0, 0});
  for (int i = 0; i < words; i++) beats[i / 4][i % 4] = word_of(value, words - 1 - i);
  return beats;
}

// read a slot's entry out through the spill port and check it against the model
std::string read_entry(Bench& tb, int slot, const std::vector<std::array<uint32_t, 4>>& expect, int count,
                       bool fresh, uint64_t limit = 2000, std::vector<EntryBeat>* got = nullptr) {
  size_t first = tb.entry_beats.size();
  tb.entry_reads.push_back(slot);
  if (!tb.run_until([&] { return tb.entry_beats.size() >= first + 32; }, limit))
    return "read-out of slot " + std::to_string(slot) + " did not finish " + tb.failure;
  for (int k = 0; k < 32; k++) {
    const EntryBeat& b = tb.entry_beats[first + k];
    if (b.slot != slot || b.index != k) return "beat " + std::to_string(k) + " slot or index";
    if (b.count != count || b.fresh != fresh)
      return "count " + std::to_string(b.count) + " fresh " + std::to_string(b.fresh) + " of slot " +
             std::to_string(slot) + ", expected " + std::to_string(count) + " " + std::to_string(fresh);
    if (b.words != expect[k]) return "data of beat " + std::to_string(k) + " of slot " + std::to_string(slot);
  }
  if (got) got->assign(tb.entry_beats.begin() + first, tb.entry_beats.begin() + first + 32);
  return "";
}

const std::vector<std::array<uint32_t, 4>> kEmptyEntry(32, std::array<uint32_t, 4>{0, 0, 0, 0});

void clear_entry(Bench& tb, int slot) {
  flush(tb, slot);
  tb.run_until([] { return false; }, 40);
}

// write a record's entry into a slot through the spill port
bool load_entry(Bench& tb, int slot, const std::vector<std::array<uint32_t, 4>>& beats, int count, bool fresh,
                uint64_t limit = 2000) {
  for (int k = 0; k < 32; k++) tb.entry_loads.push_back({slot, k, beats[k], count, fresh, 0});
  return tb.run_until([&] { return tb.entry_loads.empty(); }, limit);
}

// s_q of an RSA sign spilled between its halves: read out of slot 0, cleared, restored into slot 4
// and used there by the Garner step
void test_spill_garner(Bench& tb) {
  std::string why;
  int cls = 2, from = 0, to = 4;
  flush(tb, from);
  flush(tb, to);
  Num p = rand_bits(1024, true), q = rand_bits(1024, true);
  tb.keys[81][kP] = p;
  tb.keys[81][kQ] = q;
  Num h = rand_below(p), sq = rand_below(q);
  tb.load_operand(from, cls, sq, kNone, 0, kN);
  tb.run_until([&] { return tb.beats.empty(); }, 10000);
  std::vector<EntryBeat> record;
  why = read_entry(tb, from, entry_of(sq, cls), 32, false, 2000, &record);

  // a read-out leaves the entry as it was, and with every beat taken at once the first beat comes
  // 3 cycles after the request and the last 31 cycles later
  if (why.empty()) {
    tb.entry_ready_percent = 100;
    size_t first = tb.entry_beats.size();
    why = read_entry(tb, from, entry_of(sq, cls), 32, false);
    tb.entry_ready_percent = 75;
    if (why.empty()) {
      uint64_t to_first = tb.entry_beats[first].cycle - tb.entry_read_cycle;
      uint64_t to_last = tb.entry_beats[first + 31].cycle - tb.entry_read_cycle;
      if (to_first != 3 || to_last != 34)
        why = "read-out latency " + std::to_string(to_first) + " and " + std::to_string(to_last) + " cycles";
    }
  }

  // after the clear the converter compares against nothing
  if (why.empty()) {
    clear_entry(tb, from);
    why = read_entry(tb, from, kEmptyEntry, 0, false);
  }
  if (why.empty()) {
    tb.keys[82][kN] = q;
    tb.variables[{from, 14}] = sq;
    tb.submit({kCompare, from, 0, cls, 14, 0, 0, false, 82, kN});
    Done d;
    if (!tb.wait_done(from, &d, 100000)) why = "compare after the clear did not finish";
    else if (d.flag) why = "compare found the cleared operand";
  }
  if (why.empty()) {
    tb.variables[{from, 15}] = Num(0);
    tb.submit({kCompare, from, 0, cls, 15, 0, 0, false, 82, kN});
    Done d;
    if (!tb.wait_done(from, &d, 100000)) why = "compare with zero did not finish";
    else if (!d.flag) why = "cleared operand is not zero";
  }

  // the record's beats go into another slot, which then finishes the sign
  if (why.empty()) {
    std::vector<std::array<uint32_t, 4>> beats;
    for (auto& b : record) beats.push_back(b.words);
    if (!load_entry(tb, to, beats, record[0].count, record[0].fresh)) why = "restore load did not finish";
    else why = read_entry(tb, to, entry_of(sq, cls), 32, false);
  }
  if (why.empty()) {
    tb.variables[{to, 12}] = add(h, p);
    tb.submit({kGarner, to, 5, cls, 12, 0x980000, 7, false, 81, kP});
    Done d;
    Num expect = add(mul(q, h), sq);
    if (!tb.wait_done(to, &d, 200000)) why = "garner after the restore did not finish";
    else if (d.status != kStOk || tb.writes.back().nbytes != 256) why = "garner write";
    else if (!equal(value_from_bytes(tb.writes.back().bytes, false), expect))
      why = "garner value after the restore " + hex(value_from_bytes(tb.writes.back().bytes, false)) +
            " expected " + hex(expect);
  }
  report("spill_garner", why.empty() && tb.failure.empty(), why + tb.failure);
}

// the nonce of RV_BLIND with its fresh flag, and a short operand over a longer one of the slot
void test_spill_blind(Bench& tb) {
  std::string why;
  int cls = 0, from = 3, to = 6;
  flush(tb, from);
  flush(tb, to);
  Num n = modulus_of(cls);
  tb.keys[71][kN] = n;
  Num rho = rand_bits(64, false), k = rand_below(n);
  tb.load_operand(from, 6, rand_bits(4096, false), kNone, 0, kN);
  tb.beats.push_back(Beat{from, {0, 0, word_of(rho, 1), word_of(rho, 0)}, true, true, kNone, cls, 0, kN, true});
  tb.run_until([&] { return tb.beats.empty(); }, 10000);
  std::vector<std::array<uint32_t, 4>> expect(kEmptyEntry);
  expect[0] = {0, 0, word_of(rho, 1), word_of(rho, 0)};
  std::vector<EntryBeat> record;
  why = read_entry(tb, from, expect, 4, true, 2000, &record);
  if (why.empty()) {
    clear_entry(tb, from);
    why = read_entry(tb, from, kEmptyEntry, 0, false);
  }
  if (why.empty()) {
    std::vector<std::array<uint32_t, 4>> beats;
    for (auto& b : record) beats.push_back(b.words);
    if (!load_entry(tb, to, beats, record[0].count, record[0].fresh)) why = "restore load did not finish";
  }
  if (why.empty()) {
    tb.variables[{to, 11}] = k;
    tb.bit_words[to].clear();
    tb.submit({kBlind, to, 0, cls, 11, 0, 0, false, 71, kN});
    Done d;
    Num expect_bits = add(k, mul(rho, n));
    if (!tb.wait_done(to, &d, 100000)) why = "blind after the restore did not finish";
    else if (!equal(from_words(tb.bit_words[to]), expect_bits))
      why = "blind value after the restore " + hex(from_words(tb.bit_words[to])) + " expected " +
            hex(expect_bits);
  }
  // the blind used the nonce up
  if (why.empty()) why = read_entry(tb, to, expect, 4, false);
  report("spill_blind", why.empty() && tb.failure.empty(), why + tb.failure);
}

// Read-outs and a restore load while other slots convert, compare against their operands and
// take a load, so both ports of the operand buffer are contended. Everything must finish right.
void test_spill_beside_jobs(Bench& tb) {
  std::string why;
  int cmp_slot = 7, store_slot = 0, read_slot = 2, restore_slot = 4, load_slot = 6;
  for (int s : {cmp_slot, store_slot, read_slot, restore_slot, load_slot}) flush(tb, s);
  Num n = modulus_of(6), m = modulus_of(0);
  tb.keys[72][kN] = n;
  tb.keys[73][kN] = m;
  Num v = rand_below(n), kept = rand_bits(1536, false), moved = rand_bits(2048, false);
  Num incoming = rand_bits(4096, false), stored = rand_below(m);
  tb.variables[{cmp_slot, 9}] = v;
  tb.variables[{store_slot, 10}] = stored;
  tb.load_operand(cmp_slot, 6, v, kNone, 0, kN);
  tb.load_operand(read_slot, 3, kept, kNone, 0, kN);
  tb.run_until([&] { return tb.beats.empty(); }, 10000);

  size_t dones = tb.dones.size();
  tb.submit({kCompare, cmp_slot, 0, 6, 9, 0, 0, false, 72, kN});
  tb.submit({kStore, store_slot, 0, 0, 10, 0xa00000, 0, false, 73, kN});
  std::vector<std::array<uint32_t, 4>> moved_beats = entry_of(moved, 4);
  for (int k = 0; k < 32; k++) tb.entry_loads.push_back({restore_slot, k, moved_beats[k], 64, false, 0});
  tb.load_operand(load_slot, 6, incoming, kNone, 0, kN);
  int reads = 0;
  uint64_t longest = 0;
  while (why.empty() && tb.dones.size() < dones + 2) {
    uint64_t start = tb.cycle;
    why = read_entry(tb, read_slot, entry_of(kept, 3), 48, false);
    longest = std::max(longest, tb.cycle - start);
    reads++;
    if (reads > 2000) why = "requests beside the read-outs did not finish";
  }
  bool compared = false, stored_ok = false;
  for (size_t i = dones; i < tb.dones.size(); i++) {
    if (tb.dones[i].slot == cmp_slot) compared = tb.dones[i].flag;
    if (tb.dones[i].slot == store_slot) stored_ok = true;
  }
  tb.active_by_slot.erase(cmp_slot);
  tb.active_by_slot.erase(store_slot);
  if (why.empty() && !compared) why = "compare beside the read-outs";
  if (why.empty() && (!stored_ok || !equal(value_from_bytes(tb.writes.back().bytes, false), stored)))
    why = "store beside the read-outs";
  if (why.empty() && !tb.run_until([&] { return tb.entry_loads.empty() && tb.beats.empty(); }, 5000))
    why = "restore load and operand load did not finish";
  if (why.empty()) why = read_entry(tb, restore_slot, moved_beats, 64, false);
  if (why.empty()) why = read_entry(tb, load_slot, entry_of(incoming, 6), 128, false);
  if (why.empty() && longest > 400) why = "a read-out took " + std::to_string(longest) + " cycles";
  report("spill_beside_jobs", why.empty() && tb.failure.empty(), why + tb.failure);
}

// reset in the middle of a read-out, then a read-out and a restore load in the first cycle after
// the scrub
void test_spill_reset(Bench& tb) {
  std::string why;
  int slot = 5;
  flush(tb, slot);
  Num value = rand_bits(3072, false);
  tb.load_operand(slot, 5, value, kNone, 0, kN);
  tb.run_until([&] { return tb.beats.empty(); }, 10000);
  tb.entry_ready_percent = 30;
  size_t first = tb.entry_beats.size();
  tb.entry_reads.push_back(slot);
  tb.run_until([&] { return tb.entry_beats.size() >= first + 10; }, 2000);
  tb.entry_ready_percent = 75;
  if (tb.entry_beats.size() < first + 10) why = "read-out did not start";

  tb.entry_reads.clear();
  tb.entry_loads.clear();
  tb.entry_load_offered = false;
  tb.top->i_rst_n = 0;
  for (int i = 0; i < 8; i++) tb.tick();
  tb.top->i_rst_n = 1;
  size_t beats = tb.entry_beats.size();
  bool quiet = true;
  tb.entry_loads.push_back({2, 0, {1, 2, 3, 4}, 0, false, 0});
  tb.entry_reads.push_back(slot);
  tb.entry_load_offered = true;
  tb.entry_load_percent = 100;
  while (tb.top->o_scrubbing) {
    if (tb.top->o_ob_read_ready || tb.top->o_ob_beat_valid || tb.top->o_ob_load_ready) quiet = false;
    tb.tick();
  }
  if (why.empty() && !quiet) why = "spill port active during the scrub";
  if (why.empty() && tb.entry_beats.size() != beats) why = "beats of the read-out before the reset arrived";
  if (why.empty()) {
    tb.drive();
    tb.top->i_clk = 0;
    tb.top->eval();
    if (!tb.top->o_ob_read_ready || !tb.top->o_ob_load_ready)
      why = "spill port refused a transfer in the first cycle after the scrub";
  }
  tb.entry_load_percent = 75;
  if (why.empty()) {
    std::vector<std::array<uint32_t, 4>> load(kEmptyEntry);
    load[0] = {1, 2, 3, 4};
    tb.run_until([&] { return tb.entry_beats.size() >= beats + 32; }, 2000);
    for (int k = 1; k < 32; k++) tb.entry_loads.push_back({2, k, load[k], 4, true, 0});
    tb.run_until([&] { return tb.entry_loads.empty(); }, 2000);
    size_t before = tb.entry_beats.size();
    if (before != beats + 32) why = "read-out after the scrub did not finish";
    for (size_t i = beats; i < before && why.empty(); i++) {
      const EntryBeat& b = tb.entry_beats[i];
      if (b.slot != slot || b.index != int(i - beats) || b.count != 0 || b.fresh || b.words != kEmptyEntry[0])
        why = "entry survived the reset";
    }
    if (why.empty()) why = read_entry(tb, 2, load, 4, true);
  }
  report("spill_reset", why.empty() && tb.failure.empty(), why + tb.failure);
}

// cycles from request to completion with every port always ready
void measure(Bench& tb) {
  tb.ready_percent = 100;
  for (int cls = 0; cls < 7; cls++) {
    Num n = modulus_of(cls);
    tb.keys[110][kN] = n;
    tb.variables[{0, 50}] = rand_below(n);
    tb.submit({kStore, 0, 0, cls, 50, 0x400000, 0, false, 110, kN});
    uint64_t start = tb.cycle;
    Done d;
    tb.wait_done(0, &d, 400000);
    uint64_t store = d.cycle - start;
    tb.submit({kZeroTest, 0, 0, cls, 50, 0, 0, false, 110, kN});
    start = tb.cycle;
    tb.wait_done(0, &d, 400000);
    uint64_t zero = d.cycle - start;
    tb.keys[110][kN] = n;
    tb.submit({kM1ModN, 0, 0, cls, 0, 0, 0, false, 110, kN});
    start = tb.cycle;
    tb.wait_done(0, &d, 2000000);
    std::printf("cycles c%d: store %llu zero_test %llu m1_mod_n %llu\n", kClasses[cls].bits,
                (unsigned long long)store, (unsigned long long)zero,
                (unsigned long long)(d.cycle - start));
  }
  tb.ready_percent = 75;
}

}  // namespace

int main(int argc, char** argv) {
  Bench tb;
  tb.context->commandArgs(argc, argv);
  tb.top->i_flush_valid = 0;
  tb.top->i_flush_slot = 0;
  tb.reset();

  bool only_quick = false;
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]) == "quick") only_quick = true;

  for (int cls = 0; cls < 7; cls++) test_conversion(tb, cls);
  for (int cls = 0; cls < 7; cls++) test_range(tb, cls);
  test_key_to_fwd(tb);
    test_bits(tb);
  test_bits_order(tb);
  test_compare_mod(tb);
  test_blind_garner(tb);
  test_wanted_slot(tb);
  for (int cls = 0; cls < 7; cls++) {
    int bits = kClasses[cls].bits;
    test_m1(tb, cls, add(shl(Num(1), bits - 1), Num(1)), "bottom");
    if (!only_quick) test_m1(tb, cls, sub(shl(Num(1), bits), Num(1)), "top");
    if (!only_quick) test_m1(tb, cls, add(shl(Num(1), kClasses[cls].min_bits - 1), Num(1)), "min");
  }
  test_flush(tb);
    test_overlap(tb);
  test_reset(tb);
  test_spill_garner(tb);
  test_spill_blind(tb);
  test_spill_beside_jobs(tb);
  test_spill_reset(tb);
  if (!only_quick) measure(tb);

  tb.top->final();
  if (g_failures == 0) std::printf("PASS rev\n");
  else std::printf("FAIL rev: %d test(s) failed\n", g_failures);
  return g_failures == 0 ? 0 : 1;
}
