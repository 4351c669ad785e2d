#include <cstdio>
#include <map>

#include "pds_gen.h"
#include "random_setup.h"
#include "top_tests.h"

namespace tb {

namespace {

// about 6,400 to 7,500 words, inside one 8,192-word bank
constexpr unsigned kBundles = 1200;

bool random_lockstep(Harness& h) {
  pds::gen::Options options;
  options.bundles = kBundles;
  pds::gen::Image image = pds::gen::generate(h.options().seed, options);
  h.note("generated " + std::to_string(image.bundles) + " bundles, " + std::to_string(image.words.size()) + " words");
  prepare_generated_axi(h, image);

  // The DMA windows are filled too, because a DMA to AXI reads them.
  std::map<uint32_t, uint8_t> data, windows;
  for (const auto& entry : image.vmem) data.insert(entry);
  for (uint32_t address = pds::gen::kDmaVmBase; address < pds::gen::kDmaVmBase + 0x5000; ++address)
    if (!image.vmem.count(address)) windows[address] = static_cast<uint8_t>(h.rng());
  for (const auto* bytes : {&data, &windows}) {
    if (!bytes->empty() && !load_generated_rows(h, *bytes, bytes->begin()->first, bytes->rbegin()->first)) return false;
  }

  if (!run_generated(h, image, 20ull * kBundles + 20000)) return false;
  const auto& results = h.lockstep().push_results();
  std::printf("random_lockstep: dma.go results accepted %u, queue full %u, window taken %u, refused by rule %u\n",
              results[0], results[1], results[2], results[3]);
  if (!h.compare_vm(pds::gen::kDmaVmBase, 0x80)) return false;
  return h.compare_axi();
}

RegisterTest register_random("random_lockstep", random_lockstep);

}  // namespace

}  // namespace tb
