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
// that steps once per event. Prepare runs before the launch and settle after
// the trial's reads, to return the core to the state the next trial needs.
struct Source {
  const char* name;
  uint32_t bit;
  uint32_t launch_address;
  uint32_t launch_data;
  std::function<uint64_t()> count;
  unsigned launch_resp = kRespOkay;
  uint64_t trial_cycles = kTrialCycles;
  std::function<bool()> prepare;
  std::function<bool()> settle;
  bool host_write = false;                  // the event is a host write's own, so no clear can meet it
};

// The event is launched by a write at a fixed cycle, and a W1C of its bit
// is raised offset cycles later when offset is not negative. The AXI slave
// and the host answer at once, so the event falls in the same cycle in every
// trial.
Trial run_trial(Harness& h, HostChecks& c, const Source& s, int offset) {
  Trial trial;
  if (s.prepare && !s.prepare()) return trial;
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
  h.run(s.trial_cycles);
  h.cycle_observer = nullptr;
  const std::string where = std::string(s.name) + " trial " + std::to_string(offset);
  c.expect(launch->complete && launch->resp == s.launch_resp, where + ": launching write answered " +
                                                                   std::to_string(launch->resp) + " or not at all");
  if (clear) c.expect(clear->complete && clear->resp == kRespOkay, where + ": clear not answered");
  trial.final_bit = (c.read_value(kRegIrqStatus) & s.bit) != 0;
  if (s.settle && !s.settle()) return trial;
  trial.happened = s.count() == before + 1;
  return trial;
}

// Sweeps the clear from kBefore cycles ahead of the event to kAfter after it.
bool sweep(Harness& h, HostChecks& c, const Source& s, const char* test = "irq_clear_race") {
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
  std::printf("%s: %s %d cycles after the launch, %u trials cleared it, %u kept it\n", test, s.name, event, cleared, kept);
  // The slave serves one write at a time, so every clear of a host write's
  // own event comes after it.
  if (s.host_write) return c.expect(cleared > 0 && kept == 0, std::string(s.name) + ": a clear was served before the write");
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
  AxiMemoryConfig quick = always_ready_axi(4);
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

// KERNELS OF THE OTHER SOURCES
// All sit in bank 0 at their own entries, except the kernel that the switch
// goes to, which is slot 1's.
constexpr uint32_t kFaultEntry = 0x100;
constexpr uint32_t kHaltEntry = 0x200;
constexpr uint32_t kLongEntry = 0x300;
constexpr uint32_t kRefusedEntry = 0x400;
constexpr uint32_t kWalkEntry = 0x500;
constexpr uint32_t kWalkRowPointers = 0x31000;
constexpr uint32_t kWalkStatus = 0x31100;
constexpr uint32_t kAxiError = 0x87100000;
constexpr unsigned kErrorChannel = 2;
constexpr unsigned kRefusedChannel = 3;
constexpr uint32_t kIrqWalkError = 1u << 7;

std::vector<uint32_t> fault_kernel() {
  Program p;
  p.s0(addi(r1, r0, 1)).end();
  pad(p, 2);
  p.finish();
  std::vector<uint32_t> words = p.words();
  words.push_back(0x80000000u | 5u << 27);   // slot field 5, cause 2
  return words;
}

std::vector<uint32_t> halt_kernel(uint32_t& breakpoint) {
  Program p;
  p.set_origin(kHaltEntry);
  p.s0(addi(r1, r0, 1)).end();
  p.s0(addi(r2, r0, 2)).end();
  p.s0(addi(r3, r0, 3)).end();
  breakpoint = p.here();
  p.s0(addi(r4, r0, 4)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

std::vector<uint32_t> long_kernel(unsigned passes) {
  Program p;
  Label last;
  p.s0(loopi(0, passes, last)).end();
  p.s0(addi(r1, r1, 1)).end();
  p.bind(last);
  p.s0(addi(r2, r2, 1)).end();
  pad(p, 2);
  p.s0(done()).end();
  p.finish();
  return p.words();
}

std::vector<uint32_t> refused_kernel() {
  Program p;
  stage_descriptor(p, {kAxiSource, kVmTarget, 0, 1, 0, 0, 0});   // ROW_LEN 0, code 3
  p.s0(dma_go(r1, kRefusedChannel)).end();
  pad(p, 6);
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// A walk over rows 0 to 3 whose row_ptr falls at row 0, then a wait long
// enough for the engine to find it, and the walk status stored for the host.
std::vector<uint32_t> walk_kernel() {
  Program p;
  Label last;
  p.s0(cfgi(7, 1, kWalkRowPointers)).end();
  p.s0(cfgi(7, 2, kWalkRowPointers + 0x40)).end();
  p.s0(cfgi(7, 3, kWalkRowPointers + 0x80)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, 4)).end();
  p.s0(cfgi(7, 0, 1)).end();
  p.s0(loopi(0, 60, last)).end();
  p.bind(last);
  p.s0(addi(r1, r1, 1)).end();
  p.s0(rdcfg(r2, 7, 6)).end();
  p.s0(lui(r3, kWalkStatus)).end();
  pad(p, 1);
  p.ls(sw(r2, r3, 0)).end();
  pad(p, 6);
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool wait_idle(Harness& h, const std::string& what) {
  uint32_t status = 0;
  if (!wait_status(h, kStatusRunning | kStatusHalted, 0, 5000, status)) return h.fail(what + ": core not idle");
  return true;
}

// The rule of irq_clear_race for the other seven IRQ_STATUS bits. Bits 3
// and 6 are also set by a refused host write, which the slave serves alone,
// so no clear can meet that event: bit 6 is raised here by a kernel's
// dma.go, and bit 3, which has no other source, is swept over the refused
// write all the same to show that no event is lost. Every kernel START
// sets bit 1 (fresh), because the switch leaves slot 0 with an image.
bool irq_clear_every_bit(Harness& h) {
  h.lockstep_enabled = false;
  HostChecks c(h);
  AxiMemoryConfig quick = always_ready_axi(4);
  quick.write_latency_min = quick.write_latency_max = 2;
  h.axi.configure(quick);
  h.axi.add_error_range(kAxiError, kAxiError + 0xFFF);
  eager_host(h);

  // PROGRAMS AND DATA
  uint32_t breakpoint = 0;
  if (!h.load_program(0, kFaultEntry, fault_kernel()) || !h.load_program(0, kHaltEntry, halt_kernel(breakpoint)) ||
      !h.load_program(0, kLongEntry, long_kernel(80)) || !h.load_program(0, kRefusedEntry, refused_kernel()) ||
      !h.load_program(0, kWalkEntry, walk_kernel()) || !h.load_program(1, 0, long_kernel(20))) {
    return false;
  }
  const uint32_t pointers[5] = {6, 2, 7, 9, 12};   // row 0 ends below its start
  for (unsigned k = 0; k < 5; ++k) c.expect_write(kVmBase + kWalkRowPointers + 4 * k, pointers[k], kRespOkay, "row_ptr");
  c.expect_write(kRegEntry1, 0, kRespOkay, "ENTRY1");
  c.expect_write(kRegBp0, 0x80000000u | breakpoint, kRespOkay, "BP0");
  auto entry = [&](uint32_t address) { return [&h, &c, address] { return c.expect_write(kRegEntry0, address, kRespOkay, "ENTRY0") && !h.failed(); }; };
  const uint32_t fresh = 2;

  // FAULT (bit 1)
  Source fault = {"fault", kIrqFault, kRegStart, fresh, [&] { return h.fault_events; }};
  fault.prepare = entry(kFaultEntry);
  fault.settle = [&] { return c.expect_write(kRegDbgCtrl, kDbgAbort, kRespOkay, "abort after the fault") && wait_idle(h, "fault trial"); };

  // HALT AT A BREAKPOINT (bit 2)
  uint64_t halts = 0;
  Source halt = {"halt", kIrqHalted, kRegStart, fresh, [&] { return halts; }};
  halt.prepare = entry(kHaltEntry);
  halt.settle = [&] {
    uint32_t status = c.read_value(kRegStatus);
    if ((status & kStatusHalted) && status_pc(status) == breakpoint) ++halts;
    return c.expect_write(kRegDbgCtrl, kDbgAbort, kRespOkay, "abort at the breakpoint") && wait_idle(h, "halt trial");
  };

  // REFUSED WRITE TO THE RUNNING BANK (bit 3)
  Source refused_write = {"refused bank write", kIrqHostRefused, kBank0Base + 4 * 0x1F00, 0, [&] {
                            return uint64_t(c.read_value(kRegErrStatus) & kErrBankRefused);
                          }};
  refused_write.launch_resp = kRespSlverr;
  refused_write.host_write = true;
  refused_write.prepare = [&] {
    if (!c.expect_write(kRegEntry0, kLongEntry, kRespOkay, "ENTRY0") || !c.expect_write(kRegStart, fresh, kRespOkay, "START")) return false;
    h.run(20);
    return !h.failed();
  };
  refused_write.settle = [&] { return wait_idle(h, "refused write trial"); };
  auto clear_bank_error = [&] { return c.expect_write(kRegErrStatus, kErrBankRefused, kRespOkay, "ERR_STATUS clear") && !h.failed(); };

  // DMA ERROR RESPONSE (bit 5)
  const uint32_t error_fields[7] = {kAxiError, kVmTarget + 0x100, 64, 1, 0, 0, 0};
  Source dma_error = {"DMA error", kIrqDmaError, channel_register(kErrorChannel, kChannelPush), 1, [&] {
                        return uint64_t(c.read_value(channel_register(kErrorChannel, kChannelStatus)) >> 3 & 1);
                      }};
  dma_error.prepare = [&] {
    for (unsigned k = 0; k < 7; ++k) c.expect_write(channel_register(kErrorChannel, 4 * k), error_fields[k], kRespOkay, "staging");
    return !h.failed();
  };
  auto clear_channel_error = [&] {
    return c.expect_write(channel_register(kErrorChannel, kChannelStatus), 1u << 3, kRespOkay, "channel error clear") && !h.failed();
  };

  // KERNEL PUSH REFUSED (bit 6)
  Source push_refused = {"kernel push refused", kIrqDescriptorRefused, kRegStart, fresh, [&] { return h.done_events; }};
  push_refused.prepare = entry(kRefusedEntry);
  push_refused.settle = [&] {
    c.expect((c.read_value(channel_register(kRefusedChannel, kChannelStatus)) >> 4 & 7) == 3,
             "kernel push refused: channel STATUS result is not code 3");
    return wait_idle(h, "kernel push trial");
  };

  // CSR WALK ERROR (bit 7)
  uint64_t walk_errors = 0;
  Source walk_error = {"CSR walk error", kIrqWalkError, kRegStart, fresh, [&] { return walk_errors; }};
  walk_error.prepare = [&] {
    return c.expect_write(kRegEntry0, kWalkEntry, kRespOkay, "ENTRY0") &&
           c.expect_write(kVmBase + kWalkStatus, 0, kRespOkay, "status word") && !h.failed();
  };
  walk_error.settle = [&] {
    if (!wait_idle(h, "walk trial")) return false;
    if (c.read_value(kVmBase + kWalkStatus) == 6) ++walk_errors;   // ended with error
    return true;
  };

  // KERNEL SWITCH (bit 8)
  // Slot 0 runs the long kernel, the PREEMPT write is the launch, and slot 1
  // starts fresh and ends.
  Source switched = {"kernel switch", kIrqSwitch, kRegPreempt, 1, [&] { return h.switch_events; }};
  switched.prepare = [&] {
    if (!c.expect_write(kRegEntry0, kLongEntry, kRespOkay, "ENTRY0") || !c.expect_write(kRegStart, fresh, kRespOkay, "START")) return false;
    h.run(30);
    return !h.failed();
  };
  switched.settle = [&] { return wait_idle(h, "switch trial"); };

  for (Source* source : {&fault, &halt, &refused_write, &dma_error, &push_refused, &walk_error})
    source->trial_cycles = 100;
  switched.trial_cycles = 160;

  if (!sweep(h, c, fault, "irq_clear_every_bit") || !sweep(h, c, halt, "irq_clear_every_bit")) return false;
  if (!clear_bank_error()) return false;
  refused_write.prepare = [&, start = refused_write.prepare] { return clear_bank_error() && start(); };
  if (!sweep(h, c, refused_write, "irq_clear_every_bit")) return false;
  dma_error.prepare = [&, stage = dma_error.prepare] { return clear_channel_error() && stage(); };
  if (!sweep(h, c, dma_error, "irq_clear_every_bit") || !sweep(h, c, push_refused, "irq_clear_every_bit")) return false;
  if (!sweep(h, c, walk_error, "irq_clear_every_bit") || !sweep(h, c, switched, "irq_clear_every_bit")) return false;
  return c.finish("irq_clear_every_bit");
}

RegisterTest register_irq_clear_race("irq_clear_race", irq_clear_race);
RegisterTest register_irq_clear_every_bit("irq_clear_every_bit", irq_clear_every_bit);

}  // namespace

}  // namespace tb
