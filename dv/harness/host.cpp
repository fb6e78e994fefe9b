#include "host.h"

#include "registers.h"
#include "rns.h"

namespace wdw {

Host::Host(Bench& bench_ref) : bench(bench_ref) {}

uint64_t Host::alloc(size_t bytes, size_t align) {
  uint64_t address = (next_free_ + align - 1) & ~static_cast<uint64_t>(align - 1);
  address += align * bench.rng.below(4);
  next_free_ = address + bytes;
  return address;
}

uint64_t Host::place(const Bytes& data) {
  uint64_t address = alloc(data.size() ? data.size() : 16);
  bench.memory.write(address, data);
  return address;
}

void Host::boot(uint64_t base, uint16_t requester, bool wait_ready) {
  static const Bytes table = boot_table_bytes();
  system_requester = requester;
  bench.memory.write(base, table);

  bench.write(reg::SYS_RID, requester);
  bench.write(reg::BOOT_BASE_LO, static_cast<uint32_t>(base));
  bench.write(reg::BOOT_BASE_HI, static_cast<uint32_t>(base >> 32));
  bench.write(reg::BOOT_LEN, reg::BOOT_TABLE_BYTES);
  bench.wait_until([&] { return !(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING); }, 400000, "scrub to finish");
  bench.write(reg::BOOT_CTRL, 1);
  if (!wait_ready) return;

  uint32_t status = 0;
  bench.wait_until(
      [&] {
        bench.tick(32);
        status = bench.read(reg::STATUS);
        return (status & (reg::STATUS_READY | reg::STATUS_BOOT_ERROR | reg::STATUS_SYSKEY_ERROR)) != 0;
      },
      3000000, "READY after boot-table load");
  if (!(status & reg::STATUS_READY)) fail("boot failed, STATUS " + hex(status));
  uint32_t boot_status = bench.read(reg::BOOT_STATUS);
  const uint32_t errors = reg::BOOT_BUSY | reg::BOOT_DMA_ERROR | reg::BOOT_LEN_ERROR | reg::BOOT_PARAM_ERROR;
  if (!(boot_status & reg::BOOT_DONE) || (boot_status & errors))
    fail("BOOT_STATUS " + hex(boot_status) + " after READY");
}

void Host::enable_engine(bool on) { bench.write(reg::CTRL, on ? 1 : 0); }

void Host::configure(const QueueConfig& given) {
  QueueConfig config = given;
  const int q = config.index;
  if (!config.ring_base) config.ring_base = alloc(64u << config.ring_log2, 64);
  if (!config.cpl_base) config.cpl_base = alloc(16u << config.cpl_log2, 16);
  bench.memory.fill(config.cpl_base, 16u << config.cpl_log2, 0);

  Queue& queue = queues_[q];
  queue.config = config;
  queue.submitted.clear();

  bench.write(reg::queue(q, reg::Q_CTRL), 0);
  bench.wait_until([&] { return !(bench.read(reg::queue(q, reg::Q_CTRL)) & reg::QCTRL_BUSY); }, 2000000,
                   "queue " + std::to_string(q) + " to go idle");
  bench.write(reg::queue(q, reg::Q_RING_BASE_LO), static_cast<uint32_t>(config.ring_base));
  bench.write(reg::queue(q, reg::Q_RING_BASE_HI), static_cast<uint32_t>(config.ring_base >> 32));
  bench.write(reg::queue(q, reg::Q_RING_SIZE), config.ring_log2);
  bench.write(reg::queue(q, reg::Q_CPL_BASE_LO), static_cast<uint32_t>(config.cpl_base));
  bench.write(reg::queue(q, reg::Q_CPL_BASE_HI), static_cast<uint32_t>(config.cpl_base >> 32));
  bench.write(reg::queue(q, reg::Q_CPL_SIZE), config.cpl_log2);
  bench.write(reg::queue(q, reg::Q_WEIGHT), config.weight);
  bench.write(reg::queue(q, reg::Q_QUOTA), config.quota);
  bench.write(reg::queue(q, reg::Q_TENANT), config.tenant | (static_cast<uint32_t>(config.requester) << 16));

  // enabling zeroes every index, so TAIL is written after it
  queue.tail = 0;
  queue.cpl_head = 0;
  bench.write(reg::queue(q, reg::Q_CTRL), reg::QCTRL_ENABLE | (config.irq ? reg::QCTRL_IRQ_EN : 0));
}

uint16_t Host::submit(int q, Descriptor desc, bool ring_doorbell) {
  Queue& queue = queues_.at(q);
  const uint32_t entries = 1u << queue.config.ring_log2;
  const uint16_t index = queue.tail;
  bench.memory.write(queue.config.ring_base + 64ull * (index & (entries - 1)), desc.encode());
  queue.submitted.push_back(Submitted{desc, index, bench.cycle()});
  queue.tail = static_cast<uint16_t>(index + 1);
  if (ring_doorbell) doorbell(q);
  return index;
}

void Host::release(int q) { bench.write(reg::queue(q, reg::Q_CPL_HEAD), queues_.at(q).cpl_head); }

void Host::doorbell(int q) { bench.write(reg::queue(q, reg::Q_TAIL), queues_.at(q).tail); }

bool Host::poll(int q, Done& out) {
  Queue& queue = queues_.at(q);
  const QueueConfig& config = queue.config;
  const uint32_t entries = 1u << config.cpl_log2;
  const uint64_t address = config.cpl_base + 16ull * (queue.cpl_head & (entries - 1));
  const uint8_t phase = ((queue.cpl_head >> config.cpl_log2) & 1) ? 0 : 1;
  Bytes raw = bench.memory.read(address, 16);
  if ((raw[12] & 1) != phase) return false;

  out.record = Completion::decode(raw.data());
  out.queue = q;
  out.done_cycle = bench.cycle();
  if (!out.record.reserved_clear) fail("completion at " + hex(address) + " has reserved bits set");
  if (out.record.queue != q)
    fail("completion in ring of queue " + std::to_string(q) + " names queue " + std::to_string(out.record.queue));

  bool found = false;
  for (auto it = queue.submitted.begin(); it != queue.submitted.end(); ++it) {
    if (it->index != out.record.index) continue;
    if (it->desc.cookie != out.record.cookie)
      fail("completion for index " + std::to_string(it->index) + " carries cookie " + hex(out.record.cookie));
    out.desc = it->desc;
    out.submit_cycle = it->cycle;
    queue.submitted.erase(it);
    found = true;
    break;
  }
  if (!found) fail("completion on queue " + std::to_string(q) + " for unknown index " + std::to_string(out.record.index));

  queue.cpl_head = static_cast<uint16_t>(queue.cpl_head + 1);
  if (release_records) release(q);
  return true;
}

Done Host::wait(int q, uint64_t limit) {
  Done done;
  bench.wait_until([&] { return poll(q, done); }, limit, "completion on queue " + std::to_string(q));
  return done;
}

std::vector<Done> Host::wait_all(const std::vector<int>& queues, size_t count, uint64_t limit) {
  std::vector<Done> out;
  bench.wait_until(
      [&] {
        Done done;
        for (int q : queues)
          while (poll(q, done)) out.push_back(done);
        return out.size() >= count;
      },
      limit, std::to_string(count) + " completions");
  return out;
}

}  // namespace wdw

namespace wdw {

// clear the status before reading the ring, so a record that lands in between raises the line again
std::vector<Done> Host::wait_interrupts(const std::vector<int>& queues, size_t count, uint64_t limit) {
  std::vector<Done> out;
  bench.wait_until(
      [&] {
        for (int q : queues) {
          if (!(bench.irq() >> q & 1)) continue;
          bench.write(reg::queue(q, reg::Q_IRQ_STATUS), reg::QIRQ_CPL);
          Done done;
          while (poll(q, done)) out.push_back(done);
        }
        return out.size() >= count;
      },
      limit, std::to_string(count) + " completions by interrupt");
  return out;
}

}  // namespace wdw
