#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "preempt.h"
#include "schedule.h"
#include "spmv_program.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

// KERNEL A: SPMV
constexpr uint32_t kX = 0x4000;             // 4096 fp16 columns
constexpr uint32_t kY = 0x8000;
constexpr uint32_t kResults = 0x9F00;
constexpr uint32_t kRowPtr = 0x1C000;
constexpr uint32_t kColumnIndex = 0x10000;
constexpr uint32_t kValueArray = 0x20000;
constexpr uint32_t kColumns = 4096;
constexpr uint32_t kRows = 300;

// KERNEL B: the disturbing kernel in slot 1
constexpr uint32_t kEntryB = 0x1000;
constexpr uint32_t kOtherRowPtr = 0x30000;
constexpr uint32_t kOtherColumns = 0x30400;
constexpr uint32_t kOtherValues = 0x30800;
constexpr uint32_t kOtherX = 0x31000;
constexpr uint32_t kOtherY = 0x31800;
constexpr uint32_t kOtherOut = 0x32000;
constexpr uint32_t kOtherStreams = 0x33000;
constexpr uint32_t kOtherRows = 4;

Image make_image(Harness& h, const SpmvMatrix& m) {
  Image image;
  for (size_t r = 0; r < m.pointer.size(); ++r) image.put32(kRowPtr + 4 * static_cast<uint32_t>(r), m.pointer[r]);
  image.touch(kRowPtr, kRowPtr + 4 * static_cast<uint32_t>(m.pointer.size()));
  for (size_t k = 0; k < m.column.size(); ++k) {
    image.put16(kColumnIndex + 2 * static_cast<uint32_t>(k), m.column[k]);
    image.put16(kValueArray + 2 * static_cast<uint32_t>(k), m.value[k]);
  }
  uint32_t bytes = 2 * static_cast<uint32_t>(m.column.size());
  image.touch(kColumnIndex, kColumnIndex + bytes);
  image.touch(kValueArray, kValueArray + bytes);
  for (uint32_t c = 0; c < kColumns; ++c) image.put16(kX + 2 * c, m.x[c]);
  image.touch(kX, kX + 2 * kColumns);
  for (uint32_t r = 0; r < kRows; ++r) image.put16(kY + 2 * r, 0xBEEF);
  image.touch(kY, kY + 2 * kRows);
  image.touch(kResults, kResults + 0x40);

  // kernel B's matrix: four rows of 20 nonzeros, three chunks
  for (uint32_t r = 0; r <= kOtherRows; ++r) image.put32(kOtherRowPtr + 4 * r, 20 * r);
  image.touch(kOtherRowPtr, kOtherRowPtr + 4 * (kOtherRows + 1));
  for (uint32_t k = 0; k < 20 * kOtherRows; ++k) {
    image.put16(kOtherColumns + 2 * k, static_cast<uint16_t>(h.rng() % 64));
    image.put16(kOtherValues + 2 * k, half_of(1 + static_cast<int>(h.rng() % 8)));
  }
  image.touch(kOtherColumns, kOtherColumns + 40 * kOtherRows);
  image.touch(kOtherValues, kOtherValues + 40 * kOtherRows);
  for (uint32_t c = 0; c < 64; ++c) image.put16(kOtherX + 2 * c, half_of(-1 - static_cast<int>(h.rng() % 8)));
  image.touch(kOtherX, kOtherX + 128);
  image.touch(kOtherY, kOtherY + 64);
  image.touch(kOtherOut, kOtherOut + 0x100);
  for (uint32_t a = 0; a < 0x400; a += 2) image.put16(kOtherStreams + a, static_cast<uint16_t>(h.rng()));
  image.touch(kOtherStreams, kOtherStreams + 0x400);
  return image;
}

// The schedule of the SpMV kernel test, with the low register rotation.
std::vector<uint32_t> build_spmv(const SpmvMatrix& m, Schedule& schedule) {
  SpmvKernel kernel;
  kernel.x = kX;
  kernel.y = kY;
  kernel.results = kResults;
  kernel.rp_base = kRowPtr;
  kernel.col_base = kColumnIndex;
  kernel.val_base = kValueArray;
  kernel.rows = kRows;
  kernel.chunks = m.chunks;
  kernel.registers = SpmvRegisters::low_gathers;
  return build_spmv_kernel(kernel, schedule);
}

// Kernel B overwrites every register kernel A uses, the ALU carry, the
// rounding mode and FP flags, configures all four streams and leaves
// stream 0 live, and starts its own walk, leaving it part-popped.
std::vector<uint32_t> build_disturber() {
  Program p;
  p.set_origin(kEntryB);
  p.bundle().s0(lui(r1, kOtherX)).s1(lui(r2, kOtherY)).end();
  p.s0(lui(r3, kOtherOut)).s1(lui(r5, 0x3C003C00u)).end();
  p.s0(lui(r6, 0x55555555u)).s1(lui(r7, 0x7BFF7BFFu)).end();
  for (uint8_t v = 0; v < 24; ++v) p.alu(vbcast(V{v}, v % 2 ? r5 : r7)).end();
  for (uint8_t k = 1; k < 8; ++k) p.alu(pfroms(P{k}, r6)).end();
  p.s0(cfgi(0, 0, 3)).end();

  // streams
  for (unsigned stream = 0; stream < 4; ++stream) {
    unsigned group = 1 + stream;
    p.s0(cfgi(group, 1, kOtherStreams + 0x100 * stream)).end();
    p.s0(cfgi(group, 2, 4)).end();
    p.s0(cfgi(group, 3, 64)).end();
  }
  p.ls(vld_s(v24, 0)).end();

  // walk
  p.s0(cfgi(7, 1, kOtherRowPtr)).end();
  p.s0(cfgi(7, 2, kOtherColumns)).end();
  p.s0(cfgi(7, 3, kOtherValues)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, kOtherRows)).end();
  p.s0(cfgi(7, 0, 1)).end();
  p.ls(vgather_csr(v1, r1)).alu(csr_val(v7, p1)).end();
  pad(p, 2);
  p.s0(csr_pop(r4)).fma(fmul_h(v9, v1, v7)).end();
  pad(p, 6);
  p.fma(fadd_h(v10, v7, v24)).alu(vsegsum(v16, v9, p1, 2)).end();
  pad(p, 15);
  p.ls(vscatter_csr(v16, r2)).end();
  p.ls(vsync()).end();

  // results
  p.ls(vst(v10, r3, 0)).end();
  p.ls(sw(r4, r3, 64)).end();
  p.s0(rdcfg(r8, 0, 1)).end();
  p.ls(sw(r8, r3, 68)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool compare_y(Harness& h, const SpmvMatrix& m, const std::string& what) {
  for (uint32_t r = 0; r < kRows; r += 2) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + kY + 2 * r, seen)) return false;
    for (uint32_t k = 0; k < 2; ++k) {
      uint16_t half = static_cast<uint16_t>(seen >> (16 * k));
      uint16_t want = half_of(m.sum[r + k]);
      if (half != want) {
        return h.fail(what + ": y row " + std::to_string(r + k) + " is " + std::to_string(half) + ", the exact sum " +
                      std::to_string(m.sum[r + k]) + " is " + std::to_string(want));
      }
    }
  }
  return true;
}

bool preempt_spmv(Harness& h) {
  h.set_base_core(false);
  SpmvMatrix m = make_spmv_matrix(h, kRows, kColumns);
  if (!load_image(h, make_image(h, m))) return false;
  Schedule schedule;
  std::vector<uint32_t> kernel = build_spmv(m, schedule);
  std::vector<uint32_t> other = build_disturber();
  if (!h.load_program(0, 0, kernel) || !h.load_program(1, kEntryB, other)) return false;
  if (!h.write32(kRegEntry1, kEntryB)) return false;
  h.model().set_entry(1, kEntryB);

  TimedBody body{"body", folded_body(schedule)};
  if (body.positions.size() != kSpmvPeriod * kSpmvBodyChunks) {
    return h.fail("loop body of " + std::to_string(body.positions.size()) + " bundles");
  }

  // uninterrupted run of the model, checked against the exact sums
  pds::Model copy = h.model();
  if (!run_model_copy(h, copy, 400000)) return false;
  for (uint32_t r = 0; r < kRows; ++r) {
    if (model_half(copy, kY + 2 * r) != half_of(m.sum[r])) return h.fail("uninterrupted model run: y row " + std::to_string(r));
  }
  if (!check_program(h, 400000) || !check_program(h, 10000, 1, kEntryB)) return false;

  // Each run's y goes against the model, the uninterrupted run and the
  // exact sums, and the walk's queue positions against the uninterrupted
  // run, so a chunk gathered twice or dropped is seen.
  KernelSwitch kernel_switch(h, kEntryB);
  TimedSweep sweep(h, kernel_switch, {body});
  auto check_run = [&](unsigned run) {
    std::string what = "run " + std::to_string(run);
    if (!h.compare_vm(kY, 2 * kRows) || !h.compare_vm(kResults, 20) || !h.compare_vm(kOtherOut, 0x48)) return false;
    if (!compare_with_run(h, copy, kResults, 20, what + ", walk positions")) return false;
    return compare_y(h, m, what);
  };
  bool ok = sweep.run(check_run);
  std::printf("preempt_spmv: %zu aimed runs, %u on their bundle, %u switches, %u runs off the recorded timing (at most %zu bundles before the stop, %s), "
              "kernel A alone %llu cycles, lead %d cycles, worst switch %llu cycles\n",
              sweep.attempts().size(), sweep.hits(), sweep.switches(), sweep.diverged(), sweep.most_off_timing(),
              sweep.unrepeated() ? "first two runs differ" : "first two runs alike",
              static_cast<unsigned long long>(sweep.recorded_cycles()), sweep.lead(),
              static_cast<unsigned long long>(kernel_switch.worst_switch()));
  return ok;
}

RegisterTest register_preempt_spmv("preempt_spmv", preempt_spmv);

}  // namespace

}  // namespace tb
