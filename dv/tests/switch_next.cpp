#include <cstdio>

#include "preempt_common.h"

namespace tb {

namespace {

constexpr uint32_t kFirst = 0x20000;
constexpr uint32_t kSecond = 0x21000;

// A switch to the slot queued in NEXT clears NEXT, so when that kernel ends
// the core goes idle instead of starting the preempted one. The reference
// model keeps NEXT across a switch, so this test runs without the lock-step
// engine and reads NEXT, STATUS and CTX_STATUS instead.
bool switch_next(Harness& h) {
  h.lockstep_enabled = false;
  if (!dma_fill_vm(h, kFirst, kBackgroundBytes) || !dma_fill_vm(h, kSecond, kBackgroundBytes)) return false;
  if (!load_slot(h, {0, 0, background_kernel(kFirst, 20, 30), {}, {}})) return false;
  if (!load_slot(h, {1, 0, background_kernel(kSecond, 2, 30), {}, {}})) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_slot(0, false)) return false;
  h.run(300);
  if (!h.write32(kRegNext, 1 | 2)) return false;
  uint32_t next = 0;
  if (!h.read32(kRegNext, next)) return false;
  if ((next & 3) != 3) return h.fail("NEXT " + hex_text(next) + " after queuing slot 1");
  if (!h.preempt()) return false;
  if (!h.read32(kRegNext, next)) return false;
  if (next & 2) return h.fail("NEXT " + hex_text(next) + " after the switch to the queued slot, bit 1 still set");

  // The second kernel ends, and the core must go idle with slot 0's image kept.
  if (!h.run_until([&] { return h.done_events == 1; }, 50000, "the second kernel's done")) return false;
  uint64_t issues_at_done = h.issues;
  h.run(200);
  uint32_t status = 0, context = 0;
  if (!h.read32(kRegStatus, status) || !h.read32(kRegCtxStatus, context)) return false;
  if (status & (kStatusRunning | kStatusHalted)) return h.fail("STATUS " + hex_text(status) + " after the second kernel's done, expected idle");
  if (context != kCtxImage0) return h.fail("CTX_STATUS " + hex_text(context) + " with slot 0 preempted, expected 0x1");
  if (h.issues != issues_at_done) return h.fail("bundles issued after the second kernel's done");
  std::printf("switch_next: NEXT cleared by the switch to the queued slot, core idle after its done\n");
  return true;
}

RegisterTest register_switch_next("switch_next", switch_next);

}  // namespace

}  // namespace tb
