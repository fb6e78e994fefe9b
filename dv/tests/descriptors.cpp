#include <functional>

#include "support.h"

namespace wdw {
namespace {

struct Mutation {
  const char* name;
  std::function<Descriptor(World&)> make;
};

Descriptor ecdh_buffer(World& world) {
  const Curve& curve = curve_for_class(C256);
  return ecdh_job(world, C256, bn_word(3).get(), 0, curve.gx.get(), curve.gy.get());
}

Descriptor sized(World& world, uint8_t opcode, int class_code, size_t in, size_t out) {
  return world.job(opcode, class_code, world.bench.rng.bytes(in), out);
}

Descriptor modexp(World& world, int class_code) {
  const size_t b = class_info(class_code).bytes;
  Descriptor desc = sized(world, OP_MODEXP, class_code, 2 * b, b);
  desc.exp_bits = static_cast<uint16_t>(8 * b);
  return desc;
}

Descriptor key_in_buffer(Descriptor desc, int handle = 0) {
  desc.flags = kFlagKeyInBuffer;
  desc.handle = static_cast<uint16_t>(handle);
  return desc;
}

template <typename Change>
std::function<Descriptor(World&)> ecdh_with(Change change) {
  return [change](World& world) {
    Descriptor desc = ecdh_buffer(world);
    change(desc);
    return desc;
  };
}

void run_all(World& world, const std::vector<Mutation>& cases, uint8_t expected) {
  world.queue(12, 6, 16, 3);
  world.queue(13, 7, 16, 3);
  for (const Mutation& entry : cases) {
    const int q = world.bench.rng.percent(50) ? 12 : 13;
    world.submit(q, entry.make(world));
    Done done = world.host.wait(q);
    if (done.record.status != expected)
      fail(std::string(entry.name) + " ended with " + status_name(done.record.status) + ", expected " +
           status_name(expected));
    world.check(done);
  }
  world.finish_test();
}

}  // namespace

WDW_TEST(desc_malformed) {
  World world(bench);
  world.start(false);
  std::vector<Mutation> cases = {
      {"opcode 0x00", ecdh_with([](Descriptor& d) { d.opcode = 0x00; })},
      {"opcode 0x13", ecdh_with([](Descriptor& d) { d.opcode = 0x13; })},
      {"opcode 0xFF", ecdh_with([](Descriptor& d) { d.opcode = 0xFF; })},
      {"class 7", ecdh_with([](Descriptor& d) { d.class_byte = 7; })},
      {"class bit 3", ecdh_with([](Descriptor& d) { d.class_byte = 0x08; })},
      {"class bit 7", ecdh_with([](Descriptor& d) { d.class_byte = 0x80; })},
      {"flags bit 1", ecdh_with([](Descriptor& d) { d.flags |= 0x02; })},
      {"key type on ECDH", ecdh_with([](Descriptor& d) { d.flags |= 0x40; })},
      {"byte 3", ecdh_with([](Descriptor& d) { d.reserved3 = 0x80; })},
      {"handle bit 7", ecdh_with([](Descriptor& d) { d.handle = 0x80; })},
      {"handle bit 15", ecdh_with([](Descriptor& d) { d.handle = 0x8000; })},
      {"handle with KEY_IN_BUFFER", ecdh_with([](Descriptor& d) { d.handle = 5; })},
      {"exponent length on ECDH", ecdh_with([](Descriptor& d) { d.exp_bits = 1; })},
      {"input address bit 3", ecdh_with([](Descriptor& d) { d.in_addr += 8; })},
      {"output address bit 2", ecdh_with([](Descriptor& d) { d.out_addr += 4; })},
      {"byte 40", ecdh_with([](Descriptor& d) { d.tail[0] = 1; })},
      {"byte 63", ecdh_with([](Descriptor& d) { d.tail[23] = 0x10; })},
      {"input length 2B with KEY_IN_BUFFER", ecdh_with([](Descriptor& d) { d.in_len = 64; })},
      {"input length 0", ecdh_with([](Descriptor& d) { d.in_len = 0; })},
      {"output length 64", ecdh_with([](Descriptor& d) { d.out_len = 64; })},
      {"class 7 with bad length", ecdh_with([](Descriptor& d) {
         d.class_byte = 7;
         d.in_len = 1;
       })},
      {"reserved byte beside an unsupported class", ecdh_with([](Descriptor& d) {
         d.class_byte = C2048;
         d.tail[5] = 1;
       })},
      {"KEY_IN_BUFFER on MODEXP", [](World& w) { return key_in_buffer(modexp(w, C256)); }},
      {"ECDSA_SIGN KEY_IN_BUFFER with input length 2B",
       [](World& w) { return key_in_buffer(sized(w, OP_ECDSA_SIGN, C256, 64, 64)); }},
      {"X25519 KEY_IN_BUFFER with a handle",
       [](World& w) { return key_in_buffer(sized(w, OP_X25519, C256, 64, 32), 3); }},
      {"KEY_IN_BUFFER on ECDSA_VERIFY",
       [](World& w) { return key_in_buffer(sized(w, OP_ECDSA_VERIFY, C256, 160, 0)); }},
      {"handle on ECDSA_VERIFY",
       [](World& w) {
         Descriptor d = sized(w, OP_ECDSA_VERIFY, C256, 160, 0);
         d.handle = 1;
         return d;
       }},
      {"output address on ECDSA_VERIFY",
       [](World& w) {
         Descriptor d = sized(w, OP_ECDSA_VERIFY, C384, 240, 0);
         d.out_addr = w.host.alloc(16);
         return d;
       }},
      {"MODEXP exponent length 0",
       [](World& w) {
         Descriptor d = modexp(w, C256);
         d.exp_bits = 0;
         return d;
       }},
      {"MODEXP exponent length 8B + 1",
       [](World& w) {
         Descriptor d = modexp(w, C1024);
         d.exp_bits = 1025;
         return d;
       }},
      {"KEY_DELETE class 1",
       [](World& w) {
         Descriptor d = w.key_delete(3);
         d.class_byte = 1;
         return d;
       }},
      {"KEY_DELETE input address",
       [](World& w) {
         Descriptor d = w.key_delete(3);
         d.in_addr = w.host.alloc(16);
         return d;
       }},
      {"KEY_SETUP key type 0", [](World& w) { return w.key_setup(0, C256, 2, w.bench.rng.bytes(32)); }},
      {"KEY_SETUP key type 6", [](World& w) { return w.key_setup(6, C256, 2, w.bench.rng.bytes(32)); }},
      {"KEY_SETUP key type 15", [](World& w) { return w.key_setup(15, C256, 2, w.bench.rng.bytes(32)); }},
      {"KEY_SETUP EC_PRIV blob 33", [](World& w) { return w.key_setup(KEY_EC_PRIV, C256, 2, w.bench.rng.bytes(33)); }},
      {"KEY_SETUP RSA_PUB blob B", [](World& w) { return w.key_setup(KEY_RSA_PUB, C2048, 2, w.bench.rng.bytes(256)); }},
      {"KEY_SETUP flags bit 0",
       [](World& w) {
         Descriptor d = w.key_setup(KEY_MOD, C256, 2, w.bench.rng.bytes(32));
         d.flags |= kFlagKeyInBuffer;
         return d;
       }},
      {"RSA_PUB output length B + 16", [](World& w) { return sized(w, OP_RSA_PUB, C3072, 384, 400); }},
  };
  run_all(world, cases, ST_MALFORMED);
}

WDW_TEST(desc_unsupported) {
  World world(bench);
  world.start(false);
  std::vector<Mutation> cases = {
      {"ECDH C1024", [](World& w) { return sized(w, OP_ECDH, C1024, 256, 128); }},
      {"ECDH C1024 with bad lengths", [](World& w) { return sized(w, OP_ECDH, C1024, 64, 32); }},
      {"ECDSA_SIGN C2048", [](World& w) { return sized(w, OP_ECDSA_SIGN, C2048, 512, 512); }},
      {"ECDSA_VERIFY C1536", [](World& w) { return sized(w, OP_ECDSA_VERIFY, C1536, 960, 0); }},
      {"RSA_PUB C256", [](World& w) { return sized(w, OP_RSA_PUB, C256, 32, 32); }},
      {"RSA_SIGN C1536", [](World& w) { return sized(w, OP_RSA_SIGN, C1536, 192, 192); }},
      {"X25519 C384", [](World& w) { return sized(w, OP_X25519, C384, 32, 32); }},
      {"KEY_SETUP EC_PRIV C1024", [](World& w) { return w.key_setup(KEY_EC_PRIV, C1024, 0, w.bench.rng.bytes(128)); }},
      {"KEY_SETUP RSA_CRT C1024",
       [](World& w) { return w.key_setup(KEY_RSA_CRT, C1024, 0, w.bench.rng.bytes(7 * 64 + 8)); }},
      {"KEY_SETUP RSA_PUB C256", [](World& w) { return w.key_setup(KEY_RSA_PUB, C256, 0, w.bench.rng.bytes(40)); }},
      {"KEY_SETUP X25519_PRIV C384",
       [](World& w) { return w.key_setup(KEY_X25519_PRIV, C384, 0, w.bench.rng.bytes(32)); }},
  };
  if (!kHas4096) {
    cases.push_back({"MODEXP C4096", [](World& w) { return modexp(w, C4096); }});
    cases.push_back({"RSA_SIGN C4096", [](World& w) { return sized(w, OP_RSA_SIGN, C4096, 512, 512); }});
    cases.push_back(
        {"KEY_SETUP MOD C4096", [](World& w) { return w.key_setup(KEY_MOD, C4096, 0, w.bench.rng.bytes(512)); }});
  }
  if (!kHasX25519) {
    cases.push_back({"X25519", [](World& w) { return sized(w, OP_X25519, C256, 32, 32); }});
    cases.push_back({"X25519 with KEY_IN_BUFFER", [](World& w) {
                       Descriptor d = sized(w, OP_X25519, C256, 64, 32);
                       d.flags = kFlagKeyInBuffer;
                       return d;
                     }});
    cases.push_back({"KEY_SETUP X25519_PRIV",
                     [](World& w) { return w.key_setup(KEY_X25519_PRIV, C256, 0, w.bench.rng.bytes(32)); }});
  }
  run_all(world, cases, ST_UNSUPPORTED);

  // the same descriptors are legal in a full build and wait for boot
  if (kHas4096 && kHasX25519) {
    std::vector<Mutation> legal = {
        {"MODEXP C4096", [](World& w) { return modexp(w, C4096); }},
        {"X25519", [](World& w) { return sized(w, OP_X25519, C256, 32, 32); }},
    };
    for (const Mutation& entry : legal) {
      world.submit(12, entry.make(world));
      Done done = world.host.wait(12);
      if (done.record.status != ST_NOT_READY)
        fail(std::string(entry.name) + " before boot ended with " + status_name(done.record.status));
    }
  }
}

}  // namespace wdw
