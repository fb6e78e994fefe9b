#pragma once

#include <cstdint>
#include <random>
#include <vector>

namespace wdw {

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}

  uint64_t next() { return engine_(); }
  uint32_t below(uint32_t limit) { return limit ? static_cast<uint32_t>(next() % limit) : 0; }
  uint32_t range(uint32_t low, uint32_t high) { return low + below(high - low + 1); }
  bool percent(uint32_t chance) { return below(100) < chance; }

  std::vector<uint8_t> bytes(size_t count) {
    std::vector<uint8_t> out(count);
    for (auto& value : out) value = static_cast<uint8_t>(next());
    return out;
  }

 private:
  std::mt19937_64 engine_;
};

}  // namespace wdw
