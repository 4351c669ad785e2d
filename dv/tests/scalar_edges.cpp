#include <cstdio>
#include <deque>
#include <map>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

// EXPECTED WRITES
// Every write to a watched register is compared in landing order with
// values worked out here from the op tables, apart from the model.
class Watch {
 public:
  void watch(R r) { expected_[r.n]; }
  void expect(R r, uint32_t value) { expected_[r.n].push_back(value); }

  void attach(Harness& h) {
    seen_.clear();
    h.sreg_observer = [this](unsigned, unsigned index, uint32_t data) {
      if (expected_.count(index)) seen_[index].push_back(data);
    };
  }

  bool compare(Harness& h, const std::string& name) {
    h.sreg_observer = nullptr;
    for (const auto& [index, values] : expected_) {
      const std::vector<uint32_t>& seen = seen_[index];
      for (size_t k = 0; k < values.size() || k < seen.size(); ++k) {
        if (k >= seen.size()) return h.fail(name + ": r" + std::to_string(index) + " write " + std::to_string(k) + " missing, expected " + hex(values[k]));
        if (k >= values.size()) return h.fail(name + ": r" + std::to_string(index) + " write " + std::to_string(k) + " of " + hex(seen[k]) + " not expected");
        if (seen[k] != values[k]) {
          return h.fail(name + ": r" + std::to_string(index) + " write " + std::to_string(k) + " is " + hex(seen[k]) + ", expected " + hex(values[k]));
        }
      }
    }
    return true;
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%08x", value);
    return text;
  }

 private:
  std::map<unsigned, std::vector<uint32_t>> expected_;
  std::map<unsigned, std::vector<uint32_t>> seen_;
};

// Runs one program from word 0 of bank 0 to its done, in lock-step, and
// compares the watched writes.
bool run_watched(Harness& h, Program& p, Watch& watch, const std::string& name, unsigned slot = 0, uint64_t limit = 200000) {
  p.finish();
  h.done_events = 0;
  if (!h.load_program(slot, p.origin(), p.words())) return false;
  if (!check_program(h, 100000, slot, p.origin())) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  watch.attach(h);
  if (!h.start_kernel(slot, p.origin())) return false;
  if (!h.wait_irq(limit)) return h.fail(name + ": no interrupt");
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq & kIrqFault) return h.fail(name + ": faulted, cause " + std::to_string(h.last_fault_cause));
  if (!h.finish_kernel()) return false;
  return watch.compare(h, name);
}

// REFERENCE SEMANTICS
// From the S0 and S1 op table, with b the second register or the
// sign-extended immediate and select the predicate bit of sel.
uint32_t reference(uint8_t op, uint32_t a, uint32_t b, bool select) {
  int32_t sa = static_cast<int32_t>(a), sb = static_cast<int32_t>(b);
  unsigned amount = b & 31;
  switch (op) {
    case 0x01: case 0x11: return a + b;
    case 0x02: return a - b;
    case 0x03: case 0x13: return a & b;
    case 0x04: case 0x14: return a | b;
    case 0x05: case 0x15: return a ^ b;
    case 0x06: case 0x16: return a << amount;
    case 0x07: case 0x17: return a >> amount;
    case 0x08: case 0x18: return static_cast<uint32_t>(sa >> amount);
    case 0x09: case 0x19: return sa < sb ? 1 : 0;
    case 0x0A: case 0x1A: return a < b ? 1 : 0;
    case 0x0B: return a == b ? 1 : 0;
    case 0x0C: return a != b ? 1 : 0;
    case 0x0D: return select ? a : b;
    case 0x0E: return static_cast<uint32_t>(sa < sb ? sa : sb);
    case 0x0F: return static_cast<uint32_t>(sa > sb ? sa : sb);
    case 0x1B: return b;
    case 0x20: return a * b;
    case 0x21: return static_cast<uint32_t>(static_cast<uint64_t>(int64_t(sa) * int64_t(sb)) >> 32);
    case 0x22: return static_cast<uint32_t>((uint64_t(a) * uint64_t(b)) >> 32);
    case 0x23: return static_cast<uint32_t>(static_cast<uint64_t>(int64_t(sa) * static_cast<int64_t>(b)) >> 32);
  }
  return 0xDEADBEEF;
}

bool branch_taken(uint8_t op, uint32_t a, uint32_t b) {
  int32_t sa = static_cast<int32_t>(a), sb = static_cast<int32_t>(b);
  switch (op) {
    case 0x28: return a == b;
    case 0x29: return a != b;
    case 0x2A: return sa < sb;
    case 0x2B: return sa >= sb;
    case 0x2C: return a < b;
    default: return a >= b;
  }
}

Syl conditional(uint8_t op, R a, R b, Label& target) {
  switch (op) {
    case 0x28: return beq(a, b, target);
    case 0x29: return bne(a, b, target);
    case 0x2A: return blt(a, b, target);
    case 0x2B: return bge(a, b, target);
    case 0x2C: return bltu(a, b, target);
    default: return bgeu(a, b, target);
  }
}

uint32_t sext7(uint32_t imm) { return (imm & 0x40) ? (imm | 0xFFFFFF80u) : (imm & 0x7F); }

Syl r_form(uint8_t op, R rd, R rs1, R rs2, unsigned aux) {
  return raw(S0, op, uint32_t(rd.n) << 12 | uint32_t(rs1.n) << 7 | uint32_t(rs2.n) << 2 | (aux & 3));
}

Syl i_form(uint8_t op, R rd, R rs1, uint32_t imm7) { return raw(S0, op, uint32_t(rd.n) << 12 | uint32_t(rs1.n) << 7 | (imm7 & 0x7F)); }

R reg(unsigned n) { return R{static_cast<uint8_t>(n)}; }

// OPERAND CORNERS
const uint32_t kCorners[] = {0x00000000, 0x00000001, 0x00000002, 0x0000001F, 0x00000020, 0x00000021,
                             0x7FFFFFFF, 0x80000000, 0x80000001, 0xFFFFFFFF, 0xFFFFFFFE, 0xFFFFFFE1,
                             0x0000FFFF, 0xFFFF0000, 0x12345678, 0xEDCBA987};
constexpr unsigned kNumCorners = sizeof kCorners / sizeof kCorners[0];

// Corners go to r1 to r16. Predicate bit 0 of p1 to p3 is 1, 0, 0.
void load_corners(Program& p) {
  for (unsigned k = 0; k < kNumCorners; k += 2) p.bundle().s0(lui(reg(1 + k), kCorners[k])).s1(lui(reg(2 + k), kCorners[k + 1])).end();
  p.alu(pfroms(p1, r2)).end();
  p.alu(pfroms(p2, r1)).end();
  p.alu(pfroms(p3, r11)).end();
  pad(p, 3);
}
const bool kSelectBit[4] = {true, true, false, false};

// S0 AND S1 OPS AT THEIR OPERAND CORNERS
// Each op takes every ordered pair of corners, S0 as rs1 op rs2 and S1 with
// the operands swapped, in one bundle. Immediate ops take eight imm7
// values in S0, and in S1 the same syllable with an extension word, whose
// imm7 bits must be ignored. The ops are split over four runs, because
// loading the programs takes most of the time.
bool register_corners(Harness& h, const std::vector<uint8_t>& ops) {
  unsigned cases = 0;
  for (uint8_t op : ops) {
    Program p;
    Watch w;
    w.watch(r20);
    w.watch(r21);
    load_corners(p);
    for (unsigned i = 0; i < kNumCorners; ++i) {
      for (unsigned j = 0; j < kNumCorners; ++j) {
        unsigned aux0 = (i + j) % 4, aux1 = i % 4;
        p.bundle().s0(r_form(op, r20, reg(1 + i), reg(1 + j), aux0)).s1(r_form(op, r21, reg(1 + j), reg(1 + i), aux1)).end();
        w.expect(r20, reference(op, kCorners[i], kCorners[j], kSelectBit[aux0]));
        w.expect(r21, reference(op, kCorners[j], kCorners[i], kSelectBit[aux1]));
        cases += 2;
      }
    }
    pad(p, 3);
    p.s0(done()).end();
    if (!run_watched(h, p, w, std::string("op ") + mnemonic(S0, op))) return false;
  }
  h.note(std::to_string(cases) + " scalar results checked");
  return true;
}

bool scalar_corners_logic(Harness& h) { return register_corners(h, {0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07, 0x08}); }
bool scalar_corners_compare(Harness& h) { return register_corners(h, {0x09, 0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F}); }
bool scalar_corners_multiply(Harness& h) { return register_corners(h, {0x20, 0x21, 0x22, 0x23}); }

bool scalar_immediates(Harness& h) {
  static const uint8_t kImmediateOps[] = {0x11, 0x13, 0x14, 0x15, 0x16, 0x17, 0x18, 0x19, 0x1A, 0x1B};
  static const uint32_t kImm7[] = {0x00, 0x01, 0x3F, 0x40, 0x7F, 0x1F, 0x20, 0x21};
  unsigned cases = 0;
  for (uint8_t op : kImmediateOps) {
    Program p;
    Watch w;
    w.watch(r20);
    w.watch(r21);
    load_corners(p);
    for (unsigned i = 0; i < kNumCorners; ++i) {
      for (unsigned k = 0; k < 8; ++k) {
        uint32_t ext = kCorners[(i + k) % kNumCorners] ^ (k & 1 ? 0 : 0x00000020);
        p.bundle().s0(i_form(op, r20, reg(1 + i), kImm7[k])).s1(i_form(op, r21, reg(1 + i), kImm7[7 - k]).with_ext(ext)).end();
        w.expect(r20, reference(op, kCorners[i], sext7(kImm7[k]), false));
        w.expect(r21, reference(op, kCorners[i], ext, false));
        cases += 2;
      }
    }
    pad(p, 3);
    p.s0(done()).end();
    if (!run_watched(h, p, w, std::string("op ") + mnemonic(S0, op))) return false;
  }
  h.note(std::to_string(cases) + " scalar results checked");
  return true;
}

// BYPASS DISTANCES, GUARDS AND r0
bool scalar_bypass(Harness& h) {
  std::vector<uint32_t> data = {0x89ABCDEF, 0x13579BDF, 0xCAFEF00D, 0x0BADBEEF};
  if (!h.write_vm(0x7000, data)) return false;

  Program p;
  Watch w;
  for (unsigned n = 20; n <= 27; ++n) w.watch(reg(n));

  // same-bundle reads take the old value
  p.bundle().s0(lui(r20, 0xA5A5A5A5)).s1(lui(r21, 0x5A5A5A5A)).end();
  p.bundle().s0(add(r20, r21, r0)).s1(add(r21, r20, r0)).end();
  w.expect(r20, 0xA5A5A5A5);
  w.expect(r21, 0x5A5A5A5A);
  w.expect(r20, 0x5A5A5A5A);
  w.expect(r21, 0xA5A5A5A5);

  // distance one, S0 to S1, S1 to S0, S0 to S0 and S1 to S1
  p.s0(addi(r22, r0, 5)).end();
  p.s1(addi(r23, r22, 7)).end();
  p.s0(add(r22, r23, r23)).end();
  p.s0(addi(r22, r22, -1)).end();
  p.s1(addi(r23, r0, -64)).end();
  p.s1(sub(r23, r22, r23)).end();
  w.expect(r22, 5);
  w.expect(r23, 12);
  w.expect(r22, 24);
  w.expect(r22, 23);
  w.expect(r23, 0xFFFFFFC0);
  w.expect(r23, 23 + 64);

  // multiply results at distance three, to both slots and the vector slots
  p.bundle().s0(lui(r6, 0x00010001)).s1(lui(r7, 0xFFFF0003)).end();
  p.bundle().s0(mul(r24, r6, r7)).s1(mulhu(r25, r6, r7)).end();
  p.s0(addi(r26, r0, 1)).end();
  pad(p, 1);
  p.bundle().s0(add(r26, r24, r25)).s1(sub(r27, r24, r25)).alu(vbcast(v1, r24, true)).end();
  uint32_t low = 0x00010001u * 0xFFFF0003u;
  uint32_t high = static_cast<uint32_t>((uint64_t(0x00010001u) * 0xFFFF0003u) >> 32);
  w.expect(r26, 1);
  w.expect(r24, low);
  w.expect(r25, high);
  w.expect(r26, low + high);
  w.expect(r27, low - high);
  pad(p, 2);
  p.alu(vext(r22, v1, 5, true)).end();
  pad(p, 3);
  w.expect(r22, low);

  // vector-slot scalar operands at distance one from each slot
  p.s0(addi(r8, r0, 9)).end();
  p.bundle().s1(lui(r9, 0x12348765)).alu(vbcast(v2, r8)).end();
  p.alu(vbcast(v3, r9)).end();
  pad(p, 2);
  p.alu(vext(r23, v2, 31)).end();
  p.alu(vext(r24, v3, 0)).end();
  pad(p, 3);
  w.expect(r23, 9);
  w.expect(r24, 0x8765);

  // scalar load at distance five, base from S1 at distance one
  p.s1(lui(r10, 0x7000)).end();
  p.ls(lw(r25, r10, 8)).end();
  pad(p, 4);
  p.s1(add(r25, r25, r0)).end();
  w.expect(r25, 0xCAFEF00D);
  w.expect(r25, 0xCAFEF00D);

  // r0 written by both slots at once, then read
  p.bundle().s0(addi(r0, r0, 5)).s1(addi(r0, r0, 7)).end();
  p.bundle().s0(add(r26, r0, r0)).s1(addi(r27, r0, 3)).end();
  w.expect(r26, 0);
  w.expect(r27, 3);

  // every guard, with bit 0 of p1 to p7 set to 1 0 1 1 0 0 1
  const uint32_t kPredicates[8] = {0xFFFFFFFF, 0x00000003, 0xFFFFFFFE, 0x00000001, 0x80000001, 0x00000000, 0x7FFFFFFE, 0x00000005};
  for (unsigned k = 1; k < 8; ++k) {
    p.s0(lui(r11, kPredicates[k])).end();
    p.alu(pfroms(P{static_cast<uint8_t>(k)}, r11)).end();
  }
  pad(p, 2);
  for (unsigned g = 0; g < 16; ++g) {
    P preg{static_cast<uint8_t>(g & 7)};
    Syl first = addi(r20, r0, static_cast<int32_t>(g));
    Syl second = addi(r21, r0, static_cast<int32_t>(16 + g));
    if (g & 8) first.unless(preg); else first.when(preg);
    if (g & 8) second.when(preg); else second.unless(preg);
    p.bundle().s0(first).s1(second).end();
    bool bit = kPredicates[g & 7] & 1;
    if (bit != ((g & 8) != 0)) w.expect(r20, g);
    if (bit != ((g & 8) == 0)) w.expect(r21, 16 + g);
  }

  // guarded multiply, ptos and vext under a predicate
  p.s0(mul(r22, r6, r6).when(p2)).end();
  p.s1(mul(r23, r6, r6).when(p3)).end();
  pad(p, 3);
  w.expect(r23, 0x00010001u * 0x00010001u);
  p.alu(ptos(r24, p5)).end();
  p.alu(ptos(r25, p4).pred(p2)).end();
  p.alu(vext(r26, v2, 0).pred(p5)).end();
  p.alu(vext(r27, v2, 1).pred(p3)).end();
  pad(p, 3);
  w.expect(r24, kPredicates[5]);
  w.expect(r27, 9);

  // predicate ops, one under a lane mask
  p.bundle().s0(lui(r12, 0xF0F0F0F0)).s1(lui(r13, 0xFF00FF00)).end();
  p.bundle().s0(lui(r14, 0x0000FFFF)).alu(pfroms(p4, r12)).end();
  p.alu(pfroms(p5, r13)).end();
  p.alu(pfroms(p6, r14)).end();
  pad(p, 1);
  p.alu(pand(p1, p4, p5)).end();
  p.alu(por(p2, p4, p5).pred(p6)).end();
  p.alu(pxor(p3, p4, p5)).end();
  p.alu(pandn(p7, p4, p5)).end();
  pad(p, 1);
  p.alu(ptos(r20, p1)).end();
  p.alu(ptos(r21, p2)).end();
  p.alu(ptos(r22, p3)).end();
  p.alu(ptos(r23, p7)).end();
  pad(p, 2);
  w.expect(r20, 0xF000F000);
  w.expect(r21, (0xFFF0FFF0 & 0x0000FFFF) | (kPredicates[2] & 0xFFFF0000));
  w.expect(r22, 0x0FF00FF0);
  w.expect(r23, 0x00F000F0);

  // rdcfg at distance one from cfgi and from cfg, and its result at distance one
  p.s0(cfgi(0, 1, 0x5)).end();
  p.s0(rdcfg(r20, 0, 1)).end();
  p.s1(add(r21, r20, r0)).end();
  p.s1(addi(r9, r0, 3)).end();
  p.s0(cfg(0, 1, r9)).end();
  p.s0(rdcfg(r20, 0, 1)).end();
  p.s0(cfgi(0, 1, 0)).end();
  w.expect(r20, 5);
  w.expect(r21, 5);
  w.expect(r20, 3);

  // store data and shift amounts at distance one, shifts past the lane width
  p.s1(lui(r17, 0x600DCAFE)).end();
  p.ls(sw(r17, r10, 12)).end();
  p.ls(lw(r26, r10, 12)).end();
  p.s0(addi(r16, r0, 19)).end();
  p.alu(vsll(v20, v2, r16)).end();
  p.s1(addi(r16, r0, 35)).end();
  p.alu(vsll(v21, v1, r16, true)).end();
  pad(p, 1);
  p.alu(vext(r24, v20, 30)).end();
  p.alu(vext(r25, v21, 2, true)).end();
  pad(p, 3);
  w.expect(r26, 0x600DCAFE);
  w.expect(r24, 9u << 3);
  w.expect(r25, low << 3);

  // a done under a false guard does not end the kernel
  p.s0(done().unless(p0)).end();
  p.s1(addi(r27, r0, 44)).end();
  w.expect(r27, 44);

  p.s0(done()).end();
  return run_watched(h, p, w, "scalar_bypass");
}

// BRANCHES AT THEIR OPERAND CORNERS
const uint32_t kBranchCorners[] = {0x00000000, 0x00000001, 0x7FFFFFFF, 0x80000000,
                                   0xFFFFFFFF, 0x80000001, 0x00000005, 0xFFFFFFFE};

bool branch_edges(Harness& h) {
  Program p;
  Watch w;
  std::deque<Label> labels;
  for (unsigned n = 20; n <= 27; ++n) w.watch(reg(n));
  for (unsigned k = 0; k < 8; k += 2) p.bundle().s0(lui(reg(1 + k), kBranchCorners[k])).s1(lui(reg(2 + k), kBranchCorners[k + 1])).end();
  p.bundle().s0(addi(r21, r0, 0)).s1(addi(r22, r0, 0)).end();
  w.expect(r21, 0);
  w.expect(r22, 0);
  uint32_t passes = 0;

  // forward, near and far, every slot of the branch bundle executing
  for (uint8_t op = 0x28; op <= 0x2D; ++op) {
    for (unsigned i = 0; i < 8; ++i) {
      for (unsigned j = 0; j < 8; ++j) {
        Label& target = labels.emplace_back();
        Syl b = conditional(op, reg(1 + i), reg(1 + j), target);
        if ((i + j) % 3 == 0) b.far();
        p.bundle().s0(b).s1(addi(r21, r21, 1)).end();
        w.expect(r21, ++passes);
        uint32_t marker = (op - 0x28) * 64 + i * 8 + j;
        p.s0(lui(r20, marker)).end();
        if (!branch_taken(op, kBranchCorners[i], kBranchCorners[j])) w.expect(r20, marker);
        p.bind(target);
      }
    }
  }

  // backward, near and far
  uint32_t backs = 0;
  for (uint8_t op = 0x28; op <= 0x2D; ++op) {
    for (unsigned i = 0; i < 8; ++i) {
      for (unsigned j = i % 2; j < 8; j += 2) {
        Label& forward = labels.emplace_back();
        Label& back = labels.emplace_back();
        Label& out = labels.emplace_back();
        bool far = backs % 2 == 1;
        p.s0(beq(r0, r0, forward).far()).end();
        p.bind(back);
        uint32_t marker = 0x1000 + (op - 0x28) * 64 + i * 8 + j;
        p.s0(lui(r22, marker)).end();
        p.s0(beq(r0, r0, out).far()).end();
        // past the reach of off7 now and then
        if (backs++ % 16 == 1) pad(p, 66);
        p.bind(forward);
        Syl b = conditional(op, reg(1 + i), reg(1 + j), back);
        if (far) b.far();
        p.s0(b).end();
        p.s0(lui(r20, marker)).end();
        if (branch_taken(op, kBranchCorners[i], kBranchCorners[j])) w.expect(r22, marker);
        else w.expect(r20, marker);
        p.bind(out);
      }
    }
  }

  // branch operands from a multiply at distance three and from S1 at distance one
  {
    Label& taken = labels.emplace_back();
    Label& taken2 = labels.emplace_back();
    p.s0(mul(r24, r5, r5)).end();
    pad(p, 2);
    p.s0(beq(r24, r2, taken)).end();
    p.s0(lui(r20, 0x2001)).end();
    p.bind(taken);
    p.s1(addi(r25, r0, 5)).end();
    p.s0(beq(r25, r7, taken2)).end();
    p.s0(lui(r20, 0x2002)).end();
    p.bind(taken2);
    w.expect(r24, 1);
    w.expect(r25, 5);
  }

  // a guarded branch whose guard is false falls through
  {
    Label& skip = labels.emplace_back();
    p.s0(beq(r0, r0, skip).unless(p0)).end();
    p.s0(lui(r20, 0x2003)).end();
    p.bind(skip);
    w.expect(r20, 0x2003);
  }

  // jal, near and far, link is the next bundle's address
  {
    Label& near = labels.emplace_back();
    p.s0(jal(r23, near)).end();
    w.expect(r23, p.here());
    p.s0(lui(r20, 0x2004)).end();
    p.bind(near);

    Label& far = labels.emplace_back();
    p.s0(jal(r23, far).far()).end();
    w.expect(r23, p.here());
    for (unsigned k = 0; k < 2100; ++k) p.s0(lui(r20, 5)).end();
    p.bind(far);

    Label& never = labels.emplace_back();
    p.s0(jal(r23, never).unless(p0)).end();
    p.s0(lui(r20, 0x2006)).end();
    p.bind(never);
    w.expect(r20, 0x2006);

    Label& zero = labels.emplace_back();
    p.s0(jal(r0, zero)).end();
    p.s0(lui(r20, 0x2007)).end();
    p.bind(zero);
    p.s1(add(r26, r0, r0)).end();
    w.expect(r26, 0);
  }

  // jr to rs1[12:0] with the upper bits set, from S1 at distance one
  {
    uint32_t target = p.here() + 2 + 1 + 2;
    p.s1(lui(r27, target | 0xFFFFE000)).end();
    p.s0(jr(r27)).end();
    p.s0(lui(r20, 0x2008)).end();
    if (p.here() != target) return h.fail("test bug: jr target " + std::to_string(target) + " at " + std::to_string(p.here()));
    w.expect(r27, target | 0xFFFFE000);
    p.s0(jr(r27).unless(p0)).end();
    p.s0(lui(r20, 0x2009)).end();
    w.expect(r20, 0x2009);
  }

  // seven-word bundle holding a taken far branch, to a bundle straddling a line
  {
    Label& line = labels.emplace_back();
    p.s0(lui(r9, 0x7000)).alu(vbcast(v6, r2)).end();
    pad(p, 2);
    p.bundle().s0(beq(r0, r0, line).far()).s1(lui(r26, 0x12345678)).ls(vld(v2, r9, 0)).fma(fmul_h(v7, v6, v6)).alu(vadd(v8, v6, v6)).end();
    w.expect(r26, 0x12345678);
    p.s0(lui(r20, 0x200A)).end();
    while (p.here() % 8 != 6) p.s0(lui(r20, 0x200B)).end();
    p.bind(line);
    p.bundle().s0(lui(r24, 0x87654321)).s1(lui(r25, 0x0F0F0F0F)).end();
    w.expect(r24, 0x87654321);
    w.expect(r25, 0x0F0F0F0F);
    p.alu(vext(r26, v8, 3)).end();
    pad(p, 5);
    w.expect(r26, 2);
  }

  p.s0(done()).end();
  if (p.here() > pds::kBankWords) return h.fail("test bug: program of " + std::to_string(p.here()) + " words");
  std::vector<uint32_t> data(16, 0x3C003C00);
  if (!h.write_vm(0x7000, data)) return false;
  h.note(std::to_string(passes + backs) + " branches on corners, program of " + std::to_string(p.here()) + " words");
  return run_watched(h, p, w, "branch_edges");
}

// ZERO-OVERHEAD LOOPS AT THEIR EDGES
bool loop_edges(Harness& h) {
  Program p;
  Watch w;
  std::deque<Label> labels;
  for (unsigned n = 20; n <= 31; ++n) w.watch(reg(n));
  auto label = [&]() -> Label& { return labels.emplace_back(); };
  auto counter = [&](R r, uint32_t from, unsigned steps) {
    for (unsigned k = 1; k <= steps; ++k) w.expect(r, from + k);
  };
  for (unsigned n = 20; n <= 31; n += 2) p.bundle().s0(addi(reg(n), r0, 0)).s1(addi(reg(n + 1), r0, 0)).end();
  for (unsigned n = 20; n <= 31; ++n) w.expect(reg(n), 0);
  p.bundle().s0(addi(r14, r0, 5)).s1(addi(r11, r0, 2)).end();
  p.bundle().s0(addi(r12, r0, 3)).s1(lui(r13, 0x80000000)).end();
  p.s0(lui(r15, 0xFFFFFFFF)).alu(pfroms(p1, r14)).end();
  pad(p, 2);

  // count 31 from count5, 1000 from an extension word, one-bundle bodies
  { Label& x = label(); p.s0(loopi(0, 31, x)).end(); p.bind(x); p.s1(addi(r20, r20, 1)).end(); counter(r20, 0, 31); }
  { Label& x = label(); p.s0(loopi(1, 1000, x)).end(); p.bind(x); p.s0(addi(r21, r21, 1)).end(); counter(r21, 0, 1000); }

  // extension word of zero over a non-zero count5
  {
    Label& x = label();
    p.s0(loopi(2, 7, x).with_ext(0)).end();
    p.s1(addi(r22, r22, 1)).end();
    p.bind(x);
    p.s1(addi(r22, r22, 1)).end();
    p.s1(addi(r23, r0, 1)).end();
    w.expect(r23, 1);
  }

  // counts from S1 at distance one and from a multiply at distance three
  { Label& x = label(); p.s1(addi(r9, r0, 3)).end(); p.s0(loop(2, r9, x)).end(); p.bind(x); p.s1(addi(r22, r22, 1)).end(); counter(r22, 0, 3); }
  {
    Label& x = label();
    p.s0(mul(r10, r11, r12)).end();
    pad(p, 2);
    p.s0(loop(0, r10, x)).end();
    p.bind(x);
    p.s1(addi(r22, r22, 1)).end();
    counter(r22, 3, 6);
  }

  // count 0 from loopi and from r0, over a seven-word last bundle that straddles a line
  for (unsigned k = 0; k < 2; ++k) {
    Label& x = label();
    p.s0(k ? loop(1, r0, x) : loopi(0, 0, x)).end();
    p.s1(addi(r23, r0, 9)).end();
    while (p.here() % 8 != 4) p.s1(addi(r23, r0, 10)).end();
    p.bind(x);
    p.bundle().s0(lui(r23, 0x11111111)).s1(lui(r24, 0x22222222)).put(raw(LS, 0, 0)).put(raw(FMA, 0, 0)).put(raw(ALU, 0, 0)).end();
    p.s1(addi(r24, r0, 11)).end();
    w.expect(r24, 11);
  }

  // count 1 runs its body once
  { Label& x = label(); p.s0(loopi(2, 1, x)).end(); p.s0(addi(r25, r25, 1)).end(); p.bind(x); p.s1(addi(r25, r25, 2)).end(); w.expect(r25, 1); w.expect(r25, 3); }

  // counts 0x80000000 and 0xFFFFFFFF, left by a taken branch in the last bundle
  for (unsigned k = 0; k < 2; ++k) {
    Label& x = label();
    Label& out = label();
    p.s1(addi(r26, r0, 0)).end();
    w.expect(r26, 0);
    p.s0(loop(k, k ? r15 : r13, x)).end();
    p.s1(addi(r26, r26, 1)).end();
    p.bind(x);
    p.s0(beq(r26, r14, out)).end();
    p.s1(addi(r27, r0, 77)).end();
    p.bind(out);
    counter(r26, 0, 5);
  }

  // a branch out of a body leaves the level active, and the body is entered again
  {
    Label& x = label();
    Label& body = label();
    Label& out = label();
    Label& end = label();
    p.s1(addi(r28, r0, 1)).end();
    w.expect(r28, 1);
    p.s0(loopi(2, 3, x)).end();
    p.bind(body);
    p.bundle().s0(bne(r28, r0, out)).s1(addi(r29, r29, 1)).end();
    p.bind(x);
    p.s1(addi(r30, r30, 1)).end();
    p.s0(beq(r0, r0, end)).end();
    p.bind(out);
    p.s1(addi(r28, r0, 0)).end();
    p.s0(beq(r0, r0, body)).end();
    p.bind(end);
    w.expect(r28, 0);
    counter(r29, 0, 4);
    counter(r30, 0, 3);
  }

  // a taken branch in the last bundle wins over the loop end and keeps the count
  {
    Label& x = label();
    Label& body = label();
    Label& side = label();
    Label& end = label();
    p.s1(addi(r28, r0, 2)).end();
    w.expect(r28, 2);
    p.s0(loopi(0, 2, x)).end();
    p.bind(body);
    p.s1(addi(r29, r29, 1)).end();
    p.bind(x);
    p.s0(bne(r28, r0, side)).end();
    p.s1(addi(r30, r30, 100)).end();
    p.s0(beq(r0, r0, end)).end();
    p.bind(side);
    p.bundle().s0(beq(r0, r0, body)).s1(addi(r28, r28, -1)).end();
    p.bind(end);
    w.expect(r28, 1);
    w.expect(r28, 0);
    counter(r29, 4, 4);
    w.expect(r30, 3 + 100);
  }

  // a false-guarded branch in the last bundle leaves the loop end alone
  {
    Label& x = label();
    Label& away = label();
    p.s0(loopi(1, 3, x)).end();
    p.bind(x);
    p.bundle().s0(beq(r0, r0, away).unless(p0)).s1(addi(r31, r31, 1)).end();
    p.bind(away);
    counter(r31, 0, 3);
  }

  // shared ends: levels are checked from 0, whichever is the outer loop
  {
    Label& x = label();
    p.s0(loopi(0, 3, x)).end();
    p.s0(loopi(2, 2, x)).end();
    p.bind(x);
    p.s1(addi(r31, r31, 1)).end();
    counter(r31, 3, 4);
  }
  {
    Label& x = label();
    p.s0(loopi(2, 3, x)).end();
    p.s0(loopi(0, 2, x)).end();
    p.bind(x);
    p.s1(addi(r31, r31, 1)).end();
    counter(r31, 7, 6);
  }
  {
    Label& x = label();
    p.s0(loopi(2, 2, x)).end();
    p.s0(loopi(1, 3, x)).end();
    p.s0(loopi(0, 4, x)).end();
    p.bind(x);
    p.s1(addi(r20, r20, 1)).end();
    counter(r20, 31, 24);
  }

  // set-ups under a false and a true guard
  {
    Label& x = label();
    p.s0(loopi(1, 5, x).unless(p0)).end();
    p.bind(x);
    p.s1(addi(r21, r21, 1)).end();
    Label& y = label();
    p.s0(loopi(1, 4, y).when(p1)).end();
    p.bind(y);
    p.s1(addi(r21, r21, 1)).end();
    counter(r21, 1000, 5);
  }

  // count and branch operands written by S1 in the same bundle take the old value
  {
    Label& x = label();
    Label& skip = label();
    p.s0(addi(r9, r0, 2)).end();
    p.bundle().s0(loop(0, r9, x)).s1(addi(r9, r0, 5)).end();
    p.bind(x);
    p.s1(addi(r27, r27, 1)).end();
    p.bundle().s0(beq(r9, r0, skip)).s1(addi(r9, r0, 0)).end();
    p.s1(addi(r27, r27, 10)).end();
    p.bind(skip);
    counter(r27, 0, 2);
    w.expect(r27, 12);
  }

  // the farthest last bundle, 1023 words after the set-up
  {
    Label& x = label();
    uint32_t setup = p.here();
    p.s0(loopi(2, 2, x)).end();
    while (p.here() < setup + 1023) p.s0(nop()).end();
    p.bind(x);
    p.s1(addi(r25, r25, 1)).end();
    counter(r25, 3, 2);
  }

  // done inside an active body
  Label& body = label();
  Label& x = label();
  p.s0(loopi(1, 5, x)).end();
  p.bind(body);
  p.s0(done()).end();
  p.bind(x);
  p.s1(addi(r22, r22, 1)).end();
  p.s1(addi(r23, r0, 33)).end();
  p.s0(done()).end();

  if (!run_watched(h, p, w, "loop_edges")) return false;

  // A new kernel starts at the old last bundle with no level active.
  Watch again;
  again.watch(r22);
  again.watch(r23);
  again.expect(r22, 10);
  again.expect(r23, 33);
  h.done_events = 0;
  if (!h.write32(kRegIrqStatus, 0x7F)) return false;
  again.attach(h);
  if (!h.start_kernel(0, x.address())) return false;
  if (!h.wait_irq(20000)) return h.fail("loop_edges restart: no interrupt");
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq & kIrqFault) return h.fail("loop_edges restart: faulted");
  if (!h.finish_kernel()) return false;
  return again.compare(h, "loop_edges restart at the last bundle");
}

// CONFIGURATION
bool config_edges(Harness& h) {
  std::vector<uint32_t> data(256);
  for (uint32_t& word : data) word = static_cast<uint32_t>(h.rng());
  if (!h.write_vm(0x7000, data)) return false;

  Program p;
  Watch w;
  w.watch(r20);
  w.watch(r21);

  // reset values, the first kernel after reset
  struct Field { unsigned group, field; uint32_t value; };
  std::vector<Field> reset_fields = {{0, 0, 0}, {0, 1, 0}, {6, 0, 0}, {8, 0, 0}, {8, 1, 0}};
  for (unsigned group = 1; group <= 4; ++group)
    for (unsigned field = 0; field <= 11; ++field) reset_fields.push_back({group, field, field == 8 ? 1u : 0u});
  for (unsigned field = 0; field <= 6; ++field) reset_fields.push_back({5, field, 0});
  for (unsigned field = 0; field <= 9; ++field) reset_fields.push_back({7, field, 0});
  for (const Field& f : reset_fields) {
    p.s0(rdcfg(r20, f.group, f.field)).end();
    w.expect(r20, f.value);
  }

  // writes replace the FP flags and are seen by the next bundle, false guards write and read nothing
  p.s0(cfgi(0, 1, 0xA)).end();
  p.s0(rdcfg(r20, 0, 1)).end();
  p.s0(cfgi(0, 1, 0x5).unless(p0)).end();
  p.s0(rdcfg(r20, 0, 1)).end();
  p.s0(rdcfg(r20, 0, 0).unless(p0)).end();
  p.s0(cfg(0, 1, r0)).end();
  p.s0(rdcfg(r20, 0, 1)).end();
  w.expect(r20, 0xA);
  w.expect(r20, 0xA);
  w.expect(r20, 0);

  // affine stream 1: count0 of 0 taken as 1, pointer read back as written, rewrite restarts
  p.s0(cfgi(2, 1, 0x7000)).end();
  p.s0(cfgi(2, 2, 0)).end();
  p.s0(cfgi(2, 3, 64)).end();
  p.s0(cfgi(2, 4, 3)).end();
  p.s0(cfgi(2, 5, 256)).end();
  p.s0(cfgi(2, 10, 1234)).end();
  p.s0(rdcfg(r20, 2, 11)).end();
  p.s0(rdcfg(r21, 2, 10)).end();
  w.expect(r20, 0x7000);
  w.expect(r21, 1234);
  for (unsigned use = 1; use <= 3; ++use) {
    p.ls(vld_s(V{static_cast<uint8_t>(use)}, 1)).end();
    pad(p, 4);
    p.s0(rdcfg(r20, 2, 11)).end();
    w.expect(r20, 0x7000 + 256 * (use % 3));
  }
  p.ls(vld_s(v4, 1)).end();
  pad(p, 4);
  p.s0(cfgi(2, 5, 256)).end();
  p.s0(rdcfg(r20, 2, 11)).end();
  w.expect(r20, 0x7000);

  // circular stream 3: step and pointer reduced modulo B
  p.s0(cfgi(4, 0, 1)).end();
  p.s0(cfgi(4, 1, 0x7200)).end();
  p.s0(cfgi(4, 8, 5)).end();
  p.s0(cfgi(4, 9, 13)).end();
  p.s0(cfgi(4, 10, 12)).end();
  p.s0(rdcfg(r20, 4, 10)).end();
  p.s0(rdcfg(r21, 4, 11)).end();
  w.expect(r20, 2);
  w.expect(r21, 0x7200 + 4);
  uint32_t pointer = 2;
  for (unsigned use = 0; use < 6; ++use) {
    p.ls(vld_s(V{static_cast<uint8_t>(5 + use)}, 3)).end();
    pad(p, 4);
    pointer = (pointer + 3) % 5;
    p.s0(rdcfg(r20, 4, 10)).end();
    p.s0(rdcfg(r21, 4, 11)).end();
    w.expect(r20, pointer);
    w.expect(r21, 0x7200 + 2 * pointer);
  }

  // CSR walk mode 3 acts as off
  p.s0(cfgi(7, 0, 3)).end();
  p.s0(rdcfg(r20, 7, 6)).end();
  w.expect(r20, 0);

  // cfg from S1 at distance one
  p.s1(addi(r9, r0, 6)).end();
  p.s0(cfg(0, 1, r9)).end();
  p.s0(rdcfg(r20, 0, 1)).end();
  p.s0(cfgi(0, 1, 0)).end();
  w.expect(r20, 6);

  p.s0(done()).end();
  if (!run_watched(h, p, w, "config_edges")) return false;

  // the active slot, read by a kernel of slot 1
  Program other;
  Watch slot;
  slot.watch(r20);
  other.s0(rdcfg(r20, 6, 0)).end();
  other.s0(done()).end();
  slot.expect(r20, 1);
  return run_watched(h, other, slot, "config_edges slot 1", 1);
}

// ROUNDING MODES
// fp32 sums one and a half and three quarters of an ulp past 1.0, the
// second also negated, set apart every mode, and codes 5 to 7 must give the
// ties-to-even results. Each mode is written in the bundle before the adds.
bool rounding_modes(Harness& h) {
  static const uint32_t kTie[8] = {0x3F800000, 0x3F800000, 0x3F800000, 0x3F800001, 0x3F800001, 0x3F800000, 0x3F800000, 0x3F800000};
  static const uint32_t kAbove[8] = {0x3F800001, 0x3F800000, 0x3F800000, 0x3F800001, 0x3F800001, 0x3F800001, 0x3F800001, 0x3F800001};
  static const uint32_t kBelow[8] = {0xBF800001, 0xBF800000, 0xBF800001, 0xBF800000, 0xBF800001, 0xBF800001, 0xBF800001, 0xBF800001};

  Program p;
  Watch w;
  w.watch(r20);
  w.watch(r21);
  w.watch(r22);
  p.bundle().s0(lui(r1, 0x3F800000)).s1(lui(r2, 0x33800000)).end();
  p.bundle().s0(lui(r3, 0x33C00000)).s1(lui(r4, 0xBF800000)).end();
  p.bundle().s0(lui(r5, 0xB3C00000)).alu(vbcast(v10, r1, true)).end();
  p.alu(vbcast(v11, r2, true)).end();
  p.alu(vbcast(v12, r3, true)).end();
  p.alu(vbcast(v13, r4, true)).end();
  p.alu(vbcast(v14, r5, true)).end();
  pad(p, 2);
  for (unsigned mode = 0; mode < 8; ++mode) {
    p.s0(cfgi(0, 0, mode)).end();
    p.fma(fadd_s(v15, v10, v11)).end();
    p.fma(fadd_s(v16, v10, v12)).end();
    p.fma(fadd_s(v17, v13, v14)).end();
    pad(p, 5);
    p.alu(vext(r20, v15, 0, true)).end();
    p.alu(vext(r21, v16, 7, true)).end();
    p.alu(vext(r22, v17, 15, true)).end();
    pad(p, 3);
    w.expect(r20, kTie[mode]);
    w.expect(r21, kAbove[mode]);
    w.expect(r22, kBelow[mode]);
  }
  p.s0(cfgi(0, 0, 0)).end();
  p.s0(done()).end();
  return run_watched(h, p, w, "rounding_modes");
}

RegisterTest register_rounding_modes("rounding_modes", rounding_modes);
RegisterTest register_scalar_corners_logic("scalar_corners_logic", scalar_corners_logic);
RegisterTest register_scalar_corners_compare("scalar_corners_compare", scalar_corners_compare);
RegisterTest register_scalar_corners_multiply("scalar_corners_multiply", scalar_corners_multiply);
RegisterTest register_scalar_immediates("scalar_immediates", scalar_immediates);
RegisterTest register_scalar_bypass("scalar_bypass", scalar_bypass);
RegisterTest register_branch_edges("branch_edges", branch_edges);
RegisterTest register_loop_edges("loop_edges", loop_edges);
RegisterTest register_config_edges("config_edges", config_edges);

}  // namespace

}  // namespace tb
