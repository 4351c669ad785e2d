#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "preempt.h"
#include "preempt_common.h"
#include "schedule.h"
#include "spmv_program.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

// SHARED LAYOUT
// The walking kernel is slot 0 and the background kernel slot 1, each at
// word 0 of its bank, as in perf_switch.
constexpr uint32_t kOther = 0x2C000;        // background kernel's region
constexpr uint32_t kDmaWindow = 0x30000;    // host DMA during the measured switches, 8 KiB
constexpr uint32_t kDmaSource = 0x90000000;
constexpr uint64_t kVisit = 300;            // cycles of the background kernel between cases

// SPMV KERNEL
constexpr uint32_t kX = 0x4000;
constexpr uint32_t kY = 0x8000;
constexpr uint32_t kResults = 0x9F00;
constexpr uint32_t kRowPtr = 0x1C000;
constexpr uint32_t kColumnIndex = 0x10000;
constexpr uint32_t kValueArray = 0x20000;
constexpr uint32_t kColumns = 4096;
constexpr uint32_t kRows = 900;

// JACC KERNEL
constexpr uint32_t kJaccRows = 0x00000;     // 20-byte JACC rows of the walk
constexpr uint32_t kJaccRowPtr = 0x0E000;
constexpr uint32_t kJaccResults = 0x0F000;
constexpr uint32_t kJaccOut = 0x10000;      // 256 bytes a CSR row
constexpr uint32_t kJaccBlocks = 320;
constexpr unsigned kParts = 4;              // shape 6+3
constexpr unsigned kOutShift = 8;

// Bundles of the walking kernel after its resume at which the steady
// cases request PREEMPT.
const std::vector<uint64_t> kSteadyOffsets = {8, 20, 40, 70, 110, 170, 250, 360};

Image matrix_image(const SpmvMatrix& m) {
  Image image;
  for (size_t r = 0; r < m.pointer.size(); ++r) image.put32(kRowPtr + 4 * static_cast<uint32_t>(r), m.pointer[r]);
  image.touch(kRowPtr, kRowPtr + 4 * static_cast<uint32_t>(m.pointer.size()));
  for (size_t k = 0; k < m.column.size(); ++k) {
    image.put16(kColumnIndex + 2 * static_cast<uint32_t>(k), m.column[k]);
    image.put16(kValueArray + 2 * static_cast<uint32_t>(k), m.value[k]);
  }
  uint32_t bytes = 2 * static_cast<uint32_t>(m.column.size());
  image.touch(kColumnIndex, kColumnIndex + bytes);
  image.touch(kValueArray, kValueArray + bytes);
  for (uint32_t c = 0; c < kColumns; ++c) image.put16(kX + 2 * c, m.x[c]);
  image.touch(kX, kX + 2 * kColumns);
  for (uint32_t r = 0; r < kRows; ++r) image.put16(kY + 2 * r, 0xBEEF);
  image.touch(kY, kY + 2 * kRows);
  image.touch(kResults, kResults + 0x40);
  return image;
}

// JACC-MODE WALK
// Block lengths 4 to 12, with an empty block after every 16th and a
// trailing empty one, so every shape 6+3 block keeps one row a cycle.
std::vector<uint32_t> block_lengths(uint32_t blocks) {
  const uint32_t cycle[10] = {4, 12, 5, 11, 6, 10, 7, 9, 8, 8};
  std::vector<uint32_t> lengths;
  for (uint32_t b = 0; b < blocks; ++b) {
    lengths.push_back(cycle[b % 10]);
    if (b % 16 == 15) lengths.push_back(0);
  }
  lengths.push_back(0);
  return lengths;
}

uint16_t random_entry(Harness& h) {
  return static_cast<uint16_t>((h.rng() & 0x8000) | (8 + h.rng() % 16) << 10 | (h.rng() & 0x3FF));
}

Image jacc_image(Harness& h, const std::vector<uint32_t>& lengths) {
  Image image;
  std::vector<uint32_t> pointer = {0};
  for (uint32_t length : lengths) pointer.push_back(pointer.back() + length);
  for (size_t r = 0; r < pointer.size(); ++r) image.put32(kJaccRowPtr + 4 * static_cast<uint32_t>(r), pointer[r]);
  image.touch(kJaccRowPtr, kJaccRowPtr + 4 * static_cast<uint32_t>(pointer.size()));
  for (uint32_t a = 0; a < 20 * pointer.back(); a += 2) image.put16(kJaccRows + a, random_entry(h));
  image.touch(kJaccRows, kJaccRows + 20 * pointer.back());
  uint32_t out_bytes = static_cast<uint32_t>(lengths.size()) << kOutShift;
  for (uint32_t a = 0; a < out_bytes; a += 2) image.put16(kJaccOut + a, 0xBEEF);
  image.touch(kJaccOut, kJaccOut + out_bytes);
  image.touch(kJaccResults, kJaccResults + 0x40);
  return image;
}

R row_register(uint32_t b) { return R{static_cast<uint8_t>(10 + b % 8)}; }
R address_register(uint32_t b) { return R{static_cast<uint8_t>(20 + b % 8)}; }
V part_register(uint32_t b, unsigned part) { return V{static_cast<uint8_t>(8 + (b * kParts + part) % 8)}; }

// Each block is read out by csr.pop and its four parts, eight blocks a
// pass, and stored at its row number.
std::vector<uint32_t> build_jacc_walk(const std::vector<uint32_t>& lengths, Schedule& schedule, uint32_t& walk_start) {
  Program p;
  p.s0(cfgi(8, 0, 0)).end();
  p.s0(cfgi(7, 1, kJaccRowPtr)).end();
  p.s0(cfgi(7, 3, kJaccRows)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, static_cast<uint32_t>(lengths.size()))).end();
  walk_start = p.s0(cfgi(7, 0, 2)).end();
  uint32_t blocks = 0;
  for (uint32_t length : lengths) blocks += length ? 1 : 0;
  for (uint32_t b = 0; b < blocks; ++b) {
    size_t base = kParts * b;
    schedule.place(base, S0, csr_pop(row_register(b)));
    schedule.place(base + 1, S1, slli(address_register(b), row_register(b), static_cast<int32_t>(kOutShift)));
    for (unsigned part = 0; part < kParts; ++part) {
      schedule.place(base + part, ALU, jacc_rd(part_register(b, part), part));
      schedule.place(base + part + 6, LS,
                     vst_ext(part_register(b, part), address_register(b), static_cast<int32_t>(kJaccOut + 64 * part)));
    }
  }
  schedule.emit(p, 8 * kParts);

  // tail: a pop after the end, the walk's positions and the JACC status
  p.s0(lui(r1, kJaccResults)).end();
  p.s0(csr_pop(r2)).end();
  p.s0(rdcfg(r3, 7, 6)).end();
  p.s0(rdcfg(r4, 7, 7)).end();
  p.s0(rdcfg(r5, 7, 8)).end();
  p.s0(rdcfg(r6, 7, 9)).end();
  p.s0(rdcfg(r7, 8, 1)).end();
  for (unsigned k = 0; k < 6; ++k) p.ls(sw(R{static_cast<uint8_t>(2 + k)}, r1, static_cast<int32_t>(4 * k))).end();
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// MEASURED SWITCHES
struct SwitchCase {
  std::string name;
  uint64_t cycles = 0;
  bool dma_busy = false;
};

// An 8 KiB host DMA into its own window, pushed near the end of each turn
// of the background kernel, so that DMA traffic on every bank runs through
// the switch back and on into the measured switch.
bool push_dma(Harness& h) {
  if (!wait_channel_idle(h, 0, 40000)) return false;
  const uint32_t fields[7] = {kDmaSource, kDmaWindow, 0x400, 8, 0x400, 0x400, 0};
  for (unsigned k = 0; k < 7; ++k)
    if (!h.write32(kDmaChannelBase + 4 * k, fields[k])) return false;
  return h.write32(kDmaChannelBase + 0x1C, 1);
}

// A turn of the background kernel, ended by a switch back to the walking
// kernel, whose first bundle after a resume may be a CSR pop that waits
// for its queue to refetch. The DMA status is read before the request and
// the status registers are left to the measured switches, because the
// walking kernel runs on during host reads after the switch. With poll set, CTX_STATUS is read throughout
// that switch and must show it in progress until the first bundle issues.
bool background_turn(Harness& h, bool poll, std::vector<SwitchCase>& into, uint64_t& first_bundle) {
  uint64_t until = h.cycle() + kVisit;
  if (!run_until_or_done(h, [&] { return h.cycle() >= until; }, kVisit + 10, "the background kernel's turn")) return false;
  if (!push_dma(h)) return false;
  if (!h.kernel_running() || h.active_slot() != 1) return h.fail("the background kernel ended during its turn");
  uint32_t dma_status = 0;
  if (!h.read32(kDmaChannelBase + 0x20, dma_status)) return false;
  SwitchOptions options;
  options.check_time = false;
  options.poll_busy = poll;
  options.check_status = false;
  SwitchRecord record;
  if (!h.preempt(&record, options)) return false;
  first_bundle = record.stop_issues + 1;
  std::string where = std::string(record.resumed ? "resume" : "fresh start") + " at pc " + hex_text(record.first_pc);
  into.push_back({where, record.cycles(), (dma_status & 0x7) != 0});
  return true;
}

bool measure(Harness& h, const std::string& name, uint64_t first_bundle, std::vector<SwitchCase>& cases) {
  SwitchOptions options;
  options.check_time = false;
  options.poll_busy = false;
  SwitchRecord record;
  if (h.done_events) return h.fail("the walking kernel ended before the case " + name);
  if (!h.preempt(&record, options)) return false;
  uint32_t dma_status = 0;
  if (!h.read32(kDmaChannelBase + 0x20, dma_status)) return false;
  if (!record.resumed) return h.fail("case " + name + ": the background kernel did not resume from its image");
  std::string where = name + ", request at bundle " + std::to_string(record.issues_at_request + 1 - first_bundle);
  cases.push_back({where, record.cycles(), (dma_status & 0x7) != 0});
  return true;
}

// The background kernel runs first and is switched out into a fresh start
// of the walking kernel, so that every measured switch restores an image.
// The first case stops the walking kernel a few bundles after its walk
// start, while the walk's first lines are being read. The second stops it
// at its first bundle after a resume, while every queue refetches from its
// position. The steady cases stop it further into its loop, with each
// queue partly full and reads outstanding. The request's bundle counts the
// walking kernel's bundles issued since its start or resume, its first
// bundle being bundle 1.
// The switches back into the walking kernel are measured as well. The
// lock-step engine checks every write of both kernels.
struct Cases {
  std::vector<SwitchCase> out_of;          // out of the walking kernel
  std::vector<SwitchCase> into;            // back into it
};

bool run_cases(Harness& h, const std::vector<uint32_t>& walker, uint32_t walk_start, bool poll, Cases& cases) {
  h.host.configure({0, 100});
  AxiMemoryConfig config;
  config.ar_ready_percent = config.aw_ready_percent = config.w_ready_percent = 100;
  config.r_valid_percent = config.b_valid_percent = 100;
  config.read_latency_min = config.read_latency_max = 2;
  h.axi.configure(config);

  std::vector<uint32_t> other = background_kernel(kOther, 200, 30);
  if (!dma_fill_vm(h, kOther, kBackgroundBytes)) return false;
  for (uint32_t k = 0; k < 0x2000; ++k) h.axi_image.write(kDmaSource + k, static_cast<uint8_t>(h.rng()));
  if (!load_slot(h, {0, 0, walker, {}, {}}) || !load_slot(h, {1, 0, other, {}, {}})) return false;
  if (!check_program(h, 200000, 0, 0) || !check_program(h, 20000, 1, 0)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_slot(1, false)) return false;

  // WALK START
  uint64_t first = 0;
  if (!background_turn(h, poll, cases.into, first)) return false;
  if (!run_until_or_done(h, [&] { return h.last_issue_pc == walk_start; }, 40000, "the walk start")) return false;
  if (!measure(h, "walk start", first, cases.out_of)) return false;

  // FIRST BUNDLE AFTER A RESUME
  if (!background_turn(h, poll, cases.into, first)) return false;
  if (!measure(h, "at resume", first, cases.out_of)) return false;

  // STEADY
  for (uint64_t offset : kSteadyOffsets) {
    if (!background_turn(h, poll, cases.into, first)) return false;
    if (!run_until_or_done(h, [&] { return h.issues >= first + offset; }, 40000, "the walking kernel's loop")) return false;
    if (!measure(h, "loop", first, cases.out_of)) return false;
  }

  // END OF BOTH KERNELS
  if (!background_turn(h, poll, cases.into, first)) return false;
  uint64_t dones = h.done_events;
  if (!h.run_until([&] { return h.done_events > dones; }, 400000, "the walking kernel's done")) return false;
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the last writes")) return false;
  if (!h.start_slot(1, false)) return false;
  if (!h.run_until([&] { return h.done_events == dones + 2; }, 400000, "the background kernel's done")) return false;
  if (!h.finish_kernels(2)) return false;
  if (!wait_channel_idle(h, 0, 40000)) return false;
  return h.compare_vm(kOther, kBackgroundBytes);
}

// Prints every case and fails when one passes the limit. The planted fault
// switch-limit-100 lowers the limit, so that the check can be seen to fail.
bool report(Harness& h, const char* kernel, const Cases& cases) {
  const uint64_t limit = h.options().plant == "switch-limit-100" ? 100 : kSwitchLimit;
  uint64_t longest = 0;
  for (const auto* list : {&cases.out_of, &cases.into}) {
    const char* direction = list == &cases.out_of ? "out of" : "into";
    for (const SwitchCase& c : *list) {
      std::printf("perf_switch: %s the %s walk, %-34s %llu cycles (limit %u, DMA channel %s %s)\n", direction, kernel,
                  c.name.c_str(), static_cast<unsigned long long>(c.cycles), kSwitchLimit, c.dma_busy ? "busy" : "idle",
                  list == &cases.out_of ? "after the switch" : "at the request");
      longest = std::max(longest, c.cycles);
    }
  }
  std::printf("perf_switch: %s walk, longest of %zu switches %llu cycles\n", kernel,
              cases.out_of.size() + cases.into.size(), static_cast<unsigned long long>(longest));
  if (cases.out_of.size() != 2 + kSteadyOffsets.size()) {
    return h.fail("only " + std::to_string(cases.out_of.size()) + " switches out of the walk measured");
  }
  if (longest > limit) {
    return h.fail("a switch beside the " + std::string(kernel) + " walk took " + std::to_string(longest) +
                  " cycles, limit " + std::to_string(limit));
  }
  return true;
}

// SpMV kernel of the SpMV tests with the unit-stride loads beside it,
// which keep the walk's line reads waiting on the fixed path.
bool spmv_cases(Harness& h, bool poll) {
  h.set_base_core(false);
  SpmvMatrix m = make_spmv_matrix(h, kRows, kColumns);
  if (!load_image(h, matrix_image(m))) return false;
  SpmvKernel kernel;
  kernel.x = kX;
  kernel.y = kY;
  kernel.results = kResults;
  kernel.rp_base = kRowPtr;
  kernel.col_base = kColumnIndex;
  kernel.val_base = kValueArray;
  kernel.rows = kRows;
  kernel.chunks = m.chunks;
  kernel.registers = SpmvRegisters::low_gathers;
  kernel.loads = true;
  Schedule schedule;
  SpmvMarks marks;
  std::vector<uint32_t> words = build_spmv_kernel(kernel, schedule, &marks);

  Cases cases;
  bool ran = run_cases(h, words, marks.walk_start, poll, cases);
  if (!ran) {
    report(h, "SpMV", cases);
    return false;
  }
  if (!h.compare_vm(kY, 2 * kRows) || !h.compare_vm(kResults, 20)) return false;
  for (uint32_t r = 0; r < kRows; ++r) {
    uint16_t seen = model_half(h.model(), kY + 2 * r);
    if (seen != half_of(m.sum[r])) {
      return h.fail("y row " + std::to_string(r) + " is " + hex_text(seen) + ", the exact sum " + std::to_string(m.sum[r]));
    }
  }
  return report(h, "SpMV", cases);
}

// JACC-mode walk read out block by block, with the row stream into JACC
// running at the preemption.
bool perf_switch_jacc(Harness& h) {
  h.set_base_core(false);
  std::vector<uint32_t> lengths = block_lengths(kJaccBlocks);
  if (!load_image(h, jacc_image(h, lengths))) return false;
  Schedule schedule;
  uint32_t walk_start = 0;
  std::vector<uint32_t> words = build_jacc_walk(lengths, schedule, walk_start);

  Cases cases;
  bool ran = run_cases(h, words, walk_start, false, cases);
  if (!ran) {
    report(h, "JACC", cases);
    return false;
  }
  uint32_t out_bytes = static_cast<uint32_t>(lengths.size()) << kOutShift;
  if (!h.compare_vm(kJaccOut, out_bytes) || !h.compare_vm(kJaccResults, 24)) return false;
  return report(h, "JACC", cases);
}

bool perf_switch_spmv(Harness& h) { return spmv_cases(h, false); }

// The same run with CTX_STATUS read throughout each switch back into the
// walking kernel.
bool switch_busy_walk_resume(Harness& h) { return spmv_cases(h, true); }

RegisterTest register_perf_switch_spmv("perf_switch_spmv", perf_switch_spmv);
RegisterTest register_switch_busy_walk_resume("switch_busy_walk_resume", switch_busy_walk_resume);
RegisterTest register_perf_switch_jacc("perf_switch_jacc", perf_switch_jacc);

}  // namespace

}  // namespace tb
