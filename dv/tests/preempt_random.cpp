#include <algorithm>
#include <cstdio>

#include "pds_gen.h"
#include "preempt_common.h"

namespace tb {

namespace {

constexpr unsigned kBundles = 700;
constexpr uint64_t kRunLimit = 400000;
constexpr unsigned kTailBundles = 40;      // requests aimed at the last bundles before done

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
  return program;
}

bool at_bundle(const SlotProgram& program, uint32_t last_pc) {
  return std::binary_search(program.bundle_pcs.begin(), program.bundle_pcs.end(), last_pc);
}

// A bundle in the last kTailBundles of the program, counted back from done.
uint32_t tail_pc(Harness& h, const SlotProgram& program) {
  size_t back = 1 + h.rng() % std::min<size_t>(kTailBundles, program.bundle_pcs.size());
  return program.bundle_pcs[program.bundle_pcs.size() - back];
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
  // A request aimed at the tail may meet the kernel's done. Whichever
  // reaches the issue boundary first wins, and a request that finds the
  // core idle is refused.
  unsigned armed = 0, pages = 0, tail_requests = 0, refused_at_done = 0;
  uint64_t start = h.cycle();
  SwitchOptions request;
  request.may_meet_done = true;
  while (true) {
    if (h.fault_events) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
    if (!h.kernel_running()) {
      if (h.done_events >= 2) break;
      // The other kernel resumes from its image, or starts if it never ran.
      unsigned other = h.active_slot() ^ 1;
      if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the ended kernel's last writes")) return false;
      if (!h.start_slot(other, false)) return false;
      continue;
    }
    const SlotProgram& program = programs[h.active_slot()];
    // Near its end a kernel is mostly stopped in its tail, so that one
    // request after another can meet its done.
    size_t near = std::min<size_t>(program.bundle_pcs.size(), 150);
    bool tail = h.last_issue_pc >= program.bundle_pcs[program.bundle_pcs.size() - near] && h.rng() % 4 != 0;
    uint32_t tail_at = tail_pc(h, program);
    uint64_t target = h.issues + 20 + h.rng() % 300;
    auto ready = [&] {
      if (!at_bundle(program, h.last_issue_pc)) return false;
      return tail ? h.last_issue_pc >= tail_at : h.issues >= target;
    };
    if (!run_until_or_done(h, ready, kRunLimit, "a request point")) return false;
    if (!h.kernel_running() || h.fault_events) continue;
    if (!tail && h.rng() % 4 == 0) {
      if (!inject_page(h, armed)) return false;
      ++pages;
      continue;
    }
    SwitchRecord record;
    if (!h.preempt(&record, request)) return false;
    tail_requests += tail;
    refused_at_done += record.refused;
    if (h.cycle() - start > kRunLimit) return h.fail("run longer than " + std::to_string(kRunLimit) + " cycles");
  }
  if (!h.run_until([&] { return h.top_irq(); }, 1000, "irq_o after the last done")) return false;

  if (!h.finish_kernels(2)) return false;
  if (h.switch_log.size() < 2) return h.fail("only " + std::to_string(h.switch_log.size()) + " switches took place");
  report_switches(h, "preempt_random");
  std::printf("preempt_random: DMA in slot %u, %u page injections (%u armed), %u requests in a kernel's last %u "
              "bundles, %u of them refused at done, %llu writes between a stop and the next issue checked\n",
              dma_slot, pages, armed, tail_requests, kTailBundles, refused_at_done,
              static_cast<unsigned long long>(h.lockstep().window_writes()));
  if (!h.compare_vm(pds::gen::kDataBase, pds::gen::kDataBytes)) return false;
  if (!h.compare_vm(pds::gen::kDmaVmBase, 0x5000)) return false;
  return h.compare_axi();
}

RegisterTest register_preempt_random("preempt_random", preempt_random);

}  // namespace

}  // namespace tb
