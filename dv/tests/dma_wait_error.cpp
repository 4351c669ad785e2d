#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr unsigned kFailing = 2;               // channel that gets the error
constexpr unsigned kFenced = 3;
constexpr uint32_t kAxiFailing = 0x84000000;   // second 256-byte burst answers SLVERR
constexpr uint32_t kAxiQueued = 0x84010000;
constexpr uint32_t kAxiFenced = 0x84020000;
constexpr uint32_t kAxiLate = 0x84030000;
constexpr uint32_t kAxiAfter = 0x84040000;
constexpr uint32_t kVmFailing = 0x6000;
constexpr uint32_t kVmQueued = 0x6400;
constexpr uint32_t kVmFenced = 0x6800;
constexpr uint32_t kVmLate = 0x6C00;
constexpr uint32_t kVmResults = 0x7000;
constexpr uint32_t kEntryAfter = 0x400;

// Results of the first kernel, from the DMA section of the specification.
struct Expected {
  R reg;
  uint32_t value;
  const char* what;
};
const Expected kResults[] = {
    {r1, 0, "dma.go of the failing descriptor"},
    {r2, 0, "dma.go of the descriptor queued behind it"},
    {r3, 0, "dma.go of the fenced descriptor on another channel"},
    {r4, 1, "dma.wait on the failing channel"},
    {r5, 4, "dma.go to the stopped channel"},
    {r6, 1, "second dma.wait before the host clears the error"},
    {r7, 0, "dma.wait on the fenced channel"},
    {r8, 4, "misaligned dma.go into a context area on the stopped channel"},
};
constexpr unsigned kResultCount = sizeof kResults / sizeof kResults[0];

std::vector<uint32_t> build_failing_kernel() {
  Program p;
  stage_descriptor(p, {kAxiFailing, kVmFailing, 512, 1, 0, 0, 0});
  p.s0(dma_go(r1, kFailing)).end();
  stage_descriptor(p, {kAxiQueued, kVmQueued, 256, 1, 0, 0, 0});
  p.s0(dma_go(r2, kFailing)).end();
  stage_descriptor(p, {kAxiFenced, kVmFenced, 256, 1, 0, 0, 2});
  p.s0(dma_go(r3, kFenced)).end();
  pad(p, 3);
  p.s0(dma_wait(r4, kFailing)).end();
  stage_descriptor(p, {kAxiLate, kVmLate, 256, 1, 0, 0, 0});
  p.s0(dma_go(r5, kFailing)).end();
  stage_descriptor(p, {kAxiLate + 8, pds::kContextBase, 256, 1, 0, 0, 0});
  p.s0(dma_go(r8, kFailing)).end();
  pad(p, 3);
  p.s0(dma_wait(r6, kFailing)).end();
  p.s0(dma_wait(r7, kFenced)).end();
  p.s0(lui(r20, kVmResults)).end();
  for (unsigned k = 0; k < kResultCount; ++k) p.ls(sw(kResults[k].reg, r20, static_cast<int32_t>(4 * k))).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

std::vector<uint32_t> build_kernel_after_clear() {
  Program p;
  p.set_origin(kEntryAfter);
  stage_descriptor(p, {kAxiAfter, kVmLate, 256, 1, 0, 0, 0});
  p.s0(dma_go(r1, kFailing)).end();
  pad(p, 3);
  p.s0(dma_wait(r2, kFailing)).end();
  p.s0(lui(r20, kVmLate)).end();
  p.ls(vld(v1, r20, 0)).end();
  p.ls(vld(v2, r20, 64)).end();
  p.s0(lui(r21, kVmResults + 0x100)).end();
  pad(p, 2);
  p.ls(sw(r1, r21, 0)).end();
  p.ls(sw(r2, r21, 4)).end();
  p.ls(vst(v1, r21, 32)).end();
  p.ls(vst(v2, r21, 64)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

void fill_axi(Harness& h, uint32_t address, uint32_t bytes) {
  for (uint32_t k = 0; k < bytes; k += 4) {
    uint32_t word = static_cast<uint32_t>(h.rng());
    h.axi_image.write32(address + k, word);
    h.reference_image.write32(address + k, word);
  }
}

bool vm_matches_axi(Harness& h, uint32_t vm, uint32_t axi, uint32_t bytes, const std::string& what) {
  for (uint32_t k = 0; k < bytes; k += 4) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + vm + k, seen)) return false;
    uint32_t expected = h.axi_image.read32(axi + k);
    if (seen != expected) return h.fail(what + ": vector memory " + std::to_string(vm + k) + " differs from the AXI source");
  }
  return true;
}

bool vm_unchanged(Harness& h, uint32_t vm, uint32_t bytes, const std::string& what) {
  for (uint32_t k = 0; k < bytes; k += 4) {
    uint32_t seen = 0, expected = 0;
    if (!h.read32(kVmBase + vm + k, seen)) return false;
    for (unsigned b = 0; b < 4; ++b) expected |= uint32_t(h.model().vm(vm + k + b)) << (8 * b);
    if (seen != expected) return h.fail(what + ": vector memory " + std::to_string(vm + k) + " was written");
  }
  return true;
}

bool dma_wait_error(Harness& h) {
  // SET-UP
  for (uint32_t base : {kAxiFailing, kAxiQueued, kAxiFenced, kAxiLate, kAxiAfter}) fill_axi(h, base, 512);
  for (uint32_t vm : {kVmFailing, kVmQueued, kVmFenced, kVmLate}) {
    if (!fill_vm(h, vm, 512)) return false;
  }
  h.axi.add_error_range(kAxiFailing + 256, kAxiFailing + 511);
  if (!h.load_program(0, 0, build_failing_kernel())) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  // FAILING KERNEL
  // Reads are held until the last push has its result, so the queued
  // descriptor is accepted before the error arrives. The kernel runs in
  // lock-step, and its results are also checked against the specification.
  if (!check_program(h, 1000)) return false;
  h.axi.hold_reads(true);
  h.sreg_observer = [&h](unsigned, unsigned index, uint32_t) {
    if (index == 3) h.axi.hold_reads(false);
  };
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(20000)) return false;
  h.sreg_observer = nullptr;
  if (!h.finish_kernel()) return false;
  if (!h.model().dma_stopped(kFailing)) return h.fail("the model did not stop the failing channel");
  for (unsigned k = 0; k < kResultCount; ++k) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + kVmResults + 4 * k, seen)) return false;
    if (seen != kResults[k].value) {
      return h.fail(std::string(kResults[k].what) + " gave " + std::to_string(seen) + ", expected " +
                    std::to_string(kResults[k].value));
    }
  }

  // CHANNEL STATE AFTER THE ERROR
  uint32_t irq = 0, status = 0, error_address = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (!(irq & kIrqDmaError)) return h.fail("IRQ_STATUS DMA error bit clear");
  if (!h.read32(channel_register(kFailing, 0x20), status) || !h.read32(channel_register(kFailing, 0x24), error_address)) return false;
  if (!(status & 0x8)) return h.fail("failing channel STATUS.error clear");
  if (status & 0x7) return h.fail("failing channel still has queued or running descriptors, STATUS " + std::to_string(status));
  if ((status >> 8 & 0xFF) != 2) return h.fail("failing channel finished count " + std::to_string(status >> 8 & 0xFF) + ", expected 2");
  if ((status >> 4 & 7) != 4) return h.fail("failing channel last push result " + std::to_string(status >> 4 & 7) + ", expected 4");
  if (error_address != kAxiFailing + 256) return h.fail("ERR_ADDR " + std::to_string(error_address) + ", expected the second burst");
  if (!h.read32(channel_register(kFenced, 0x20), status)) return false;
  if (status & 0x8) return h.fail("fenced channel reports an error");
  if ((status >> 8 & 0xFF) != 1) return h.fail("fenced channel finished count " + std::to_string(status >> 8 & 0xFF));

  // DATA
  if (!vm_matches_axi(h, kVmFailing, kAxiFailing, 256, "first burst of the failing descriptor")) return false;
  if (!vm_unchanged(h, kVmQueued, 256, "descriptor queued behind the error")) return false;
  if (!vm_unchanged(h, kVmLate, 256, "descriptor refused on the stopped channel")) return false;
  if (!vm_matches_axi(h, kVmFenced, kAxiFenced, 256, "fenced descriptor")) return false;

  // HOST PUSH REFUSED UNTIL THE CLEAR
  const uint32_t late[7] = {kAxiLate, kVmLate, 256, 1, 0, 0, 0};
  for (unsigned k = 0; k < 7; ++k)
    if (!h.write32(channel_register(kFailing, 4 * k), late[k])) return false;
  if (!h.write32(kRegIrqStatus, 0x7F)) return false;
  if (!h.write32(channel_register(kFailing, 0x1C), 1, kRespSlverr)) return false;
  if (!h.read32(channel_register(kFailing, 0x20), status) || !h.read32(kRegIrqStatus, irq)) return false;
  if ((status >> 4 & 7) != 4) return h.fail("host push to the stopped channel got code " + std::to_string(status >> 4 & 7));
  if (!(irq & (1u << 6))) return h.fail("IRQ_STATUS descriptor refused bit clear after a refused host push");

  // The queued descriptor's window is free again.
  if (!host_dma(h, 0, {kAxiQueued, kVmQueued, 256, 1, 0, 0, 0})) return false;
  if (!vm_matches_axi(h, kVmQueued, kAxiQueued, 256, "host DMA into the released window")) return false;

  // CLEAR
  if (!h.write32(channel_register(kFailing, 0x20), 0x8) || !h.read32(channel_register(kFailing, 0x20), status)) return false;
  if (status & 0x8) return h.fail("STATUS.error still set after the W1C clear");

  // KERNEL AFTER THE CLEAR, IN LOCK-STEP
  h.axi.clear_error_ranges();
  h.new_reference();
  h.done_events = 0;
  if (!h.load_program(0, kEntryAfter, build_kernel_after_clear())) return false;
  if (!check_program(h, 1000, 0, kEntryAfter)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F)) return false;
  if (!h.start_kernel(0, kEntryAfter)) return false;
  if (!h.wait_irq(20000)) return false;
  if (!h.finish_kernel()) return false;
  uint32_t results[2] = {};
  for (unsigned k = 0; k < 2; ++k)
    if (!h.read32(kVmBase + kVmResults + 0x100 + 4 * k, results[k])) return false;
  if (results[0] != 0) return h.fail("dma.go after the clear gave " + std::to_string(results[0]));
  if (results[1] != 0) return h.fail("dma.wait after the clear gave " + std::to_string(results[1]));
  return vm_matches_axi(h, kVmLate, kAxiAfter, 256, "DMA after the clear") && h.compare_vm(kVmResults + 0x100, 8) &&
         h.compare_vm(kVmResults + 0x140, 128);
}

RegisterTest register_dma_wait_error("dma_wait_error", dma_wait_error);

}  // namespace

}  // namespace tb
