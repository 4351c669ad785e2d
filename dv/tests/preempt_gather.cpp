#include <cstdio>

#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kTable = 0x10000;      // 8 KiB gathered from
constexpr uint32_t kInit = 0x13000;       // index vectors and starting registers
constexpr uint32_t kOut = 0x14000;
constexpr uint32_t kOther = 0x20000;
constexpr unsigned kInner = 20;
constexpr unsigned kRounds = 12;
// A gather whose 32 lanes share one bank column takes at least this many
// cycles in the scheduler.
constexpr uint64_t kGatherCycles = 32;

struct Nest {
  std::vector<uint32_t> words;
  uint32_t first_gather = 0;
  uint32_t second_gather = 0;             // the next bundle waits on the first gather
};

Nest build_nest() {
  Nest nest;
  Program p;
  Label outer_last, inner_last;
  p.bundle().s0(lui(r1, kTable)).s1(lui(r3, kInit)).end();
  p.s0(lui(r2, kOut)).end();
  unsigned offset = 0;
  for (V v : {v20, v21, v1, v2, v5, v9, v11}) {
    p.ls(vld_ext(v, r3, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  p.bundle().s0(addi(r5, r0, 0)).s1(addi(r6, r0, 0)).end();
  pad(p, 5);

  p.s0(loopi(1, 3, outer_last)).end();
  p.s0(loopi(0, kInner, inner_last)).end();
  nest.first_gather = p.ls(vgather(v6, r1, v20)).end();
  p.bundle().s0(addi(r5, r5, 1)).fma(fma_h(v9, v5, v1)).end();
  p.alu(vadd(v11, v11, v1)).end();
  nest.second_gather = p.ls(vgather(v7, r1, v21)).end();
  p.fma(fmul_h(v8, v6, v2)).end();
  p.s0(add(r6, r6, r5)).end();
  p.alu(vadd(v12, v7, v11)).end();
  pad(p, 3);
  p.ls(vst_ext(v8, r2, 0)).end();
  p.bind(inner_last);
  p.ls(vst_ext(v12, r2, 64)).end();
  p.bind(outer_last);
  p.s0(addi(r2, r2, 128)).end();

  pad(p, 8);
  p.ls(vst_ext(v9, r2, 0)).end();
  p.ls(vst_ext(v11, r2, 64)).end();
  p.ls(sw(r5, r2, 128)).end();
  p.ls(sw(r6, r2, 132)).end();
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  nest.words = p.words();
  return nest;
}

// Both index vectors put all 32 lanes in one bank column: halfword indices
// 64 apart are 128 bytes apart, the same bank and column on another row.
bool fill_inputs(Harness& h) {
  if (!dma_fill_vm(h, kTable, 0x2000)) return false;
  std::vector<uint32_t> words;
  for (unsigned vector = 0; vector < 2; ++vector) {
    unsigned column = static_cast<unsigned>(h.rng() % 64);
    for (unsigned k = 0; k < 16; ++k) {
      uint32_t low = 64 * static_cast<uint32_t>(h.rng() % 64) + column;
      uint32_t high = 64 * static_cast<uint32_t>(h.rng() % 64) + column;
      words.push_back(low | high << 16);
    }
  }
  for (unsigned k = 0; k < 5 * 16; ++k) words.push_back(finite_half_pair(h));
  if (!h.write_vm(kInit, words)) return false;
  return dma_fill_vm(h, kOut, 0x1000) && dma_fill_vm(h, kOther, kBackgroundBytes);
}

// Preemptions inside the innermost loop while a one-column gather is in
// flight: right after either gather issues, and while the bundle that reads
// the first gather waits on its interlock.
bool preempt_gather(Harness& h) {
  Nest nest = build_nest();
  std::vector<uint32_t> other = background_kernel(kOther, 200, 30);
  if (!fill_inputs(h)) return false;
  if (!load_slot(h, {0, 0, nest.words, {}, {}}) || !load_slot(h, {1, 0, other, {}, {}})) return false;
  if (!check_program(h, 20000, 0, 0) || !check_program(h, 20000, 1, 0)) return false;
  pds::Model alone[2] = {h.model(), h.model()};
  if (!uninterrupted_run(h, alone[0], 0, 20000) || !uninterrupted_run(h, alone[1], 1, 200000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  uint64_t gather_cycle = 0;
  h.issue_observer = [&](unsigned pc) {
    if (pc == nest.first_gather || pc == nest.second_gather) gather_cycle = h.cycle();
  };
  if (!h.start_slot(0, false)) return false;

  // ROUNDS
  unsigned in_flight = 0;
  uint64_t longest = 0;
  for (unsigned round = 0; round < kRounds; ++round) {
    uint32_t trigger = round % 2 ? nest.second_gather : nest.first_gather;
    uint64_t mark = h.issues;
    if (!run_until_or_done(h, [&] { return h.issues > mark && h.last_issue_pc == trigger; }, 20000, "the trigger bundle")) {
      return false;
    }
    if (h.done_events) return h.fail("the loop nest ended after " + std::to_string(round) + " rounds");
    // a further cycle or two now and then, so the request meets the gather at other points
    h.run(h.rng() % 3);
    SwitchRecord record;
    if (!h.preempt(&record)) return false;
    if (record.request_cycle < gather_cycle + kGatherCycles) ++in_flight;
    longest = std::max(longest, record.cycles());
    h.note("round " + std::to_string(round) + ": stop after " + hex_text(record.last_pc) + ", request " +
           std::to_string(record.request_cycle - gather_cycle) + " cycles after the latest gather issued");
    if (!visit_other(h, 100 + h.rng() % 100)) return false;
  }
  h.issue_observer = nullptr;

  uint64_t dones = h.done_events;
  if (!h.run_until([&] { return h.done_events > dones || dones > 0; }, 100000, "the loop nest's done")) return false;
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the loop nest's last writes")) return false;
  if (!h.start_slot(1, false)) return false;
  if (!h.run_until([&] { return h.done_events == 2; }, 400000, "the background kernel's done")) return false;
  if (!h.finish_kernels(2)) return false;
  report_switches(h, "preempt_gather");
  std::printf("preempt_gather: %u of %u requests while a one-column gather was in flight, longest switch %llu cycles\n",
              in_flight, kRounds, static_cast<unsigned long long>(longest));
  if (in_flight < kRounds / 2) return h.fail("too few requests met a gather in flight");
  if (!compare_with(h, alone[0], kOut, 0x1000, "loop nest")) return false;
  return compare_with(h, alone[1], kOther, kBackgroundBytes, "background kernel");
}

RegisterTest register_preempt_gather("preempt_gather", preempt_gather);

}  // namespace

}  // namespace tb
