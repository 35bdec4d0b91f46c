#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <unordered_map>
#include <vector>

#include "model.h"

namespace tb {

// sparse byte memory; bytes never written read as a hash of their address
class SparseMemory : public mk::MemoryView {
 public:
  static constexpr uint64_t kPageBytes = 4096;

  explicit SparseMemory(uint64_t fill_seed = 0) : fill_seed_(fill_seed) {}

  void read(uint64_t address, uint8_t* data, size_t size) const override;
  void write(uint64_t address, const uint8_t* data, size_t size);
  void write32(uint64_t address, uint32_t value);
  void write64(uint64_t address, uint64_t value);
  void fill(uint64_t address, uint8_t value, size_t size);
  uint8_t fill_byte(uint64_t address) const;
  void set_fill_seed(uint64_t seed) { fill_seed_ = seed; }

 private:
  using Page = std::array<uint8_t, kPageBytes>;
  Page& page_for_write(uint64_t page_number);

  uint64_t fill_seed_;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

uint64_t mix64(uint64_t value);

}  // namespace tb
