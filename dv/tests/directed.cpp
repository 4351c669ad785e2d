#include "directed.h"

#include <cstdio>

namespace tb {

using namespace pds::assembler;

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%x", value);
  return text;
}

}  // namespace

void eager_host(Harness& h) {
  HostConfig eager;
  eager.max_valid_delay = 0;
  eager.ready_percent = 100;
  h.host.configure(eager);
}

AxiMemoryConfig always_ready_axi(unsigned read_latency) {
  AxiMemoryConfig config;
  config.ar_ready_percent = config.aw_ready_percent = config.w_ready_percent = 100;
  config.r_valid_percent = config.b_valid_percent = 100;
  config.read_latency_min = config.read_latency_max = read_latency;
  return config;
}

void stage_descriptor(Program& p, const DmaDescriptor& d) {
  const uint32_t fields[7] = {d.axi_addr, d.vm_addr, d.row_len, d.rows, d.axi_pitch, d.vm_pitch, d.flags};
  for (unsigned field = 0; field < 7; ++field) p.s0(cfgi(5, field, fields[field])).end();
}

bool wait_status(Harness& h, uint32_t mask, uint32_t value, uint64_t limit, uint32_t& status) {
  uint64_t start = h.cycle();
  for (;;) {
    if (!h.read32(kRegStatus, status)) return false;
    if ((status & mask) == value) return true;
    if (h.cycle() - start > limit) {
      return h.fail("STATUS " + hex(status) + " after " + std::to_string(limit) + " cycles, waiting for bits " +
                    hex(mask) + " = " + hex(value));
    }
    h.run(4);
  }
}

bool check_program(Harness& h, uint64_t max_bundles, unsigned slot, uint32_t entry_pc) {
  std::string error = h.dry_run(max_bundles, slot, entry_pc);
  if (!error.empty()) return h.fail("program error (test bug), " + error);
  return true;
}

bool fill_vm(Harness& h, uint32_t address, uint32_t bytes) {
  std::vector<uint32_t> words(bytes / 4);
  for (uint32_t& word : words) word = static_cast<uint32_t>(h.rng());
  return h.write_vm(address, words);
}

bool dma_fill_vm(Harness& h, uint32_t address, uint32_t bytes) {
  constexpr uint32_t kStaging = 0xA8000000;
  for (uint32_t k = 0; k < bytes; ++k) {
    uint8_t value = static_cast<uint8_t>(h.rng());
    h.axi_image.write(kStaging + address + k, value);
    h.reference_image.write(kStaging + address + k, value);
    h.model().vm(address + k) = value;
  }
  return host_dma(h, 0, {kStaging + address, address, bytes, 1, 0, 0, 0});
}

bool compare_debug_window(Harness& h, const std::vector<unsigned>& sregs, const std::vector<unsigned>& pregs,
                          const std::vector<unsigned>& vregs, const std::string& where) {
  const pds::Model& m = h.model();
  uint32_t seen = 0;

  // SCALAR AND PREDICATE REGISTERS
  for (unsigned i : sregs) {
    if (!h.read32(kDebugSregs + 4 * i, seen)) return false;
    if (seen != m.sreg(i)) return h.fail(where + ": debug read of r" + std::to_string(i) + " " + hex(seen) + ", model " + hex(m.sreg(i)));
  }
  for (unsigned i : pregs) {
    if (!h.read32(kDebugPregs + 4 * i, seen)) return false;
    if (seen != m.preg(i)) return h.fail(where + ": debug read of p" + std::to_string(i) + " " + hex(seen) + ", model " + hex(m.preg(i)));
  }

  // VECTOR REGISTERS
  for (unsigned v : vregs) {
    for (unsigned w = 0; w < 16; ++w) {
      if (!h.read32(kDebugVregs + 64 * v + 4 * w, seen)) return false;
      const pds::VReg& x = m.vreg(v);
      uint32_t expected = uint32_t(x[4 * w]) | uint32_t(x[4 * w + 1]) << 8 | uint32_t(x[4 * w + 2]) << 16 |
                          uint32_t(x[4 * w + 3]) << 24;
      if (seen != expected) {
        return h.fail(where + ": debug read of v" + std::to_string(v) + " word " + std::to_string(w) + " " + hex(seen) +
                      ", model " + hex(expected));
      }
    }
  }

  // LOOP STATE
  // Start, last and count are compared only for an active level, because
  // the specification leaves them open once a level is inactive.
  for (unsigned level = 0; level < pds::kNumLoops; ++level) {
    const pds::LoopLevel& loop = m.loops()[level];
    uint32_t words[4];
    for (unsigned k = 0; k < 4; ++k)
      if (!h.read32(kDebugLoops + 16 * level + 4 * k, words[k])) return false;
    std::string name = where + ": loop level " + std::to_string(level);
    if ((words[3] & 1) != (loop.active ? 1u : 0u)) return h.fail(name + " active " + hex(words[3]) + ", model " + std::to_string(loop.active));
    if (!loop.active) continue;
    if ((words[0] & 0x1FFF) != loop.start) return h.fail(name + " start " + hex(words[0]) + ", model " + hex(loop.start));
    if ((words[1] & 0x1FFF) != loop.last) return h.fail(name + " last " + hex(words[1]) + ", model " + hex(loop.last));
    if (words[2] != loop.count) return h.fail(name + " count " + hex(words[2]) + ", model " + hex(loop.count));
  }

  // NEXT BUNDLE
  if (!h.read32(kRegStatus, seen)) return false;
  if (status_pc(seen) != m.pc()) return h.fail(where + ": STATUS pc " + hex(status_pc(seen)) + ", model " + hex(m.pc()));
  return true;
}

}  // namespace tb
