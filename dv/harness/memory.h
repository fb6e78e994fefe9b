#pragma once

#include <cstdint>
#include <unordered_map>
#include <vector>

#include "bn.h"

namespace wdw {

class Archive;

// sparse host memory, unwritten bytes read as an address pattern
class HostMemory {
 public:
  uint8_t read8(uint64_t address) const;
  void write8(uint64_t address, uint8_t value);
  Bytes read(uint64_t address, size_t length) const;
  void write(uint64_t address, const Bytes& data);
  void fill(uint64_t address, size_t length, uint8_t value);
  // base addresses of the pages written so far, in no order
  std::vector<uint64_t> page_bases() const;
  static constexpr size_t kPageBytes = size_t{1} << 12;
  void state(Archive& archive);

 private:
  static constexpr uint64_t kPageBits = 12;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
};

}  // namespace wdw
