#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "check.h"
#include "../../asm/pds_asm.h"
#include "../lockstep.h"
#include "../pds_model.h"
#include "../softfp.h"
#include "replay.h"

using namespace pds;
using namespace pds::assembler;
using namespace pds::test;

namespace {


StepResult run(Model& m, Program& p, unsigned limit = 10000) {
  p.finish();
  m.load_bank(0, 0, p.words());
  m.start(0, 0);
  StepResult last;
  for (unsigned i = 0; i < limit && !m.stopped(); ++i) last = m.step();
  return last;
}

void put16(Model& m, uint32_t address, uint16_t value) {
  m.vm(address) = value & 0xFF;
  m.vm(address + 1) = value >> 8;
}

void nops(Program& p, unsigned count) {
  for (unsigned i = 0; i < count; ++i) p.s0(nop()).end();
}

bool has_rule(const Model& m, unsigned rule) {
  for (const auto& e : m.program_errors())
    if (e.rule == rule) return true;
  return false;
}

// SCALAR OPS AND BRANCHES
void scalar_cases() {
  Model m;
  Program p;
  Label skip, after;
  p.s0(lui(r1, 0x12345678)).s1(addi(r2, r0, -3)).end();
  p.s0(add(r3, r1, r2)).s1(sub(r4, r2, r1)).end();
  p.s0(mul(r5, r2, r2)).s1(sltu(r6, r2, r1)).end();
  p.s0(mulh(r7, r2, r1)).s1(mulhu(r8, r2, r1)).end();
  nops(p, 2);                                             // S0 and S1 ports busy with products
  p.s0(slt(r9, r2, r1)).s1(srai(r10, r2, 1)).end();
  p.s0(srli(r11, r2, 28)).end();
  p.s0(beq(r0, r0, skip)).s1(addi(r12, r0, 7)).end();
  p.s0(addi(r13, r0, 99)).end();
  p.bind(skip);
  p.s0(bne(r0, r0, after)).end();
  p.s0(jal(r14, after)).end();
  p.s0(addi(r15, r0, 5)).end();
  p.bind(after);
  p.s0(addi(r16, r0, 1).unless(p0)).s1(addi(r17, r0, 1).when(p0)).end();
  p.s0(done()).end();
  StepResult last = run(m, p);
  check(last.status == StepResult::Status::done, "scalar: ends with done");
  check_eq(m.sreg(3), 0x12345675, "scalar: add");
  check_eq(m.sreg(4), 0xEDCBA985, "scalar: sub");
  check_eq(m.sreg(5), 9, "scalar: mul");
  check_eq(m.sreg(6), 0, "scalar: sltu");
  check_eq(m.sreg(7), 0xFFFFFFFF, "scalar: mulh");
  check_eq(m.sreg(8), 0x12345677, "scalar: mulhu");
  check_eq(m.sreg(9), 1, "scalar: slt");
  check_eq(m.sreg(10), 0xFFFFFFFE, "scalar: srai");
  check_eq(m.sreg(11), 0xF, "scalar: srli");
  check_eq(m.sreg(12), 7, "scalar: S1 beside a taken branch");
  check_eq(m.sreg(13), 0, "scalar: branch skips");
  check_eq(m.sreg(14), 20, "scalar: jal link is the next bundle");
  check_eq(m.sreg(15), 0, "scalar: jal skips");
  check_eq(m.sreg(16), 0, "scalar: negated p0 guard is false");
  check_eq(m.sreg(17), 1, "scalar: p0 guard is true");
  check(m.program_errors().empty(), "scalar: no latency errors");
}

// ZERO-OVERHEAD LOOPS
void loop_cases() {
  Model m;
  Program p;
  Label end_nested, end_zero, end_one;
  p.s0(addi(r1, r0, 0)).s1(addi(r2, r0, 0)).end();
  p.s0(loopi(1, 3, end_nested)).s1(addi(r4, r0, 0)).end();
  p.s0(loopi(0, 2, end_nested)).end();
  p.bind(end_nested);
  p.s0(addi(r1, r1, 1)).end();
  p.s0(loopi(0, 0, end_zero)).end();
  p.bind(end_zero);
  p.s0(addi(r2, r2, 1)).end();
  p.s0(addi(r3, r0, 1)).end();
  p.s0(loopi(2, 1, end_one)).end();
  p.bind(end_one);
  p.s0(addi(r4, r4, 1)).end();
  p.s0(done()).end();
  run(m, p);
  check_eq(m.sreg(1), 6, "loop: nested levels ending on one bundle");
  check_eq(m.sreg(2), 0, "loop: count zero skips the body");
  check_eq(m.sreg(3), 1, "loop: count zero continues after the body");
  check_eq(m.sreg(4), 1, "loop: count one runs once");
  check(!m.loops()[0].active && !m.loops()[1].active && !m.loops()[2].active, "loop: all levels inactive");
}

// VECTOR LOADS, STORES, ALU AND SEGMENTED SUMS
void vector_cases() {
  Model m;
  for (unsigned i = 0; i < 40; ++i) put16(m, 0x100 + 2 * i, static_cast<uint16_t>(i + 1));
  Program p;
  p.s0(addi(r1, r0, 0x102)).s1(addi(r2, r0, 0x203)).end();
  p.s0(lui(r3, 0xFFFF)).s1(lui(r4, 0x80000101)).ls(vld(v1, r1, 0)).end();
  p.s0(lui(r5, 1)).alu(pfroms(p1, r3)).end();
  p.alu(pfroms(p2, r4)).end();
  p.alu(pfroms(p3, r5)).end();
  nops(p, 1);
  p.alu(vadd(v2, v1, v1)).end();                    // v1 visible 5 bundles after its load
  nops(p, 1);
  p.ls(vst(v2, r2, 0).pred(p1)).alu(vext(r7, v2, 5)).end();
  p.alu(vsegsum(v6, v1, p2, 0)).end();
  nops(p, 3);
  p.alu(vsegsum(v7, v1, p3, 0)).end();
  nops(p, 3);
  p.fma(imul(0, v1, v1)).alu(vsegsum(v7, v1, p2, 0)).end();
  nops(p, 5);
  p.fma(accrd16(v8, 0, 2)).end();
  nops(p, 5);
  p.s0(done()).end();
  run(m, p);
  check(m.program_errors().empty(), "vector: no latency errors",
        m.program_errors().empty() ? "" : m.program_errors()[0].text);
  check_eq(lane(m.vreg(1), 0), 2, "vector: vld at a 2-byte aligned address");
  check_eq(lane(m.vreg(1), 31), 33, "vector: vld last lane");
  check_eq(lane(m.vreg(2), 7), 18, "vector: vadd");
  check_eq(m.sreg(7), 14, "vector: vext");
  check_eq(m.vm(0x202 + 2 * 3) | m.vm(0x203 + 2 * 3) << 8, 10, "vector: vst ignores address bit 0");
  check_eq(m.vm(0x202 + 2 * 16), 0, "vector: vst leaves disabled lanes");
  check_eq(lane(m.vreg(6), 0), 2, "segsum: single-lane segment");
  check_eq(lane(m.vreg(6), 8), 52, "segsum: lanes 1 to 8");
  check_eq(lane(m.vreg(6), 31), 506, "segsum: lanes 9 to 31");
  check_eq(lane(m.vreg(6), 5), 0, "segsum: lanes that are not ends are kept");
  check_eq(lane(m.vreg(7), 0), 560, "segsum: carry of lanes 1 to 31 joins the first segment");
  check_eq(lane(m.vreg(7), 8), 52, "segsum: later segments take no carry");
  check_eq(lane(m.vreg(8), 0), 1, "accrd16: 4 >> 2 rounded");
  check_eq(lane(m.vreg(8), 1), 2, "accrd16: 9 >> 2 rounded");
  check_eq(lane(m.vreg(8), 3), 6, "accrd16: 25 >> 2 rounded");
  check_eq(lane(m.vreg(8), 31), 272, "accrd16: 33*33 >> 2 rounded");
}

// FLOATING POINT IN THE SLOTS
void fp_cases() {
  Model m;
  Program p;
  p.s0(lui(r1, 0x3C00)).s1(lui(r2, 0x4000)).end();
  p.s0(lui(r3, 0x3800)).s1(lui(r4, 0x7BFF)).end();
  p.alu(vbcast(v1, r1)).end();
  p.alu(vbcast(v2, r2)).end();
  p.alu(vbcast(v3, r3)).end();
  p.alu(vbcast(v4, r4)).end();
  p.fma(fma_h(v3, v1, v2)).end();                        // 1*2 + 0.5
  p.fma(fmul_h(v5, v4, v2)).end();                       // 65504*2 overflows
  nops(p, 5);
  p.s0(rdcfg(r10, 0, 1)).alu(vfcmp_h(p1, v3, v2, 2)).end();   // 2.5 < 2.0 is false
  nops(p, 2);
  p.s0(cfgi(0, 0, 1)).s1(ptos(r11, p1)).end();            // toward zero
  p.fma(fmul_h(v6, v4, v2)).end();
  nops(p, 5);
  p.s0(done()).end();
  run(m, p);
  check(m.program_errors().empty(), "fp: no latency errors",
        m.program_errors().empty() ? "" : m.program_errors()[0].text);
  check_eq(lane(m.vreg(3), 9), 0x4100, "fp: fma.h 1*2+0.5");
  check_eq(lane(m.vreg(5), 0), 0x7C00, "fp: overflow to infinity when rounding to nearest");
  check_eq(m.sreg(10), 0x5, "fp: overflow and inexact flags");
  check_eq(m.sreg(11), 0, "fp: vfcmp lt false");
  check_eq(lane(m.vreg(6), 0), 0x7BFF, "fp: overflow to the largest finite toward zero");
}

// ILLEGAL BUNDLES
void fault_case(const std::string& name, unsigned cause, const std::function<void(Program&)>& build) {
  Model m;
  Program p;
  p.s0(addi(r1, r0, 1)).end();
  uint32_t at = p.here();
  build(p);
  p.s0(done()).end();
  StepResult last = run(m, p);
  check(last.status == StepResult::Status::fault, "fault " + name + ": faults");
  check_eq(static_cast<unsigned>(m.fault()), cause, "fault " + name + ": cause");
  check_eq(m.fault_pc(), at, "fault " + name + ": pc");
}

void fault_cases() {
  fault_case("order", 1, [](Program& p) { p.bundle().put(addi(r2, r0, 1)).put(raw(LS, 0, 0)).put(raw(S1, 0, 0)).end(); });
  fault_case("twice", 1, [](Program& p) { p.bundle().put(raw(ALU, 0, 0)).put(raw(ALU, 0, 0)).end(); });
  fault_case("slot field", 2, [](Program& p) { p.bundle().put(raw(6, 0, 0)).end(); });
  fault_case("undefined scalar", 3, [](Program& p) { p.bundle().put(raw(S0, 0x10, 0)).end(); });
  fault_case("undefined fma", 3, [](Program& p) { p.bundle().put(raw(FMA, 0x08, 0)).end(); });
  fault_case("reserved scalar", 4, [](Program& p) { p.bundle().put(raw(S0, 0x3F, 0)).end(); });
  fault_case("reserved ls 0x32", 4, [](Program& p) { p.bundle().put(raw(LS, 0x32, 0)).end(); });
  fault_case("reserved ls 0x33", 4, [](Program& p) { p.bundle().put(raw(LS, 0x33, 0)).end(); });
  for (uint8_t op = 0x3C; op <= 0x3F; ++op)
    fault_case("reserved alu " + std::to_string(op), 4, [op](Program& p) { p.bundle().put(raw(ALU, op, 0)).end(); });
  fault_case("csr.pop in S1", 5, [](Program& p) { p.s0(nop()).s1(csr_pop(r2)).end(); });
  fault_case("commit in S1", 5, [](Program& p) { p.s0(nop()).s1(commit()).end(); });
  fault_case("csr.pop and S1 on one register", 7, [](Program& p) { p.s0(csr_pop(r4)).s1(addi(r4, r0, 1)).end(); });
  fault_case("vld and csr.val on one register", 7, [](Program& p) { p.ls(vld(v5, r0, 0)).alu(csr_val(v5, p2)).end(); });
  fault_case("vgather.csr and jacc.rd on one register", 7, [](Program& p) {
    p.ls(vgather_csr(v9, r1)).alu(jacc_rd(v9, 0)).end();
  });
  fault_case("jacc.row and five FMA and LS reads", 6, [](Program& p) {
    p.ls(vscatter(v1, r1, v2)).fma(fma_h(v3, v4, v5)).alu(jacc_row(v6)).end();
  });
  fault_case("done in S1", 5, [](Program& p) { p.s1(done()).end(); });
  fault_case("cfg in S1", 5, [](Program& p) { p.s0(nop()).s1(cfg(0, 0, r1)).end(); });
  fault_case("six reads", 6, [](Program& p) {
    p.ls(vscatter(v1, r1, v2)).fma(fma_h(v3, v4, v5)).alu(vadd(v6, v7, v8)).end();
  });
  fault_case("two scalar slots", 7, [](Program& p) { p.s0(addi(r5, r0, 1)).s1(addi(r5, r0, 2)).end(); });
  fault_case("ls and alu", 7, [](Program& p) { p.ls(vld(v4, r0, 0)).alu(vmov(v4, v1)).end(); });
  fault_case("three extensions", 8, [](Program& p) {
    p.s0(lui(r2, 0x10000)).s1(lui(r3, 0x10000)).ls(vld_ext(v1, r0, 0x1000)).end();
  });
  fault_case("no end", 9, [](Program& p) {
    for (int i = 0; i < 7; ++i) p.word(raw(S0, 0, 0).word(false));
  });
  // r0 and p0 are exempt from cause 7
  Model m;
  Program p;
  p.s0(addi(r0, r0, 1)).s1(addi(r0, r0, 2)).end();
  p.s0(done()).end();
  StepResult last = run(m, p);
  check(last.status == StepResult::Status::done, "fault: r0 written by two slots is legal");
}

// LATENCY RULES
void rule_cases() {
  {
    Model m;
    Program p;
    p.ls(vld(v1, r0, 0)).end();
    p.alu(vadd(v2, v1, v1)).end();
    p.s0(done()).end();
    run(m, p);
    check(has_rule(m, 1), "rule 1: read before the load is visible");
  }
  {
    Model m;
    Program p;
    p.fma(fadd_h(v2, v0, v0)).end();
    p.alu(vmov(v2, v3)).end();
    nops(p, 6);
    p.s0(done()).end();
    run(m, p);
    check(has_rule(m, 2), "rule 2: later write lands first");
    check(!has_rule(m, 1), "rule 2 case: no rule 1 report");
  }
  {
    Model m;
    Program p;
    p.alu(vfmin(v2, v0, v0)).end();
    p.alu(vadd(v3, v0, v0)).end();
    nops(p, 3);
    p.s0(done()).end();
    run(m, p);
    check(has_rule(m, 3), "rule 3: two ALU vector writes land together");
  }
  {
    Model m;
    Program p;
    p.alu(vfmin(v2, v0, v0)).end();
    p.alu(vicmp_h(p2, v0, v0, 0)).end();
    nops(p, 3);
    p.s0(done()).end();
    run(m, p);
    check(m.program_errors().empty(), "rule 3: vector and predicate ports are separate");
  }
}

void lockstep_cases() {
  auto init = [](Model& m) {
    for (unsigned i = 0; i < 64; ++i) put16(m, 2 * i, static_cast<uint16_t>(0x3C00 + i));
  };
  Program p;
  p.s0(addi(r1, r0, 64)).s1(lui(r2, 0x55)).ls(vld(v1, r0, 0)).end();
  p.s0(add(r3, r1, r2)).alu(pfroms(p1, r2)).end();
  nops(p, 2);
  p.ls(vst(v1, r1, 0).pred(p1)).fma(fadd_h(v2, v1, v1)).alu(vfcmp_h(p2, v1, v1, 0)).end();
  p.ls(sb(r2, r1, 3)).fma(imul(1, v1, v1)).alu(vsegsum(v3, v1, p1, 2)).end();
  nops(p, 8);
  p.s0(done()).end();

  std::string message;
  check(play(p, init, 0, message), "lockstep: the model against itself", message);
  unsigned writes = 0;
  record(p, init, 0, &writes);
  check(writes >= 10, "lockstep: the program makes writes of every kind");
  for (unsigned k = 1; k <= writes; ++k) {
    bool ok = play(p, init, k, message);
    check(!ok && !message.empty(), "lockstep: corrupted write " + std::to_string(k) + " is reported", message);
  }
  // a write that never comes is reported at the end
  {
    Model model;
    init(model);
    model.load_bank(0, 0, p.words());
    model.start(0, 0);
    Lockstep lock(model);
    lock.issue(0, 0, 4);
    check(!lock.finish(), "lockstep: missing writes fail the finish", lock.mismatch());
  }
  // a wrong PC is reported
  {
    Model model;
    init(model);
    model.load_bank(0, 0, p.words());
    model.start(0, 0);
    Lockstep lock(model);
    check(!lock.issue(0, 1, 4), "lockstep: wrong PC is reported", lock.mismatch());
  }
}

// MIN AND MAX
void minmax_cases() {
  using namespace pds::softfp;
  uint32_t flags = 0;
  check_eq(minimum_number(kHalf, 0x8000, 0x0000, flags), 0x8000, "minmax: -0 below +0");
  check_eq(maximum_number(kHalf, 0x8000, 0x0000, flags), 0x0000, "minmax: +0 above -0");
  check_eq(minimum_number(kHalf, 0x7E00, 0x3C00, flags), 0x3C00, "minmax: quiet NaN gives the number");
  check_eq(flags, 0, "minmax: quiet NaN raises nothing");
  check_eq(maximum_number(kSingle, 0x7F800001, 0xBF800000, flags), 0xBF800000, "minmax: signalling NaN gives the number");
  check_eq(flags, invalid, "minmax: signalling NaN raises invalid");
  check_eq(minimum_number(kSingle, 0xFFC00001, 0x7FC00002, flags), 0x7FC00000, "minmax: two NaNs give the canonical NaN");
  check_eq(minimum_number(kHalf, 0xFC00, 0x7BFF, flags), 0xFC00, "minmax: minus infinity is least");
}

// DMA RESULTS DECIDED BY THE DESIGN
// Three pushes to one channel without a wait: the third may find the queue
// full, so the engine must take 0 or 1 from the design and refuse others.
bool dma_run(uint32_t third_result, std::string& message) {
  Program p;
  p.s0(cfgi(5, 0, 0x1000)).end();
  p.s0(cfgi(5, 1, 0x2000)).end();
  p.s0(cfgi(5, 2, 64)).end();
  p.s0(cfgi(5, 3, 2)).end();
  p.s0(cfgi(5, 4, 64)).end();
  p.s0(cfgi(5, 5, 64)).end();
  p.s0(cfgi(5, 6, 0)).end();
  p.s0(dma_go(r5, 0)).end();
  p.s0(dma_go(r6, 0)).end();
  p.s0(dma_go(r7, 0)).end();
  nops(p, 3);
  p.s0(add(r8, r7, r0)).end();
  p.s0(dma_wait(r9, 0)).end();
  p.s0(done()).end();
  p.finish();
  std::vector<uint8_t> axi(0x4000);
  for (size_t i = 0; i < axi.size(); ++i) axi[i] = static_cast<uint8_t>(i * 7);
  auto attach = [&axi](Model& m) {
    m.set_axi({[&axi](uint32_t a) { return axi[a % axi.size()]; }, [&axi](uint32_t a, uint8_t v) { axi[a % axi.size()] = v; },
               nullptr, nullptr});
  };
  Model design, model;
  attach(design);
  attach(model);
  design.load_bank(0, 0, p.words());
  model.load_bank(0, 0, p.words());
  design.start(0, 0);
  model.start(0, 0);
  Lockstep lock(model);
  std::vector<std::pair<uint8_t, Write>> late;
  while (!design.stopped()) {
    StepResult r = design.step();
    uint8_t tag = static_cast<uint8_t>(r.bundle);
    lock.issue(tag, r.pc, r.nwords);
    for (Write w : r.writes) {
      if (w.dma_result) {
        w.value = third_result;
        design.resolve_dma(r.bundle, third_result);
      }
      late.push_back({tag, w});
    }
    // results arrive after the next issue, as latency 4 allows
    if (late.size() > 1) {
      auto [t, w] = late.front();
      late.erase(late.begin());
      lock.sreg_write(w.port == Port::s0 ? ScalarPort::s0 : ScalarPort::s1, t, w.index, w.value);
    }
  }
  for (auto& [t, w] : late) lock.sreg_write(ScalarPort::s0, t, w.index, w.value);
  lock.done();
  bool ok = lock.finish();
  message = lock.mismatch();
  if (ok) {
    check_eq(model.sreg(8), third_result, "dma: later reads see the design's result");
    check_eq(model.vm(0x2000 + 5), axi[0x1000 + 5], "dma: transfer done at dma.wait");
  }
  return ok;
}

void dma_cases() {
  std::string message;
  check(dma_run(0, message), "dma: accepted third push", message);
  check(dma_run(1, message), "dma: queue-full third push", message);
  check(!dma_run(2, message), "dma: overlap code refused on one channel", message);
  check(!dma_run(3, message), "dma: alignment code refused for an aligned descriptor", message);
}

}  // namespace

int main() {
  scalar_cases();
  loop_cases();
  vector_cases();
  fp_cases();
  fault_cases();
  rule_cases();
  lockstep_cases();
  minmax_cases();
  dma_cases();
  std::printf("isa: %u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
