#include "support.h"

#include <openssl/bio.h>
#include <openssl/core_names.h>
#include <openssl/ec.h>
#include <openssl/evp.h>
#include <openssl/param_build.h>
#include <openssl/pem.h>
#include <openssl/rsa.h>
#include <unistd.h>

#include <cstdio>
#include <map>

namespace wdw {

namespace {

Pkey own(EVP_PKEY* key) { return Pkey(key, EVP_PKEY_free); }

// the executable sits in the build folder that the source paths are relative to
std::string cases_folder() {
  if (const char* given = std::getenv("WDW_CASES")) return given;
  std::string source = __FILE__;
  std::string folder = source.substr(0, source.rfind('/'));
  if (!folder.empty() && folder[0] == '/') return folder + "/cases";
  char exe[4096] = {};
  ssize_t length = readlink("/proc/self/exe", exe, sizeof exe - 1);
  std::string base = length > 0 ? std::string(exe, static_cast<size_t>(length)) : std::string(".");
  return base.substr(0, base.rfind('/')) + "/" + folder + "/cases";
}

const std::vector<Pkey>& case_file(const std::string& name) {
  static std::map<std::string, std::vector<Pkey>> loaded;
  auto found = loaded.find(name);
  if (found != loaded.end()) return found->second;
  const std::string path = cases_folder() + "/" + name;
  BIO* bio = BIO_new_file(path.c_str(), "r");
  if (!bio) fail("cannot open " + path);
  std::vector<Pkey> keys;
  while (EVP_PKEY* key = PEM_read_bio_PrivateKey(bio, nullptr, nullptr, nullptr)) keys.push_back(own(key));
  BIO_free(bio);
  if (keys.size() != static_cast<size_t>(kCaseKeys))
    fail(path + " holds " + std::to_string(keys.size()) + " keys, expected " + std::to_string(kCaseKeys));
  return loaded[name] = std::move(keys);
}

Bn bn_param(const Pkey& key, const char* name) {
  BIGNUM* value = nullptr;
  if (EVP_PKEY_get_bn_param(key.get(), name, &value) <= 0) fail(std::string("key has no ") + name);
  return Bn(value);
}

// public key of the given algorithm from the parameters pushed into build, which it frees; null when refused
EVP_PKEY* public_pkey(const char* algorithm, OSSL_PARAM_BLD* build) {
  OSSL_PARAM* params = OSSL_PARAM_BLD_to_param(build);
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new_from_name(nullptr, algorithm, nullptr);
  EVP_PKEY* key = nullptr;
  EVP_PKEY_fromdata_init(ctx);
  if (EVP_PKEY_fromdata(ctx, &key, EVP_PKEY_PUBLIC_KEY, params) <= 0) key = nullptr;
  EVP_PKEY_CTX_free(ctx);
  OSSL_PARAM_free(params);
  OSSL_PARAM_BLD_free(build);
  return key;
}

Pkey rsa_public_pkey(const BIGNUM* n, const BIGNUM* e) {
  OSSL_PARAM_BLD* build = OSSL_PARAM_BLD_new();
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_N, n);
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_E, e);
  EVP_PKEY* key = public_pkey("RSA", build);
  if (!key) fail("OpenSSL refused an RSA public key");
  return own(key);
}

void fill_crt(RsaKey& key) {
  Bn d = bn_new(), p1 = bn_minus(key.p.get(), 1), q1 = bn_minus(key.q.get(), 1), phi = bn_new();
  BN_mul(phi.get(), p1.get(), q1.get(), bn_ctx());
  if (!BN_mod_inverse(d.get(), key.e.get(), phi.get(), bn_ctx())) fail("e has no inverse");
  key.dp = bn_new();
  key.dq = bn_new();
  key.qinv = bn_new();
  BN_mod(key.dp.get(), d.get(), p1.get(), bn_ctx());
  BN_mod(key.dq.get(), d.get(), q1.get(), bn_ctx());
  BN_mod_inverse(key.qinv.get(), key.q.get(), key.p.get(), bn_ctx());
}

// next prime from start in steps of +2 or -2 whose p - 1 is prime to e
Bn walk_to_prime(const BIGNUM* start, bool upward, const BIGNUM* e) {
  Bn candidate = bn_copy(start);
  if (!BN_is_odd(candidate.get())) upward ? BN_add_word(candidate.get(), 1) : BN_sub_word(candidate.get(), 1);
  for (;;) {
    Bn minus = bn_minus(candidate.get(), 1), gcd = bn_new();
    BN_gcd(gcd.get(), minus.get(), e, bn_ctx());
    if (BN_is_one(gcd.get()) && BN_check_prime(candidate.get(), bn_ctx(), nullptr) == 1) return candidate;
    upward ? BN_add_word(candidate.get(), 2) : BN_sub_word(candidate.get(), 2);
  }
}

const char* rsa_file(int class_code) {
  switch (class_code) {
    case C2048: return "rsa2048.pem";
    case C3072: return "rsa3072.pem";
    case C4096: return "rsa4096.pem";
    default: fail("no RSA key file for class " + std::to_string(class_code));
  }
}

}  // namespace

Bn bn_minus(const BIGNUM* value, uint64_t amount) {
  Bn out = bn_copy(value);
  BN_sub_word(out.get(), amount);
  return out;
}

Bn bn_plus(const BIGNUM* value, uint64_t amount) {
  Bn out = bn_copy(value);
  BN_add_word(out.get(), amount);
  return out;
}

Bytes bytes_from_hex(const std::string& text) {
  Bytes out;
  for (size_t i = 0; i + 1 < text.size(); i += 2) out.push_back(static_cast<uint8_t>(std::stoul(text.substr(i, 2), nullptr, 16)));
  return out;
}

RsaKey case_rsa_key(int class_code, int index) {
  const Pkey& pkey = case_file(rsa_file(class_code)).at(static_cast<size_t>(index));
  RsaKey key;
  key.n = bn_param(pkey, OSSL_PKEY_PARAM_RSA_N);
  key.e = bn_param(pkey, OSSL_PKEY_PARAM_RSA_E);
  key.p = bn_param(pkey, OSSL_PKEY_PARAM_RSA_FACTOR1);
  key.q = bn_param(pkey, OSSL_PKEY_PARAM_RSA_FACTOR2);
  key.dp = bn_param(pkey, OSSL_PKEY_PARAM_RSA_EXPONENT1);
  key.dq = bn_param(pkey, OSSL_PKEY_PARAM_RSA_EXPONENT2);
  key.qinv = bn_param(pkey, OSSL_PKEY_PARAM_RSA_COEFFICIENT1);
  key.pkey = pkey;
  if (BN_num_bits(key.n.get()) != class_info(class_code).bits) fail("key file modulus of the wrong size");
  return key;
}

EcKey case_ec_key(int class_code, int index) {
  const Pkey& pkey = case_file(class_code == C256 ? "p256.pem" : "p384.pem").at(static_cast<size_t>(index));
  EcKey key;
  key.d = bn_param(pkey, OSSL_PKEY_PARAM_PRIV_KEY);
  key.q.x = bn_param(pkey, OSSL_PKEY_PARAM_EC_PUB_X);
  key.q.y = bn_param(pkey, OSSL_PKEY_PARAM_EC_PUB_Y);
  key.q.infinity = false;
  key.pkey = pkey;
  return key;
}

RsaKey edge_rsa_key(int class_code, bool top) {
  const int bits = class_info(class_code).bits;
  const int low_bits = class_info(class_code - 1).bits + 1;
  RsaKey key;
  key.e = bn_word(65537);
  Bn start = bn_new();
  if (top) {
    BN_set_bit(start.get(), bits / 2);
    BN_sub_word(start.get(), 1);
    key.p = walk_to_prime(start.get(), false, key.e.get());
    key.q = walk_to_prime(bn_minus(key.p.get(), 2).get(), false, key.e.get());
  } else {
    // two primes just above 2^((low_bits - 1) / 2) give a product just above 2^(low_bits - 1)
    BN_set_bit(start.get(), (low_bits - 1) / 2);
    key.q = walk_to_prime(start.get(), true, key.e.get());
    key.p = walk_to_prime(bn_plus(key.q.get(), 2).get(), true, key.e.get());
  }
  key.n = bn_new();
  BN_mul(key.n.get(), key.p.get(), key.q.get(), bn_ctx());
  const int expected = top ? bits : low_bits;
  if (BN_num_bits(key.n.get()) != expected)
    fail("edge modulus has " + std::to_string(BN_num_bits(key.n.get())) + " bits, expected " +
         std::to_string(expected));
  fill_crt(key);
  key.pkey = rsa_public_pkey(key.n.get(), key.e.get());
  return key;
}

Bytes rsa_crt_blob(const RsaKey& key, size_t bytes) {
  const size_t half = bytes / 2;
  return concat({bn_to_be(key.n.get(), bytes), bn_to_be(key.e.get(), 8), bn_to_be(key.p.get(), half),
                 bn_to_be(key.q.get(), half), bn_to_be(key.dp.get(), half), bn_to_be(key.dq.get(), half),
                 bn_to_be(key.qinv.get(), half)});
}

Bytes evp_rsa_public(const RsaKey& key, const Bytes& signature) {
  const size_t size = static_cast<size_t>(EVP_PKEY_get_size(key.pkey.get()));
  Bn value = bn_from_be(signature);
  if (BN_num_bytes(value.get()) > static_cast<int>(size)) return {};
  Bytes input = bn_to_be(value.get(), size);
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new(key.pkey.get(), nullptr);
  Bytes out(size);
  size_t length = size;
  bool ok = EVP_PKEY_verify_recover_init(ctx) > 0 && EVP_PKEY_CTX_set_rsa_padding(ctx, RSA_NO_PADDING) > 0 &&
            EVP_PKEY_verify_recover(ctx, out.data(), &length, input.data(), input.size()) > 0;
  EVP_PKEY_CTX_free(ctx);
  if (!ok) return {};
  out.resize(length);
  return out;
}

bool evp_ecdsa_accepts(int class_code, const Bytes& digest, const Bytes& r, const Bytes& s, const BIGNUM* qx,
                       const BIGNUM* qy) {
  const size_t b = class_info(class_code).bytes;
  Bytes point{0x04};
  for (const Bytes& part : {bn_to_be(qx, b), bn_to_be(qy, b)}) point.insert(point.end(), part.begin(), part.end());
  OSSL_PARAM_BLD* build = OSSL_PARAM_BLD_new();
  OSSL_PARAM_BLD_push_utf8_string(build, OSSL_PKEY_PARAM_GROUP_NAME, class_code == C256 ? "prime256v1" : "secp384r1",
                                  0);
  OSSL_PARAM_BLD_push_octet_string(build, OSSL_PKEY_PARAM_PUB_KEY, point.data(), point.size());
  EVP_PKEY* key = public_pkey("EC", build);
  if (!key) return false;

  // a coordinate at or above p, or a point off the curve, fails the public key check
  EVP_PKEY_CTX* check = EVP_PKEY_CTX_new(key, nullptr);
  const bool valid = EVP_PKEY_public_check(check) == 1;
  EVP_PKEY_CTX_free(check);

  ECDSA_SIG* sig = ECDSA_SIG_new();
  ECDSA_SIG_set0(sig, BN_bin2bn(r.data(), static_cast<int>(r.size()), nullptr),
                 BN_bin2bn(s.data(), static_cast<int>(s.size()), nullptr));
  unsigned char* der = nullptr;
  const int der_length = i2d_ECDSA_SIG(sig, &der);
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new(key, nullptr);
  const bool ok = valid && der_length > 0 && EVP_PKEY_verify_init(ctx) > 0 &&
                  EVP_PKEY_verify(ctx, der, static_cast<size_t>(der_length), digest.data(), digest.size()) == 1;
  EVP_PKEY_CTX_free(ctx);
  OPENSSL_free(der);
  ECDSA_SIG_free(sig);
  EVP_PKEY_free(key);
  return ok;
}

std::optional<Bytes> evp_x25519_derive(const Bytes& scalar, const Bytes& u) {
  EVP_PKEY* mine = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, scalar.data(), scalar.size());
  EVP_PKEY* peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, u.data(), u.size());
  if (!mine || !peer) fail("OpenSSL refused an X25519 key");
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new(mine, nullptr);
  size_t length = 32;
  Bytes out(32);
  const bool ok = EVP_PKEY_derive_init(ctx) > 0 && EVP_PKEY_derive_set_peer(ctx, peer) > 0 &&
                  EVP_PKEY_derive(ctx, out.data(), &length) > 0 && length == 32;
  EVP_PKEY_CTX_free(ctx);
  EVP_PKEY_free(mine);
  EVP_PKEY_free(peer);
  if (!ok) return std::nullopt;
  return out;
}

const char* curve_label(int class_code) { return class_code == C256 ? "P-256" : "P-384"; }

Bn random_scalar(Bench& bench, int class_code) {
  return bn_random_range(bench.rng, bn_word(1).get(), curve_for_class(class_code).n.get());
}

Point random_point(Bench& bench, int class_code) {
  const Curve& curve = curve_for_class(class_code);
  return scalar_mult(curve, random_scalar(bench, class_code).get(), generator(curve));
}

void setup_ec_key(World& world, int q, int class_code, int handle, const BIGNUM* d, uint8_t expected) {
  world.run(q, world.key_setup(KEY_EC_PRIV, class_code, handle, bn_to_be(d, class_info(class_code).bytes)), expected);
}

Descriptor ecdh_job(World& world, int class_code, const BIGNUM* scalar, int handle, const BIGNUM* x,
                    const BIGNUM* y) {
  const size_t b = class_info(class_code).bytes;
  Bytes input = concat({bn_to_be(x, b), bn_to_be(y, b)});
  if (scalar) input = concat({bn_to_be(scalar, b), input});
  Descriptor desc = world.job(OP_ECDH, class_code, input, b);
  if (scalar) desc.flags = kFlagKeyInBuffer;
  else desc.handle = static_cast<uint16_t>(handle);
  return desc;
}

Descriptor ecdsa_sign_job(World& world, int class_code, int handle, const Bytes& digest, const BIGNUM* nonce,
                          const BIGNUM* d) {
  const size_t b = class_info(class_code).bytes;
  Bytes input = concat({digest, bn_to_be(nonce, b)});
  if (d) input = concat({bn_to_be(d, b), input});
  Descriptor desc = world.job(OP_ECDSA_SIGN, class_code, input, 2 * b);
  if (d) desc.flags = kFlagKeyInBuffer;
  else desc.handle = static_cast<uint16_t>(handle);
  return desc;
}

Descriptor ecdsa_verify_job(World& world, int class_code, const Bytes& digest, const Bytes& r, const Bytes& s,
                            const BIGNUM* qx, const BIGNUM* qy) {
  const size_t b = class_info(class_code).bytes;
  return world.job(OP_ECDSA_VERIFY, class_code, concat({digest, r, s, bn_to_be(qx, b), bn_to_be(qy, b)}), 0);
}

Descriptor x25519_job(World& world, const Bytes* scalar, int handle, const Bytes& u) {
  Descriptor desc = world.job(OP_X25519, C256, scalar ? concat({*scalar, u}) : u, 32);
  if (scalar) desc.flags = kFlagKeyInBuffer;
  else desc.handle = static_cast<uint16_t>(handle);
  return desc;
}

void expect_shared(World& world, const Done& done, int class_code, const BIGNUM* d, const Point& peer) {
  expect_status(done, ST_OK);
  Bytes reference = evp_ecdh(class_code, d, peer.x.get(), peer.y.get());
  Bytes seen = world.output_of(done.desc);
  if (seen != reference)
    fail(std::string(curve_label(class_code)) + " ECDH gave " + to_hex(seen) + ", OpenSSL gives " + to_hex(reference));
}

void expect_valid_signature(World& world, const Done& done, int class_code, const Bytes& hash, const Point& key) {
  expect_status(done, ST_OK);
  const long b = static_cast<long>(class_info(class_code).bytes);
  Bytes out = world.output_of(done.desc);
  Bytes r(out.begin(), out.begin() + b), s(out.begin() + b, out.end());
  if (!evp_ecdsa_accepts(class_code, hash, r, s, key.x.get(), key.y.get()))
    fail(std::string(curve_label(class_code)) + " signature r=" + to_hex(r) + " s=" + to_hex(s) +
         " is refused by OpenSSL");
}

void fixed_timing(Bench& bench, uint32_t latency) {
  bench.axi.timing.min_latency = latency;
  bench.axi.timing.max_latency = latency;
  bench.axi.timing.ready_percent = 100;
  bench.axi.timing.valid_percent = 100;
  bench.axi.timing.reorder = false;
  bench.lite.timing.max_valid_delay = 0;
  bench.lite.timing.ready_percent = 100;
  bench.entropy.valid_percent = 100;
}

// enabling the queue again zeroes its deficit, so the wait for admission is the same every time
uint64_t timed_job(World& world, int q, const Descriptor& desc, uint8_t expected) {
  world.queue(q, world.host.config(q).tenant);
  world.submit(q, desc);
  const uint64_t start = world.bench.cycle();
  Done done = world.host.wait(q, 6000000);
  const uint64_t cycles = done.done_cycle - start;
  std::printf("%s on queue %d: %llu cycles from TAIL write to completion record\n", opcode_name(desc.opcode), q,
              static_cast<unsigned long long>(cycles));
  world.check(done);
  expect_status(done, expected);
  return cycles;
}

}  // namespace wdw
