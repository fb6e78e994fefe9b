#pragma once

#include <cstdint>

#include "bn.h"

namespace wdw {

enum Opcode : uint8_t {
  OP_MODEXP = 0x01,
  OP_RSA_PUB = 0x02,
  OP_RSA_SIGN = 0x03,
  OP_ECDSA_SIGN = 0x10,
  OP_ECDSA_VERIFY = 0x11,
  OP_ECDH = 0x12,
  OP_X25519 = 0x20,
  OP_KEY_SETUP = 0x30,
  OP_KEY_DELETE = 0x31,
};

enum Status : uint8_t {
  ST_OK = 0,
  ST_MALFORMED,
  ST_UNSUPPORTED,
  ST_NOT_READY,
  ST_KEY_OWNER,
  ST_KEY_INVALID,
  ST_RANGE,
  ST_POINT_INVALID,
  ST_SIG_INVALID,
  ST_RESULT_ZERO,
  ST_DMA_READ,
  ST_DMA_WRITE,
  ST_ABORTED,
};

enum KeyType : uint8_t {
  KEY_NONE = 0,
  KEY_MOD = 1,
  KEY_RSA_PUB = 2,
  KEY_RSA_CRT = 3,
  KEY_EC_PRIV = 4,
  KEY_X25519_PRIV = 5,
};

constexpr uint8_t kFlagKeyInBuffer = 0x01;
constexpr int kDescriptorBytes = 64;
constexpr int kCompletionBytes = 16;

struct Descriptor {
  uint8_t opcode = 0;
  uint8_t class_byte = 0;
  uint8_t flags = 0;
  uint8_t reserved3 = 0;
  uint16_t handle = 0;
  uint16_t exp_bits = 0;
  uint64_t in_addr = 0;
  uint64_t out_addr = 0;
  uint32_t in_len = 0;
  uint32_t out_len = 0;
  uint64_t cookie = 0;
  uint8_t tail[24] = {};

  Bytes encode() const;
  static Descriptor decode(const uint8_t* data);
  int class_code() const { return class_byte & 7; }
  int key_type() const { return flags >> 4; }
};

struct Completion {
  uint64_t cookie = 0;
  uint8_t status = 0;
  uint8_t queue = 0;
  uint16_t index = 0;
  uint8_t phase = 0;
  bool reserved_clear = true;

  static Completion decode(const uint8_t* data);
};

const char* status_name(int status);
const char* opcode_name(int opcode);

}  // namespace wdw
