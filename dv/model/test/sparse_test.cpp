#include <cmath>
#include <cstdio>
#include <fstream>
#include <random>
#include <string>
#include <vector>

#include "check.h"
#include "../../asm/pds_asm.h"
#include "../pds_model.h"

using namespace pds;
using namespace pds::assembler;
using namespace pds::test;

namespace {

constexpr uint32_t kRowPtr = 0x1000;
constexpr uint32_t kCol = 0x2000;
constexpr uint32_t kVal = 0x3000;
constexpr uint32_t kX = 0x8000;
constexpr uint32_t kY = 0xA000;

void put16(Model& m, uint32_t address, uint16_t value) {
  m.vm(address) = value & 0xFF;
  m.vm(address + 1) = value >> 8;
}

void put32(Model& m, uint32_t address, uint32_t value) {
  put16(m, address, value & 0xFFFF);
  put16(m, address + 2, value >> 16);
}

uint16_t get16(Model& m, uint32_t address) { return static_cast<uint16_t>(m.vm(address) | m.vm(address + 1) << 8); }

uint32_t element(const VReg& v, unsigned j) { return lane(v, 2 * j) | uint32_t(lane(v, 2 * j + 1)) << 16; }

void nops(Program& p, unsigned count) {
  for (unsigned i = 0; i < count; ++i) p.s0(nop()).end();
}

void run(Model& m, Program& p, unsigned limit = 200000) {
  p.s0(done()).end();
  p.finish();
  m.load_bank(0, 0, p.words());
  m.start(0, 0);
  for (unsigned i = 0; i < limit && !m.stopped(); ++i) m.step();
}

bool has_rule(const Model& m, unsigned rule) {
  for (const auto& e : m.program_errors())
    if (e.rule == rule) return true;
  return false;
}

std::string first_error(const Model& m) { return m.program_errors().empty() ? "" : m.program_errors()[0].text; }

// Walk descriptor in group 7, then the mode write that starts it.
void walk_setup(Program& p, uint32_t mode, uint32_t first, uint32_t end, uint32_t rp = kRowPtr,
                uint32_t col = kCol, uint32_t val = kVal) {
  p.s0(cfgi(7, 1, rp)).end();
  p.s0(cfgi(7, 2, col)).end();
  p.s0(cfgi(7, 3, val)).end();
  p.s0(cfgi(7, 4, first)).end();
  p.s0(cfgi(7, 5, end)).end();
  p.s0(cfgi(7, 0, mode)).end();
}

void row_ptr(Model& m, const std::vector<uint32_t>& entries, uint32_t at = kRowPtr) {
  for (size_t i = 0; i < entries.size(); ++i) put32(m, at + 4 * static_cast<uint32_t>(i), entries[i]);
}

// SPMV CHUNKS
// Rows 0 to 9: row 0 empty, row 1 three nonzeros, row 2 empty, row 3 forty
// (across the first chunk boundary), row 4 one, rows 5 and 6 empty, row 7
// twenty-five, rows 8 and 9 empty at the end. 69 nonzeros give chunks of
// 32, 32 and 5 lanes. Row ends: nonzero 2 (chunk 0 lane 2), 42 and 43
// (chunk 1 lanes 10 and 11) and 68 (chunk 2 lane 4).
const std::vector<uint32_t> kSmallRowPtr = {0, 0, 3, 3, 43, 44, 44, 44, 69, 69, 69};

void small_matrix(Model& m) {
  row_ptr(m, kSmallRowPtr);
  for (uint32_t k = 0; k < 69; ++k) {
    put16(m, kCol + 2 * k, static_cast<uint16_t>((7 * k) % 50));
    put16(m, kVal + 2 * k, static_cast<uint16_t>(0x3C00 + k));
  }
  for (uint32_t c = 0; c < 50; ++c) put16(m, kX + 2 * c, static_cast<uint16_t>(100 + c));
}

void spmv_chunk_cases() {
  Model m;
  small_matrix(m);
  Program p;
  walk_setup(p, 1, 0, 10);
  p.s0(lui(r1, kX)).s1(lui(r2, kY)).end();

  // index queue: all three chunks and one after the end
  p.ls(vgather_csr(v1, r1)).end();
  p.ls(vgather_csr(v2, r1)).end();
  p.ls(vgather_csr(v3, r1)).end();
  p.ls(vgather_csr(v4, r1).pred(p0)).end();

  // value queue lags behind: one chunk
  p.alu(csr_val(v5, p1)).end();
  nops(p, 2);

  // row-number queue: counts from csr.pop
  p.s0(csr_pop(r3)).end();
  p.s0(csr_pop(r4)).end();
  p.s0(rdcfg(r10, 7, 7)).s1(nop()).end();
  p.s0(rdcfg(r11, 7, 8)).end();
  p.s0(rdcfg(r12, 7, 9)).end();
  p.s0(csr_pop(r5)).end();
  p.s0(csr_pop(r6)).end();
  p.s0(csr_pop(r7)).end();
  p.s0(rdcfg(r13, 7, 6)).end();
  p.s0(rdcfg(r14, 7, 9)).end();
  run(m, p);

  check(m.program_errors().empty(), "spmv chunks: legal program", first_error(m));
  for (unsigned i = 0; i < 32; ++i) {
    check_eq(lane(m.vreg(1), i), 100 + (7 * i) % 50, "spmv chunks: chunk 0 gather lane " + std::to_string(i));
    check_eq(lane(m.vreg(2), i), 100 + (7 * (32 + i)) % 50, "spmv chunks: chunk 1 gather lane " + std::to_string(i));
  }
  for (unsigned i = 0; i < 32; ++i) {
    uint16_t want = i < 5 ? static_cast<uint16_t>(100 + (7 * (64 + i)) % 50) : 0;
    check_eq(lane(m.vreg(3), i), want, "spmv chunks: short chunk 2 lane " + std::to_string(i));
    check_eq(lane(m.vreg(4), i), 0, "spmv chunks: empty chunk after the end lane " + std::to_string(i));
    check_eq(lane(m.vreg(5), i), 0x3C00 + i, "spmv chunks: value chunk 0 lane " + std::to_string(i));
  }
  check_eq(m.preg(1), 0x4, "spmv chunks: row-end mask of chunk 0");
  check_eq(m.sreg(3), 1, "spmv chunks: csr.pop chunk 0 has one row end");
  check_eq(m.sreg(4), 2, "spmv chunks: csr.pop chunk 1 has two row ends");
  check_eq(m.sreg(5), 1, "spmv chunks: csr.pop chunk 2 has one row end");
  check_eq(m.sreg(6), 0xFFFFFFFF, "spmv chunks: csr.pop after the end");
  check_eq(m.sreg(7), 0xFFFFFFFF, "spmv chunks: second csr.pop after the end");
  check_eq(m.sreg(10), 3, "spmv chunks: index queue position leaves out the empty chunk");
  check_eq(m.sreg(11), 1, "spmv chunks: value queue position");
  check_eq(m.sreg(12), 2, "spmv chunks: row-number queue position");
  check_eq(m.sreg(13), 2, "spmv chunks: status ended, no error");
  check_eq(m.sreg(14), 3, "spmv chunks: row-number position after two pops past the end");
}

// Row-end masks and row numbers through csr.val and vscatter.csr. Every
// lane of the stored vector of chunk j is 0x1000 + 32j.
void spmv_scatter_cases() {
  Model m;
  small_matrix(m);
  for (uint32_t r = 0; r < 16; ++r) put16(m, kY + 2 * r, 0xDEAD);
  Program p;
  walk_setup(p, 1, 0, 10);
  p.s0(lui(r2, kY)).end();
  for (unsigned chunk = 0; chunk < 3; ++chunk) {
    p.s0(lui(r3, 0x1000 + 32 * chunk)).end();
    p.alu(vbcast(v6, r3)).end();
    p.alu(csr_val(v7, p1)).end();
    p.s0(nop()).end();
    p.alu(ptos(R{uint8_t(8 + chunk)}, p1)).end();
    p.ls(vscatter_csr(v6, r2)).end();
    p.ls(vsync()).end();
  }
  run(m, p);
  check(m.program_errors().empty(), "spmv scatter: legal program", first_error(m));
  check_eq(m.sreg(8), 0x4, "spmv scatter: row-end mask chunk 0");
  check_eq(m.sreg(9), 0xC00, "spmv scatter: row-end mask chunk 1");
  check_eq(m.sreg(10), 0x10, "spmv scatter: row-end mask chunk 2");
  const uint16_t want[10] = {0xDEAD, 0x1000, 0xDEAD, 0x1020, 0x1020, 0xDEAD, 0xDEAD, 0x1040, 0xDEAD, 0xDEAD};
  for (unsigned r = 0; r < 10; ++r) check_eq(get16(m, kY + 2 * r), want[r], "spmv scatter: y row " + std::to_string(r));
}

// A scatter and a csr.pop in one bundle pop one row-number chunk between
// them, so chunk 1's rows 3 and 4 are stored and the next pop gets chunk 2.
void spmv_shared_pop_cases() {
  Model m;
  small_matrix(m);
  for (uint32_t r = 0; r < 16; ++r) put16(m, kY + 2 * r, 0xDEAD);
  Program p;
  walk_setup(p, 1, 0, 10);
  p.s0(lui(r2, kY)).s1(lui(r3, 0x1234)).end();
  p.alu(vbcast(v6, r3)).end();
  nops(p, 2);
  p.s0(csr_pop(r4)).end();
  p.s0(csr_pop(r5)).ls(vscatter_csr(v6, r2)).end();
  p.s0(csr_pop(r6)).end();
  p.ls(vsync()).end();
  p.s0(rdcfg(r7, 7, 9)).end();
  run(m, p);
  check(m.program_errors().empty(), "spmv shared pop: legal program", first_error(m));
  check_eq(m.sreg(4), 1, "spmv shared pop: first csr.pop takes chunk 0");
  check_eq(m.sreg(5), 2, "spmv shared pop: csr.pop beside the scatter counts chunk 1");
  check_eq(m.sreg(6), 1, "spmv shared pop: next csr.pop takes chunk 2");
  check_eq(m.sreg(7), 3, "spmv shared pop: row-number position");
  const uint16_t want[10] = {0xDEAD, 0xDEAD, 0xDEAD, 0x1234, 0x1234, 0xDEAD, 0xDEAD, 0xDEAD, 0xDEAD, 0xDEAD};
  for (unsigned r = 0; r < 10; ++r) check_eq(get16(m, kY + 2 * r), want[r], "spmv shared pop: y row " + std::to_string(r));
}

// A walk from FIRST = 3 numbers its nonzeros from row_ptr[3] = 3.
void spmv_first_cases() {
  Model m;
  small_matrix(m);
  Program p;
  walk_setup(p, 1, 3, 8);
  p.s0(lui(r1, kX)).end();
  p.ls(vgather_csr(v1, r1)).end();
  p.alu(csr_val(v2, p2)).end();
  p.s0(csr_pop(r3)).end();
  p.s0(csr_pop(r4)).end();
  p.s0(csr_pop(r5)).end();
  p.s0(csr_pop(r6)).end();
  run(m, p);
  check(m.program_errors().empty(), "spmv first: legal program", first_error(m));
  check_eq(lane(m.vreg(1), 0), 100 + (7 * 3) % 50, "spmv first: lane 0 is nonzero 3");
  check_eq(lane(m.vreg(2), 31), 0x3C00 + 34, "spmv first: value lane 31 is nonzero 34");
  check_eq(m.preg(2), 0, "spmv first: no row end in the first chunk");
  // 66 nonzeros: row 3 ends at walk index 39 (chunk 1 lane 7), row 4 at 40
  // (lane 8), row 7 at 65 (chunk 2 lane 1)
  check_eq(m.sreg(3), 0, "spmv first: chunk 0 row ends");
  check_eq(m.sreg(4), 2, "spmv first: chunk 1 row ends");
  check_eq(m.sreg(5), 1, "spmv first: chunk 2 row ends");
  check_eq(m.sreg(6), 0xFFFFFFFF, "spmv first: after the end");
}

// Fields 1 to 5 written while a walk runs read back at once and take
// effect at the next mode write.
void descriptor_during_walk_cases() {
  Model m;
  small_matrix(m);
  Program p;
  walk_setup(p, 1, 0, 10);
  p.s0(lui(r1, kX)).end();
  p.s0(cfgi(7, 4, 3)).end();
  p.s0(cfgi(7, 5, 8)).end();
  p.s0(rdcfg(r3, 7, 4)).end();
  p.s0(rdcfg(r4, 7, 5)).end();
  p.ls(vgather_csr(v1, r1)).end();
  p.s0(csr_pop(r5)).end();
  p.s0(cfgi(7, 0, 1)).end();
  p.ls(vgather_csr(v2, r1)).end();
  p.s0(csr_pop(r6)).end();
  p.s0(csr_pop(r7)).end();
  p.s0(csr_pop(r8)).end();
  run(m, p);
  check(m.program_errors().empty(), "descriptor during walk: legal program", first_error(m));
  check_eq(m.sreg(3), 3, "descriptor during walk: FIRST reads back at once");
  check_eq(m.sreg(4), 8, "descriptor during walk: END reads back at once");
  check_eq(lane(m.vreg(1), 0), 100, "descriptor during walk: running walk keeps FIRST 0");
  check_eq(m.sreg(5), 1, "descriptor during walk: running walk chunk 0 row ends");
  check_eq(lane(m.vreg(2), 0), 100 + (7 * 3) % 50, "descriptor during walk: mode write starts at FIRST 3");
  check_eq(m.sreg(6), 0, "descriptor during walk: new walk chunk 0 row ends");
  check_eq(m.sreg(7), 2, "descriptor during walk: new walk chunk 1 row ends");
  check_eq(m.sreg(8), 1, "descriptor during walk: new walk chunk 2 row ends");
}

// ROW_PTR ERRORS
void error_cases() {
  {
    // row_ptr[4] < row_ptr[3]: rows 0 to 2 are emitted whole, row 3 and later not
    Model m;
    small_matrix(m);
    put32(m, kRowPtr + 16, 2);
    Program p;
    walk_setup(p, 1, 0, 10);
    p.s0(lui(r1, kX)).end();
    p.alu(csr_val(v2, p2)).end();
    p.s0(csr_pop(r3)).end();
    p.s0(csr_pop(r4)).end();
    p.ls(vgather_csr(v3, r1)).end();
    p.ls(vgather_csr(v4, r1)).end();
    p.s0(rdcfg(r5, 7, 6)).end();
    p.s0(rdcfg(r6, 7, 9)).end();
    run(m, p);
    check(m.program_errors().empty(), "row_ptr decrease: legal program", first_error(m));
    for (unsigned i = 0; i < 32; ++i) check_eq(lane(m.vreg(2), i), i < 3 ? 0x3C00 + i : 0, "row_ptr decrease: value lane " + std::to_string(i));
    check_eq(m.preg(2), 0x4, "row_ptr decrease: row 1 ends in lane 2");
    check_eq(m.sreg(3), 1, "row_ptr decrease: one row end before the error");
    check_eq(m.sreg(4), 0xFFFFFFFF, "row_ptr decrease: empty chunk after the error");
    check_eq(lane(m.vreg(4), 0), 0, "row_ptr decrease: second gather is empty");
    check_eq(m.sreg(5), 6, "row_ptr decrease: status ended with error");
    check_eq(m.sreg(6), 1, "row_ptr decrease: row-number position");
    check(m.walk_error_seen(), "row_ptr decrease: error seen");
  }
  {
    // col_idx of row 3 would pass the end of vector memory: COL_BASE =
    // 0x40000 - 2*10 covers nonzeros 0 to 9, and row 3 ends at 43
    Model m;
    small_matrix(m);
    Program p;
    walk_setup(p, 1, 0, 10, kRowPtr, 0x40000 - 20, kVal);
    p.alu(csr_val(v2, p2)).end();
    p.s0(csr_pop(r3)).end();
    p.s0(csr_pop(r4)).end();
    p.s0(rdcfg(r5, 7, 6)).end();
    run(m, p);
    check_eq(m.preg(2), 0x4, "col_idx past the end: rows before emitted");
    check_eq(m.sreg(3), 1, "col_idx past the end: one row end");
    check_eq(m.sreg(4), 0xFFFFFFFF, "col_idx past the end: then empty");
    check_eq(m.sreg(5), 6, "col_idx past the end: error");
  }
  for (unsigned variant = 0; variant < 2; ++variant) {
    // A walk whose last row_ptr entry (variant 0) or last value (variant 1)
    // is the last word of vector memory is normal, also with trailing
    // empty rows.
    Model m;
    uint32_t rp = variant == 0 ? 0x40000 - 4 * 4 : kRowPtr;
    uint32_t val = variant == 0 ? kVal : 0x40000 - 4;
    uint32_t col = variant == 0 ? kCol : 0x40000 - 8;
    row_ptr(m, {0, 2, 2, 2}, rp);
    put16(m, val, 0x3C00);
    put16(m, val + 2, 0x4000);
    Program p;
    walk_setup(p, 1, 0, 3, rp, col, val);
    p.alu(csr_val(v2, p2)).end();
    p.s0(csr_pop(r3)).end();
    p.s0(csr_pop(r4)).end();
    p.s0(rdcfg(r5, 7, 6)).end();
    run(m, p);
    std::string name = variant == 0 ? "row_ptr to the end of memory: " : "values to the end of memory: ";
    check_eq(lane(m.vreg(2), 1), 0x4000, name + "last value");
    check_eq(m.preg(2), 0x2, name + "row end");
    check_eq(m.sreg(3), 1, name + "one row end");
    check_eq(m.sreg(5), 2, name + "ended without error");
  }
  {
    // one more row_ptr entry would pass the end of memory
    Model m;
    uint32_t rp = 0x40000 - 4 * 4;
    row_ptr(m, {0, 2, 2, 2}, rp);
    Program p;
    walk_setup(p, 1, 0, 4, rp, kCol, kVal);
    p.s0(csr_pop(r3)).end();
    p.s0(csr_pop(r4)).end();
    p.s0(rdcfg(r5, 7, 6)).end();
    run(m, p);
    check_eq(m.sreg(3), 1, "row_ptr past the end of memory: rows before emitted");
    check_eq(m.sreg(4), 0xFFFFFFFF, "row_ptr past the end of memory: then empty");
    check_eq(m.sreg(5), 6, "row_ptr past the end of memory: error");
  }
  {
    // the status is timing-dependent until a pop has completed after the end
    Model m;
    small_matrix(m);
    Program p;
    walk_setup(p, 1, 0, 10);
    p.s0(rdcfg(r5, 7, 6)).end();
    run(m, p);
    check(has_rule(m, 6), "walk status: read while the walk may run is flagged");
  }
}

// POPS BEFORE ANY WALK
// Every queue acts as after an ended walk: an empty chunk at once, and
// csr.pop returns all ones. Once a walk has been stopped by a mode write of
// 0, a pop is still undefined.
void pop_before_walk_cases() {
  {
    Model m;
    small_matrix(m);
    for (uint32_t r = 0; r < 16; ++r) put16(m, kY + 2 * r, 0xDEAD);
    Program p;
    p.s0(lui(r1, kX)).s1(lui(r2, kY)).end();
    p.s0(lui(r3, 0x5555)).s1(lui(r8, 0xFFFF)).end();
    p.alu(vbcast(v1, r3)).end();
    p.alu(vbcast(v2, r3)).end();
    p.alu(pfroms(p1, r8)).end();
    nops(p, 2);
    p.s0(csr_pop(r4)).end();
    p.ls(vgather_csr(v1, r1)).end();
    p.alu(csr_val(v2, p1)).end();
    nops(p, 1);
    p.s0(csr_pop(r5)).ls(vscatter_csr(v2, r2)).end();
    p.ls(vsync()).end();
    p.s0(rdcfg(r6, 7, 6)).end();
    p.s0(rdcfg(r7, 7, 9)).end();
    p.alu(ptos(r9, p1)).end();
    nops(p, 6);
    run(m, p);
    check(m.program_errors().empty(), "pop before any walk: legal program", first_error(m));
    check_eq(m.sreg(4), 0xFFFFFFFF, "pop before any walk: csr.pop all ones");
    check_eq(m.sreg(5), 0xFFFFFFFF, "pop before any walk: csr.pop beside a scatter");
    for (unsigned i = 0; i < 32; ++i) {
      check_eq(lane(m.vreg(1), i), 0, "pop before any walk: vgather.csr lane " + std::to_string(i));
      check_eq(lane(m.vreg(2), i), 0, "pop before any walk: csr.val lane " + std::to_string(i));
    }
    check_eq(m.sreg(9), 0, "pop before any walk: no row ends");
    check_eq(m.sreg(6), 0, "pop before any walk: status");
    check_eq(m.sreg(7), 0, "pop before any walk: row-number position");
    for (unsigned r = 0; r < 16; ++r) check_eq(get16(m, kY + 2 * r), 0xDEAD, "pop before any walk: y row " + std::to_string(r));
  }
  {
    Model m;
    small_matrix(m);
    Program p;
    walk_setup(p, 1, 0, 10);
    p.s0(cfgi(7, 0, 0)).end();
    p.s0(csr_pop(r3)).end();
    run(m, p);
    check(has_rule(m, 5), "csr.pop after a stopped walk is flagged");
  }
}

// READ-ONLY ARRAYS
// From the walk start until the model has seen every walking queue popped
// past its end, a kernel store to row_ptr[FIRST..END], or to col_idx and the
// values of the walk's nonzeros, is flagged. Bytes next to them are not.
struct StoreCase {
  const char* name;
  uint32_t mode;
  uint32_t address;
  bool strided;
  unsigned pops_before;       // csr.pop past the end of every walking queue first
  bool flagged;
};

void read_only_cases() {
  // Rows 3 to 8 of the small matrix: row_ptr[3..8] and nonzeros 3 to 68.
  const StoreCase cases[] = {
      {"row_ptr[FIRST]", 1, kRowPtr + 12, false, 0, true},
      {"row_ptr[END]", 1, kRowPtr + 32, false, 0, true},
      {"row_ptr below FIRST", 1, kRowPtr + 8, false, 0, false},
      {"row_ptr above END", 1, kRowPtr + 36, false, 0, false},
      {"col_idx of the first nonzero", 1, kCol + 6, false, 0, true},
      {"col_idx of the last nonzero", 1, kCol + 136, true, 0, true},
      {"col_idx before the walk's nonzeros", 1, kCol + 4, false, 0, false},
      {"value of a nonzero, strided", 1, kVal + 40, true, 0, true},
      {"value past the walk's nonzeros", 1, kVal + 138, false, 0, false},
      {"value after every queue ended", 1, kVal + 40, false, 1, false},
      {"JACC row of a nonzero", 2, kVal + 20 * 68 + 18, false, 0, true},
      {"JACC row past the walk", 2, kVal + 20 * 69, false, 0, false},
      {"col_idx in JACC mode", 2, kCol + 40, false, 0, false},
      {"JACC row after csr.pop past the end", 2, kVal + 20 * 10, true, 1, false},
  };
  for (const StoreCase& c : cases) {
    Model m;
    small_matrix(m);
    Program p;
    p.s0(lui(r1, c.address)).s1(lui(r2, 2)).end();
    p.alu(vbcast(v1, r2)).end();
    nops(p, 2);
    walk_setup(p, c.mode, 3, 8);
    if (c.pops_before) {
      p.s0(lui(r3, kX)).end();
      for (unsigned k = 0; k < 4; ++k) {
        if (c.mode == 1) p.s0(csr_pop(r4)).ls(vgather_csr(v2, r3)).alu(csr_val(v3, p3)).end();
        else p.s0(csr_pop(r4)).end();
      }
      p.ls(vsync()).end();
    }
    if (c.strided) p.ls(vsts(v1, r1, r2).pred(p0)).end();
    else p.ls(sh(r2, r1, 0)).end();
    p.ls(vsync()).end();
    if (c.mode == 2) {
      for (unsigned k = 0; k < 3; ++k) p.s0(csr_pop(r5)).end();
      nops(p, 2);
    }
    run(m, p);
    check(has_rule(m, 5) == c.flagged, std::string("read-only arrays: ") + c.name + (c.flagged ? " flagged" : " legal"),
          first_error(m));
  }

  // A store in the bundles just before the start is seen by the walk.
  Model m;
  small_matrix(m);
  Program p;
  p.s0(lui(r1, kCol + 6)).s1(lui(r2, 49)).end();
  p.s0(lui(r3, kX)).end();
  p.ls(sh(r2, r1, 0)).end();
  walk_setup(p, 1, 3, 8);
  p.ls(vgather_csr(v1, r3)).end();
  p.ls(vsync()).end();
  run(m, p);
  check(m.program_errors().empty(), "read-only arrays: a store before the start is legal", first_error(m));
  check_eq(lane(m.vreg(1), 0), 100 + 49, "read-only arrays: the walk sees the store before its start");
}

// JACC ROWS
uint16_t h(double value) {
  // exact fp16 encodings of the few values used below
  if (value == 0) return 0;
  int exponent = 0;
  double mantissa = std::frexp(std::fabs(value), &exponent);   // [0.5, 1)
  uint16_t sign = value < 0 ? 0x8000 : 0;
  int biased = exponent - 1 + 15;
  if (biased <= 0) return static_cast<uint16_t>(sign | static_cast<uint16_t>(std::ldexp(std::fabs(value), 24)));
  uint16_t fraction = static_cast<uint16_t>(std::ldexp(mantissa * 2 - 1, 10));
  return static_cast<uint16_t>(sign | biased << 10 | fraction);
}

VReg row_vector(const std::array<uint16_t, 10>& row) {
  VReg v{};
  for (unsigned i = 0; i < 10; ++i) {
    v[2 * i] = static_cast<uint8_t>(row[i]);
    v[2 * i + 1] = static_cast<uint8_t>(row[i] >> 8);
  }
  return v;
}

// Rows A: J0 = 1, J1 = 2, r = 0.5 and B: J8 = 3, r = -1.
void jacc_shape_cases() {
  for (unsigned shape = 0; shape < 3; ++shape) {
    Model m;
    m.set_vreg(10, row_vector({h(1), h(2), 0, 0, 0, 0, 0, 0, 0, h(0.5)}));
    m.set_vreg(11, row_vector({0, 0, 0, 0, 0, 0, 0, 0, h(3), h(-1)}));
    Program p;
    p.s0(cfgi(8, 0, shape)).end();
    p.alu(jacc_row(v10)).end();
    p.alu(jacc_row(v11)).end();
    p.alu(jacc_swap()).end();
    unsigned parts = shape == 0 ? 4 : shape == 1 ? 2 : 1;
    for (unsigned part = 0; part < parts; ++part) p.alu(jacc_rd(V{uint8_t(20 + part)}, part)).end();
    nops(p, 6);
    p.s0(rdcfg(r5, 8, 1)).end();
    run(m, p);
    std::string name = "jacc shape " + std::to_string(shape) + ": ";
    check(m.program_errors().empty(), name + "legal program", first_error(m));
    std::vector<uint32_t> values(16 * parts);
    for (unsigned part = 0; part < parts; ++part)
      for (unsigned j = 0; j < 16; ++j) values[16 * part + j] = element(m.vreg(20 + part), j);
    std::vector<uint32_t> want(16 * parts, 0);
    if (shape == 0) {
      want[0] = 0x3F800000;    // JtJ00 = 1
      want[1] = 0x40000000;    // JtJ01 = 2
      want[9] = 0x40800000;    // JtJ11 = 4
      want[44] = 0x41100000;   // JtJ88 = 9
      want[45] = 0x3F000000;   // Jtr0 = 0.5
      want[46] = 0x3F800000;   // Jtr1 = 1
      want[53] = 0xC0400000;   // Jtr8 = -3
    } else if (shape == 1) {
      want[0] = 0x3F800000;
      want[1] = 0x40000000;
      want[6] = 0x40800000;    // JtJ11 after the six entries of row 0
      want[21] = 0x3F000000;
      want[22] = 0x3F800000;
    } else {
      want[5] = 0x41100000;    // JtJ88
      want[8] = 0xC0400000;    // Jtr8
    }
    for (size_t i = 0; i < want.size(); ++i) check_eq(values[i], want[i], name + "value " + std::to_string(i));
    check_eq(m.sreg(5), 0, name + "status clear");
    check_eq(m.fp_status(), 0, name + "exact readout raises no flag");
  }
}

// ROUNDING
// Row A: J0 = 1 + 2^-10, J1 = 1, r = -1. Row B: J0 = 2^-14, J1 = 2^-12,
// r = -2^-14. JtJ00 = 1 + 2^-9 + 2^-20 + 2^-28, JtJ01 = 1 + 2^-10 + 2^-26,
// JtJ11 = 1 + 2^-24 (a tie), Jtr0 = -(1 + 2^-10 + 2^-28).
void jacc_rounding_cases() {
  Model m;
  m.set_vreg(10, row_vector({0x3C01, 0x3C00, 0, 0, 0, 0, 0, 0, 0, 0xBC00}));
  m.set_vreg(11, row_vector({0x0400, 0x0C00, 0, 0, 0, 0, 0, 0, 0, 0x8400}));
  Program p;
  p.alu(jacc_row(v10)).end();
  p.alu(jacc_row(v11)).end();
  p.alu(jacc_swap()).end();
  for (unsigned mode = 0; mode < 5; ++mode) {
    p.s0(cfgi(0, 0, mode)).end();
    p.alu(jacc_rd(V{uint8_t(20 + mode)}, 0)).end();
    p.alu(jacc_rd(V{uint8_t(25 + mode)}, 2)).end();
  }
  p.s0(cfgi(0, 0, 0)).end();
  p.alu(jacc_rd(v30, 3)).end();
  nops(p, 6);
  run(m, p);
  check(m.program_errors().empty(), "jacc rounding: legal program", first_error(m));
  //                      RNE         RTZ         RDN         RUP         RMM
  const uint32_t jtj00[5] = {0x3F804008, 0x3F804008, 0x3F804008, 0x3F804009, 0x3F804008};
  const uint32_t jtj01[5] = {0x3F802000, 0x3F802000, 0x3F802000, 0x3F802001, 0x3F802000};
  const uint32_t jtj11[5] = {0x3F800000, 0x3F800000, 0x3F800000, 0x3F800001, 0x3F800001};
  const uint32_t jtr0[5] = {0xBF802000, 0xBF802000, 0xBF802001, 0xBF802000, 0xBF802000};
  const char* names[5] = {"RNE", "RTZ", "RDN", "RUP", "RMM"};
  for (unsigned mode = 0; mode < 5; ++mode) {
    std::string name = std::string("jacc rounding ") + names[mode] + ": ";
    check_eq(element(m.vreg(20 + mode), 0), jtj00[mode], name + "JtJ00");
    check_eq(element(m.vreg(20 + mode), 1), jtj01[mode], name + "JtJ01");
    check_eq(element(m.vreg(20 + mode), 9), jtj11[mode], name + "JtJ11 tie");
    check_eq(element(m.vreg(25 + mode), 13), jtr0[mode], name + "Jtr0");
  }
  check_eq(m.fp_status(), 1, "jacc rounding: inexact only");
}

// SPECIAL BLOCKS
void jacc_special_cases() {
  {
    // NaN block, then a normal one behind it
    Model m;
    m.set_vreg(10, row_vector({h(1), 0, 0, 0, 0, 0, 0, 0x7E00, 0, h(1)}));
    m.set_vreg(11, row_vector({h(2), 0, 0, 0, 0, 0, 0, 0, 0, 0}));
    Program p;
    p.s0(cfgi(8, 0, 2)).end();
    p.alu(jacc_row(v11)).end();
    p.alu(jacc_row(v10)).end();
    p.alu(jacc_swap()).end();
    p.alu(jacc_row(v11)).end();
    p.alu(jacc_swap()).end();
    p.alu(jacc_rd(v20, 0)).end();
    p.alu(jacc_rd(v21, 0)).end();
    nops(p, 6);
    run(m, p);
    check(m.program_errors().empty(), "jacc NaN: legal program", first_error(m));
    for (unsigned j = 0; j < 9; ++j) check_eq(element(m.vreg(20), j), 0x7FC00000, "jacc NaN: value " + std::to_string(j));
    check_eq(element(m.vreg(20), 9), 0, "jacc NaN: zeros after the layout");
    check_eq(element(m.vreg(21), 0), 0, "jacc NaN: next block JtJ66 = 0");
    check_eq(m.fp_status(), 8, "jacc NaN: invalid");
  }
  {
    // only the entries of the shape at readout entry poison a block
    struct Case {
      unsigned shape;
      unsigned lane;
      uint16_t special;
      bool poisoned;
    };
    const Case cases[] = {{2, 3, 0x7E00, false}, {2, 0, 0x7C00, false}, {2, 8, 0xFC00, true},
                          {1, 8, 0x7C00, false}, {1, 6, 0x7D00, false}, {1, 5, 0x7E00, true},
                          {1, 9, 0x7C00, true},  {0, 6, 0x7D00, true},  {0, 0, 0xFE00, true}};
    for (const Case& c : cases) {
      std::string name = "jacc shape " + std::to_string(c.shape) + " special in entry " + std::to_string(c.lane) + ": ";
      std::array<uint16_t, 10> row = {h(1), h(2), h(1), h(1), h(1), h(1), h(3), h(1), h(1), h(0.5)};
      row[c.lane] = c.special;
      Model m;
      m.set_vreg(10, row_vector(row));
      m.set_vreg(11, row_vector({h(1), h(2), h(1), h(1), h(1), h(1), h(3), h(1), h(1), h(0.5)}));
      Program p;
      p.s0(cfgi(8, 0, c.shape)).end();
      p.alu(jacc_row(v10)).end();
      p.alu(jacc_swap()).end();
      p.alu(jacc_row(v11)).end();
      p.alu(jacc_swap()).end();
      unsigned parts = c.shape == 0 ? 4 : c.shape == 1 ? 2 : 1;
      for (unsigned part = 0; part < parts; ++part) p.alu(jacc_rd(V{uint8_t(20 + part)}, part)).end();
      for (unsigned part = 0; part < parts; ++part) p.alu(jacc_rd(V{uint8_t(24 + part)}, part)).end();
      nops(p, 6);
      run(m, p);
      check(m.program_errors().empty(), name + "legal program", first_error(m));
      unsigned values = c.shape == 0 ? 54 : c.shape == 1 ? 27 : 9;
      bool all_nan = true, any_nan = false;
      for (unsigned k = 0; k < values; ++k) {
        uint32_t value = element(m.vreg(20 + k / 16), k % 16);
        all_nan = all_nan && value == 0x7FC00000;
        any_nan = any_nan || value == 0x7FC00000;
      }
      check(c.poisoned ? all_nan : !any_nan, name + (c.poisoned ? "every value NaN" : "no value NaN"));
      if (values % 16) check_eq(element(m.vreg(20 + values / 16), values % 16), 0, name + "zero after the layout");
      check_eq(m.fp_status() & 8, c.poisoned ? 8 : 0, name + "invalid");
      // the clean block behind it (JtJ00 = 1, or JtJ66 = 9 in shape 2)
      check_eq(element(m.vreg(24), 0), c.shape == 2 ? 0x41100000 : 0x3F800000, name + "next block");
    }
  }
  {
    // rows taken under shape 0, block closed under shape 1
    Model m;
    m.set_vreg(10, row_vector({h(1), 0, 0, 0, 0, 0, 0, 0, 0x7E00, h(1)}));
    Program p;
    p.s0(cfgi(8, 0, 0)).end();
    p.alu(jacc_row(v10)).end();
    p.s0(cfgi(8, 0, 1)).end();
    p.alu(jacc_swap()).end();
    p.alu(jacc_rd(v20, 0)).end();
    p.alu(jacc_rd(v21, 1)).end();
    nops(p, 6);
    run(m, p);
    check(m.program_errors().empty(), "jacc shape at entry: legal program", first_error(m));
    check_eq(element(m.vreg(20), 0), 0x3F800000, "jacc shape at entry: shape 1 layout, J8 not read");
    check_eq(element(m.vreg(21), 5), 0x3F800000, "jacc shape at entry: Jtr0");
    check_eq(m.fp_status(), 0, "jacc shape at entry: no invalid");
  }
  {
    // infinite residual also poisons the block
    Model m;
    m.set_vreg(10, row_vector({h(1), 0, 0, 0, 0, 0, 0, 0, 0, 0x7C00}));
    Program p;
    p.alu(jacc_row(v10)).end();
    p.alu(jacc_swap()).end();
    p.alu(jacc_rd(v20, 0)).end();
    nops(p, 6);
    run(m, p);
    check_eq(element(m.vreg(20), 0), 0x7FC00000, "jacc infinity: NaN readout");
  }
  {
    // no block: nothing closed and no walk
    Model m;
    m.set_vreg(20, row_vector({1, 2, 3, 4, 5, 6, 7, 8, 9, 10}));
    m.set_vreg(10, row_vector({h(1), 0, 0, 0, 0, 0, 0, 0, 0, 0}));
    Program p;
    p.alu(jacc_row(v10)).end();
    p.alu(jacc_rd(v20, 0)).end();
    nops(p, 6);
    p.s0(rdcfg(r5, 8, 1)).end();
    p.s0(cfgi(8, 1, 0)).end();
    p.s0(rdcfg(r6, 8, 1)).end();
    run(m, p);
    for (unsigned j = 0; j < 16; ++j) check_eq(element(m.vreg(20), j), 0, "jacc no block: zero " + std::to_string(j));
    check_eq(m.sreg(5), 1, "jacc no block: status bit 0");
    check_eq(m.sreg(6), 0, "jacc no block: a write replaces the status");
    check(m.program_errors().empty(), "jacc no block: legal program", first_error(m));
  }
  {
    // the no-block bit lands six bundles after its jacc.rd
    Model m;
    Program p;
    p.alu(jacc_rd(v20, 0)).end();
    nops(p, 5);
    p.s0(rdcfg(r5, 8, 1)).end();
    p.s0(cfgi(8, 1, 2)).end();
    p.s0(rdcfg(r6, 8, 1)).end();
    run(m, p);
    check(m.program_errors().empty(), "jacc no-block landing: legal program", first_error(m));
    check_eq(m.sreg(5), 1, "jacc no-block landing: seen at issue + 6");
    check_eq(m.sreg(6), 2, "jacc no-block landing: replaced by a later write");
  }
  {
    // status read and written before the write point, both legal
    Model m;
    Program p;
    p.alu(jacc_rd(v20, 0)).end();
    nops(p, 2);
    p.s0(rdcfg(r5, 8, 1)).end();
    p.s0(cfgi(8, 1, 2)).end();
    p.s0(rdcfg(r6, 8, 1)).end();
    p.s0(rdcfg(r7, 8, 1)).end();
    nops(p, 2);
    run(m, p);
    check(m.program_errors().empty(), "jacc no-block landing: early read and write legal", first_error(m));
    check_eq(m.sreg(5), 0, "jacc no-block landing: clear before the write point");
    check_eq(m.sreg(6), 2, "jacc no-block landing: written value before the write point");
    check_eq(m.sreg(7), 3, "jacc no-block landing: ORed over the earlier write");
  }
  {
    // a readout that finds a block writes no status
    Model m;
    m.set_vreg(10, row_vector({h(1), 0, 0, 0, 0, 0, 0, 0, 0, 0}));
    Program p;
    p.s0(cfgi(8, 0, 2)).alu(jacc_row(v10)).end();
    p.alu(jacc_swap()).end();
    p.alu(jacc_rd(v20, 0)).end();
    p.s0(rdcfg(r5, 8, 1)).end();
    run(m, p);
    check(m.program_errors().empty(), "jacc readout with a block: status read at once is legal", first_error(m));
    check_eq(m.sreg(5), 0, "jacc readout with a block: status clear");
  }
  {
    // empty block by jacc.swap with no rows; subnormal and largest products
    Model m;
    m.set_vreg(10, row_vector({0x0001, 0x7BFF, 0, 0, 0, 0, 0, 0, 0, 0}));
    Program p;
    p.alu(jacc_swap()).end();
    p.alu(jacc_row(v10)).end();
    p.alu(jacc_swap()).end();
    for (unsigned part = 0; part < 4; ++part) p.alu(jacc_rd(V{uint8_t(20 + part)}, part)).end();
    p.alu(jacc_rd(v24, 0)).end();
    p.alu(jacc_rd(v25, 1)).end();
    nops(p, 6);
    run(m, p);
    check(m.program_errors().empty(), "jacc empty block: legal program", first_error(m));
    check_eq(element(m.vreg(20), 0), 0, "jacc empty block: zeros");
    check_eq(element(m.vreg(24), 0), 0x27800000, "jacc subnormal square: 2^-48");
    check_eq(element(m.vreg(24), 1), 0x3B7FE000, "jacc subnormal by largest: 65504 * 2^-24");
    check_eq(element(m.vreg(24), 9), 0x4F7FC004, "jacc largest square: 65504^2");
  }
  {
    // a block of 65537 rows sets the overflow bit and leaves its values open
    Model m;
    m.set_vreg(10, row_vector({h(1), 0, 0, 0, 0, 0, 0, 0, 0, 0}));
    Program p;
    Label last;
    p.s0(loopi(0, 65537, last)).end();
    p.bind(last);
    p.alu(jacc_row(v10)).end();
    p.alu(jacc_swap()).end();
    p.s0(rdcfg(r5, 8, 1)).end();
    p.alu(jacc_rd(v20, 0)).end();
    nops(p, 6);
    p.s0(done()).end();
    p.finish();
    m.load_bank(0, 0, p.words());
    m.start(0, 0);
    bool open_values = false;
    for (unsigned i = 0; i < 70000 && !m.stopped(); ++i) {
      StepResult r = m.step();
      for (const Write& w : r.writes) open_values = open_values || (w.kind == WriteKind::vreg && w.any_data);
    }
    check_eq(m.sreg(5), 2, "jacc overflow: status bit 1 after 65537 rows");
    check(open_values, "jacc overflow: readout values are not checked");
  }
  {
    // latency: jacc.rd's result is read five bundles later
    Model m;
    Program p;
    p.alu(jacc_swap()).end();
    p.alu(jacc_rd(v20, 0)).end();
    nops(p, 4);
    p.alu(vmov(v21, v20)).end();
    run(m, p);
    check(has_rule(m, 1), "jacc.rd: read after five bundles is flagged");
  }
}

// JACC-MODE WALK
// Rows 0 to 5: row 0 empty, row 1 two JACC rows, rows 2 empty, row 3 one,
// rows 4 and 5 empty at the end.
void jacc_walk_cases() {
  Model m;
  row_ptr(m, {0, 0, 2, 2, 3, 3, 3});
  const std::array<std::array<uint16_t, 10>, 3> rows = {{
      {h(1), h(2), 0, 0, 0, 0, 0, 0, 0, h(0.5)},
      {0, 0, 0, 0, 0, 0, 0, 0, h(3), h(-1)},
      {h(-2), 0, 0, 0, 0, 0, 0, 0, 0, h(1)},
  }};
  for (unsigned k = 0; k < 3; ++k)
    for (unsigned e = 0; e < 10; ++e) put16(m, kVal + 20 * k + 2 * e, rows[k][e]);
  Program p;
  walk_setup(p, 2, 0, 6);
  p.s0(csr_pop(r3)).end();
  for (unsigned part = 0; part < 4; ++part) p.alu(jacc_rd(V{uint8_t(20 + part)}, part)).end();
  p.alu(jacc_rd(v24, 0)).end();
  p.alu(jacc_rd(v25, 1)).end();
  p.alu(jacc_rd(v26, 2)).end();
  p.s0(csr_pop(r4)).alu(jacc_rd(v27, 3)).end();
  p.s0(csr_pop(r5)).end();
  p.alu(jacc_rd(v28, 0)).end();
  nops(p, 6);
  p.s0(rdcfg(r6, 8, 1)).end();
  p.s0(rdcfg(r7, 7, 6)).end();
  p.s0(rdcfg(r8, 7, 9)).end();
  p.s0(rdcfg(r9, 7, 8)).end();
  p.s0(rdcfg(r10, 7, 7)).end();
  run(m, p);
  check(m.program_errors().empty(), "jacc walk: legal program", first_error(m));
  check_eq(m.sreg(9), 3, "jacc walk: value position counts the rows sent");
  check_eq(m.sreg(10), 0, "jacc walk: index position stays 0");
  check_eq(m.sreg(3), 1, "jacc walk: first block is row 1");
  check_eq(m.sreg(4), 3, "jacc walk: second block is row 3");
  check_eq(m.sreg(5), 0xFFFFFFFF, "jacc walk: all ones after the end");
  check_eq(element(m.vreg(20), 0), 0x3F800000, "jacc walk: block 1 JtJ00");
  check_eq(element(m.vreg(22), 12), 0x41100000, "jacc walk: block 1 JtJ88");
  check_eq(element(m.vreg(23), 5), 0xC0400000, "jacc walk: block 1 Jtr8");
  check_eq(element(m.vreg(24), 0), 0x40800000, "jacc walk: block 3 JtJ00 = 4");
  check_eq(element(m.vreg(26), 13), 0xC0000000, "jacc walk: block 3 Jtr0 = -2");
  check_eq(element(m.vreg(28), 0), 0, "jacc walk: no block after the end");
  check_eq(m.sreg(6), 1, "jacc walk: no-block status");
  check_eq(m.sreg(7), 2, "jacc walk: walk ended");
  check_eq(m.sreg(8), 2, "jacc walk: row-number position");

  // A new descriptor written after the end is not the ended walk's.
  Model next;
  row_ptr(next, {0, 0, 2, 2, 3, 3, 3});
  Program n;
  walk_setup(n, 2, 0, 6);
  for (unsigned k = 0; k < 3; ++k) n.s0(csr_pop(R{uint8_t(3 + k)})).end();
  for (unsigned k = 0; k < 8; ++k) n.alu(jacc_rd(V{uint8_t(20 + k % 4)}, k % 4)).end();
  walk_setup(n, 1, 0, 1);
  n.alu(jacc_row(v1)).end();
  run(next, n);
  check(next.program_errors().empty(), "jacc walk: a descriptor written after the end", first_error(next));

  // Read before the last block has been sent, the position depends on timing.
  Model early;
  row_ptr(early, {0, 0, 2, 2, 3, 3, 3});
  Program q;
  walk_setup(q, 2, 0, 6);
  q.s0(csr_pop(r3)).end();
  q.s0(rdcfg(r9, 7, 8)).end();
  run(early, q);
  check(has_rule(early, 6), "jacc walk: value position read mid-walk is flagged");
}

// SPMV AGAINST SCIPY
// A random fp16 matrix through the usual kernel: vgather.csr, csr.val,
// fmul, vsegsum with the row ends and vscatter.csr. The matrix, x and the
// model's y go to a file that a SciPy script checks against the float64
// product.
void spmv_dump(const char* path) {
  Model m;
  std::mt19937 rng(11);
  const uint32_t rows = 300, columns = 200;
  std::vector<uint32_t> pointer = {0};
  std::vector<uint16_t> column, value;
  for (uint32_t r = 0; r < rows; ++r) {
    uint32_t count = rng() % 7 == 0 ? 0 : 16 + rng() % 30;
    for (uint32_t k = 0; k < count; ++k) {
      column.push_back(static_cast<uint16_t>(rng() % columns));
      value.push_back(static_cast<uint16_t>((rng() & 0x8000) | (13 + rng() % 4) << 10 | (rng() & 0x3FF)));
    }
    pointer.push_back(static_cast<uint32_t>(column.size()));
  }
  const uint32_t rp = 0x10000, col = 0x12000, val = 0x18000, x = 0x1E000, y = 0x1F000;
  row_ptr(m, pointer, rp);
  for (size_t k = 0; k < column.size(); ++k) {
    put16(m, col + 2 * static_cast<uint32_t>(k), column[k]);
    put16(m, val + 2 * static_cast<uint32_t>(k), value[k]);
  }
  std::vector<uint16_t> xs(columns);
  for (uint32_t c = 0; c < columns; ++c) {
    xs[c] = static_cast<uint16_t>((rng() & 0x8000) | (13 + rng() % 4) << 10 | (rng() & 0x3FF));
    put16(m, x + 2 * c, xs[c]);
  }
  for (uint32_t r = 0; r < rows; ++r) put16(m, y + 2 * r, 0);

  uint32_t chunks = static_cast<uint32_t>((column.size() + 31) / 32);
  Program p;
  walk_setup(p, 1, 0, rows, rp, col, val);
  p.s0(lui(r1, x)).s1(lui(r2, y)).end();
  p.alu(vsegclr()).end();
  Label last;
  p.s0(loopi(0, chunks, last)).end();
  p.ls(vgather_csr(v1, r1)).alu(csr_val(v2, p1)).end();
  nops(p, 1);
  p.fma(fmul_h(v3, v1, v2)).end();
  nops(p, 5);
  p.alu(vsegsum(v4, v3, p1, 2)).end();
  nops(p, 15);
  p.bind(last);
  p.ls(vscatter_csr(v4, r2)).end();
  p.ls(vsync()).end();
  run(m, p, 1000000);
  check(m.program_errors().empty(), "spmv kernel: legal program", first_error(m));
  check(m.stopped(), "spmv kernel: ran to done");

  std::ofstream out(path);
  out << rows << " " << columns << "\n";
  for (uint32_t v : pointer) out << v << " ";
  out << "\n";
  for (uint16_t c : column) out << c << " ";
  out << "\n";
  for (uint16_t v : value) out << v << " ";
  out << "\n";
  for (uint16_t v : xs) out << v << " ";
  out << "\n";
  for (uint32_t r = 0; r < rows; ++r) out << get16(m, y + 2 * r) << " ";
  out << "\n";
  check(out.good(), "spmv kernel: dump written");
}

// JACC AGAINST EXACT SUMS
// Random blocks in every shape and rounding mode, rows loaded with vld and
// fed by jacc.row, with subnormal, large and signed entries. Each block's
// rows and readout go to the file for an exact check in Python.
void jacc_dump(const char* path) {
  std::mt19937 rng(23);
  auto entry = [&]() -> uint16_t {
    switch (rng() % 6) {
      case 0: return static_cast<uint16_t>((rng() & 0x8000) | (rng() & 0x3FF));   // subnormal
      case 1: return static_cast<uint16_t>((rng() & 0x8000) | (25 + rng() % 6) << 10 | (rng() & 0x3FF));
      case 2: return 0;
      default: return static_cast<uint16_t>((rng() & 0x8000) | (1 + rng() % 30) << 10 | (rng() & 0x3FF));
    }
  };
  std::ofstream out(path, std::ios::app);
  for (unsigned shape = 0; shape < 3; ++shape)
    for (unsigned mode = 0; mode < 5; ++mode) {
      Model m;
      const uint32_t rows_at = 0x4000;
      unsigned count = 1 + rng() % 40;
      std::vector<std::array<uint16_t, 10>> rows(count);
      for (unsigned k = 0; k < count; ++k)
        for (unsigned e = 0; e < 10; ++e) {
          rows[k][e] = entry();
          put16(m, rows_at + 20 * k + 2 * e, rows[k][e]);
        }
      Program p;
      p.s0(cfgi(8, 0, shape)).end();
      p.s0(cfgi(0, 0, mode)).end();
      for (unsigned k = 0; k < count; ++k) {
        p.ls(vld_ext(v10, r0, static_cast<int32_t>(rows_at + 20 * k))).end();
        nops(p, 4);
        p.alu(jacc_row(v10)).end();
      }
      p.alu(jacc_swap()).end();
      unsigned parts = shape == 0 ? 4 : shape == 1 ? 2 : 1;
      for (unsigned part = 0; part < parts; ++part) p.alu(jacc_rd(V{uint8_t(20 + part)}, part)).end();
      nops(p, 6);
      run(m, p);
      check(m.program_errors().empty(), "jacc exact dump: legal program", first_error(m));
      out << shape << " " << mode << " " << count << "\n";
      for (const auto& row : rows) {
        for (uint16_t e : row) out << e << " ";
        out << "\n";
      }
      char text[16];
      for (unsigned part = 0; part < parts; ++part)
        for (unsigned j = 0; j < 16; ++j) {
          std::snprintf(text, sizeof text, "%08x ", element(m.vreg(20 + part), j));
          out << text;
        }
      out << "\n";
    }
  check(out.good(), "jacc exact dump: written");
}

}  // namespace

int main(int argc, char** argv) {
  spmv_chunk_cases();
  spmv_scatter_cases();
  spmv_shared_pop_cases();
  spmv_first_cases();
  descriptor_during_walk_cases();
  error_cases();
  pop_before_walk_cases();
  read_only_cases();
  jacc_shape_cases();
  jacc_rounding_cases();
  jacc_special_cases();
  jacc_walk_cases();
  if (argc > 1) {
    spmv_dump(argv[1]);
    jacc_dump(argv[1]);
  }
  std::printf("sparse: %u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
