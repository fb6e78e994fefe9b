#include <openssl/bn.h>

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <regex>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_chan.h"
#include "verilated.h"

namespace {

// macro-instruction codes
enum Opcode {
  MO_MM = 0,
  MO_ADD = 1,
  MO_SUB = 2,
  MO_MULC = 3,
  MO_CSWAP = 4,
  MO_CSEL = 5,
  MO_MOV = 6,
  MO_ZERO = 7,
  MO_CHINV = 8,
  MO_TSEL = 9,
  MO_LDC = 10,
  MO_PMUL = 11,
  MO_NOP = 15
};

enum XferOp { XF_WRITE = 0, XF_READ = 1, XF_ZERO = 2, XF_CWRITE = 3 };

constexpr int kVarN = 0;
constexpr int kVarMmk = 1;
constexpr int kSegs = 4;
constexpr int kLanesPerSeg = 16;

struct ClassInfo {
  int bits;
  int h;
  int segs;
  int lanes;
  int slots;
  int min_bits;
  int budget_ii;
  int budget_latency;
};

const ClassInfo kClasses[7] = {
    {256, 9, 1, 16, 1, 129, 24, 90},        {384, 13, 1, 16, 1, 257, 32, 100},
    {1024, 33, 2, 32, 2, 385, 144, 185},    {1536, 49, 2, 32, 2, 1025, 208, 250},
    {2048, 65, 4, 64, 2, 1537, 272, 315},   {3072, 97, 4, 64, 2, 2049, 400, 445},
    {4096, 129, 4, 64, 3, 3073, 792, 835},
};

int failures = 0;
bool verbose = false;

void fail(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::fprintf(stderr, "error: ");
  std::vfprintf(stderr, fmt, args);
  std::fprintf(stderr, "\n");
  va_end(args);
  if (++failures > 20) {
    std::printf("FAIL chan: too many errors\n");
    std::exit(1);
  }
}

// BIGNUM helpers
struct BnCtx {
  BN_CTX* ctx = BN_CTX_new();
  ~BnCtx() { BN_CTX_free(ctx); }
};
BnCtx bn_ctx;

struct Bn {
  BIGNUM* v;
  Bn() : v(BN_new()) {}
  explicit Bn(uint64_t x) : v(BN_new()) { set(x); }
  Bn(const Bn& o) : v(BN_dup(o.v)) {}
  Bn& operator=(const Bn& o) {
    if (this != &o) BN_copy(v, o.v);
    return *this;
  }
  ~Bn() { BN_free(v); }
  void set(uint64_t x) {
    BN_set_word(v, x >> 32);
    BN_lshift(v, v, 32);
    BN_add_word(v, x & 0xffffffffu);
  }
  uint32_t mod(uint32_t m) const { return static_cast<uint32_t>(BN_mod_word(v, m)); }
  int bits() const { return BN_num_bits(v); }
};

Bn add(const Bn& a, const Bn& b) {
  Bn r;
  BN_add(r.v, a.v, b.v);
  return r;
}
Bn sub(const Bn& a, const Bn& b) {
  Bn r;
  BN_sub(r.v, a.v, b.v);
  return r;
}
Bn mul(const Bn& a, const Bn& b) {
  Bn r;
  BN_mul(r.v, a.v, b.v, bn_ctx.ctx);
  return r;
}
Bn div(const Bn& a, const Bn& b) {
  Bn r;
  BN_div(r.v, nullptr, a.v, b.v, bn_ctx.ctx);
  return r;
}
Bn mod(const Bn& a, const Bn& m) {
  Bn r;
  BN_nnmod(r.v, a.v, m.v, bn_ctx.ctx);
  return r;
}
Bn inv(const Bn& a, const Bn& m) {
  Bn r;
  if (!BN_mod_inverse(r.v, a.v, m.v, bn_ctx.ctx)) fail("no inverse");
  return r;
}
int cmp(const Bn& a, const Bn& b) { return BN_cmp(a.v, b.v); }
std::string hex(const Bn& a) {
  char* s = BN_bn2hex(a.v);
  std::string r(s);
  OPENSSL_free(s);
  return r;
}

uint32_t mulmod(uint32_t a, uint32_t b, uint32_t m) {
  return static_cast<uint32_t>(static_cast<uint64_t>(a) * b % m);
}
uint32_t powmod(uint32_t a, uint64_t e, uint32_t m) {
  uint64_t r = 1, x = a % m;
  while (e) {
    if (e & 1) r = r * x % m;
    x = x * x % m;
    e >>= 1;
  }
  return static_cast<uint32_t>(r);
}

// prime table: read from the package and checked against an independent search
std::vector<uint32_t> offsets;

bool is_prime64(uint64_t n) {
  Bn b(n);
  return BN_check_prime(b.v, bn_ctx.ctx, nullptr) == 1;
}

void load_primes(const std::string& rtl) {
  std::ifstream in(rtl + "/wdw_primes_pkg.sv");
  std::stringstream ss;
  ss << in.rdbuf();
  std::string text = ss.str();
  std::regex entry("13'd([0-9]+)");
  for (auto it = std::sregex_iterator(text.begin(), text.end(), entry); it != std::sregex_iterator();
       ++it) {
    offsets.push_back(static_cast<uint32_t>(std::stoul((*it)[1])));
  }
  std::vector<uint32_t> search;
  for (uint32_t c = 1; search.size() < 258; c++) {
    if (is_prime64((1ull << 32) - c)) search.push_back(c);
  }
  if (offsets != search) {
    std::printf("FAIL chan: prime table differs from the search\n");
    std::exit(1);
  }
}

uint32_t prime(int index) { return static_cast<uint32_t>((1ull << 32) - offsets[index]); }

// basis of a class and its constants, written from the definitions
struct Basis {
  int cls;
  ClassInfo info;
  std::vector<uint32_t> m1, m2;
  Bn M1, M2;
  std::vector<std::vector<uint32_t>> a_row, b_row;  // [e][j]
  std::vector<std::array<uint32_t, 5>> consts;
};

Basis make_basis(int cls) {
  Basis b;
  b.cls = cls;
  b.info = kClasses[cls];
  int h = b.info.h;
  b.M1.set(1);
  b.M2.set(1);
  for (int e = 0; e < h; e++) {
    b.m1.push_back(prime(2 * e));
    b.m2.push_back(prime(2 * e + 1));
    b.M1 = mul(b.M1, Bn(b.m1[e]));
    b.M2 = mul(b.M2, Bn(b.m2[e]));
  }
  b.a_row.assign(h, std::vector<uint32_t>(h));
  b.b_row.assign(h, std::vector<uint32_t>(h));
  b.consts.resize(h);
  for (int j = 0; j < h; j++) {
    Bn q1 = div(b.M1, Bn(b.m1[j]));
    Bn q2 = div(b.M2, Bn(b.m2[j]));
    for (int e = 0; e < h; e++) {
      b.a_row[e][j] = q1.mod(b.m2[e]);
      b.b_row[e][j] = q2.mod(b.m1[e]);
    }
  }
  for (int e = 0; e < h; e++) {
    Bn q1 = div(b.M1, Bn(b.m1[e]));
    Bn q2 = div(b.M2, Bn(b.m2[e]));
    b.consts[e][0] = mod(inv(q1, Bn(b.m1[e])), Bn(b.m1[e])).mod(b.m1[e]);
    b.consts[e][1] = b.M2.mod(b.m1[e]);
    b.consts[e][2] = inv(b.M1, Bn(b.m2[e])).mod(b.m2[e]);
    b.consts[e][3] = inv(q2, Bn(b.m2[e])).mod(b.m2[e]);
    b.consts[e][4] = b.M1.mod(b.m2[e]);
  }
  return b;
}

int cslice_base(int cls, int slot) {
  int base = 0;
  for (int c = 0; c < cls; c++) base += kClasses[c].slots * (2 * kClasses[c].h + 5);
  return base + slot * (2 * kClasses[cls].h + 5);
}

// residue vectors: index 0..h-1 of B1 and of B2
struct Residues {
  std::vector<uint32_t> r1, r2;
};

Residues residues(const Bn& x, const Basis& b) {
  Residues r;
  for (int e = 0; e < b.info.h; e++) {
    r.r1.push_back(x.mod(b.m1[e]));
    r.r2.push_back(x.mod(b.m2[e]));
  }
  return r;
}

Bn crt(const std::vector<uint32_t>& r, const std::vector<uint32_t>& m, const Bn& M) {
  Bn sum;
  for (size_t j = 0; j < m.size(); j++) {
    Bn q = div(M, Bn(m[j]));
    Bn t = inv(mod(q, Bn(m[j])), Bn(m[j]));
    uint32_t w = mulmod(r[j], t.mod(m[j]), m[j]);
    sum = add(sum, mul(q, Bn(w)));
  }
  return mod(sum, M);
}

// the simulated hardware
class Sim {
 public:
  struct Xfer {
    int op;
    int mask;
    int bank;
    int lane;
    int addr;
    int half;
    uint64_t data;
    int src;
  };
  struct Op {
    int code = MO_NOP;
    int dst = 0, a = 0, b = 0, imm = 0, bit = 0;
  };
  struct Event {
    uint64_t cycle;
    int value;
    bool b2;
  };

  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtb_chan> top;
  uint64_t cycle = 0;
  std::deque<Xfer> xq[kSegs];
  std::deque<Xfer> running_q[kSegs];
  int running_engine[kSegs] = {0, 0, 0, 0};
  int running_sent = 0;
  std::deque<std::pair<uint64_t, uint64_t>> rq[kSegs];
  std::deque<uint64_t> read_issue[kSegs];
  std::deque<Event> alphas[kSegs];
  std::deque<uint64_t> writes[kSegs];
  std::deque<Op> ops[kSegs];
  std::deque<uint64_t> accepts[kSegs];
  int read_latency = -1;

  Sim(int argc, char** argv) : ctx(new VerilatedContext) {
    ctx->commandArgs(argc, argv);
    top.reset(new Vtb_chan(ctx.get()));
  }

  static void setf(uint8_t& v, int lo, int w, uint64_t x) { v = static_cast<uint8_t>(put(v, lo, w, x)); }
  static void setf(uint16_t& v, int lo, int w, uint64_t x) { v = static_cast<uint16_t>(put(v, lo, w, x)); }
  static void setf(uint32_t& v, int lo, int w, uint64_t x) { v = static_cast<uint32_t>(put(v, lo, w, x)); }
  static void setf(uint64_t& v, int lo, int w, uint64_t x) { v = put(v, lo, w, x); }
  static uint64_t put(uint64_t v, int lo, int w, uint64_t x) {
    uint64_t m = (w == 64) ? ~0ull : ((1ull << w) - 1);
    return (v & ~(m << lo)) | ((x & m) << lo);
  }
  template <typename T>
  static uint64_t getf(T v, int lo, int w) {
    uint64_t m = (w == 64) ? ~0ull : ((1ull << w) - 1);
    return (static_cast<uint64_t>(v) >> lo) & m;
  }

  void reset() {
    top->i_ring_cfg = 0;
    top->i_op_valid = 0;
    top->i_cls = 0;
    top->i_bank = 0;
    top->i_zero = 0;
    top->i_seg_engine = 0;
    top->i_seg_active = 0;
    top->i_xf_valid = 0;
    top->i_rst_n = 0;
    for (int i = 0; i < 5; i++) tick();
    top->i_rst_n = 1;
    tick();
  }

  void config(int ring_cfg) { top->i_ring_cfg = ring_cfg; }

  void route(int seg, int engine, bool active) {
    setf(top->i_seg_engine, 2 * seg, 2, engine);
    setf(top->i_seg_active, seg, 1, active);
  }

  void engine(int e, int cls, int bank) {
    setf(top->i_cls, 3 * e, 3, cls);
    setf(top->i_bank, e, 1, bank);
  }

  void tick() {
    // transfer inputs
    top->i_xf_valid = 0;
    for (int s = 0; s < kSegs; s++) {
      Xfer x;
      if (!xq[s].empty()) {
        x = xq[s].front();
        xq[s].pop_front();
      } else if (!running_q[s].empty() && ((top->o_port_free >> running_engine[s]) & 1)) {
        // the running bank only while its engine leaves the port free
        x = running_q[s].front();
        running_q[s].pop_front();
        running_sent++;
      } else {
        continue;
      }
      setf(top->i_xf_valid, s, 1, 1);
      setf(top->i_xf_op, 2 * s, 2, x.op);
      setf(top->i_xf_mask, 4 * s, 4, x.mask);
      setf(top->i_xf_bank, s, 1, x.bank);
      setf(top->i_xf_lane, 4 * s, 4, x.lane);
      setf(top->i_xf_addr, 11 * s, 11, x.addr);
      setf(top->i_xf_half, 2 * s, 2, x.half);
      setf(top->i_xf_src, 2 * s, 2, x.src);
      top->i_xf_data[2 * s] = static_cast<uint32_t>(x.data);
      top->i_xf_data[2 * s + 1] = static_cast<uint32_t>(x.data >> 32);
      if (x.op == XF_READ) read_issue[s].push_back(cycle);
    }
    // operations
    top->i_op_valid = 0;
    for (int e = 0; e < kSegs; e++) {
      if (ops[e].empty()) continue;
      const Op& o = ops[e].front();
      setf(top->i_op_valid, e, 1, 1);
      setf(top->i_op_code, 4 * e, 4, o.code);
      setf(top->i_op_dst, 7 * e, 7, o.dst);
      setf(top->i_op_a, 7 * e, 7, o.a);
      setf(top->i_op_b, 7 * e, 7, o.b);
      setf(top->i_op_imm, 16 * e, 16, o.imm);
      setf(top->i_op_bit, e, 1, o.bit);
    }
    top->i_clk = 0;
    top->eval();
    uint8_t ready = top->o_op_ready;
    top->i_clk = 1;
    top->eval();
    for (int e = 0; e < kSegs; e++) {
      if (!ops[e].empty() && ((ready >> e) & 1)) {
        ops[e].pop_front();
        accepts[e].push_back(cycle);
      }
    }
    cycle++;
    for (int s = 0; s < kSegs; s++) {
      if ((top->o_rsp_valid >> s) & 1) {
        uint64_t d = (static_cast<uint64_t>(top->o_rsp_data[2 * s + 1]) << 32) | top->o_rsp_data[2 * s];
        rq[s].push_back({d, cycle});
        if (read_issue[s].empty()) {
          fail("unexpected read response on segment %d", s);
        } else {
          int lat = static_cast<int>(cycle - read_issue[s].front());
          read_issue[s].pop_front();
          if (read_latency < 0) read_latency = lat;
          if (lat != read_latency) fail("read latency %d, earlier %d", lat, read_latency);
        }
      }
      if ((top->o_alpha_valid >> s) & 1) {
        alphas[s].push_back({cycle, static_cast<int>(getf(top->o_alpha, 8 * s, 8)),
                             static_cast<bool>((top->o_alpha_b2 >> s) & 1)});
      }
      if ((top->o_lane_write >> s) & 1) writes[s].push_back(cycle);
    }
  }

  bool idle(int e) const { return (top->o_idle >> e) & 1; }

  void run(int n) {
    for (int i = 0; i < n; i++) tick();
  }

  bool queues_empty() const {
    for (int s = 0; s < kSegs; s++) {
      if (!xq[s].empty() || !ops[s].empty() || !read_issue[s].empty() || !running_q[s].empty())
        return false;
    }
    return true;
  }

  // run until every queue is empty and the listed engines are idle
  void settle(int engine_mask, uint64_t limit = 200000) {
    uint64_t start = cycle;
    int quiet = 0;
    while (quiet < 4) {
      tick();
      bool busy = !queues_empty();
      for (int e = 0; e < kSegs; e++) {
        if (((engine_mask >> e) & 1) && !idle(e)) busy = true;
      }
      quiet = busy ? 0 : quiet + 1;
      if (cycle - start > limit) {
        fail("timeout waiting for idle");
        return;
      }
    }
  }
};

// a job placed on the ring
struct Job {
  int cls;
  int lead;
  int bank;
  int engine;
  Basis* basis;
  Bn N;
  int segs() const { return kClasses[cls].segs; }
};

// the transfer-bus location of channel e of a job
void locate(const Job& job, int e, int& seg, int& lane, int& slot) {
  const ClassInfo& c = kClasses[job.cls];
  int job_lane = e % c.lanes;
  slot = e / c.lanes;
  seg = job.lead + job_lane / kLanesPerSeg;
  lane = job_lane % kLanesPerSeg;
}

void write_var(Sim& sim, const Job& job, int var, const Residues& r) {
  const ClassInfo& c = kClasses[job.cls];
  for (int e = 0; e < c.h; e++) {
    int seg, lane, slot;
    locate(job, e, seg, lane, slot);
    uint64_t word = (static_cast<uint64_t>(r.r2[e]) << 32) | r.r1[e];
    sim.xq[seg].push_back({XF_WRITE, 0, job.bank, lane, var * c.slots + slot, 3, word, 0});
  }
}

Residues read_var(Sim& sim, const Job& job, int var) {
  const ClassInfo& c = kClasses[job.cls];
  Residues r;
  r.r1.resize(c.h);
  r.r2.resize(c.h);
  std::vector<int> order[kSegs];
  for (int e = 0; e < c.h; e++) {
    int seg, lane, slot;
    locate(job, e, seg, lane, slot);
    sim.xq[seg].push_back({XF_READ, 0, job.bank, lane, var * c.slots + slot, 3, 0, 2});
    order[seg].push_back(e);
  }
  for (int s = 0; s < kSegs; s++) sim.rq[s].clear();
  sim.settle(0);
  for (int s = 0; s < kSegs; s++) {
    if (sim.rq[s].size() != order[s].size()) {
      fail("segment %d returned %zu words, expected %zu", s, sim.rq[s].size(), order[s].size());
      continue;
    }
    for (size_t i = 0; i < order[s].size(); i++) {
      r.r1[order[s][i]] = static_cast<uint32_t>(sim.rq[s][i].first);
      r.r2[order[s][i]] = static_cast<uint32_t>(sim.rq[s][i].first >> 32);
    }
  }
  return r;
}

// constant slices of a class, written into every segment that can hold the class
void load_constants(Sim& sim, const Basis& b) {
  const ClassInfo& c = b.info;
  int h = c.h;
  for (int e = 0; e < h; e++) {
    int job_lane = e % c.lanes;
    int slot = e / c.lanes;
    int seg_offset = job_lane / kLanesPerSeg;
    int mask = 0;
    for (int lead = 0; lead < kSegs; lead += c.segs) mask |= 1 << (lead + seg_offset);
    int base = cslice_base(b.cls, slot);
    std::vector<uint32_t> words;
    for (int j = 0; j < h; j++) words.push_back(b.a_row[e][j]);
    for (int j = 0; j < h; j++) words.push_back(b.b_row[e][j]);
    for (int k = 0; k < 5; k++) words.push_back(b.consts[e][k]);
    for (size_t i = 0; i < words.size(); i++) {
      for (int s = 0; s < kSegs; s++) {
        if ((mask >> s) & 1) {
          sim.xq[s].push_back({XF_CWRITE, mask, 0, job_lane % kLanesPerSeg,
                               base + static_cast<int>(i), 3, words[i], 0});
        }
      }
    }
  }
  sim.settle(0);
}

// reserved variables of a modulus
void load_modulus(Sim& sim, Job& job, const Bn& N) {
  const Basis& b = *job.basis;
  job.N = N;
  Residues n = residues(N, b);
  write_var(sim, job, kVarN, n);
  Residues mmk;
  for (int e = 0; e < b.info.h; e++) {
    uint32_t m1 = b.m1[e], m2 = b.m2[e];
    uint32_t n_inv = inv(Bn(N.mod(m1)), Bn(m1)).mod(m1);
    uint32_t lambda = mulmod(m1 - n_inv, b.consts[e][0], m1);
    uint32_t nm1inv = mulmod(N.mod(m2), b.consts[e][2], m2);
    mmk.r1.push_back(lambda);
    mmk.r2.push_back(nm1inv);
  }
  write_var(sim, job, kVarMmk, mmk);
}

void set_route(Sim& sim, const Job& job) {
  for (int s = job.lead; s < job.lead + job.segs(); s++) sim.route(s, job.engine, true);
  sim.engine(job.engine, job.cls, job.bank);
}

// expected MM result and alphas for operands given as integers
struct MmModel {
  Bn U0;          // (ab + QN) / M1
  int alpha1;     // true alpha of the B1-to-B2 extension
  Bn Q;
};

MmModel model_mm(const Job& job, const Residues& a, const Residues& b_res) {
  const Basis& b = *job.basis;
  int h = b.info.h;
  std::vector<uint32_t> xi(h);
  Bn sum;
  for (int j = 0; j < h; j++) {
    uint32_t m = b.m1[j];
    uint32_t n_inv = inv(Bn(job.N.mod(m)), Bn(m)).mod(m);
    uint32_t lambda = mulmod(m - n_inv, b.consts[j][0], m);
    uint32_t r = mulmod(a.r1[j], b_res.r1[j], m);
    xi[j] = mulmod(r, lambda, m);
    sum = add(sum, mul(Bn(xi[j]), div(b.M1, Bn(m))));
  }
  MmModel model;
  model.Q = mod(sum, b.M1);
  model.alpha1 = static_cast<int>(BN_get_word(div(sum, b.M1).v));
  // r from the B1 and B2 residues: a b is below M1 N < M1 M2, so CRT over M1 M2 recovers it
  std::vector<uint32_t> rr, mm;
  Bn M12 = mul(b.M1, b.M2);
  for (int j = 0; j < h; j++) {
    rr.push_back(mulmod(a.r1[j], b_res.r1[j], b.m1[j]));
    mm.push_back(b.m1[j]);
  }
  for (int j = 0; j < h; j++) {
    rr.push_back(mulmod(a.r2[j], b_res.r2[j], b.m2[j]));
    mm.push_back(b.m2[j]);
  }
  Bn r = crt(rr, mm, M12);
  Bn num = add(r, mul(model.Q, job.N));
  Bn rem;
  BN_mod(rem.v, num.v, b.M1.v, bn_ctx.ctx);
  if (!BN_is_zero(rem.v)) fail("model: r + QN not divisible by M1");
  model.U0 = div(num, b.M1);
  return model;
}

int true_alpha2(const Basis& b, const Bn& U) {
  int h = b.info.h;
  Bn sum;
  for (int j = 0; j < h; j++) {
    uint32_t m = b.m2[j];
    uint32_t sigma = mulmod(U.mod(m), b.consts[j][3], m);
    sum = add(sum, mul(Bn(sigma), div(b.M2, Bn(m))));
  }
  return static_cast<int>(BN_get_word(div(sum, b.M2).v));
}

struct Stats {
  int mms = 0;
  int alpha_plus_one = 0;
};
Stats stats[7];

// check one finished MM: residues of dst, the alphas seen on the lead segment
void check_mm(const char* what, const Job& job, const Residues& a, const Residues& b,
              const Residues& out, int hw_alpha1, int hw_alpha2) {
  const Basis& basis = *job.basis;
  MmModel model = model_mm(job, a, b);
  Stats& st = stats[job.cls];
  st.mms++;
  if (hw_alpha1 != model.alpha1 && hw_alpha1 != model.alpha1 + 1) {
    fail("%s: class %d alpha1 %d, true alpha %d", what, basis.info.bits, hw_alpha1, model.alpha1);
    return;
  }
  if (hw_alpha1 == model.alpha1 + 1) st.alpha_plus_one++;
  Bn U = (hw_alpha1 == model.alpha1) ? add(model.U0, job.N) : model.U0;
  Bn U1 = crt(out.r1, basis.m1, basis.M1);
  Bn U2 = crt(out.r2, basis.m2, basis.M2);
  if (cmp(U1, U) != 0 || cmp(U2, U) != 0) {
    fail("%s: class %d result differs: expected %s got B1 %s B2 %s", what, basis.info.bits,
         hex(U).c_str(), hex(U1).c_str(), hex(U2).c_str());
    return;
  }
  Bn three_n = mul(job.N, Bn(3));
  if (cmp(U, three_n) >= 0) fail("%s: U not below 3N", what);
  int a2 = true_alpha2(basis, U);
  if (hw_alpha2 != a2) fail("%s: class %d alpha2 %d, true %d", what, basis.info.bits, hw_alpha2, a2);
}

std::mt19937_64 rng(0x5eed);

Bn random_bits(int bits, bool top, bool odd) {
  Bn r;
  BN_rand(r.v, bits, top ? BN_RAND_TOP_ONE : BN_RAND_TOP_ANY, odd ? BN_RAND_BOTTOM_ODD : BN_RAND_BOTTOM_ANY);
  return r;
}

Bn random_below(const Bn& limit) {
  Bn r;
  BN_rand_range(r.v, limit.v);
  return r;
}

Bn random_modulus(int bits) {
  for (;;) {
    Bn n = random_bits(bits, true, true);
    bool ok = true;
    for (int i = 0; i < 258 && ok; i++) {
      if (n.mod(prime(i)) == 0) ok = false;
    }
    if (ok) return n;
  }
}

// issue a batch of independent MMs and check each one
struct MmCase {
  Bn a, b;
  const char* name;
};

void run_mm_batch(Sim& sim, Job& job, const std::vector<MmCase>& cases, bool back_to_back,
                  std::vector<uint64_t>* accept_cycles = nullptr,
                  std::vector<uint64_t>* write_cycles = nullptr) {
  const Basis& basis = *job.basis;
  const int first_var = 4;
  std::vector<Residues> ra, rb;
  for (size_t i = 0; i < cases.size(); i++) {
    ra.push_back(residues(cases[i].a, basis));
    rb.push_back(residues(cases[i].b, basis));
    write_var(sim, job, first_var + 3 * static_cast<int>(i), ra.back());
    write_var(sim, job, first_var + 3 * static_cast<int>(i) + 1, rb.back());
  }
  sim.settle(1 << job.engine);
  for (int s = 0; s < kSegs; s++) {
    sim.alphas[s].clear();
    sim.writes[s].clear();
  }
  sim.accepts[job.engine].clear();
  for (size_t i = 0; i < cases.size(); i++) {
    Sim::Op op;
    op.code = MO_MM;
    op.a = first_var + 3 * static_cast<int>(i);
    op.b = op.a + 1;
    op.dst = op.a + 2;
    sim.ops[job.engine].push_back(op);
    if (!back_to_back) sim.settle(1 << job.engine);
  }
  sim.settle(1 << job.engine);
  if (accept_cycles) *accept_cycles = std::vector<uint64_t>(sim.accepts[job.engine].begin(),
                                                            sim.accepts[job.engine].end());
  if (write_cycles) *write_cycles = std::vector<uint64_t>(sim.writes[job.lead].begin(),
                                                          sim.writes[job.lead].end());
  std::vector<int> a1, a2;
  for (auto& ev : sim.alphas[job.lead]) (ev.b2 ? a2 : a1).push_back(ev.value);
  if (a1.size() != cases.size() || a2.size() != cases.size()) {
    fail("class %d: %zu and %zu alphas for %zu MMs", basis.info.bits, a1.size(), a2.size(),
         cases.size());
    return;
  }
  for (size_t i = 0; i < cases.size(); i++) {
    Residues out = read_var(sim, job, first_var + 3 * static_cast<int>(i) + 2);
    check_mm(cases[i].name, job, ra[i], rb[i], out, a1[i], a2[i]);
  }
}

// operands chosen for a given Q, found through r = -Q N mod M1 and b = 1
Bn operand_for_q(const Job& job, const Bn& Q) {
  const Basis& b = *job.basis;
  Bn r = mod(sub(Bn(0), mul(Q, job.N)), b.M1);
  return r;
}

Bn q_from_xi(const Basis& b, const std::vector<uint32_t>& xi) {
  Bn sum;
  for (int j = 0; j < b.info.h; j++) sum = add(sum, mul(Bn(xi[j]), div(b.M1, Bn(b.m1[j]))));
  return mod(sum, b.M1);
}

std::vector<MmCase> mm_cases(const Job& job, int randoms, bool corners) {
  const Basis& b = *job.basis;
  std::vector<MmCase> cs;
  Bn N = job.N;
  Bn three_n = mul(N, Bn(3));
  for (int i = 0; i < randoms; i++) cs.push_back({random_below(three_n), random_below(three_n), "random"});
  if (!corners) return cs;
  Bn bound = mul(b.M1, N);
  // products at and just inside a b < M1 N
  Bn bb = sub(three_n, Bn(1));
  Bn aa = div(sub(bound, Bn(1)), bb);
  cs.push_back({aa, bb, "bound"});
  cs.push_back({sub(aa, Bn(1)), bb, "inside-bound"});
  cs.push_back({div(sub(bound, Bn(1)), Bn(1)), Bn(1), "bound-b1"});
  // Q = 1 and Q = M1 - 1
  cs.push_back({operand_for_q(job, Bn(1)), Bn(1), "q-one"});
  cs.push_back({operand_for_q(job, sub(b.M1, Bn(1))), Bn(1), "q-max"});
  // adversarial xi: every value at its maximum, every truncation just below its step
  std::vector<uint32_t> xi(b.info.h);
  for (int j = 0; j < b.info.h; j++) xi[j] = b.m1[j] - 1;
  cs.push_back({operand_for_q(job, q_from_xi(b, xi)), Bn(1), "xi-max"});
  for (int j = 0; j < b.info.h; j++) xi[j] = (1u << 22) - 1 + (static_cast<uint32_t>(rng()) & 0xffc00000u);
  for (int j = 0; j < b.info.h; j++) xi[j] %= b.m1[j];
  cs.push_back({operand_for_q(job, q_from_xi(b, xi)), Bn(1), "xi-trunc"});
  // a sum whose fractional part sits just below an integer
  for (int tries = 0; tries < 4000; tries++) {
    for (int j = 0; j < b.info.h; j++) xi[j] = static_cast<uint32_t>(rng() % b.m1[j]);
    double frac = 0;
    for (int j = 0; j < b.info.h; j++) frac += static_cast<double>(xi[j]) / b.m1[j];
    frac -= static_cast<long>(frac);
    if (frac > 0.998) {
      cs.push_back({operand_for_q(job, q_from_xi(b, xi)), Bn(1), "xi-near-integer"});
      break;
    }
  }
  cs.push_back({Bn(0), Bn(5), "zero"});
  return cs;
}

// per-channel macro-instructions against the reference
void check_vector(const char* what, const Job& job, const Residues& got, const Residues& want) {
  for (int e = 0; e < job.basis->info.h; e++) {
    if (got.r1[e] != want.r1[e] || got.r2[e] != want.r2[e]) {
      fail("%s: class %d channel %d: got %08x/%08x want %08x/%08x", what, job.basis->info.bits, e,
           got.r2[e], got.r1[e], want.r2[e], want.r1[e]);
      return;
    }
  }
}

Residues random_residues(const Basis& b) {
  Residues r;
  for (int e = 0; e < b.info.h; e++) {
    r.r1.push_back(static_cast<uint32_t>(rng() % b.m1[e]));
    r.r2.push_back(static_cast<uint32_t>(rng() % b.m2[e]));
  }
  return r;
}

template <typename F>
Residues per_channel(const Basis& b, F f) {
  Residues r;
  for (int e = 0; e < b.info.h; e++) {
    r.r1.push_back(f(e, b.m1[e], false));
    r.r2.push_back(f(e, b.m2[e], true));
  }
  return r;
}

void run_op(Sim& sim, const Job& job, int code, int dst, int a, int bvar, int imm, int bit) {
  Sim::Op op;
  op.code = code;
  op.dst = dst;
  op.a = a;
  op.b = bvar;
  op.imm = imm;
  op.bit = bit;
  sim.ops[job.engine].push_back(op);
}

// zeroize of the lane temporaries, as at a swap
void zero_temps(Sim& sim, const Job& job) {
  sim.top->i_zero = 1 << job.engine;
  sim.tick();
  sim.top->i_zero = 0;
  int waited = 0;
  while (!((sim.top->o_zero_done >> job.engine) & 1) && waited < 100) {
    if (verbose) std::printf("zero wait %d idle %x done %x\n", waited, sim.top->o_idle, sim.top->o_zero_done);
    sim.tick();
    waited++;
  }
  if (waited >= 100) fail("zeroize did not finish");
}

void test_other_ops(Sim& sim, Job& job) {
  const Basis& b = *job.basis;
  Residues x = random_residues(b), y = random_residues(b);
  Residues n = residues(job.N, b);
  write_var(sim, job, 10, x);
  write_var(sim, job, 11, y);
  sim.settle(1 << job.engine);
  run_op(sim, job, MO_ADD, 12, 10, 11, 0, 0);
  run_op(sim, job, MO_SUB, 13, 10, 11, 3, 0);
  run_op(sim, job, MO_MULC, 14, 10, 0, 77, 0);
  run_op(sim, job, MO_PMUL, 15, 10, 11, 0, 0);
  run_op(sim, job, MO_MOV, 16, 11, 0, 0, 0);
  run_op(sim, job, MO_CSEL, 17, 10, 11, 0, 1);
  run_op(sim, job, MO_CSEL, 18, 10, 11, 0, 0);
  run_op(sim, job, MO_ZERO, 19, 0, 0, 0, 0);
  run_op(sim, job, MO_LDC, 20, 0, 0, (4 << 8) | 0, 0);
  run_op(sim, job, MO_LDC, 21, 0, 0, (5 << 8) | 9, 0);
  // CHINV in its eight steps, with the temporaries zeroized halfway as a swap would
  for (int step = 0; step < 4; step++) run_op(sim, job, MO_CHINV, 22, 10, 0, step, 0);
  sim.settle(1 << job.engine);
  zero_temps(sim, job);
  check_vector("chinv-half", job, read_var(sim, job, 22), per_channel(b, [&](int e, uint32_t m, bool hi) {
                 return powmod(hi ? x.r2[e] : x.r1[e], (m - 2) >> 16, m);
               }));
  for (int step = 4; step < 8; step++) run_op(sim, job, MO_CHINV, 22, 10, 0, step, 0);
  run_op(sim, job, MO_MOV, 23, 10, 0, 0, 0);
  run_op(sim, job, MO_MOV, 23, 11, 0, 1, 0);
  run_op(sim, job, MO_MOV, 24, 10, 0, 3, 0);
  run_op(sim, job, MO_MOV, 24, 11, 0, 2, 0);
  sim.settle(1 << job.engine);
  auto both = [&](auto f) { return per_channel(b, f); };
  check_vector("add", job, read_var(sim, job, 12), both([&](int e, uint32_t m, bool hi) {
                 uint64_t s = static_cast<uint64_t>(hi ? x.r2[e] : x.r1[e]) + (hi ? y.r2[e] : y.r1[e]);
                 return static_cast<uint32_t>(s % m);
               }));
  check_vector("sub", job, read_var(sim, job, 13), both([&](int e, uint32_t m, bool hi) {
                 uint64_t s = static_cast<uint64_t>(hi ? x.r2[e] : x.r1[e]) + m - (hi ? y.r2[e] : y.r1[e]);
                 s += 3ull * (hi ? n.r2[e] : n.r1[e]);
                 return static_cast<uint32_t>(s % m);
               }));
  check_vector("mulc", job, read_var(sim, job, 14), both([&](int e, uint32_t m, bool hi) {
                 return mulmod(hi ? x.r2[e] : x.r1[e], 77, m);
               }));
  check_vector("pmul", job, read_var(sim, job, 15), both([&](int e, uint32_t m, bool hi) {
                 return mulmod(hi ? x.r2[e] : x.r1[e], hi ? y.r2[e] : y.r1[e], m);
               }));
  check_vector("mov", job, read_var(sim, job, 16), y);
  check_vector("csel-1", job, read_var(sim, job, 17), y);
  check_vector("csel-0", job, read_var(sim, job, 18), x);
  check_vector("zero", job, read_var(sim, job, 19),
               both([&](int, uint32_t, bool) { return 0u; }));
  check_vector("ldc", job, read_var(sim, job, 20), both([&](int e, uint32_t m, bool hi) {
                 return (hi ? b.consts[e][4] : b.consts[e][0]) % m;
               }));
  check_vector("ldc-one", job, read_var(sim, job, 21),
               both([&](int, uint32_t, bool hi) { return hi ? 1u : 0u; }));
  check_vector("chinv", job, read_var(sim, job, 22), both([&](int e, uint32_t m, bool hi) {
                 return powmod(hi ? x.r2[e] : x.r1[e], m - 2, m);
               }));
  check_vector("mov-b1", job, read_var(sim, job, 23), both([&](int e, uint32_t, bool hi) {
                 return hi ? x.r2[e] : y.r1[e];
               }));
  check_vector("mov-b2", job, read_var(sim, job, 24), both([&](int e, uint32_t, bool hi) {
                 return hi ? y.r2[e] : x.r1[e];
               }));
  // conditional swap both ways, then the table select
  run_op(sim, job, MO_MOV, 30, 10, 0, 0, 0);
  run_op(sim, job, MO_MOV, 31, 11, 0, 0, 0);
  run_op(sim, job, MO_CSWAP, 0, 30, 31, 0, 1);
  run_op(sim, job, MO_MOV, 32, 10, 0, 0, 0);
  run_op(sim, job, MO_MOV, 33, 11, 0, 0, 0);
  run_op(sim, job, MO_CSWAP, 0, 32, 33, 0, 0);
  sim.settle(1 << job.engine);
  check_vector("cswap-1a", job, read_var(sim, job, 30), y);
  check_vector("cswap-1b", job, read_var(sim, job, 31), x);
  check_vector("cswap-0a", job, read_var(sim, job, 32), x);
  check_vector("cswap-0b", job, read_var(sim, job, 33), y);
  std::vector<Residues> table;
  for (int k = 0; k < 32; k++) {
    table.push_back(random_residues(b));
    write_var(sim, job, 40 + k, table.back());
  }
  sim.settle(1 << job.engine);
  int index = static_cast<int>(rng() % 32);
  run_op(sim, job, MO_TSEL, 34, 40, 0, index, 0);
  sim.settle(1 << job.engine);
  check_vector("tsel", job, read_var(sim, job, 34), table[index]);
}

// a random program of MMs and per-channel operations issued back to back, with transfers on
// both banks while it runs; the model replays it with the alphas the ring produced
void test_random_program(Sim& sim, Job& job, int length) {
  const Basis& b = *job.basis;
  const int kVars = 10;
  const int kBase = 60;
  const ClassInfo& info = b.info;
  Bn N = job.N;
  Bn three_n = mul(N, Bn(3));
  std::vector<Bn> val(kVars);
  std::vector<int> bound(kVars, 3);
  for (int v = 0; v < kVars; v++) {
    val[v] = random_below(three_n);
    write_var(sim, job, kBase + v, residues(val[v], b));
  }
  sim.settle(1 << job.engine);
  struct Step {
    int code, dst, a, b, imm, bit;
  };
  std::vector<Step> prog;
  for (int i = 0; i < length; i++) {
    Step st{MO_NOP, 0, 0, 0, 0, 0};
    int a = static_cast<int>(rng() % kVars), c = static_cast<int>(rng() % kVars);
    int d = static_cast<int>(rng() % kVars);
    int pick = static_cast<int>(rng() % 100);
    if (pick < 40 && bound[a] * bound[c] <= 256) {
      st = {MO_MM, d, a, c, 0, 0};
      bound[d] = 3;
    } else if (pick < 52 && bound[a] + bound[c] <= 16) {
      st = {MO_ADD, d, a, c, 0, 0};
      bound[d] = bound[a] + bound[c];
    } else if (pick < 64 && bound[a] + bound[c] <= 16) {
      st = {MO_SUB, d, a, c, bound[c], 0};
      bound[d] = bound[a] + bound[c];
    } else if (pick < 72 && bound[a] * 4 <= 16) {
      int k = 1 + static_cast<int>(rng() % 4);
      st = {MO_MULC, d, a, 0, k, 0};
      bound[d] = bound[a] * k;
    } else if (pick < 78) {
      st = {MO_MOV, d, a, 0, 0, 0};
      bound[d] = bound[a];
    } else if (pick < 86) {
      st = {MO_CSEL, d, a, c, 0, static_cast<int>(rng() & 1)};
      bound[d] = std::max(bound[a], bound[c]);
    } else if (pick < 95 && a != c) {
      st = {MO_CSWAP, 0, a, c, 0, static_cast<int>(rng() & 1)};
      bound[a] = bound[c] = std::max(bound[a], bound[c]);
    } else {
      st = {MO_ZERO, d, 0, 0, 0, 0};
      bound[d] = 0;
    }
    prog.push_back(st);
  }
  // transfers beside the program: the other bank freely, the running bank when the port is free
  int other = job.bank ^ 1;
  std::vector<std::pair<int, uint64_t>> other_words;
  for (int i = 0; i < 24; i++) {
    uint64_t w = rng();
    other_words.push_back({200 + i, w});
  }
  for (int s = 0; s < kSegs; s++) sim.alphas[s].clear();
  for (const Step& st : prog) {
    Sim::Op op;
    op.code = st.code;
    op.dst = kBase + st.dst;
    op.a = kBase + st.a;
    op.b = kBase + st.b;
    op.imm = st.imm;
    op.bit = st.bit;
    sim.ops[job.engine].push_back(op);
  }
  for (auto& ow : other_words) {
    sim.xq[job.lead].push_back({XF_WRITE, 0, other, 0, ow.first, 3, ow.second, 1});
  }
  int running_reads = 0;
  for (int i = 0; i < 16; i++) {
    sim.running_q[job.lead].push_back({XF_READ, 0, job.bank, 0, kVarN * info.slots, 3, 0, 2});
    running_reads++;
  }
  sim.running_engine[job.lead] = job.engine;
  for (int s = 0; s < kSegs; s++) sim.rq[s].clear();
  uint64_t start = sim.cycle;
  sim.settle(1 << job.engine);
  uint64_t spent = sim.cycle - start;
  // the N word of lane 0 came back on every read of the running bank
  uint64_t n_word = (static_cast<uint64_t>(N.mod(b.m2[0])) << 32) | N.mod(b.m1[0]);
  if (static_cast<int>(sim.rq[job.lead].size()) != running_reads) {
    fail("random program: %zu reads of the running bank answered", sim.rq[job.lead].size());
  }
  for (auto& r : sim.rq[job.lead]) {
    if (r.first != n_word) fail("random program: running-bank read returned %016llx",
                                static_cast<unsigned long long>(r.first));
  }
  // replay
  std::vector<int> a1, a2;
  for (auto& ev : sim.alphas[job.lead]) (ev.b2 ? a2 : a1).push_back(ev.value);
  size_t mm_index = 0;
  for (const Step& st : prog) {
    switch (st.code) {
      case MO_MM: {
        if (mm_index >= a1.size() || mm_index >= a2.size()) {
          fail("random program: missing alphas");
          return;
        }
        Residues ra = residues(val[st.a], b), rb = residues(val[st.b], b);
        MmModel m = model_mm(job, ra, rb);
        int h1 = a1[mm_index], h2 = a2[mm_index];
        mm_index++;
        stats[job.cls].mms++;
        if (h1 != m.alpha1 && h1 != m.alpha1 + 1) fail("random program: alpha1 %d true %d", h1, m.alpha1);
        Bn U = (h1 == m.alpha1) ? add(m.U0, N) : m.U0;
        if (h2 != true_alpha2(b, U)) fail("random program: alpha2 %d", h2);
        val[st.dst] = U;
        break;
      }
      case MO_ADD: val[st.dst] = add(val[st.a], val[st.b]); break;
      case MO_SUB: val[st.dst] = add(sub(val[st.a], val[st.b]), mul(Bn(st.imm), N)); break;
      case MO_MULC: val[st.dst] = mul(val[st.a], Bn(st.imm)); break;
      case MO_MOV: val[st.dst] = val[st.a]; break;
      case MO_CSEL: val[st.dst] = st.bit ? val[st.b] : val[st.a]; break;
      case MO_CSWAP:
        if (st.bit) std::swap(val[st.a], val[st.b]);
        break;
      case MO_ZERO: val[st.dst] = Bn(0); break;
      default: break;
    }
  }
  if (mm_index != a1.size()) fail("random program: %zu alphas for %zu MMs", a1.size(), mm_index);
  for (int v = 0; v < kVars; v++) {
    check_vector("random program", job, read_var(sim, job, kBase + v), residues(val[v], b));
  }
  // the other bank kept what the transfer bus wrote
  Job other_job = job;
  other_job.bank = other;
  for (auto& ow : other_words) {
    sim.xq[job.lead].push_back({XF_READ, 0, other, 0, ow.first, 3, 0, 2});
  }
  for (int s = 0; s < kSegs; s++) sim.rq[s].clear();
  sim.settle(0);
  for (size_t i = 0; i < other_words.size() && i < sim.rq[job.lead].size(); i++) {
    if (sim.rq[job.lead][i].first != other_words[i].second) fail("other bank word %zu lost", i);
  }
  if (verbose) {
    std::printf("random program class %d: %d steps, %zu MMs in %llu cycles\n", info.bits, length,
                mm_index, static_cast<unsigned long long>(spent));
  }
}

// half-word writes merge with the other half, back to back on one word, and a zeroize clears
// the word in every lane of the segment
void test_transfers(Sim& sim, int seg) {
  const int addr = 250;
  std::vector<uint64_t> words(kLanesPerSeg);
  for (int lane = 0; lane < kLanesPerSeg; lane++) {
    words[lane] = rng();
    sim.xq[seg].push_back({XF_WRITE, 0, 1, lane, addr, 3, words[lane], 0});
  }
  for (int lane = 0; lane < kLanesPerSeg; lane += 2) {
    uint64_t lo = rng(), hi = rng();
    sim.xq[seg].push_back({XF_WRITE, 0, 1, lane, addr, 1, lo, 0});
    sim.xq[seg].push_back({XF_WRITE, 0, 1, lane, addr, 2, hi, 0});
    words[lane] = (hi & 0xffffffff00000000ull) | (lo & 0xffffffffull);
  }
  uint64_t hi = rng();
  sim.xq[seg].push_back({XF_WRITE, 0, 1, 1, addr, 2, hi, 0});
  sim.xq[seg].push_back({XF_READ, 0, 1, 1, addr, 3, 0, 1});
  words[1] = (hi & 0xffffffff00000000ull) | (words[1] & 0xffffffffull);
  for (int lane = 0; lane < kLanesPerSeg; lane++) {
    sim.xq[seg].push_back({XF_READ, 0, 1, lane, addr, 3, 0, 1});
  }
  sim.xq[seg].push_back({XF_ZERO, 0, 1, 0, addr, 3, 0, 3});
  for (int lane = 0; lane < kLanesPerSeg; lane++) {
    sim.xq[seg].push_back({XF_READ, 0, 1, lane, addr, 3, 0, 1});
  }
  for (int s = 0; s < kSegs; s++) sim.rq[s].clear();
  sim.settle(0);
  if (sim.rq[seg].size() != 1 + 2 * kLanesPerSeg) {
    fail("transfers: %zu responses", sim.rq[seg].size());
    return;
  }
  if (sim.rq[seg][0].first != words[1]) fail("transfers: read right after a half write is stale");
  for (int lane = 0; lane < kLanesPerSeg; lane++) {
    if (sim.rq[seg][1 + lane].first != words[lane]) fail("transfers: lane %d word differs", lane);
    if (sim.rq[seg][1 + kLanesPerSeg + lane].first != 0) fail("transfers: lane %d not zeroized", lane);
  }
}

struct Config {
  int cfg;
  const char* name;
};

}  // namespace

int main(int argc, char** argv) {
  bool longer = false;
  bool no4096 = false;
  std::string rtl = RTL_DIR;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "+long")) longer = true;
    if (!std::strcmp(argv[i], "+no4096")) no4096 = true;
    if (!std::strcmp(argv[i], "+verbose")) verbose = true;
  }
  load_primes(rtl);
  Sim sim(argc, argv);
  sim.reset();

  int last_class = no4096 ? 5 : 6;
  std::vector<std::unique_ptr<Basis>> bases(7);
  for (int c = 0; c <= last_class; c++) {
    bases[c].reset(new Basis(make_basis(c)));
    load_constants(sim, *bases[c]);
  }

  std::printf("%-6s %-10s %12s %12s %10s %10s\n", "class", "ring", "latency", "budget", "II",
              "budget");
  const int kRingLow = 1, kRingHigh = 2, kRingAll = 4;
  for (int c = 0; c <= last_class; c++) {
    const ClassInfo& info = kClasses[c];
    std::vector<Config> configs;
    if (info.segs == 1) {
      configs = {{0, "own"}};
    } else if (info.segs == 2) {
      configs = {{kRingLow, "low"}, {kRingHigh, "high"}};
    } else {
      configs = {{kRingAll, "all"}};
    }
    for (const Config& cfg : configs) {
      std::vector<int> leads;
      if (info.segs == 1) {
        leads = longer ? std::vector<int>{0, 1, 2, 3} : std::vector<int>{static_cast<int>(c % 4)};
      } else if (info.segs == 2) {
        leads = {cfg.cfg == kRingLow ? 0 : 2};
      } else {
        leads = {0};
      }
      for (int lead : leads) {
        sim.config(cfg.cfg);
        for (int s = 0; s < kSegs; s++) sim.route(s, 0, false);
        Job job{c, lead, static_cast<int>(rng() & 1), lead, bases[c].get(), Bn()};
        set_route(sim, job);
        uint64_t latency = 0;
        double ii = 0;
        for (int edge = 0; edge < 2; edge++) {
          int bits = edge ? info.bits : info.min_bits;
          load_modulus(sim, job, random_modulus(bits));
          sim.settle(1 << job.engine);
          // one MM alone for the latency, then corners, then a back-to-back batch
          std::vector<uint64_t> acc, wr;
          run_mm_batch(sim, job, mm_cases(job, 1, false), true, &acc, &wr);
          if (!acc.empty() && !wr.empty()) latency = wr.back() - acc.front();
          run_mm_batch(sim, job, mm_cases(job, longer ? 4 : 0, true), false);
          int batch = longer ? 12 : 6;
          run_mm_batch(sim, job, mm_cases(job, batch, false), true, &acc, &wr);
          if (acc.size() >= 2) ii = static_cast<double>(acc.back() - acc.front()) / (acc.size() - 1);
        }
        if (lead == leads.front()) {
          std::printf("%-6d %-10s %12llu %12d %10.1f %10d\n", info.bits, cfg.name,
                      static_cast<unsigned long long>(latency), info.budget_latency, ii,
                      info.budget_ii);
        }
        if (c <= 2 || longer) test_other_ops(sim, job);
        test_random_program(sim, job, longer ? 120 : (info.segs == 1 ? 60 : 24));
      }
    }
  }

  for (int seg = 0; seg < kSegs; seg++) test_transfers(sim, seg);

  // a 32-lane ring beside two 16-lane rings, all three running at once
  {
    sim.config(kRingLow);
    Job big{2, 0, 1, 0, bases[2].get(), Bn()};
    Job small_a{0, 2, 0, 2, bases[0].get(), Bn()};
    Job small_b{1, 3, 1, 3, bases[1].get(), Bn()};
    for (int s = 0; s < kSegs; s++) sim.route(s, 0, false);
    set_route(sim, big);
    set_route(sim, small_a);
    set_route(sim, small_b);
    Job* jobs[3] = {&big, &small_a, &small_b};
    std::vector<std::vector<MmCase>> cases(3);
    std::vector<std::vector<Residues>> ra(3), rb(3);
    for (int k = 0; k < 3; k++) {
      Job& job = *jobs[k];
      load_modulus(sim, job, random_modulus(kClasses[job.cls].bits));
      cases[k] = mm_cases(job, 4, false);
      for (size_t i = 0; i < cases[k].size(); i++) {
        ra[k].push_back(residues(cases[k][i].a, *job.basis));
        rb[k].push_back(residues(cases[k][i].b, *job.basis));
        write_var(sim, job, 4 + 3 * static_cast<int>(i), ra[k].back());
        write_var(sim, job, 5 + 3 * static_cast<int>(i), rb[k].back());
      }
    }
    sim.settle(0xf);
    for (int s = 0; s < kSegs; s++) sim.alphas[s].clear();
    for (int k = 0; k < 3; k++) {
      for (size_t i = 0; i < cases[k].size(); i++) {
        Sim::Op op;
        op.code = MO_MM;
        op.a = 4 + 3 * static_cast<int>(i);
        op.b = op.a + 1;
        op.dst = op.a + 2;
        sim.ops[jobs[k]->engine].push_back(op);
      }
    }
    sim.settle(0xf);
    for (int k = 0; k < 3; k++) {
      Job& job = *jobs[k];
      std::vector<int> a1, a2;
      for (auto& ev : sim.alphas[job.lead]) (ev.b2 ? a2 : a1).push_back(ev.value);
      if (a1.size() != cases[k].size() || a2.size() != cases[k].size()) {
        fail("mixed ring: job %d saw %zu/%zu alphas", k, a1.size(), a2.size());
        continue;
      }
      for (size_t i = 0; i < cases[k].size(); i++) {
        check_mm("mixed-ring", job, ra[k][i], rb[k][i], read_var(sim, job, 6 + 3 * static_cast<int>(i)),
                 a1[i], a2[i]);
      }
    }
  }

  // zeroize of the temporaries leaves the next MM correct
  {
    sim.config(0);
    for (int s = 0; s < kSegs; s++) sim.route(s, 0, false);
    Job job{0, 1, 0, 1, bases[0].get(), Bn()};
    set_route(sim, job);
    zero_temps(sim, job);
    load_modulus(sim, job, random_modulus(256));
    sim.settle(1 << job.engine);
    run_mm_batch(sim, job, mm_cases(job, 2, false), true);
  }

  int total = 0, plus = 0;
  for (auto& s : stats) {
    total += s.mms;
    plus += s.alpha_plus_one;
  }
  std::printf("%d MMs checked, alpha1 = alpha + 1 in %d, read latency %d cycles, %llu cycles\n",
              total, plus, sim.read_latency, static_cast<unsigned long long>(sim.cycle));
  if (failures) {
    std::printf("FAIL chan: %d errors\n", failures);
    return 1;
  }
  std::printf("PASS chan\n");
  return 0;
}
