#include <map>
#include <string>

#include "support.h"
#include "traffic.h"
#include "watch.h"

namespace wdw {
namespace {

constexpr int kQueue = 27;
constexpr uint8_t kTenant = 0x0F;

// one P-384 ECDH with its key in the buffer, aborted a chosen number of cycles after its start
struct AbortRun {
  uint64_t start_to_abort;
  uint64_t start_to_record;
  uint8_t status;
};

AbortRun abort_after_start(World& world, Watch& watch, const Descriptor& desc, uint64_t delay) {
  Bench& bench = world.bench;
  const size_t mark = watch.size();
  world.submit(kQueue, desc);
  const size_t start = wait_event(bench, watch, mark, started_for(kQueue, kJobEcdh), 100000, "the start of the job");
  const uint64_t start_cycle = watch.events()[start].cycle;
  bench.tick(delay);
  const uint64_t abort_cycle = bench.cycle();
  bench.write(reg::queue(kQueue, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);

  Done done;
  const uint64_t limit = bench.cycle() + 200000;
  while (!world.host.poll(kQueue, done)) {
    if (bench.cycle() >= limit)
      fail("no completion record 200,000 cycles after an abort written " + std::to_string(abort_cycle - start_cycle) +
           " cycles after the job started");
    bench.tick();
  }
  if (done.record.status == ST_ABORTED)
    expect(world.output_of(desc) == world.guard[desc.out_addr], "an aborted job wrote its output");
  else world.check(done);
  return AbortRun{abort_cycle - start_cycle, done.done_cycle - start_cycle, done.record.status};
}

Descriptor p384_job(World& world) {
  Bench& bench = world.bench;
  const Point peer = random_point(bench, C384);
  return ecdh_job(world, C384, random_scalar(bench, C384).get(), 0, peer.x.get(), peer.y.get());
}

}  // namespace

// An abort or a DMA error can stop a job between its request for a stream from the reverse
// converter and the load that takes the stream. Each delay below places the abort a cycle later
// in the first hundred cycles of a P-384 ECDH, clean and with SLVERR on its first input beat.
WDW_TEST(top_abort_stream_load) {
  World world(bench);
  world.start();
  Watch watch;
  watch.begin();
  world.queue(kQueue, kTenant, 6);

  std::map<std::string, int> outcomes;
  for (bool faulty : {false, true}) {
    for (uint64_t delay = 0; delay < 100; delay++) {
      Descriptor desc = p384_job(world);
      if (faulty) bench.axi.faults.push_back(FaultRange{desc.in_addr, desc.in_addr + 16, kRespSlverr, true, false});
      const AbortRun run = abort_after_start(world, watch, desc, delay);
      if (faulty) expect(run.status == ST_ABORTED || run.status == ST_DMA_READ, "a faulty job ended with another status");
      else expect(run.status == ST_ABORTED || run.status == ST_OK, "a clean job ended with another status");
      outcomes[std::string(faulty ? "faulty " : "clean ") + status_name(run.status)]++;
    }
  }
  watch.expect_present();

  std::printf("top_abort_stream_load:");
  for (const auto& entry : outcomes) std::printf(" %s %d,", entry.first.c_str(), entry.second);
  std::printf("\n");
  expect(bench.read(reg::queue(kQueue, reg::Q_ERROR)) == 0, "an abort halted the queue");
  world.finish_test();
  print_cycles(bench, "top_abort_stream_load");
}

}  // namespace wdw
