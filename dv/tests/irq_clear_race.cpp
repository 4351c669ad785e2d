#include <algorithm>
#include <cstdio>
#include <functional>

#include "host_checks.h"
#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr unsigned kChannel = 1;
constexpr uint32_t kAxiSource = 0x87000000;
constexpr uint32_t kVmTarget = 0x30000;
constexpr uint64_t kTrialCycles = 200;
constexpr int kBefore = 12;                 // clears swept ahead of the event
constexpr int kAfter = 8;

struct Trial {
  bool irq_seen = false;                    // irq_o high in some cycle of the trial
  uint64_t first_irq = 0;                   // cycles from the launching write
  bool final_bit = false;
  bool happened = false;                    // the event's own count stepped by one
};

// One source of an interrupt event: the write that launches it and a count
// that steps once per event.
struct Source {
  const char* name;
  uint32_t bit;
  uint32_t launch_address;
  uint32_t launch_data;
  std::function<uint64_t()> count;
};

// The event is launched by a write at a fixed cycle, and a W1C of its bit
// is raised offset cycles later when offset is not negative. The AXI slave
// and the host answer at once, so the event falls in the same cycle in every
// trial.
Trial run_trial(Harness& h, HostChecks& c, const Source& s, int offset) {
  Trial trial;
  c.expect_write(kRegIrqStatus, kIrqAll, kRespOkay, "IRQ_STATUS clear");
  uint64_t before = s.count();
  h.run(4);
  const uint64_t at = h.cycle() + 2;
  auto launch = h.host.write_at(s.launch_address, s.launch_data, at);
  std::shared_ptr<HostAccess> clear;
  if (offset >= 0) clear = h.host.write_at(kRegIrqStatus, s.bit, at + static_cast<uint64_t>(offset));
  h.cycle_observer = [&] {
    if (!trial.irq_seen && h.top_irq()) {
      trial.irq_seen = true;
      trial.first_irq = h.cycle() - at;
    }
  };
  h.run(kTrialCycles);
  h.cycle_observer = nullptr;
  const std::string where = std::string(s.name) + " trial " + std::to_string(offset);
  c.expect(launch->complete && launch->resp == kRespOkay, where + ": launching write refused or not answered");
  if (clear) c.expect(clear->complete && clear->resp == kRespOkay, where + ": clear not answered");
  trial.final_bit = (c.read_value(kRegIrqStatus) & s.bit) != 0;
  trial.happened = s.count() == before + 1;
  return trial;
}

// Sweeps the clear from kBefore cycles ahead of the event to kAfter after it.
bool sweep(Harness& h, HostChecks& c, const Source& s) {
  c.expect_write(kRegIrqEnable, s.bit, kRespOkay, "IRQ_ENABLE");

  // CALIBRATION
  Trial alone = run_trial(h, c, s, -1);
  if (h.failed()) return false;
  if (!alone.irq_seen || !alone.final_bit || !alone.happened) {
    return h.fail(std::string(s.name) + " alone: irq_o " + (alone.irq_seen ? "rose" : "never rose") + ", bit " +
                  (alone.final_bit ? "set" : "clear") + ", event " + (alone.happened ? "seen" : "not seen"));
  }
  const int event = static_cast<int>(alone.first_irq);

  // SWEEP
  unsigned cleared = 0, kept = 0;
  for (int offset = std::max(0, event - kBefore); offset <= event + kAfter; ++offset) {
    Trial t = run_trial(h, c, s, offset);
    if (h.failed()) return false;
    std::string where = std::string(s.name) + ", clear raised " + std::to_string(offset) +
                        " cycles after the launch, irq_o alone rose at " + std::to_string(event);
    c.expect(t.happened, where + ": the event did not happen");
    if (t.final_bit) {
      ++kept;
    } else if (t.irq_seen) {
      ++cleared;
    } else {
      c.expect(false, where + ": the event happened, irq_o never rose and its IRQ_STATUS bit reads clear");
    }
  }
  std::printf("irq_clear_race: %s %d cycles after the launch, %u trials cleared it, %u kept it\n", s.name, event, cleared,
              kept);
  return c.expect(cleared > 0 && kept > 0, std::string(s.name) + ": the sweep did not place clears on both sides of the event");
}

// An event in the same cycle as its W1C clear wins. The clear is swept over
// every cycle around an event, so that one trial puts both in one cycle,
// for a finished descriptor (bit 4) and a kernel's done (bit 0). The
// event's enable makes its status visible on irq_o each cycle. A trial
// where the event happened, irq_o never rose and the bit reads clear has
// lost it. The expected outcome is the specification's rule, computed
// here; the model has no interrupt status.
bool irq_clear_race(Harness& h) {
  h.lockstep_enabled = false;
  HostChecks c(h);
  AxiMemoryConfig quick;
  quick.ar_ready_percent = quick.aw_ready_percent = quick.w_ready_percent = 100;
  quick.r_valid_percent = quick.b_valid_percent = 100;
  quick.read_latency_min = quick.read_latency_max = 4;
  quick.write_latency_min = quick.write_latency_max = 2;
  h.axi.configure(quick);
  eager_host(h);

  // DESCRIPTOR DONE
  const uint32_t fields[7] = {kAxiSource, kVmTarget, 16, 1, 0, 0, 0};
  for (unsigned k = 0; k < 7; ++k) c.expect_write(channel_register(kChannel, 4 * k), fields[k], kRespOkay, "staging");
  const Source descriptor = {"descriptor done", kIrqDescriptorDone, channel_register(kChannel, kChannelPush), 1,
                             [&] { return uint64_t(c.read_value(channel_register(kChannel, kChannelStatus)) >> 8 & 0xFF); }};
  if (!sweep(h, c, descriptor)) return false;

  // KERNEL DONE
  Program p;
  p.s0(addi(r1, r0, 1)).end();
  pad(p, 6);
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;
  c.expect_write(kRegEntry0, 0, kRespOkay, "ENTRY0");
  const Source kernel = {"kernel done", kIrqDone, kRegStart, 0, [&] { return h.done_events; }};
  if (!sweep(h, c, kernel)) return false;

  return c.finish("irq_clear_race");
}

RegisterTest register_irq_clear_race("irq_clear_race", irq_clear_race);

}  // namespace

}  // namespace tb
