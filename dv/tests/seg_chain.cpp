#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kSource = 0x10000;     // eight vectors of each element type
constexpr uint32_t kOut = 0x14000;
constexpr unsigned kVectors = 8;
constexpr unsigned kTypes = 4;
constexpr unsigned kChain = 12;           // segmented ops a chain, then a clear and one more
constexpr unsigned kLatency = 16;         // segmented ops
constexpr unsigned kCarryLatency = 3;     // segmented op to the next that continues its segment
constexpr uint32_t kOutBytes = kTypes * (kChain + 1) * 64;

// Segment-end predicates
constexpr P kEndLane0 = p1;
constexpr P kEndLast16 = p2;
constexpr P kEndNone = p3;
constexpr P kEndAll = p4;
constexpr P kEndRandom = p5;
constexpr P kEndLast32 = p6;
constexpr P kEnablePart = p7;

struct Step {
  unsigned op;                // 0 sum, 1 min, 2 max
  P ends;
  bool part;                  // enable only some lanes
};

// One chain of segmented ops, each at the carry-to-carry latency after the one
// before. Runs of vectors without an end exercise both carry values, and each
// chain closes its open segment at the end.
const Step kSteps[kChain] = {
    {0, kEndNone, false},   {0, kEndNone, false},  {0, kEndNone, false},   {0, kEndLast16, false},
    {0, kEndLane0, false},  {2, kEndAll, false},   {0, kEndNone, true},    {1, kEndRandom, false},
    {0, kEndNone, false},   {0, kEndRandom, true}, {2, kEndLast32, false}, {0, kEndLast16, false},
};

Syl seg_op(unsigned op, V vd, V va, P ends, unsigned type) {
  if (op == 1) return vsegmin(vd, va, ends, type);
  if (op == 2) return vsegmax(vd, va, ends, type);
  return vsegsum(vd, va, ends, type);
}

std::vector<uint32_t> build(uint32_t random_ends, uint32_t enable) {
  Program p;

  // PROLOGUE
  p.bundle().s0(lui(r1, kSource)).s1(lui(r2, kOut)).end();
  p.bundle().s0(addi(r3, r0, 1)).s1(lui(r4, 0x80000000u)).end();
  p.bundle().s0(addi(r5, r0, 0)).s1(addi(r6, r0, -1)).end();
  p.bundle().s0(lui(r7, random_ends)).s1(lui(r8, 0x8000)).end();
  p.bundle().s0(lui(r9, enable)).end();
  pad(p, 1);
  p.alu(pfroms(kEndLane0, r3)).end();
  p.alu(pfroms(kEndLast16, r4)).end();
  p.alu(pfroms(kEndNone, r5)).end();
  p.alu(pfroms(kEndAll, r6)).end();
  p.alu(pfroms(kEndRandom, r7)).end();
  p.alu(pfroms(kEndLast32, r8)).end();
  p.alu(pfroms(kEnablePart, r9)).end();

  // CHAINS, one element type each
  for (unsigned type = 0; type < kTypes; ++type) {
    for (unsigned k = 0; k < kVectors; ++k)
      p.bundle().s0(addi(r1, r1, 64)).ls(vld(V{static_cast<uint8_t>(1 + k)}, r1, 0)).end();
    for (unsigned k = 0; k <= kChain; ++k) p.alu(vbcast(V{static_cast<uint8_t>(10 + k)}, r0)).end();
    pad(p, 3);
    p.alu(vsegclr()).end();
    for (unsigned k = 0; k < kChain; ++k) {
      const Step& s = kSteps[k];
      Syl op = seg_op(s.op, V{static_cast<uint8_t>(10 + k)}, V{static_cast<uint8_t>(1 + k % kVectors)}, s.ends, type);
      if (s.part) op.pred(kEnablePart);
      if (k > 0) pad(p, kCarryLatency - 1);
      p.alu(op).end();
    }

    // A clear right behind the chain empties the carry for the op after it.
    p.alu(vsegclr()).end();
    p.alu(vsegsum(V{static_cast<uint8_t>(10 + kChain)}, v1, kEndRandom, type)).end();

    // RESULTS
    pad(p, kLatency);
    for (unsigned k = 0; k <= kChain; ++k)
      p.bundle().s0(addi(r2, r2, 64)).ls(vst(V{static_cast<uint8_t>(10 + k)}, r2, 0)).end();
  }
  p.alu(vsegclr()).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// Ordinary magnitudes, so that the tree order decides the rounding, with a few specials.
uint16_t half_value(Harness& h) {
  uint32_t r = static_cast<uint32_t>(h.rng());
  if (r % 29 == 0) return 0x7C00;
  if (r % 31 == 0) return 0x8000;
  return static_cast<uint16_t>((r >> 5 & 1) << 15 | (13 + r % 5) << 10 | (r >> 8 & 0x3FF));
}

uint32_t single_value(Harness& h) {
  uint32_t r = static_cast<uint32_t>(h.rng());
  if (r % 37 == 0) return 0x7F800000;
  return (r >> 5 & 1) << 31 | (124 + r % 6) << 23 | (static_cast<uint32_t>(h.rng()) & 0x7FFFFF);
}

bool seg_chain(Harness& h) {
  if (!dma_fill_vm(h, kOut, kOutBytes + 64)) return false;

  // SOURCE VECTORS: int16, int32, fp16, fp32
  std::vector<uint32_t> words;
  for (unsigned type = 0; type < kTypes; ++type) {
    for (unsigned k = 0; k < kVectors * 16; ++k) {
      if (type == 2) words.push_back(half_value(h) | static_cast<uint32_t>(half_value(h)) << 16);
      else if (type == 3) words.push_back(single_value(h));
      else words.push_back(static_cast<uint32_t>(h.rng()));
    }
  }
  if (!h.write_vm(kSource, words)) return false;

  uint32_t random_ends = static_cast<uint32_t>(h.rng() & h.rng());
  uint32_t enable = static_cast<uint32_t>(h.rng() | h.rng());
  if (!h.load_program(0, 0, build(random_ends, enable))) return false;
  if (!check_program(h, 4000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(20000)) return false;
  if (!h.finish_kernel()) return false;
  return h.compare_vm(kOut, kOutBytes + 64);
}

RegisterTest register_seg_chain("seg_chain", seg_chain);

}  // namespace

}  // namespace tb
