#pragma once

#include <cstdint>
#include <unordered_map>
#include <vector>

namespace tb {

// Byte memory whose unwritten bytes read as a fixed pattern of the address,
// so two copies agree without being filled.
class SparseMemory {
 public:
  explicit SparseMemory(uint32_t pattern_seed = 0x5eed) : pattern_seed_(pattern_seed) {}

  uint8_t read(uint32_t address) const {
    auto it = bytes_.find(address);
    return it == bytes_.end() ? pattern(address) : it->second;
  }
  void write(uint32_t address, uint8_t value) { bytes_[address] = value; }

  uint32_t read32(uint32_t address) const {
    uint32_t value = 0;
    for (unsigned k = 0; k < 4; ++k) value |= uint32_t(read(address + k)) << (8 * k);
    return value;
  }
  void write32(uint32_t address, uint32_t value) {
    for (unsigned k = 0; k < 4; ++k) write(address + k, uint8_t(value >> (8 * k)));
  }

  std::vector<uint32_t> written() const {
    std::vector<uint32_t> addresses;
    addresses.reserve(bytes_.size());
    for (const auto& entry : bytes_) addresses.push_back(entry.first);
    return addresses;
  }

  uint8_t pattern(uint32_t address) const {
    uint32_t x = address * 0x9E3779B1u ^ pattern_seed_;
    x ^= x >> 15;
    x *= 0x85EBCA77u;
    x ^= x >> 13;
    return uint8_t(x);
  }

 private:
  uint32_t pattern_seed_;
  std::unordered_map<uint32_t, uint8_t> bytes_;
};

}  // namespace tb
