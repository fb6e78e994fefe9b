#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "bench.h"
#include "descriptor.h"
#include "model.h"

namespace wdw {

struct QueueConfig {
  int index = 0;
  uint8_t tenant = 1;
  uint16_t requester = 0x100;
  int ring_log2 = 4;
  int cpl_log2 = 4;
  int weight = 1;
  int quota = 4;
  bool irq = false;
  uint64_t ring_base = 0;  // zero places the rings automatically
  uint64_t cpl_base = 0;
};

struct Submitted {
  Descriptor desc;
  uint16_t index;
  uint64_t cycle;
};

struct Done {
  Completion record;
  Descriptor desc;
  uint64_t submit_cycle;
  uint64_t done_cycle;
  int queue;
};

class Host {
 public:
  explicit Host(Bench& bench);

  void boot(uint64_t base = 0x40000000ull, uint16_t system_requester = 0xFFF0, bool wait_ready = true);
  void enable_engine(bool on = true);
  void configure(const QueueConfig& config);

  uint64_t alloc(size_t bytes, size_t align = 16);
  uint64_t place(const Bytes& data);

  uint16_t submit(int queue, Descriptor desc, bool ring_doorbell = true);
  void doorbell(int queue);
  void release(int queue);
  bool poll(int queue, Done& out);
  Done wait(int queue, uint64_t limit = 1500000);
  std::vector<Done> wait_all(const std::vector<int>& queues, size_t count, uint64_t limit = 3000000);
  std::vector<Done> wait_interrupts(const std::vector<int>& queues, size_t count, uint64_t limit = 3000000);

  const QueueConfig& config(int queue) const { return queues_.at(queue).config; }
  uint16_t cpl_head(int queue) const { return queues_.at(queue).cpl_head; }

  Bench& bench;
  uint16_t system_requester = 0xFFF0;
  bool release_records = true;

 private:
  struct Queue {
    QueueConfig config;
    uint16_t tail = 0;
    uint16_t cpl_head = 0;
    std::deque<Submitted> submitted;
  };

  std::map<int, Queue> queues_;
  uint64_t next_free_ = 0x10000000ull;
};

}  // namespace wdw
