#pragma once

#include <chrono>
#include <cstdint>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>

#include "axi_lite.h"
#include "axi_memory.h"
#include "entropy.h"
#include "memory.h"
#include "rng.h"

class Vwdw_top;
class VerilatedContext;

namespace wdw {

class Archive;

#ifndef WDW_HAS_4096
#define WDW_HAS_4096 1
#endif
#ifndef WDW_HAS_X25519
#define WDW_HAS_X25519 1
#endif

constexpr bool kHas4096 = WDW_HAS_4096;
constexpr bool kHasX25519 = WDW_HAS_X25519;

// testbench and design state held in memory, so that a test can run again from one cycle
struct Checkpoint {
  std::string testbench;
  std::string design;
};

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

[[noreturn]] void fail(const std::string& reason);
std::string hex(uint64_t value);
void expect(bool condition, const std::string& reason);

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv);
  ~Bench();

  void tick(uint64_t count = 1);
  void reset(uint32_t cycles = 8);
  void assert_reset();
  void release_reset();
  void wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);

  uint32_t read(uint16_t address, uint8_t* resp = nullptr);
  void write(uint16_t address, uint32_t data, uint8_t* resp = nullptr, uint8_t strobe = 0xF);
  void start_read(uint16_t address, bool immediate) { lite.start_read(address, immediate); }
  void start_write(uint16_t address, uint32_t data, bool immediate) { lite.start_write(address, data, 0xF, immediate); }
  uint32_t finish_read(uint8_t* resp = nullptr);
  uint8_t finish_write();

  uint64_t irq() const;
  uint64_t cycle() const { return cycle_; }
  void check_protocol();
  void mark_started();
  double seconds() const;

  // booted state kept per build and seed, see snapshot.cpp
  bool resume(const std::string& point);
  void record(const std::string& point);
  void state(Archive& archive);
  uint64_t fingerprint();
  Checkpoint checkpoint();
  void rewind(const Checkpoint& point);

  uint64_t seed;
  uint64_t watchdog;
  Rng rng;
  HostMemory memory;
  AxiMemory axi;
  AxiLite lite;
  EntropySource entropy;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vwdw_top> top;
  bool in_reset = false;
  uint64_t started_cycle = 0;
  double started_seconds = 0;
  std::string snapshot_dir;
  bool make_snapshots = false;
  std::string restored;

 private:
  uint64_t cycle_ = 0;
  uint32_t reset_edges_ = 0;
  std::chrono::steady_clock::time_point created_;
  uint64_t entry_key_ = 0;
};

}  // namespace wdw
