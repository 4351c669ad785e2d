#include <algorithm>
#include <cstdio>

#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kTable = 0x10000;       // 16 KiB gathered from, 128 rows
constexpr uint32_t kInit = 0x14000;        // index vectors and data
constexpr uint32_t kScatter = 0x18000;     // scatter targets, rows 0 and 1
constexpr uint32_t kOut = 0x19000;
constexpr uint32_t kOther = 0x20000;
constexpr unsigned kRounds = 8;
constexpr unsigned kColumnElements = 32;   // one-column gather: 32 rows of one column
constexpr unsigned kVectorPortLs = 0;

// INDEX VECTORS
// Slow vectors put their 32 lanes on distinct rows of one bank column, so
// each needs at least 32 cycles of that column. Fast vectors use 32
// distinct columns other than that one, so nothing older holds them up.
uint32_t pack(const std::vector<uint32_t>& lanes, unsigned word) { return lanes[2 * word] | lanes[2 * word + 1] << 16; }

std::vector<uint32_t> slow_lanes(Harness& h, unsigned column, unsigned first_row) {
  std::vector<uint32_t> rows(kColumnElements);
  for (unsigned i = 0; i < kColumnElements; ++i) rows[i] = first_row + i;
  std::shuffle(rows.begin(), rows.end(), h.rng);
  std::vector<uint32_t> lanes;
  for (uint32_t row : rows) lanes.push_back(64 * row + column);
  return lanes;
}

std::vector<uint32_t> fast_lanes(unsigned column, unsigned row) {
  std::vector<uint32_t> lanes;
  for (unsigned i = 0; i < 32; ++i) lanes.push_back(64 * row + (column + 1 + i) % 64);
  return lanes;
}

bool write_vectors(Harness& h, const std::vector<std::vector<uint32_t>>& vectors, unsigned data_vectors,
                   uint32_t address = kInit) {
  std::vector<uint32_t> words;
  for (const auto& lanes : vectors)
    for (unsigned k = 0; k < 16; ++k) words.push_back(pack(lanes, k));
  for (unsigned k = 0; k < 16 * data_vectors; ++k) words.push_back(finite_half_pair(h));
  return h.write_vm(address, words);
}

// PREEMPTION WITH OPS IN BOTH PHASES
// Each round issues a one-column gather, two scatters and a gather on other
// columns, then three more one-column gathers on the same column, and
// waits with vsync. The scatters and the fast gather finish their accesses
// at once and wait to retire behind the first gather, while the four
// one-column gathers still have elements left.
struct PhaseKernel {
  std::vector<uint32_t> words;
  uint32_t first = 0;                      // the first one-column gather
  uint32_t last = 0;                       // the last scheduler op of a round
};

PhaseKernel build_phase_kernel() {
  PhaseKernel kernel;
  Program p;
  Label last;
  p.bundle().s0(lui(r1, kTable)).s1(lui(r4, kInit)).end();
  p.bundle().s0(lui(r2, kScatter)).s1(lui(r3, kOut)).end();
  unsigned offset = 0;
  for (V v : {v20, v21, v22, v23, v24, v25, v26, v5, v6, v12}) {
    p.ls(vld_ext(v, r4, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  pad(p, 5);

  p.s0(loopi(0, kRounds, last)).end();
  kernel.first = p.ls(vgather(v1, r1, v20)).end();
  p.ls(vscatter(v5, r2, v24)).end();
  p.ls(vscatter(v6, r2, v25)).end();
  p.ls(vgather(v2, r1, v26)).end();
  p.ls(vgather(v3, r1, v21)).end();
  p.ls(vgather(v4, r1, v22)).end();
  kernel.last = p.ls(vgather(v7, r1, v23)).end();
  p.ls(vsync()).end();
  p.bundle().fma(fadd_h(v11, v4, v12)).alu(vadd(v10, v1, v3)).end();
  p.alu(vxor(v13, v7, v2)).end();
  p.alu(vadd(v5, v5, v2)).end();
  p.alu(vxor(v6, v6, v1)).end();
  p.ls(vst_ext(v10, r3, 0)).end();
  p.ls(vst_ext(v13, r3, 64)).end();
  p.ls(vst_ext(v11, r3, 128)).end();
  p.bind(last);
  p.s0(addi(r3, r3, 192)).end();

  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
  return kernel;
}

bool preempt_sched_phases(Harness& h) {
  h.host.configure({0, 100});
  const unsigned column = static_cast<unsigned>(h.rng() % 64);
  if (!dma_fill_vm(h, kTable, 0x4000) || !dma_fill_vm(h, kScatter, 0x100) || !dma_fill_vm(h, kOut, 192 * kRounds) ||
      !dma_fill_vm(h, kOther, kBackgroundBytes)) {
    return false;
  }
  std::vector<std::vector<uint32_t>> vectors;
  for (unsigned k = 0; k < 4; ++k) vectors.push_back(slow_lanes(h, column, 32 * k));
  vectors.push_back(fast_lanes(column, 0));
  vectors.push_back(fast_lanes(column, 1));
  vectors.push_back(fast_lanes(column, 100));
  if (!write_vectors(h, vectors, 3)) return false;

  PhaseKernel kernel = build_phase_kernel();
  std::vector<uint32_t> other = background_kernel(kOther, 40, 30);
  if (!load_slot(h, {0, 0, kernel.words, {}, {}}) || !load_slot(h, {1, 0, other, {}, {}})) return false;
  if (!check_program(h, 20000, 0, 0) || !check_program(h, 20000, 1, 0)) return false;
  pds::Model alone[2] = {h.model(), h.model()};
  if (!uninterrupted_run(h, alone[0], 0, 20000) || !uninterrupted_run(h, alone[1], 1, 200000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  // OBSERVERS
  // Issue cycles of the round's first and last scheduler op, the cycle of
  // each gather's write (its retirement) and of the latest scatter store.
  uint64_t first_issue = 0, last_issue = 0, first_retire = 0, latest_retire = 0, latest_scatter = 0;
  unsigned scatter_stores = 0;
  h.issue_observer = [&](unsigned pc) {
    if (h.active_slot() != 0) return;
    if (pc == kernel.first) {
      first_issue = h.cycle();
      first_retire = latest_retire = latest_scatter = 0;
      scatter_stores = 0;
    }
    if (pc == kernel.last) last_issue = h.cycle();
  };
  h.vreg_observer = [&](unsigned port, unsigned index) {
    if (port != kVectorPortLs || !first_issue || h.active_slot() != 0) return;
    if (index == 1 && !first_retire) first_retire = h.cycle();
    if (index == 1 || index == 3 || index == 4 || index == 7) latest_retire = h.cycle();
  };
  h.store_observer = [&](uint32_t address, const pds::VReg&, uint64_t) {
    if (h.active_slot() == 0 && address >= kScatter && address < kScatter + 0x100) {
      ++scatter_stores;
      latest_scatter = h.cycle();
    }
  };
  if (!h.start_slot(0, false)) return false;

  // ROUNDS
  // Every other round is preempted as soon as its last scheduler op issues,
  // while vsync holds issue.
  unsigned both_phases = 0, preempted = 0;
  for (unsigned round = 0; round < kRounds; ++round) {
    uint64_t mark = h.issues;
    if (!run_until_or_done(h, [&] { return h.issues > mark && h.last_issue_pc == kernel.last; }, 20000, "the round's last gather")) {
      return false;
    }
    if (h.done_events) return h.fail("the kernel ended after " + std::to_string(round) + " rounds");
    if (round % 2 == 0) continue;
    ++preempted;
    SwitchRecord record;
    if (!h.preempt(&record)) return false;

    // At the stop all seven ops have issued. The column serves one element a
    // cycle, so at most one one-column gather in 32 cycles can have finished.
    bool all_issued = first_retire > last_issue;
    unsigned finished_slow = static_cast<unsigned>((last_issue - first_issue) / kColumnElements);
    unsigned slow_left = finished_slow < 4 ? 4 - finished_slow : 0;
    bool scatters_done = scatter_stores == 64 && latest_scatter < first_retire;
    std::printf("preempt_sched_phases: round %u, ops issued over %llu cycles, first gather retired %lld cycles after the last "
                "issue, at least %u one-column gathers with elements left, scatters %s (%u column stores), switch %llu cycles\n",
                round, static_cast<unsigned long long>(last_issue - first_issue),
                static_cast<long long>(first_retire) - static_cast<long long>(last_issue), slow_left,
                scatters_done ? "done before it" : "not done before it", scatter_stores,
                static_cast<unsigned long long>(record.cycles()));
    if (record.last_pc != kernel.last) return h.fail("the stop came after pc " + hex_text(record.last_pc) + ", not after the last gather");
    if (all_issued && slow_left >= 2 && scatters_done) ++both_phases;
    if (!visit_other(h, 150 + h.rng() % 100)) return false;
  }
  h.issue_observer = nullptr;
  h.vreg_observer = nullptr;
  h.store_observer = nullptr;

  // RESULTS
  uint64_t dones = h.done_events;
  if (!h.run_until([&] { return h.done_events > dones || dones > 0; }, 100000, "the kernel's done")) return false;
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the kernel's last writes")) return false;
  if (!h.start_slot(1, false)) return false;
  if (!h.run_until([&] { return h.done_events == 2; }, 400000, "the background kernel's done")) return false;
  if (!h.finish_kernels(2)) return false;
  report_switches(h, "preempt_sched_phases");
  if (!compare_with(h, alone[0], kOut, 192 * kRounds, "phase kernel results")) return false;
  if (!compare_with(h, alone[0], kScatter, 0x100, "phase kernel scatters")) return false;
  if (!compare_with(h, alone[1], kOther, kBackgroundBytes, "background kernel")) return false;
  std::printf("preempt_sched_phases: %u of %u preemptions with seven ops accepted, two or more with elements left and the "
              "scatters waiting to retire\n", both_phases, preempted);
  if (both_phases != preempted) {
    return h.fail("only " + std::to_string(both_phases) + " of " + std::to_string(preempted) +
                  " preemptions met ops in both scheduler phases");
  }
  return true;
}

// GATHER WAITING TO RETIRE, READ BY THE NEXT BUNDLE
// A one-column gather is followed by a gather (or strided load) on other
// columns, which finishes its accesses at once and then waits behind the
// first to retire. The next bundle reads or writes its destination in each
// slot in turn and must wait for it.
struct RetireKernel {
  std::vector<uint32_t> words;
  std::vector<uint32_t> slow;              // the one-column gather of each case
  std::vector<uint32_t> readers;           // the bundle after the fast op
};

RetireKernel build_retire_kernel(unsigned column) {
  RetireKernel kernel;
  Program p;
  p.bundle().s0(lui(r1, kTable)).s1(lui(r4, kInit)).end();
  p.bundle().s0(lui(r3, kOut)).s1(addi(r5, r0, 2)).end();
  p.s0(lui(r7, kTable + 100 * 128 + 2 * (column + 1))).end();
  unsigned offset = 0;
  for (V v : {v20, v21, v26, v12}) {
    p.ls(vld_ext(v, r4, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  pad(p, 5);

  auto slow = [&](unsigned k) {
    kernel.slow.push_back(p.ls(vgather(v1, r1, k % 2 ? v21 : v20)).end());
  };
  auto fast = [&] { p.ls(vgather(v2, r1, v26)).end(); };
  auto finish = [&](uint32_t at) {
    p.ls(vsync()).end();
    p.ls(vst_ext(v2, r3, static_cast<int32_t>(at))).end();
    p.ls(vst_ext(v1, r3, static_cast<int32_t>(at + 64))).end();
  };

  // one reader in each slot
  slow(0);
  fast();
  kernel.readers.push_back(p.alu(vadd(v8, v2, v12)).end());
  finish(0);
  slow(1);
  fast();
  kernel.readers.push_back(p.fma(fadd_h(v9, v2, v12)).end());
  finish(128);
  slow(2);
  fast();
  kernel.readers.push_back(p.ls(vst_ext(v2, r3, 0x400)).end());
  finish(256);
  slow(3);
  fast();
  kernel.readers.push_back(p.alu(vext(r6, v2, 7)).end());
  finish(384);

  // write after write, and a strided load on other columns
  slow(4);
  fast();
  kernel.readers.push_back(p.alu(vmov(v2, v12)).end());
  finish(512);
  slow(5);
  p.ls(vlds(v2, r7, r5)).end();
  kernel.readers.push_back(p.bundle().fma(fmul_h(v11, v2, v12)).alu(vxor(v10, v2, v12)).end());
  finish(640);

  pad(p, 6);
  p.ls(vst_ext(v8, r3, 0x440)).end();
  p.ls(vst_ext(v9, r3, 0x480)).end();
  p.ls(vst_ext(v10, r3, 0x4C0)).end();
  p.ls(vst_ext(v11, r3, 0x500)).end();
  p.ls(sw(r6, r3, 0x540)).end();
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
  return kernel;
}

bool gather_retire_interlock(Harness& h) {
  h.host.configure({0, 100});
  const unsigned column = static_cast<unsigned>(h.rng() % 64);
  if (!dma_fill_vm(h, kTable, 0x4000) || !dma_fill_vm(h, kOut, 0x600)) return false;
  if (!write_vectors(h, {slow_lanes(h, column, 0), slow_lanes(h, column, 40), fast_lanes(column, 100)}, 1)) return false;
  RetireKernel kernel = build_retire_kernel(column);
  if (!h.load_program(0, 0, kernel.words)) return false;
  if (!check_program(h, 20000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  h.issue_trace.clear();
  h.trace_issues = true;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(40000)) return false;
  if (!h.finish_kernel()) return false;
  h.trace_issues = false;
  if (!h.compare_vm(kOut, 0x600)) return false;

  // TIMING
  // The fast op retires after the one-column gather, which needs 32 cycles
  // of its column, so a reader that issues sooner did not wait.
  for (size_t k = 0; k < kernel.readers.size(); ++k) {
    uint64_t slow_at = 0, reader_at = 0;
    for (const IssueEvent& issue : h.issue_trace) {
      if (issue.pc == kernel.slow[k]) slow_at = issue.cycle;
      if (issue.pc == kernel.readers[k]) reader_at = issue.cycle;
    }
    if (!slow_at || !reader_at) return h.fail("case " + std::to_string(k) + ": no issue seen");
    std::printf("gather_retire_interlock: case %zu, reader issued %llu cycles after the one-column gather\n", k,
                static_cast<unsigned long long>(reader_at - slow_at));
    if (reader_at - slow_at < kColumnElements) {
      return h.fail("case " + std::to_string(k) + ": the reader issued " + std::to_string(reader_at - slow_at) +
                    " cycles after the one-column gather, before the fast op could retire");
    }
  }
  return true;
}

// SWITCH WORST CASE WITH BOTH PHASES FULL
// A JACC-mode walk in shape 6+3 with four-row blocks is read out by one
// jacc.rd and one readout store a bundle. At one point the LS slot instead
// issues a one-column gather, four ops on other columns and three more
// one-column gathers on the same column, while a host DMA writes every bank.
// The slave serves one access at a time and answers PREEMPT only after the
// drain, so no host access can wait in the arbiter during the drain. A host
// byte write to another row of the gathers' column is therefore queued just
// ahead of the PREEMPT write, where it waits on the column and ages, and
// more are queued behind it, to land in the save and restore.
constexpr uint32_t kDrainRows = 0x00000;     // JACC rows, 20 bytes each
constexpr uint32_t kDrainRowPtr = 0x02000;
constexpr uint32_t kDrainOut = 0x03000;      // readout stores, 4 KiB in turn
constexpr uint32_t kDrainTable = 0x10000;    // gathered rows 0 to 127, host byte writes from row 128
constexpr uint32_t kDrainTableBytes = 0x6000;
constexpr uint32_t kDrainInit = 0x18000;
constexpr uint32_t kDrainScatter = 0x19000;
constexpr uint32_t kDrainResults = 0x1A000;
constexpr uint32_t kDrainDma = 0x30000;      // host DMA during the switch, 16 KiB
constexpr uint32_t kDrainDmaSource = 0x90000000;
constexpr unsigned kDrainBlocks = 96;
constexpr unsigned kDrainInsert = 160;       // readout bundle replaced by the first gather
constexpr unsigned kHostRow = 128;
constexpr unsigned kHostWritesAfter = 16;

struct DrainKernel {
  std::vector<uint32_t> words;
  uint32_t first = 0;
  uint32_t last = 0;
};

V readout_register(unsigned k) {
  static const V list[8] = {v16, v17, v18, v19, v28, v29, v30, v31};
  return list[k % 8];
}

DrainKernel build_drain_kernel() {
  DrainKernel kernel;
  Program p;
  p.bundle().s0(lui(r1, kDrainTable)).s1(lui(r4, kDrainInit)).end();
  p.bundle().s0(lui(r2, kDrainScatter)).s1(lui(r3, kDrainOut)).end();
  p.s0(lui(r5, kDrainResults)).end();
  unsigned offset = 0;
  for (V v : {v20, v21, v22, v23, v24, v25, v26, v27, v5, v6}) {
    p.ls(vld_ext(v, r4, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  pad(p, 5);
  p.s0(cfgi(8, 0, 0)).end();
  p.s0(cfgi(7, 1, kDrainRowPtr)).end();
  p.s0(cfgi(7, 3, kDrainRows)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, kDrainBlocks)).end();
  p.s0(cfgi(7, 0, 2)).end();

  // READOUT, ONE STORE A BUNDLE
  // The store of each readout comes at its latency of six bundles, and is
  // left out where the LS slot holds a scheduler op.
  const Syl sched[8] = {vgather(v1, r1, v20),  vgather(v2, r1, v24), vscatter(v5, r2, v26), vgather(v13, r1, v25),
                        vscatter(v6, r2, v27), vgather(v3, r1, v21), vgather(v4, r1, v22), vgather(v7, r1, v23)};
  const unsigned total = 4 * kDrainBlocks + 8;
  for (unsigned t = 0; t < total; ++t) {
    Bundle b = p.bundle();
    if (t % 4 == 0) b.s0(csr_pop(r10));
    bool in_sched = t >= kDrainInsert && t < kDrainInsert + 8;
    if (in_sched) {
      b.ls(sched[t - kDrainInsert]);
    } else if (t >= 6) {
      b.ls(vst_ext(readout_register(t - 6), r3, static_cast<int32_t>(64 * ((t - 6) % 64))));
    }
    b.alu(jacc_rd(readout_register(t), t % 4));
    uint32_t at = b.end();
    if (t == kDrainInsert) kernel.first = at;
    if (t == kDrainInsert + 7) kernel.last = at;
  }

  p.ls(vsync()).end();
  pad(p, 6);
  p.s0(rdcfg(r11, 8, 1)).end();
  offset = 0;
  for (V v : {v1, v2, v13, v3, v4, v7}) {
    p.ls(vst_ext(v, r5, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  p.ls(sw(r11, r5, static_cast<int32_t>(offset))).end();
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
  return kernel;
}

uint16_t finite_entry(Harness& h) {
  return static_cast<uint16_t>((h.rng() & 0x8000) | (8 + h.rng() % 16) << 10 | (h.rng() & 0x3FF));
}

// JACC rows by a host DMA from a staging copy, kept in step with the model.
bool load_rows(Harness& h) {
  constexpr uint32_t kStaging = 0xA8000000;
  const uint32_t bytes = 20 * 4 * kDrainBlocks;
  for (uint32_t a = 0; a < bytes; a += 2) {
    uint16_t entry = finite_entry(h);
    for (unsigned b = 0; b < 2; ++b) {
      uint8_t value = static_cast<uint8_t>(entry >> (8 * b));
      h.axi_image.write(kStaging + kDrainRows + a + b, value);
      h.reference_image.write(kStaging + kDrainRows + a + b, value);
      h.model().vm(kDrainRows + a + b) = value;
    }
  }
  return host_dma(h, 0, {kStaging + kDrainRows, kDrainRows, bytes, 1, 0, 0, 0});
}

bool fill_drain_inputs(Harness& h, unsigned column) {
  if (!load_rows(h)) return false;
  std::vector<uint32_t> pointer;
  for (unsigned b = 0; b <= kDrainBlocks; ++b) pointer.push_back(4 * b);
  if (!h.write_vm(kDrainRowPtr, pointer)) return false;
  if (!dma_fill_vm(h, kDrainTable, kDrainTableBytes) || !dma_fill_vm(h, kDrainOut, 0x1000) ||
      !dma_fill_vm(h, kDrainScatter, 0x100) || !dma_fill_vm(h, kDrainResults, 0x200) ||
      !dma_fill_vm(h, kOther, kBackgroundBytes)) {
    return false;
  }
  std::vector<std::vector<uint32_t>> vectors;
  for (unsigned k = 0; k < 4; ++k) vectors.push_back(slow_lanes(h, column, 32 * k));
  vectors.push_back(fast_lanes(column, 150));
  vectors.push_back(fast_lanes(column, 151));
  vectors.push_back(fast_lanes(column, 0));
  vectors.push_back(fast_lanes(column, 1));
  if (!write_vectors(h, vectors, 2, kDrainInit)) return false;
  for (uint32_t k = 0; k < 0x4000; ++k) h.axi_image.write(kDrainDmaSource + k, static_cast<uint8_t>(h.rng()));
  return true;
}

// One byte of the element at column `column` of table row `row`.
std::shared_ptr<HostAccess> host_byte(Harness& h, unsigned column, unsigned row, uint8_t value) {
  uint32_t address = kDrainTable + 128 * row + 2 * column;
  unsigned lane = address & 3;
  return h.host.write(kVmBase + address, uint32_t(value) << (8 * lane), static_cast<uint8_t>(1u << lane));
}

struct DrainCase {
  unsigned host_before = 1;        // host byte writes queued ahead of PREEMPT
  unsigned host_after = kHostWritesAfter;
  bool at_last = true;             // request after the last scheduler op, else after the first
  unsigned delay = 0;              // cycles from there to the request
  bool other_image = true;         // the other slot resumes from an image
  bool both_phases = true;         // the request must meet both phases full
};

bool drain_case(Harness& h, const DrainCase& c) {
  h.host.configure({0, 100});
  h.axi.configure(always_ready_axi(2));
  h.set_base_core(false);

  const unsigned column = static_cast<unsigned>(h.rng() % 64);
  if (!fill_drain_inputs(h, column)) return false;
  DrainKernel kernel = build_drain_kernel();
  std::vector<uint32_t> other = background_kernel(kOther, 40, 30);
  if (!load_slot(h, {0, 0, kernel.words, {}, {}}) || !load_slot(h, {1, 0, other, {}, {}})) return false;
  if (!check_program(h, 20000, 0, 0) || !check_program(h, 20000, 1, 0)) return false;
  pds::Model alone[2] = {h.model(), h.model()};
  if (!uninterrupted_run(h, alone[0], 0, 20000) || !uninterrupted_run(h, alone[1], 1, 200000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  // OBSERVERS
  uint64_t first_issue = 0, last_issue = 0, first_retire = 0, latest_scatter = 0;
  unsigned scatter_stores = 0;
  h.issue_observer = [&](unsigned pc) {
    if (h.active_slot() != 0) return;
    if (pc == kernel.first) first_issue = h.cycle();
    if (pc == kernel.last) last_issue = h.cycle();
  };
  h.vreg_observer = [&](unsigned port, unsigned index) {
    if (port == kVectorPortLs && index == 1 && first_issue && !first_retire && h.active_slot() == 0) first_retire = h.cycle();
  };
  h.store_observer = [&](uint32_t address, const pds::VReg&, uint64_t) {
    if (h.active_slot() == 0 && address >= kDrainScatter && address < kDrainScatter + 0x100) {
      ++scatter_stores;
      latest_scatter = h.cycle();
    }
  };
  // The background kernel runs first, so that the measured switch restores
  // its image.
  if (c.other_image) {
    if (!h.start_slot(1, false)) return false;
    h.run(200);
    if (!h.preempt()) return false;
  } else if (!h.start_slot(0, false)) {
    return false;
  }

  // MEASURED SWITCH
  const uint32_t fields[7] = {kDrainDmaSource, kDrainDma, 0x400, 16, 0x400, 0x400, 0};
  for (unsigned k = 0; k < 7; ++k)
    if (!h.write32(kDmaChannelBase + 4 * k, fields[k])) return false;
  if (!h.write32(kDmaChannelBase + 0x1C, 1)) return false;
  if (!run_until_or_done(h, [&] { return c.at_last ? last_issue != 0 : first_issue != 0; }, 40000, "the scheduler ops")) {
    return false;
  }
  if (h.done_events) return h.fail("the kernel ended before the measurement");
  std::vector<std::shared_ptr<HostAccess>> bytes;
  std::vector<uint8_t> values;
  auto queue_byte = [&] {
    values.push_back(static_cast<uint8_t>(h.rng()));
    bytes.push_back(host_byte(h, column, kHostRow + static_cast<unsigned>(bytes.size()), values.back()));
  };
  for (unsigned k = 0; k < c.host_before; ++k) queue_byte();
  h.run(c.delay);
  SwitchOptions options;
  options.check_time = false;
  options.poll_busy = false;
  options.after_request = [&] {
    for (unsigned k = 0; k < c.host_after; ++k) queue_byte();
  };
  SwitchRecord measured;
  if (!h.preempt(&measured, options)) {
    unsigned answered = 0;
    for (const auto& access : bytes) answered += access->complete ? 1 : 0;
    std::printf("perf_switch_drain: %u of %zu host byte writes answered when the switch failed\n", answered, bytes.size());
    return false;
  }
  uint32_t dma_status = 0;
  if (!h.read32(kDmaChannelBase + 0x20, dma_status)) return false;
  h.issue_observer = nullptr;
  h.vreg_observer = nullptr;
  h.store_observer = nullptr;

  // PHASES AT THE REQUEST
  bool all_accepted = last_issue && last_issue < measured.request_cycle && first_retire > measured.request_cycle;
  uint64_t elapsed = measured.request_cycle - first_issue;
  unsigned finished_slow = static_cast<unsigned>(elapsed / kColumnElements);
  unsigned slow_left = finished_slow < 4 ? 4 - finished_slow : 0;
  bool scatters_done = scatter_stores == 64 && latest_scatter < measured.request_cycle;
  unsigned taken_during = 0;
  for (const auto& access : bytes)
    if (access->complete && access->accepted_at < measured.first_issue_cycle) ++taken_during;

  // END OF BOTH KERNELS
  if (!visit_other(h, 300)) return false;
  uint64_t dones = h.done_events;
  if (!h.run_until([&] { return h.done_events > dones; }, 200000, "the drain kernel's done")) return false;
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the last writes")) return false;
  if (!h.start_slot(1, false)) return false;
  if (!h.run_until([&] { return h.done_events == dones + 2; }, 400000, "the background kernel's done")) return false;
  if (!h.finish_kernels(2)) return false;
  if (!compare_with(h, alone[0], kDrainOut, 0x1000, "readout stores") ||
      !compare_with(h, alone[0], kDrainScatter, 0x100, "scatters") ||
      !compare_with(h, alone[0], kDrainResults, 0x200, "gather results") ||
      !compare_with(h, alone[1], kOther, kBackgroundBytes, "background kernel")) {
    return false;
  }

  // GATHERED COLUMN AND HOST BYTES
  for (unsigned row = 0; row < kHostRow; ++row) {
    if (!compare_with(h, alone[0], kDrainTable + 128 * row + (2 * column & ~3u), 4, "gathered column")) return false;
  }
  for (size_t k = 0; k < bytes.size(); ++k) {
    if (!bytes[k]->complete || bytes[k]->resp != kRespOkay) return h.fail("host byte write " + std::to_string(k) + " not answered OKAY");
    uint32_t address = kDrainTable + 128 * (kHostRow + static_cast<uint32_t>(k)) + 2 * column;
    uint32_t word = 0;
    if (!h.read32(kVmBase + (address & ~3u), word)) return false;
    uint32_t expected = 0;
    for (unsigned b = 0; b < 4; ++b) expected |= uint32_t(alone[0].vm((address & ~3u) + b)) << (8 * b);
    unsigned lane = address & 3;
    expected = (expected & ~(0xFFu << (8 * lane))) | uint32_t(values[k]) << (8 * lane);
    if (word != expected) {
      return h.fail("host byte write to " + hex_text(address) + ": word " + hex_text(word) + ", expected " + hex_text(expected));
    }
  }

  std::printf("perf_switch: drain worst case %llu cycles from the PREEMPT write to the other kernel's first bundle (limit "
              "%u, stop after pc %s, DMA channel %s, %u of %zu host byte writes taken before the first bundle)\n",
              static_cast<unsigned long long>(measured.cycles()), kSwitchLimit, hex_text(measured.last_pc).c_str(),
              (dma_status & 0x7) ? "busy" : "idle", taken_during, bytes.size());
  std::printf("perf_switch: at the request %s, %llu cycles after the first gather, at least %u one-column gathers with "
              "elements left, scatters %s\n",
              all_accepted ? "all eight ops accepted and none retired" : "not all eight ops accepted and unretired",
              static_cast<unsigned long long>(elapsed), slow_left, scatters_done ? "done" : "not done");
  report_switches(h, "perf_switch_drain");
  if (measured.cycles() > kSwitchLimit) {
    return h.fail("the switch took " + std::to_string(measured.cycles()) + " cycles, limit " + std::to_string(kSwitchLimit));
  }
  if (c.both_phases && (!all_accepted || slow_left < 3 || !scatters_done)) {
    return h.fail("the request did not meet eight ops accepted with three or more one-column gathers left");
  }
  return true;
}

bool perf_switch_drain(Harness& h) { return drain_case(h, DrainCase{}); }

// The same kernel stopped while the first one-column gather runs, with the
// other slot starting fresh and no host byte writes. Its seed picks the
// column, and the request comes that many cycles after the first gather.
bool preempt_walk_gathers(Harness& h) {
  DrainCase c;
  c.host_before = c.host_after = 0;
  c.at_last = false;
  c.delay = static_cast<unsigned>(h.options().seed);
  c.other_image = false;
  c.both_phases = false;
  return drain_case(h, c);
}

RegisterTest register_preempt_sched_phases("preempt_sched_phases", preempt_sched_phases);
RegisterTest register_gather_retire_interlock("gather_retire_interlock", gather_retire_interlock);
RegisterTest register_perf_switch_drain("perf_switch_drain", perf_switch_drain);
RegisterTest register_preempt_walk_gathers("preempt_walk_gathers", preempt_walk_gathers);

}  // namespace

}  // namespace tb
