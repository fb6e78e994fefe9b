#pragma once

#include <memory>
#include <optional>
#include <string>

#include "common.h"

struct evp_pkey_st;

namespace wdw {

using Pkey = std::shared_ptr<evp_pkey_st>;

struct RsaKey {
  Bn n, e, p, q, dp, dq, qinv;
  Pkey pkey;
};

struct EcKey {
  Bn d;
  Point q;
  Pkey pkey;
};

// keys written by dv/tests/cases/make_keys.sh, 24 per file
constexpr int kCaseKeys = 24;
RsaKey case_rsa_key(int class_code, int index);
EcKey case_ec_key(int class_code, int index);

// modulus at the lowest or highest bit length of its class, from primes next to a power of two
RsaKey edge_rsa_key(int class_code, bool top);

Bytes rsa_crt_blob(const RsaKey& key, size_t bytes);

// s^e mod n through EVP with no padding, empty when OpenSSL refuses the input
Bytes evp_rsa_public(const RsaKey& key, const Bytes& signature);

// OpenSSL verdict on a signature, false also when OpenSSL refuses the key or the signature
bool evp_ecdsa_accepts(int class_code, const Bytes& digest, const Bytes& r, const Bytes& s, const BIGNUM* qx,
                       const BIGNUM* qy);

// EVP_PKEY_derive result, empty when OpenSSL refuses (an all-zero output)
std::optional<Bytes> evp_x25519_derive(const Bytes& scalar, const Bytes& u);

const char* curve_label(int class_code);

// scalar in [1, n - 1] and a multiple of the generator by such a scalar
Bn random_scalar(Bench& bench, int class_code);
Point random_point(Bench& bench, int class_code);

void setup_ec_key(World& world, int q, int class_code, int handle, const BIGNUM* d, uint8_t expected = ST_OK);

// a scalar, d or X25519 scalar given means KEY_IN_BUFFER, otherwise the job names the handle
Descriptor ecdh_job(World& world, int class_code, const BIGNUM* scalar, int handle, const BIGNUM* x, const BIGNUM* y);
Descriptor ecdsa_sign_job(World& world, int class_code, int handle, const Bytes& digest, const BIGNUM* nonce,
                          const BIGNUM* d = nullptr);
Descriptor ecdsa_verify_job(World& world, int class_code, const Bytes& digest, const Bytes& r, const Bytes& s,
                            const BIGNUM* qx, const BIGNUM* qy);
Descriptor x25519_job(World& world, const Bytes* scalar, int handle, const Bytes& u);

// OK, and the shared x that OpenSSL derives
void expect_shared(World& world, const Done& done, int class_code, const BIGNUM* d, const Point& peer);

// OpenSSL accepts the engine's signature under the hash the host cut to B bytes
void expect_valid_signature(World& world, const Done& done, int class_code, const Bytes& hash, const Point& key);

// fixed memory latency, no backpressure and entropy always valid
void fixed_timing(Bench& bench, uint32_t latency = 20);

// cycles from the TAIL write to the completion record of a job that runs alone
uint64_t timed_job(World& world, int q, const Descriptor& desc, uint8_t expected = ST_OK);

Bytes bytes_from_hex(const std::string& text);
Bn bn_minus(const BIGNUM* value, uint64_t amount);
Bn bn_plus(const BIGNUM* value, uint64_t amount);

}  // namespace wdw
