#include <algorithm>
#include <cstdio>

#include "host_checks.h"
#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr unsigned kChannel = 2;
constexpr uint32_t kAxiSource = 0x8C000000;
constexpr uint32_t kVmBlocker = 0x20000;
constexpr uint32_t kVmKernel = 0x21000;
constexpr uint32_t kVmHost = 0x22000;
constexpr uint32_t kVmResult = 0x23000;
constexpr uint32_t kVmShared = 0x24000;
constexpr int kSweep = 12;                  // host pushes this many cycles either side of the dma.go issue

std::vector<uint32_t> racing_kernel(uint32_t& go_pc, uint32_t target = kVmKernel) {
  Program p;
  stage_descriptor(p, {kAxiSource + 0x100, target, 16, 1, 0, 0, 0});
  pad(p, 4);
  go_pc = p.here();
  p.s0(dma_go(r1, kChannel)).end();
  pad(p, 4);
  p.s0(lui(r20, kVmResult)).end();
  pad(p, 1);
  p.ls(sw(r1, r20, 0)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

struct Outcome {
  uint64_t issue = 0;                        // dma.go issue, cycles after START was raised
  bool host_taken = false;
  uint32_t kernel_code = 0;
  uint32_t host_code = 0;
};

// With one descriptor held on the channel its queue has one free place.
// The kernel's dma.go and a host PUSH race for it, the PUSH raised offset
// cycles after START (or not at all for a negative offset).
Outcome race(Harness& h, HostChecks& c, int offset, uint32_t go_pc) {
  Outcome out;
  h.axi.hold_reads(false);
  wait_channel_idle(h, kChannel, 5000);
  h.axi.hold_reads(true);
  unsigned code = 0;
  unsigned resp = c.push(kChannel, {kAxiSource, kVmBlocker, 16, 1, 0, 0, 0}, code);
  c.expect(resp == kRespOkay && code == 0, "blocking push refused with code " + std::to_string(code));
  const uint32_t host_fields[7] = {kAxiSource + 0x200, kVmHost, 16, 1, 0, 0, 0};
  for (unsigned k = 0; k < 7; ++k) c.expect_write(channel_register(kChannel, 4 * k), host_fields[k], kRespOkay, "staging");
  for (uint32_t address : {kVmKernel, kVmHost, kVmResult})
    for (uint32_t k = 0; k < 16; k += 4) c.expect_write(kVmBase + address + k, 0xA5A5A5A5, kRespOkay, "target fill");

  const uint64_t dones = h.done_events;
  const uint64_t start_at = h.cycle() + 4;
  uint64_t issue_cycle = 0;
  h.issue_observer = [&](unsigned pc) {
    if (pc == go_pc && !issue_cycle) issue_cycle = h.cycle();
  };
  auto start = h.host.write_at(kRegStart, 0, start_at);
  std::shared_ptr<HostAccess> push;
  if (offset >= 0) push = h.host.write_at(channel_register(kChannel, kChannelPush), 1, start_at + static_cast<uint64_t>(offset));
  h.run_until([&] { return h.done_events > dones && start->complete && (!push || push->complete); }, 5000,
              "the racing kernel's done");
  h.issue_observer = nullptr;
  out.issue = issue_cycle - start_at;
  out.host_taken = push && push->resp == kRespOkay;
  if (push) out.host_code = c.read_value(channel_register(kChannel, kChannelStatus)) >> 4 & 7;
  h.run(20);
  out.kernel_code = c.read_value(kVmBase + kVmResult);
  return out;
}

// Quick AXI memory and host master, and the source bytes of the pushes.
void prepare_race(Harness& h) {
  h.axi.configure(always_ready_axi(3));
  eager_host(h);
  for (uint32_t k = 0; k < 0x300; ++k) {
    uint8_t value = static_cast<uint8_t>(h.rng());
    h.axi_image.write(kAxiSource + k, value);
    h.reference_image.write(kAxiSource + k, value);
  }
}

// A kernel push and a host push to one channel in one cycle are served
// kernel first. Which of the two is first cannot be told at the ports when
// they meet, so the sweep checks that exactly one of them takes the last
// free place in every trial, that the other is refused with code 1, and
// that both moved exactly the data of the accepted descriptors. Expected
// outcomes come from the specification; the model does not see host
// descriptors, so the lock-step engine is off.
bool push_race(Harness& h) {
  h.lockstep_enabled = false;
  HostChecks c(h);
  prepare_race(h);
  uint32_t go_pc = 0;
  if (!h.load_program(0, 0, racing_kernel(go_pc))) return false;
  c.expect_write(kRegEntry0, 0, kRespOkay, "ENTRY0");

  // CALIBRATION
  Outcome alone = race(h, c, -1, go_pc);
  if (h.failed()) return false;
  if (!c.expect(alone.kernel_code == 0, "dma.go alone behind one held descriptor gave " + std::to_string(alone.kernel_code))) {
    return c.finish("push_race");
  }

  h.axi.hold_reads(false);
  if (!wait_channel_idle(h, kChannel, 5000)) return false;

  // SWEEP
  unsigned host_first = 0, kernel_first = 0;
  std::string pattern;
  for (int offset = std::max(1, static_cast<int>(alone.issue) - kSweep); offset <= static_cast<int>(alone.issue) + kSweep;
       ++offset) {
    unsigned finished = c.read_value(channel_register(kChannel, kChannelStatus)) >> 8 & 0xFF;
    Outcome o = race(h, c, offset, go_pc);
    if (h.failed()) return false;
    const std::string where = "PUSH raised " + std::to_string(offset) + " cycles after START, dma.go issued at " +
                              std::to_string(o.issue) + ": ";
    bool kernel_taken = o.kernel_code == 0;
    c.expect(kernel_taken != o.host_taken, where + "kernel code " + std::to_string(o.kernel_code) + ", host push " +
                                               (o.host_taken ? "taken" : "refused") + ", exactly one may be taken");
    if (!o.host_taken) c.expect(o.host_code == 1, where + "host push refused with code " + std::to_string(o.host_code));
    if (!kernel_taken) c.expect(o.kernel_code == 1, where + "dma.go refused with code " + std::to_string(o.kernel_code));
    host_first += o.host_taken;
    kernel_first += kernel_taken;
    pattern += o.host_taken ? (kernel_taken ? 'B' : 'H') : (kernel_taken ? 'K' : '-');

    // DATA
    h.axi.hold_reads(false);
    if (!wait_channel_idle(h, kChannel, 5000)) return false;
    unsigned now = c.read_value(channel_register(kChannel, kChannelStatus)) >> 8 & 0xFF;
    unsigned taken = 1 + kernel_taken + o.host_taken;
    c.expect(now == ((finished + taken) & 0xFF), where + "finished count moved by " + std::to_string((now - finished) & 0xFF) +
                                                     ", expected " + std::to_string(taken));
    for (uint32_t k = 0; k < 16; k += 4) {
      uint32_t kernel_word = c.read_value(kVmBase + kVmKernel + k);
      uint32_t host_word = c.read_value(kVmBase + kVmHost + k);
      c.expect(kernel_word == (kernel_taken ? h.axi_image.read32(kAxiSource + 0x100 + k) : 0xA5A5A5A5u),
               where + "kernel target word " + std::to_string(k / 4) + " reads " + hex_text(kernel_word));
      c.expect(host_word == (o.host_taken ? h.axi_image.read32(kAxiSource + 0x200 + k) : 0xA5A5A5A5u),
               where + "host target word " + std::to_string(k / 4) + " reads " + hex_text(host_word));
    }
  }
  std::printf("push_race: dma.go alone issued %llu cycles after START; per offset, H host taken, K kernel taken: %s\n",
              static_cast<unsigned long long>(alone.issue), pattern.c_str());
  c.expect(host_first > 0 && kernel_first > 0, "the sweep did not place host pushes on both sides of the dma.go");
  h.axi.hold_reads(false);
  return c.finish("push_race");
}

// Both pushes reach an empty channel whose reads are held, so both are
// taken and run in the order they were taken. They write the same bytes
// from different sources, and the bytes left tell which one ran last.
struct OrderOutcome {
  uint64_t issue = 0;
  bool host_taken = false;
  uint32_t kernel_code = ~0u;
  uint32_t last_code = ~0u;                  // STATUS bits 6:4 after both pushes
  char last = '?';                           // H or K: whose data the shared bytes hold
};

OrderOutcome race_empty(Harness& h, HostChecks& c, int offset, uint32_t go_pc) {
  OrderOutcome out;
  h.axi.hold_reads(false);
  wait_channel_idle(h, kChannel, 5000);
  h.axi.hold_reads(true);
  const uint32_t host_fields[7] = {kAxiSource + 0x200, kVmShared, 16, 1, 0, 0, 0};
  for (unsigned k = 0; k < 7; ++k) c.expect_write(channel_register(kChannel, 4 * k), host_fields[k], kRespOkay, "staging");
  for (uint32_t address : {kVmShared, kVmResult})
    for (uint32_t k = 0; k < 16; k += 4) c.expect_write(kVmBase + address + k, 0xA5A5A5A5, kRespOkay, "target fill");

  const uint64_t dones = h.done_events;
  const uint64_t start_at = h.cycle() + 4;
  uint64_t issue_cycle = 0;
  h.issue_observer = [&](unsigned pc) {
    if (pc == go_pc && !issue_cycle) issue_cycle = h.cycle();
  };
  auto start = h.host.write_at(kRegStart, 0, start_at);
  auto push = h.host.write_at(channel_register(kChannel, kChannelPush), 1, start_at + static_cast<uint64_t>(offset));
  h.run_until([&] { return h.done_events > dones && start->complete && push->complete; }, 5000, "the racing kernel's done");
  h.issue_observer = nullptr;
  out.issue = issue_cycle - start_at;
  out.host_taken = push->resp == kRespOkay;
  out.last_code = c.read_value(channel_register(kChannel, kChannelStatus)) >> 4 & 7;
  h.run(20);
  out.kernel_code = c.read_value(kVmBase + kVmResult);

  h.axi.hold_reads(false);
  wait_channel_idle(h, kChannel, 5000);
  uint32_t word = c.read_value(kVmBase + kVmShared);
  if (word == h.axi_image.read32(kAxiSource + 0x100)) out.last = 'K';
  else if (word == h.axi_image.read32(kAxiSource + 0x200)) out.last = 'H';
  return out;
}

// The first offset at which the pattern holds K, with every earlier entry
// H and every later one K, or -1 when the pattern is not of that form.
int single_step(const std::string& pattern) {
  size_t step = pattern.find('K');
  if (step == std::string::npos || step == 0) return -1;
  if (pattern.find_first_not_of('H') != step || pattern.find_first_not_of('K', step) != std::string::npos) return -1;
  return static_cast<int>(step);
}

// A kernel push and a host push to one channel in one cycle are served
// kernel first, and the host push sees the queue after it. The host push
// is swept a cycle at a time across the kernel's dma.go twice: against one
// free place, where the push served first takes it and the other is
// refused with code 1, and against an empty channel, where both are taken
// and the one served first runs first. Each sweep must move from host
// first to kernel first exactly once, and at the same offset, so that the
// trial where they meet goes the same way in both. The ports do not show
// which trial that is, only that it lies at the step or just before it.
bool push_race_order(Harness& h) {
  h.lockstep_enabled = false;
  HostChecks c(h);
  prepare_race(h);
  uint32_t go_pc = 0, shared_go_pc = 0;
  if (!h.load_program(0, 0, racing_kernel(go_pc))) return false;
  if (!h.load_program(0, 0x200, racing_kernel(shared_go_pc, kVmShared))) return false;
  shared_go_pc += 0x200;

  // CALIBRATION
  c.expect_write(kRegEntry0, 0, kRespOkay, "ENTRY0");
  Outcome alone = race(h, c, -1, go_pc);
  if (h.failed()) return false;
  const int first = std::max(1, static_cast<int>(alone.issue) - kSweep);
  const int last = static_cast<int>(alone.issue) + kSweep;

  // ONE FREE PLACE
  std::string held;
  for (int offset = first; offset <= last; ++offset) {
    Outcome o = race(h, c, offset, go_pc);
    if (h.failed()) return false;
    const std::string where = "one free place, PUSH raised " + std::to_string(offset) + " cycles after START: ";
    bool kernel_taken = o.kernel_code == 0;
    c.expect(kernel_taken != o.host_taken, where + "kernel code " + std::to_string(o.kernel_code) + ", host push " +
                                               (o.host_taken ? "taken" : "refused"));
    c.expect(o.host_code == 1, where + "STATUS result " + std::to_string(o.host_code) +
                                   " after both pushes, expected 1 from the push served second");
    held += o.host_taken && !kernel_taken ? 'H' : kernel_taken && !o.host_taken ? 'K' : '-';
  }

  // EMPTY CHANNEL
  h.axi.hold_reads(false);
  if (!wait_channel_idle(h, kChannel, 5000)) return false;
  c.expect_write(kRegEntry0, 0x200, kRespOkay, "ENTRY0");
  std::string empty;
  for (int offset = first; offset <= last; ++offset) {
    OrderOutcome o = race_empty(h, c, offset, shared_go_pc);
    if (h.failed()) return false;
    const std::string where = "empty channel, PUSH raised " + std::to_string(offset) + " cycles after START: ";
    c.expect(o.host_taken && o.kernel_code == 0, where + "kernel code " + std::to_string(o.kernel_code) + ", host push " +
                                                    (o.host_taken ? "taken" : "refused") + ", both must be taken");
    c.expect(o.last_code == 0, where + "STATUS result " + std::to_string(o.last_code) + ", expected 0");
    // the descriptor taken second runs last
    empty += o.last == 'K' ? 'H' : o.last == 'H' ? 'K' : '-';
  }

  std::printf("push_race_order: dma.go alone issued %llu cycles after START; served first per offset from %d, "
              "H host, K kernel: one free place %s, empty channel %s\n",
              static_cast<unsigned long long>(alone.issue), first, held.c_str(), empty.c_str());
  int held_step = single_step(held), empty_step = single_step(empty);
  c.expect(held_step >= 0, "one free place: served first " + held + ", expected host first and then kernel first, once");
  c.expect(empty_step >= 0, "empty channel: served first " + empty + ", expected host first and then kernel first, once");
  c.expect(held_step == empty_step, "the step from host first to kernel first is at offset " +
                                        std::to_string(first + held_step) + " with one free place and " +
                                        std::to_string(first + empty_step) + " on an empty channel");
  h.axi.hold_reads(false);
  return c.finish("push_race_order");
}

RegisterTest register_push_race("push_race", push_race);
RegisterTest register_push_race_order("push_race_order", push_race_order);

}  // namespace

}  // namespace tb
