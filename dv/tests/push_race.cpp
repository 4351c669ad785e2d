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
constexpr int kSweep = 12;                  // host pushes this many cycles either side of the dma.go issue

std::vector<uint32_t> racing_kernel(uint32_t& go_pc) {
  Program p;
  stage_descriptor(p, {kAxiSource + 0x100, kVmKernel, 16, 1, 0, 0, 0});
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
  AxiMemoryConfig quick;
  quick.ar_ready_percent = quick.aw_ready_percent = quick.w_ready_percent = 100;
  quick.r_valid_percent = quick.b_valid_percent = 100;
  quick.read_latency_min = quick.read_latency_max = 3;
  h.axi.configure(quick);
  eager_host(h);
  for (uint32_t k = 0; k < 0x300; ++k) {
    uint8_t value = static_cast<uint8_t>(h.rng());
    h.axi_image.write(kAxiSource + k, value);
    h.reference_image.write(kAxiSource + k, value);
  }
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

RegisterTest register_push_race("push_race", push_race);

}  // namespace

}  // namespace tb
