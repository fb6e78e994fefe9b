#ifndef WDW_REGS_H
#define WDW_REGS_H

#include <stdint.h>

/* global registers */
#define WDW_ID                  0x0000u
#define WDW_VERSION             0x0004u
#define WDW_BUILD               0x0008u
#define WDW_CTRL                0x000Cu
#define WDW_STATUS              0x0010u
#define WDW_BOOT_BASE_LO        0x0020u
#define WDW_BOOT_BASE_HI        0x0024u
#define WDW_BOOT_LEN            0x0028u
#define WDW_BOOT_CTRL           0x002Cu
#define WDW_BOOT_STATUS         0x0030u
#define WDW_SYS_RID             0x0034u
#define WDW_SLICE               0x0040u
#define WDW_QUANTUM             0x0044u
#define WDW_SPILL_BASE_LO       0x0050u
#define WDW_SPILL_BASE_HI       0x0054u
#define WDW_SPILL_CTRL          0x0058u
#define WDW_SPILL_STATUS        0x005Cu
#define WDW_STATS_BASE          0x0100u
#define WDW_STATS_END           0x0FFFu

/* statistics: 48-bit counters, LO word at the offset, HI word (bits 47:32) at offset + 4 */
#define WDW_STATS_CTRL          0x0100u
#define WDW_STATS_CTRL_CLEAR    (1u << 0)
#define WDW_STATS_CTRL_CLEARING (1u << 1)
#define WDW_STATS_SEG_BUSY(s)   (0x0200u + (uint32_t)(s) * 8u)
#define WDW_STATS_SWAPS         0x0220u
#define WDW_STATS_DMA_ERRORS    0x0228u
#define WDW_STATS_QUEUE(q)      (0x0400u + (uint32_t)(q) * 0x20u)
#define WDW_STATS_Q_LANE_CYCLES 0x00u
#define WDW_STATS_Q_JOBS_OK     0x08u
#define WDW_STATS_Q_JOBS_ERROR  0x10u
#define WDW_STATS_Q_RESTORE_FAILS 0x18u
#define WDW_STATS_SPILL(q)      (0x0C00u + (uint32_t)(q) * 0x10u)
#define WDW_STATS_Q_SPILLS      0x00u
#define WDW_STATS_Q_RESTORES    0x08u
#define WDW_STATS_HI            4u
#define WDW_STATS_HI_MASK       0x0000FFFFu

#define WDW_ID_VALUE            0x5744504Bu
#define WDW_VERSION_VALUE       0x00010000u

#define WDW_BUILD_HAS_4096      (1u << 0)
#define WDW_BUILD_HAS_X25519    (1u << 1)
#define WDW_BUILD_QUEUES_MINUS_ONE_SHIFT 8
#define WDW_BUILD_QUEUES_MINUS_ONE_MASK  (0xFFu << WDW_BUILD_QUEUES_MINUS_ONE_SHIFT)
#define WDW_BUILD_RESET         0x00003F03u

#define WDW_CTRL_ENABLE         (1u << 0)

#define WDW_STATUS_SCRUBBING     (1u << 0)
#define WDW_STATUS_BOOT_LOADED   (1u << 1)
#define WDW_STATUS_SYSKEYS_READY (1u << 2)
#define WDW_STATUS_READY         (1u << 3)
#define WDW_STATUS_BOOT_ERROR    (1u << 4)
#define WDW_STATUS_SYSKEY_ERROR  (1u << 5)
#define WDW_STATUS_RESET         WDW_STATUS_SCRUBBING

#define WDW_BOOT_BASE_LO_MASK   0xFFFFFFF0u
#define WDW_BOOT_CTRL_START     (1u << 0)

#define WDW_BOOT_STATUS_BUSY        (1u << 0)
#define WDW_BOOT_STATUS_DONE        (1u << 1)
#define WDW_BOOT_STATUS_DMA_ERROR   (1u << 2)
#define WDW_BOOT_STATUS_LEN_ERROR   (1u << 3)
#define WDW_BOOT_STATUS_PARAM_ERROR (1u << 4)

#define WDW_SYS_RID_MASK        0x0000FFFFu

#define WDW_SLICE_MASK          0x00FFFFFFu
#define WDW_SLICE_MIN           256u
#define WDW_SLICE_RESET         4096u
#define WDW_QUANTUM_MASK        0x00FFFFFFu
#define WDW_QUANTUM_MIN         256u
#define WDW_QUANTUM_RESET       65536u

/* context spill */
#define WDW_SPILL_BASE_LO_MASK  0xFFFE0000u
#define WDW_SPILL_CTRL_ENABLE   (1u << 0)
#define WDW_SPILL_CTRL_HOLD_SHIFT 8
#define WDW_SPILL_CTRL_HOLD_MASK  (0xFu << WDW_SPILL_CTRL_HOLD_SHIFT)
#define WDW_SPILL_HOLD_MIN      1u
#define WDW_SPILL_HOLD_MAX      15u
#define WDW_SPILL_HOLD_RESET    1u
#define WDW_SPILL_CTRL_RECORDS_SHIFT 16
#define WDW_SPILL_CTRL_RECORDS_MASK  (0xFu << WDW_SPILL_CTRL_RECORDS_SHIFT)
#define WDW_SPILL_RECORDS_MIN   1u
#define WDW_SPILL_RECORDS_MAX   8u
#define WDW_SPILL_RECORDS_RESET 8u
#define WDW_SPILL_CTRL_RESET    0x00080100u

#define WDW_SPILL_STATUS_KEY_READY   (1u << 0)
#define WDW_SPILL_STATUS_WRITE_ERROR (1u << 1)
#define WDW_SPILL_STATUS_INTEGRITY   (1u << 2)
#define WDW_SPILL_STATUS_IN_USE_SHIFT 8
#define WDW_SPILL_STATUS_IN_USE_MASK  (0xFFu << WDW_SPILL_STATUS_IN_USE_SHIFT)

/* spill area: record r at SPILL_BASE + r * stride, ciphertext only */
#define WDW_SPILL_STRIDE        0x00020000u
#define WDW_SPILL_AREA_BYTES    (WDW_SPILL_RECORDS_MAX * WDW_SPILL_STRIDE)
#define WDW_SPILL_CONTEXT_BYTES 576u
#define WDW_SPILL_OPERAND_BYTES 512u
#define WDW_SPILL_OPSTATUS_BYTES 16u
#define WDW_SPILL_FIXED_BYTES   (WDW_SPILL_CONTEXT_BYTES + WDW_SPILL_OPERAND_BYTES + WDW_SPILL_OPSTATUS_BYTES)
#define WDW_SPILL_TAG_BYTES     16u
#define WDW_SPILL_IV_BYTES      12u
#define WDW_SPILL_AAD_BYTES     16u

/* additional authenticated data, one block, other bytes 0 */
#define WDW_SPILL_AAD_RECORD    0u
#define WDW_SPILL_AAD_QUEUE     1u
#define WDW_SPILL_AAD_TENANT    2u
#define WDW_SPILL_AAD_CLASS     3u
#define WDW_SPILL_AAD_OPCODE    4u
#define WDW_SPILL_AAD_FLAGS     5u

/* variables a program keeps in a record */
#define WDW_SPILL_VARS_EXP      64u
#define WDW_SPILL_VARS_RSA_SIGN 69u
#define WDW_SPILL_VARS_CURVE    122u
#define WDW_SPILL_VARS_X25519   46u
#define WDW_SPILL_VARS_SETUP    28u
#define WDW_SPILL_VARS_SETUP_CRT 32u

/* queue registers */
#define WDW_NUM_QUEUES          64u
#define WDW_QUEUE_BASE          0x1000u
#define WDW_QUEUE_STRIDE        0x40u
#define WDW_QUEUE(q)            (WDW_QUEUE_BASE + (uint32_t)(q) * WDW_QUEUE_STRIDE)

#define WDW_Q_RING_BASE_LO      0x00u
#define WDW_Q_RING_BASE_HI      0x04u
#define WDW_Q_RING_SIZE         0x08u
#define WDW_Q_TAIL              0x0Cu
#define WDW_Q_HEAD              0x10u
#define WDW_Q_CPL_BASE_LO       0x14u
#define WDW_Q_CPL_BASE_HI       0x18u
#define WDW_Q_CPL_SIZE          0x1Cu
#define WDW_Q_CPL_TAIL          0x20u
#define WDW_Q_CPL_HEAD          0x24u
#define WDW_Q_WEIGHT            0x28u
#define WDW_Q_QUOTA             0x2Cu
#define WDW_Q_TENANT            0x30u
#define WDW_Q_CTRL              0x34u
#define WDW_Q_IRQ_STATUS        0x38u
#define WDW_Q_ERROR             0x3Cu

#define WDW_RING_BASE_LO_MASK   0xFFFFFFC0u
#define WDW_CPL_BASE_LO_MASK    0xFFFFFFF0u
#define WDW_RING_SIZE_MASK      0x0000000Fu
#define WDW_RING_SIZE_MIN       2u
#define WDW_RING_SIZE_MAX       12u
#define WDW_RING_SIZE_RESET     2u
#define WDW_CPL_SIZE_MASK       0x0000000Fu
#define WDW_CPL_SIZE_MIN        2u
#define WDW_CPL_SIZE_MAX        12u
#define WDW_CPL_SIZE_RESET      2u
#define WDW_INDEX_MASK          0x0000FFFFu

#define WDW_WEIGHT_MASK         0x000000FFu
#define WDW_WEIGHT_MIN          1u
#define WDW_WEIGHT_MAX          255u
#define WDW_WEIGHT_RESET        1u
#define WDW_QUOTA_MASK          0x0000001Fu
#define WDW_QUOTA_MIN           1u
#define WDW_QUOTA_MAX           16u
#define WDW_QUOTA_RESET         16u

#define WDW_TENANT_ID_SHIFT     0
#define WDW_TENANT_ID_MASK      (0xFFu << WDW_TENANT_ID_SHIFT)
#define WDW_TENANT_RID_SHIFT    16
#define WDW_TENANT_RID_MASK     (0xFFFFu << WDW_TENANT_RID_SHIFT)
#define WDW_TENANT_SYSTEM       0xFFu

#define WDW_Q_CTRL_ENABLE       (1u << 0)
#define WDW_Q_CTRL_ABORT        (1u << 1)
#define WDW_Q_CTRL_IRQ_EN       (1u << 2)
#define WDW_Q_CTRL_BUSY         (1u << 3)

#define WDW_Q_IRQ_STATUS_CPL    (1u << 0)
#define WDW_Q_IRQ_STATUS_ERROR  (1u << 1)

#define WDW_Q_ERROR_CPL_WRITE_FAIL (1u << 0)
#define WDW_Q_ERROR_FETCH_FAIL     (1u << 1)

/* boot table */
#define WDW_BOOT_TABLE_WORDS    70012u
#define WDW_BOOT_TABLE_BYTES    280048u
#define WDW_BOOT_PARAM_WORD     0x0200000Au
#define WDW_BOOT_PARAM_T_MASK   0x0000001Fu
#define WDW_BOOT_PARAM_B2_OFFSET_SHIFT 16
#define WDW_BOOT_PARAM_B2_OFFSET_MASK  (0xFFFFu << WDW_BOOT_PARAM_B2_OFFSET_SHIFT)
#define WDW_BOOT_T              10u
#define WDW_BOOT_B2_OFFSET      512u
#define WDW_NUM_PRIMES          258u

/* key store */
#define WDW_NUM_GRANULES        96u
#define WDW_GRANULE_BYTES       512u
#define WDW_SYS_GRANULE_FIRST   89u
#define WDW_SYS_P256_P          89u
#define WDW_SYS_P256_N          90u
#define WDW_SYS_P384_P          91u
#define WDW_SYS_P384_N          93u
#define WDW_SYS_X25519_P        95u
#define WDW_KEY_HANDLE_MASK     0x007Fu

/* descriptor fields */
#define WDW_DESC_CLASS_MASK         0x07u
#define WDW_DESC_FLAG_KEY_IN_BUFFER (1u << 0)
#define WDW_DESC_FLAG_KEY_TYPE_SHIFT 4
#define WDW_DESC_FLAG_KEY_TYPE_MASK (0xFu << WDW_DESC_FLAG_KEY_TYPE_SHIFT)
#define WDW_CPL_PHASE               (1u << 0)

enum wdw_class {
    WDW_CLASS_256 = 0,
    WDW_CLASS_384 = 1,
    WDW_CLASS_1024 = 2,
    WDW_CLASS_1536 = 3,
    WDW_CLASS_2048 = 4,
    WDW_CLASS_3072 = 5,
    WDW_CLASS_4096 = 6
};

enum wdw_opcode {
    WDW_OP_MODEXP = 0x01,
    WDW_OP_RSA_PUB = 0x02,
    WDW_OP_RSA_SIGN = 0x03,
    WDW_OP_ECDSA_SIGN = 0x10,
    WDW_OP_ECDSA_VERIFY = 0x11,
    WDW_OP_ECDH = 0x12,
    WDW_OP_X25519 = 0x20,
    WDW_OP_KEY_SETUP = 0x30,
    WDW_OP_KEY_DELETE = 0x31
};

enum wdw_status {
    WDW_ST_OK = 0,
    WDW_ST_MALFORMED = 1,
    WDW_ST_UNSUPPORTED = 2,
    WDW_ST_NOT_READY = 3,
    WDW_ST_KEY_OWNER = 4,
    WDW_ST_KEY_INVALID = 5,
    WDW_ST_RANGE = 6,
    WDW_ST_POINT_INVALID = 7,
    WDW_ST_SIG_INVALID = 8,
    WDW_ST_RESULT_ZERO = 9,
    WDW_ST_DMA_READ = 10,
    WDW_ST_DMA_WRITE = 11,
    WDW_ST_ABORTED = 12,
    WDW_ST_CONTEXT_INVALID = 13
};

enum wdw_key_type {
    WDW_KEY_MOD = 1,
    WDW_KEY_RSA_PUB = 2,
    WDW_KEY_RSA_CRT = 3,
    WDW_KEY_EC_PRIV = 4,
    WDW_KEY_X25519_PRIV = 5
};

static inline uint32_t wdw_class_bytes(unsigned class_code)
{
    static const uint16_t bytes[7] = {32, 48, 128, 192, 256, 384, 512};

    return class_code < 7 ? bytes[class_code] : 0;
}

/* bytes of one context's section of a spill record */
static inline uint32_t wdw_spill_section_bytes(unsigned vars, unsigned class_code)
{
    static const uint8_t lanes[7] = {16, 16, 32, 32, 64, 64, 64};
    static const uint8_t slots[7] = {1, 1, 2, 2, 2, 2, 3};

    if (class_code >= 7)
        return 0;
    return WDW_SPILL_FIXED_BYTES + 8u * vars * slots[class_code] * lanes[class_code];
}

/*
 * Record size of a job, 0 for a job that is never spilled. RSA_SIGN and the
 * RSA_CRT key setup keep their halves in the half class, as two sections for
 * C2048 and C3072 and one section on the whole ring for C4096.
 */
static inline uint32_t wdw_spill_record_bytes(unsigned opcode, unsigned class_code, unsigned key_type)
{
    unsigned half = class_code == WDW_CLASS_2048 ? WDW_CLASS_1024 :
                    class_code == WDW_CLASS_3072 ? WDW_CLASS_1536 : WDW_CLASS_2048;
    unsigned sections = class_code == WDW_CLASS_4096 ? 1u : 2u;

    switch (opcode) {
    case WDW_OP_MODEXP:
    case WDW_OP_RSA_PUB:
        return wdw_spill_section_bytes(WDW_SPILL_VARS_EXP, class_code);
    case WDW_OP_RSA_SIGN:
        return sections * wdw_spill_section_bytes(WDW_SPILL_VARS_RSA_SIGN, half);
    case WDW_OP_ECDSA_SIGN:
    case WDW_OP_ECDSA_VERIFY:
    case WDW_OP_ECDH:
        return wdw_spill_section_bytes(WDW_SPILL_VARS_CURVE, class_code);
    case WDW_OP_X25519:
        return wdw_spill_section_bytes(WDW_SPILL_VARS_X25519, class_code);
    case WDW_OP_KEY_SETUP:
        if (key_type == WDW_KEY_MOD || key_type == WDW_KEY_RSA_PUB)
            return wdw_spill_section_bytes(WDW_SPILL_VARS_SETUP, class_code);
        if (key_type == WDW_KEY_RSA_CRT)
            return sections * wdw_spill_section_bytes(WDW_SPILL_VARS_SETUP_CRT, half);
        return 0;
    default:
        return 0;
    }
}

/* fields are little-endian in host memory */
struct wdw_desc {
    uint8_t opcode;
    uint8_t class_code;
    uint8_t flags;
    uint8_t reserved0;
    uint16_t key_handle;
    uint16_t exp_bits;
    uint64_t in_addr;
    uint64_t out_addr;
    uint32_t in_len;
    uint32_t out_len;
    uint64_t cookie;
    uint8_t reserved1[24];
};

struct wdw_cpl {
    uint64_t cookie;
    uint8_t status;
    uint8_t queue;
    uint16_t index;
    uint8_t phase;
    uint8_t reserved[3];
};

#ifdef __cplusplus
static_assert(sizeof(wdw_desc) == 64, "descriptor is 64 bytes");
static_assert(sizeof(wdw_cpl) == 16, "completion record is 16 bytes");
#else
_Static_assert(sizeof(struct wdw_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct wdw_cpl) == 16, "completion record is 16 bytes");
#endif

#endif
