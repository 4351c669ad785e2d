#pragma once

#include <cstdint>
#include <vector>

#include "pds_asm.h"
#include "schedule.h"
#include "top_tests.h"

namespace tb {

// PIPELINED SPMV KERNEL
// Chunk j is issued over 44 bundles starting at bundle 3j:
//   vgather.csr     3j
//   csr.val         3j + 16
//   fmul            3j + 18, eighteen bundles after the gather, which covers
//                   its time in the scheduler behind three other ops
//   vsegsum         3j + 27, after the product lands
//   vscatter.csr    3j + 43, as the sum lands
// Consecutive vsegsum ops continue one open segment three bundles apart,
// the carry-to-carry latency of segmented ops. csr.val issues at 1 and
// vsegsum at 0 modulo 3, and csr.val (latency 2) lands at 0 and vsegsum
// (latency 16) at 1 modulo 3, so the two never meet on the ALU slot or its
// write port. The gather and the scatter share the LS slot at 0 and 1
// modulo 3, which leaves bundle 2 modulo 3 free for the optional loads. A
// chunk every 3 bundles gives 10.7 nonzeros a bundle at the issue rate, so
// the memory system sets the throughput.
constexpr unsigned kSpmvPeriod = 3;
constexpr unsigned kSpmvBodyChunks = 24;     // common multiple of the register rotations

// Two register rotations. The high one gathers into v24 to v31, the low one
// into v1 to v6, v13 and v14.
enum class SpmvRegisters { high_gathers, low_gathers };

struct SpmvKernel {
  uint32_t x = 0;                  // fp16 x, gathered by column
  uint32_t y = 0;
  uint32_t results = 0;            // tail results, 20 bytes
  uint32_t rp_base = 0, col_base = 0, val_base = 0;
  uint32_t rows = 0;               // walk of rows 0 to rows - 1, and y rows cleared
  uint32_t chunks = 0;             // chunks popped from each queue
  SpmvRegisters registers = SpmvRegisters::high_gathers;
  // A unit-stride load in the free LS slot of every period, alternating
  // between the two 64-byte halves of the index array's first line, so
  // that the loads hold all 16 banks between them and the walk's line
  // reads wait behind them on the fixed path.
  bool loads = false;
};

// Word addresses of the walk-start bundle and of the vsync after the loop.
struct SpmvMarks {
  uint32_t walk_start = 0;
  uint32_t finished = 0;
  uint32_t passes = 0;             // loop count of the emitted schedule
};

inline pds::assembler::V spmv_gathered(SpmvRegisters set, uint32_t j) {
  if (set == SpmvRegisters::high_gathers) return pds::assembler::V{static_cast<uint8_t>(24 + j % 8)};
  return pds::assembler::V{static_cast<uint8_t>(j % 8 < 6 ? 1 + j % 8 : 7 + j % 8)};
}

inline pds::assembler::V spmv_values(SpmvRegisters set, uint32_t j) {
  if (set == SpmvRegisters::high_gathers) return pds::assembler::V{static_cast<uint8_t>(j % 4 < 2 ? 7 + j % 4 : 11 + j % 4)};
  return pds::assembler::V{static_cast<uint8_t>(7 + j % 2)};
}

inline pds::assembler::V spmv_products(SpmvRegisters set, uint32_t j) {
  return pds::assembler::V{static_cast<uint8_t>((set == SpmvRegisters::high_gathers ? 1 : 9) + j % 4)};
}

inline pds::assembler::V spmv_sums(uint32_t j) { return pds::assembler::V{static_cast<uint8_t>(16 + j % 8)}; }
inline pds::assembler::P spmv_ends(uint32_t j) { return pds::assembler::P{static_cast<uint8_t>(1 + j % 6)}; }

// Clears y, starts the walk, runs the schedule and ends with a pop after
// the end, the walk status and the three queue positions at results. The
// schedule must outlive the program's finish, so the caller keeps it.
inline std::vector<uint32_t> build_spmv_kernel(const SpmvKernel& k, Schedule& schedule, SpmvMarks* marks = nullptr) {
  using namespace pds::assembler;
  Program p;
  p.bundle().s0(lui(r1, k.x)).s1(lui(r2, k.y)).end();
  if (k.loads) {
    p.s0(lui(r3, k.results)).s1(lui(r9, k.col_base)).end();
    p.alu(vbcast(v0, r0)).end();
  } else {
    p.s0(lui(r3, k.results)).alu(vbcast(v0, r0)).end();
  }
  pad(p, 1);

  // clear y
  for (uint32_t offset = 0; offset < 2 * k.rows; offset += 64) p.ls(vst_ext(v0, r2, static_cast<int32_t>(offset))).end();

  // walk
  p.s0(cfgi(7, 1, k.rp_base)).end();
  p.s0(cfgi(7, 2, k.col_base)).end();
  p.s0(cfgi(7, 3, k.val_base)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, k.rows)).alu(vsegclr()).end();
  uint32_t walk_start = p.s0(cfgi(7, 0, 1)).end();

  for (uint32_t j = 0; j < k.chunks; ++j) {
    size_t base = kSpmvPeriod * j;
    schedule.place(base, LS, vgather_csr(spmv_gathered(k.registers, j), r1));
    schedule.place(base + 16, ALU, csr_val(spmv_values(k.registers, j), spmv_ends(j)));
    schedule.place(base + 18, FMA, fmul_h(spmv_products(k.registers, j), spmv_gathered(k.registers, j),
                                          spmv_values(k.registers, j)));
    schedule.place(base + 27, ALU, vsegsum(spmv_sums(j), spmv_products(k.registers, j), spmv_ends(j), 2));
    schedule.place(base + 43, LS, vscatter_csr(spmv_sums(j), r2));
  }
  if (k.loads) {
    for (size_t pair = 0; kSpmvPeriod * pair + 2 < schedule.size(); ++pair) {
      schedule.place(kSpmvPeriod * pair + 2, LS, vld(v26, r9, pair % 2 ? 32 : 0));
    }
  }
  uint32_t passes = schedule.emit(p, kSpmvPeriod * kSpmvBodyChunks);

  // tail: the last scatter's completion, then a pop after the end
  uint32_t finished = p.ls(vsync()).end();
  p.s0(csr_pop(r4)).end();
  p.s0(rdcfg(r5, 7, 6)).end();
  p.s0(rdcfg(r6, 7, 7)).end();
  p.s0(rdcfg(r7, 7, 8)).end();
  p.s0(rdcfg(r8, 7, 9)).end();
  p.ls(sw(r4, r3, 0)).end();
  p.ls(sw(r5, r3, 4)).end();
  p.ls(sw(r6, r3, 8)).end();
  p.ls(sw(r7, r3, 12)).end();
  p.ls(sw(r8, r3, 16)).end();
  p.s0(done()).end();
  p.finish();
  if (marks) *marks = {walk_start, finished, passes};
  return p.words();
}

}  // namespace tb
