#include "rns.h"

#include <stdexcept>

namespace wdw {

namespace {

const ClassInfo kClasses[kClassCount] = {
    {256, 9, 1, 16, 1, 32},     {384, 13, 1, 16, 1, 48},    {1024, 33, 2, 32, 2, 128},
    {1536, 49, 2, 32, 2, 192},  {2048, 65, 4, 64, 2, 256},  {3072, 97, 4, 64, 2, 384},
    {4096, 129, 4, 64, 3, 512},
};

uint64_t mul_mod(uint64_t a, uint64_t b, uint64_t m) {
  return static_cast<uint64_t>(static_cast<unsigned __int128>(a) * b % m);
}

uint64_t pow_mod(uint64_t base, uint64_t exponent, uint64_t m) {
  uint64_t result = 1;
  base %= m;
  while (exponent) {
    if (exponent & 1) result = mul_mod(result, base, m);
    base = mul_mod(base, base, m);
    exponent >>= 1;
  }
  return result;
}

// bases 2, 7 and 61 are deterministic below 4,759,123,141
bool is_prime32(uint64_t n) {
  if (n < 2) return false;
  for (uint64_t p : {2u, 3u, 5u, 7u, 61u})
    if (n % p == 0) return n == p;
  uint64_t d = n - 1;
  int s = 0;
  while (!(d & 1)) {
    d >>= 1;
    s++;
  }
  for (uint64_t a : {2u, 7u, 61u}) {
    uint64_t x = pow_mod(a, d, n);
    if (x == 1 || x == n - 1) continue;
    bool composite = true;
    for (int r = 1; r < s; r++) {
      x = mul_mod(x, x, n);
      if (x == n - 1) {
        composite = false;
        break;
      }
    }
    if (composite) return false;
  }
  return true;
}

uint32_t inverse_mod(uint32_t value, uint32_t modulus) {
  return static_cast<uint32_t>(pow_mod(value, modulus - 2, modulus));
}

}  // namespace

const ClassInfo& class_info(int code) {
  if (code < 0 || code >= kClassCount) throw std::runtime_error("bad class");
  return kClasses[code];
}

const std::vector<uint32_t>& rns_primes() {
  static std::vector<uint32_t> table = [] {
    std::vector<uint32_t> out;
    for (uint64_t c = 1; out.size() < kPrimeCount; c++)
      if (is_prime32((1ull << 32) - c)) out.push_back(static_cast<uint32_t>((1ull << 32) - c));
    return out;
  }();
  return table;
}

Basis class_basis(int code) {
  const int h = class_info(code).channels;
  Basis basis;
  basis.m1 = bn_word(1);
  basis.m2 = bn_word(1);
  for (int e = 0; e < h; e++) {
    basis.b1.push_back(rns_primes()[2 * e]);
    basis.b2.push_back(rns_primes()[2 * e + 1]);
    BN_mul_word(basis.m1.get(), basis.b1.back());
    BN_mul_word(basis.m2.get(), basis.b2.back());
  }
  return basis;
}

std::vector<uint32_t> class_boot_words(int code) {
  const int h = class_info(code).channels;
  Basis basis = class_basis(code);
  std::vector<uint32_t> words;
  Bn quotient = bn_new();

  // matrix a, |M1/m1_j| mod m2_e
  std::vector<Bn> m1_hat;
  std::vector<Bn> m2_hat;
  for (int j = 0; j < h; j++) {
    m1_hat.push_back(bn_copy(basis.m1.get()));
    BN_div_word(m1_hat.back().get(), basis.b1[j]);
    m2_hat.push_back(bn_copy(basis.m2.get()));
    BN_div_word(m2_hat.back().get(), basis.b2[j]);
  }
  for (int e = 0; e < h; e++)
    for (int j = 0; j < h; j++) words.push_back(bn_mod_word(m1_hat[j].get(), basis.b2[e]));

  // matrix b, |M2/m2_j| mod m1_e
  for (int e = 0; e < h; e++)
    for (int j = 0; j < h; j++) words.push_back(bn_mod_word(m2_hat[j].get(), basis.b1[e]));

  // channel constants
  for (int e = 0; e < h; e++) {
    uint32_t m1e = basis.b1[e];
    uint32_t m2e = basis.b2[e];
    words.push_back(inverse_mod(bn_mod_word(m1_hat[e].get(), m1e), m1e));
    words.push_back(bn_mod_word(basis.m2.get(), m1e));
    words.push_back(inverse_mod(bn_mod_word(basis.m1.get(), m2e), m2e));
    words.push_back(inverse_mod(bn_mod_word(m2_hat[e].get(), m2e), m2e));
    words.push_back(bn_mod_word(basis.m1.get(), m2e));
  }

  words.push_back(kTruncBits | (kReturnOffset << 16));
  return words;
}

std::vector<uint32_t> boot_table_words() {
  std::vector<uint32_t> words;
  for (int code = 0; code < kClassCount; code++) {
    std::vector<uint32_t> part = class_boot_words(code);
    words.insert(words.end(), part.begin(), part.end());
  }
  return words;
}

Bytes boot_table_bytes() {
  Bytes out;
  for (uint32_t word : boot_table_words())
    for (int i = 0; i < 4; i++) out.push_back(static_cast<uint8_t>(word >> (8 * i)));
  return out;
}

}  // namespace wdw
