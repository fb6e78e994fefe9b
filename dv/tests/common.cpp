#include "common.h"

#include <openssl/core_names.h>
#include <openssl/ec.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>
#include <openssl/param_build.h>

#include <cstdio>

#include "support.h"

namespace wdw {

Bytes concat(const std::vector<Bytes>& parts) {
  Bytes out;
  for (const Bytes& part : parts) out.insert(out.end(), part.begin(), part.end());
  return out;
}

std::string to_hex(const Bytes& data) {
  std::string out;
  char text[3];
  for (uint8_t byte : data) {
    std::snprintf(text, sizeof text, "%02x", byte);
    out += text;
  }
  return out;
}

void expect_status(const Done& done, uint8_t expected) {
  if (done.record.status != expected)
    fail(std::string(opcode_name(done.desc.opcode)) + " index " + std::to_string(done.record.index) + " on queue " +
         std::to_string(done.queue) + " ended with " + status_name(done.record.status) + ", expected " +
         status_name(expected));
}

World::World(Bench& bench_ref)
    : bench(bench_ref), host(bench_ref), model(kHas4096, kHasX25519), next_cookie(bench_ref.rng.next()) {}

namespace {

constexpr uint64_t kBootBase = 0x40000000ull;
constexpr uint16_t kSystemRequester = 0xFFF0;

}  // namespace

// the scrubbed and the booted state come from a snapshot where one matches
void World::start(bool with_boot) {
  if (!bench.resume(with_boot ? "boot" : "scrub")) {
    bench.reset(8);
    // descriptor fetch begins only when the scrub ends
    bench.wait_until([&] { return !(bench.read(reg::STATUS) & reg::STATUS_SCRUBBING); }, 400000, "scrub to finish");
    bench.record("scrub");
    if (with_boot) {
      host.boot(kBootBase, kSystemRequester);
      bench.record("boot");
    }
  }
  if (with_boot) {
    claim(kBootBase, reg::BOOT_TABLE_BYTES, kSystemRequester);
    host.system_requester = kSystemRequester;
    model.set_ready(true);
  }
  host.enable_engine(true);
  bench.mark_started();
}

void World::boot() {
  claim(kBootBase, reg::BOOT_TABLE_BYTES, kSystemRequester);
  host.boot(kBootBase, kSystemRequester);
  model.set_ready(true);
}

QueueConfig World::queue(int index, uint8_t tenant, int quota, int log2) {
  QueueConfig config;
  config.index = index;
  config.tenant = tenant;
  config.requester = static_cast<uint16_t>(0x1000 + index * 0x11 + tenant);
  config.quota = quota;
  config.ring_log2 = log2;
  config.cpl_log2 = log2;
  host.configure(config);
  config = host.config(index);
  claim(config.ring_base, 64u << config.ring_log2, config.requester);
  claim(config.cpl_base, 16u << config.cpl_log2, config.requester);
  return config;
}

Descriptor World::job(uint8_t opcode, int class_code, const Bytes& input, size_t output_bytes) {
  Descriptor desc;
  desc.opcode = opcode;
  desc.class_byte = static_cast<uint8_t>(class_code);
  desc.in_len = static_cast<uint32_t>(input.size());
  desc.out_len = static_cast<uint32_t>(output_bytes);
  if (!input.empty()) desc.in_addr = host.place(input);
  if (output_bytes) {
    Bytes pattern = bench.rng.bytes(output_bytes);
    desc.out_addr = host.place(pattern);
  }
  desc.cookie = next_cookie++;
  return desc;
}

Descriptor World::key_setup(int type, int class_code, int handle, const Bytes& blob) {
  Descriptor desc = job(OP_KEY_SETUP, class_code, blob, 0);
  desc.flags = static_cast<uint8_t>(type << 4);
  desc.handle = static_cast<uint16_t>(handle);
  return desc;
}

Descriptor World::key_delete(int handle) {
  Descriptor desc = job(OP_KEY_DELETE, 0, {}, 0);
  desc.handle = static_cast<uint16_t>(handle);
  return desc;
}

uint16_t World::submit(int queue, const Descriptor& desc, bool ring_doorbell) {
  if (desc.out_len) guard[desc.out_addr] = bench.memory.read(desc.out_addr, desc.out_len);
  const uint16_t requester = host.config(queue).requester;
  if (desc.in_len) claim(desc.in_addr, desc.in_len, requester);
  if (desc.out_len) claim(desc.out_addr, desc.out_len, requester);
  return host.submit(queue, desc, ring_doorbell);
}

HostView World::view() const {
  HostView view;
  view.read = [this](uint64_t address, size_t length) { return bench.memory.read(address, length); };
  view.faulted = [this](uint64_t address, size_t length, bool write) {
    for (const FaultRange& range : bench.axi.faults) {
      if ((write && !range.writes) || (!write && !range.reads)) continue;
      if (address < range.high && address + length > range.low) return true;
    }
    return false;
  };
  return view;
}

void World::claim(uint64_t address, size_t length, uint16_t requester) {
  regions_.push_back(Region{address, address + length, requester});
}

// every transfer stays inside a buffer the host handed out and carries its owner's requester id
void World::check_requesters() const {
  for (const Transfer& transfer : bench.axi.log) {
    const uint64_t end = transfer.address + 16ull * transfer.beats;
    const Region* owner = nullptr;
    for (auto it = regions_.rbegin(); it != regions_.rend(); ++it)
      if (transfer.address < it->high && end > it->low) {
        owner = &*it;
        break;
      }
    const std::string what = std::string(transfer.write ? "write" : "read") + " at " + hex(transfer.address) +
                             " in cycle " + std::to_string(transfer.cycle);
    if (!owner) fail(what + " is outside every buffer");
    if (transfer.address < (owner->low & ~15ull) || end > ((owner->high + 15) & ~15ull))
      fail(what + " of " + std::to_string(transfer.beats) + " beats runs past its buffer");
    if (transfer.user != owner->requester)
      fail(what + " carries AxUSER " + hex(transfer.user) + ", expected " + hex(owner->requester));
  }
}

void World::finish_test() {
  check_requesters();
  bench.check_protocol();
}

Bytes World::output_of(const Descriptor& desc) const { return bench.memory.read(desc.out_addr, desc.out_len); }

// status and output against the model, in completion order
void World::check(const Done& done) {
  const Descriptor& desc = done.desc;
  Prediction expected = model.execute(desc, host.config(done.queue).tenant, view());
  const std::string what = std::string(opcode_name(desc.opcode)) + " index " + std::to_string(done.record.index) +
                           " on queue " + std::to_string(done.queue);
  if (done.record.status != expected.status)
    fail(what + " ended with " + status_name(done.record.status) + ", model says " + status_name(expected.status));
  if (!desc.out_len) return;
  Bytes seen = output_of(desc);
  if (expected.status == ST_OK && seen != expected.output)
    fail(what + " output " + to_hex(seen) + ", model says " + to_hex(expected.output));
  if (expected.status != ST_OK && expected.status != ST_DMA_WRITE && seen != guard[desc.out_addr])
    fail(what + " ended with " + status_name(expected.status) + " but wrote its output buffer");
}

Done World::finish(int queue, uint64_t limit) {
  Done done = host.wait(queue, limit);
  check(done);
  return done;
}

Done World::run(int queue, const Descriptor& desc, uint8_t expected_status, uint64_t limit) {
  submit(queue, desc);
  Done done = finish(queue, limit);
  expect_status(done, expected_status);
  return done;
}

// the run that writes the snapshots, started exactly as a test starts
WDW_TEST(boot_snapshot) {
  World world(bench);
  world.start();
  world.finish_test();
}

namespace {

const char* group_name(int class_code) { return class_code == C256 ? "prime256v1" : "secp384r1"; }
int group_nid(int class_code) { return class_code == C256 ? NID_X9_62_prime256v1 : NID_secp384r1; }

Bytes encode_point(int class_code, const BIGNUM* x, const BIGNUM* y) {
  const size_t b = class_info(class_code).bytes;
  Bytes out{0x04};
  Bytes bx = bn_to_be(x, b), by = bn_to_be(y, b);
  out.insert(out.end(), bx.begin(), bx.end());
  out.insert(out.end(), by.begin(), by.end());
  return out;
}

EVP_PKEY* ec_key(int class_code, const BIGNUM* d, const BIGNUM* x, const BIGNUM* y) {
  OSSL_PARAM_BLD* build = OSSL_PARAM_BLD_new();
  OSSL_PARAM_BLD_push_utf8_string(build, OSSL_PKEY_PARAM_GROUP_NAME, group_name(class_code), 0);
  Bytes pub;
  if (d) {
    EC_GROUP* group = EC_GROUP_new_by_curve_name(group_nid(class_code));
    EC_POINT* point = EC_POINT_new(group);
    EC_POINT_mul(group, point, d, nullptr, nullptr, bn_ctx());
    Bn px = bn_new(), py = bn_new();
    EC_POINT_get_affine_coordinates(group, point, px.get(), py.get(), bn_ctx());
    pub = encode_point(class_code, px.get(), py.get());
    EC_POINT_free(point);
    EC_GROUP_free(group);
    OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_PRIV_KEY, d);
  } else {
    pub = encode_point(class_code, x, y);
  }
  OSSL_PARAM_BLD_push_octet_string(build, OSSL_PKEY_PARAM_PUB_KEY, pub.data(), pub.size());
  OSSL_PARAM* params = OSSL_PARAM_BLD_to_param(build);
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new_from_name(nullptr, "EC", nullptr);
  EVP_PKEY* key = nullptr;
  EVP_PKEY_fromdata_init(ctx);
  if (EVP_PKEY_fromdata(ctx, &key, d ? EVP_PKEY_KEYPAIR : EVP_PKEY_PUBLIC_KEY, params) <= 0) key = nullptr;
  EVP_PKEY_CTX_free(ctx);
  OSSL_PARAM_free(params);
  OSSL_PARAM_BLD_free(build);
  if (!key) fail("OpenSSL refused an EC key");
  return key;
}

Bytes derive(EVP_PKEY* own, EVP_PKEY* peer) {
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new(own, nullptr);
  size_t length = 0;
  Bytes out;
  if (EVP_PKEY_derive_init(ctx) > 0 && EVP_PKEY_derive_set_peer(ctx, peer) > 0 &&
      EVP_PKEY_derive(ctx, nullptr, &length) > 0) {
    out.resize(length);
    if (EVP_PKEY_derive(ctx, out.data(), &length) <= 0) out.clear();
  }
  EVP_PKEY_CTX_free(ctx);
  if (out.empty()) fail("OpenSSL derive failed");
  return out;
}

}  // namespace

Bytes evp_ecdh(int class_code, const BIGNUM* d, const BIGNUM* peer_x, const BIGNUM* peer_y) {
  EVP_PKEY* own = ec_key(class_code, d, nullptr, nullptr);
  EVP_PKEY* peer = ec_key(class_code, nullptr, peer_x, peer_y);
  Bytes out = derive(own, peer);
  EVP_PKEY_free(own);
  EVP_PKEY_free(peer);
  return out;
}

Bytes evp_x25519(const Bytes& scalar, const Bytes& u) {
  EVP_PKEY* own = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, scalar.data(), scalar.size());
  EVP_PKEY* peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, u.data(), u.size());
  if (!own || !peer) fail("OpenSSL refused an X25519 key");
  Bytes out = derive(own, peer);
  EVP_PKEY_free(own);
  EVP_PKEY_free(peer);
  return out;
}

bool evp_ecdsa_verify(int class_code, const Bytes& digest, const Bytes& r, const Bytes& s, const Point& key) {
  return evp_ecdsa_accepts(class_code, digest, r, s, key.x.get(), key.y.get());
}

}  // namespace wdw
