#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace wdw {

namespace stats {

constexpr uint16_t CTRL = 0x100;
constexpr uint32_t CTRL_CLEAR = 1u << 0;
constexpr uint32_t CTRL_CLEARING = 1u << 1;
constexpr uint16_t SWAPS = 0x220;
constexpr uint16_t DMA_ERRORS = 0x228;
constexpr uint32_t CLEAR_CYCLES = 256;
constexpr int COUNTER_BITS = 48;

constexpr uint16_t seg_busy(int segment) { return static_cast<uint16_t>(0x200 + segment * 8); }
constexpr uint16_t lane_cycles(int queue) { return static_cast<uint16_t>(0x400 + queue * 0x20); }
constexpr uint16_t jobs_ok(int queue) { return static_cast<uint16_t>(0x408 + queue * 0x20); }
constexpr uint16_t jobs_error(int queue) { return static_cast<uint16_t>(0x410 + queue * 0x20); }
constexpr uint16_t restore_fails(int queue) { return static_cast<uint16_t>(0x418 + queue * 0x20); }
constexpr uint16_t spills(int queue) { return static_cast<uint16_t>(0xC00 + queue * 0x10); }
constexpr uint16_t restores(int queue) { return static_cast<uint16_t>(0xC08 + queue * 0x10); }

// every LO address of the window, each HI word at LO + 4
std::vector<uint16_t> counter_addresses();
bool is_counter_word(uint16_t address);

}  // namespace stats

constexpr int kSegments = 4;
constexpr int kLanesPerSegment = 16;
constexpr uint32_t kSwapCycles = 40;

uint32_t mm_latency(int class_code);
int job_lanes(int class_code);

// latest activation allowed for a job that stays eligible
uint64_t wait_bound(uint32_t slice, int largest_class);

// share of the lane-cycles used that each queue should get while all are backlogged
std::map<int, double> weight_shares(const std::map<int, int>& weights);
double share_error(double seen, double expected);

struct Counters {
  std::array<uint64_t, kSegments> seg_busy{};
  uint64_t swaps = 0;
  uint64_t dma_errors = 0;
  std::array<uint64_t, 64> lane_cycles{};
  std::array<uint64_t, 64> jobs_ok{};
  std::array<uint64_t, 64> jobs_error{};

  uint64_t total_lane_cycles() const;
  uint64_t total_seg_busy() const;
};

// counters that follow exactly from the records the host saw and the transfers on the memory port
class StatisticsModel {
 public:
  void clear();
  void completion(int queue, uint8_t status);
  void transfer(bool write, uint8_t resp);
  void charge(int queue, int class_code, uint64_t active_cycles);

  // empty when the counters read back agree, otherwise the first disagreement
  std::string compare(const Counters& seen, bool quiet) const;

  const Counters& expected() const { return expected_; }

 private:
  Counters expected_;
};

// one job's time on its segments, rebuilt from the charges of its queue
struct ActiveSpan {
  uint64_t start;
  uint64_t end;
  bool ends_at_expiry;
};

// charges reach the deficit and the counter at every expiry and every 256 cycles between them
constexpr uint32_t kChargePeriod = 256;

// the lane-cycle counter of a queue that holds one job at a time, sampled by polling
class ChargeTrace {
 public:
  explicit ChargeTrace(int lanes) : lanes_(lanes) {}

  void sample(uint64_t cycle, uint64_t value);

  // spans, given the cycle of one periodic charge; a charge seen within tolerance after one belongs to it
  std::vector<ActiveSpan> spans(uint64_t charge_phase, uint32_t tolerance) const;

  struct Step {
    uint64_t after;
    uint64_t seen;
    uint64_t amount;
  };
  const std::vector<Step>& steps() const { return steps_; }

 private:
  int lanes_;
  bool started_ = false;
  uint64_t last_cycle_ = 0;
  uint64_t last_value_ = 0;
  std::vector<Step> steps_;
};

// phase of the periodic charges that the most charge steps agree on
uint64_t charge_phase(const std::vector<ChargeTrace::Step>& steps);

}  // namespace wdw
