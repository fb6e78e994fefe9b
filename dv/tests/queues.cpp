#include "common.h"
#include "traffic.h"

namespace wdw {
namespace {

// valid P-256 ECDH with the scalar in the buffer, NOT_READY before boot
Descriptor cheap_job(World& world) {
  const Curve& curve = curve_for_class(C256);
  Bytes input = concat({bn_to_be(bn_word(5).get(), 32), bn_to_be(curve.gx.get(), 32), bn_to_be(curve.gy.get(), 32)});
  Descriptor desc = world.job(OP_ECDH, C256, input, 32);
  desc.flags = kFlagKeyInBuffer;
  return desc;
}

Descriptor bad_job(World& world) {
  Descriptor desc = cheap_job(world);
  desc.reserved3 = 1;
  return desc;
}

uint32_t queue_read(Bench& bench, int q, uint16_t offset) { return bench.read(reg::queue(q, offset)); }

void settle(World& world, uint64_t cycles) { world.bench.tick(cycles); }

// HEAD and CPL_TAIL at which fetch stops by the take rule of the interface document (Descriptor
// ring), for jobs that either end at once or outlast the settle (lasting, by descriptor index)
struct Settled {
  uint32_t head;
  uint32_t records;
};

Settled settle_point(uint32_t head, uint32_t tail, uint16_t cpl_head, uint32_t records, const QueueConfig& config,
                     const std::vector<bool>& lasting) {
  while (head != tail) {
    if (static_cast<uint16_t>(head - cpl_head) >= (1u << config.cpl_log2)) break;
    if (head - records >= static_cast<uint32_t>(config.quota)) break;
    if (!lasting.at(head)) records++;
    head++;
  }
  return {head, records};
}

void expect_settled(Bench& bench, int q, const Settled& expected, const std::string& when) {
  const uint32_t head = bench.read(reg::queue(q, reg::Q_HEAD));
  const uint32_t records = bench.read(reg::queue(q, reg::Q_CPL_TAIL));
  expect(head == expected.head, "HEAD of queue " + std::to_string(q) + " is " + std::to_string(head) + " " + when +
                                    ", expected " + std::to_string(expected.head));
  expect(records == expected.records, "CPL_TAIL of queue " + std::to_string(q) + " is " + std::to_string(records) +
                                          " " + when + ", expected " + std::to_string(expected.records));
}

}  // namespace

WDW_TEST(not_ready_before_boot) {
  World world(bench);
  world.start(false);
  world.queue(3, 7);
  for (int i = 0; i < 6; i++) world.submit(3, i % 3 == 2 ? bad_job(world) : cheap_job(world));
  for (int i = 0; i < 6; i++) world.finish(3);
  expect(queue_read(bench, 3, reg::Q_HEAD) == 6, "HEAD did not reach 6");
  expect(queue_read(bench, 3, reg::Q_CPL_TAIL) == 6, "CPL_TAIL did not reach 6");
  world.finish_test();
}

WDW_TEST(doorbell_many_queues) {
  World world(bench);
  world.start(false);
  int expected[64] = {};
  for (int q = 0; q < 64; q++) world.queue(q, static_cast<uint8_t>(bench.rng.below(255)), 16, bench.rng.range(2, 5));

  // descriptors first, then doorbells in random order, some covering several entries
  std::vector<int> order;
  for (int q = 0; q < 64; q++) {
    const int count = bench.rng.range(1, 1 << world.host.config(q).ring_log2);
    for (int i = 0; i < count; i++) {
      world.submit(q, bench.rng.percent(25) ? bad_job(world) : cheap_job(world), false);
    }
    expected[q] = count;
    order.push_back(q);
  }
  for (size_t i = order.size(); i > 1; i--) std::swap(order[i - 1], order[bench.rng.below(static_cast<uint32_t>(i))]);
  for (int q : order) world.host.doorbell(q);

  size_t total = 0;
  for (int q = 0; q < 64; q++) total += expected[q];
  std::vector<int> all(64);
  for (int q = 0; q < 64; q++) all[q] = q;
  for (const Done& done : world.host.wait_all(all, total)) world.check(done);
  for (int q = 0; q < 64; q++) {
    expect(queue_read(bench, q, reg::Q_HEAD) == static_cast<uint32_t>(expected[q]), "HEAD of queue " + std::to_string(q));
    expect(queue_read(bench, q, reg::Q_CPL_TAIL) == static_cast<uint32_t>(expected[q]),
           "CPL_TAIL of queue " + std::to_string(q));
  }
  world.finish_test();
}

WDW_TEST(completion_phase_wrap) {
  World world(bench);
  world.start(false);
  world.queue(9, 1, 16, 2);
  for (int round = 0; round < 7; round++) {
    const int batch = bench.rng.range(1, 4);
    for (int i = 0; i < batch; i++) world.submit(9, bench.rng.percent(50) ? bad_job(world) : cheap_job(world));
    for (int i = 0; i < batch; i++) world.finish(9);
  }
  expect(queue_read(bench, 9, reg::Q_CPL_TAIL) == world.host.cpl_head(9), "CPL_TAIL differs from records seen");
  world.finish_test();
}

WDW_TEST(completion_ring_full) {
  World world(bench);
  world.start(false);
  QueueConfig config;
  config.index = 17;
  config.tenant = 4;
  config.requester = 0x4417;
  config.ring_log2 = 4;
  config.cpl_log2 = 2;
  config.quota = 3;
  world.host.configure(config);
  config = world.host.config(17);
  world.claim(config.ring_base, 64 << 4, config.requester);
  world.claim(config.cpl_base, 16 << 2, config.requester);

  // jobs end at once before boot, so only the ring room stops fetch
  const std::vector<bool> lasting(12, false);
  world.host.release_records = false;
  for (int i = 0; i < 12; i++) world.submit(17, cheap_job(world));
  settle(world, 4000);
  expect(queue_read(bench, 17, reg::Q_CPL_TAIL) == 4, "CPL_TAIL passed a full completion ring");
  expect_settled(bench, 17, settle_point(0, 12, 0, 0, config, lasting), "with the completion ring full");

  // records read by the host but CPL_HEAD not moved
  for (int i = 0; i < 4; i++) world.finish(17);
  settle(world, 2000);
  expect(queue_read(bench, 17, reg::Q_CPL_TAIL) == 4, "a record was written over an unread entry");
  expect_settled(bench, 17, settle_point(4, 12, 0, 4, config, lasting), "with every record read and CPL_HEAD at 0");

  // CPL_HEAD moved part of the way, one entry then two more
  Settled now{4, 4};
  for (uint16_t cpl_head : {1, 3}) {
    bench.write(reg::queue(17, reg::Q_CPL_HEAD), cpl_head);
    settle(world, 2000);
    const Settled expected = settle_point(now.head, 12, cpl_head, now.records, config, lasting);
    expect_settled(bench, 17, expected, "with CPL_HEAD at " + std::to_string(cpl_head));
    for (uint32_t i = now.records; i < expected.records; i++) world.finish(17);
    now = expected;
  }

  world.host.release_records = true;
  world.host.release(17);
  for (uint32_t i = now.records; i < 12; i++) world.finish(17);
  expect(queue_read(bench, 17, reg::Q_HEAD) == 12, "HEAD did not reach 12");
  expect(queue_read(bench, 17, reg::Q_CPL_TAIL) == 12, "CPL_TAIL did not reach 12");
  world.finish_test();
}

namespace {

constexpr int kLastingBits = 128;

// C256 MODEXP on the P-256 prime, long enough to outlast two settles below
Descriptor lasting_job(World& world) {
  const Curve& p256 = curve_for_class(C256);
  Bn limit = bn_word(1);
  BN_lshift(limit.get(), limit.get(), kLastingBits);
  Bn base = bn_random_below(world.bench.rng, p256.p.get());
  Bn exponent = bn_random_below(world.bench.rng, limit.get());
  return modexp_job(world, C256, 89, base.get(), exponent.get(), kLastingBits);
}

}  // namespace

// The lasting jobs run for longer than any two settles below, while the malformed ones end at
// once, so each settle point is exact.
WDW_TEST(quota_limits_outstanding) {
  World world(bench);
  world.start();
  world.host.release_records = false;
  const int quotas[3] = {1, 2, 5};
  const std::vector<bool> lasting[3] = {
      {true, false, false, false, true, false, false, false},
      {true, true, false, false, true, true, false, false},
      {true, true, false, false, true, true, false, false},
  };
  QueueConfig configs[3];
  for (int i = 0; i < 3; i++) configs[i] = world.queue(20 + i, 9, quotas[i], 2);
  auto submit = [&](int i, int index) { world.submit(20 + i, lasting[i][index] ? lasting_job(world) : bad_job(world)); };

  // quota or ring room stops the first takes
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 4; j++) submit(i, j);
  settle(world, 3000);
  for (int i = 0; i < 3; i++) expect_settled(bench, 20 + i, settle_point(0, 4, 0, 0, configs[i], lasting[i]), "at first");

  // every record read, CPL_HEAD left at 0
  for (int i = 0; i < 3; i++) {
    for (int j = 0; j < 4; j++) world.finish(20 + i);
    for (int j = 4; j < 8; j++) submit(i, j);
  }
  settle(world, 3000);
  Settled now[3];
  for (int i = 0; i < 3; i++) {
    now[i] = settle_point(4, 8, 0, 4, configs[i], lasting[i]);
    expect_settled(bench, 20 + i, now[i], "with its ring full of read records");
  }

  // two entries freed, then all four
  for (uint16_t cpl_head : {2, 4}) {
    for (int i = 0; i < 3; i++) bench.write(reg::queue(20 + i, reg::Q_CPL_HEAD), cpl_head);
    settle(world, 3000);
    for (int i = 0; i < 3; i++) {
      now[i] = settle_point(now[i].head, 8, cpl_head, now[i].records, configs[i], lasting[i]);
      expect_settled(bench, 20 + i, now[i], "with CPL_HEAD at " + std::to_string(cpl_head));
    }
  }

  world.host.release_records = true;
  for (int i = 0; i < 3; i++) {
    world.host.release(20 + i);
    for (int j = 0; j < 4; j++) world.finish(20 + i);
    expect(queue_read(bench, 20 + i, reg::Q_HEAD) == 8, "HEAD of queue " + std::to_string(20 + i) + " did not reach 8");
    expect(queue_read(bench, 20 + i, reg::Q_CPL_TAIL) == 8,
           "CPL_TAIL of queue " + std::to_string(20 + i) + " did not reach 8");
  }
  world.finish_test();
}

WDW_TEST(irq_enable_w1c) {
  World world(bench);
  world.start(false);
  world.queue(5, 2);
  world.queue(6, 2);
  world.run(5, cheap_job(world), ST_NOT_READY);
  settle(world, 20);
  expect(queue_read(bench, 5, reg::Q_IRQ_STATUS) == reg::QIRQ_CPL, "IRQ_STATUS.CPL not set after a completion");
  expect(bench.irq() == 0, "o_irq raised with IRQ_EN clear");

  bench.write(reg::queue(5, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_IRQ_EN);
  settle(world, 4);
  expect(bench.irq() == (1ull << 5), "o_irq[5] not raised after IRQ_EN");
  bench.write(reg::queue(5, reg::Q_IRQ_STATUS), 0);
  settle(world, 4);
  expect(bench.irq() == (1ull << 5), "writing 0 cleared IRQ_STATUS");
  bench.write(reg::queue(5, reg::Q_IRQ_STATUS), reg::QIRQ_CPL);
  settle(world, 4);
  expect(queue_read(bench, 5, reg::Q_IRQ_STATUS) == 0, "IRQ_STATUS.CPL not cleared by W1C");
  expect(bench.irq() == 0, "o_irq[5] stays high after W1C");

  // the level follows each completion until cleared
  world.run(5, cheap_job(world), ST_NOT_READY);
  settle(world, 4);
  expect(bench.irq() == (1ull << 5), "o_irq[5] not raised by the next completion");
  bench.write(reg::queue(6, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_IRQ_EN);
  world.run(6, bad_job(world), ST_MALFORMED);
  settle(world, 4);
  expect(bench.irq() == ((1ull << 5) | (1ull << 6)), "o_irq[6] not raised beside o_irq[5]");
  bench.write(reg::queue(5, reg::Q_IRQ_STATUS), 0xFFFFFFFF);
  bench.write(reg::queue(6, reg::Q_CTRL), reg::QCTRL_ENABLE);
  settle(world, 4);
  expect(bench.irq() == 0, "o_irq not low after clearing and masking");
  world.finish_test();
}

WDW_TEST(dma_fetch_error) {
  World world(bench);
  world.start(false);
  QueueConfig broken = world.queue(30, 3, 16, 3);
  world.queue(31, 4, 16, 3);

  // the third ring entry of queue 30 answers SLVERR
  const uint64_t bad_entry = broken.ring_base + 2 * 64;
  bench.axi.faults.push_back(FaultRange{bad_entry, bad_entry + 64, kRespSlverr, true, false});
  for (int i = 0; i < 5; i++) world.submit(30, cheap_job(world));
  for (int i = 0; i < 2; i++) world.finish(30);
  for (int i = 0; i < 6; i++) world.submit(31, cheap_job(world));
  for (int i = 0; i < 6; i++) world.finish(31);
  settle(world, 2000);

  expect(queue_read(bench, 30, reg::Q_ERROR) == reg::QERR_FETCH, "ERROR.FETCH_FAIL not set");
  expect(queue_read(bench, 30, reg::Q_IRQ_STATUS) & reg::QIRQ_ERROR, "IRQ_STATUS.ERROR not set");
  expect(queue_read(bench, 30, reg::Q_HEAD) == 2, "HEAD moved past the failed entry");
  expect(queue_read(bench, 31, reg::Q_ERROR) == 0, "the other queue shows an error");
  Done extra;
  expect(!world.host.poll(30, extra), "a halted queue wrote a completion");

  // a new enable clears the halt
  bench.axi.faults.clear();
  world.queue(30, 3, 16, 3);
  expect(queue_read(bench, 30, reg::Q_ERROR) == 0, "ERROR not cleared by enable");
  world.run(30, cheap_job(world), ST_NOT_READY);
  world.finish_test();
}

WDW_TEST(dma_completion_write_error) {
  World world(bench);
  world.start(false);
  QueueConfig broken = world.queue(40, 3, 16, 3);
  world.queue(41, 5, 16, 3);

  // the second completion entry answers DECERR
  bench.axi.faults.push_back(FaultRange{broken.cpl_base + 16, broken.cpl_base + 32, kRespDecerr, false, true});
  for (int i = 0; i < 4; i++) world.submit(40, cheap_job(world));
  world.finish(40);
  for (int i = 0; i < 5; i++) world.submit(41, cheap_job(world));
  for (int i = 0; i < 5; i++) world.finish(41);
  settle(world, 3000);

  expect(queue_read(bench, 40, reg::Q_ERROR) & reg::QERR_CPL_WRITE, "ERROR.CPL_WRITE_FAIL not set");
  expect(queue_read(bench, 40, reg::Q_IRQ_STATUS) & reg::QIRQ_ERROR, "IRQ_STATUS.ERROR not set");
  expect(queue_read(bench, 40, reg::Q_CPL_TAIL) == 1, "CPL_TAIL advanced past the failed record");
  expect(queue_read(bench, 41, reg::Q_ERROR) == 0, "the other queue shows an error");
  Done extra;
  expect(!world.host.poll(40, extra), "a halted queue wrote another completion");

  bench.axi.faults.clear();
  world.queue(40, 3, 16, 3);
  world.run(40, cheap_job(world), ST_NOT_READY);
  world.finish_test();
}

WDW_TEST(reset_mid_traffic) {
  bench.reset(8);
  for (int round = 0; round < 3; round++) {
    World before(bench);
    before.host.enable_engine(true);
    for (int q = 0; q < 8; q++) before.queue(q * 8, static_cast<uint8_t>(q + 1), 16, 3);
    for (int q = 0; q < 8; q++)
      for (int i = 0; i < 6; i++) before.submit(q * 8, bench.rng.percent(30) ? bad_job(before) : cheap_job(before));
    bench.tick(bench.rng.range(20, 600));
    before.check_requesters();

    // reset with the memory model, then a register access in the first cycle after reset
    bench.assert_reset();
    bench.axi.log.clear();
    bench.tick(bench.rng.range(8, 20));
    if (round == 1) bench.start_write(reg::queue(8, reg::Q_WEIGHT), 77, true);
    else bench.start_read(round == 0 ? reg::ID : reg::queue(8, reg::Q_RING_SIZE), true);
    bench.release_reset();
    if (round == 1) {
      expect(bench.finish_write() == 0, "write in the first cycle after reset refused");
      expect(bench.read(reg::queue(8, reg::Q_WEIGHT)) == 77, "write in the first cycle after reset lost");
    } else {
      uint8_t resp = 0;
      uint32_t value = bench.finish_read(&resp);
      if (resp != 0 || value != (round == 0 ? reg::ID_VALUE : 2u))
        fail("read in the first cycle after reset returned " + hex(value) + " response " + std::to_string(resp));
    }
    expect(bench.read(reg::CTRL) == 0, "CTRL survived reset");
    for (int q = 0; q < 8; q++) {
      expect(bench.read(reg::queue(q * 8, reg::Q_HEAD)) == 0, "HEAD survived reset");
      expect(bench.read(reg::queue(q * 8, reg::Q_CTRL)) == 0, "queue CTRL survived reset");
    }

    // fresh traffic after the reset completes normally
    World after(bench);
    after.host.enable_engine(true);
    for (int q = 0; q < 8; q++) after.queue(q * 8 + 1, static_cast<uint8_t>(q + 1), 16, 3);
    for (int q = 0; q < 8; q++) after.run(q * 8 + 1, cheap_job(after), ST_NOT_READY);
    after.finish_test();
    bench.axi.log.clear();
  }
}

}  // namespace wdw
