#pragma once

#include <verilated.h>

#include <cstdint>
#include <initializer_list>
#include <vector>

// packed SystemVerilog values as little-endian 32-bit words, with fields listed from the MSB
struct Packed {
  std::vector<uint32_t> words;

  explicit Packed(int width) : words((width + 31) / 32, 0) {}

  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int bit = 0; bit < width; bit++) {
      int index = lsb + bit;
      if ((words[index / 32] >> (index % 32)) & 1u) value |= uint64_t(1) << bit;
    }
    return value;
  }

  void put(int lsb, int width, uint64_t value) {
    for (int bit = 0; bit < width; bit++) {
      int index = lsb + bit;
      uint32_t mask = 1u << (index % 32);
      if ((value >> bit) & 1u)
        words[index / 32] |= mask;
      else
        words[index / 32] &= ~mask;
    }
  }
};

struct Layout {
  std::vector<int> lsb;
  std::vector<int> width;
  int total = 0;

  Layout(std::initializer_list<int> widths) {
    for (int item : widths) total += item;
    int position = total;
    for (int item : widths) {
      position -= item;
      lsb.push_back(position);
      width.push_back(item);
    }
  }

  uint64_t get(const Packed& value, int field, int base = 0) const {
    return value.get(base + lsb[field], width[field]);
  }
  void put(Packed& value, int field, uint64_t item, int base = 0) const {
    value.put(base + lsb[field], width[field], item);
  }
};

// copies between Verilator port storage and Packed
inline void load(Packed& value, const CData& port) { value.words[0] = port; }
inline void load(Packed& value, const SData& port) { value.words[0] = port; }
inline void load(Packed& value, const IData& port) { value.words[0] = port; }
inline void load(Packed& value, const QData& port) {
  value.words[0] = uint32_t(port);
  if (value.words.size() > 1) value.words[1] = uint32_t(port >> 32);
}
template <std::size_t N>
inline void load(Packed& value, const VlWide<N>& port) {
  for (std::size_t index = 0; index < N && index < value.words.size(); index++)
    value.words[index] = port[index];
}

inline void store(const Packed& value, CData& port) { port = CData(value.words[0]); }
inline void store(const Packed& value, SData& port) { port = SData(value.words[0]); }
inline void store(const Packed& value, IData& port) { port = value.words[0]; }
inline void store(const Packed& value, QData& port) {
  port = value.words[0];
  if (value.words.size() > 1) port |= QData(value.words[1]) << 32;
}
template <std::size_t N>
inline void store(const Packed& value, VlWide<N>& port) {
  for (std::size_t index = 0; index < N; index++)
    port[index] = index < value.words.size() ? value.words[index] : 0;
}
