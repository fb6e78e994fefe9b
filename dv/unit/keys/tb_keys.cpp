#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "Vwdw_keys.h"
#include "bits.h"
#include "verilated.h"

namespace {

enum Op { OP_NONE = 0, OP_MODEXP = 1, OP_RSA_PUB = 2, OP_RSA_SIGN = 3, OP_ECDSA_SIGN = 4, OP_ECDH = 6,
          OP_KEY_SETUP = 8, OP_KEY_DELETE = 9 };
enum Status { ST_OK = 0, ST_KEY_INVALID = 5, ST_DMA_READ = 10 };
enum KeyType { KT_NONE = 0, KT_MOD = 1, KT_RSA_PUB = 2, KT_RSA_CRT = 3, KT_EC_PRIV = 4, KT_X25519 = 5 };
enum Check { KCHK_OK = 0, KCHK_OWNER = 1, KCHK_INVALID = 2, KCHK_WAIT = 3 };
enum Comp { KC_N = 0, KC_E = 1, KC_P = 2, KC_Q = 3, KC_DP = 4, KC_DQ = 5, KC_QINV = 6, KC_D = 7 };
enum Cmd { KCMD_SETUP_BEGIN = 0, KCMD_SETUP_END = 1, KCMD_DELETE = 2 };
enum KeyReq { KR_LOAD = 0, KR_STORE = 1, KR_BITS = 2 };

const int kBytes[7] = {32, 48, 128, 192, 256, 384, 512};
const int kChannels[7] = {9, 13, 33, 49, 65, 97, 129};
const int kLowBits[7] = {129, 257, 385, 1025, 1537, 2049, 3073};

int cls_lanes(int cls) { return cls <= 1 ? 16 : cls <= 3 ? 32 : 64; }
int cls_slots(int cls) { return cls <= 1 ? 1 : cls == 6 ? 3 : 2; }

int granules(int type, int cls) {
  static const int mod[7] = {1, 2, 4, 5, 7, 10, 14};
  if (type == KT_MOD || type == KT_RSA_PUB) return mod[cls];
  if (type == KT_RSA_CRT) return cls == 4 ? 11 : cls == 5 ? 15 : 20;
  return 1;
}

using Big = std::vector<uint32_t>;  // least significant word first

Big to_words(const BIGNUM* value, int words) {
  Big out(words, 0);
  std::vector<unsigned char> bytes(words * 4);
  BN_bn2binpad(value, bytes.data(), words * 4);
  for (int w = 0; w < words; w++) {
    int at = (words - 1 - w) * 4;
    out[w] = (uint32_t(bytes[at]) << 24) | (bytes[at + 1] << 16) | (bytes[at + 2] << 8) | bytes[at + 3];
  }
  return out;
}

void append_be(std::vector<uint8_t>& blob, const Big& value) {
  for (int w = int(value.size()) - 1; w >= 0; w--)
    for (int b = 3; b >= 0; b--) blob.push_back(uint8_t(value[w] >> (8 * b)));
}

struct Key {
  int owner = -1;
  int type = KT_NONE;
  int cls = 0;
  bool valid = false;
  bool first = false;
  int count = 0;
  int state = 0;  // 0 idle, 1 marked and waiting, 2 under change
  int uses = 0;
  bool lock = false;
  std::map<int, Big> comps;
};

struct Beat {
  uint8_t data[16];
  bool last;
  bool err;
};

class Bench {
 public:
  explicit Bench(unsigned seed) : rng_(seed) {
    ctx_ = new VerilatedContext;
    dut_ = new Vwdw_keys(ctx_);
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

  std::string failure_;
  long cycle_ = 0;
  Key model_[96];
  std::map<uint64_t, uint8_t> memory_;
  bool error_next_read_ = false;
  std::map<std::tuple<int, int, int, int>, uint64_t> bank_;
  int bank_writes_ = 0;
  std::vector<uint32_t> bits_;
  bool bits_last_ = false;
  bool boot_done_ = false;

  void reset() {
    dut_->i_rst_n = 0;
    for (int i = 0; i < 4; i++) cycle();
    dut_->i_rst_n = 1;
  }

  void cycle() {
    drive();
    dut_->i_clk = 0;
    dut_->eval();
    observe();
    dut_->i_clk = 1;
    dut_->eval();
    cycle_++;
  }

  void run(int n) {
    for (int i = 0; i < n && failure_.empty(); i++) cycle();
  }

  bool scrubbing() { return dut_->o_scrubbing; }

  // key check, answered one cycle later
  int check(int op, int cls, int type, bool kib, int handle, int tenant) {
    chk_req_ = (uint32_t(op) << 23) | (cls << 20) | (type << 16) | (kib << 15) | (handle << 8) | tenant;
    chk_send_ = true;
    cycle();
    cycle();
    if (op == OP_NONE) return -1;
    if (!chk_seen_) fail("key check not answered in one cycle");
    chk_seen_ = false;
    return chk_answer_;
  }

  void use(bool acquire, bool lock, int handle) {
    use_req_ = (acquire << 8) | (lock << 7) | handle;
    use_send_ = true;
    cycle();
  }

  int command(int cmd, bool ok, int type, int cls, int handle, int tenant, uint64_t blob, int slot = 1, int gen = 3) {
    set_bits(cmd_req_, 110, 2, cmd);
    set_bits(cmd_req_, 109, 1, ok);
    set_bits(cmd_req_, 105, 4, type);
    set_bits(cmd_req_, 102, 3, cls);
    set_bits(cmd_req_, 95, 7, handle);
    set_bits(cmd_req_, 87, 8, tenant);
    set_bits(cmd_req_, 84, 3, slot);
    set_bits(cmd_req_, 80, 4, gen);
    set_bits(cmd_req_, 64, 16, 0x4321);
    set_bits(cmd_req_, 0, 64, blob);
    cmd_send_ = true;
    cmd_done_ = -1;
    expect_tag_ = ((type == KT_MOD || type == KT_RSA_PUB || type == KT_RSA_CRT) ? 0x80 : 0) | (slot << 4) | gen;
    for (int i = 0; i < 20000 && cmd_done_ < 0 && failure_.empty(); i++) cycle();
    if (cmd_done_ < 0) fail("key command did not finish");
    return cmd_done_;
  }

  void key_req(int op, int slot, int cls, int seg_mask, int handle, int half, int vec, int comp, int var) {
    uint64_t r = (uint64_t(op) << 35) | (uint64_t(slot) << 32) | (uint64_t(7) << 28) | (uint64_t(cls) << 25) |
                 (uint64_t(seg_mask) << 21) | (uint64_t(handle) << 14) | (uint64_t(half) << 13) |
                 (uint64_t(vec) << 10) | (uint64_t(comp) << 7) | uint64_t(var);
    kreq_ = r;
    kreq_send_ = true;
    kreq_done_ = false;
    kreq_slot_ = slot;
    bits_.clear();
    bits_last_ = false;
    for (int i = 0; i < 40000 && !kreq_done_ && failure_.empty(); i++) cycle();
    if (!kreq_done_) fail("sequencer request did not finish");
  }

  uint32_t read_word(int handle, int comp, int word) {
    krd_queue_.push_back((handle << 10) | (comp << 7) | word);
    krd_answers_.clear();
    for (int i = 0; i < 100 && krd_answers_.empty(); i++) cycle();
    if (krd_answers_.empty()) fail("read port did not answer");
    return krd_answers_.empty() ? 0 : krd_answers_.front();
  }

  // burst of reads, answered in order
  std::vector<uint32_t> read_words(int handle, int comp, int words) {
    krd_answers_.clear();
    for (int w = 0; w < words; w++) krd_queue_.push_back((handle << 10) | (comp << 7) | w);
    for (int i = 0; i < 2000 && int(krd_answers_.size()) < words; i++) cycle();
    return krd_answers_;
  }

  // sys start-up handshake, acting as the scheduler
  bool sys_valid() { return dut_->o_sys_req_valid; }
  bool sys_ready() { return dut_->o_sys_ready; }
  std::vector<std::pair<int, int>> sys_taken_;
  bool sys_take_ = false;
  bool sys_done_send_ = false;
  bool sys_done_ok_ = true;

 private:
  std::mt19937 rng_;
  VerilatedContext* ctx_;
  Vwdw_keys* dut_;
  uint32_t chk_req_ = 0;
  bool chk_send_ = false;
  bool chk_seen_ = false;
  int chk_answer_ = 0;
  int use_req_ = 0;
  bool use_send_ = false;
  VlWide<4> cmd_req_{};
  bool cmd_send_ = false;
  int cmd_done_ = -1;
  int expect_tag_ = 0;
  uint64_t kreq_ = 0;
  bool kreq_send_ = false;
  bool kreq_done_ = false;
  int kreq_slot_ = 0;
  std::deque<int> krd_queue_;
  std::deque<int> krd_sent_;
  std::vector<uint32_t> krd_answers_;
  int krd_outstanding_ = 0;
  std::deque<Beat> beats_;
  bool rd_req_ready_ = false;
  bool rd_valid_ = false;
  bool xfer_ready_ = false;
  bool bits_ready_ = false;
  struct Response {
    int due;
    int seg;
    uint64_t data;
  };
  std::deque<Response> responses_;
  bool krd_valid_now_ = false;

  void drive() {
    dut_->i_boot_done = boot_done_;
    dut_->i_key_chk_valid = chk_send_;
    dut_->i_key_chk = chk_req_;
    dut_->i_key_use_valid = use_send_;
    dut_->i_key_use = use_req_;
    dut_->i_key_cmd_valid = cmd_send_;
    for (int i = 0; i < 4; i++) dut_->i_key_cmd[i] = cmd_req_[i];
    dut_->i_sys_req_ready = sys_take_ && rand(0, 2) == 0;
    dut_->i_sys_done_valid = sys_done_send_;
    dut_->i_sys_done_ok = sys_done_ok_;
    sys_done_send_ = false;
    dut_->i_key_req_valid = kreq_send_;
    dut_->i_key_req = kreq_;

    // dma read client
    rd_req_ready_ = rand(0, 2) == 0;
    dut_->i_rd_req_ready = rd_req_ready_;
    rd_valid_ = !beats_.empty() && rand(0, 3) != 0;
    dut_->i_rd_valid = rd_valid_;
    for (int i = 0; i < 5; i++) dut_->i_rd_data[i] = 0;
    if (!beats_.empty()) {
      const Beat& b = beats_.front();
      for (int k = 0; k < 16; k++) set_bits(dut_->i_rd_data, 10 + 8 * k, 8, b.data[k]);
      set_bits(dut_->i_rd_data, 9, 1, b.last);
      set_bits(dut_->i_rd_data, 8, 1, b.err);
    }

    // transfer bus
    xfer_ready_ = rand(0, 3) != 0;
    dut_->i_xfer_ready = xfer_ready_;
    dut_->i_xfer_rsp_valid = 0;
    for (int i = 0; i < 9; i++) dut_->i_xfer_rsp[i] = 0;
    if (!responses_.empty() && responses_.front().due <= cycle_) {
      const Response& r = responses_.front();
      dut_->i_xfer_rsp_valid = 1 << r.seg;
      set_bits(dut_->i_xfer_rsp, 66 * r.seg, 2, 1);
      set_bits(dut_->i_xfer_rsp, 66 * r.seg + 2, 64, r.data);
      responses_.pop_front();
    }
    bits_ready_ = rand(0, 2) != 0;
    dut_->i_bits_ready = bits_ready_;

    // read port, at most eight outstanding
    krd_valid_now_ = !krd_queue_.empty() && krd_outstanding_ < 8 && rand(0, 1);
    dut_->i_krd_valid = krd_valid_now_;
    dut_->i_krd = krd_valid_now_ ? krd_queue_.front() : 0;
    dut_->i_flush_valid = 0;
  }

  void observe() {
    if (chk_send_) {
      chk_send_ = false;
    } else if (dut_->o_key_chk_valid) {
      chk_seen_ = true;
      chk_answer_ = dut_->o_key_chk;
    }
    use_send_ = false;
    if (cmd_send_ && dut_->o_key_cmd_ready) cmd_send_ = false;
    if (dut_->o_key_cmd_done_valid) cmd_done_ = dut_->o_key_cmd_done_status;
    if (dut_->o_sys_req_valid && dut_->i_sys_req_ready)
      sys_taken_.push_back({dut_->o_sys_req_handle, dut_->o_sys_req_cls});
    if (kreq_send_ && dut_->o_key_req_ready) kreq_send_ = false;
    if (dut_->o_key_done_valid) {
      if (dut_->o_key_done_slot != kreq_slot_) fail("key request done for the wrong slot");
      kreq_done_ = true;
    }

    // blob reads
    if (dut_->o_rd_req_valid && rd_req_ready_) {
      uint64_t addr = get_bits(dut_->o_rd_req, 40, 64);
      int nbytes = int(get_bits(dut_->o_rd_req, 24, 16));
      int tag = int(get_bits(dut_->o_rd_req, 0, 8));
      if (tag != expect_tag_) fail("blob read tag");
      if (get_bits(dut_->o_rd_req, 8, 16) != 0x4321) fail("blob read requester ID");
      if (nbytes % 16 || addr % 16) fail("blob read not in whole beats");
      int count = nbytes / 16;
      int bad = error_next_read_ ? rand(0, count - 1) : -1;
      error_next_read_ = false;
      for (int i = 0; i < count; i++) {
        Beat b;
        for (int k = 0; k < 16; k++) b.data[k] = memory_.count(addr + 16 * i + k) ? memory_[addr + 16 * i + k] : 0;
        b.last = i == count - 1;
        b.err = i == bad;
        if (b.err)
          for (auto& byte : b.data) byte = 0;
        beats_.push_back(b);
      }
    }
    if (rd_valid_ && dut_->o_rd_ready) beats_.pop_front();

    // transfer bus
    if (dut_->o_xfer_valid && xfer_ready_) {
      VlWide<3> x;
      for (int i = 0; i < 3; i++) x[i] = dut_->o_xfer[i];
      int op = int(get_bits(x, 90, 2)), seg = int(get_bits(x, 88, 2)), mask = int(get_bits(x, 84, 4));
      int bank = int(get_bits(x, 83, 1)), lane = int(get_bits(x, 79, 4)), addr = int(get_bits(x, 68, 11));
      int half = int(get_bits(x, 66, 2)), src = int(get_bits(x, 0, 2));
      uint64_t data = get_bits(x, 2, 64);
      if (src != 1) fail("transfer without the key-store source");
      if (mask != (1 << seg)) fail("transfer segment mask");
      if (op == 0) {
        if (half != 3) fail("key load writes only half a word");
        bank_[{bank, seg, lane, addr}] = data;
        bank_writes_++;
      } else if (op == 1) {
        auto it = bank_.find({bank, seg, lane, addr});
        responses_.push_back({int(cycle_) + 7, seg, it == bank_.end() ? 0 : it->second});
      } else {
        fail("unexpected transfer operation");
      }
    }
    if (dut_->o_bits_valid && bits_ready_) {
      uint64_t w = dut_->o_bits;
      if (int(w >> 33) != kreq_slot_) fail("bit word for the wrong slot");
      if (bits_last_) fail("bit word after the last");
      bits_.push_back(uint32_t(w >> 1));
      bits_last_ = w & 1;
    }

    // read port
    if (krd_valid_now_) {
      krd_sent_.push_back(krd_queue_.front());
      krd_queue_.pop_front();
      krd_outstanding_++;
    }
    if (dut_->o_krd_valid) {
      if (krd_sent_.empty()) fail("read port answer without a request");
      else krd_sent_.pop_front();
      krd_outstanding_--;
      krd_answers_.push_back(dut_->o_krd_data);
    }
  }
};

// checks predicted by the model
int model_check(Key* keys, int op, int cls, int type, bool kib, int handle, int tenant) {
  if (op == OP_NONE) return -1;
  if (op == OP_KEY_SETUP) {
    int g = granules(type, cls);
    if (handle >= 96) return KCHK_INVALID;
    bool used = false, exact = false;
    for (int i = handle; i < handle + g; i++) {
      if (i >= 89) return KCHK_OWNER;
      if (keys[i].owner >= 0 && keys[i].owner != tenant) return KCHK_OWNER;
      if (keys[i].owner >= 0) used = true;
    }
    exact = keys[handle].first && keys[handle].valid && keys[handle].count == g;
    if (used && !exact) return KCHK_INVALID;
    if (!used) {
      for (int i = handle; i < handle + g; i++) keys[i].owner = tenant;
      Key& k = keys[handle];
      k.first = true;
      k.count = g;
      k.type = type;
      k.cls = cls;
      k.valid = false;
      k.state = 2;
      return KCHK_OK;
    }
    Key& k = keys[handle];
    if (k.state == 2) return KCHK_INVALID;
    k.state = k.uses ? 1 : 2;
    return k.uses ? KCHK_WAIT : KCHK_OK;
  }
  if (handle >= 96) return ((op == OP_ECDH || op == OP_ECDSA_SIGN) && kib) ? KCHK_OK : KCHK_INVALID;
  Key& k = keys[handle];
  if (op == OP_KEY_DELETE) {
    if (handle >= 89 || (k.owner >= 0 && k.owner != tenant)) return KCHK_OWNER;
    if (!k.first || !k.valid || k.state == 2) return KCHK_INVALID;
    k.state = k.uses ? 1 : 2;
    return k.uses ? KCHK_WAIT : KCHK_OK;
  }
  int need = op == OP_MODEXP ? KT_MOD : op == OP_RSA_PUB ? KT_RSA_PUB : op == OP_RSA_SIGN ? KT_RSA_CRT : KT_EC_PRIV;
  if ((op == OP_ECDH || op == OP_ECDSA_SIGN) && kib) return KCHK_OK;
  if (k.owner >= 0 && k.owner != tenant && k.owner != 0xff) return KCHK_OWNER;
  if (!k.first || !k.valid || k.type != need || k.cls != cls || k.state) return KCHK_INVALID;
  if (k.lock) return KCHK_WAIT;
  return KCHK_OK;
}

void model_free(Key* keys, int handle) {
  int g = keys[handle].count;
  for (int i = handle; i < handle + g; i++) keys[i] = Key();
}

struct Checker {
  Bench& b;
  int compares = 0;
  void chk(int op, int cls, int type, bool kib, int handle, int tenant, const char* what) {
    int expect = model_check(b.model_, op, cls, type, kib, handle, tenant);
    int got = b.check(op, cls, type, kib, handle, tenant);
    compares++;
    if (got != expect)
      b.fail(std::string(what) + ": check answered " + std::to_string(got) + ", model " + std::to_string(expect) +
             " (op " + std::to_string(op) + " cls " + std::to_string(cls) + " kib " + std::to_string(kib) +
             " handle " + std::to_string(handle) + " tenant " + std::to_string(tenant) + ")");
  }
  void acquire(int handle, bool lock) {
    b.use(true, lock, handle);
    b.model_[handle].uses++;
    if (lock) b.model_[handle].lock = true;
  }
  void release(int handle, bool lock) {
    b.use(false, lock, handle);
    b.model_[handle].uses--;
    if (lock) b.model_[handle].lock = false;
  }
};

std::mt19937 g_rng(11);

BIGNUM* random_bits(int bits, bool odd) {
  BIGNUM* v = BN_new();
  BN_rand(v, bits, BN_RAND_TOP_ONE, odd ? BN_RAND_BOTTOM_ODD : BN_RAND_BOTTOM_ANY);
  return v;
}

// places a blob in host memory and runs setup begin and end through the key store
struct Setup {
  int type;
  int cls;
  std::vector<uint8_t> blob;
  std::map<int, Big> comps;
};

uint64_t g_blob_addr = 0x100000;

int run_setup(Bench& b, Checker& c, int tenant, int handle, const Setup& s, int expect_status, bool dma_error,
              const char* what) {
  c.chk(OP_KEY_SETUP, s.cls, s.type, false, handle, tenant, what);
  uint64_t addr = g_blob_addr;
  g_blob_addr += 0x1000;
  for (size_t i = 0; i < s.blob.size(); i++) b.memory_[addr + i] = s.blob[i];
  b.error_next_read_ = dma_error;
  int status = b.command(KCMD_SETUP_BEGIN, false, s.type, s.cls, handle, tenant, addr);
  if (status != expect_status)
    b.fail(std::string(what) + ": setup status " + std::to_string(status) + " expected " + std::to_string(expect_status));
  bool ok = status == ST_OK;
  int end = b.command(KCMD_SETUP_END, ok, s.type, s.cls, handle, tenant, 0);
  if (end != ST_OK) b.fail(std::string(what) + ": setup end status");
  if (ok) {
    b.model_[handle].valid = true;
    b.model_[handle].state = 0;
    b.model_[handle].comps = s.comps;
    b.model_[handle].type = s.type;
    b.model_[handle].cls = s.cls;
  } else {
    model_free(b.model_, handle);
  }
  return status;
}

Setup make_mod(int type, int cls, bool even, bool short_len, int e) {
  Setup s{type, cls, {}, {}};
  int bits = short_len ? kLowBits[cls] - 1 : g_rng() % (kBytes[cls] * 8 - kLowBits[cls] + 1) + kLowBits[cls];
  BIGNUM* n = random_bits(bits, !even);
  if (even) BN_clear_bit(n, 0);
  s.comps[KC_N] = to_words(n, kBytes[cls] / 4);
  append_be(s.blob, s.comps[KC_N]);
  if (type == KT_RSA_PUB) {
    s.comps[KC_E] = {uint32_t(e), 0};
    append_be(s.blob, s.comps[KC_E]);
  }
  BN_free(n);
  return s;
}

Big minus_two(const Big& value) {
  Big out = value;
  uint64_t borrow = 2;
  for (auto& w : out) {
    uint64_t next = w < borrow ? 1 : 0;
    w = uint32_t(w - borrow);
    borrow = next;
  }
  return out;
}

// With long_borrow, p ends in the word 1 and q in the words 0, 1, so that p - 2 and q - 2 borrow
// across words.
Setup make_crt(int cls, bool bad_dp, bool long_borrow = false) {
  Setup s{KT_RSA_CRT, cls, {}, {}};
  int b = kBytes[cls], half = b / 2;
  BIGNUM* n = random_bits(b * 8, true);
  BIGNUM* p = random_bits(half * 8, true);
  BIGNUM* q = random_bits(half * 8 - 3, true);
  if (long_borrow) {
    BN_rshift(p, p, 32);
    BN_lshift(p, p, 32);
    BN_add_word(p, 1);
    BN_rshift(q, q, 64);
    BN_lshift(q, q, 64);
    BN_add_word(q, 1);
  }
  BIGNUM* dp = BN_new();
  BIGNUM* dq = BN_new();
  BIGNUM* qinv = BN_new();
  BN_rand_range(dp, p);
  BN_rand_range(dq, q);
  BN_rand_range(qinv, p);
  if (bad_dp) BN_copy(dp, p);
  s.comps[KC_N] = to_words(n, b / 4);
  s.comps[KC_E] = {65537, 0};
  s.comps[KC_P] = to_words(p, half / 4);
  s.comps[KC_Q] = to_words(q, half / 4);
  s.comps[KC_DP] = to_words(dp, half / 4);
  s.comps[KC_DQ] = to_words(dq, half / 4);
  s.comps[KC_QINV] = to_words(qinv, half / 4);
  for (int comp : {KC_N, KC_E, KC_P, KC_Q, KC_DP, KC_DQ, KC_QINV}) append_be(s.blob, s.comps[comp]);
  // the key store derives the Fermat exponent of the p half, read as component D
  s.comps[KC_D] = minus_two(s.comps[KC_P]);
  for (BIGNUM* v : {n, p, q, dp, dq, qinv}) BN_free(v);
  return s;
}

Big plus(const Big& value, uint32_t add) {
  Big out = value;
  uint64_t carry = add;
  for (auto& w : out) {
    uint64_t sum = uint64_t(w) + carry;
    w = uint32_t(sum);
    carry = sum >> 32;
  }
  return out;
}

// a crt key of class cls whose components the caller changes before the blob is formed
Setup crt_with(int cls, void (*change)(std::map<int, Big>&)) {
  Setup s = make_crt(cls, false);
  change(s.comps);
  s.blob.clear();
  for (int comp : {KC_N, KC_E, KC_P, KC_Q, KC_DP, KC_DQ, KC_QINV}) append_be(s.blob, s.comps[comp]);
  return s;
}

Big curve_order(int cls) {
  EC_GROUP* group = EC_GROUP_new_by_curve_name(cls == 0 ? NID_X9_62_prime256v1 : NID_secp384r1);
  Big out = to_words(EC_GROUP_get0_order(group), kBytes[cls] / 4);
  EC_GROUP_free(group);
  return out;
}

Setup make_ec(int cls, int which) {
  Setup s{KT_EC_PRIV, cls, {}, {}};
  EC_GROUP* group = EC_GROUP_new_by_curve_name(cls == 0 ? NID_X9_62_prime256v1 : NID_secp384r1);
  BIGNUM* d = BN_new();
  if (which == 0) BN_rand_range(d, EC_GROUP_get0_order(group));
  if (which == 1) BN_copy(d, EC_GROUP_get0_order(group));
  if (which == 2) BN_zero(d);
  if (which == 3) {
    BN_copy(d, EC_GROUP_get0_order(group));
    BN_sub_word(d, 1);
  }
  if (which == 0 && BN_is_zero(d)) BN_one(d);
  s.comps[KC_D] = to_words(d, kBytes[cls] / 4);
  append_be(s.blob, s.comps[KC_D]);
  BN_free(d);
  EC_GROUP_free(group);
  return s;
}

Setup make_x25519() {
  Setup s{KT_X25519, 0, {}, {}};
  Big value(8, 0);
  for (int i = 0; i < 32; i++) {
    uint8_t byte = uint8_t(g_rng());
    s.blob.push_back(byte);
    value[i / 4] |= uint32_t(byte) << (8 * (i % 4));
  }
  s.comps[KC_D] = value;
  return s;
}

void compare_key(Bench& b, int handle, const char* what) {
  Key& k = b.model_[handle];
  for (auto& kv : k.comps) {
    int words = int(kv.second.size());
    std::vector<uint32_t> got = b.read_words(handle, kv.first, words + 1);
    if (int(got.size()) != words + 1) {
      b.fail(std::string(what) + ": read port lost answers");
      return;
    }
    for (int w = 0; w < words; w++)
      if (got[w] != kv.second[w]) {
        b.fail(std::string(what) + ": component " + std::to_string(kv.first) + " word " + std::to_string(w));
        return;
      }
    // the read port names 128 words, so a C4096 N has no word past its end
    if (got[words] != 0 && words < 128)
      b.fail(std::string(what) + ": word past a component is not zero");
  }

  // components the key does not hold
  for (int comp = KC_N; comp <= KC_D && b.failure_.empty(); comp++) {
    if (k.comps.count(comp)) continue;
    int words = kBytes[k.cls] / 4;
    std::vector<uint32_t> got = b.read_words(handle, comp, words);
    if (int(got.size()) != words) {
      b.fail(std::string(what) + ": read port lost answers");
      return;
    }
    for (int w = 0; w < words; w++)
      if (got[w] != 0) {
        b.fail(std::string(what) + ": absent component " + std::to_string(comp) + " word " + std::to_string(w));
        return;
      }
  }
}

bool report(Bench& b, const char* name, const std::string& detail) {
  if (!b.failure_.empty()) {
    std::printf("FAIL %s: %s\n", name, b.failure_.c_str());
    return false;
  }
  std::printf("PASS %s (%s)\n", name, detail.c_str());
  return true;
}

// scrub, then the start-up blobs and system setup requests
bool startup(Bench& b, Checker& c, long* scrub_cycles) {
  b.reset();
  long start = b.cycle_;
  while (b.scrubbing() && b.cycle_ - start < 20000) b.cycle();
  *scrub_cycles = b.cycle_ - start;
  if (*scrub_cycles < 12288 || *scrub_cycles > 16384) b.fail("scrub length " + std::to_string(*scrub_cycles));
  b.run(50);
  if (b.sys_valid()) b.fail("system setup requested before the boot table");
  b.boot_done_ = true;
  b.sys_take_ = true;
  const int handles[5] = {89, 90, 91, 93, 95};
  const int classes[5] = {0, 0, 1, 1, 0};
  for (int k = 0; k < 5 && b.failure_.empty(); k++) {
    for (int i = 0; i < 2000 && int(b.sys_taken_.size()) <= k; i++) b.cycle();
    if (int(b.sys_taken_.size()) <= k) {
      b.fail("system setup request missing");
      break;
    }
    if (b.sys_taken_[k].first != handles[k] || b.sys_taken_[k].second != classes[k])
      b.fail("system setup request order");
    Key& m = b.model_[handles[k]];
    m.owner = 0xff;
    m.first = true;
    m.type = KT_MOD;
    m.cls = classes[k];
    m.count = classes[k] ? 2 : 1;
    m.state = 2;
    if (classes[k]) b.model_[handles[k] + 1].owner = 0xff;
    c.chk(OP_MODEXP, classes[k], 0, false, handles[k], 3, "system key under setup");
    if (b.command(KCMD_SETUP_BEGIN, false, KT_MOD, classes[k], handles[k], 0xff, 0) != ST_OK)
      b.fail("system setup begin");
    if (b.command(KCMD_SETUP_END, true, KT_MOD, classes[k], handles[k], 0xff, 0) != ST_OK)
      b.fail("system setup end");
    m.valid = true;
    m.state = 0;
    if (k < 4 && b.sys_ready()) b.fail("system keys ready early");
    b.sys_done_send_ = true;
    b.run(2);
  }
  b.sys_take_ = false;
  b.run(4);
  if (!b.sys_ready()) b.fail("system keys not ready");

  // constants against OpenSSL
  for (int curve = 0; curve < 2; curve++) {
    EC_GROUP* group = EC_GROUP_new_by_curve_name(curve == 0 ? NID_X9_62_prime256v1 : NID_secp384r1);
    BIGNUM *p = BN_new(), *a = BN_new(), *bb = BN_new();
    BIGNUM *gx = BN_new(), *gy = BN_new();
    EC_GROUP_get_curve(group, p, a, bb, nullptr);
    EC_POINT_get_affine_coordinates(group, EC_GROUP_get0_generator(group), gx, gy, nullptr);
    int words = kBytes[curve] / 4;
    b.model_[curve ? 91 : 89].comps[KC_N] = to_words(p, words);
    b.model_[curve ? 91 : 89].comps[KC_E] = to_words(bb, words);
    b.model_[curve ? 91 : 89].comps[KC_P] = to_words(gx, words);
    b.model_[curve ? 91 : 89].comps[KC_Q] = to_words(gy, words);
    b.model_[curve ? 93 : 90].comps[KC_N] = to_words(EC_GROUP_get0_order(group), words);
    b.model_[curve ? 93 : 90].comps[KC_E] = Big(words, 0);
    BN_free(p);
    BN_free(a);
    BN_free(bb);
    BN_free(gx);
    BN_free(gy);
    EC_GROUP_free(group);
  }
  BIGNUM* p25519 = BN_new();
  BN_set_bit(p25519, 255);
  BN_sub_word(p25519, 19);
  b.model_[95].comps[KC_N] = to_words(p25519, 8);
  b.model_[95].comps[KC_E] = Big(8, 0);
  b.model_[95].comps[KC_E][0] = 121665;
  BN_free(p25519);
  for (int h : handles) compare_key(b, h, "system constants");
  return b.failure_.empty();
}

bool test_startup() {
  Bench b(21);
  Checker c{b};
  long scrub = 0;
  startup(b, c, &scrub);
  c.chk(OP_MODEXP, 0, 0, false, 89, 3, "tenant names a system key");
  c.chk(OP_MODEXP, 1, 0, false, 89, 3, "system key of another class");
  c.chk(OP_KEY_DELETE, 0, 0, false, 90, 3, "delete of a system key");
  c.chk(OP_KEY_SETUP, 0, KT_MOD, false, 95, 3, "setup over a system key");
  c.chk(OP_KEY_SETUP, 1, KT_MOD, false, 88, 3, "setup range reaching the system granules");
  c.chk(OP_KEY_SETUP, 0, KT_EC_PRIV, false, 100, 3, "setup above the last granule");
  c.chk(OP_KEY_DELETE, 0, 0, false, 120, 3, "delete above the last granule");
  c.chk(OP_MODEXP, 0, 0, false, 127, 3, "use above the last granule");
  return report(b, "keys_startup", "scrub " + std::to_string(scrub) + " cycles, " + std::to_string(c.compares) + " checks");
}

bool test_setup() {
  Bench b(22);
  Checker c{b};
  long scrub = 0;
  startup(b, c, &scrub);
  int setups = 0;

  // moduli of every class, good and bad
  int handle = 0;
  for (int cls = 0; cls < 7 && b.failure_.empty(); cls++) {
    Setup good = make_mod(KT_MOD, cls, false, false, 0);
    run_setup(b, c, 4, handle, good, ST_OK, false, "modulus setup");
    compare_key(b, handle, "modulus readback");
    c.chk(OP_MODEXP, cls, 0, false, handle, 4, "modexp on own key");
    c.chk(OP_MODEXP, cls, 0, false, handle, 5, "modexp on a foreign key");
    c.chk(OP_MODEXP, (cls + 1) % 7, 0, false, handle, 4, "modexp of another class");
    if (granules(KT_MOD, cls) > 1) c.chk(OP_MODEXP, cls, 0, false, handle + 1, 4, "handle inside a key");
    handle += granules(KT_MOD, cls);
    setups++;
  }
  Setup even = make_mod(KT_MOD, 2, true, false, 0);
  run_setup(b, c, 4, 60, even, ST_KEY_INVALID, false, "even modulus");
  Setup shortm = make_mod(KT_MOD, 3, false, true, 0);
  run_setup(b, c, 4, 60, shortm, ST_KEY_INVALID, false, "short modulus");
  Setup pub = make_mod(KT_RSA_PUB, 4, false, false, 65537);
  run_setup(b, c, 4, 60, pub, ST_OK, false, "rsa public setup");
  compare_key(b, 60, "rsa public readback");
  Setup e_one = make_mod(KT_RSA_PUB, 4, false, false, 1);
  run_setup(b, c, 4, 70, e_one, ST_KEY_INVALID, false, "public exponent 1");
  Setup dma = make_mod(KT_MOD, 2, false, false, 0);
  run_setup(b, c, 4, 70, dma, ST_DMA_READ, true, "blob read error");
  c.chk(OP_MODEXP, 2, 0, false, 70, 4, "key after a failed setup");
  setups += 6;

  // crt keys and their range checks
  Setup crt = make_crt(4, false);
  run_setup(b, c, 6, 70, crt, ST_OK, false, "crt setup");
  compare_key(b, 70, "crt readback");
  Setup bad_crt = make_crt(5, true);
  c.chk(OP_KEY_SETUP, 5, KT_RSA_CRT, false, 60, 6, "crt over a foreign key");
  setups += 1;

  // curve scalars against the system orders
  for (int cls = 0; cls < 2; cls++) {
    for (int which = 0; which < 4; which++) {
      Setup ec = make_ec(cls, which);
      int expect = (which == 1 || which == 2) ? ST_KEY_INVALID : ST_OK;
      run_setup(b, c, 7, 82 + which, ec, expect, false, "ec scalar setup");
      if (expect == ST_OK) compare_key(b, 82 + which, "ec readback");
      setups++;
    }
  }
  Setup x = make_x25519();
  run_setup(b, c, 7, 88, x, ST_OK, false, "x25519 setup");
  compare_key(b, 88, "x25519 readback");

  // delete zeroizes: a new modulus over a deleted public key reads zero where e was
  c.chk(OP_KEY_DELETE, 4, 0, false, 60, 4, "delete public key");
  if (b.command(KCMD_DELETE, false, 0, 4, 60, 4, 0) != ST_OK) b.fail("delete status");
  model_free(b.model_, 60);
  c.chk(OP_RSA_PUB, 4, 0, false, 60, 4, "use after delete");
  Setup again = make_mod(KT_MOD, 4, false, false, 0);
  run_setup(b, c, 9, 60, again, ST_OK, false, "setup after delete");
  std::vector<uint32_t> e = b.read_words(60, KC_E, 64);
  for (uint32_t w : e)
    if (w) b.fail("deleted granules not zeroized");
  (void)bad_crt;
  return report(b, "keys_setup", std::to_string(setups) + " setups, " + std::to_string(c.compares) + " checks");
}

bool test_checks() {
  Bench b(23);
  Checker c{b};
  long scrub = 0;
  startup(b, c, &scrub);
  Setup m = make_mod(KT_MOD, 2, false, false, 0);
  run_setup(b, c, 4, 0, m, ST_OK, false, "key for checks");
  c.chk(OP_KEY_SETUP, 0, KT_EC_PRIV, false, 2, 5, "setup into a foreign key");
  c.chk(OP_KEY_SETUP, 0, KT_EC_PRIV, false, 2, 4, "setup overlapping own key");
  c.chk(OP_ECDSA_SIGN, 0, 0, true, 0, 4, "ecdsa sign with the key in the buffer");
  c.chk(OP_ECDSA_SIGN, 1, 0, true, 0, 5, "ecdsa sign with the key in the buffer, other tenant");

  // use count against delete
  c.acquire(0, false);
  c.chk(OP_KEY_DELETE, 2, 0, false, 0, 4, "delete of a used key");
  c.chk(OP_MODEXP, 2, 0, false, 0, 4, "use of a key waiting for delete");
  c.chk(OP_KEY_DELETE, 2, 0, false, 0, 4, "delete check repeated");
  c.release(0, false);
  c.chk(OP_KEY_DELETE, 2, 0, false, 0, 4, "delete after release");
  c.chk(OP_KEY_DELETE, 2, 0, false, 0, 4, "second delete of a key under change");
  if (b.command(KCMD_DELETE, false, 0, 2, 0, 4, 0) != ST_OK) b.fail("delete status");
  model_free(b.model_, 0);
  c.chk(OP_MODEXP, 2, 0, false, 0, 4, "use after delete");

  // blinding-pair lock
  Setup crt = make_crt(4, false);
  run_setup(b, c, 6, 10, crt, ST_OK, false, "crt key");
  c.chk(OP_RSA_SIGN, 4, 0, false, 10, 6, "sign on an idle key");
  c.acquire(10, true);
  c.chk(OP_RSA_SIGN, 4, 0, false, 10, 6, "sign on a locked key");
  c.release(10, true);
  c.chk(OP_RSA_SIGN, 4, 0, false, 10, 6, "sign after unlock");

  // a dropped head gives back the granules it claimed
  c.chk(OP_KEY_SETUP, 0, KT_EC_PRIV, false, 30, 6, "claim for a dropped head");
  c.chk(OP_KEY_SETUP, 0, KT_EC_PRIV, false, 30, 7, "claimed granule of another tenant");
  b.check(OP_NONE, 0, 0, false, 30, 6);
  b.model_[30] = Key();
  c.chk(OP_KEY_SETUP, 0, KT_EC_PRIV, false, 30, 7, "claim after the release");

  // random checks against the model, with claims and marks given back
  for (int i = 0; i < 400 && b.failure_.empty(); i++) {
    if (b.rand(0, 4) == 0) {
      int type = b.rand(0, 1) ? KT_EC_PRIV : KT_MOD, cls = b.rand(0, type == KT_MOD ? 6 : 1);
      int h = b.rand(0, 95), tenant = b.rand(4, 7);
      c.chk(OP_KEY_SETUP, cls, type, false, h, tenant, "random setup check");
      if (b.model_[h].first && b.model_[h].state && b.model_[h].owner == tenant) {
        b.check(OP_NONE, 0, 0, false, h, tenant);
        if (b.model_[h].valid)
          b.model_[h].state = 0;
        else
          model_free(b.model_, h);
      }
      continue;
    }
    int ops[] = {OP_MODEXP, OP_RSA_SIGN, OP_ECDSA_SIGN, OP_ECDH, OP_KEY_DELETE};
    int op = ops[b.rand(0, 4)];
    c.chk(op, b.rand(0, 6), 0, b.rand(0, 1), b.rand(0, 100), b.rand(4, 7), "random check");
    if (op == OP_KEY_DELETE) {
      for (int h = 0; h < 96; h++)
        if (b.model_[h].first && b.model_[h].state) {
          b.check(OP_NONE, 0, 0, false, h, b.model_[h].owner);
          if (b.model_[h].valid)
            b.model_[h].state = 0;
          else
            model_free(b.model_, h);
        }
    }
  }
  return report(b, "keys_checks", std::to_string(c.compares) + " checks");
}

bool test_vectors() {
  Bench b(24);
  Checker c{b};
  long scrub = 0;
  startup(b, c, &scrub);
  Setup m = make_mod(KT_MOD, 2, false, false, 0);
  run_setup(b, c, 4, 0, m, ST_OK, false, "vector key");
  Setup crt = make_crt(5, false);
  run_setup(b, c, 4, 20, crt, ST_OK, false, "crt vector key");
  int checked = 0;

  // the last two cases name a crt half by the whole job, which places it on the pair of its half
  struct Case {
    int handle, cls, slot, mask, half, vec, var_from, var_to, geometry, lead;
  } cases[] = {{0, 2, 5, 0xc, 0, 2, 5, 9, 2, 2},       {20, 3, 1, 0x3, 1, 6, 7, 11, 3, 0},
               {20, 3, 1, 0xc, 0, 5, 4, 30, 3, 2},     {89, 0, 6, 0x8, 0, 7, 8, 12, 0, 3},
               {91, 1, 3, 0x2, 0, 1, 20, 21, 1, 1},    {20, 5, 1, 0xf, 1, 5, 40, 41, 3, 2},
               {20, 5, 0, 0xf, 0, 4, 42, 43, 3, 0}};
  for (auto& k : cases) {
    int lanes = cls_lanes(k.geometry), slots = cls_slots(k.geometry), lead = k.lead;
    auto where = [&](int e, int var) {
      int lane = e % lanes;
      return std::make_tuple(k.slot & 1, lead + lane / 16, lane % 16, var * slots + e / lanes);
    };
    std::vector<uint64_t> values(kChannels[k.geometry]);
    for (int e = 0; e < kChannels[k.geometry]; e++) {
      values[e] = (uint64_t(b.rand(0, 0x7fffffff)) << 32) | uint32_t(b.rand(0, 0x7fffffff));
      b.bank_[where(e, k.var_from)] = values[e];
    }
    b.key_req(KR_STORE, k.slot, k.cls, k.mask, k.handle, k.half, k.vec, 0, k.var_from);
    int before = b.bank_writes_;
    b.key_req(KR_LOAD, k.slot, k.cls, k.mask, k.handle, k.half, k.vec, 0, k.var_to);
    if (b.bank_writes_ - before != kChannels[k.geometry]) b.fail("load wrote the wrong number of words");
    for (int e = 0; e < kChannels[k.geometry]; e++)
      if (b.bank_[where(e, k.var_to)] != values[e]) {
        b.fail("vector channel " + std::to_string(e) + " of case handle " + std::to_string(k.handle));
        break;
      }
    checked++;
  }

  // stored vectors leave the binary components alone
  compare_key(b, 0, "components after vector stores");
  compare_key(b, 20, "crt components after vector stores");

  // exponent words, most significant first, and the Fermat exponents p - 2 and q - 2 by half
  for (int comp : {int(KC_DP), int(KC_QINV), int(KC_E), int(KC_D), -1}) {
    int half = comp < 0 ? 1 : 0;
    b.key_req(KR_BITS, 2, 3, 0x3, 20, half, 0, comp < 0 ? KC_D : comp, 0);
    Big expect = comp < 0 ? minus_two(b.model_[20].comps[KC_Q]) : b.model_[20].comps[comp];
    if (b.bits_.size() != expect.size() || !b.bits_last_) b.fail("bit stream length");
    for (size_t i = 0; i < b.bits_.size() && i < expect.size(); i++)
      if (b.bits_[i] != expect[expect.size() - 1 - i]) b.fail("bit stream word " + std::to_string(i));
  }

  // Fermat exponents that borrow across words, in every CRT class
  for (int cls = 4; cls <= 6; cls++) {
    Setup borrow = make_crt(cls, false, true);
    run_setup(b, c, 6, 40, borrow, ST_OK, false, "crt setup with a long borrow");
    compare_key(b, 40, "crt readback with a long borrow");
    b.key_req(KR_BITS, 2, cls - 2, 0x3, 40, 1, 0, KC_D, 0);
    Big expect = minus_two(b.model_[40].comps[KC_Q]);
    for (size_t i = 0; i < b.bits_.size() && i < expect.size(); i++)
      if (b.bits_[i] != expect[expect.size() - 1 - i]) b.fail("q - 2 word " + std::to_string(i));
    c.chk(OP_KEY_DELETE, cls, 0, false, 40, 6, "delete crt key");
    if (b.command(KCMD_DELETE, false, 0, cls, 40, 6, 0) != ST_OK) b.fail("delete status");
    model_free(b.model_, 40);
  }
  return report(b, "keys_vectors", std::to_string(checked) + " vector round trips");
}

bool test_errors() {
  Bench b(25);
  Checker c{b};
  long scrub = 0;
  startup(b, c, &scrub);
  int setups = 0;

  // handles above the last granule, for every key size
  for (int handle = 96; handle < 128 && b.failure_.empty(); handle++) {
    int type = handle % 3 == 0 ? KT_EC_PRIV : handle % 3 == 1 ? KT_MOD : KT_RSA_CRT;
    int cls = type == KT_EC_PRIV ? handle % 2 : type == KT_MOD ? handle % 7 : 4 + handle % 3;
    c.chk(OP_KEY_SETUP, cls, type, false, handle, 4, "setup above the last granule");
  }

  // setup and delete over a key whose setup or delete is under way
  Setup m = make_mod(KT_MOD, 1, false, false, 0);
  run_setup(b, c, 4, 0, m, ST_OK, false, "key to change");
  c.chk(OP_KEY_SETUP, 1, KT_MOD, false, 0, 4, "setup replacing the key");
  c.chk(OP_KEY_SETUP, 1, KT_MOD, false, 0, 4, "second setup while the first is under way");
  c.chk(OP_KEY_DELETE, 1, 0, false, 0, 4, "delete while a setup is under way");
  c.chk(OP_MODEXP, 1, 0, false, 0, 4, "use while a setup is under way");
  b.check(OP_NONE, 0, 0, false, 0, 4);
  b.model_[0].state = 0;
  c.chk(OP_MODEXP, 1, 0, false, 0, 4, "use after the setup mark is released");
  c.chk(OP_KEY_DELETE, 1, 0, false, 0, 4, "delete of the key");
  c.chk(OP_KEY_SETUP, 1, KT_MOD, false, 0, 4, "setup while the delete is under way");
  c.chk(OP_KEY_SETUP, 1, KT_MOD, false, 0, 5, "setup of another tenant while the delete is under way");
  if (b.command(KCMD_DELETE, false, 0, 1, 0, 4, 0) != ST_OK) b.fail("delete status");
  model_free(b.model_, 0);

  // a setup waiting for the use count, then a second setup of the key
  run_setup(b, c, 4, 0, m, ST_OK, false, "key to change again");
  c.acquire(0, false);
  c.chk(OP_KEY_SETUP, 1, KT_MOD, false, 0, 4, "setup of a used key");
  c.chk(OP_KEY_SETUP, 1, KT_MOD, false, 0, 4, "second setup of a used key");
  c.release(0, false);
  b.check(OP_NONE, 0, 0, false, 0, 4);
  b.model_[0].state = 0;
  c.chk(OP_MODEXP, 1, 0, false, 0, 4, "use after the waiting setup is dropped");

  // claimed ranges of every size given back by a dropped head, then claimed by another tenant
  const int claim_types[4] = {KT_MOD, KT_RSA_PUB, KT_RSA_CRT, KT_EC_PRIV};
  for (int i = 0; i < 8 && b.failure_.empty(); i++) {
    int type = claim_types[i % 4];
    int cls = type == KT_EC_PRIV ? i % 2 : type == KT_RSA_CRT ? 4 + i % 3 : i % 7;
    int handle = 20 + 3 * i;
    c.chk(OP_KEY_SETUP, cls, type, false, handle, 6, "claim for a dropped head");
    for (int g = handle; g < handle + granules(type, cls) && g < 89; g++)
      c.chk(OP_KEY_SETUP, 0, KT_EC_PRIV, false, g, 7, "granule of the claim, other tenant");
    b.check(OP_NONE, 0, 0, false, handle, 7);
    c.chk(OP_KEY_SETUP, 0, KT_EC_PRIV, false, handle, 7, "claim kept against a release by another tenant");
    b.check(OP_NONE, 0, 0, false, handle, 6);
    model_free(b.model_, handle);
    for (int g = handle; g < handle + granules(type, cls) && g < 89; g++) {
      c.chk(OP_KEY_SETUP, 0, KT_EC_PRIV, false, g, 7, "granule after the release, other tenant");
      b.check(OP_NONE, 0, 0, false, g, 7);
      model_free(b.model_, g);
    }
  }

  // blob read errors on every key type
  Setup pub = make_mod(KT_RSA_PUB, 2, false, false, 65537);
  run_setup(b, c, 4, 10, pub, ST_DMA_READ, true, "rsa public blob read error");
  run_setup(b, c, 4, 10, make_crt(4, false), ST_DMA_READ, true, "crt blob read error");
  run_setup(b, c, 4, 10, make_ec(1, 0), ST_DMA_READ, true, "ec blob read error");
  run_setup(b, c, 4, 10, make_x25519(), ST_DMA_READ, true, "x25519 blob read error");
  run_setup(b, c, 4, 10, make_crt(4, false), ST_OK, false, "crt setup after the errors");
  compare_key(b, 10, "crt readback after the errors");
  c.chk(OP_KEY_DELETE, 4, 0, false, 10, 4, "delete crt key");
  if (b.command(KCMD_DELETE, false, 0, 4, 10, 4, 0) != ST_OK) b.fail("delete status");
  model_free(b.model_, 10);
  setups += 5;

  // blobs that break a rule of the key checks: even N, p or q, e even or below 3,
  // dp, dq or qinv at or above its prime, EC d at or above n
  Setup even_pub = make_mod(KT_RSA_PUB, 4, true, false, 65537);
  run_setup(b, c, 4, 10, even_pub, ST_KEY_INVALID, false, "even public modulus");
  Setup e_even = make_mod(KT_RSA_PUB, 4, false, false, 65536);
  run_setup(b, c, 4, 10, e_even, ST_KEY_INVALID, false, "even public exponent");
  struct CrtCase {
    const char* what;
    void (*change)(std::map<int, Big>&);
  } crt_cases[] = {
      {"crt even n", [](std::map<int, Big>& k) { k[KC_N][0] &= ~1u; }},
      {"crt even p", [](std::map<int, Big>& k) { k[KC_P][0] &= ~1u; }},
      {"crt even q", [](std::map<int, Big>& k) { k[KC_Q][0] &= ~1u; }},
      {"crt even e", [](std::map<int, Big>& k) { k[KC_E] = {65536, 0}; }},
      {"crt e of 1", [](std::map<int, Big>& k) { k[KC_E] = {1, 0}; }},
      {"crt dp of all ones", [](std::map<int, Big>& k) { k[KC_DP] = Big(k[KC_P].size(), 0xffffffffu); }},
      {"crt dp one above p", [](std::map<int, Big>& k) { k[KC_DP] = plus(k[KC_P], 1); }},
      {"crt dq of all ones", [](std::map<int, Big>& k) { k[KC_DQ] = Big(k[KC_Q].size(), 0xffffffffu); }},
      {"crt dq equal to q", [](std::map<int, Big>& k) { k[KC_DQ] = k[KC_Q]; }},
      {"crt qinv two above p", [](std::map<int, Big>& k) { k[KC_QINV] = plus(k[KC_P], 2); }},
      {"crt qinv equal to p", [](std::map<int, Big>& k) { k[KC_QINV] = k[KC_P]; }},
  };
  for (auto& cc : crt_cases) {
    for (int cls = 4; cls <= 6 && b.failure_.empty(); cls++) {
      Setup bad = crt_with(cls, cc.change);
      run_setup(b, c, 4, 10, bad, ST_KEY_INVALID, false, cc.what);
      setups++;
    }
  }
  for (int cls = 0; cls < 2; cls++) {
    Big n = curve_order(cls);
    Setup above{KT_EC_PRIV, cls, {}, {}};
    Big d = plus(n, 1);
    above.comps[KC_D] = d;
    append_be(above.blob, d);
    run_setup(b, c, 7, 82, above, ST_KEY_INVALID, false, "ec scalar n + 1");
    Setup ones{KT_EC_PRIV, cls, {}, {}};
    Big top(n.size(), 0xffffffffu);
    ones.comps[KC_D] = top;
    append_be(ones.blob, top);
    run_setup(b, c, 7, 82, ones, ST_KEY_INVALID, false, "ec scalar of all ones");
    setups += 2;
  }
  run_setup(b, c, 4, 10, make_crt(5, false), ST_OK, false, "crt setup after the bad blobs");
  compare_key(b, 10, "crt readback after the bad blobs");
  return report(b, "keys_errors", std::to_string(setups) + " setups, " + std::to_string(c.compares) + " checks");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string only = argc > 1 && argv[argc - 1][0] != '+' ? argv[argc - 1] : "";
  struct {
    const char* name;
    bool (*fn)();
  } tests[] = {{"startup", test_startup}, {"setup", test_setup}, {"checks", test_checks}, {"vectors", test_vectors},
               {"errors", test_errors}};
  bool ok = true;
  for (auto& t : tests)
    if (only.empty() || only == t.name) ok = t.fn() && ok;
  return ok ? 0 : 1;
}
