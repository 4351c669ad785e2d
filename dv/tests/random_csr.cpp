#include "pds_gen.h"
#include "random_setup.h"
#include "top_tests.h"

namespace tb {

namespace {

constexpr unsigned kBundles = 700;     // CSR blocks make the program longer than the count

// Generated programs with CSR walks in both modes, JACC rows, commit bundles
// and segmented ops chained at the carry-to-carry latency, in lock-step.
bool random_csr(Harness& h) {
  pds::gen::Options options;
  options.bundles = kBundles;
  options.csr = true;
  options.carry_chain = true;
  pds::gen::Image image = pds::gen::generate(h.options().seed, options);
  h.note("generated " + std::to_string(image.bundles) + " bundles, " + std::to_string(image.words.size()) + " words");
  prepare_generated_axi(h, image);

  // data region, DMA windows and CSR arrays
  if (!load_generated_rows(h, image.vmem, pds::gen::kDataBase, pds::gen::kDataBase + pds::gen::kDataBytes - 1)) return false;
  if (!load_generated_rows(h, image.vmem, pds::gen::kDmaVmBase, pds::gen::kCsrBase + pds::gen::kCsrBytes - 1)) return false;

  if (!run_generated(h, image, 25ull * kBundles + 20000)) return false;
  if (!h.compare_vm(pds::gen::kDataBase, pds::gen::kDataBytes)) return false;
  if (!h.compare_vm(pds::gen::kDmaVmBase, 0x80)) return false;
  return h.compare_axi();
}

RegisterTest register_random_csr("random_csr", random_csr);

}  // namespace

}  // namespace tb
