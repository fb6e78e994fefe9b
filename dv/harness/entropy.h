#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "rng.h"

class Vwdw_top;

namespace wdw {

class Archive;

class EntropySource {
 public:
  explicit EntropySource(Rng& rng) : rng_(rng) {}

  void drive(Vwdw_top& top);
  void sample(Vwdw_top& top, bool in_reset);
  void reset() { valid_ = false; }
  // drops a word offered but not yet taken, so that the next word offered is the first queued one
  void withdraw() { valid_ = false; }
  void state(Archive& archive);

  uint32_t valid_percent = 60;
  // offered in order before any random word
  std::vector<uint64_t> queued;
  std::vector<uint64_t> taken;
  std::vector<std::string> violations;

 private:
  Rng& rng_;
  bool valid_ = false;
  uint64_t data_ = 0;
};

}  // namespace wdw
