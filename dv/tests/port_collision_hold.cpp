#include <deque>
#include <map>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

// Legal pairs on the ALU vector port whose landings meet in cycles once a
// stall of the given length separates them (first latency minus second
// latency minus one). Latencies are those of the specification: class A 2,
// class C 4, segmented ops 16.
struct Pair {
  const char* name;
  unsigned stall;
};
constexpr unsigned kLatClassA = 2, kLatClassC = 4, kLatSegmented = 16;
const Pair kPairs[] = {{"vcvt then vadd", kLatClassC - kLatClassA - 1},
                       {"fp16 vsegsum then vcvt", kLatSegmented - kLatClassC - 1},
                       {"fp16 vsegsum then vadd", kLatSegmented - kLatClassA - 1},
                       {"fp32 vsegsum then vcvt", kLatSegmented - kLatClassC - 1},
                       {"fp32 vsegsum then vadd", kLatSegmented - kLatClassA - 1}};

enum class Hold { none, branch_not_taken, branch_taken, loop_setup, byte_store, vsync, dma_wait };
const char* const kHoldNames[] = {"none", "branch not taken", "branch taken", "loop set-up", "sb", "vsync", "dma.wait"};

struct Case {
  Hold hold;
  unsigned pair;
  unsigned lead;               // bundles between the scheduler op or dma.go and the pair
  bool slow;                   // stride 128 rather than 2
  uint32_t first_pc = 0, second_pc = 0;
};

constexpr uint32_t kVmData = 0x4000;
constexpr uint32_t kVmDma = 0x5000;
constexpr uint32_t kAxiSource = 0x88000000;

Syl first_op(unsigned pair, V vd) {
  if (pair == 0) return vcvt(vd, v1, 4);
  return vsegsum(vd, v2, p0, pair <= 2 ? 2 : 3);
}

Syl second_op(unsigned pair, V vd) {
  if (pair == 1 || pair == 3) return vcvt(vd, v3, 4);
  return vadd(vd, v3, v4);
}

std::vector<uint32_t> build(std::vector<Case>& cases) {
  Program p;

  // PROLOGUE
  p.bundle().s0(lui(r1, kVmData)).s1(addi(r2, r0, 2)).end();
  p.bundle().s0(lui(r3, 128)).s1(addi(r4, r0, 3)).end();
  p.bundle().s0(addi(r5, r0, 7)).s1(addi(r6, r0, 5)).end();
  for (unsigned k = 1; k <= 4; ++k) p.ls(vld(V{uint8_t(k)}, r1, static_cast<int32_t>(32 * k))).end();
  stage_descriptor(p, {kAxiSource, kVmDma, 64, 1, 0, 0, 0});
  pad(p, 3);

  // Labels are patched by finish(), so they must outlive the loop.
  std::deque<Label> labels;
  unsigned rotate = 0;
  for (Case& c : cases) {
    V first{uint8_t(16 + rotate % 8)}, second{uint8_t(24 + rotate % 8)};
    R product{uint8_t(10 + rotate % 4)}, sum{uint8_t(14 + rotate % 4)};
    ++rotate;
    Label& next = labels.emplace_back();

    // lead-in for the variable holds
    if (c.hold == Hold::vsync) {
      p.ls(vlds(v15, r1, c.slow ? r3 : r2)).end();
      pad(p, c.lead);
    } else if (c.hold == Hold::dma_wait) {
      p.s0(dma_go(r0, 0)).end();
      pad(p, c.lead);
    }

    // FIRST BUNDLE
    // S1 carries a second pair on its own port: mul lands one bundle after
    // addi, and in the same cycle after a one-cycle stall.
    Bundle b = p.bundle();
    if (c.hold == Hold::branch_not_taken) b.s0(bne(r2, r2, next));
    if (c.hold == Hold::branch_taken) b.s0(beq(r2, r2, next));
    if (c.hold == Hold::loop_setup) b.s0(loopi(2, 1, next));
    b.s1(mul(product, r4, r5));
    if (c.hold == Hold::byte_store) b.ls(sb(r6, r1, 3));
    c.first_pc = b.alu(first_op(c.pair, first)).end();

    // SECOND BUNDLE
    p.bind(next);
    Bundle d = p.bundle();
    if (c.hold == Hold::dma_wait) d.s0(dma_wait(r9, 0));
    d.s1(addi(sum, r6, 1));
    if (c.hold == Hold::vsync) d.ls(vsync());
    c.second_pc = d.alu(second_op(c.pair, second)).end();
    pad(p, kLatSegmented + 1);
  }
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool port_collision_hold(Harness& h) {
  // CASES
  std::vector<Case> cases;
  for (unsigned pair = 0; pair < 5; ++pair) {
    for (Hold hold : {Hold::none, Hold::branch_not_taken, Hold::branch_taken, Hold::loop_setup, Hold::byte_store})
      cases.push_back({hold, pair, 0, false});
    // Longer leads leave the scheduler op nearly finished, for short stalls.
    for (unsigned lead = 0; lead < 12; ++lead) cases.push_back({Hold::vsync, pair, lead, false});
    // A one-bank strided load keeps the scheduler busy for some 40 cycles, so
    // leads across that span give every stall length from zero to about 15.
    cases.push_back({Hold::vsync, pair, 0, true});
    for (unsigned lead = 24; lead <= 40; ++lead) cases.push_back({Hold::vsync, pair, lead, true});
    for (unsigned lead = 1; lead <= 4; ++lead) {
      cases.push_back({Hold::dma_wait, pair, lead, false});
      cases.push_back({Hold::dma_wait, pair, lead, false});
    }
  }
  std::vector<uint32_t> program = build(cases);

  if (!dma_fill_vm(h, kVmData, 4096) || !dma_fill_vm(h, kVmDma, 64)) return false;
  for (uint32_t k = 0; k < 64; k += 4) {
    uint32_t word = static_cast<uint32_t>(h.rng());
    h.axi_image.write32(kAxiSource + k, word);
    h.reference_image.write32(kAxiSource + k, word);
  }
  AxiMemoryConfig config;
  config.read_latency_min = 1;
  config.read_latency_max = 12;
  h.axi.configure(config);

  // ISSUE CYCLES
  std::map<uint32_t, uint64_t> issued_at;
  h.issue_observer = [&](unsigned pc) { issued_at[pc] = h.cycle(); };

  if (!h.load_program(0, 0, program)) return false;
  if (!check_program(h, 20000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(100000)) return false;
  h.issue_observer = nullptr;
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq & kIrqFault) return h.fail("legal program faulted, cause " + std::to_string(h.last_fault_cause));
  if (!h.finish_kernel()) return false;

  // STALL COVERAGE
  // Every hold kind must have put a stall between the two bundles of a
  // pair at least once, and every pair must have met a stall within one
  // cycle of its collision length, or the case it was written for never ran.
  // The gap is one more than the stall, and one more again when decode
  // holds for the port.
  std::map<Hold, unsigned> stalled;
  std::map<unsigned, unsigned> exposed;
  std::map<Hold, std::map<uint64_t, unsigned>> gaps;
  for (const Case& c : cases) {
    if (!issued_at.count(c.first_pc) || !issued_at.count(c.second_pc)) return h.fail("a case bundle never issued");
    uint64_t gap = issued_at[c.second_pc] - issued_at[c.first_pc];
    ++gaps[c.hold][gap];
    if (gap > 1) ++stalled[c.hold];
    if (gap == kPairs[c.pair].stall + 1 || gap == kPairs[c.pair].stall + 2) ++exposed[c.pair];
  }
  for (const auto& [hold, histogram] : gaps) {
    std::string text;
    for (const auto& [gap, count] : histogram) text += " " + std::to_string(gap) + ":" + std::to_string(count);
    h.note(std::string("cycles between the bundles of a pair, hold ") + kHoldNames[static_cast<unsigned>(hold)] + ":" + text);
  }
  for (Hold hold : {Hold::branch_not_taken, Hold::branch_taken, Hold::loop_setup, Hold::byte_store, Hold::vsync, Hold::dma_wait})
    if (!stalled[hold]) return h.fail(std::string("no stall between a pair for hold ") + kHoldNames[static_cast<unsigned>(hold)]);
  for (unsigned pair = 0; pair < 5; ++pair) {
    h.note(std::string(kPairs[pair].name) + ": " + std::to_string(exposed[pair]) + " cases at the collision stall");
    if (!exposed[pair]) return h.fail(std::string("no case of ") + kPairs[pair].name + " met its collision stall");
  }
  return true;
}

RegisterTest register_port_collision_hold("port_collision_hold", port_collision_hold);

}  // namespace

}  // namespace tb
