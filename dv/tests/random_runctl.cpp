#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>

#include "directed.h"
#include "pds_gen.h"

namespace tb {

namespace {

constexpr unsigned kBundles = 320;
constexpr uint64_t kRunLimit = 400000;     // cycles from start to done
constexpr uint32_t kStaging = 0xA0000000;

// HOST TRAFFIC AREAS
// All of them lie in vector memory the generator leaves free, and every
// 128-byte row of them spans all 16 banks, so the host and its DMA meet the
// program on the banks it uses without touching its bytes.
constexpr unsigned kHostChannel = 3;
constexpr uint32_t kWindowArea = pds::gen::kFreeBase;            // host-window reads and writes
constexpr uint32_t kAreaBytes = 0x1000;
constexpr uint32_t kDmaInArea = kWindowArea + kAreaBytes;          // host DMA from AXI
constexpr uint32_t kDmaOutArea = kWindowArea + 2 * kAreaBytes;     // host DMA to AXI, never written
constexpr uint32_t kAxiHostIn = 0x90000000;
constexpr uint32_t kAxiHostOut = 0x90100000;

constexpr uint32_t kIrqRefused = 1u << 3;
constexpr uint32_t kRegRefusedAddr = 0x030;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%x", value);
  return text;
}

struct Counts {
  unsigned halts = 0, steps = 0, breakpoint_hits = 0, debug_checks = 0;
  unsigned loop_hits = 0, interlock_hits = 0, hold_hits = 0;
  unsigned window_reads = 0, window_writes = 0, host_pushes = 0, host_refusals = 0;
  unsigned bank_refusals = 0, timing_changes = 0;
};

class RunControl {
 public:
  RunControl(Harness& h, const pds::gen::Image& image) : h_(h), image_(image), shadow_(3 * kAreaBytes) {}

  bool prepare();
  bool run();
  bool check_end();
  const Counts& counts() const { return counts_; }

 private:
  unsigned pick(unsigned n) { return static_cast<unsigned>(h_.rng() % n); }
  bool chance(unsigned percent) { return pick(100) < percent; }
  uint8_t& shadow(uint32_t address) { return shadow_[address - kWindowArea]; }

  bool load_vm(uint32_t first, uint32_t bytes, const std::map<uint32_t, uint8_t>& image, bool host_area);
  bool running(bool& halted);
  bool handle_halt();
  bool step_once(bool& ended);
  bool debug_check(const std::string& where, unsigned vregs);
  bool set_breakpoint();
  bool window_traffic();
  bool host_push();
  bool bank_write();
  void new_timing();

  Harness& h_;
  const pds::gen::Image& image_;
  std::vector<uint8_t> shadow_;          // expected bytes of the three host areas
  std::set<uint32_t> checked_words_;     // host-area words to compare at the end
  uint32_t breakpoints_[4] = {};
  unsigned hits_[4] = {};
  unsigned kinds_[4] = {};               // 1 loop body, 2 gather wait, 3 hold, 0 any
  Counts counts_;
};

// SET-UP
// Vector memory is loaded by host DMA from a staging copy, because host-window
// writes of this size take too many cycles.
bool RunControl::load_vm(uint32_t first, uint32_t bytes, const std::map<uint32_t, uint8_t>& image, bool host_area) {
  for (uint32_t address = first; address < first + bytes; ++address) {
    auto it = image.find(address);
    uint8_t value = it != image.end() ? it->second : static_cast<uint8_t>(h_.rng());
    h_.axi_image.write(kStaging + address, value);
    h_.reference_image.write(kStaging + address, value);
    h_.model().vm(address) = value;
    if (host_area) shadow(address) = value;
  }
  return host_dma(h_, 0, {kStaging + first, first, 0x1000, bytes / 0x1000, 0x1000, 0x1000, 0});
}

bool RunControl::prepare() {
  for (const auto& [address, value] : image_.axi) {
    h_.axi_image.write(address, value);
    h_.reference_image.write(address, value);
  }
  for (uint32_t k = 0; k < 0x10000; ++k) {
    uint8_t value = static_cast<uint8_t>(h_.rng());
    h_.axi_image.write(kAxiHostIn + k, value);
    h_.reference_image.write(kAxiHostIn + k, value);
  }
  uint32_t data_first = image_.vmem.begin()->first & ~0xFFFu;
  uint32_t data_bytes = ((image_.vmem.rbegin()->first - data_first) / 0x1000 + 1) * 0x1000;
  if (!load_vm(data_first, data_bytes, image_.vmem, false)) return false;
  if (!load_vm(pds::gen::kDmaVmBase, 0x5000, image_.vmem, false)) return false;
  if (!load_vm(kWindowArea, 3 * kAreaBytes, {}, true)) return false;
  if (!h_.load_program(0, 0, image_.words)) return false;
  return h_.write32(kRegIrqStatus, 0x7F) && h_.write32(kRegIrqEnable, kIrqDone | kIrqFault | kIrqHalted);
}

// AXI TIMING
void RunControl::new_timing() {
  AxiMemoryConfig config;
  config.ar_ready_percent = 20 + pick(81);
  config.aw_ready_percent = 20 + pick(81);
  config.w_ready_percent = 20 + pick(81);
  config.r_valid_percent = 20 + pick(81);
  config.b_valid_percent = 20 + pick(81);
  config.read_latency_min = 1 + pick(8);
  config.read_latency_max = config.read_latency_min + pick(60);
  config.write_latency_min = 1 + pick(8);
  config.write_latency_max = config.write_latency_min + pick(40);
  h_.axi.configure(config);
  HostConfig host;
  host.max_valid_delay = pick(5);
  host.ready_percent = 30 + pick(71);
  h_.host.configure(host);
  ++counts_.timing_changes;
}

// HOST-WINDOW TRAFFIC
// A batch of reads and writes in flight while the core runs. Reads and
// writes of one batch use different words, because the host model may have
// one of each in flight and their order is free.
bool RunControl::window_traffic() {
  struct Pending {
    std::shared_ptr<HostAccess> access;
    uint32_t expected;
  };
  std::vector<Pending> pending;
  std::set<uint32_t> written;
  unsigned accesses = 1 + pick(8);
  for (unsigned k = 0; k < accesses; ++k) {
    uint32_t address = kWindowArea + 4 * pick(kAreaBytes / 4);
    if (chance(50)) {
      uint32_t data = static_cast<uint32_t>(h_.rng());
      uint8_t strobe = chance(70) ? 0xF : static_cast<uint8_t>(1 + pick(15));
      for (unsigned b = 0; b < 4; ++b)
        if (strobe >> b & 1) shadow(address + b) = static_cast<uint8_t>(data >> (8 * b));
      written.insert(address);
      checked_words_.insert(address);
      pending.push_back({h_.host.write(kVmBase + address, data, strobe), 0});
      ++counts_.window_writes;
    } else {
      if (written.count(address)) continue;
      uint32_t expected = 0;
      for (unsigned b = 0; b < 4; ++b) expected |= uint32_t(shadow(address + b)) << (8 * b);
      pending.push_back({h_.host.read(kVmBase + address), expected});
      ++counts_.window_reads;
    }
  }
  auto all_done = [&] {
    for (const Pending& p : pending)
      if (!p.access->complete) return false;
    return true;
  };
  if (!h_.run_until(all_done, 20000, "host-window traffic")) return false;
  for (const Pending& p : pending) {
    const HostAccess& a = *p.access;
    if (a.resp != kRespOkay) return h_.fail("host-window access to " + hex(a.address) + " answered " + std::to_string(a.resp));
    if (!a.write && a.data != p.expected) {
      return h_.fail("host-window read of " + hex(a.address) + ": expected " + hex(p.expected) + ", seen " + hex(a.data));
    }
  }
  return true;
}

// HOST DMA
// Background descriptors on a channel the kernel never uses. A push to a
// full queue is refused with SLVERR and code 1, and then moves nothing.
bool RunControl::host_push() {
  bool to_axi = chance(40);
  uint32_t row_len = 16 * (1 + pick(32));
  uint32_t rows = 1 + pick(4);
  uint32_t vm_pitch = row_len + 16 * pick(4);
  uint32_t axi_pitch = row_len + 16 * pick(4);
  uint32_t span = (rows - 1) * vm_pitch + row_len;
  uint32_t vm = (to_axi ? kDmaOutArea : kDmaInArea) + 16 * pick((kAreaBytes - span) / 16 + 1);
  uint32_t axi = (to_axi ? kAxiHostOut : kAxiHostIn) + 16 * pick(0x800);
  const uint32_t fields[7] = {axi, vm, row_len, rows, axi_pitch, vm_pitch, to_axi ? 1u : 0u};
  for (unsigned k = 0; k < 7; ++k)
    if (!h_.write32(channel_register(kHostChannel, 4 * k), fields[k])) return false;
  auto push = h_.host.write(channel_register(kHostChannel, 0x1C), 1);
  if (!h_.run_until([&] { return push->complete; }, 2000, "host DMA push")) return false;
  uint32_t status = 0;
  if (!h_.read32(channel_register(kHostChannel, 0x20), status)) return false;
  unsigned code = status >> 4 & 7;
  if (push->resp == kRespSlverr) {
    if (code != 1) return h_.fail("host push to its own channel refused with code " + std::to_string(code));
    ++counts_.host_refusals;
    return true;
  }
  if (push->resp != kRespOkay || code != 0) {
    return h_.fail("host push answered " + std::to_string(push->resp) + " with code " + std::to_string(code));
  }
  ++counts_.host_pushes;

  // Expected data once the descriptor has run. Descriptors of one channel
  // run in push order, so a later one wins where rows meet.
  for (uint32_t row = 0; row < rows; ++row)
    for (uint32_t k = 0; k < row_len; ++k) {
      uint32_t a = vm + row * vm_pitch + k;
      uint32_t b = axi + row * axi_pitch + k;
      if (to_axi) {
        h_.reference_image.write(b, shadow(a));
      } else {
        shadow(a) = h_.reference_image.read(b);
        if (k % 4 == 0) checked_words_.insert(a);
      }
    }
  return true;
}

// A host write to the running or halted kernel's bank is refused. The word
// written is the program's own, so nothing changes if the kernel has just
// ended and the write is taken.
bool RunControl::bank_write() {
  uint32_t word = pick(static_cast<unsigned>(image_.words.size()));
  auto access = h_.host.write(kBank0Base + 4 * word, image_.words[word]);
  if (!h_.run_until([&] { return access->complete; }, 2000, "program bank write")) return false;
  if (access->resp == kRespOkay && h_.done_events) return true;
  if (access->resp != kRespSlverr) return h_.fail("host write to the running bank answered " + std::to_string(access->resp));
  uint32_t refused = 0, irq = 0;
  if (!h_.read32(kRegRefusedAddr, refused) || !h_.read32(kRegIrqStatus, irq)) return false;
  if (refused != kBank0Base + 4 * word) return h_.fail("REFUSED_ADDR " + hex(refused) + ", expected " + hex(kBank0Base + 4 * word));
  if (!(irq & kIrqRefused)) return h_.fail("IRQ_STATUS host write refused bit clear after a refused bank write");
  ++counts_.bank_refusals;
  return h_.write32(kRegIrqStatus, kIrqRefused) && h_.write32(kRegErrStatus, 1);
}

// BREAKPOINTS
// Addresses come from innermost loop bodies, bundles that wait on a gather,
// dma.wait and vsync bundles, and any bundle.
bool RunControl::set_breakpoint() {
  unsigned bp = pick(4);
  uint32_t address = 0;
  unsigned roll = pick(100);
  const std::vector<uint32_t>* from = &image_.bundle_pcs;
  unsigned kind = 0;
  if (roll < 30 && !image_.loop_pcs.empty()) from = &image_.loop_pcs, kind = 1;
  else if (roll < 60 && !image_.interlock_pcs.empty()) from = &image_.interlock_pcs, kind = 2;
  else if (roll < 75 && !image_.hold_pcs.empty()) from = &image_.hold_pcs, kind = 3;
  // mostly ahead of the next bundle, so that the breakpoint can still hit
  std::vector<uint32_t> ahead;
  for (uint32_t pc : *from)
    if (pc >= h_.model().pc()) ahead.push_back(pc);
  if (ahead.empty() || chance(20)) ahead = *from;
  address = ahead[pick(static_cast<unsigned>(ahead.size()))];
  uint32_t value = chance(85) ? 0x80000000u | address : 0;
  if (!h_.write32(kRegBp0 + 4 * bp, value)) return false;
  uint32_t seen = 0;
  if (!h_.read32(kRegBp0 + 4 * bp, seen)) return false;
  if (seen != value) return h_.fail("BP" + std::to_string(bp) + " reads back " + hex(seen) + ", written " + hex(value));
  breakpoints_[bp] = value;
  hits_[bp] = 0;
  kinds_[bp] = kind;
  return true;
}

// HALTED
// Issued ops finish while halted, so once every write the model expects has
// been seen the debug window must show the model's registers.
bool RunControl::debug_check(const std::string& where, unsigned vregs) {
  if (!h_.run_until([&] { return h_.lockstep().settled(); }, 5000, where + ": issued bundles to finish")) return false;
  const pds::Model& m = h_.model();
  std::vector<unsigned> sregs, pregs, vlist;
  for (unsigned i = 0; i < pds::kNumSregs; ++i)
    if (m.sreg_written(i)) sregs.push_back(i);
  for (unsigned i = 0; i < pds::kNumPregs; ++i)
    if (m.preg_written(i)) pregs.push_back(i);
  for (unsigned k = 0; k < vregs; ++k) {
    unsigned v = pick(pds::kNumVregs);
    if (m.vreg_written(v)) vlist.push_back(v);
  }
  ++counts_.debug_checks;
  return compare_debug_window(h_, sregs, pregs, vlist, where);
}

bool RunControl::step_once(bool& ended) {
  std::string where = "step " + std::to_string(counts_.steps);
  uint64_t before = h_.issues;
  if (!h_.write32(kRegDbgCtrl, kDbgStep)) return false;
  if (!h_.run_until([&] { return h_.issues > before; }, 50000, where + " issue")) return false;
  uint32_t status = 0;
  if (!h_.run_until([&] { return h_.done_events > 0 || h_.top_irq(); }, 50000, where + " halt")) return false;
  ++counts_.steps;
  if (h_.done_events) {
    ended = true;
    return true;
  }
  if (!wait_status(h_, kStatusHalted, kStatusHalted, 2000, status)) return false;
  if (h_.issues != before + 1) return h_.fail(where + ": " + std::to_string(h_.issues - before) + " bundles issued");
  if (!h_.write32(kRegIrqStatus, kIrqHalted)) return false;
  return debug_check(where, 1);
}

bool RunControl::handle_halt() {
  ++counts_.halts;
  std::string where = "halt " + std::to_string(counts_.halts);
  uint32_t status = 0;
  if (!wait_status(h_, kStatusHalted, kStatusHalted, 2000, status)) return false;
  if (status & kStatusFaulted) return h_.fail(where + ": faulted, cause " + std::to_string(h_.last_fault_cause));
  if (!h_.write32(kRegIrqStatus, kIrqHalted)) return false;
  if (!debug_check(where, 2)) return false;

  // a breakpoint that keeps hitting in a loop is taken out after three hits
  uint32_t pc = h_.model().pc();
  bool at_gather_wait = false;
  for (unsigned bp = 0; bp < 4; ++bp) {
    if (breakpoints_[bp] != (0x80000000u | pc)) continue;
    ++counts_.breakpoint_hits;
    if (kinds_[bp] == 1) ++counts_.loop_hits;
    if (kinds_[bp] == 2) ++counts_.interlock_hits, at_gather_wait = true;
    if (kinds_[bp] == 3) ++counts_.hold_hits;
    if (++hits_[bp] >= 3) {
      if (!h_.write32(kRegBp0 + 4 * bp, 0)) return false;
      breakpoints_[bp] = 0;
    }
  }

  uint64_t issued = h_.issues;
  h_.run(20 + pick(40));
  if (h_.issues != issued) return h_.fail(where + ": bundles issued while halted");

  // a bundle held on a gather is stepped, so that the step waits for it
  unsigned steps = chance(50) ? pick(5) : 0;
  if (at_gather_wait) steps = std::max(steps, 1u);
  for (unsigned k = 0; k < steps; ++k) {
    bool ended = false;
    if (!step_once(ended)) return false;
    if (ended) return true;
  }
  if (chance(20) && !bank_write()) return false;
  return h_.write32(kRegDbgCtrl, kDbgResume);
}

// RUNNING
bool RunControl::run() {
  if (!h_.start_kernel(0, 0)) return false;
  uint64_t start = h_.cycle();
  while (!h_.failed()) {
    if (h_.cycle() - start > kRunLimit) return h_.fail("kernel still running after " + std::to_string(kRunLimit) + " cycles");
    if (h_.top_irq()) {
      uint32_t irq = 0;
      if (!h_.read32(kRegIrqStatus, irq)) return false;
      if (irq & kIrqFault) return h_.fail("kernel faulted, cause " + std::to_string(h_.last_fault_cause) + " at pc " + hex(h_.last_fault_pc));
      if (irq & kIrqHalted) {
        if (!handle_halt()) return false;
        continue;
      }
      if (irq & kIrqDone) return true;
    }
    if (h_.done_events) {
      h_.run(1);
      continue;
    }

    unsigned roll = pick(100);
    if (roll < 15) {
      h_.run(10 + pick(120));
    } else if (roll < 32) {
      if (!window_traffic()) return false;
    } else if (roll < 45) {
      // several pushes in a row can find the channel's queue of two full
      unsigned pushes = chance(30) ? 3 + pick(2) : 1;
      for (unsigned k = 0; k < pushes; ++k)
        if (!host_push()) return false;
    } else if (roll < 62) {
      if (!set_breakpoint()) return false;
    } else if (roll < 84) {
      // halt request; the kernel may end or halt on a breakpoint first
      if (!h_.write32(kRegDbgCtrl, kDbgHalt)) return false;
      if (!h_.run_until([&] { return h_.top_irq(); }, 50000, "halt after a halt request")) return false;
    } else if (roll < 92) {
      new_timing();
    } else if (roll < 96) {
      if (!bank_write()) return false;
    } else {
      h_.axi.hold_reads(true);
      h_.run(pick(200));
      h_.axi.hold_reads(false);
    }
  }
  return false;
}

// END
bool RunControl::check_end() {
  if (!h_.finish_kernel()) return false;
  if (!wait_channel_idle(h_, kHostChannel, 50000)) return false;
  if (!h_.run_until([&] { return h_.host.idle(); }, 2000, "host idle")) return false;
  for (uint32_t address : checked_words_) {
    uint32_t seen = 0, expected = 0;
    if (!h_.read32(kVmBase + address, seen)) return false;
    for (unsigned b = 0; b < 4; ++b) expected |= uint32_t(shadow(address + b)) << (8 * b);
    if (seen != expected) return h_.fail("host area word " + hex(address) + ": expected " + hex(expected) + ", seen " + hex(seen));
  }
  if (!h_.compare_vm(pds::gen::kDmaVmBase, 0x80)) return false;
  return h_.compare_axi();
}

bool random_runctl(Harness& h) {
  pds::gen::Options options;
  options.bundles = kBundles;
  options.dma_channels = kHostChannel;
  pds::gen::Image image = pds::gen::generate(h.options().seed, options);
  RunControl test(h, image);
  if (!test.prepare()) return false;
  if (!test.run() || !test.check_end()) return false;
  const Counts& c = test.counts();
  const auto& results = h.lockstep().push_results();
  std::printf("random_runctl: kernel dma.go results accepted %u, queue full %u, window taken %u, refused by rule %u\n",
              results[0], results[1], results[2], results[3]);
  std::printf("random_runctl: breakpoint hits in loop bodies %u, at gather waits %u, at dma.wait or vsync %u\n",
              c.loop_hits, c.interlock_hits, c.hold_hits);
  std::printf("random_runctl: %u bundles, %u halts, %u breakpoint hits, %u steps, %u debug checks, "
              "%u window reads, %u window writes, %u host pushes (%u refused), %u bank writes refused, "
              "%u timing changes\n",
              image.bundles, c.halts, c.breakpoint_hits, c.steps, c.debug_checks, c.window_reads, c.window_writes,
              c.host_pushes, c.host_refusals, c.bank_refusals, c.timing_changes);
  if (!c.halts) return h.fail("no halt was injected");
  return true;
}

RegisterTest register_random_runctl("random_runctl", random_runctl);

}  // namespace

}  // namespace tb
