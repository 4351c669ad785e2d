#include "top_tests.h"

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
  HostConfig eager;
  eager.max_valid_delay = 0;
  eager.ready_percent = 100;
  h.host.configure(eager);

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

RegisterTest register_reset_mid_traffic("reset_mid_traffic", reset_mid_traffic);
RegisterTest register_first_access("first_access_after_reset", first_access_after_reset);

}  // namespace

}  // namespace tb
