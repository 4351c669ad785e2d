#include <cstdio>

#include "preempt_common.h"

namespace tb {

namespace {

constexpr uint32_t kFirst = 0x20000;
constexpr uint32_t kSecond = 0x21000;

// PREEMPT is refused while the core is idle and while a kernel is halted,
// with no switch, and taken once the kernel runs again.
bool preempt_refused(Harness& h) {
  if (!dma_fill_vm(h, kFirst, kBackgroundBytes) || !dma_fill_vm(h, kSecond, kBackgroundBytes)) return false;
  if (!load_slot(h, {0, 0, background_kernel(kFirst, 6, 30), {}, {}})) return false;
  if (!load_slot(h, {1, 0, background_kernel(kSecond, 4, 30), {}, {}})) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.preempt_refused()) return false;

  // HALTED
  if (!h.start_slot(0, false)) return false;
  h.run(200);
  if (!h.write32(kRegDbgCtrl, kDbgHalt)) return false;
  uint32_t status = 0;
  if (!wait_status(h, kStatusHalted, kStatusHalted, 2000, status)) return false;
  if (!h.preempt_refused()) return false;
  uint32_t context = 0;
  if (!h.read32(kRegCtxStatus, context)) return false;
  if (context != 0) return h.fail("CTX_STATUS " + hex_text(context) + " after a refused PREEMPT");
  if (!h.write32(kRegDbgCtrl, kDbgResume)) return false;
  if (!wait_status(h, kStatusHalted | kStatusRunning, kStatusRunning, 2000, status)) return false;

  // RUNNING AGAIN
  h.run(100);
  if (!h.preempt()) return false;
  if (!h.run_until([&] { return h.done_events == 1; }, 50000, "the second kernel's done")) return false;
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the second kernel's last writes")) return false;
  if (!h.start_slot(0, false)) return false;
  if (!h.run_until([&] { return h.done_events == 2; }, 50000, "the first kernel's done")) return false;
  if (!h.finish_kernels(2)) return false;
  if (!h.compare_vm(kFirst, kBackgroundBytes) || !h.compare_vm(kSecond, kBackgroundBytes)) return false;
  std::printf("preempt_refused: refused while idle and while halted, taken after the resume\n");
  return true;
}

RegisterTest register_preempt_refused("preempt_refused", preempt_refused);

}  // namespace

}  // namespace tb
