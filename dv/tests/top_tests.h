#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"
#include "pds_asm.h"

namespace tb {

struct DmaDescriptor {
  uint32_t axi_addr = 0;
  uint32_t vm_addr = 0;
  uint32_t row_len = 0;
  uint32_t rows = 0;
  uint32_t axi_pitch = 0;
  uint32_t vm_pitch = 0;
  uint32_t flags = 0;
};

// Main-path kernel: DMA in from axi_in, compute, store, DMA out to axi_out.
struct MainPath {
  uint32_t axi_in = 0x80000000;
  uint32_t axi_out = 0x80100000;
  uint32_t vm_in = 0x2000;         // two rows of 256 bytes
  uint32_t vm_out = 0x3000;        // 256 bytes
};

std::vector<uint32_t> build_main_path(const MainPath& path);
bool prepare_main_path(Harness& harness, const MainPath& path);
bool run_main_path(Harness& harness, const MainPath& path);

// Pads with empty bundles so that earlier results are visible.
void pad(pds::assembler::Program& program, unsigned bundles);

// Host pushes a descriptor on a channel and waits until that channel is idle.
bool host_dma(Harness& harness, unsigned channel, const DmaDescriptor& descriptor);
bool wait_channel_idle(Harness& harness, unsigned channel, uint64_t limit);

}  // namespace tb
