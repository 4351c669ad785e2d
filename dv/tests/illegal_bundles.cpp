#include <functional>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

struct FaultCase {
  const char* name;
  unsigned cause;                                  // from the illegal-bundle table
  std::function<void(Program&)> build;
};

std::vector<FaultCase> fault_cases() {
  std::vector<FaultCase> cases = {
      {"slots out of order", 1, [](Program& p) { p.bundle().put(addi(r2, r0, 1)).put(raw(LS, 0, 0)).put(raw(S1, 0, 0)).end(); }},
      {"ALU slot twice", 1, [](Program& p) { p.bundle().put(raw(ALU, 0, 0)).put(raw(ALU, 0, 0)).end(); }},
      {"slot field 5", 2, [](Program& p) { p.bundle().put(raw(5, 0, 0)).end(); }},
      {"slot field 7", 2, [](Program& p) { p.bundle().put(addi(r2, r0, 1)).put(raw(7, 1, 0)).end(); }},
      {"undefined S0 opcode", 3, [](Program& p) { p.bundle().put(raw(S0, 0x10, 0)).end(); }},
      {"undefined FMA opcode", 3, [](Program& p) { p.bundle().put(raw(FMA, 0x08, 0)).end(); }},
      {"undefined LS opcode", 3, [](Program& p) { p.bundle().put(raw(LS, 0x0B, 0)).end(); }},
      {"S1 in the wrong order and undefined", 1, [](Program& p) { p.bundle().put(raw(LS, 0, 0)).put(raw(S1, 0x10, 0)).end(); }},
      {"done in S1", 5, [](Program& p) { p.s1(done()).end(); }},
      {"cfg in S1", 5, [](Program& p) { p.s0(nop()).s1(cfg(0, 0, r1)).end(); }},
      {"dma.wait in S1", 5, [](Program& p) { p.s0(nop()).s1(dma_wait(r3, 0)).end(); }},
      {"branch in S1", 5, [](Program& p) { p.s1(branch(0x28, r1, r1, 2)).end(); }},
      {"csr.pop in S1", 5, [](Program& p) { p.s0(nop()).put(raw(S1, 0x3D, 0)).end(); }},
      {"commit in S1", 5, [](Program& p) { p.s0(nop()).put(raw(S1, 0x3E, 0)).end(); }},
      {"seven vector reads", 6, [](Program& p) { p.ls(vscatter(v1, r1, v2)).fma(fma_h(v3, v4, v5)).alu(vadd(v6, v7, v8)).end(); }},
      {"six vector reads", 6, [](Program& p) { p.ls(vscatter(v1, r1, v2)).fma(fma_h(v3, v4, v5)).alu(vmov(v6, v7)).end(); }},
      {"S0 and S1 write r5", 7, [](Program& p) { p.s0(addi(r5, r0, 1)).s1(addi(r5, r0, 2)).end(); }},
      {"LS and ALU write v4", 7, [](Program& p) { p.ls(vld(v4, r0, 0)).alu(vmov(v4, v1)).end(); }},
      {"three extension words", 8, [](Program& p) { p.s0(lui(r2, 0x10000)).s1(lui(r3, 0x10000)).ls(vld_ext(v1, r0, 0x1000)).end(); }},
      {"cfgi without extension", 8, [](Program& p) { p.bundle().put(raw(S0, 0x35, 0x1000)).end(); }},
      {"three extensions beat slot order", 8, [](Program& p) {
         p.bundle().put(lui(r2, 0x10000)).put(raw(ALU, 0, 0)).put(lui(r3, 0x10000).with_ext(0x20000)).put(raw(LS, 0x01, 0).with_ext(0x40)).end();
       }},
      {"no end bit in seven words", 9, [](Program& p) { for (int k = 0; k < 7; ++k) p.word(raw(S0, 0, 0).word(false)); }},
      {"no end bit beats undefined opcodes", 9, [](Program& p) { for (int k = 0; k < 7; ++k) p.word(raw(S0, 0x10, 0).word(false)); }},
  };

  // RESERVED OPCODES
  cases.push_back({"reserved S0 opcode", 4, [](Program& p) { p.bundle().put(raw(S0, 0x3F, 0)).end(); }});
  for (uint8_t op = 0x32; op <= 0x33; ++op) cases.push_back({"reserved LS opcode", 4, [op](Program& p) { p.bundle().put(raw(LS, op, 0)).end(); }});
  for (uint8_t op = 0x3C; op <= 0x3F; ++op) cases.push_back({"reserved ALU opcode", 4, [op](Program& p) { p.bundle().put(raw(ALU, op, 0)).end(); }});
  cases.push_back({"reserved S1 opcode", 4, [](Program& p) { p.s0(nop()).put(raw(S1, 0x3F, 0)).end(); }});
  return cases;
}

constexpr uint32_t kCaseSpacing = 0x40;
constexpr uint32_t kCleanEntry = 0x1000;

// Scalar-slot cases: every S0-only op in S1, destinations shared with
// another slot at any latency, and every undefined S0 and S1 opcode.
std::vector<FaultCase> scalar_fault_cases() {
  std::vector<FaultCase> cases = {
      {"jal in S1", 5, [](Program& p) { p.s0(nop()).put(raw(S1, 0x2E, 0x04004)).end(); }},
      {"jr in S1", 5, [](Program& p) { p.s0(nop()).s1(jr(r1)).end(); }},
      {"loop in S1", 5, [](Program& p) { p.s0(nop()).put(raw(S1, 0x30, 0x00805)).end(); }},
      {"loopi in S1", 5, [](Program& p) { p.s0(nop()).put(raw(S1, 0x31, 0x00C05)).end(); }},
      {"cfgi with its extension in S1", 5, [](Program& p) { p.s0(nop()).s1(cfgi(0, 1, 5)).end(); }},
      {"rdcfg in S1", 5, [](Program& p) { p.s0(nop()).s1(rdcfg(r3, 0, 1)).end(); }},
      {"dma.go in S1", 5, [](Program& p) { p.s0(nop()).s1(dma_go(r3, 0)).end(); }},
      {"done in S1 under a false guard", 5, [](Program& p) { p.s1(done().unless(p0)).end(); }},
      {"rdcfg and S1 write r5", 7, [](Program& p) { p.s0(rdcfg(r5, 0, 1)).s1(addi(r5, r0, 1)).end(); }},
      {"mul and S1 write r5", 7, [](Program& p) { p.s0(mul(r5, r1, r1)).s1(addi(r5, r0, 1)).end(); }},
      {"S0 and scalar load write r5", 7, [](Program& p) { p.s0(addi(r5, r0, 1)).ls(lw(r5, r0, 0)).end(); }},
      {"S1 and vext write r6", 7, [](Program& p) { p.s1(addi(r6, r0, 1)).alu(vext(r6, v1, 0)).end(); }},
      {"jal and ptos write r7", 7, [](Program& p) { p.s0(jal(r7, 1)).alu(ptos(r7, p1)).end(); }},
      {"dma.go and S1 write r8", 7, [](Program& p) { p.s0(dma_go(r8, 0)).s1(add(r8, r1, r1)).end(); }},
      {"csr.pop and S1 write r9", 7, [](Program& p) { p.s0(csr_pop(r9)).s1(add(r9, r1, r1)).end(); }},
  };
  for (uint8_t op : {0x10, 0x12, 0x1C, 0x1D, 0x1E, 0x1F, 0x24, 0x25, 0x26, 0x27, 0x32, 0x33, 0x37, 0x3A, 0x3B}) {
    cases.push_back({"undefined S0 opcode", 3, [op](Program& p) { p.bundle().put(raw(S0, op, 0)).end(); }});
    cases.push_back({"undefined S1 opcode", 3, [op](Program& p) { p.s0(nop()).put(raw(S1, op, 0)).end(); }});
  }
  // Cause 8 must win over cause 5 here. Kept last, because the first
  // failing case ends the run.
  cases.push_back({"cfgi without extension in S1", 8, [](Program& p) { p.s0(nop()).put(raw(S1, 0x35, 0x1004)).end(); }});
  return cases;
}

bool run_fault_cases(Harness& h, const std::vector<FaultCase>& cases) {

  // PROGRAMS
  // Each case is a legal bundle, the illegal one, then done. The legal
  // bundle must issue and write r1, and nothing after it may issue.
  std::vector<uint32_t> fault_pcs;
  for (size_t k = 0; k < cases.size(); ++k) {
    Program p;
    p.set_origin(kCaseSpacing * static_cast<uint32_t>(k));
    p.s0(addi(r1, r0, static_cast<int32_t>(k))).end();
    fault_pcs.push_back(p.here());
    cases[k].build(p);
    p.s0(done()).end();
    p.finish();
    if (!h.load_program(0, p.origin(), p.words())) return false;
  }
  Program clean;
  clean.set_origin(kCleanEntry);
  clean.bundle().s0(addi(r2, r0, 21)).s1(addi(r3, r0, 34)).end();
  clean.s0(add(r4, r2, r3)).end();
  clean.s0(done()).end();
  clean.finish();
  if (!h.load_program(0, clean.origin(), clean.words())) return false;
  if (!h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  for (size_t k = 0; k < cases.size(); ++k) {
    const FaultCase& c = cases[k];
    std::string name = std::string(c.name) + " (case " + std::to_string(k) + ")";
    if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegErrStatus, 0xFFF)) return false;
    uint64_t issues_before = h.issues;
    uint64_t faults_before = h.fault_events;
    if (!h.start_kernel(0, kCaseSpacing * static_cast<uint32_t>(k))) return false;
    if (!h.wait_irq(5000)) return h.fail(name + ": no interrupt");

    // the model must agree with the table
    if (h.model().fault() != static_cast<pds::Fault>(c.cause)) {
      return h.fail(name + ": the model reports cause " + std::to_string(static_cast<unsigned>(h.model().fault())) +
                    ", the specification " + std::to_string(c.cause));
    }

    uint32_t irq = 0, error = 0, fault_pc = 0, status = 0;
    if (!h.read32(kRegIrqStatus, irq) || !h.read32(kRegErrStatus, error) || !h.read32(kRegFaultPc, fault_pc) ||
        !h.read32(kRegStatus, status)) {
      return false;
    }
    if (!(irq & kIrqFault)) return h.fail(name + ": IRQ_STATUS fault bit clear");
    if (irq & kIrqDone) return h.fail(name + ": IRQ_STATUS done bit set");
    if ((error >> 8 & 0xF) != c.cause) return h.fail(name + ": ERR_STATUS cause " + std::to_string(error >> 8 & 0xF) + ", expected " + std::to_string(c.cause));
    if ((fault_pc & 0x1FFF) != fault_pcs[k]) return h.fail(name + ": FAULT_PC " + std::to_string(fault_pc & 0x1FFF) + ", expected " + std::to_string(fault_pcs[k]));
    if ((status & (kStatusHalted | kStatusFaulted)) != (kStatusHalted | kStatusFaulted)) return h.fail(name + ": STATUS " + std::to_string(status) + " is not halted and faulted");
    if (h.issues - issues_before != 1) return h.fail(name + ": " + std::to_string(h.issues - issues_before) + " bundles issued, expected the first one only");
    if (h.fault_events - faults_before != 1) return h.fail(name + ": fault event count " + std::to_string(h.fault_events - faults_before));
    if (h.done_events != 0) return h.fail(name + ": done after the fault");
    if (h.lockstep().failed()) return h.fail(name + ": lock-step: " + h.lockstep().mismatch());

    // START is refused while halted
    if (!h.write32(kRegStart, 0, kRespSlverr) || !h.read32(kRegErrStatus, error)) return false;
    if (!(error & 0x2)) return h.fail(name + ": START while faulted did not set ERR_STATUS start refused");

    // ABORT TO IDLE
    if (!h.write32(kRegDbgCtrl, kDbgAbort)) return false;
    if (!wait_status(h, kStatusRunning | kStatusHalted, 0, 200, status)) return false;
    h.run(20);
    if (h.issues - issues_before != 1) return h.fail(name + ": a bundle issued after the abort");
  }

  // A LEGAL KERNEL RUNS AFTER THE LAST ABORT
  if (!h.write32(kRegIrqStatus, 0x7F)) return false;
  if (!h.start_kernel(0, kCleanEntry)) return false;
  if (!h.wait_irq(5000)) return false;
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq != kIrqDone) return h.fail("IRQ_STATUS after the legal kernel is " + std::to_string(irq));
  return h.finish_kernel();
}

bool illegal_bundles(Harness& h) { return run_fault_cases(h, fault_cases()); }
bool illegal_scalar(Harness& h) { return run_fault_cases(h, scalar_fault_cases()); }

RegisterTest register_illegal_bundles("illegal_bundles", illegal_bundles);
RegisterTest register_illegal_scalar("illegal_scalar", illegal_scalar);

}  // namespace

}  // namespace tb
