#include "descriptor.h"

#include <cstring>

namespace wdw {

namespace {

void put(Bytes& out, size_t offset, uint64_t value, int count) {
  for (int i = 0; i < count; i++) out[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

uint64_t get(const uint8_t* data, int count) {
  uint64_t value = 0;
  for (int i = count - 1; i >= 0; i--) value = (value << 8) | data[i];
  return value;
}

}  // namespace

Bytes Descriptor::encode() const {
  Bytes out(kDescriptorBytes, 0);
  put(out, 0, opcode, 1);
  put(out, 1, class_byte, 1);
  put(out, 2, flags, 1);
  put(out, 3, reserved3, 1);
  put(out, 4, handle, 2);
  put(out, 6, exp_bits, 2);
  put(out, 8, in_addr, 8);
  put(out, 16, out_addr, 8);
  put(out, 24, in_len, 4);
  put(out, 28, out_len, 4);
  put(out, 32, cookie, 8);
  std::memcpy(&out[40], tail, sizeof tail);
  return out;
}

Descriptor Descriptor::decode(const uint8_t* data) {
  Descriptor d;
  d.opcode = data[0];
  d.class_byte = data[1];
  d.flags = data[2];
  d.reserved3 = data[3];
  d.handle = static_cast<uint16_t>(get(data + 4, 2));
  d.exp_bits = static_cast<uint16_t>(get(data + 6, 2));
  d.in_addr = get(data + 8, 8);
  d.out_addr = get(data + 16, 8);
  d.in_len = static_cast<uint32_t>(get(data + 24, 4));
  d.out_len = static_cast<uint32_t>(get(data + 28, 4));
  d.cookie = get(data + 32, 8);
  std::memcpy(d.tail, data + 40, sizeof d.tail);
  return d;
}

Completion Completion::decode(const uint8_t* data) {
  Completion c;
  c.cookie = get(data, 8);
  c.status = data[8];
  c.queue = data[9];
  c.index = static_cast<uint16_t>(get(data + 10, 2));
  c.phase = data[12] & 1;
  c.reserved_clear = (data[12] & 0xFE) == 0 && data[13] == 0 && data[14] == 0 && data[15] == 0;
  return c;
}

const char* status_name(int status) {
  static const char* names[] = {"OK",       "MALFORMED",     "UNSUPPORTED", "NOT_READY", "KEY_OWNER",
                                "KEY_INVALID", "RANGE",      "POINT_INVALID", "SIG_INVALID",
                                "RESULT_ZERO", "DMA_READ",   "DMA_WRITE",   "ABORTED"};
  return status >= 0 && status <= ST_ABORTED ? names[status] : "?";
}

const char* opcode_name(int opcode) {
  switch (opcode) {
    case OP_MODEXP: return "MODEXP";
    case OP_RSA_PUB: return "RSA_PUB";
    case OP_RSA_SIGN: return "RSA_SIGN";
    case OP_ECDSA_SIGN: return "ECDSA_SIGN";
    case OP_ECDSA_VERIFY: return "ECDSA_VERIFY";
    case OP_ECDH: return "ECDH";
    case OP_X25519: return "X25519";
    case OP_KEY_SETUP: return "KEY_SETUP";
    case OP_KEY_DELETE: return "KEY_DELETE";
    default: return "?";
  }
}

}  // namespace wdw
