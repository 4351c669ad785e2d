#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace pds::gen {

struct Options {
  unsigned bundles = 400;          // straight-line bundles before the epilogue
  bool dma = true;
  bool loops = true;
  bool branches = true;
  unsigned dma_channels = 4;       // the kernel pushes to the channels below this number
  bool csr = false;                // CSR walks in both modes, JACC rows and readout, commit bundles
  bool carry_chain = false;        // segmented ops chained at the carry-to-carry latency
  bool illegal = false;            // an illegal bundle before the final done
  unsigned illegal_cause = 0;      // the cause it is built for, 1 to 9, or 0 for any
  bool dma_stop = false;           // one push meets AXI error responses, and its channel then refuses pushes
};

// Data region of the vector memory that loads and stores use.
constexpr uint32_t kDataBase = 0x10000;
constexpr uint32_t kDataBytes = 0x10000;
constexpr uint32_t kDmaVmBase = 0x30000;    // DMA destination window
constexpr uint32_t kAxiBase = 0x80000000;   // AXI image of the DMA source
// AXI addresses that the test answers with error responses (dma_stop).
constexpr uint32_t kAxiErrorBase = 0x90000000;
constexpr uint32_t kAxiErrorBytes = 0x10000;
// Vector memory that no generated program reads or writes.
constexpr uint32_t kFreeBase = 0x20000;
constexpr uint32_t kFreeBytes = 0x10000;
// CSR arrays of the walks (Options::csr), the same for every seed.
constexpr uint32_t kCsrBase = 0x35000;
constexpr uint32_t kCsrBytes = 0x7000;

struct Image {
  uint64_t seed = 0;
  std::vector<uint32_t> words;                 // program bank 0 from word 0
  std::map<uint32_t, uint8_t> vmem;            // initial vector memory bytes
  std::map<uint32_t, uint8_t> axi;             // initial AXI memory bytes
  unsigned bundles = 0;                        // static bundle count
  std::vector<uint32_t> bundle_pcs;            // every bundle, in program order
  std::vector<uint32_t> loop_pcs;              // bundles of innermost loop bodies
  std::vector<uint32_t> interlock_pcs;         // bundles that use a gather's destination soon after it
  std::vector<uint32_t> hold_pcs;              // dma.wait and vsync bundles
};

Image generate(uint64_t seed, const Options& options = Options());

// Writes NAME.prog.hex (words), NAME.vmem.hex and NAME.axi.hex (bytes, with
// @address records) in $readmemh format.
bool write_image(const Image& image, const std::string& name);

}  // namespace pds::gen
