#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kVmData = 0x8000;
constexpr uint32_t kVmDma = 0x9000;
constexpr uint32_t kAxiSource = 0x82000000;
constexpr unsigned kDmaChannel = 1;
constexpr unsigned kSteps = 30;

struct Layout {
  uint32_t loop_first = 0, loop_end = 0;   // nested loop, halt request lands here
  uint32_t inner_bp = 0;                   // breakpoint inside a loop body
  uint32_t line[6] = {};                   // straight-line bundles
  uint32_t wait = 0;                       // dma.wait
};

std::vector<uint32_t> build(Layout& at) {
  Program p;
  Label inner_last, outer_last, third_last;

  // PROLOGUE
  p.s0(lui(r20, kVmData)).end();
  p.ls(vld(v1, r20, 0)).end();
  p.ls(vld(v2, r20, 32)).end();
  p.ls(vld(v3, r20, 64)).end();
  p.ls(vld(v4, r20, 96)).end();
  p.bundle().s0(addi(r1, r0, 0)).s1(addi(r2, r0, 0)).end();
  p.bundle().s0(addi(r5, r0, 0)).s1(lui(r6, 0x0F0F1234)).end();
  p.bundle().s0(addi(r7, r0, 1)).s1(addi(r8, r0, 0)).alu(pfroms(p3, r6)).end();
  pad(p, 3);

  // NESTED LOOP
  at.loop_first = p.here();
  p.s0(loopi(1, 60, outer_last)).end();
  p.s0(loopi(0, 8, inner_last)).end();
  p.bundle().s0(addi(r1, r1, 1)).alu(vadd(v3, v3, v1)).end();
  p.bundle().s0(add(r2, r2, r1)).fma(fadd_h(v5, v1, v4)).end();
  p.bind(inner_last);
  p.bundle().s0(xor_(r4, r2, r1)).alu(vicmp_h(p2, v3, v4, 2)).end();
  p.bind(outer_last);
  p.bundle().s0(addi(r5, r5, 1)).s1(add(r6, r6, r5)).end();
  at.loop_end = p.here();
  pad(p, 6);

  // LOOP WITH A BREAKPOINT IN ITS BODY
  p.s0(loopi(2, 3, third_last)).end();
  p.s0(addi(r7, r7, 3)).end();
  at.inner_bp = p.s0(add(r8, r8, r7)).end();
  p.bind(third_last);
  p.s0(xor_(r9, r8, r7)).end();

  // STRAIGHT LINE
  at.line[0] = p.s0(addi(r10, r0, 11)).end();
  at.line[1] = p.bundle().s0(addi(r11, r10, 1)).s1(addi(r12, r0, 5)).end();
  at.line[2] = p.s0(add(r13, r11, r12)).end();
  at.line[3] = p.bundle().s0(sub(r14, r13, r10)).alu(vsub(v6, v1, v2)).end();
  at.line[4] = p.s0(xor_(r15, r14, r13)).end();
  at.line[5] = p.s0(or_(r16, r15, r10)).end();

  // DMA IN AND A HELD WAIT
  stage_descriptor(p, {kAxiSource, kVmDma, 256, 1, 0, 0, 0});
  p.s0(dma_go(r17, kDmaChannel)).end();
  pad(p, 3);
  at.wait = p.s0(dma_wait(r18, kDmaChannel)).end();
  p.s0(lui(r21, kVmDma)).end();
  p.ls(vld(v7, r21, 0)).end();
  p.ls(vld(v8, r21, 96)).end();
  pad(p, 4);
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool clear_halt_irq(Harness& h) { return h.write32(kRegIrqStatus, kIrqHalted); }

// Waits for the halt that follows a resume or step and checks the
// interrupt bit that reports it.
bool wait_halt(Harness& h, const std::string& where, uint64_t limit) {
  uint32_t status = 0, irq = 0;
  if (!wait_status(h, kStatusHalted, kStatusHalted, limit, status)) return h.fail(where + ": " + h.failure());
  h.run(40);   // issued ops finish while halted
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (!(irq & kIrqHalted)) return h.fail(where + ": halted without IRQ_STATUS halted");
  if (h.lockstep().failed()) return h.fail(where + ": lock-step: " + h.lockstep().mismatch());
  return clear_halt_irq(h);
}

bool debug_run_control(Harness& h) {
  Layout at;
  std::vector<uint32_t> program = build(at);
  if (!fill_vm(h, kVmData, 256) || !fill_vm(h, kVmDma, 256)) return false;
  for (uint32_t k = 0; k < 256; k += 4) {
    uint32_t word = static_cast<uint32_t>(h.rng());
    h.axi_image.write32(kAxiSource + k, word);
    h.reference_image.write32(kAxiSource + k, word);
  }
  if (!h.load_program(0, 0, program)) return false;
  if (!check_program(h, 20000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  const std::vector<unsigned> sregs = {1, 2, 4, 5, 6, 7, 8, 20};
  const std::vector<unsigned> pregs = {0, 2, 3};
  uint32_t value = 0;

  // DEBUG WINDOW REFUSED WHILE IDLE AND RUNNING
  if (!h.read32(kDebugSregs + 4, value, kRespSlverr)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.run_until([&] { return h.issues >= 200; }, 20000, "200 issued bundles")) return false;
  if (!h.read32(kDebugSregs + 4, value, kRespSlverr)) return false;

  // HALT REQUEST IN THE NESTED LOOP
  if (!h.write32(kRegDbgCtrl, kDbgHalt)) return false;
  if (!wait_halt(h, "halt request", 2000)) return false;
  uint64_t issued = h.issues;
  if (h.model().pc() < at.loop_first || h.model().pc() >= at.loop_end) {
    return h.fail("halt landed outside the nested loop, at pc " + std::to_string(h.model().pc()));
  }
  if (!h.model().loops()[1].active) return h.fail("halt landed with the outer loop inactive in the model");
  if (!compare_debug_window(h, sregs, pregs, {1, 3, 4, 5}, "after the halt request")) return false;
  h.run(100);
  if (h.issues != issued) return h.fail("bundles issued while halted");

  // SINGLE STEPS
  for (unsigned k = 0; k < kSteps; ++k) {
    std::string where = "step " + std::to_string(k);
    uint64_t before = h.issues;
    if (!h.write32(kRegDbgCtrl, kDbgStep)) return false;
    if (!h.run_until([&] { return h.issues > before; }, 500, where + " issue")) return false;
    if (!wait_halt(h, where, 500)) return false;
    if (h.issues != before + 1) return h.fail(where + ": " + std::to_string(h.issues - before) + " bundles issued");
    if (!compare_debug_window(h, sregs, pregs, {}, where)) return false;
  }
  if (!compare_debug_window(h, sregs, pregs, {1, 3, 4, 5}, "after the steps")) return false;

  // BREAKPOINT IN A LOOP BODY
  if (!h.write32(kRegBp0, 0x80000000u | at.inner_bp) || !h.read32(kRegBp0, value)) return false;
  if (value != (0x80000000u | at.inner_bp)) return h.fail("BP0 reads back " + std::to_string(value));
  const std::vector<unsigned> loop_sregs = {5, 7, 8};
  for (unsigned hit = 0; hit < 3; ++hit) {
    std::string where = "loop breakpoint hit " + std::to_string(hit);
    uint64_t before = h.issues;
    if (!h.write32(kRegDbgCtrl, kDbgResume)) return false;
    if (!h.run_until([&] { return h.issues > before; }, 500, where + " resume")) return false;
    if (!wait_halt(h, where, 20000)) return false;
    if (h.model().pc() != at.inner_bp) return h.fail(where + ": halted before pc " + std::to_string(h.model().pc()));
    if (hit > 0 && h.issues - before != 3) return h.fail(where + ": " + std::to_string(h.issues - before) + " bundles between hits, expected 3");
    if (!compare_debug_window(h, loop_sregs, {}, {}, where)) return false;
  }
  if (!h.write32(kRegBp0, 0)) return false;

  // FOUR BREAKPOINTS ON THE STRAIGHT LINE
  const unsigned targets[4] = {0, 1, 3, 5};
  for (unsigned bp = 0; bp < 4; ++bp)
    if (!h.write32(kRegBp0 + 4 * bp, 0x80000000u | at.line[targets[bp]])) return false;
  // registers written before each target, the others are still undefined
  const std::vector<unsigned> line_sregs[4] = {{9}, {9, 10}, {9, 10, 11, 12, 13}, {9, 10, 11, 12, 13, 14, 15}};
  for (unsigned bp = 0; bp < 4; ++bp) {
    std::string where = "breakpoint BP" + std::to_string(bp);
    uint64_t before = h.issues;
    if (!h.write32(kRegDbgCtrl, kDbgResume)) return false;
    if (!h.run_until([&] { return h.issues > before; }, 500, where + " resume")) return false;
    if (!wait_halt(h, where, 2000)) return false;
    if (h.model().pc() != at.line[targets[bp]]) return h.fail(where + ": halted before pc " + std::to_string(h.model().pc()));
    if (bp > 0 && h.issues - before != targets[bp] - targets[bp - 1]) {
      return h.fail(where + ": " + std::to_string(h.issues - before) + " bundles issued since the last breakpoint");
    }
    if (!compare_debug_window(h, line_sregs[bp], {}, {}, where)) return false;
  }
  if (!compare_debug_window(h, {}, {}, {6}, "at BP3")) return false;
  for (unsigned bp = 0; bp < 4; ++bp)
    if (!h.write32(kRegBp0 + 4 * bp, 0)) return false;

  // HALT WHILE DMA.WAIT HOLDS ISSUE
  h.axi.hold_reads(true);
  if (!h.write32(kRegDbgCtrl, kDbgResume)) return false;
  if (!h.run_until([&] { return h.model().pc() == at.wait; }, 2000, "every bundle before dma.wait")) return false;
  h.run(40);
  if (h.model().pc() != at.wait) return h.fail("dma.wait issued while the AXI reads were held");
  if (!h.write32(kRegDbgCtrl, kDbgHalt)) return false;
  if (!wait_halt(h, "halt during dma.wait", 500)) return false;
  if (!h.read32(kRegStatus, value)) return false;
  if (status_pc(value) != at.wait) return h.fail("STATUS pc " + std::to_string(status_pc(value)) + " while halted on dma.wait");
  issued = h.issues;
  h.axi.hold_reads(false);
  if (!wait_channel_idle(h, kDmaChannel, 5000)) return false;
  h.run(100);
  if (h.issues != issued) return h.fail("dma.wait issued while halted");
  if (!compare_debug_window(h, {16, 17}, {}, {}, "halted on dma.wait")) return false;

  // RESUME TO DONE
  if (!h.write32(kRegDbgCtrl, kDbgResume)) return false;
  if (!h.wait_irq(5000)) return false;
  if (!h.finish_kernel()) return false;
  return h.compare_vm(kVmDma, 256);
}

RegisterTest register_debug_run_control("debug_run_control", debug_run_control);

}  // namespace

}  // namespace tb
