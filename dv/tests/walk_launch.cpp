#include <cstdio>
#include <string>
#include <vector>

#include "preempt.h"
#include "preempt_common.h"
#include "schedule.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

// MEMORY
constexpr uint32_t kRowPtr = 0x21000;
constexpr uint32_t kColumns = 0x21100;       // named by the walk, never read in JACC mode
constexpr uint32_t kRows = 0x22000;          // 20-byte JACC rows
constexpr uint32_t kDump = 0x26000;          // kernel C's readouts and JACC status
constexpr uint32_t kWalkOut = 0x28000;       // kernel A, 256 bytes a CSR row
constexpr uint32_t kResults = 0x2A000;
constexpr uint32_t kBlocks = 30;
constexpr uint32_t kShortEnd = 2;            // two blocks fill no more than the readout register and one bank
constexpr uint32_t kDumpWords = 34;
constexpr uint32_t kEntryC = 0x1000;
constexpr unsigned kParts = 4;
constexpr unsigned kOutShift = 8;
constexpr unsigned kReadoutPeriod = 8;       // bundles a block, slower than the walk's rows
constexpr size_t kImageWords = 64;           // read back of each saved image
constexpr uint64_t kResponseLimit = 3000;

// Most blocks have 1 to 8 rows, about one in four 4 to 15.
std::vector<uint32_t> block_lengths(Harness& h) {
  std::vector<uint32_t> lengths;
  for (uint32_t b = 0; b < kBlocks; ++b) {
    lengths.push_back(h.rng() % 4 == 0 ? 4 + static_cast<uint32_t>(h.rng() % 12) : 1 + static_cast<uint32_t>(h.rng() % 8));
  }
  return lengths;
}

Image make_image(Harness& h, const std::vector<uint32_t>& lengths) {
  Image image;
  std::vector<uint32_t> pointer = {0};
  for (uint32_t length : lengths) pointer.push_back(pointer.back() + length);
  for (size_t r = 0; r < pointer.size(); ++r) image.put32(kRowPtr + 4 * static_cast<uint32_t>(r), pointer[r]);
  image.touch(kRowPtr, kRowPtr + 4 * static_cast<uint32_t>(pointer.size()));
  for (uint32_t a = 0; a < 64; a += 2) image.put16(kColumns + a, 0);
  image.touch(kColumns, kColumns + 64);
  for (uint32_t a = 0; a < 20 * pointer.back(); a += 4) image.put32(kRows + a, finite_half_pair(h));
  image.touch(kRows, kRows + 20 * pointer.back());
  for (uint32_t a = 0; a < 4 * kDumpWords; a += 2) image.put16(kDump + a, 0xBEEF);
  image.touch(kDump, kDump + 4 * kDumpWords);
  uint32_t out_bytes = kBlocks << kOutShift;
  for (uint32_t a = 0; a < out_bytes; a += 2) image.put16(kWalkOut + a, 0xBEEF);
  image.touch(kWalkOut, kWalkOut + out_bytes);
  image.touch(kResults, kResults + 0x40);
  return image;
}

// PROGRAMS
uint32_t start_walk(Program& p, uint32_t end) {
  p.bundle().s0(cfgi(7, 1, kRowPtr)).end();
  p.s0(cfgi(7, 2, kColumns)).end();
  p.s0(cfgi(7, 3, kRows)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, end)).end();
  return p.s0(cfgi(7, 0, 2)).end();
}

struct WalkKernel {
  std::vector<uint32_t> words;
  uint32_t walk_pc = 0;
  uint32_t spin_pc = 0;
};

// Kernel W starts the walk and issues no jacc.rd. With spin_passes clear it
// ends after the nops, else after a two-bundle loop of that many passes.
WalkKernel build_walk_kernel(uint32_t end, unsigned nops, uint32_t spin_passes) {
  WalkKernel kernel;
  Program p;
  kernel.walk_pc = start_walk(p, end);
  for (unsigned k = 0; k < nops; ++k) p.s0(nop()).end();
  if (spin_passes) {
    Label& last = p.label();
    p.s0(loopi(0, spin_passes, last)).end();
    kernel.spin_pc = p.s0(nop()).end();
    p.bind(last);
    p.s1(nop()).end();
  }
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
  return kernel;
}

// Kernel C reads JACC as a fresh start leaves it: a readout with no block,
// then a readout of the empty open bank closed by jacc.swap.
std::vector<uint32_t> build_checker() {
  Program p;
  p.set_origin(kEntryC);
  p.bundle().s0(lui(r21, kDump)).end();
  p.s0(rdcfg(r10, 8, 1)).end();
  p.alu(jacc_rd(v30, 0)).end();
  p.alu(jacc_swap()).end();
  p.alu(jacc_rd(v31, 0)).end();
  pad(p, 15);
  p.ls(vst_ext(v30, r21, 0)).end();
  p.ls(vst_ext(v31, r21, 64)).end();
  p.s0(rdcfg(r11, 8, 1)).end();
  p.ls(sw(r10, r21, 128)).end();
  p.ls(sw(r11, r21, 132)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// Kernel A reads the walk out one block every period bundles: csr.pop, the
// four parts of shape 0 and their stores, placed by row number.
R row_register(uint32_t b) { return R{static_cast<uint8_t>(10 + b % 8)}; }
R address_register(uint32_t b) { return R{static_cast<uint8_t>(20 + b % 8)}; }
V part_register(uint32_t b, unsigned part) { return V{static_cast<uint8_t>(8 + (b * kParts + part) % 8)}; }

WalkKernel build_readout_kernel(Schedule& schedule, unsigned period) {
  WalkKernel kernel;
  Program p;
  kernel.walk_pc = start_walk(p, kBlocks);
  for (uint32_t b = 0; b < kBlocks; ++b) {
    size_t base = period * b;
    schedule.place(base, S0, csr_pop(row_register(b)));
    schedule.place(base + 1, S1, slli(address_register(b), row_register(b), static_cast<int32_t>(kOutShift)));
    for (unsigned part = 0; part < kParts; ++part) {
      schedule.place(base + part, ALU, jacc_rd(part_register(b, part), part));
      schedule.place(base + part + 6, LS,
                     vst_ext(part_register(b, part), address_register(b), static_cast<int32_t>(kWalkOut + 64 * part)));
    }
  }
  schedule.emit(p, 8 * period);

  // positions and status after the end
  p.s0(lui(r1, kResults)).end();
  p.s0(csr_pop(r2)).end();
  p.s0(rdcfg(r3, 7, 6)).end();
  p.s0(rdcfg(r4, 7, 7)).end();
  p.s0(rdcfg(r5, 7, 8)).end();
  p.s0(rdcfg(r6, 7, 9)).end();
  p.s0(rdcfg(r7, 8, 1)).end();
  for (unsigned k = 0; k < 6; ++k) p.ls(sw(R{static_cast<uint8_t>(2 + k)}, r1, static_cast<int32_t>(4 * k))).end();
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
  return kernel;
}

// SET-UP
struct Setup {
  std::vector<uint32_t> lengths;
  pds::Model checker_run;      // the model's run of kernel C alone, fresh in slot 1
};

bool prepare(Harness& h, Setup& setup) {
  h.set_base_core(false);
  setup.lengths = block_lengths(h);
  if (!load_image(h, make_image(h, setup.lengths))) return false;
  if (!h.load_program(1, kEntryC, build_checker()) || !h.set_entry(1, kEntryC)) return false;
  if (!check_program(h, 2000, 1, kEntryC)) return false;

  setup.checker_run = h.model();
  pds::Model& copy = setup.checker_run;
  copy.set_axi({[](uint32_t) { return uint8_t(0); }, [](uint32_t, uint8_t) {}, [](uint32_t) { return false; },
                [](uint32_t) {}});
  copy.start(1, kEntryC);
  for (unsigned k = 0; k < 2000 && !copy.stopped(); ++k) copy.step();
  if (!copy.stopped() || copy.fault() != pds::Fault::none) return h.fail("model run of kernel C did not reach done (test bug)");
  return h.write32(kRegIrqStatus, 0x1FF);
}

bool load_walk_kernel(Harness& h, const WalkKernel& kernel) {
  return h.load_program(0, 0, kernel.words) && check_program(h, 20000);
}

bool clear_dump(Harness& h) { return h.write_vm(kDump, std::vector<uint32_t>(kDumpWords, 0xBEEFBEEF)); }

// Both readouts of kernel C read zeros, the first one sets the no-block bit
// (bit 0 of the JACC status), and the status was clear at the start. The
// model's run of C alone must agree.
bool check_dump(Harness& h, Setup& setup, const std::string& what) {
  for (uint32_t k = 0; k < kDumpWords; ++k) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + kDump + 4 * k, seen)) return false;
    uint32_t expected = k == 33 ? 1 : 0;
    uint32_t modelled = model_word(setup.checker_run, kDump + 4 * k);
    std::string name = k < 16 ? "readout before jacc.swap word " + std::to_string(k)
                       : k < 32 ? "readout after jacc.swap word " + std::to_string(k - 16)
                       : k == 32 ? "JACC status at the start" : "JACC status after the readouts";
    if (seen != expected) return h.fail(what + ": " + name + " reads " + hex_text(seen) + ", expected " + hex_text(expected));
    if (seen != modelled) return h.fail(what + ": " + name + " reads " + hex_text(seen) + ", the model has " + hex_text(modelled));
  }
  return true;
}

// Kernel C must issue within the response limit, and end.
bool wait_checker(Harness& h, uint64_t dones, const std::string& what) {
  if (!h.run_until([&] { return h.last_issue_pc >= kEntryC || h.failed(); }, kResponseLimit,
                   "kernel C's first bundle " + what)) {
    return false;
  }
  return wait_done(h, dones, 2000, "kernel C's done " + what);
}

// Trial 0 walks two blocks only, so no walk row is left waiting at the
// JACC input and the launch is expected to pass on any design.
uint32_t trial_end(unsigned trial) { return trial == 0 ? kShortEnd : kBlocks; }

uint32_t pick(Harness& h, uint32_t low, uint32_t high) { return low + static_cast<uint32_t>(h.rng() % (high - low + 1)); }

bool clear_irq(Harness& h) { return h.write32(kRegIrqStatus, 0x1FF); }

// CASE A: START AFTER DONE
// Kernel W ends 0 to 20 nops after its walk start, and START = 3 follows
// the done interrupt after 0 to 300 cycles.
bool walk_left_start_done(Harness& h) {
  Setup setup;
  if (!prepare(h, setup) || !h.write32(kRegIrqEnable, kIrqDone)) return false;
  const unsigned trials = 6;
  for (unsigned trial = 0; trial < trials; ++trial) {
    unsigned nops = trial == 1 ? 0 : trial == 2 ? 20 : pick(h, 0, 20);
    uint32_t delay = trial == 1 ? 0 : trial == 2 ? 300 : pick(h, 0, 300);
    std::string what = "trial " + std::to_string(trial) + " (END " + std::to_string(trial_end(trial)) + ", " +
                       std::to_string(nops) + " nops, START " + std::to_string(delay) + " cycles after the interrupt)";
    std::printf("walk_left_start_done: %s\n", what.c_str());
    if (!load_walk_kernel(h, build_walk_kernel(trial_end(trial), nops, 0)) || !clear_dump(h) || !clear_irq(h)) return false;

    uint64_t dones = h.done_events;
    if (!h.start_slot(0, true) || !h.wait_irq(2000)) return false;
    h.run(delay);
    if (!h.start_slot(1, true)) return false;
    if (!wait_checker(h, dones + 1, what) || !check_dump(h, setup, what)) return false;
  }
  return finish_lockstep(h) && clear_irq(h);
}

// CASE B: START AFTER AN ABORT
// Kernel W spins after its walk start. The host halts it 0 to 300 cycles
// after the walk start issues, aborts it and writes START = 3. The model
// has no abort, so the lock-step engine is off and kernel C's results are
// checked against the specification and the model's run of C alone.
bool walk_left_start_abort(Harness& h) {
  Setup setup;
  if (!prepare(h, setup)) return false;
  h.lockstep_enabled = false;
  const unsigned trials = 6;
  for (unsigned trial = 0; trial < trials; ++trial) {
    uint32_t delay = trial == 1 ? 0 : trial == 2 ? 300 : pick(h, 0, 300);
    std::string what = "trial " + std::to_string(trial) + " (END " + std::to_string(trial_end(trial)) + ", halt " +
                       std::to_string(delay) + " cycles after the walk start)";
    std::printf("walk_left_start_abort: %s\n", what.c_str());
    WalkKernel kernel = build_walk_kernel(trial_end(trial), 0, 4000);
    if (!load_walk_kernel(h, kernel) || !clear_dump(h) || !clear_irq(h)) return false;

    uint64_t dones = h.done_events;
    if (!h.start_slot(0, true)) return false;
    if (!h.run_until([&] { return h.last_issue_pc == kernel.walk_pc; }, 2000, "kernel W's walk start")) return false;
    h.run(delay);
    uint32_t status = 0;
    if (!h.write32(kRegDbgCtrl, kDbgHalt) || !wait_status(h, kStatusHalted, kStatusHalted, 2000, status)) return false;
    if (!h.write32(kRegDbgCtrl, kDbgAbort) || !wait_status(h, kStatusRunning | kStatusHalted, 0, 2000, status)) return false;
    if (h.done_events != dones) return h.fail(what + ": kernel W reached done before the halt");
    if (!h.start_slot(1, true)) return false;
    if (!wait_checker(h, dones, what) || !check_dump(h, setup, what)) return false;
  }
  return clear_irq(h);
}

// CASE C: NEXT
// Kernel W spins 200 to 400 cycles after its walk start and ends. NEXT = 3
// is written while the loop runs, and the queued kernel C must start at
// W's done.
bool walk_left_next(Harness& h) {
  Setup setup;
  if (!prepare(h, setup)) return false;
  const unsigned trials = 6;
  for (unsigned trial = 0; trial < trials; ++trial) {
    uint32_t cycles = trial == 1 ? 200 : trial == 2 ? 400 : pick(h, 200, 400);
    uint32_t at = trial == 1 ? 0 : pick(h, 0, cycles - 60);
    std::string what = "trial " + std::to_string(trial) + " (END " + std::to_string(trial_end(trial)) + ", loop of " +
                       std::to_string(cycles) + " cycles, NEXT " + std::to_string(at) + " cycles into it)";
    std::printf("walk_left_next: %s\n", what.c_str());
    WalkKernel kernel = build_walk_kernel(trial_end(trial), 0, cycles / 2);
    if (!load_walk_kernel(h, kernel) || !clear_dump(h) || !clear_irq(h)) return false;

    uint64_t dones = h.done_events;
    if (!h.start_slot(0, true)) return false;
    if (!h.run_until([&] { return h.last_issue_pc == kernel.spin_pc; }, 2000, "kernel W's loop")) return false;
    h.run(at);
    if (h.done_events != dones) return h.fail(what + ": kernel W ended before NEXT was written (test bug)");
    if (!h.write_next(1, true)) return false;
    if (!h.run_until([&] { return h.done_events > dones; }, 2000, "kernel W's done")) return false;
    if (!wait_checker(h, dones + 1, what) || !check_dump(h, setup, what)) return false;
    uint32_t next = 0;
    if (!h.read32(kRegNext, next)) return false;
    if (next & 2) return h.fail(what + ": NEXT reads " + hex_text(next) + " after the queued kernel ended");
  }
  return finish_lockstep(h) && clear_irq(h);
}

// CASE D: SWITCH
// PREEMPT is raised 10 to 120 cycles after kernel A's walk start issues.
// Kernel C runs fresh in slot 1, START resumes A, and A's readouts must be
// those of the uninterrupted run. Every cycle from 90 on is tried, because
// by then the walk has run three blocks ahead of the readout, and a stop
// hangs only in a few cycles of each block. Only the first words of each
// saved image are read back, to keep the run short.
bool walk_left_preempt(Harness& h) {
  Setup setup;
  if (!prepare(h, setup)) return false;
  Schedule schedule;
  WalkKernel kernel = build_readout_kernel(schedule, kReadoutPeriod);
  if (!load_walk_kernel(h, kernel)) return false;
  const uint32_t out_bytes = kBlocks << kOutShift;
  pds::Model copy = h.model();
  if (!run_model_copy(h, copy, 100000)) return false;

  KernelSwitch kernel_switch(h, kEntryC);
  StoreCapture stores(h);
  std::vector<uint32_t> offsets = {10, 30, 50, 70};
  for (uint32_t offset = 90; offset <= 120; ++offset) offsets.push_back(offset);

  for (size_t trial = 0; trial < offsets.size(); ++trial) {
    uint32_t offset = offsets[trial];
    std::string what = "trial " + std::to_string(trial) + " (PREEMPT " + std::to_string(offset) +
                       " cycles after the walk start)";
    std::printf("walk_left_preempt: %s\n", what.c_str());
    if (!clear_dump(h) || !clear_irq(h)) return false;

    bool requested = false;
    kernel_switch.observer = [&](uint32_t pc) {
      if (pc == kernel.walk_pc && kernel_switch.running() == 0 && !requested) {
        requested = true;
        kernel_switch.request_at(h.cycle() + offset);
      }
    };
    uint64_t dones = h.done_events;
    if (!h.start_kernel(0, 0)) return false;
    if (!h.run_until([&] { return requested; }, 2000, "kernel A's walk start")) return false;
    if (!kernel_switch.wait(kResponseLimit)) return false;
    kernel_switch.observer = nullptr;
    if (!wait_done(h, dones, 2000, "kernel C's done " + what) || !check_dump(h, setup, what)) return false;
    if (!expect_images(h, 1, "while kernel A is stopped") || !take_switch_irq(h, "after the switch to kernel C")) return false;
    if (!h.drain_image_checks(400000, kImageWords)) return false;

    if (!h.start_kernel(0, 0) || !wait_done(h, dones + 1, 20000, "kernel A's done after its resume")) return false;
    if (kernel_switch.running() != 0) return h.fail(what + ": kernel A did not run again after its resume");
    if (!kernel_switch.idle_check() || !finish_lockstep(h) || !expect_images(h, 0, "after kernel A ended")) return false;
    if (!stores.compare(copy, kWalkOut, out_bytes, what + ", readouts of the walk")) return false;
    stores.clear();
    if (!compare_with_run(h, copy, kResults, 24, what + ", walk positions and status")) return false;
  }
  if (!compare_with_run(h, copy, kWalkOut, out_bytes, "readouts of the walk")) return false;
  std::printf("walk_left_preempt: %zu switches, worst %llu cycles\n", kernel_switch.stops().size(),
              static_cast<unsigned long long>(kernel_switch.worst_switch()));
  return h.compare_vm(kWalkOut, out_bytes) && clear_irq(h);
}

RegisterTest register_walk_left_start_done("walk_left_start_done", walk_left_start_done);
RegisterTest register_walk_left_start_abort("walk_left_start_abort", walk_left_start_abort);
RegisterTest register_walk_left_next("walk_left_next", walk_left_next);
RegisterTest register_walk_left_preempt("walk_left_preempt", walk_left_preempt);

}  // namespace

}  // namespace tb
