#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "common.h"
#include "schedule.h"

namespace wdw {

// events of the monitor in dv/coverage/wdw_spill_check.sv, with the cycle they were sampled in
enum SpillCheckKind {
  SC_KEY_WORD = 0,      // words: entropy word bits 31:0 and 63:32
  SC_SPILL_START = 1,   // words: spill counter bits 31:0 and 63:32
  SC_TAG_STORE = 2,     // words: tag bytes 0 to 15, byte k on bits 8k + 7 to 8k of the 128 bits
  SC_SPILL_REQ = 3,     // words: job, identity {key type, op, class, tenant, queue}, flags, split
  SC_RESTORE_REQ = 4,   // words: job
  SC_SPILL_DONE = 5,    // words: job, ok
  SC_RESTORE_DONE = 6,  // words: job, status
};

struct SpillEvent {
  uint64_t cycle;
  int kind;
  int record;
  uint32_t words[4];
};

const std::vector<SpillEvent>& spill_events();

constexpr uint8_t kStatusContextInvalid = 13;

namespace spill {

constexpr uint16_t BASE_LO = 0x050;
constexpr uint16_t BASE_HI = 0x054;
constexpr uint16_t CTRL = 0x058;
constexpr uint16_t STATUS = 0x05C;
constexpr uint32_t CTRL_ENABLE = 1u << 0;
constexpr uint32_t STATUS_KEY_READY = 1u << 0;
constexpr uint32_t STATUS_WRITE_ERROR = 1u << 1;
constexpr uint32_t STATUS_INTEGRITY = 1u << 2;
constexpr int STATUS_IN_USE_SHIFT = 8;
constexpr uint32_t STATUS_IN_USE = 0xFFu << STATUS_IN_USE_SHIFT;
constexpr uint64_t STRIDE = 131072;
constexpr size_t CONTEXT_BYTES = 576;
constexpr size_t OPERAND_BYTES = 512;
constexpr size_t FIXED_BYTES = 1104;

constexpr uint32_t ctrl_value(bool enable, int hold, int records) {
  return (enable ? CTRL_ENABLE : 0u) | static_cast<uint32_t>(hold) << 8 | static_cast<uint32_t>(records) << 16;
}

}  // namespace spill

// record size in bytes of the Record size table, 0 for a job that is never spilled
size_t spill_record_bytes(const Descriptor& desc);

// sections of a job and the class and variable count of each
struct SpillSection {
  int class_code;
  int variables;
};
std::vector<SpillSection> spill_sections(const Descriptor& desc);

// one spill whose tag was stored, decrypted and checked
struct SpillRecord {
  uint64_t start_cycle = 0;
  uint64_t store_cycle = 0;
  int record = 0;
  uint64_t iv = 0;
  std::array<uint8_t, 16> tag{};
  int queue = -1;
  uint64_t cookie = 0;
  size_t length = 0;
  Bytes ciphertext;
  Bytes plaintext;
  uint16_t sys_rid = 0;
};

struct SpillJob {
  Descriptor desc;
  int queue;
};

// follows the spill monitor, decrypts every record at its tag store and checks its layout
class SpillTracker {
 public:
  SpillTracker(World& world, uint64_t base, int records);

  // events and key words from here on, as after a reset
  void begin();
  void program(bool enable, int hold = 1);
  void set_sys_rid(uint16_t value);

  // jobs whose records may appear, known by their buffer addresses
  void add_job(int queue, const Descriptor& desc);
  uint16_t submit(int queue, const Descriptor& desc);

  // handles the events since the last call, and runs on_store after each record is checked
  void poll();
  void tick(uint64_t cycles = 1);

  // runs until count completions of the queues have come, checking each with check_done
  std::vector<Done> wait(const std::vector<int>& queues, size_t count, uint64_t limit);

  uint32_t status();
  void expect_present() const;

  // record faults kept from the checks, then area transfers, requester IDs, counters and clear bank
  // words, at the end of a test
  void finish(bool check_counters = true);

  // the number of records held in the cycle of the last event, and of those spilling, held or restoring
  int held_count() const;
  int in_use_count() const;
  const SpillRecord* held(int record) const;

  World& world;
  Bench& bench;
  uint64_t base;
  int records;
  std::function<void(const SpillRecord&)> on_store;
  std::function<void(int queue)> on_spill_request;
  std::function<void(int record, int status)> on_restore_done;
  std::vector<SpillRecord> stored;
  std::map<uint64_t, int> spills_of_job;  // by cookie
  std::set<int> expect_failed_restore;     // records whose next restore must fail
  Bytes key;

  // event counts since begin
  int spill_starts = 0;
  int restore_requests = 0;
  int failed_spills = 0;
  std::map<int, int> restores_ok;      // by queue
  std::map<int, int> restores_failed;  // by queue

 private:
  void take_key();
  void late_fault(const std::string& reason);
  void check_record(SpillRecord& record);
  void check_area_transfers(const SpillRecord& record, size_t from_log) const;
  void check_restore_reads(int record) const;
  const SpillJob* find_job(const Bytes& head) const;
  uint16_t sys_rid_at(uint64_t cycle) const;

  size_t first_event_ = 0;
  size_t next_event_ = 0;
  size_t key_word_count_ = 0;
  size_t taken_at_begin_ = 0;
  std::array<size_t, 8> restore_from_log_{};
  std::array<uint64_t, 8> restore_cycle_{};
  uint64_t key_words_[4] = {};
  struct Open {
    bool active = false;
    uint64_t start_cycle = 0;
    uint64_t iv = 0;
    size_t log_index = 0;
  };
  std::array<Open, 8> open_{};
  std::array<int, 8> holder_queue_{};
  std::array<int, 8> state_{};  // 0 free, 1 spilling, 2 held, 3 restoring
  std::vector<SpillJob> jobs_;
  std::vector<std::pair<uint64_t, uint16_t>> sys_rid_history_;
  std::map<int, uint64_t> counter_base_spills_, counter_base_restores_, counter_base_fails_;
  std::set<uint64_t> bank_words_;
  std::vector<std::string> late_faults_;
};

// AES-256-GCM of the record with the identity block as AAD; false when the tag does not match
bool spill_decrypt(const Bytes& key, uint64_t iv, const Bytes& aad, const Bytes& ciphertext,
                   const std::array<uint8_t, 16>& tag, Bytes& plaintext);
Bytes spill_identity(int record, int queue, uint8_t tenant, const Descriptor& desc);

}  // namespace wdw
