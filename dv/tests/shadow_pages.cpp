#include <algorithm>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

// The directed tests below run without the lock-step engine, and every
// expected value in them follows from the sections "Configuration", "Shadow
// configuration" and "Kernel slots, bank swap and preemption" of the
// specification. page_random runs in lock-step with the model's pages.

constexpr uint32_t kRegNext = 0x018;
constexpr uint32_t kRegRefusedAddr = 0x030;
constexpr uint32_t kShadowBase = 0x08000;
constexpr uint32_t kIrqRefused = 1u << 3;
constexpr uint32_t kErrBank = 1u << 0;
constexpr uint32_t kErrArmed = 1u << 3;
constexpr uint32_t kErrLive = 1u << 4;
constexpr uint32_t kOutcomeApplied = 1;
constexpr uint32_t kOutcomeWithdrawn = 2;

constexpr uint32_t kFlags = 0x7000;        // host to kernel, one word each
constexpr uint32_t kResults = 0x7100;      // kernel results, one word each
constexpr uint32_t kReady = 0x7180;        // kernel to host, one word each

constexpr unsigned kGroupFp = 0;
constexpr unsigned kGroupStream0 = 1;
constexpr unsigned kGroupStream1 = 2;
constexpr unsigned kGroupStream2 = 3;
constexpr unsigned kFieldMode = 0;
constexpr unsigned kFieldBase = 1;
constexpr unsigned kFieldCount0 = 2;
constexpr unsigned kFieldStride0 = 3;
constexpr unsigned kFieldAddr = 11;

uint32_t page_field(unsigned slot, unsigned group, unsigned field) {
  return kShadowBase + 0x1000 * slot + 0x80 * group + 4 * field;
}
uint32_t page_ctrl(unsigned slot) { return kShadowBase + 0x1000 * slot + 0xF00; }
uint32_t page_status(unsigned slot) { return kShadowBase + 0x1000 * slot + 0xF04; }
uint32_t status_word(uint32_t written, uint32_t outcome, uint32_t refused) {
  return written | outcome << 16 | refused << 20;
}

// KERNEL PIECES
// The branch takes a word offset, because a label must outlive finish().
void poll_flag(Program& p, unsigned flag) {
  constexpr uint8_t kBeq = 0x28;
  p.s0(lui(r20, kFlags)).end();
  uint32_t again = p.here();
  p.ls(lw(r1, r20, static_cast<int32_t>(4 * flag))).end();
  pad(p, 4);
  p.s0(branch(kBeq, r1, r0, static_cast<int32_t>(again) - static_cast<int32_t>(p.here()))).end();
}

void signal_ready(Program& p, unsigned index) {
  p.s0(lui(r21, kReady)).end();
  p.s0(addi(r2, r0, 1)).end();
  p.ls(sw(r2, r21, static_cast<int32_t>(4 * index))).end();
}

void commit(Program& p) { p.bundle().put(raw(S0, 0x3E, 0)).end(); }

// Stores rdcfg of each (group, field) in order from result word first.
void store_config(Program& p, unsigned first, const std::vector<std::pair<unsigned, unsigned>>& fields) {
  p.s0(lui(r21, kResults)).end();
  for (size_t k = 0; k < fields.size(); ++k) {
    p.s0(rdcfg(r10, fields[k].first, fields[k].second)).end();
    p.ls(sw(r10, r21, static_cast<int32_t>(4 * (first + k)))).end();
  }
}

// HOST PIECES
bool set_flag(Harness& h, unsigned flag) { return h.write32(kVmBase + kFlags + 4 * flag, 1); }

bool wait_ready(Harness& h, unsigned index) {
  uint64_t start = h.cycle();
  uint32_t value = 0;
  while (value == 0) {
    if (!h.read32(kVmBase + kReady + 4 * index, value)) return false;
    if (h.cycle() - start > 20000) return h.fail("kernel never signalled ready " + std::to_string(index));
  }
  return true;
}

bool expect_read(Harness& h, uint32_t address, uint32_t expected, const std::string& what) {
  uint32_t seen = 0;
  if (!h.read32(address, seen)) return false;
  if (seen != expected) {
    return h.fail(what + ": read " + std::to_string(seen) + ", expected " + std::to_string(expected));
  }
  return true;
}

bool expect_result(Harness& h, unsigned index, uint32_t expected, const std::string& what) {
  return expect_read(h, kVmBase + kResults + 4 * index, expected, what);
}

bool clear_mailboxes(Harness& h) {
  for (uint32_t k = 0; k < 0x100; k += 4)
    if (!h.write32(kVmBase + kFlags + k, 0) || !h.write32(kVmBase + kResults + k, 0)) return false;
  return true;
}

bool prepare(Harness& h, const std::vector<uint32_t>& kernel) {
  h.lockstep_enabled = false;
  if (h.options().verbose) {
    h.issue_observer = [&h](unsigned pc) { h.note("cycle " + std::to_string(h.cycle()) + " issue " + std::to_string(pc)); };
    h.sreg_observer = [&h](unsigned port, unsigned index, uint32_t data) {
      h.note("cycle " + std::to_string(h.cycle()) + " port " + std::to_string(port) + " r" + std::to_string(index) +
             " = " + std::to_string(data));
    };
  }
  if (!clear_mailboxes(h)) return false;
  if (!h.load_program(0, 0, kernel)) return false;
  return h.write32(kRegIrqStatus, 0x1FF) && h.write32(kRegErrStatus, 0xFFF) && h.write32(kRegIrqEnable, kIrqDone);
}

bool run_to_done(Harness& h) {
  if (!h.wait_irq(50000)) return false;
  uint32_t status = 0;
  return wait_status(h, kStatusRunning | kStatusHalted, 0, 1000, status);
}

// A commit against a live stream: the live group is refused, the other
// written groups are applied.
bool commit_live_stream(Harness& h) {
  Program p;
  poll_flag(p, 0);
  p.s0(cfgi(kGroupStream0, kFieldMode, 0)).end();
  p.s0(cfgi(kGroupStream0, kFieldBase, 0x1000)).end();
  p.s0(cfgi(kGroupStream0, kFieldCount0, 1000)).end();
  p.s0(cfgi(kGroupStream0, kFieldStride0, 64)).end();
  signal_ready(p, 0);
  poll_flag(p, 1);
  commit(p);
  store_config(p, 0, {{kGroupFp, 0}, {kGroupStream1, kFieldBase}, {kGroupStream0, kFieldBase}, {kGroupStream1, kFieldStride0}});
  p.s0(done()).end();
  p.finish();
  if (!prepare(h, p.words())) return false;

  // Stream 0 is not configured yet, so its page group takes the write.
  if (!h.write32(page_field(0, kGroupFp, 0), 2)) return false;
  if (!h.write32(page_field(0, kGroupStream1, kFieldBase), 0x2340)) return false;
  if (!h.write32(page_field(0, kGroupStream1, kFieldStride0), 0x40)) return false;
  if (!h.write32(page_field(0, kGroupStream0, kFieldBase), 0x5000)) return false;
  if (!h.start_kernel(0, 0) || !set_flag(h, 0) || !wait_ready(h, 0)) return false;

  // Stream 0 is live now: a host write to its group is refused.
  if (!h.write32(page_field(0, kGroupStream0, kFieldCount0), 7, kRespSlverr)) return false;
  if (!expect_read(h, kRegErrStatus, kErrLive, "ERR_STATUS after a write to a live stream")) return false;
  if (!expect_read(h, kRegRefusedAddr, page_field(0, kGroupStream0, kFieldCount0), "REFUSED_ADDR")) return false;
  if (!h.write32(kRegErrStatus, 0xFFF)) return false;
  if (!expect_read(h, page_status(0), status_word(0x7, 0, 0), "PAGE_STATUS before the arm")) return false;

  if (!h.write32(page_ctrl(0), 1) || !set_flag(h, 1) || !run_to_done(h)) return false;
  if (!expect_result(h, 0, 2, "rounding mode after the commit")) return false;
  if (!expect_result(h, 1, 0x2340, "stream 1 base after the commit")) return false;
  if (!expect_result(h, 2, 0x1000, "live stream 0 base kept by the refusal")) return false;
  if (!expect_result(h, 3, 0x40, "stream 1 stride after the commit")) return false;
  if (!expect_read(h, page_status(0), status_word(0, kOutcomeApplied, 1u << kGroupStream0), "PAGE_STATUS after the commit"))
    return false;
  if (!expect_read(h, kRegErrStatus, kErrLive, "ERR_STATUS after the refused group")) return false;
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (!(irq & kIrqRefused)) return h.fail("IRQ_STATUS bit 3 clear after a refused group");
  return expect_read(h, page_field(0, kGroupStream0, kFieldBase), 0x5000, "the page keeps its own value");
}

// A commit between two halves of a host write sequence applies nothing,
// because the page is not armed until the host has written both halves.
bool commit_half_written(Harness& h) {
  Program p;
  poll_flag(p, 0);
  commit(p);
  store_config(p, 0, {{kGroupStream1, kFieldBase}, {kGroupStream1, kFieldStride0}});
  signal_ready(p, 0);
  poll_flag(p, 1);
  commit(p);
  store_config(p, 2, {{kGroupStream1, kFieldBase}, {kGroupStream1, kFieldStride0}});
  p.s0(done()).end();
  p.finish();
  if (!prepare(h, p.words()) || !h.start_kernel(0, 0)) return false;

  if (!h.write32(page_field(0, kGroupStream1, kFieldBase), 0x3000) || !set_flag(h, 0) || !wait_ready(h, 0)) return false;
  if (!expect_read(h, page_status(0), status_word(1u << kGroupStream1, 0, 0), "PAGE_STATUS after the first half"))
    return false;
  if (!h.write32(page_field(0, kGroupStream1, kFieldStride0), 0x80) || !h.write32(page_ctrl(0), 1)) return false;
  if (!set_flag(h, 1) || !run_to_done(h)) return false;
  if (!expect_result(h, 0, 0, "stream 1 base after the commit of an unarmed page")) return false;
  if (!expect_result(h, 1, 0, "stream 1 stride after the commit of an unarmed page")) return false;
  if (!expect_result(h, 2, 0x3000, "stream 1 base after the armed commit")) return false;
  if (!expect_result(h, 3, 0x80, "stream 1 stride after the armed commit")) return false;
  return expect_read(h, page_status(0), status_word(0, kOutcomeApplied, 0), "PAGE_STATUS after the armed commit");
}

// A write to an armed page is refused, and a withdraw before the commit
// reads withdrawn while one after it leaves the outcome applied.
bool page_armed_withdraw(Harness& h) {
  Program p;
  poll_flag(p, 0);
  commit(p);
  store_config(p, 0, {{kGroupFp, 0}});
  signal_ready(p, 0);
  poll_flag(p, 1);
  commit(p);
  store_config(p, 1, {{kGroupFp, 0}});
  p.s0(done()).end();
  p.finish();
  if (!prepare(h, p.words())) return false;

  if (!h.write32(page_field(0, kGroupFp, 0), 3) || !h.write32(page_ctrl(0), 1)) return false;
  if (!h.write32(page_field(0, kGroupFp, 0), 4, kRespSlverr)) return false;
  if (!expect_read(h, kRegErrStatus, kErrArmed, "ERR_STATUS after a write to an armed page")) return false;
  if (!expect_read(h, kRegRefusedAddr, page_field(0, kGroupFp, 0), "REFUSED_ADDR of the armed page")) return false;
  if (!expect_read(h, page_field(0, kGroupFp, 0), 3, "field of the armed page")) return false;
  if (!h.write32(kRegErrStatus, 0xFFF)) return false;
  if (!h.write32(page_ctrl(0), 2)) return false;
  if (!expect_read(h, page_status(0), status_word(0, kOutcomeWithdrawn, 0), "PAGE_STATUS after the withdraw")) return false;
  if (!expect_read(h, page_ctrl(0), 0, "PAGE_CTRL after the withdraw")) return false;

  if (!h.start_kernel(0, 0) || !set_flag(h, 0) || !wait_ready(h, 0)) return false;
  if (!h.write32(page_field(0, kGroupFp, 0), 1) || !h.write32(page_ctrl(0), 1)) return false;
  if (!set_flag(h, 1) || !run_to_done(h)) return false;
  if (!expect_result(h, 0, 0, "rounding mode after the commit of a withdrawn page")) return false;
  if (!expect_result(h, 1, 1, "rounding mode after the armed commit")) return false;
  if (!h.write32(page_ctrl(0), 2)) return false;
  return expect_read(h, page_status(0), status_word(0, kOutcomeApplied, 0), "PAGE_STATUS after a late withdraw");
}

// An armed page is applied at the kernel start, before the first bundle.
bool page_at_start(Harness& h) {
  Program p;
  store_config(p, 0, {{kGroupFp, 0}, {kGroupStream2, kFieldAddr}, {kGroupStream2, kFieldCount0}});
  p.s0(done()).end();
  p.finish();
  if (!prepare(h, p.words())) return false;
  if (!h.write32(page_field(0, kGroupFp, 0), 1) || !h.write32(page_field(0, kGroupStream2, kFieldBase), 0x2000) ||
      !h.write32(page_field(0, kGroupStream2, kFieldCount0), 4) || !h.write32(page_ctrl(0), 1))
    return false;
  if (!h.start_kernel(0, 0) || !run_to_done(h)) return false;
  if (!expect_result(h, 0, 1, "rounding mode applied at the start")) return false;
  if (!expect_result(h, 1, 0x2000, "stream 2 next address applied at the start")) return false;
  if (!expect_result(h, 2, 4, "stream 2 count applied at the start")) return false;
  return expect_read(h, page_status(0), status_word(0, kOutcomeApplied, 0), "PAGE_STATUS after the start");
}

// Two kernels with different rounding modes, the second queued with NEXT,
// while a host DMA writes the second kernel's input.
bool bank_swap_next(Harness& h) {
  constexpr uint32_t kAxiInput = 0x86000000;
  constexpr uint32_t kVmInput = 0x4000;
  constexpr uint32_t kVmOutput = 0x6000;
  constexpr uint32_t kInputBytes = 1024;
  constexpr uint32_t kEntry1 = 0x40;

  Program a;
  poll_flag(a, 0);
  store_config(a, 0, {{kGroupFp, 0}});
  a.s0(done()).end();
  a.finish();

  Program b;
  b.set_origin(kEntry1);
  b.s0(dma_wait(r3, 0)).end();
  store_config(b, 1, {{kGroupFp, 0}});
  b.s0(lui(r22, kVmInput)).end();
  b.s0(lui(r23, kVmOutput)).end();
  b.ls(sw(r3, r21, 8)).end();
  for (int k = 0; k < 4; ++k) b.ls(vld(V{static_cast<uint8_t>(1 + k)}, r22, 32 * k)).end();
  pad(b, 3);
  for (int k = 0; k < 4; ++k) b.ls(vst(V{static_cast<uint8_t>(1 + k)}, r23, 32 * k)).end();
  b.s0(done()).end();
  b.finish();

  if (!prepare(h, a.words())) return false;
  for (uint32_t k = 0; k < kInputBytes; k += 4) {
    uint32_t word = static_cast<uint32_t>(h.rng());
    h.axi_image.write32(kAxiInput + k, word);
    h.reference_image.write32(kAxiInput + k, word);
  }
  if (!h.write32(page_field(0, kGroupFp, 0), 1) || !h.write32(page_ctrl(0), 1)) return false;
  if (!h.start_kernel(0, 0)) return false;

  // While kernel A runs: the next kernel, its page, its input and NEXT.
  if (!h.write32(kBank0Base + 4, 0, kRespSlverr)) return false;
  if (!expect_read(h, kRegErrStatus, kErrBank, "ERR_STATUS after a write to the running bank")) return false;
  if (!h.write32(kRegErrStatus, 0xFFF)) return false;
  if (!h.load_program(1, kEntry1, b.words()) || !h.write32(kRegEntry1, kEntry1)) return false;
  if (!h.write32(page_field(1, kGroupFp, 0), 3) || !h.write32(page_ctrl(1), 1)) return false;
  const uint32_t descriptor[7] = {kAxiInput, kVmInput, kInputBytes, 1, 0, 0, 0};
  for (unsigned k = 0; k < 7; ++k)
    if (!h.write32(channel_register(0, 4 * k), descriptor[k])) return false;
  if (!h.write32(channel_register(0, 0x1C), 1)) return false;
  if (!h.write32(kRegNext, 0x2, kRespSlverr)) return false;
  if (!h.write32(kRegNext, 0x3) || !expect_read(h, kRegNext, 0x3, "NEXT queued")) return false;
  if (!h.write32(kRegErrStatus, 0xFFF) || !set_flag(h, 0)) return false;

  uint32_t status = 0;
  if (!wait_status(h, kStatusRunning | 0x4, kStatusRunning | 0x4, 20000, status)) return false;
  if (!expect_read(h, kRegNext, 0, "NEXT after the swap")) return false;
  if (!h.write32(kBank1Base + 4 * kEntry1, 0, kRespSlverr)) return false;
  if (!wait_status(h, kStatusRunning, 0, 50000, status)) return false;
  if (h.done_events != 2) return h.fail("expected two done events, seen " + std::to_string(h.done_events));

  if (!expect_result(h, 0, 1, "rounding mode of kernel A")) return false;
  if (!expect_result(h, 1, 3, "rounding mode of kernel B")) return false;
  if (!expect_result(h, 2, 0, "dma.wait result of kernel B")) return false;
  for (uint32_t k = 0; k < 256; k += 4) {
    if (!expect_read(h, kVmBase + kVmOutput + k, h.axi_image.read32(kAxiInput + k), "kernel B output word " + std::to_string(k / 4)))
      return false;
  }
  return expect_read(h, page_status(1), status_word(0, kOutcomeApplied, 0), "PAGE_STATUS of slot 1");
}

// RANDOM HOST CONFIGURATION IN LOCK-STEP
// The kernel loops over a commit, a read of every page field with rdcfg, one
// use of each stream and a write of stream 3's mode, which keeps stream 3
// live from the first pass on. The host first writes, arms and withdraws
// pages while the kernel is halted, then while it runs, where the harness
// places each write at the cycle it was taken. The model's pages decide
// every response, every commit and every value read. A directed prefix makes sure of a commit
// refusing a live stream, a commit between two halves of a write sequence,
// a write to an armed page and a withdraw before and after a commit.
constexpr uint32_t kStreamArea = 0x10000;     // 36 KiB that the streams may address
constexpr uint32_t kStreamAreaBytes = 0x9000;
constexpr unsigned kRandomPasses = 400;
constexpr unsigned kRandomHalts = 25;
constexpr unsigned kLiveOps = 160;

const std::vector<std::pair<unsigned, unsigned>>& page_fields() {
  static const std::vector<std::pair<unsigned, unsigned>> fields = [] {
    std::vector<std::pair<unsigned, unsigned>> list = {{0, 0}, {0, 1}};
    for (unsigned group = 1; group <= 4; ++group)
      for (unsigned field = 0; field <= 10; ++field) list.push_back({group, field});
    for (unsigned field = 0; field <= 5; ++field) list.push_back({7, field});
    list.push_back({8, 0});
    list.push_back({8, 1});
    return list;
  }();
  return fields;
}

std::vector<uint32_t> build_page_kernel(Label& last, uint32_t& commit_pc) {
  Program p;
  p.s0(loopi(0, kRandomPasses, last)).end();
  commit_pc = p.here();
  commit(p);
  const auto& fields = page_fields();
  for (size_t k = 0; k < fields.size(); ++k) {
    Bundle bundle = p.bundle();
    bundle.s0(rdcfg(R{static_cast<uint8_t>(10 + k % 8)}, fields[k].first, fields[k].second));
    if (k < 4) bundle.ls(vld_s(V{static_cast<uint8_t>(1 + k)}, static_cast<unsigned>(k)));
    bundle.end();
  }
  for (unsigned stream = 0; stream < 4; ++stream) p.s0(rdcfg(R{static_cast<uint8_t>(20 + stream)}, 1 + stream, 11)).end();
  p.bind(last);
  p.s0(cfgi(4, 0, 1)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

class PageHost {
 public:
  explicit PageHost(Harness& h) : h_(h) {}

  unsigned pick(unsigned n) { return static_cast<unsigned>(h_.rng() % n); }

  bool write(unsigned slot, uint32_t offset, uint32_t value) {
    uint64_t cycle = at_cycle;
    at_cycle = 0;
    return h_.write_page(slot, offset, value, cycle);
  }
  bool field(unsigned slot, unsigned group, unsigned fieldno, uint32_t value) {
    return write(slot, 0x80 * group + 4 * fieldno, value);
  }

  // A value that keeps every stream address inside the loaded area.
  uint32_t random_value(unsigned group, unsigned fieldno) {
    if (group == 0) return fieldno == 0 ? pick(5) : pick(16);
    if (group == 7) return fieldno == 0 ? 0 : (fieldno <= 3 ? 4 * pick(0x10000) : pick(0x10000));
    if (group == 8) return fieldno == 0 ? pick(3) : pick(4);
    switch (fieldno) {
      case 0: return pick(2);
      case 1: return kStreamArea + 0x1000 + 2 * pick(0x3000);
      case 2: case 4: case 6: return pick(5);
      case 3: case 5: case 7: return static_cast<uint32_t>(2 * (static_cast<int>(pick(257)) - 128));
      case 8: return 1 + pick(64);
      case 9: return pick(100);
      default: return 0;
    }
  }

  // A random field, or a circular length written with a pointer inside it.
  bool random_field(unsigned slot) {
    const auto& fields = page_fields();
    auto [group, fieldno] = fields[pick(static_cast<unsigned>(fields.size()))];
    if (group == 7 && fieldno == 0) fieldno = 5;
    if (group >= 1 && group <= 4 && (fieldno == 8 || fieldno == 10)) {
      uint32_t length = 1 + pick(64);
      return field(slot, group, 8, length) && field(slot, group, 10, pick(length));
    }
    return field(slot, group, fieldno, random_value(group, fieldno));
  }

  bool random_op() {
    unsigned slot = pick(5) == 0 ? 1 : 0;
    unsigned kind = pick(20);
    ++ops;
    if (kind < 12) return random_field(slot);
    if (kind < 15) return write(slot, 0xF00, 1);
    if (kind < 17) return write(slot, 0xF00, 2);
    if (kind == 17) return write(slot, 0xF00, 3);
    if (kind == 18) return write(slot, 0xF04, pick(0x10000));
    return write(slot, 0x80 * 5 + 4 * pick(7), 1);
  }

  // Host view of both pages and the page bits of ERR_STATUS against the
  // model. The core is halted or idle, so the model has seen every bundle.
  bool compare(const std::string& where, bool every_field) {
    pds::Model& model = h_.model();
    h_.lockstep().flush_commit();
    if (h_.lockstep().issues() != h_.lockstep().bundles_checked()) return h_.fail(where + ": bundles not yet stepped");
    std::vector<uint32_t> offsets = {0xF00, 0xF04};
    if (every_field)
      for (const auto& [group, fieldno] : page_fields()) offsets.push_back(0x80 * group + 4 * fieldno);
    for (unsigned slot = 0; slot < 2; ++slot) {
      for (uint32_t offset : offsets) {
        uint32_t expected = 0, seen = 0;
        model.page_read(slot, offset, expected);
        if (!h_.read32(page_ctrl(slot) - 0xF00 + offset, seen)) return false;
        if (seen != expected) {
          return h_.fail(where + ": page " + std::to_string(slot) + " offset " + std::to_string(offset) + " reads " +
                         std::to_string(seen) + ", the model has " + std::to_string(expected));
        }
        if (offset == 0xF04) {
          if (seen >> 20 & 0x1FF) ++refusals_seen;
          if ((seen >> 16 & 3) == kOutcomeWithdrawn) ++withdrawals_seen;
        }
      }
    }
    uint32_t errors = 0;
    if (!h_.read32(kRegErrStatus, errors)) return false;
    if ((errors & (kErrArmed | kErrLive)) != model.err_status()) {
      return h_.fail(where + ": ERR_STATUS " + std::to_string(errors) + ", the model's page bits " +
                     std::to_string(model.err_status()));
    }
    return true;
  }

  bool halt() {
    uint32_t status = 0;
    if (!h_.write32(kRegDbgCtrl, kDbgHalt)) return false;
    if (!wait_status(h_, kStatusHalted, kStatusHalted, 4000, status)) return false;
    // A halted kernel has applied the page of its last commit.
    h_.lockstep().flush_commit();
    return h_.write32(kRegIrqStatus, kIrqHalted);
  }
  bool resume() { return h_.write32(kRegDbgCtrl, kDbgResume); }

  uint64_t at_cycle = 0;            // the next write raises AW and W in this cycle
  unsigned ops = 0;
  unsigned refusals_seen = 0;
  unsigned withdrawals_seen = 0;

 private:
  Harness& h_;
};

bool page_random(Harness& h) {
  h.set_base_core(false);
  // A stream whose base the pages never wrote steps around address 0, and
  // below it wraps to the top of vector memory.
  if (!fill_vm(h, kStreamArea, kStreamAreaBytes) || !fill_vm(h, 0, 0x1000) || !fill_vm(h, 0x3F000, 0x1000)) return false;
  Label last;
  uint32_t commit_pc = 0;
  std::vector<uint32_t> kernel = build_page_kernel(last, commit_pc);
  if (!h.load_program(0, 0, kernel)) return false;
  if (!check_program(h, 100000)) return false;
  pds::Model copy = h.model();
  copy.start(0, 0);
  uint64_t total = 0;
  while (!copy.stopped() && total < 200000) {
    copy.step();
    ++total;
  }
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegErrStatus, 0xFFF)) return false;
  h.lockstep().set_commit_wait(true);

  PageHost host(h);
  auto run_for = [&](uint64_t cycles) {
    h.run(cycles);
    return !h.failed();
  };

  // stream 3 written before the start, armed once the kernel has made it live
  if (!host.field(0, 4, 1, kStreamArea + 0x4000) || !host.field(0, 0, 0, 1)) return false;
  if (!h.start_kernel(0, 0) || !run_for(400) || !host.halt()) return false;
  if (!host.write(0, 0xF00, 1) || !host.compare("armed against live stream 3", false)) return false;
  if (!host.resume() || !run_for(400) || !host.halt()) return false;
  if (!host.compare("after the commit that refused stream 3", false)) return false;
  if (host.refusals_seen == 0) return h.fail("no group refused as live at the commit");

  // two halves, a commit between them, then a write to the armed page
  if (!host.field(0, 1, 1, kStreamArea + 0x2000) || !host.field(0, 1, 2, 3)) return false;
  if (!host.resume() || !run_for(400) || !host.halt()) return false;
  if (!host.compare("after a commit of the first half", false)) return false;
  if (!host.field(0, 1, 3, 64) || !host.write(0, 0xF00, 1) || !host.field(0, 1, 4, 2)) return false;
  if (!host.compare("after a write to the armed page", true)) return false;
  if (!host.resume() || !run_for(400) || !host.halt()) return false;

  // withdraw before the commit, then one after it
  if (!host.field(0, 2, 1, kStreamArea + 0x3000) || !host.write(0, 0xF00, 1) || !host.write(0, 0xF00, 2)) return false;
  if (!host.compare("after a withdraw", false)) return false;
  if (host.withdrawals_seen == 0) return h.fail("withdraw did not read withdrawn");
  if (!host.field(0, 0, 1, 0xA) || !host.write(0, 0xF00, 1)) return false;
  if (!host.resume() || !run_for(400) || !host.halt()) return false;
  if (!host.write(0, 0xF00, 2) || !host.compare("after a withdraw behind the commit", false)) return false;
  if (!host.resume()) return false;

  // random traffic while the kernel has bundles to spare
  unsigned halts = 0;
  for (; halts < kRandomHalts && h.lockstep().issues() + 800 < total; ++halts) {
    if (!run_for(50 + host.pick(400)) || !host.halt()) return false;
    unsigned count = 1 + host.pick(6);
    for (unsigned k = 0; k < count; ++k)
      if (!host.random_op()) return false;
    if (!host.compare("random halt " + std::to_string(halts), host.pick(4) == 0) || !host.resume()) return false;
  }

  // LIVE TRAFFIC
  // Host operations while the kernel runs. Half of them raise their first
  // write around the cycle the next commit should issue, from the period
  // of the loop, so that writes meet commits in their issue cycle and
  // during their apply. The pages are compared at a halt now and then.
  std::vector<uint64_t> commit_cycles;
  h.issue_observer = [&](uint32_t pc) {
    if (pc == commit_pc) commit_cycles.push_back(h.cycle());
  };
  unsigned live_ops = 0;
  unsigned live_before = host.ops;
  for (; live_ops < kLiveOps && h.lockstep().issues() + 800 < total; ++live_ops) {
    if (!run_for(1 + host.pick(60))) return false;
    size_t n = commit_cycles.size();
    if (n >= 3 && host.pick(2) == 0) {
      // the shorter of the last two periods, as a halt may lie in one
      uint64_t period = std::min(commit_cycles[n - 1] - commit_cycles[n - 2], commit_cycles[n - 2] - commit_cycles[n - 3]);
      uint64_t next = commit_cycles[n - 1] + period;
      while (period && next < h.cycle() + 4) next += period;
      host.at_cycle = next + host.pick(6) - 3;
    }
    if (!host.random_op()) return false;
    if (live_ops % 16 == 15) {
      if (!host.halt() || !host.compare("live traffic " + std::to_string(live_ops), host.pick(4) == 0) || !host.resume()) {
        return false;
      }
    }
  }
  h.issue_observer = nullptr;

  if (!h.run_until([&] { return h.done_events > 0; }, 400000, "the page kernel's done")) return false;
  uint32_t status = 0;
  if (!wait_status(h, kStatusRunning | kStatusHalted, 0, 1000, status)) return false;
  if (!h.finish_kernel() || !host.compare("after the kernel", true)) return false;
  std::printf("page_random: %u random halts, %u random host operations (%u while running), %u refusals at a commit "
              "seen, page writes taken in a commit's issue cycle %llu and during its apply %llu (placed before the "
              "apply %llu, after %llu)\n",
              halts, host.ops, host.ops - live_before, host.refusals_seen,
              static_cast<unsigned long long>(h.page_writes_at_commit), static_cast<unsigned long long>(h.page_writes_in_apply),
              static_cast<unsigned long long>(h.lockstep().page_writes_before_apply()),
              static_cast<unsigned long long>(h.lockstep().page_writes_after_apply()));
  return true;
}

// The pointer field of a stream left in affine mode, written by the kernel
// and through a page applied at the start, then read back before and after
// a use. Found by page_random with seed 5.
bool stream_pointer_affine(Harness& h) {
  h.set_base_core(false);
  if (!fill_vm(h, 0x13000, 0x100)) return false;
  Program p;
  p.s0(cfgi(2, 1, 0x13000)).end();
  p.s0(cfgi(2, 8, 6)).end();
  p.s0(cfgi(2, 10, 4)).end();
  p.s0(rdcfg(r1, 2, 10)).end();
  p.s0(rdcfg(r2, 3, 10)).end();
  p.ls(vld_s(v1, 1)).end();
  p.s0(rdcfg(r3, 2, 10)).end();
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;
  if (!h.write_page(0, 0x80 * kGroupStream2 + 4 * 8, 6) || !h.write_page(0, 0x80 * kGroupStream2 + 4 * 10, 5) ||
      !h.write_page(0, 0xF00, 1)) {
    return false;
  }
  if (!h.write32(kRegIrqEnable, kIrqDone) || !h.start_kernel(0, 0)) return false;
  return h.wait_irq(10000) && h.finish_kernel();
}

RegisterTest register_commit_live_stream("commit_live_stream", commit_live_stream);
RegisterTest register_commit_half_written("commit_half_written", commit_half_written);
RegisterTest register_page_armed_withdraw("page_armed_withdraw", page_armed_withdraw);
RegisterTest register_page_at_start("page_at_start", page_at_start);
RegisterTest register_bank_swap_next("bank_swap_next", bank_swap_next);
RegisterTest register_page_random("page_random", page_random);
RegisterTest register_stream_pointer_affine("stream_pointer_affine", stream_pointer_affine);

}  // namespace

}  // namespace tb
