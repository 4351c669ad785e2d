#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kTable = 0x10000;      // gathered from, 4 KiB
constexpr uint32_t kIndices = 0x11000;    // one index vector
constexpr uint32_t kOut = 0x12000;        // one word a case
constexpr uint32_t kOverflowInputs = 0x7BFF7BFFu;   // largest finite fp16
constexpr uint32_t kTwoInputs = 0x40004000u;        // 2.0
constexpr uint32_t kOverflowFlags = 0x5;            // overflow and inexact
constexpr uint32_t kWrittenFp = 0x8;
constexpr uint32_t kNoBlock = 0x1;
constexpr uint32_t kWrittenJacc = 0x2;

enum class Status { fp, jacc };

// One case: the FP op or jacc.rd at bundle n, a vsync at n + hold (a nop in
// the control cases), then a write or a read of the status field at
// n + distance.
struct Case {
  bool vsync = false;
  unsigned hold = 1;
  unsigned distance = 2;
  bool write = true;
  uint32_t pc = 0;
  uint32_t expected = 0;
  std::string name;
};

// Lanes 64 apart put all 32 gathered elements in one column of one bank.
std::vector<uint32_t> one_column_indices() {
  std::vector<uint32_t> words;
  for (uint32_t j = 0; j < 16; ++j) words.push_back(128 * j | (128 * j + 64) << 16);
  return words;
}

std::vector<Case> hold_cases(Status status) {
  std::vector<Case> cases;
  for (bool vsync : {false, true}) {
    for (bool write : {true, false}) {
      for (unsigned hold = 1; hold <= 4; ++hold) {
        Case c;
        c.vsync = vsync;
        c.write = write;
        if (status == Status::jacc && hold > 3) continue;
        c.hold = status == Status::fp ? hold : 1;
        c.distance = hold + 1;

        // Flags land at n + 6, after the write and after the read.
        if (status == Status::fp) c.expected = write ? kWrittenFp | kOverflowFlags : 0;
        else c.expected = write ? kWrittenJacc | kNoBlock : 0;
        c.name = std::string(vsync ? "vsync" : "nop") + " at n+" + std::to_string(c.hold) + ", " +
                 (write ? "cfgi" : "rdcfg") + " at n+" + std::to_string(c.distance);
        cases.push_back(c);
      }
    }
  }
  return cases;
}

std::vector<uint32_t> build_hold(Status status, std::vector<Case>& cases) {
  unsigned group = status == Status::fp ? 0 : 8;
  uint32_t written = status == Status::fp ? kWrittenFp : kWrittenJacc;
  Program p;

  // SET-UP
  p.bundle().s0(lui(r1, kTable)).s1(lui(r2, kIndices)).end();
  p.bundle().s0(lui(r3, kOverflowInputs)).s1(lui(r4, kTwoInputs)).end();
  p.bundle().s0(lui(r10, kOut)).ls(vld(v21, r2, 0)).alu(vbcast(v1, r3)).end();
  p.alu(vbcast(v2, r4)).end();
  pad(p, 5);

  // CASES
  for (Case& c : cases) {
    p.s0(cfgi(group, 1, 0)).end();
    p.ls(vgather(v20, r1, v21)).end();
    c.pc = status == Status::fp ? p.fma(fmul_h(v10, v1, v2)).end() : p.alu(jacc_rd(v11, 0)).end();
    pad(p, c.hold - 1);
    if (c.vsync) p.ls(vsync()).end();
    else pad(p, 1);
    pad(p, c.distance - c.hold - 1);
    if (c.write) {
      p.s0(cfgi(group, 1, written)).end();
      pad(p, 7);
      p.s0(rdcfg(r5, group, 1)).end();
    } else {
      p.s0(rdcfg(r5, group, 1)).end();
      pad(p, 7);
    }
    p.bundle().s0(addi(r10, r10, 4)).ls(sw(r5, r10, 0)).end();
  }
  p.ls(vsync()).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// Values worked out from the rules, beside the model's compare.
bool check_stored(Harness& h, const std::vector<Case>& cases, const char* test) {
  bool ok = true;
  for (size_t k = 0; k < cases.size(); ++k) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + kOut + 4 * static_cast<uint32_t>(k), seen)) return false;
    if (seen != cases[k].expected) {
      std::printf("%s: case at pc %s (%s): expected %s, seen %s\n", test, hex_text(cases[k].pc).c_str(),
                  cases[k].name.c_str(), hex_text(cases[k].expected).c_str(), hex_text(seen).c_str());
      ok = false;
    }
  }
  return ok || h.fail("status differs from the value worked out from the rules");
}

void list_cases(const std::vector<Case>& cases, const char* test) {
  for (const Case& c : cases)
    std::printf("%s: case at pc %s: %s, expected %s\n", test, hex_text(c.pc).c_str(), c.name.c_str(),
                hex_text(c.expected).c_str());
}

bool run_hold(Harness& h, Status status, const char* test) {
  std::vector<Case> cases = hold_cases(status);
  std::vector<uint32_t> program = build_hold(status, cases);
  if (!dma_fill_vm(h, kTable, 4096) || !dma_fill_vm(h, kOut, 4 * static_cast<uint32_t>(cases.size()))) return false;
  if (!h.write_vm(kIndices, one_column_indices())) return false;
  if (!h.load_program(0, 0, program)) return false;
  if (!check_program(h, 4000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  bool ok = h.wait_irq(40000) && h.finish_kernel() && h.compare_vm(kOut, 4 * static_cast<uint32_t>(cases.size())) &&
            check_stored(h, cases, test);
  if (!ok) {
    list_cases(cases, test);
    return false;
  }
  std::printf("%s: %zu cases, each status as worked out and as the model gives it\n", test, cases.size());
  return true;
}

// A hold of the vsync behind a one-column gather, with the flags of an
// overflowing fmul.h and a write or read of the FP status after it.
bool fp_status_hold(Harness& h) { return run_hold(h, Status::fp, "fp_status_hold"); }

// The same for the no-block bit of a jacc.rd that finds no block.
bool jacc_status_hold(Harness& h) { return run_hold(h, Status::jacc, "jacc_status_hold"); }

// PREEMPTION
// Slot 0 writes the FP status three bundles after an overflowing fmul.h
// and stores the status read later. Slot 1 is one done.
struct PreemptProgram {
  std::vector<uint32_t> words;
  std::vector<uint32_t> pcs;     // program order
  uint32_t trigger = 0;          // four bundles before the fmul.h
  size_t fmul = 0;               // index of the fmul.h in pcs
};

PreemptProgram build_preempt() {
  PreemptProgram out;
  Program p;
  auto add = [&](uint32_t pc) { out.pcs.push_back(pc); };
  add(p.bundle().s0(lui(r3, kOverflowInputs)).s1(lui(r4, kTwoInputs)).end());
  add(p.bundle().s0(lui(r10, kOut)).alu(vbcast(v1, r3)).end());
  add(p.alu(vbcast(v2, r4)).end());
  out.trigger = p.s0(cfgi(0, 1, 0)).end();
  add(out.trigger);
  for (unsigned k = 0; k < 3; ++k) add(p.s0(nop()).end());
  out.fmul = out.pcs.size();
  add(p.fma(fmul_h(v10, v1, v2)).end());
  add(p.s0(nop()).end());
  add(p.s0(nop()).end());
  add(p.s0(cfgi(0, 1, kWrittenFp)).end());
  for (unsigned k = 0; k < 8; ++k) add(p.s0(nop()).end());
  add(p.s0(rdcfg(r5, 0, 1)).end());
  add(p.ls(sw(r5, r10, 0)).end());
  add(p.s0(done()).end());
  p.finish();
  out.words = p.words();
  return out;
}

std::vector<uint32_t> build_done() {
  Program p;
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool check_preempt_result(Harness& h, const std::string& what) {
  uint32_t seen = 0;
  if (!h.read32(kVmBase + kOut, seen)) return false;
  uint32_t expected = kWrittenFp | kOverflowFlags;
  if (seen != expected) {
    return h.fail(what + ": stored FP status " + hex_text(seen) + ", expected " + hex_text(expected));
  }
  return h.compare_vm(kOut, 4);
}

// PREEMPT is written at each cycle offset from the issue of the bundle
// that clears the status, so issue stops after each bundle around the
// fmul.h in turn. Slot 0 then resumes by START once slot 1 has ended.
bool fp_status_preempt(Harness& h) {
  eager_host(h);
  h.image_quiet_slot = 0;
  PreemptProgram program = build_preempt();
  if (!dma_fill_vm(h, kOut, 64)) return false;
  if (!load_slot(h, {0, 0, program.words, {}, {}}) || !load_slot(h, {1, 0, build_done(), {}, {}})) return false;
  if (!check_program(h, 200, 0, 0)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  // WITHOUT PREEMPTION
  unsigned dones = 0;
  if (!h.start_slot(0, true)) return false;
  if (!h.run_until([&] { return h.done_events == dones + 1; }, 5000, "done without preemption")) return false;
  ++dones;
  if (!h.run_until([&] { return h.lockstep().settled(); }, 5000, "the last writes")) return false;
  if (!check_preempt_result(h, "run without preemption")) return false;

  // ONE STOP A RUN
  std::vector<unsigned> stops;
  for (unsigned offset = 0; offset <= 14; ++offset) {
    if (!h.write_vm(kOut, {0})) return false;
    uint64_t mark = h.issues;
    if (!h.start_slot(0, true)) return false;
    if (!run_until_or_done(h, [&] { return h.issues > mark && h.last_issue_pc == program.trigger; }, 5000,
                           "the status clear")) {
      return false;
    }
    h.run(offset);
    SwitchRecord record;
    SwitchOptions options;
    options.may_meet_done = true;
    if (!h.preempt(&record, options)) return false;
    if (record.refused) {
      dones += 1;
      continue;
    }
    unsigned stop = 0;
    while (stop < program.pcs.size() && program.pcs[stop] != record.last_pc) ++stop;
    std::string what = "stop after bundle n" + (stop >= program.fmul ? "+" + std::to_string(stop - program.fmul)
                                                                    : "-" + std::to_string(program.fmul - stop)) +
                       " (PREEMPT " + std::to_string(offset) + " cycles after the status clear)";
    h.note(what);
    bool ok = h.run_until([&] { return h.done_events == dones + 1; }, 5000, "slot 1's done") &&
              h.run_until([&] { return h.lockstep().settled(); }, 5000, "slot 1's last writes") &&
              h.start_slot(0, false) &&
              h.run_until([&] { return h.done_events == dones + 2; }, 5000, "slot 0's done after the resume") &&
              h.run_until([&] { return h.lockstep().settled(); }, 5000, "slot 0's last writes") &&
              check_preempt_result(h, what);
    if (!ok) {
      std::printf("fp_status_preempt: failed at the %s\n", what.c_str());
      return false;
    }
    dones += 2;
    stops.push_back(stop);
  }
  if (!h.finish_kernels(dones)) return false;

  // Stops after n, n+1 and n+2 leave the fmul.h's write point after the resume.
  std::string missing;
  for (size_t stop = program.fmul; stop <= program.fmul + 2; ++stop)
    if (std::find(stops.begin(), stops.end(), stop) == stops.end()) missing += " n+" + std::to_string(stop - program.fmul);
  if (!missing.empty()) return h.fail("no stop after bundle" + missing);
  std::printf("fp_status_preempt: %zu stops, each with the stored status as without preemption\n", stops.size());
  return true;
}

RegisterTest register_fp_status_hold("fp_status_hold", fp_status_hold);
RegisterTest register_jacc_status_hold("jacc_status_hold", jacc_status_hold);
RegisterTest register_fp_status_preempt("fp_status_preempt", fp_status_preempt);

}  // namespace

}  // namespace tb
