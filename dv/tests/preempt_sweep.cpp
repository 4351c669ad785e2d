#include <cstdio>
#include <set>
#include <tuple>

#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kInput = 0x10000;      // stream 0, 64 rows of 64 bytes, read again each outer pass
constexpr uint32_t kTable = 0x12000;      // gathered from, 4 KiB
constexpr uint32_t kInit = 0x13000;       // index vector and starting registers
constexpr uint32_t kOut = 0x14000;        // stream 1 stores and final registers, 8 KiB
constexpr uint32_t kOther = 0x20000;      // the background kernel's region
constexpr unsigned kOuter = 14;
constexpr unsigned kInner = 16;
constexpr unsigned kBody = 8;
constexpr unsigned kAttempts = 96;

struct Sweep {
  std::vector<uint32_t> words;
  std::vector<uint32_t> body;             // innermost body, in order
};

// Inner body of eight bundles: a stream load, a gather whose result the next
// pass multiplies, an accumulating FMA, a segmented sum over the FMA
// results, ALU work and a stream store. Every loop-carried read is at least
// its latency after the write.
Sweep build_sweep() {
  Sweep sweep;
  Program p;
  Label outer_last, inner_last;

  // SET-UP
  p.s0(cfgi(0, 0, 2)).end();
  p.bundle().s0(lui(r1, kTable)).s1(lui(r3, kInit)).end();
  p.s0(lui(r9, 0x80808080u)).end();
  for (auto [group, field, value] : {std::tuple<unsigned, unsigned, uint32_t>{1, 0, 0}, {1, 1, kInput}, {1, 2, 64},
                                     {1, 3, 64}, {2, 0, 0}, {2, 1, kOut}, {2, 2, 96}, {2, 3, 64}}) {
    p.s0(cfgi(group, field, value)).end();
  }
  p.ls(vld_ext(v20, r3, 0)).end();
  unsigned offset = 64;
  for (V v : {v1, v2, v6, v8, v9, v11, v12, v13}) {
    p.ls(vld_ext(v, r3, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  p.alu(pfroms(p1, r9)).end();
  p.alu(vsegclr()).end();
  p.bundle().s0(addi(r5, r0, 0)).s1(addi(r6, r0, 0)).end();
  p.s0(addi(r7, r0, 0)).end();
  p.ls(vld_s(v5, 0)).end();
  pad(p, 6);

  // LOOP NEST
  p.s0(loopi(1, kOuter, outer_last)).end();
  p.s0(loopi(0, kInner, inner_last)).end();
  sweep.body.push_back(p.fma(fmul_h(v8, v6, v2)).end());
  sweep.body.push_back(p.bundle().s0(addi(r5, r5, 1)).ls(vgather(v6, r1, v20)).end());
  sweep.body.push_back(p.s0(add(r6, r6, r5)).end());
  sweep.body.push_back(p.alu(vsegsum(v12, v9, p1, 2)).end());
  sweep.body.push_back(p.bundle().fma(fma_h(v9, v5, v1)).alu(vfmax(v13, v13, v5)).end());
  sweep.body.push_back(p.ls(vst_s(v11, 1)).end());
  sweep.body.push_back(p.alu(vadd(v11, v8, v11)).end());
  p.bind(inner_last);
  sweep.body.push_back(p.bundle().s0(xori(r8, r6, 5)).ls(vld_s(v5, 0)).end());
  // Eight bundles from the last inner pass to the next keep the ALU landings
  // of the segmented sum clear of the vadd.
  pad(p, 6);
  p.bind(outer_last);
  p.s0(addi(r7, r7, 1)).end();

  // RESULTS
  pad(p, 16);
  p.s0(lui(r2, kOut + 0x1800)).end();
  offset = 0;
  for (V v : {v6, v8, v9, v11, v12, v13}) {
    p.ls(vst_ext(v, r2, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  p.ls(sw(r5, r2, 0x200)).end();
  p.ls(sw(r6, r2, 0x204)).end();
  p.ls(sw(r7, r2, 0x208)).end();
  p.ls(sw(r8, r2, 0x20C)).end();
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  sweep.words = p.words();
  return sweep;
}

// Index vector over the 2,048 halfwords of the table, then starting
// registers of finite fp16 values.
bool fill_inputs(Harness& h) {
  if (!dma_fill_vm(h, kInput, 0x1000) || !dma_fill_vm(h, kTable, 0x1000)) return false;
  std::vector<uint32_t> words;
  for (unsigned k = 0; k < 16; ++k) words.push_back(static_cast<uint32_t>(h.rng() % 2048 | (h.rng() % 2048) << 16));
  for (unsigned k = 0; k < 8 * 16; ++k) words.push_back(finite_half_pair(h));
  if (!h.write_vm(kInit, words)) return false;
  return dma_fill_vm(h, kOut, 0x2000) && dma_fill_vm(h, kOther, kBackgroundBytes);
}

// Preempts the loop nest at every bundle of its innermost body in turn. A
// request goes out when a bundle some way before the wanted stop has issued,
// and the distance is stepped from one attempt to the next, because gather
// waits make the stop's lag vary. Each time the
// background kernel runs a while and is preempted in turn, so the loop nest
// resumes from its image.
bool preempt_sweep(Harness& h) {
  h.host.configure({0, 100});
  // a read-back in flight would hold up the PREEMPT write and move the stop
  h.image_quiet_slot = 0;
  Sweep sweep = build_sweep();
  std::vector<uint32_t> other = background_kernel(kOther, 200, 30);
  if (!fill_inputs(h)) return false;
  if (!load_slot(h, {0, 0, sweep.words, {}, {}}) || !load_slot(h, {1, 0, other, {}, {}})) return false;
  if (!check_program(h, 20000, 0, 0) || !check_program(h, 20000, 1, 0)) return false;
  pds::Model alone[2] = {h.model(), h.model()};
  if (!uninterrupted_run(h, alone[0], 0, 20000) || !uninterrupted_run(h, alone[1], 1, 200000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_slot(0, false)) return false;

  // SWEEP
  std::set<unsigned> stops;
  for (unsigned attempt = 0; attempt < kAttempts && stops.size() < kBody; ++attempt) {
    unsigned wanted = 0;
    while (stops.count(wanted)) ++wanted;
    uint32_t trigger = sweep.body[(wanted + kBody - attempt % kBody) % kBody];
    uint64_t mark = h.issues;
    if (!run_until_or_done(h, [&] { return h.issues > mark && h.last_issue_pc == trigger; }, 20000, "the trigger bundle")) {
      return false;
    }
    if (h.done_events) break;
    h.run(h.rng() % 4);
    SwitchRecord record;
    if (!h.preempt(&record)) return false;
    for (unsigned k = 0; k < kBody; ++k)
      if (sweep.body[k] == record.last_pc) stops.insert(k);
    h.note("stop after pc " + hex_text(record.last_pc) + ", " + std::to_string(stops.size()) + " body positions so far");
    if (!visit_other(h, 150 + h.rng() % 200)) return false;
  }

  // END OF BOTH KERNELS
  uint64_t dones = h.done_events;
  if (!h.run_until([&] { return h.done_events > dones || dones > 0; }, 100000, "the loop nest's done")) return false;
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the loop nest's last writes")) return false;
  if (!h.start_slot(1, false)) return false;
  if (!h.run_until([&] { return h.done_events == 2; }, 400000, "the background kernel's done")) return false;
  if (!h.finish_kernels(2)) return false;
  report_switches(h, "preempt_sweep");

  std::string missing;
  for (unsigned k = 0; k < kBody; ++k)
    if (!stops.count(k)) missing += " " + std::to_string(k);
  if (!missing.empty()) return h.fail("no stop after innermost body bundles" + missing);
  std::printf("preempt_sweep: a stop after each of the %u innermost body bundles\n", kBody);
  if (!compare_with(h, alone[0], kOut, 0x2000, "loop nest")) return false;
  return compare_with(h, alone[1], kOther, kBackgroundBytes, "background kernel");
}

RegisterTest register_preempt_sweep("preempt_sweep", preempt_sweep);

}  // namespace

}  // namespace tb
