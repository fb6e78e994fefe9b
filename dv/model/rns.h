#pragma once

#include <cstdint>
#include <vector>

#include "bn.h"

namespace wdw {

constexpr int kPrimeCount = 258;
constexpr int kClassCount = 7;
constexpr int kTruncBits = 10;
constexpr uint32_t kReturnOffset = 512;

enum ClassCode : uint8_t { C256 = 0, C384, C1024, C1536, C2048, C3072, C4096, CLASS_INVALID };

struct ClassInfo {
  int bits;
  int channels;
  int segments;
  int lanes;
  int slots;
  int bytes;
};

const ClassInfo& class_info(int code);

// c ascending, 2^32 - c prime
const std::vector<uint32_t>& rns_primes();

struct Basis {
  std::vector<uint32_t> b1;
  std::vector<uint32_t> b2;
  Bn m1;
  Bn m2;
};

Basis class_basis(int code);

std::vector<uint32_t> class_boot_words(int code);
std::vector<uint32_t> boot_table_words();
Bytes boot_table_bytes();

}  // namespace wdw
