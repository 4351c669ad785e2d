#include <cstdio>

#include "directed.h"
#include "preempt_common.h"

namespace tb {

namespace {

constexpr unsigned kBundles = 500;

void slow_axi(Harness& h) {
  AxiMemoryConfig config;
  config.ar_ready_percent = 50;
  config.aw_ready_percent = 50;
  config.w_ready_percent = 60;
  config.r_valid_percent = 60;
  config.b_valid_percent = 60;
  h.axi.configure(config);
}

bool run_generated(Harness& h, const pds::gen::Image& image) {
  if (!load_generated_data(h, image)) return false;
  if (!h.load_program(0, 0, image.words)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegErrStatus, 0xFFF)) return false;
  if (!h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  return h.wait_irq(20ull * kBundles + 20000);
}

// RANDOM ILLEGAL BUNDLES
// A generated program that ends on an illegal bundle built for the cause
// 1 + (seed - 1) mod 9. The model decodes it and predicts the halt, the
// cause and the PC, which the lock-step engine compares with the fault the
// core reports. The host then sees the same cause, PC and status bits.
bool random_illegal(Harness& h) {
  pds::gen::Options options;
  options.bundles = kBundles;
  options.illegal = true;
  options.illegal_cause = 1 + static_cast<unsigned>((h.options().seed - 1) % 9);
  pds::gen::Image image = pds::gen::generate(h.options().seed * 31 + 5, options);
  slow_axi(h);
  if (!run_generated(h, image)) return false;

  // model prediction
  pds::Model& model = h.model();
  if (!model.stopped() || model.fault() == pds::Fault::none) {
    return h.fail("the core faulted but the model has not (" + std::to_string(h.fault_events) + " fault events)");
  }
  unsigned cause = static_cast<unsigned>(model.fault());
  uint32_t pc = model.fault_pc();

  uint32_t irq = 0, error = 0, fault_pc = 0, status = 0;
  if (!h.read32(kRegIrqStatus, irq) || !h.read32(kRegErrStatus, error) || !h.read32(kRegFaultPc, fault_pc) ||
      !h.read32(kRegStatus, status)) {
    return false;
  }
  if (!(irq & kIrqFault) || (irq & kIrqDone)) return h.fail("IRQ_STATUS " + hex_text(irq) + " after the illegal bundle");
  if ((error >> 8 & 0xF) != cause) {
    return h.fail("ERR_STATUS cause " + std::to_string(error >> 8 & 0xF) + ", the model's " + std::to_string(cause));
  }
  if ((fault_pc & 0x1FFF) != pc) return h.fail("FAULT_PC " + hex_text(fault_pc & 0x1FFF) + ", the model's " + hex_text(pc));
  if ((status & (kStatusHalted | kStatusFaulted)) != (kStatusHalted | kStatusFaulted) || status_pc(status) != pc) {
    return h.fail("STATUS " + hex_text(status) + " after the fault at " + hex_text(pc));
  }
  if (h.fault_events != 1 || h.done_events != 0) {
    return h.fail(std::to_string(h.fault_events) + " fault and " + std::to_string(h.done_events) + " done events");
  }
  if (!h.lockstep().finish()) return h.fail("lock-step: " + h.lockstep().mismatch());
  if (!h.lockstep().program_errors().empty()) {
    return h.fail("program error (generator bug): " + h.lockstep().program_errors().front().text);
  }

  // ABORT TO IDLE
  uint64_t issues = h.issues;
  if (!h.write32(kRegDbgCtrl, kDbgAbort)) return false;
  if (!wait_status(h, kStatusRunning | kStatusHalted, 0, 200, status)) return false;
  h.run(50);
  if (h.issues != issues) return h.fail("a bundle issued after the abort");
  model.complete_dma();
  std::string words;
  for (uint32_t k = pc; k < pc + 7 && k < image.words.size(); ++k) {
    uint32_t word = image.words[k];
    words += (words.empty() ? "" : " | ") + pds::assembler::disassemble(word);
    if (word >> 30 & 1 && k + 1 < pc + 7) words += " | ext " + hex_text(image.words[++k]);
    if (word >> 31) break;
  }
  std::printf("random_illegal: cause %u at pc 0x%x (built for cause %u), %llu bundles before it: %s\n", cause, pc,
              options.illegal_cause, static_cast<unsigned long long>(h.lockstep().bundles_checked()), words.c_str());
  if (!h.compare_vm(pds::gen::kDataBase, pds::gen::kDataBytes)) return false;
  return h.compare_axi();
}

// STOPPED CHANNEL
// A kernel push meets AXI error responses, so dma.wait returns 1 and every
// later push to that channel is refused with result 4 until the host clears
// the error. The model gives every result code and the data moved.
bool random_dma_stop(Harness& h) {
  pds::gen::Options options;
  options.bundles = kBundles;
  options.dma_stop = true;
  pds::gen::Image image = pds::gen::generate(h.options().seed * 131 + 7, options);
  slow_axi(h);
  h.axi.add_error_range(pds::gen::kAxiErrorBase, pds::gen::kAxiErrorBase + pds::gen::kAxiErrorBytes - 1);
  if (!run_generated(h, image)) return false;

  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq & kIrqFault) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
  if (!(irq & kIrqDmaError)) return h.fail("IRQ_STATUS " + hex_text(irq) + " without the DMA error bit");
  if (!h.finish_kernel()) return false;
  const auto& results = h.lockstep().push_results();
  std::printf("random_dma_stop: dma.go results accepted %u, queue full %u, window taken %u, refused by rule %u, "
              "channel stopped %u\n", results[0], results[1], results[2], results[3], results[4]);
  if (results[4] == 0) return h.fail("no dma.go was refused with result 4");
  if (!h.compare_vm(pds::gen::kDmaVmBase, 0x5000)) return false;
  return h.compare_axi();
}

RegisterTest register_random_illegal("random_illegal", random_illegal);
RegisterTest register_random_dma_stop("random_dma_stop", random_dma_stop);

}  // namespace

}  // namespace tb
