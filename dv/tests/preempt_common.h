#pragma once

#include <cstdint>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "directed.h"
#include "pds_gen.h"

namespace tb {

// A kernel loaded into one slot, with the bundle addresses that the tests
// use to place their preemptions.
struct SlotProgram {
  unsigned slot = 0;
  uint32_t entry = 0;
  std::vector<uint32_t> words;
  std::vector<uint32_t> bundle_pcs;        // program order
  std::set<uint32_t> unsafe_pcs;           // no stop is requested after these
};

bool load_slot(Harness& harness, const SlotProgram& program);

// Loads the generator's vector-memory and AXI images, with the DMA windows
// filled, as random_lockstep does.
bool load_generated_data(Harness& harness, const pds::gen::Image& image);

// Runs until the predicate holds, the running kernel ends, or the limit.
// Returns false only on a failure.
bool run_until_or_done(Harness& harness, const std::function<bool()>& condition, uint64_t limit,
                       const std::string& what);

// Runs the model alone from its current memory through one slot's kernel,
// with no switch, and returns the copy for a final compare.
bool uninterrupted_run(Harness& harness, pds::Model& copy, unsigned slot, uint64_t limit);

// Compares design vector memory with a model copy over a range, word by word.
bool compare_with(Harness& harness, pds::Model& reference, uint32_t address, uint32_t bytes, const std::string& what);

// Prints the switch figures of a run.
void report_switches(Harness& harness, const char* test);

std::string hex_text(uint64_t value);

// Two random finite fp16 values of moderate size (exponents 12 to 17) in one word.
uint32_t finite_half_pair(Harness& harness);

// The kernel that runs while another is switched out: FMA, ALU and scalar
// work in a two-level loop, rounding toward plus infinity, with results in
// 512 bytes at region (whose first 256 bytes it reads). Fill the region
// before the run.
std::vector<uint32_t> background_kernel(uint32_t region, unsigned outer, unsigned inner);
constexpr uint32_t kBackgroundBytes = 512;

// Ends a kernel by reading the FP status into r29, which the lock-step
// engine compares, and clearing it. The engine's own end-of-run FP compare
// does not follow a kernel resumed by START, so every kernel ends at a known
// status.
void fp_epilogue(pds::assembler::Program& program);
void append_fp_epilogue(std::vector<uint32_t>& words, std::vector<uint32_t>& bundle_pcs);

// Runs the other kernel for about the given cycles and switches back.
bool visit_other(Harness& harness, uint64_t cycles);

}  // namespace tb
