#include <cstdio>
#include <string>

#include "support.h"

namespace wdw {
namespace {

constexpr uint64_t kBootBase = 0x40000000ull;
constexpr uint16_t kSystemRequester = 0x0ABC;
constexpr uint32_t kBootErrors = reg::BOOT_DMA_ERROR | reg::BOOT_LEN_ERROR | reg::BOOT_PARAM_ERROR;
constexpr uint64_t kParameterC256 = kBootBase + 4 * 207;

enum class BootFault { kSlverrBeat, kParameterWord };

// the driver's wait for READY or an error, which also reads BOOT_STATUS to catch an error shown
// while the load is still busy
class BootPoll {
 public:
  explicit BootPoll(Bench& bench) : bench_(bench) {}

  uint32_t wait(uint64_t limit, const std::string& what) {
    uint32_t status = 0;
    bench_.wait_until(
        [&] {
          bench_.tick(16);
          status = bench_.read(reg::STATUS);
          boot_status = bench_.read(reg::BOOT_STATUS);
          if ((boot_status & reg::BOOT_BUSY) && (boot_status & kBootErrors) && early.empty())
            early = "BOOT_STATUS read " + hex(boot_status) + " (an error bit with BUSY) " +
                    std::to_string(bench_.cycle() - started) + " cycles after START";
          return (status & (reg::STATUS_READY | reg::STATUS_BOOT_ERROR | reg::STATUS_SYSKEY_ERROR)) != 0;
        },
        limit, what);
    return status;
  }

  uint64_t started = 0;
  uint32_t boot_status = 0;
  std::string early;

 private:
  Bench& bench_;
};

size_t table_beats(const Bench& bench, size_t from) {
  size_t beats = 0;
  for (size_t i = from; i < bench.axi.log.size(); i++) {
    const Transfer& transfer = bench.axi.log[i];
    if (!transfer.write && transfer.address >= kBootBase && transfer.address < kBootBase + reg::BOOT_TABLE_BYTES)
      beats += transfer.beats;
  }
  return beats;
}

// A load that fails must show its error only when BUSY falls, so that the START the driver writes
// on seeing STATUS.BOOT_ERROR starts a new load instead of being ignored.
void boot_restart_case(Bench& bench, BootFault fault) {
  World world(bench);
  fixed_timing(bench, 100);
  bench.reset(8);
  bench.memory.write(kBootBase, boot_table_bytes());
  world.claim(kBootBase, reg::BOOT_TABLE_BYTES, kSystemRequester);

  uint32_t expected = 0;
  if (fault == BootFault::kSlverrBeat) {
    const uint64_t beat = kBootBase + 16 * bench.rng.below(200);
    bench.axi.faults.push_back(FaultRange{beat, beat + 16, kRespSlverr, true, false});
    expected = reg::BOOT_DMA_ERROR;
    std::printf("SLVERR on the table beat at %s\n", hex(beat).c_str());
  } else {
    bench.memory.write(kParameterC256, {0x0B, 0x00, 0x00, 0x02});
    expected = reg::BOOT_PARAM_ERROR;
  }

  // scrub, then the first load
  bench.wait_until([&] { return !(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING); }, 16384 + 200,
                   "the scrub to end within 16,384 cycles");
  bench.write(reg::BOOT_BASE_LO, static_cast<uint32_t>(kBootBase));
  bench.write(reg::BOOT_BASE_HI, static_cast<uint32_t>(kBootBase >> 32));
  bench.write(reg::BOOT_LEN, reg::BOOT_TABLE_BYTES);
  bench.write(reg::SYS_RID, kSystemRequester);
  bench.write(reg::BOOT_CTRL, 1);

  BootPoll poll(bench);
  poll.started = bench.cycle();
  uint32_t status = poll.wait(400000, "STATUS.BOOT_ERROR after a failing load");
  expect(!(status & reg::STATUS_READY), "READY after a load that read a faulty table");
  expect(status & reg::STATUS_BOOT_ERROR, "STATUS " + hex(status) + " after a load that read a faulty table");
  std::printf("STATUS.BOOT_ERROR seen %llu cycles after START, BOOT_STATUS %s\n",
              static_cast<unsigned long long>(bench.cycle() - poll.started), hex(poll.boot_status).c_str());

  // repair the table and start again at once
  if (fault == BootFault::kSlverrBeat) bench.axi.faults.clear();
  else bench.memory.write(kParameterC256, {0x0A, 0x00, 0x00, 0x02});
  const size_t log_mark = bench.axi.log.size();
  bench.write(reg::BOOT_CTRL, 1);
  poll.started = bench.cycle();
  const uint32_t restarted = bench.read(reg::BOOT_STATUS);

  std::string reason = poll.early;
  if (poll.boot_status != expected && poll.early.empty())
    reason = "BOOT_STATUS read " + hex(poll.boot_status) + " with STATUS.BOOT_ERROR, expected " + hex(expected);
  if (restarted != reg::BOOT_BUSY)
    reason += (reason.empty() ? "" : "; ") + std::string("BOOT_STATUS read ") + hex(restarted) +
              " after the START written on STATUS.BOOT_ERROR, so no new load started";
  if (!reason.empty()) fail(reason);

  // the new load brings the engine up
  status = poll.wait(3000000, "READY after the second load");
  if (!poll.early.empty()) fail(poll.early + " in the second load");
  expect(status & reg::STATUS_READY, "STATUS " + hex(status) + " after the second load");
  const uint32_t done = bench.read(reg::BOOT_STATUS);
  expect(done == reg::BOOT_DONE, "BOOT_STATUS " + hex(done) + " after READY");
  const size_t beats = table_beats(bench, log_mark);
  expect(beats >= reg::BOOT_TABLE_BYTES / 16,
         "the second load read " + std::to_string(beats) + " beats of the table, fewer than all of it");
  std::printf("READY %llu cycles after the second START\n", static_cast<unsigned long long>(bench.cycle() - poll.started));

  // a job runs on the system key the new load set up
  world.host.system_requester = kSystemRequester;
  world.model.set_ready(true);
  world.host.enable_engine(true);
  world.queue(12, 0x21);
  Bn base = bn_random_below(bench.rng, curve_for_class(C256).p.get());
  Bn exponent = bn_word(0x80 | bench.rng.below(0x80));
  Descriptor desc =
      world.job(OP_MODEXP, C256, concat({bn_to_be(base.get(), 32), bn_to_be(exponent.get(), 32)}), 32);
  desc.handle = 89;
  desc.exp_bits = 8;
  world.run(12, desc, ST_OK);
  world.finish_test();
}

}  // namespace

WDW_TEST(boot_restart_dma_error) { boot_restart_case(bench, BootFault::kSlverrBeat); }

WDW_TEST(boot_restart_param_error) { boot_restart_case(bench, BootFault::kParameterWord); }

}  // namespace wdw
