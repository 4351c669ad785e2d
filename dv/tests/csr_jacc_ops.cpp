#include <array>
#include <string>
#include <vector>

#include "directed.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kRowPtr = 0x1000;
constexpr uint32_t kColumns = 0x2000;
constexpr uint32_t kValues = 0x3000;
constexpr uint32_t kX = 0x4000;
constexpr uint32_t kY = 0x6000;
constexpr uint32_t kOut = 0x7000;            // vector results, 64 bytes each
constexpr uint32_t kScalars = 0x7F00;        // scalar results, 4 bytes each
constexpr uint32_t kJaccRows = 0x8000;       // ALU-fed JACC rows, 64 bytes each
constexpr uint32_t kWalkRows = 0x9000;       // JACC rows of the walk, 20 bytes each
constexpr uint32_t kIrqWalkError = 1u << 7;

// Vector memory is not reset, so the result areas are loaded with zeros.
void clear_results(Image& image) {
  image.touch(kY, kY + 0x100);
  image.touch(kOut, kOut + 0x800);
  image.touch(kScalars, kScalars + 0x100);
}

uint16_t random_half(std::mt19937_64& rng) {
  return static_cast<uint16_t>((rng() & 0x8000) | (12 + rng() % 6) << 10 | (rng() & 0x3FF));
}

// Runs the loaded kernel in lock-step with the model to done, then compares
// the result areas.
bool run_kernel(Harness& h, uint64_t limit) {
  h.model().start(0, 0);
  if (!check_program(h, limit)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(limit) || !h.finish_kernel()) return false;
  return h.compare_vm(kY, 0x100) && h.compare_vm(kOut, 0x800) && h.compare_vm(kScalars, 0x100);
}

// SPMV WALK
// Rows of 5, 0, 40, 3, 0, 17 and 9 nonzeros give 74 nonzeros, three chunks.
// The index queue is popped first, the value queue later at its own pace,
// and the row-number queue by csr.pop under each guard and by scatters.
// Every queue is popped once past the end. With shared set, two bundles
// hold a scatter and a csr.pop, which pop one chunk between them.
Image spmv_image(Harness& h, const std::vector<uint32_t>& lengths, uint32_t error_row) {
  Image image;
  std::vector<uint32_t> pointer = {0};
  for (uint32_t length : lengths) pointer.push_back(pointer.back() + length);
  if (error_row < lengths.size()) pointer[error_row + 1] = pointer[error_row] - 1;
  for (size_t r = 0; r < pointer.size(); ++r) image.put32(kRowPtr + 4 * static_cast<uint32_t>(r), pointer[r]);
  image.touch(kRowPtr, kRowPtr + 4 * static_cast<uint32_t>(pointer.size()));
  uint32_t nonzeros = pointer.back() + 32;
  for (uint32_t k = 0; k < nonzeros; ++k) {
    image.put16(kColumns + 2 * k, static_cast<uint16_t>(h.rng() % 64));
    image.put16(kValues + 2 * k, random_half(h.rng));
  }
  image.touch(kColumns, kColumns + 2 * nonzeros);
  image.touch(kValues, kValues + 2 * nonzeros);
  for (uint32_t c = 0; c < 64; ++c) image.put16(kX + 2 * c, random_half(h.rng));
  image.touch(kX, kX + 128);
  clear_results(image);
  for (uint32_t a = kY; a < kY + 0x100; a += 2) image.put16(a, 0xBEEF);
  return image;
}

void start_walk(Program& p, uint32_t rows, uint32_t mode, uint32_t val_base) {
  p.s0(cfgi(7, 1, kRowPtr)).end();
  p.s0(cfgi(7, 2, kColumns)).end();
  p.s0(cfgi(7, 3, val_base)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, rows)).end();
  p.s0(cfgi(7, 0, mode)).end();
}

void store_vectors(Program& p, unsigned first, unsigned count, unsigned slot) {
  for (unsigned k = 0; k < count; ++k) {
    p.ls(vst_ext(V{static_cast<uint8_t>(first + k)}, r3, static_cast<int32_t>(64 * (slot + k)))).end();
  }
}

void store_scalars(Program& p, unsigned first, unsigned count, unsigned slot) {
  for (unsigned k = 0; k < count; ++k) {
    p.ls(sw(R{static_cast<uint8_t>(first + k)}, r11, static_cast<int32_t>(4 * (slot + k)))).end();
  }
}

bool csr_spmv_run(Harness& h, bool shared) {
  if (!load_image(h, spmv_image(h, {5, 0, 40, 3, 0, 17, 9}, ~0u))) return false;

  Program p;
  p.bundle().s0(lui(r1, kX)).s1(lui(r2, kY)).end();
  p.s0(lui(r3, kOut)).s1(lui(r11, kScalars)).end();
  p.s0(lui(r9, 0x5A5A)).s1(lui(r10, 0x00FF0F0Fu)).end();
  p.s0(lui(r12, 1)).s1(lui(r7, 0x777)).alu(vbcast(v3, r9)).end();
  p.alu(pfroms(p6, r10)).end();
  p.alu(pfroms(p5, r12)).end();
  pad(p, 2);
  start_walk(p, 7, 1, kValues);

  // index queue, back to back, the third under a partial predicate
  p.ls(vgather_csr(v1, r1)).end();
  p.ls(vgather_csr(v2, r1)).end();
  p.ls(vgather_csr(v3, r1).pred(p6)).end();
  p.ls(vgather_csr(v4, r1)).end();

  // value queue, two bundles apart, then past the end
  p.alu(csr_val(v5, p1)).end();
  pad(p, 1);
  p.alu(csr_val(v6, p2)).end();
  p.alu(csr_val(v7, p3)).end();
  p.alu(csr_val(v8, p4)).end();
  pad(p, 2);

  // row-number queue
  p.s0(csr_pop(r4)).end();
  if (shared) {
    p.s0(csr_pop(r5)).ls(vscatter_csr(v6, r2)).end();
  } else {
    p.ls(vscatter_csr(v6, r2)).end();
  }
  p.s0(csr_pop(r6).when(p5)).end();
  p.s0(csr_pop(r7).unless(p5)).s1(add(r13, r6, r6)).end();
  if (shared) {
    p.s0(csr_pop(r8)).ls(vscatter_csr(v7, r2)).end();
  } else {
    p.s0(csr_pop(r8)).end();
    p.ls(vscatter_csr(v7, r2)).end();
    p.s0(csr_pop(r5)).end();
  }
  p.s0(csr_pop(r14).when(p5)).end();
  p.ls(vscatter_csr(v8, r2)).end();
  p.ls(vsync()).end();

  // results
  p.s0(rdcfg(r15, 7, 6)).end();
  p.s0(rdcfg(r16, 7, 7)).end();
  p.s0(rdcfg(r17, 7, 8)).end();
  p.s0(rdcfg(r18, 7, 9)).end();
  store_vectors(p, 1, 8, 0);
  p.alu(ptos(r19, p1)).end();
  p.alu(ptos(r20, p2)).end();
  p.alu(ptos(r21, p3)).end();
  p.alu(ptos(r22, p4)).end();
  pad(p, 2);
  store_scalars(p, 4, 19, 0);
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;
  return run_kernel(h, 20000);
}

bool csr_spmv_ops(Harness& h) { return csr_spmv_run(h, false); }
bool csr_spmv_shared_pop(Harness& h) { return csr_spmv_run(h, true); }

// WALK ERROR
// row_ptr falls at row 2, so only rows 0 and 1 are handed out and the walk
// raises IRQ_STATUS bit 7.
bool csr_walk_error_irq(Harness& h) {
  if (!load_image(h, spmv_image(h, {20, 30, 12, 4}, 2))) return false;

  Program p;
  p.bundle().s0(lui(r1, kX)).s1(lui(r2, kY)).end();
  p.s0(lui(r3, kOut)).s1(lui(r11, kScalars)).end();
  pad(p, 1);
  start_walk(p, 4, 1, kValues);
  p.s0(csr_pop(r4)).ls(vgather_csr(v1, r1)).alu(csr_val(v5, p1)).end();
  p.s0(csr_pop(r5)).ls(vgather_csr(v2, r1)).alu(csr_val(v6, p2)).end();
  p.s0(csr_pop(r6)).ls(vgather_csr(v3, r1)).alu(csr_val(v7, p3)).end();
  p.ls(vsync()).end();
  p.s0(rdcfg(r7, 7, 6)).end();
  p.s0(rdcfg(r8, 7, 7)).end();
  p.s0(rdcfg(r9, 7, 8)).end();
  p.s0(rdcfg(r10, 7, 9)).end();
  store_vectors(p, 1, 3, 0);
  store_vectors(p, 5, 3, 3);
  store_scalars(p, 4, 7, 0);
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;
  if (!run_kernel(h, 20000)) return false;

  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (!(irq & kIrqWalkError)) return h.fail("IRQ_STATUS bit 7 not set by the walk error, IRQ_STATUS " + std::to_string(irq));
  if (!h.write32(kRegIrqEnable, kIrqWalkError)) return false;
  h.run(4);
  if (!h.top_irq()) return h.fail("irq_o low with the walk error enabled");
  if (!h.write32(kRegIrqStatus, kIrqWalkError) || !h.write32(kRegIrqEnable, 0)) return false;
  return true;
}

// JACC OPS
// ALU-fed blocks in each shape, the last part read under a second rounding
// mode, a part above the last, an empty block, a block with a NaN entry, a
// readout with no block, then a JACC-mode walk read out with csr.pop. With
// position set, the walk's value-queue position (JACC rows sent) is read
// at the end.
bool csr_jacc_run(Harness& h, bool position) {
  Image image;
  for (uint32_t row = 0; row < 24; ++row) {
    for (uint32_t e = 0; e < 32; ++e) {
      uint16_t half = random_half(h.rng);
      if (row == 13 && e == 7) half = 0x7E00;
      image.put16(kJaccRows + 64 * row + 2 * e, half);
    }
  }
  image.touch(kJaccRows, kJaccRows + 64 * 24);
  const std::vector<uint32_t> blocks = {4, 0, 5, 1, 6};
  std::vector<uint32_t> pointer = {0};
  for (uint32_t length : blocks) pointer.push_back(pointer.back() + length);
  for (size_t r = 0; r < pointer.size(); ++r) image.put32(kRowPtr + 4 * static_cast<uint32_t>(r), pointer[r]);
  image.touch(kRowPtr, kRowPtr + 4 * static_cast<uint32_t>(pointer.size()));
  for (uint32_t k = 0; k < 10 * pointer.back(); ++k) image.put16(kWalkRows + 2 * k, random_half(h.rng));
  image.touch(kWalkRows, kWalkRows + 20 * pointer.back());
  clear_results(image);
  if (!load_image(h, image)) return false;

  Program p;
  p.bundle().s0(lui(r1, kJaccRows)).s1(lui(r3, kOut)).end();
  p.s0(lui(r11, kScalars)).s1(lui(r10, 0x0000F0F3u)).end();
  p.alu(pfroms(p6, r10)).end();
  for (unsigned k = 1; k <= 5; ++k) p.alu(vbcast(V{static_cast<uint8_t>(k)}, r10)).end();
  for (unsigned k = 0; k < 24; ++k) {
    p.ls(vld_ext(V{static_cast<uint8_t>(8 + k % 24)}, r1, static_cast<int32_t>(64 * k))).end();
  }
  pad(p, 4);
  unsigned out = 0;

  // shape 0, parts 0 and 1 to even, 2 and 3 toward zero
  p.s0(cfgi(8, 0, 0)).end();
  for (unsigned k = 0; k < 5; ++k) p.alu(jacc_row(V{static_cast<uint8_t>(8 + k)})).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_rd(v1, 0)).end();
  p.alu(jacc_rd(v2, 1)).end();
  p.s0(cfgi(0, 0, 1)).end();
  p.alu(jacc_rd(v3, 2)).end();
  p.alu(jacc_rd(v4, 3).pred(p6)).end();
  p.s0(cfgi(0, 0, 0)).end();
  pad(p, 6);
  store_vectors(p, 1, 4, out);
  out += 4;

  // shape 1, a part above the last between the two
  p.s0(cfgi(8, 0, 1)).end();
  for (unsigned k = 5; k < 8; ++k) p.alu(jacc_row(V{static_cast<uint8_t>(8 + k)})).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_rd(v1, 0)).end();
  p.alu(jacc_rd(v2, 2)).end();
  p.alu(jacc_rd(v3, 1)).end();
  pad(p, 6);
  store_vectors(p, 1, 3, out);
  out += 3;

  // shape 2, the NaN entry (row 13, J7) in one block, two blocks queued
  p.s0(cfgi(8, 0, 2)).end();
  for (unsigned k = 8; k < 12; ++k) p.alu(jacc_row(V{static_cast<uint8_t>(8 + k)})).end();
  p.alu(jacc_swap()).end();
  for (unsigned k = 12; k < 15; ++k) p.alu(jacc_row(V{static_cast<uint8_t>(8 + k)})).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_rd(v1, 0)).end();
  p.alu(jacc_rd(v2, 0).pred(p6)).end();
  p.alu(jacc_rd(v3, 0)).end();
  pad(p, 6);
  store_vectors(p, 1, 3, out);
  out += 3;

  // no block can close: zeros and the no-block bit
  p.alu(jacc_rd(v4, 0)).end();
  pad(p, 6);
  p.s0(rdcfg(r4, 8, 1)).end();
  p.s0(rdcfg(r5, 0, 1)).end();
  p.s0(cfgi(8, 1, 0)).end();
  p.s0(cfgi(0, 1, 0)).end();
  store_vectors(p, 4, 1, out);
  out += 1;

  // JACC-mode walk in shape 0: csr.pop then the four parts of each block
  p.s0(cfgi(8, 0, 0)).end();
  start_walk(p, static_cast<uint32_t>(blocks.size()), 2, kWalkRows);
  unsigned scalar = 6;
  for (unsigned b = 0; b < 4; ++b) {
    p.s0(csr_pop(R{static_cast<uint8_t>(scalar++)})).alu(jacc_rd(v1, 0)).end();
    p.alu(jacc_rd(v2, 1)).end();
    p.alu(jacc_rd(v3, 2)).end();
    p.alu(jacc_rd(v4, 3)).end();
    pad(p, 6);
    store_vectors(p, 1, 4, out);
    out += 4;
  }
  p.s0(csr_pop(r10)).alu(jacc_rd(v5, 0)).end();
  pad(p, 6);
  p.s0(rdcfg(r12, 7, 6)).end();
  p.s0(position ? rdcfg(r13, 7, 8) : rdcfg(r13, 7, 7)).end();
  p.s0(rdcfg(r14, 7, 9)).end();
  p.s0(rdcfg(r15, 8, 1)).end();
  store_vectors(p, 5, 1, out);
  store_scalars(p, 4, 12, 0);
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;
  return run_kernel(h, 40000);
}

bool csr_jacc_ops(Harness& h) { return csr_jacc_run(h, false); }
bool csr_jacc_value_position(Harness& h) { return csr_jacc_run(h, true); }

RegisterTest register_csr_spmv_ops("csr_spmv_ops", csr_spmv_ops);
RegisterTest register_csr_spmv_shared_pop("csr_spmv_shared_pop", csr_spmv_shared_pop);
RegisterTest register_csr_jacc_value_position("csr_jacc_value_position", csr_jacc_value_position);
RegisterTest register_csr_walk_error_irq("csr_walk_error_irq", csr_walk_error_irq);
RegisterTest register_csr_jacc_ops("csr_jacc_ops", csr_jacc_ops);

}  // namespace

}  // namespace tb
