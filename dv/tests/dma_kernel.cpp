#include "top_tests.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kWindows = 0x4000;      // 0x4000 to 0x44FF, filled by the host
constexpr uint32_t kResults = 0x5000;
constexpr uint32_t kAxiSource = 0x81000000;
constexpr uint32_t kAxiRefusedTarget = 0x81100000;
constexpr uint32_t kVmOutside = 0x10000;    // windows no accepted push uses

struct Push {
  DmaDescriptor descriptor;
  unsigned channel;
  R result;
};

// Channel 0 stays busy while AXI reads are held, so the queue fills and its
// window stays owned while the later pushes are made. Channel 1 then takes
// one descriptor, which also stays held, so the push after its refused one
// must be accepted.
bool dma_refusals(Harness& h) {
  const Push pushes[] = {
      {{kAxiSource, kWindows + 0x000, 64, 1, 0, 0, 0}, 0, r1},
      {{kAxiSource + 0x100, kWindows + 0x100, 64, 1, 0, 0, 0}, 0, r2},
      {{kAxiSource + 0x200, kWindows + 0x200, 64, 1, 0, 0, 0}, 0, r3},
      {{kAxiSource + 0x300, kWindows + 0x300, 64, 1, 0, 0, 0}, 0, r4},
      {{kAxiSource + 0x1000, kWindows + 0x020, 64, 1, 0, 0, 0}, 1, r5},
      {{kAxiSource + 0x2000, 0x3C000, 64, 1, 0, 0, 0}, 2, r6},
      {{kAxiSource + 0x3000, kWindows + 0x408, 64, 1, 0, 0, 0}, 3, r7},
      {{kAxiRefusedTarget, kWindows + 0x010, 64, 1, 0, 0, 1}, 1, r10},

      // fields out of range, window inside memory
      {{kAxiSource + 0x4000, kVmOutside, 0x10040, 1, 0, 0, 0}, 3, r8},
      {{kAxiSource + 0x4000, kVmOutside, 16, 0x10001, 0, 0, 0}, 3, r9},
      {{kAxiSource + 0x4000, kVmOutside, 64, 2, 0x10040, 64, 0}, 3, r11},
      {{kAxiSource + 0x4000, kVmOutside, 64, 2, 64, 0x10040, 0}, 3, r12},

      // two rules broken
      {{kAxiSource + 0x4000, 0x3FF00, 0x200, 1, 0, 0, 0}, 2, r13},
      {{kAxiSource + 0x4000, kWindows + 0x380, 0, 1, 0, 0, 0}, 0, r14},
      {{kAxiSource + 0x4000, 0x3C100, 64, 1, 0, 0, 0}, 0, r15},

      // refused push on a channel holding one
      {{kAxiSource + 0x5000, kWindows + 0x450, 64, 1, 0, 0, 0}, 1, r16},
      {{kAxiSource + 0x5008, kVmOutside, 64, 1, 0, 0, 0}, 1, r17},
      {{kAxiSource + 0x5100, kWindows + 0x490, 64, 1, 0, 0, 0}, 1, r18},
  };
  constexpr unsigned kPushes = sizeof pushes / sizeof pushes[0];

  Program p;
  for (const Push& push : pushes) {
    const DmaDescriptor& d = push.descriptor;
    const uint32_t fields[7] = {d.axi_addr, d.vm_addr, d.row_len, d.rows, d.axi_pitch, d.vm_pitch, d.flags};
    for (unsigned field = 0; field < 7; ++field) p.s0(cfgi(5, field, fields[field])).end();
    p.s0(dma_go(push.result, push.channel)).end();
  }
  pad(p, 3);
  p.s0(lui(r20, kResults)).end();
  for (unsigned k = 0; k < kPushes; ++k) p.ls(sw(pushes[k].result, r20, 4 * k)).end();
  for (unsigned channel = 0; channel < 4; ++channel) p.s0(dma_wait(R{uint8_t(21 + channel)}, channel)).end();
  for (unsigned channel = 0; channel < 4; ++channel) p.ls(sw(R{uint8_t(21 + channel)}, r20, 4 * (kPushes + channel))).end();
  p.s0(done()).end();
  p.finish();

  std::vector<uint32_t> fill(0x500 / 4);
  for (uint32_t& word : fill) word = static_cast<uint32_t>(h.rng());
  std::vector<uint32_t> results(32, 0xDEADBEEF);
  if (!h.write_vm(kWindows, fill) || !h.write_vm(kResults, results)) return false;
  if (!h.load_program(0, 0, p.words())) return false;

  // release the reads once the last push has its result
  h.axi.hold_reads(true);
  const unsigned last_result = pushes[kPushes - 1].result.n;
  h.sreg_observer = [&h, last_result](unsigned, unsigned index, uint32_t) {
    if (index == last_result) h.axi.hold_reads(false);
  };
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(50000)) return false;
  h.sreg_observer = nullptr;
  if (!h.finish_kernel()) return false;

  // CODES
  uint32_t code[kPushes + 4];
  for (unsigned k = 0; k < kPushes + 4; ++k)
    if (!h.read32(kVmBase + kResults + 4 * k, code[k])) return false;
  const char* names[kPushes] = {"first", "second", "third", "fourth", "overlap", "context area", "misaligned",
                                "overlap to AXI", "ROW_LEN of 65600", "ROWS of 65537", "AXI_PITCH of 65600",
                                "VM_PITCH of 65600", "past the end over a context area", "zero ROW_LEN to a full channel",
                                "context area to a full channel", "channel 1 first", "channel 1 misaligned",
                                "channel 1 after its refused push"};
  const uint32_t expected[kPushes] = {0, 0, 0xFF, 1, 2, 2, 3, 2, 3, 3, 3, 3, 3, 3, 1, 0, 3, 0};   // 0xFF: 0 or 1
  for (unsigned k = 0; k < kPushes; ++k) {
    bool ok = expected[k] == 0xFF ? code[k] <= 1 : code[k] == expected[k];
    if (!ok) return h.fail(std::string("dma.go ") + names[k] + " push returned " + std::to_string(code[k]));
  }
  for (unsigned channel = 0; channel < 4; ++channel)
    if (code[kPushes + channel] != 0) return h.fail("dma.wait on channel " + std::to_string(channel) + " returned " + std::to_string(code[kPushes + channel]));

  // NOTHING MOVED FOR A REFUSED PUSH
  for (unsigned k = 0; k < kPushes; ++k) {
    if (code[k] == 0) continue;
    uint32_t vm = pushes[k].descriptor.vm_addr;
    if (vm < kWindows || vm >= kWindows + 0x500) continue;
    for (uint32_t offset = 0; offset < 64; offset += 4) {
      uint32_t address = (vm + offset) & ~3u;
      bool owned_by_first = address < kWindows + 0x40;
      if (owned_by_first) continue;
      uint32_t seen = 0;
      if (!h.read32(kVmBase + address, seen)) return false;
      if (seen != fill[(address - kWindows) / 4]) {
        return h.fail(std::string("refused ") + names[k] + " push changed vector memory at " + std::to_string(address));
      }
    }
  }
  for (uint32_t address : h.axi_image.written())
    if (address >= kAxiRefusedTarget && address < kAxiRefusedTarget + 64) return h.fail("refused push wrote AXI memory");

  return h.compare_vm(kWindows, 0x500) && h.compare_axi();
}

RegisterTest register_dma_refusals("dma_refusals", dma_refusals);

}  // namespace

}  // namespace tb
