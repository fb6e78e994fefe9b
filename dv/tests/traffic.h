#pragma once

#include "common.h"
#include "schedule.h"

namespace wdw {

uint64_t read_counter(Bench& bench, uint16_t low);
Counters read_counters(Bench& bench);
void clear_counters(Bench& bench);

// transfers of the memory log from index first on, as the DMA_ERRORS counter sees them
void count_transfers(StatisticsModel& model, const Bench& bench, size_t first);

Descriptor modexp_job(World& world, int class_code, int handle, const BIGNUM* base, const BIGNUM* exponent, int bits);
Bn modulus_of_bits(Bench& bench, int bits);
Bn prime_of_bits(Bench& bench, int bits, const BIGNUM* e);
void setup_modulus(World& world, int queue, int class_code, int handle, const BIGNUM* modulus);

void print_cycles(const Bench& bench, const std::string& test);

}  // namespace wdw
