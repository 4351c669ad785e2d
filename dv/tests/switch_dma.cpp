#include <cstdio>
#include <memory>

#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kWindow = 0x30000;     // the first kernel's transfer, 16 KiB
constexpr uint32_t kSecondWindow = 0x34000;
constexpr uint32_t kHostWindow = 0x38000; // host transfer, 4 KiB
constexpr uint32_t kOut = 0x10000;        // first kernel's results
constexpr uint32_t kSecondOut = 0x11000;
constexpr uint32_t kSource = 0x81000000;
constexpr uint32_t kSecondSource = 0x82000000;
constexpr uint32_t kHostSource = 0x83000000;
constexpr unsigned kRefusedWindow = 2;    // dma.go and push result: window owned by a busy channel
constexpr uint32_t kIrqRefusedPush = 1u << 6;

constexpr DmaDescriptor kFirst{kSource, kWindow, 0x400, 16, 0x400, 0x400, 0};
constexpr DmaDescriptor kOverlap{kSecondSource, kWindow + 0x200, 0x100, 1, 0x100, 0x100, 0};
constexpr DmaDescriptor kSecond{kSecondSource, kSecondWindow, 0x400, 4, 0x400, 0x400, 0};
constexpr DmaDescriptor kHost{kHostSource, kHostWindow, 0x400, 4, 0x400, 0x400, 0};
constexpr DmaDescriptor kHostOverlap{kHostSource, kWindow + 0x1000, 0x200, 1, 0x200, 0x200, 0};

struct Kernels {
  std::vector<uint32_t> first;
  std::vector<uint32_t> second;
  uint32_t first_loop = 0;                // first kernel: its work loop, between dma.go and dma.wait
  uint32_t first_tail = 0;
  uint32_t second_wait = 0;               // second kernel: the dma.wait that holds while AXI reads are held
  uint32_t second_go = 0;                 // second kernel: the refused dma.go
};

void store_window(Program& p, R base, uint32_t window, uint32_t bytes, R out, int32_t offset) {
  p.s0(lui(base, window)).end();
  pad(p, 1);
  p.ls(vld_ext(v1, base, 0)).end();
  p.ls(vld_ext(v2, base, static_cast<int32_t>(bytes / 2))).end();
  p.ls(vld_ext(v3, base, static_cast<int32_t>(bytes - 64))).end();
  pad(p, 4);
  p.ls(vst_ext(v1, out, offset)).end();
  p.ls(vst_ext(v2, out, offset + 64)).end();
  p.ls(vst_ext(v3, out, offset + 128)).end();
}

// The first kernel starts a long transfer, works, waits for it and keeps
// parts of the window. Once its window is free it pushes the descriptor
// that the second kernel was refused, which must now be accepted. The
// second kernel pushes into the busy window, then starts and waits for a
// transfer of its own.
Kernels build_kernels() {
  Kernels k;
  {
    Program p;
    Label last;
    p.s0(lui(r20, kOut)).end();
    stage_descriptor(p, kFirst);
    p.s0(dma_go(r10, 0)).end();
    p.bundle().s0(addi(r5, r0, 0)).s1(addi(r6, r0, 0)).end();
    pad(p, 4);
    k.first_loop = p.here();
    p.s0(loopi(0, 300, last)).end();
    p.s0(addi(r5, r5, 1)).end();
    p.s0(add(r6, r6, r5)).end();
    p.bind(last);
    p.s0(xori(r7, r6, 3)).end();
    k.first_tail = p.here();
    p.s0(dma_wait(r11, 0)).end();
    pad(p, 1);
    store_window(p, r21, kWindow, 0x4000, r20, 0);
    stage_descriptor(p, kOverlap);
    p.s0(dma_go(r12, 1)).end();
    pad(p, 4);
    p.s0(dma_wait(r13, 1)).end();
    pad(p, 1);
    for (auto [reg, offset] : {std::pair<R, int32_t>{r10, 0x200}, {r11, 0x204}, {r12, 0x208}, {r13, 0x20C}, {r6, 0x210}})
      p.ls(sw(reg, r20, offset)).end();
    p.s0(done()).end();
    p.finish();
    k.first = p.words();
  }
  {
    Program p;
    p.s0(lui(r20, kSecondOut)).end();
    stage_descriptor(p, kOverlap);
    k.second_go = p.s0(dma_go(r10, 1)).end();
    pad(p, 4);
    p.s0(dma_wait(r11, 1)).end();
    stage_descriptor(p, kSecond);
    p.s0(dma_go(r12, 2)).end();
    pad(p, 4);
    k.second_wait = p.s0(dma_wait(r13, 2)).end();
    pad(p, 1);
    store_window(p, r21, kSecondWindow, 0x1000, r20, 0);
    for (auto [reg, offset] : {std::pair<R, int32_t>{r10, 0x200}, {r11, 0x204}, {r12, 0x208}, {r13, 0x20C}})
      p.ls(sw(reg, r20, offset)).end();
    p.s0(done()).end();
    p.finish();
    k.second = p.words();
  }
  return k;
}

// Queues the seven staging writes and the push of a host descriptor.
std::shared_ptr<HostAccess> queue_push(Harness& h, unsigned channel, const DmaDescriptor& d) {
  const uint32_t fields[7] = {d.axi_addr, d.vm_addr, d.row_len, d.rows, d.axi_pitch, d.vm_pitch, d.flags};
  for (unsigned k = 0; k < 7; ++k) h.host.write(channel_register(channel, 4 * k), fields[k]);
  return h.host.write(channel_register(channel, 0x1C), 1);
}

bool expect_refused_push(Harness& h, const std::shared_ptr<HostAccess>& push, unsigned channel, const std::string& when) {
  if (!h.run_until([&] { return push->complete; }, 2000, "the host push " + when)) return false;
  if (push->resp != kRespSlverr) return h.fail("host push into the busy window " + when + " answered resp " + std::to_string(push->resp));
  uint32_t status = 0, irq = 0;
  if (!h.read32(channel_register(channel, 0x20), status) || !h.read32(kRegIrqStatus, irq)) return false;
  if ((status >> 4 & 7) != kRefusedWindow) {
    return h.fail("host push into the busy window " + when + ": result " + std::to_string(status >> 4 & 7) + ", expected 2");
  }
  if (!(irq & kIrqRefusedPush)) return h.fail("IRQ_STATUS " + hex_text(irq) + " after a refused push " + when);
  return h.write32(kRegIrqStatus, kIrqRefusedPush);
}

bool fill_axi(Harness& h, uint32_t address, uint32_t bytes) {
  for (uint32_t k = 0; k < bytes; ++k) {
    uint8_t value = static_cast<uint8_t>(h.rng());
    h.axi_image.write(address + k, value);
    h.reference_image.write(address + k, value);
  }
  return true;
}

// Transfers started before a switch, by the host and by dma.go, run on
// across it with their windows owned. AXI reads are held from the start, so
// no transfer can finish until the second kernel waits on its own.
bool switch_dma(Harness& h) {
  Kernels k = build_kernels();
  fill_axi(h, kSource, 0x4000);
  fill_axi(h, kSecondSource, 0x1000);
  fill_axi(h, kHostSource, 0x1000);
  if (!dma_fill_vm(h, kOut, 0x2000) || !dma_fill_vm(h, kWindow, 0x4000) || !dma_fill_vm(h, kSecondWindow, 0x1000)) return false;
  if (!load_slot(h, {0, 0, k.first, {}, {}}) || !load_slot(h, {1, 0, k.second, {}, {}})) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  int second_go_result = -1;
  h.sreg_observer = [&](unsigned, unsigned index, uint32_t data) {
    if (index == 10 && h.active_slot() == 1 && h.last_issue_pc >= k.second_go && second_go_result < 0) second_go_result = static_cast<int>(data);
  };

  // TRANSFERS BEFORE THE SWITCH
  h.axi.hold_reads(true);
  auto host_push = queue_push(h, 3, kHost);
  if (!h.run_until([&] { return host_push->complete; }, 2000, "the host push") ) return false;
  if (host_push->resp != kRespOkay) return h.fail("host push refused before the kernels ran");
  if (!h.start_slot(0, false)) return false;
  if (!run_until_or_done(h, [&] { return h.last_issue_pc > k.first_loop + 2 && h.last_issue_pc < k.first_tail; }, 20000,
                         "the first kernel's work loop")) {
    return false;
  }

  // SWITCH WITH A HOST PUSH INSIDE IT
  std::shared_ptr<HostAccess> inside;
  SwitchOptions options;
  options.poll_busy = false;
  options.after_request = [&] { inside = queue_push(h, 3, kHostOverlap); };
  SwitchRecord record;
  if (!h.preempt(&record, options)) return false;
  bool pushed_inside = inside->accepted_at < record.first_issue_cycle;
  if (!expect_refused_push(h, inside, 3, "made during the switch")) return false;

  // SECOND KERNEL
  if (!run_until_or_done(h, [&] { return h.last_issue_pc >= k.second_wait - 1 && h.issues > record.stop_issues + 20; }, 20000,
                         "the second kernel's wait")) {
    return false;
  }
  h.run(50);
  if (second_go_result != static_cast<int>(kRefusedWindow)) {
    return h.fail("dma.go into the window of a busy channel after the switch returned " + std::to_string(second_go_result));
  }
  if (!expect_refused_push(h, queue_push(h, 3, kHostOverlap), 3, "made after the switch")) return false;
  if (!h.preempt()) return false;

  // RELEASE
  h.axi.hold_reads(false);
  if (!h.run_until([&] { return h.done_events == 1; }, 100000, "the first kernel's done")) return false;
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the first kernel's last writes")) return false;
  if (!h.start_slot(1, false)) return false;
  if (!h.run_until([&] { return h.done_events == 2; }, 100000, "the second kernel's done")) return false;
  h.sreg_observer = nullptr;
  if (!h.finish_kernels(2)) return false;
  if (!wait_channel_idle(h, 3, 100000)) return false;

  // RESULTS
  // The kernels' words are checked against the model. The host transfer is
  // not modelled, so its window is compared with the AXI source here.
  if (!h.compare_vm(kOut, 0x2000) || !h.compare_vm(kWindow, 0x4000) || !h.compare_vm(kSecondWindow, 0x1000)) return false;
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + kHostWindow + offset, seen)) return false;
    if (seen != h.axi_image.read32(kHostSource + offset)) {
      return h.fail("host transfer word " + hex_text(kHostWindow + offset) + " " + hex_text(seen) + ", AXI source " +
                    hex_text(h.axi_image.read32(kHostSource + offset)));
    }
  }
  uint32_t results[4] = {};
  for (unsigned k2 = 0; k2 < 4; ++k2)
    if (!h.read32(kVmBase + kOut + 0x200 + 4 * k2, results[k2])) return false;
  if (results[0] != 0 || results[1] != 0 || results[2] != 0 || results[3] != 0) {
    return h.fail("first kernel's dma.go, dma.wait, second dma.go and dma.wait " + std::to_string(results[0]) + " " +
                  std::to_string(results[1]) + " " + std::to_string(results[2]) + " " + std::to_string(results[3]) +
                  ", expected all 0");
  }
  report_switches(h, "switch_dma");
  std::printf("switch_dma: host push %s the switch refused, dma.go into the busy window refused after it\n",
              pushed_inside ? "inside" : "just after");
  return true;
}

RegisterTest register_switch_dma("switch_dma", switch_dma);

}  // namespace

}  // namespace tb
