#include <algorithm>
#include <cstdio>
#include <map>

#include "pds_gen.h"
#include "top_tests.h"

namespace tb {

namespace {

// The generator's vector-memory image is loaded by a host DMA from a staging
// copy in AXI memory, because host-window writes of 64 KiB take too many
// cycles. A DMA fault then shows as a load mismatch.
constexpr uint32_t kStaging = 0xA0000000;
// about 6,400 to 7,500 words, inside one 8,192-word bank
constexpr unsigned kBundles = 1200;

bool load_vm_image(Harness& h, const std::map<uint32_t, uint8_t>& image) {
  if (image.empty()) return true;
  uint32_t first = image.begin()->first & ~0xFFFu;
  uint32_t last = image.rbegin()->first;
  uint32_t rows = (last - first) / 0x1000 + 1;
  for (uint32_t address = first; address < first + 0x1000 * rows; ++address) {
    auto it = image.find(address);
    uint8_t value = it != image.end() ? it->second : static_cast<uint8_t>(h.rng());
    h.axi_image.write(kStaging + address - first, value);
    h.reference_image.write(kStaging + address - first, value);
    h.model().vm(address) = value;
  }
  DmaDescriptor d{kStaging, first, 0x1000, rows, 0x1000, 0x1000, 0};
  return host_dma(h, 0, d);
}

bool random_lockstep(Harness& h) {
  pds::gen::Options options;
  options.bundles = kBundles;
  pds::gen::Image image = pds::gen::generate(h.options().seed, options);
  h.note("generated " + std::to_string(image.bundles) + " bundles, " + std::to_string(image.words.size()) + " words");

  // moderate backpressure on every channel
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

  // The DMA windows are filled too, because a DMA to AXI reads them.
  std::map<uint32_t, uint8_t> data, windows;
  for (const auto& entry : image.vmem) data.insert(entry);
  for (uint32_t address = pds::gen::kDmaVmBase; address < pds::gen::kDmaVmBase + 0x5000; ++address)
    if (!image.vmem.count(address)) windows[address] = static_cast<uint8_t>(h.rng());
  if (!load_vm_image(h, data) || !load_vm_image(h, windows)) return false;

  if (!h.load_program(0, 0, image.words)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(20ull * kBundles + 20000)) return false;

  uint32_t status = 0;
  if (!h.read32(kRegIrqStatus, status)) return false;
  if (status & kIrqFault) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
  if (!(status & kIrqDone)) return h.fail("irq_o high without IRQ_STATUS done");
  if (!h.finish_kernel()) return false;
  const auto& results = h.lockstep().push_results();
  std::printf("random_lockstep: dma.go results accepted %u, queue full %u, window taken %u, refused by rule %u\n",
              results[0], results[1], results[2], results[3]);
  if (!h.compare_vm(pds::gen::kDmaVmBase, 0x80)) return false;
  return h.compare_axi();
}

RegisterTest register_random("random_lockstep", random_lockstep);

}  // namespace

}  // namespace tb
