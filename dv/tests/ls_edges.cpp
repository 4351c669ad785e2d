#include <array>
#include <cstdio>
#include <cstdlib>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kVmBytes = 256 * 1024;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%x", value);
  return text;
}

// Vector memory as the test expects it, kept apart from the reference model.
// Every address is reduced modulo 256 KiB and to its element.
struct Memory {
  std::vector<uint8_t> bytes = std::vector<uint8_t>(kVmBytes);

  uint16_t read16(uint32_t address) const {
    address = address % kVmBytes & ~1u;
    return static_cast<uint16_t>(bytes[address] | bytes[address + 1] << 8);
  }
  void write16(uint32_t address, uint16_t value) {
    address = address % kVmBytes & ~1u;
    bytes[address] = static_cast<uint8_t>(value);
    bytes[address + 1] = static_cast<uint8_t>(value >> 8);
  }
  uint32_t read32(uint32_t address) const {
    address = address % kVmBytes & ~3u;
    return read16(address) | uint32_t(read16(address + 2)) << 16;
  }
};

using Lanes = std::array<uint16_t, 32>;

Memory snapshot(Harness& h) {
  Memory memory;
  for (uint32_t address = 0; address < kVmBytes; ++address) memory.bytes[address] = h.model().vm(address);
  return memory;
}

// One vector of results that the program stores at an address, with the
// value the test worked out from the address rules.
struct Expected {
  std::string what;
  uint32_t address;
  Lanes lanes;
};

bool check_expected(Harness& h, const std::vector<Expected>& list) {
  for (const Expected& e : list) {
    for (unsigned word = 0; word < 16; ++word) {
      uint32_t seen = 0;
      if (!h.read32(kVmBase + e.address + 4 * word, seen)) return false;
      uint32_t expected = e.lanes[2 * word] | uint32_t(e.lanes[2 * word + 1]) << 16;
      if (seen != expected) {
        return h.fail(e.what + ": lanes " + std::to_string(2 * word) + " and " + std::to_string(2 * word + 1) +
                      " read " + hex(seen) + ", the address rules give " + hex(expected));
      }
    }
  }
  return true;
}

bool check_word(Harness& h, const std::string& what, uint32_t address, uint32_t expected) {
  uint32_t seen = 0;
  if (!h.read32(kVmBase + address, seen)) return false;
  if (seen != expected) return h.fail(what + ": read " + hex(seen) + ", the address rules give " + hex(expected));
  return true;
}

// Runs a loaded program to done in lock-step with the issue trace on.
bool run_program(Harness& h, const std::vector<uint32_t>& words, uint64_t limit) {
  if (!h.load_program(0, 0, words)) return false;
  if (!check_program(h, 4000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  h.trace_issues = true;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(limit)) return false;
  uint32_t status = 0;
  if (!h.read32(kRegIrqStatus, status)) return false;
  if (status & kIrqFault) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
  return h.finish_kernel();
}

Syl make_scalar_access(uint8_t op, R data, R base, int32_t offset) {
  Syl syl;
  switch (op) {
    case 0x10: syl = lb(data, base, 0); break;
    case 0x11: syl = lbu(data, base, 0); break;
    case 0x12: syl = lh(data, base, 0); break;
    case 0x13: syl = lhu(data, base, 0); break;
    case 0x14: syl = lw(data, base, 0); break;
    case 0x18: syl = sb(data, base, 0); break;
    case 0x19: syl = sh(data, base, 0); break;
    default: syl = sw(data, base, 0); break;
  }
  return syl.with_ext(static_cast<uint32_t>(offset));
}

// ADDRESSING AT THE EDGES OF VECTOR MEMORY

constexpr uint32_t kLow = 0x00000;         // 16 KiB, reached by wrapping accesses
constexpr uint32_t kIndexArea = 0x01000;
constexpr uint32_t kScatter = 0x01800;
constexpr uint32_t kStoreLoad = 0x01A00;
constexpr uint32_t kStrided = 0x03000;    // stride 65 reaches 0x37DF
constexpr uint32_t kBytes = 0x01E00;
constexpr uint32_t kOut = 0x02000;         // 4 KiB of results
constexpr uint32_t kGatherBase = 0x21000;
constexpr uint32_t kTop = 0x3FC00;         // last KiB

constexpr uint32_t kMaskA = 0xA5C3F00F;
constexpr uint32_t kMaskB = 0x00FFFFFF;    // lanes 0 to 23

// Indices of the gather, from gather base 0x21000: small ones, ones that
// reach past 0x3FFFF and wrap, and the largest.
constexpr std::array<uint16_t, 32> kWrapIndices = {
    0x0000, 0x0001, 0x00FF, 0x7FFF, 0x8000, 0x8001, 0xF700, 0xF7FF, 0xF800, 0xF801, 0xFFFF, 0xFFFE, 0xF900, 0x0002,
    0xFFFF, 0x0000, 0x7FFE, 0x8100, 0xF7FE, 0xFA00, 0x0010, 0xFFF0, 0x80FF, 0x0003, 0xF805, 0xF805, 0x7F00, 0x8002,
    0xFBFF, 0x0004, 0xF710, 0x00F0};

// Scatter and gather indices with repeats: index 5 on every fourth lane and
// on lanes 22, 23 and 31, where 31 is outside mask B.
Lanes repeat_indices() {
  Lanes lanes{};
  for (unsigned i = 0; i < 32; ++i) lanes[i] = i % 4 == 0 ? 5 : static_cast<uint16_t>(16 + i / 2);
  lanes[22] = lanes[23] = lanes[31] = 5;
  return lanes;
}

Lanes reversed_indices() {
  Lanes lanes{};
  for (unsigned i = 0; i < 32; ++i) lanes[i] = static_cast<uint16_t>(31 - i);
  return lanes;
}

std::vector<uint32_t> lane_words(const Lanes& lanes) {
  std::vector<uint32_t> words(16);
  for (unsigned w = 0; w < 16; ++w) words[w] = lanes[2 * w] | uint32_t(lanes[2 * w + 1]) << 16;
  return words;
}

std::vector<uint32_t> build_address_edges() {
  Program p;

  // BASES AND STRIDES
  p.bundle().s0(addi(r1, r0, 0x3FFE0)).s1(addi(r2, r0, 0x7FFF1)).end();
  p.bundle().s0(addi(r3, r0, -2)).s1(addi(r4, r0, 0x3FFF0)).end();
  p.bundle().s0(addi(r5, r0, 0x3FF00)).s1(addi(r6, r0, 65)).end();
  p.bundle().s0(addi(r7, r0, -34)).s1(addi(r8, r0, 0x20)).end();
  p.bundle().s0(addi(r9, r0, 0x40002)).s1(addi(r10, r0, kOut)).end();
  p.bundle().s0(addi(r11, r0, kGatherBase)).s1(addi(r12, r0, kIndexArea)).end();
  p.bundle().s0(addi(r13, r0, kScatter)).s1(addi(r14, r0, static_cast<int32_t>(kMaskA))).end();
  p.bundle().s0(addi(r15, r0, static_cast<int32_t>(kMaskB))).s1(addi(r16, r0, kStrided)).end();
  p.bundle().s0(addi(r17, r0, kStoreLoad)).s1(addi(r18, r0, kBytes)).end();
  p.bundle().s0(addi(r19, r10, 0x400)).s1(addi(r20, r10, 0x800)).end();
  p.bundle().ls(vld(v20, r12, 0)).alu(pfroms(p1, r14)).end();
  p.bundle().ls(vld(v21, r12, 32)).alu(pfroms(p2, r15)).end();
  p.ls(vld(v22, r12, 64)).end();

  // FIXED PATH ACROSS THE TOP OF MEMORY
  // 0x3FFE0, then 0x7FFF1 less 8 bytes, then -2, so the last two also
  // drop bit 0 and wrap from above 256 KiB.
  p.ls(vld(v1, r1, 0)).end();
  p.ls(vld(v2, r2, -4)).end();
  p.ls(vld_ext(v3, r3, 0)).end();
  pad(p, 2);
  p.ls(vst(v1, r10, 0)).end();
  p.ls(vst(v2, r10, 32)).end();
  p.ls(vst(v3, r10, 64)).end();

  // MASKED STORE ACROSS THE WRAP, READ BACK AT ONCE
  p.ls(vst(v2, r4, 0).pred(p1)).end();
  p.ls(vld(v4, r4, 0)).end();
  p.ls(vld_ext(v5, r0, 0)).end();
  pad(p, 3);
  p.ls(vst(v4, r10, 96)).end();
  p.ls(vst(v5, r10, 128)).end();

  // STRIDED LOADS: ODD STRIDE ACROSS THE TOP, NEGATIVE BELOW ZERO, A STRIDE
  // ABOVE 256 KIB, AND ZERO
  p.ls(vlds(v6, r5, r6)).end();
  p.ls(vlds(v7, r8, r7)).end();
  p.ls(vlds(v8, r8, r9)).end();
  p.ls(vlds(v9, r12, r0)).end();
  p.ls(vst(v6, r10, 160)).end();
  p.ls(vst(v7, r10, 192)).end();
  p.ls(vst(v8, r10, 224)).end();
  p.ls(vst(v9, r19, 0)).end();

  // GATHER WITH UNSIGNED INDICES THAT WRAP
  p.ls(vgather(v10, r11, v20)).end();
  p.ls(vst(v10, r19, 32)).end();

  // SCATTER WITH REPEATED INDICES, THEN SCHEDULER LOADS WITHOUT VSYNC
  // Only the highest lane under the mask may land on index 5.
  p.ls(vscatter(v1, r13, v21).pred(p2)).end();
  p.ls(vgather(v11, r13, v21)).end();
  p.ls(vsts(v3, r16, r6)).end();
  p.ls(vlds(v12, r16, r6)).end();
  p.ls(vsync()).end();
  p.ls(vld(v13, r13, 0)).end();
  p.ls(vst(v11, r19, 64)).end();
  p.ls(vst(v12, r19, 96)).end();
  pad(p, 2);
  p.ls(vst(v13, r19, 128)).end();

  // FIXED STORE, THEN SCHEDULER LOAD IN THE NEXT BUNDLE
  p.ls(vst(v6, r17, 0)).end();
  p.ls(vgather(v14, r17, v22)).end();
  p.ls(vst(v14, r19, 160)).end();

  // BYTE STORES IN A ROW, EACH A READ-MERGE-WRITE
  p.ls(sb(r14, r18, 0)).end();
  p.ls(sb(r6, r18, 1)).end();
  p.ls(sb(r7, r18, 2)).end();
  p.ls(sb(r8, r18, 3)).end();
  p.ls(lw(r21, r18, 0)).end();
  p.ls(sb(r14, r18, 5)).end();
  p.ls(vld(v15, r18, 0)).end();

  // BYTE STORE, THEN A SCHEDULER LOAD OF ITS COLUMN
  p.ls(sb(r6, r18, 0x21)).end();
  p.ls(vgather(v16, r18, v22)).end();
  p.ls(sb(r7, r18, -102)).end();
  p.ls(vlds(v17, r18, r7)).end();
  p.ls(vsync()).end();
  p.ls(vst(v16, r19, 224)).end();
  p.ls(vst(v17, r19, 256)).end();

  // HALF AND WORD STORES AND LOADS OFF THEIR ALIGNMENT
  p.ls(sh(r14, r18, 9)).end();
  p.ls(sw(r14, r18, 15)).end();
  p.ls(lw(r22, r18, 14)).end();
  p.ls(lh(r23, r18, 9)).end();
  p.ls(lhu(r24, r18, 9)).end();
  p.ls(lb(r25, r18, 5)).end();
  p.ls(lbu(r26, r18, 5)).end();
  p.ls(lw(r27, r9, -1)).end();
  p.ls(lhu(r28, r3, 1)).end();
  pad(p, 3);
  p.ls(vst(v15, r19, 192)).end();
  p.ls(sw(r21, r20, 0)).end();
  p.ls(sw(r22, r20, 4)).end();
  p.ls(sw(r23, r20, 8)).end();
  p.ls(sw(r24, r20, 12)).end();
  p.ls(sw(r25, r20, 16)).end();
  p.ls(sw(r26, r20, 20)).end();
  p.ls(sw(r27, r20, 24)).end();
  p.ls(sw(r28, r20, 28)).end();

  // SCATTER WITH WRAPPING AND REPEATED INDICES, READ BACK BY A GATHER
  p.ls(vscatter(v3, r11, v20)).end();
  p.ls(vgather(v18, r11, v20)).end();
  p.ls(vst(v18, r19, 288)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// The cycle after every bundle with sb issues nothing.
bool check_byte_store_holds(Harness& h, const std::vector<uint32_t>& words) {
  unsigned checked = 0;
  for (size_t k = 0; k + 1 < h.issue_trace.size(); ++k) {
    uint32_t pc = h.issue_trace[k].pc;
    bool byte_store = false;
    for (uint32_t at = pc; at < words.size(); ++at) {
      uint32_t word = words[at];
      if ((word >> 27 & 7) == LS && (word >> 21 & 0x3F) == 0x18) byte_store = true;
      if (word >> 30 & 1) ++at;
      if (word >> 31) break;
    }
    if (!byte_store) continue;
    ++checked;
    if (h.issue_trace[k + 1].cycle < h.issue_trace[k].cycle + 2) {
      return h.fail("bundle at " + hex(h.issue_trace[k + 1].pc) + " issued in the cycle after the sb bundle at " +
                    hex(pc));
    }
  }
  if (checked != 7) return h.fail("found " + std::to_string(checked) + " sb bundles in the issue trace, not 7");
  return true;
}

bool ls_address_edges(Harness& h) {
  // MEMORY
  // The top KiB is filled through the host window, because a DMA window may
  // not reach the context areas.
  if (!dma_fill_vm(h, kLow, 0x4000) || !dma_fill_vm(h, kGatherBase, 0x400) || !dma_fill_vm(h, 0x30C00, 0x800) ||
      !fill_vm(h, kTop, 0x400)) {
    return false;
  }
  Lanes wrap_indices{};
  for (unsigned i = 0; i < 32; ++i) wrap_indices[i] = kWrapIndices[i];
  const Lanes repeats = repeat_indices(), reversed = reversed_indices();
  if (!h.write_vm(kIndexArea, lane_words(wrap_indices)) || !h.write_vm(kIndexArea + 64, lane_words(repeats)) ||
      !h.write_vm(kIndexArea + 128, lane_words(reversed))) {
    return false;
  }
  Memory m = snapshot(h);

  std::vector<uint32_t> words = build_address_edges();
  if (!run_program(h, words, 40000)) return false;
  if (!h.compare_vm(kLow, 0x4000) || !h.compare_vm(kTop, 0x400)) return false;

  // EXPECTED, FROM THE ADDRESS RULES
  auto unit = [&](uint32_t address) {
    Lanes lanes{};
    for (unsigned i = 0; i < 32; ++i) lanes[i] = m.read16(address + 2 * i);
    return lanes;
  };
  auto strided = [&](uint32_t base, uint32_t stride) {
    Lanes lanes{};
    for (unsigned i = 0; i < 32; ++i) lanes[i] = m.read16(base + i * stride);
    return lanes;
  };
  auto gathered = [&](uint32_t base, const Lanes& index) {
    Lanes lanes{};
    for (unsigned i = 0; i < 32; ++i) lanes[i] = m.read16(base + 2u * index[i]);
    return lanes;
  };
  std::vector<Expected> list;
  const Lanes v1 = unit(0x3FFE0), v2 = unit(0x3FFE8), v3 = unit(0x3FFFE);
  list.push_back({"vld at 0x3FFE0", kOut, v1});
  list.push_back({"vld at 0x7FFF1 less 8", kOut + 64, v2});
  list.push_back({"vld at -2", kOut + 128, v3});
  for (unsigned i = 0; i < 32; ++i)
    if (kMaskA >> i & 1) m.write16(0x3FFF0 + 2 * i, v2[i]);
  list.push_back({"vld after a masked vst across the wrap", kOut + 192, unit(0x3FFF0)});
  list.push_back({"vld at 0 after the wrapped vst", kOut + 256, unit(0)});
  const Lanes v6 = strided(0x3FF00, 65);
  list.push_back({"vlds stride 65 from 0x3FF00", kOut + 320, v6});
  list.push_back({"vlds stride -34 from 0x20", kOut + 384, strided(0x20, static_cast<uint32_t>(-34))});
  list.push_back({"vlds stride 0x40002 from 0x20", kOut + 448, strided(0x20, 0x40002)});
  list.push_back({"vlds stride 0", kOut + 0x400, strided(kIndexArea, 0)});
  list.push_back({"vgather with wrapping indices", kOut + 0x440, gathered(kGatherBase, wrap_indices)});
  for (unsigned i = 0; i < 32; ++i)
    if (kMaskB >> i & 1) m.write16(kScatter + 2u * repeats[i], v1[i]);
  list.push_back({"vgather after vscatter with repeated indices", kOut + 0x480, gathered(kScatter, repeats)});
  for (unsigned i = 0; i < 32; ++i) m.write16(kStrided + 65 * i, v3[i]);
  list.push_back({"vlds after vsts, stride 65", kOut + 0x4C0, strided(kStrided, 65)});
  list.push_back({"vld after vscatter and vsync", kOut + 0x500, unit(kScatter)});
  for (unsigned i = 0; i < 32; ++i) m.write16(kStoreLoad + 2 * i, v6[i]);
  list.push_back({"vgather after vst in the previous bundle", kOut + 0x540, gathered(kStoreLoad, reversed)});

  // BYTE, HALF AND WORD STORES
  const uint32_t mask = kMaskA;
  const uint8_t stored[4] = {static_cast<uint8_t>(mask), 65, static_cast<uint8_t>(-34), 0x20};
  for (unsigned k = 0; k < 4; ++k) m.bytes[kBytes + k] = stored[k];
  const uint32_t r21 = m.read32(kBytes);
  m.bytes[kBytes + 5] = static_cast<uint8_t>(mask);
  list.push_back({"vld after byte stores", kOut + 0x580, unit(kBytes)});
  m.bytes[kBytes + 0x21] = 65;
  list.push_back({"vgather after sb in the previous bundle", kOut + 0x5C0, gathered(kBytes, reversed)});
  m.bytes[kBytes - 102] = static_cast<uint8_t>(-34);
  list.push_back({"vlds after sb in the previous bundle", kOut + 0x600, strided(kBytes, static_cast<uint32_t>(-34))});
  m.write16(kBytes + 8, static_cast<uint16_t>(mask));
  for (unsigned k = 0; k < 4; ++k) m.bytes[kBytes + 12 + k] = static_cast<uint8_t>(mask >> (8 * k));
  const uint32_t scalars[8] = {r21,
                               m.read32(kBytes + 12),
                               static_cast<uint32_t>(static_cast<int16_t>(m.read16(kBytes + 8))),
                               m.read16(kBytes + 8),
                               static_cast<uint32_t>(static_cast<int8_t>(m.bytes[kBytes + 5])),
                               m.bytes[kBytes + 5],
                               m.read32(0),
                               m.read16(0x3FFFE)};
  for (unsigned i = 0; i < 32; ++i) m.write16(kGatherBase + 2u * wrap_indices[i], v3[i]);
  list.push_back({"vgather after vscatter with wrapping indices", kOut + 0x640, gathered(kGatherBase, wrap_indices)});
  if (!check_expected(h, list)) return false;
  const char* names[8] = {"lw after four sb", "lw at +14 after sw at +15", "lh at an odd address", "lhu at an odd address",
                          "lb", "lbu", "lw at 0x40001", "lhu at -1"};
  for (unsigned k = 0; k < 8; ++k)
    if (!check_word(h, names[k], kOut + 0x800 + 4 * k, scalars[k])) return false;
  return check_byte_store_holds(h, words);
}

// STREAMS AT THEIR EDGES

constexpr uint32_t kStreamOut = 0x24000;   // 4 KiB of results
constexpr uint32_t kLongBuffer = 0x00000;  // B = 65535 elements
constexpr uint32_t kShortBuffer = 0x20000;

struct Circular {
  uint32_t base, length, step, pointer;
};

// Values as written. The expected side reduces step and pointer by a modulo.
constexpr Circular kLong{kLongBuffer, 65535, 40000, 70000};
constexpr Circular kSeven{kShortBuffer, 7, 1000, 1000};
constexpr Circular kOne{kShortBuffer + 0x100, 1, 5, 3};
constexpr Circular kWhole{kShortBuffer + 0x200, 100, 100, 99};
constexpr Circular kMasked{kShortBuffer + 0x300, 10, 3, 0};
constexpr Circular kTopBuffer{0x3FF80, 100, 23, 90};
struct Affine {
  uint32_t base;
  int32_t stride;
};
constexpr Affine kLowAffine{0x41, -0x60};

void configure(Program& p, unsigned stream, const Circular& c) {
  p.s0(cfgi(1 + stream, 0, 1)).end();
  p.s0(cfgi(1 + stream, 1, c.base)).end();
  p.s0(cfgi(1 + stream, 8, c.length)).end();
  p.s0(cfgi(1 + stream, 9, c.step)).end();
  p.s0(cfgi(1 + stream, 10, c.pointer)).end();
}

// Affine walk from near the top of memory, 2 x 3 elements with a negative
// outer stride. Count 2 is written as 0 and taken as 1.
constexpr uint32_t kAffineBase = 0x3FFC0;
constexpr uint32_t kAffineCount0 = 2, kAffineCount1 = 3;
constexpr int32_t kAffineStride0 = 64, kAffineStride1 = -0x100;
constexpr unsigned kAffineUses = 8;

std::vector<uint32_t> build_stream_edges() {
  Program p;
  p.bundle().s0(addi(r30, r0, kStreamOut)).s1(addi(r29, r0, kStreamOut + 0x800)).end();

  // CIRCULAR STREAMS
  configure(p, 0, kLong);
  configure(p, 1, kSeven);
  configure(p, 2, kOne);
  configure(p, 3, kWhole);
  p.s0(rdcfg(r1, 1, 10)).end();
  p.s0(rdcfg(r2, 1, 11)).end();
  p.s0(rdcfg(r3, 2, 10)).end();
  p.s0(rdcfg(r4, 3, 10)).end();
  p.bundle().s0(rdcfg(r5, 4, 10)).ls(vldc(v1, 0)).end();
  p.ls(vldc(v2, 0)).end();
  p.ls(vld_s(v3, 0)).end();
  p.ls(vldc(v4, 1)).end();
  p.ls(vldc(v5, 1)).end();
  p.ls(vldc(v6, 2)).end();
  p.ls(vldc(v7, 3)).end();
  p.ls(vst_s(v7, 0)).end();
  p.s0(rdcfg(r6, 1, 10)).end();
  p.s0(rdcfg(r7, 1, 11)).end();
  p.s0(rdcfg(r8, 2, 10)).end();
  p.s0(rdcfg(r9, 3, 10)).end();
  p.bundle().s0(rdcfg(r10, 4, 10)).ls(vldc(v8, 0)).end();
  p.ls(vst(v1, r30, 0)).end();
  p.ls(vst(v2, r30, 32)).end();
  p.ls(vst(v3, r30, 64)).end();
  p.ls(vst(v4, r30, 96)).end();
  p.ls(vst(v5, r30, 128)).end();
  p.ls(vst(v6, r30, 160)).end();
  p.ls(vst(v7, r30, 192)).end();
  p.ls(vst(v8, r30, 224)).end();
  const R pointers[10] = {r1, r2, r3, r4, r5, r6, r7, r8, r9, r10};
  for (unsigned k = 0; k < 10; ++k) p.ls(sw(pointers[k], r29, static_cast<int32_t>(4 * k))).end();

  // AFFINE STREAM THROUGH ITS LAST ELEMENT AND BACK
  // The second use stores, and the eighth loads its bytes after the wrap.
  p.bundle().s0(addi(r29, r29, 64)).s1(addi(r30, r30, 0x400)).end();
  p.s0(cfgi(2, 0, 0)).end();
  p.s0(cfgi(2, 1, kAffineBase)).end();
  p.s0(cfgi(2, 2, kAffineCount0)).end();
  p.s0(cfgi(2, 3, kAffineStride0)).end();
  p.s0(cfgi(2, 4, kAffineCount1)).end();
  p.s0(cfgi(2, 5, static_cast<uint32_t>(kAffineStride1))).end();
  p.s0(cfgi(2, 6, 0)).end();
  p.s0(cfgi(2, 7, 0x1234)).end();
  for (unsigned use = 0; use < kAffineUses; ++use) {
    p.s0(rdcfg(r1, 2, 11)).end();
    p.ls(sw(r1, r29, static_cast<int32_t>(4 * use))).end();
    if (use == 1) p.ls(vst_s(v2, 1)).end();
    else p.ls(vld_s(V{static_cast<uint8_t>(11 + use)}, 1)).end();
  }
  pad(p, 3);
  for (unsigned use = 0; use < kAffineUses; ++use) {
    if (use == 1) continue;
    p.bundle().s0(addi(r2, r30, static_cast<int32_t>(64 * use))).end();
    p.ls(vst(V{static_cast<uint8_t>(11 + use)}, r2, 0)).end();
  }

  // AFFINE POINTER FIELD, AND A RESTART BY A FIELD WRITE
  p.s0(cfgi(2, 10, 1234)).end();
  p.s0(rdcfg(r3, 2, 10)).end();
  p.ls(vld_s(v20, 1)).end();
  p.ls(vld_s(v21, 1)).end();
  p.s0(cfgi(2, 6, 0)).end();
  p.s0(rdcfg(r4, 2, 11)).end();
  p.ls(vld_s(v22, 1)).end();
  p.s0(rdcfg(r5, 2, 10)).end();
  pad(p, 2);
  p.ls(sw(r3, r29, 32)).end();
  p.ls(sw(r4, r29, 36)).end();
  p.ls(sw(r5, r29, 40)).end();
  p.ls(vst(v21, r30, 0x100)).end();
  p.ls(vst(v22, r30, 0x120)).end();

  // LENGTH WRITTEN AFTER THE STEP
  // Only the step is checked here, because the pointer after a restart is
  // left to the model.
  p.s0(cfgi(3, 0, 1)).end();
  p.s0(cfgi(3, 1, kShortBuffer + 0x380)).end();
  p.s0(cfgi(3, 9, 50)).end();
  p.s0(cfgi(3, 8, 7)).end();
  p.s0(rdcfg(r12, 3, 10)).end();
  p.ls(vldc(v25, 2)).end();
  p.ls(vldc(v26, 2)).end();
  p.s0(rdcfg(r13, 3, 10)).end();
  p.ls(sw(r12, r29, 48)).end();
  p.ls(sw(r13, r29, 52)).end();
  p.ls(vst(v25, r30, 0x140)).end();
  p.ls(vst(v26, r30, 0x160)).end();

  // CIRCULAR BUFFER AND AFFINE WALK ACROSS THE ENDS OF MEMORY
  // The affine base is odd and its stride takes it below zero.
  configure(p, 1, kTopBuffer);
  p.ls(vldc(v27, 1)).end();
  p.ls(vld_s(v28, 1)).end();
  p.s0(cfgi(4, 0, 0)).end();
  p.s0(cfgi(4, 1, kLowAffine.base)).end();
  p.s0(cfgi(4, 2, 3)).end();
  p.s0(cfgi(4, 3, static_cast<uint32_t>(kLowAffine.stride))).end();
  p.ls(vld_s(v29, 3)).end();
  p.ls(vld_s(v30, 3)).end();
  p.ls(vld_s(v31, 3)).end();
  pad(p, 3);
  p.ls(vst(v27, r30, 0x180)).end();
  p.ls(vst(v28, r30, 0x1A0)).end();
  p.ls(vst(v29, r30, 0x1C0)).end();
  p.ls(vst(v30, r30, 0x1E0)).end();
  p.ls(vst(v31, r29, 0x60)).end();

  // USES UNDER AN ALL-OFF PREDICATE STILL STEP THE STREAM
  p.alu(pfroms(p3, r0)).end();
  configure(p, 3, kMasked);
  pad(p, 1);
  p.ls(vldc(v23, 3).pred(p3)).end();
  p.ls(vld_s(v24, 3).pred(p3)).end();
  p.ls(vst_s(v1, 3).pred(p3)).end();
  p.s0(rdcfg(r11, 4, 10)).end();
  p.ls(sw(r11, r29, 44)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool stream_edges(Harness& h) {
  // MEMORY
  // The long buffer covers the low 128 KiB.
  for (uint32_t address = 0; address < 0x20000; address += 0x8000)
    if (!dma_fill_vm(h, address, 0x8000)) return false;
  if (!dma_fill_vm(h, kShortBuffer, 0x400) || !dma_fill_vm(h, kStreamOut, 0x1000) || !fill_vm(h, 0x3FC00, 0x400))
    return false;
  Memory m = snapshot(h);

  std::vector<uint32_t> words = build_stream_edges();
  if (!run_program(h, words, 60000)) return false;
  if (!h.compare_vm(kStreamOut, 0x1000) || !h.compare_vm(0x3FC00, 0x400) || !h.compare_vm(0, 0x400)) return false;

  // EXPECTED, FROM THE STREAM RULES
  std::vector<Expected> list;
  struct State {
    Circular c;
    uint32_t step, pointer;
  };
  auto start = [](const Circular& c) { return State{c, c.step % c.length, c.pointer % c.length}; };
  auto vldc_lanes = [&](State& s) {
    Lanes lanes{};
    for (unsigned i = 0; i < 32; ++i)
      lanes[i] = m.read16(s.c.base + 2 * static_cast<uint32_t>((uint64_t(s.pointer) + uint64_t(i) * s.step) % s.c.length));
    s.pointer = (s.pointer + s.step) % s.c.length;
    return lanes;
  };
  auto unit_lanes = [&](State& s) {
    Lanes lanes{};
    for (unsigned i = 0; i < 32; ++i) lanes[i] = m.read16(s.c.base + 2 * s.pointer + 2 * i);
    s.pointer = (s.pointer + s.step) % s.c.length;
    return lanes;
  };
  State s0 = start(kLong), s1 = start(kSeven), s2 = start(kOne), s3 = start(kWhole);
  uint32_t early[5] = {s0.pointer, s0.c.base + 2 * s0.pointer, s1.pointer, s2.pointer, s3.pointer};
  const Lanes v1 = vldc_lanes(s0), v2 = vldc_lanes(s0), v3 = unit_lanes(s0);
  const Lanes v4 = vldc_lanes(s1), v5 = vldc_lanes(s1), v6 = vldc_lanes(s2), v7 = vldc_lanes(s3);
  for (unsigned i = 0; i < 32; ++i) m.write16(s0.c.base + 2 * s0.pointer + 2 * i, v7[i]);
  s0.pointer = (s0.pointer + s0.step) % s0.c.length;
  uint32_t late[5] = {s0.pointer, s0.c.base + 2 * s0.pointer, s1.pointer, s2.pointer, s3.pointer};
  const Lanes v8 = vldc_lanes(s0);
  const Lanes loaded[8] = {v1, v2, v3, v4, v5, v6, v7, v8};
  const char* names[8] = {"vldc B 65535 first",  "vldc B 65535 second", "vld.s on the circular stream",
                          "vldc B 7 L 1000 first", "vldc B 7 L 1000 second", "vldc B 1",
                          "vldc L equal to B",   "vldc after vst.s"};
  for (unsigned k = 0; k < 8; ++k) list.push_back({names[k], kStreamOut + 64 * k, loaded[k]});
  for (unsigned k = 0; k < 5; ++k) {
    if (!check_word(h, "circular field " + std::string(k == 1 ? "11" : "10") + " before the uses, read " +
                           std::to_string(k), kStreamOut + 0x800 + 4 * k, early[k]) ||
        !check_word(h, "circular field " + std::string(k == 1 ? "11" : "10") + " after the uses, read " +
                           std::to_string(k), kStreamOut + 0x814 + 4 * k, late[k])) {
      return false;
    }
  }

  // AFFINE WALK
  std::vector<uint32_t> addresses;
  for (unsigned use = 0; use < kAffineUses; ++use) {
    unsigned element = use % (kAffineCount0 * kAffineCount1);
    addresses.push_back(kAffineBase + (element % kAffineCount0) * kAffineStride0 +
                        static_cast<uint32_t>(static_cast<int32_t>(element / kAffineCount0) * kAffineStride1));
  }
  for (unsigned use = 0; use < kAffineUses; ++use) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + kStreamOut + 0x840 + 4 * use, seen)) return false;
    if (seen % kVmBytes != addresses[use] % kVmBytes) {
      return h.fail("affine field 11 before use " + std::to_string(use) + ": read " + hex(seen) +
                    ", the stream rules give " + hex(addresses[use] % kVmBytes));
    }
  }
  // use 1 stores v2, which holds the second vldc of stream 0
  for (unsigned i = 0; i < 32; ++i) m.write16(addresses[1] + 2 * i, v2[i]);
  for (unsigned use = 0; use < kAffineUses; ++use) {
    if (use == 1) continue;
    Lanes lanes{};
    for (unsigned i = 0; i < 32; ++i) lanes[i] = m.read16(addresses[use] + 2 * i);
    list.push_back({"affine use " + std::to_string(use), kStreamOut + 0x400 + 64 * use, lanes});
  }
  Lanes again{};
  for (unsigned i = 0; i < 32; ++i) again[i] = m.read16(addresses[1] + 2 * i);
  list.push_back({"affine second use after the pointer write", kStreamOut + 0x600, again});
  Lanes restarted{};
  for (unsigned i = 0; i < 32; ++i) restarted[i] = m.read16(kAffineBase + 2 * i);
  list.push_back({"affine first use after a restart", kStreamOut + 0x640, restarted});
  if (!check_expected(h, list)) return false;
  if (!check_word(h, "affine field 10 read back", kStreamOut + 0x860, 1234)) return false;
  uint32_t seen = 0;
  if (!h.read32(kVmBase + kStreamOut + 0x864, seen)) return false;
  if (seen % kVmBytes != kAffineBase) return h.fail("affine field 11 after a restart: read " + hex(seen));
  if (!check_word(h, "circular field 10 after three uses under an all-off predicate", kStreamOut + 0x86C,
                  3 * kMasked.step % kMasked.length)) {
    return false;
  }
  uint32_t before = 0, after = 0;
  if (!h.read32(kVmBase + kStreamOut + 0x870, before) || !h.read32(kVmBase + kStreamOut + 0x874, after)) return false;
  if (after != (before + 2 * (50 % 7)) % 7) {
    return h.fail("circular field 10 with B written after L = 50: " + std::to_string(before) + " before two uses, " +
                  std::to_string(after) + " after, the step reduced by B = 7 gives " +
                  std::to_string((before + 2 * (50 % 7)) % 7));
  }
  State top = start(kTopBuffer);
  list.push_back({"vldc over the wrap of memory", kStreamOut + 0x700, vldc_lanes(top)});
  list.push_back({"vld.s over the wrap of memory", kStreamOut + 0x740, unit_lanes(top)});
  for (int k = 0; k < 3; ++k) {
    Lanes lanes{};
    for (unsigned i = 0; i < 32; ++i) lanes[i] = m.read16(kLowAffine.base + static_cast<uint32_t>(k * kLowAffine.stride) + 2 * i);
    list.push_back({"affine use " + std::to_string(k) + " from an odd base below zero", k < 2 ? kStreamOut + 0x780 + 64 * k : kStreamOut + 0x900, lanes});
  }
  State late_length{Circular{kShortBuffer + 0x380, 7, 50, before}, 50 % 7, before % 7};
  list.clear();
  list.push_back({"vldc with B written after L, first", kStreamOut + 0x680, vldc_lanes(late_length)});
  list.push_back({"vldc with B written after L, second", kStreamOut + 0x6C0, vldc_lanes(late_length)});
  return check_expected(h, list);
}

// LS SYLLABLES UNDER THE BUNDLE RULES

// Bundles of exactly five vector reads with each LS op that reads the VRF,
// and pairs of writes that the exemptions allow. Fused FMA forms read 3,
// so their destinations are loaded first.
std::vector<uint32_t> build_legal_bundles() {
  Program p;
  p.bundle().s0(addi(r1, r0, 0x6000)).s1(addi(r2, r0, 66)).end();
  p.bundle().s0(addi(r3, r0, 0x6800)).s1(addi(r4, r0, 0x7000)).end();
  p.s0(cfgi(2, 0, 1)).end();
  p.s0(cfgi(2, 1, 0x6000)).end();
  p.s0(cfgi(2, 8, 37)).end();
  p.s0(cfgi(2, 9, 5)).end();
  p.ls(vld(v1, r1, 0)).end();
  p.ls(vld(v3, r1, 32)).end();
  p.ls(vld(v4, r1, 64)).end();
  p.ls(vld(v6, r1, 96)).end();
  p.ls(vld_ext(v10, r1, 0x1800)).end();
  for (uint8_t v = 13; v <= 22; ++v) p.ls(vld(V{v}, r1, 4 * v)).end();
  pad(p, 3);
  p.ls(vst(v1, r3, 0)).fma(fma_h(v13, v3, v4)).alu(vmov(v23, v6)).end();
  p.ls(vst_s(v1, 0)).fma(fma_h(v14, v3, v4)).alu(vmov(v24, v6)).end();
  p.ls(vsts(v1, r3, r2)).fma(fma_h(v15, v3, v4)).alu(vmov(v25, v6)).end();
  p.ls(vgather(v9, r1, v10)).fma(fma_h(v16, v3, v4)).alu(vmov(v26, v6)).end();
  p.ls(vscatter(v1, r3, v10)).fma(fma_h(v17, v3, v4)).end();
  p.ls(vscatter(v6, r3, v10)).fma(fadd_h(v18, v3, v4)).alu(vmov(v27, v6)).end();
  p.ls(vld(v11, r1, 0)).fma(fma_h(v19, v3, v4)).alu(vadd(v28, v3, v6)).end();
  p.ls(vlds(v12, r1, r2)).fma(fma_h(v20, v3, v4)).alu(vadd(v29, v3, v6)).end();
  p.ls(vldc(v2, 1)).fma(fma_h(v21, v3, v4)).alu(vadd(v30, v3, v6)).end();
  p.ls(vld_s(v5, 0)).fma(fma_h(v22, v3, v4)).alu(vadd(v31, v3, v6)).end();
  p.bundle().s0(addi(r0, r0, 5)).ls(lw(r0, r1, 4)).end();
  p.bundle().s0(addi(r6, r0, 5)).ls(lw(r7, r1, 8)).alu(vext(r8, v6, 3)).end();
  p.ls(vsync()).end();
  pad(p, 5);
  const V results[] = {v2, v5, v9, v11, v12, v13, v14, v15, v16, v17, v18, v19, v20, v21, v22,
                       v23, v24, v25, v26, v27, v28, v29, v30, v31};
  int32_t offset = 0;
  for (V v : results) {
    p.ls(vst(v, r4, offset)).end();
    offset += 32;
  }
  p.ls(sw(r6, r4, -4)).end();
  p.ls(sw(r7, r4, -8)).end();
  p.ls(sw(r8, r4, -12)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

struct BundleCase {
  const char* name;
  unsigned cause;
  void (*build)(Program&);
};

const BundleCase kBundleCases[] = {
    {"vst, fused FMA and vadd read six", 6, [](Program& p) { p.ls(vst(v1, r1, 0)).fma(fma_h(v2, v3, v4)).alu(vadd(v5, v6, v7)).end(); }},
    {"vst.s, fused FMA and vadd read six", 6, [](Program& p) { p.ls(vst_s(v1, 0)).fma(fma_h(v2, v3, v4)).alu(vadd(v5, v6, v7)).end(); }},
    {"vsts, fused FMA and vadd read six", 6, [](Program& p) { p.ls(vsts(v1, r1, r2)).fma(fma_h(v2, v3, v4)).alu(vadd(v5, v6, v7)).end(); }},
    {"vgather, fused FMA and vadd read six", 6, [](Program& p) { p.ls(vgather(v1, r1, v8)).fma(fma_h(v2, v3, v4)).alu(vadd(v5, v6, v7)).end(); }},
    {"vscatter, fadd and vadd read six", 6, [](Program& p) { p.ls(vscatter(v1, r1, v8)).fma(fadd_h(v2, v3, v4)).alu(vadd(v5, v6, v7)).end(); }},
    {"vscatter.csr, fused FMA and vadd read six", 6, [](Program& p) { p.ls(vscatter_csr(v1, r1)).fma(fma_h(v2, v3, v4)).alu(vadd(v5, v6, v7)).end(); }},
    {"lw and S0 write r5", 7, [](Program& p) { p.bundle().s0(addi(r5, r0, 1)).ls(lw(r5, r1, 0)).end(); }},
    {"lb and S1 write r5", 7, [](Program& p) { p.bundle().s0(nop()).s1(addi(r5, r0, 1)).ls(lb(r5, r1, 0)).end(); }},
    {"lhu and vext write r5", 7, [](Program& p) { p.ls(lhu(r5, r1, 0)).alu(vext(r5, v1, 0)).end(); }},
    {"vld and fadd write v4", 7, [](Program& p) { p.ls(vld(v4, r1, 0)).fma(fadd_h(v4, v1, v2)).end(); }},
    {"vgather and vmov write v4", 7, [](Program& p) { p.ls(vgather(v4, r1, v1)).alu(vmov(v4, v2)).end(); }},
    {"vldc and fused FMA write v4", 7, [](Program& p) { p.ls(vldc(v4, 0)).fma(fma_h(v4, v1, v2)).end(); }},
    {"vld.s and vbcast write v4", 7, [](Program& p) { p.ls(vld_s(v4, 0)).alu(vbcast(v4, r1)).end(); }},
};

constexpr uint32_t kCaseSpacing = 0x40;
constexpr uint32_t kLegalEntry = 0x1000;

bool ls_bundle_rules(Harness& h) {
  if (!dma_fill_vm(h, 0x6000, 0x2000)) return false;

  // ILLEGAL BUNDLES
  // Each case is a legal bundle, the illegal one, then done.
  std::vector<uint32_t> fault_pcs;
  const size_t count = sizeof kBundleCases / sizeof kBundleCases[0];
  for (size_t k = 0; k < count; ++k) {
    Program p;
    p.set_origin(kCaseSpacing * static_cast<uint32_t>(k));
    p.s0(addi(r1, r0, static_cast<int32_t>(k))).end();
    fault_pcs.push_back(p.here());
    kBundleCases[k].build(p);
    p.s0(done()).end();
    p.finish();
    if (!h.load_program(0, p.origin(), p.words())) return false;
  }
  if (!h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  for (size_t k = 0; k < count; ++k) {
    const BundleCase& c = kBundleCases[k];
    std::string name = c.name;
    if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegErrStatus, 0xFFF)) return false;
    uint64_t issues_before = h.issues;
    if (!h.start_kernel(0, kCaseSpacing * static_cast<uint32_t>(k))) return false;
    if (!h.wait_irq(5000)) return h.fail(name + ": no interrupt");
    uint32_t irq = 0, error = 0, fault_pc = 0;
    if (!h.read32(kRegIrqStatus, irq) || !h.read32(kRegErrStatus, error) || !h.read32(kRegFaultPc, fault_pc)) return false;
    if (!(irq & kIrqFault)) return h.fail(name + ": IRQ_STATUS fault bit clear, " + hex(irq));
    if ((error >> 8 & 0xF) != c.cause)
      return h.fail(name + ": ERR_STATUS cause " + std::to_string(error >> 8 & 0xF) + ", expected " + std::to_string(c.cause));
    if ((fault_pc & 0x1FFF) != fault_pcs[k]) return h.fail(name + ": FAULT_PC " + hex(fault_pc) + ", expected " + hex(fault_pcs[k]));
    if (h.issues - issues_before != 1) return h.fail(name + ": " + std::to_string(h.issues - issues_before) + " bundles issued");
    if (h.model().fault() != static_cast<pds::Fault>(c.cause)) return h.fail(name + ": the model gives another cause");
    if (h.lockstep().failed()) return h.fail(name + ": lock-step: " + h.lockstep().mismatch());
    uint32_t status = 0;
    if (!h.write32(kRegDbgCtrl, kDbgAbort) || !wait_status(h, kStatusRunning | kStatusHalted, 0, 200, status)) return false;
  }

  // LEGAL BUNDLES AT THE LIMITS
  // Indices below 0x400 keep the gather and the scatters inside the filled KiB.
  if (!dma_fill_vm(h, 0x0000, 0x100)) return false;
  std::vector<uint32_t> indices(16);
  for (uint32_t& word : indices) word = static_cast<uint32_t>(h.rng() & 0x03FF03FF);
  indices[3] = indices[4];
  if (!h.write_vm(0x7800, indices)) return false;
  std::vector<uint32_t> words = build_legal_bundles();
  if (!h.load_program(0, kLegalEntry, words)) return false;
  if (!check_program(h, 400, 0, kLegalEntry)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF)) return false;
  if (!h.start_kernel(0, kLegalEntry)) return false;
  if (!h.wait_irq(20000)) return false;
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq != kIrqDone) return h.fail("IRQ_STATUS after the legal bundles is " + hex(irq));
  if (!h.finish_kernel()) return false;
  return h.compare_vm(0x6000, 0x2000) && h.compare_vm(0, 0x100);
}

// AFFINE STREAM HOLDS
// A use of an affine stream waits only in the two cycles after a configuration
// write to that stream, whatever the other streams are doing.

struct HoldCase {
  std::string name;
  uint32_t pc;
  uint64_t gap;   // cycles from the bundle before, by the rules of Interlocks and holds
};

std::vector<uint32_t> build_affine_holds(std::vector<HoldCase>& cases) {
  Program p;
  // A use right after a configuration write to its stream waits two cycles.
  auto use = [&](const std::string& name, const Syl& syl, uint64_t gap) {
    cases.push_back({name, p.here(), gap});
    p.ls(syl).end();
  };

  // NOTHING ELSE CONFIGURED
  p.s0(cfgi(2, 0, 0)).end();
  p.s0(cfgi(2, 1, 0x6000)).end();
  use("vld.s after the base write", vld_s(v1, 1), 3);
  pad(p, 20);
  p.s0(cfgi(2, 3, 64)).end();
  use("vld.s after a stride write, 20 bundles on", vld_s(v2, 1), 3);
  p.s0(cfgi(2, 2, 4)).end();
  use("vst.s after a count write", vst_s(v1, 1), 3);
  pad(p, 20);

  // ANOTHER STREAM CIRCULAR
  configure(p, 0, Circular{0x6400, 37, 5, 3});
  use("vld.s while another stream computes its offsets", vld_s(v3, 1), 1);
  pad(p, 60);
  p.ls(vldc(v4, 0)).end();
  p.s0(cfgi(2, 1, 0x6200)).end();
  use("vld.s after a vldc of another stream", vld_s(v5, 1), 3);
  pad(p, 20);
  p.ls(vld_s(v6, 0)).end();
  p.s0(cfgi(2, 1, 0x6300)).end();
  use("vld.s after a vld.s of a circular stream", vld_s(v7, 1), 3);
  pad(p, 20);
  p.s0(cfgi(2, 1, 0x6100)).end();
  use("vld.s after a quiet period", vld_s(v8, 1), 3);
  pad(p, 3);

  // RESULTS
  p.s0(addi(r1, r0, 0x6800)).end();
  const V results[] = {v1, v2, v3, v4, v5, v6, v7, v8};
  for (unsigned k = 0; k < 8; ++k) p.ls(vst(results[k], r1, static_cast<int32_t>(32 * k))).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool affine_stream_hold(Harness& h) {
  if (!dma_fill_vm(h, 0x6000, 0x1000)) return false;
  std::vector<HoldCase> cases;
  std::vector<uint32_t> words = build_affine_holds(cases);
  if (!run_program(h, words, 20000)) return false;
  if (!h.compare_vm(0x6000, 0x1000)) return false;

  std::string held;
  for (const HoldCase& c : cases) {
    bool found = false;
    for (size_t k = 1; k < h.issue_trace.size(); ++k) {
      if (h.issue_trace[k].pc != c.pc) continue;
      found = true;
      uint64_t gap = h.issue_trace[k].cycle - h.issue_trace[k - 1].cycle;
      std::printf("affine_stream_hold: %s, issued %llu cycles after the bundle before it\n", c.name.c_str(),
                  static_cast<unsigned long long>(gap));
      if (gap != c.gap) {
        held += (held.empty() ? "" : "; ") + c.name + " (" + std::to_string(gap) + " cycles, expected " +
                std::to_string(c.gap) + ")";
      }
    }
    if (!found) return h.fail(c.name + ": not in the issue trace");
  }
  if (!held.empty()) return h.fail("affine stream uses issued off their hold: " + held);
  return true;
}

// STREAM FIELDS ABOVE 16 BITS
// Steps, pointers and counts are written as 32-bit values. Reduced one
// subtraction at a time they would take thousands of cycles, so the limit is
// generous.

constexpr Circular kWideSeven{0x6000, 7, 100000, 200000};
constexpr Circular kWideThousand{0x6100, 1000, 1000999, 1234567};
constexpr uint32_t kWideCount = 0x10000;
constexpr uint32_t kWalkBase = 0x6A00;
constexpr uint32_t kWalkCounts[3] = {2, 3, 2};
constexpr int32_t kWalkStrides[3] = {2, -0x40, 0x100};
constexpr unsigned kWalkUses = 14;

std::vector<uint32_t> build_wide_fields() {
  Program p;
  p.s0(addi(r20, r0, 0x7000)).end();
  configure(p, 1, kWideSeven);
  configure(p, 2, kWideThousand);
  p.s0(cfgi(4, 0, 0)).end();
  p.s0(cfgi(4, 1, 0x6800)).end();
  p.s0(cfgi(4, 2, kWideCount)).end();
  p.s0(cfgi(4, 3, 64)).end();
  p.s0(cfgi(4, 4, 2)).end();
  p.s0(cfgi(4, 5, 0x100)).end();

  p.s0(rdcfg(r1, 2, 10)).end();
  p.s0(rdcfg(r2, 3, 10)).end();
  p.ls(vldc(v1, 1)).end();
  p.ls(vldc(v2, 2)).end();
  p.s0(rdcfg(r3, 2, 10)).end();
  p.s0(rdcfg(r4, 3, 10)).end();
  p.s0(rdcfg(r5, 4, 11)).end();
  p.ls(vld_s(v3, 3)).end();
  p.s0(rdcfg(r6, 4, 11)).end();
  p.ls(vld_s(v4, 3)).end();
  pad(p, 3);
  const V vectors[] = {v1, v2, v3, v4};
  for (unsigned k = 0; k < 4; ++k) p.ls(vst(vectors[k], r20, static_cast<int32_t>(32 * k))).end();
  const R scalars[] = {r1, r2, r3, r4, r5, r6};
  for (unsigned k = 0; k < 6; ++k) p.ls(sw(scalars[k], r20, static_cast<int32_t>(4 * k - 64))).end();

  // THREE DIMENSIONS THROUGH THEIR WRAP
  p.s0(cfgi(1, 0, 0)).end();
  p.s0(cfgi(1, 1, kWalkBase)).end();
  for (unsigned d = 0; d < 3; ++d) {
    p.s0(cfgi(1, 2 + 2 * d, kWalkCounts[d])).end();
    p.s0(cfgi(1, 3 + 2 * d, static_cast<uint32_t>(kWalkStrides[d]))).end();
  }
  p.s0(addi(r21, r20, 0x200)).end();
  for (unsigned use = 0; use < kWalkUses; ++use) {
    p.s0(rdcfg(r7, 1, 11)).end();
    p.ls(sw(r7, r21, static_cast<int32_t>(4 * use))).end();
    p.ls(vld_s(v5, 0)).end();
  }
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool stream_wide_fields(Harness& h) {
  if (!dma_fill_vm(h, 0x6000, 0x2000)) return false;
  Memory m = snapshot(h);
  if (!run_program(h, build_wide_fields(), 400000)) return false;
  if (!h.compare_vm(0x6000, 0x2000)) return false;

  auto vldc_lanes = [&](const Circular& c) {
    Lanes lanes{};
    for (unsigned i = 0; i < 32; ++i) {
      uint64_t element = (uint64_t(c.pointer % c.length) + uint64_t(i) * (c.step % c.length)) % c.length;
      lanes[i] = m.read16(c.base + 2 * static_cast<uint32_t>(element));
    }
    return lanes;
  };
  auto unit = [&](uint32_t address) {
    Lanes lanes{};
    for (unsigned i = 0; i < 32; ++i) lanes[i] = m.read16(address + 2 * i);
    return lanes;
  };
  std::vector<Expected> list = {{"vldc B 7, L 100000, pointer 200000", 0x7000, vldc_lanes(kWideSeven)},
                                {"vldc B 1000, L 1000999, pointer 1234567", 0x7040, vldc_lanes(kWideThousand)},
                                {"affine first use", 0x7080, unit(0x6800)},
                                {"affine second use with count 0x10000", 0x70C0, unit(0x6840)}};
  const uint32_t words[6] = {kWideSeven.pointer % 7,
                             kWideThousand.pointer % 1000,
                             (kWideSeven.pointer + kWideSeven.step) % 7,
                             (kWideThousand.pointer + kWideThousand.step) % 1000,
                             0x6800,
                             0x6840};
  const char* names[6] = {"field 10 of B 7", "field 10 of B 1000", "field 10 of B 7 after a use",
                          "field 10 of B 1000 after a use", "affine field 11 first", "affine field 11 second"};
  for (unsigned k = 0; k < 6; ++k)
    if (!check_word(h, names[k], 0x7000 - 64 + 4 * k, words[k])) return false;
  for (unsigned use = 0; use < kWalkUses; ++use) {
    unsigned element = use % (kWalkCounts[0] * kWalkCounts[1] * kWalkCounts[2]);
    unsigned i0 = element % kWalkCounts[0], i1 = element / kWalkCounts[0] % kWalkCounts[1];
    unsigned i2 = element / (kWalkCounts[0] * kWalkCounts[1]);
    uint32_t address = kWalkBase + static_cast<uint32_t>(static_cast<int32_t>(i0) * kWalkStrides[0] +
                                                         static_cast<int32_t>(i1) * kWalkStrides[1] +
                                                         static_cast<int32_t>(i2) * kWalkStrides[2]);
    if (!check_word(h, "field 11 of a three-dimensional walk before use " + std::to_string(use), 0x7200 + 4 * use, address))
      return false;
  }
  return check_expected(h, list);
}

// COLUMN STORES BESIDE AN UNFINISHED SCATTER
// Fixed-path stores to other columns of the bank words that a queued scatter
// writes need no vsync. A byte store merges within its own column only.

constexpr uint32_t kColumns = 0x8000;      // 32 rows of 128 bytes, all in bank 0
constexpr uint32_t kSlow = 0xA000;
constexpr uint32_t kColumnData = 0xB000;
constexpr uint32_t kColumnIndices = 0xB800;
constexpr uint32_t kColumnMasks[3] = {0xFFFFFFFE, 0xFFFFFFFD, 0xFFFFFFFB};

std::vector<uint32_t> build_column_stores(uint32_t& vsync_pc) {
  Program p;
  p.bundle().s0(addi(r1, r0, kColumns)).s1(addi(r2, r0, kSlow)).end();
  p.bundle().s0(addi(r3, r0, 128)).s1(addi(r4, r0, kColumnData)).end();
  p.bundle().s0(addi(r6, r0, 0x5A)).s1(addi(r7, r0, 0x1234)).end();
  for (unsigned i = 0; i < 8; ++i) p.s0(addi(R{static_cast<uint8_t>(8 + i)}, r1, static_cast<int32_t>(128 * i))).end();
  for (unsigned k = 0; k < 3; ++k) {
    p.s0(addi(R{static_cast<uint8_t>(16 + k)}, r0, static_cast<int32_t>(kColumnMasks[k]))).end();
    p.alu(pfroms(P{static_cast<uint8_t>(1 + k)}, R{static_cast<uint8_t>(16 + k)})).end();
  }
  p.s0(addi(r19, r1, 128 * 9)).end();
  p.s0(addi(r20, r1, 128 * 10)).end();
  p.s0(addi(r21, r1, 128 * 8)).end();
  p.ls(vld(v1, r4, 0)).end();
  p.ls(vld(v2, r4, 32)).end();
  p.ls(vld_ext(v20, r4, kColumnIndices - kColumnData)).end();
  pad(p, 3);

  // THREE ONE-BANK LOADS, THEN THE SCATTER BEHIND THEM
  p.ls(vlds(v10, r2, r3)).end();
  p.ls(vlds(v11, r2, r3)).end();
  p.ls(vlds(v12, r2, r3)).end();
  p.ls(vscatter(v1, r1, v20)).end();

  // STORES TO THE OTHER COLUMNS OF THE SAME WORDS
  for (unsigned i = 0; i < 8; ++i) {
    unsigned column = i % 3;
    R row{static_cast<uint8_t>(8 + i)};
    p.ls(sb(r6, row, static_cast<int32_t>(2 * ((column + 1) % 4) + 1))).end();
    p.ls(sh(r7, row, static_cast<int32_t>(2 * ((column + 2) % 4)))).end();
  }
  p.ls(vst(v2, r19, 0).pred(p1)).end();
  p.ls(vst(v2, r20, 0).pred(p2)).end();
  p.ls(vst(v2, r21, 0).pred(p3)).end();
  vsync_pc = p.here();
  p.ls(vsync()).end();

  // BYTE STORES NEXT TO OTHER STORES AND LOADS OF THEIR COLUMN
  p.s0(addi(r22, r1, 0x1000)).end();
  p.ls(sb(r6, r22, 1)).end();
  p.ls(vst(v2, r22, 0)).end();
  p.ls(vst(v1, r22, 32)).end();
  p.ls(sb(r6, r22, 0x41)).end();
  p.ls(sb(r6, r22, 0x45)).end();
  p.ls(sh(r7, r22, 0x44)).end();
  p.ls(sh(r7, r22, 0x48)).end();
  p.ls(sb(r6, r22, 0x48)).end();
  p.ls(sb(r6, r22, 0x4C)).end();
  p.ls(sb(r7, r22, 0x4D)).end();
  p.ls(sb(r6, r22, 0x50)).end();
  p.ls(vld(v3, r22, 0x28)).end();
  p.ls(sb(r7, r22, 0x53)).end();
  p.ls(lbu(r23, r22, 0x53)).end();
  p.ls(sw(r6, r22, 0x54)).end();
  p.ls(sb(r7, r22, 0x56)).end();
  p.ls(lw(r24, r22, 0x54)).end();
  pad(p, 3);
  p.ls(vst(v3, r22, 0x80)).end();
  p.ls(sw(r23, r22, 0x7C)).end();
  p.ls(sw(r24, r22, 0x78)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool column_stores(Harness& h) {
  if (!dma_fill_vm(h, kColumns, 0x4000)) return false;
  Lanes indices{};
  for (unsigned i = 0; i < 32; ++i) indices[i] = static_cast<uint16_t>(64 * i + i % 3);
  if (!h.write_vm(kColumnIndices, lane_words(indices))) return false;
  Memory m = snapshot(h);

  uint32_t vsync_pc = 0;
  if (!run_program(h, build_column_stores(vsync_pc), 40000)) return false;
  if (!h.compare_vm(kColumns, 0x4000)) return false;

  // The scatter must still have been queued when the stores issued.
  bool held = false;
  for (size_t k = 1; k < h.issue_trace.size(); ++k)
    if (h.issue_trace[k].pc == vsync_pc) held = h.issue_trace[k].cycle - h.issue_trace[k - 1].cycle > 1;
  if (!held) return h.fail("vsync issued without a hold, so the scatter had finished before the stores");

  // EXPECTED
  Lanes v1{}, v2{};
  for (unsigned i = 0; i < 32; ++i) {
    v1[i] = m.read16(kColumnData + 2 * i);
    v2[i] = m.read16(kColumnData + 64 + 2 * i);
  }
  for (unsigned i = 0; i < 32; ++i) m.write16(kColumns + 2u * indices[i], v1[i]);
  for (unsigned i = 0; i < 8; ++i) {
    unsigned column = i % 3;
    m.bytes[kColumns + 128 * i + 2 * ((column + 1) % 4) + 1] = 0x5A;
    m.write16(kColumns + 128 * i + 2 * ((column + 2) % 4), 0x1234);
  }
  const uint32_t rows[3] = {9, 10, 8};
  for (unsigned k = 0; k < 3; ++k)
    for (unsigned i = 0; i < 32; ++i)
      if (kColumnMasks[k] >> i & 1) m.write16(kColumns + 128 * rows[k] + 2 * i, v2[i]);
  constexpr uint32_t kMerge = kColumns + 0x1000;
  m.bytes[kMerge + 1] = 0x5A;
  for (unsigned i = 0; i < 32; ++i) m.write16(kMerge + 2 * i, v2[i]);
  for (unsigned i = 0; i < 32; ++i) m.write16(kMerge + 64 + 2 * i, v1[i]);
  m.bytes[kMerge + 0x41] = 0x5A;
  m.bytes[kMerge + 0x45] = 0x5A;
  m.write16(kMerge + 0x44, 0x1234);
  m.write16(kMerge + 0x48, 0x1234);
  m.bytes[kMerge + 0x48] = 0x5A;
  m.bytes[kMerge + 0x4C] = 0x5A;
  m.bytes[kMerge + 0x4D] = 0x34;
  m.bytes[kMerge + 0x50] = 0x5A;
  Lanes v3{};
  for (unsigned i = 0; i < 32; ++i) v3[i] = m.read16(kMerge + 0x50 + 2 * i);
  m.bytes[kMerge + 0x53] = 0x34;
  const uint32_t r23 = m.bytes[kMerge + 0x53];
  for (unsigned k = 0; k < 4; ++k) m.bytes[kMerge + 0x54 + k] = k == 0 ? 0x5A : 0;
  m.bytes[kMerge + 0x56] = 0x34;
  const uint32_t r24 = m.read32(kMerge + 0x54);
  for (unsigned i = 0; i < 32; ++i) m.write16(kMerge + 0x100 + 2 * i, v3[i]);
  m.bytes[kMerge + 0x7C] = static_cast<uint8_t>(r23);
  for (unsigned k = 1; k < 4; ++k) m.bytes[kMerge + 0x7C + k] = 0;
  for (unsigned k = 0; k < 4; ++k) m.bytes[kMerge + 0x78 + k] = static_cast<uint8_t>(r24 >> (8 * k));
  for (uint32_t offset = 0x1000; offset < 0x1140; offset += 4)
    if (!check_word(h, "word " + hex(kColumns + offset), kColumns + offset, m.read32(kColumns + offset))) return false;
  for (uint32_t offset = 0; offset < 32 * 128; offset += 4)
    if (!check_word(h, "word " + hex(kColumns + offset), kColumns + offset, m.read32(kColumns + offset))) return false;
  return true;
}

// SCALAR AND VECTOR ACCESSES WITH EXTENSION-WORD OFFSETS

struct ScalarAccess {
  uint8_t op;         // 0x10 to 0x14 loads, 0x18 to 0x1A stores
  uint32_t base;      // register value
  int32_t offset;     // extension word, in bytes
};

// Loads first read the filled image, then each store is read back by the
// load after it. The register bases are far from the addresses, so the
// offsets carry them across the top of memory and back.
const ScalarAccess kExtAccesses[] = {
    {0x14, 0x00000, 0x12345},    {0x10, 0x3FF00, 0x1FF},      {0x11, 0x3FF00, 0x1FF},
    {0x12, 0x10001, -0x10000},   {0x13, 0x40000, 0x3FFFF},    {0x14, 0xFFFFFFFF, 0x0400},
    {0x10, 0x00100, -0x0181},    {0x12, 0x7FFFF000, -0x7FFEF000},
    {0x18, 0x3FF00, 0x1FF},      {0x14, 0x3FF00, 0x1FC},      {0x19, 0x20001, 0x1FFFF},
    {0x13, 0x3FFFF, 0x00001},    {0x1A, 0x00100, -0x0103},    {0x14, 0x00000, 0x3FFFC},
    {0x1A, 0x12340000, 0x5679},  {0x14, 0x40000, 0x5678},
};

std::vector<uint32_t> build_ext_offsets() {
  Program p;
  p.bundle().s0(addi(r30, r0, 0x9000)).s1(addi(r29, r0, 0x1357ACE1)).end();
  p.bundle().s0(addi(r28, r0, 0x3FFF3)).s1(addi(r27, r0, 0x100)).end();
  const size_t count = sizeof kExtAccesses / sizeof kExtAccesses[0];
  for (size_t k = 0; k < count; ++k) {
    const ScalarAccess& a = kExtAccesses[k];
    R base{static_cast<uint8_t>(1 + k)};
    p.s0(addi(base, r0, static_cast<int32_t>(a.base))).end();
    R data = a.op >= 0x18 ? r29 : R{static_cast<uint8_t>(1 + k)};
    Syl syl = make_scalar_access(a.op, data, base, a.offset);
    p.ls(syl).end();
  }
  pad(p, 3);
  for (size_t k = 0; k < count; ++k)
    if (kExtAccesses[k].op < 0x18) p.ls(sw(R{static_cast<uint8_t>(1 + k)}, r30, static_cast<int32_t>(4 * k))).end();

  // VECTOR STORE AND LOAD, ODD OFFSETS ACROSS THE WRAP
  p.ls(vld(v1, r27, 0)).end();
  pad(p, 4);
  p.ls(vst_ext(v1, r28, 0x20)).end();
  p.ls(vld_ext(v2, r28, -0x1F)).end();
  pad(p, 4);
  p.ls(vst(v2, r30, 64)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool ls_extension_offsets(Harness& h) {
  if (!dma_fill_vm(h, 0x0000, 0x4000) || !dma_fill_vm(h, 0x8000, 0x2000) || !dma_fill_vm(h, 0x10000, 0x4000) ||
      !fill_vm(h, 0x3FC00, 0x400)) {
    return false;
  }
  Memory m = snapshot(h);
  if (!run_program(h, build_ext_offsets(), 40000)) return false;
  if (!h.compare_vm(0x0000, 0x4000) || !h.compare_vm(0x3FC00, 0x400) || !h.compare_vm(0x9000, 0x100)) return false;

  // EXPECTED
  const size_t count = sizeof kExtAccesses / sizeof kExtAccesses[0];
  const uint32_t stored = 0x1357ACE1;
  for (size_t k = 0; k < count; ++k) {
    const ScalarAccess& a = kExtAccesses[k];
    uint32_t address = (a.base + static_cast<uint32_t>(a.offset)) % kVmBytes;
    uint32_t value = 0;
    switch (a.op) {
      case 0x10: value = static_cast<uint32_t>(static_cast<int8_t>(m.bytes[address])); break;
      case 0x11: value = m.bytes[address]; break;
      case 0x12: value = static_cast<uint32_t>(static_cast<int16_t>(m.read16(address))); break;
      case 0x13: value = m.read16(address); break;
      case 0x14: value = m.read32(address); break;
      case 0x18: m.bytes[address] = static_cast<uint8_t>(stored); continue;
      case 0x19: m.write16(address, static_cast<uint16_t>(stored)); continue;
      default:
        for (unsigned b = 0; b < 4; ++b) m.bytes[(address & ~3u) + b] = static_cast<uint8_t>(stored >> (8 * b));
        continue;
    }
    if (!check_word(h, "scalar access " + std::to_string(k) + " at " + hex(address), 0x9000 + 4 * static_cast<uint32_t>(k), value))
      return false;
  }
  Lanes v1{};
  for (unsigned i = 0; i < 32; ++i) v1[i] = m.read16(0x100 + 2 * i);
  for (unsigned i = 0; i < 32; ++i) m.write16(0x3FFF3 + 0x20 + 2 * i, v1[i]);
  Lanes v2{};
  for (unsigned i = 0; i < 32; ++i) v2[i] = m.read16(0x3FFF3 - 0x1F + 2 * i);
  return check_expected(h, {{"vld after an odd extension offset across the wrap", 0x9080, v2}});
}

// ODD BASES WITH ODD OFFSETS AND STRIDES
// Bit 0 is dropped from the sum, never from the base and the offset apart.
// A separate drop would move every lane, or every other lane, by two bytes.

constexpr uint32_t kOdd = 0x6000;
constexpr uint32_t kOddStride = 0x21;
constexpr Circular kOddBuffer{kOdd + 0x800, 40, 3, 5};

std::vector<uint32_t> build_odd_sums() {
  Program p;
  p.bundle().s0(addi(r1, r0, kOdd + 0x001)).s1(addi(r2, r0, kOdd + 0x201)).end();
  p.bundle().s0(addi(r3, r0, kOddStride)).s1(addi(r4, r0, kOdd + 0x401)).end();
  p.bundle().s0(addi(r5, r0, kOdd + 0x101)).s1(addi(r6, r0, kOdd + 0x1000)).end();
  p.s0(cfgi(1, 0, 0)).end();
  p.s0(cfgi(1, 1, kOdd + 0x601)).end();
  p.s0(cfgi(1, 2, 4)).end();
  p.s0(cfgi(1, 3, kOddStride)).end();
  p.ls(vld_ext(v1, r1, 0x41)).end();
  p.ls(vlds(v2, r2, r3)).end();
  for (uint8_t v = 3; v <= 6; ++v) p.ls(vld_s(V{v}, 0)).end();
  p.ls(vst_ext(v2, r5, 0x3)).end();
  p.ls(vsts(v1, r4, r3)).end();
  p.ls(vsync()).end();

  // VLDC RIGHT AFTER A FIXED STORE TO ITS BUFFER
  configure(p, 1, kOddBuffer);
  pad(p, 40);
  p.s0(addi(r7, r0, kOddBuffer.base)).end();
  p.ls(vst(v3, r7, 0)).end();
  p.ls(vldc(v7, 1)).end();
  const V results[] = {v1, v2, v3, v4, v5, v6, v7};
  for (unsigned k = 0; k < 7; ++k) p.ls(vst(results[k], r6, static_cast<int32_t>(32 * k))).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool odd_address_sums(Harness& h) {
  if (!dma_fill_vm(h, kOdd, 0x1200)) return false;
  Memory m = snapshot(h);
  if (!run_program(h, build_odd_sums(), 20000)) return false;
  if (!h.compare_vm(kOdd, 0x1200)) return false;

  auto strided = [&](uint32_t base, uint32_t stride) {
    Lanes lanes{};
    for (unsigned i = 0; i < 32; ++i) lanes[i] = m.read16(base + i * stride);
    return lanes;
  };
  std::vector<Expected> list;
  const Lanes v1 = strided(kOdd + 0x001 + 0x41, 2), v2 = strided(kOdd + 0x201, kOddStride);
  list.push_back({"vld at an odd base plus an odd extension offset", kOdd + 0x1000, v1});
  list.push_back({"vlds at an odd base with an odd stride", kOdd + 0x1040, v2});
  for (unsigned use = 0; use < 4; ++use) {
    list.push_back({"vld.s use " + std::to_string(use) + " of an odd affine walk", kOdd + 0x1080 + 64 * use,
                    strided(kOdd + 0x601 + use * kOddStride, 2)});
  }
  const Lanes v3 = strided(kOdd + 0x601, 2);
  for (unsigned i = 0; i < 32; ++i) m.write16(kOdd + 0x101 + 0x3 + 2 * i, v2[i]);
  for (unsigned i = 0; i < 32; ++i) m.write16(kOdd + 0x401 + i * kOddStride, v1[i]);
  for (unsigned i = 0; i < 32; ++i) m.write16(kOddBuffer.base + 2 * i, v3[i]);
  Lanes v7{};
  for (unsigned i = 0; i < 32; ++i) v7[i] = m.read16(kOddBuffer.base + 2 * ((kOddBuffer.pointer + i * kOddBuffer.step) % kOddBuffer.length));
  list.push_back({"vldc right after a vst to its buffer", kOdd + 0x1180, v7});
  if (!check_expected(h, list)) return false;
  for (uint32_t offset = 0x100; offset < 0x800; offset += 4)
    if (!check_word(h, "word " + hex(kOdd + offset), kOdd + offset, m.read32(kOdd + offset))) return false;
  return true;
}

// BYTE STORES BESIDE HOST-WINDOW BYTE WRITES
// The kernel writes the odd byte of each column once with sb, and the host
// writes the even byte of the same column once with a one-byte strobe, timed
// from a first run to land from four cycles before the sb to four after.
// Both are read-merge-writes of one column, and neither may lose the other's
// byte. The two have no order, so the model is not used and every byte is
// known.

constexpr uint32_t kMergeArea = 0x9000;
constexpr unsigned kMergeColumns = 72;
constexpr unsigned kMergeSpacing = 12;      // bundles a column

std::vector<uint32_t> build_merge_kernel(uint32_t& store_pc) {
  Program p;
  Label last;
  p.bundle().s0(addi(r1, r0, kMergeArea)).s1(addi(r2, r0, 1)).end();
  p.s0(loopi(0, kMergeColumns, last)).end();
  store_pc = p.here();
  p.bundle().s0(addi(r1, r1, 2)).s1(addi(r2, r2, 1)).ls(sb(r2, r1, 1)).end();
  pad(p, kMergeSpacing - 2);
  p.bind(last);
  p.s0(nop()).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// Runs the kernel from a cleared area and returns the issue cycle of each
// sb, counted from the end of the START write. The host writes are queued
// at their cycles once START has been written.
bool run_merge(Harness& h, const std::vector<uint32_t>& words, uint32_t store_pc, const std::vector<int64_t>& host_cycles,
               std::vector<int64_t>& store_cycles, std::vector<std::shared_ptr<HostAccess>>& writes, uint64_t& origin) {
  for (uint32_t offset = 0; offset < 2 * kMergeColumns; offset += 4)
    if (!h.write32(kVmBase + kMergeArea + offset, 0)) return false;
  if (!h.load_program(0, 0, words)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  h.issue_trace.clear();
  h.trace_issues = true;
  uint64_t dones = h.done_events;
  if (!h.start_kernel(0, 0)) return false;
  origin = h.cycle();
  for (unsigned column = 0; column < host_cycles.size(); ++column) {
    uint32_t lane = column % 2;
    auto write = h.host.write_at(kVmBase + kMergeArea + 4 * (column / 2), uint32_t(0x80 | column) << (16 * lane),
                                 static_cast<uint64_t>(static_cast<int64_t>(origin) + host_cycles[column]));
    write->strobe = static_cast<uint8_t>(lane ? 0x4 : 0x1);
    writes.push_back(write);
  }
  if (!h.run_until([&]() { return h.done_events > dones && h.host.idle(); }, 100000, "the kernel's done")) return false;
  h.trace_issues = false;
  store_cycles.clear();
  for (const IssueEvent& issue : h.issue_trace)
    if (issue.pc == store_pc) store_cycles.push_back(static_cast<int64_t>(issue.cycle - origin));
  if (store_cycles.size() != kMergeColumns) return h.fail("found " + std::to_string(store_cycles.size()) + " sb issues");
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq & kIrqFault) return h.fail("merge kernel faulted");
  return true;
}

bool window_byte_merge(Harness& h) {
  h.lockstep_enabled = false;
  uint32_t store_pc = 0;
  const std::vector<uint32_t> words = build_merge_kernel(store_pc);

  // CALIBRATION RUN, KERNEL ALONE
  std::vector<int64_t> alone, store_cycles;
  std::vector<std::shared_ptr<HostAccess>> writes;
  uint64_t origin = 0;
  if (!run_merge(h, words, store_pc, {}, alone, writes, origin)) return false;

  // RUN WITH THE HOST WRITES
  std::vector<int64_t> host_cycles(kMergeColumns);
  for (unsigned column = 0; column < kMergeColumns; ++column)
    host_cycles[column] = alone[column] + static_cast<int64_t>(column % 9) - 4;
  if (!run_merge(h, words, store_pc, host_cycles, store_cycles, writes, origin)) return false;
  unsigned near = 0;
  for (unsigned column = 0; column < kMergeColumns; ++column) {
    if (writes[column]->resp != kRespOkay) return h.fail("host byte write " + std::to_string(column) + " refused");
    int64_t taken = static_cast<int64_t>(writes[column]->accepted_at - origin);
    if (std::llabs(taken - store_cycles[column]) <= 1) ++near;
  }
  std::printf("window_byte_merge: %u of %u host writes taken within one cycle of their column's sb issue\n", near,
              kMergeColumns);
  if (near == 0) return h.fail("no host write was taken within one cycle of its column's sb issue");

  // EVERY COLUMN HOLDS BOTH BYTES
  for (unsigned column = 0; column < kMergeColumns; column += 2) {
    uint32_t expected = 0;
    for (unsigned lane = 0; lane < 2; ++lane)
      expected |= (uint32_t(0x80 | (column + lane)) | uint32_t(column + lane + 1) << 8) << (16 * lane);
    if (!check_word(h, "columns " + std::to_string(column) + " and " + std::to_string(column + 1), kMergeArea + 2 * column, expected))
      return false;
  }
  return true;
}

RegisterTest register_ls_address_edges("ls_address_edges", ls_address_edges);
RegisterTest register_stream_edges("stream_edges", stream_edges);
RegisterTest register_ls_bundle_rules("ls_bundle_rules", ls_bundle_rules);
RegisterTest register_affine_stream_hold("affine_stream_hold", affine_stream_hold);
RegisterTest register_stream_wide_fields("stream_wide_fields", stream_wide_fields);
RegisterTest register_column_stores("column_stores", column_stores);
RegisterTest register_ls_extension_offsets("ls_extension_offsets", ls_extension_offsets);
RegisterTest register_odd_address_sums("odd_address_sums", odd_address_sums);
RegisterTest register_window_byte_merge("window_byte_merge", window_byte_merge);

}  // namespace

}  // namespace tb
