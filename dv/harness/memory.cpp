#include "memory.h"

#include "state.h"

namespace wdw {

uint8_t HostMemory::read8(uint64_t address) const {
  auto page = pages_.find(address >> kPageBits);
  if (page == pages_.end()) return static_cast<uint8_t>((address * 0x9E3779B1u) >> 24);
  return page->second[address & ((1u << kPageBits) - 1)];
}

void HostMemory::write8(uint64_t address, uint8_t value) {
  auto page = pages_.find(address >> kPageBits);
  if (page == pages_.end()) {
    std::vector<uint8_t> fresh(1u << kPageBits);
    uint64_t base = address & ~((1ull << kPageBits) - 1);
    for (size_t i = 0; i < fresh.size(); i++) fresh[i] = read8(base + i);
    page = pages_.emplace(address >> kPageBits, std::move(fresh)).first;
  }
  page->second[address & ((1u << kPageBits) - 1)] = value;
}

Bytes HostMemory::read(uint64_t address, size_t length) const {
  Bytes out(length);
  for (size_t i = 0; i < length; i++) out[i] = read8(address + i);
  return out;
}

void HostMemory::write(uint64_t address, const Bytes& data) {
  for (size_t i = 0; i < data.size(); i++) write8(address + i, data[i]);
}

void HostMemory::fill(uint64_t address, size_t length, uint8_t value) {
  for (size_t i = 0; i < length; i++) write8(address + i, value);
}

std::vector<uint64_t> HostMemory::page_bases() const {
  std::vector<uint64_t> out;
  out.reserve(pages_.size());
  for (const auto& page : pages_) out.push_back(page.first << kPageBits);
  return out;
}

void HostMemory::state(Archive& archive) { archive(pages_); }

}  // namespace wdw
