#pragma once

#include <openssl/bn.h>

#include "rng.h"

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

namespace wdw {

struct BnFree {
  void operator()(BIGNUM* value) const { BN_clear_free(value); }
};
using Bn = std::unique_ptr<BIGNUM, BnFree>;

struct CtxFree {
  void operator()(BN_CTX* ctx) const { BN_CTX_free(ctx); }
};
using BnCtx = std::unique_ptr<BN_CTX, CtxFree>;

using Bytes = std::vector<uint8_t>;

Bn bn_new();
Bn bn_copy(const BIGNUM* value);
Bn bn_word(uint64_t value);
Bn bn_from_be(const uint8_t* data, size_t length);
Bn bn_from_le(const uint8_t* data, size_t length);
Bn bn_from_be(const Bytes& data);
Bytes bn_to_be(const BIGNUM* value, size_t length);
Bytes bn_to_le(const BIGNUM* value, size_t length);
uint32_t bn_mod_word(const BIGNUM* value, uint32_t modulus);
Bn bn_random_below(Rng& rng, const BIGNUM* limit);
Bn bn_random_range(Rng& rng, const BIGNUM* low, const BIGNUM* high);
std::string bn_to_hex(const BIGNUM* value);
BN_CTX* bn_ctx();

}  // namespace wdw
