#include <algorithm>
#include <cstdio>

#include "Vpds_top.h"
#include "host_checks.h"
#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kAxiSource = 0x88000000;
constexpr uint32_t kAxiOut = 0x89000000;
constexpr uint32_t kAxiRefused = 0x8A000000;    // named only by pushes that must be refused
constexpr uint32_t kAxiFailing = 0x8B000000;
constexpr uint32_t kAxiFillStaging = 0xA8000000; // dma_fill_vm's source on channel 0
constexpr uint32_t kVmResults = 0x2B000;

struct AxiRange {
  uint32_t first;
  uint32_t last;
  unsigned channel;
};

struct Refusal {
  const char* what;
  DmaDescriptor descriptor;
  unsigned code;
};

class DmaTest {
 public:
  explicit DmaTest(Harness& h) : h_(h), c_(h), vm_(pds::kVmBytes, 0), known_(pds::kVmBytes, false) {}

  bool run();

 private:
  void watch();
  void fill_axi(uint32_t address, uint32_t bytes);
  bool fill(uint32_t address, uint32_t bytes, bool window);
  void expect_moved(const DmaDescriptor& d);
  void check_vm(uint32_t address, uint32_t bytes, const std::string& what);
  unsigned finished(unsigned channel) { return c_.read_value(channel_register(channel, kChannelStatus)) >> 8 & 0xFF; }
  bool accepted(unsigned channel, const DmaDescriptor& d, const std::string& what);
  void refused(unsigned channel, const Refusal& r);
  bool wait_all_idle(uint64_t limit);
  void axi_speed(bool quick);

  bool shapes();
  bool refusals();
  bool quiesce();
  bool finished_count();
  bool write_error();
  bool kernel_pushes();

  Harness& h_;
  HostChecks c_;
  std::vector<uint8_t> vm_;                    // expected vector memory where known_
  std::vector<bool> known_;
  std::vector<AxiRange> ranges_;               // AXI bytes of accepted descriptors, by channel
  uint64_t read_bursts_ = 0, write_bursts_ = 0;
  bool valid_seen_ = false;                    // arvalid or awvalid in some cycle since the last reset of the flag
  unsigned fewest_reads_ = 0;                  // fewest AXI reads outstanding since the last reset of the figure
  unsigned stray_bursts_ = 0;
  uint32_t fence_first_ = 1, fence_last_ = 0;  // AXI bytes of the fenced descriptor
  unsigned fence_bursts_ = 0;
};

// AXI WATCH
// Every burst must carry the ID of a channel with an accepted descriptor
// that names its address.
void DmaTest::watch() {
  const Vpds_top& top = h_.top();
  fewest_reads_ = std::min(fewest_reads_, h_.axi.reads_outstanding());
  if (top.m_axi_arvalid || top.m_axi_awvalid) valid_seen_ = true;
  auto check = [&](bool read, uint32_t address, unsigned id) {
    if (address >= fence_first_ && address <= fence_last_) ++fence_bursts_;
    bool named = false, right_id = false;
    for (const AxiRange& r : ranges_) {
      if (address < r.first || address > r.last) continue;
      named = true;
      right_id = right_id || r.channel == id;
    }
    if (!named && stray_bursts_++ < 4) {
      c_.expect(false, std::string(read ? "read" : "write") + " burst at " + hex_text(address) +
                           " that no accepted descriptor names");
    } else if (named && !right_id) {
      c_.expect(false, std::string(read ? "read" : "write") + " burst at " + hex_text(address) + " with ID " +
                           std::to_string(id) + ", not the channel of its descriptor");
    }
  };
  if (top.m_axi_arvalid && top.m_axi_arready) {
    ++read_bursts_;
    check(true, top.m_axi_araddr, top.m_axi_arid);
  }
  if (top.m_axi_awvalid && top.m_axi_awready) {
    ++write_bursts_;
    check(false, top.m_axi_awaddr, top.m_axi_awid);
  }
}

// SET-UP
void DmaTest::fill_axi(uint32_t address, uint32_t bytes) {
  for (uint32_t k = 0; k < bytes; ++k) {
    uint8_t value = static_cast<uint8_t>(h_.rng());
    h_.axi_image.write(address + k, value);
    h_.reference_image.write(address + k, value);
  }
}

// Fills through the host window, or by dma_fill_vm on channel 0 in pieces
// that keep ROW_LEN inside its limit.
bool DmaTest::fill(uint32_t address, uint32_t bytes, bool window) {
  if (window) {
    if (!fill_vm(h_, address, bytes)) return false;
  } else {
    for (uint32_t done = 0; done < bytes; done += 0x4000) {
      uint32_t piece = std::min<uint32_t>(0x4000, bytes - done);
      ranges_.push_back({kAxiFillStaging + address + done, kAxiFillStaging + address + done + piece - 1, 0});
      if (!dma_fill_vm(h_, address + done, piece)) return false;
    }
  }
  for (uint32_t k = 0; k < bytes; ++k) {
    vm_[address + k] = h_.model().vm(address + k);
    known_[address + k] = true;
  }
  return true;
}

// Expected effect of a finished descriptor, from the row formulas of the
// DMA section: row r at AXI_ADDR + r*AXI_PITCH and VM_ADDR + r*VM_PITCH.
void DmaTest::expect_moved(const DmaDescriptor& d) {
  for (uint32_t row = 0; row < d.rows; ++row) {
    for (uint32_t k = 0; k < d.row_len; ++k) {
      uint32_t axi = d.axi_addr + row * d.axi_pitch + k;
      uint32_t vm = (d.vm_addr + row * d.vm_pitch + k) % pds::kVmBytes;
      if (d.flags & 1) {
        if (!known_[vm]) c_.expect(false, "test bug: descriptor reads unknown vector memory " + hex_text(vm));
        h_.reference_image.write(axi, vm_[vm]);
      } else {
        vm_[vm] = h_.axi_image.read(axi);
        known_[vm] = true;
      }
    }
  }
}

void DmaTest::check_vm(uint32_t address, uint32_t bytes, const std::string& what) {
  unsigned wrong = 0;
  for (uint32_t offset = 0; offset < bytes && !h_.failed(); offset += 4) {
    uint32_t word = c_.read_value(kVmBase + address + offset);
    for (unsigned b = 0; b < 4; ++b) {
      uint32_t a = address + offset + b;
      uint8_t seen = static_cast<uint8_t>(word >> (8 * b));
      if (!known_[a] || seen == vm_[a]) continue;
      if (wrong++ < 3) {
        c_.expect(false, what + ": vector memory byte " + hex_text(a) + " reads " + hex_text(seen) + ", expected " +
                             hex_text(vm_[a]));
      }
    }
  }
  if (wrong > 3) c_.expect(false, what + ": " + std::to_string(wrong) + " wrong bytes in all");
  c_.expect(true, what);
}

bool DmaTest::accepted(unsigned channel, const DmaDescriptor& d, const std::string& what) {
  uint32_t last = d.axi_addr + (d.rows - 1) * d.axi_pitch + d.row_len - 1;
  ranges_.push_back({d.axi_addr, last, channel});
  c_.expect_write(kRegIrqStatus, kIrqDescriptorRefused, kRespOkay, "IRQ_STATUS clear");
  unsigned code = 0;
  unsigned resp = c_.push(channel, d, code);
  bool ok = c_.expect(resp == kRespOkay && code == 0, what + ": push answered resp " + std::to_string(resp) +
                                                          " with code " + std::to_string(code) + ", expected OKAY and 0");
  c_.expect_read(kRegIrqStatus, kIrqDescriptorRefused, 0, what + ": IRQ_STATUS refused bit after an accepted push");
  uint32_t status = c_.read_value(channel_register(channel, kChannelStatus));
  c_.expect((status & 0x3) <= 2, what + ": STATUS " + hex_text(status) + " counts more than two queued descriptors");
  return ok;
}

void DmaTest::refused(unsigned channel, const Refusal& r) {
  const std::string what = r.what;
  uint32_t before = c_.read_value(channel_register(channel, kChannelStatus));
  c_.expect_write(kRegIrqStatus, kIrqDescriptorRefused, kRespOkay, "IRQ_STATUS clear");
  unsigned code = 0;
  unsigned resp = c_.push(channel, r.descriptor, code);
  c_.expect(resp == kRespSlverr && code == r.code, what + ": push answered resp " + std::to_string(resp) + " with code " +
                                                       std::to_string(code) + ", expected SLVERR and " +
                                                       std::to_string(r.code));
  c_.expect_read(kRegIrqStatus, kIrqDescriptorRefused, kIrqDescriptorRefused, what + ": IRQ_STATUS refused bit");
  uint32_t after = c_.read_value(channel_register(channel, kChannelStatus));
  c_.expect((after & 0xFF0F) == (before & 0xFF0F), what + ": channel STATUS " + hex_text(before) + " became " +
                                                       hex_text(after));
}

bool DmaTest::wait_all_idle(uint64_t limit) {
  for (unsigned channel = 0; channel < 4; ++channel)
    if (!wait_channel_idle(h_, channel, limit)) return false;
  return true;
}

void DmaTest::axi_speed(bool quick) {
  AxiMemoryConfig config;
  if (quick) {
    config.ar_ready_percent = config.aw_ready_percent = config.w_ready_percent = 100;
    config.r_valid_percent = config.b_valid_percent = 100;
    config.read_latency_min = config.read_latency_max = 3;
    config.write_latency_min = config.write_latency_max = 2;
  }
  h_.axi.configure(config);
}

// ACCEPTED SHAPES
// Zero pitches, rows across 4 KiB on AXI, a window that ends on the last
// byte below the context areas, the largest ROW_LEN and the largest ROWS.
bool DmaTest::shapes() {
  struct Shape {
    const char* what;
    unsigned channel;
    DmaDescriptor d;
  };
  const Shape list[] = {
      {"AXI_PITCH zero", 0, {kAxiSource + 0x0000, 0x08000, 48, 3, 0, 64, 0}},
      {"VM_PITCH zero to AXI", 1, {kAxiOut + 0x0000, 0x08000, 32, 3, 0x1000, 0, 1}},
      {"rows across 4 KiB from AXI", 2, {kAxiSource + 0x0FC0, 0x09000, 256, 2, 0x1000, 0x100, 0}},
      {"window ending below the context areas", 3, {kAxiSource + 0x3000, 0x3BF00, 256, 1, 0, 0, 0}},
      {"ROW_LEN 65520", 0, {kAxiSource + 0x10000, 0x10000, 65520, 1, 0, 0, 0}},
      {"rows across 4 KiB to AXI", 2, {kAxiOut + 0x10F80, 0x10000, 512, 2, 0x2000, 0x200, 1}},
      {"ROWS 65535 to AXI", 1, {kAxiOut + 0x100000, 0x0A000, 16, 65535, 16, 0, 1}},
  };
  for (const Shape& s : list) {
    uint64_t start = h_.cycle();
    if (!accepted(s.channel, s.d, s.what)) continue;
    if (!wait_channel_idle(h_, s.channel, 2000000)) return false;
    std::printf("dma_host_descriptors: %s took %llu cycles\n", s.what, static_cast<unsigned long long>(h_.cycle() - start));
    expect_moved(s.d);
  }
  check_vm(0x08000, 0x200, "AXI_PITCH zero");
  check_vm(0x09000, 0x200, "rows across 4 KiB");
  check_vm(0x3BE00, 0x300, "window ending below the context areas");
  check_vm(0x10000, 0x10100, "ROW_LEN 65520");
  return !h_.failed();
}

// REFUSALS
// Reads are held, so that the blocking descriptor on channel 0 keeps its
// window while every other push is made.
bool DmaTest::refusals() {
  h_.axi.hold_reads(true);
  unsigned finished_before[4];
  for (unsigned channel = 0; channel < 4; ++channel) finished_before[channel] = finished(channel);
  const DmaDescriptor blocker = {kAxiSource + 0x20000, 0x20000, 16, 2, 16, 0x100, 0};   // window 0x20000 to 0x2010F
  if (!accepted(0, blocker, "blocking descriptor")) return !h_.failed();
  h_.run(50);
  c_.expect_read(kDmaStatus, 0x1, 0, "DMA_STATUS IDLE with a read burst waiting for arready");

  const uint32_t R = kAxiRefused;
  const Refusal list[] = {
      {"window in the gap between another channel's rows", {R + 0x000, 0x20080, 16, 1, 0, 0, 0}, 2},
      {"last 16 bytes of another channel's window", {R + 0x100, 0x20100, 16, 1, 0, 0, 0}, 2},
      {"window around another channel's window", {R + 0x200, 0x1FFF0, 0x200, 1, 0, 0, 0}, 2},
      {"first 16 bytes of another channel's window, to AXI", {R + 0x400, 0x20000, 16, 1, 0, 0, 1}, 2},
      {"context area of slot 0", {R + 0x500, 0x3C000, 16, 1, 0, 0, 0}, 2},
      {"context area of slot 1", {R + 0x600, 0x3E000, 16, 1, 0, 0, 0}, 2},
      {"window ending on the first context byte", {R + 0x700, 0x3BFF0, 32, 1, 0, 0, 0}, 2},
      {"last 16 bytes of slot 1's context area", {R + 0x800, 0x3FFF0, 16, 1, 0, 0, 0}, 2},
      {"strided window whose second row lies past the end", {R + 0x900, 0x3BF00, 16, 2, 0, 0x4100, 0}, 3},
      {"AXI_ADDR not a multiple of 16", {R + 0xA08, 0x21000, 16, 1, 0, 0, 0}, 3},
      {"VM_ADDR not a multiple of 16", {R + 0xB00, 0x21008, 16, 1, 0, 0, 0}, 3},
      {"ROW_LEN not a multiple of 16", {R + 0xC00, 0x21000, 24, 1, 0, 0, 0}, 3},
      {"AXI_PITCH not a multiple of 16", {R + 0xD00, 0x21000, 16, 2, 0x18, 0x20, 0}, 3},
      {"VM_PITCH not a multiple of 16", {R + 0xE00, 0x21000, 16, 2, 0x20, 0x18, 0}, 3},
      {"ROW_LEN zero", {R + 0xF00, 0x21000, 0, 1, 0, 0, 0}, 3},
      {"ROWS zero", {R + 0x1000, 0x21000, 16, 0, 0, 0, 0}, 3},
      {"ROW_LEN zero, to AXI", {R + 0x1100, 0x21000, 0, 1, 0, 0, 1}, 3},
      {"VM_ADDR at the end of vector memory", {R + 0x1200, 0x40000, 16, 1, 0, 0, 0}, 3},
      {"VM_ADDR far past the end", {R + 0x1300, 0x7FFF0, 16, 1, 0, 0, 0}, 3},
      {"window past the end from the context area", {R + 0x1400, 0x3FFF0, 32, 1, 0, 0, 0}, 3},
      {"VM_PITCH of 256 KiB", {R + 0x1500, 0x01000, 16, 2, 0, 0x40000, 0}, 3},
      {"window past 4 GiB", {R + 0x1600, 0x01000, 16, 2, 0, 0xFFFFF000, 0}, 3},
      {"largest ROWS, ROW_LEN and VM_PITCH", {R + 0x1700, 0x00000, 65520, 65535, 0, 65520, 0}, 3},
      {"ROW_LEN of 65536 inside vector memory", {R + 0x1800, 0x01000, 0x10000, 1, 0, 0, 0}, 3},
      {"ROWS of 65536 on one vector-memory row", {R + 0x1900, 0x01000, 16, 0x10000, 0, 0, 0}, 3},
      {"AXI_PITCH of 65536", {R + 0x1A00, 0x01000, 16, 2, 0x10000, 16, 0}, 3},
      {"VM_PITCH of 65536 with one row", {R + 0x1B00, 0x01000, 16, 1, 0, 0x10000, 0}, 3},
  };
  for (const Refusal& r : list) refused(1, r);

  // Windows that touch but do not overlap, and an overlap on the same channel.
  const DmaDescriptor after_blocker = {kAxiSource + 0x21000, 0x20110, 16, 1, 0, 0, 0};
  const DmaDescriptor before_blocker = {kAxiSource + 0x22000, 0x1FFF0, 16, 1, 0, 0, 0};
  const DmaDescriptor same_channel = {kAxiSource + 0x23000, 0x20000, 16, 1, 0, 0, 0};
  accepted(2, after_blocker, "window starting right after another channel's window");
  accepted(3, before_blocker, "window ending right before another channel's window");
  accepted(0, same_channel, "overlap on the same channel");

  // FENCE
  // Every descriptor above waits on the held reads, so a fenced descriptor
  // to AXI must not start a burst.
  const DmaDescriptor fenced = {kAxiOut + 0x300000, 0x23000, 64, 1, 0, 0, 3};
  fence_first_ = fenced.axi_addr;
  fence_last_ = fenced.axi_addr + 63;
  accepted(3, fenced, "fenced descriptor behind held ones");
  h_.run(300);
  c_.expect(fence_bursts_ == 0, "the fenced descriptor started " + std::to_string(fence_bursts_) +
                                    " bursts before the descriptors accepted ahead of it finished");

  // QUEUE FULL
  // The spec gives a queue of two. Whether the blocking descriptor still
  // counts once it has started is left open, so one more push may be taken.
  std::vector<DmaDescriptor> extra;
  unsigned code = 0, resp = 0;
  for (uint32_t k = 0; k < 3; ++k) {
    DmaDescriptor d = {kAxiSource + 0x24000 + 0x100 * k, 0x22000 + 0x100 * k, 16, 1, 0, 0, 0};
    ranges_.push_back({d.axi_addr, d.axi_addr + 15, 0});
    c_.expect_write(kRegIrqStatus, kIrqDescriptorRefused, kRespOkay, "IRQ_STATUS clear");
    resp = c_.push(0, d, code);
    if (resp != kRespOkay || code != 0) break;
    extra.push_back(d);
  }
  c_.expect(extra.size() <= 1, "channel 0 took " + std::to_string(2 + extra.size()) + " descriptors with reads held");
  c_.expect(resp == kRespSlverr && code == 1, "push to the full queue answered resp " + std::to_string(resp) +
                                                  " with code " + std::to_string(code) + ", expected SLVERR and 1");
  c_.expect_read(kRegIrqStatus, kIrqDescriptorRefused, kIrqDescriptorRefused, "IRQ_STATUS after the full-queue push");
  std::printf("dma_host_descriptors: channel 0 took %zu descriptors before a push was refused as full, STATUS %s\n",
              2 + extra.size(), hex_text(c_.read_value(channel_register(0, kChannelStatus))).c_str());

  // RELEASE
  h_.axi.hold_reads(false);
  if (!wait_all_idle(200000)) return false;
  expect_moved(blocker);
  expect_moved(same_channel);
  for (const DmaDescriptor& d : extra) expect_moved(d);
  expect_moved(after_blocker);
  expect_moved(before_blocker);
  expect_moved(fenced);
  c_.expect(fence_bursts_ > 0, "the fenced descriptor never ran");
  const unsigned taken[4] = {2 + static_cast<unsigned>(extra.size()), 0, 1, 2};
  for (unsigned channel = 0; channel < 4; ++channel) {
    unsigned now = finished(channel);
    c_.expect(now == ((finished_before[channel] + taken[channel]) & 0xFF),
              "channel " + std::to_string(channel) + " finished count " + std::to_string(now) + ", expected " +
                  std::to_string((finished_before[channel] + taken[channel]) & 0xFF));
  }
  check_vm(0x1FF00, 0x2300, "windows around the blocking descriptor");
  check_vm(0x00000, 0x2000, "targets of refused wrapping windows");
  check_vm(0x3BE00, 0x300, "below and into the context area of slot 0");
  check_vm(0x3E000, 0x100, "context area of slot 1");
  check_vm(0x3FF00, 0x100, "end of the context area of slot 1");

  // The released window is free for another channel.
  accepted(1, blocker, "the blocking descriptor's window after it finished");
  if (!wait_all_idle(20000)) return false;
  expect_moved(blocker);
  check_vm(0x20000, 0x200, "window taken again");
  return !h_.failed();
}

// QUIESCE
// Once DMA_STATUS reads idle no burst may start, and the channel keeps its
// work until QUIESCE is cleared.
bool DmaTest::quiesce() {
  AxiMemoryConfig slow;
  slow.read_latency_min = 20;
  slow.read_latency_max = 40;
  h_.axi.configure(slow);
  const DmaDescriptor d = {kAxiSource + 0x30000, 0x24000, 4096, 4, 4096, 4096, 0};
  uint64_t reads_before = read_bursts_;
  if (!accepted(2, d, "descriptor to quiesce")) return !h_.failed();
  if (!h_.run_until([&] { return read_bursts_ >= reads_before + 2; }, 5000, "two read bursts")) return false;
  fewest_reads_ = h_.axi.reads_outstanding();
  uint32_t dma_status = c_.read_value(kDmaStatus);
  if (fewest_reads_ > 0) c_.expect((dma_status & 1) == 0, "DMA_STATUS IDLE set with AXI reads outstanding");

  unsigned finished_before = finished(2);
  c_.expect_write(kDmaCtrl, 1, kRespOkay, "DMA_CTRL QUIESCE");
  uint64_t start = h_.cycle();
  for (;;) {
    if ((c_.read_value(kDmaStatus) & 1) != 0) break;
    if (h_.failed()) return false;
    if (h_.cycle() - start > 5000) return h_.fail("DMA_STATUS IDLE never set after QUIESCE");
  }
  uint64_t reads = read_bursts_, writes = write_bursts_;
  valid_seen_ = false;
  h_.run(500);
  c_.expect(read_bursts_ == reads && write_bursts_ == writes && !valid_seen_,
            "a burst was started or offered while quiesced and idle");
  uint32_t status = c_.read_value(channel_register(2, kChannelStatus));
  c_.expect((status & 0x7) != 0 && (status >> 8 & 0xFF) == finished_before,
            "channel 2 STATUS " + hex_text(status) + " while quiesced, expected its descriptor still held");
  c_.expect_read(kDmaStatus, 0x1, 1, "DMA_STATUS IDLE while quiesced");
  c_.expect_write(kDmaCtrl, 0, kRespOkay, "DMA_CTRL clear");
  if (!wait_channel_idle(h_, 2, 100000)) return false;
  expect_moved(d);
  check_vm(0x24000, 0x4000, "quiesced descriptor");
  axi_speed(true);
  return !h_.failed();
}

// FINISHED COUNT
// 258 descriptors on one channel wrap the count of bits 15:8, and a
// finished descriptor sets IRQ_STATUS bit 4.
bool DmaTest::finished_count() {
  const DmaDescriptor d = {kAxiSource + 0x40000, 0x28000, 16, 1, 0, 0, 0};
  ranges_.push_back({d.axi_addr, d.axi_addr + 15, 3});
  unsigned before = finished(3);
  c_.expect_write(kRegIrqStatus, kIrqAll, kRespOkay, "IRQ_STATUS clear");
  unsigned pushes = 0, full = 0;
  while (pushes < 258 && !h_.failed()) {
    unsigned code = 0;
    unsigned resp = c_.push(3, d, code);
    if (resp == kRespOkay && code == 0) {
      ++pushes;
    } else {
      c_.expect(code == 1 && resp == kRespSlverr, "push " + std::to_string(pushes) + " answered resp " +
                                                       std::to_string(resp) + " with code " + std::to_string(code));
      if (code != 1 || ++full > 1000) break;
      h_.run(10);
    }
  }
  if (!wait_channel_idle(h_, 3, 20000)) return false;
  expect_moved(d);
  unsigned now = finished(3);
  c_.expect(now == ((before + pushes) & 0xFF), "finished count " + std::to_string(now) + " after " +
                                                   std::to_string(pushes) + " descriptors from " + std::to_string(before));
  c_.expect_read(kRegIrqStatus, kIrqDescriptorDone | kIrqFault | kIrqDone, kIrqDescriptorDone,
                 "IRQ_STATUS after finished descriptors");
  std::printf("dma_host_descriptors: %u descriptors finished on channel 3, %u pushes found the queue full\n", pushes, full);
  check_vm(0x28000, 0x10, "repeated descriptor");
  return !h_.failed();
}

// WRITE ERROR
// An error response to a write burst stops the channel until STATUS.error
// is written with one.
bool DmaTest::write_error() {
  h_.axi.add_error_range(kAxiFailing + 0x100, kAxiFailing + 0x1FF);
  for (uint32_t k = 0; k < 0x200; ++k) h_.axi_undefined.insert(kAxiFailing + k);
  const DmaDescriptor failing = {kAxiFailing, 0x08000, 512, 1, 0, 0, 1};
  c_.expect_write(kRegIrqStatus, kIrqAll, kRespOkay, "IRQ_STATUS clear");
  if (!accepted(1, failing, "descriptor that meets a write error")) return !h_.failed();
  uint64_t start = h_.cycle();
  uint32_t status = 0;
  for (;;) {
    status = c_.read_value(channel_register(1, kChannelStatus));
    if (status & 0x8) break;
    if (h_.failed()) return false;
    if (h_.cycle() - start > 20000) return h_.fail("channel 1 never reported the write error, STATUS " + hex_text(status));
  }
  h_.run(100);
  status = c_.read_value(channel_register(1, kChannelStatus));
  c_.expect((status & 0x7) == 0, "channel 1 STATUS " + hex_text(status) + " after the error, descriptor still held");
  c_.expect_read(kRegIrqStatus, 1u << 5, 1u << 5, "IRQ_STATUS DMA error bit after a write error");
  uint32_t error_address = c_.read_value(channel_register(1, kChannelErrorAddress));
  c_.expect(error_address % 16 == 0 && error_address >= kAxiFailing && error_address <= kAxiFailing + 0x1F0 &&
                error_address + 255 >= kAxiFailing + 0x100,
            "ERR_ADDR " + hex_text(error_address) + " is no burst that meets the error range");
  c_.write(channel_register(1, kChannelErrorAddress), 0);
  c_.expect_read(channel_register(1, kChannelErrorAddress), ~0u, error_address, "ERR_ADDR after a write to it");

  // REFUSED UNTIL CLEARED
  const DmaDescriptor later = {kAxiOut + 0x200000, 0x08000, 64, 1, 0, 0, 1};
  refused(1, {"push to the stopped channel", later, 4});
  c_.expect_write(channel_register(1, kChannelStatus), 0, kRespOkay, "channel 1 STATUS write of zero");
  c_.expect_read(channel_register(1, kChannelStatus), 0x8, 0x8, "channel 1 error bit after a write of zero");
  uint32_t other = c_.read_value(channel_register(0, kChannelStatus));
  c_.expect_write(channel_register(0, kChannelStatus), 0x8, kRespOkay, "channel 0 STATUS error clear");
  c_.expect_read(channel_register(0, kChannelStatus), 0xFF0F, other, "channel 0 STATUS after an error clear with no error");
  c_.expect_read(channel_register(1, kChannelStatus), 0x8, 0x8, "channel 1 error bit after channel 0's clear");
  c_.expect_write(channel_register(1, kChannelStatus), 0x8, kRespOkay, "channel 1 STATUS error clear");
  c_.expect_read(channel_register(1, kChannelStatus), 0x8, 0, "channel 1 error bit after its clear");
  h_.axi.clear_error_ranges();
  if (accepted(1, later, "push after the error was cleared")) {
    if (!wait_channel_idle(h_, 1, 20000)) return false;
    expect_moved(later);
  }
  return !h_.failed();
}

// KERNEL PUSHES
// A refused dma.go sets IRQ_STATUS bit 6 and a finished one bit 4. The
// model gives the result codes, which the lock-step engine compares.
bool DmaTest::kernel_pushes() {
  fill_axi(kAxiSource + 0x50000, 64);
  const DmaDescriptor misaligned = {kAxiSource + 0x50000, 0x2A008, 64, 1, 0, 0, 0};
  const DmaDescriptor good = {kAxiSource + 0x50000, 0x2A000, 64, 1, 0, 0, 0};
  ranges_.push_back({good.axi_addr, good.axi_addr + 63, 2});
  Program p;
  stage_descriptor(p, misaligned);
  p.s0(dma_go(r1, 2)).end();
  stage_descriptor(p, good);
  p.s0(dma_go(r2, 2)).end();
  pad(p, 3);
  p.s0(dma_wait(r3, 2)).end();
  p.s0(lui(r20, kVmResults)).end();
  pad(p, 1);
  p.ls(sw(r1, r20, 0)).end();
  p.ls(sw(r2, r20, 4)).end();
  p.ls(sw(r3, r20, 8)).end();
  p.s0(done()).end();
  p.finish();
  if (!h_.load_program(0, 0, p.words())) return false;
  if (!check_program(h_, 1000)) return false;
  c_.expect_write(kRegIrqStatus, kIrqAll, kRespOkay, "IRQ_STATUS clear");
  if (!h_.start_kernel(0, 0)) return false;
  if (!h_.run_until([&] { return h_.done_events == 1; }, 20000, "the kernel's done")) return false;
  if (!h_.finish_kernel()) return false;
  if (!wait_channel_idle(h_, 2, 20000)) return false;
  const uint32_t expected[3] = {3, 0, 0};
  for (unsigned k = 0; k < 3; ++k)
    c_.expect_read(kVmBase + kVmResults + 4 * k, ~0u, expected[k], "kernel result " + std::to_string(k));
  c_.expect_read(kRegIrqStatus, kIrqAll, kIrqDone | kIrqDescriptorDone | kIrqDescriptorRefused,
                 "IRQ_STATUS after a refused and a finished dma.go");
  return h_.compare_vm(0x2A000, 0x80) && h_.compare_vm(kVmResults, 12);
}

bool DmaTest::run() {
  eager_host(h_);
  axi_speed(true);
  h_.cycle_observer = [this] { watch(); };

  fill_axi(kAxiSource, 0x60000);
  if (!fill(0x00000, 0x2000, false) || !fill(0x08000, 0x2000, false) || !fill(0x0A000, 0x100, true) ||
      !fill(0x1FF00, 0x100, true) || !fill(0x20000, 0x4000, false) || !fill(0x24000, 0x4000, false) ||
      !fill(0x28000, 0x100, true) || !fill(0x2A000, 0x100, true) || !fill(0x3BE00, 0x300, true) ||
      !fill(0x3E000, 0x100, true) || !fill(0x3FF00, 0x100, true)) {
    return false;
  }

  if (!shapes() || !refusals() || !quiesce() || !finished_count() || !write_error() || !kernel_pushes()) return false;
  h_.cycle_observer = nullptr;
  std::printf("dma_host_descriptors: %llu read and %llu write bursts watched\n",
              static_cast<unsigned long long>(read_bursts_), static_cast<unsigned long long>(write_bursts_));
  if (!h_.compare_axi()) return false;
  return c_.finish("dma_host_descriptors");
}

// Host descriptors at the limits of each field and every refusal code,
// checked against the DMA section: the response, the result code, the
// refused and done interrupt bits, the queue count, the finished count and
// the data. The model has no host channel, so the data expected of a host
// descriptor is computed here from the row formulas; the kernel section
// runs in lock-step with the model.
bool dma_host_descriptors(Harness& h) {
  DmaTest test(h);
  bool ok = test.run();
  h.cycle_observer = nullptr;
  return ok;
}

RegisterTest register_dma_host_descriptors("dma_host_descriptors", dma_host_descriptors);

}  // namespace

}  // namespace tb
