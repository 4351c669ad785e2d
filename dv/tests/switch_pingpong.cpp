#include <cstdio>
#include <tuple>

#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kRegionBytes = 0x8000;
constexpr unsigned kOuter = 40;

// Offsets inside a kernel's region
constexpr uint32_t kInput = 0x0000;       // affine stream 0, 4 KiB
constexpr uint32_t kRing = 0x1000;        // circular stream 1
constexpr uint32_t kStored = 0x2000;      // affine store stream 2, 4 KiB
constexpr uint32_t kBlocks = 0x3000;      // JACC readouts, 256 bytes a pass
constexpr uint32_t kFinal = 0x6000;
constexpr uint32_t kOperands = 0x7000;

struct Flavour {
  uint32_t region;
  unsigned rounding;
  unsigned shape;                         // JACC block shape
  unsigned parts;                         // readout parts of that shape
  uint32_t ring_length;
  uint32_t ring_step;
  uint32_t ring_pointer;
};

// One pass of the inner loop loads a row from each stream, feeds both to
// JACC, accumulates in fp32 and fp16 and stores through a third stream.
// Each outer pass closes the JACC block and reads it out in the kernel's
// rounding mode.
struct Kernel {
  std::vector<uint32_t> words;
  uint32_t tail = 0;                      // first bundle after the loop nest
};

Kernel build_kernel(const Flavour& f) {
  Kernel kernel;
  Program p;
  Label outer_last, inner_last;
  p.s0(cfgi(0, 0, f.rounding)).end();
  p.s0(cfgi(8, 0, f.shape)).end();
  const std::tuple<unsigned, unsigned, uint32_t> config[] = {
      {1, 0, 0}, {1, 1, f.region + kInput}, {1, 2, 64}, {1, 3, 64},
      {2, 0, 1}, {2, 1, f.region + kRing}, {2, 8, f.ring_length}, {2, 9, f.ring_step}, {2, 10, f.ring_pointer},
      {3, 0, 0}, {3, 1, f.region + kStored}, {3, 2, 64}, {3, 3, 64}};
  for (const auto& [group, field, value] : config) p.s0(cfgi(group, field, value)).end();
  p.bundle().s0(lui(r1, f.region + kOperands)).s1(lui(r7, f.region + kBlocks)).end();
  unsigned offset = 0;
  for (V v : {v1, v2, v9, v10, v11, v13}) {
    p.ls(vld_ext(v, r1, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  p.bundle().s0(addi(r5, r0, 0)).s1(addi(r6, r0, 0)).end();
  pad(p, 5);

  // LOOP NEST
  p.s0(loopi(1, kOuter, outer_last)).end();
  p.s0(loopi(0, 8, inner_last)).end();
  p.bundle().ls(vld_s(v5, 0)).fma(fma_s(v9, v1, v2)).end();
  p.bundle().s0(addi(r5, r5, 1)).ls(vld_s(v6, 1)).end();
  p.alu(vadd(v11, v11, v1)).end();
  p.s0(add(r6, r6, r5)).end();
  pad(p, 1);
  p.alu(jacc_row(v5)).end();
  p.bundle().ls(vst_s(v10, 2)).alu(jacc_row(v6)).end();
  p.fma(fadd_h(v10, v5, v6)).end();
  p.bind(inner_last);
  p.alu(vfmax(v13, v13, v5)).end();
  p.alu(jacc_swap()).end();
  for (unsigned part = 0; part < f.parts; ++part) p.alu(jacc_rd(V{static_cast<uint8_t>(24 + part)}, part)).end();
  pad(p, 6);
  for (unsigned part = 0; part < f.parts; ++part) {
    p.ls(vst_ext(V{static_cast<uint8_t>(24 + part)}, r7, static_cast<int32_t>(64 * part))).end();
  }
  p.bind(outer_last);
  p.s0(addi(r7, r7, 256)).end();

  // RESULTS
  kernel.tail = p.here();
  pad(p, 8);
  p.s0(lui(r2, f.region + kFinal)).end();
  p.s0(rdcfg(r3, 0, 1)).end();
  offset = 0;
  for (V v : {v9, v10, v11, v13}) {
    p.ls(vst_ext(v, r2, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  p.ls(sw(r5, r2, 0x100)).end();
  p.ls(sw(r6, r2, 0x104)).end();
  p.ls(sw(r3, r2, 0x108)).end();
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
  return kernel;
}

bool fill_region(Harness& h, uint32_t region) {
  if (!dma_fill_vm(h, region, kRegionBytes)) return false;
  std::vector<uint32_t> words;
  for (unsigned k = 0; k < 6 * 16; ++k) {
    auto half = [&] { return static_cast<uint32_t>((h.rng() & 0x8000) | (8 + h.rng() % 14) << 10 | (h.rng() & 0x3FF)); };
    words.push_back(half() | half() << 16);
  }
  return h.write_vm(region + kOperands, words);
}

// Two kernels that differ in rounding mode, stream settings and JACC shape
// are switched back and forth every few hundred cycles until both end, and
// each gives the memory of its uninterrupted run.
bool switch_pingpong(Harness& h) {
  const Flavour flavours[2] = {{0x10000, 1, 1, 2, 100, 7, 0}, {0x18000, 3, 0, 4, 77, 13, 5}};
  Kernel kernels[2];
  for (unsigned slot = 0; slot < 2; ++slot) {
    kernels[slot] = build_kernel(flavours[slot]);
    if (!fill_region(h, flavours[slot].region)) return false;
    if (!load_slot(h, {slot, 0, kernels[slot].words, {}, {}})) return false;
    if (!check_program(h, 40000, slot, 0)) return false;
  }
  pds::Model alone[2] = {h.model(), h.model()};
  for (unsigned slot = 0; slot < 2; ++slot)
    if (!uninterrupted_run(h, alone[slot], slot, 40000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_slot(0, false)) return false;

  // PING-PONG
  unsigned dones = 0;
  while (dones == 0) {
    uint64_t until = h.cycle() + 100 + h.rng() % 250;
    if (!run_until_or_done(h, [&] { return h.cycle() >= until; }, 2000, "the next switch")) return false;
    if (h.fault_events) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
    if (h.done_events) break;
    // no request once the kernel has left its loop nest, so that it never races done
    if (h.last_issue_pc >= kernels[h.active_slot()].tail) continue;
    if (!h.preempt()) return false;
  }

  // The kernel left over resumes from its image.
  unsigned ended = h.active_slot();
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the ended kernel's last writes")) return false;
  uint32_t context = 0;
  if (!h.read32(kRegCtxStatus, context)) return false;
  uint32_t expected = ended ? kCtxImage0 : kCtxImage1;
  if (context != expected) return h.fail("CTX_STATUS " + hex_text(context) + " with one kernel ended, expected " + hex_text(expected));
  if (!h.preempt_refused()) return false;
  if (!h.start_slot(ended ^ 1, false)) return false;
  if (!h.run_until([&] { return h.done_events == 2; }, 100000, "the second kernel's done")) return false;
  if (!h.read32(kRegCtxStatus, context)) return false;
  if (context != 0) return h.fail("CTX_STATUS " + hex_text(context) + " after both kernels ended, expected 0");
  if (!h.finish_kernels(2)) return false;

  report_switches(h, "switch_pingpong");
  if (h.switch_log.size() < 10) return h.fail("only " + std::to_string(h.switch_log.size()) + " switches");
  for (unsigned slot = 0; slot < 2; ++slot) {
    std::string name = "slot " + std::to_string(slot) + " kernel";
    if (!compare_with(h, alone[slot], flavours[slot].region, kRegionBytes, name)) return false;
  }
  return true;
}

RegisterTest register_switch_pingpong("switch_pingpong", switch_pingpong);

}  // namespace

}  // namespace tb
