#include "bn.h"

#include <algorithm>
#include <stdexcept>

namespace wdw {

BN_CTX* bn_ctx() {
  static BnCtx ctx(BN_CTX_new());
  return ctx.get();
}

Bn bn_new() {
  Bn value(BN_new());
  if (!value) throw std::runtime_error("BN_new failed");
  return value;
}

Bn bn_copy(const BIGNUM* value) {
  Bn copy(BN_dup(value));
  if (!copy) throw std::runtime_error("BN_dup failed");
  return copy;
}

Bn bn_word(uint64_t value) {
  Bn result = bn_new();
  BN_set_word(result.get(), value);
  return result;
}

Bn bn_from_be(const uint8_t* data, size_t length) {
  Bn value(BN_bin2bn(data, static_cast<int>(length), nullptr));
  if (!value) throw std::runtime_error("BN_bin2bn failed");
  return value;
}

Bn bn_from_le(const uint8_t* data, size_t length) {
  Bytes reversed(data, data + length);
  std::reverse(reversed.begin(), reversed.end());
  return bn_from_be(reversed.data(), reversed.size());
}

Bn bn_from_be(const Bytes& data) { return bn_from_be(data.data(), data.size()); }

Bytes bn_to_be(const BIGNUM* value, size_t length) {
  if (static_cast<size_t>(BN_num_bytes(value)) > length) throw std::runtime_error("value too long");
  Bytes out(length);
  BN_bn2binpad(value, out.data(), static_cast<int>(length));
  return out;
}

Bytes bn_to_le(const BIGNUM* value, size_t length) {
  Bytes out = bn_to_be(value, length);
  std::reverse(out.begin(), out.end());
  return out;
}

uint32_t bn_mod_word(const BIGNUM* value, uint32_t modulus) {
  BN_ULONG rest = BN_mod_word(value, modulus);
  if (rest == static_cast<BN_ULONG>(-1)) throw std::runtime_error("BN_mod_word failed");
  return static_cast<uint32_t>(rest);
}

Bn bn_random_below(Rng& rng, const BIGNUM* limit) {
  size_t length = BN_num_bytes(limit);
  int bits = BN_num_bits(limit);
  for (;;) {
    Bytes data = rng.bytes(length);
    Bn value = bn_from_be(data);
    BN_mask_bits(value.get(), bits);
    if (BN_cmp(value.get(), limit) < 0) return value;
  }
}

Bn bn_random_range(Rng& rng, const BIGNUM* low, const BIGNUM* high) {
  Bn span = bn_new();
  BN_sub(span.get(), high, low);
  Bn value = bn_random_below(rng, span.get());
  BN_add(value.get(), value.get(), low);
  return value;
}

std::string bn_to_hex(const BIGNUM* value) {
  char* text = BN_bn2hex(value);
  std::string out(text);
  OPENSSL_free(text);
  return out;
}

}  // namespace wdw
