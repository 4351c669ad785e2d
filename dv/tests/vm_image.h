#pragma once

#include <algorithm>
#include <cstdint>
#include <random>
#include <utility>
#include <vector>

#include "directed.h"

namespace tb {

// Subnormal, large, zero and ordinary finite fp16 entries for JACC rows, so
// that products span the whole accumulator range.
inline uint16_t random_jacc_entry(std::mt19937_64& rng) {
  switch (rng() % 6) {
    case 0: return static_cast<uint16_t>((rng() & 0x8000) | (rng() & 0x3FF));
    case 1: return static_cast<uint16_t>((rng() & 0x8000) | (25 + rng() % 6) << 10 | (rng() & 0x3FF));
    case 2: return 0;
    default: return static_cast<uint16_t>((rng() & 0x8000) | (1 + rng() % 30) << 10 | (rng() & 0x3FF));
  }
}

// Vector-memory contents built by a test. Each touched range is loaded by a
// host DMA from a staging copy in AXI memory.
struct Image {
  std::vector<uint8_t> bytes = std::vector<uint8_t>(pds::kVmBytes, 0);
  std::vector<std::pair<uint32_t, uint32_t>> ranges;

  void put16(uint32_t address, uint16_t value) {
    bytes[address] = static_cast<uint8_t>(value);
    bytes[address + 1] = static_cast<uint8_t>(value >> 8);
  }
  void put32(uint32_t address, uint32_t value) {
    put16(address, static_cast<uint16_t>(value));
    put16(address + 2, static_cast<uint16_t>(value >> 16));
  }
  void touch(uint32_t begin, uint32_t end) { ranges.push_back({begin & ~15u, (end + 15) & ~15u}); }
};

// DMA descriptors may not touch the context areas, so bytes from 0x3C000 up
// go through the host window instead.
inline bool load_image(Harness& h, const Image& image) {
  constexpr uint32_t kStaging = 0xA8000000;
  constexpr uint32_t kRow = 0x4000;
  constexpr uint32_t kContextAreas = 0x3C000;
  for (const auto& [begin, end] : image.ranges) {
    uint32_t split = std::min(std::max(begin, kContextAreas), end);
    for (uint32_t a = begin; a < split; ++a) {
      h.axi_image.write(kStaging + a, image.bytes[a]);
      h.reference_image.write(kStaging + a, image.bytes[a]);
      h.model().vm(a) = image.bytes[a];
    }
    for (uint32_t a = begin; a < split; a += kRow) {
      uint32_t length = std::min(kRow, split - a);
      if (!host_dma(h, 0, {kStaging + a, a, length, 1, 0, 0, 0})) return false;
    }
    std::vector<uint32_t> words;
    for (uint32_t a = split; a < end; a += 4) {
      words.push_back(image.bytes[a] | image.bytes[a + 1] << 8 | image.bytes[a + 2] << 16 |
                      uint32_t(image.bytes[a + 3]) << 24);
    }
    if (!words.empty() && !h.write_vm(split, words)) return false;
  }
  return true;
}

// Runs a copy of the model through the loaded kernel to done, so that its
// results can go to an outside check before the core runs.
inline bool run_model_copy(Harness& h, pds::Model& copy, uint64_t limit) {
  copy.set_axi({[](uint32_t) { return uint8_t(0); }, [](uint32_t, uint8_t) {}, [](uint32_t) { return false; },
                [](uint32_t) {}});
  copy.start(0, 0);
  for (uint64_t k = 0; k < limit && !copy.stopped(); ++k) copy.step();
  if (!copy.stopped()) return h.fail("model run of the kernel did not reach done");
  if (copy.fault() != pds::Fault::none) {
    return h.fail("model run of the kernel faulted with cause " + std::to_string(static_cast<unsigned>(copy.fault())) +
                  " at pc " + std::to_string(copy.fault_pc()) + " (test bug)");
  }
  if (!copy.program_errors().empty()) return h.fail("program error (test bug): " + copy.program_errors().front().text);
  return true;
}

inline uint16_t model_half(pds::Model& model, uint32_t address) {
  return static_cast<uint16_t>(model.vm(address) | model.vm(address + 1) << 8);
}

inline uint32_t model_word(pds::Model& model, uint32_t address) {
  return model_half(model, address) | uint32_t(model_half(model, address + 2)) << 16;
}

}  // namespace tb
