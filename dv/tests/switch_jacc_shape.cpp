#include <cstdio>

#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kRegionA = 0x10000;
constexpr uint32_t kRegionB = 0x18000;
constexpr uint32_t kRows = 0x0000;        // eight 64-byte JACC rows
constexpr uint32_t kOut = 0x1000;
constexpr uint32_t kOutBytes = 0x300;
constexpr uint32_t kSpinPasses = 200;

struct Kernel {
  std::vector<uint32_t> words;
  uint32_t spin_first = 0;                // the loop that the host preempts
  uint32_t spin_last = 0;
  Label spin_end;                         // resolved by Program::finish
};

void load_rows(Program& p, uint32_t region, unsigned count) {
  p.s0(lui(r1, region + kRows)).end();
  for (unsigned k = 0; k < count; ++k) p.ls(vld_ext(V{static_cast<uint8_t>(1 + k)}, r1, static_cast<int32_t>(64 * k))).end();
  pad(p, 6);
}

void spin(Program& p, Kernel& kernel) {
  p.s0(loopi(0, kSpinPasses, kernel.spin_end)).end();
  kernel.spin_first = p.here();
  p.s0(nop()).end();
  p.s0(nop()).end();
  p.bind(kernel.spin_end);
  kernel.spin_last = p.s0(nop()).end();
}

void read_config(Program& p, unsigned at) {
  p.s0(rdcfg(r3, 8, 0)).end();
  p.s0(rdcfg(r4, 8, 1)).end();
  pad(p, 5);
  p.ls(sw(r3, r5, static_cast<int32_t>(at))).end();
  p.ls(sw(r4, r5, static_cast<int32_t>(at + 4))).end();
}

void store_parts(Program& p, unsigned first, unsigned parts, unsigned at) {
  pad(p, 6);
  for (unsigned k = 0; k < parts; ++k) {
    p.ls(vst_ext(V{static_cast<uint8_t>(first + k)}, r5, static_cast<int32_t>(at + 64 * k))).end();
  }
}

// KERNEL A
// Shape 2. Block 1 is closed and waits in the readout register, and block 2
// has two rows in the open bank, when the host preempts the spin loop. After
// the resume both are read out in shape 2.
void build_a(Kernel& kernel) {
  Program p;
  p.s0(lui(r5, kRegionA + kOut)).end();
  p.s0(cfgi(8, 0, 2)).end();
  load_rows(p, kRegionA, 7);
  p.alu(jacc_row(v1)).end();
  p.alu(jacc_row(v2)).end();
  p.alu(jacc_row(v3)).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_row(v4)).end();
  p.alu(jacc_row(v5)).end();
  spin(p, kernel);

  p.alu(jacc_rd(v16, 0)).end();
  p.alu(jacc_row(v6)).end();
  p.alu(jacc_row(v7)).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_rd(v17, 0)).end();
  p.alu(jacc_rd(v18, 1)).end();
  store_parts(p, 16, 3, 0);
  read_config(p, 0x200);
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
}

// KERNEL B
// Starts fresh while A holds a full readout register: it reads the shape
// and status first, then a jacc.rd that must find no block. A block of
// four rows reads out in the reset shape. Then shape 1, whose block is
// closed when the host preempts B in turn, and read out after B resumes.
void build_b(Kernel& kernel) {
  Program p;
  p.s0(lui(r5, kRegionB + kOut)).end();
  read_config(p, 0x200);
  p.alu(jacc_rd(v20, 0)).end();
  pad(p, 5);
  p.s0(rdcfg(r6, 8, 1)).end();
  pad(p, 5);
  p.ls(sw(r6, r5, 0x208)).end();
  p.s0(cfgi(8, 1, 0)).end();
  load_rows(p, kRegionB, 6);
  for (unsigned k = 0; k < 4; ++k) p.alu(jacc_row(V{static_cast<uint8_t>(1 + k)})).end();
  p.alu(jacc_swap()).end();
  for (unsigned k = 0; k < 4; ++k) p.alu(jacc_rd(V{static_cast<uint8_t>(16 + k)}, k)).end();
  store_parts(p, 16, 4, 0);
  p.ls(vst_ext(v20, r5, 0x100)).end();

  p.s0(cfgi(8, 0, 1)).end();
  p.alu(jacc_row(v5)).end();
  p.alu(jacc_row(v6)).end();
  p.alu(jacc_swap()).end();
  spin(p, kernel);

  p.alu(jacc_rd(v21, 0)).end();
  p.alu(jacc_rd(v22, 1)).end();
  store_parts(p, 21, 2, 0x140);
  read_config(p, 0x210);
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
}

bool fill_rows(Harness& h, uint32_t region) {
  std::vector<uint32_t> words;
  for (unsigned k = 0; k < 8 * 16; ++k) words.push_back(finite_half_pair(h));
  std::vector<uint32_t> zeros(kOutBytes / 4, 0);
  return h.write_vm(region + kRows, words) && h.write_vm(region + kOut, zeros);
}

bool preempt_in_spin(Harness& h, const Kernel& kernel) {
  auto inside = [&] { return h.last_issue_pc >= kernel.spin_first && h.last_issue_pc <= kernel.spin_last; };
  if (!run_until_or_done(h, inside, 20000, "the spin loop")) return false;
  if (!h.kernel_running()) return h.fail("a kernel ended before its spin loop");
  return h.preempt();
}

// The JACC shape across a kernel start: A sets shape 2 and is preempted, B
// starts fresh in the reset shape, sets shape 1 and is preempted, A resumes
// in shape 2 and ends, then B resumes in shape 1. Every readout is compared
// with the model in lock-step and with each kernel's uninterrupted run.
bool switch_jacc_shape(Harness& h) {
  h.set_base_core(false);
  Kernel kernels[2];
  build_a(kernels[0]);
  build_b(kernels[1]);
  const uint32_t regions[2] = {kRegionA, kRegionB};
  for (unsigned slot = 0; slot < 2; ++slot) {
    if (!fill_rows(h, regions[slot])) return false;
    if (!load_slot(h, {slot, 0, kernels[slot].words, {}, {}})) return false;
    if (!check_program(h, 20000, slot, 0)) return false;
  }
  pds::Model alone[2] = {h.model(), h.model()};
  for (unsigned slot = 0; slot < 2; ++slot)
    if (!uninterrupted_run(h, alone[slot], slot, 20000)) return false;
  uint32_t fresh_shape = 0;
  for (unsigned b = 0; b < 4; ++b) fresh_shape |= uint32_t(alone[1].vm(kRegionB + kOut + 0x200 + b)) << (8 * b);
  if (fresh_shape != 0) return h.fail("the model reads a fresh kernel's JACC shape as " + hex_text(fresh_shape));

  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_slot(0, false)) return false;
  if (!preempt_in_spin(h, kernels[0])) return false;
  if (!preempt_in_spin(h, kernels[1])) return false;
  if (!h.run_until([&] { return h.done_events == 1 || h.fault_events; }, 20000, "kernel A's done")) return false;
  if (h.fault_events) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "kernel A's last writes")) return false;
  if (!h.start_slot(1, false)) return false;
  if (!h.run_until([&] { return h.done_events == 2 || h.fault_events; }, 20000, "kernel B's done")) return false;
  if (h.fault_events) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
  if (!h.finish_kernels(2)) return false;

  report_switches(h, "switch_jacc_shape");
  if (h.switch_log.size() != 2 || h.switch_log[0].resumed || !h.switch_log[1].resumed) {
    return h.fail("expected a switch to a fresh kernel B and a resume of A");
  }
  for (unsigned slot = 0; slot < 2; ++slot) {
    std::string name = slot ? "kernel B" : "kernel A";
    if (!h.compare_vm(regions[slot] + kOut, kOutBytes)) return false;
    if (!compare_with(h, alone[slot], regions[slot] + kOut, kOutBytes, name)) return false;
  }
  return true;
}

RegisterTest register_switch_jacc_shape("switch_jacc_shape", switch_jacc_shape);

}  // namespace

}  // namespace tb
