#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "preempt.h"
#include "preempt_common.h"
#include "schedule.h"
#include "spmv_program.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kX = 0x4000;             // 4096 fp16 columns
constexpr uint32_t kY = 0x8000;
constexpr uint32_t kResults = 0x9F00;
constexpr uint32_t kColumns = 4096;
constexpr uint32_t kFarColumns = 2048;      // columns from here on hold a large x
constexpr int kFarX = 64;
constexpr uint32_t kIrqWalkError = 1u << 7;
constexpr uint32_t kEntryB = 0x1000;

// WALKS
// Values and x are small integers, so every product and partial sum of a
// row is exact in fp16 and a nonzero counted twice or dropped changes its
// row's sum. Columns at or above kFarColumns meet a large x, so an entry of
// another walk that leaks into a sum is seen as well.
struct Walk {
  uint32_t rp_base = 0, col_base = 0, val_base = 0;
  std::vector<uint32_t> pointer{0};
  std::vector<uint16_t> column, value;
  std::vector<int> sum;
  uint32_t error_row = ~0u;                 // first failing row, or none

  uint32_t rows() const { return static_cast<uint32_t>(pointer.size()) - 1; }
  uint32_t emitted_rows() const { return std::min(rows(), error_row); }
  uint32_t emitted_nonzeros() const { return pointer[emitted_rows()]; }
  uint32_t chunks() const { return (emitted_nonzeros() + 31) / 32; }
};

// PLANTED FAULTS
// PDS_CSR_PLANT names a fault that these tests plant in their own data or
// program, so that each check can be seen to fail. It is never set in the
// test runs.
bool planted(const char* name) {
  const char* value = std::getenv("PDS_CSR_PLANT");
  return value && std::string(value) == name;
}

int x_of(uint32_t column, const std::vector<int>& x) { return column >= kFarColumns ? kFarX : x[column]; }

void add_row(Harness& h, Walk& w, uint32_t count, bool far, int low_value, int high_value, const std::vector<int>& x) {
  std::vector<uint32_t> picked;
  uint32_t base = far ? kFarColumns : 0;
  while (picked.size() < count) {
    uint32_t c = base + static_cast<uint32_t>(h.rng() % kFarColumns);
    if (std::find(picked.begin(), picked.end(), c) == picked.end()) picked.push_back(c);
  }
  std::sort(picked.begin(), picked.end());
  int sum = 0;
  for (uint32_t c : picked) {
    int a = low_value + static_cast<int>(h.rng() % static_cast<uint64_t>(high_value - low_value + 1));
    w.column.push_back(static_cast<uint16_t>(c));
    w.value.push_back(half_of(a));
    sum += a * x_of(c, x);
  }
  w.sum.push_back(sum);
  w.pointer.push_back(static_cast<uint32_t>(w.column.size()));
}

// The row_ptr entry of row + 1 falls below that of row, so row fails.
void break_row(Walk& w, uint32_t row) {
  w.pointer[row + 1] = w.pointer[row] - 1;
  w.error_row = row;
}

std::vector<int> random_x(Harness& h) {
  std::vector<int> x(kFarColumns);
  for (int& v : x) v = 1 + static_cast<int>(h.rng() % 4);
  return x;
}

void put_walk(Image& image, const Walk& w) {
  for (size_t r = 0; r < w.pointer.size(); ++r) image.put32(w.rp_base + 4 * static_cast<uint32_t>(r), w.pointer[r]);
  image.touch(w.rp_base, w.rp_base + 4 * static_cast<uint32_t>(w.pointer.size()));
  for (size_t k = 0; k < w.column.size(); ++k) {
    image.put16(w.col_base + 2 * static_cast<uint32_t>(k), w.column[k]);
    image.put16(w.val_base + 2 * static_cast<uint32_t>(k), w.value[k]);
  }
  uint32_t bytes = 2 * static_cast<uint32_t>(w.column.size());
  image.touch(w.col_base, w.col_base + bytes);
  image.touch(w.val_base, w.val_base + bytes);
}

void put_x_and_y(Image& image, const std::vector<int>& x, uint32_t rows) {
  for (uint32_t c = 0; c < kColumns; ++c) image.put16(kX + 2 * c, half_of(x_of(c, x)));
  image.touch(kX, kX + 2 * kColumns);
  for (uint32_t r = 0; r < rows; ++r) image.put16(kY + 2 * r, 0xBEEF);
  image.touch(kY, kY + 2 * rows);
  image.touch(kResults, kResults + 0x40);
}

// Rows before the failing row hold their exact sums, and the rows from it
// on keep the zero that the kernel cleared them to.
bool check_y(Harness& h, pds::Model* model, const Walk& w, uint32_t rows, const std::string& what) {
  for (uint32_t r = 0; r < rows; ++r) {
    uint16_t want = r < w.emitted_rows() ? half_of(w.sum[r]) : 0;
    uint16_t seen = 0;
    if (model) {
      seen = model_half(*model, kY + 2 * r);
    } else {
      uint32_t word = 0;
      if (!h.read32(kVmBase + kY + 2 * (r & ~1u), word)) return false;
      seen = static_cast<uint16_t>(word >> (16 * (r & 1)));
    }
    if (seen != want) {
      std::string expected = r < w.emitted_rows() ? "the exact sum " + std::to_string(w.sum[r]) : "row not emitted";
      return h.fail(what + ": y row " + std::to_string(r) + " is " + hex_text(seen) + ", expected " + hex_text(want) +
                    " (" + expected + ")");
    }
  }
  return true;
}

// The tail of the walk's scalar results: a pop after the end, the walk
// status and the three queue positions.
bool check_tail(Harness& h, pds::Model& model, const Walk& w, const std::string& what) {
  const uint32_t status = w.error_row < w.rows() ? 6 : 2;
  const uint32_t want[5] = {0xFFFFFFFFu, status, w.chunks(), w.chunks(), w.chunks()};
  const char* name[5] = {"csr.pop after the end", "walk status", "index position", "value position",
                         "row-number position"};
  for (unsigned k = 0; k < 5; ++k) {
    uint32_t seen = model_word(model, kResults + 4 * k);
    if (seen != want[k]) {
      return h.fail(what + ": " + name[k] + " " + std::to_string(seen) + ", expected " + std::to_string(want[k]));
    }
  }
  return true;
}

// KERNEL PIECES
void configure_walk(Program& p, const Walk& w, bool loads) {
  const uint32_t fields[5] = {w.rp_base, w.col_base, w.val_base, 0, w.rows()};
  for (unsigned f = 0; f < 5; ++f) {
    if (loads) {
      p.s0(cfgi(7, f + 1, fields[f])).ls(vld(v26, r9, f % 2 ? 32 : 0)).end();
    } else {
      p.s0(cfgi(7, f + 1, fields[f])).end();
    }
  }
}

uint32_t nop_bundle(Program& p) { return p.s0(nop()).end(); }

// One chunk at a time, with the latencies of the ops kept by padding.
void chunk_bundles(Program& p, std::vector<uint32_t>& addresses) {
  addresses.push_back(p.ls(vgather_csr(v1, r1)).alu(csr_val(v7, p1)).end());
  for (int k = 0; k < 2; ++k) addresses.push_back(nop_bundle(p));
  addresses.push_back(p.fma(fmul_h(v9, v1, v7)).end());
  for (int k = 0; k < 6; ++k) addresses.push_back(nop_bundle(p));
  addresses.push_back(p.alu(vsegsum(v16, v9, p1, 2)).end());
  for (int k = 0; k < 15; ++k) addresses.push_back(nop_bundle(p));
  addresses.push_back(p.ls(vscatter_csr(v16, r2)).end());
}

void tail_bundles(Program& p) {
  p.ls(vsync()).end();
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
}

void clear_y(Program& p, uint32_t rows) {
  for (uint32_t offset = 0; offset < 2 * rows; offset += 64) p.ls(vst_ext(v0, r2, static_cast<int32_t>(offset))).end();
}

// KERNEL B
// Slot 1 overwrites the registers kernel A uses and runs its own walk of four
// rows, popped once, so a resumed A must restore its walk.
constexpr uint32_t kOtherRowPtr = 0x30000;
constexpr uint32_t kOtherColumns = 0x30400;
constexpr uint32_t kOtherValues = 0x30800;
constexpr uint32_t kOtherX = 0x31000;
constexpr uint32_t kOtherY = 0x31800;
constexpr uint32_t kOtherOut = 0x32000;
constexpr uint32_t kOtherRows = 4;

std::vector<uint32_t> build_other() {
  Program p;
  p.set_origin(kEntryB);
  p.bundle().s0(lui(r1, kOtherX)).s1(lui(r2, kOtherY)).end();
  p.s0(lui(r3, kOtherOut)).s1(lui(r5, 0x3C003C00u)).end();
  p.s0(lui(r9, 0x55555555u)).s1(lui(r4, 0x7BFF7BFFu)).end();
  for (uint8_t v = 0; v < 27; ++v) p.alu(vbcast(V{v}, v % 2 ? r5 : r4)).end();
  p.alu(pfroms(p1, r9)).end();
  p.s0(cfgi(7, 1, kOtherRowPtr)).end();
  p.s0(cfgi(7, 2, kOtherColumns)).end();
  p.s0(cfgi(7, 3, kOtherValues)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, kOtherRows)).alu(vsegclr()).end();
  p.s0(cfgi(7, 0, 1)).end();
  p.ls(vgather_csr(v1, r1)).alu(csr_val(v7, p1)).end();
  pad(p, 2);
  p.fma(fmul_h(v9, v1, v7)).end();
  pad(p, 6);
  p.alu(vsegsum(v16, v9, p1, 2)).end();
  pad(p, 15);
  p.ls(vscatter_csr(v16, r2)).end();
  p.ls(vsync()).end();
  p.ls(vst(v16, r3, 0)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

void put_other(Harness& h, Image& image) {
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
  image.touch(kOtherOut, kOtherOut + 0x40);
}

// PREEMPTION OF A PIPELINED SPMV WITH LOADS
// The SpMV schedule of the kernel tests, with a unit-stride load in the one
// free LS slot of every chunk period. The loads alternate between two
// 64-byte lines of the index array, so between them they cover all 16 banks
// and the walk's line reads wait behind them on the fixed path.
constexpr uint32_t kLoadsRows = 300;

std::vector<uint32_t> build_spmv_loads(const Walk& w, Schedule& schedule) {
  SpmvKernel kernel;
  kernel.x = kX;
  kernel.y = kY;
  kernel.results = kResults;
  kernel.rp_base = w.rp_base;
  kernel.col_base = w.col_base;
  kernel.val_base = w.val_base;
  kernel.rows = w.rows();
  kernel.chunks = w.chunks();
  kernel.registers = SpmvRegisters::low_gathers;
  kernel.loads = true;
  return build_spmv_kernel(kernel, schedule);
}

bool preempt_spmv_loads(Harness& h) {
  h.set_base_core(false);
  std::vector<int> x = random_x(h);
  Walk w;
  w.rp_base = 0x1C000;
  w.col_base = 0x10000;
  w.val_base = 0x20000;
  for (uint32_t r = 0; r < kLoadsRows; ++r) {
    uint32_t count = (r + 2 >= kLoadsRows || h.rng() % 12 == 0) ? 0 : 16 + static_cast<uint32_t>(h.rng() % 17);
    add_row(h, w, count, false, 1, 4, x);
  }
  Image image;
  put_walk(image, w);
  if (planted("wrong_value")) image.put16(w.val_base, half_of(5));
  put_x_and_y(image, x, kLoadsRows);
  put_other(h, image);
  if (!load_image(h, image)) return false;

  Schedule schedule;
  std::vector<uint32_t> kernel = build_spmv_loads(w, schedule);
  if (!h.load_program(0, 0, kernel) || !h.load_program(1, kEntryB, build_other())) return false;
  if (!h.write32(kRegEntry1, kEntryB)) return false;
  h.model().set_entry(1, kEntryB);

  TimedBody body{"body", folded_body(schedule)};
  if (body.positions.size() != kSpmvPeriod * kSpmvBodyChunks) {
    return h.fail("loop body of " + std::to_string(body.positions.size()) + " bundles");
  }

  pds::Model copy = h.model();
  if (!run_model_copy(h, copy, 400000)) return false;
  if (!check_y(h, &copy, w, kLoadsRows, "uninterrupted model run") || !check_tail(h, copy, w, "uninterrupted model run")) {
    return false;
  }
  if (!check_program(h, 400000) || !check_program(h, 10000, 1, kEntryB)) return false;

  KernelSwitch kernel_switch(h, kEntryB);
  TimedSweep sweep(h, kernel_switch, {body});
  auto check_run = [&](unsigned run) {
    std::string what = "run " + std::to_string(run);
    if (!h.compare_vm(kY, 2 * kLoadsRows) || !h.compare_vm(kResults, 20) || !h.compare_vm(kOtherOut, 0x40)) return false;
    if (!compare_with_run(h, copy, kY, 2 * kLoadsRows, what + ", y")) return false;
    if (!compare_with_run(h, copy, kResults, 20, what + ", walk positions")) return false;
    return check_y(h, nullptr, w, kLoadsRows, what);
  };
  bool ok = sweep.run(check_run);
  std::printf("preempt_spmv_loads: %zu aimed runs, %u on their bundle, %u switches, %u runs off the recorded timing, "
              "kernel A alone %llu cycles, worst switch %llu cycles\n",
              sweep.attempts().size(), sweep.hits(), sweep.switches(), sweep.diverged(),
              static_cast<unsigned long long>(sweep.recorded_cycles()),
              static_cast<unsigned long long>(kernel_switch.worst_switch()));
  return ok;
}

// NEW WALK RIGHT AFTER A WALK ERROR
// A walk fails at row 3 while unit-stride loads to its own index and value
// lines keep its line reads waiting. The kernel pops its one chunk from the
// row-number queue and then the empty chunk after the end, which
// leaves the index and value queues full of the failing walk's entries.
// After a delay that each run moves by one bundle, the next walk is written
// and started. The failing walk's columns all meet the large x, so any of
// its entries in the new walk's queues changes a sum. A run counts as right
// after the error when the new mode write issues at most kCloseCycles
// cycles after the error interrupt, within the wait of an aged read.
constexpr uint32_t kNewRows = 48;
constexpr unsigned kDelays = 24;
constexpr int64_t kCloseCycles = 16;

std::vector<uint32_t> build_restart(const Walk& failing, const Walk& next, unsigned delay, uint32_t& restart_pc) {
  Program p;
  p.bundle().s0(lui(r1, kX)).s1(lui(r2, kY)).end();
  p.s0(lui(r3, kResults)).s1(lui(r9, failing.col_base)).end();
  p.s0(lui(r10, failing.val_base)).alu(vbcast(v0, r0)).end();
  pad(p, 1);
  clear_y(p, kNewRows);

  configure_walk(p, failing, true);
  p.s0(cfgi(7, 0, 1)).ls(vld(v26, r9, 0)).end();
  p.s0(csr_pop(r11)).ls(vld(v26, r10, 0)).end();
  p.s0(csr_pop(r12)).ls(vld(v26, r9, 32)).end();
  for (unsigned k = 0; k < delay; ++k) p.ls(vld(v26, k % 4 < 2 ? r10 : r9, k % 2 ? 0 : 32)).end();
  if (!planted("old_walk")) configure_walk(p, next, true);
  restart_pc = p.s0(cfgi(7, 0, 1)).ls(vld(v26, r10, 32)).alu(vsegclr()).end();

  std::vector<uint32_t> unused;
  for (uint32_t j = 0; j < next.chunks(); ++j) chunk_bundles(p, unused);
  p.ls(sw(r11, r3, 20)).end();
  p.ls(sw(r12, r3, 24)).end();
  tail_bundles(p);
  p.finish();
  return p.words();
}

bool csr_restart_after_error(Harness& h) {
  h.set_base_core(false);
  std::vector<int> x = random_x(h);
  Walk failing;
  failing.rp_base = 0x1C000;
  failing.col_base = 0x10000;
  failing.val_base = 0x20000;
  for (uint32_t r = 0; r < 12; ++r) add_row(h, failing, r < 3 ? 8 : 24, true, 1, 4, x);
  break_row(failing, 3);
  Walk next;
  next.rp_base = 0x1D000;
  next.col_base = 0x12000;
  next.val_base = 0x22000;
  for (uint32_t r = 0; r < kNewRows; ++r) add_row(h, next, r % 9 == 4 ? 0 : 4 + static_cast<uint32_t>(h.rng() % 13), false, 1, 4, x);

  Image image;
  put_walk(image, failing);
  put_walk(image, next);
  put_x_and_y(image, x, kNewRows);
  if (!load_image(h, image)) return false;

  unsigned close = 0, before = 0, after = 0;
  int64_t nearest = -1;
  for (unsigned delay = 0; delay < kDelays; ++delay) {
    std::string what = "delay " + std::to_string(delay);
    uint32_t restart_pc = 0;
    std::vector<uint32_t> words = build_restart(failing, next, delay, restart_pc);
    h.done_events = 0;
    if (!h.load_program(0, 0, words)) return false;
    pds::Model copy = h.model();
    if (!run_model_copy(h, copy, 200000)) return false;
    if (!check_y(h, &copy, next, kNewRows, what + ", model run") || !check_tail(h, copy, next, what + ", model run")) {
      return false;
    }
    if (!check_program(h, 200000)) return false;

    // The first rise of irq_o is the walk error, because done comes last.
    uint64_t error_cycle = 0, restart_cycle = 0;
    h.issue_observer = [&](unsigned pc) {
      if (pc == restart_pc && !restart_cycle) restart_cycle = h.cycle();
    };
    if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault | kIrqWalkError)) return false;
    if (!h.start_kernel(0, 0)) return false;
    bool ran = h.run_until(
        [&] {
          if (!error_cycle && h.top_irq()) error_cycle = h.cycle();
          return h.done_events != 0;
        },
        400000, "done of " + what);
    h.issue_observer = nullptr;
    if (!ran) return false;
    uint32_t irq = 0;
    if (!h.read32(kRegIrqStatus, irq)) return false;
    if (irq & kIrqFault) return h.fail(what + ": the kernel faulted, cause " + std::to_string(h.last_fault_cause));
    if (!(irq & kIrqWalkError)) return h.fail(what + ": no walk error interrupt from the failing walk");
    if (!h.finish_kernel()) return false;
    if (!h.compare_vm(kY, 2 * kNewRows) || !h.compare_vm(kResults, 28)) return false;
    if (!check_y(h, nullptr, next, kNewRows, what)) return false;
    if (model_word(h.model(), kResults + 20) != 3 || model_word(h.model(), kResults + 24) != 0xFFFFFFFFu) {
      return h.fail(what + ": the failing walk's pops returned " + std::to_string(model_word(h.model(), kResults + 20)) +
                    " and " + std::to_string(model_word(h.model(), kResults + 24)) + ", expected 3 row ends and all ones");
    }

    int64_t distance = static_cast<int64_t>(restart_cycle) - static_cast<int64_t>(error_cycle);
    if (!restart_cycle || !error_cycle) return h.fail(what + ": restart or error interrupt not seen");
    if (distance <= 0) {
      ++before;
    } else if (distance <= kCloseCycles) {
      ++close;
      if (nearest < 0 || distance < nearest) nearest = distance;
    } else {
      ++after;
    }
  }
  std::printf("csr_restart_after_error: %u delays, %u restarts before the error interrupt, %u within %lld cycles after "
              "it (nearest %lld), %u later\n",
              kDelays, before, close, static_cast<long long>(kCloseCycles), static_cast<long long>(nearest), after);
  if (!close) return h.fail("no run started the new walk within " + std::to_string(kCloseCycles) + " cycles of the error");
  return true;
}

// WALK ERROR INSIDE A PREFETCHED ROW_PTR LINE
// The rows before the failing row are short, so the failing row_ptr entry
// sits in the second row_ptr line, which the walk reads ahead, and the
// queues run into the error long before the kernel pops. The kernel waits
// in a delay loop before its first pop, then pops the emitted chunks one
// by one. Every row before the failing row must come out whole and no row
// from it on.
constexpr uint32_t kErrorRows = 32;
constexpr unsigned kDelayPasses = 150;

struct ErrorKernel {
  std::vector<uint32_t> words;
  std::vector<uint32_t> addresses;          // walk start to the last scatter
};

ErrorKernel build_error_kernel(const Walk& w) {
  ErrorKernel kernel;
  Program p;
  Label delay_last;
  p.bundle().s0(lui(r1, kX)).s1(lui(r2, kY)).end();
  p.s0(lui(r3, kResults)).alu(vbcast(v0, r0)).end();
  pad(p, 1);
  clear_y(p, kErrorRows);
  configure_walk(p, w, false);
  kernel.addresses.push_back(p.s0(cfgi(7, 0, 1)).alu(vsegclr()).end());

  kernel.addresses.push_back(p.s0(loopi(0, kDelayPasses, delay_last)).end());
  kernel.addresses.push_back(nop_bundle(p));
  p.bind(delay_last);
  kernel.addresses.push_back(p.s1(nop()).end());

  for (uint32_t j = 0; j < w.chunks(); ++j) chunk_bundles(p, kernel.addresses);
  tail_bundles(p);
  p.finish();
  kernel.words = p.words();
  return kernel;
}

Walk make_error_walk(Harness& h, std::vector<int>& x) {
  x = random_x(h);
  Walk w;
  w.rp_base = 0x1C000;
  w.col_base = 0x10000;
  w.val_base = 0x20000;
  // The failing entry row_ptr[bad + 1] is entry 9 to 14, inside the second line.
  uint32_t bad = 8 + static_cast<uint32_t>(h.rng() % 6);
  for (uint32_t r = 0; r < kErrorRows; ++r) {
    uint32_t count = r < bad ? (r % 5 == 3 ? 0 : 5 + static_cast<uint32_t>(h.rng() % 5)) : 20;
    add_row(h, w, count, false, 1, 4, x);
  }
  break_row(w, bad);
  return w;
}

// The walk as loaded, which a planted fault makes differ from the one the
// checks expect: no failing row at all, or the last non-empty row before
// the failing row failing instead.
Walk loaded_walk(const Walk& w) {
  Walk loaded = w;
  if (planted("no_error")) {
    loaded.pointer[w.error_row + 1] = w.pointer[w.error_row] + 20;
  } else if (planted("early_error")) {
    uint32_t row = w.error_row - 1;
    while (w.pointer[row + 1] == w.pointer[row]) --row;
    loaded.pointer[row + 1] = w.pointer[row] - 1;
  }
  return loaded;
}

bool load_error_walk(Harness& h, const Walk& w, const std::vector<int>& x, bool other) {
  Image image;
  put_walk(image, loaded_walk(w));
  put_x_and_y(image, x, kErrorRows);
  if (other) put_other(h, image);
  return load_image(h, image);
}

bool csr_error_prefetched(Harness& h) {
  h.set_base_core(false);
  std::vector<int> x;
  Walk w = make_error_walk(h, x);
  if (!load_error_walk(h, w, x, false)) return false;
  ErrorKernel kernel = build_error_kernel(w);
  if (!h.load_program(0, 0, kernel.words)) return false;

  pds::Model copy = h.model();
  if (!run_model_copy(h, copy, 200000)) return false;
  if (!check_y(h, &copy, w, kErrorRows, "model run") || !check_tail(h, copy, w, "model run")) return false;
  if (!check_program(h, 200000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(400000) || !h.finish_kernel()) return false;
  if (!h.compare_vm(kY, 2 * kErrorRows) || !h.compare_vm(kResults, 20)) return false;
  if (!check_y(h, nullptr, w, kErrorRows, "core run")) return false;
  std::printf("csr_error_prefetched: row %u fails, %u nonzeros in %u chunks before it\n", w.error_row,
              w.emitted_nonzeros(), w.chunks());
  return true;
}

// The same walk, stopped once at every bundle from the walk start to the
// last scatter, so a preemption lands before the error row's chunk is
// popped, and kernel B runs a walk of its own in between.
bool csr_error_prefetched_preempt(Harness& h) {
  h.set_base_core(false);
  std::vector<int> x;
  Walk w = make_error_walk(h, x);
  if (!load_error_walk(h, w, x, true)) return false;
  ErrorKernel kernel = build_error_kernel(w);
  if (!h.load_program(0, 0, kernel.words) || !h.load_program(1, kEntryB, build_other())) return false;
  if (!h.write32(kRegEntry1, kEntryB)) return false;
  h.model().set_entry(1, kEntryB);

  pds::Model copy = h.model();
  if (!run_model_copy(h, copy, 200000)) return false;
  if (!check_y(h, &copy, w, kErrorRows, "uninterrupted model run") || !check_tail(h, copy, w, "uninterrupted model run")) {
    return false;
  }
  if (!check_program(h, 200000) || !check_program(h, 10000, 1, kEntryB)) return false;

  KernelSwitch kernel_switch(h, kEntryB);
  TimedSweep sweep(h, kernel_switch, {TimedBody{"walk", body_between(kernel.addresses)}});
  auto check_run = [&](unsigned run) {
    std::string what = "run " + std::to_string(run);
    if (!h.compare_vm(kY, 2 * kErrorRows) || !h.compare_vm(kResults, 20) || !h.compare_vm(kOtherOut, 0x40)) return false;
    if (!compare_with_run(h, copy, kY, 2 * kErrorRows, what + ", y")) return false;
    if (!compare_with_run(h, copy, kResults, 20, what + ", walk results")) return false;
    return check_y(h, nullptr, w, kErrorRows, what);
  };
  bool ok = sweep.run(check_run);
  std::printf("csr_error_prefetched_preempt: row %u fails, %u chunks before it, %zu aimed runs, %u on their bundle, "
              "%u switches, worst switch %llu cycles\n",
              w.error_row, w.chunks(), sweep.attempts().size(), sweep.hits(), sweep.switches(),
              static_cast<unsigned long long>(kernel_switch.worst_switch()));
  return ok;
}

RegisterTest register_preempt_spmv_loads("preempt_spmv_loads", preempt_spmv_loads);
RegisterTest register_csr_restart_after_error("csr_restart_after_error", csr_restart_after_error);
RegisterTest register_csr_error_prefetched("csr_error_prefetched", csr_error_prefetched);
RegisterTest register_csr_error_prefetched_preempt("csr_error_prefetched_preempt", csr_error_prefetched_preempt);

}  // namespace

}  // namespace tb
