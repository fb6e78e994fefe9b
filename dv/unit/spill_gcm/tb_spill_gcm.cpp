#include <openssl/evp.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vwdw_spill_gcm.h"
#include "verilated.h"

namespace {

constexpr int kBlockBytes = 16;
constexpr uint32_t kMaxBlocks = 65535;

// The whole run stops here, whatever a single case allows itself.
constexpr uint64_t kRunCycles = 2000000;
constexpr uint64_t kKeyCycles = 2000;

// extra cycles allowed over one block per cycle plus the latency
constexpr uint64_t kThroughputSlack = 4;

using Bytes = std::vector<uint8_t>;
using Key = std::array<uint8_t, 32>;
using Iv = std::array<uint8_t, 12>;
using Block = std::array<uint8_t, kBlockBytes>;

std::mt19937_64 rng(20261222);

uint32_t pick(uint32_t n) { return uint32_t(rng() % n); }
bool chance(uint32_t percent) { return pick(100) < percent; }

template <typename T>
void fill_random(T& bytes) {
  for (auto& b : bytes) b = uint8_t(rng());
}

Bytes random_bytes(size_t n) {
  Bytes b(n);
  fill_random(b);
  return b;
}

std::string hex(const uint8_t* bytes, size_t n) {
  std::string s;
  char digits[3];
  for (size_t i = 0; i < n; i++) {
    std::snprintf(digits, sizeof digits, "%02x", bytes[i]);
    s += digits;
  }
  return s;
}

Bytes from_hex(const char* text) {
  Bytes b;
  for (size_t i = 0; text[i] && text[i + 1]; i += 2) b.push_back(uint8_t(std::strtoul(std::string(text + i, 2).c_str(), nullptr, 16)));
  return b;
}

template <size_t N>
std::array<uint8_t, N> array_of(const char* text) {
  Bytes b = from_hex(text);
  std::array<uint8_t, N> a{};
  if (b.size() != N) {
    std::printf("FAIL unit/spill_gcm: vector %s is not %zu bytes\n", text, N);
    std::exit(1);
  }
  std::memcpy(a.data(), b.data(), N);
  return a;
}

// byte k of a port is bits 8k+7:8k, so the words are little-endian
template <std::size_t N>
void put_bytes(VlWide<N>& w, const uint8_t* bytes) {
  for (std::size_t i = 0; i < N; i++)
    w[i] = uint32_t(bytes[4 * i]) | uint32_t(bytes[4 * i + 1]) << 8 | uint32_t(bytes[4 * i + 2]) << 16 |
           uint32_t(bytes[4 * i + 3]) << 24;
}

template <std::size_t N>
void put_junk(VlWide<N>& w) {
  for (std::size_t i = 0; i < N; i++) w[i] = uint32_t(rng());
}

Block get_block(const VlWide<4>& w) {
  Block b;
  for (int k = 0; k < kBlockBytes; k++) b[k] = uint8_t(w[k / 4] >> (8 * (k % 4)));
  return b;
}

// OpenSSL reference

bool gcm_seal(const Key& key, const uint8_t* iv, const uint8_t* aad, size_t aad_bytes, const Bytes& plain,
              Bytes& cipher, uint8_t* tag) {
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  uint8_t last[kBlockBytes];
  int len = 0;
  cipher.assign(plain.size(), 0);
  bool ok = ctx && EVP_EncryptInit_ex(ctx, EVP_aes_256_gcm(), nullptr, nullptr, nullptr) == 1 &&
            EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1 &&
            EVP_EncryptInit_ex(ctx, nullptr, nullptr, key.data(), iv) == 1 &&
            (aad_bytes == 0 || EVP_EncryptUpdate(ctx, nullptr, &len, aad, int(aad_bytes)) == 1) &&
            (plain.empty() || (EVP_EncryptUpdate(ctx, cipher.data(), &len, plain.data(), int(plain.size())) == 1 &&
                               size_t(len) == plain.size())) &&
            EVP_EncryptFinal_ex(ctx, last, &len) == 1 && len == 0 &&
            EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, kBlockBytes, tag) == 1;
  EVP_CIPHER_CTX_free(ctx);
  return ok;
}

// 1 when the tag verifies, 0 when it fails and -1 when OpenSSL refuses. A null tag skips the check.
int gcm_open(const Key& key, const uint8_t* iv, const uint8_t* aad, size_t aad_bytes, const Bytes& cipher,
             Bytes& plain, const uint8_t* tag) {
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  uint8_t last[kBlockBytes];
  uint8_t tag_copy[kBlockBytes] = {};
  int len = 0;
  plain.assign(cipher.size(), 0);
  if (tag) std::memcpy(tag_copy, tag, kBlockBytes);
  bool ok = ctx && EVP_DecryptInit_ex(ctx, EVP_aes_256_gcm(), nullptr, nullptr, nullptr) == 1 &&
            EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1 &&
            EVP_DecryptInit_ex(ctx, nullptr, nullptr, key.data(), iv) == 1 &&
            (aad_bytes == 0 || EVP_DecryptUpdate(ctx, nullptr, &len, aad, int(aad_bytes)) == 1) &&
            (cipher.empty() || (EVP_DecryptUpdate(ctx, plain.data(), &len, cipher.data(), int(cipher.size())) == 1 &&
                                size_t(len) == cipher.size())) &&
            EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, kBlockBytes, tag_copy) == 1;
  int verdict = -1;
  if (ok) verdict = (EVP_DecryptFinal_ex(ctx, last, &len) > 0) ? 1 : 0;
  EVP_CIPHER_CTX_free(ctx);
  if (!tag && verdict >= 0) verdict = 1;
  return verdict;
}

struct Message {
  Key key{};
  Iv iv{};
  Block aad{};
  bool decrypt = false;
  uint32_t blocks = 0;
  Bytes input;

  Bytes expect_out;
  Block expect_tag{};
  Bytes seen_out;
  Block seen_tag{};
  bool reference_ok = false;
  bool out_mismatch = false;

  uint64_t start_cycle = 0;
  uint64_t first_in_cycle = 0;
  uint64_t first_out_cycle = 0;
  uint64_t last_out_cycle = 0;
  uint64_t tag_cycle = 0;
};

// The engine's output and tag come from OpenSSL. For decryption the plaintext comes from
// OpenSSL's decryption, and the tag from encrypting it again, which must give the input back.
void predict(Message& m) {
  m.expect_out.clear();
  if (!m.decrypt) {
    m.reference_ok = gcm_seal(m.key, m.iv.data(), m.aad.data(), kBlockBytes, m.input, m.expect_out, m.expect_tag.data());
    return;
  }
  Bytes again;
  m.reference_ok = gcm_open(m.key, m.iv.data(), m.aad.data(), kBlockBytes, m.input, m.expect_out, nullptr) == 1 &&
                   gcm_seal(m.key, m.iv.data(), m.aad.data(), kBlockBytes, m.expect_out, again, m.expect_tag.data()) &&
                   again == m.input;
}

Message make_message(const Key& key, uint32_t blocks, bool decrypt) {
  Message m;
  m.key = key;
  fill_random(m.iv);
  fill_random(m.aad);
  m.decrypt = decrypt;
  m.blocks = blocks;
  m.input = random_bytes(size_t(blocks) * kBlockBytes);
  predict(m);
  return m;
}

Key random_key() {
  Key k;
  fill_random(k);
  return k;
}

// on and off for random stretches of up to max cycles
struct Burst {
  bool on = false;
  uint32_t left = 0;
  bool next(uint32_t max) {
    if (left == 0) {
      on = !on;
      left = 1 + pick(max);
    }
    left--;
    return on;
  }
};

class Bench {
 public:
  Bench() : top(new Vwdw_spill_gcm) {}

  std::unique_ptr<Vwdw_spill_gcm> top;
  uint64_t cycle = 0;
  std::vector<std::string> failures;

  // traffic, in start order
  std::vector<Message> messages;
  size_t started = 0;
  size_t tagged = 0;
  size_t in_msg = 0;
  uint32_t in_block = 0;
  size_t out_msg = 0;
  uint32_t out_block = 0;
  uint64_t in_total = 0;
  uint64_t out_total = 0;

  // stimulus
  int start_percent = 100;
  int in_percent = 100;
  int out_percent = 100;
  int tag_percent = 100;
  bool early_start = false;
  bool early_input = false;
  bool ready_after_valid = false;
  uint32_t burst_max = 0;
  Burst in_burst, out_burst, tag_burst;

  // source and sink state
  Key key_next{};
  bool key_pulse = false;
  bool key_loaded = false;
  bool key_pulse_last = false;
  bool key_ready_last = false;
  bool start_offered = false;
  bool in_offered = false;
  bool out_held = false;
  bool tag_held = false;
  Block out_held_data{};
  Block tag_held_data{};
  uint32_t out_waited = 0;
  uint32_t tag_waited = 0;
  uint32_t out_wait_needed = 1;
  uint32_t tag_wait_needed = 1;
  uint64_t in_stalls = 0;
  uint64_t key_cycles = 0;

  void fail(const std::string& why) {
    if (failures.size() < 16) failures.push_back("cycle " + std::to_string(cycle) + ": " + why);
  }

  bool busy() const { return tagged < started; }
  bool done() const { return tagged == messages.size() && !start_offered; }

  void clear_traffic() {
    messages.clear();
    started = tagged = in_msg = out_msg = 0;
    in_block = out_block = 0;
    in_total = out_total = 0;
    start_offered = in_offered = false;
    out_held = tag_held = false;
    out_waited = tag_waited = 0;
  }

  void set_gaps(int start, int in, int out, int tag) {
    start_percent = start;
    in_percent = in;
    out_percent = out;
    tag_percent = tag;
  }

  // engine and sources reset together, checked while held, with every valid driven if offer is set
  void reset(int cycles, bool check, bool offer = false) {
    top->i_rst_n = 0;
    for (int i = 0; i < cycles; i++) {
      top->i_key_valid = offer;
      top->i_start_valid = offer;
      top->i_in_valid = offer;
      top->i_out_ready = chance(50);
      top->i_tag_ready = chance(50);
      put_junk(top->i_key);
      put_junk(top->i_start_iv);
      put_junk(top->i_start_aad);
      top->i_start_blocks = uint16_t(1 + pick(kMaxBlocks));
      put_junk(top->i_in_data);
      top->i_clk = 0;
      top->eval();
      if (check && (top->o_start_ready || top->o_in_ready)) fail("a port is ready in reset");
      top->i_clk = 1;
      top->eval();
      tick_count();
    }
    top->i_rst_n = 1;
    clear_traffic();
    key_pulse = key_loaded = key_pulse_last = key_ready_last = false;
  }

  void tick_count() {
    cycle++;
    if (cycle >= kRunCycles) {
      std::printf("  watchdog: the run passed %llu cycles\n", (unsigned long long)kRunCycles);
      for (auto& f : failures) std::printf("       %s\n", f.c_str());
      std::printf("FAIL unit/spill_gcm\n");
      std::exit(1);
    }
  }

  void step() {
    drive();
    top->i_clk = 0;
    top->eval();
    sample();
    top->i_clk = 1;
    top->eval();
    tick_count();
  }

  void drive() {
    top->i_key_valid = key_pulse;
    if (key_pulse)
      put_bytes(top->i_key, key_next.data());
    else
      put_junk(top->i_key);

    // A start is held until taken. It meets a key load only before the first key, because
    // it cannot be taken then.
    if (!start_offered && started < messages.size() && (!key_pulse || !key_loaded)) {
      bool allowed = early_start || (!busy() && key_loaded && key_ready_last);
      if (allowed && chance(start_percent)) start_offered = true;
    }
    top->i_start_valid = start_offered;
    if (start_offered) {
      const Message& m = messages[started];
      put_bytes(top->i_start_iv, m.iv.data());
      put_bytes(top->i_start_aad, m.aad.data());
      top->i_start_decrypt = m.decrypt;
      top->i_start_blocks = uint16_t(m.blocks);
    } else {
      put_junk(top->i_start_iv);
      put_junk(top->i_start_aad);
      top->i_start_decrypt = pick(2);
      top->i_start_blocks = uint16_t(rng());
    }

    // input blocks, one stream over every message
    if (!in_offered && in_msg < messages.size()) {
      bool allowed = in_msg < started || (early_input && in_msg == started);
      bool want = burst_max ? in_burst.next(burst_max) : chance(in_percent);
      if (allowed && want) in_offered = true;
    }
    top->i_in_valid = in_offered;
    if (in_offered)
      put_bytes(top->i_in_data, &messages[in_msg].input[size_t(in_block) * kBlockBytes]);
    else
      put_junk(top->i_in_data);

    // sinks
    if (ready_after_valid) {
      top->i_out_ready = out_waited >= out_wait_needed;
      top->i_tag_ready = tag_waited >= tag_wait_needed;
    } else if (burst_max) {
      top->i_out_ready = out_burst.next(burst_max);
      top->i_tag_ready = tag_burst.next(burst_max);
    } else {
      top->i_out_ready = chance(out_percent);
      top->i_tag_ready = chance(tag_percent);
    }
  }

  void sample() {
    bool key_ready = top->o_key_ready;
    bool start_hs = top->i_start_valid && top->o_start_ready;
    bool in_hs = top->i_in_valid && top->o_in_ready;
    bool out_valid = top->o_out_valid;
    bool out_hs = out_valid && top->i_out_ready;
    bool tag_valid = top->o_tag_valid;
    bool tag_hs = tag_valid && top->i_tag_ready;
    Block out_data = get_block(top->o_out_data);
    Block tag_data = get_block(top->o_tag);

    // key and start readiness
    if (key_pulse_last && key_ready) fail("o_key_ready is 1 in the cycle after i_key_valid");
    if (!key_loaded && key_ready) fail("o_key_ready is 1 with no key loaded since reset");
    if (key_ready_last && !key_ready && !key_pulse_last) fail("o_key_ready fell without a key load");
    if (top->o_start_ready && !key_ready) fail("o_start_ready is 1 while o_key_ready is 0");
    if (top->o_start_ready && busy()) fail("o_start_ready is 1 during message " + std::to_string(tagged));
    if (top->i_key_valid) key_loaded = true;

    // outputs held while they wait
    if (out_held) {
      if (!out_valid)
        fail("o_out_valid fell before the block was taken");
      else if (out_data != out_held_data)
        fail("o_out_data changed while it waited, " + hex(out_held_data.data(), 16) + " then " +
             hex(out_data.data(), 16));
    }
    if (tag_held) {
      if (!tag_valid)
        fail("o_tag_valid fell before the tag was taken");
      else if (tag_data != tag_held_data)
        fail("o_tag changed while it waited");
    }

    // input
    if (in_hs) {
      if (!(in_msg < started || (start_hs && in_msg == started)))
        fail("input block " + std::to_string(in_block) + " of message " + std::to_string(in_msg) +
             " taken before its start");
      Message& m = messages[in_msg];
      if (in_block == 0) m.first_in_cycle = cycle;
      in_offered = false;
      in_total++;
      if (++in_block == m.blocks) {
        in_msg++;
        in_block = 0;
      }
    } else if (top->i_in_valid && in_total > 0 && in_msg < messages.size() && in_block > 0) {
      in_stalls++;
    }

    // output blocks, in input order
    if (out_valid && out_total >= in_total)
      fail("o_out_valid with no input block behind it (" + std::to_string(out_total) + " out, " +
           std::to_string(in_total) + " in)");
    if (out_hs && out_total < in_total) {
      Message& m = messages[out_msg];
      if (out_block == 0) m.first_out_cycle = cycle;
      m.last_out_cycle = cycle;
      m.seen_out.insert(m.seen_out.end(), out_data.begin(), out_data.end());
      const uint8_t* want = &m.expect_out[size_t(out_block) * kBlockBytes];
      if (std::memcmp(want, out_data.data(), kBlockBytes) != 0 && !m.out_mismatch) {
        m.out_mismatch = true;
        fail("message " + std::to_string(out_msg) + " block " + std::to_string(out_block) + " of " +
             std::to_string(m.blocks) + (m.decrypt ? " (decrypt)" : " (encrypt)") + ": expected " +
             hex(want, 16) + ", seen " + hex(out_data.data(), 16));
      }
      out_total++;
      if (++out_block == m.blocks) {
        out_msg++;
        out_block = 0;
      }
    }
    if (out_hs) {
      out_waited = 0;
      out_wait_needed = pick(4);
    } else if (out_valid) {
      out_waited++;
    }

    // tag, after the last output block was taken in an earlier cycle
    if (tag_valid && (tagged >= started || out_msg <= tagged))
      fail("o_tag_valid before the last output block of message " + std::to_string(tagged) + " was taken");
    if (tag_hs && tagged < started) {
      Message& m = messages[tagged];
      m.tag_cycle = cycle;
      m.seen_tag = tag_data;
      check_message(tagged);
      tagged++;
    }
    if (tag_hs) {
      tag_waited = 0;
      tag_wait_needed = pick(4);
    } else if (tag_valid) {
      tag_waited++;
    }

    // start last, so that the checks above see the state before the edge
    if (start_hs) {
      messages[started].start_cycle = cycle;
      started++;
      start_offered = false;
    }

    out_held = out_valid && !top->i_out_ready;
    tag_held = tag_valid && !top->i_tag_ready;
    out_held_data = out_data;
    tag_held_data = tag_data;
    key_ready_last = key_ready;
    key_pulse_last = top->i_key_valid;
  }

  // the tag against OpenSSL, and OpenSSL's decryption of what the engine produced
  void check_message(size_t index) {
    Message& m = messages[index];
    std::string name = "message " + std::to_string(index) + " (" + std::to_string(m.blocks) +
                       (m.decrypt ? " blocks, decrypt)" : " blocks, encrypt)");
    if (!m.reference_ok) {
      fail(name + ": OpenSSL did not give a reference");
      return;
    }
    if (m.seen_tag != m.expect_tag)
      fail(name + ": tag expected " + hex(m.expect_tag.data(), 16) + ", seen " + hex(m.seen_tag.data(), 16));
    if (m.seen_out.size() != m.input.size()) {
      fail(name + ": " + std::to_string(m.seen_out.size() / kBlockBytes) + " output blocks before the tag");
      return;
    }
    const Bytes& cipher = m.decrypt ? m.input : m.seen_out;
    const Bytes& plain = m.decrypt ? m.seen_out : m.input;
    Bytes opened;
    int verdict = gcm_open(m.key, m.iv.data(), m.aad.data(), kBlockBytes, cipher, opened, m.seen_tag.data());
    if (verdict < 0)
      fail(name + ": OpenSSL could not decrypt the engine's record");
    else if (verdict == 0)
      fail(name + ": OpenSSL rejects the engine's tag");
    else if (opened != plain)
      fail(name + ": OpenSSL's decryption differs from the plaintext");
  }

  bool run(uint64_t limit) {
    uint64_t begin = cycle;
    while (!done()) {
      step();
      if (cycle - begin > limit) {
        fail("watchdog: " + std::to_string(tagged) + " of " + std::to_string(messages.size()) +
             " messages tagged after " + std::to_string(limit) + " cycles (" + std::to_string(in_total) +
             " blocks in, " + std::to_string(out_total) + " out)");
        return false;
      }
    }
    return true;
  }

  template <typename Stop>
  bool run_until(Stop stop, uint64_t limit) {
    uint64_t begin = cycle;
    while (!stop()) {
      step();
      if (cycle - begin > limit) {
        fail("watchdog: the case's stop condition not reached in " + std::to_string(limit) + " cycles");
        return false;
      }
    }
    return true;
  }

  void pulse_key(const Key& key) {
    key_next = key;
    key_pulse = true;
    step();
    key_pulse = false;
  }

  // The key changes only between messages, because a load during one is not defined.
  bool load_key(const Key& key, bool wait) {
    if (!run(200000)) return false;
    pulse_key(key);
    if (!wait) return true;
    uint64_t begin = cycle;
    while (!top->o_key_ready || key_pulse_last) {
      step();
      if (cycle - begin > kKeyCycles) {
        fail("watchdog: o_key_ready still 0 " + std::to_string(kKeyCycles) + " cycles after i_key_valid");
        return false;
      }
    }
    key_cycles = cycle - begin + 1;
    return true;
  }

  void add(const Message& m) { messages.push_back(m); }
};

// A case that leaves traffic behind is followed by a reset and a reload of its key, so that
// the cases after it still run.
bool report(const char* name, Bench& b, bool ok) {
  bool pass = ok && b.failures.empty();
  std::printf("  %s %s (cycle %llu)\n", pass ? "ok  " : "fail", name, (unsigned long long)b.cycle);
  for (auto& f : b.failures) std::printf("       %s\n", f.c_str());
  b.failures.clear();
  if (b.done()) {
    b.clear_traffic();
  } else if (b.key_loaded) {
    b.reset(3, false);
    b.load_key(b.key_next, true);
  }
  b.failures.clear();
  return pass;
}

// standard vectors

const char* const kFipsKey = "000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f";
const char* const kFipsPlain = "00112233445566778899aabbccddeeff";
const char* const kFipsCipher = "8ea2b7ca516745bfeafc49904b496089";

struct GcmVector {
  const char* key;
  const char* iv;
  const char* aad;
  const char* plain;
  const char* cipher;
  const char* tag;
};

// test cases 13 to 16 of the GCM specification, AES-256 with a 96-bit IV
const char* const kGcmKey = "feffe9928665731c6d6a8f9467308308feffe9928665731c6d6a8f9467308308";
const char* const kGcmIv = "cafebabefacedbaddecaf888";
const char* const kGcmPlain =
    "d9313225f88406e5a55909c5aff5269a86a7a9531534f7da2e4c303d8a318a72"
    "1c3c0c95956809532fcf0e2449a6b525b16aedf5aa0de657ba637b391aafd255";
const char* const kGcmCipher =
    "522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa"
    "8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662898015ad";
const char* const kZeroKey = "0000000000000000000000000000000000000000000000000000000000000000";
const char* const kZeroIv = "000000000000000000000000";
const char* const kZeroBlock = "00000000000000000000000000000000";

const GcmVector kGcmVectors[] = {
    {kZeroKey, kZeroIv, "", "", "", "530f8afbc74536b9a963b4f1c4cb738b"},
    {kZeroKey, kZeroIv, "", kZeroBlock, "cea7403d4d606b6e074ec5d3baf39d18", "d0d1c8a799996bf0265b98b5d48ab919"},
    {kGcmKey, kGcmIv, "", kGcmPlain, kGcmCipher, "b094dac5d93471bdec1a502270e3cc6c"},
    {kGcmKey, kGcmIv, "feedfacedeadbeeffeedfacedeadbeefabaddad2",
     "d9313225f88406e5a55909c5aff5269a86a7a9531534f7da2e4c303d8a318a72"
     "1c3c0c95956809532fcf0e2449a6b525b16aedf5aa0de657ba637b39",
     "522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa"
     "8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662",
     "76fc6ece0f4e1768cddf8853bb2d551b"},
};

// the reference itself against FIPS 197 and the GCM specification
bool check_reference() {
  bool ok = true;
  Key key = array_of<32>(kFipsKey);
  Bytes plain = from_hex(kFipsPlain);
  uint8_t cipher[32];
  int len = 0;
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  if (!ctx || EVP_EncryptInit_ex(ctx, EVP_aes_256_ecb(), nullptr, key.data(), nullptr) != 1 ||
      EVP_CIPHER_CTX_set_padding(ctx, 0) != 1 || EVP_EncryptUpdate(ctx, cipher, &len, plain.data(), 16) != 1 ||
      len != 16 || hex(cipher, 16) != kFipsCipher) {
    std::printf("       OpenSSL AES-256 differs from FIPS 197 C.3\n");
    ok = false;
  }
  EVP_CIPHER_CTX_free(ctx);

  int index = 13;
  for (const GcmVector& v : kGcmVectors) {
    Key k = array_of<32>(v.key);
    Iv iv = array_of<12>(v.iv);
    Bytes aad = from_hex(v.aad), p = from_hex(v.plain), c;
    uint8_t tag[16];
    if (!gcm_seal(k, iv.data(), aad.data(), aad.size(), p, c, tag) || hex(c.data(), c.size()) != v.cipher ||
        hex(tag, 16) != v.tag) {
      std::printf("       OpenSSL AES-256-GCM differs from test case %d of the GCM specification\n", index);
      ok = false;
    }
    index++;
  }
  return ok;
}

Message vector_message(const char* key, const char* iv, const Block& aad, const char* input, bool decrypt) {
  Message m;
  m.key = array_of<32>(key);
  m.iv = array_of<12>(iv);
  m.aad = aad;
  m.decrypt = decrypt;
  m.input = from_hex(input);
  m.blocks = uint32_t(m.input.size() / kBlockBytes);
  predict(m);
  return m;
}

// the engine's output blocks against the ciphertext typed from the standard
void check_typed(Bench& b, size_t index, const char* want, const char* what) {
  const Message& m = b.messages[index];
  if (hex(m.seen_out.data(), m.seen_out.size()) != want)
    b.fail(std::string(what) + ": expected " + want + ", seen " + hex(m.seen_out.data(), m.seen_out.size()));
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) rng.seed(std::stoull(argv[i] + 6));
  Bench b;
  b.top->i_rst_n = 0;
  b.top->i_clk = 0;
  b.top->eval();
  b.reset(5, false);
  bool pass = true;

  pass &= report("reference against FIPS 197 C.3 and GCM test cases 13 to 16", b, check_reference());

  // nothing starts before the first key, and the start waiting meets the key load
  Key first = random_key();
  b.add(make_message(first, 3, false));
  b.early_start = true;
  for (int i = 0; i < 200; i++) b.step();
  if (b.started != 0) b.fail("a message started with no key loaded");
  b.pulse_key(first);
  b.early_start = false;
  pass &= report("no start before a key", b, b.run(2000));

  // FIPS 197 key, then GCM test cases 14 and 15 (ciphertext only, since the AAD differs)
  Block zero_aad{};
  Block aad16 = array_of<16>("feedfacedeadbeeffeedfacedeadbeef");
  bool ok = b.load_key(array_of<32>(kFipsKey), true);
  b.add(vector_message(kFipsKey, "000000000000000000000000", zero_aad, kFipsPlain, false));
  b.add(vector_message(kFipsKey, "cafebabefacedbaddecaf888", aad16, kFipsCipher, true));
  std::printf("  o_key_ready %llu cycles after i_key_valid\n", (unsigned long long)b.key_cycles);
  ok = ok && b.run(2000);
  pass &= report("FIPS 197 C.3 key", b, ok);

  ok = b.load_key(array_of<32>(kZeroKey), true);
  b.add(vector_message(kZeroKey, kZeroIv, zero_aad, kZeroBlock, false));
  b.add(vector_message(kZeroKey, kZeroIv, zero_aad, "cea7403d4d606b6e074ec5d3baf39d18", true));
  ok = ok && b.run(2000);
  if (ok) {
    check_typed(b, 0, "cea7403d4d606b6e074ec5d3baf39d18", "test case 14 ciphertext");
    check_typed(b, 1, kZeroBlock, "test case 14 plaintext");
  }
  pass &= report("GCM test case 14", b, ok);

  ok = b.load_key(array_of<32>(kGcmKey), true);
  b.add(vector_message(kGcmKey, kGcmIv, aad16, kGcmPlain, false));
  b.add(vector_message(kGcmKey, kGcmIv, aad16, kGcmCipher, true));
  b.add(vector_message(kGcmKey, kGcmIv, zero_aad, kGcmPlain, false));
  ok = ok && b.run(2000);
  if (ok) {
    check_typed(b, 0, kGcmCipher, "test case 15 ciphertext");
    check_typed(b, 1, kGcmPlain, "test case 15 plaintext");
    check_typed(b, 2, kGcmCipher, "test case 15 ciphertext, zero AAD");
    if (b.messages[0].seen_tag == b.messages[2].seen_tag) b.fail("the tag does not depend on the AAD");
  }
  pass &= report("GCM test case 15", b, ok);

  // random records of the listed lengths, at full rate
  Key key = random_key();
  ok = b.load_key(key, true);
  for (uint32_t blocks : {1u, 2u, 15u, 16u, 17u, 255u})
    for (bool decrypt : {false, true}) b.add(make_message(key, blocks, decrypt));
  ok = ok && b.run(20000);
  pass &= report("lengths 1 to 255 blocks", b, ok);

  // a 64 KB record each way, under backpressure
  b.set_gaps(50, 70, 70, 50);
  b.add(make_message(key, 4096, false));
  b.add(make_message(key, 4096, true));
  ok = b.run(60000);
  pass &= report("64 KB records under backpressure", b, ok);

  // throughput with no gaps
  b.set_gaps(100, 100, 100, 100);
  b.in_stalls = 0;
  b.add(make_message(key, 4096, false));
  ok = b.run(20000);
  if (ok) {
    const Message& m = b.messages.back();
    uint64_t latency = m.first_out_cycle - m.first_in_cycle;
    uint64_t span = m.last_out_cycle - m.first_in_cycle + 1;
    std::printf("  4096 blocks in %llu cycles from the first input to the last output, latency %llu, "
                "start to first input %llu, last output to tag %llu, %llu input stalls\n",
                (unsigned long long)span, (unsigned long long)latency,
                (unsigned long long)(m.first_in_cycle - m.start_cycle),
                (unsigned long long)(m.tag_cycle - m.last_out_cycle), (unsigned long long)b.in_stalls);
    if (span > 4096 + latency + kThroughputSlack)
      b.fail("4096 blocks took " + std::to_string(span) + " cycles, more than 4096 + latency " +
             std::to_string(latency) + " + " + std::to_string(kThroughputSlack));
  }
  pass &= report("throughput", b, ok);

  // back-to-back messages, the next start offered while the last one runs
  b.early_start = true;
  for (int n = 0; n < 40; n++) b.add(make_message(key, 1 + pick(8), chance(50)));
  uint64_t begin = b.cycle;
  ok = b.run(20000);
  uint64_t blocks = 0;
  for (auto& m : b.messages) blocks += m.blocks;
  if (ok) std::printf("  40 messages, %llu blocks, in %llu cycles\n", (unsigned long long)blocks,
                      (unsigned long long)(b.cycle - begin));
  pass &= report("back-to-back messages", b, ok);

  // random gaps everywhere, with starts and input offered early
  b.set_gaps(30, 60, 60, 40);
  b.early_input = true;
  for (int n = 0; n < 60; n++) b.add(make_message(key, 1 + pick(40), chance(50)));
  ok = b.run(60000);
  pass &= report("random gaps and early offers", b, ok);

  // input and output stopped for up to 200 cycles at a time, so the engine fills up
  b.early_input = false;
  b.set_gaps(100, 100, 100, 100);
  b.burst_max = 200;
  for (int n = 0; n < 12; n++) b.add(make_message(key, 1 + pick(300), chance(50)));
  ok = b.run(40000);
  b.burst_max = 0;
  pass &= report("long stalls", b, ok);

  // ready only after valid, so a valid that waits on its ready hangs
  b.early_input = false;
  b.early_start = false;
  b.set_gaps(100, 80, 100, 100);
  b.ready_after_valid = true;
  for (int n = 0; n < 20; n++) b.add(make_message(key, 1 + pick(20), chance(50)));
  ok = b.run(20000);
  b.ready_after_valid = false;
  pass &= report("ready after valid", b, ok);

  // a new key changes the tag of the same message, and the old one gives it back
  Key other = random_key();
  b.set_gaps(100, 100, 100, 100);
  Message same = make_message(key, 17, false);
  Message same_other = same;
  same_other.key = other;
  predict(same_other);
  b.add(same);
  ok = b.run(2000) && b.load_key(other, true);
  b.add(same_other);
  ok = ok && b.run(2000) && b.load_key(key, true);
  b.add(same);
  ok = ok && b.run(2000);
  if (ok) {
    if (b.messages[0].seen_tag == b.messages[1].seen_tag) b.fail("the tag did not change with the key");
    if (b.messages[0].seen_tag != b.messages[2].seen_tag) b.fail("the tag changed after the key was loaded again");
  }
  pass &= report("new key after messages", b, ok);

  // starts offered from the cycle after the key load
  b.early_start = true;
  b.set_gaps(100, 80, 80, 80);
  ok = b.load_key(other, false);
  for (int n = 0; n < 4; n++) b.add(make_message(other, 1 + pick(6), chance(50)));
  ok = ok && b.run(5000);
  b.early_start = false;
  pass &= report("start offered during key expansion", b, ok);

  // reset in mid message, then a key load in the first cycle after it
  for (int trial = 0; trial < 4; trial++) {
    b.set_gaps(70, 80, 70, 30);
    b.add(make_message(b.key_next, 255, chance(50)));
    uint64_t stop_at = 1 + pick(200);
    ok = b.run_until([&] { return b.out_total >= stop_at; }, 5000);
    for (int i = pick(20); i > 0; i--) b.step();
    b.reset(1 + pick(3), true);
    Key fresh = random_key();
    b.early_start = (trial % 2) == 1;
    b.add(make_message(fresh, 1 + pick(40), chance(50)));
    b.pulse_key(fresh);
    ok = ok && b.run(5000);
    b.early_start = false;
    pass &= report(("reset in mid message " + std::to_string(trial)).c_str(), b, ok);
  }

  // reset while the tag waits, and during key expansion
  b.set_gaps(100, 100, 100, 0);
  b.add(make_message(b.key_next, 3, true));
  ok = b.run_until([&] { return bool(b.top->o_tag_valid) && b.out_total == 3; }, 2000);
  for (int i = 0; i < 5; i++) b.step();
  b.reset(2, true);
  b.set_gaps(100, 100, 100, 100);
  ok = ok && b.load_key(key, false);
  for (int i = 0; i < 3; i++) b.step();
  b.reset(3, true, true);
  b.early_start = true;
  b.add(make_message(key, 5, false));
  for (int i = 0; i < 300; i++) b.step();
  if (b.started != 0) b.fail("a message started after reset with no key loaded");
  b.pulse_key(key);
  b.early_start = false;
  b.add(make_message(key, 5, true));
  ok = ok && b.run(2000);
  pass &= report("reset with the tag waiting and during key expansion", b, ok);

  // the longest message, every bit of i_start_blocks set
  b.set_gaps(100, 100, 100, 100);
  b.add(make_message(key, kMaxBlocks, true));
  ok = b.run(80000);
  pass &= report("65535 blocks", b, ok);

  std::printf("  %llu cycles\n", (unsigned long long)b.cycle);
  if (pass) {
    std::printf("PASS unit/spill_gcm\n");
    return 0;
  }
  std::printf("FAIL unit/spill_gcm\n");
  return 1;
}
