#include <string>
#include <utility>
#include <vector>

#include "preempt.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

// PROGRAMS
// Kernel S (slot 0 at word 0) sets every configuration group, leaves the
// INT16 accumulators, the ALU carry and both JACC banks holding values, runs
// a delay loop, then dumps its own state. Kernel C dumps the state it starts
// with and is placed in bank 0 at word 0x800 and in bank 1 at word 0x1000.
constexpr uint32_t kEntryC0 = 0x800;
constexpr uint32_t kEntryC1 = 0x1000;
constexpr uint32_t kDelayPasses = 3000;

constexpr uint32_t kVectors = 0x20000;       // two fp16 vectors
constexpr uint32_t kRowPtr = 0x21000;
constexpr uint32_t kColumns = 0x21100;
constexpr uint32_t kValues = 0x21200;
constexpr uint32_t kX = 0x21400;
constexpr uint32_t kStreams = 0x22000;
constexpr uint32_t kDumpS = 0x24000;
constexpr uint32_t kDumpC0 = 0x24400;
constexpr uint32_t kDumpC1 = 0x24800;
constexpr uint32_t kDumpVectors = 0x200;     // offset of the vector part of a dump
constexpr uint32_t kDumpBytes = 0x200 + 7 * 64;

using Field = std::pair<unsigned, unsigned>;

// Every readable field. The walk status is left out of S's dump, because
// whether S's part-popped walk has ended depends on timing.
std::vector<Field> dump_fields(bool walk_status) {
  std::vector<Field> fields = {{0, 0}, {0, 1}};
  for (unsigned group = 1; group <= 4; ++group)
    for (unsigned field = 0; field <= 11; ++field) fields.push_back({group, field});
  for (unsigned field = 0; field <= 6; ++field) fields.push_back({5, field});
  fields.push_back({6, 0});
  for (unsigned field = 0; field <= 9; ++field)
    if (field != 6 || walk_status) fields.push_back({7, field});
  fields.push_back({8, 0});
  fields.push_back({8, 1});
  return fields;
}

// Configuration fields first, then accumulators, carry and JACC as vectors:
// acc0 low and high, acc1 low and high, the carry joined into zeros, a
// jacc.rd before and one after a jacc.swap.
void emit_dump(Program& p, uint32_t dump, bool walk_status) {
  p.bundle().s0(lui(r21, dump)).alu(vbcast(v29, r0)).end();
  std::vector<Field> fields = dump_fields(walk_status);
  for (size_t k = 0; k < fields.size(); ++k) {
    p.s0(rdcfg(r10, fields[k].first, fields[k].second)).end();
    p.ls(sw(r10, r21, static_cast<int32_t>(4 * k))).end();
  }
  p.fma(accrd32(v24, 0, 0, 0)).end();
  p.fma(accrd32(v25, 0, 1, 0)).end();
  p.fma(accrd32(v26, 1, 0, 0)).end();
  p.fma(accrd32(v27, 1, 1, 0)).alu(vsegsum(v28, v29, p0, 2)).end();
  p.alu(jacc_rd(v30, 0)).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_rd(v31, 0)).end();
  pad(p, 15);
  const uint8_t stored[7] = {24, 25, 26, 27, 28, 30, 31};
  for (unsigned k = 0; k < 7; ++k) {
    p.ls(vst_ext(V{stored[k]}, r21, static_cast<int32_t>(kDumpVectors + 64 * k))).end();
  }
  p.s0(rdcfg(r11, 8, 1)).end();
  p.s0(rdcfg(r12, 0, 1)).end();
  p.ls(sw(r11, r21, static_cast<int32_t>(kDumpBytes - 8))).end();
  p.ls(sw(r12, r21, static_cast<int32_t>(kDumpBytes - 4))).end();
}

struct KernelS {
  std::vector<uint32_t> words;
  uint32_t delay_pc = 0;
};

KernelS build_setter(Label& delay_last) {
  KernelS kernel;
  Program p;
  p.bundle().s0(lui(r1, kVectors)).s1(lui(r2, kX)).end();
  p.ls(vld_ext(v1, r1, 0)).end();
  p.ls(vld_ext(v2, r1, 64)).end();
  p.alu(pfroms(p2, r0)).end();
  pad(p, 4);

  // FP control, JACC shape and status
  p.s0(cfgi(0, 0, 3)).end();
  p.s0(cfgi(8, 0, 2)).end();
  p.s0(cfgi(8, 1, 2)).end();

  // INT16 accumulators, JACC banks and the ALU carry
  p.fma(imul(0, v1, v2)).alu(jacc_row(v1)).end();
  p.fma(imac(1, v2, v2)).alu(jacc_row(v2)).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_row(v2)).end();
  p.alu(jacc_row(v1)).end();
  p.alu(vsegsum(v3, v1, p2, 2)).end();
  pad(p, 15);

  // streams: affine in three dimensions, circular, affine with a negative
  // stride, circular with a step past B
  const uint32_t affine[11] = {0, kStreams, 4, 64, 2, 256, 2, 512, 0, 0, 0};
  const uint32_t circular[11] = {1, kStreams + 0x800, 0, 0, 0, 0, 0, 0, 100, 7, 5};
  const uint32_t backward[11] = {0, kStreams + 0xF00, 3, static_cast<uint32_t>(-64), 0, 0, 0, 0, 0, 0, 0};
  const uint32_t stepping[11] = {1, kStreams + 0xA00, 0, 0, 0, 0, 0, 0, 64, 70, 3};
  const uint32_t* streams[4] = {affine, circular, backward, stepping};
  for (unsigned s = 0; s < 4; ++s)
    for (unsigned field = 1; field <= 11; ++field) {
      unsigned f = field % 11;
      p.s0(cfgi(1 + s, f, streams[s][f])).end();
    }
  p.ls(vld_s(v4, 0)).end();

  // DMA staging
  const uint32_t staging[7] = {0x80004000u, 0x6000, 128, 2, 256, 512, 0};
  for (unsigned field = 0; field < 7; ++field) p.s0(cfgi(5, field, staging[field])).end();

  // a walk left part-popped
  p.s0(cfgi(7, 1, kRowPtr)).end();
  p.s0(cfgi(7, 2, kColumns)).end();
  p.s0(cfgi(7, 3, kValues)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, 2)).end();
  p.s0(cfgi(7, 0, 1)).end();
  p.ls(vgather_csr(v6, r2)).alu(csr_val(v7, p3)).end();
  p.s0(csr_pop(r5)).end();
  p.s0(cfgi(0, 1, 5)).end();

  // delay loop, where S is stopped
  p.s0(loopi(0, kDelayPasses, delay_last)).end();
  kernel.delay_pc = p.s0(nop()).end();
  p.bind(delay_last);
  p.s1(nop()).end();

  emit_dump(p, kDumpS, false);
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
  return kernel;
}

std::vector<uint32_t> build_checker(uint32_t entry, uint32_t dump) {
  Program p;
  p.set_origin(entry);
  emit_dump(p, dump, true);
  p.s0(done()).end();
  p.finish();
  return p.words();
}

Image make_image(Harness& h) {
  Image image;
  for (uint32_t a = 0; a < 128; a += 2) image.put16(kVectors + a, static_cast<uint16_t>(0x3C00 + (h.rng() & 0x3FF)));
  image.touch(kVectors, kVectors + 128);
  const uint32_t pointer[3] = {0, 40, 70};
  for (uint32_t r = 0; r < 3; ++r) image.put32(kRowPtr + 4 * r, pointer[r]);
  image.touch(kRowPtr, kRowPtr + 12);
  for (uint32_t k = 0; k < 70; ++k) {
    image.put16(kColumns + 2 * k, static_cast<uint16_t>(h.rng() % 64));
    image.put16(kValues + 2 * k, static_cast<uint16_t>(0x3800 + (h.rng() & 0x3FF)));
  }
  image.touch(kColumns, kColumns + 140);
  image.touch(kValues, kValues + 140);
  for (uint32_t c = 0; c < 64; ++c) image.put16(kX + 2 * c, static_cast<uint16_t>(0x4000 + (h.rng() & 0x3FF)));
  image.touch(kX, kX + 128);
  for (uint32_t a = 0; a < 0x1000; a += 2) image.put16(kStreams + a, static_cast<uint16_t>(h.rng()));
  image.touch(kStreams, kStreams + 0x1000);
  for (uint32_t dump : {kDumpS, kDumpC0, kDumpC1})
    for (uint32_t a = 0; a < kDumpBytes; a += 2) image.put16(dump + a, 0xBEEF);
  image.touch(kDumpS, kDumpC1 + kDumpBytes);
  return image;
}

// A fresh kernel's dump as the specification gives it, without the model:
// every field at its reset value (B of each stream 1, the slot in group 6),
// the walk never started, zero accumulators, an empty carry and cleared
// JACC. Its first jacc.rd finds no block able to close, so the JACC status
// ends with the no-block bit.
bool check_fresh_dump(Harness& h, uint32_t dump, unsigned slot, const std::string& what) {
  std::vector<Field> fields = dump_fields(true);
  for (size_t k = 0; k < fields.size(); ++k) {
    uint32_t expected = 0;
    if (fields[k].first >= 1 && fields[k].first <= 4 && fields[k].second == 8) expected = 1;
    if (fields[k].first == 6) expected = slot;
    uint32_t seen = 0;
    if (!h.read32(kVmBase + dump + 4 * static_cast<uint32_t>(k), seen)) return false;
    if (seen != expected) {
      return h.fail(what + ": group " + std::to_string(fields[k].first) + " field " + std::to_string(fields[k].second) +
                    " reads " + std::to_string(seen) + ", reset value " + std::to_string(expected));
    }
  }
  const char* names[7] = {"acc0 low", "acc0 high", "acc1 low", "acc1 high", "carry", "JACC readout", "JACC open bank"};
  for (uint32_t k = 0; k < 7; ++k) {
    for (uint32_t word = 0; word < 16; ++word) {
      uint32_t seen = 0;
      if (!h.read32(kVmBase + dump + kDumpVectors + 64 * k + 4 * word, seen)) return false;
      if (seen != 0) return h.fail(what + ": " + names[k] + " word " + std::to_string(word) + " reads " + std::to_string(seen));
    }
  }
  uint32_t jacc_status = 0, fp_status = 0;
  if (!h.read32(kVmBase + dump + kDumpBytes - 8, jacc_status) || !h.read32(kVmBase + dump + kDumpBytes - 4, fp_status)) {
    return false;
  }
  if (jacc_status != 1) return h.fail(what + ": JACC status " + std::to_string(jacc_status) + " after a readout with no block");
  if (fp_status != 0) return h.fail(what + ": FP status " + std::to_string(fp_status));
  return true;
}

struct Setup {
  KernelS setter;
  Label delay_last;
};

bool prepare(Harness& h, Setup& setup) {
  h.set_base_core(false);
  if (!load_image(h, make_image(h))) return false;
  setup.setter = build_setter(setup.delay_last);
  if (setup.setter.words.size() > kEntryC0) return h.fail("kernel S runs into kernel C (test bug)");
  if (!h.load_program(0, 0, setup.setter.words) || !h.load_program(0, kEntryC0, build_checker(kEntryC0, kDumpC0)) ||
      !h.load_program(1, kEntryC1, build_checker(kEntryC1, kDumpC1))) {
    return false;
  }
  if (!h.write32(kRegEntry1, kEntryC1)) return false;
  h.model().set_entry(1, kEntryC1);
  if (!check_program(h, 20000) || !check_program(h, 2000, 0, kEntryC0) || !check_program(h, 2000, 1, kEntryC1)) return false;
  return h.write32(kRegIrqStatus, 0x1FF);
}

bool compare_dumps(Harness& h) {
  for (uint32_t dump : {kDumpS, kDumpC0, kDumpC1})
    if (!h.compare_vm(dump, kDumpBytes)) return false;
  return true;
}

// Starts slot 0 at an entry, with START bit 1 as given.
bool start_slot0(Harness& h, uint32_t entry, bool fresh) {
  if (!h.write32(kRegEntry0, entry)) return false;
  h.model().set_entry(0, entry);
  if (!h.model().start_kernel(0, fresh)) return h.fail("model refused the start");
  return h.write32(kRegStart, fresh ? 2 : 0);
}

// Kernel S runs into its delay loop, is preempted there and kernel C runs
// fresh in slot 1 to done.
bool preempt_setter(Harness& h, Setup& setup, KernelSwitch& kernel_switch) {
  kernel_switch.observer = [&](uint32_t pc) {
    if (pc == setup.setter.delay_pc && kernel_switch.running() == 0 && kernel_switch.stops().empty()) {
      kernel_switch.request();
    }
  };
  if (!h.start_kernel(0, 0)) return false;
  if (!h.run_until([&] { return kernel_switch.pending() || !kernel_switch.stops().empty(); }, 20000,
                   "kernel S in its delay loop")) {
    return false;
  }
  if (!kernel_switch.wait(20000)) return false;
  kernel_switch.observer = nullptr;
  if (!wait_done(h, 0, 20000, "kernel C in slot 1")) return false;
  if (!check_fresh_dump(h, kDumpC1, 1, "slot 1 started by the switch")) return false;
  return expect_images(h, 1, "after kernel S was preempted") && take_switch_irq(h, "after the switch");
}

// NEXT: S ends and the queued slot 1 starts fresh. NEXT is written while S
// is halted, so that no bundle issues while the write is in flight.
bool fresh_start_next(Harness& h) {
  Setup setup;
  if (!prepare(h, setup) || !h.start_kernel(0, 0)) return false;
  uint32_t status = 0;
  if (!h.write32(kRegDbgCtrl, kDbgHalt) || !wait_status(h, kStatusHalted, kStatusHalted, 4000, status)) return false;
  if (!h.write_next(1, true) || !h.write32(kRegIrqStatus, kIrqHalted) || !h.write32(kRegDbgCtrl, kDbgResume)) return false;
  if (!wait_done(h, 1, 40000, "kernel C after NEXT")) return false;
  if (!finish_lockstep(h) || !compare_dumps(h)) return false;
  return check_fresh_dump(h, kDumpC1, 1, "slot 1 started by NEXT");
}

// START of the same slot after S ended.
bool fresh_start_same_slot(Harness& h) {
  Setup setup;
  if (!prepare(h, setup) || !h.start_kernel(0, 0)) return false;
  if (!wait_done(h, 0, 40000, "kernel S")) return false;
  if (!start_slot0(h, kEntryC0, false)) return false;
  if (!wait_done(h, 1, 20000, "kernel C in slot 0")) return false;
  if (!finish_lockstep(h) || !compare_dumps(h)) return false;
  return check_fresh_dump(h, kDumpC0, 0, "slot 0 started again");
}

// START bit 1 over the valid image that the preemption left.
bool fresh_start_preempted(Harness& h) {
  Setup setup;
  if (!prepare(h, setup)) return false;
  KernelSwitch kernel_switch(h, kEntryC1);
  if (!preempt_setter(h, setup, kernel_switch)) return false;
  if (!start_slot0(h, kEntryC0, true)) return false;
  if (!wait_done(h, 1, 20000, "kernel C in slot 0")) return false;
  if (!expect_images(h, 0, "after a fresh START over the image")) return false;
  if (!finish_lockstep(h) || !compare_dumps(h)) return false;
  return check_fresh_dump(h, kDumpC0, 0, "slot 0 started fresh over its image");
}

// START bit 1 clear with a valid image resumes S inside its delay loop, and
// S's dump shows the state it set.
bool resume_start(Harness& h) {
  Setup setup;
  if (!prepare(h, setup)) return false;
  KernelSwitch kernel_switch(h, kEntryC1);
  if (!preempt_setter(h, setup, kernel_switch)) return false;
  if (!start_slot0(h, 0, false)) return false;
  if (!wait_done(h, 1, 40000, "kernel S after the resume")) return false;
  if (!expect_images(h, 0, "after the resume")) return false;
  if (!finish_lockstep(h) || !compare_dumps(h)) return false;
  uint32_t rounding = 0;
  if (!h.read32(kVmBase + kDumpS, rounding)) return false;
  if (rounding != 3) return h.fail("resumed kernel S reads rounding mode " + std::to_string(rounding) + ", it set 3");
  return true;
}

RegisterTest register_fresh_start_next("fresh_start_next", fresh_start_next);
RegisterTest register_fresh_start_same_slot("fresh_start_same_slot", fresh_start_same_slot);
RegisterTest register_fresh_start_preempted("fresh_start_preempted", fresh_start_preempted);
RegisterTest register_resume_start("resume_start", resume_start);

}  // namespace

}  // namespace tb
