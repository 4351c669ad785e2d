#include "top_tests.h"

namespace tb {

bool wait_channel_idle(Harness& h, unsigned channel, uint64_t limit) {
  uint32_t base = kDmaChannelBase + 0x40 * channel;
  uint64_t start = h.cycle();
  for (;;) {
    uint32_t status = 0;
    if (!h.read32(base + 0x20, status)) return false;
    if (status & 0x8) return h.fail("DMA channel " + std::to_string(channel) + " stopped on an error");
    if ((status & 0x7) == 0) return true;
    if (h.cycle() - start > limit) return h.fail("DMA channel " + std::to_string(channel) + " still busy");
    h.run(16);
  }
}

bool host_dma(Harness& h, unsigned channel, const DmaDescriptor& d) {
  uint32_t base = kDmaChannelBase + 0x40 * channel;
  const uint32_t fields[7] = {d.axi_addr, d.vm_addr, d.row_len, d.rows, d.axi_pitch, d.vm_pitch, d.flags};
  for (unsigned k = 0; k < 7; ++k)
    if (!h.write32(base + 4 * k, fields[k])) return false;
  if (!h.write32(base + 0x1C, 1)) return false;
  uint32_t status = 0;
  if (!h.read32(base + 0x20, status)) return false;
  if ((status >> 4 & 7) != 0) return h.fail("host DMA push refused with code " + std::to_string(status >> 4 & 7));
  return wait_channel_idle(h, channel, 400000);
}

}  // namespace tb
