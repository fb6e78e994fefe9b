#include <cstddef>

#include "common.h"
#include "schedule.h"
#include "../../include/wdw_regs.h"

namespace wdw {
namespace {

constexpr uint8_t kOkay = 0;
constexpr uint8_t kSlverr = 2;

// the software header against the testbench's register view
static_assert(WDW_ID == reg::ID && WDW_VERSION == reg::VERSION && WDW_BUILD == reg::BUILD && WDW_CTRL == reg::CTRL &&
              WDW_STATUS == reg::STATUS && WDW_BOOT_BASE_LO == reg::BOOT_BASE_LO &&
              WDW_BOOT_BASE_HI == reg::BOOT_BASE_HI && WDW_BOOT_LEN == reg::BOOT_LEN &&
              WDW_BOOT_CTRL == reg::BOOT_CTRL && WDW_BOOT_STATUS == reg::BOOT_STATUS && WDW_SYS_RID == reg::SYS_RID &&
              WDW_SLICE == reg::SLICE && WDW_QUANTUM == reg::QUANTUM && WDW_STATS_BASE == reg::STATS_BASE);
static_assert(WDW_QUEUE_BASE == reg::QUEUE_BASE && WDW_QUEUE_STRIDE == reg::QUEUE_STRIDE &&
              WDW_QUEUE(63) == reg::queue(63, 0) && WDW_Q_RING_BASE_LO == reg::Q_RING_BASE_LO &&
              WDW_Q_RING_BASE_HI == reg::Q_RING_BASE_HI && WDW_Q_RING_SIZE == reg::Q_RING_SIZE &&
              WDW_Q_TAIL == reg::Q_TAIL && WDW_Q_HEAD == reg::Q_HEAD && WDW_Q_CPL_BASE_LO == reg::Q_CPL_BASE_LO &&
              WDW_Q_CPL_BASE_HI == reg::Q_CPL_BASE_HI && WDW_Q_CPL_SIZE == reg::Q_CPL_SIZE &&
              WDW_Q_CPL_TAIL == reg::Q_CPL_TAIL && WDW_Q_CPL_HEAD == reg::Q_CPL_HEAD &&
              WDW_Q_WEIGHT == reg::Q_WEIGHT && WDW_Q_QUOTA == reg::Q_QUOTA && WDW_Q_TENANT == reg::Q_TENANT &&
              WDW_Q_CTRL == reg::Q_CTRL && WDW_Q_IRQ_STATUS == reg::Q_IRQ_STATUS && WDW_Q_ERROR == reg::Q_ERROR);
static_assert(WDW_STATS_CTRL == stats::CTRL && WDW_STATS_CTRL_CLEAR == stats::CTRL_CLEAR &&
              WDW_STATS_CTRL_CLEARING == stats::CTRL_CLEARING && WDW_STATS_SEG_BUSY(3) == stats::seg_busy(3) &&
              WDW_STATS_SWAPS == stats::SWAPS && WDW_STATS_DMA_ERRORS == stats::DMA_ERRORS &&
              WDW_STATS_QUEUE(63) + WDW_STATS_Q_LANE_CYCLES == stats::lane_cycles(63) &&
              WDW_STATS_QUEUE(63) + WDW_STATS_Q_JOBS_OK == stats::jobs_ok(63) &&
              WDW_STATS_QUEUE(63) + WDW_STATS_Q_JOBS_ERROR == stats::jobs_error(63));
static_assert(WDW_ID_VALUE == reg::ID_VALUE && WDW_VERSION_VALUE == reg::VERSION_VALUE &&
              WDW_STATUS_SCRUBBING == reg::STATUS_SCRUBBING && WDW_STATUS_BOOT_LOADED == reg::STATUS_BOOT_LOADED &&
              WDW_STATUS_SYSKEYS_READY == reg::STATUS_SYSKEYS_READY && WDW_STATUS_READY == reg::STATUS_READY &&
              WDW_STATUS_BOOT_ERROR == reg::STATUS_BOOT_ERROR && WDW_STATUS_SYSKEY_ERROR == reg::STATUS_SYSKEY_ERROR &&
              WDW_BOOT_STATUS_BUSY == reg::BOOT_BUSY && WDW_BOOT_STATUS_DONE == reg::BOOT_DONE &&
              WDW_BOOT_STATUS_DMA_ERROR == reg::BOOT_DMA_ERROR && WDW_BOOT_STATUS_LEN_ERROR == reg::BOOT_LEN_ERROR &&
              WDW_BOOT_STATUS_PARAM_ERROR == reg::BOOT_PARAM_ERROR && WDW_BOOT_TABLE_BYTES == reg::BOOT_TABLE_BYTES);
static_assert(WDW_Q_CTRL_ENABLE == reg::QCTRL_ENABLE && WDW_Q_CTRL_ABORT == reg::QCTRL_ABORT &&
              WDW_Q_CTRL_IRQ_EN == reg::QCTRL_IRQ_EN && WDW_Q_CTRL_BUSY == reg::QCTRL_BUSY &&
              WDW_Q_IRQ_STATUS_CPL == reg::QIRQ_CPL && WDW_Q_IRQ_STATUS_ERROR == reg::QIRQ_ERROR &&
              WDW_Q_ERROR_CPL_WRITE_FAIL == reg::QERR_CPL_WRITE && WDW_Q_ERROR_FETCH_FAIL == reg::QERR_FETCH);

// descriptor and completion bytes of the interface specification
static_assert(offsetof(wdw_desc, key_handle) == 4 && offsetof(wdw_desc, exp_bits) == 6 &&
              offsetof(wdw_desc, in_addr) == 8 && offsetof(wdw_desc, out_addr) == 16 &&
              offsetof(wdw_desc, in_len) == 24 && offsetof(wdw_desc, out_len) == 28 &&
              offsetof(wdw_desc, cookie) == 32 && offsetof(wdw_desc, reserved1) == 40);
static_assert(offsetof(wdw_cpl, status) == 8 && offsetof(wdw_cpl, queue) == 9 && offsetof(wdw_cpl, index) == 10 &&
              offsetof(wdw_cpl, phase) == 12 && offsetof(wdw_cpl, reserved) == 13);

uint32_t build_value() { return (kHas4096 ? 1u : 0u) | (kHasX25519 ? 2u : 0u) | (63u << 8); }

void expect_read(Bench& bench, uint16_t address, uint32_t expected, const std::string& name) {
  uint32_t seen = bench.read(address);
  if (seen != expected) fail(name + " at " + hex(address) + " reads " + hex(seen) + ", expected " + hex(expected));
}

void expect_write(Bench& bench, uint16_t address, uint32_t data, uint8_t resp, const std::string& name) {
  uint8_t seen = 0;
  bench.write(address, data, &seen);
  if (seen != resp)
    fail("write of " + hex(data) + " to " + name + " answered " + std::to_string(seen) + ", expected " +
         std::to_string(resp));
}

struct RegisterValue {
  uint16_t offset;
  uint32_t value;
  const char* name;
};

const RegisterValue kQueueResets[] = {
    {reg::Q_RING_BASE_LO, 0, "RING_BASE_LO"}, {reg::Q_RING_BASE_HI, 0, "RING_BASE_HI"},
    {reg::Q_RING_SIZE, 2, "RING_SIZE"},       {reg::Q_TAIL, 0, "TAIL"},
    {reg::Q_HEAD, 0, "HEAD"},                 {reg::Q_CPL_BASE_LO, 0, "CPL_BASE_LO"},
    {reg::Q_CPL_BASE_HI, 0, "CPL_BASE_HI"},   {reg::Q_CPL_SIZE, 2, "CPL_SIZE"},
    {reg::Q_CPL_TAIL, 0, "CPL_TAIL"},         {reg::Q_CPL_HEAD, 0, "CPL_HEAD"},
    {reg::Q_WEIGHT, 1, "WEIGHT"},             {reg::Q_QUOTA, 16, "QUOTA"},
    {reg::Q_TENANT, 0, "TENANT"},             {reg::Q_CTRL, 0, "CTRL"},
    {reg::Q_IRQ_STATUS, 0, "IRQ_STATUS"},     {reg::Q_ERROR, 0, "ERROR"},
};

constexpr uint64_t kBootBase = 0x40000000ull;
constexpr uint16_t kBootRequester = 0x0ABC;

void start_short_load(Bench& bench) {
  bench.write(reg::SYS_RID, kBootRequester);
  bench.write(reg::BOOT_BASE_LO, static_cast<uint32_t>(kBootBase));
  bench.write(reg::BOOT_BASE_HI, 0);
  bench.write(reg::BOOT_LEN, reg::BOOT_TABLE_BYTES - 16);
  expect_write(bench, reg::BOOT_CTRL, 1, kOkay, "BOOT_CTRL.START");
}

void expect_len_error(Bench& bench) {
  if (!bench.axi.log.empty())
    fail("a load started with a short BOOT_LEN read from " + hex(bench.axi.log.front().address) + " with AxUSER " +
         hex(bench.axi.log.front().user));
  expect_read(bench, reg::BOOT_STATUS, reg::BOOT_LEN_ERROR, "BOOT_STATUS of a load started with a short BOOT_LEN");
  expect_read(bench, reg::STATUS, reg::STATUS_BOOT_ERROR, "STATUS after LEN_ERROR");
}

}  // namespace

WDW_TEST(reg_reset_values) {
  bench.reset(8);
  expect_read(bench, reg::ID, reg::ID_VALUE, "ID");
  expect_read(bench, reg::VERSION, reg::VERSION_VALUE, "VERSION");
  expect_read(bench, reg::BUILD, build_value(), "BUILD");
  expect_read(bench, reg::CTRL, 0, "CTRL");
  expect_read(bench, reg::STATUS, reg::STATUS_SCRUBBING, "STATUS");
  for (uint16_t address : {reg::BOOT_BASE_LO, reg::BOOT_BASE_HI, reg::BOOT_LEN, reg::BOOT_CTRL, reg::BOOT_STATUS,
                           reg::SYS_RID})
    expect_read(bench, address, 0, "boot register");
  expect_read(bench, reg::SLICE, 0x1000, "SLICE");
  expect_read(bench, reg::QUANTUM, 0x10000, "QUANTUM");
  expect(!(bench.read(stats::CTRL) & ~stats::CTRL_CLEARING), "STATS_CTRL after reset");
  expect_read(bench, stats::seg_busy(3), 0, "SEG_BUSY[3]");
  expect_read(bench, stats::jobs_error(63) + 4, 0, "Q_JOBS_ERROR[63] HI");
  expect_read(bench, 0x0FFC, 0, "statistics hole");
  expect_read(bench, reg::BOOT_STATUS, 0, "BOOT_STATUS");

  for (int q = 0; q < 64; q++)
    for (const RegisterValue& entry : kQueueResets)
      expect_read(bench, reg::queue(q, entry.offset), entry.value, std::string("queue ") + std::to_string(q) + " " + entry.name);
  expect(bench.irq() == 0, "o_irq not zero after reset");
}

WDW_TEST(reg_readwrite) {
  bench.reset(8);

  // global registers
  expect_write(bench, reg::CTRL, 0xFFFFFFFF, kOkay, "CTRL");
  expect_read(bench, reg::CTRL, 1, "CTRL");
  expect_write(bench, reg::CTRL, 0, kOkay, "CTRL");
  expect_write(bench, reg::BOOT_BASE_LO, 0xFFFFFFFF, kOkay, "BOOT_BASE_LO");
  expect_read(bench, reg::BOOT_BASE_LO, 0xFFFFFFF0, "BOOT_BASE_LO");
  expect_write(bench, reg::BOOT_BASE_HI, 0xA5A5C3C3, kOkay, "BOOT_BASE_HI");
  expect_read(bench, reg::BOOT_BASE_HI, 0xA5A5C3C3, "BOOT_BASE_HI");
  expect_write(bench, reg::BOOT_LEN, 0x12345678, kOkay, "BOOT_LEN");
  expect_read(bench, reg::BOOT_LEN, 0x12345678, "BOOT_LEN");
  expect_write(bench, reg::SYS_RID, 0xFFFFFFFF, kOkay, "SYS_RID");
  expect_read(bench, reg::SYS_RID, 0xFFFF, "SYS_RID");
  expect_write(bench, reg::SLICE, 0xFFFFFFFF, kOkay, "SLICE");
  expect_read(bench, reg::SLICE, 0xFFFFFF, "SLICE");
  expect_write(bench, reg::SLICE, 17, kOkay, "SLICE");
  expect_read(bench, reg::SLICE, 256, "SLICE");
  expect_write(bench, reg::QUANTUM, 0x00ABCDEF, kOkay, "QUANTUM");
  expect_read(bench, reg::QUANTUM, 0x00ABCDEF, "QUANTUM");
  expect_write(bench, reg::QUANTUM, 0, kOkay, "QUANTUM");
  expect_read(bench, reg::QUANTUM, 256, "QUANTUM");
  expect_read(bench, reg::BOOT_CTRL, 0, "BOOT_CTRL");

  // the floor of 256 applies to bits 23:0 only
  for (uint16_t address : {reg::SLICE, reg::QUANTUM}) {
    const std::string name = address == reg::SLICE ? "SLICE" : "QUANTUM";
    for (uint32_t value : {255u, 256u, 257u}) {
      expect_write(bench, address, value, kOkay, name);
      expect_read(bench, address, std::max(value, 256u), name);
    }
    expect_write(bench, address, 0xFF0000FF, kOkay, name);
    expect_read(bench, address, 256, name + " after a write with bits 31:24 set");
    expect_write(bench, address, 0xA5012345, kOkay, name);
    expect_read(bench, address, 0x012345, name + " after a write with bits 31:24 set");
  }

  // BOOT_CTRL without START changes nothing
  expect_write(bench, reg::BOOT_CTRL, 0xFFFFFFFE, kOkay, "BOOT_CTRL");
  expect_read(bench, reg::BOOT_CTRL, 0, "BOOT_CTRL");
  expect_read(bench, reg::BOOT_STATUS, 0, "BOOT_STATUS after a BOOT_CTRL write without START");

  // address bits 1:0 are ignored
  expect_write(bench, reg::BOOT_LEN | 3, 0x0BADF00D, kOkay, "BOOT_LEN at byte 3");
  expect_read(bench, reg::BOOT_LEN | 1, 0x0BADF00D, "BOOT_LEN at byte 1");
  expect_read(bench, reg::ID | 2, reg::ID_VALUE, "ID at byte 2");
  expect_write(bench, reg::BOOT_LEN, 0x12345678, kOkay, "BOOT_LEN");

  // read-only registers keep their value and answer OKAY
  expect_write(bench, reg::ID, 0, kOkay, "ID");
  expect_read(bench, reg::ID, reg::ID_VALUE, "ID");
  expect_write(bench, reg::VERSION, 0, kOkay, "VERSION");
  expect_read(bench, reg::VERSION, reg::VERSION_VALUE, "VERSION");
  expect_write(bench, reg::BUILD, 0, kOkay, "BUILD");
  expect_read(bench, reg::BUILD, build_value(), "BUILD");
  expect_write(bench, reg::BOOT_STATUS, 0xFFFFFFFF, kOkay, "BOOT_STATUS");
  expect_read(bench, reg::BOOT_STATUS, 0, "BOOT_STATUS");
  expect_write(bench, reg::STATUS, 0xFFFFFFFE, kOkay, "STATUS");
  const uint32_t status = bench.read(reg::STATUS);
  if (status & ~reg::STATUS_SCRUBBING) fail("STATUS reads " + hex(status) + " after a write of ones");
  expect_write(bench, stats::lane_cycles(5), 0xFFFFFFFF, kOkay, "Q_LANE_CYCLES[5]");
  expect_read(bench, stats::lane_cycles(5), 0, "Q_LANE_CYCLES[5]");
  expect_write(bench, reg::STATS_BASE + 0x40, 0xFFFFFFFF, kOkay, "statistics hole");
  expect_read(bench, reg::STATS_BASE + 0x40, 0, "statistics hole");

  // partial strobes are refused
  uint8_t resp = 0;
  bench.write(reg::BOOT_LEN, 0x1, &resp, 0x3);
  expect(resp == kSlverr, "partial-strobe write not answered with SLVERR");
  expect_read(bench, reg::BOOT_LEN, 0x12345678, "BOOT_LEN after a partial write");
  for (uint8_t strobe : {0x0, 0x7, 0xE, 0x8}) {
    bench.write(reg::queue(63, reg::Q_WEIGHT), 0x000000FE, &resp, strobe);
    expect(resp == kSlverr, "write with strobes " + hex(strobe) + " not answered with SLVERR");
    expect_read(bench, reg::queue(63, reg::Q_WEIGHT), 1, "queue 63 WEIGHT after a partial write");
    bench.write(reg::SYS_RID, 0x00001234, &resp, strobe);
    expect(resp == kSlverr, "write with strobes " + hex(strobe) + " not answered with SLVERR");
    expect_read(bench, reg::SYS_RID, 0xFFFF, "SYS_RID after a partial write");
  }

  // queue registers on a spread of queues
  for (int round = 0; round < 12; round++) {
    const int q = round < 2 ? round * 63 : static_cast<int>(bench.rng.below(64));
    const std::string name = "queue " + std::to_string(q);
    auto address = [q](uint16_t offset) { return reg::queue(q, offset); };
    uint32_t value = static_cast<uint32_t>(bench.rng.next());

    expect_write(bench, address(reg::Q_RING_BASE_LO), value, kOkay, name + " RING_BASE_LO");
    expect_read(bench, address(reg::Q_RING_BASE_LO), value & ~0x3Fu, name + " RING_BASE_LO");
    expect_write(bench, address(reg::Q_RING_BASE_HI), ~value, kOkay, name + " RING_BASE_HI");
    expect_read(bench, address(reg::Q_RING_BASE_HI), ~value, name + " RING_BASE_HI");
    expect_write(bench, address(reg::Q_CPL_BASE_LO), value, kOkay, name + " CPL_BASE_LO");
    expect_read(bench, address(reg::Q_CPL_BASE_LO), value & ~0xFu, name + " CPL_BASE_LO");
    expect_write(bench, address(reg::Q_CPL_BASE_HI), value ^ 0x5555, kOkay, name + " CPL_BASE_HI");
    expect_read(bench, address(reg::Q_CPL_BASE_HI), value ^ 0x5555, name + " CPL_BASE_HI");

    // range checks look at the field only, and reserved bits are dropped
    const uint32_t noise = static_cast<uint32_t>(bench.rng.next());
    const uint32_t size = bench.rng.range(2, 12);
    expect_write(bench, address(reg::Q_RING_SIZE), size | (noise & ~0xFu), kOkay, name + " RING_SIZE");
    expect_write(bench, address(reg::Q_RING_SIZE), bench.rng.percent(50) ? 1 : 13, kSlverr, name + " RING_SIZE");
    expect_write(bench, address(reg::Q_RING_SIZE), (noise & ~0xFu) | bench.rng.range(13, 15), kSlverr,
                 name + " RING_SIZE");
    expect_read(bench, address(reg::Q_RING_SIZE), size, name + " RING_SIZE");
    expect_write(bench, address(reg::Q_CPL_SIZE), (14 - size) | (~noise & ~0xFu), kOkay, name + " CPL_SIZE");
    expect_write(bench, address(reg::Q_CPL_SIZE), bench.rng.percent(50) ? 0 : 1, kSlverr, name + " CPL_SIZE");
    expect_write(bench, address(reg::Q_CPL_SIZE), 13 | (noise & ~0xFu), kSlverr, name + " CPL_SIZE");
    expect_read(bench, address(reg::Q_CPL_SIZE), 14 - size, name + " CPL_SIZE");

    const uint32_t weight = bench.rng.range(1, 255);
    expect_write(bench, address(reg::Q_WEIGHT), weight | (noise & ~0xFFu), kOkay, name + " WEIGHT");
    expect_write(bench, address(reg::Q_WEIGHT), noise & ~0xFFu, kSlverr, name + " WEIGHT");
    expect_read(bench, address(reg::Q_WEIGHT), weight, name + " WEIGHT");
    const uint32_t quota = bench.rng.range(1, 16);
    expect_write(bench, address(reg::Q_QUOTA), quota | (noise & ~0x1Fu), kOkay, name + " QUOTA");
    expect_write(bench, address(reg::Q_QUOTA), bench.rng.percent(50) ? 0 : bench.rng.range(17, 31), kSlverr,
                 name + " QUOTA");
    expect_read(bench, address(reg::Q_QUOTA), quota, name + " QUOTA");

    const uint32_t tenant = (value & 0xFFFF0000u) | bench.rng.range(0, 254);
    expect_write(bench, address(reg::Q_TENANT), tenant | (noise & 0xFF00u), kOkay, name + " TENANT");
    expect_write(bench, address(reg::Q_TENANT), (~tenant & 0xFFFF0000u) | 0xFF, kSlverr, name + " TENANT");
    expect_read(bench, address(reg::Q_TENANT), tenant, name + " TENANT");

    const uint32_t tail = (noise >> 7) & 0xFFFF;
    expect_write(bench, address(reg::Q_TAIL), tail | 0xFFFF0000u, kOkay, name + " TAIL");
    expect_read(bench, address(reg::Q_TAIL), tail, name + " TAIL");
    expect_write(bench, address(reg::Q_CPL_HEAD), 0xFFFF1234, kOkay, name + " CPL_HEAD");
    expect_read(bench, address(reg::Q_CPL_HEAD), 0x1234, name + " CPL_HEAD");
    expect_write(bench, address(reg::Q_HEAD), 7, kOkay, name + " HEAD");
    expect_read(bench, address(reg::Q_HEAD), 0, name + " HEAD");
    expect_write(bench, address(reg::Q_CPL_TAIL), 7, kOkay, name + " CPL_TAIL");
    expect_read(bench, address(reg::Q_CPL_TAIL), 0, name + " CPL_TAIL");
    expect_write(bench, address(reg::Q_ERROR), 3, kOkay, name + " ERROR");
    expect_read(bench, address(reg::Q_ERROR), 0, name + " ERROR");

    // enabling clears the indices, and idle registers lock
    expect_write(bench, address(reg::Q_CTRL), 0xFFFFFFFF, kOkay, name + " CTRL");
    expect_read(bench, address(reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_IRQ_EN, name + " CTRL");
    for (uint16_t offset : {reg::Q_TAIL, reg::Q_HEAD, reg::Q_CPL_TAIL, reg::Q_CPL_HEAD, reg::Q_ERROR})
      expect_read(bench, address(offset), 0, name + " index or ERROR after enable");
    const RegisterValue idle[] = {
        {reg::Q_RING_BASE_LO, value & ~0x3Fu, "RING_BASE_LO"}, {reg::Q_RING_BASE_HI, ~value, "RING_BASE_HI"},
        {reg::Q_RING_SIZE, size, "RING_SIZE"},                 {reg::Q_CPL_BASE_LO, value & ~0xFu, "CPL_BASE_LO"},
        {reg::Q_CPL_BASE_HI, value ^ 0x5555, "CPL_BASE_HI"},   {reg::Q_CPL_SIZE, 14 - size, "CPL_SIZE"},
        {reg::Q_TENANT, tenant, "TENANT"},
    };
    for (const RegisterValue& entry : idle) {
      uint32_t other = ~entry.value;
      if (entry.offset == reg::Q_RING_SIZE || entry.offset == reg::Q_CPL_SIZE) other = entry.value == 2 ? 3 : 2;
      if (entry.offset == reg::Q_TENANT) other = (entry.value & 0xFF) == 5 ? 6 : 5;
      expect_write(bench, address(entry.offset), other, kSlverr, name + " " + entry.name + " while enabled");
      expect_read(bench, address(entry.offset), entry.value, name + " " + entry.name + " after a write while enabled");
    }

    // registers that stay writable while enabled
    expect_write(bench, address(reg::Q_WEIGHT), 256 - weight, kOkay, name + " WEIGHT while enabled");
    expect_read(bench, address(reg::Q_WEIGHT), 256 - weight, name + " WEIGHT");
    expect_write(bench, address(reg::Q_QUOTA), 17 - quota, kOkay, name + " QUOTA while enabled");
    expect_read(bench, address(reg::Q_QUOTA), 17 - quota, name + " QUOTA");
    expect_write(bench, address(reg::Q_CPL_HEAD), 3, kOkay, name + " CPL_HEAD while enabled");
    expect_read(bench, address(reg::Q_CPL_HEAD), 3, name + " CPL_HEAD");
    expect_write(bench, address(reg::Q_TAIL), 2, kOkay, name + " TAIL while enabled");
    expect_read(bench, address(reg::Q_TAIL), 2, name + " TAIL");
    expect_write(bench, address(reg::Q_IRQ_STATUS), 0xFFFFFFFF, kOkay, name + " IRQ_STATUS while enabled");
    expect_write(bench, address(reg::Q_CTRL), 0, kOkay, name + " CTRL");
    expect_read(bench, address(reg::Q_CTRL), 0, name + " CTRL after disable");
    expect_read(bench, address(reg::Q_IRQ_STATUS), 0, name + " IRQ_STATUS");
  }
  expect(bench.irq() == 0, "o_irq raised without a completion");
}

WDW_TEST(reg_unmapped_slverr) {
  bench.reset(8);
  const std::vector<uint16_t> mapped = {reg::ID, reg::VERSION, reg::BUILD, reg::CTRL, reg::STATUS,
                                        reg::BOOT_BASE_LO, reg::BOOT_BASE_HI, reg::BOOT_LEN, reg::BOOT_CTRL,
                                        reg::BOOT_STATUS, reg::SYS_RID, reg::SLICE, reg::QUANTUM,
                                        WDW_SPILL_BASE_LO, WDW_SPILL_BASE_HI, WDW_SPILL_CTRL, WDW_SPILL_STATUS};
  std::vector<uint16_t> addresses = {0x2000, 0x2003, 0xFFFC, 0x8000};
  for (uint16_t address = 0; address < reg::STATS_BASE; address += 4)
    if (std::find(mapped.begin(), mapped.end(), address) == mapped.end()) addresses.push_back(address);
  for (int i = 0; i < 24; i++) addresses.push_back(static_cast<uint16_t>(bench.rng.range(0x2000, 0xFFFF) & ~3u));
  for (uint16_t address : addresses) {
    uint8_t resp = 0;
    uint32_t data = bench.read(address, &resp);
    if (resp != kSlverr || data != 0)
      fail("read of unmapped " + hex(address) + " answered " + std::to_string(resp) + " data " + hex(data));
    expect_write(bench, address, 0xFFFFFFFF, kSlverr, "unmapped " + hex(address));
  }
  expect_read(bench, reg::ID, reg::ID_VALUE, "ID after unmapped accesses");
  expect_read(bench, reg::CTRL, 0, "CTRL after unmapped writes");
}

WDW_TEST(reg_queue_decode) {
  bench.reset(8);

  // each value carries its queue number, so an alias between queues shows
  struct Field {
    uint16_t offset;
    uint32_t mask;
    int shift;
  };
  const Field fields[] = {
      {reg::Q_RING_BASE_LO, 0xFFFFFFC0, 8}, {reg::Q_RING_BASE_HI, 0xFFFFFFFF, 0}, {reg::Q_CPL_BASE_LO, 0xFFFFFFF0, 8},
      {reg::Q_CPL_BASE_HI, 0xFFFFFFFF, 24},  {reg::Q_TAIL, 0xFFFF, 0},            {reg::Q_CPL_HEAD, 0xFFFF, 8},
  };
  uint32_t expected[64][8];
  for (int q = 63; q >= 0; q--) {
    const std::string name = "queue " + std::to_string(q);
    int column = 0;
    for (const Field& field : fields) {
      const uint32_t value = (static_cast<uint32_t>(bench.rng.next()) & ~(0xFFu << field.shift)) | (q << field.shift);
      expect_write(bench, reg::queue(q, field.offset), value, kOkay, name);
      expected[q][column++] = value & field.mask;
    }
    const uint32_t tenant = (static_cast<uint32_t>(bench.rng.next()) & 0xFFFF0000u) | (100 + q);
    expect_write(bench, reg::queue(q, reg::Q_TENANT), tenant, kOkay, name + " TENANT");
    expected[q][column++] = tenant;
    expect_write(bench, reg::queue(q, reg::Q_WEIGHT), q + 1, kOkay, name + " WEIGHT");
    expected[q][column] = q + 1;
  }
  for (int q = 0; q < 64; q++) {
    const std::string name = "queue " + std::to_string(q);
    int column = 0;
    for (const Field& field : fields) expect_read(bench, reg::queue(q, field.offset), expected[q][column++], name);
    expect_read(bench, reg::queue(q, reg::Q_TENANT), expected[q][column++], name + " TENANT");
    expect_read(bench, reg::queue(q, reg::Q_WEIGHT), expected[q][column], name + " WEIGHT");
    for (uint16_t offset : {reg::Q_HEAD, reg::Q_CPL_TAIL, reg::Q_CTRL, reg::Q_ERROR})
      expect_read(bench, reg::queue(q, offset), 0, name + " read-only register");
  }
  bench.check_protocol();
}

WDW_TEST(reg_boot_scrub) {
  bench.reset(8);

  // CLEARING is read-only, so a write of it without CLEAR starts no clear
  bench.wait_until([&] { return !(bench.read(stats::CTRL) & stats::CTRL_CLEARING); }, stats::CLEAR_CYCLES + 40,
                   "CLEARING to fall after reset");
  expect_write(bench, stats::CTRL, ~stats::CTRL_CLEAR, kOkay, "STATS_CTRL");
  expect_read(bench, stats::CTRL, 0, "STATS_CTRL after a write without CLEAR");

  // START during the scrub sets BUSY, and the load keeps the length it was started with
  expect(bench.read(reg::STATUS) == reg::STATUS_SCRUBBING, "the scrub ended before START could be written in it");
  start_short_load(bench);
  expect_read(bench, reg::BOOT_STATUS, reg::BOOT_BUSY, "BOOT_STATUS after START during the scrub");
  bench.write(reg::SYS_RID, 0x0DEF);
  bench.write(reg::BOOT_BASE_LO, 0x50000000);
  bench.write(reg::BOOT_LEN, reg::BOOT_TABLE_BYTES);
  expect(bench.read(reg::STATUS) == reg::STATUS_SCRUBBING, "the scrub ended before the boot registers were written");
  bench.wait_until(
      [&] { return !(bench.read(reg::BOOT_STATUS) & reg::BOOT_BUSY) || !bench.axi.log.empty(); }, 16384 + 200,
      "the load to end after the scrub");
  expect_len_error(bench);
  bench.check_protocol();
}

WDW_TEST(reg_boot_capture) {
  bench.reset(8);
  bench.wait_until([&] { return !(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING); }, 16384 + 200,
                   "the scrub to end within 16,384 cycles");

  // a short BOOT_LEN ends the load at once
  start_short_load(bench);
  bench.tick(20);
  expect_len_error(bench);

  // read-only registers with bits set
  expect_write(bench, reg::BOOT_STATUS, 0, kOkay, "BOOT_STATUS");
  expect_read(bench, reg::BOOT_STATUS, reg::BOOT_LEN_ERROR, "BOOT_STATUS after a write of 0");
  expect_write(bench, reg::STATUS, 0, kOkay, "STATUS");
  expect_read(bench, reg::STATUS, reg::STATUS_BOOT_ERROR, "STATUS after a write of 0");

  // a new START clears the errors and captures base and requester, and START while BUSY is ignored
  bench.memory.write(kBootBase, boot_table_bytes());
  bench.axi.timing.min_latency = 200;
  bench.axi.timing.max_latency = 200;
  bench.write(reg::BOOT_LEN, reg::BOOT_TABLE_BYTES);
  expect_write(bench, reg::BOOT_CTRL, 1, kOkay, "BOOT_CTRL.START after LEN_ERROR");
  expect_read(bench, reg::BOOT_STATUS, reg::BOOT_BUSY, "BOOT_STATUS after START");
  expect_read(bench, reg::STATUS, 0, "STATUS after START");
  bench.write(reg::SYS_RID, 0x0DEF);
  bench.write(reg::BOOT_BASE_LO, 0x50000000);
  bench.write(reg::BOOT_LEN, 16);
  expect_write(bench, reg::BOOT_CTRL, 1, kOkay, "BOOT_CTRL.START while BUSY");
  bench.wait_until([&] { return bench.axi.log.size() >= 6; }, 3000, "six boot-table reads");
  for (const Transfer& transfer : bench.axi.log) {
    expect(!transfer.write, "a write during the boot-table load");
    const bool inside = transfer.address >= kBootBase && transfer.address < kBootBase + reg::BOOT_TABLE_BYTES;
    if (!inside || transfer.user != kBootRequester)
      fail("boot-table read of " + hex(transfer.address) + " with AxUSER " + hex(transfer.user) +
           ", expected the captured base " + hex(kBootBase) + " and SYS_RID " + hex(kBootRequester));
  }
  expect_read(bench, reg::BOOT_STATUS, reg::BOOT_BUSY, "BOOT_STATUS during the load");
  bench.check_protocol();
}

WDW_TEST(reg_queue_effects) {
  World world(bench);
  world.start(false);
  constexpr int q = 63;
  auto address = [](uint16_t offset) { return reg::queue(q, offset); };
  auto queue_reads = [&](uint64_t low, uint64_t high) {
    size_t count = 0;
    for (const Transfer& transfer : bench.axi.log)
      if (!transfer.write && transfer.address >= low && transfer.address < high) count++;
    return count;
  };

  // no descriptor read while CTRL.ENABLE is 0
  world.host.enable_engine(false);
  const QueueConfig config = world.queue(q, 9, 16, 2);
  const uint64_t ring_end = config.ring_base + (64u << config.ring_log2);
  world.submit(q, world.key_delete(0));
  bench.tick(400);
  expect(queue_reads(config.ring_base, ring_end) == 0, "descriptor read while CTRL.ENABLE is 0");
  expect_read(bench, address(reg::Q_CTRL), reg::QCTRL_ENABLE, "queue 63 CTRL while CTRL.ENABLE is 0");
  world.host.enable_engine(true);
  expect_status(world.finish(q, 20000), ST_NOT_READY);

  // read-only registers and counters hold a nonzero value against writes
  const uint16_t jobs_error = stats::jobs_error(q);
  expect_read(bench, address(reg::Q_HEAD), 1, "queue 63 HEAD after one record");
  expect_read(bench, address(reg::Q_CPL_TAIL), 1, "queue 63 CPL_TAIL after one record");
  expect_read(bench, jobs_error, 1, "Q_JOBS_ERROR[63] after one record");
  expect_read(bench, jobs_error + 4, 0, "Q_JOBS_ERROR[63] HI");
  for (uint16_t offset : {reg::Q_HEAD, reg::Q_CPL_TAIL}) {
    expect_write(bench, address(offset), 0, kOkay, "queue 63 read-only register");
    expect_read(bench, address(offset), 1, "queue 63 HEAD or CPL_TAIL after a write of 0");
  }
  expect_write(bench, jobs_error, 0, kOkay, "Q_JOBS_ERROR[63]");
  expect_read(bench, jobs_error, 1, "Q_JOBS_ERROR[63] after a write of 0");

  // write-1-to-clear and the interrupt level on o_irq[63]
  expect_read(bench, address(reg::Q_IRQ_STATUS), reg::QIRQ_CPL, "queue 63 IRQ_STATUS after a record");
  expect(bench.irq() == 0, "o_irq raised with IRQ_EN clear");
  expect_write(bench, address(reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_IRQ_EN, kOkay, "queue 63 CTRL");
  bench.tick(4);
  expect(bench.irq() == 1ull << 63, "o_irq reads " + hex(bench.irq()) + " with queue 63 IRQ_EN and CPL set");
  for (uint32_t value : {0u, ~reg::QIRQ_CPL}) {
    expect_write(bench, address(reg::Q_IRQ_STATUS), value, kOkay, "queue 63 IRQ_STATUS");
    expect_read(bench, address(reg::Q_IRQ_STATUS), reg::QIRQ_CPL, "IRQ_STATUS after a write of " + hex(value));
  }
  expect_write(bench, address(reg::Q_IRQ_STATUS), reg::QIRQ_CPL, kOkay, "queue 63 IRQ_STATUS");
  expect_read(bench, address(reg::Q_IRQ_STATUS), 0, "IRQ_STATUS after a write of CPL");
  bench.tick(4);
  expect(bench.irq() == 0, "o_irq[63] stays high after IRQ_STATUS was cleared");

  // a descriptor read in flight keeps the queue busy after ENABLE falls
  const MemoryTiming timing = bench.axi.timing;
  bench.axi.timing.min_latency = 1500;
  bench.axi.timing.max_latency = 1500;
  const uint64_t second = config.ring_base + 64;
  world.submit(q, world.key_delete(0));
  bench.wait_until([&] { return queue_reads(second, second + 64) > 0; }, 1000, "the second descriptor read");
  expect_write(bench, address(reg::Q_CTRL), reg::QCTRL_ENABLE, kOkay, "queue 63 CTRL while enabled and busy");
  expect_read(bench, address(reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_BUSY, "queue 63 CTRL while busy");
  expect_write(bench, address(reg::Q_QUOTA), 5, kOkay, "queue 63 QUOTA while busy");
  expect_read(bench, address(reg::Q_QUOTA), 5, "queue 63 QUOTA");
  expect_write(bench, address(reg::Q_CTRL), 0, kOkay, "queue 63 CTRL");
  expect_read(bench, address(reg::Q_CTRL), reg::QCTRL_BUSY, "queue 63 CTRL with a descriptor read in flight");
  expect_write(bench, address(reg::Q_RING_SIZE), 3, kSlverr, "queue 63 RING_SIZE while busy");
  expect_read(bench, address(reg::Q_RING_SIZE), 2, "queue 63 RING_SIZE after a write while busy");
  expect_write(bench, address(reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_IRQ_EN, kSlverr, "ENABLE while busy");
  expect_read(bench, address(reg::Q_CTRL), reg::QCTRL_BUSY, "queue 63 CTRL after ENABLE was refused");
  bench.wait_until([&] { return !(bench.read(address(reg::Q_CTRL)) & reg::QCTRL_BUSY); }, 3000, "queue 63 to go idle");
  bench.axi.timing = timing;
  expect_read(bench, address(reg::Q_HEAD), 1, "queue 63 HEAD after the head buffer was discarded");

  // enabling zeroes the indices and leaves the counters alone
  expect_write(bench, address(reg::Q_TAIL), 0x0123, kOkay, "queue 63 TAIL while disabled");
  expect_read(bench, address(reg::Q_TAIL), 0x0123, "queue 63 TAIL");
  expect_write(bench, address(reg::Q_CTRL), reg::QCTRL_ENABLE, kOkay, "queue 63 CTRL");
  for (uint16_t offset : {reg::Q_TAIL, reg::Q_HEAD, reg::Q_CPL_TAIL, reg::Q_CPL_HEAD})
    expect_read(bench, address(offset), 0, "queue 63 index after enable");
  expect_read(bench, jobs_error, 1, "Q_JOBS_ERROR[63] after enable");

  // a failed descriptor read sets ERROR, which only enabling clears
  const QueueConfig faulty = world.queue(q, 9, 16, 2);
  bench.axi.faults.push_back(FaultRange{faulty.ring_base, faulty.ring_base + 64, kRespSlverr, true, false});
  world.submit(q, world.key_delete(0));
  bench.wait_until([&] { return bench.read(address(reg::Q_ERROR)) != 0; }, 2000, "queue 63 ERROR after a failed read");
  expect_read(bench, address(reg::Q_ERROR), reg::QERR_FETCH, "queue 63 ERROR");
  expect_read(bench, address(reg::Q_IRQ_STATUS), reg::QIRQ_ERROR, "queue 63 IRQ_STATUS after a failed read");
  expect_write(bench, address(reg::Q_ERROR), 0, kOkay, "queue 63 ERROR");
  expect_read(bench, address(reg::Q_ERROR), reg::QERR_FETCH, "queue 63 ERROR after a write of 0");
  expect_write(bench, address(reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_IRQ_EN, kOkay, "queue 63 CTRL");
  bench.tick(4);
  expect(bench.irq() == 1ull << 63, "o_irq reads " + hex(bench.irq()) + " with queue 63 IRQ_EN and ERROR set");
  expect_write(bench, address(reg::Q_IRQ_STATUS), reg::QIRQ_ERROR, kOkay, "queue 63 IRQ_STATUS");
  expect_read(bench, address(reg::Q_IRQ_STATUS), 0, "queue 63 IRQ_STATUS after a write of ERROR");
  bench.tick(4);
  expect(bench.irq() == 0, "o_irq[63] stays high after IRQ_STATUS.ERROR was cleared");
  expect_read(bench, address(reg::Q_HEAD), 0, "queue 63 HEAD after a failed read");
  size_t failed_reads = 0;
  for (const Transfer& transfer : bench.axi.log) failed_reads += !transfer.write && transfer.resp != kRespOkay;
  expect_read(bench, stats::DMA_ERRORS, static_cast<uint32_t>(failed_reads), "DMA_ERRORS");
  expect_write(bench, address(reg::Q_CTRL), 0, kOkay, "queue 63 CTRL");
  bench.wait_until([&] { return !(bench.read(address(reg::Q_CTRL)) & reg::QCTRL_BUSY); }, 2000, "queue 63 to go idle");
  expect_write(bench, address(reg::Q_CTRL), reg::QCTRL_ENABLE, kOkay, "queue 63 CTRL");
  expect_read(bench, address(reg::Q_ERROR), 0, "queue 63 ERROR after enable");

  // CLEAR zeroes the counters
  expect_write(bench, stats::CTRL, stats::CTRL_CLEAR, kOkay, "STATS_CTRL");
  bench.wait_until([&] { return !(bench.read(stats::CTRL) & stats::CTRL_CLEARING); }, stats::CLEAR_CYCLES + 40,
                   "CLEARING to fall within 256 cycles of CLEAR");
  expect_read(bench, jobs_error, 0, "Q_JOBS_ERROR[63] after a clear");
  expect_read(bench, stats::DMA_ERRORS, 0, "DMA_ERRORS after a clear");
  world.finish_test();
}

WDW_TEST(axil_backpressure) {
  bench.lite.timing.max_valid_delay = 12;
  bench.lite.timing.ready_percent = 15;
  bench.reset(8);

  uint32_t weights[64];
  for (int q = 0; q < 64; q++) weights[q] = 1;
  for (int i = 0; i < 300; i++) {
    const int q = static_cast<int>(bench.rng.below(64));
    const int other = (q + 1 + static_cast<int>(bench.rng.below(63))) % 64;
    const uint32_t value = bench.rng.range(1, 255);

    // a write and a read of another queue outstanding together
    bench.lite.start_write(reg::queue(q, reg::Q_WEIGHT), value, 0xF);
    bench.lite.start_read(reg::queue(other, reg::Q_WEIGHT));
    uint8_t resp = 0;
    uint32_t seen = bench.finish_read(&resp);
    expect(resp == kOkay && bench.lite.write_resp == kOkay, "error response under backpressure");
    weights[q] = value;
    if (seen != weights[other])
      fail("WEIGHT of queue " + std::to_string(other) + " reads " + hex(seen) + ", expected " + hex(weights[other]));
  }
  for (int q = 0; q < 64; q++) expect_read(bench, reg::queue(q, reg::Q_WEIGHT), weights[q], "WEIGHT");
}

namespace {

uint16_t spill_counter(int kind, int q) {
  if (kind == 0) return static_cast<uint16_t>(WDW_STATS_SPILL(q) + WDW_STATS_Q_SPILLS);
  if (kind == 1) return static_cast<uint16_t>(WDW_STATS_SPILL(q) + WDW_STATS_Q_RESTORES);
  return static_cast<uint16_t>(WDW_STATS_QUEUE(q) + WDW_STATS_Q_RESTORE_FAILS);
}

const char* const kSpillCounterNames[] = {"Q_SPILLS", "Q_RESTORES", "Q_RESTORE_FAILS"};

}  // namespace

WDW_TEST(spill_reg_reset_values) {
  static_assert(WDW_SPILL_BASE_LO == 0x050 && WDW_SPILL_BASE_HI == 0x054 && WDW_SPILL_CTRL == 0x058 &&
                WDW_SPILL_STATUS == 0x05C && WDW_SPILL_CTRL_RESET == 0x00080100u);
  static_assert(WDW_STATS_QUEUE(63) + WDW_STATS_Q_RESTORE_FAILS == 0x418 + 63 * 0x20 &&
                WDW_STATS_SPILL(63) + WDW_STATS_Q_SPILLS == 0xC00 + 63 * 0x10 &&
                WDW_STATS_SPILL(63) + WDW_STATS_Q_RESTORES == 0xC08 + 63 * 0x10);
  bench.reset(8);
  expect(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING, "the scrub ended before the spill registers were read");
  expect_read(bench, WDW_SPILL_BASE_LO, 0, "SPILL_BASE_LO");
  expect_read(bench, WDW_SPILL_BASE_HI, 0, "SPILL_BASE_HI");
  expect_read(bench, WDW_SPILL_CTRL, WDW_SPILL_CTRL_RESET, "SPILL_CTRL");
  expect_read(bench, WDW_SPILL_STATUS, 0, "SPILL_STATUS during the scrub");

  // every spill counter is 0 once the clear of reset is over, and a write leaves it so
  bench.wait_until([&] { return !(bench.read(stats::CTRL) & stats::CTRL_CLEARING); }, stats::CLEAR_CYCLES + 40,
                   "CLEARING to fall after reset");
  for (int q = 0; q < 64; q++) {
    for (int kind = 0; kind < 3; kind++) {
      const std::string name = std::string(kSpillCounterNames[kind]) + "[" + std::to_string(q) + "]";
      expect_read(bench, spill_counter(kind, q), 0, name);
      expect_read(bench, spill_counter(kind, q) + WDW_STATS_HI, 0, name + " HI");
    }
  }
  for (int q : {0, 37, 63}) {
    for (int kind = 0; kind < 3; kind++) {
      const std::string name = std::string(kSpillCounterNames[kind]) + "[" + std::to_string(q) + "]";
      expect_write(bench, spill_counter(kind, q), 0xFFFFFFFF, kOkay, name);
      expect_write(bench, spill_counter(kind, q) + WDW_STATS_HI, 0xFFFFFFFF, kOkay, name + " HI");
      expect_read(bench, spill_counter(kind, q), 0, name + " after a write");
    }
  }
  bench.check_protocol();
}

WDW_TEST(spill_reg_slverr) {
  bench.reset(8);

  // idle: the area and the record count take their writes, reserved bits read 0
  expect_write(bench, WDW_SPILL_BASE_LO, 0xFFFFFFFF, kOkay, "SPILL_BASE_LO while idle");
  expect_read(bench, WDW_SPILL_BASE_LO, WDW_SPILL_BASE_LO_MASK, "SPILL_BASE_LO");
  expect_write(bench, WDW_SPILL_BASE_LO, 0x40060000, kOkay, "SPILL_BASE_LO while idle");
  expect_write(bench, WDW_SPILL_BASE_HI, 0x00000123, kOkay, "SPILL_BASE_HI while idle");
  expect_read(bench, WDW_SPILL_BASE_HI, 0x00000123, "SPILL_BASE_HI");
  expect_write(bench, WDW_SPILL_CTRL, 0xFFF2F3FE, kOkay, "SPILL_CTRL with reserved bits while idle");
  expect_read(bench, WDW_SPILL_CTRL, 0x00020300, "SPILL_CTRL");

  // out of range fields are refused whole
  for (uint32_t value : {0x00020001u, 0x00000301u, 0x00090301u, 0x000F0F01u}) {
    expect_write(bench, WDW_SPILL_CTRL, value, kSlverr, "SPILL_CTRL " + hex(value));
    expect_read(bench, WDW_SPILL_CTRL, 0x00020300, "SPILL_CTRL after a refused write");
  }

  // ENABLE = 1 together with a new RECORDS is accepted while idle
  expect_write(bench, WDW_SPILL_CTRL, 0x00040201, kOkay, "SPILL_CTRL enable with new RECORDS");
  expect_read(bench, WDW_SPILL_CTRL, 0x00040201, "SPILL_CTRL");

  // enabled: the area and the record count are refused, SPILL_HOLD and ENABLE are not
  expect_write(bench, WDW_SPILL_BASE_LO, 0x00020000, kSlverr, "SPILL_BASE_LO while enabled");
  expect_write(bench, WDW_SPILL_BASE_HI, 0, kSlverr, "SPILL_BASE_HI while enabled");
  expect_write(bench, WDW_SPILL_CTRL, 0x00080201, kSlverr, "SPILL_CTRL RECORDS while enabled");
  expect_write(bench, WDW_SPILL_CTRL, 0x00030100, kSlverr, "SPILL_CTRL RECORDS with ENABLE 0 while enabled");
  expect_read(bench, WDW_SPILL_BASE_LO, 0x40060000, "SPILL_BASE_LO after a refused write");
  expect_read(bench, WDW_SPILL_BASE_HI, 0x00000123, "SPILL_BASE_HI after a refused write");
  expect_read(bench, WDW_SPILL_CTRL, 0x00040201, "SPILL_CTRL after a refused write");
  expect_write(bench, WDW_SPILL_CTRL, 0x00040F01, kOkay, "SPILL_HOLD while enabled");
  expect_write(bench, WDW_SPILL_CTRL, 0x00090001, kSlverr, "SPILL_CTRL out of range while enabled");
  expect_read(bench, WDW_SPILL_CTRL, 0x00040F01, "SPILL_CTRL");
  expect_write(bench, WDW_SPILL_CTRL, 0x00040F00, kOkay, "ENABLE 0");
  expect_read(bench, WDW_SPILL_STATUS, 0, "SPILL_STATUS with no spill");

  // idle again once ENABLE is 0 with no record in use
  expect_write(bench, WDW_SPILL_BASE_HI, 0xFFFFFFFF, kOkay, "SPILL_BASE_HI after ENABLE 0");
  expect_write(bench, WDW_SPILL_CTRL, 0x00080100, kOkay, "SPILL_CTRL RECORDS after ENABLE 0");
  expect_read(bench, WDW_SPILL_BASE_HI, 0xFFFFFFFF, "SPILL_BASE_HI");
  expect_read(bench, WDW_SPILL_CTRL, WDW_SPILL_CTRL_RESET, "SPILL_CTRL");

  // partial strobes are refused on every spill register
  for (uint16_t address : {WDW_SPILL_BASE_LO, WDW_SPILL_BASE_HI, WDW_SPILL_CTRL, WDW_SPILL_STATUS}) {
    uint8_t resp = 0;
    bench.write(address, 0x00010201, &resp, 0x7);
    expect(resp == kSlverr, "partial-strobe write to " + hex(address) + " not answered with SLVERR");
  }
  expect_read(bench, WDW_SPILL_BASE_LO, 0x40060000, "SPILL_BASE_LO after a partial write");
  expect_read(bench, WDW_SPILL_CTRL, WDW_SPILL_CTRL_RESET, "SPILL_CTRL after a partial write");
  bench.check_protocol();
}

WDW_TEST(spill_status_w1c) {
  bench.reset(8);

  // writes of ones change no bit, read-only KEY_READY and IN_USE included
  expect_write(bench, WDW_SPILL_STATUS, 0xFFFFFFFF, kOkay, "SPILL_STATUS during the scrub");
  expect_read(bench, WDW_SPILL_STATUS, 0, "SPILL_STATUS during the scrub");
  bench.wait_until([&] { return !(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING); }, 16384 + 200,
                   "the scrub to end within 16,384 cycles");
  const uint32_t after_scrub = bench.read(WDW_SPILL_STATUS);
  expect(!(after_scrub & ~WDW_SPILL_STATUS_KEY_READY), "SPILL_STATUS reads " + hex(after_scrub) + " with no spill");
  expect_write(bench, WDW_SPILL_STATUS, 0xFFFFFFFF, kOkay, "SPILL_STATUS after the scrub");
  const uint32_t written = bench.read(WDW_SPILL_STATUS);
  expect(!(written & ~WDW_SPILL_STATUS_KEY_READY), "SPILL_STATUS reads " + hex(written) + " after a write of ones");

  // the spill key is drawn from the first entropy words after the scrub
  bench.wait_until([&] { return bench.read(WDW_SPILL_STATUS) & WDW_SPILL_STATUS_KEY_READY; }, 2000,
                   "SPILL_STATUS.KEY_READY after the scrub");
  for (uint32_t value : {0xFFFFFFFFu, WDW_SPILL_STATUS_WRITE_ERROR | WDW_SPILL_STATUS_INTEGRITY, 0u,
                         WDW_SPILL_STATUS_KEY_READY | WDW_SPILL_STATUS_IN_USE_MASK}) {
    expect_write(bench, WDW_SPILL_STATUS, value, kOkay, "SPILL_STATUS " + hex(value));
    expect_read(bench, WDW_SPILL_STATUS, WDW_SPILL_STATUS_KEY_READY, "SPILL_STATUS after a write of " + hex(value));
  }
  bench.check_protocol();
}

}  // namespace wdw
