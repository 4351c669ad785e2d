#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kVmDma = 0xA000;
constexpr uint32_t kAxiSource = 0x83000000;
constexpr uint32_t kDmaBytes = 512;
constexpr unsigned kDmaChannel = 2;

struct Layout {
  uint32_t wait = 0;   // dma.wait, under the breakpoint
};

std::vector<uint32_t> build(Layout& at) {
  Program p;
  p.bundle().s0(addi(r1, r0, 7)).s1(addi(r2, r0, 9)).end();
  stage_descriptor(p, {kAxiSource, kVmDma, kDmaBytes, 1, 0, 0, 0});
  p.s0(dma_go(r17, kDmaChannel)).end();
  pad(p, 3);
  at.wait = p.bundle().s0(dma_wait(r18, kDmaChannel)).s1(add(r3, r1, r2)).end();
  p.s0(lui(r21, kVmDma)).end();
  p.ls(vld(v7, r21, 0)).end();
  p.ls(vld(v8, r21, 224)).end();
  pad(p, 4);
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// The DMA's AXI reads are held while the kernel stops at a breakpoint on its
// dma.wait, so the first bundle after the resume waits on the channel.
bool resume_held_wait(Harness& h) {
  Layout at;
  std::vector<uint32_t> program = build(at);
  if (!fill_vm(h, kVmDma, kDmaBytes)) return false;
  for (uint32_t k = 0; k < kDmaBytes; k += 4) {
    uint32_t word = static_cast<uint32_t>(h.rng());
    h.axi_image.write32(kAxiSource + k, word);
    h.reference_image.write32(kAxiSource + k, word);
  }
  if (!h.load_program(0, 0, program)) return false;
  if (!check_program(h, 2000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  // STOP AT THE BREAKPOINT WITH THE CHANNEL BUSY
  uint32_t value = 0;
  h.axi.hold_reads(true);
  if (!h.write32(kRegBp0, 0x80000000u | at.wait)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!wait_status(h, kStatusHalted, kStatusHalted, 2000, value)) return false;
  if (!h.read32(kRegStatus, value)) return false;
  if (status_pc(value) != at.wait) return h.fail("halted at pc " + std::to_string(status_pc(value)) + ", breakpoint at " + std::to_string(at.wait));
  if (!h.write32(kRegIrqStatus, kIrqHalted) || !h.write32(kRegBp0, 0)) return false;
  if (!h.read32(channel_register(kDmaChannel, 0x20), value)) return false;
  if ((value & 0xF) == 0) return h.fail("channel idle at the breakpoint although its AXI reads are held");

  // RESUME INTO THE WAIT
  uint64_t issued = h.issues;
  if (!h.write32(kRegDbgCtrl, kDbgResume)) return false;
  h.run(60);
  if (h.issues != issued) return h.fail("dma.wait issued while its channel was busy");
  if (!h.read32(kRegStatus, value)) return false;
  if (value & kStatusHalted) return h.fail("still halted after the resume");
  h.axi.hold_reads(false);

  // RESULTS
  if (!h.wait_irq(5000)) return false;
  if (!h.finish_kernel()) return false;
  if (h.issues <= issued) return h.fail("no bundle issued after the resume");
  return h.compare_vm(kVmDma, kDmaBytes);
}

RegisterTest register_resume_held_wait("resume_held_wait", resume_held_wait);

}  // namespace

}  // namespace tb
