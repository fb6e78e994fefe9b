#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "common.h"
#include "spill_check.h"
#include "watch.h"

namespace wdw {

// events of dv/common/wdw_spill_watch.sv
enum SpillWatchKind {
  EV_SPILL_TAKE = 40,
  EV_SPILL_END = 41,
  EV_RESTORE_TAKE = 42,
  EV_RESTORE_END = 43,
  EV_CTX_FREE_RISE = 44,
  EV_OB_CLEAR = 45,
  EV_SEG_QUEUE = 46,
};

struct SpillArea {
  uint64_t base = 0;
  int records = 0;

  bool holds(uint64_t address) const { return address >= base && address < base + spill::STRIDE * records; }
};

// the area mapped for SYS_RID, then SPILL_BASE and SPILL_CTRL with ENABLE set
SpillArea enable_spill(World& world, int records = 8, int hold = 1);
void disable_spill(Bench& bench);

// one spill or restore as the monitor saw it, status set for a restore only
struct RecordMove {
  uint64_t take = 0;
  uint64_t end = 0;
  int queue = -1;
  int job = -1;
  int record = -1;
  std::vector<int> slots;
  bool ended = false;
  bool ok = false;
  int status = -1;
};

struct SpillHistory {
  std::vector<RecordMove> spills;
  std::vector<RecordMove> restores;

  size_t ok_spills(int queue) const;
  size_t ok_restores(int queue) const;
};

// the monitors' events from begin on, with the observation outputs as they stood then
class SpillWatch {
 public:
  void begin(Bench& bench);
  SpillHistory history() const;

  // cycle of the event log for a cycle of the bench, such as that of a memory log entry
  uint64_t event_cycle(uint64_t bench_cycle) const { return bench_cycle - offset_; }

  // the first cycle in [from, to] in which the queue held a segment, or 0
  uint64_t queue_on_segments(int queue, uint64_t from, uint64_t to) const;

  // every ok spill freed its slots and cleared their operand entries before they were used again,
  // and no slot ran while it was spilled or restored
  void check(const SpillHistory& history) const;

  // Q_SPILLS, Q_RESTORES and Q_RESTORE_FAILS since a clear, against the monitor
  void check_counters(Bench& bench, const SpillHistory& history, const std::vector<int>& queues) const;

  void print(const SpillHistory& history) const;

  Watch watch;

 private:
  uint64_t offset_ = 0;
  uint32_t seg_valid_ = 0;
  uint32_t seg_queue_[4] = {};
};

}  // namespace wdw
