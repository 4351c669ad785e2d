#include <cstdio>
#include <memory>
#include <string>

#include "Vpds_top.h"
#include "preempt_common.h"
#include "host_checks.h"

namespace tb {

namespace {

constexpr uint32_t kSource = 0x20000;
constexpr uint32_t kRowBytes = 4096;
constexpr uint32_t kAxiOut = 0x8C000000;     // 0x1000 a trial
constexpr uint32_t kAxiIn = 0x8D000000;
constexpr uint32_t kInbound = 0x22000;       // trial 0 moves AXI to vector memory
constexpr unsigned kTrials = 9;

// Bursts presented on the master while QUIESCE holds, counted from the
// cycle after the response of the write that set it.
struct QuiesceWatch {
  std::shared_ptr<HostAccess> set;
  bool holding = false;
  unsigned reads = 0, writes = 0;
  uint64_t first = 0;              // cycles after the response
};

// Channel 0 moves one row of 4096 bytes from vector memory to AXI, and the
// host sets DMA_CTRL.QUIESCE 20 to 95 cycles after the PUSH response. No
// AR or AW may be presented after the response of that write until QUIESCE
// is cleared. The transfer then completes with the source bytes. Trial 0
// moves a row the other way, where only reads can start late.
bool dma_quiesce_writes(Harness& h) {
  if (!dma_fill_vm(h, kSource, kRowBytes)) return false;
  AxiMemoryConfig quick = always_ready_axi(1);
  quick.read_latency_max = 4;
  quick.write_latency_min = 1;
  quick.write_latency_max = 4;
  h.axi.configure(quick);

  QuiesceWatch watch;
  h.cycle_observer = [&] {
    if (!watch.holding || !watch.set || !watch.set->responded_at || h.cycle() <= watch.set->responded_at) return;
    const Vpds_top& top = h.top();
    if (!top.m_axi_arvalid && !top.m_axi_awvalid) return;
    if (!watch.reads && !watch.writes) watch.first = h.cycle() - watch.set->responded_at;
    watch.reads += top.m_axi_arvalid;
    watch.writes += top.m_axi_awvalid;
  };

  unsigned late_reads = 0, late_writes = 0, late_trials = 0;
  for (unsigned trial = 0; trial < kTrials; ++trial) {
    bool inbound = trial == 0;
    uint32_t delay = trial == 1 ? 20 : trial == 2 ? 95 : 20 + static_cast<uint32_t>(h.rng() % 76);
    uint32_t out = kAxiOut + 0x1000 * trial;
    if (inbound)
      for (uint32_t k = 0; k < kRowBytes; ++k) h.axi_image.write(kAxiIn + k, static_cast<uint8_t>(h.rng()));
    const uint32_t outbound_fields[7] = {out, kSource, kRowBytes, 1, 0, 0, 1};
    const uint32_t inbound_fields[7] = {kAxiIn, kInbound, kRowBytes, 1, 0, 0, 0};
    const uint32_t* fields = inbound ? inbound_fields : outbound_fields;
    for (uint32_t k = 0; k < 7; ++k)
      if (!h.write32(channel_register(0, 4 * k), fields[k])) return false;
    auto push = h.host.write(channel_register(0, kChannelPush), 1);
    if (!h.run_until([&] { return push->complete; }, 2000, "the PUSH write")) return false;
    if (push->resp != kRespOkay) return h.fail("PUSH of trial " + std::to_string(trial) + " refused");

    // QUIESCE
    watch = QuiesceWatch();
    watch.holding = true;
    watch.set = h.host.write_at(kDmaCtrl, 1, push->responded_at + delay);
    if (!h.run_until([&] { return watch.set->complete; }, 2000, "the DMA_CTRL write")) return false;
    if (watch.set->resp != kRespOkay) return h.fail("DMA_CTRL write answered resp " + std::to_string(watch.set->resp));
    uint64_t start = h.cycle();
    for (;;) {
      uint32_t status = 0;
      if (!h.read32(kDmaStatus, status)) return false;
      if (status & 1) {
        if (!h.axi.idle()) return h.fail("DMA_STATUS.IDLE read 1 with AXI transactions outstanding");
        break;
      }
      if (h.cycle() - start > 2000) return h.fail("DMA_STATUS.IDLE still 0 2000 cycles after QUIESCE");
    }
    h.run(200);
    watch.holding = false;
    std::printf("dma_quiesce_writes: trial %u (%s), QUIESCE %u cycles after the push, %u AW and %u AR presented after its response",
                trial, inbound ? "AXI to vector memory" : "vector memory to AXI", delay, watch.writes, watch.reads);
    if (watch.reads || watch.writes) std::printf(", the first %llu cycles after it", static_cast<unsigned long long>(watch.first));
    std::printf("\n");
    late_reads += watch.reads;
    late_writes += watch.writes;
    late_trials += (watch.reads || watch.writes) ? 1 : 0;

    // RELEASE
    if (!h.write32(kDmaCtrl, 0) || !wait_channel_idle(h, 0, 20000)) return false;
    for (uint32_t k = 0; inbound && k < kRowBytes; k += 4) {
      uint32_t seen = 0, expected = h.axi_image.read32(kAxiIn + k);
      if (!h.read32(kVmBase + kInbound + k, seen)) return false;
      if (seen != expected) {
        return h.fail("trial 0: vector-memory word " + hex_text(kInbound + k) + " is " + hex_text(seen) + ", AXI holds " +
                      hex_text(expected));
      }
    }
    for (uint32_t k = 0; !inbound && k < kRowBytes; ++k) {
      uint8_t seen = h.axi_image.read(out + k), expected = h.model().vm(kSource + k);
      if (seen != expected) {
        return h.fail("trial " + std::to_string(trial) + ": AXI byte " + hex_text(out + k) + " is " +
                      std::to_string(seen) + ", vector memory holds " + std::to_string(expected));
      }
    }
    uint32_t status = 0;
    if (!h.read32(kDmaStatus, status)) return false;
    if (!(status & 1) || !h.axi.idle()) {
      return h.fail("trial " + std::to_string(trial) + ": DMA_STATUS " + hex_text(status) + " after the transfer, " +
                    (h.axi.idle() ? "AXI idle" : "AXI transactions outstanding"));
    }
  }
  h.cycle_observer = nullptr;
  if (late_trials) {
    return h.fail(std::to_string(late_writes) + " AW and " + std::to_string(late_reads) + " AR presented after the response of " +
                  "the QUIESCE write in " + std::to_string(late_trials) + " of " + std::to_string(kTrials) + " trials");
  }
  return true;
}

RegisterTest register_dma_quiesce_writes("dma_quiesce_writes", dma_quiesce_writes);

}  // namespace

}  // namespace tb
