#include <algorithm>
#include <map>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

// Every address below has bits 6:3 clear, so all of them are in bank 0.
constexpr uint32_t kLoadBase = 0x10000;    // four 4 KiB stride-128 areas
constexpr uint32_t kOut = 0x18000;
constexpr uint32_t kHostArea = 0x20000;
constexpr uint32_t kDmaIn = 0x30000;
constexpr uint32_t kDmaOut = 0x31000;
constexpr uint32_t kDmaBytes = 2048;
constexpr uint32_t kAxiIn = 0x86000000;
constexpr uint32_t kAxiOut = 0x86100000;
constexpr unsigned kIterations = 100;
constexpr unsigned kHostAccesses = 48;

// BOUNDS
// A waiting client is aged after 16 cycles and then outranks the scheduler
// for one grant on its bank. A host access may also find one DMA request
// ahead of it in arrival order, aged on the same count. The rest of the
// host bound covers the AXI4-Lite handshakes with the host model's random
// valid and ready delays. Without aging both would wait for the whole loop.
constexpr uint64_t kHostBound = 16 + 16 + 32;
// 16 of the 128 beats of each descriptor touch bank 0, and the two
// channels and the host share its aged grants, so 32 beats may each wait
// for aging and one other grant. The remainder covers AXI latency (up to 24
// cycles a burst) and the status polling interval.
constexpr uint64_t kDmaBound = 32 * (16 + 16) + 8 * 24 + 600;

std::vector<uint32_t> build() {
  Program p;
  Label last;
  p.bundle().s0(lui(r1, kLoadBase)).s1(lui(r2, kLoadBase + 0x1000)).end();
  p.bundle().s0(lui(r3, kLoadBase + 0x2000)).s1(lui(r4, kLoadBase + 0x3000)).end();
  p.bundle().s0(lui(r5, 128)).s1(lui(r6, kOut)).end();
  p.bundle().s0(addi(r7, r0, 0)).alu(vxor(v10, v10, v10)).end();
  p.alu(vxor(v11, v11, v11)).end();
  p.alu(vxor(v12, v12, v12)).end();
  p.alu(vxor(v13, v13, v13)).end();
  p.alu(vxor(v4, v4, v4)).end();
  pad(p, 2);

  // ONE-BANK STRIDED LOOP
  p.s0(loopi(0, kIterations, last)).end();
  p.bundle().ls(vlds(v1, r1, r5)).alu(vadd(v13, v13, v4)).end();
  p.ls(vlds(v2, r2, r5)).end();
  p.ls(vlds(v3, r3, r5)).end();
  p.bundle().ls(vlds(v4, r4, r5)).alu(vadd(v10, v10, v1)).end();
  p.alu(vadd(v11, v11, v2)).end();
  p.bind(last);
  p.bundle().s0(addi(r7, r7, 1)).alu(vadd(v12, v12, v3)).end();

  // RESULTS
  pad(p, 3);
  p.ls(vst(v10, r6, 0)).end();
  p.ls(vst(v11, r6, 32)).end();
  p.ls(vst(v12, r6, 64)).end();
  p.ls(vst(v13, r6, 96)).end();
  p.ls(sw(r7, r6, 128)).end();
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

bool strided_bank_starvation(Harness& h) {
  // DATA
  if (!dma_fill_vm(h, kLoadBase, 0x4000) || !dma_fill_vm(h, kDmaOut, kDmaBytes) || !dma_fill_vm(h, kOut, 256)) return false;
  for (uint32_t k = 0; k < kDmaBytes; k += 4) {
    uint32_t word = static_cast<uint32_t>(h.rng());
    h.axi_image.write32(kAxiIn + k, word);
    h.reference_image.write32(kAxiIn + k, word);
  }
  std::map<uint32_t, uint32_t> host_words;   // expected host-window contents
  for (unsigned k = 0; k < kHostAccesses; ++k) host_words[kHostArea + 128 * k] = 0;
  std::vector<uint32_t> initial(1);
  for (auto& [address, value] : host_words) {
    initial[0] = value = static_cast<uint32_t>(h.rng());
    if (!h.write_vm(address, initial)) return false;
  }

  if (!h.load_program(0, 0, build())) return false;
  if (!check_program(h, 2000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.run_until([&] { return h.issues >= 20; }, 5000, "the strided loop to start")) return false;

  // DMA IN AND OUT ON THE BUSY BANK
  if (!push(h, 0, {kAxiIn, kDmaIn, kDmaBytes, 1, 0, 0, 0})) return false;
  uint64_t pushed_in = h.cycle();
  if (!push(h, 1, {kAxiOut, kDmaOut, kDmaBytes, 1, 0, 0, 1})) return false;
  uint64_t pushed_out = h.cycle();

  // HOST TRAFFIC
  // Host-window writes and reads alternate with polls of both channels.
  uint64_t in_done = 0, out_done = 0, worst = 0;
  unsigned accesses = 0;
  auto address_of = [](unsigned k) { return kHostArea + 128 * (k / 2 % kHostAccesses); };
  while (accesses < 2 * kHostAccesses || !in_done || !out_done) {
    if (h.done_events) break;
    if (accesses < 2 * kHostAccesses) {
      uint32_t address = address_of(accesses);
      std::shared_ptr<HostAccess> access;
      if (accesses % 2 == 0) {
        uint32_t value = static_cast<uint32_t>(h.rng());
        host_words[address] = value;
        for (unsigned b = 0; b < 4; ++b) h.model().vm(address + b) = uint8_t(value >> (8 * b));
        access = h.host.write(kVmBase + address, value);
      } else {
        access = h.host.read(kVmBase + address);
      }
      if (!h.run_until([&] { return access->complete; }, 20000, "host-window access")) return false;
      uint64_t latency = access->completed_at - access->issued_at;
      worst = std::max(worst, latency);
      if (access->resp != kRespOkay) return h.fail("host-window access answered " + std::to_string(access->resp));
      if (latency > kHostBound) {
        return h.fail("host-window access to " + std::to_string(address) + " took " + std::to_string(latency) +
                      " cycles, bound " + std::to_string(kHostBound));
      }
      if (!access->write && access->data != host_words[address]) {
        return h.fail("host-window read of " + std::to_string(address) + " returned stale data");
      }
      ++accesses;
    }
    uint32_t status = 0;
    if (!in_done) {
      if (!h.read32(channel_register(0, 0x20), status)) return false;
      if ((status & 0xF) == 0) in_done = h.cycle();
    }
    if (!out_done) {
      if (!h.read32(channel_register(1, 0x20), status)) return false;
      if ((status & 0xF) == 0) out_done = h.cycle();
    }
  }
  h.note("worst host-window latency " + std::to_string(worst) + " cycles, DMA in " +
         std::to_string(in_done - pushed_in) + ", DMA out " + std::to_string(out_done - pushed_out));

  // The contention was real only if the loop was still running.
  if (h.done_events) return h.fail("the strided loop ended before the host and DMA traffic did, so nothing competed");
  if (in_done - pushed_in > kDmaBound) return h.fail("DMA into the busy bank took " + std::to_string(in_done - pushed_in) + " cycles");
  if (out_done - pushed_out > kDmaBound) return h.fail("DMA out of the busy bank took " + std::to_string(out_done - pushed_out) + " cycles");

  // KERNEL END AND DATA
  if (!h.wait_irq(100000)) return false;
  if (!h.finish_kernel()) return false;
  if (!h.compare_vm(kOut, 132)) return false;
  for (uint32_t k = 0; k < kDmaBytes; k += 4) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + kDmaIn + k, seen)) return false;
    if (seen != h.axi_image.read32(kAxiIn + k)) return h.fail("DMA into the busy bank: word " + std::to_string(k) + " wrong");
    uint32_t expected = 0;
    for (unsigned b = 0; b < 4; ++b) expected |= uint32_t(h.model().vm(kDmaOut + k + b)) << (8 * b);
    if (h.axi_image.read32(kAxiOut + k) != expected) return h.fail("DMA out of the busy bank: word " + std::to_string(k) + " wrong");
  }
  for (const auto& [address, value] : host_words) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + address, seen)) return false;
    if (seen != value) return h.fail("host-window word " + std::to_string(address) + " lost a write");
  }
  return true;
}

RegisterTest register_strided_bank_starvation("strided_bank_starvation", strided_bank_starvation);

}  // namespace

}  // namespace tb
