#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "top_tests.h"

namespace tb {

// CONTROL REGISTERS
constexpr uint32_t kRegDbgCtrl = 0x040;
constexpr uint32_t kRegBp0 = 0x050;
constexpr uint32_t kDebugSregs = 0x1000;
constexpr uint32_t kDebugPregs = 0x1080;
constexpr uint32_t kDebugLoops = 0x10C0;
constexpr uint32_t kDebugVregs = 0x1800;

constexpr uint32_t kStatusRunning = 1u << 0;
constexpr uint32_t kStatusHalted = 1u << 1;
constexpr uint32_t kStatusFaulted = 1u << 3;

constexpr uint32_t kIrqHalted = 1u << 2;
constexpr uint32_t kIrqDmaError = 1u << 5;

constexpr uint32_t kDbgHalt = 1u << 0;
constexpr uint32_t kDbgResume = 1u << 1;
constexpr uint32_t kDbgStep = 1u << 2;
constexpr uint32_t kDbgAbort = 1u << 3;

inline uint32_t status_pc(uint32_t status) { return status >> 16; }
inline uint32_t channel_register(unsigned channel, uint32_t offset) { return kDmaChannelBase + 0x40 * channel + offset; }

// Host master with no valid delay and ready always high.
void eager_host(Harness& harness);

// AXI memory ready on every channel and in every cycle, with a fixed read
// latency and the default write latencies.
AxiMemoryConfig always_ready_axi(unsigned read_latency);

// Stages a descriptor for the kernel, one cfgi bundle a field.
void stage_descriptor(pds::assembler::Program& program, const DmaDescriptor& descriptor);

// Polls STATUS until (STATUS & mask) == value.
bool wait_status(Harness& harness, uint32_t mask, uint32_t value, uint64_t limit, uint32_t& status);

// Fails with the model's first latency-rule error for the loaded program.
bool check_program(Harness& harness, uint64_t max_bundles, unsigned slot = 0, uint32_t entry_pc = 0);

// Fills vector memory through the host window, keeping the model in step.
bool fill_vm(Harness& harness, uint32_t address, uint32_t bytes);

// Fills vector memory with random bytes by a host DMA from a staging copy
// in AXI memory, which is far quicker than host-window writes.
bool dma_fill_vm(Harness& harness, uint32_t address, uint32_t bytes);

// Host-window compare of the scalar, predicate, vector and loop state
// against the model while the core is halted. Only the registers named in
// the lists are compared, because the others are undefined after reset.
bool compare_debug_window(Harness& harness, const std::vector<unsigned>& sregs, const std::vector<unsigned>& pregs,
                          const std::vector<unsigned>& vregs, const std::string& where);

}  // namespace tb
