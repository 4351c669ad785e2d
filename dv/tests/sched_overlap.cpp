#include <cstdio>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kData = 0x10000;        // 1 KiB that every op of the loop touches
constexpr uint32_t kIndices = 0x11000;     // eight index vectors
constexpr uint32_t kBank = 0x12000;        // 4 KiB of stride-128 rows, all in bank 0
constexpr uint32_t kOut = 0x14000;
constexpr uint32_t kDmaIn = 0x20000;       // DMA windows in bank 0's rows too
constexpr uint32_t kDmaOut = 0x21000;
constexpr uint32_t kDmaBytes = 2048;
constexpr uint32_t kAxiIn = 0x87000000;
constexpr uint32_t kAxiOut = 0x87100000;

// INDEX VECTORS
// Vectors 0 to 3 spread over the 512 halfwords of kData, so ops overlap on
// many addresses and repeat some within one op. Vectors 4 and 5 put every
// lane in bank 0, and 6 and 7 keep all lanes on a few words.
bool write_indices(Harness& h) {
  std::vector<uint32_t> words(8 * 16);
  for (unsigned v = 0; v < 8; ++v) {
    for (unsigned k = 0; k < 16; ++k) {
      uint32_t lane[2];
      for (uint32_t& x : lane) {
        if (v < 4) {
          x = static_cast<uint32_t>(h.rng() % 512);
        } else if (v < 6) {
          x = static_cast<uint32_t>(64 * (h.rng() % 32) + h.rng() % 4);
        } else {
          x = static_cast<uint32_t>(h.rng() % 12);
        }
      }
      words[16 * v + k] = lane[0] | lane[1] << 16;
    }
  }
  return h.write_vm(kIndices, words);
}

void load_indices(Program& p) {
  p.bundle().s0(lui(r1, kData)).s1(lui(r2, kIndices)).end();
  p.bundle().s0(lui(r5, kBank)).s1(lui(r6, kOut)).end();
  for (unsigned v = 0; v < 8; ++v) p.ls(vld_ext(V{static_cast<uint8_t>(v)}, r2, static_cast<int32_t>(64 * v))).end();
  p.bundle().s0(addi(r3, r0, 2)).s1(addi(r4, r0, 6)).end();
  p.bundle().s0(lui(r7, 128)).s1(addi(r8, r0, -14)).end();
  p.s0(lui(r9, kData + 1008)).end();
  p.ls(vld(v20, r1, 0)).end();
  p.ls(vld(v21, r1, 32)).end();
  p.ls(vld(v22, r1, 64)).end();
  pad(p, 3);
}

void store_results(Program& p, const std::vector<unsigned>& vregs) {
  p.ls(vsync()).end();
  for (size_t k = 0; k < vregs.size(); ++k) {
    p.ls(vst_ext(V{static_cast<uint8_t>(vregs[k])}, r6, static_cast<int32_t>(64 * k))).end();
  }
}

// Scatters, gathers, strided loads and stores back to back on overlapping
// addresses, with no vsync between scheduler ops: their accesses to one
// address keep issue order. Each pass feeds gathered data into the next
// pass's scatter data, so a lost or reordered access changes later values.
std::vector<uint32_t> build_overlap(unsigned passes) {
  Program p;
  Label last;
  load_indices(p);

  p.s0(loopi(0, passes, last)).end();
  p.ls(vscatter(v20, r1, v0)).end();
  p.ls(vgather(v10, r1, v1)).end();
  p.ls(vscatter(v21, r1, v1)).end();
  p.ls(vscatter(v22, r1, v2)).end();
  p.ls(vgather(v11, r1, v0)).end();
  p.ls(vlds(v12, r1, r3)).end();
  p.ls(vsts(v10, r1, r4)).end();
  p.ls(vgather(v13, r1, v6)).end();
  p.ls(vscatter(v11, r1, v7)).end();
  p.ls(vlds(v14, r9, r8)).end();
  p.ls(vsts(v12, r1, r3)).end();
  p.ls(vgather(v15, r1, v3)).end();
  p.bundle().ls(vscatter(v13, r1, v3)).alu(vadd(v20, v10, v11)).end();
  p.bundle().ls(vgather(v16, r1, v2)).alu(vxor(v21, v12, v13)).end();
  p.alu(vadd(v22, v14, v15)).end();

  // A fixed-path access after a scatter waits for vsync, and a gather
  // after a fixed-path store sees it without one.
  p.ls(vsync()).end();
  p.ls(vst(v16, r1, 64)).end();
  p.ls(vgather(v17, r1, v3)).end();
  p.alu(vadd(v20, v20, v17)).end();
  p.bind(last);
  p.s0(addi(r10, r0, 1)).end();

  store_results(p, {10, 11, 12, 13, 14, 15, 16, 17, 20, 21, 22});
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool run_kernel(Harness& h, const std::vector<uint32_t>& program, uint64_t limit) {
  if (!h.load_program(0, 0, program)) return false;
  // The dry run steps a copy of the model, which runs only once started.
  h.model().start(0, 0);
  if (!check_program(h, 20000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(limit)) return false;
  return h.finish_kernel();
}

bool fill_regions(Harness& h) {
  return dma_fill_vm(h, kData, 1024) && dma_fill_vm(h, kBank, 4096) && dma_fill_vm(h, kOut, 1024) &&
         write_indices(h);
}

bool sched_overlap(Harness& h) {
  if (!fill_regions(h)) return false;
  if (!run_kernel(h, build_overlap(24), 200000)) return false;
  return h.compare_vm(kData, 1024) && h.compare_vm(kOut, 1024);
}

// FOUR OPS IN FLIGHT UNDER AGING AND DMA
// Every op keeps all 32 lanes in bank 0, so each takes 32 or more bank
// cycles and four are in flight while DMA reads and writes rows of the same
// bank. The DMA must finish while the loop still runs.
std::vector<uint32_t> build_aging(unsigned passes) {
  Program p;
  Label last;
  load_indices(p);

  p.s0(loopi(0, passes, last)).end();
  p.ls(vlds(v10, r5, r7)).end();
  p.ls(vgather(v11, r5, v4)).end();
  p.ls(vscatter(v21, r5, v5)).end();
  p.ls(vsts(v20, r5, r7)).end();
  p.ls(vgather(v12, r5, v5)).end();
  p.bundle().ls(vscatter(v22, r5, v4)).alu(vadd(v20, v20, v10)).end();
  p.ls(vlds(v13, r5, r7)).end();
  p.bundle().ls(vgather(v14, r5, v4)).alu(vxor(v21, v21, v11)).end();
  p.bind(last);
  p.alu(vadd(v22, v12, v13)).end();

  store_results(p, {10, 11, 12, 13, 14, 20, 21, 22});
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool push(Harness& h, unsigned channel, const DmaDescriptor& d) {
  const uint32_t fields[7] = {d.axi_addr, d.vm_addr, d.row_len, d.rows, d.axi_pitch, d.vm_pitch, d.flags};
  for (unsigned k = 0; k < 7; ++k)
    if (!h.write32(channel_register(channel, 4 * k), fields[k])) return false;
  return h.write32(channel_register(channel, 0x1C), 1);
}

bool sched_aging(Harness& h) {
  if (!fill_regions(h) || !dma_fill_vm(h, kDmaOut, kDmaBytes)) return false;
  for (uint32_t k = 0; k < kDmaBytes; k += 4) {
    uint32_t word = static_cast<uint32_t>(h.rng());
    h.axi_image.write32(kAxiIn + k, word);
    h.reference_image.write32(kAxiIn + k, word);
  }

  if (!h.load_program(0, 0, build_aging(40))) return false;
  // The dry run steps a copy of the model, which runs only once started.
  h.model().start(0, 0);
  if (!check_program(h, 20000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.run_until([&] { return h.issues >= 40; }, 5000, "the one-bank loop to start")) return false;

  // Rows of 128 bytes at a 128-byte pitch put 16 of every 128 bytes in bank 0.
  if (!push(h, 0, {kAxiIn, kDmaIn, kDmaBytes, 1, 0, 0, 0})) return false;
  if (!push(h, 1, {kAxiOut, kDmaOut, kDmaBytes, 1, 0, 0, 1})) return false;
  uint64_t pushed = h.cycle();
  uint64_t in_done = 0, out_done = 0;
  while (!in_done || !out_done) {
    uint32_t status = 0;
    if (!in_done) {
      if (!h.read32(channel_register(0, 0x20), status)) return false;
      if ((status & 0xF) == 0) in_done = h.cycle();
    }
    if (!out_done) {
      if (!h.read32(channel_register(1, 0x20), status)) return false;
      if ((status & 0xF) == 0) out_done = h.cycle();
    }
    if (h.cycle() - pushed > 20000) return h.fail("DMA on the scheduler's bank did not finish in 20000 cycles");
  }
  if (h.done_events) return h.fail("the loop ended before the DMA did, so the DMA never met the scheduler");
  std::printf("  DMA in %llu cycles, out %llu cycles beside four one-bank scheduler ops\n",
              static_cast<unsigned long long>(in_done - pushed), static_cast<unsigned long long>(out_done - pushed));

  if (!h.wait_irq(400000)) return false;
  if (!h.finish_kernel()) return false;
  if (!h.compare_vm(kBank, 4096) || !h.compare_vm(kOut, 1024)) return false;
  for (uint32_t k = 0; k < kDmaBytes; k += 4) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + kDmaIn + k, seen)) return false;
    if (seen != h.axi_image.read32(kAxiIn + k)) return h.fail("DMA into the scheduler's bank: word " + std::to_string(k) + " wrong");
    uint32_t expected = 0;
    for (unsigned b = 0; b < 4; ++b) expected |= uint32_t(h.model().vm(kDmaOut + k + b)) << (8 * b);
    if (h.axi_image.read32(kAxiOut + k) != expected) {
      return h.fail("DMA out of the scheduler's bank: word " + std::to_string(k) + " is " +
                    std::to_string(h.axi_image.read32(kAxiOut + k)) + ", expected " + std::to_string(expected));
    }
  }
  return true;
}

// RESET WITH OPS IN FLIGHT
// Reset lands while one-bank scatters and gathers are in flight. The fresh
// reference model holds no issued bundle, so any scheduler write after the
// reset fails the lock-step. Memory is then filled again and the overlap
// kernel runs in lock-step.
bool sched_reset(Harness& h) {
  if (!fill_regions(h)) return false;
  if (!h.load_program(0, 0, build_aging(400))) return false;
  if (!h.start_kernel(0, 0)) return false;
  unsigned resets = 0;
  for (unsigned length : {1u, 3u}) {
    uint64_t target = h.issues + 60 + h.rng() % 40;
    if (!h.run_until([&] { return h.issues >= target; }, 20000, "scheduler ops to be in flight")) return false;
    h.set_reset(true);
    h.run(length);
    h.set_reset(false);
    ++resets;
    h.run(200);
    if (h.failed()) return false;
    if (resets == 1) {
      if (!fill_regions(h)) return false;
      if (!h.load_program(0, 0, build_aging(400))) return false;
      if (!h.start_kernel(0, 0)) return false;
    }
  }
  if (!fill_regions(h)) return false;
  if (!run_kernel(h, build_overlap(8), 100000)) return false;
  return h.compare_vm(kData, 1024) && h.compare_vm(kOut, 1024);
}

RegisterTest register_sched_overlap("sched_overlap", sched_overlap);
RegisterTest register_sched_aging("sched_aging", sched_aging);
RegisterTest register_sched_reset("sched_reset", sched_reset);

}  // namespace

}  // namespace tb
