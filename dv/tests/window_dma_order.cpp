#include <cstdio>
#include <string>

#include "host_checks.h"
#include "preempt_common.h"

namespace tb {

namespace {

constexpr unsigned kChannel = 1;
constexpr uint32_t kAxiNew = 0x8E000000;
constexpr uint32_t kAxiOld = 0x8E010000;
constexpr uint32_t kAxiOut = 0x8E020000;
constexpr uint32_t kVmRegion = 0x25000;
constexpr uint32_t kRegionBytes = 256;
constexpr uint32_t kVmWritten = 0x26000;
constexpr uint32_t kTarget = kVmRegion + 0x84;   // bank 0, in the second 128-byte row
constexpr unsigned kOffsets = 32;                 // cycles after the PUSH over which the window access is swept

uint16_t axi_half(Harness& h, uint32_t address) {
  return static_cast<uint16_t>(h.axi_image.read(address) | h.axi_image.read(address + 1) << 8);
}

uint16_t column_of(uint32_t word, unsigned column) { return static_cast<uint16_t>(word >> (16 * column)); }

// The strobed bytes of the host write over the DMA's column.
uint16_t merged(uint16_t dma, uint32_t host, uint8_t strobe, unsigned column) {
  uint16_t value = dma;
  for (unsigned b = 0; b < 2; ++b) {
    unsigned lane = 2 * column + b;
    if (strobe >> lane & 1) {
      value = static_cast<uint16_t>((value & ~(0xFFu << (8 * b))) | ((host >> (8 * lane) & 0xFF) << (8 * b)));
    }
  }
  return value;
}

struct Counts {
  unsigned host_last = 0, dma_last = 0, old_seen = 0, new_seen = 0;
};

// One trial: the region is reloaded with the old bytes, the host pushes a
// descriptor that writes the new bytes over it, and offset cycles after the
// PUSH is raised the host reads or writes the target word.
bool trial(Harness& h, HostChecks& c, unsigned offset, bool write, uint8_t strobe, Counts& counts) {
  if (!host_dma(h, kChannel, {kAxiOld, kVmRegion, kRegionBytes, 1, 0, 0, 0})) return false;
  const uint32_t fields[7] = {kAxiNew, kVmRegion, kRegionBytes, 1, 0, 0, 0};
  for (unsigned k = 0; k < 7; ++k) c.expect_write(channel_register(kChannel, 4 * k), fields[k], kRespOkay, "staging");
  const uint32_t host_value = static_cast<uint32_t>(h.rng());
  const uint64_t at = h.cycle() + 2;
  auto push = h.host.write_at(channel_register(kChannel, kChannelPush), 1, at);
  std::shared_ptr<HostAccess> access;
  if (write) {
    access = h.host.write_at(kVmBase + kTarget, host_value, at + offset, strobe);
  } else {
    while (h.cycle() < at + offset && !h.failed()) h.step();
    access = h.host.read(kVmBase + kTarget);
  }
  if (!h.run_until([&] { return push->complete && access->complete; }, 2000, "the racing accesses")) return false;
  if (!wait_channel_idle(h, kChannel, 5000)) return false;
  std::string where = std::string(write ? "write" : "read") + " raised " + std::to_string(offset) +
                      " cycles after the PUSH, strobe " + hex_text(strobe) + ": ";
  c.expect(push->resp == kRespOkay && access->resp == kRespOkay, where + "access refused");

  // Each 16-bit column takes its writes whole, one after the other.
  uint32_t word = c.read_value(kVmBase + kTarget);
  for (unsigned column = 0; column < 2; ++column) {
    uint32_t address = kTarget + 2 * column;
    uint16_t fresh = axi_half(h, kAxiNew + address - kVmRegion);
    uint16_t old = axi_half(h, kAxiOld + address - kVmRegion);
    if (write) {
      uint16_t over = merged(fresh, host_value, strobe, column);
      uint16_t seen = column_of(word, column);
      c.expect(seen == over || seen == fresh, where + "column " + std::to_string(column) + " holds " + hex_text(seen) +
                                                  ", expected " + hex_text(over) + " (host last) or " + hex_text(fresh) +
                                                  " (DMA last)");
      if (over != fresh) {
        counts.host_last += seen == over;
        counts.dma_last += seen == fresh;
      }
    } else {
      uint16_t seen = column_of(access->data, column);
      c.expect(seen == old || seen == fresh, where + "column " + std::to_string(column) + " read " + hex_text(seen) +
                                                 ", expected " + hex_text(old) + " (before the DMA) or " + hex_text(fresh));
      if (old != fresh) {
        counts.old_seen += seen == old;
        counts.new_seen += seen == fresh;
      }
    }
  }

  // the words around the target hold the DMA's bytes
  for (uint32_t address : {kTarget - 4, kTarget + 4}) {
    uint32_t seen = c.read_value(kVmBase + address);
    uint32_t expected = h.axi_image.read32(kAxiNew + address - kVmRegion);
    c.expect(seen == expected, where + "word " + hex_text(address) + " holds " + hex_text(seen) + ", expected " + hex_text(expected));
  }
  return !h.failed();
}

// DMA and host-window accesses to one bank. The order between the two on
// the same bytes is free, so a racing write or read may land on either
// side of the DMA's write, but each 16-bit column is written whole: a
// partial host write merges its bytes in one step, and no write is lost.
// A host-window write is complete at its response, so a descriptor pushed
// after it moves the written bytes. Arrival order and the tie to the DMA
// are not visible at the ports and are not checked.
bool window_dma_order(Harness& h) {
  h.lockstep_enabled = false;
  HostChecks c(h);
  AxiMemoryConfig quick = always_ready_axi(3);
  quick.write_latency_min = quick.write_latency_max = 2;
  h.axi.configure(quick);
  eager_host(h);
  for (uint32_t k = 0; k < kRegionBytes; ++k) {
    for (uint32_t base : {kAxiNew, kAxiOld}) {
      uint8_t value = static_cast<uint8_t>(h.rng());
      h.axi_image.write(base + k, value);
      h.reference_image.write(base + k, value);
    }
  }

  // WRITE THEN DMA OUT
  std::vector<uint32_t> written;
  for (unsigned k = 0; k < 16; ++k) written.push_back(static_cast<uint32_t>(h.rng()));
  for (unsigned k = 0; k < 16; ++k) c.expect_write(kVmBase + kVmWritten + 4 * k, written[k], kRespOkay, "window write");
  if (!host_dma(h, kChannel, {kAxiOut, kVmWritten, 64, 1, 0, 0, 1})) return false;
  for (unsigned k = 0; k < 16; ++k) {
    uint32_t seen = h.axi_image.read32(kAxiOut + 4 * k);
    c.expect(seen == written[k], "DMA out after the window writes: AXI word " + std::to_string(k) + " is " + hex_text(seen) +
                                     ", written " + hex_text(written[k]));
  }

  // RACES
  Counts counts;
  const uint8_t strobes[2] = {0xF, 0x6};
  for (unsigned offset = 0; offset < kOffsets; ++offset) {
    for (uint8_t strobe : strobes)
      if (!trial(h, c, offset, true, strobe, counts)) return false;
    if (!trial(h, c, offset, false, 0xF, counts)) return false;
  }
  std::printf("window_dma_order: racing writes landed after the DMA in %u columns and before it in %u; racing reads "
              "saw the old data in %u columns and the new in %u\n",
              counts.host_last, counts.dma_last, counts.old_seen, counts.new_seen);
  return c.finish("window_dma_order");
}

RegisterTest register_window_dma_order("window_dma_order", window_dma_order);

}  // namespace

}  // namespace tb
