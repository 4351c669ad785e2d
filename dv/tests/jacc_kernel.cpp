#include <sys/stat.h>

#include <array>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "directed.h"
#include "schedule.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

const char* const kExactCheck = "dv/model/test/spmv_check.py";
const char* const kWorkDir = "build/top/jacc";

constexpr uint32_t kResults = 0x3F000;      // per walk: csr.pop and status words, then a no-block readout
constexpr uint32_t kNoWalkError = 0xFFFFFFFFu;

using JaccRow = std::array<uint16_t, 10>;

// WALKS
// One CSR walk in JACC mode: a block (CSR row) of each length, 0 for an
// empty block. A row_ptr error can be placed at one block.
struct Walk {
  std::string name;
  unsigned shape = 0;
  std::vector<uint32_t> lengths;
  uint32_t rp_base = 0, val_base = 0, out_base = 0;
  uint32_t error_block = kNoWalkError;
  std::vector<JaccRow> rows;
  std::vector<uint32_t> pointer;

  unsigned parts() const { return shape == 0 ? 4 : shape == 1 ? 2 : 1; }
  unsigned out_shift() const { return shape == 0 ? 8 : shape == 1 ? 7 : 6; }
  // block rows in the order the readouts pop them
  std::vector<uint32_t> readout_rows() const {
    std::vector<uint32_t> order;
    for (uint32_t r = 0; r < lengths.size(); ++r)
      if (lengths[r]) order.push_back(r);
    return order;
  }
  std::vector<uint32_t> walked_rows() const {
    std::vector<uint32_t> order;
    for (uint32_t r = 0; r < lengths.size() && r < error_block; ++r)
      if (lengths[r]) order.push_back(r);
    return order;
  }
  uint32_t walked_jacc_rows() const { return pointer[std::min<uint32_t>(error_block, lengths.size())]; }
};

void fill_walk(Harness& h, Walk& walk) {
  walk.pointer = {0};
  for (uint32_t length : walk.lengths) walk.pointer.push_back(walk.pointer.back() + length);
  walk.rows.resize(walk.pointer.back());
  for (JaccRow& row : walk.rows)
    for (uint16_t& entry : row) entry = random_jacc_entry(h.rng);
}

void add_walk(Image& image, const Walk& walk) {
  std::vector<uint32_t> pointer = walk.pointer;
  if (walk.error_block != kNoWalkError) pointer[walk.error_block + 1] = pointer[walk.error_block] - 1;
  for (size_t r = 0; r < pointer.size(); ++r) image.put32(walk.rp_base + 4 * static_cast<uint32_t>(r), pointer[r]);
  image.touch(walk.rp_base, walk.rp_base + 4 * static_cast<uint32_t>(pointer.size()));
  for (size_t k = 0; k < walk.rows.size(); ++k)
    for (unsigned e = 0; e < 10; ++e) image.put16(walk.val_base + 20 * static_cast<uint32_t>(k) + 2 * e, walk.rows[k][e]);
  image.touch(walk.val_base, walk.val_base + 20 * static_cast<uint32_t>(walk.rows.size()));
  // the output area starts as garbage, so every readout store is seen
  uint32_t out_bytes = static_cast<uint32_t>(walk.lengths.size()) << walk.out_shift();
  for (uint32_t a = 0; a < out_bytes; a += 2) image.put16(walk.out_base + a, 0xBEEF);
  image.touch(walk.out_base, walk.out_base + out_bytes);
}

// READOUT SCHEDULE
// Block b takes one period of as many bundles as the shape has parts:
//   csr.pop of its row number   period * b           S0
//   row << shift                period * b + 1       S1
//   jacc.rd part p              period * b + p       ALU
//   vst of part p               period * b + p + 6   LS, at out + row << shift + 64p
// Scalar registers rotate over eight blocks and the readout vectors over
// eight parts, which keeps every read outside the latency of a later write.
R row_register(uint32_t b) { return R{static_cast<uint8_t>(10 + b % 8)}; }
R address_register(uint32_t b) { return R{static_cast<uint8_t>(20 + b % 8)}; }
V part_register(const Walk& walk, uint32_t b, unsigned part) {
  return V{static_cast<uint8_t>(8 + (b * walk.parts() + part) % 8)};
}

struct Marks {
  uint32_t walk_start = 0;
  uint32_t last_readout = 0;
};

void emit_walk(Program& p, const Walk& walk, unsigned index, Schedule& schedule, Marks& marks) {
  p.s0(cfgi(8, 0, walk.shape)).end();
  p.s0(cfgi(7, 1, walk.rp_base)).end();
  p.s0(cfgi(7, 3, walk.val_base)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, static_cast<uint32_t>(walk.lengths.size()))).end();
  marks.walk_start = p.s0(cfgi(7, 0, 2)).end();

  unsigned period = walk.parts();
  uint32_t blocks = static_cast<uint32_t>(walk.readout_rows().size());
  for (uint32_t b = 0; b < blocks; ++b) {
    size_t base = period * b;
    schedule.place(base, S0, csr_pop(row_register(b)));
    schedule.place(base + 1, S1, slli(address_register(b), row_register(b), static_cast<int32_t>(walk.out_shift())));
    for (unsigned part = 0; part < period; ++part) {
      schedule.place(base + part, ALU, jacc_rd(part_register(walk, b, part), part));
      schedule.place(base + part + 6, LS,
                     vst_ext(part_register(walk, b, part), address_register(b), static_cast<int32_t>(walk.out_base + 64 * part)));
    }
  }
  uint32_t passes = schedule.emit(p, 8 * period);
  marks.last_readout = schedule.address(period * (blocks - 1) + period - 1);
  std::printf("jacc_kernel: %s readout schedule of %zu bundles, loop of %u passes\n", walk.name.c_str(), schedule.size(),
              passes);

  // tail: a pop after the end, and a readout with no block able to close
  uint32_t results = kResults + 0x100 * index;
  p.s0(lui(r1, results)).end();
  p.s0(csr_pop(r2)).alu(jacc_rd(v20, 0)).end();
  pad(p, 6);
  p.s0(rdcfg(r3, 8, 1)).end();
  p.s0(rdcfg(r4, 7, 6)).end();
  p.s0(rdcfg(r5, 7, 9)).end();
  p.s0(cfgi(8, 1, 0)).ls(sw(r2, r1, 0)).end();
  p.ls(sw(r3, r1, 4)).end();
  p.ls(sw(r4, r1, 8)).end();
  p.ls(sw(r5, r1, 12)).end();
  p.ls(vst_ext(v20, r1, 64)).end();
}

// EXACT CHECK
// Sampled blocks and their readouts go to a file in which Python sums every
// product exactly and rounds once to fp32 (ties to even).
bool exact_check(Harness& h, const Walk& walk, pds::Model& model, uint32_t every) {
  mkdir("build", 0755);
  mkdir("build/top", 0755);
  mkdir(kWorkDir, 0755);
  std::string path = std::string(kWorkDir) + "/" + walk.name + ".txt";
  std::vector<uint32_t> blocks = walk.walked_rows();
  unsigned sampled = 0;
  {
    std::ofstream out(path);
    for (size_t b = 0; b < blocks.size(); ++b) {
      if (b % every != 0 && b + 1 != blocks.size()) continue;
      uint32_t row = blocks[b];
      out << walk.shape << " 0 " << walk.lengths[row] << "\n";
      for (uint32_t k = walk.pointer[row]; k < walk.pointer[row + 1]; ++k) {
        for (uint16_t entry : walk.rows[k]) out << entry << " ";
        out << "\n";
      }
      char text[16];
      uint32_t place = walk.out_base + (row << walk.out_shift());
      for (unsigned j = 0; j < 16 * walk.parts(); ++j) {
        std::snprintf(text, sizeof text, "%08x ", model_word(model, place + 4 * j));
        out << text;
      }
      out << "\n";
      ++sampled;
    }
    if (!out.good()) return h.fail("cannot write " + path);
  }
  std::string command = std::string("python3 ") + kExactCheck + " --jacc " + path;
  std::fflush(stdout);
  if (std::system(command.c_str()) != 0) return h.fail("exact check of JACC readouts failed: " + command);
  h.note(std::to_string(sampled) + " blocks of " + walk.name + " checked exactly");
  return true;
}

// Results that follow from the specification alone, checked on the model
// run before the core runs.
bool check_walk_results(Harness& h, const Walk& walk, unsigned index, pds::Model& model) {
  uint32_t results = kResults + 0x100 * index;
  uint32_t status = walk.error_block == kNoWalkError ? 2 : 6;
  const uint32_t want[4] = {0xFFFFFFFFu, 1, status, static_cast<uint32_t>(walk.walked_rows().size())};
  const char* what[4] = {"csr.pop after the end", "JACC status after a readout with no block", "walk status",
                         "row-number position"};
  for (unsigned k = 0; k < 4; ++k) {
    uint32_t seen = model_word(model, results + 4 * k);
    if (seen != want[k]) {
      return h.fail(walk.name + ": model " + what[k] + " " + std::to_string(seen) + ", expected " + std::to_string(want[k]));
    }
  }
  for (unsigned j = 0; j < 16; ++j)
    if (model_word(model, results + 64 + 4 * j) != 0) return h.fail(walk.name + ": model readout with no block is not zero");

  // a block that the walk never reached reads out as zeros, and its row
  // number (all ones) places it just below the output area
  uint32_t readouts = static_cast<uint32_t>(walk.readout_rows().size());
  uint32_t reached = static_cast<uint32_t>(walk.walked_rows().size());
  if (readouts > reached) {
    uint32_t below = (walk.out_base - (1u << walk.out_shift())) % pds::kVmBytes;
    for (unsigned j = 0; j < 16 * walk.parts(); ++j)
      if (model_word(model, below + 4 * j) != 0) return h.fail(walk.name + ": model readout after the failed walk is not zero");
  }
  return true;
}

// TEST
struct Run {
  std::vector<Walk> walks;
  uint32_t exact_every = 1;
  bool measured = false;               // every walk must keep within the target
};

bool jacc_run(Harness& h, Run& run) {
  h.set_base_core(false);
  Image image;
  for (Walk& walk : run.walks) {
    fill_walk(h, walk);
    add_walk(image, walk);
  }
  if (!load_image(h, image)) return false;

  Program p;
  std::vector<Schedule> schedules(run.walks.size());
  std::vector<Marks> marks(run.walks.size());
  for (size_t w = 0; w < run.walks.size(); ++w) emit_walk(p, run.walks[w], static_cast<unsigned>(w), schedules[w], marks[w]);
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;

  // model run and the checks that need no core
  pds::Model copy = h.model();
  if (!run_model_copy(h, copy, 400000)) return false;
  for (size_t w = 0; w < run.walks.size(); ++w) {
    if (!check_walk_results(h, run.walks[w], static_cast<unsigned>(w), copy)) return false;
    if (!exact_check(h, run.walks[w], copy, run.exact_every)) return false;
  }

  // core in lock-step
  std::map<uint32_t, uint64_t> first_issue, last_issue;
  h.issue_observer = [&](unsigned pc) {
    first_issue.emplace(pc, h.cycle());
    last_issue[pc] = h.cycle();
  };
  h.model().start(0, 0);
  if (!check_program(h, 400000)) return false;
  if (!h.write32(kRegIrqStatus, 0xFF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  bool ok = h.wait_irq(400000) && h.finish_kernel();
  h.issue_observer = nullptr;
  if (!ok) return false;
  for (const Walk& walk : run.walks) {
    if (!h.compare_vm(walk.out_base, static_cast<uint32_t>(walk.lengths.size()) << walk.out_shift())) return false;
  }
  for (size_t w = 0; w < run.walks.size(); ++w) {
    const Walk& walk = run.walks[w];
    uint32_t results = kResults + 0x100 * static_cast<uint32_t>(w);
    if (!h.compare_vm(results, 16) || !h.compare_vm(results + 64, 64)) return false;
    if (walk.walked_rows().size() < walk.readout_rows().size() &&
        !h.compare_vm((walk.out_base - (1u << walk.out_shift())) % pds::kVmBytes, 64 * walk.parts())) {
      return false;
    }
  }

  // FIGURES
  for (size_t w = 0; w < run.walks.size(); ++w) {
    const Walk& walk = run.walks[w];
    if (!first_issue.count(marks[w].walk_start) || !last_issue.count(marks[w].last_readout)) {
      return h.fail(walk.name + ": walk start or last readout not seen");
    }
    uint64_t cycles = last_issue[marks[w].last_readout] - first_issue[marks[w].walk_start];
    uint32_t rows = walk.walked_jacc_rows();
    double limit = 1.05 * rows + 64;
    std::printf("jacc_kernel: %-24s shape %u, %u rows in %zu blocks, %llu cycles, limit 1.05 x rows + 64 = %.1f (%s)\n",
                walk.name.c_str(), walk.shape, rows, walk.walked_rows().size(), static_cast<unsigned long long>(cycles),
                limit, cycles <= limit ? "met" : "missed");
    if (run.measured && cycles > limit) return h.fail(walk.name + ": JACC target of 1.05 x rows + 64 cycles missed");
  }
  return true;
}

// The batch that measures the target: 4,096 rows in shape 0, in 512
// blocks whose lengths repeat 4, 12, 5, 11, 6, 10, 7, 9, 8, 8 (mean 8), with
// an empty block after every 16th block, the last one trailing.
std::vector<uint32_t> batch_lengths() {
  const uint32_t cycle[10] = {4, 12, 5, 11, 6, 10, 7, 9, 8, 8};
  std::vector<uint32_t> lengths;
  for (uint32_t b = 0; b < 512; ++b) {
    lengths.push_back(cycle[b % 10]);
    if (b % 16 == 15) lengths.push_back(0);
  }
  return lengths;
}

bool jacc_batch(Harness& h) {
  Run run;
  Walk walk;
  walk.name = "batch_4096";
  walk.lengths = batch_lengths();
  walk.val_base = 0x00000;
  walk.rp_base = 0x14000;
  walk.out_base = 0x15000;
  run.walks.push_back(walk);
  run.exact_every = 16;
  run.measured = true;
  return jacc_run(h, run);
}

// Every block at the shortest length that keeps one row a cycle (4, 2 and 1
// rows for shapes 0, 1 and 2), one walk per shape in turn, so the shape also
// changes between walks. Every seventh block is empty.
bool jacc_min_blocks(Harness& h) {
  Run run;
  const uint32_t minimum[3] = {4, 2, 1};
  uint32_t val = 0x00000, rp = 0x08000, out = 0x10000;
  for (unsigned shape = 0; shape < 3; ++shape) {
    Walk walk;
    walk.name = "minimum_blocks_shape_" + std::to_string(shape);
    walk.shape = shape;
    for (uint32_t b = 0; b < 96; ++b) walk.lengths.push_back(b % 7 == 6 ? 0 : minimum[shape]);
    walk.lengths.push_back(0);
    walk.val_base = val;
    walk.rp_base = rp;
    walk.out_base = out;
    val += 0x2000;
    rp += 0x400;
    out += 0x8000;
    run.walks.push_back(walk);
  }
  run.measured = true;
  return jacc_run(h, run);
}

// Shape 0 blocks of one and two rows back to back. JACC closes them faster
// than four readouts a block can drain them, so the row input is held.
bool jacc_short_blocks(Harness& h) {
  Run run;
  Walk walk;
  walk.name = "short_blocks";
  for (uint32_t b = 0; b < 64; ++b) walk.lengths.push_back(b % 9 == 4 ? 0 : 1 + b % 2);
  walk.val_base = 0x00000;
  walk.rp_base = 0x08000;
  walk.out_base = 0x10000;
  run.walks.push_back(walk);
  return jacc_run(h, run);
}

// row_ptr falls at block 40 of 64, so the walk ends with an error. The
// kernel still reads out all 64 blocks: those after the error find no block
// able to close and complete at once with zeros.
bool jacc_walk_error(Harness& h) {
  Run run;
  Walk walk;
  walk.name = "walk_error";
  walk.shape = 1;
  for (uint32_t b = 0; b < 64; ++b) walk.lengths.push_back(b % 10 == 3 ? 0 : 2 + b % 5);
  walk.error_block = 40;
  walk.val_base = 0x00000;
  walk.rp_base = 0x08000;
  walk.out_base = 0x10000;
  run.walks.push_back(walk);
  return jacc_run(h, run);
}

RegisterTest register_jacc_batch("jacc_batch", jacc_batch);
RegisterTest register_jacc_min_blocks("jacc_min_blocks", jacc_min_blocks);
RegisterTest register_jacc_short_blocks("jacc_short_blocks", jacc_short_blocks);
RegisterTest register_jacc_walk_error("jacc_walk_error", jacc_walk_error);

}  // namespace

}  // namespace tb
