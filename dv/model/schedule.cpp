#include "schedule.h"

#include <algorithm>
#include <cmath>

#include "descriptor.h"
#include "rns.h"

namespace wdw {

namespace stats {

std::vector<uint16_t> counter_addresses() {
  std::vector<uint16_t> out;
  for (int s = 0; s < kSegments; s++) out.push_back(seg_busy(s));
  out.push_back(SWAPS);
  out.push_back(DMA_ERRORS);
  for (int q = 0; q < 64; q++) {
    out.push_back(lane_cycles(q));
    out.push_back(jobs_ok(q));
    out.push_back(jobs_error(q));
    out.push_back(restore_fails(q));
    out.push_back(spills(q));
    out.push_back(restores(q));
  }
  return out;
}

bool is_counter_word(uint16_t address) {
  for (uint16_t low : counter_addresses())
    if (address == low || address == low + 4) return true;
  return false;
}

}  // namespace stats

uint32_t mm_latency(int class_code) {
  static const uint32_t kLatency[kClassCount] = {88, 112, 178, 276, 306, 500, 828};
  return kLatency[class_code];
}

int job_lanes(int class_code) { return class_info(class_code).segments * kLanesPerSegment; }

uint64_t wait_bound(uint32_t slice, int largest_class) {
  return static_cast<uint64_t>(slice) + mm_latency(largest_class) + kSwapCycles;
}

std::map<int, double> weight_shares(const std::map<int, int>& weights) {
  double total = 0;
  for (const auto& entry : weights) total += entry.second;
  std::map<int, double> out;
  for (const auto& entry : weights) out[entry.first] = entry.second / total;
  return out;
}

double share_error(double seen, double expected) { return std::fabs(seen - expected) / expected; }

uint64_t Counters::total_lane_cycles() const {
  uint64_t sum = 0;
  for (uint64_t value : lane_cycles) sum += value;
  return sum;
}

uint64_t Counters::total_seg_busy() const {
  uint64_t sum = 0;
  for (uint64_t value : seg_busy) sum += value;
  return sum;
}

void StatisticsModel::clear() { expected_ = Counters(); }

void StatisticsModel::completion(int queue, uint8_t status) {
  if (status == ST_OK) expected_.jobs_ok[queue]++;
  else expected_.jobs_error[queue]++;
}

void StatisticsModel::transfer(bool, uint8_t resp) {
  if (resp & 2) expected_.dma_errors++;
}

void StatisticsModel::charge(int queue, int class_code, uint64_t active_cycles) {
  expected_.lane_cycles[queue] += active_cycles * static_cast<uint64_t>(job_lanes(class_code));
}

// the record and error counts are exact; the engine's lane-cycles must match its busy segments once idle
std::string StatisticsModel::compare(const Counters& seen, bool quiet) const {
  if (seen.dma_errors != expected_.dma_errors)
    return "DMA_ERRORS is " + std::to_string(seen.dma_errors) + ", model counts " +
           std::to_string(expected_.dma_errors);
  for (int q = 0; q < 64; q++) {
    if (seen.jobs_ok[q] != expected_.jobs_ok[q])
      return "Q_JOBS_OK[" + std::to_string(q) + "] is " + std::to_string(seen.jobs_ok[q]) + ", model counts " +
             std::to_string(expected_.jobs_ok[q]);
    if (seen.jobs_error[q] != expected_.jobs_error[q])
      return "Q_JOBS_ERROR[" + std::to_string(q) + "] is " + std::to_string(seen.jobs_error[q]) + ", model counts " +
             std::to_string(expected_.jobs_error[q]);
    if (seen.lane_cycles[q] % kLanesPerSegment)
      return "Q_LANE_CYCLES[" + std::to_string(q) + "] is " + std::to_string(seen.lane_cycles[q]) +
             ", not a multiple of 16 lanes";
    if (expected_.lane_cycles[q] && seen.lane_cycles[q] < expected_.lane_cycles[q])
      return "Q_LANE_CYCLES[" + std::to_string(q) + "] is " + std::to_string(seen.lane_cycles[q]) +
             ", below the model's minimum of " + std::to_string(expected_.lane_cycles[q]);
  }
  // a charge starts when the swap is decided and SEG_BUSY when the context runs, so every
  // activation may be charged for up to one drain and one swap more than its busy cycles
  const uint64_t busy = kLanesPerSegment * seen.total_seg_busy();
  const uint64_t charged = seen.total_lane_cycles();
  uint64_t activations = seen.swaps;
  for (int q = 0; q < 64; q++) activations += seen.jobs_ok[q] + seen.jobs_error[q];
  const uint64_t slack = activations * kSegments * kLanesPerSegment * (mm_latency(C4096) + kSwapCycles + 8);
  if (quiet && charged < busy)
    return "lane-cycles charged " + std::to_string(charged) + " are below 16 times the busy segment cycles " +
           std::to_string(busy);
  if (charged > busy + slack + (quiet ? 0 : kSegments * kLanesPerSegment * kChargePeriod))
    return "lane-cycles charged " + std::to_string(charged) + " exceed 16 times the busy segment cycles " +
           std::to_string(busy) + " by more than one drain and swap per activation";
  return "";
}

void ChargeTrace::sample(uint64_t cycle, uint64_t value) {
  if (started_ && value != last_value_) steps_.push_back(Step{last_cycle_, cycle, value - last_value_});
  started_ = true;
  last_cycle_ = cycle;
  last_value_ = value;
}

namespace {

// the expiry inside (after - tolerance, seen], or none
bool expiry_within(uint64_t after, uint64_t seen, uint64_t phase, uint32_t slice, uint32_t tolerance, uint64_t& out) {
  const uint64_t low = after + 1 > tolerance ? after + 1 - tolerance : 0;
  if (seen < phase) return false;
  uint64_t k = (seen - phase) / slice;
  const uint64_t candidate = phase + k * slice;
  if (candidate < low) return false;
  out = candidate;
  return true;
}

}  // namespace

std::vector<ActiveSpan> ChargeTrace::spans(uint64_t phase, uint32_t tolerance) const {
  std::vector<ActiveSpan> out;
  for (const Step& step : steps_) {
    const uint64_t cycles = step.amount / static_cast<uint64_t>(lanes_);
    uint64_t expiry = 0;
    if (expiry_within(step.after, step.seen, phase, kChargePeriod, tolerance, expiry) && cycles <= kChargePeriod) {
      out.push_back(ActiveSpan{expiry - cycles, expiry, true});
      continue;
    }

    // a departure continues the span that reached the last expiry when the lengths agree
    if (!out.empty() && out.back().ends_at_expiry) {
      const uint64_t end = out.back().end + cycles;
      if (end + tolerance > step.after && end <= step.seen) {
        out.push_back(ActiveSpan{out.back().end, end, false});
        continue;
      }
    }
    out.push_back(ActiveSpan{step.seen - cycles, step.seen, false});
  }

  // join spans that touch
  std::vector<ActiveSpan> joined;
  for (const ActiveSpan& span : out) {
    if (!joined.empty() && span.start <= joined.back().end + 1) {
      joined.back().end = std::max(joined.back().end, span.end);
      joined.back().ends_at_expiry = span.ends_at_expiry;
    } else {
      joined.push_back(span);
    }
  }
  return joined;
}

uint64_t charge_phase(const std::vector<ChargeTrace::Step>& steps) {
  std::vector<int> votes(kChargePeriod, 0);
  for (const ChargeTrace::Step& step : steps) {
    if (step.seen - step.after >= kChargePeriod) continue;
    for (uint64_t t = step.after + 1; t <= step.seen; t++) votes[t % kChargePeriod]++;
  }
  const auto best = std::max_element(votes.begin(), votes.end());
  return static_cast<uint64_t>(best - votes.begin());
}

}  // namespace wdw
