#include <map>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kVmData = 0x8000;
constexpr uint32_t kVmStore = 0xA000;
constexpr unsigned kSchedOps = 4;     // window places, from the specification
constexpr unsigned kQueueOps = 8;     // ops issued and not retired
constexpr unsigned kRounds = 3;
constexpr unsigned kSlowCycles = 32;  // bank cycles of a stride-128 op

struct Layout {
  uint32_t fast[kRounds][kSchedOps] = {};     // stride 2, scheduler empty before
  uint32_t slow[kRounds][2 * kSchedOps] = {}; // stride 128, one bank
  uint32_t queue[kQueueOps + 1] = {};         // one slow op, then fast ones
  uint32_t halt_marker = 0;
};

std::vector<uint32_t> build(Layout& at) {
  Program p;

  // PROLOGUE
  p.bundle().s0(lui(r1, kVmData)).s1(addi(r2, r0, 2)).end();
  p.bundle().s0(lui(r3, 128)).s1(addi(r4, r0, 4)).end();
  p.bundle().s0(lui(r6, kVmStore)).s1(addi(r5, r0, 0)).end();
  p.ls(vld(v1, r1, 0)).end();
  p.ls(vld(v2, r1, 32)).end();
  pad(p, 4);

  for (unsigned round = 0; round < kRounds; ++round) {
    // FOUR FREE ENTRIES
    p.ls(vsync()).end();
    for (unsigned k = 0; k < kSchedOps; ++k) at.fast[round][k] = p.ls(vlds(V{uint8_t(8 + k)}, r1, r2)).end();

    // A FIFTH OP WITH FOUR IN FLIGHT
    p.ls(vsync()).end();
    for (unsigned k = 0; k < 2 * kSchedOps; ++k) {
      Bundle b = p.bundle();
      if (k == 0) b.s0(addi(r5, r5, 1));
      at.slow[round][k] = b.ls(vlds(V{uint8_t(12 + k)}, k % 2 ? r6 : r1, r3)).end();
    }

    // STORE BEHIND SLOW OPS, VSYNC, THEN LOADS OF THE STORED BYTES
    p.ls(vlds(v20, r1, r3)).end();
    p.ls(vsts(v1, r6, r4)).end();
    p.ls(vsync()).end();
    p.ls(vld(v21, r6, 0)).end();
    p.ls(vld(v22, r6, 32)).end();
    p.alu(vadd(v23, v1, v2)).end();
    pad(p, 4);
    p.alu(vxor(v24, v21, v22)).end();
  }

  // A NINTH OP WITH EIGHT NOT RETIRED
  // The fast ops behind the slow one finish their accesses and wait for it
  // to retire, so the queue fills while the window has room.
  // The fast ops start 64 bytes on, clear of the slow op's column.
  p.bundle().s0(addi(r7, r1, 64)).ls(vsync()).end();
  at.queue[0] = p.ls(vlds(v30, r1, r3)).end();
  for (unsigned k = 1; k <= kQueueOps; ++k) at.queue[k] = p.ls(vlds(V{uint8_t(7 + k)}, r7, r2)).end();

  // HALT WITH OPS IN FLIGHT
  p.ls(vsync()).end();
  for (unsigned k = 0; k < kSchedOps; ++k) p.ls(vlds(V{uint8_t(25 + k)}, r1, r3)).end();
  at.halt_marker = p.ls(vsts(v2, r6, r3)).end();
  pad(p, 30);
  p.ls(vsync()).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool wait_halted(Harness& h, const std::string& where, uint64_t limit) {
  uint32_t status = 0;
  if (!wait_status(h, kStatusHalted, kStatusHalted, limit, status)) return h.fail(where + ": never halted");
  return true;
}

bool sched_credit(Harness& h) {
  Layout at;
  std::vector<uint32_t> program = build(at);
  if (!fill_vm(h, kVmData, 4096) || !fill_vm(h, kVmStore, 4096)) return false;
  if (!h.load_program(0, 0, program)) return false;
  if (!check_program(h, 20000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  std::map<uint32_t, uint64_t> issued_at;
  h.issue_observer = [&](unsigned pc) { issued_at[pc] = h.cycle(); };
  if (!h.start_kernel(0, 0)) return false;

  // HALT
  // Four stride-128 ops need 32 bank cycles each, so they are still in the
  // scheduler when the request arrives. Halted means drained, so their
  // results and the scatter's bytes must already match the model.
  if (!h.run_until([&] { return issued_at.count(at.halt_marker) != 0; }, 100000, "the halt marker")) return false;
  if (!h.write32(kRegDbgCtrl, kDbgHalt)) return false;
  uint64_t requested = h.cycle();
  if (requested - issued_at[at.halt_marker] > 4 * 32) return h.fail("halt request arrived after the ops had drained");
  if (!wait_halted(h, "halt with scheduler ops in flight", 5000)) return false;
  if (!compare_debug_window(h, {1, 3, 6}, {}, {25, 26, 27, 28}, "halted with scheduler ops in flight")) return false;
  if (!h.compare_vm(kVmStore, 4096)) return false;
  if (!h.write32(kRegDbgCtrl, kDbgResume)) return false;
  if (!h.wait_irq(100000)) return false;
  h.issue_observer = nullptr;
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq & kIrqFault) return h.fail("legal program faulted, cause " + std::to_string(h.last_fault_cause));
  if (!h.finish_kernel()) return false;
  if (!h.compare_vm(kVmStore, 4096)) return false;

  // ISSUE CYCLES
  for (unsigned round = 0; round < kRounds; ++round) {
    std::string where = "round " + std::to_string(round);
    for (unsigned k = 1; k < kSchedOps; ++k) {
      uint64_t gap = issued_at[at.fast[round][k]] - issued_at[at.fast[round][k - 1]];
      if (gap != 1) return h.fail(where + ": fast op " + std::to_string(k) + " issued " + std::to_string(gap) + " cycles after the one before");
      gap = issued_at[at.slow[round][k]] - issued_at[at.slow[round][k - 1]];
      if (gap != 1) return h.fail(where + ": slow op " + std::to_string(k) + " issued " + std::to_string(gap) + " cycles after the one before");
    }
    uint64_t fifth = issued_at[at.slow[round][kSchedOps]] - issued_at[at.slow[round][kSchedOps - 1]];
    if (fifth < 2) return h.fail(where + ": a fifth scheduler op issued with four in flight");
    h.note(where + ": four scheduler ops on consecutive cycles twice, the fifth slow op " + std::to_string(fifth) +
           " cycles after the fourth");
  }
  uint64_t eighth = issued_at[at.queue[kQueueOps - 1]] - issued_at[at.queue[0]];
  uint64_t ninth = issued_at[at.queue[kQueueOps]] - issued_at[at.queue[0]];
  if (eighth >= kSlowCycles) return h.fail("eighth op issued " + std::to_string(eighth) + " cycles after the slow op");
  if (ninth < kSlowCycles) return h.fail("ninth op issued " + std::to_string(ninth) + " cycles after the slow op, before it could retire");
  h.note("queue: eighth op " + std::to_string(eighth) + " and ninth op " + std::to_string(ninth) +
         " cycles after the slow op");
  return true;
}

RegisterTest register_sched_credit("sched_credit", sched_credit);

}  // namespace

}  // namespace tb
