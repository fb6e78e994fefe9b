#include "traffic.h"

#include <cstdio>

namespace wdw {

uint64_t read_counter(Bench& bench, uint16_t low) {
  const uint64_t bits = bench.read(low);
  const uint64_t high = bench.read(static_cast<uint16_t>(low + 4));
  if (high >> 16) fail("HI word at " + hex(low + 4) + " reads " + hex(high) + " with bits 31:16 set");
  return high << 32 | bits;
}

Counters read_counters(Bench& bench) {
  Counters out;
  for (int s = 0; s < kSegments; s++) out.seg_busy[s] = read_counter(bench, stats::seg_busy(s));
  out.swaps = read_counter(bench, stats::SWAPS);
  out.dma_errors = read_counter(bench, stats::DMA_ERRORS);
  for (int q = 0; q < 64; q++) {
    out.lane_cycles[q] = read_counter(bench, stats::lane_cycles(q));
    out.jobs_ok[q] = read_counter(bench, stats::jobs_ok(q));
    out.jobs_error[q] = read_counter(bench, stats::jobs_error(q));
  }
  return out;
}

void clear_counters(Bench& bench) {
  bench.write(stats::CTRL, stats::CTRL_CLEAR);
  const uint64_t start = bench.cycle();
  bench.wait_until([&] { return !(bench.read(stats::CTRL) & stats::CTRL_CLEARING); }, stats::CLEAR_CYCLES + 64,
                   "STATS_CTRL.CLEARING to fall within 256 cycles");
  if (bench.cycle() - start > stats::CLEAR_CYCLES + 16)
    fail("the clear took " + std::to_string(bench.cycle() - start) + " cycles");
}

void count_transfers(StatisticsModel& model, const Bench& bench, size_t first) {
  for (size_t i = first; i < bench.axi.log.size(); i++) model.transfer(bench.axi.log[i].write, bench.axi.log[i].resp);
}

Descriptor modexp_job(World& world, int class_code, int handle, const BIGNUM* base, const BIGNUM* exponent, int bits) {
  const size_t b = class_info(class_code).bytes;
  Descriptor desc = world.job(OP_MODEXP, class_code, concat({bn_to_be(base, b), bn_to_be(exponent, b)}), b);
  desc.handle = static_cast<uint16_t>(handle);
  desc.exp_bits = static_cast<uint16_t>(bits);
  return desc;
}

// odd, exactly bits long, and with no zero residue in the first 258 primes
Bn modulus_of_bits(Bench& bench, int bits) {
  for (;;) {
    Bytes data = bench.rng.bytes((bits + 7) / 8);
    const int spare = static_cast<int>(data.size()) * 8 - bits;
    data[0] &= static_cast<uint8_t>(0xFF >> spare);
    data[0] |= static_cast<uint8_t>(0x80 >> spare);
    data.back() |= 1;
    Bn n = bn_from_be(data);
    bool clean = true;
    for (uint32_t prime : rns_primes()) clean &= bn_mod_word(n.get(), prime) != 0;
    if (clean) return n;
  }
}

// first prime up from a seeded start whose p - 1 is prime to e. The top two bits are set, so two
// such primes make a modulus of exactly twice the length
Bn prime_of_bits(Bench& bench, int bits, const BIGNUM* e) {
  for (;;) {
    Bytes data = bench.rng.bytes(static_cast<size_t>(bits / 8));
    data[0] |= 0xC0;
    data.back() |= 1;
    Bn candidate = bn_from_be(data);
    for (; BN_num_bits(candidate.get()) == bits; BN_add_word(candidate.get(), 2)) {
      Bn minus = bn_copy(candidate.get()), gcd = bn_new();
      BN_sub_word(minus.get(), 1);
      BN_gcd(gcd.get(), minus.get(), e, bn_ctx());
      if (BN_is_one(gcd.get()) && BN_check_prime(candidate.get(), bn_ctx(), nullptr) == 1) return candidate;
    }
  }
}

void setup_modulus(World& world, int queue, int class_code, int handle, const BIGNUM* modulus) {
  const size_t b = class_info(class_code).bytes;
  world.run(queue, world.key_setup(KEY_MOD, class_code, handle, bn_to_be(modulus, b)), ST_OK);
}

void print_cycles(const Bench& bench, const std::string& test) {
  std::printf("%s simulated %llu cycles\n", test.c_str(), static_cast<unsigned long long>(bench.cycle()));
}

}  // namespace wdw
