#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"

namespace wdw {

// events of the monitors in dv/coverage/wdw_cover_watch.sv, with the cycle they were sampled in
enum WatchKind {
  EV_START = 0,
  EV_RUN_RISE = 1,
  EV_RUN_FALL = 2,
  EV_CHINV_TAKE = 3,
  EV_CHINV_END = 4,
  EV_RETIRE = 5,
  EV_EXPIRY = 6,
  EV_DMA_ERROR = 7,
  EV_ADMIT = 8,
  EV_UNFINISHED_FALL = 9,
  EV_LAST_RISE = 10,
  EV_DONE_RISE = 11,
  EV_ALIVE = 12,
  EV_FAULT = 13,
  EV_STORE = 14,
  EV_PAIR_TAKE = 15,  // the key store takes a store of a blinding vector, value as pair_store reads it
  EV_PAIR_END = 16,   // that store's last word is written, with its length in cycles
  EV_STOP_RISE = 17,  // a stop from the scheduler reaches the context, value: kStop flags
  EV_FINAL_DRAIN = 20,  // a drain issued the final macro-instruction, value: opcode << 16 | cycles into the drain
  EV_FINAL_PARK = 21,   // a drain parked it, value as EV_FINAL_DRAIN
  EV_DRAIN_END = 22,    // value: drain length in cycles
  EV_WAIT_END = 23,     // a bounded wait ended with the job running, value: its count
  EV_WAIT_BOUND = 24,   // value: the bound of that wait
};

// flags of EV_RUN_FALL
constexpr uint32_t kFallUnfinished = 1u << 0;
constexpr uint32_t kFallStop = 1u << 1;
constexpr uint32_t kFallDone = 1u << 2;
constexpr uint32_t kFallLast = 1u << 3;
constexpr uint32_t kFallChinv = 1u << 4;  // the latest macro-instruction taken is an MO_CHINV

// internal operation codes of EV_START
constexpr int kJobModexp = 1;
constexpr int kJobRsaSign = 3;
constexpr int kJobEcdsaSign = 4;
constexpr int kJobEcdsaVerify = 5;
constexpr int kJobEcdh = 6;
constexpr int kJobX25519 = 7;
constexpr int kJobKeySetup = 8;

struct WatchEvent {
  uint64_t cycle;
  int kind;
  int slot;
  uint32_t value;
};

// flags of EV_STOP_RISE
constexpr uint32_t kStopPairOpen = 1u << 0;  // the context has issued its store of A and not yet that of B
constexpr uint32_t kStopEnded = 1u << 1;     // the program has ended

// key vectors of the blinding pair
constexpr int kVecBlindA = 5;
constexpr int kVecBlindB = 6;

// fields of EV_PAIR_TAKE and EV_PAIR_END, with cycles 0 in a take
struct PairStore {
  int vec;
  int half;
  int handle;
  uint32_t cycles;
};

inline PairStore pair_store(const WatchEvent& event) {
  return PairStore{static_cast<int>(event.value >> 12 & 7), static_cast<int>(event.value >> 8 & 1),
                   static_cast<int>(event.value & 0x7F), event.kind == EV_PAIR_END ? event.value >> 16 : 0};
}

// where an EV_FAULT was found, and the job state of its slot as cg_fault takes it
enum FaultSource { kFoundDma = 0, kFoundLoad = 1, kFoundRev = 2, kFoundDone = 3 };
enum JobState { kStateAdmission = 0, kStateLoading = 1, kStateRunning = 2, kStateStandby = 3, kStateWritingBack = 4 };

struct FaultSeen {
  int source;
  int state;
  int status;  // for kFoundDma 1 on a write and 0 on a read
};

inline FaultSeen fault_seen(const WatchEvent& event) {
  return FaultSeen{static_cast<int>(event.value >> 12 & 7), static_cast<int>(event.value >> 8 & 7),
                   static_cast<int>(event.value & 0xFF)};
}

const char* job_state_name(int state);
const char* fault_source_name(int source);

// job of one slot as its EV_START gave it
struct WatchJob {
  int queue = -1;
  int op = 0;
  int class_code = 0;
  bool sys = false;
};

inline WatchJob watch_job(const WatchEvent& start) {
  return WatchJob{static_cast<int>(start.value & 0xFF), static_cast<int>(start.value >> 12 & 0xF),
                  static_cast<int>(start.value >> 8 & 0xF), (start.value >> 16 & 1) != 0};
}

// slot state replayed from the events, one entry per slot
struct SlotView {
  WatchJob job;
  bool resident = false;
  bool running = false;
  bool ran = false;
  bool chinv = false;  // no macro-instruction taken since the latest MO_CHINV
  bool chinv_taken = false;
  bool storing = false;  // an RV_STORE of the job has been taken
  uint64_t chinv_cycle = 0;
};

// one event applied to the slot states
void apply_event(std::vector<SlotView>& slots, const WatchEvent& event);

class Watch {
 public:
  // events from here on; the log holds every event since the process began
  void begin();
  const std::vector<WatchEvent>& events() const;
  size_t first() const { return first_; }
  size_t size() const;

  // fails when the monitors have reported nothing since begin, so a build without them cannot pass
  void expect_present() const;

  // replay events [0, upto) into per-slot state
  std::vector<SlotView> replay(size_t upto) const;
  std::string describe(const WatchEvent& event) const;

 private:
  size_t first_ = 0;
};

// searches of the event log
using Match = std::function<bool(const WatchEvent&)>;

// index of the first event from index from on that matches, or the log size when there is none
size_t find_event(const Watch& watch, size_t from, const Match& match);

// runs the bench until an event from index from on matches, and fails after limit cycles
size_t wait_event(Bench& bench, const Watch& watch, size_t from, const Match& match, uint64_t limit,
                  const std::string& what);

// a start of a tenant job of the queue with the internal operation code
Match started_for(int queue, int op);

Match of_slot(int kind, int slot);

// a take or an end of the store of blinding vector vec for the slot
Match pair_of_slot(int kind, int slot, int vec);

}  // namespace wdw
