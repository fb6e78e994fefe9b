#include <cstdio>

#include "support.h"

namespace wdw {
namespace {

// a started engine with one queue for the jobs of one curve
struct CurveRun {
  // a latency given fixes the memory timing
  CurveRun(Bench& bench_ref, int code, int queue, uint8_t tenant, uint32_t latency = 0)
      : bench(bench_ref),
        world(bench_ref),
        class_code(code),
        curve(curve_for_class(code)),
        b(class_info(code).bytes),
        q(queue) {
    world.start();
    if (latency) fixed_timing(bench, latency);
    world.queue(q, tenant);
  }

  void setup_key(int handle, const BIGNUM* d) { setup_ec_key(world, q, class_code, handle, d); }
  Descriptor sign(int handle, const Bytes& digest, const BIGNUM* nonce, const BIGNUM* d = nullptr) {
    return ecdsa_sign_job(world, class_code, handle, digest, nonce, d);
  }
  Done run(const Descriptor& desc, uint8_t expected) { return world.run(q, desc, expected); }
  Bn nonce() { return random_scalar(bench, class_code); }
  Bn last() const { return bn_minus(curve.n.get(), 1); }
  Point public_key(const BIGNUM* d) const { return scalar_mult(curve, d, generator(curve)); }

  Done sign_and_check(int handle, const Bytes& digest, const BIGNUM* nonce, const Point& key) {
    Done done = run(sign(handle, digest, nonce), ST_OK);
    expect_valid_signature(world, done, class_code, digest, key);
    return done;
  }

  Bench& bench;
  World world;
  const int class_code;
  const Curve& curve;
  const size_t b;
  const int q;
};

Bn mod_mul(const BIGNUM* a, const BIGNUM* b, const BIGNUM* m) {
  Bn out = bn_new();
  BN_mod_mul(out.get(), a, b, m, bn_ctx());
  return out;
}

Bn x_mod_n(const Curve& curve, const BIGNUM* k) {
  Point kg = scalar_mult(curve, k, generator(curve));
  Bn r = bn_new();
  BN_nnmod(r.get(), kg.x.get(), curve.n.get(), bn_ctx());
  return r;
}

void ecdsa_sign_case(Bench& bench, int class_code) {
  CurveRun run(bench, class_code, 36, 0x64);
  const BIGNUM* n = run.curve.n.get();
  const size_t b = run.b;

  // d in the buffer, signing a 64-byte hash that the host cut to B bytes
  EcKey key = case_ec_key(class_code, 1);
  Bytes hash = bench.rng.bytes(64);
  Bytes digest(hash.begin(), hash.begin() + static_cast<long>(b));
  Bn nonce = run.nonce();
  Done done = run.run(run.sign(0, digest, nonce.get(), key.d.get()), ST_OK);
  expect_valid_signature(run.world, done, class_code, hash, key.q);

  // d and the nonce must lie in [1, n - 1], and a key in the buffer names no handle
  run.setup_key(44, case_ec_key(class_code, 0).d.get());
  run.run(run.sign(0, bench.rng.bytes(b), nonce.get(), bn_word(0).get()), ST_RANGE);
  run.run(run.sign(0, bench.rng.bytes(b), nonce.get(), n), ST_RANGE);
  run.run(run.sign(0, bench.rng.bytes(b), bn_word(0).get(), bn_word(0).get()), ST_RANGE);
  Descriptor named = run.sign(0, bench.rng.bytes(b), nonce.get(), bn_word(5).get());
  named.handle = 44;
  run.run(named, ST_MALFORMED);
  run.run(run.sign(44, bench.rng.bytes(b), bn_word(0).get()), ST_RANGE);
  run.run(run.sign(44, bench.rng.bytes(b), n), ST_RANGE);
  run.run(run.sign(46, bench.rng.bytes(b), nonce.get()), ST_KEY_INVALID);
  run.world.finish_test();
}

// nonces 1 and n - 1 are signed in the constant-time runs
void ecdsa_edges_case(Bench& bench, int class_code) {
  CurveRun run(bench, class_code, 20, 0x44);
  const BIGNUM* n = run.curve.n.get();

  // d = n - 1, whose public point is -G, with digest n, which reduces to 0
  Bn last = run.last();
  run.setup_key(31, last.get());
  run.sign_and_check(31, bn_to_be(n, run.b), run.nonce().get(), run.public_key(last.get()));

  // on P-256, z = -r d makes z + r d and so s zero
  if (class_code != C256) {
    run.world.finish_test();
    return;
  }
  EcKey key = case_ec_key(class_code, 2);
  run.setup_key(30, key.d.get());
  Bn k = run.nonce();
  Bn rd = mod_mul(x_mod_n(run.curve, k.get()).get(), key.d.get(), n);
  Bn z = bn_new();
  BN_mod_sub(z.get(), n, rd.get(), n, bn_ctx());
  run.run(run.sign(30, bn_to_be(z.get(), run.b), k.get()), ST_RESULT_ZERO);
  run.world.finish_test();
}

template <typename Verify>
void verify_special(CurveRun& run, const EcKey& key, const Bytes& r, const Bytes& s, Verify& verify) {
  const BIGNUM* n = run.curve.n.get();
  const size_t b = run.b;
  const BIGNUM* qx = key.q.x.get();
  const BIGNUM* qy = key.q.y.get();
  Bn k = run.nonce();

  // with z = r d the two ladder results are equal and the addition doubles
  Bn rk = x_mod_n(run.curve, k.get());
  Bn z = mod_mul(rk.get(), key.d.get(), n);
  Bn two_z = bn_new();
  BN_mod_add(two_z.get(), z.get(), z.get(), n, bn_ctx());
  Bn kinv = bn_new();
  BN_mod_inverse(kinv.get(), k.get(), n, bn_ctx());
  Bn doubled_s = mod_mul(two_z.get(), kinv.get(), n);
  const uint64_t doubled =
      verify(bn_to_be(z.get(), b), bn_to_be(rk.get(), b), bn_to_be(doubled_s.get(), b), qx, qy, ST_OK);

  // with z = -r d the two ladder results cancel and the sum is at infinity
  Bn negative = bn_new();
  BN_mod_sub(negative.get(), n, z.get(), n, bn_ctx());
  const uint64_t cancelled = verify(bn_to_be(negative.get(), b), r, s, qx, qy, ST_SIG_INVALID);

  // digest 0 runs the generator ladder with scalar 0
  Signature zero_digest = ecdsa_sign(run.curve, key.d.get(), bn_word(0).get(), k.get());
  const uint64_t zero =
      verify(Bytes(b, 0), bn_to_be(zero_digest.r.get(), b), bn_to_be(zero_digest.s.get(), b), qx, qy, ST_OK);

  // equal time holds for verifies that end with OK, so the failed one is only reported
  std::printf("%s verify took %llu cycles with a doubling, %llu with digest 0 and %llu at infinity\n",
              curve_label(run.class_code), static_cast<unsigned long long>(doubled),
              static_cast<unsigned long long>(zero), static_cast<unsigned long long>(cancelled));
  if (doubled != zero)
    fail(std::string(curve_label(run.class_code)) + " verify took " + std::to_string(doubled) +
         " cycles with a doubling and " + std::to_string(zero) + " with digest 0");
}

// the ordinary cases, or the sums that double, cancel or start from scalar 0 with a fixed memory timing
void ecdsa_verify_case(Bench& bench, int class_code, bool special) {
  CurveRun run(bench, class_code, 22, 0x45, special ? 20 : 0);
  const Curve& curve = run.curve;
  const size_t b = run.b;
  EcKey key = case_ec_key(class_code, 3);
  const BIGNUM* qx = key.q.x.get();
  const BIGNUM* qy = key.q.y.get();

  // every verdict is the model's status, and OK exactly when OpenSSL accepts
  auto verify = [&](const Bytes& digest, const Bytes& r, const Bytes& s, const BIGNUM* x, const BIGNUM* y,
                    uint8_t expected) {
    std::printf("%s verify z=%s r=%s s=%s Qx=%s Qy=%s, expected %s\n", curve_label(class_code), to_hex(digest).c_str(),
                to_hex(r).c_str(), to_hex(s).c_str(), bn_to_hex(x).c_str(), bn_to_hex(y).c_str(),
                status_name(expected));
    const uint64_t cycles = timed_job(run.world, run.q, ecdsa_verify_job(run.world, class_code, digest, r, s, x, y),
                                      expected);
    const bool accepted = evp_ecdsa_accepts(class_code, digest, r, s, x, y);
    if (accepted != (expected == ST_OK))
      fail(std::string(curve_label(class_code)) + " verify of r=" + to_hex(r) + " s=" + to_hex(s) + " ended with " +
           status_name(expected) + " while OpenSSL " + (accepted ? "accepts" : "refuses"));
    return cycles;
  };

  // a signature from the model with a seeded nonce, so that every run is the same
  Bytes digest = bench.rng.bytes(b);
  Bn k = run.nonce();
  Signature good = ecdsa_sign(curve, key.d.get(), bn_from_be(digest).get(), k.get());
  const Bytes r = bn_to_be(good.r.get(), b), s = bn_to_be(good.s.get(), b);
  if (!evp_ecdsa_accepts(class_code, digest, r, s, qx, qy)) fail("OpenSSL refuses the model's signature");
  if (special) {
    verify_special(run, key, r, s, verify);
    run.world.finish_test();
    return;
  }

  // a good and a tampered signature, on P-384 only in the sums run
  if (class_code == C256) {
    verify(digest, r, s, qx, qy, ST_OK);
    Bytes tampered = digest;
    tampered[bench.rng.below(static_cast<uint32_t>(b))] ^= static_cast<uint8_t>(1u << bench.rng.below(8));
    verify(tampered, r, s, qx, qy, ST_SIG_INVALID);
  }

  // signature components outside [1, n - 1]
  const Bytes zero(b, 0), order = bn_to_be(curve.n.get(), b);
  verify(digest, zero, s, qx, qy, ST_SIG_INVALID);
  verify(digest, order, s, qx, qy, ST_SIG_INVALID);
  verify(digest, r, zero, qx, qy, ST_SIG_INVALID);
  verify(digest, r, order, qx, qy, ST_SIG_INVALID);

  // public coordinates at or above p, and points off the curve
  verify(digest, r, s, curve.p.get(), qy, ST_RANGE);
  Bn wrapped = bn_new();
  BN_add(wrapped.get(), qy, curve.p.get());
  if (BN_num_bytes(wrapped.get()) > static_cast<int>(b)) wrapped = bn_plus(curve.p.get(), 1);
  verify(digest, r, s, qx, wrapped.get(), ST_RANGE);
  Bn off = bn_new();
  BN_mod_add(off.get(), qy, bn_word(1).get(), curve.p.get(), bn_ctx());
  verify(digest, r, s, qx, off.get(), ST_POINT_INVALID);
  verify(digest, r, s, bn_word(0).get(), bn_word(0).get(), ST_POINT_INVALID);

  // a bad point is reported before a bad signature component
  verify(digest, zero, s, qx, off.get(), ST_POINT_INVALID);
  verify(digest, r, order, curve.p.get(), qy, ST_RANGE);
  run.world.finish_test();
}

void ecdsa_dma_case(Bench& bench, int class_code) {
  CurveRun run(bench, class_code, 50, 0x41);
  World& world = run.world;
  world.queue(51, 0x42);
  const size_t b = run.b;
  EcKey mine = case_ec_key(class_code, 4), other = case_ec_key(class_code, 5);
  run.setup_key(12, mine.d.get());
  setup_ec_key(world, 51, class_code, 13, other.d.get());

  // an error beat in the operand, an error on the result, and a clean sign of another tenant beside them
  Bn nonce = run.nonce();
  Descriptor read_fault = run.sign(12, bench.rng.bytes(b), nonce.get());
  const uint64_t beat = read_fault.in_addr + 16 * bench.rng.below(static_cast<uint32_t>(2 * b / 16));
  bench.axi.faults.push_back(FaultRange{beat, beat + 16, kRespSlverr, true, false});
  Descriptor write_fault = run.sign(12, bench.rng.bytes(b), nonce.get());
  bench.axi.faults.push_back(FaultRange{write_fault.out_addr + 16 * bench.rng.below(static_cast<uint32_t>(b / 8)),
                                        write_fault.out_addr + 2 * b, kRespDecerr, false, true});
  Bytes digest = bench.rng.bytes(b);
  Descriptor clean = run.sign(13, digest, nonce.get());

  world.submit(50, read_fault);
  world.submit(50, write_fault);
  world.submit(51, clean);
  for (const Done& done : world.host.wait_all({50, 51}, 3, 5000000)) {
    world.check(done);
    if (done.desc.cookie == read_fault.cookie) expect_status(done, ST_DMA_READ);
    if (done.desc.cookie == write_fault.cookie) expect_status(done, ST_DMA_WRITE);
    if (done.desc.cookie == clean.cookie) expect_valid_signature(world, done, class_code, digest, other.q);
  }
  bench.axi.faults.clear();
  expect(bench.read(reg::queue(50, reg::Q_ERROR)) == 0, "a job error halted the queue");
  world.finish_test();
}

struct TimedSign {
  Bn d;
  Bytes digest;
  Bn nonce;
};

// every sign of one flag setting takes the cycles of the first, and each signature verifies
void expect_same_time(CurveRun& run, const std::vector<TimedSign>& signs, bool in_buffer) {
  uint64_t reference = 0;
  for (const TimedSign& entry : signs) {
    if (!in_buffer) run.setup_key(5, entry.d.get());
    Descriptor desc = run.sign(5, entry.digest, entry.nonce.get(), in_buffer ? entry.d.get() : nullptr);
    const uint64_t cycles = timed_job(run.world, run.q, desc);
    std::printf("%s ECDSA sign, key %s, d=%s nonce=%s: %llu cycles\n", curve_label(run.class_code),
                in_buffer ? "in the buffer" : "in a slot", bn_to_hex(entry.d.get()).c_str(),
                bn_to_hex(entry.nonce.get()).c_str(), static_cast<unsigned long long>(cycles));
    Done done{};
    done.desc = desc;
    expect_valid_signature(run.world, done, run.class_code, entry.digest, run.public_key(entry.d.get()));
    if (!reference) reference = cycles;
    else if (cycles != reference)
      fail(std::string(curve_label(run.class_code)) + " sign took " + std::to_string(cycles) + " cycles, the first " +
           std::to_string(reference));
    if (!in_buffer) run.run(run.world.key_delete(5), ST_OK);
  }
}

// nonce 1 with digest 0 and nonce n - 1 with a digest above n from a slot, and d = 1 and a random d from the buffer
void ecdsa_constant_time_case(Bench& bench, int class_code, bool in_slot, bool in_buffer) {
  CurveRun run(bench, class_code, 0, 1, 20);
  const size_t b = run.b;
  if (in_slot) {
    EcKey key = case_ec_key(class_code, 6);
    std::vector<TimedSign> slot;
    slot.push_back(TimedSign{bn_copy(key.d.get()), Bytes(b, 0), bn_word(1)});
    slot.push_back(TimedSign{run.last(), Bytes(b, 0xFF), run.last()});
    expect_same_time(run, slot, false);
  }

  if (in_buffer) {
    std::vector<TimedSign> buffer;
    buffer.push_back(TimedSign{bn_word(1), Bytes(b, 0xFF), run.nonce()});
    buffer.push_back(TimedSign{run.nonce(), bench.rng.bytes(b), run.last()});
    expect_same_time(run, buffer, true);
  }
  run.world.finish_test();
}

// 64-bit entropy words of a value, the most significant first
std::vector<uint64_t> entropy_words(const BIGNUM* value, size_t bytes) {
  Bytes data = bn_to_be(value, bytes);
  std::vector<uint64_t> words;
  for (size_t i = 0; i < bytes; i += 8) {
    uint64_t word = 0;
    for (size_t j = 0; j < 8; j++) word = word << 8 | data[i + j];
    words.push_back(word);
  }
  return words;
}

std::string words_hex(const std::vector<uint64_t>& words) {
  std::string text;
  char buffer[20];
  for (uint64_t word : words) {
    std::snprintf(buffer, sizeof buffer, "%s%016llx", text.empty() ? "" : " ", static_cast<unsigned long long>(word));
    text += buffer;
  }
  return text;
}

// a sign from the slot whose first entropy words are the given ones, and which must take exactly expected words
uint64_t entropy_sign(CurveRun& run, int handle, const Point& key, const std::vector<uint64_t>& words,
                      size_t expected) {
  EntropySource& entropy = run.bench.entropy;

  // the source already holds a random word for the next job, which would come first
  entropy.withdraw();
  entropy.queued = words;
  const size_t before = entropy.taken.size();
  std::printf("%s sign with the entropy words %s\n", curve_label(run.class_code), words_hex(words).c_str());
  Bytes digest = run.bench.rng.bytes(run.b);
  Descriptor desc = run.sign(handle, digest, run.nonce().get());
  const uint64_t cycles = timed_job(run.world, run.q, desc);
  Done done{};
  done.desc = desc;
  expect_valid_signature(run.world, done, run.class_code, digest, key);

  const size_t drawn = entropy.taken.size() - before;
  std::printf("entropy words taken by the sign: %zu, expected %zu\n", drawn, expected);
  const size_t chosen = std::min(drawn, words.size());
  std::vector<uint64_t> first(entropy.taken.begin() + static_cast<long>(before),
                              entropy.taken.begin() + static_cast<long>(before + chosen));
  expect(std::equal(first.begin(), first.end(), words.begin()),
         "the sign took " + words_hex(first) + " before the chosen words");
  expect(drawn == expected,
         "the sign took " + std::to_string(drawn) + " entropy words, " + std::to_string(expected) + " expected");
  entropy.queued.clear();
  return cycles;
}

constexpr uint64_t kSignLimit = 450000;

}  // namespace

WDW_TEST(ecdsa_p256) { ecdsa_sign_case(bench, C256); }
WDW_TEST(ecdsa_p384) { ecdsa_sign_case(bench, C384); }
WDW_TEST(ecdsa_sign_edges_p256) { ecdsa_edges_case(bench, C256); }
WDW_TEST(ecdsa_sign_edges_p384) { ecdsa_edges_case(bench, C384); }
WDW_TEST(ecdsa_verify_p256) { ecdsa_verify_case(bench, C256, false); }
WDW_TEST(ecdsa_verify_p384) { ecdsa_verify_case(bench, C384, false); }
WDW_TEST(ecdsa_verify_sums_p256) { ecdsa_verify_case(bench, C256, true); }
WDW_TEST(ecdsa_verify_sums_p384) { ecdsa_verify_case(bench, C384, true); }
WDW_TEST(ecdsa_dma_errors) { ecdsa_dma_case(bench, C256); }
WDW_TEST(ecdsa_constant_time_p256) { ecdsa_constant_time_case(bench, C256, true, true); }
WDW_TEST(ecdsa_constant_time_p384) { ecdsa_constant_time_case(bench, C384, true, false); }
WDW_TEST(ecdsa_constant_time_p384_buffer) { ecdsa_constant_time_case(bench, C384, false, true); }

// the performance limits assume a memory latency of at most 100 cycles
WDW_TEST(top_p256_sign_cycles) {
  CurveRun run(bench, C256, 0, 1, 100);
  EcKey key = case_ec_key(C256, 7);
  run.setup_key(8, key.d.get());
  Bytes digest = bench.rng.bytes(32);
  Bn nonce = run.nonce();
  const size_t words = bench.entropy.taken.size();
  Descriptor desc = run.sign(8, digest, nonce.get());
  const uint64_t cycles = timed_job(run.world, 0, desc);
  std::printf("P-256 ECDSA sign: %llu cycles from TAIL write to completion record, target at most %llu\n",
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(kSignLimit));
  if (cycles > kSignLimit) fail("P-256 sign took " + std::to_string(cycles) + " cycles");

  // one word of rho and four of beta
  const size_t drawn = bench.entropy.taken.size() - words;
  std::printf("entropy words taken by the sign: %zu\n", drawn);
  expect(drawn == 5, "the sign took " + std::to_string(drawn) + " entropy words, rho and beta need five");
  run.world.finish_test();
}

// rho is the first word of a sign and beta the next B / 8, and a beta that is zero modulo n is drawn again
WDW_TEST(ecdsa_sign_entropy_p256) {
  CurveRun run(bench, C256, 9, 0x52, 20);
  EcKey key = case_ec_key(C256, 12);
  run.setup_key(14, key.d.get());
  const BIGNUM* n = run.curve.n.get();

  // rho = 2^64 - 1 and beta = 2^64 are taken as drawn
  const uint64_t ones = ~uint64_t{0};
  const uint64_t single = entropy_sign(run, 14, key.q, {ones, 0, 0, 1, 0}, 5);

  // rho = 0 is taken, beta = 0 and beta = n are drawn again, and beta = n + 1 is taken
  std::vector<uint64_t> words = {0, 0, 0, 0, 0};
  for (uint64_t word : entropy_words(n, run.b)) words.push_back(word);
  Bn above = bn_plus(n, 1);
  for (uint64_t word : entropy_words(above.get(), run.b)) words.push_back(word);
  const uint64_t redrawn = entropy_sign(run, 14, key.q, words, 13);

  // beta = 2^256 - 1 is taken, with rho = 0 again
  words.assign(5, ones);
  words[0] = 0;
  const uint64_t top = entropy_sign(run, 14, key.q, words, 5);
  if (top != single)
    fail("signs that drew beta once took " + std::to_string(single) + " and " + std::to_string(top) + " cycles");

  if (redrawn <= single)
    fail("a sign that drew beta three times took " + std::to_string(redrawn) + " cycles, one that drew it once " +
         std::to_string(single));
  run.world.finish_test();
}

WDW_TEST(top_p256_sign_x4) {
  CurveRun run(bench, C256, 3, 0x70, 100);
  World& world = run.world;
  const int queues[4] = {3, 17, 40, 62};
  std::vector<EcKey> keys;
  for (int i = 0; i < 4; i++) {
    world.queue(queues[i], static_cast<uint8_t>(0x70 + i));
    keys.push_back(case_ec_key(C256, 8 + i));
    setup_ec_key(world, queues[i], C256, 20 + i, keys[i].d.get());
  }

  Bn nonce = run.nonce();
  const uint64_t alone = timed_job(world, queues[0], run.sign(20, bench.rng.bytes(32), nonce.get()));
  std::printf("P-256 ECDSA sign alone: %llu cycles\n", static_cast<unsigned long long>(alone));

  // fresh deficits, all four descriptors in place, then the doorbells back to back
  std::vector<Bytes> digests;
  uint64_t start[4];
  for (int i = 0; i < 4; i++) world.queue(queues[i], static_cast<uint8_t>(0x70 + i));
  for (int i = 0; i < 4; i++) {
    digests.push_back(bench.rng.bytes(32));
    world.submit(queues[i], run.sign(20 + i, digests[i], run.nonce().get()), false);
  }
  for (int i = 0; i < 4; i++) {
    world.host.doorbell(queues[i]);
    start[i] = bench.cycle();
  }
  std::vector<Done> dones;
  bench.wait_until(
      [&] {
        Done done;
        for (int q : queues)
          while (world.host.poll(q, done)) dones.push_back(done);
        return dones.size() == 4;
      },
      2000000, "four P-256 signs");

  const uint64_t limit = alone + alone / 20;
  uint64_t worst = 0;
  for (const Done& done : dones) {
    world.check(done);
    const int i = static_cast<int>(std::find(queues, queues + 4, done.queue) - queues);
    expect_valid_signature(world, done, C256, digests[i], keys[i].q);
    const uint64_t cycles = done.done_cycle - start[i];
    worst = std::max(worst, cycles);
    std::printf("P-256 ECDSA sign on queue %d beside three others: %llu cycles, %.2f%% over alone, target at most "
                "5%%\n",
                done.queue, static_cast<unsigned long long>(cycles),
                100.0 * (static_cast<double>(cycles) - static_cast<double>(alone)) / static_cast<double>(alone));
  }
  if (worst > limit)
    fail("a concurrent P-256 sign took " + std::to_string(worst) + " cycles, alone " + std::to_string(alone));
  world.finish_test();
}

}  // namespace wdw
