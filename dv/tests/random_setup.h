#pragma once

#include <cstdint>
#include <map>
#include <string>

#include "pds_gen.h"
#include "top_tests.h"

namespace tb {

// The generator's vector-memory image is loaded by a host DMA from a staging
// copy in AXI memory, because host-window writes of 64 KiB take too many
// cycles. A DMA fault then shows as a load mismatch.
constexpr uint32_t kGeneratedStaging = 0xA0000000;

// Whole 4 KiB rows from the row of first to that of last, with random bytes
// where the image has none.
inline bool load_generated_rows(Harness& h, const std::map<uint32_t, uint8_t>& image, uint32_t first, uint32_t last) {
  first &= ~0xFFFu;
  uint32_t rows = (last - first) / 0x1000 + 1;
  for (uint32_t address = first; address < first + 0x1000 * rows; ++address) {
    auto it = image.find(address);
    uint8_t value = it != image.end() ? it->second : static_cast<uint8_t>(h.rng());
    h.axi_image.write(kGeneratedStaging + address - first, value);
    h.reference_image.write(kGeneratedStaging + address - first, value);
    h.model().vm(address) = value;
  }
  return host_dma(h, 0, {kGeneratedStaging, first, 0x1000, rows, 0x1000, 0x1000, 0});
}

// Moderate backpressure on every AXI channel, and the generator's AXI image
// in both the design's and the model's memory.
inline void prepare_generated_axi(Harness& h, const pds::gen::Image& image) {
  AxiMemoryConfig config;
  config.ar_ready_percent = 50;
  config.aw_ready_percent = 50;
  config.w_ready_percent = 60;
  config.r_valid_percent = 60;
  config.b_valid_percent = 60;
  h.axi.configure(config);
  for (const auto& [address, value] : image.axi) {
    h.axi_image.write(address, value);
    h.reference_image.write(address, value);
  }
}

// Runs the generated program from word 0 of bank 0 to done in lock-step,
// within the cycle limit, and finishes the lock-step run.
inline bool run_generated(Harness& h, const pds::gen::Image& image, uint64_t limit) {
  if (!h.load_program(0, 0, image.words)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(limit)) return false;

  uint32_t status = 0;
  if (!h.read32(kRegIrqStatus, status)) return false;
  if (status & kIrqFault) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
  if (!(status & kIrqDone)) return h.fail("irq_o high without IRQ_STATUS done");
  return h.finish_kernel();
}

}  // namespace tb
