#include <algorithm>
#include <cstdio>

#include "host_checks.h"
#include "preempt_common.h"

namespace tb {

namespace {

constexpr unsigned kChannel = 1;
constexpr uint32_t kAxiSource = 0x87000000;
constexpr uint32_t kVmTarget = 0x30000;
constexpr uint64_t kTrialCycles = 200;
constexpr int kBefore = 12;                 // clears swept ahead of the event
constexpr int kAfter = 8;

struct Trial {
  bool irq_seen = false;                    // irq_o high in some cycle of the trial
  uint64_t first_irq = 0;                   // cycles from the PUSH write
  bool final_bit = false;
  bool finished = false;                    // the channel's finished count stepped by one
};

// One descriptor pushed at a fixed cycle, with a W1C of IRQ_STATUS bit 4
// raised offset cycles later when offset is not negative. The AXI slave and
// the host answer at once, so the descriptor ends at the same cycle in
// every trial.
Trial run_trial(Harness& h, HostChecks& c, int offset) {
  Trial trial;
  c.expect_write(kRegIrqStatus, kIrqAll, kRespOkay, "IRQ_STATUS clear");
  uint32_t finished = c.read_value(channel_register(kChannel, kChannelStatus)) >> 8 & 0xFF;
  h.run(4);
  const uint64_t at = h.cycle() + 2;
  auto push = h.host.write_at(channel_register(kChannel, kChannelPush), 1, at);
  std::shared_ptr<HostAccess> clear;
  if (offset >= 0) clear = h.host.write_at(kRegIrqStatus, kIrqDescriptorDone, at + static_cast<uint64_t>(offset));
  h.cycle_observer = [&] {
    if (!trial.irq_seen && h.top_irq()) {
      trial.irq_seen = true;
      trial.first_irq = h.cycle() - at;
    }
  };
  h.run(kTrialCycles);
  h.cycle_observer = nullptr;
  c.expect(push->complete && push->resp == kRespOkay, "PUSH in trial " + std::to_string(offset) + " refused or not answered");
  if (clear) c.expect(clear->complete && clear->resp == kRespOkay, "clear in trial " + std::to_string(offset) + " not answered");
  trial.final_bit = (c.read_value(kRegIrqStatus) & kIrqDescriptorDone) != 0;
  uint32_t now = c.read_value(channel_register(kChannel, kChannelStatus));
  trial.finished = (now & 0x7) == 0 && (now >> 8 & 0xFF) == ((finished + 1) & 0xFF);
  return trial;
}

// An event in the same cycle as its W1C clear wins. The clear is swept over
// every cycle around the end of a descriptor, so that one trial puts both
// in one cycle. IRQ_ENABLE bit 4 makes the status visible on irq_o each
// cycle. A trial where the descriptor finished, irq_o never rose and the bit
// reads clear has lost the event. The expected outcome is the
// specification's rule, computed here; the model has no interrupt status.
bool irq_clear_race(Harness& h) {
  h.lockstep_enabled = false;
  HostChecks c(h);
  AxiMemoryConfig quick;
  quick.ar_ready_percent = quick.aw_ready_percent = quick.w_ready_percent = 100;
  quick.r_valid_percent = quick.b_valid_percent = 100;
  quick.read_latency_min = quick.read_latency_max = 4;
  quick.write_latency_min = quick.write_latency_max = 2;
  h.axi.configure(quick);
  HostConfig eager;
  eager.max_valid_delay = 0;
  eager.ready_percent = 100;
  h.host.configure(eager);

  const DmaDescriptor descriptor = {kAxiSource, kVmTarget, 16, 1, 0, 0, 0};
  const uint32_t fields[7] = {descriptor.axi_addr, descriptor.vm_addr, descriptor.row_len, descriptor.rows,
                              descriptor.axi_pitch, descriptor.vm_pitch, descriptor.flags};
  for (unsigned k = 0; k < 7; ++k) c.expect_write(channel_register(kChannel, 4 * k), fields[k], kRespOkay, "staging");
  c.expect_write(kRegIrqEnable, kIrqDescriptorDone, kRespOkay, "IRQ_ENABLE");

  // CALIBRATION
  Trial alone = run_trial(h, c, -1);
  if (h.failed()) return false;
  if (!alone.irq_seen || !alone.final_bit || !alone.finished) {
    return h.fail("descriptor alone: irq_o " + std::string(alone.irq_seen ? "rose" : "never rose") + ", bit 4 " +
                  (alone.final_bit ? "set" : "clear") + ", finished " + (alone.finished ? "yes" : "no"));
  }
  const int event = static_cast<int>(alone.first_irq);

  // SWEEP
  unsigned before = 0, after = 0;
  for (int offset = std::max(0, event - kBefore); offset <= event + kAfter; ++offset) {
    Trial t = run_trial(h, c, offset);
    if (h.failed()) return false;
    std::string where = "clear raised " + std::to_string(offset) + " cycles after the PUSH, irq_o alone rose at " +
                        std::to_string(event);
    c.expect(t.finished, where + ": descriptor did not finish");
    if (t.final_bit) {
      ++after;
    } else if (t.irq_seen) {
      ++before;
    } else {
      c.expect(false, where + ": the descriptor finished, irq_o never rose and IRQ_STATUS bit 4 reads clear");
    }
  }
  std::printf("irq_clear_race: event %d cycles after the PUSH, %u trials cleared it, %u kept it\n", event, before, after);
  c.expect(before > 0 && after > 0, "the sweep did not place clears on both sides of the event");
  return c.finish("irq_clear_race");
}

RegisterTest register_irq_clear_race("irq_clear_race", irq_clear_race);

}  // namespace

}  // namespace tb
