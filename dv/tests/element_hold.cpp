#include <cstdio>
#include <cstdlib>
#include <array>
#include <map>

#include "Vpds_top.h"
#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

// HOST BYTE WRITE AGAINST A WHOLE-ELEMENT WRITE
// The host writes one byte of a 16-bit element while another client writes
// the whole element. The host and the other client have no order, so the
// element must end as one of the two serial outcomes: the other client's
// value, or that value under the host's byte. The host's byte over the old
// value means the host's write-back lost the other write.
constexpr int kOffsetLow = -8;
constexpr int kOffsetHigh = 8;
constexpr unsigned kOffsets = kOffsetHigh - kOffsetLow + 1;
constexpr uint16_t kOldValue = 0xA55A;

struct Outcome {
  unsigned serial = 0;             // host byte last
  unsigned overwritten = 0;        // other client last
};

// Checks one element and counts its outcome. Fails on any other value.
bool judge(Harness& h, const std::string& client, uint32_t address, uint16_t written, uint8_t host_value, unsigned lane,
           int offset, Outcome& outcome) {
  uint32_t word = 0;
  if (!h.read32(kVmBase + (address & ~3u), word)) return false;
  uint16_t seen = static_cast<uint16_t>(word >> (8 * (address & 2)));
  uint16_t host_last = static_cast<uint16_t>((written & ~(0xFF << (8 * lane))) | host_value << (8 * lane));
  uint16_t lost = static_cast<uint16_t>((kOldValue & ~(0xFF << (8 * lane))) | host_value << (8 * lane));
  if (seen == host_last) {
    ++outcome.serial;
    return true;
  }
  if (seen == written) {
    ++outcome.overwritten;
    return true;
  }
  return h.fail(client + " against a host byte write at offset " + std::to_string(offset) + ": element " +
                hex_text(address) + " is " + hex_text(seen) + ", expected " + hex_text(written) + " or " + hex_text(host_last) +
                (seen == lost ? " (the host's write-back lost the other write)" : ""));
}

std::shared_ptr<HostAccess> byte_at(Harness& h, uint32_t address, unsigned lane, uint8_t value, uint64_t cycle) {
  uint32_t byte = address + lane;
  auto write = h.host.write_at(kVmBase + (byte & ~3u), uint32_t(value) << (8 * (byte & 3)), cycle);
  write->strobe = static_cast<uint8_t>(1u << (byte & 3));
  return write;
}

bool clear_elements(Harness& h, uint32_t address, unsigned count, uint32_t stride) {
  for (unsigned k = 0; k < count; ++k) {
    uint32_t at = address + k * stride;
    uint32_t word = 0;
    if (!h.read32(kVmBase + (at & ~3u), word)) return false;
    unsigned shift = 8 * (at & 2);
    word = (word & ~(0xFFFFu << shift)) | uint32_t(kOldValue) << shift;
    if (!h.write32(kVmBase + (at & ~3u), word)) return false;
  }
  return true;
}

void print_outcome(const char* client, const Outcome& outcome, unsigned near) {
  std::printf("element_hold: %s, %u elements with the host byte last, %u with the other write last, %u host writes taken "
              "within two cycles of the other write\n",
              client, outcome.serial, outcome.overwritten, near);
}

// FIXED PATH AND SCHEDULER
// The kernel writes one element every 16 bundles, with sh on the fixed path
// or with a one-lane strided store through the scheduler. A first run finds
// the cycle of each write: the issue of sh, or the store trace of the
// scheduler's column write. The host byte of element k is then timed at
// offset kOffsetLow + k mod kOffsets from it, on byte lane k / kOffsets.
constexpr uint32_t kKernelArea = 0x9000;
constexpr uint32_t kElementStride = 130;     // next row and next column
constexpr unsigned kElements = 2 * kOffsets;
constexpr unsigned kSpacing = 16;

std::vector<uint32_t> build_writer(bool scheduler, uint32_t& write_pc) {
  Program p;
  Label last;
  p.bundle().s0(lui(r1, kKernelArea)).s1(lui(r2, 0x1357)).end();
  p.bundle().s0(addi(r3, r0, 1)).s1(addi(r4, r0, 2)).end();
  p.alu(pfroms(p1, r3)).end();
  pad(p, 2);
  p.s0(loopi(0, kElements, last)).end();
  p.alu(vbcast(v1, r2)).end();
  pad(p, 2);
  if (scheduler) {
    write_pc = p.ls(vsts(v1, r1, r4).pred(p1)).end();
  } else {
    write_pc = p.ls(sh(r2, r1, 0)).end();
  }
  pad(p, kSpacing - 6);
  p.ls(vsync()).end();
  p.s0(addi(r2, r2, 0x0F1)).end();
  p.bind(last);
  p.s0(addi(r1, r1, static_cast<int32_t>(kElementStride))).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool run_writer(Harness& h, const std::vector<uint32_t>& words, uint32_t write_pc, bool scheduler,
                const std::vector<int64_t>& host_at, std::vector<int64_t>& write_at,
                std::vector<std::shared_ptr<HostAccess>>& writes, std::vector<uint8_t>& values, uint64_t& origin) {
  if (!clear_elements(h, kKernelArea, kElements, kElementStride)) return false;
  if (!h.load_program(0, 0, words)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  write_at.clear();
  origin = 0;
  h.issue_observer = [&](unsigned pc) {
    if (!scheduler && pc == write_pc) write_at.push_back(static_cast<int64_t>(h.cycle() - origin));
  };
  h.store_observer = [&](uint32_t address, const pds::VReg&, uint64_t) {
    if (scheduler && address >= kKernelArea && address < kKernelArea + kElements * kElementStride) {
      write_at.push_back(static_cast<int64_t>(h.cycle() - origin));
    }
  };
  uint64_t dones = h.done_events;
  if (!h.start_kernel(0, 0)) return false;
  origin = h.cycle();
  writes.clear();
  values.clear();
  for (unsigned k = 0; k < host_at.size(); ++k) {
    values.push_back(static_cast<uint8_t>(h.rng()));
    writes.push_back(byte_at(h, kKernelArea + k * kElementStride, k / kOffsets, values.back(),
                             static_cast<uint64_t>(static_cast<int64_t>(origin) + host_at[k])));
  }
  bool ran = h.run_until([&] { return h.done_events > dones && h.host.idle(); }, 100000, "the writing kernel's done");
  h.issue_observer = nullptr;
  h.store_observer = nullptr;
  if (!ran) return false;
  if (write_at.size() != kElements) return h.fail("found " + std::to_string(write_at.size()) + " element writes");
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq & kIrqFault) return h.fail("the writing kernel faulted");
  return true;
}

bool kernel_writes(Harness& h, bool scheduler, Outcome& outcome, unsigned& near) {
  const char* client = scheduler ? "scheduler store" : "fixed-path store";
  uint32_t write_pc = 0;
  const std::vector<uint32_t> words = build_writer(scheduler, write_pc);
  std::vector<int64_t> alone, seen;
  std::vector<std::shared_ptr<HostAccess>> writes;
  std::vector<uint8_t> values;
  uint64_t origin = 0;
  if (!run_writer(h, words, write_pc, scheduler, {}, alone, writes, values, origin)) return false;

  std::vector<int64_t> host_at(kElements);
  for (unsigned k = 0; k < kElements; ++k) host_at[k] = alone[k] + kOffsetLow + static_cast<int64_t>(k % kOffsets);
  if (!run_writer(h, words, write_pc, scheduler, host_at, seen, writes, values, origin)) return false;
  uint16_t value = 0x1357;
  for (unsigned k = 0; k < kElements; ++k, value = static_cast<uint16_t>(value + 0x0F1)) {
    if (writes[k]->resp != kRespOkay) return h.fail(std::string(client) + ": host byte write refused");
    int64_t taken = static_cast<int64_t>(writes[k]->accepted_at - origin);
    if (std::llabs(taken - seen[k]) <= 2) ++near;
    int offset = kOffsetLow + static_cast<int>(k % kOffsets);
    if (!judge(h, client, kKernelArea + k * kElementStride, value, values[k], k / kOffsets, offset, outcome)) return false;
  }
  return true;
}

// DMA BEAT
// One 16-byte beat a push, from the staged descriptor, and one host byte
// write into that beat. A first push finds the cycle of the R handshake
// after the PUSH write, and each later push times the host byte at one
// offset from it.
constexpr uint32_t kDmaArea = 0xA000;
constexpr uint32_t kDmaSource = 0x88000000;

void print_offsets(const char* test, const char* from, const std::map<int64_t, unsigned>& achieved) {
  std::printf("%s: host byte writes taken at cycles from %s (count):", test, from);
  for (const auto& [cycles, count] : achieved) std::printf(" %lld(%u)", static_cast<long long>(cycles), count);
  std::printf("\n");
}

bool dma_beats(Harness& h, Outcome& outcome, unsigned& near, std::map<int64_t, unsigned>& achieved) {
  const uint32_t fields[7] = {kDmaSource, kDmaArea, 16, 1, 0, 0, 0};
  for (unsigned k = 0; k < 7; ++k)
    if (!h.write32(channel_register(1, 4 * k), fields[k])) return false;
  uint64_t beat_cycle = 0;
  h.cycle_observer = [&] {
    if (h.top().m_axi_rvalid && h.top().m_axi_rready) beat_cycle = h.cycle();
  };

  int64_t calibrated = -1;
  for (int run = -1; run < static_cast<int>(2 * kOffsets); ++run) {
    unsigned element = run < 0 ? 0 : static_cast<unsigned>(run) % 8;
    unsigned lane = run < 0 ? 0 : static_cast<unsigned>(run) / kOffsets;
    uint32_t address = kDmaArea + 2 * element;
    if (!clear_elements(h, kDmaArea, 8, 2)) return false;
    std::array<uint8_t, 16> data{};
    for (unsigned b = 0; b < 16; ++b) {
      data[b] = static_cast<uint8_t>(h.rng());
      h.axi_image.write(kDmaSource + b, data[b]);
    }
    beat_cycle = 0;
    uint64_t queued = h.cycle();
    auto push = h.host.write(channel_register(1, 0x1C), 1);
    std::shared_ptr<HostAccess> host;
    uint8_t value = static_cast<uint8_t>(h.rng());
    int offset = run < 0 ? 0 : kOffsetLow + run % static_cast<int>(kOffsets);
    if (run >= 0) host = byte_at(h, address, lane, value, queued + static_cast<uint64_t>(calibrated + offset));
    // The status polls wait until the host byte write is answered, so that
    // no read delays it.
    if (!h.run_until([&] { return h.host.idle(); }, 2000, "the PUSH and host byte writes")) return false;
    if (push->resp != kRespOkay) return h.fail("DMA push refused");
    if (!wait_channel_idle(h, 1, 4000)) return false;
    if (!beat_cycle) return h.fail("no R handshake seen for the DMA beat");
    if (run < 0) {
      calibrated = static_cast<int64_t>(beat_cycle - queued);
      continue;
    }
    if (host->resp != kRespOkay) return h.fail("host byte write into the DMA window refused");
    int64_t from_beat = static_cast<int64_t>(host->accepted_at) - static_cast<int64_t>(beat_cycle);
    ++achieved[from_beat];
    if (std::llabs(from_beat) <= 2) ++near;
    uint16_t written = static_cast<uint16_t>(data[2 * element] | data[2 * element + 1] << 8);
    if (!judge(h, "DMA beat", address, written, value, lane, offset, outcome)) return false;
  }
  h.cycle_observer = nullptr;
  return true;
}

bool element_hold(Harness& h) {
  h.lockstep_enabled = false;
  eager_host(h);
  h.axi.configure(always_ready_axi(2));

  Outcome fixed, scheduled, dma;
  unsigned fixed_near = 0, scheduled_near = 0, dma_near = 0;
  std::map<int64_t, unsigned> dma_offsets;
  bool passed = kernel_writes(h, false, fixed, fixed_near);
  print_outcome("fixed-path store", fixed, fixed_near);
  passed = passed && kernel_writes(h, true, scheduled, scheduled_near);
  print_outcome("scheduler store", scheduled, scheduled_near);
  passed = passed && dma_beats(h, dma, dma_near, dma_offsets);
  print_outcome("DMA beat", dma, dma_near);
  print_offsets("element_hold", "the DMA beat's R handshake", dma_offsets);
  return passed;
}

// CONTEXT ROW
// A preemption saves row 39 of the slot's image, the scalar registers,
// while the host writes one byte of r5's low element there. The
// specification lets the host write the context area like any vector
// memory. Before each switch the host sets the element to kOldValue, and
// the kernel sets r5 again in every pass, because a resume restores the
// host's byte into it. The element must end as r5's low half or
// that under the host's byte. The save's cycle is not in the trace, so the
// host byte is swept one cycle at a time from the PREEMPT response, which
// comes once the drain has ended, to the incoming kernel's first bundle,
// and the outcome must change from the first to the second exactly once.
constexpr uint32_t kContextRow39 = 0x3C000 + 128 * 39;
constexpr uint32_t kRegisterValue = 0x2468ACE1;
constexpr unsigned kHeldRegister = 5;

std::vector<uint32_t> build_spinner(unsigned slot) {
  Program p;
  Label last;
  p.bundle().s0(lui(R{kHeldRegister}, kRegisterValue + slot)).s1(lui(r6, 1000000)).end();
  p.s0(loop(0, r6, last)).end();
  p.bundle().s0(lui(R{kHeldRegister}, kRegisterValue + slot)).s1(addi(r8, r0, 3)).end();
  p.bind(last);
  p.s0(addi(r9, r0, 5)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool context_row(Harness& h) {
  h.lockstep_enabled = false;
  eager_host(h);
  if (!h.load_program(0, 0, build_spinner(0)) || !h.set_entry(0, 0)) return false;
  if (!h.load_program(1, 0, build_spinner(1)) || !h.set_entry(1, 0)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF)) return false;
  if (!h.start_slot(0, true)) return false;
  h.run(200);

  const uint32_t element = kContextRow39 + 4 * kHeldRegister;
  SwitchOptions options;
  options.check_time = false;
  options.poll_busy = false;

  // CALIBRATION SWITCH
  uint64_t queued = 0;
  options.after_request = [&] { queued = h.cycle(); };
  SwitchRecord record;
  if (!h.preempt(&record, options)) return false;
  const int64_t to_response = static_cast<int64_t>(record.response_cycle - queued);
  const int64_t span = static_cast<int64_t>(record.first_issue_cycle - record.response_cycle);
  h.run(100);
  options.after_request = nullptr;
  if (!h.preempt(nullptr, options)) return false;
  h.run(100);

  // SWEEP
  Outcome outcome;
  std::map<int64_t, unsigned> achieved;
  std::vector<bool> host_last;
  for (int64_t step = 0; step <= span + 2; ++step) {
    unsigned lane = static_cast<unsigned>(step % 2);
    if (!clear_elements(h, element, 1, 0)) return false;
    uint8_t value = static_cast<uint8_t>(h.rng());
    std::shared_ptr<HostAccess> host;
    options.after_request = [&] {
      host = byte_at(h, element, lane, value, h.cycle() + static_cast<uint64_t>(to_response + step));
    };
    if (!h.preempt(&record, options)) return false;
    if (!h.run_until([&] { return h.host.idle(); }, 2000, "the host byte write")) return false;
    if (host->resp != kRespOkay) return h.fail("host byte write into the context area refused");
    ++achieved[static_cast<int64_t>(host->accepted_at) - static_cast<int64_t>(record.response_cycle)];
    unsigned serial = outcome.serial;
    if (!judge(h, "context row", element, static_cast<uint16_t>(kRegisterValue), value, lane, static_cast<int>(step), outcome)) {
      return false;
    }
    host_last.push_back(outcome.serial != serial);
    h.run(100);
    options.after_request = nullptr;
    if (!h.preempt(nullptr, options)) return false;
    h.run(100);
  }
  unsigned changes = 0;
  for (size_t k = 1; k < host_last.size(); ++k) changes += host_last[k] != host_last[k - 1] ? 1 : 0;
  print_outcome("context row", outcome, 0);
  print_offsets("element_hold_context", "the PREEMPT response", achieved);
  std::printf("element_hold_context: %zu switches, first bundle %lld cycles after the response, outcome changed %u times\n",
              host_last.size(), static_cast<long long>(span), changes);

  // ABORT THE SPINNING KERNEL
  if (!h.write32(kRegDbgCtrl, kDbgHalt)) return false;
  uint32_t status = 0;
  if (!wait_status(h, kStatusHalted, kStatusHalted, 4000, status)) return false;
  if (!h.write32(kRegDbgCtrl, kDbgAbort)) return false;
  if (!wait_status(h, kStatusRunning | kStatusHalted, 0, 4000, status)) return false;
  // The slave serves one access at a time, so a host byte write can meet
  // the save only when PREEMPT is answered before row 39 is written.
  if (!outcome.overwritten) return h.fail("every host byte write landed after the save of row 39, so none met it");
  if (!outcome.serial) return h.fail("every host byte write landed before the save of row 39");
  if (changes != 1) return h.fail("the outcome changed " + std::to_string(changes) + " times over the sweep, not once");
  return true;
}

RegisterTest register_element_hold("element_hold", element_hold);
RegisterTest register_element_hold_context("element_hold_context", context_row);

}  // namespace

}  // namespace tb
