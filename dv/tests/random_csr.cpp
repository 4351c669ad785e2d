#include <algorithm>
#include <cstdio>
#include <map>

#include "pds_gen.h"
#include "top_tests.h"

namespace tb {

namespace {

constexpr uint32_t kStaging = 0xA0000000;
constexpr unsigned kBundles = 700;     // CSR blocks make the program longer than the count

// Whole 4 KiB rows from the image's first to its last byte, by host DMA,
// with random bytes where the image has none.
bool load_rows(Harness& h, const std::map<uint32_t, uint8_t>& image, uint32_t first, uint32_t last) {
  first &= ~0xFFFu;
  uint32_t rows = (last - first) / 0x1000 + 1;
  for (uint32_t address = first; address < first + 0x1000 * rows; ++address) {
    auto it = image.find(address);
    uint8_t value = it != image.end() ? it->second : static_cast<uint8_t>(h.rng());
    h.axi_image.write(kStaging + address - first, value);
    h.reference_image.write(kStaging + address - first, value);
    h.model().vm(address) = value;
  }
  return host_dma(h, 0, {kStaging, first, 0x1000, rows, 0x1000, 0x1000, 0});
}

// Generated programs with CSR walks in both modes, JACC rows, commit bundles
// and segmented ops chained at the carry-to-carry latency, in lock-step.
bool random_csr(Harness& h) {
  pds::gen::Options options;
  options.bundles = kBundles;
  options.csr = true;
  options.carry_chain = true;
  pds::gen::Image image = pds::gen::generate(h.options().seed, options);
  h.note("generated " + std::to_string(image.bundles) + " bundles, " + std::to_string(image.words.size()) + " words");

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

  // data region, DMA windows and CSR arrays
  if (!load_rows(h, image.vmem, pds::gen::kDataBase, pds::gen::kDataBase + pds::gen::kDataBytes - 1)) return false;
  if (!load_rows(h, image.vmem, pds::gen::kDmaVmBase, pds::gen::kCsrBase + pds::gen::kCsrBytes - 1)) return false;

  if (!h.load_program(0, 0, image.words)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(25ull * kBundles + 20000)) return false;

  uint32_t status = 0;
  if (!h.read32(kRegIrqStatus, status)) return false;
  if (status & kIrqFault) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
  if (!(status & kIrqDone)) return h.fail("irq_o high without IRQ_STATUS done");
  if (!h.finish_kernel()) return false;
  if (!h.compare_vm(pds::gen::kDataBase, pds::gen::kDataBytes)) return false;
  if (!h.compare_vm(pds::gen::kDmaVmBase, 0x80)) return false;
  return h.compare_axi();
}

RegisterTest register_random_csr("random_csr", random_csr);

}  // namespace

}  // namespace tb
