#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kGather = 0x10000;      // 2 KiB of data read by gathers
constexpr uint32_t kIndices = 0x11000;     // index vectors
constexpr uint32_t kScatter = 0x12000;     // scatter target
constexpr uint32_t kOut = 0x14000;
constexpr uint32_t kCircular = 0x10400;

std::vector<uint32_t> build() {
  Program p;

  // PROLOGUE
  p.bundle().s0(lui(r1, kGather)).s1(lui(r2, kIndices)).end();
  p.bundle().s0(lui(r3, kScatter)).s1(addi(r4, r0, 6)).end();
  p.bundle().s0(lui(r5, 128)).s1(lui(r10, kOut)).end();
  p.ls(vld(v10, r2, 0)).end();             // indices 0 to 1023
  p.ls(vld(v11, r2, 32)).end();            // indices 0 to 63, with repeats
  p.ls(vld(v12, r1, 0)).end();
  p.ls(vld(v13, r1, 32)).end();
  pad(p, 3);

  // GATHER READ BY THE NEXT BUNDLE, BY EACH SLOT
  p.ls(vgather(v1, r1, v10)).end();
  p.alu(vadd(v2, v1, v12)).end();
  p.ls(vgather(v9, r1, v11)).end();
  p.fma(fadd_h(v14, v9, v12)).end();
  p.ls(vgather(v15, r1, v10)).end();
  p.bundle().ls(vst(v15, r10, 0)).alu(vext(r6, v15, 7)).end();

  // STRIDED LOAD READ BY THE NEXT BUNDLE
  p.ls(vlds(v3, r1, r4)).end();
  p.alu(vxor(v4, v3, v13)).end();

  // CIRCULAR GATHER RIGHT AFTER ITS CONFIGURATION
  p.s0(cfgi(1, 0, 1)).end();
  p.s0(cfgi(1, 1, kCircular)).end();
  p.s0(cfgi(1, 8, 100)).end();
  p.s0(cfgi(1, 9, 7)).end();
  p.s0(cfgi(1, 10, 3)).end();
  p.ls(vldc(v5, 0)).end();
  p.bundle().ls(vldc(v7, 0)).alu(vadd(v6, v5, v5)).end();
  p.alu(vsub(v16, v7, v12)).end();

  // WRITE AFTER AN UNFINISHED GATHER
  p.ls(vgather(v8, r1, v11)).end();
  p.alu(vmov(v8, v12)).end();

  // FIFTH SCHEDULER OP
  // Stride 128 puts every lane in one bank, so the first four are still in
  // flight when the fifth reaches decode.
  p.ls(vlds(v17, r1, r5)).end();
  p.ls(vlds(v18, r2, r5)).end();
  p.ls(vlds(v19, r3, r5)).end();
  p.ls(vlds(v25, r1, r5)).end();
  p.ls(vlds(v26, r2, r5)).end();
  p.alu(vadd(v20, v17, v26)).end();
  p.alu(vadd(v27, v18, v19)).end();
  p.alu(vxor(v28, v25, v20)).end();

  // SCATTER, VSYNC, FIXED-PATH LOADS OF THE SAME BYTES
  p.ls(vscatter(v12, r3, v11)).end();
  p.ls(vsync()).end();
  p.ls(vld(v21, r3, 0)).end();
  p.ls(vld(v22, r3, 32)).end();
  p.ls(lw(r9, r3, 8)).end();
  pad(p, 3);
  p.alu(vadd(v23, v21, v22)).end();

  // GATHER, VSYNC, STORE OVER THE BYTES IT READ
  p.ls(vgather(v24, r1, v11)).end();
  p.ls(vsync()).end();
  p.ls(vst(v13, r1, 0)).end();
  p.ls(vst(v2, r1, 32)).end();

  // RESULTS
  p.ls(vst(v2, r10, 32)).end();
  p.ls(vst(v4, r10, 64)).end();
  p.ls(vst(v6, r10, 96)).end();
  p.bundle().s0(lui(r11, kOut + 256)).ls(vst(v16, r10, 128)).end();
  p.ls(vst(v8, r11, 0)).end();
  p.ls(vst(v14, r11, 32)).end();
  p.ls(vst(v27, r11, 64)).end();
  p.ls(vst(v28, r11, 96)).end();
  p.bundle().s0(lui(r12, kOut + 512)).ls(vst(v23, r11, 128)).end();
  p.ls(vst(v24, r12, 0)).end();
  p.ls(sw(r9, r12, 64)).end();
  p.ls(sw(r6, r12, 68)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool gather_interlock(Harness& h) {
  // Stride-128 loads reach 4 KiB from each base.
  if (!dma_fill_vm(h, kGather, 4096) || !dma_fill_vm(h, kIndices, 4096) || !dma_fill_vm(h, kScatter, 4096) ||
      !dma_fill_vm(h, kOut, 768)) {
    return false;
  }

  // INDEX VECTORS
  std::vector<uint32_t> indices(32);
  for (unsigned k = 0; k < 16; ++k) indices[k] = static_cast<uint32_t>(h.rng() % 1024 | (h.rng() % 1024) << 16);
  for (unsigned k = 16; k < 32; ++k) indices[k] = static_cast<uint32_t>(h.rng() % 64 | (h.rng() % 64) << 16);
  indices[20] = indices[21] = 5 | 9u << 16;   // repeated indices, the higher lane wins
  if (!h.write_vm(kIndices, indices)) return false;

  if (!h.load_program(0, 0, build())) return false;
  if (!check_program(h, 2000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(20000)) return false;
  if (!h.finish_kernel()) return false;
  return h.compare_vm(kOut, 768) && h.compare_vm(kScatter, 256) && h.compare_vm(kGather, 2048);
}

RegisterTest register_gather_interlock("gather_interlock", gather_interlock);

}  // namespace

}  // namespace tb
