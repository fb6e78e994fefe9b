#include "support.h"

namespace wdw {
namespace {

constexpr uint64_t kBootBase = 0x40000000ull;
constexpr uint64_t kScrubLimit = 16384;

void wait_scrub(Bench& bench) {
  bench.wait_until([&] { return !(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING); }, kScrubLimit + 200,
                   "the scrub to end within 16,384 cycles");
}

uint32_t wait_boot(Bench& bench) {
  uint32_t status = 0;
  bench.wait_until(
      [&] {
        bench.tick(16);
        status = bench.read(reg::BOOT_STATUS);
        return !(status & reg::BOOT_BUSY);
      },
      400000, "the boot-table load to end");
  return status;
}

size_t boot_reads(const Bench& bench) {
  size_t beats = 0;
  for (const Transfer& transfer : bench.axi.log)
    if (!transfer.write && transfer.address >= kBootBase && transfer.address < kBootBase + reg::BOOT_TABLE_BYTES)
      beats += transfer.beats;
  return beats;
}

Descriptor off_curve_job(World& world, int class_code) {
  const Curve& curve = curve_for_class(class_code);
  return ecdh_job(world, class_code, bn_word(7).get(), 0, curve.gx.get(), bn_plus(curve.gy.get(), 1).get());
}

}  // namespace

WDW_TEST(boot_sequence) {
  World world(bench);
  bench.reset(8);
  wait_scrub(bench);
  world.boot();
  const uint32_t status = bench.read(reg::STATUS);
  const uint32_t expected = reg::STATUS_BOOT_LOADED | reg::STATUS_SYSKEYS_READY | reg::STATUS_READY;
  if (status != expected) fail("STATUS after boot reads " + hex(status) + ", expected " + hex(expected));
  expect(boot_reads(bench) >= reg::BOOT_TABLE_BYTES / 16, "the boot table was not read in full");

  // a second START is ignored once DONE is set
  const size_t beats = boot_reads(bench);
  bench.write(reg::BOOT_CTRL, 1);
  bench.tick(2000);
  expect(boot_reads(bench) == beats, "START after DONE read the table again");
  expect(bench.read(reg::BOOT_STATUS) == reg::BOOT_DONE, "BOOT_STATUS changed by a START after DONE");
  world.finish_test();
}

WDW_TEST(boot_errors) {
  World world(bench);
  bench.reset(8);
  bench.memory.write(kBootBase, boot_table_bytes());
  world.claim(kBootBase, reg::BOOT_TABLE_BYTES, 0x0ABC);
  bench.write(reg::SYS_RID, 0x0ABC);
  bench.write(reg::BOOT_BASE_LO, static_cast<uint32_t>(kBootBase));
  bench.write(reg::BOOT_BASE_HI, 0);

  // a wrong length ends the load at once without a read
  bench.write(reg::BOOT_LEN, reg::BOOT_TABLE_BYTES - 16);
  wait_scrub(bench);
  bench.write(reg::BOOT_CTRL, 1);
  uint32_t boot = wait_boot(bench);
  expect(boot == reg::BOOT_LEN_ERROR, "BOOT_STATUS " + hex(boot) + " after a short BOOT_LEN");
  expect(bench.read(reg::STATUS) & reg::STATUS_BOOT_ERROR, "STATUS.BOOT_ERROR not set by LEN_ERROR");
  expect(boot_reads(bench) == 0, "a load with a wrong length read the table");

  // an error beat ends the load with DMA_ERROR
  const uint64_t beat = kBootBase + 16 * bench.rng.below(reg::BOOT_TABLE_BYTES / 16);
  bench.axi.faults.push_back(FaultRange{beat, beat + 16, kRespDecerr, true, false});
  bench.write(reg::BOOT_LEN, reg::BOOT_TABLE_BYTES);
  bench.write(reg::BOOT_CTRL, 1);
  boot = wait_boot(bench);
  expect(boot == reg::BOOT_DMA_ERROR, "BOOT_STATUS " + hex(boot) + " after an error beat");
  expect(!(bench.read(reg::STATUS) & reg::STATUS_READY), "READY after a failed load");

  // a wrong parameter word of the C384 section ends the load with PARAM_ERROR
  bench.axi.faults.clear();
  const uint64_t parameter = kBootBase + 4 * 611;
  bench.memory.write(parameter, {0x0B, 0x00, 0x00, 0x02});
  bench.write(reg::BOOT_CTRL, 1);
  boot = wait_boot(bench);
  expect(boot == reg::BOOT_PARAM_ERROR, "BOOT_STATUS " + hex(boot) + " after a wrong parameter word");
  expect(bench.read(reg::STATUS) & reg::STATUS_BOOT_ERROR, "STATUS.BOOT_ERROR not set by PARAM_ERROR");

  // a clean load afterwards brings the engine up
  bench.memory.write(parameter, {0x0A, 0x00, 0x00, 0x02});
  bench.write(reg::BOOT_CTRL, 1);
  boot = wait_boot(bench);
  expect(boot == reg::BOOT_DONE, "BOOT_STATUS " + hex(boot) + " after a clean load");
  bench.wait_until([&] { bench.tick(64); return (bench.read(reg::STATUS) & reg::STATUS_READY) != 0; }, 1100000,
                   "READY within 1,000,000 cycles of DONE");
  world.finish_test();
}

WDW_TEST(axuser_requester) {
  World world(bench);
  world.start();
  std::vector<int> queues;
  for (int i = 0; i < 12; i++) {
    const int q = static_cast<int>(bench.rng.below(64));
    if (std::find(queues.begin(), queues.end(), q) != queues.end()) continue;
    world.queue(q, static_cast<uint8_t>(bench.rng.below(200)), 16, 3);
    queues.push_back(q);
  }

  // jobs that read operands or key blobs and end early
  size_t total = 0;
  for (int q : queues) {
    for (int j = 0; j < 3; j++) {
      const int class_code = j % 2 ? C384 : C256;
      Descriptor desc = j == 2 ? world.key_setup(KEY_EC_PRIV, class_code, static_cast<int>(bench.rng.below(80)),
                                                 bench.rng.bytes(class_info(class_code).bytes))
                               : off_curve_job(world, class_code);
      world.submit(q, desc);
      total++;
    }
  }
  for (const Done& done : world.host.wait_all(queues, total, 4000000)) world.check(done);
  world.finish_test();
  expect(!bench.axi.log.empty(), "no transfers recorded");
}

WDW_TEST(queue_abort) {
  World world(bench);
  world.start();
  world.queue(44, 0x70, 4);
  world.queue(45, 0x71, 4);
  const Curve& curve = curve_for_class(C256);
  Bn d = random_scalar(bench, C256);
  std::vector<Descriptor> jobs;
  for (int i = 0; i < 3; i++) jobs.push_back(ecdh_job(world, C256, d.get(), 0, curve.gx.get(), curve.gy.get()));
  world.submit(44, jobs[0]);
  world.submit(44, jobs[1]);
  world.submit(45, jobs[2]);
  bench.tick(bench.rng.range(500, 3000));
  const uint32_t taken = bench.read(reg::queue(44, reg::Q_HEAD));
  expect(taken >= 1, "the first job was not taken within 3,000 cycles");
  bench.write(reg::queue(44, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
  expect((bench.read(reg::queue(44, reg::Q_CTRL)) & reg::QCTRL_ABORT) == 0, "CTRL.ABORT reads 1");

  // jobs taken before the abort end with ABORTED, a later take runs normally
  for (const Done& done : world.host.wait_all({44, 45}, 3, 4000000)) {
    const bool taken_before = done.queue == 44 && done.record.index < taken;
    const bool may_abort = done.queue == 44 && !taken_before;
    if (done.queue == 45 || (may_abort && done.record.status != ST_ABORTED)) {
      world.check(done);
      continue;
    }
    expect_status(done, ST_ABORTED);
    expect(world.output_of(done.desc) == world.guard[done.desc.out_addr], "an aborted job wrote its output");
  }
  world.run(44, jobs[0], ST_OK);
  world.finish_test();
}

WDW_TEST(reset_during_jobs) {
  World world(bench);
  world.start();
  world.queue(2, 0x10);
  world.queue(3, 0x11);
  const Curve& curve = curve_for_class(C256);
  Bn d = random_scalar(bench, C256);
  setup_ec_key(world, 2, C256, 12, d.get());

  // two jobs per segment bank pair, then reset while they run
  for (int i = 0; i < 8; i++)
    world.submit(i % 2 ? 3 : 2, ecdh_job(world, C256, d.get(), 0, curve.gx.get(), curve.gy.get()));
  bench.tick(bench.rng.range(2000, 20000));
  world.check_requesters();
  bench.assert_reset();
  bench.axi.log.clear();
  bench.tick(8);
  bench.start_read(reg::STATUS, true);
  bench.release_reset();
  const uint32_t status = bench.finish_read();
  expect(!(status & (reg::STATUS_READY | reg::STATUS_BOOT_LOADED | reg::STATUS_SYSKEYS_READY)),
         "STATUS " + hex(status) + " right after reset");
  expect(bench.irq() == 0, "o_irq high after reset");
  wait_scrub(bench);

  // the key is gone after a reset, and new jobs run normally
  World after(bench);
  after.boot();
  after.host.enable_engine(true);
  after.queue(2, 0x10);
  after.run(2, ecdh_job(after, C256, nullptr, 12, curve.gx.get(), curve.gy.get()), ST_KEY_INVALID);
  after.run(2, ecdh_job(after, C256, d.get(), 0, curve.gx.get(), curve.gy.get()), ST_OK);
  after.finish_test();
}

}  // namespace wdw
