#include <cstdio>

#include "top_tests.h"

namespace tb {

using namespace pds::assembler;

namespace {

uint16_t fp16_value(std::mt19937_64& rng) {
  uint32_t exponent = 10 + rng() % 11;
  return static_cast<uint16_t>((rng() & 1) << 15 | exponent << 10 | (rng() & 0x3FF));
}

uint32_t fp32_value(std::mt19937_64& rng) {
  uint32_t exponent = 120 + rng() % 15;
  return static_cast<uint32_t>((rng() & 1) << 31 | exponent << 23 | (rng() & 0x7FFFFF));
}

void stage(Program& program, const DmaDescriptor& d) {
  const uint32_t fields[7] = {d.axi_addr, d.vm_addr, d.row_len, d.rows, d.axi_pitch, d.vm_pitch, d.flags};
  for (unsigned field = 0; field < 7; ++field) program.s0(cfgi(5, field, fields[field])).end();
}

constexpr uint32_t kOutBytes = 320;          // moved out by DMA
constexpr uint32_t kOutCompareBytes = 336;   // plus the DMA result words

}  // namespace

void pad(Program& program, unsigned bundles) {
  for (unsigned k = 0; k < bundles; ++k) program.s0(nop()).end();
}

std::vector<uint32_t> build_main_path(const MainPath& path) {
  Program p;
  Label taken, never, body_last;

  // SCALAR ALU AND MULTIPLY
  p.bundle().s0(addi(r2, r0, 5)).s1(addi(r3, r0, -3)).end();
  p.bundle().s0(add(r4, r2, r3)).s1(xor_(r5, r2, r3)).end();
  p.bundle().s0(mul(r6, r4, r2)).s1(sll(r7, r2, r2)).end();
  p.s0(lui(r8, 0x12345678)).end();
  pad(p, 1);
  p.bundle().s0(mulh(r9, r8, r6)).s1(sub(r10, r6, r4)).end();

  // BRANCHES
  p.bundle().s0(beq(r2, r2, taken)).s1(addi(r11, r0, 1)).end();
  p.s0(addi(r12, r0, 99)).end();
  p.bind(taken);
  p.bundle().s0(bne(r2, r2, never)).s1(addi(r13, r0, 7)).end();

  // ZERO-OVERHEAD LOOP
  p.s0(addi(r14, r0, 0)).end();
  p.s0(loopi(0, 4, body_last)).end();
  p.bundle().s0(addi(r14, r14, 3)).s1(addi(r15, r14, 1)).end();
  p.bind(body_last);
  p.s0(add(r16, r14, r2)).end();
  p.bind(never);
  p.s0(nop()).end();

  // DMA IN
  stage(p, {path.axi_in, path.vm_in, 256, 2, 512, 256, 0});
  p.s0(dma_go(r17, 0)).end();
  pad(p, 3);
  p.s0(dma_wait(r18, 0)).end();
  p.s0(lui(r19, path.vm_in)).end();
  p.ls(vld(v1, r19, 0)).end();
  p.ls(vld(v2, r19, 32)).end();
  p.ls(vld(v3, r19, 64)).end();
  p.ls(vld(v4, r19, 96)).end();
  pad(p, 3);

  // FMA AND ALU
  p.bundle().fma(fmul_h(v5, v1, v2)).alu(vadd(v8, v1, v2)).end();
  p.bundle().fma(fmul_s(v6, v3, v4)).alu(vxor(v9, v1, v3)).end();
  p.alu(vimax(v10, v1, v4)).end();
  p.alu(vfcmp_h(p1, v1, v2, 2)).end();
  p.alu(vfmax(v11, v1, v2)).end();
  p.s0(cfgi(0, 0, 1)).end();
  p.fma(fma_h(v5, v3, v4)).end();
  p.fma(fma_s(v6, v1, v2).pred(p1)).end();
  p.alu(vmov(v13, v1)).end();
  pad(p, 1);
  p.bundle().s0(lui(r20, path.vm_out)).alu(vadd(v13, v1, v2, true).pred(p1)).end();
  p.s0(lui(r21, path.vm_out + 256)).end();
  pad(p, 3);

  // STORES
  p.bundle().ls(vst(v5, r20, 0)).alu(vext(r22, v10, 3)).end();
  p.ls(vst(v6, r20, 32)).end();
  p.ls(vst(v8, r20, 64).pred(p1)).end();
  p.ls(vst(v13, r20, 96)).end();
  const R scalars[12] = {r4, r5, r6, r7, r9, r10, r11, r13, r14, r16, r17, r18};
  for (unsigned k = 0; k < 12; ++k) p.ls(sw(scalars[k], r21, 4 * k)).end();
  p.ls(sw(r22, r21, 48)).end();
  p.ls(sh(r9, r21, 52)).end();
  p.ls(sb(r2, r21, 55)).end();
  pad(p, 8);

  // DMA OUT
  stage(p, {path.axi_out, path.vm_out, kOutBytes, 1, 0, 0, 1});
  p.s0(dma_go(r23, 1)).end();
  pad(p, 3);
  p.s0(dma_wait(r24, 1)).end();
  p.ls(sw(r23, r21, 64)).end();
  p.ls(sw(r24, r21, 68)).end();
  p.s0(done()).end();

  p.finish();
  return p.words();
}

bool prepare_main_path(Harness& h, const MainPath& path) {
  for (uint32_t row = 0; row < 2; ++row) {
    uint32_t base = path.axi_in + 512 * row;
    for (uint32_t k = 0; k < 256; k += 4) {
      uint32_t word = k < 128 ? uint32_t(fp16_value(h.rng)) | uint32_t(fp16_value(h.rng)) << 16 : fp32_value(h.rng);
      h.axi_image.write32(base + k, word);
      h.reference_image.write32(base + k, word);
    }
  }
  std::vector<uint32_t> fill(kOutCompareBytes / 4);
  for (uint32_t& word : fill) word = static_cast<uint32_t>(h.rng());
  return h.write_vm(path.vm_out, fill);
}

bool run_main_path(Harness& h, const MainPath& path) {
  std::vector<uint32_t> program = build_main_path(path);
  if (!h.load_program(0, 0, program)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(50000)) return false;

  uint32_t status = 0;
  if (!h.read32(kRegIrqStatus, status)) return false;
  if (!(status & kIrqDone)) return h.fail("IRQ_STATUS done bit clear with irq_o high");
  if (!h.finish_kernel()) return false;
  if (!h.compare_vm(path.vm_in, 512) || !h.compare_vm(path.vm_out, kOutCompareBytes) || !h.compare_axi()) return false;

  // interrupt clears with its status bit
  if (!h.write32(kRegIrqStatus, kIrqDone)) return false;
  h.run(4);
  if (h.top_irq()) return h.fail("irq_o still high after IRQ_STATUS done was cleared");
  if (!h.read32(kRegStatus, status)) return false;
  if (status & 0x3) return h.fail("STATUS reports running or halted after done");
  return true;
}

namespace {

bool main_path(Harness& h) {
  MainPath path;
  return prepare_main_path(h, path) && run_main_path(h, path);
}

RegisterTest register_main_path("main_path", main_path);

}  // namespace

}  // namespace tb
