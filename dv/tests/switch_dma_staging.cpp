#include <cstdio>

#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kOut = 0x10000;
constexpr uint32_t kOtherOut = 0x11000;
constexpr uint32_t kWindow = 0x36000;
constexpr uint32_t kSource = 0x84000000;

constexpr DmaDescriptor kStaged{kSource, kWindow, 0x100, 2, 0x200, 0x100, 0};
constexpr DmaDescriptor kOtherStaged{0x85000010, 0x2F000, 0x30, 3, 0x40, 0x50, 2};

// Stages a descriptor, spends a loop in which the switch lands, then pushes
// and waits, and stores the staged fields as rdcfg reads them.
std::vector<uint32_t> build_first(uint32_t& loop_start, uint32_t& loop_end) {
  Program p;
  Label last;
  p.s0(lui(r20, kOut)).end();
  stage_descriptor(p, kStaged);
  p.s0(addi(r5, r0, 0)).end();
  loop_start = p.here();
  p.s0(loopi(0, 400, last)).end();
  p.s0(addi(r5, r5, 1)).end();
  p.bind(last);
  p.s0(xori(r6, r5, 9)).end();
  loop_end = p.here();
  p.s0(dma_go(r10, 0)).end();
  pad(p, 4);
  p.s0(dma_wait(r11, 0)).end();
  pad(p, 1);
  for (unsigned field = 0; field < 7; ++field) {
    p.s0(rdcfg(r12, 5, field)).end();
    p.ls(sw(r12, r20, static_cast<int32_t>(4 * field))).end();
  }
  p.ls(sw(r10, r20, 0x40)).end();
  p.ls(sw(r11, r20, 0x44)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// Stages a different descriptor and never pushes it.
std::vector<uint32_t> build_second() {
  Program p;
  Label last;
  p.bundle().s0(lui(r20, kOtherOut)).s1(addi(r5, r0, 0)).end();
  stage_descriptor(p, kOtherStaged);
  p.s0(loopi(0, 400, last)).end();
  p.s0(addi(r5, r5, 1)).end();
  p.bind(last);
  p.s0(nop()).end();
  for (unsigned field = 0; field < 7; ++field) {
    p.s0(rdcfg(r12, 5, field)).end();
    p.ls(sw(r12, r20, static_cast<int32_t>(4 * field))).end();
  }
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool expect_fields(Harness& h, uint32_t address, const DmaDescriptor& d, const std::string& who) {
  const uint32_t fields[7] = {d.axi_addr, d.vm_addr, d.row_len, d.rows, d.axi_pitch, d.vm_pitch, d.flags};
  for (unsigned field = 0; field < 7; ++field) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + address + 4 * field, seen)) return false;
    if (seen != fields[field]) {
      return h.fail(who + ": rdcfg of staging field " + std::to_string(field) + " " + hex_text(seen) + ", staged " +
                    hex_text(fields[field]));
    }
  }
  return true;
}

// The kernel's staging descriptor is part of its context image (row 38), so
// a switch between staging and dma.go must not lose it, and the other
// kernel's staging must not leak into it. The reference model does not keep
// the staging descriptor across a switch, so this test runs without the
// lock-step engine and checks what the specification fixes: both kernels
// read back their own fields, the push is accepted, and the window holds the
// AXI source after dma.wait.
bool switch_dma_staging(Harness& h) {
  h.lockstep_enabled = false;
  uint32_t loop_start = 0, loop_end = 0;
  std::vector<uint32_t> first = build_first(loop_start, loop_end);
  for (uint32_t k = 0; k < 0x300; ++k) h.axi_image.write(kSource + k, static_cast<uint8_t>(h.rng()));
  if (!fill_vm(h, kOut, 0x100) || !fill_vm(h, kOtherOut, 0x100) || !fill_vm(h, kWindow, 0x200)) return false;
  if (!load_slot(h, {0, 0, first, {}, {}}) || !load_slot(h, {1, 0, build_second(), {}, {}})) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_slot(0, false)) return false;

  // Preempt inside the loop, between staging and dma.go, twice.
  for (unsigned round = 0; round < 2; ++round) {
    uint64_t mark = h.issues;
    if (!run_until_or_done(h, [&] { return h.issues > mark + 200 && h.last_issue_pc > loop_start && h.last_issue_pc < loop_end; },
                           20000, "the loop")) {
      return false;
    }
    if (h.done_events) return h.fail("the first kernel ended before its preemption");
    if (!h.preempt()) return false;
    if (!visit_other(h, 200)) return false;
  }
  if (!h.run_until([&] { return h.done_events == 1; }, 50000, "the first kernel's done")) return false;
  if (!h.start_slot(1, false)) return false;
  if (!h.run_until([&] { return h.done_events == 2; }, 50000, "the second kernel's done")) return false;
  if (!wait_channel_idle(h, 0, 20000)) return false;

  // RESULTS
  if (!expect_fields(h, kOut, kStaged, "first kernel") || !expect_fields(h, kOtherOut, kOtherStaged, "second kernel")) {
    return false;
  }
  uint32_t go = 0, wait = 0;
  if (!h.read32(kVmBase + kOut + 0x40, go) || !h.read32(kVmBase + kOut + 0x44, wait)) return false;
  if (go != 0 || wait != 0) return h.fail("dma.go " + std::to_string(go) + " and dma.wait " + std::to_string(wait) + ", expected 0 and 0");
  for (uint32_t row = 0; row < kStaged.rows; ++row) {
    for (uint32_t offset = 0; offset < kStaged.row_len; offset += 4) {
      uint32_t seen = 0;
      uint32_t vm = kStaged.vm_addr + row * kStaged.vm_pitch + offset;
      uint32_t axi = kStaged.axi_addr + row * kStaged.axi_pitch + offset;
      if (!h.read32(kVmBase + vm, seen)) return false;
      if (seen != h.axi_image.read32(axi)) {
        return h.fail("window word " + hex_text(vm) + " " + hex_text(seen) + ", AXI source " + hex_text(h.axi_image.read32(axi)));
      }
    }
  }
  report_switches(h, "switch_dma_staging");
  return true;
}

RegisterTest register_switch_dma_staging("switch_dma_staging", switch_dma_staging);

}  // namespace

}  // namespace tb
