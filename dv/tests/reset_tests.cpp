#include <cstdio>
#include <map>
#include <set>

#include "directed.h"
#include "preempt_common.h"

namespace tb {

namespace {

// Starts the main path and asserts reset once the wanted AXI traffic is in
// flight, with host accesses outstanding beside it.
bool reset_during(Harness& h, const MainPath& path, bool writes, unsigned reset_cycles) {
  if (!prepare_main_path(h, path)) return false;
  if (!h.load_program(0, 0, build_main_path(path))) return false;
  if (!h.start_kernel(0, 0)) return false;

  std::vector<std::shared_ptr<HostAccess>> traffic;
  bool in_flight = false;
  for (uint64_t k = 0; k < 60000 && !h.failed(); ++k) {
    if (h.host.idle()) {
      uint32_t address = kVmBase + 0x8000 + 4 * static_cast<uint32_t>(h.rng() % 256);
      traffic.push_back(h.rng() & 1 ? h.host.write(address, static_cast<uint32_t>(h.rng())) : h.host.read(address));
    }
    h.step();
    in_flight = writes ? h.axi.writes_outstanding() > 0 : h.axi.reads_outstanding() > 0;
    if (in_flight && !h.host.idle()) break;
  }
  if (h.failed()) return false;
  if (!in_flight) return h.fail(std::string("no AXI ") + (writes ? "write" : "read") + " burst ever in flight");

  h.set_reset(true);
  h.run(reset_cycles);
  bool aborted = false;
  for (const auto& access : traffic) aborted = aborted || access->aborted;
  if (!aborted) return h.fail("no host access was in flight at reset");
  h.set_reset(false);

  // The AXI memory keeps what the interrupted DMA wrote, and so must the
  // reference copy.
  h.reference_image = h.axi_image;
  return !h.failed();
}

bool reset_mid_traffic(Harness& h) {
  AxiMemoryConfig slow;
  slow.read_latency_min = 8;
  slow.read_latency_max = 40;
  slow.write_latency_min = 8;
  slow.write_latency_max = 40;
  h.axi.configure(slow);

  MainPath first;
  first.axi_out = 0x80200000;
  if (!reset_during(h, first, false, 6)) return false;
  MainPath second;
  second.axi_out = 0x80300000;
  if (!reset_during(h, second, true, 3)) return false;

  h.axi.configure(AxiMemoryConfig());
  MainPath last;
  last.axi_out = 0x80400000;
  return prepare_main_path(h, last) && run_main_path(h, last);
}

// AXI4-Lite accesses presented in the first cycle after rst_ni rises.
bool first_access_after_reset(Harness& h) {
  eager_host(h);

  for (unsigned round = 0; round < 2; ++round) {
    h.set_reset(true);
    h.run(4);
    uint32_t entry = 0x1ABC - 0x111 * round;
    auto write = round == 0 ? h.host.write(kRegEntry1, entry) : nullptr;
    auto read = h.host.read(kRegId);
    h.set_reset(false);
    uint64_t released = h.cycle();
    if (!h.run_until([&] { return (!write || write->complete) && read->complete; }, 200, "first accesses")) {
      return false;
    }
    if (read->issued_at != released || (write && write->issued_at != released)) {
      return h.fail("an access was not presented in the first cycle after reset");
    }
    if (read->resp != kRespOkay || read->data != 0x50445350) {
      return h.fail("first read of ID: resp " + std::to_string(read->resp) + " data " + std::to_string(read->data));
    }
    if (write) {
      if (write->resp != kRespOkay) return h.fail("first write of ENTRY1: resp " + std::to_string(write->resp));
      uint32_t value = 0;
      if (!h.read32(kRegEntry1, value)) return false;
      if ((value & 0x1FFF) != entry) return h.fail("ENTRY1 reads " + std::to_string(value) + " after the first write");
    }
  }
  uint32_t version = 0;
  if (!h.read32(kRegVersion, version)) return false;
  if (version != 0x00010000) return h.fail("VERSION reads " + std::to_string(version));
  return true;
}

// CORE RESET WITH A KERNEL, DMA BOTH WAYS AND HOST-WINDOW TRAFFIC
// The kernel loads row i of its region and stores twice its lanes to row
// i + 1. The host DMA reads AXI into one window and writes another window
// to AXI, and the host reads and writes its own region. Reset comes while
// the kernel runs, both DMA directions have bursts outstanding and a host
// access is in flight, and the AXI memory and host models reset with the
// core. Afterwards every tracked byte must hold its value from before the
// reset: a kernel byte only if its store was seen before the reset cycle, a
// host-window byte only if its write was answered (one taken but not
// answered may or may not have landed, one not taken must not), and a byte of the aborted read window either its
// old value or the AXI data. The first accesses after reset go in its first
// cycle on both host channels, and every other port is used right behind.
constexpr uint32_t kKernelRegion = 0x8000;
constexpr unsigned kKernelRows = 600;
constexpr uint32_t kReadWindow = 0x20000;      // AXI to vector memory
constexpr uint32_t kWriteWindow = 0x24000;     // vector memory to AXI
constexpr uint32_t kHostRegion = 0x28000;
constexpr uint32_t kHostBytes = 0x400;
constexpr uint32_t kQuietRegion = 0x2C000;     // only the kernel after the reset touches it
constexpr uint32_t kQuietBytes = 0x400;
constexpr uint32_t kLaterWindow = 0x30000;     // read window of the DMA after the reset
constexpr uint32_t kWindowBytes = 0x1000;
constexpr uint32_t kAxiRead = 0x80000000;
constexpr uint32_t kAxiWrite = 0x80100000;
constexpr uint32_t kAxiLater = 0x80200000;
constexpr uint32_t kAxiLaterOut = 0x80300000;

std::vector<uint32_t> row_kernel(unsigned rows) {
  using namespace pds::assembler;
  Program p;
  Label last;
  p.s0(lui(r1, kKernelRegion)).end();
  p.s0(loopi(0, rows, last)).end();
  p.ls(vld(v1, r1, 0)).end();
  pad(p, 4);
  p.alu(vadd(v2, v1, v1)).end();
  pad(p, 1);
  p.bind(last);
  p.bundle().s0(addi(r1, r1, 64)).ls(vst(v2, r1, 32)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// A load in the first bundle and a store in the second, both outside the
// bytes that the DMA after the reset reads.
std::vector<uint32_t> after_reset_kernel() {
  using namespace pds::assembler;
  Program p;
  p.bundle().s0(lui(r1, kQuietRegion + 0x200)).ls(vld_ext(v1, r0, static_cast<int32_t>(kQuietRegion))).end();
  p.ls(sw(r1, r1, 0)).end();
  pad(p, 3);
  p.ls(vst(v1, r1, 32)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

void push_descriptor(Harness& h, unsigned channel, const DmaDescriptor& d) {
  uint32_t base = kDmaChannelBase + 0x40 * channel;
  const uint32_t fields[7] = {d.axi_addr, d.vm_addr, d.row_len, d.rows, d.axi_pitch, d.vm_pitch, d.flags};
  for (unsigned k = 0; k < 7; ++k) h.host.write(base + 4 * k, fields[k]);
  h.host.write(base + 0x1C, 1);
}

bool reset_core_mid_traffic(Harness& h) {
  std::vector<uint32_t> kernel = row_kernel(kKernelRows);
  std::vector<uint32_t> later_kernel = after_reset_kernel();
  if (!h.load_program(0, 0, kernel) || !h.load_program(1, 0, later_kernel)) return false;
  uint32_t kernel_bytes = 64 * (kKernelRows + 1);
  if (!dma_fill_vm(h, kKernelRegion, kernel_bytes) || !dma_fill_vm(h, kReadWindow, kWindowBytes) ||
      !dma_fill_vm(h, kWriteWindow, kWindowBytes) || !dma_fill_vm(h, kQuietRegion, kQuietBytes) ||
      !fill_vm(h, kHostRegion, kHostBytes)) {
    return false;
  }
  if (!check_program(h, 20000) || !check_program(h, 100, 1, 0)) return false;
  for (uint32_t k = 0; k < kWindowBytes; ++k) {
    uint8_t value = static_cast<uint8_t>(h.rng());
    h.axi_image.write(kAxiRead + k, value);
    h.reference_image.write(kAxiRead + k, value);
  }

  // expected bytes, and the values a byte may hold besides its own
  std::vector<uint8_t> expected(h.model().vmem());
  std::map<uint32_t, std::set<uint8_t>> either;
  h.store_observer = [&](uint32_t address, const pds::VReg& data, uint64_t bytes) {
    for (unsigned k = 0; k < pds::kVectorBytes; ++k)
      if (bytes >> k & 1) expected[(address + k) % pds::kVmBytes] = data[k];
  };

  AxiMemoryConfig slow;
  slow.read_latency_min = 8;
  slow.read_latency_max = 40;
  slow.write_latency_min = 8;
  slow.write_latency_max = 40;
  h.axi.configure(slow);

  // TRAFFIC
  push_descriptor(h, 0, {kAxiRead, kReadWindow, 256, kWindowBytes / 256, 256, 256, 0});
  push_descriptor(h, 1, {kAxiWrite, kWriteWindow, 256, kWindowBytes / 256, 256, 256, 1});
  if (!h.run_until([&] { return h.host.idle(); }, 4000, "the DMA pushes")) return false;
  if (!h.start_kernel(0, 0)) return false;
  struct HostWrite {
    std::shared_ptr<HostAccess> access;
    uint32_t address;
  };
  std::vector<HostWrite> host_writes;
  std::vector<std::shared_ptr<HostAccess>> host_reads;
  bool ready = false;
  for (uint64_t k = 0; k < 200000 && !h.failed() && !ready; ++k) {
    if (h.host.idle()) {
      uint32_t address = kHostRegion + 4 * static_cast<uint32_t>(h.rng() % (kHostBytes / 4));
      if (h.rng() & 1) host_writes.push_back({h.host.write(kVmBase + address, static_cast<uint32_t>(h.rng())), address});
      else host_reads.push_back(h.host.read(kVmBase + address));
    }
    h.step();
    bool write_in_flight = !host_writes.empty() && host_writes.back().access->accepted_at != 0 &&
                           !host_writes.back().access->complete;
    ready = h.issues > 300 && h.kernel_running() && h.axi.reads_outstanding() > 0 && h.axi.writes_outstanding() > 0 &&
            write_in_flight;
  }
  if (h.failed()) return false;
  if (!ready) return h.fail("never had a kernel, both DMA directions and a taken host-window write in flight together");
  if (h.done_events) return h.fail("the kernel ended before the reset");

  // RESET
  uint64_t stores_seen = h.lockstep().bundles_checked();
  h.set_reset(true);
  h.store_observer = nullptr;
  h.run(4);
  if (h.failed()) return false;
  unsigned pending_writes = 0;
  for (const HostWrite& write : host_writes) {
    uint32_t data = write.access->data;
    for (unsigned b = 0; b < 4; ++b) {
      uint8_t value = static_cast<uint8_t>(data >> (8 * b));
      if (write.access->complete) {
        expected[write.address + b] = value;
        either.erase(write.address + b);
      } else if (write.access->accepted_at != 0) {
        either[write.address + b].insert(value);
        ++pending_writes;
      }
    }
  }
  // deliberate test bug: the aborted read window is expected unchanged
  if (h.options().plant != "reset-window") {
    for (uint32_t k = 0; k < kWindowBytes; ++k) either[kReadWindow + k].insert(h.axi_image.read(kAxiRead + k));
  }

  // FIRST CYCLE AFTER RESET
  eager_host(h);
  AxiMemoryConfig quick;
  quick.ar_ready_percent = quick.aw_ready_percent = quick.w_ready_percent = 100;
  quick.r_valid_percent = quick.b_valid_percent = 100;
  h.axi.configure(quick);
  auto start = h.host.write(kRegStart, 1);
  auto id = h.host.read(kRegId);
  uint32_t host_byte = kReadWindow + 4 * static_cast<uint32_t>(h.rng() % (kWindowBytes / 4));
  uint32_t host_value = static_cast<uint32_t>(h.rng());
  auto window_write = h.host.write(kVmBase + host_byte, host_value);
  auto window_read = h.host.read(kVmBase + kQuietRegion);
  uint32_t bank_value = static_cast<uint32_t>(h.rng());
  auto bank_write = h.host.write(kBank0Base + 4 * 0x1000, bank_value);
  push_descriptor(h, 2, {kAxiLater, kLaterWindow, 256, 4, 256, 256, 0});
  push_descriptor(h, 3, {kAxiLaterOut, kQuietRegion, 256, 2, 256, 256, 1});
  for (uint32_t k = 0; k < 1024; ++k) {
    uint8_t value = static_cast<uint8_t>(h.rng());
    h.axi_image.write(kAxiLater + k, value);
    h.reference_image.write(kAxiLater + k, value);
  }

  h.set_reset(false);
  uint64_t released = h.cycle();
  h.reference_image = h.axi_image;
  for (uint32_t k = 0; k < 0x200; ++k) h.reference_image.write(kAxiLaterOut + k, expected[kQuietRegion + k]);
  pds::Model& model = h.model();
  model.vmem() = expected;
  model.load_bank(0, 0, kernel);
  model.load_bank(1, 0, later_kernel);
  model.load_bank(0, 0x1000, {bank_value});
  model.start(1, 0);
  for (unsigned b = 0; b < 4; ++b) {
    expected[host_byte + b] = static_cast<uint8_t>(host_value >> (8 * b));
    model.vm(host_byte + b) = expected[host_byte + b];
    either.erase(host_byte + b);
  }

  if (!h.run_until([&] { return start->complete && id->complete && window_write->complete && window_read->complete &&
                               bank_write->complete && h.host.idle(); },
                   4000, "the accesses after reset")) {
    return false;
  }
  if (start->issued_at != released || id->issued_at != released) {
    return h.fail("the START write and ID read were not presented in the first cycle after reset");
  }
  for (const auto& access : {start, id, window_write, window_read, bank_write}) {
    if (access->resp != kRespOkay) return h.fail("an access after reset answered resp " + std::to_string(access->resp));
  }
  if (id->data != 0x50445350) return h.fail("ID read in the first cycle after reset: " + hex_text(id->data));
  uint32_t quiet_word = 0;
  for (unsigned b = 0; b < 4; ++b) quiet_word |= uint32_t(expected[kQuietRegion + b]) << (8 * b);
  if (window_read->data != quiet_word) {
    return h.fail("host-window read after reset " + hex_text(window_read->data) + ", expected " + hex_text(quiet_word));
  }

  // the kernel started in the first cycle ends, and both DMA directions finish
  if (!h.run_until([&] { return h.done_events > 0; }, 20000, "the kernel started after reset")) return false;
  if (!h.finish_kernel()) return false;
  if (!wait_channel_idle(h, 2, 40000) || !wait_channel_idle(h, 3, 40000)) return false;
  for (uint32_t k = 0; k < 1024; ++k) {
    expected[kLaterWindow + k] = h.axi_image.read(kAxiLater + k);
    model.vm(kLaterWindow + k) = expected[kLaterWindow + k];
  }
  for (unsigned channel = 0; channel < 2; ++channel) {
    uint32_t status = 0;
    if (!h.read32(channel_register(channel, 0x20), status)) return false;
    if (status & 0xF) return h.fail("DMA channel " + std::to_string(channel) + " STATUS " + hex_text(status) + " after reset");
  }
  uint32_t bank_word = 0;
  if (!h.read32(kBank0Base + 4 * 0x1000, bank_word)) return false;
  if (bank_word != bank_value) return h.fail("program bank word written after reset reads " + hex_text(bank_word));

  // VECTOR MEMORY
  // The kernel's rows up to a few past its last seen store, the windows and
  // the host and quiet regions, word by word.
  std::vector<std::pair<uint32_t, uint32_t>> ranges = {
      {kKernelRegion, std::min<uint32_t>(kernel_bytes, 64 * static_cast<uint32_t>(stores_seen / 7 + 16))},
      {kReadWindow, kWindowBytes}, {kWriteWindow, kWindowBytes}, {kHostRegion, kHostBytes},
      {kQuietRegion, kQuietBytes}, {kLaterWindow, 1024}};
  unsigned either_old = 0, either_new = 0, wrong_bytes = 0;
  uint32_t last_wrong = 0;
  std::string wrong;
  for (const auto& [base, bytes] : ranges) {
    for (uint32_t offset = 0; offset < bytes; offset += 4) {
      uint32_t word = 0;
      if (!h.read32(kVmBase + base + offset, word)) return false;
      for (unsigned b = 0; b < 4; ++b) {
        uint32_t address = base + offset + b;
        uint8_t seen = static_cast<uint8_t>(word >> (8 * b));
        uint8_t want = address >= kQuietRegion && address < kQuietRegion + kQuietBytes ? model.vm(address) : expected[address];
        if (seen == want) {
          either_old += either.count(address);
          continue;
        }
        auto it = either.find(address);
        if (it != either.end() && it->second.count(seen)) {
          ++either_new;
          continue;
        }
        if (wrong_bytes < 4) {
          wrong += std::string(wrong.empty() ? "" : "; ") + hex_text(address) + " expected " + hex_text(want) +
                   (it != either.end() ? " or a value written before the reset" : "") + ", seen " + hex_text(seen);
        }
        ++wrong_bytes;
        last_wrong = address;
      }
    }
  }
  if (wrong_bytes) {
    return h.fail(std::to_string(wrong_bytes) + " vector memory bytes wrong after reset, up to " + hex_text(last_wrong) +
                  ": " + wrong + "; " + std::to_string(h.reset_stores) + " store events while rst_ni was low" +
                  (h.reset_stores ? ", the first to " + hex_text(h.first_reset_store) : ""));
  }
  if (h.reset_stores) {
    return h.fail(std::to_string(h.reset_stores) + " store events while rst_ni was low, the first to " +
                  hex_text(h.first_reset_store));
  }
  if (!h.compare_axi()) return false;
  std::printf("reset_core_mid_traffic: reset after %llu kernel bundles, %u host-window bytes taken and not answered, %u bytes of "
              "the aborted windows kept their old value and %u took new data\n",
              static_cast<unsigned long long>(stores_seen), pending_writes, either_old, either_new);
  return true;
}

RegisterTest register_reset_mid_traffic("reset_mid_traffic", reset_mid_traffic);
RegisterTest register_reset_core("reset_core_mid_traffic", reset_core_mid_traffic);
RegisterTest register_first_access("first_access_after_reset", first_access_after_reset);

}  // namespace

}  // namespace tb
