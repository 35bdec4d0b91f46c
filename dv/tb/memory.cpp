#include "memory.h"

#include <algorithm>
#include <cstring>

namespace tb {

uint64_t mix64(uint64_t value) {
  value ^= value >> 33;
  value *= 0xFF51AFD7ED558CCDull;
  value ^= value >> 33;
  value *= 0xC4CEB9FE1A85EC53ull;
  value ^= value >> 33;
  return value;
}

uint8_t SparseMemory::fill_byte(uint64_t address) const {
  return static_cast<uint8_t>(mix64((address >> 3) ^ fill_seed_) >> (8 * (address & 7)));
}

void SparseMemory::read(uint64_t address, uint8_t* data, size_t size) const {
  while (size > 0) {
    const uint64_t page_number = address / kPageBytes;
    const uint64_t offset = address % kPageBytes;
    const size_t chunk = std::min<size_t>(size, kPageBytes - offset);
    auto it = pages_.find(page_number);
    if (it != pages_.end()) {
      std::memcpy(data, it->second->data() + offset, chunk);
    } else {
      for (size_t i = 0; i < chunk; i++) data[i] = fill_byte(address + i);
    }
    address += chunk;
    data += chunk;
    size -= chunk;
  }
}

SparseMemory::Page& SparseMemory::page_for_write(uint64_t page_number) {
  auto it = pages_.find(page_number);
  if (it != pages_.end()) return *it->second;
  auto page = std::make_unique<Page>();
  const uint64_t base = page_number * kPageBytes;
  for (uint64_t i = 0; i < kPageBytes; i++) (*page)[i] = fill_byte(base + i);
  Page& result = *page;
  pages_.emplace(page_number, std::move(page));
  return result;
}

void SparseMemory::write(uint64_t address, const uint8_t* data, size_t size) {
  while (size > 0) {
    const uint64_t offset = address % kPageBytes;
    const size_t chunk = std::min<size_t>(size, kPageBytes - offset);
    std::memcpy(page_for_write(address / kPageBytes).data() + offset, data, chunk);
    address += chunk;
    data += chunk;
    size -= chunk;
  }
}

void SparseMemory::write32(uint64_t address, uint32_t value) {
  uint8_t bytes[4];
  for (int i = 0; i < 4; i++) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
  write(address, bytes, 4);
}

void SparseMemory::write64(uint64_t address, uint64_t value) {
  write32(address, static_cast<uint32_t>(value));
  write32(address + 4, static_cast<uint32_t>(value >> 32));
}

void SparseMemory::fill(uint64_t address, uint8_t value, size_t size) {
  std::vector<uint8_t> bytes(size, value);
  write(address, bytes.data(), size);
}

}  // namespace tb
