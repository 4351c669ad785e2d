#include <sys/stat.h>

#include <array>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <map>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "preempt.h"
#include "preempt_common.h"
#include "schedule.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

// MEMORY
constexpr uint32_t kFedRows = 0x00000;       // jacc.row rows, 64 bytes each
constexpr uint32_t kGoodRows = 0x06000;      // rows of the kernel started fresh after an abort
constexpr uint32_t kWalkPointer = 0x0C000;   // walk A
constexpr uint32_t kWalkRows = 0x0C400;      // 20-byte JACC rows
constexpr uint32_t kSecondPointer = 0x0E000; // walk B of the mode write
constexpr uint32_t kSecondRows = 0x0E400;
constexpr uint32_t kOut = 0x10000;           // 256 bytes a readout
constexpr uint32_t kGoodOut = 0x18000;       // the same for the kernel started fresh after an abort
constexpr uint32_t kResults = 0x1F000;       // scalar results, 4 bytes each
constexpr uint32_t kGoodResults = 0x1F800;
constexpr uint32_t kOther = 0x20000;         // kernel B: three rows, then its results
constexpr uint32_t kOtherBytes = 0x200;

// PROGRAMS
constexpr uint32_t kGoodEntry = 0x800;       // bank 0, the kernel that keeps the rule
constexpr uint32_t kEntryB = 0x1000;         // bank 1
constexpr unsigned kParts = 4;               // shape 0
constexpr unsigned kLoadLatency = 5;
constexpr unsigned kReadLatency = 6;
constexpr uint8_t kRowRegisters = 15;        // v1 to v15
constexpr uint8_t kReadRegisters = 12;       // v16 to v27

// RUN LIMITS
constexpr uint64_t kStuckCycles = 3000;      // a held op must stay held this long
constexpr uint64_t kModelLimit = 100000;     // bundles of a model run
constexpr uint64_t kKernelLimit = 30000;     // cycles to a kernel's done

const char* const kExactCheck = "dv/model/test/spmv_check.py";
const char* const kWorkDir = "build/top/jacc_bank_wait";

using JaccRow = std::array<uint16_t, 10>;

// BLOCKS
// Blocks in JACC order, each a list of rows. An empty block has none.
using Blocks = std::vector<std::vector<JaccRow>>;

Blocks random_blocks(Harness& h, const std::vector<uint32_t>& lengths) {
  Blocks blocks;
  for (uint32_t length : lengths) {
    std::vector<JaccRow> rows(length);
    for (JaccRow& row : rows)
      for (uint16_t& entry : row) entry = random_jacc_entry(h.rng);
    blocks.push_back(rows);
  }
  return blocks;
}

// Rows fed by jacc.row sit in lanes 0 to 9 of a 64-byte row, in block order.
// The other lanes hold random values that JACC must ignore.
void add_fed_rows(Harness& h, Image& image, const Blocks& blocks, uint32_t address) {
  uint32_t k = 0;
  for (const auto& block : blocks) {
    for (const JaccRow& row : block) {
      uint32_t base = address + 64 * k++;
      for (unsigned e = 0; e < 32; ++e) image.put16(base + 2 * e, e < 10 ? row[e] : random_jacc_entry(h.rng));
    }
  }
  image.touch(address, address + 64 * k);
}

// A JACC-mode walk over CSR rows, non-empty rows being the blocks.
struct WalkData {
  std::vector<uint32_t> lengths;       // per CSR row
  Blocks blocks;                       // per CSR row
  uint32_t rp_base = 0, val_base = 0;

  std::vector<uint32_t> nonempty() const {
    std::vector<uint32_t> rows;
    for (uint32_t r = 0; r < lengths.size(); ++r)
      if (lengths[r]) rows.push_back(r);
    return rows;
  }
};

WalkData make_walk(Harness& h, std::vector<uint32_t> lengths, uint32_t rp_base, uint32_t val_base) {
  WalkData walk;
  walk.lengths = std::move(lengths);
  walk.blocks = random_blocks(h, walk.lengths);
  walk.rp_base = rp_base;
  walk.val_base = val_base;
  return walk;
}

void add_walk(Image& image, const WalkData& walk) {
  uint32_t pointer = 0, k = 0;
  image.put32(walk.rp_base, 0);
  for (uint32_t r = 0; r < walk.lengths.size(); ++r) {
    pointer += walk.lengths[r];
    image.put32(walk.rp_base + 4 * (r + 1), pointer);
    for (const JaccRow& row : walk.blocks[r]) {
      for (unsigned e = 0; e < 10; ++e) image.put16(walk.val_base + 20 * k + 2 * e, row[e]);
      ++k;
    }
  }
  image.touch(walk.rp_base, walk.rp_base + 4 * static_cast<uint32_t>(walk.lengths.size() + 1));
  image.touch(walk.val_base, walk.val_base + 20 * k);
}

// Output areas start as garbage, so every readout store is seen.
void add_garbage(Image& image, uint32_t address, uint32_t bytes) {
  for (uint32_t a = 0; a < bytes; a += 2) image.put16(address + a, 0xBEEF);
  image.touch(address, address + bytes);
}

bool clear_area(Harness& h, uint32_t address, uint32_t bytes) {
  return h.write_vm(address, std::vector<uint32_t>(bytes / 4, 0xBEEFBEEFu));
}

// EXACT CHECK
// The design's readouts of each block go to a file in which Python sums
// every product exactly and rounds once to fp32 (ties to even), so the
// expected values do not come from the reference model.
// Returns the check's exit status, or -1 after a failure of the test.
int exact_status(Harness& h, const std::string& name, const Blocks& blocks, uint32_t out, bool quiet) {
  mkdir("build", 0755);
  mkdir("build/top", 0755);
  mkdir(kWorkDir, 0755);
  std::string path = std::string(kWorkDir) + "/" + name + ".seed" + std::to_string(h.options().seed) + ".txt";
  std::ofstream file(path);
  for (size_t b = 0; b < blocks.size(); ++b) {
    file << "0 0 " << blocks[b].size() << "\n";
    for (const JaccRow& row : blocks[b]) {
      for (uint16_t entry : row) file << entry << " ";
      file << "\n";
    }
    for (unsigned j = 0; j < 16 * kParts; ++j) {
      uint32_t word = 0;
      if (!h.read32(kVmBase + out + 256 * static_cast<uint32_t>(b) + 4 * j, word)) return -1;
      char text[16];
      std::snprintf(text, sizeof text, "%08x ", word);
      file << text;
    }
    file << "\n";
  }
  file.close();
  if (!file.good()) {
    h.fail("cannot write " + path);
    return -1;
  }
  std::string command = std::string("python3 ") + kExactCheck + " --jacc " + path + (quiet ? " > /dev/null" : "");
  std::fflush(stdout);
  return std::system(command.c_str());
}

bool exact_check(Harness& h, const std::string& name, const Blocks& blocks, uint32_t out) {
  int status = exact_status(h, name, blocks, out, false);
  if (status < 0) return false;
  if (status != 0) return h.fail(name + ": readouts differ from the exact sums (build/top/jacc_bank_wait)");
  return true;
}

// LINEAR LAYOUT
// One ALU or pop step a bundle, in program order. A row's load takes the
// LS slot of the latest free bundle at least the load latency ahead of its
// jacc.row, and a readout's or pop's store the earliest free one after its
// latency. Registers rotate, and a step that would reuse a register before
// its load or store is placed moves down by empty bundles.
struct Step {
  enum Kind { row, swap, read, pop } kind;
  uint32_t index = 0;      // row: row number; read: readout number; pop: pop number
  unsigned part = 0;
};

struct Areas {
  uint32_t rows = kFedRows;
  uint32_t out = kOut;
  uint32_t results = kResults;
};

class LinearKernel {
 public:
  explicit LinearKernel(const Areas& areas) : areas_(areas) {}

  size_t add(Step step) {
    steps_.push_back(step);
    return steps_.size() - 1;
  }

  // Returns the bundle address of each step.
  std::vector<uint32_t> emit(Program& p) {
    std::vector<bool> ls_used;
    auto used = [&](size_t at) {
      if (at >= ls_used.size()) ls_used.resize(at + 1, false);
      return static_cast<bool>(ls_used[at]);
    };
    auto take = [&](size_t at) {
      used(at);
      ls_used[at] = true;
    };
    auto later_slot = [&](size_t from) {
      while (used(from)) ++from;
      take(from);
      return from;
    };

    Schedule schedule;
    std::vector<size_t> bundle_of;
    std::vector<size_t> row_use, read_store, pop_store;
    size_t t = kLoadLatency;
    for (const Step& step : steps_) {
      ++t;
      switch (step.kind) {
        case Step::row: {
          V reg = row_register(step.index);
          size_t earliest = step.index >= kRowRegisters ? row_use[step.index - kRowRegisters] + 1 : 0;
          for (;; ++t) {
            size_t at = t - kLoadLatency - 1;
            while (at > earliest && used(at)) --at;
            if (at >= earliest && !used(at)) {
              take(at);
              schedule.place(at, LS, vld_ext(reg, r0, static_cast<int32_t>(areas_.rows + 64 * step.index)));
              break;
            }
          }
          schedule.place(t, ALU, jacc_row(reg));
          row_use.push_back(t);
          break;
        }
        case Step::swap:
          schedule.place(t, ALU, jacc_swap());
          break;
        case Step::read: {
          uint32_t n = step.index * kParts + step.part;
          V reg = read_register(n);
          if (n >= kReadRegisters) t = std::max(t, read_store[n - kReadRegisters]);
          schedule.place(t, ALU, jacc_rd(reg, step.part));
          size_t at = later_slot(t + kReadLatency);
          schedule.place(at, LS, vst_ext(reg, r0, static_cast<int32_t>(areas_.out + 256 * step.index + 64 * step.part)));
          read_store.push_back(at);
          break;
        }
        case Step::pop: {
          R reg = pop_register(step.index);
          if (step.index >= kPopRegisters) t = std::max(t, pop_store[step.index - kPopRegisters]);
          schedule.place(t, S0, csr_pop(reg));
          size_t at = later_slot(t + 1);
          schedule.place(at, LS, sw(reg, r7, static_cast<int32_t>(4 * step.index)));
          pop_store.push_back(at);
          break;
        }
      }
      bundle_of.push_back(t);
    }
    size_t last = std::max(t, ls_used.size()) + 1;
    schedule.place(last, S0, nop());
    schedule.emit(p, schedule.size());
    std::vector<uint32_t> pcs;
    for (size_t b : bundle_of) pcs.push_back(schedule.address(b));
    return pcs;
  }

 private:
  static constexpr uint8_t kPopRegisters = 16;   // r8 to r23
  static V row_register(uint32_t row) { return V{static_cast<uint8_t>(1 + row % kRowRegisters)}; }
  static V read_register(uint32_t n) { return V{static_cast<uint8_t>(16 + n % kReadRegisters)}; }
  static R pop_register(uint32_t n) { return R{static_cast<uint8_t>(8 + n % kPopRegisters)}; }

  Areas areas_;
  std::vector<Step> steps_;
};

void add_readout(LinearKernel& kernel, uint32_t readout, std::vector<size_t>* first = nullptr) {
  size_t step = kernel.add({Step::read, readout, 0});
  if (first) first->push_back(step);
  for (unsigned part = 1; part < kParts; ++part) kernel.add({Step::read, readout, part});
}

// Results from results + 0x40: JACC status, FP status, walk status and the
// row-number position.
constexpr uint32_t kTail = 0x40;
constexpr uint32_t kTailBytes = 16;

void emit_head(Program& p, const Areas& areas) {
  p.bundle().s0(cfgi(8, 0, 0)).s1(lui(r7, areas.results)).end();
}

void emit_tail(Program& p) {
  p.s0(rdcfg(r1, 8, 1)).end();
  p.s0(rdcfg(r2, 7, 6)).end();
  p.s0(rdcfg(r3, 7, 9)).ls(sw(r1, r7, kTail)).end();
  p.s0(cfgi(8, 1, 0)).ls(sw(r2, r7, kTail + 8)).end();
  p.ls(sw(r3, r7, kTail + 12)).end();
  fp_epilogue(p);
  p.ls(sw(r29, r7, kTail + 4)).end();
  p.s0(done()).end();
}

// KERNELS FED BY JACC.ROW
// With early set, block 3 is fed before block 0 is read out, which breaks
// the rule, and its first op is the held one. Otherwise block b is read out
// right before the first op of block b + 3, and the last three blocks after
// the last one. Readout b goes to out + 256 b.
struct FedKernel {
  std::vector<uint32_t> words;
  uint32_t held_pc = ~0u;
  std::vector<uint32_t> block_pc;      // first op of each block
  std::vector<uint32_t> readout_pc;    // first jacc.rd of each readout
};

FedKernel build_fed_kernel(const Blocks& blocks, bool early, uint32_t origin, const Areas& areas) {
  Program p;
  p.set_origin(origin);
  emit_head(p, areas);
  LinearKernel linear(areas);
  std::vector<size_t> block_step, readout_step;
  uint32_t row = 0, read = 0;
  for (uint32_t b = 0; b < blocks.size(); ++b) {
    if (!early && b >= 3) add_readout(linear, read++, &readout_step);
    size_t first = ~size_t{0};
    for (size_t k = 0; k < blocks[b].size(); ++k) first = std::min(first, linear.add({Step::row, row++, 0}));
    first = std::min(first, linear.add({Step::swap, 0, 0}));
    block_step.push_back(first);
  }
  while (read < blocks.size()) add_readout(linear, read++, &readout_step);
  std::vector<uint32_t> pcs = linear.emit(p);
  emit_tail(p);
  p.finish();

  FedKernel kernel;
  kernel.words = p.words();
  for (size_t s : block_step) kernel.block_pc.push_back(pcs[s]);
  for (size_t s : readout_step) kernel.readout_pc.push_back(pcs[s]);
  if (early) kernel.held_pc = kernel.block_pc[3];
  return kernel;
}

// KERNELS THAT POP ROW NUMBERS
// The walk runs in JACC mode. With early set, the row numbers of blocks 0
// to 3 are popped before any readout, and the fourth pop is the held op.
// Otherwise blocks 0 to 2 are popped first and block b + 3 right after the
// readout of block b, so the pop of block b + 2 is always ahead of block b's
// readout. One pop follows the end. Pop n goes to result slot n.
struct PopKernel {
  std::vector<uint32_t> words;
  uint32_t held_pc = ~0u;
};

void start_walk(Program& p, const WalkData& walk) {
  p.s0(cfgi(7, 1, walk.rp_base)).end();
  p.s0(cfgi(7, 3, walk.val_base)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, static_cast<uint32_t>(walk.lengths.size()))).end();
  p.s0(cfgi(7, 0, 2)).end();
}

PopKernel build_pop_kernel(const WalkData& walk, bool early, uint32_t origin, const Areas& areas) {
  Program p;
  p.set_origin(origin);
  emit_head(p, areas);
  start_walk(p, walk);
  uint32_t blocks = static_cast<uint32_t>(walk.nonempty().size());
  LinearKernel linear(areas);
  uint32_t ahead = early ? 4 : 3;
  size_t held = 0;
  for (uint32_t n = 0; n < ahead; ++n) held = linear.add({Step::pop, n, 0});
  for (uint32_t b = 0; b < blocks; ++b) {
    add_readout(linear, b);
    if (b + ahead <= blocks) linear.add({Step::pop, b + ahead, 0});
  }
  std::vector<uint32_t> pcs = linear.emit(p);
  emit_tail(p);
  p.finish();

  PopKernel kernel;
  kernel.words = p.words();
  if (early) kernel.held_pc = pcs[held];
  return kernel;
}

// The row numbers that the pops of a pop kernel return: the non-empty rows,
// then all ones.
std::vector<uint32_t> expected_pops(const WalkData& walk) {
  std::vector<uint32_t> pops = walk.nonempty();
  pops.push_back(0xFFFFFFFFu);
  return pops;
}

bool check_words(Harness& h, uint32_t address, const std::vector<uint32_t>& expected, const std::string& what) {
  for (size_t k = 0; k < expected.size(); ++k) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + address + 4 * static_cast<uint32_t>(k), seen)) return false;
    if (seen != expected[k]) {
      return h.fail(what + " " + std::to_string(k) + " reads " + hex_text(seen) + ", expected " + hex_text(expected[k]));
    }
  }
  return true;
}

Blocks walk_blocks(const WalkData& walk) {
  Blocks blocks;
  for (uint32_t r : walk.nonempty()) blocks.push_back(walk.blocks[r]);
  return blocks;
}

// KERNEL B
// Runs fresh in slot 1 while kernel A is switched out: a readout of its own
// fresh JACC (zeros and the no-block bit), then a shape 1 block of three
// rows.
std::vector<uint32_t> build_other() {
  Program p;
  p.set_origin(kEntryB);
  p.bundle().s0(cfgi(8, 0, 1)).s1(lui(r1, kOther)).end();
  for (unsigned k = 0; k < 3; ++k) p.ls(vld_ext(V{static_cast<uint8_t>(28 + k)}, r1, static_cast<int32_t>(64 * k))).end();
  p.alu(jacc_rd(v31, 0)).end();
  pad(p, 3);
  for (unsigned k = 0; k < 3; ++k) p.alu(jacc_row(V{static_cast<uint8_t>(28 + k)})).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_rd(v28, 0)).end();
  p.alu(jacc_rd(v29, 1)).end();
  pad(p, 6);
  p.ls(vst_ext(v31, r1, 256)).end();
  p.ls(vst_ext(v28, r1, 320)).end();
  p.ls(vst_ext(v29, r1, 384)).end();
  p.s0(rdcfg(r2, 8, 1)).end();
  p.ls(sw(r2, r1, 448)).end();
  p.s0(cfgi(8, 1, 0)).end();
  fp_epilogue(p);
  p.ls(sw(r29, r1, 452)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

void add_other(Harness& h, Image& image) {
  for (uint32_t a = 0; a < 192; a += 2) image.put16(kOther + a, random_jacc_entry(h.rng));
  image.touch(kOther, kOther + 192);
  add_garbage(image, kOther + 256, kOtherBytes - 256);
}

// Loads kernel B and its entry, and returns the model's run of it alone.
bool prepare_other(Harness& h, pds::Model& alone) {
  if (!h.load_program(1, kEntryB, build_other()) || !h.set_entry(1, kEntryB)) return false;
  if (!check_program(h, 2000, 1, kEntryB)) return false;
  alone = h.model();
  return uninterrupted_run(h, alone, 1, 2000);
}

// Dry run of a kernel that the model runs past a rule it breaks: the model
// reports rule 6 there, which is the only program error allowed, and only at
// the given bundles.
bool check_breaking_program(Harness& h, uint32_t entry, uint32_t first_pc, uint32_t last_pc) {
  pds::Model copy = h.model();
  copy.set_axi({[](uint32_t) { return uint8_t(0); }, [](uint32_t, uint8_t) {}, [](uint32_t) { return false; },
                [](uint32_t) {}});
  copy.start(0, entry);
  for (uint64_t k = 0; k < kModelLimit && !copy.stopped(); ++k) copy.step();
  if (!copy.stopped()) return h.fail("dry run of kernel A did not reach done (test bug)");
  bool seen = false;
  for (const pds::ProgramError& error : copy.program_errors()) {
    if (error.rule == 6 && error.pc >= first_pc && error.pc <= last_pc) {
      seen = true;
      continue;
    }
    return h.fail("program error (test bug), rule " + std::to_string(error.rule) + " at pc " + hex_text(error.pc) + ": " +
                  error.text);
  }
  if (!seen) return h.fail("the model saw no broken rule in kernel A (test bug)");
  return true;
}

// Bundle listing of a kernel with --verbose, for the report of a failure.
void list_program(Harness& h, const std::string& name, const std::vector<uint32_t>& words, uint32_t origin) {
  if (!h.options().verbose) return;
  std::printf("  %s:\n", name.c_str());
  for (size_t k = 0; k < words.size(); ++k) {
    std::printf("    %04x %08x %s\n", origin + static_cast<uint32_t>(k), words[k], disassemble(words[k]).c_str());
  }
}

// HELD OPS
// Kernel A is loaded at entry 0 with its held bundle, and a kernel that
// keeps the rule at kGoodEntry. The lock-step engine is off, because the
// model has no held state. Every trial starts A fresh and ends with a halt,
// an abort and a fresh START of the good kernel, whose results must match
// the model's run of it alone. Trial 0 has no switch. Trial 1 sends PREEMPT
// once A has been held for a while, and the others at a cycle offset from
// A's first bundle, swept across the last bundle before the held one and
// past it. Kernel B must then run to done with the results of its run
// alone, and the resumed A must stay held at the same bundle.
struct HeldCase {
  std::string name;
  std::vector<uint32_t> words;
  uint32_t held_pc = 0;
  uint32_t last_error_pc = 0;          // the model's rule 6 reports, which start at the held bundle, end here
  std::vector<uint32_t> good_words;
  Areas good;
  uint32_t good_readouts = 0;
  std::function<bool(const std::string&)> check_good;   // checks without the model
};

struct HeldTrace {
  bool started = false;
  uint64_t first_cycle = 0;
  uint64_t last_offset = 0;            // cycles from A's first bundle to its latest
  uint32_t highest_pc = 0;
  int64_t request_offset = -1;
};

// Runs for a while and fails if A issues its held bundle or any later one,
// or ends. STATUS must show slot 0 running, not halted, with the held bundle
// next.
bool expect_held(Harness& h, const HeldCase& c, const HeldTrace& trace, const std::string& what) {
  uint64_t dones = h.done_events;
  h.run(kStuckCycles);
  if (h.fault_events) return h.fail(what + ": fault cause " + std::to_string(h.last_fault_cause));
  if (h.done_events != dones) return h.fail(what + ": kernel A reached done although it breaks the rule");
  if (trace.highest_pc >= c.held_pc) {
    return h.fail(what + ": kernel A issued the bundle at " + hex_text(trace.highest_pc) + ", at or past the held bundle " +
                  hex_text(c.held_pc));
  }
  uint32_t status = 0;
  if (!h.read32(kRegStatus, status)) return false;
  if ((status & 0xF) != kStatusRunning || status_pc(status) != c.held_pc) {
    return h.fail(what + ": STATUS " + hex_text(status) + ", expected slot 0 running and not halted with pc " +
                  hex_text(c.held_pc));
  }
  return true;
}

bool held_case(Harness& h, const HeldCase& c) {
  pds::Model other_alone;
  if (!prepare_other(h, other_alone)) return false;
  if (c.words.size() > kGoodEntry || c.good_words.size() > kEntryB - kGoodEntry) return h.fail("kernels overlap (test bug)");
  if (!h.load_program(0, 0, c.words) || !h.load_program(0, kGoodEntry, c.good_words)) return false;
  list_program(h, "kernel A, held at " + hex_text(c.held_pc), c.words, 0);
  list_program(h, "kernel that keeps the rule", c.good_words, kGoodEntry);
  if (!check_breaking_program(h, 0, c.held_pc, c.last_error_pc)) return false;
  if (!check_program(h, kModelLimit, 0, kGoodEntry)) return false;
  pds::Model good_alone = h.model();
  good_alone.set_entry(0, kGoodEntry);
  if (!uninterrupted_run(h, good_alone, 0, kModelLimit)) return false;
  h.lockstep_enabled = false;
  if (!h.write32(kRegIrqStatus, 0x1FF)) return false;

  KernelSwitch kernel_switch(h, kEntryB);
  HeldTrace trace;
  kernel_switch.observer = [&](uint32_t pc) {
    if (kernel_switch.running() != 0 || pc >= kGoodEntry) return;
    trace.highest_pc = std::max(trace.highest_pc, pc);
    if (!trace.started) {
      trace.started = true;
      trace.first_cycle = h.cycle();
      if (trace.request_offset >= 0) kernel_switch.request_at(trace.first_cycle + static_cast<uint64_t>(trace.request_offset));
    }
    trace.last_offset = h.cycle() - trace.first_cycle;
  };

  // trial 0 has no switch, and trial 1 switches once A is held
  const int64_t kNoSwitch = -2, kOnceHeld = -1;
  std::vector<int64_t> offsets = {kNoSwitch, kOnceHeld};
  for (size_t trial = 0; trial < offsets.size(); ++trial) {
    trace = HeldTrace();
    trace.request_offset = offsets[trial];
    std::string what = c.name + " trial " + std::to_string(trial) +
                       (trial == 0   ? " (no switch)"
                        : trial == 1 ? " (PREEMPT once held)"
                                     : " (PREEMPT " + std::to_string(trace.request_offset) + " cycles after A's first bundle)");
    std::printf("%s\n", what.c_str());
    if (!clear_area(h, kOther + 256, kOtherBytes - 256)) return false;
    if (!h.set_entry(0, 0) || !h.start_slot(0, true)) return false;
    if (!h.run_until([&] { return trace.started; }, 2000, "kernel A's first bundle")) return false;

    if (trace.request_offset < 0 && !expect_held(h, c, trace, what)) return false;
    if (trial == 0) {
      // from 12 cycles before A's last bundle ahead of the held one to 8 after
      for (int64_t d = -12; d <= 8; ++d) offsets.push_back(static_cast<int64_t>(trace.last_offset) + d);
      offsets.push_back(static_cast<int64_t>(trace.last_offset) + 40);
      offsets.push_back(static_cast<int64_t>(trace.last_offset) + 400);
    }
    if (trace.request_offset != kNoSwitch) {
      if (trace.request_offset == kOnceHeld) kernel_switch.request();
      uint64_t dones = h.done_events;
      if (!kernel_switch.wait(20000)) return false;
      uint32_t stopped_after = trace.highest_pc;
      if (!wait_done(h, dones, 20000, "kernel B's done, " + what)) return false;
      if (!compare_with(h, other_alone, kOther + 256, kOtherBytes - 256, what + ", kernel B")) return false;
      if (!expect_images(h, 1, "while kernel A is stopped") || !take_switch_irq(h, "after the switch to kernel B")) return false;

      // A resumes into the held bundle and stays there
      if (!h.start_slot(0, false)) return false;
      if (!expect_held(h, c, trace, what + ", after the resume")) return false;
      h.note(what + ": stopped after " + hex_text(stopped_after) + ", held at " + hex_text(c.held_pc) + " after the resume");
    }

    // halt, abort and a fresh start of the good kernel
    uint32_t status = 0;
    if (!h.write32(kRegDbgCtrl, kDbgHalt) || !wait_status(h, kStatusHalted, kStatusHalted, 2000, status)) return false;
    if (status_pc(status) != c.held_pc) return h.fail(what + ": halted at pc " + hex_text(status_pc(status)) + ", not at the held bundle");
    if (!h.write32(kRegDbgCtrl, kDbgAbort) || !wait_status(h, kStatusRunning | kStatusHalted, 0, 2000, status)) return false;
    if (!h.write32(kRegIrqStatus, 0x1FF)) return false;
    if (!clear_area(h, c.good.out, 256 * c.good_readouts) || !clear_area(h, c.good.results, kTail + kTailBytes)) return false;
    uint64_t dones = h.done_events;
    if (!h.set_entry(0, kGoodEntry) || !h.start_slot(0, true)) return false;
    if (!wait_done(h, dones, kKernelLimit, "the good kernel's done, " + what)) return false;
    if (!compare_with(h, good_alone, c.good.results, kTail + kTailBytes, what + ", good kernel results") ||
        !compare_with(h, good_alone, c.good.out, 256 * c.good_readouts, what + ", good kernel readouts")) {
      return false;
    }
    if ((trial < 2 || trial + 1 == offsets.size()) && !c.check_good(what)) return false;
  }
  std::printf("%s: %zu trials, %zu switches, worst %llu cycles\n", c.name.c_str(), offsets.size(), kernel_switch.stops().size(),
              static_cast<unsigned long long>(kernel_switch.worst_switch()));
  kernel_switch.observer = nullptr;
  return kernel_switch.idle_check() && h.write32(kRegIrqStatus, 0x1FF);
}

std::vector<uint32_t> fed_lengths(Harness& h, uint32_t blocks, bool empties) {
  std::vector<uint32_t> lengths;
  for (uint32_t b = 0; b < blocks; ++b) {
    bool empty = empties && h.rng() % 6 == 0;
    lengths.push_back(empty ? 0 : 1 + static_cast<uint32_t>(h.rng() % 12));
  }
  return lengths;
}

uint32_t row_count(const Blocks& blocks) {
  uint32_t rows = 0;
  for (const auto& block : blocks) rows += static_cast<uint32_t>(block.size());
  return rows;
}

// RULE 1, BROKEN
// Blocks 0 to 2 are fed and closed, and the first jacc.row of block 3 comes
// before any readout.
bool jacc_row_held(Harness& h) {
  h.set_base_core(false);
  Blocks blocks = random_blocks(h, fed_lengths(h, 5, false));
  Blocks good = random_blocks(h, fed_lengths(h, 8, true));
  Areas areas;
  Areas good_areas{kGoodRows, kGoodOut, kGoodResults};
  Image image;
  add_fed_rows(h, image, blocks, areas.rows);
  add_fed_rows(h, image, good, good_areas.rows);
  add_garbage(image, areas.out, 256 * static_cast<uint32_t>(blocks.size()));
  add_garbage(image, good_areas.out, 256 * static_cast<uint32_t>(good.size()));
  add_garbage(image, kResults, 0x100);
  add_garbage(image, kGoodResults, 0x100);
  add_other(h, image);
  if (!load_image(h, image)) return false;

  FedKernel held = build_fed_kernel(blocks, true, 0, areas);
  FedKernel fresh = build_fed_kernel(good, false, kGoodEntry, good_areas);
  HeldCase c;
  c.name = "jacc_row_held";
  c.words = held.words;
  c.held_pc = held.held_pc;
  c.last_error_pc = ~0u;
  c.good_words = fresh.words;
  c.good = good_areas;
  c.good_readouts = static_cast<uint32_t>(good.size());
  c.check_good = [&](const std::string& what) {
    return exact_check(h, "jacc_row_held_good", good, good_areas.out) &&
           check_words(h, good_areas.results + kTail, {0}, what + ", JACC status of the good kernel");
  };
  return held_case(h, c);
}

// RULE 3, BROKEN
// A JACC-mode walk, and the row numbers of blocks 0 to 3 popped before any
// readout.
WalkData pop_walk(Harness& h) {
  std::vector<uint32_t> lengths;
  uint32_t nonempty = 0;
  while (nonempty < 6) {
    lengths.clear();
    nonempty = 0;
    uint32_t rows = 9 + static_cast<uint32_t>(h.rng() % 4);
    for (uint32_t r = 0; r < rows; ++r) {
      lengths.push_back(h.rng() % 6 == 0 ? 0 : 1 + static_cast<uint32_t>(h.rng() % 12));
      nonempty += lengths.back() ? 1 : 0;
    }
  }
  return make_walk(h, lengths, kWalkPointer, kWalkRows);
}

bool jacc_pop_held(Harness& h) {
  h.set_base_core(false);
  WalkData walk = pop_walk(h);
  Areas areas;
  Areas good_areas{kGoodRows, kGoodOut, kGoodResults};
  uint32_t blocks = static_cast<uint32_t>(walk.nonempty().size());
  Image image;
  add_walk(image, walk);
  add_garbage(image, areas.out, 256 * blocks);
  add_garbage(image, good_areas.out, 256 * blocks);
  add_garbage(image, kResults, 0x100);
  add_garbage(image, kGoodResults, 0x100);
  add_other(h, image);
  if (!load_image(h, image)) return false;

  PopKernel held = build_pop_kernel(walk, true, 0, areas);
  PopKernel fresh = build_pop_kernel(walk, false, kGoodEntry, good_areas);
  HeldCase c;
  c.name = "jacc_pop_held";
  c.words = held.words;
  c.held_pc = held.held_pc;
  c.last_error_pc = ~0u;
  c.good_words = fresh.words;
  c.good = good_areas;
  c.good_readouts = blocks;
  c.check_good = [&](const std::string& what) {
    return exact_check(h, "jacc_pop_held_good", walk_blocks(walk), good_areas.out) &&
           check_words(h, good_areas.results, expected_pops(walk), what + ", pop") &&
           check_words(h, good_areas.results + kTail + 8, {2, blocks}, what + ", walk status and row-number position");
  };
  return held_case(h, c);
}

// RULE 1, KEPT
// 24 blocks of 1 to 12 rows, some empty, each closed by jacc.swap, with
// block b read out right before the first op of block b + 3. After a run
// without a switch, PREEMPT is raised at every cycle of two windows, each
// from 4 cycles before the first jacc.rd of block b to 8 cycles after the
// first op of block b + 3, where block b + 3 has rows in one window and is
// empty in the other. Kernel B runs fresh in slot 1 and START resumes A. The
// lock-step engine follows every run, the readouts are compared with the
// model's run without a switch, and once with the exact sums.
constexpr uint32_t kInTimeBlocks = 24;
constexpr uint32_t kFullBoundary = 7;        // block b of the window whose block b + 3 has rows
constexpr uint32_t kEmptyBoundary = 14;      // and of the one whose block b + 3 is empty
constexpr size_t kImageWords = 64;           // read back of each saved image

bool jacc_row_in_time(Harness& h) {
  h.set_base_core(false);
  std::vector<uint32_t> lengths = fed_lengths(h, kInTimeBlocks, true);
  if (!lengths[kFullBoundary + 3]) lengths[kFullBoundary + 3] = 1 + static_cast<uint32_t>(h.rng() % 12);
  lengths[kEmptyBoundary + 3] = 0;
  Blocks blocks = random_blocks(h, lengths);
  Areas areas;
  const uint32_t out_bytes = 256 * kInTimeBlocks;
  Image image;
  add_fed_rows(h, image, blocks, areas.rows);
  add_garbage(image, areas.out, out_bytes);
  add_garbage(image, areas.results, 0x100);
  add_other(h, image);
  if (!load_image(h, image)) return false;

  FedKernel kernel = build_fed_kernel(blocks, false, 0, areas);
  if (kernel.words.size() > kEntryB) return h.fail("kernel A reaches kernel B's addresses (test bug)");
  if (!h.load_program(0, 0, kernel.words) || !check_program(h, kModelLimit)) return false;
  list_program(h, "kernel A", kernel.words, 0);
  pds::Model other_alone;
  if (!prepare_other(h, other_alone)) return false;
  pds::Model copy = h.model();
  if (!run_model_copy(h, copy, kModelLimit)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF)) return false;

  KernelSwitch kernel_switch(h, kEntryB);
  StoreCapture stores(h);
  std::map<uint32_t, uint64_t> issued;     // A's bundles, cycles from its first
  uint64_t first_cycle = 0;
  bool started = false;
  int64_t request_offset = -1;
  kernel_switch.observer = [&](uint32_t pc) {
    if (kernel_switch.running() != 0) return;
    if (!started) {
      started = true;
      first_cycle = h.cycle();
      if (request_offset >= 0) kernel_switch.request_at(first_cycle + static_cast<uint64_t>(request_offset));
    }
    issued.emplace(pc, h.cycle() - first_cycle);
  };

  auto run_once = [&](const std::string& what) {
    started = false;
    uint64_t dones = h.done_events;
    if (!h.start_kernel(0, 0)) return false;
    if (request_offset >= 0) {
      if (!h.run_until([&] { return started; }, 2000, "kernel A's first bundle")) return false;
      if (!kernel_switch.wait(20000)) return false;
      if (!wait_done(h, dones, 20000, "kernel B's done, " + what)) return false;
      if (!expect_images(h, 1, "while kernel A is stopped") || !take_switch_irq(h, "after the switch to kernel B")) return false;
      if (!h.drain_image_checks(400000, kImageWords)) return false;
      dones = h.done_events;
      if (!h.start_kernel(0, 0)) return false;
    }
    if (!wait_done(h, dones, kKernelLimit, "kernel A's done, " + what)) return false;
    if (kernel_switch.running() != 0) return h.fail(what + ": kernel A did not run again after its resume");
    if (!kernel_switch.idle_check() || !finish_lockstep(h) || !expect_images(h, 0, "after kernel A ended")) return false;
    if (!stores.compare(copy, areas.out, out_bytes, what + ", readouts")) return false;
    stores.clear();
    return compare_with_run(h, copy, areas.results + kTail, kTailBytes, what + ", status words");
  };

  if (!run_once("run without a switch")) return false;
  std::map<uint32_t, uint64_t> recorded = issued;
  std::vector<int64_t> offsets;
  for (uint32_t b : {kFullBoundary, kEmptyBoundary}) {
    uint32_t readout_pc = kernel.readout_pc[b], block_pc = kernel.block_pc[b + 3];
    if (!recorded.count(readout_pc) || !recorded.count(block_pc)) return h.fail("boundary bundles not seen in the run without a switch");
    for (int64_t d = static_cast<int64_t>(recorded[readout_pc]) - 4; d <= static_cast<int64_t>(recorded[block_pc]) + 8; ++d) {
      offsets.push_back(d);
    }
  }
  std::set<uint32_t> stop_points;
  for (int64_t offset : offsets) {
    request_offset = offset;
    std::string what = "PREEMPT " + std::to_string(offset) + " cycles after A's first bundle";
    h.note(what);
    if (!run_once(what)) return false;
    stop_points.insert(kernel_switch.stops().back().next_pc);
  }
  if (!h.compare_vm(areas.out, out_bytes) || !exact_check(h, "jacc_row_in_time", blocks, areas.out)) return false;
  if (!check_words(h, areas.results + kTail, {0}, "JACC status")) return false;
  std::printf("jacc_row_in_time: %zu blocks, %u rows, %zu switches over two windows, %zu stop points, worst switch %llu cycles\n",
              blocks.size(), row_count(blocks), kernel_switch.stops().size(), stop_points.size(),
              static_cast<unsigned long long>(kernel_switch.worst_switch()));
  kernel_switch.observer = nullptr;
  return h.write32(kRegIrqStatus, 0x1FF);
}

// RULE 3, KEPT
// The pop of block b + 2 ahead of block b's readout, in lock-step with the
// model, and the readouts against the exact sums.
bool jacc_pop_ahead(Harness& h) {
  h.set_base_core(false);
  WalkData walk = pop_walk(h);
  Areas areas;
  uint32_t blocks = static_cast<uint32_t>(walk.nonempty().size());
  Image image;
  add_walk(image, walk);
  add_garbage(image, areas.out, 256 * blocks);
  add_garbage(image, areas.results, 0x100);
  if (!load_image(h, image)) return false;
  PopKernel kernel = build_pop_kernel(walk, false, 0, areas);
  if (!h.load_program(0, 0, kernel.words) || !check_program(h, kModelLimit)) return false;

  h.model().start(0, 0);
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0) || !h.wait_irq(kKernelLimit) || !h.finish_kernel()) return false;
  if (!h.compare_vm(areas.out, 256 * blocks) || !h.compare_vm(areas.results, 0x100)) return false;
  std::printf("jacc_pop_ahead: %u blocks of %u CSR rows\n", blocks, static_cast<uint32_t>(walk.lengths.size()));
  return exact_check(h, "jacc_pop_ahead", walk_blocks(walk), areas.out) &&
         check_words(h, areas.results, expected_pops(walk), "pop") &&
         check_words(h, areas.results + kTail + 8, {2, blocks}, "walk status and row-number position");
}

// RULE 2
// Walk A runs in JACC mode with more blocks than the readout register and
// both banks hold, and nothing is read out while a loop waits long enough
// for A to fill JACC. Then walk B starts on new bases with a mode write of
// 2. Each readout is followed by one csr.pop: those of A's first three
// blocks, then those of B's blocks, and a last readout that finds no block.
// A's fourth block must be dropped whole, so B's blocks hold only B's rows.
// The model does not predict how far a stopped walk got, so the lock-step
// engine is off and the readouts are checked against the exact sums. Trial
// 0 runs without a switch, and the others raise PREEMPT 1 to 24 and 32
// cycles after the mode write issues.
constexpr uint32_t kWaitPasses = 200;        // two bundles a pass
constexpr uint32_t kBlocksBeforeWrite = 3;

struct ModeKernel {
  std::vector<uint32_t> words;
  uint32_t mode_pc = 0;
};

ModeKernel build_mode_kernel(const WalkData& first, const WalkData& second, const Areas& areas) {
  ModeKernel kernel;
  Program p;
  emit_head(p, areas);
  start_walk(p, first);
  Label& last = p.label();
  p.s0(loopi(0, kWaitPasses, last)).end();
  p.s0(nop()).end();
  p.bind(last);
  p.s1(nop()).end();
  p.s0(cfgi(7, 1, second.rp_base)).end();
  p.s0(cfgi(7, 3, second.val_base)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, static_cast<uint32_t>(second.lengths.size()))).end();
  kernel.mode_pc = p.s0(cfgi(7, 0, 2)).end();

  LinearKernel linear(areas);
  uint32_t readouts = kBlocksBeforeWrite + static_cast<uint32_t>(second.nonempty().size());
  for (uint32_t n = 0; n < readouts; ++n) {
    add_readout(linear, n);
    linear.add({Step::pop, n, 0});
  }
  add_readout(linear, readouts);
  linear.emit(p);
  emit_tail(p);
  p.finish();
  kernel.words = p.words();
  return kernel;
}

std::vector<uint32_t> walk_lengths(Harness& h, uint32_t rows, uint32_t nonempty) {
  std::vector<uint32_t> lengths;
  for (;;) {
    lengths.clear();
    uint32_t count = 0;
    for (uint32_t r = 0; r < rows; ++r) {
      lengths.push_back(h.rng() % 5 == 0 ? 0 : 1 + static_cast<uint32_t>(h.rng() % 8));
      count += lengths.back() ? 1 : 0;
    }
    if (count >= nonempty) return lengths;
  }
}

// For the report of a failure: the leading rows of A's fourth block that
// make B's first readout match its exact sums, if any.
std::string leak_text(Harness& h, const WalkData& first, const Blocks& expected, uint32_t out) {
  const std::vector<JaccRow>& fourth = first.blocks[first.nonempty()[kBlocksBeforeWrite]];
  for (size_t rows = 1; rows <= fourth.size(); ++rows) {
    std::vector<JaccRow> block(fourth.begin(), fourth.begin() + static_cast<long>(rows));
    block.insert(block.end(), expected[kBlocksBeforeWrite].begin(), expected[kBlocksBeforeWrite].end());
    if (exact_status(h, "jacc_walk_mode_write_leak", {block}, out + 256 * kBlocksBeforeWrite, true) == 0) {
      return ", and B's first block reads as its own rows plus the first " + std::to_string(rows) + " of " +
             std::to_string(fourth.size()) + " rows of A's fourth block";
    }
  }
  return "";
}

bool jacc_walk_mode_write(Harness& h) {
  h.set_base_core(false);
  WalkData first = make_walk(h, walk_lengths(h, 8, 5), kWalkPointer, kWalkRows);
  WalkData second = make_walk(h, walk_lengths(h, 6, 3), kSecondPointer, kSecondRows);
  Areas areas;
  uint32_t second_blocks = static_cast<uint32_t>(second.nonempty().size());
  uint32_t readouts = kBlocksBeforeWrite + second_blocks + 1;
  Image image;
  add_walk(image, first);
  add_walk(image, second);
  add_garbage(image, areas.out, 256 * readouts);
  add_garbage(image, areas.results, 0x100);
  add_other(h, image);
  if (!load_image(h, image)) return false;
  pds::Model other_alone;
  if (!prepare_other(h, other_alone)) return false;
  ModeKernel kernel = build_mode_kernel(first, second, areas);
  if (!h.load_program(0, 0, kernel.words)) return false;
  list_program(h, "kernel A, mode write at " + hex_text(kernel.mode_pc), kernel.words, 0);
  if (!check_breaking_program(h, 0, kernel.mode_pc, kernel.mode_pc)) return false;
  h.lockstep_enabled = false;
  if (!h.write32(kRegIrqStatus, 0x1FF)) return false;

  // expected without the model
  Blocks expected;
  std::vector<uint32_t> first_rows = first.nonempty();
  for (uint32_t b = 0; b < kBlocksBeforeWrite; ++b) expected.push_back(first.blocks[first_rows[b]]);
  for (uint32_t r : second.nonempty()) expected.push_back(second.blocks[r]);
  expected.push_back({});
  std::vector<uint32_t> pops = second.nonempty();
  while (pops.size() < readouts - 1) pops.push_back(0xFFFFFFFFu);
  std::printf("jacc_walk_mode_write: walk A of %zu blocks, the fourth of %u rows, walk B of %u blocks\n", first_rows.size(),
              first.lengths[first_rows[kBlocksBeforeWrite]], second_blocks);

  KernelSwitch kernel_switch(h, kEntryB);
  int64_t request_offset = -1;
  bool written = false;
  kernel_switch.observer = [&](uint32_t pc) {
    if (kernel_switch.running() != 0 || pc != kernel.mode_pc || written) return;
    written = true;
    if (request_offset > 0) kernel_switch.request_at(h.cycle() + static_cast<uint64_t>(request_offset));
  };
  std::vector<int64_t> offsets = {0};
  for (int64_t d = 1; d <= 24; ++d) offsets.push_back(d);
  offsets.push_back(32);

  for (size_t trial = 0; trial < offsets.size(); ++trial) {
    request_offset = offsets[trial];
    std::string what = "trial " + std::to_string(trial) +
                       (request_offset ? " (PREEMPT " + std::to_string(request_offset) + " cycles after the mode write)"
                                       : " (no switch)");
    std::printf("jacc_walk_mode_write: %s\n", what.c_str());
    if (!clear_area(h, areas.out, 256 * readouts) || !clear_area(h, areas.results, kTail + kTailBytes) ||
        !clear_area(h, kOther + 256, kOtherBytes - 256)) {
      return false;
    }
    written = false;
    uint64_t dones = h.done_events;
    if (!h.set_entry(0, 0) || !h.start_slot(0, true)) return false;
    if (request_offset) {
      if (!h.run_until([&] { return written; }, 5000, "kernel A's mode write")) return false;
      if (!kernel_switch.wait(20000)) return false;
      if (!wait_done(h, dones, 20000, "kernel B's done, " + what)) return false;
      if (!compare_with(h, other_alone, kOther + 256, kOtherBytes - 256, what + ", kernel B")) return false;
      if (!expect_images(h, 1, "while kernel A is stopped") || !take_switch_irq(h, "after the switch to kernel B")) return false;
      dones = h.done_events;
      if (!h.start_slot(0, false)) return false;
    }
    if (!wait_done(h, dones, kKernelLimit, "kernel A's done, " + what)) return false;
    if (!expect_images(h, 0, "after kernel A ended")) return false;
    int status = exact_status(h, "jacc_walk_mode_write", expected, areas.out, false);
    if (status < 0) return false;
    if (status != 0) return h.fail(what + ": readouts differ from the exact sums" + leak_text(h, first, expected, areas.out));
    if (!check_words(h, areas.results, pops, what + ", pop") ||
        !check_words(h, areas.results + kTail, {1}, what + ", JACC status after the readout with no block") ||
        !check_words(h, areas.results + kTail + 8, {2, second_blocks}, what + ", walk status and row-number position")) {
      return false;
    }
  }
  std::printf("jacc_walk_mode_write: %zu trials, %zu switches, worst %llu cycles\n", offsets.size(),
              kernel_switch.stops().size(), static_cast<unsigned long long>(kernel_switch.worst_switch()));
  kernel_switch.observer = nullptr;
  return kernel_switch.idle_check() && h.write32(kRegIrqStatus, 0x1FF);
}

// LAUNCH AFTER A FULL WALK
// Kernel W starts a JACC-mode walk, reads nothing and spins while the walk
// fills the readout register and both banks, so a row of the fourth block
// waits for a bank. W then ends at done in even trials and is halted and
// aborted in odd ones. A fresh START of the kernel that pops block b + 2
// ahead of block b's readout follows on the same walk, and must run to done
// with the results of the model's run of it alone and the exact sums. The
// lock-step engine is off, because the model has no abort.
constexpr uint32_t kSpinPasses = 400;        // two bundles a pass
constexpr uint64_t kAbortAfter = 400;        // cycles from W's start to the halt

std::vector<uint32_t> build_spin_kernel(const WalkData& walk) {
  Program p;
  emit_head(p, Areas());
  start_walk(p, walk);
  Label& last = p.label();
  p.s0(loopi(0, kSpinPasses, last)).end();
  p.s0(nop()).end();
  p.bind(last);
  p.s1(nop()).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool jacc_walk_left_launch(Harness& h) {
  h.set_base_core(false);
  WalkData walk = pop_walk(h);
  Areas good_areas{kGoodRows, kGoodOut, kGoodResults};
  uint32_t blocks = static_cast<uint32_t>(walk.nonempty().size());
  Image image;
  add_walk(image, walk);
  add_garbage(image, good_areas.out, 256 * blocks);
  add_garbage(image, good_areas.results, 0x100);
  if (!load_image(h, image)) return false;
  PopKernel fresh = build_pop_kernel(walk, false, kGoodEntry, good_areas);
  if (!h.load_program(0, 0, build_spin_kernel(walk)) || !h.load_program(0, kGoodEntry, fresh.words)) return false;
  if (!check_program(h, kModelLimit, 0, 0) || !check_program(h, kModelLimit, 0, kGoodEntry)) return false;
  pds::Model good_alone = h.model();
  good_alone.set_entry(0, kGoodEntry);
  if (!uninterrupted_run(h, good_alone, 0, kModelLimit)) return false;
  h.lockstep_enabled = false;

  for (unsigned trial = 0; trial < 4; ++trial) {
    bool abort = trial % 2 != 0;
    std::string what = "trial " + std::to_string(trial) + (abort ? " (halt and abort)" : " (done)");
    std::printf("jacc_walk_left_launch: %s\n", what.c_str());
    if (!clear_area(h, good_areas.out, 256 * blocks) || !clear_area(h, good_areas.results, kTail + kTailBytes)) return false;
    if (!h.write32(kRegIrqStatus, 0x1FF)) return false;
    uint64_t dones = h.done_events;
    if (!h.set_entry(0, 0) || !h.start_slot(0, true)) return false;
    if (abort) {
      h.run(kAbortAfter);
      uint32_t status = 0;
      if (!h.write32(kRegDbgCtrl, kDbgHalt) || !wait_status(h, kStatusHalted, kStatusHalted, 2000, status)) return false;
      if (!h.write32(kRegDbgCtrl, kDbgAbort) || !wait_status(h, kStatusRunning | kStatusHalted, 0, 2000, status)) return false;
      if (h.done_events != dones) return h.fail(what + ": kernel W reached done before the halt (test bug)");
    } else if (!wait_done(h, dones, 4 * kSpinPasses + 1000, "kernel W's done, " + what)) {
      return false;
    }
    dones = h.done_events;
    if (!h.set_entry(0, kGoodEntry) || !h.start_slot(0, true)) return false;
    if (!wait_done(h, dones, kKernelLimit, "the fresh kernel's done, " + what)) return false;
    if (!compare_with(h, good_alone, good_areas.results, kTail + kTailBytes, what + ", results") ||
        !compare_with(h, good_alone, good_areas.out, 256 * blocks, what + ", readouts") ||
        !exact_check(h, "jacc_walk_left_launch", walk_blocks(walk), good_areas.out) ||
        !check_words(h, good_areas.results, expected_pops(walk), what + ", pop")) {
      return false;
    }
  }
  return h.write32(kRegIrqStatus, 0x1FF);
}

RegisterTest register_jacc_row_held("jacc_row_held", jacc_row_held);
RegisterTest register_jacc_pop_held("jacc_pop_held", jacc_pop_held);
RegisterTest register_jacc_row_in_time("jacc_row_in_time", jacc_row_in_time);
RegisterTest register_jacc_pop_ahead("jacc_pop_ahead", jacc_pop_ahead);
RegisterTest register_jacc_walk_mode_write("jacc_walk_mode_write", jacc_walk_mode_write);
RegisterTest register_jacc_walk_left_launch("jacc_walk_left_launch", jacc_walk_left_launch);

}  // namespace

}  // namespace tb
