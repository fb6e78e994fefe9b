#include "Vwdw_seq.h"
#include "bits.h"
#include "svdpi.h"

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include <verilated.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

namespace {

// big numbers

struct BnFree {
  void operator()(BIGNUM* value) const { BN_free(value); }
};
using Bn = std::unique_ptr<BIGNUM, BnFree>;

BN_CTX* ctx() {
  static BN_CTX* shared = BN_CTX_new();
  return shared;
}

Bn bn() { return Bn(BN_new()); }
Bn bn_word(uint64_t value) {
  Bn result = bn();
  BN_set_word(result.get(), value);
  return result;
}
Bn bn(const BIGNUM* value) { return Bn(BN_dup(value)); }
Bn bn_hex(const char* text) {
  BIGNUM* value = nullptr;
  BN_hex2bn(&value, text);
  return Bn(value);
}
std::string hex(const BIGNUM* value) {
  char* text = BN_bn2hex(value);
  std::string result(text);
  OPENSSL_free(text);
  return result;
}

uint32_t mod_word(const BIGNUM* value, uint32_t modulus) {
  return uint32_t(BN_mod_word(value, modulus));
}

std::vector<uint32_t> words_msb_first(const BIGNUM* value, int count) {
  std::vector<uint8_t> bytes(count * 4);
  BN_bn2binpad(value, bytes.data(), int(bytes.size()));
  std::vector<uint32_t> words(count);
  for (int index = 0; index < count; index++)
    words[index] = (uint32_t(bytes[4 * index]) << 24) | (uint32_t(bytes[4 * index + 1]) << 16) |
                   (uint32_t(bytes[4 * index + 2]) << 8) | bytes[4 * index + 3];
  return words;
}

// classes and residues

struct ClassInfo {
  int channels;
  int bytes;
  int segments;
};

const ClassInfo kClasses[7] = {{9, 32, 1},   {13, 48, 1},  {33, 128, 2}, {49, 192, 2},
                               {65, 256, 4}, {97, 384, 4}, {129, 512, 4}};

bool is_prime32(uint64_t value) {
  if (value < 2) return false;
  for (uint64_t divisor : {2ull, 3ull, 5ull, 7ull, 11ull, 13ull}) {
    if (value % divisor == 0) return value == divisor;
  }
  uint64_t odd = value - 1;
  int shift = 0;
  while ((odd & 1) == 0) {
    odd >>= 1;
    shift++;
  }
  auto power = [&](uint64_t base, uint64_t exponent) {
    unsigned __int128 result = 1, square = base % value;
    while (exponent) {
      if (exponent & 1) result = result * square % value;
      square = square * square % value;
      exponent >>= 1;
    }
    return uint64_t(result);
  };
  for (uint64_t witness : {2ull, 3ull, 5ull, 7ull}) {
    uint64_t x = power(witness, odd);
    if (x == 1 || x == value - 1) continue;
    bool composite = true;
    for (int round = 1; round < shift; round++) {
      x = uint64_t((unsigned __int128)x * x % value);
      if (x == value - 1) {
        composite = false;
        break;
      }
    }
    if (composite) return false;
  }
  return true;
}

std::vector<uint32_t> g_primes;

struct Basis {
  int h;
  std::vector<uint32_t> m1, m2;
  Bn M1, M2;
  std::vector<uint32_t> inv_m1_hat;  // |(M1/m1_e)^-1| mod m1_e
  std::vector<uint32_t> m2_mod_m1;   // |M2| mod m1_e
  std::vector<uint32_t> m1_inv_b2;   // |M1^-1| mod m2_e
  std::vector<uint32_t> inv_m2_hat;  // |(M2/m2_e)^-1| mod m2_e
  std::vector<uint32_t> m1_mod_m2;   // |M1| mod m2_e
};

Basis g_basis[7];

uint32_t inverse_word(uint64_t value, uint32_t modulus) {
  Bn a = bn_word(value % modulus), m = bn_word(modulus), result = bn();
  if (!BN_mod_inverse(result.get(), a.get(), m.get(), ctx())) return 0;
  return uint32_t(BN_get_word(result.get()));
}

void build_bases() {
  for (uint64_t c = 1; g_primes.size() < 258; c += 2)
    if (is_prime32((uint64_t(1) << 32) - c)) g_primes.push_back(uint32_t((uint64_t(1) << 32) - c));
  for (int cls = 0; cls < 7; cls++) {
    Basis& basis = g_basis[cls];
    basis.h = kClasses[cls].channels;
    basis.M1 = bn_word(1);
    basis.M2 = bn_word(1);
    for (int e = 0; e < basis.h; e++) {
      basis.m1.push_back(g_primes[2 * e]);
      basis.m2.push_back(g_primes[2 * e + 1]);
      BN_mul_word(basis.M1.get(), g_primes[2 * e]);
      BN_mul_word(basis.M2.get(), g_primes[2 * e + 1]);
    }
    for (int e = 0; e < basis.h; e++) {
      Bn hat = bn(basis.M1.get());
      BN_div_word(hat.get(), basis.m1[e]);
      basis.inv_m1_hat.push_back(inverse_word(mod_word(hat.get(), basis.m1[e]), basis.m1[e]));
      basis.m2_mod_m1.push_back(mod_word(basis.M2.get(), basis.m1[e]));
      basis.m1_inv_b2.push_back(inverse_word(mod_word(basis.M1.get(), basis.m2[e]), basis.m2[e]));
      Bn hat2 = bn(basis.M2.get());
      BN_div_word(hat2.get(), basis.m2[e]);
      basis.inv_m2_hat.push_back(inverse_word(mod_word(hat2.get(), basis.m2[e]), basis.m2[e]));
      basis.m1_mod_m2.push_back(mod_word(basis.M1.get(), basis.m2[e]));
    }
  }
}

// reconstruct from one basis by CRT
Bn crt(const std::vector<uint32_t>& residues, const std::vector<uint32_t>& moduli,
       const BIGNUM* product) {
  Bn sum = bn_word(0);
  for (size_t e = 0; e < moduli.size(); e++) {
    Bn hat = bn(product);
    BN_div_word(hat.get(), moduli[e]);
    uint32_t weight =
        uint32_t((uint64_t)residues[e] * inverse_word(mod_word(hat.get(), moduli[e]), moduli[e]) %
                 moduli[e]);
    BN_mul_word(hat.get(), weight);
    BN_add(sum.get(), sum.get(), hat.get());
  }
  BN_mod(sum.get(), sum.get(), product, ctx());
  return sum;
}

// lane variables

struct Var {
  std::vector<uint32_t> r1, r2;
  bool valid = false;
  Bn value = bn_word(0);
};

struct SlotState {
  int cls = 0;
  std::vector<Var> vars = std::vector<Var>(128);
  bool mmk_checked = false;
  std::vector<std::tuple<uint64_t, int, int, int, int, int>> trace;
  uint64_t start_cycle = 0;
  int mm_count = 0;
  int op_count = 0;
  bool sign = false;
};

SlotState g_slots[8];
std::mt19937_64 g_rng(12345);
struct ErrorLog {
  size_t count = 0;
  std::vector<std::string> first;
  size_t size() const { return count; }
  bool empty() const { return count == 0; }
  const std::string& operator[](size_t index) const {
    static const std::string more = "(further errors)";
    return index < first.size() ? first[index] : more;
  }
};
ErrorLog g_errors;
uint64_t g_cycle = 0;
bool g_random_ports = true;

void error(const std::string& text) {
  if (g_errors.count < 20)
    fprintf(stderr, "cycle %llu: %s\n", (unsigned long long)g_cycle, text.c_str());
  if (g_errors.first.size() < 100) g_errors.first.push_back(text);
  g_errors.count++;
}

void set_value(int slot, int index, const BIGNUM* value) {
  SlotState& state = g_slots[slot];
  const Basis& basis = g_basis[state.cls];
  Var& var = state.vars[index];
  var.r1.resize(basis.h);
  var.r2.resize(basis.h);
  for (int e = 0; e < basis.h; e++) {
    var.r1[e] = mod_word(value, basis.m1[e]);
    var.r2[e] = mod_word(value, basis.m2[e]);
  }
  var.valid = true;
  var.value = bn(value);
  if (BN_cmp(value, basis.M1.get()) >= 0 || BN_cmp(value, basis.M2.get()) >= 0)
    error("slot " + std::to_string(slot) + " var " + std::to_string(index) +
          " value exceeds the bases");
  if (index == 1) state.mmk_checked = false;
}

// value of a residue vector when both bases agree
void settle(int slot, int index) {
  SlotState& state = g_slots[slot];
  const Basis& basis = g_basis[state.cls];
  Var& var = state.vars[index];
  Bn x1 = crt(var.r1, basis.m1, basis.M1.get());
  Bn x2 = crt(var.r2, basis.m2, basis.M2.get());
  var.valid = BN_cmp(x1.get(), x2.get()) == 0;
  var.value = std::move(x1);
  if (index == 1) state.mmk_checked = false;
}

Var& var_of(int slot, int index) {
  Var& var = g_slots[slot].vars[index];
  const Basis& basis = g_basis[g_slots[slot].cls];
  if ((int)var.r1.size() != basis.h) {
    var.r1.assign(basis.h, 0);
    var.r2.assign(basis.h, 0);
    var.valid = true;
    var.value = bn_word(0);
  }
  return var;
}

void check_mmk(int slot) {
  SlotState& state = g_slots[slot];
  if (state.mmk_checked) return;
  const Basis& basis = g_basis[state.cls];
  Var& n = var_of(slot, 0);
  Var& mmk = var_of(slot, 1);
  for (int e = 0; e < basis.h; e++) {
    uint64_t ninv = inverse_word(mod_word(n.value.get(), basis.m1[e]), basis.m1[e]);
    uint32_t lambda =
        uint32_t((basis.m1[e] - ninv) % basis.m1[e] * basis.inv_m1_hat[e] % basis.m1[e]);
    uint32_t b2 = uint32_t((uint64_t)mod_word(n.value.get(), basis.m2[e]) * basis.m1_inv_b2[e] %
                           basis.m2[e]);
    if (mmk.r1[e] != lambda || mmk.r2[e] != b2) {
      error("slot " + std::to_string(slot) + " VAR_MMK does not match N in channel " +
            std::to_string(e));
      break;
    }
  }
  state.mmk_checked = true;
}

// One of the eight CHINV steps, four iterations of square and multiply over m - 2 from an
// accumulator of one. After the last step the accumulator is x^(m-2), the inverse of x.
uint32_t chinv_step(uint32_t x, uint32_t accumulator, uint32_t m, int step) {
  uint64_t exponent = m - 2, value = step == 0 ? 1 : accumulator;
  for (int iteration = 4 * step; iteration < 4 * step + 4; iteration++) {
    uint64_t square = value * value % m;
    value = (exponent >> (31 - iteration)) & 1 ? square * x % m : square;
  }
  return uint32_t(value);
}

enum MacOp { MO_MM, MO_ADD, MO_SUB, MO_MULC, MO_CSWAP, MO_CSEL, MO_MOV, MO_ZERO, MO_CHINV,
             MO_TSEL, MO_LDC, MO_PMUL };

void exec(int slot, int op, int dst, int a, int b, int imm, int bit) {
  SlotState& state = g_slots[slot];
  const Basis& basis = g_basis[state.cls];
  const int h = basis.h;
  Var& va = var_of(slot, a);
  Var& vb = var_of(slot, b);
  var_of(slot, dst);
  Var& vn = var_of(slot, 0);
  Bn result = bn();
  switch (op) {
    case MO_MM: {
      check_mmk(slot);
      if (!va.valid || !vb.valid || !vn.valid) {
        error("MM on a residue vector that is not a value");
        return;
      }
      const BIGNUM* n = vn.value.get();
      Bn product = bn(), limit = bn(), q = bn(), ninv = bn(), t = bn();
      BN_mul(product.get(), va.value.get(), vb.value.get(), ctx());
      BN_mul(limit.get(), basis.M1.get(), n, ctx());
      if (BN_cmp(product.get(), limit.get()) >= 0) error("MM input bound a b < M1 N broken");
      BN_mod_inverse(ninv.get(), n, basis.M1.get(), ctx());
      BN_mod_mul(q.get(), product.get(), ninv.get(), basis.M1.get(), ctx());
      if (!BN_is_zero(q.get())) BN_sub(q.get(), basis.M1.get(), q.get());
      BN_mul(t.get(), q.get(), n, ctx());
      BN_add(t.get(), t.get(), product.get());
      BN_div(result.get(), nullptr, t.get(), basis.M1.get(), ctx());
      if (g_rng() & 1) BN_add(result.get(), result.get(), n);
      set_value(slot, dst, result.get());
      state.mm_count++;
      return;
    }
    case MO_ADD:
    case MO_SUB:
    case MO_MULC: {
      Var out;
      out.r1.resize(h);
      out.r2.resize(h);
      for (int e = 0; e < h; e++) {
        uint64_t m1 = basis.m1[e], m2 = basis.m2[e];
        if (op == MO_ADD) {
          out.r1[e] = uint32_t((va.r1[e] + (uint64_t)vb.r1[e]) % m1);
          out.r2[e] = uint32_t((va.r2[e] + (uint64_t)vb.r2[e]) % m2);
        } else if (op == MO_SUB) {
          out.r1[e] = uint32_t((va.r1[e] + m1 - vb.r1[e] + (uint64_t)imm * vn.r1[e] % m1) % m1);
          out.r2[e] = uint32_t((va.r2[e] + m2 - vb.r2[e] + (uint64_t)imm * vn.r2[e] % m2) % m2);
        } else {
          out.r1[e] = uint32_t((uint64_t)va.r1[e] * imm % m1);
          out.r2[e] = uint32_t((uint64_t)va.r2[e] * imm % m2);
        }
      }
      bool value_level = va.valid && (op == MO_MULC || vb.valid);
      if (value_level) {
        if (op == MO_ADD) {
          BN_add(result.get(), va.value.get(), vb.value.get());
        } else if (op == MO_SUB) {
          Bn multiple = bn(vn.value.get());
          BN_mul_word(multiple.get(), imm);
          BN_add(result.get(), va.value.get(), multiple.get());
          BN_sub(result.get(), result.get(), vb.value.get());
          if (BN_is_negative(result.get())) error("SUB went negative, multiple of N too small");
        } else {
          BN_copy(result.get(), va.value.get());
          BN_mul_word(result.get(), imm);
        }
        if (!BN_is_negative(result.get())) set_value(slot, dst, result.get());
      } else {
        Var& target = state.vars[dst];
        target.r1 = out.r1;
        target.r2 = out.r2;
        settle(slot, dst);
      }
      return;
    }
    case MO_CSWAP:
      if (bit) std::swap(state.vars[a], state.vars[b]);
      if (a == 1 || b == 1) state.mmk_checked = false;
      return;
    case MO_CSEL:
    case MO_MOV:
    case MO_TSEL: {
      int source = op == MO_CSEL ? (bit ? b : a) : op == MO_TSEL ? a + imm : a;
      Var copy;
      Var& from = var_of(slot, source);
      copy.r1 = from.r1;
      copy.r2 = from.r2;
      copy.valid = from.valid;
      copy.value = bn(from.value.get());
      int half = imm & 3;
      Var& target = state.vars[dst];
      if (op == MO_MOV && (half == 1 || half == 2)) {
        if (half == 1) target.r1 = copy.r1;
        if (half == 2) target.r2 = copy.r2;
        settle(slot, dst);
      } else {
        target = std::move(copy);
        if (dst == 1) state.mmk_checked = false;
      }
      return;
    }
    case MO_ZERO:
      set_value(slot, dst, bn_word(0).get());
      return;
    case MO_CHINV:
    case MO_LDC:
    case MO_PMUL: {
      Var& target = state.vars[dst];
      std::vector<uint32_t> r1(h), r2(h);
      for (int e = 0; e < h; e++) {
        if (op == MO_CHINV) {
          r1[e] = chinv_step(va.r1[e], target.r1[e], basis.m1[e], imm & 7);
          r2[e] = chinv_step(va.r2[e], target.r2[e], basis.m2[e], imm & 7);
        } else if (op == MO_PMUL) {
          r1[e] = uint32_t((uint64_t)va.r1[e] * vb.r1[e] % basis.m1[e]);
          r2[e] = uint32_t((uint64_t)va.r2[e] * vb.r2[e] % basis.m2[e]);
        } else {
          int i1 = imm & 0xff, i2 = (imm >> 8) & 0xff;
          r1[e] = i1 == 0 ? basis.inv_m1_hat[e] : i1 == 1 ? basis.m2_mod_m1[e] : 0;
          r2[e] = i2 == 2   ? basis.m1_inv_b2[e]
                  : i2 == 3 ? basis.inv_m2_hat[e]
                  : i2 == 4 ? basis.m1_mod_m2[e]
                            : 0;
          if (i1 > 1 || i2 < 2 || i2 > 4) error("constant load outside the channel constants");
        }
      }
      target.r1 = r1;
      target.r2 = r2;
      settle(slot, dst);
      return;
    }
    default:
      error("unknown macro-instruction " + std::to_string(op));
  }
}

uint64_t g_port_lfsr = 0xace1u;

}  // namespace

// engine model entry points

extern "C" void mme_exec(int segment, int cls, int bank, int op, int dst, int src_a, int src_b,
                         int imm, int bit_value, long long cycle) {
  int slot = segment * 2 + bank;
  SlotState& state = g_slots[slot];
  if (state.cls != cls) error("engine class differs from the job class");
  int public_imm = op == MO_TSEL ? 0 : imm;
  state.trace.emplace_back(uint64_t(cycle) - state.start_cycle, op, dst, src_a, src_b, public_imm);
  state.op_count++;
  static const char* trace_env = getenv("SEQ_TRACE");
  if (trace_env && atoi(trace_env) == slot)
    printf("trace slot %d cycle %lld op %d dst %d a %d b %d imm %d bit %d\n", slot, cycle, op, dst,
           src_a, src_b, imm, bit_value);
  exec(slot, op, dst, src_a, src_b, imm, bit_value);
}

// A held macro-instruction waits for the engine from the first cycle it is offered
struct EngineHold {
  int op = -1, dst = -1;
  long long length = 0, start = -1;
  uint64_t bench_start = 0;
};

EngineHold g_hold[4];

extern "C" int mme_hold(int segment, int valid, int op, int dst, long long cycle) {
  EngineHold& hold = g_hold[segment];
  if (valid && hold.start < 0 && op == hold.op && dst == hold.dst) {
    hold.start = cycle;
    hold.bench_start = g_cycle;
  }
  return hold.start >= 0 && cycle < hold.start + hold.length;
}

extern "C" int mme_port_free(int segment, long long cycle) {
  (void)segment;
  (void)cycle;
  if (!g_random_ports) return 1;
  g_port_lfsr = g_port_lfsr * 6364136223846793005ull + 1442695040888963407ull;
  return ((g_port_lfsr >> 33) & 3) != 0;
}

int g_uop_width = 0;

extern "C" void mme_uop_width(int width) { g_uop_width = width; }

extern "C" void mme_zero(int segment, long long cycle) {
  (void)segment;
  (void)cycle;
}

namespace {

// packed layouts

// job_t
const Layout kJob{3, 4, 4, 3, 4, 6, 8, 16, 8, 7, 16, 64, 64, 1};
enum { J_SLOT, J_GEN, J_MASK, J_CLS, J_OP, J_QUEUE, J_TENANT, J_RID, J_FLAGS, J_HANDLE, J_EXP,
       J_IN, J_OUT, J_SYS };
// ld_req_t
const Layout kLd{3, 4, 3, 4, 7, 2, 1, 64, 16, 16, 2, 7, 3, 1};
enum { L_SLOT, L_GEN, L_CLS, L_MASK, L_DST, L_SRC, L_LE, L_ADDR, L_NBYTES, L_RID, L_CHECK,
       L_KEY, L_COMP, L_TOBITS };
const Layout kLdDone{3, 7, 1};
// rev_req_t
const Layout kRev{4, 3, 4, 3, 4, 7, 64, 16, 1, 7, 3};
enum { R_OP, R_SLOT, R_GEN, R_CLS, R_MASK, R_SRC, R_ADDR, R_RID, R_LE, R_KEY, R_COMP };
const Layout kRevDone{3, 1, 8};
const Layout kBitWord{3, 32, 1};
// key_req_t
const Layout kKey{2, 3, 4, 3, 4, 7, 1, 3, 3, 7};
enum { K_OP, K_SLOT, K_GEN, K_CLS, K_MASK, K_HANDLE, K_HALF, K_VEC, K_COMP, K_VAR };
// xfer_req_t
const Layout kXfer{2, 2, 4, 1, 4, 11, 2, 64, 2};
enum { X_OP, X_SEG, X_MASK, X_BANK, X_LANE, X_ADDR, X_HALF, X_DATA, X_SRC };

enum Op { OP_MODEXP = 1, OP_RSA_PUB = 2, OP_RSA_SIGN = 3, OP_ECDSA_SIGN = 4, OP_ECDSA_VERIFY = 5, OP_ECDH = 6, OP_X25519 = 7, OP_KEY_SETUP = 8, OP_SYS_SETUP = 10 };
enum Status { ST_OK = 0, ST_UNSUPPORTED = 2, ST_RANGE = 6, ST_POINT_INVALID = 7, ST_SIG_INVALID = 8, ST_RESULT_ZERO = 9, ST_DMA_WRITE = 11, ST_ABORTED = 12, ST_CONTEXT_INVALID = 13 };
enum Comp { KC_N = 0, KC_E = 1, KC_P = 2, KC_Q = 3, KC_DQ = 5, KC_QINV = 6, KC_D = 7 };
enum Vec { KV_QINV = 4, KV_BLIND_A = 5, KV_BLIND_B = 6 };
const int KT_RSA_CRT = 3;
enum RevOp { RV_STORE, RV_TO_FWD, RV_ZERO_TEST, RV_COMPARE, RV_M1_MOD_N, RV_KEY_TO_FWD,
             RV_MOD_N, RV_BLIND, RV_GARNER, RV_BITS };

// key store, host memory and converter models

struct KeyStore {
  std::map<int, std::map<int, Bn>> comps;
  std::map<std::pair<int, int>, std::pair<std::vector<uint32_t>, std::vector<uint32_t>>> vectors;
  const BIGNUM* comp(int handle, int index) {
    auto& entry = comps[handle][index];
    if (!entry) {
      error("key component " + std::to_string(index) + " of handle " + std::to_string(handle) +
            " missing");
      entry = bn_word(0);
    }
    return entry.get();
  }
};

KeyStore g_keys;
std::map<uint64_t, uint8_t> g_memory;

Bn read_be(uint64_t addr, int bytes) {
  std::vector<uint8_t> data(bytes);
  for (int index = 0; index < bytes; index++) data[index] = g_memory[addr + index];
  return Bn(BN_bin2bn(data.data(), bytes, nullptr));
}

Bn read_le(uint64_t addr, int bytes) {
  std::vector<uint8_t> data(bytes);
  for (int index = 0; index < bytes; index++) data[index] = g_memory[addr + index];
  return Bn(BN_lebin2bn(data.data(), bytes, nullptr));
}

void write_le(uint64_t addr, const BIGNUM* value, int bytes) {
  std::vector<uint8_t> data(bytes);
  BN_bn2lebinpad(value, data.data(), bytes);
  for (int index = 0; index < bytes; index++) g_memory[addr + index] = data[index];
}

void write_be(uint64_t addr, const BIGNUM* value, int bytes) {
  std::vector<uint8_t> data(bytes);
  BN_bn2binpad(value, data.data(), bytes);
  for (int index = 0; index < bytes; index++) g_memory[addr + index] = data[index];
}

struct XferItem {
  int op, seg, bank, addr;
};

// one queue of transfer requests per source, checked against what appears on the segment buses
struct XferSource {
  std::deque<XferItem> queue;
  int source;
  uint64_t offered = 0;
  bool valid() const { return !queue.empty(); }
};

XferSource g_xfer_fwd{{}, 0}, g_xfer_keys{{}, 1}, g_xfer_rev{{}, 2};

void queue_writes(XferSource& source, int slot, int cls, int mask, int op) {
  const int h = kClasses[cls].channels;
  const int lanes = kClasses[cls].segments * 16;
  int lead = slot / 2;
  (void)mask;
  for (int e = 0; e < h; e++) {
    int lane = e % lanes;
    source.queue.push_back({op, lead + lane / 16, slot & 1, e / lanes});
  }
}

struct Pending {
  Packed payload;
  uint64_t ready_at;
};

int delay(int base) { return g_random_ports ? base + int(g_rng() % 8) : base; }

struct FwdModel {
  std::deque<Pending> loads;
  bool busy = false;
  Packed current{133};
  uint64_t done_at = 0;
  bool wrote = false;
  std::deque<std::pair<int, int>> done_events;  // slot, dst | fail << 8
  std::map<int, std::deque<Bn>> rev_words;      // values from rev for LS_REV loads
  std::map<int, std::deque<Bn>> to_rev;         // to-bits values for RV_BITS
};

// requests served one at a time, in order
struct RequestQueue {
  std::deque<Packed> requests;
  bool busy = false;
  Packed current;
  uint64_t done_at = 0;
  bool queued = false;

  explicit RequestQueue(int width) : current(width) {}

  void start(int latency) {
    if (busy || requests.empty()) return;
    current = requests.front();
    requests.pop_front();
    busy = true;
    queued = false;
    done_at = g_cycle + delay(latency);
  }
};

struct RevModel : RequestQueue {
  std::deque<std::tuple<int, int, int>> done_events;  // slot, flag, status
  std::deque<std::tuple<int, uint32_t, int>> bits;    // slot, word, last
  RevModel() : RequestQueue(116) {}
};

struct KeyModel : RequestQueue {
  std::deque<int> done_events;
  std::deque<std::tuple<int, uint32_t, int>> bits;
  KeyModel() : RequestQueue(37) {}
};

FwdModel g_fwd;
RevModel g_rev;
std::deque<Bn> g_entropy;  // values the entropy port gives ahead of random ones
KeyModel g_key;

// jobs

struct Job {
  std::string name;
  int op = OP_ECDH;
  int cls = 0;
  int slot = 0;
  int handle = 0;
  int flags = 0;
  int exp_bits = 0;
  uint64_t stop_after = 0;  // assert stop this many cycles after the start
  bool stop_at_output = false;  // assert stop once its first output conversion is on offer
  bool output_error = false;    // the first output conversion ends with a write error
  bool output_offered = false;
  int outputs_taken = 0;
  bool hold = false;        // never given the segment
  uint64_t drain_after_hold = 0;  // run flag falls this many cycles into an engine hold
  uint64_t drain_cycle = 0;
  int runs = 0;
  uint64_t in_addr = 0, out_addr = 0;
  int expect_status = ST_OK;
  Bn expect_out;
  Bn expect_s;
  std::function<void(Job&)> check;
  // progress
  int state = 0;  // 0 waiting, 1 resident, 2 done, 3 retired
  int gen = 1;
  uint64_t start_cycle = 0, done_cycle = 0;
  int status = -1;
  std::vector<std::tuple<uint64_t, int, int, int, int, int>> trace;
  int mm_count = 0, op_count = 0;
  // context spill: parked once the slot has issued park_after_ops macro-instructions, or two
  // cycles into an engine hold, then saved, cleared and loaded into move_to
  uint64_t park_after_ops = 0;
  bool park_on_hold = false;
  int move_to = -1;
  int spill_phase = 0;
  int spill_from = -1;
  uint64_t spill_cycle = 0;
  uint64_t reset_after_words = 0;  // reset once this many saved words are taken
  bool spill_dropped = false;      // dropped as the scheduler does once the last is taken
  // bank words moved over the spill client: variables of the program per lane, read from the
  // parked slot once wait_for has retired, and written into the new slot before the load
  int bank_vars = 0;
  const Job* wait_for = nullptr;
  std::vector<Packed> saved;
  // a restore whose record fails its tag, loaded from words rewritten by tamper first
  bool restore_fails = false;
  std::function<void(std::vector<Packed>&)> tamper;
};

int seg_mask_of(const Job& job) {
  int count = kClasses[job.cls].segments;
  int lead = job.slot / 2;
  return ((1 << count) - 1) << lead;
}

// harness

struct Bench {
  Vwdw_seq* top;
  std::vector<Job*> jobs;
  bool preempt = false;
  uint64_t slice = 3000;
  int running[4] = {-1, -1, -1, -1};  // slot running on a segment
  uint64_t slice_start[4] = {0, 0, 0, 0};
  std::map<int, int> zero_count[4][2];
  int zero_total[4][2] = {};
  uint64_t zero_first[4][2] = {};  // cycle of the first zeroize word since zero_total was cleared
  uint64_t seen_fwd = 0, seen_keys = 0, seen_rev = 0;
  // context save and load port, driven as the spill unit would
  uint32_t hold = 0;
  bool save_request = false;
  int save_slot = 0;
  std::deque<Packed> load_words;
  int load_slot = 0, load_gen = 0;
  bool load_offered = false;
  // restore request and its answer, each a pulse of one cycle
  bool restore_request = false, restore_answer = false, restore_ok = false;
  int restore_mask = 0;
  Packed restore_job = Packed(kJob.total);
  bool reset_due = false;
  // spill transfer client, checked in order on each segment bus
  struct SpillItem {
    int op, seg, bank, lane, addr;
    uint64_t data;
  };
  std::deque<SpillItem> spill_queue[4];
  std::deque<SpillItem> spill_expect[4];
  uint64_t spill_offered_at[4] = {}, spill_max_wait = 0, spill_seen = 0;
  // longest gap between zeroize words of one bank, and spill words within two cycles of one
  uint64_t zero_last[4][2] = {}, zero_max_gap = 0, spill_beside_zero = 0;
  // cycles in which spill transfers are on two or more segment buses
  uint64_t spill_parallel = 0;
  bool spill_offered[4] = {};
  void queue_bank(const Job& job, int slot, int op);

  explicit Bench(Vwdw_seq* model) : top(model) {}

  void tick();
  void reset();
  void run(uint64_t limit);
};

template <typename Port>
Packed get_port(const Port& port, int width) {
  Packed value(width);
  load(value, port);
  return value;
}

// every bank word of the job's variables, lane by lane on each of its segments
void Bench::queue_bank(const Job& job, int slot, int op) {
  int slots = job.cls < 2 ? 1 : job.cls == 6 ? 3 : 2;
  int words = job.bank_vars * slots;
  for (int seg = slot / 2; seg < slot / 2 + kClasses[job.cls].segments; seg++)
    for (int lane = 0; lane < 16; lane++)
      for (int addr = 0; addr < words; addr++)
        spill_queue[seg].push_back({op, seg, slot & 1, lane, addr,
                               (uint64_t(seg) << 56) ^ (uint64_t(lane) << 40) ^ uint64_t(addr) ^ g_cycle});
}

void Bench::reset() {
  top->i_rst_n = 0;
  top->i_job_start_valid = 0;
  top->i_ctx_run = 0;
  top->i_ctx_stop = 0;
  top->i_ctx_retire = 0;
  top->i_ld_ready = 0;
  top->i_ld_done_valid = 0;
  top->i_rev_ready = 0;
  top->i_rev_done_valid = 0;
  top->i_rev_bits_valid = 0;
  top->i_key_ready = 0;
  top->i_key_done_valid = 0;
  top->i_key_bits_valid = 0;
  top->i_fwd_xfer_valid = 0;
  top->i_keys_xfer_valid = 0;
  top->i_rev_xfer_valid = 0;
  hold = 0;
  for (auto& list : spill_queue) list.clear();
  for (auto& list : spill_expect) list.clear();
  for (bool& offered : spill_offered) offered = false;
  top->i_spill_valid = 0;
  save_request = false;
  load_words.clear();
  load_offered = false;
  restore_request = false;
  restore_answer = false;
  reset_due = false;
  top->i_ctx_hold = 0;
  top->i_save_valid = 0;
  top->i_save_slot = 0;
  top->i_saved_ready = 0;
  top->i_load_valid = 0;
  top->i_load_slot = 0;
  top->i_load_gen = 0;
  for (int index = 0; index < 4; index++) top->i_load_word[index] = 0;
  top->i_restore_valid = 0;
  top->i_restore_sec = 0;
  top->i_restore_gen = 0;
  top->i_restore_done_valid = 0;
  top->i_restore_done_ok = 0;
  store(Packed(kJob.total), top->i_restore_job);
  for (int cycle = 0; cycle < 8; cycle++) {
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();
  }
  top->i_rst_n = 1;
}

void Bench::tick() {
  g_cycle++;
  top->i_clk = 0;

  // scheduler
  top->i_job_start_valid = 0;
  for (Job* job : jobs) {
    if (job->state != 0) continue;
    bool busy = false;
    for (Job* other : jobs)
      if (other != job && other->state == 1 && (seg_mask_of(*other) & seg_mask_of(*job)) &&
          (other->slot & 1) == (job->slot & 1))
        busy = true;
    if (busy || !((top->o_ctx_free >> job->slot) & 1) || top->o_scrubbing) continue;
    Packed start(kJob.total);
    kJob.put(start, J_SLOT, job->slot);
    kJob.put(start, J_GEN, job->gen);
    kJob.put(start, J_MASK, seg_mask_of(*job));
    kJob.put(start, J_CLS, job->cls);
    kJob.put(start, J_OP, job->op);
    kJob.put(start, J_RID, 0x1234);
    kJob.put(start, J_FLAGS, job->flags);
    kJob.put(start, J_HANDLE, job->handle);
    kJob.put(start, J_EXP, job->exp_bits);
    kJob.put(start, J_IN, job->in_addr);
    kJob.put(start, J_OUT, job->out_addr);
    kJob.put(start, J_SYS, job->op == OP_SYS_SETUP);
    store(start, top->i_job_start);
    top->i_job_start_valid = 1;
    job->state = 1;
    job->start_cycle = g_cycle;
    SlotState& slot_state = g_slots[job->slot];
    slot_state = SlotState();
    slot_state.cls = job->cls;
    slot_state.start_cycle = g_cycle + 1;
    slot_state.sign = job->op == OP_RSA_SIGN;
    for (int var = 0; var < 128; var++) var_of(job->slot, var);
    break;
  }

  // run control: a job holds all of its segments or none
  uint32_t run = top->i_ctx_run;
  uint32_t retire = 0;
  for (Job* job : jobs) {
    if (job->state != 1) continue;
    int mask = seg_mask_of(*job);
    int lead = job->slot / 2;
    bool done = (top->o_ctx_done >> job->slot) & 1;
    if (running[lead] == job->slot) {
      int other = job->slot ^ 1;
      bool other_ready = false;
      for (Job* peer : jobs)
        if (peer->state == 1 && peer->slot == other && ((top->o_ctx_ready >> other) & 1))
          other_ready = true;
      bool expire = preempt && kClasses[job->cls].segments == 1 &&
                    g_cycle - slice_start[lead] > slice && other_ready &&
                    !((top->o_ctx_last >> job->slot) & 1);
      bool held = job->drain_after_hold && job->runs == 1 && g_hold[lead].start >= 0 &&
                  g_cycle >= g_hold[lead].bench_start + job->drain_after_hold;
      if (held && !job->drain_cycle) job->drain_cycle = g_cycle;
      bool park = job->spill_phase == 0 && job->move_to >= 0 && !done &&
                  ((job->park_after_ops && g_slots[job->slot].op_count >= int(job->park_after_ops)) ||
                   (job->park_on_hold && g_hold[lead].start >= 0 &&
                    g_cycle >= g_hold[lead].bench_start + 2));
      if (park) {
        job->spill_phase = 1;
        job->spill_from = job->slot;
        hold |= 1u << job->slot;
      }
      if (done || expire || held || job->spill_phase == 1) run &= ~(1u << job->slot);
      if (!((run >> job->slot) & 1) && ((top->o_ctx_drained >> job->slot) & 1))
        for (int seg = 0; seg < 4; seg++)
          if ((mask >> seg) & 1) running[seg] = -1;
      continue;
    }
    // a job past its last macro-instruction ends from its bank and is never run again
    if (done || job->hold || job->spill_phase != 0 || ((top->o_ctx_last >> job->slot) & 1)) continue;
    bool clear = true;
    for (int seg = 0; seg < 4; seg++)
      if ((mask >> seg) & 1)
        if (running[seg] >= 0 || !((top->o_ctx_drained >> (seg * 2 + ((job->slot & 1) ^ 1))) & 1))
          clear = false;
    if (clear) {
      for (int seg = 0; seg < 4; seg++)
        if ((mask >> seg) & 1) {
          running[seg] = job->slot;
          slice_start[seg] = g_cycle;
        }
      run |= 1u << job->slot;
      job->runs++;
    }
  }
  top->i_ctx_run = run;

  for (Job* job : jobs) {
    if (job->state == 1 && ((top->o_ctx_done >> job->slot) & 1) && !((run >> job->slot) & 1) &&
        ((top->o_ctx_drained >> job->slot) & 1)) {
      job->state = 2;
      job->done_cycle = g_cycle;
      job->status = int((top->o_ctx_status >> (8 * job->slot)) & 0xff);
      job->trace = g_slots[job->slot].trace;
      job->mm_count = g_slots[job->slot].mm_count;
      job->op_count = g_slots[job->slot].op_count;
      retire |= 1u << job->slot;
      job->state = 3;
      // the scheduler's flush at retirement drops converter state of the slot
      g_fwd.to_rev[job->slot].clear();
      g_fwd.rev_words[job->slot].clear();
    }
  }

  // context spill: save the parked context, clear the slot as at a retirement, move the bank
  // model to the new slot and load the saved words there
  for (Job* job : jobs) {
    if (job->state != 1 || job->spill_phase == 0) continue;
    int from = job->spill_from, to = job->move_to;
    switch (job->spill_phase) {
      case 1:
        if ((top->o_ctx_last_taken >> from) & 1) {
          if ((top->o_ctx_parked >> from) & 1) error(job->name + ": parked after its last macro-instruction");
          hold &= ~(1u << from);
          job->spill_phase = 0;
          job->move_to = -1;
          job->spill_dropped = true;
          break;
        }
        if (((top->o_ctx_parked >> from) & 1) && running[from / 2] != from && !save_request) {
          save_request = true;
          save_slot = from;
          job->saved.clear();
          job->spill_phase = 2;
        }
        break;
      case 2:
        if (job->saved.size() == 36) job->spill_phase = job->bank_vars ? 10 : 3;
        break;
      case 10:
        if (!job->wait_for || job->wait_for->state == 3) {
          queue_bank(*job, from, 1);
          job->spill_phase = 11;
        }
        break;
      case 11:
      case 12:
        if (std::all_of(spill_queue, spill_queue + 4, [](const auto& list) { return list.empty(); }) &&
            std::all_of(spill_expect, spill_expect + 4, [](const auto& list) { return list.empty(); }))
          job->spill_phase = job->spill_phase == 11 ? 3 : 13;
        break;
      case 3:
        retire |= 1u << from;
        if (to != from) {
          std::swap(g_slots[to], g_slots[from]);
          g_slots[from] = SlotState();
        }
        job->spill_phase = 4;
        break;
      case 4:
        hold &= ~(1u << from);
        if (((top->o_ctx_free >> to) & 1) && job->bank_vars) {
          queue_bank(*job, to, 0);
          job->spill_phase = 12;
          break;
        }
        [[fallthrough]];
      case 13:
        if ((top->o_ctx_free >> to) & 1) {
          job->slot = to;
          job->gen = job->gen % 15 + 1;
          hold |= 1u << to;
          load_slot = to;
          load_gen = job->gen;
          restore_request = true;
          restore_mask = seg_mask_of(*job);
          job->spill_phase = 14;
        }
        break;
      case 14: {
        // the words follow the request, as the record's first block leaves the cipher
        std::vector<Packed> words = job->saved;
        if (job->tamper) job->tamper(words);
        for (const Packed& word : words) load_words.push_back(word);
        job->spill_phase = 5;
        break;
      }
      case 5:
        if (load_words.empty() && !((top->o_ctx_free >> to) & 1)) {
          job->spill_cycle = g_cycle;
          job->spill_phase = 6;
        }
        break;
      case 6:
        // the tag is compared once the bank words have arrived, and a failed restore retires
        if (g_cycle >= job->spill_cycle + 4) {
          restore_answer = true;
          restore_ok = !job->restore_fails;
          restore_job = Packed(kJob.total);
          kJob.put(restore_job, J_CLS, job->cls);
          kJob.put(restore_job, J_OP, job->op);
          kJob.put(restore_job, J_FLAGS, job->flags);
          job->spill_phase = job->restore_fails ? 8 : 7;
        }
        break;
      case 8:
        if (g_cycle >= job->spill_cycle + 8) {
          retire |= 1u << to;
          hold &= ~(1u << to);
          job->state = 3;
          job->status = ST_CONTEXT_INVALID;
          job->spill_phase = 0;
          job->move_to = -1;
          g_slots[to] = SlotState();
        }
        break;
      default:
        // the job stays held for a few cycles after its load, as while its bank words arrive
        if (g_cycle >= job->spill_cycle + 8) {
          hold &= ~(1u << to);
          job->spill_phase = 0;
          job->move_to = -1;
        }
    }
  }
  // one spill port per segment bus, each offered on its own
  Packed spill_requests(4 * kXfer.total);
  top->i_spill_valid = 0;
  for (int seg = 0; seg < 4; seg++) {
    spill_offered[seg] = !spill_queue[seg].empty() &&
                         (spill_offered[seg] || !g_random_ports || g_rng() % 8 != 0);
    if (!spill_offered[seg]) continue;
    const SpillItem& item = spill_queue[seg].front();
    int base = seg * kXfer.total;
    top->i_spill_valid |= 1 << seg;
    kXfer.put(spill_requests, X_OP, item.op, base);
    kXfer.put(spill_requests, X_SEG, item.seg, base);
    kXfer.put(spill_requests, X_MASK, 1 << item.seg, base);
    kXfer.put(spill_requests, X_BANK, item.bank, base);
    kXfer.put(spill_requests, X_LANE, item.lane, base);
    kXfer.put(spill_requests, X_ADDR, item.addr, base);
    kXfer.put(spill_requests, X_HALF, 3, base);
    kXfer.put(spill_requests, X_DATA, item.data, base);
  }
  store(spill_requests, top->i_spill);
  top->i_ctx_hold = hold;
  top->i_save_valid = save_request;
  top->i_save_slot = save_slot;
  top->i_saved_ready = g_random_ports ? (g_rng() % 3 != 0) : 1;
  load_offered = !load_words.empty() && (load_offered || !g_random_ports || g_rng() % 4 != 0);
  top->i_load_valid = load_offered;
  top->i_load_slot = load_slot;
  top->i_load_gen = load_gen;
  if (!load_words.empty()) store(load_words.front(), top->i_load_word);
  top->i_restore_valid = restore_request;
  top->i_restore_sec = restore_request ? (load_slot << 4) | restore_mask : 0;
  top->i_restore_gen = restore_request ? load_gen : 0;
  top->i_restore_done_valid = restore_answer;
  top->i_restore_done_ok = restore_answer && restore_ok;
  store(restore_answer ? restore_job : Packed(kJob.total), top->i_restore_job);
  restore_request = false;
  restore_answer = false;

  top->i_ctx_retire = retire;
  // A request on offer was granted to its context in the cycle before, so a stop raised now
  // meets the context in the cycle after the grant of its output conversion.
  if (top->o_rev_valid) {
    Packed offered = get_port(top->o_rev, kRev.total);
    int op = int(kRev.get(offered, R_OP));
    for (Job* job : jobs)
      if (job->state == 1 && job->slot == int(kRev.get(offered, R_SLOT)) && (op == RV_STORE || op == RV_GARNER))
        job->output_offered = true;
  }
  uint32_t stop = 0;
  for (Job* job : jobs)
    if (job->state == 1 && ((job->stop_after && g_cycle >= job->start_cycle + job->stop_after) ||
                            (job->stop_at_output && job->output_offered)))
      stop |= 1u << job->slot;
  top->i_ctx_stop = stop;

  // forward converter
  top->i_ld_ready = g_random_ports ? (g_rng() % 4 != 0) : 1;
  top->i_ld_done_valid = 0;
  if (!g_fwd.done_events.empty()) {
    auto event = g_fwd.done_events.front();
    g_fwd.done_events.pop_front();
    Packed done(kLdDone.total);
    kLdDone.put(done, 0, event.first);
    kLdDone.put(done, 1, event.second & 0x7f);
    kLdDone.put(done, 2, event.second >> 8);
    store(done, top->i_ld_done);
    top->i_ld_done_valid = 1;
  }

  // the head of a bit-word queue, held until taken
  auto offer_bits = [&](const std::deque<std::tuple<int, uint32_t, int>>& queue, auto& valid,
                        auto& port) {
    valid = !queue.empty();
    if (queue.empty()) return;
    auto [slot, word, last] = queue.front();
    Packed bits(kBitWord.total);
    kBitWord.put(bits, 0, slot);
    kBitWord.put(bits, 1, word);
    kBitWord.put(bits, 2, last);
    store(bits, port);
  };

  // reverse converter
  top->i_rev_ready = g_random_ports ? (g_rng() % 3 != 0) : 1;
  top->i_rev_done_valid = 0;
  if (!g_rev.done_events.empty()) {
    auto [slot, flag, status] = g_rev.done_events.front();
    g_rev.done_events.pop_front();
    Packed done(kRevDone.total);
    kRevDone.put(done, 0, slot);
    kRevDone.put(done, 1, flag);
    kRevDone.put(done, 2, status);
    store(done, top->i_rev_done);
    top->i_rev_done_valid = 1;
  }
  offer_bits(g_rev.bits, top->i_rev_bits_valid, top->i_rev_bits);

  // key store
  top->i_key_ready = g_random_ports ? (g_rng() % 3 != 0) : 1;
  top->i_key_done_valid = 0;
  if (!g_key.done_events.empty()) {
    top->i_key_done_slot = g_key.done_events.front();
    g_key.done_events.pop_front();
    top->i_key_done_valid = 1;
  }
  offer_bits(g_key.bits, top->i_key_bits_valid, top->i_key_bits);

  // transfer sources
  auto offer = [&](XferSource& source, auto& valid, auto& port) {
    valid = source.valid();
    if (source.valid()) {
      Packed request(kXfer.total);
      const XferItem& item = source.queue.front();
      kXfer.put(request, X_OP, item.op);
      kXfer.put(request, X_SEG, item.seg);
      kXfer.put(request, X_MASK, 1 << item.seg);
      kXfer.put(request, X_BANK, item.bank);
      kXfer.put(request, X_ADDR, item.addr);
      kXfer.put(request, X_HALF, 3);
      kXfer.put(request, X_SRC, source.source);
      store(request, port);
    }
  };
  offer(g_xfer_fwd, top->i_fwd_xfer_valid, top->i_fwd_xfer);
  offer(g_xfer_keys, top->i_keys_xfer_valid, top->i_keys_xfer);
  offer(g_xfer_rev, top->i_rev_xfer_valid, top->i_rev_xfer);

  top->eval();

  // handshakes of this edge
  bool ld_take = top->o_ld_valid && top->i_ld_ready;
  bool rev_take = top->o_rev_valid && top->i_rev_ready;
  bool key_take = top->o_key_valid && top->i_key_ready;
  bool rev_bits_take = top->i_rev_bits_valid && top->o_rev_bits_ready;
  bool key_bits_take = top->i_key_bits_valid && top->o_key_bits_ready;
  bool fwd_xfer_take = top->i_fwd_xfer_valid && top->o_fwd_xfer_ready;
  bool keys_xfer_take = top->i_keys_xfer_valid && top->o_keys_xfer_ready;
  bool rev_xfer_take = top->i_rev_xfer_valid && top->o_rev_xfer_ready;
  Packed ld = get_port(top->o_ld, kLd.total);
  Packed rev = get_port(top->o_rev, kRev.total);
  Packed key = get_port(top->o_key, kKey.total);
  bool save_take = top->i_save_valid && top->o_save_ready;
  bool word_take = top->o_saved_valid && top->i_saved_ready;
  bool load_take = top->i_load_valid && top->o_load_ready;
  int spill_take = top->i_spill_valid & top->o_spill_ready;
  Packed saved_word = get_port(top->o_saved_word, 128);
  int saved_slot = top->o_saved_slot;
  bool saved_last = top->o_saved_last;

  // requests name the generation and segments of the job that holds the slot
  auto check_request = [&](const Packed& request, const Layout& layout, int slot_field,
                           int gen_field, int mask_field, const char* what) {
    int slot = int(layout.get(request, slot_field));
    for (Job* job : jobs)
      if (job->state == 1 && job->slot == slot && job->spill_phase == 0 &&
          (int(layout.get(request, gen_field)) != job->gen ||
           int(layout.get(request, mask_field)) != seg_mask_of(*job)))
        error(job->name + ": " + what + " request with another generation or segment mask");
  };
  if (ld_take) check_request(ld, kLd, L_SLOT, L_GEN, L_MASK, "load");
  if (rev_take) check_request(rev, kRev, R_SLOT, R_GEN, R_MASK, "rev");
  if (key_take) check_request(key, kKey, K_SLOT, K_GEN, K_MASK, "key");

  top->i_clk = 1;
  top->eval();

  // a spill request taken at this edge is on its segment bus after it
  for (int seg = 0; seg < 4; seg++) {
    if ((top->i_spill_valid >> seg & 1) && !spill_offered_at[seg]) spill_offered_at[seg] = g_cycle;
    if (!(spill_take >> seg & 1)) continue;
    spill_max_wait = std::max(spill_max_wait, g_cycle - spill_offered_at[seg]);
    spill_offered_at[seg] = 0;
    spill_expect[seg].push_back(spill_queue[seg].front());
    spill_queue[seg].pop_front();
    spill_offered[seg] = false;
  }

  // segment bus and engine outputs after the edge
  Packed seg_xfer = get_port(top->o_seg_xfer, 4 * kXfer.total);
  Packed seg_uop = get_port(top->o_seg_uop, 4 * g_uop_width);
  int spill_buses = 0;
  for (int seg = 0; seg < 4; seg++) {
    if ((top->o_seg_xfer_valid >> seg) & 1) {
      int base = seg * kXfer.total;
      int op = int(kXfer.get(seg_xfer, X_OP, base));
      int src = int(kXfer.get(seg_xfer, X_SRC, base));
      if (op != 3 && int(kXfer.get(seg_xfer, X_SEG, base)) != seg)
        error("transfer on the wrong segment bus");
      if (src == 3 && op != 2) {
        // a spill transfer, in the order it was taken
        spill_seen++;
        spill_buses++;
        if (g_cycle <= zero_last[seg][0] + 2 || g_cycle <= zero_last[seg][1] + 2) spill_beside_zero++;
        if (spill_expect[seg].empty()) {
          error("spill transfer on segment " + std::to_string(seg) + " that was never requested");
        } else {
          const SpillItem& item = spill_expect[seg].front();
          if (op != item.op || int(kXfer.get(seg_xfer, X_BANK, base)) != item.bank ||
              int(kXfer.get(seg_xfer, X_LANE, base)) != item.lane ||
              int(kXfer.get(seg_xfer, X_ADDR, base)) != item.addr ||
              (op == 0 && kXfer.get(seg_xfer, X_DATA, base) != item.data))
            error("spill transfer on segment " + std::to_string(seg) + " differs from its request");
          spill_expect[seg].pop_front();
        }
      } else if (src == 3) {
        int bank = int(kXfer.get(seg_xfer, X_BANK, base));
        if (zero_last[seg][bank] && g_cycle - zero_last[seg][bank] < 64)
          zero_max_gap = std::max(zero_max_gap, g_cycle - zero_last[seg][bank]);
        zero_last[seg][bank] = g_cycle;
        zero_count[seg][bank][int(kXfer.get(seg_xfer, X_ADDR, base))]++;
        if (zero_total[seg][bank]++ == 0) zero_first[seg][bank] = g_cycle;
      } else if (src == 0) {
        seen_fwd++;
      } else if (src == 1) {
        seen_keys++;
      } else {
        seen_rev++;
      }
    }
    int base = seg * g_uop_width;
    if (seg_uop.get(base + 8, 8) == 0xa5) {
      int engine = int(seg_uop.get(base, 2));
      bool ok = false;
      for (Job* job : jobs)
        if (job->state == 1 && job->slot / 2 == engine && ((seg_mask_of(*job) >> seg) & 1))
          ok = true;
      if (!ok) error("segment " + std::to_string(seg) + " driven by the wrong engine");
    }
  }
  if (spill_buses > 1) spill_parallel++;

  // model updates for the handshakes
  if (save_take) save_request = false;
  if (load_take) {
    load_words.pop_front();
    load_offered = false;
  }
  if (word_take) {
    Job* owner = nullptr;
    for (Job* job : jobs)
      if (job->state == 1 && job->spill_phase == 2 && job->spill_from == saved_slot) owner = job;
    if (!owner) {
      error("saved word of slot " + std::to_string(saved_slot) + ", which is not being saved");
    } else {
      owner->saved.push_back(saved_word);
      if (saved_last != (owner->saved.size() == 36))
        error(owner->name + ": last flag on saved word " + std::to_string(owner->saved.size() - 1));
      if (owner->reset_after_words && owner->saved.size() == owner->reset_after_words)
        reset_due = true;
    }
  }
  if (fwd_xfer_take) g_xfer_fwd.queue.pop_front();
  if (keys_xfer_take) g_xfer_keys.queue.pop_front();
  if (rev_xfer_take) g_xfer_rev.queue.pop_front();
  if (ld_take) g_fwd.loads.push_back({ld, g_cycle + delay(30)});
  if (rev_take) {
    g_rev.requests.push_back(rev);
    int op = int(kRev.get(rev, R_OP));
    for (Job* job : jobs)
      if (job->state == 1 && job->slot == int(kRev.get(rev, R_SLOT)) && (op == RV_STORE || op == RV_GARNER))
        job->outputs_taken++;
  }
  if (key_take) g_key.requests.push_back(key);
  if (rev_bits_take) {
    // a bit stream completes with its last word
    auto [slot, word, last] = g_rev.bits.front();
    (void)word;
    g_rev.bits.pop_front();
    if (last) g_rev.done_events.push_back({slot, 0, ST_OK});
  }
  if (key_bits_take) {
    bool last = std::get<2>(g_key.bits.front());
    int slot = std::get<0>(g_key.bits.front());
    g_key.bits.pop_front();
    if (last) g_key.done_events.push_back(slot);
  }

  // forward converter: one load at a time, in order
  if (!g_fwd.busy && !g_fwd.loads.empty() && g_fwd.loads.front().ready_at <= g_cycle) {
    Packed& request = g_fwd.loads.front().payload;
    int slot = int(kLd.get(request, L_SLOT));
    int src = int(kLd.get(request, L_SRC));
    bool start = src != 2 || !g_fwd.rev_words[slot].empty();
    if (start) {
      g_fwd.current = request;
      g_fwd.loads.pop_front();
      g_fwd.busy = true;
      g_fwd.wrote = false;
      g_fwd.done_at = g_cycle + delay(20);
    }
  }
  if (g_fwd.busy && !g_fwd.wrote) {
    Packed& request = g_fwd.current;
    int slot = int(kLd.get(request, L_SLOT));
    int cls = int(kLd.get(request, L_CLS));
    bool to_bits = kLd.get(request, L_TOBITS);
    if (!to_bits) queue_writes(g_xfer_fwd, slot, cls, int(kLd.get(request, L_MASK)), 0);
    g_fwd.wrote = true;
  }
  if (g_fwd.busy && g_fwd.wrote && g_xfer_fwd.queue.empty() && g_fwd.done_at <= g_cycle) {
    Packed& request = g_fwd.current;
    int slot = int(kLd.get(request, L_SLOT));
    int cls = int(kLd.get(request, L_CLS));
    int dst = int(kLd.get(request, L_DST));
    int src = int(kLd.get(request, L_SRC));
    bool to_bits = kLd.get(request, L_TOBITS);
    Bn value;
    if (src == 0 && kLd.get(request, L_LE)) {
      // little-endian loads are X25519 strings, whose bit 255 is cleared
      value = read_le(kLd.get(request, L_ADDR), int(kLd.get(request, L_NBYTES)));
      BN_clear_bit(value.get(), 255);
    } else if (src == 0) {
      value = read_be(kLd.get(request, L_ADDR), int(kLd.get(request, L_NBYTES)));
      // the message of a sign half is read in the whole class
      int nbytes = int(kLd.get(request, L_NBYTES)), bytes = kClasses[cls].bytes;
      if (nbytes != bytes && !(g_slots[slot].sign && nbytes == 2 * bytes)) error("load length");
    } else if (src == 2) {
      value = std::move(g_fwd.rev_words[slot].front());
      g_fwd.rev_words[slot].pop_front();
    } else if (!g_entropy.empty()) {
      value = std::move(g_entropy.front());
      g_entropy.pop_front();
    } else {
      value = bn_word(0);
      BN_rand(value.get(), int(kLd.get(request, L_NBYTES)) * 8, -1, 0);
    }
    int fail = 0;
    int check = int(kLd.get(request, L_CHECK));
    if (check == 3) {
      // a modulus with a zero residue in some channel of the class
      const Basis& basis = g_basis[cls];
      for (int e = 0; e < basis.h; e++)
        if (BN_mod_word(value.get(), basis.m1[e]) == 0 || BN_mod_word(value.get(), basis.m2[e]) == 0)
          fail = 1;
    } else if (check != 0) {
      const BIGNUM* limit =
          g_keys.comp(int(kLd.get(request, L_KEY)), int(kLd.get(request, L_COMP)));
      if (BN_cmp(value.get(), limit) >= 0) fail = 1;
      if (check == 2 && BN_is_zero(value.get())) fail = 1;
    }
    if (to_bits)
      g_fwd.to_rev[slot].push_back(std::move(value));
    else
      set_value(slot, dst, value.get());
    static const char* trace_env = getenv("SEQ_TRACE");
    if (trace_env && atoi(trace_env) == slot)
      printf("trace slot %d cycle %llu load done dst %d fail %d to_bits %d\n", slot,
             (unsigned long long)g_cycle, dst, fail, int(to_bits));
    g_fwd.done_events.push_back({slot, dst | (fail << 8)});
    g_fwd.busy = false;
  }

  // reverse converter
  g_rev.start(40);
  if (g_rev.busy) {
    Packed& request = g_rev.current;
    int op = int(kRev.get(request, R_OP));
    int slot = int(kRev.get(request, R_SLOT));
    int cls = int(kRev.get(request, R_CLS));
    bool reads = op == RV_STORE || op == RV_ZERO_TEST || op == RV_TO_FWD || op == RV_COMPARE ||
                 op == RV_BLIND;
    if (!g_rev.queued) {
      if (reads) queue_writes(g_xfer_rev, slot, cls, int(kRev.get(request, R_MASK)), 1);
      g_rev.queued = true;
    }
    bool words_missing = (op == RV_BITS && g_fwd.to_rev[slot].empty()) ||
                         (op == RV_BLIND && g_fwd.to_rev[slot].empty());
    if (g_xfer_rev.queue.empty() && g_rev.done_at <= g_cycle && !words_missing) {
      int handle = int(kRev.get(request, R_KEY));
      int comp = int(kRev.get(request, R_COMP));
      bool keyed = op != RV_BITS;
      const BIGNUM* modulus = keyed ? g_keys.comp(handle, comp) : nullptr;
      int words = kClasses[cls].bytes / 4;
      int flag = 0;
      if (reads) {
        // the variable holds CRT weights of B1, the sum over them is the value mod M1
        Var& var = var_of(slot, int(kRev.get(request, R_SRC)));
        const Basis& basis = g_basis[cls];
        Bn sum = bn_word(0);
        for (int e = 0; e < basis.h; e++) {
          Bn hat = bn(basis.M1.get());
          BN_div_word(hat.get(), basis.m1[e]);
          BN_mul_word(hat.get(), var.r1[e]);
          BN_add(sum.get(), sum.get(), hat.get());
        }
        BN_mod(sum.get(), sum.get(), basis.M1.get(), ctx());
        Bn reduced = bn();
        BN_mod(reduced.get(), sum.get(), modulus, ctx());
        if (op == RV_STORE && kRev.get(request, R_LE))
          write_le(kRev.get(request, R_ADDR), reduced.get(), kClasses[cls].bytes);
        else if (op == RV_STORE)
          write_be(kRev.get(request, R_ADDR), reduced.get(), kClasses[cls].bytes);
        if (op == RV_ZERO_TEST) flag = BN_is_zero(reduced.get());
        static const char* trace_env = getenv("SEQ_TRACE");
        if (trace_env && atoi(trace_env) == slot)
          printf("trace slot %d cycle %llu rev op %d value %s\n", slot,
                 (unsigned long long)g_cycle, op, hex(reduced.get()).c_str());
        if (op == RV_TO_FWD) g_fwd.rev_words[slot].push_back(std::move(reduced));
        // k comes from the variable and rho from 64 bits of entropy, k + rho n goes out as bits
        if (op == RV_BLIND) {
          Bn blinded = bn();
          BN_mul(blinded.get(), g_fwd.to_rev[slot].front().get(), modulus, ctx());
          BN_add(blinded.get(), blinded.get(), reduced.get());
          g_fwd.to_rev[slot].pop_front();
          int count = (kClasses[cls].bytes * 8 + 64) / 32;
          std::vector<uint32_t> list = words_msb_first(blinded.get(), count);
          for (int index = 0; index < count; index++)
            g_rev.bits.push_back({slot, list[index], index == count - 1});
        }
      } else if (op == RV_KEY_TO_FWD) {
        g_fwd.rev_words[slot].push_back(bn(modulus));
      } else if (op == RV_M1_MOD_N) {
        Bn a = bn();
        BN_mod(a.get(), g_basis[cls].M1.get(), modulus, ctx());
        g_fwd.rev_words[slot].push_back(std::move(a));
      } else if (op == RV_BITS) {
        if (g_fwd.to_rev[slot].empty()) error("RV_BITS without words");
        else {
          std::vector<uint32_t> list = words_msb_first(g_fwd.to_rev[slot].front().get(), words);
          g_fwd.to_rev[slot].pop_front();
          for (int index = 0; index < words; index++)
            g_rev.bits.push_back({slot, list[index], index == words - 1});
        }
      } else {
        error("rev operation not modelled " + std::to_string(op));
      }
      int status = ST_OK;
      for (Job* job : jobs)
        if (job->state == 1 && job->slot == slot && job->output_error && op == RV_STORE) {
          status = ST_DMA_WRITE;
          job->output_error = false;
        }
      if (op != RV_BITS && op != RV_BLIND) g_rev.done_events.push_back({slot, flag, status});
      g_rev.busy = false;
    }
  }

  // key store
  g_key.start(12);
  if (g_key.busy) {
    Packed& request = g_key.current;
    int op = int(kKey.get(request, K_OP));
    int slot = int(kKey.get(request, K_SLOT));
    int cls = int(kKey.get(request, K_CLS));
    int handle = int(kKey.get(request, K_HANDLE));
    int vec = int(kKey.get(request, K_VEC));
    int index = int(kKey.get(request, K_VAR));
    if (!g_key.queued) {
      if (op != 2) queue_writes(g_xfer_keys, slot, cls, int(kKey.get(request, K_MASK)), op == 0 ? 0 : 1);
      g_key.queued = true;
    }
    if (g_xfer_keys.queue.empty() && g_key.done_at <= g_cycle) {
      if (op == 0) {
        auto found = g_keys.vectors.find({handle, vec});
        if (found == g_keys.vectors.end()) {
          error("key vector missing");
        } else {
          Var& var = var_of(slot, index);
          var.r1 = found->second.first;
          var.r2 = found->second.second;
          settle(slot, index);
        }
        g_key.done_events.push_back(slot);
      } else if (op == 1) {
        Var& var = var_of(slot, index);
        g_keys.vectors[{handle, vec}] = {var.r1, var.r2};
        g_key.done_events.push_back(slot);
      } else {
        int comp = int(kKey.get(request, K_COMP));
        int words = comp == KC_E ? 2 : kClasses[cls].bytes / 4;
        std::vector<uint32_t> list = words_msb_first(g_keys.comp(handle, comp), words);
        for (int item = 0; item < words; item++)
          g_key.bits.push_back({slot, list[item], item == words - 1});
      }
      g_key.busy = false;
    }
  }
}

void Bench::run(uint64_t limit) {
  uint64_t end = g_cycle + limit;
  while (g_cycle < end) {
    bool pending = false;
    for (Job* job : jobs)
      if (job->state < 2) pending = true;
    if (!pending || g_errors.count > 200) break;
    tick();
  }
  for (Job* job : jobs)
    if (job->state < 2)
      fprintf(stderr,
              "stuck %s: slot %d run %d ready %d drained %d done %d last %d running %d %d %d %d\n",
              job->name.c_str(), job->slot, (top->i_ctx_run >> job->slot) & 1,
              (top->o_ctx_ready >> job->slot) & 1, (top->o_ctx_drained >> job->slot) & 1,
              (top->o_ctx_done >> job->slot) & 1, (top->o_ctx_last >> job->slot) & 1, running[0],
              running[1], running[2], running[3]);
  // let the zeroize finish
  for (int cycle = 0; cycle < 600; cycle++) tick();
}

// curves

struct Curve {
  int cls;
  int nid;
  int p_handle, n_handle;
  EC_GROUP* group;
  Bn p, n, b;
};

Curve g_p256, g_p384;

void init_curve(Curve& curve, int cls, int nid, int p_handle, int n_handle) {
  curve.cls = cls;
  curve.nid = nid;
  curve.p_handle = p_handle;
  curve.n_handle = n_handle;
  curve.group = EC_GROUP_new_by_curve_name(nid);
  curve.p = bn();
  curve.n = bn();
  curve.b = bn();
  Bn a = bn();
  EC_GROUP_get_curve(curve.group, curve.p.get(), a.get(), curve.b.get(), ctx());
  EC_GROUP_get_order(curve.group, curve.n.get(), ctx());
  g_keys.comps[p_handle][KC_N] = bn(curve.p.get());
  g_keys.comps[p_handle][KC_E] = bn(curve.b.get());
  g_keys.comps[n_handle][KC_N] = bn(curve.n.get());
  g_keys.comps[n_handle][KC_E] = bn_word(0);
}

void random_point(const Curve& curve, Bn& x, Bn& y) {
  EC_POINT* point = EC_POINT_new(curve.group);
  Bn k = bn();
  BN_rand_range(k.get(), curve.n.get());
  if (BN_is_zero(k.get())) BN_one(k.get());
  EC_POINT_mul(curve.group, point, k.get(), nullptr, nullptr, ctx());
  x = bn();
  y = bn();
  EC_POINT_get_affine_coordinates(curve.group, point, x.get(), y.get(), ctx());
  EC_POINT_free(point);
}

Bn shared_x(const Curve& curve, const BIGNUM* d, const BIGNUM* x, const BIGNUM* y) {
  EC_POINT* point = EC_POINT_new(curve.group);
  EC_POINT* result = EC_POINT_new(curve.group);
  EC_POINT_set_affine_coordinates(curve.group, point, x, y, ctx());
  EC_POINT_mul(curve.group, result, nullptr, point, d, ctx());
  Bn rx = bn(), ry = bn();
  EC_POINT_get_affine_coordinates(curve.group, result, rx.get(), ry.get(), ctx());
  EC_POINT_free(point);
  EC_POINT_free(result);
  return rx;
}

uint64_t g_next_buffer = 0x10000;
int g_next_key = 10;

// private keys of the tests take handles 10 to 29, away from the moduli and the system keys
int next_key() {
  int handle = g_next_key;
  g_next_key = g_next_key == 29 ? 10 : g_next_key + 1;
  return handle;
}

// The private scalar goes to a key slot, or with in_buffer into the first input field. The
// other fields follow it, and the output fields are filled with 0xa5.
Job* curve_job(int op, const Curve& curve, const BIGNUM* d, bool in_buffer,
               const std::vector<const BIGNUM*>& fields, int outputs, const std::string& name) {
  Job* job = new Job();
  job->name = name;
  job->op = op;
  job->cls = curve.cls;
  int bytes = kClasses[curve.cls].bytes;
  job->in_addr = g_next_buffer;
  job->out_addr = g_next_buffer + 0x400;
  g_next_buffer += 0x800;
  int field = 0;
  if (in_buffer) {
    job->flags = 1;
    write_be(job->in_addr, d, bytes);
    field = 1;
  } else {
    job->handle = next_key();
    g_keys.comps[job->handle][KC_D] = bn(d);
  }
  for (const BIGNUM* value : fields) write_be(job->in_addr + field++ * bytes, value, bytes);
  for (int index = 0; index < outputs * bytes; index++) g_memory[job->out_addr + index] = 0xa5;
  return job;
}

Job* ecdh_job(const Curve& curve, const BIGNUM* d, const BIGNUM* x, const BIGNUM* y,
              bool in_buffer, int expect, const std::string& name) {
  Job* job = curve_job(OP_ECDH, curve, d, in_buffer, {x, y}, 1, name);
  job->expect_status = expect;
  if (expect == ST_OK) job->expect_out = shared_x(curve, d, x, y);
  return job;
}

// compares one output of a job that should have succeeded
bool check_result(const Job& job, const std::string& what, const BIGNUM* got,
                  const BIGNUM* expect) {
  if (job.expect_status != ST_OK || BN_cmp(got, expect) == 0) return true;
  error(job.name + ": " + what + " " + hex(got) + ", expected " + hex(expect));
  return false;
}

bool check_job(Job& job) {
  bool ok = true;
  if (job.status != job.expect_status) {
    error(job.name + ": status " + std::to_string(job.status) + ", expected " +
          std::to_string(job.expect_status));
    ok = false;
  }
  int bytes = kClasses[job.cls].bytes;
  if (job.op == OP_MODEXP || job.op == OP_RSA_PUB)
    ok &= check_result(job, "result", read_be(job.out_addr, bytes).get(), job.expect_out.get());
  if (job.op == OP_ECDSA_SIGN) {
    Bn r = read_be(job.out_addr, bytes), s = read_be(job.out_addr + bytes, bytes);
    if (job.expect_status == ST_OK && (BN_cmp(r.get(), job.expect_out.get()) != 0 ||
                                       BN_cmp(s.get(), job.expect_s.get()) != 0)) {
      error(job.name + ": r, s = " + hex(r.get()) + ", " + hex(s.get()) + ", expected " +
            hex(job.expect_out.get()) + ", " + hex(job.expect_s.get()));
      ok = false;
    }
  }
  if (job.op == OP_X25519)
    ok &= check_result(job, "u", read_le(job.out_addr, bytes).get(), job.expect_out.get());
  if (job.op == OP_ECDH) {
    ok &= check_result(job, "x", read_be(job.out_addr, bytes).get(), job.expect_out.get());
    if (job.expect_status != ST_OK) {
      for (int index = 0; index < bytes; index++)
        if (g_memory[job.out_addr + index] != 0xa5) {
          error(job.name + ": output written on a failure");
          ok = false;
          break;
        }
    }
  }
  if (job.check) job.check(job);
  return ok;
}

void check_setup(Job& job, const BIGNUM* n) {
  const Basis& basis = g_basis[job.cls];
  auto& nv = g_keys.vectors[{job.handle, 0}];
  auto& mmk = g_keys.vectors[{job.handle, 1}];
  auto& r2 = g_keys.vectors[{job.handle, 2}];
  auto& r3 = g_keys.vectors[{job.handle, 3}];
  if ((int)nv.first.size() != basis.h || (int)r3.first.size() != basis.h) {
    error(job.name + ": vectors not stored");
    return;
  }
  for (int e = 0; e < basis.h; e++) {
    uint64_t m1 = basis.m1[e], m2 = basis.m2[e];
    uint64_t ninv = inverse_word(mod_word(n, uint32_t(m1)), uint32_t(m1));
    uint32_t lambda = uint32_t((m1 - ninv) % m1 * basis.inv_m1_hat[e] % m1);
    uint32_t b2 = uint32_t(mod_word(n, uint32_t(m2)) * uint64_t(basis.m1_inv_b2[e]) % m2);
    if (nv.first[e] != mod_word(n, uint32_t(m1)) || nv.second[e] != mod_word(n, uint32_t(m2)))
      error(job.name + ": KV_N wrong in channel " + std::to_string(e));
    if (mmk.first[e] != lambda || mmk.second[e] != b2)
      error(job.name + ": KV_MMK wrong in channel " + std::to_string(e));
  }
  for (int power = 2; power <= 3; power++) {
    auto& vec = power == 2 ? r2 : r3;
    Bn x1 = crt(vec.first, basis.m1, basis.M1.get());
    Bn x2 = crt(vec.second, basis.m2, basis.M2.get());
    Bn expect = bn(), exponent = bn_word(power), got = bn(), bound = bn(n);
    BN_mod_exp(expect.get(), basis.M1.get(), exponent.get(), n, ctx());
    BN_mod(got.get(), x1.get(), n, ctx());
    BN_mul_word(bound.get(), 3);
    if (BN_cmp(x1.get(), x2.get()) != 0 || BN_cmp(got.get(), expect.get()) != 0 ||
        BN_cmp(x1.get(), bound.get()) >= 0)
      error(job.name + ": KV_R" + std::to_string(power) + " wrong");
  }
}

Job* setup_job(int op, int cls, int handle, const BIGNUM* n, const std::string& name) {
  Job* job = new Job();
  job->name = name;
  job->op = op;
  job->cls = cls;
  job->handle = handle;
  g_keys.comps[handle][KC_N] = bn(n);
  Bn modulus = bn(n);
  job->check = [modulus = std::shared_ptr<BIGNUM>(BN_dup(n), BN_free)](Job& self) {
    if (self.status == ST_OK) check_setup(self, modulus.get());
  };
  return job;
}

// value of a stored vector, out of Montgomery form modulo p
Bn stored_value(int handle, int vec, int cls, const BIGNUM* p) {
  const Basis& basis = g_basis[cls];
  Bn value = crt(g_keys.vectors[{handle, vec}].first, basis.m1, basis.M1.get());
  Bn m1_inverse = bn();
  BN_mod_inverse(m1_inverse.get(), basis.M1.get(), p, ctx());
  BN_mod_mul(value.get(), value.get(), m1_inverse.get(), p, ctx());
  return value;
}

// One RSA_CRT half in the p context. The blinding pair must satisfy A^dp B = 1 mod p, because
// A = r^e and B = r^-1 for the r drawn.
Job* crt_setup_job(int cls, int handle, const BIGNUM* p, const BIGNUM* e, const std::string& name) {
  Job* job = setup_job(OP_KEY_SETUP, cls, handle, p, name);
  job->flags = KT_RSA_CRT << 4;
  Bn p_minus_2 = bn(p), qinv = bn();
  BN_sub_word(p_minus_2.get(), 2);
  BN_rand_range(qinv.get(), p);
  g_keys.comps[handle][KC_P] = bn(p);
  g_keys.comps[handle][KC_D] = std::move(p_minus_2);
  g_keys.comps[handle][KC_E] = bn(e);
  g_keys.comps[handle][KC_QINV] = bn(qinv.get());
  auto shared = [](const BIGNUM* value) { return std::shared_ptr<BIGNUM>(BN_dup(value), BN_free); };
  job->check = [p = shared(p), e = shared(e), qinv = shared(qinv.get())](Job& self) {
    if (self.status != ST_OK) return;
    check_setup(self, p.get());
    Bn p_minus_1 = bn(p.get()), dp = bn(), power = bn();
    BN_sub_word(p_minus_1.get(), 1);
    BN_mod_inverse(dp.get(), e.get(), p_minus_1.get(), ctx());
    Bn a = stored_value(self.handle, KV_BLIND_A, self.cls, p.get());
    Bn b = stored_value(self.handle, KV_BLIND_B, self.cls, p.get());
    BN_mod_exp(power.get(), a.get(), dp.get(), p.get(), ctx());
    BN_mod_mul(power.get(), power.get(), b.get(), p.get(), ctx());
    if (!BN_is_one(power.get())) error(self.name + ": blinding pair A^dp B is not 1");
    Bn q = stored_value(self.handle, KV_QINV, self.cls, p.get());
    Bn reduced = bn();
    BN_nnmod(reduced.get(), qinv.get(), p.get(), ctx());
    if (BN_cmp(q.get(), reduced.get()) != 0) error(self.name + ": KV_QINV wrong");
  };
  return job;
}

Job* exp_job(int op, int cls, int handle, const BIGNUM* base, const BIGNUM* exponent,
             int exp_bits, int expect, const std::string& name) {
  Job* job = new Job();
  job->name = name;
  job->op = op;
  job->cls = cls;
  job->handle = handle;
  job->exp_bits = op == OP_MODEXP ? exp_bits : 0;
  int bytes = kClasses[cls].bytes;
  job->in_addr = g_next_buffer;
  job->out_addr = g_next_buffer + 0x800;
  g_next_buffer += 0x1000;
  write_be(job->in_addr, base, bytes);
  if (op == OP_MODEXP) write_be(job->in_addr + bytes, exponent, bytes);
  job->expect_status = expect;
  if (expect == ST_OK) {
    job->expect_out = bn();
    BN_mod_exp(job->expect_out.get(), base, exponent, g_keys.comp(handle, KC_N), ctx());
  }
  return job;
}

// scalar and u are 32-byte little-endian strings, and the expected u comes from OpenSSL
Job* x25519_job(const std::vector<uint8_t>& scalar, const std::vector<uint8_t>& u, bool in_buffer,
                const std::string& name) {
  Job* job = new Job();
  job->name = name;
  job->op = OP_X25519;
  job->cls = 0;
  job->in_addr = g_next_buffer;
  job->out_addr = g_next_buffer + 0x400;
  g_next_buffer += 0x800;
  int field = 0;
  if (in_buffer) {
    job->flags = 1;
    for (int index = 0; index < 32; index++) g_memory[job->in_addr + index] = scalar[index];
    field = 1;
  } else {
    job->handle = next_key();
    g_keys.comps[job->handle][KC_D] = Bn(BN_lebin2bn(scalar.data(), 32, nullptr));
  }
  for (int index = 0; index < 32; index++) g_memory[job->in_addr + 32 * field + index] = u[index];
  for (int index = 0; index < 32; index++) g_memory[job->out_addr + index] = 0xa5;
  EVP_PKEY* own = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, scalar.data(), 32);
  EVP_PKEY* peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, u.data(), 32);
  EVP_PKEY_CTX* derive = EVP_PKEY_CTX_new(own, nullptr);
  std::vector<uint8_t> secret(32, 0);
  size_t length = 32;
  EVP_PKEY_derive_init(derive);
  EVP_PKEY_derive_set_peer(derive, peer);
  bool zero = EVP_PKEY_derive(derive, secret.data(), &length) <= 0;
  bool all_zero = true;
  for (uint8_t byte : secret) all_zero = all_zero && byte == 0;
  job->expect_status = (zero || all_zero) ? ST_RESULT_ZERO : ST_OK;
  job->expect_out = Bn(BN_lebin2bn(secret.data(), 32, nullptr));
  EVP_PKEY_CTX_free(derive);
  EVP_PKEY_free(own);
  EVP_PKEY_free(peer);
  return job;
}

void print_cycles(const Job& job, const std::string& label) {
  printf("  %s: %llu cycles, %d macro-instructions, %d MMs\n", label.c_str(),
         (unsigned long long)(job.done_cycle - job.start_cycle), job.op_count, job.mm_count);
}

// runs each job alone with fixed latencies and compares traces and cycle counts
void constant_time(Bench& bench, std::vector<Job*> jobs, int slot = 2) {
  g_random_ports = false;
  for (Job* job : jobs) {
    job->slot = slot;
    bench.jobs = {job};
    bench.run(20000000);
    check_job(*job);
  }
  for (Job* job : jobs) {
    if (job->trace != jobs[0]->trace) error(job->name + ": macro-instruction trace differs");
    if (job->done_cycle - job->start_cycle != jobs[0]->done_cycle - jobs[0]->start_cycle)
      error(job->name + ": cycle count differs");
  }
  print_cycles(*jobs[0], jobs[0]->name + " alone");
  g_random_ports = true;
}

// a signature of z by the key d with nonce k, as (r, s)
void sign_with(const Curve& curve, const BIGNUM* d, const BIGNUM* k, const BIGNUM* z, Bn& r, Bn& s) {
  EC_POINT* point = EC_POINT_new(curve.group);
  EC_POINT_mul(curve.group, point, k, nullptr, nullptr, ctx());
  Bn x = bn(), y = bn(), kinv = bn(), t = bn();
  EC_POINT_get_affine_coordinates(curve.group, point, x.get(), y.get(), ctx());
  EC_POINT_free(point);
  r = bn();
  s = bn();
  BN_nnmod(r.get(), x.get(), curve.n.get(), ctx());
  BN_mod_inverse(kinv.get(), k, curve.n.get(), ctx());
  BN_mod_mul(t.get(), r.get(), d, curve.n.get(), ctx());
  BN_mod_add(t.get(), t.get(), z, curve.n.get(), ctx());
  BN_mod_mul(s.get(), kinv.get(), t.get(), curve.n.get(), ctx());
}

bool in_scalar_range(const Curve& curve, const BIGNUM* value) {
  return !BN_is_zero(value) && BN_cmp(value, curve.n.get()) < 0;
}

// d comes from a key slot, or with in_buffer from the input buffer ahead of z and k
Job* sign_job(const Curve& curve, const BIGNUM* d, const BIGNUM* k, const BIGNUM* z, bool in_buffer,
              const std::string& name) {
  Job* job = curve_job(OP_ECDSA_SIGN, curve, d, in_buffer, {z, k}, 2, name);
  job->expect_status = ST_OK;
  if (!in_scalar_range(curve, k) || (in_buffer && !in_scalar_range(curve, d))) {
    job->expect_status = ST_RANGE;
    return job;
  }
  sign_with(curve, d, k, z, job->expect_out, job->expect_s);
  if (BN_is_zero(job->expect_out.get()) || BN_is_zero(job->expect_s.get()))
    job->expect_status = ST_RESULT_ZERO;
  return job;
}

Job* verify_job(const Curve& curve, const BIGNUM* z, const BIGNUM* r, const BIGNUM* s,
                const BIGNUM* qx, const BIGNUM* qy, int expect, const std::string& name) {
  Job* job = new Job();
  job->name = name;
  job->op = OP_ECDSA_VERIFY;
  job->cls = curve.cls;
  int bytes = kClasses[curve.cls].bytes;
  job->in_addr = g_next_buffer;
  g_next_buffer += 0x800;
  const BIGNUM* fields[5] = {z, r, s, qx, qy};
  for (int index = 0; index < 5; index++) write_be(job->in_addr + index * bytes, fields[index], bytes);
  job->expect_status = expect;
  // the independent check of the expected outcome
  if (expect == ST_OK || expect == ST_SIG_INVALID) {
    EC_KEY* key = EC_KEY_new_by_curve_name(curve.nid);
    EC_POINT* point = EC_POINT_new(curve.group);
    EC_POINT_set_affine_coordinates(curve.group, point, qx, qy, ctx());
    EC_KEY_set_public_key(key, point);
    ECDSA_SIG* sig = ECDSA_SIG_new();
    ECDSA_SIG_set0(sig, BN_dup(r), BN_dup(s));
    std::vector<uint8_t> digest(bytes);
    BN_bn2binpad(z, digest.data(), bytes);
    int verdict = ECDSA_do_verify(digest.data(), bytes, sig, key);
    if ((verdict == 1) != (expect == ST_OK)) error(name + ": OpenSSL disagrees with the expectation");
    ECDSA_SIG_free(sig);
    EC_POINT_free(point);
    EC_KEY_free(key);
  }
  return job;
}

// fields of a saved context, as the units document gives them
uint64_t saved_field(const Packed& word, int lsb, int width) { return word.get(lsb, width); }

// the macro-instructions of a trace without their cycles
std::vector<std::tuple<int, int, int, int, int>> macro_sequence(const Job& job) {
  std::vector<std::tuple<int, int, int, int, int>> list;
  for (auto& [cycle, op, dst, a, b, imm] : job.trace) list.emplace_back(op, dst, a, b, imm);
  return list;
}

// A record of a one-segment P-256 ECDH parked in its ladder: the job word names its old slot,
// generation and segment, and the bit buffer holds the scalar from the key store in its first
// four entries and zeros after them.
void check_record(const Job& job, int gen, const BIGNUM* d, bool in_ladder, bool parked_macro) {
  const std::vector<Packed>& words = job.saved;
  if (words.size() != 36) {
    error(job.name + ": " + std::to_string(words.size()) + " saved words");
    return;
  }
  int from = job.spill_from;
  if (int(saved_field(words[0], 0, 3)) != from || int(saved_field(words[0], 3, 4)) != gen ||
      int(saved_field(words[0], 7, 4)) != (1 << (from / 2)) ||
      int(saved_field(words[0], 11, 3)) != job.cls || int(saved_field(words[0], 14, 4)) != job.op)
    error(job.name + ": job word does not name the saved job");
  if (saved_field(words[1], 0, 64) != job.in_addr || saved_field(words[1], 64, 64) != job.out_addr)
    error(job.name + ": address word differs from the descriptor");
  int loop_sp = int(saved_field(words[2], 68, 2)), call_sp = int(saved_field(words[2], 20, 2));
  if (in_ladder && (loop_sp != 1 || call_sp != 1))
    error(job.name + ": saved outside the ladder step, loop depth " + std::to_string(loop_sp) +
          ", call depth " + std::to_string(call_sp));
  if (parked_macro && !saved_field(words[2], 122, 1)) error(job.name + ": no parked macro saved");
  int ram_words = int(saved_field(words[3], 108, 7));
  int position = int(saved_field(words[3], 62, 13));
  if (ram_words != 4) error(job.name + ": " + std::to_string(ram_words) + " buffer entries saved");
  if (in_ladder && (position == 0 || position >= 256))
    error(job.name + ": bit position " + std::to_string(position) + " is not inside the scalar");
  std::vector<uint32_t> scalar = words_msb_first(d, 8);
  for (int word = 4; word < 36; word++)
    for (int part = 0; part < 4; part++) {
      uint32_t expect = word < 6 ? scalar[(word - 4) * 4 + 3 - part] : 0;
      if (uint32_t(saved_field(words[word], 32 * part, 32)) != expect) {
        error(job.name + ": saved bit buffer word " + std::to_string(word) + " differs");
        return;
      }
    }
}

int g_failures = 0;

void report(const std::string& name, size_t errors_before) {
  if (g_errors.size() == errors_before) {
    printf("PASS %s\n", name.c_str());
  } else {
    printf("FAIL %s: %s\n", name.c_str(), g_errors[errors_before].c_str());
    g_failures++;
  }
  fflush(stdout);
}

}  // namespace

// reset with every model and source queue emptied
void restart_bench(Bench& bench) {
  bench.reset();
  g_fwd = FwdModel();
  g_rev = RevModel();
  g_key = KeyModel();
  g_xfer_fwd.queue.clear();
  g_xfer_keys.queue.clear();
  g_xfer_rev.queue.clear();
  for (int seg = 0; seg < 4; seg++) {
    bench.running[seg] = -1;
    for (int bank = 0; bank < 2; bank++) {
      bench.zero_count[seg][bank].clear();
      bench.zero_total[seg][bank] = 0;
    }
  }
  bench.jobs.clear();
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  build_bases();
  auto* top = new Vwdw_seq();
  Bench bench(top);
  bench.reset();

  // scrub
  size_t before = g_errors.size();
  uint64_t scrub_cycles = 0;
  while (top->o_scrubbing && scrub_cycles < 5000) {
    bench.tick();
    scrub_cycles++;
  }
  for (int seg = 0; seg < 4; seg++)
    for (int bank = 0; bank < 2; bank++)
      if (bench.zero_count[seg][bank].size() != 256 || bench.zero_total[seg][bank] != 256)
        error("scrub of segment " + std::to_string(seg) + " bank " + std::to_string(bank) +
              " incomplete");
  if (top->o_ctx_free != 0xff) error("slots not free after the scrub");
  printf("scrub took %llu cycles\n", (unsigned long long)scrub_cycles);
  report("scrub", before);

  init_curve(g_p256, 0, NID_X9_62_prime256v1, 89, 90);
  init_curve(g_p384, 1, NID_secp384r1, 91, 93);
  for (Curve* curve : {&g_p256, &g_p384}) {
    Bn gx = bn(), gy = bn();
    EC_POINT_get_affine_coordinates(curve->group, EC_GROUP_get0_generator(curve->group), gx.get(),
                                    gy.get(), ctx());
    g_keys.comps[curve->p_handle][KC_P] = std::move(gx);
    g_keys.comps[curve->p_handle][KC_Q] = std::move(gy);
  }

  // start-up key setup of the system moduli, one per segment and bank
  before = g_errors.size();
  Bn p25519 = bn_hex("7FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFED");
  std::vector<Job*> setup = {
      setup_job(OP_SYS_SETUP, 0, 89, g_p256.p.get(), "setup P-256 p"),
      setup_job(OP_SYS_SETUP, 0, 90, g_p256.n.get(), "setup P-256 n"),
      setup_job(OP_SYS_SETUP, 1, 91, g_p384.p.get(), "setup P-384 p"),
      setup_job(OP_SYS_SETUP, 1, 93, g_p384.n.get(), "setup P-384 n"),
      setup_job(OP_SYS_SETUP, 0, 95, p25519.get(), "setup 2^255-19")};
  for (size_t index = 0; index < setup.size(); index++) setup[index]->slot = int(index * 2 % 8) + int(index / 4);
  bench.jobs = setup;
  for (Job* job : setup) bench.zero_total[job->slot / 2][job->slot & 1] = 0;
  bench.run(2000000);
  for (Job* job : setup) {
    check_job(*job);
    print_cycles(*job, job->name);
  }
  for (Job* job : setup)
    if (bench.zero_total[job->slot / 2][job->slot & 1] < 256)
      error("bank of " + job->name + " not zeroized at retirement");
  report("system key setup", before);

  // key setup of tenant moduli in the larger classes (two and four segments)
  before = g_errors.size();
  {
    std::vector<Job*> jobs;
    int bits_of[5] = {1024, 1536, 2048, 3072, 4096};
    int cls_of[5] = {2, 3, 4, 5, 6};
    int slot_of[5] = {0, 5, 1, 0, 1};
    int handle_of[5] = {30, 40, 70, 100, 110};
    for (int index = 0; index < 5; index++) {
      Bn n = bn();
      BN_rand(n.get(), bits_of[index], 0, 1);
      Job* job = setup_job(OP_KEY_SETUP, cls_of[index], handle_of[index], n.get(),
                           "setup C" + std::to_string(bits_of[index]));
      job->slot = slot_of[index];
      jobs.push_back(job);
    }
    // the larger classes need the whole ring, so they run after the others
    bench.jobs = {jobs[0], jobs[1]};
    bench.run(3000000);
    for (int index = 2; index < 5; index++) {
      bench.jobs = {jobs[index]};
      bench.run(3000000);
    }
    for (Job* job : jobs) {
      check_job(*job);
      print_cycles(*job, job->name);
    }
  }
  report("tenant key setup", before);

  // RSA_CRT halves, the last with an entropy value that is a multiple of p and must be drawn again
  before = g_errors.size();
  {
    Bn p = bn(), e = bn_word(65537), p_minus_1 = bn(), divisor = bn();
    do {
      BN_generate_prime_ex(p.get(), 1024, 0, nullptr, nullptr, nullptr);
      BN_copy(p_minus_1.get(), p.get());
      BN_sub_word(p_minus_1.get(), 1);
      BN_gcd(divisor.get(), e.get(), p_minus_1.get(), ctx());
    } while (!BN_is_one(divisor.get()));
    std::vector<Job*> jobs;
    for (int index = 0; index < 2; index++)
      jobs.push_back(crt_setup_job(2, 60 + index, p.get(), e.get(),
                                   "RSA_CRT setup C1024 timing " + std::to_string(index)));
    constant_time(bench, jobs, 0);
    Job* redraw = crt_setup_job(2, 62, p.get(), e.get(), "RSA_CRT setup r = p");
    g_entropy.push_back(bn(p.get()));
    g_random_ports = false;
    redraw->slot = 0;
    bench.jobs = {redraw};
    bench.run(3000000);
    g_random_ports = true;
    check_job(*redraw);
    if (!g_entropy.empty()) error("RSA_CRT setup r = p: entropy value not used");
    g_entropy.clear();
    if (redraw->done_cycle - redraw->start_cycle <= jobs[0]->done_cycle - jobs[0]->start_cycle)
      error("RSA_CRT setup r = p: no second draw");
    print_cycles(*redraw, redraw->name);
  }
  report("RSA_CRT key setup", before);

  // The q half of a split sign reaches finish while its last PMUL waits for the engine, and its
  // run flag falls in that wait with room for the PMUL, so the drain issues it and finish follows.
  // The model's key store
  // keeps one set of vectors per handle, so the q context uses the vectors of the p half set up
  // above, with dp given as dq, and m is drawn below p.
  before = g_errors.size();
  {
    const int handle = 60, v_cw = 6, v_sign_half = 68;
    const BIGNUM* p = g_keys.comp(handle, KC_P);
    Bn e = bn_word(65537), p_minus_1 = bn(p), dp = bn(), m = bn(), q = bn(), n = bn();
    BN_sub_word(p_minus_1.get(), 1);
    BN_mod_inverse(dp.get(), e.get(), p_minus_1.get(), ctx());
    BN_generate_prime_ex(q.get(), 1024, 0, nullptr, nullptr, nullptr);
    BN_mul(n.get(), p, q.get(), ctx());
    BN_rand_range(m.get(), p);
    g_keys.comps[handle][KC_N] = bn(n.get());
    g_keys.comps[handle][KC_DQ] = bn(dp.get());
    Job* job = new Job();
    job->name = "RSA_CRT sign q half, finish behind its last PMUL";
    job->op = OP_RSA_SIGN;
    job->cls = 2;
    job->handle = handle;
    job->slot = 4;
    job->in_addr = g_next_buffer;
    job->out_addr = g_next_buffer + 0x800;
    g_next_buffer += 0x1000;
    write_be(job->in_addr, m.get(), 2 * kClasses[job->cls].bytes);
    job->drain_after_hold = 16;
    g_hold[2] = EngineHold();
    g_hold[2].op = MO_PMUL;
    g_hold[2].dst = v_sign_half;
    g_hold[2].length = 48;
    Bn expect = bn();
    BN_mod_exp(expect.get(), m.get(), dp.get(), p, ctx());
    job->check = [expect = std::shared_ptr<BIGNUM>(BN_dup(expect.get()), BN_free),
                  modulus = std::shared_ptr<BIGNUM>(BN_dup(p), BN_free), v_cw,
                  v_sign_half](Job& self) {
      const EngineHold& hold = g_hold[2];
      if (hold.start < 0 || self.drain_cycle < hold.bench_start ||
          self.drain_cycle >= hold.bench_start + uint64_t(hold.length))
        error(self.name + ": run flag did not fall while the PMUL waited");
      bool issued = false;
      for (auto& [cycle, op, dst, a, b, imm] : self.trace)
        if (op == MO_PMUL && dst == v_sign_half && a == v_sign_half && b == v_cw) issued = true;
      if (!issued) error(self.name + ": last PMUL never issued");
      // the half result is left as CRT weights, whose weighted sum is the value
      const Basis& basis = g_basis[self.cls];
      Var& var = var_of(self.slot, v_sign_half);
      Bn sum = bn_word(0);
      for (int index = 0; index < basis.h; index++) {
        Bn hat = bn(basis.M1.get());
        BN_div_word(hat.get(), basis.m1[index]);
        BN_mul_word(hat.get(), var.r1[index]);
        BN_add(sum.get(), sum.get(), hat.get());
      }
      BN_mod(sum.get(), sum.get(), basis.M1.get(), ctx());
      BN_mod(sum.get(), sum.get(), modulus.get(), ctx());
      if (BN_cmp(sum.get(), expect.get()) != 0)
        error(self.name + ": s_q " + hex(sum.get()) + ", expected " + hex(expect.get()));
    };
    bench.jobs = {job};
    bench.run(3000000);
    check_job(*job);
    print_cycles(*job, job->name);
    g_hold[2] = EngineHold();
  }
  report("RSA_CRT sign q half", before);

  // modular exponentiation and RSA public operations with the keys set up above
  before = g_errors.size();
  {
    Bn n = bn();
    BN_rand(n.get(), 256, 0, 1);
    Job* setup_256 = setup_job(OP_KEY_SETUP, 0, 120, n.get(), "setup C256");
    setup_256->slot = 6;
    bench.jobs = {setup_256};
    bench.run(1000000);
    check_job(*setup_256);
    g_keys.comps[70][KC_E] = bn_word(65537);
    std::vector<Job*> jobs;
    int lengths[] = {256, 64, 1, 5, 6, 11};
    for (int index = 0; index < 6; index++) {
      Bn base = bn(), exponent = bn();
      BN_rand_range(base.get(), n.get());
      BN_rand(exponent.get(), lengths[index], -1, 0);
      jobs.push_back(exp_job(OP_MODEXP, 0, 120, base.get(), exponent.get(), lengths[index], ST_OK,
                             "C256 modexp " + std::to_string(lengths[index]) + " bits"));
    }
    jobs.push_back(exp_job(OP_MODEXP, 0, 120, bn_word(0).get(), bn_word(0).get(), 3, ST_OK,
                           "C256 modexp 0^0"));
    jobs.push_back(exp_job(OP_MODEXP, 0, 120, n.get(), bn_word(3).get(), 2, ST_RANGE,
                           "C256 modexp base N"));
    for (size_t index = 0; index < jobs.size(); index++) jobs[index]->slot = int(index);
    bench.jobs = jobs;
    bench.preempt = true;
    bench.run(10000000);
    bench.preempt = false;
    for (Job* job : jobs) check_job(*job);

    // The run flag falls while the last PMUL waits for the engine, before finish. The drain
    // issues it, and the job ends from its bank without running again.
    {
      const int v_power = 10, v_cw = 6;
      Bn base = bn(), exponent = bn();
      BN_rand_range(base.get(), n.get());
      BN_rand(exponent.get(), 16, -1, 0);
      Job* job = exp_job(OP_MODEXP, 0, 120, base.get(), exponent.get(), 16, ST_OK,
                         "C256 modexp, run falls before its last PMUL");
      job->slot = 6;
      job->drain_after_hold = 16;
      g_hold[3] = EngineHold();
      g_hold[3].op = MO_PMUL;
      g_hold[3].dst = v_power;
      g_hold[3].length = 48;
      bench.jobs = {job};
      bench.run(1000000);
      check_job(*job);
      const EngineHold& hold = g_hold[3];
      if (hold.start < 0 || job->drain_cycle < hold.bench_start ||
          job->drain_cycle >= hold.bench_start + uint64_t(hold.length))
        error(job->name + ": run flag did not fall while the PMUL waited");
      bool issued = false;
      for (auto& [cycle, op, dst, a, b, imm] : job->trace)
        if (op == MO_PMUL && dst == v_power && a == v_power && b == v_cw) issued = true;
      if (!issued) error(job->name + ": last PMUL never issued");
      if (job->runs != 1) error(job->name + ": run " + std::to_string(job->runs) + " times");
      g_hold[3] = EngineHold();
    }

    // The run flag falls two cycles into the wait of the last PMUL, too soon for the drain to
    // issue it within one MM. The drain parks it, and the job runs again to issue it.
    {
      const int v_power = 10, v_cw = 6;
      Bn base = bn(), exponent = bn();
      BN_rand_range(base.get(), n.get());
      BN_rand(exponent.get(), 16, -1, 0);
      Job* job = exp_job(OP_MODEXP, 0, 120, base.get(), exponent.get(), 16, ST_OK,
                         "C256 modexp, run falls as its last PMUL waits");
      job->slot = 6;
      job->drain_after_hold = 2;
      g_hold[3] = EngineHold();
      g_hold[3].op = MO_PMUL;
      g_hold[3].dst = v_power;
      g_hold[3].length = 48;
      bench.jobs = {job};
      bench.run(1000000);
      check_job(*job);
      bool issued = false;
      for (auto& [cycle, op, dst, a, b, imm] : job->trace)
        if (op == MO_PMUL && dst == v_power && a == v_power && b == v_cw) issued = true;
      if (!issued) error(job->name + ": last PMUL never issued");
      if (job->runs != 2) error(job->name + ": run " + std::to_string(job->runs) + " times, not twice");
      g_hold[3] = EngineHold();
    }

    // an exponent at or above 2^length is refused, one just below it is not
    {
      Bn base = bn(), below = bn_word(31), at = bn_word(32), wide = bn();
      BN_rand_range(base.get(), n.get());
      BN_rand(wide.get(), 256, 0, 0);
      std::vector<Job*> edges = {
          exp_job(OP_MODEXP, 0, 120, base.get(), below.get(), 5, ST_OK, "C256 modexp 2^5 - 1"),
          exp_job(OP_MODEXP, 0, 120, base.get(), at.get(), 5, ST_RANGE, "C256 modexp 2^5"),
          exp_job(OP_MODEXP, 0, 120, base.get(), wide.get(), 255, ST_RANGE, "C256 modexp bit 255"),
          exp_job(OP_MODEXP, 0, 120, base.get(), wide.get(), 256, ST_OK, "C256 modexp 256 bits")};
      for (size_t index = 0; index < edges.size(); index++) edges[index]->slot = int(2 * index);
      bench.jobs = edges;
      bench.run(10000000);
      for (Job* job : edges) check_job(*job);
    }

    Bn base = bn(), exponent = bn();
    BN_rand_range(base.get(), g_keys.comp(30, KC_N));
    BN_rand(exponent.get(), 64, -1, 0);
    Job* wide = exp_job(OP_MODEXP, 2, 30, base.get(), exponent.get(), 64, ST_OK, "C1024 modexp");
    wide->slot = 4;
    BN_rand_range(base.get(), g_keys.comp(70, KC_N));
    Job* rsa = exp_job(OP_RSA_PUB, 4, 70, base.get(), bn_word(65537).get(), 64, ST_OK,
                       "C2048 RSA public");
    rsa->slot = 1;
    bench.jobs = {wide};
    bench.run(10000000);
    bench.jobs = {rsa};
    bench.run(10000000);
    for (Job* job : {wide, rsa}) {
      check_job(*job);
      print_cycles(*job, job->name);
    }
  }
  report("modexp and RSA public", before);

  before = g_errors.size();
  {
    Bn base = bn();
    BN_rand_range(base.get(), g_keys.comp(120, KC_N));
    std::vector<Job*> jobs;
    for (int index = 0; index < 3; index++) {
      Bn exponent = bn();
      BN_rand(exponent.get(), 64, -1, 0);
      if (index == 1) BN_zero(exponent.get());
      if (index == 2) {
        BN_one(exponent.get());
        BN_lshift(exponent.get(), exponent.get(), 64);
        BN_sub_word(exponent.get(), 1);
      }
      jobs.push_back(exp_job(OP_MODEXP, 0, 120, base.get(), exponent.get(), 64, ST_OK,
                             "C256 modexp timing " + std::to_string(index)));
    }
    constant_time(bench, jobs);
  }
  report("modexp constant time", before);

  // aborts of a running job, a job that waits for its segment and a job between its loads
  before = g_errors.size();
  {
    Bn d = bn(), x, y;
    BN_rand_range(d.get(), g_p256.n.get());
    random_point(g_p256, x, y);
    Job* running = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_ABORTED, "abort active");
    running->slot = 0;
    running->stop_after = 40000;
    Job* standby = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_ABORTED, "abort standby");
    standby->slot = 1;
    standby->hold = true;
    standby->stop_after = 3000;
    Job* early = ecdh_job(g_p384, d.get(), x.get(), y.get(), true, ST_ABORTED, "abort loading");
    early->slot = 2;
    early->stop_after = 5;
    Job* after = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK, "after the aborts");
    after->slot = 3;
    bench.jobs = {running, standby, early, after};
    bench.run(2000000);
    for (Job* job : bench.jobs) check_job(*job);
    if (running->done_cycle - running->start_cycle > 40000 + 400)
      error("abort active: stopped late");
  }
  report("ECDH aborts", before);

  // A stop once the output conversion is issued has no effect, and ECDSA sign takes it between
  // r and s. A write error on r stops the job before s is converted.
  before = g_errors.size();
  {
    Bn d = bn(), x, y, k = bn(), z = bn(), base = bn(), exponent = bn();
    BN_rand_range(d.get(), g_p256.n.get());
    BN_rand_range(k.get(), g_p256.n.get());
    BN_rand(z.get(), 256, -1, 0);
    if (BN_is_zero(d.get())) BN_one(d.get());
    if (BN_is_zero(k.get())) BN_one(k.get());
    random_point(g_p256, x, y);
    BN_rand_range(base.get(), g_keys.comp(120, KC_N));
    BN_rand(exponent.get(), 16, -1, 0);
    Job* ecdh = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK, "ECDH stopped at its output");
    ecdh->slot = 0;
    ecdh->stop_at_output = true;
    Job* sign = sign_job(g_p256, d.get(), k.get(), z.get(), false, "ECDSA sign stopped between r and s");
    sign->slot = 2;
    sign->stop_at_output = true;
    Job* failed = sign_job(g_p256, d.get(), k.get(), z.get(), false, "ECDSA sign with a write error on r");
    failed->slot = 4;
    failed->output_error = true;
    failed->expect_status = ST_DMA_WRITE;
    Job* power = exp_job(OP_MODEXP, 0, 120, base.get(), exponent.get(), 16, ST_OK,
                         "C256 modexp stopped at its output");
    power->slot = 6;
    power->stop_at_output = true;
    bench.jobs = {ecdh, sign, failed, power};
    bench.run(4000000);
    for (Job* job : bench.jobs) check_job(*job);
    if (sign->outputs_taken != 2) error(sign->name + ": " + std::to_string(sign->outputs_taken) + " outputs converted");
    if (failed->outputs_taken != 1) error(failed->name + ": s converted after the error on r");
  }
  report("stop after the output conversion", before);

  // X25519 with the scalar in the key slot and in the buffer, u at or above p, top bit set,
  // and small-order points that give an all-zero result
  before = g_errors.size();
  {
    g_keys.comps[95][KC_N] = bn(p25519.get());
    g_keys.comps[95][KC_E] = bn_word(121665);
    std::vector<Job*> jobs;
    auto random_bytes = [](int count) {
      std::vector<uint8_t> data(count);
      for (uint8_t& byte : data) byte = uint8_t(g_rng());
      return data;
    };
    for (int index = 0; index < 8; index++) {
      std::vector<uint8_t> scalar = random_bytes(32), u = random_bytes(32);
      std::string kind = "random";
      if (index == 2) {
        Bn big = bn(p25519.get());
        BN_add_word(big.get(), 7);
        BN_bn2lebinpad(big.get(), u.data(), 32);
        kind = "u above p";
      }
      if (index == 3) {
        u[31] |= 0x80;
        kind = "u top bit";
      }
      if (index == 4) {
        u.assign(32, 0);
        kind = "u zero";
      }
      if (index == 5) {
        u.assign(32, 0);
        u[0] = 1;
        kind = "u one";
      }
      if (index == 6) {
        u.assign(32, 0xff);
        u[0] = 0xec;
        u[31] = 0x7f;
        kind = "u p - 1";
      }
      if (index < 4) u[31] &= index == 3 ? 0xff : 0x7f;
      Job* job = x25519_job(scalar, u, index % 2 == 1, "X25519 " + kind);
      job->slot = index;
      jobs.push_back(job);
    }
    bench.jobs = jobs;
    bench.preempt = true;
    bench.run(10000000);
    bench.preempt = false;
    for (Job* job : jobs) check_job(*job);
    print_cycles(*jobs[0], "X25519");
  }
  report("X25519", before);

  before = g_errors.size();
  {
    std::vector<uint8_t> u(32);
    for (uint8_t& byte : u) byte = uint8_t(g_rng());
    u[31] &= 0x7f;
    std::vector<Job*> jobs;
    for (int index = 0; index < 3; index++) {
      std::vector<uint8_t> scalar(32, index == 1 ? 0 : 0xff);
      if (index == 0)
        for (uint8_t& byte : scalar) byte = uint8_t(g_rng());
      jobs.push_back(x25519_job(scalar, u, false, "X25519 timing " + std::to_string(index)));
    }
    constant_time(bench, jobs);
  }
  report("X25519 constant time", before);

  // ECDH, correct cases on all four segments at once with preemption between banks
  for (Curve* curve : {&g_p256, &g_p384}) {
    before = g_errors.size();
    std::string tag = curve == &g_p256 ? "P-256" : "P-384";
    std::vector<Job*> jobs;
    for (int index = 0; index < 4; index++) {
      Bn d = bn(), x, y;
      BN_rand_range(d.get(), curve->n.get());
      if (index == 2) {
        BN_copy(d.get(), curve->n.get());
        BN_sub_word(d.get(), 1);
      }
      if (BN_is_zero(d.get())) BN_one(d.get());
      random_point(*curve, x, y);
      Job* job = ecdh_job(*curve, d.get(), x.get(), y.get(), index % 2 == 1, ST_OK,
                          tag + " ECDH " + std::to_string(index));
      // P-256 shares segments to exercise the hand-over, P-384 takes one segment per job
      job->slot = curve == &g_p256 ? index : 2 * index;
      jobs.push_back(job);
    }
    bench.jobs = jobs;
    bench.preempt = true;
    bench.run(20000000);
    bench.preempt = false;
    for (Job* job : jobs) {
      check_job(*job);
    }
    print_cycles(*jobs[0], tag + " ECDH alone or shared");
    report(tag + " ECDH random keys", before);

    // failures
    before = g_errors.size();
    std::vector<Job*> bad;
    {
      Bn d = bn(), x, y;
      BN_rand_range(d.get(), curve->n.get());
      random_point(*curve, x, y);
      Bn y_bad = bn(y.get());
      BN_add_word(y_bad.get(), 1);
      bad.push_back(ecdh_job(*curve, d.get(), x.get(), y_bad.get(), false, ST_POINT_INVALID,
                             tag + " point off the curve"));
      Bn x_big = bn(x.get());
      BN_add(x_big.get(), x_big.get(), curve->p.get());
      Bn limit = bn_word(1);
      BN_lshift(limit.get(), limit.get(), kClasses[curve->cls].bytes * 8);
      if (BN_cmp(x_big.get(), limit.get()) >= 0) BN_copy(x_big.get(), curve->p.get());
      bad.push_back(ecdh_job(*curve, d.get(), x_big.get(), y.get(), false, ST_RANGE,
                             tag + " x at or above p"));
      bad.push_back(ecdh_job(*curve, bn_word(0).get(), x.get(), y.get(), false, ST_POINT_INVALID,
                             tag + " scalar 0 from the key slot"));
      bad.push_back(ecdh_job(*curve, bn_word(0).get(), x.get(), y.get(), true, ST_RANGE,
                             tag + " scalar 0 in the buffer"));
      bad.push_back(ecdh_job(*curve, curve->n.get(), x.get(), y.get(), true, ST_RANGE,
                             tag + " scalar n in the buffer"));
      Bn y_big = bn(y.get());
      BN_add(y_big.get(), y_big.get(), curve->p.get());
      if (BN_cmp(y_big.get(), limit.get()) >= 0) BN_copy(y_big.get(), curve->p.get());
      bad.push_back(ecdh_job(*curve, d.get(), x.get(), y_big.get(), true, ST_RANGE,
                             tag + " y at or above p"));
      for (size_t index = 0; index < bad.size(); index++) bad[index]->slot = int(index);
    }
    bench.jobs = bad;
    bench.run(20000000);
    for (Job* job : bad) check_job(*job);
    report(tag + " ECDH invalid inputs", before);

    // ECDSA sign: random keys, the nonce at both ends of its range and outside it, s = 0, and d
    // from the buffer
    before = g_errors.size();
    {
      enum Kind { RANDOM, NONCE_TOP, NONCE_ONE, NONCE_ZERO, NONCE_N, S_ZERO, DIGEST_ZERO, BUFFER,
                  BUFFER_D_ZERO, BUFFER_D_N };
      const char* names[] = {"random",      "nonce n - 1",      "nonce 1",
                             "nonce 0",     "nonce n",          "s zero",
                             "digest 0",    "d in the buffer",  "d 0 in the buffer",
                             "d n in the buffer"};
      std::vector<Kind> kinds = {RANDOM, NONCE_TOP, NONCE_ONE, NONCE_ZERO, NONCE_N,
                                 S_ZERO, DIGEST_ZERO, BUFFER, BUFFER_D_ZERO, BUFFER_D_N};
      if (curve == &g_p384) kinds = {RANDOM, NONCE_TOP, NONCE_ZERO, S_ZERO, BUFFER, BUFFER_D_N};
      std::vector<Job*> jobs;
      for (Kind kind : kinds) {
        Bn d = bn(), k = bn(), z = bn();
        BN_rand_range(d.get(), curve->n.get());
        BN_rand_range(k.get(), curve->n.get());
        BN_rand(z.get(), kClasses[curve->cls].bytes * 8, -1, 0);
        if (BN_is_zero(d.get())) BN_one(d.get());
        if (BN_is_zero(k.get())) BN_one(k.get());
        if (kind == NONCE_TOP) {
          BN_copy(k.get(), curve->n.get());
          BN_sub_word(k.get(), 1);
        }
        if (kind == NONCE_ONE) BN_one(k.get());
        if (kind == NONCE_ZERO) BN_zero(k.get());
        if (kind == NONCE_N) BN_copy(k.get(), curve->n.get());
        if (kind == S_ZERO) {
          // z = -r d makes s zero
          Bn r, s;
          sign_with(*curve, d.get(), k.get(), bn_word(0).get(), r, s);
          BN_mod_mul(z.get(), r.get(), d.get(), curve->n.get(), ctx());
          BN_mod_sub(z.get(), curve->n.get(), z.get(), curve->n.get(), ctx());
        }
        if (kind == DIGEST_ZERO) BN_zero(z.get());
        if (kind == BUFFER_D_ZERO) BN_zero(d.get());
        if (kind == BUFFER_D_N) BN_copy(d.get(), curve->n.get());
        jobs.push_back(sign_job(*curve, d.get(), k.get(), z.get(), kind >= BUFFER,
                                tag + " ECDSA sign " + names[kind]));
      }

      // at most eight jobs at once, those that stop at their range check in the second banks
      for (size_t first = 0; first < jobs.size(); first += 8) {
        std::vector<Job*> batch(jobs.begin() + first,
                                jobs.begin() + std::min(jobs.size(), first + 8));
        std::vector<int> free_slots = {0, 2, 4, 6, 1, 3, 5, 7};
        for (Job* job : batch) {
          bool quick = job->expect_status == ST_RANGE;
          auto pick = std::find_if(free_slots.begin(), free_slots.end(),
                                   [&](int slot) { return quick == bool(slot & 1); });
          if (pick == free_slots.end()) pick = free_slots.begin();
          job->slot = *pick;
          free_slots.erase(pick);
        }
        bench.jobs = batch;
        bench.preempt = true;
        bench.run(40000000);
        bench.preempt = false;
        for (Job* job : batch) check_job(*job);
      }

      // one curve is enough for the timing of the sign program, it shares the ladder with ECDH
      std::vector<Job*> timing;
      for (int index = 0; index < (curve == &g_p256 ? 3 : 0); index++) {
        Bn d = bn(), k = bn(), z = bn();
        BN_rand_range(d.get(), curve->n.get());
        BN_rand_range(k.get(), curve->n.get());
        if (index == 1) BN_one(k.get());
        BN_rand(z.get(), kClasses[curve->cls].bytes * 8, -1, 0);
        if (index == 2) BN_zero(z.get());
        if (BN_is_zero(d.get())) BN_one(d.get());
        if (BN_is_zero(k.get())) BN_one(k.get());
        timing.push_back(sign_job(*curve, d.get(), k.get(), z.get(), false,
                                  tag + " ECDSA sign timing " + std::to_string(index)));
      }
      if (!timing.empty()) constant_time(bench, timing);
    }
    report(tag + " ECDSA sign", before);

    // ECDSA verify: good signatures, changed r and z, r and s out of range, Q off the curve
    before = g_errors.size();
    {
      Bn d = bn(), k = bn(), z = bn(), r, s;
      BN_rand_range(d.get(), curve->n.get());
      BN_rand_range(k.get(), curve->n.get());
      BN_rand(z.get(), kClasses[curve->cls].bytes * 8, -1, 0);
      BN_nnmod(z.get(), z.get(), curve->n.get(), ctx());
      EC_POINT* point = EC_POINT_new(curve->group);
      EC_POINT_mul(curve->group, point, d.get(), nullptr, nullptr, ctx());
      Bn qx = bn(), qy = bn();
      EC_POINT_get_affine_coordinates(curve->group, point, qx.get(), qy.get(), ctx());
      EC_POINT_free(point);
      sign_with(*curve, d.get(), k.get(), z.get(), r, s);
      if (getenv("SEQ_TRACE")) {
        Bn w = bn(), u1 = bn(), u2 = bn();
        BN_mod_inverse(w.get(), s.get(), curve->n.get(), ctx());
        BN_mod_mul(u1.get(), z.get(), w.get(), curve->n.get(), ctx());
        BN_mod_mul(u2.get(), r.get(), w.get(), curve->n.get(), ctx());
        printf("expect u1 %s u2 %s r %s\n", hex(u1.get()).c_str(), hex(u2.get()).c_str(),
               hex(r.get()).c_str());
      }
      Bn z2 = bn(z.get()), r2 = bn(r.get()), qy2 = bn(qy.get()), zero = bn_word(0);
      BN_add_word(z2.get(), 1);
      BN_add_word(r2.get(), 1);
      BN_add_word(qy2.get(), 1);
      Bn z0 = bn_word(0), r0, s0;
      sign_with(*curve, d.get(), k.get(), z0.get(), r0, s0);
      std::vector<Job*> jobs = {
          verify_job(*curve, z.get(), r.get(), s.get(), qx.get(), qy.get(), ST_OK,
                     tag + " ECDSA verify good"),
          verify_job(*curve, z0.get(), r0.get(), s0.get(), qx.get(), qy.get(), ST_OK,
                     tag + " ECDSA verify digest 0"),
          verify_job(*curve, z2.get(), r.get(), s.get(), qx.get(), qy.get(), ST_SIG_INVALID,
                     tag + " ECDSA verify changed digest"),
          verify_job(*curve, z.get(), r2.get(), s.get(), qx.get(), qy.get(), ST_SIG_INVALID,
                     tag + " ECDSA verify changed r"),
          verify_job(*curve, z.get(), zero.get(), s.get(), qx.get(), qy.get(), ST_SIG_INVALID,
                     tag + " ECDSA verify r zero"),
          verify_job(*curve, z.get(), r.get(), curve->n.get(), qx.get(), qy.get(), ST_SIG_INVALID,
                     tag + " ECDSA verify s = n"),
          verify_job(*curve, z.get(), r.get(), s.get(), qx.get(), qy2.get(), ST_POINT_INVALID,
                     tag + " ECDSA verify Q off the curve"),
          verify_job(*curve, z.get(), zero.get(), s.get(), qx.get(), qy2.get(), ST_POINT_INVALID,
                     tag + " ECDSA verify r zero and Q off the curve"),
          verify_job(*curve, z.get(), zero.get(), s.get(), curve->p.get(), qy.get(), ST_RANGE,
                     tag + " ECDSA verify r zero and Qx = p")};
      // the four that run to the end take a segment each, the last job follows the others
      const int slots[9] = {0, 2, 4, 6, 1, 3, 5, 7, 1};
      for (size_t index = 0; index < jobs.size(); index++) jobs[index]->slot = slots[index];
      bench.jobs = std::vector<Job*>(jobs.begin(), jobs.begin() + 8);
      bench.preempt = true;
      bench.run(40000000);
      bench.jobs = {jobs[8]};
      bench.run(40000000);
      bench.preempt = false;
      for (Job* job : jobs) check_job(*job);
      print_cycles(*jobs[0], jobs[0]->name);
    }
    report(tag + " ECDSA verify", before);

    // constant time: same trace and cycle count for every scalar, run alone with fixed latencies
    before = g_errors.size();
    std::vector<Job*> timing;
    Bn x, y;
    random_point(*curve, x, y);
    for (int index = 0; index < 2; index++) {
      Bn d = bn();
      BN_rand_range(d.get(), curve->n.get());
      if (index == 1) {
        BN_copy(d.get(), curve->n.get());
        BN_sub_word(d.get(), 1);
      }
      timing.push_back(ecdh_job(*curve, d.get(), x.get(), y.get(), false, ST_OK,
                                tag + " ECDH timing " + std::to_string(index)));
    }
    constant_time(bench, timing);
    report(tag + " ECDH constant time", before);
  }

  // Context save and load. A P-256 ECDH is parked inside its ladder step, saved, cleared as at a
  // retirement and loaded into its own slot, and again into the other bank of another segment.
  // A third is parked two cycles into an engine hold of its first ladder MM, so the core parks
  // that macro-instruction with it. Each must give the result and the macro-instructions of an
  // uninterrupted run.
  before = g_errors.size();
  {
    Bn d = bn(), x, y;
    BN_rand_range(d.get(), g_p256.n.get());
    random_point(g_p256, x, y);
    Job* plain = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK, "P-256 ECDH whole");
    plain->slot = 0;
    bench.jobs = {plain};
    bench.run(2000000);
    check_job(*plain);
    struct Case {
      const char* name;
      int from, to;
      bool on_hold;
    };
    const Case cases[] = {{"P-256 ECDH saved in its ladder, loaded into its slot", 0, 0, false},
                          {"P-256 ECDH saved in its ladder, loaded into slot 3", 0, 3, false},
                          {"P-256 ECDH saved with a parked MM, loaded into slot 5", 2, 5, true}};
    for (const Case& item : cases) {
      Job* job = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK, item.name);
      job->slot = item.from;
      job->move_to = item.to;
      job->park_after_ops = item.on_hold ? 0 : uint64_t(plain->op_count) / 2;
      job->park_on_hold = item.on_hold;
      const int v_hold = 39;
      if (item.on_hold) {
        g_hold[item.from / 2] = EngineHold();
        g_hold[item.from / 2].op = MO_MM;
        g_hold[item.from / 2].dst = v_hold;
        g_hold[item.from / 2].length = 48;
      }
      bench.jobs = {job};
      bench.run(2000000);
      check_job(*job);
      if (job->slot != item.to || job->move_to >= 0) error(job->name + ": never moved");
      check_record(*job, 1, d.get(), !item.on_hold, item.on_hold);
      if (macro_sequence(*job) != macro_sequence(*plain))
        error(job->name + ": macro-instructions differ from the uninterrupted run");
      g_hold[item.from / 2] = EngineHold();
    }
  }
  report("context save and load", before);

  // Spill at the last macro-instruction. A P-256 ECDH is held for a spill once its engine has
  // executed all but its last macro-instruction, and once it has executed them all. A context
  // that has taken its last macro-instruction must never be saved, so the spill is dropped and
  // the job ends with its result. A context saved before it has bit 83 of word 0 clear.
  before = g_errors.size();
  {
    Bn d = bn(), x, y;
    BN_rand_range(d.get(), g_p256.n.get());
    random_point(g_p256, x, y);
    Job* plain = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK, "P-256 ECDH whole");
    plain->slot = 0;
    bench.jobs = {plain};
    bench.run(2000000);
    check_job(*plain);
    for (int left = 1; left >= 0; left--) {
      Job* job = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK,
                          "P-256 ECDH held for a spill with " + std::to_string(left) +
                              " macro-instruction left");
      job->slot = 0;
      job->move_to = 3;
      job->park_after_ops = uint64_t(plain->op_count - left);
      bench.jobs = {job};
      bench.run(2000000);
      check_job(*job);
      if (!job->saved.empty() && saved_field(job->saved[0], 83, 1))
        error(job->name + ": saved after its last macro-instruction");
      if (job->saved.empty() && !job->spill_dropped) error(job->name + ": neither saved nor dropped");
      printf("  %s: %s\n", job->name.c_str(), job->spill_dropped ? "spill dropped" : "saved and loaded");
    }
  }
  report("spill at the last macro-instruction", before);

  // Failed restores. A P-256 ECDH parked in slot 0 is restored into slot 3 (bank 1 of segment 1)
  // from a record that fails its tag, while a P-384 ECDH runs in slot 5 (bank 1 of segment 2).
  // In the first record, word 0 names a C2048 job on all four segments. In the second, every
  // word is random, as a replayed or exchanged record decrypts. Slot 3 must take no job, its
  // retirement must clear bank 1 of segment 1 and nothing else, and the P-384 job must end with
  // its result.
  before = g_errors.size();
  {
    Bn d = bn(), x, y, d384 = bn(), x384, y384;
    BN_rand_range(d.get(), g_p256.n.get());
    random_point(g_p256, x, y);
    BN_rand_range(d384.get(), g_p384.n.get());
    random_point(g_p384, x384, y384);
    struct Case {
      const char* name;
      std::function<void(std::vector<Packed>&)> tamper;
    };
    const Case cases[] = {
        {"record naming a C2048 job on four segments",
         [](std::vector<Packed>& words) {
           words[0].put(7, 4, 0xf);
           words[0].put(11, 3, 4);
         }},
        {"replayed record",
         [](std::vector<Packed>& words) {
           for (Packed& word : words)
             for (uint32_t& part : word.words) part = uint32_t(g_rng());
         }}};
    for (const Case& item : cases) {
      std::string name = std::string("P-256 ECDH restored from a ") + item.name;
      Job* job = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_CONTEXT_INVALID, name);
      Job* beside = ecdh_job(g_p384, d384.get(), x384.get(), y384.get(), false, ST_OK,
                             "P-384 ECDH beside the " + std::string(item.name));
      job->slot = 0;
      job->move_to = 3;
      job->park_after_ops = 900;
      job->restore_fails = true;
      job->tamper = item.tamper;
      beside->slot = 5;
      bench.jobs = {job, beside};
      for (int seg = 0; seg < 4; seg++)
        for (int bank = 0; bank < 2; bank++) {
          bench.zero_count[seg][bank].clear();
          bench.zero_total[seg][bank] = 0;
        }
      bench.run(8000000);
      check_job(*beside);
      if (job->state != 3 || job->status != ST_CONTEXT_INVALID) {
        error(name + ": the failed restore never retired");
        continue;
      }
      if (bench.zero_count[1][1].size() != 256)
        error(name + ": bank 1 of segment 1 not cleared after the failed restore");
      if (bench.zero_total[0][1] != 0 || bench.zero_total[3][1] != 0)
        error(name + ": bank 1 of segment 0 or 3 cleared, which the restore was not given");
      if (bench.zero_total[2][1] != 0 && bench.zero_first[2][1] < beside->done_cycle)
        error(name + ": bank 1 of segment 2 cleared while the P-384 job held it");
    }
  }
  report("failed restores", before);

  // Spill transfers. A P-256 ECDH parked in slot 0 has its 122 variables read from every lane of
  // its bank while the bank of slot 1 is zeroized after the job there retires, and written into
  // slot 2 while a P-384 ECDH in slot 3 loads and stores over the same segment bus. The zeroize
  // and the spill take the sequencer's turn of the bus in alternation, so no spill request waits
  // more than seven other grants, and every job still ends with its result.
  before = g_errors.size();
  {
    Bn d = bn(), x, y, d384 = bn(), x384, y384;
    BN_rand_range(d.get(), g_p256.n.get());
    random_point(g_p256, x, y);
    BN_rand_range(d384.get(), g_p384.n.get());
    random_point(g_p384, x384, y384);
    Job* moved = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK,
                          "P-256 ECDH with its bank spilled to slot 2");
    Job* first = ecdh_job(g_p256, d.get(), x.get(), y.get(), true, ST_OK, "P-256 ECDH in slot 1");
    Job* beside = ecdh_job(g_p384, d384.get(), x384.get(), y384.get(), false, ST_OK,
                           "P-384 ECDH in slot 3");
    moved->slot = 0;
    moved->move_to = 2;
    moved->park_after_ops = 900;
    moved->bank_vars = 122;
    moved->wait_for = first;
    first->slot = 1;
    beside->slot = 3;
    bench.jobs = {moved, first, beside};
    bench.zero_total[0][1] = 0;
    bench.zero_count[0][1].clear();
    bench.spill_max_wait = 0;
    bench.spill_seen = 0;
    bench.zero_max_gap = 0;
    bench.spill_beside_zero = 0;
    bench.run(8000000);
    for (Job* job : bench.jobs) check_job(*job);
    if (moved->slot != 2) error(moved->name + ": never moved");
    if (bench.spill_seen != 2 * 16 * 122) error("spill transfers missing on the segment buses");
    if (bench.zero_count[0][1].size() != 256) error("zeroize of slot 1 incomplete beside the spill");
    if (bench.spill_max_wait > 8)
      error("a spill request waited " + std::to_string(bench.spill_max_wait) + " cycles");
    if (bench.spill_beside_zero < 200) error("spill reads never met the zeroize of slot 1");
    if (bench.zero_max_gap > 8)
      error("zeroize words " + std::to_string(bench.zero_max_gap) + " cycles apart beside the spill");
    printf("  spill: %llu bank words, %llu beside a zeroize, longest wait %llu cycles, zeroize "
           "words at most %llu cycles apart\n",
           (unsigned long long)bench.spill_seen, (unsigned long long)bench.spill_beside_zero,
           (unsigned long long)bench.spill_max_wait, (unsigned long long)bench.zero_max_gap);
  }
  report("spill transfers", before);

  // A C1024 exponentiation parked in slot 0 has its 64 variables read from both segments of
  // its bank set and written into slot 5 on the other pair, while another C1024 exponentiation
  // runs in slot 1 beside the reads. Each segment has its own spill port, so the words of the two
  // segments cross their buses in the same cycles.
  before = g_errors.size();
  {
    const BIGNUM* n = g_keys.comp(30, KC_N);
    Bn base = bn(), exponent = bn(), other = bn();
    BN_rand_range(base.get(), n);
    BN_rand_range(other.get(), n);
    BN_rand(exponent.get(), 64, -1, 0);
    Job* moved = exp_job(OP_MODEXP, 2, 30, base.get(), exponent.get(), 64, ST_OK,
                         "C1024 modexp with its banks spilled to slot 5");
    Job* beside = exp_job(OP_MODEXP, 2, 30, other.get(), exponent.get(), 64, ST_OK,
                          "C1024 modexp in slot 1");
    moved->slot = 0;
    moved->move_to = 5;
    moved->park_after_ops = 120;
    moved->bank_vars = 64;
    beside->slot = 1;
    bench.jobs = {moved, beside};
    bench.spill_max_wait = 0;
    bench.spill_seen = 0;
    bench.spill_parallel = 0;
    bench.run(8000000);
    for (Job* job : bench.jobs) check_job(*job);
    if (moved->slot != 5) error(moved->name + ": never moved");
    if (bench.spill_seen != 2 * 2 * 16 * 128) error("spill transfers missing on the segment buses");
    if (bench.spill_max_wait > 8)
      error("a spill request waited " + std::to_string(bench.spill_max_wait) + " cycles");
    if (bench.spill_parallel < 2 * 16 * 128 / 2)
      error("spill transfers of the two segments seldom share a cycle");
    printf("  spill: %llu bank words, %llu cycles with more than one bus, longest wait %llu cycles\n",
           (unsigned long long)bench.spill_seen, (unsigned long long)bench.spill_parallel,
           (unsigned long long)bench.spill_max_wait);
  }
  report("spill transfers on two segments", before);


  // a load that names a resident slot is refused by an assertion
  before = g_errors.size();
  {
    Bn d = bn(), x, y;
    BN_rand_range(d.get(), g_p256.n.get());
    random_point(g_p256, x, y);
    Job* resident = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK, "resident");
    resident->slot = 1;
    resident->hold = true;
    bench.jobs = {resident};
    for (int cycle = 0; cycle < 50 && resident->state == 0; cycle++) bench.tick();
    VerilatedContext* context = top->contextp();
    int errors = context->errorCount();
    context->errorLimit(errors + 100);
    bench.load_slot = 1;
    bench.load_gen = 2;
    bench.load_words.push_back(Packed(128));
    for (int cycle = 0; cycle < 20 && !bench.load_words.empty(); cycle++) bench.tick();
    if (context->errorCount() == errors) error("load into a resident slot was not refused");
    context->errorCount(0);
    context->errorLimit(1);
    restart_bench(bench);
    while (top->o_scrubbing) bench.tick();
  }
  report("context load into a resident slot refused", before);

  // Reset in the middle of a save. In the first cycle after reset the port is idle, and a job
  // saved and loaded after the scrub runs to its result.
  before = g_errors.size();
  {
    Bn d = bn(), x, y;
    BN_rand_range(d.get(), g_p256.n.get());
    random_point(g_p256, x, y);
    Job* lost = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK, "lost in its save");
    lost->slot = 2;
    lost->move_to = 5;
    lost->park_after_ops = 900;
    lost->reset_after_words = 10;
    bench.jobs = {lost};
    for (int cycle = 0; cycle < 2000000 && !bench.reset_due; cycle++) bench.tick();
    if (!bench.reset_due) error("save never reached its tenth word");
    restart_bench(bench);
    top->i_clk = 0;
    top->eval();
    if (top->o_saved_valid || !top->o_save_ready || !top->o_load_ready ||
        top->o_ctx_parked)
      error("context port not idle in the first cycle after reset");
    while (top->o_scrubbing) bench.tick();
    if (top->o_ctx_free != 0xff) error("slots not free after reset in a save");
    Job* after = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK,
                          "P-256 ECDH saved and loaded after a reset");
    after->slot = 2;
    after->move_to = 5;
    after->park_after_ops = 900;
    bench.jobs = {after};
    bench.run(2000000);
    check_job(*after);
    if (after->slot != 5) error(after->name + ": never moved");
    check_record(*after, 1, d.get(), true, false);
  }
  report("reset in a context save", before);

  // reset with jobs live in both banks of a segment and transfers in flight, then a clean job
  before = g_errors.size();
  {
    Bn d = bn(), x, y;
    BN_rand_range(d.get(), g_p256.n.get());
    random_point(g_p256, x, y);
    Job* first = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK, "lost at reset 0");
    Job* second = ecdh_job(g_p256, d.get(), x.get(), y.get(), true, ST_OK, "lost at reset 1");
    first->slot = 0;
    second->slot = 1;
    bench.jobs = {first, second};
    bench.preempt = true;
    for (int cycle = 0; cycle < 30000; cycle++) bench.tick();
    bench.preempt = false;
    restart_bench(bench);
    uint64_t scrub = 0;
    while (top->o_scrubbing && scrub < 5000) {
      bench.tick();
      scrub++;
    }
    for (int seg = 0; seg < 4; seg++)
      for (int bank = 0; bank < 2; bank++)
        if (bench.zero_count[seg][bank].size() != 256)
          error("scrub after the second reset incomplete");
    if (top->o_ctx_free != 0xff || top->o_ctx_done != 0) error("contexts not cleared by reset");
    Job* after = ecdh_job(g_p256, d.get(), x.get(), y.get(), false, ST_OK, "after reset");
    after->slot = 1;
    bench.jobs = {after};
    bench.run(2000000);
    check_job(*after);
  }
  report("reset with both banks live", before);

  if (!g_errors.empty() && g_failures == 0) g_failures = 1;
  top->final();
  delete top;
  if (g_failures) {
    printf("FAIL seq: %zu errors\n", g_errors.size());
    return 1;
  }
  printf("PASS seq\n");
  return 0;
}
