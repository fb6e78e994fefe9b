#pragma once

#include <cstdint>

#include "verilated.h"

// bit fields of packed ports, wide or narrow

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& w, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((w[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

template <std::size_t N>
void set_bits(VlWide<N>& w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u)
      w[bit / 32] |= mask;
    else
      w[bit / 32] &= ~mask;
  }
}

template <typename T>
uint64_t get_bits(const T& w, int lsb, int width) {
  uint64_t value = uint64_t(w) >> lsb;
  return width >= 64 ? value : value & ((uint64_t(1) << width) - 1);
}

template <typename T>
void set_bits(T& w, int lsb, int width, uint64_t value) {
  uint64_t mask = (width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1)) << lsb;
  w = T((uint64_t(w) & ~mask) | ((value << lsb) & mask));
}
