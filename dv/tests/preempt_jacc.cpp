#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "preempt.h"
#include "schedule.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

// KERNEL A
constexpr uint32_t kFedRows = 0x00000;       // six 64-byte rows a block
constexpr uint32_t kFedOut = 0x04000;        // 256 bytes a block
constexpr uint32_t kFedBlocks = 6;
constexpr uint32_t kWalkRows = 0x08000;      // 20-byte JACC rows of the walk
constexpr uint32_t kWalkRowPtr = 0x0E000;
constexpr uint32_t kWalkOut = 0x10000;       // 256 bytes a CSR row
constexpr uint32_t kResults = 0x1F000;
constexpr unsigned kParts = 4;               // shape 0
constexpr unsigned kOutShift = 8;

// KERNEL B
constexpr uint32_t kEntryB = 0x1000;
constexpr uint32_t kOtherRows = 0x30000;
constexpr uint32_t kOtherRowPtr = 0x30400;
constexpr uint32_t kOtherWalk = 0x30800;
constexpr uint32_t kOtherOut = 0x31000;
constexpr uint32_t kOtherBlocks = 3;

constexpr uint32_t kWalkBlocks = 32;          // four passes of the readout loop

// Block lengths of the throughput batch, with an empty block after every
// 16th.
std::vector<uint32_t> walk_lengths(uint32_t blocks) {
  const uint32_t cycle[10] = {4, 12, 5, 11, 6, 10, 7, 9, 8, 8};
  std::vector<uint32_t> lengths;
  for (uint32_t b = 0; b < blocks; ++b) {
    lengths.push_back(cycle[b % 10]);
    if (b % 16 == 15) lengths.push_back(0);
  }
  lengths.push_back(0);
  return lengths;
}

Image make_image(Harness& h, const std::vector<uint32_t>& lengths) {
  Image image;
  for (uint32_t a = 0; a < 384 * kFedBlocks; a += 2) image.put16(kFedRows + a, random_jacc_entry(h.rng));
  image.touch(kFedRows, kFedRows + 384 * kFedBlocks);
  image.touch(kFedOut, kFedOut + 256 * kFedBlocks);

  std::vector<uint32_t> pointer = {0};
  for (uint32_t length : lengths) pointer.push_back(pointer.back() + length);
  for (size_t r = 0; r < pointer.size(); ++r) image.put32(kWalkRowPtr + 4 * static_cast<uint32_t>(r), pointer[r]);
  image.touch(kWalkRowPtr, kWalkRowPtr + 4 * static_cast<uint32_t>(pointer.size()));
  for (uint32_t a = 0; a < 20 * pointer.back(); a += 2) image.put16(kWalkRows + a, random_jacc_entry(h.rng));
  image.touch(kWalkRows, kWalkRows + 20 * pointer.back());
  uint32_t out_bytes = static_cast<uint32_t>(lengths.size()) << kOutShift;
  for (uint32_t a = 0; a < out_bytes; a += 2) image.put16(kWalkOut + a, 0xBEEF);
  image.touch(kWalkOut, kWalkOut + out_bytes);
  image.touch(kResults, kResults + 0x40);

  // kernel B: three fed rows, and a walk of three blocks of two rows
  for (uint32_t a = 0; a < 192; a += 2) image.put16(kOtherRows + a, random_jacc_entry(h.rng));
  image.touch(kOtherRows, kOtherRows + 192);
  for (uint32_t r = 0; r <= kOtherBlocks; ++r) image.put32(kOtherRowPtr + 4 * r, 2 * r);
  image.touch(kOtherRowPtr, kOtherRowPtr + 4 * (kOtherBlocks + 1));
  for (uint32_t a = 0; a < 40 * kOtherBlocks; a += 2) image.put16(kOtherWalk + a, random_jacc_entry(h.rng));
  image.touch(kOtherWalk, kOtherWalk + 40 * kOtherBlocks);
  image.touch(kOtherOut, kOtherOut + 0x200);
  return image;
}

// KERNEL A
// Loop 1 feeds six rows a block with jacc.row, closes the block with
// jacc.swap and reads its four parts. Loop 2 reads out a JACC-mode walk
// with the readout schedule of the JACC kernel test (csr.pop, then the
// four parts of the block, eight blocks a pass).
R row_register(uint32_t b) { return R{static_cast<uint8_t>(10 + b % 8)}; }
R address_register(uint32_t b) { return R{static_cast<uint8_t>(20 + b % 8)}; }
V part_register(uint32_t b, unsigned part) { return V{static_cast<uint8_t>(8 + (b * kParts + part) % 8)}; }

struct KernelA {
  std::vector<uint32_t> words;
  std::vector<uint32_t> fed_body;
};

KernelA build_kernel(const std::vector<uint32_t>& lengths, Schedule& schedule, Label& fed_last) {
  KernelA kernel;
  Program p;
  p.bundle().s0(lui(r1, kFedRows)).s1(lui(r2, kFedOut)).end();
  p.s0(cfgi(8, 0, 0)).end();

  // loop 1: rows from jacc.row
  p.s0(loopi(0, kFedBlocks, fed_last)).end();
  std::vector<uint32_t>& body = kernel.fed_body;
  for (unsigned k = 0; k < 6; ++k) body.push_back(p.ls(vld_ext(V{static_cast<uint8_t>(1 + k)}, r1, static_cast<int32_t>(64 * k))).end());
  body.push_back(p.s0(addi(r1, r1, 384)).alu(jacc_row(v1)).end());
  for (unsigned k = 1; k < 6; ++k) body.push_back(p.alu(jacc_row(V{static_cast<uint8_t>(1 + k)})).end());
  body.push_back(p.alu(jacc_swap()).end());
  for (unsigned k = 0; k < kParts; ++k) body.push_back(p.alu(jacc_rd(V{static_cast<uint8_t>(16 + k)}, k)).end());
  body.push_back(p.s0(nop()).end());
  body.push_back(p.s0(nop()).end());
  for (unsigned k = 0; k < 3; ++k) body.push_back(p.ls(vst_ext(V{static_cast<uint8_t>(16 + k)}, r2, static_cast<int32_t>(64 * k))).end());
  p.bind(fed_last);
  body.push_back(p.s0(addi(r2, r2, 256)).ls(vst_ext(v19, r2, 192)).end());

  // loop 2: a JACC-mode walk read out block by block
  p.s0(cfgi(7, 1, kWalkRowPtr)).end();
  p.s0(cfgi(7, 3, kWalkRows)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, static_cast<uint32_t>(lengths.size()))).end();
  p.s0(cfgi(7, 0, 2)).end();
  uint32_t blocks = 0;
  for (uint32_t length : lengths) blocks += length ? 1 : 0;
  for (uint32_t b = 0; b < blocks; ++b) {
    size_t base = kParts * b;
    schedule.place(base, S0, csr_pop(row_register(b)));
    schedule.place(base + 1, S1, slli(address_register(b), row_register(b), static_cast<int32_t>(kOutShift)));
    for (unsigned part = 0; part < kParts; ++part) {
      schedule.place(base + part, ALU, jacc_rd(part_register(b, part), part));
      schedule.place(base + part + 6, LS,
                     vst_ext(part_register(b, part), address_register(b), static_cast<int32_t>(kWalkOut + 64 * part)));
    }
  }
  schedule.emit(p, 8 * kParts, 1);

  // tail: a pop after the end and the walk's positions
  p.s0(lui(r1, kResults)).end();
  p.s0(csr_pop(r2)).end();
  p.s0(rdcfg(r3, 7, 6)).end();
  p.s0(rdcfg(r4, 7, 7)).end();
  p.s0(rdcfg(r5, 7, 8)).end();
  p.s0(rdcfg(r6, 7, 9)).end();
  p.s0(rdcfg(r7, 8, 1)).end();
  for (unsigned k = 0; k < 6; ++k) p.ls(sw(R{static_cast<uint8_t>(2 + k)}, r1, static_cast<int32_t>(4 * k))).end();
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
  return kernel;
}

// KERNEL B
// Shape 1 from jacc.row under rounding toward zero, then a shape 2 walk,
// over the registers kernel A keeps across the switch.
std::vector<uint32_t> build_other() {
  Program p;
  p.set_origin(kEntryB);
  p.bundle().s0(lui(r1, kOtherRows)).s1(lui(r2, kOtherOut)).end();
  p.s0(cfgi(0, 0, 1)).s1(lui(r9, 0x5A5A5A5Au)).end();
  p.s0(cfgi(8, 0, 1)).end();
  for (unsigned k = 0; k < 3; ++k) p.ls(vld_ext(V{static_cast<uint8_t>(1 + k)}, r1, static_cast<int32_t>(64 * k))).end();
  for (uint8_t k = 10; k < 28; ++k) p.s0(lui(R{k}, 0x3000u + k)).end();
  for (uint8_t v = 8; v < 20; ++v) p.alu(vbcast(V{v}, r9)).end();
  for (unsigned k = 0; k < 3; ++k) p.alu(jacc_row(V{static_cast<uint8_t>(1 + k)})).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_rd(v16, 0)).end();
  p.alu(jacc_rd(v17, 1)).end();
  pad(p, 6);
  p.ls(vst_ext(v16, r2, 0)).end();
  p.ls(vst_ext(v17, r2, 64)).end();

  p.s0(cfgi(8, 0, 2)).end();
  p.s0(cfgi(7, 1, kOtherRowPtr)).end();
  p.s0(cfgi(7, 3, kOtherWalk)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, kOtherBlocks)).end();
  p.s0(cfgi(7, 0, 2)).end();
  for (unsigned k = 0; k < kOtherBlocks; ++k) {
    p.s0(csr_pop(R{static_cast<uint8_t>(3 + k)})).alu(jacc_rd(V{static_cast<uint8_t>(20 + k)}, 0)).end();
  }
  pad(p, 6);
  for (unsigned k = 0; k < kOtherBlocks; ++k) {
    p.ls(vst_ext(V{static_cast<uint8_t>(20 + k)}, r2, static_cast<int32_t>(128 + 64 * k))).end();
    p.ls(sw(R{static_cast<uint8_t>(3 + k)}, r2, static_cast<int32_t>(0x100 + 4 * k))).end();
  }
  p.s0(rdcfg(r8, 0, 1)).end();
  p.ls(sw(r8, r2, 0x10C)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool preempt_jacc(Harness& h) {
  h.set_base_core(false);
  std::vector<uint32_t> lengths = walk_lengths(kWalkBlocks);
  if (!load_image(h, make_image(h, lengths))) return false;
  Schedule schedule;
  Label fed_last;
  KernelA kernel = build_kernel(lengths, schedule, fed_last);
  if (!h.load_program(0, 0, kernel.words) || !h.load_program(1, kEntryB, build_other())) return false;
  if (!h.write32(kRegEntry1, kEntryB)) return false;
  h.model().set_entry(1, kEntryB);
  const uint32_t walk_out_bytes = static_cast<uint32_t>(lengths.size()) << kOutShift;

  pds::Model copy = h.model();
  if (!run_model_copy(h, copy, 400000)) return false;
  if (!check_program(h, 400000) || !check_program(h, 10000, 1, kEntryB)) return false;

  // Readouts are taken from the design's stores in every run and compared
  // with the uninterrupted run, as the lock-step engine compares each store
  // with the model. Vector memory itself is read back after the first and
  // the last run.
  KernelSwitch kernel_switch(h, kEntryB);
  StoreCapture stores(h);
  TimedSweep sweep(h, kernel_switch, {{"fed", body_between(kernel.fed_body)}, {"walk", folded_body(schedule)}});
  auto read_back = [&] {
    return h.compare_vm(kFedOut, 256 * kFedBlocks) && h.compare_vm(kWalkOut, walk_out_bytes) &&
           compare_with_run(h, copy, kFedOut, 256 * kFedBlocks, "blocks fed by jacc.row") &&
           compare_with_run(h, copy, kWalkOut, walk_out_bytes, "blocks of the walk");
  };
  auto check_run = [&](unsigned run) {
    std::string what = "run " + std::to_string(run);
    if (!stores.compare(copy, kFedOut, 256 * kFedBlocks, what + ", blocks fed by jacc.row") ||
        !stores.compare(copy, kWalkOut, walk_out_bytes, what + ", blocks of the walk")) {
      return false;
    }
    stores.clear();
    if (!h.compare_vm(kResults, 24) || !h.compare_vm(kOtherOut, 0x110)) return false;
    if (!compare_with_run(h, copy, kResults, 24, what + ", walk positions and status")) return false;
    return run != 0 || read_back();
  };
  bool ok = sweep.run(check_run) && read_back();
  std::printf("preempt_jacc: %zu aimed runs, %u on their bundle, %u switches, %u runs off the recorded timing (at most %zu bundles before the stop, %s), "
              "kernel A alone %llu cycles, lead %d cycles, worst switch %llu cycles\n",
              sweep.attempts().size(), sweep.hits(), sweep.switches(), sweep.diverged(), sweep.most_off_timing(),
              sweep.unrepeated() ? "first two runs differ" : "first two runs alike",
              static_cast<unsigned long long>(sweep.recorded_cycles()), sweep.lead(),
              static_cast<unsigned long long>(kernel_switch.worst_switch()));
  return ok;
}

RegisterTest register_preempt_jacc("preempt_jacc", preempt_jacc);

}  // namespace

}  // namespace tb
