#include <algorithm>
#include <cstdio>

#include "pds_gen.h"
#include "preempt_common.h"

namespace tb {

namespace {

constexpr unsigned kBundles = 700;
constexpr uint64_t kRunLimit = 400000;
constexpr unsigned kTailBundles = 40;      // no request this close to the final done

// Kernel pages: the rounding mode and flags, and stream 2's affine walk
// inside the generator's data region.
struct PageField {
  unsigned group;
  unsigned field;
};
constexpr PageField kPageFields[] = {{0, 0}, {0, 1}, {3, 1}, {3, 2}, {3, 3}};

uint32_t page_value(Harness& h, const PageField& f) {
  if (f.group == 0) return f.field == 0 ? static_cast<uint32_t>(h.rng() % 8) : static_cast<uint32_t>(h.rng() % 16);
  if (f.field == 1) return pds::gen::kDataBase + 0x6000 + 2 * static_cast<uint32_t>(h.rng() % 256);
  if (f.field == 2) return static_cast<uint32_t>(h.rng() % 40);
  return static_cast<uint32_t>(2 * (static_cast<int>(h.rng() % 128) - 64));
}

// A few field writes to one slot's page and, mostly, the arming write. The
// page is applied when that slot next starts or resumes.
bool inject_page(Harness& h, unsigned& armed) {
  unsigned slot = static_cast<unsigned>(h.rng() % 2);
  unsigned writes = 1 + static_cast<unsigned>(h.rng() % 3);
  for (unsigned k = 0; k < writes; ++k) {
    const PageField& f = kPageFields[h.rng() % (sizeof kPageFields / sizeof kPageFields[0])];
    if (!h.write_page(slot, 0x80 * f.group + 4 * f.field, page_value(h, f))) return false;
  }
  uint32_t control = h.rng() % 5 == 0 ? 2u : 1u;   // withdraw now and then
  if (!h.write_page(slot, 0xF00, control)) return false;
  armed += control == 1;
  return true;
}

// A PREEMPT that the kernel's done wins is refused, so no request is made
// from the last bundles of a kernel.
SlotProgram make_slot(unsigned slot, uint64_t seed, bool dma) {
  pds::gen::Options options;
  options.bundles = kBundles;
  options.dma = dma;
  pds::gen::Image image = pds::gen::generate(seed, options);
  SlotProgram program;
  program.slot = slot;
  program.words = image.words;
  program.bundle_pcs = image.bundle_pcs;
  append_fp_epilogue(program.words, program.bundle_pcs);
  size_t tail = program.bundle_pcs.size() > kTailBundles ? program.bundle_pcs.size() - kTailBundles : 0;
  program.unsafe_pcs.insert(program.bundle_pcs.begin() + static_cast<std::ptrdiff_t>(tail), program.bundle_pcs.end());
  return program;
}

bool request_allowed(const SlotProgram& program, uint32_t last_pc) {
  return std::binary_search(program.bundle_pcs.begin(), program.bundle_pcs.end(), last_pc) &&
         !program.unsafe_pcs.count(last_pc);
}

// Two generated kernels, one of them with DMA, switched back and forth at
// random bundles, staging blocks included. The model switches at the stop point that the design
// reports, so every bundle of both kernels is compared with the model.
bool preempt_random(Harness& h) {
  uint64_t seed = h.options().seed;
  unsigned dma_slot = static_cast<unsigned>(seed % 2);
  SlotProgram programs[2] = {make_slot(0, seed, dma_slot == 0), make_slot(1, seed * 7919 + 13, dma_slot == 1)};

  AxiMemoryConfig config;
  config.ar_ready_percent = 50;
  config.aw_ready_percent = 50;
  config.w_ready_percent = 60;
  config.r_valid_percent = 60;
  config.b_valid_percent = 60;
  h.axi.configure(config);

  pds::gen::Options data_options;
  data_options.bundles = kBundles;
  if (!load_generated_data(h, pds::gen::generate(dma_slot ? seed * 7919 + 13 : seed, data_options))) return false;
  for (const SlotProgram& program : programs)
    if (!load_slot(h, program)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  unsigned first = static_cast<unsigned>(h.rng() % 2);
  if (!h.start_slot(first, false)) return false;

  // SWITCHES
  unsigned armed = 0, pages = 0, dones = 0;
  uint64_t start = h.cycle();
  while (dones < 2) {
    unsigned running = h.active_slot();
    uint64_t target = h.issues + 20 + h.rng() % 300;
    bool ended = false;
    uint64_t dones_before = h.done_events;
    auto ready = [&] {
      return h.issues >= target && request_allowed(programs[h.active_slot()], h.last_issue_pc);
    };
    if (!run_until_or_done(h, ready, kRunLimit, "a request point")) return false;
    if (h.fault_events) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
    ended = h.done_events != dones_before;
    if (ended) {
      ++dones;
      if (dones == 2) break;
      // The other kernel resumes from its image, or starts if it never ran.
      unsigned other = running ^ 1;
      if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the ended kernel's last writes")) return false;
      if (!h.start_slot(other, false)) return false;
      if (!h.run_until([&] { return h.done_events != dones_before + 1 || h.fault_events; }, kRunLimit,
                       "the last kernel's done")) {
        return false;
      }
      if (h.fault_events) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
      ++dones;
      break;
    }
    if (h.rng() % 4 == 0) {
      if (!inject_page(h, armed)) return false;
      ++pages;
      continue;
    }
    if (!h.preempt()) return false;
    if (h.cycle() - start > kRunLimit) return h.fail("run longer than " + std::to_string(kRunLimit) + " cycles");
  }
  if (!h.run_until([&] { return h.top_irq(); }, 1000, "irq_o after the last done")) return false;

  if (!h.finish_kernels(2)) return false;
  if (h.switch_log.size() < 2) return h.fail("only " + std::to_string(h.switch_log.size()) + " switches took place");
  report_switches(h, "preempt_random");
  std::printf("preempt_random: DMA in slot %u, %u page injections (%u armed), %llu quiet writes\n", dma_slot, pages,
              armed, static_cast<unsigned long long>(h.quiet_writes));
  if (!h.compare_vm(pds::gen::kDataBase, pds::gen::kDataBytes)) return false;
  if (!h.compare_vm(pds::gen::kDmaVmBase, 0x5000)) return false;
  return h.compare_axi();
}

RegisterTest register_preempt_random("preempt_random", preempt_random);

}  // namespace

}  // namespace tb
