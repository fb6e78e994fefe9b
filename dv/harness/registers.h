#pragma once

#include <cstdint>

namespace wdw::reg {

constexpr uint16_t ID = 0x000;
constexpr uint16_t VERSION = 0x004;
constexpr uint16_t BUILD = 0x008;
constexpr uint16_t CTRL = 0x00C;
constexpr uint16_t STATUS = 0x010;
constexpr uint16_t BOOT_BASE_LO = 0x020;
constexpr uint16_t BOOT_BASE_HI = 0x024;
constexpr uint16_t BOOT_LEN = 0x028;
constexpr uint16_t BOOT_CTRL = 0x02C;
constexpr uint16_t BOOT_STATUS = 0x030;
constexpr uint16_t SYS_RID = 0x034;
constexpr uint16_t SLICE = 0x040;
constexpr uint16_t QUANTUM = 0x044;
constexpr uint16_t STATS_BASE = 0x100;

constexpr uint16_t QUEUE_BASE = 0x1000;
constexpr uint16_t QUEUE_STRIDE = 0x40;
constexpr uint16_t Q_RING_BASE_LO = 0x00;
constexpr uint16_t Q_RING_BASE_HI = 0x04;
constexpr uint16_t Q_RING_SIZE = 0x08;
constexpr uint16_t Q_TAIL = 0x0C;
constexpr uint16_t Q_HEAD = 0x10;
constexpr uint16_t Q_CPL_BASE_LO = 0x14;
constexpr uint16_t Q_CPL_BASE_HI = 0x18;
constexpr uint16_t Q_CPL_SIZE = 0x1C;
constexpr uint16_t Q_CPL_TAIL = 0x20;
constexpr uint16_t Q_CPL_HEAD = 0x24;
constexpr uint16_t Q_WEIGHT = 0x28;
constexpr uint16_t Q_QUOTA = 0x2C;
constexpr uint16_t Q_TENANT = 0x30;
constexpr uint16_t Q_CTRL = 0x34;
constexpr uint16_t Q_IRQ_STATUS = 0x38;
constexpr uint16_t Q_ERROR = 0x3C;

constexpr uint16_t queue(int index, uint16_t offset) {
  return static_cast<uint16_t>(QUEUE_BASE + index * QUEUE_STRIDE + offset);
}

constexpr uint32_t ID_VALUE = 0x5744504B;
constexpr uint32_t VERSION_VALUE = 0x00010000;

constexpr uint32_t STATUS_SCRUBBING = 1u << 0;
constexpr uint32_t STATUS_BOOT_LOADED = 1u << 1;
constexpr uint32_t STATUS_SYSKEYS_READY = 1u << 2;
constexpr uint32_t STATUS_READY = 1u << 3;
constexpr uint32_t STATUS_BOOT_ERROR = 1u << 4;
constexpr uint32_t STATUS_SYSKEY_ERROR = 1u << 5;

constexpr uint32_t BOOT_BUSY = 1u << 0;
constexpr uint32_t BOOT_DONE = 1u << 1;
constexpr uint32_t BOOT_DMA_ERROR = 1u << 2;
constexpr uint32_t BOOT_LEN_ERROR = 1u << 3;
constexpr uint32_t BOOT_PARAM_ERROR = 1u << 4;

constexpr uint32_t QCTRL_ENABLE = 1u << 0;
constexpr uint32_t QCTRL_ABORT = 1u << 1;
constexpr uint32_t QCTRL_IRQ_EN = 1u << 2;
constexpr uint32_t QCTRL_BUSY = 1u << 3;
constexpr uint32_t QIRQ_CPL = 1u << 0;
constexpr uint32_t QIRQ_ERROR = 1u << 1;
constexpr uint32_t QERR_CPL_WRITE = 1u << 0;
constexpr uint32_t QERR_FETCH = 1u << 1;

constexpr uint32_t BOOT_TABLE_BYTES = 280048;

}  // namespace wdw::reg
