#include <cstdio>
#include <memory>
#include <vector>

#include "preempt_common.h"

namespace tb {

namespace {

constexpr uint32_t kFirst = 0x20000;
constexpr uint32_t kSecond = 0x21000;
constexpr uint32_t kRegDbgCtrlAddress = 0x040;
constexpr uint32_t kRegRefusedAddr = 0x030;
constexpr uint32_t kErrBank = 1u << 0;
constexpr uint32_t kIrqRefused = 1u << 3;
constexpr uint32_t kSpareWord = 0x1800;   // far past both programs

uint32_t bank_address(unsigned slot, uint32_t word) { return (slot ? kBank1Base : kBank0Base) + 4 * word; }

// One switch with a halt request written behind the PREEMPT, after a few
// harmless register writes that move the halt to a later phase. Both banks
// are written behind the halt. The incoming kernel must halt before its
// first bundle, at its entry or resumed PC, with the switch complete.
bool halted_switch(Harness& h, unsigned fillers, const char* what) {
  const unsigned from = h.active_slot();
  const unsigned to = from ^ 1;
  const uint64_t switches = h.switch_events;
  const uint32_t outgoing_value = static_cast<uint32_t>(h.rng());
  const uint32_t incoming_value = static_cast<uint32_t>(h.rng());
  const std::string where = std::string(what) + ": ";

  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegErrStatus, 0xFFF)) return false;
  auto preempt = h.host.write(kRegPreempt, 1);
  for (unsigned k = 0; k < fillers; ++k) h.host.write(kRegIrqEnable, kIrqDone | kIrqFault);
  auto halt = h.host.write(kRegDbgCtrlAddress, kDbgHalt);
  auto outgoing = h.host.write(bank_address(from, kSpareWord), outgoing_value);
  auto incoming = h.host.write(bank_address(to, kSpareWord), incoming_value);
  if (!h.run_until([&] { return incoming->complete; }, 5000, where + "PREEMPT, halt and bank writes")) return false;

  if (preempt->resp != kRespOkay) return h.fail(where + "PREEMPT refused");
  if (halt->resp != kRespOkay) return h.fail(where + "halt request refused");
  if (outgoing->resp != kRespOkay) return h.fail(where + "write to the outgoing bank " + std::to_string(from) + " refused");
  if (incoming->resp != kRespSlverr) return h.fail(where + "write to the incoming bank " + std::to_string(to) + " accepted");
  if (h.switch_events != switches + 1) return h.fail(where + "no stop reported before the halt request was answered");

  uint32_t status = 0;
  if (!wait_status(h, kStatusHalted, kStatusHalted, 2000, status)) return false;
  h.run(40);
  if (h.issues != h.last_switch_issues) {
    return h.fail(where + std::to_string(h.issues - h.last_switch_issues) + " bundles issued before the halt");
  }

  // STATE SEEN BY THE DEBUGGER
  uint32_t context = 0, irq = 0, error = 0, refused = 0;
  if (!h.read32(kRegStatus, status) || !h.read32(kRegCtxStatus, context) || !h.read32(kRegIrqStatus, irq) ||
      !h.read32(kRegErrStatus, error) || !h.read32(kRegRefusedAddr, refused)) {
    return false;
  }
  const uint32_t expected_status = kStatusRunning | kStatusHalted | (to << 2) | (h.model().pc() << 16);
  if (status != expected_status) {
    return h.fail(where + "STATUS " + hex_text(status) + ", expected " + hex_text(expected_status));
  }
  const uint32_t expected_context = from ? kCtxImage1 : kCtxImage0;
  if (context != expected_context) {
    return h.fail(where + "CTX_STATUS " + hex_text(context) + ", expected " + hex_text(expected_context));
  }
  if ((irq & (kIrqHalted | kIrqSwitch)) != kIrqHalted) {
    return h.fail(where + "IRQ_STATUS " + hex_text(irq) + ", expected halted set and switch done clear");
  }
  if (!(irq & kIrqRefused) || (error & 0xFF) != kErrBank || refused != bank_address(to, kSpareWord)) {
    return h.fail(where + "after the refused bank write IRQ_STATUS " + hex_text(irq) + ", ERR_STATUS " +
                  hex_text(error) + ", REFUSED_ADDR " + hex_text(refused));
  }

  // BANKS WHILE HALTED
  uint32_t word = 0;
  if (!h.read32(bank_address(from, kSpareWord), word)) return false;
  if (word != outgoing_value) return h.fail(where + "outgoing bank word " + hex_text(word) + ", expected " + hex_text(outgoing_value));
  if (!h.read32(bank_address(to, kSpareWord), word, kRespSlverr)) return false;
  if (!h.write32(kRegErrStatus, 0xFFF) || !h.write32(kRegIrqStatus, 0x1FF)) return false;
  return true;
}

// A fresh kernel halted at its entry takes a single step, and a resumed
// kernel halted at its resume point shows its registers and is released.
bool switch_halt_bank(Harness& h) {
  if (!dma_fill_vm(h, kFirst, kBackgroundBytes) || !dma_fill_vm(h, kSecond, kBackgroundBytes)) return false;
  const std::vector<uint32_t> programs[2] = {background_kernel(kFirst, 20, 30), background_kernel(kSecond, 12, 30)};
  for (unsigned slot = 0; slot < 2; ++slot) {
    if (!load_slot(h, {slot, 0, programs[slot], {}, {}})) return false;
    if (!check_program(h, 40000, slot, 0)) return false;
  }
  pds::Model alone[2] = {h.model(), h.model()};
  for (unsigned slot = 0; slot < 2; ++slot)
    if (!uninterrupted_run(h, alone[slot], slot, 40000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_slot(0, false)) return false;
  h.run(300 + h.rng() % 200);

  // SLOT 0 TO A FRESH SLOT 1, STEP AND RESUME
  if (!halted_switch(h, 0, "first switch")) return false;
  if (h.model().pc() != 0) return h.fail("fresh slot 1 halted at pc " + hex_text(h.model().pc()) + ", not its entry");
  uint64_t before = h.issues;
  if (!h.write32(kRegDbgCtrlAddress, kDbgStep)) return false;
  uint32_t status = 0, irq = 0;
  if (!h.run_until([&] { return h.issues > before; }, 500, "the step after the halted switch")) return false;
  if (!wait_status(h, kStatusHalted, kStatusHalted, 500, status)) return false;
  if (h.issues != before + 1) return h.fail(std::to_string(h.issues - before) + " bundles issued by one step");
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (!(irq & kIrqSwitch)) return h.fail("IRQ_STATUS " + hex_text(irq) + " after the first bundle of slot 1, switch done clear");
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegDbgCtrlAddress, kDbgResume)) return false;
  h.run(300 + h.rng() % 200);
  if (h.done_events) return h.fail("slot 1 ended before the second switch");

  // SLOT 1 BACK TO SLOT 0, WHICH RESUMES HALTED
  unsigned fillers = 2 + static_cast<unsigned>(h.rng() % 10);
  if (!halted_switch(h, fillers, "second switch")) return false;
  if (!compare_debug_window(h, {1, 2, 3, 4}, {}, {1, 2, 3, 4, 5}, "resumed slot 0 halted before its first bundle")) return false;
  before = h.issues;
  if (!h.write32(kRegDbgCtrlAddress, kDbgResume)) return false;
  if (!h.run_until([&] { return h.issues > before; }, 500, "the first bundle of slot 0 after the release")) return false;
  h.run(20);
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (!(irq & kIrqSwitch)) return h.fail("IRQ_STATUS " + hex_text(irq) + " after the first bundle of slot 0, switch done clear");

  // BOTH KERNELS TO THEIR END
  if (!h.run_until([&] { return h.done_events == 1; }, 100000, "slot 0's done")) return false;
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "slot 0's last writes")) return false;
  if (!h.start_slot(1, false)) return false;
  if (!h.run_until([&] { return h.done_events == 2; }, 100000, "slot 1's done")) return false;
  if (!h.finish_kernels(2)) return false;
  if (!compare_with(h, alone[0], kFirst, kBackgroundBytes, "slot 0 kernel")) return false;
  if (!compare_with(h, alone[1], kSecond, kBackgroundBytes, "slot 1 kernel")) return false;
  std::printf("switch_halt_bank: both switches halted before the first bundle, outgoing bank written, incoming refused\n");
  return true;
}

RegisterTest register_switch_halt_bank("switch_halt_bank", switch_halt_bank);

}  // namespace

}  // namespace tb
