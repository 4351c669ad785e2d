#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "directed.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kRowPtr = 0x1000;
constexpr uint32_t kX = 0x4000;
constexpr uint32_t kY = 0x6000;
constexpr uint32_t kOut = 0x7000;            // vector results, 64 bytes each
constexpr uint32_t kScalars = 0x7F00;        // scalar results, 4 bytes each
constexpr uint32_t kWalkRows = 0x9000;       // JACC rows, 20 bytes each
constexpr uint32_t kRowSource = 0xB000;      // JACC entries by lane, for strided stores
constexpr uint32_t kRowVectors = 0xC000;     // JACC rows for jacc.row, 64 bytes each
constexpr uint32_t kOutBytes = 0x1000;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint16_t random_half(std::mt19937_64& rng) {
  return static_cast<uint16_t>((rng() & 0x8000) | (12 + rng() % 6) << 10 | (rng() & 0x3FF));
}

void clear_results(Image& image) {
  image.touch(kY, kY + 0x100);
  image.touch(kOut, kOut + kOutBytes);
  image.touch(kScalars, kScalars + 0x100);
}

void put_row_ptr(Image& image, const std::vector<uint32_t>& lengths, uint32_t error_row = ~0u) {
  std::vector<uint32_t> pointer = {0};
  for (uint32_t length : lengths) pointer.push_back(pointer.back() + length);
  if (error_row < lengths.size()) pointer[error_row + 1] = pointer[error_row] - 1;
  for (size_t r = 0; r < pointer.size(); ++r) image.put32(kRowPtr + 4 * static_cast<uint32_t>(r), pointer[r]);
  image.touch(kRowPtr, kRowPtr + 4 * static_cast<uint32_t>(pointer.size()));
}

void walk_descriptor(Program& p, uint32_t val_base, uint32_t first, uint32_t end) {
  p.s0(cfgi(7, 1, kRowPtr)).end();
  p.s0(cfgi(7, 2, 0)).end();
  p.s0(cfgi(7, 3, val_base)).end();
  p.s0(cfgi(7, 4, first)).end();
  p.s0(cfgi(7, 5, end)).end();
}

void store_vectors(Program& p, unsigned first, unsigned count, unsigned& slot) {
  for (unsigned k = 0; k < count; ++k)
    p.ls(vst_ext(V{static_cast<uint8_t>(first + k)}, r1, static_cast<int32_t>(kOut - 0x7000 + 64 * slot++))).end();
}

void store_scalars(Program& p, unsigned first, unsigned count) {
  for (unsigned k = 0; k < count; ++k)
    p.ls(sw(R{static_cast<uint8_t>(first + k)}, r11, static_cast<int32_t>(4 * k))).end();
}

// The four parts of a shape-0 block into v1 to v4, stored once they land.
void read_block(Program& p, unsigned& slot) {
  for (unsigned part = 0; part < 4; ++part) p.alu(jacc_rd(V{static_cast<uint8_t>(1 + part)}, part)).end();
  pad(p, 6);
  store_vectors(p, 1, 4, slot);
}

// Runs the loaded kernel in lock-step with the model to done within the
// cycle limit, then compares the result areas.
bool run_kernel(Harness& h, uint64_t limit, uint64_t* cycles = nullptr) {
  h.model().start(0, 0);
  if (!check_program(h, limit)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  uint64_t start = h.cycle();
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(limit) || !h.finish_kernel()) return false;
  if (cycles) *cycles = h.cycle() - start;
  return h.compare_vm(kY, 0x100) && h.compare_vm(kOut, kOutBytes) && h.compare_vm(kScalars, 0x100);
}

uint32_t model_scalar(Harness& h, unsigned k) { return model_word(h.model(), kScalars + 4 * k); }

// POPS BEFORE ANY WALK
// Every queue alone, the named queue first, then the queues together, with
// no walk started since reset. Each pop completes at once with an empty
// chunk: zero lanes, no row ends, nothing stored, and csr.pop returns all
// ones.
enum class Queue { pop, gather, value, scatter };

bool pops_before_walk(Harness& h, Queue first) {
  Image image;
  clear_results(image);
  for (uint32_t a = kY; a < kY + 0x100; a += 2) image.put16(a, 0xBEEF);
  if (!load_image(h, image)) return false;

  Program p;
  p.bundle().s0(lui(r1, 0x7000)).s1(lui(r2, kY)).end();
  p.s0(lui(r3, 0x5555)).s1(lui(r8, 0xFFFFFFFFu)).end();
  p.s0(lui(r11, kScalars)).s1(lui(r9, kX)).end();
  for (unsigned v = 1; v <= 6; ++v) p.alu(vbcast(V{static_cast<uint8_t>(v)}, r3)).end();
  p.alu(pfroms(p1, r8)).end();
  p.alu(pfroms(p2, r8)).end();
  pad(p, 2);

  // each queue alone
  std::vector<Queue> order = {Queue::pop, Queue::gather, Queue::value, Queue::scatter};
  std::rotate(order.begin(), std::find(order.begin(), order.end(), first), order.end());
  for (Queue q : order) {
    if (q == Queue::pop) p.s0(csr_pop(r4)).end();
    if (q == Queue::gather) p.ls(vgather_csr(v1, r9)).end();
    if (q == Queue::value) p.alu(csr_val(v2, p1)).end();
    if (q == Queue::scatter) p.ls(vscatter_csr(v3, r2)).end();
  }
  pad(p, 1);

  // together, and a scatter beside csr.pop
  p.s0(csr_pop(r5)).ls(vgather_csr(v4, r9)).alu(csr_val(v5, p2)).end();
  p.s0(csr_pop(r6)).ls(vscatter_csr(v6, r2)).end();
  p.ls(vsync()).end();

  // status and positions stay 0
  p.s0(rdcfg(r7, 7, 6)).end();
  p.s0(rdcfg(r8, 7, 7)).end();
  p.s0(rdcfg(r10, 7, 8)).end();
  p.s0(rdcfg(r12, 7, 9)).end();
  p.alu(ptos(r13, p1)).end();
  p.alu(ptos(r14, p2)).end();
  pad(p, 2);
  unsigned slot = 0;
  store_vectors(p, 1, 5, slot);
  store_scalars(p, 4, 11);
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;

  uint64_t cycles = 0;
  if (!run_kernel(h, 2000, &cycles)) return false;
  for (unsigned k : {0u, 1u, 2u}) {
    if (model_scalar(h, k) != 0xFFFFFFFFu) return h.fail("model: csr.pop before any walk gave " + hex(model_scalar(h, k)));
  }
  std::printf("pops before any walk: %u bundles in %llu cycles\n", static_cast<unsigned>(h.model().bundles()),
              static_cast<unsigned long long>(cycles));
  return true;
}

bool csr_pop_before_walk(Harness& h) { return pops_before_walk(h, Queue::pop); }
bool csr_gather_before_walk(Harness& h) { return pops_before_walk(h, Queue::gather); }
bool csr_val_before_walk(Harness& h) { return pops_before_walk(h, Queue::value); }
bool csr_scatter_before_walk(Harness& h) { return pops_before_walk(h, Queue::scatter); }

// READOUT BEFORE THE POP OF A WALK THAT STOPS SHORT
// Shape 0, every block read with its jacc.rd ahead of its csr.pop. After the
// last block a jacc.rd finds no block able to close, because the walk failed,
// was stopped by a mode write, or has only empty rows left. It must complete
// at once with zeros and the sticky no-block bit.
enum class ShortWalk { error, mode_write, trailing_empty };

bool jacc_rd_short_walk(Harness& h, ShortWalk kind) {
  Image image;
  std::vector<uint32_t> lengths;
  uint32_t error_row = ~0u;
  switch (kind) {
    case ShortWalk::error: lengths = {3, 0, 4, 2, 6, 5}; error_row = 4; break;
    case ShortWalk::mode_write: lengths = {3, 0, 4, 2, 5, 0, 0}; break;
    case ShortWalk::trailing_empty: lengths = {3, 4, 0, 2, 0, 0, 0}; break;
  }
  put_row_ptr(image, lengths, error_row);
  for (uint32_t k = 0; k < 10 * 20; ++k) image.put16(kWalkRows + 2 * k, random_half(h.rng));
  image.touch(kWalkRows, kWalkRows + 400);
  clear_results(image);
  if (!load_image(h, image)) return false;

  uint32_t blocks = 0;
  for (size_t r = 0; r < lengths.size() && r < error_row; ++r) blocks += lengths[r] != 0;
  const uint32_t rows = static_cast<uint32_t>(lengths.size());

  Program p;
  p.bundle().s0(lui(r1, 0x7000)).s1(lui(r11, kScalars)).end();
  p.s0(cfgi(8, 0, 0)).end();
  walk_descriptor(p, kWalkRows, 0, rows);
  p.s0(cfgi(7, 0, 2)).end();
  unsigned slot = 0, scalar = 12;
  for (uint32_t b = 0; b < blocks; ++b) {
    p.alu(jacc_rd(v1, 0)).end();
    p.s0(csr_pop(R{static_cast<uint8_t>(scalar++)})).alu(jacc_rd(v2, 1)).end();
    p.alu(jacc_rd(v3, 2)).end();
    p.alu(jacc_rd(v4, 3)).end();
    pad(p, 6);
    store_vectors(p, 1, 4, slot);
  }

  if (kind == ShortWalk::mode_write) {
    // Every block has been sent, the walk has not ended. The stop leaves no
    // block to close, and a new walk on the same rows is then read out.
    p.s0(cfgi(7, 0, 0)).end();
    p.alu(jacc_rd(v5, 0)).end();
    pad(p, 6);
    p.s0(rdcfg(R{static_cast<uint8_t>(scalar++)}, 8, 1)).end();
    p.s0(cfgi(8, 1, 0)).end();
    store_vectors(p, 5, 1, slot);
    p.s0(cfgi(7, 0, 2)).end();
    for (uint32_t b = 0; b < blocks; ++b) {
      p.alu(jacc_rd(v1, 0)).end();
      p.s0(csr_pop(R{static_cast<uint8_t>(scalar++)})).alu(jacc_rd(v2, 1)).end();
      p.alu(jacc_rd(v3, 2)).end();
      p.alu(jacc_rd(v4, 3)).end();
      pad(p, 6);
      store_vectors(p, 1, 4, slot);
    }
  }

  // the readout that no block can serve, then the pop past the end
  p.alu(jacc_rd(v5, 0)).end();
  p.s0(csr_pop(R{static_cast<uint8_t>(scalar++)})).alu(jacc_rd(v6, 3)).end();
  pad(p, 6);
  p.s0(rdcfg(R{static_cast<uint8_t>(scalar++)}, 8, 1)).end();
  p.s0(rdcfg(R{static_cast<uint8_t>(scalar++)}, 7, 6)).end();
  p.s0(rdcfg(R{static_cast<uint8_t>(scalar++)}, 7, 9)).end();
  store_vectors(p, 5, 2, slot);
  store_scalars(p, 12, scalar - 12);
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;
  if (!run_kernel(h, 20000)) return false;

  // the model's side of the rule, so that a model change cannot hide it
  unsigned status = scalar - 3 - 12;
  if (model_scalar(h, status) != 1) return h.fail("model: JACC status " + hex(model_scalar(h, status)) + ", want the no-block bit");
  for (uint32_t a = 0; a < 128; a += 4)
    if (model_word(h.model(), kOut + 64 * (slot - 2) + a) != 0) return h.fail("model: readout with no block is not zero");
  return true;
}

bool jacc_rd_walk_error(Harness& h) { return jacc_rd_short_walk(h, ShortWalk::error); }
bool jacc_rd_mode_write(Harness& h) { return jacc_rd_short_walk(h, ShortWalk::mode_write); }
bool jacc_rd_trailing_empty(Harness& h) { return jacc_rd_short_walk(h, ShortWalk::trailing_empty); }

// ROWS STORED JUST BEFORE THE WALK START
// The 32 JACC rows of a walk are written by ten strided stores (one entry of
// every row each, stride 20 bytes) in the ten bundles before the mode write
// that starts the walk, over older rows. The walk must read the new rows.
bool jacc_walk_strided_rows(Harness& h) {
  Image image;
  const std::vector<uint32_t> lengths = {5, 7, 0, 4, 6, 10};
  put_row_ptr(image, lengths);
  for (uint32_t k = 0; k < 10 * 32; ++k) image.put16(kWalkRows + 2 * k, random_half(h.rng));
  image.touch(kWalkRows, kWalkRows + 640);
  for (uint32_t k = 0; k < 32 * 10; ++k) image.put16(kRowSource + 2 * k, random_half(h.rng));
  image.touch(kRowSource, kRowSource + 640);
  clear_results(image);
  if (!load_image(h, image)) return false;

  Program p;
  p.bundle().s0(lui(r1, 0x7000)).s1(lui(r2, kRowSource)).end();
  p.s0(lui(r3, 20)).s1(lui(r11, kScalars)).end();
  for (unsigned e = 0; e < 10; ++e) p.s0(lui(R{static_cast<uint8_t>(12 + e)}, kWalkRows + 2 * e)).end();
  for (unsigned e = 0; e < 10; ++e) p.ls(vld_ext(V{static_cast<uint8_t>(10 + e)}, r2, static_cast<int32_t>(64 * e))).end();
  p.s0(cfgi(8, 0, 0)).end();
  walk_descriptor(p, kWalkRows, 0, static_cast<uint32_t>(lengths.size()));
  pad(p, 2);
  for (unsigned e = 0; e < 10; ++e)
    p.ls(vsts(V{static_cast<uint8_t>(10 + e)}, R{static_cast<uint8_t>(12 + e)}, r3)).end();
  p.s0(cfgi(7, 0, 2)).end();
  unsigned slot = 0, scalar = 4;
  for (uint32_t b = 0; b < 5; ++b) {
    p.s0(csr_pop(R{static_cast<uint8_t>(scalar++)})).end();
    read_block(p, slot);
  }
  p.s0(csr_pop(R{static_cast<uint8_t>(scalar++)})).end();
  store_scalars(p, 4, scalar - 4);
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;
  return run_kernel(h, 20000);
}

// JACC READOUT IN ANY ROW ORDER
// Three blocks of ten rows, with subnormal entries (products down to the
// accumulator LSB) and entries near the fp16 maximum (products past the fp16
// range), fed in five row orders: three through JACC-mode walks over row
// arrays in those orders, two through jacc.row. Every order must read out
// bit-identical, and equal to the exact sum rounded once, worked out here.
constexpr uint32_t kBlocks = 3;
constexpr uint32_t kBlockRows = 10;
constexpr uint32_t kOrders = 5;
constexpr uint32_t kWalkOrders = 3;

uint16_t order_half(std::mt19937_64& rng) {
  uint32_t roll = static_cast<uint32_t>(rng() % 100);
  uint16_t sign = static_cast<uint16_t>(rng() & 0x8000);
  if (roll < 15) return static_cast<uint16_t>(sign | (1 + rng() % 0x3FF));
  if (roll < 25) return static_cast<uint16_t>(sign | (29 + rng() % 2) << 10 | (rng() & 0x3FF));
  if (roll < 30) return 0;
  return static_cast<uint16_t>(sign | (1 + rng() % 30) << 10 | (rng() & 0x3FF));
}

__int128 half_value(uint16_t h) {
  unsigned exponent = h >> 10 & 0x1F;
  __int128 magnitude = h & 0x3FF;
  if (exponent) magnitude = (magnitude | 0x400) << (exponent - 1);
  return (h & 0x8000) ? -magnitude : magnitude;
}

// Round to nearest even of sum * 2^-48 to binary32. Every such sum is
// normal in binary32.
uint32_t nearest_single(__int128 sum) {
  if (sum == 0) return 0;
  uint32_t sign = sum < 0 ? 0x80000000u : 0;
  unsigned __int128 magnitude = sum < 0 ? static_cast<unsigned __int128>(-sum) : static_cast<unsigned __int128>(sum);
  int width = 0;
  for (unsigned __int128 m = magnitude; m; m >>= 1) ++width;
  int exponent = width - 1 - 48;
  unsigned __int128 kept;
  if (width <= 24) {
    kept = magnitude << (24 - width);
  } else {
    int drop = width - 24;
    kept = magnitude >> drop;
    unsigned __int128 rest = magnitude - (kept << drop);
    unsigned __int128 half = static_cast<unsigned __int128>(1) << (drop - 1);
    if (rest > half || (rest == half && (kept & 1))) ++kept;
    if (kept >> 24) {
      kept >>= 1;
      ++exponent;
    }
  }
  return sign | static_cast<uint32_t>(exponent + 127) << 23 | (static_cast<uint32_t>(kept) & 0x7FFFFF);
}

bool jacc_any_order(Harness& h) {
  std::vector<std::array<uint16_t, 10>> rows(kBlocks * kBlockRows);
  for (auto& row : rows)
    for (uint16_t& entry : row) entry = order_half(h.rng);

  // orders within each block: as drawn, reversed, three shuffles
  std::vector<std::vector<uint32_t>> orders(kOrders);
  for (uint32_t o = 0; o < kOrders; ++o) {
    for (uint32_t b = 0; b < kBlocks; ++b) {
      std::vector<uint32_t> within(kBlockRows);
      for (uint32_t i = 0; i < kBlockRows; ++i) within[i] = b * kBlockRows + i;
      if (o == 1 || o == 4) std::reverse(within.begin(), within.end());
      else if (o != 0) std::shuffle(within.begin(), within.end(), h.rng);
      orders[o].insert(orders[o].end(), within.begin(), within.end());
    }
  }

  Image image;
  put_row_ptr(image, std::vector<uint32_t>(kBlocks, kBlockRows));
  const uint32_t order_bytes = 20 * kBlocks * kBlockRows;
  for (uint32_t o = 0; o < kWalkOrders; ++o)
    for (uint32_t i = 0; i < orders[o].size(); ++i)
      for (uint32_t e = 0; e < 10; ++e) image.put16(kWalkRows + o * order_bytes + 20 * i + 2 * e, rows[orders[o][i]][e]);
  image.touch(kWalkRows, kWalkRows + kWalkOrders * order_bytes);
  for (uint32_t o = kWalkOrders; o < kOrders; ++o)
    for (uint32_t i = 0; i < orders[o].size(); ++i)
      for (uint32_t e = 0; e < 32; ++e) {
        uint32_t vector = (o - kWalkOrders) * kBlocks * kBlockRows + i;
        image.put16(kRowVectors + 64 * vector + 2 * e, e < 10 ? rows[orders[o][i]][e] : 0);
      }
  image.touch(kRowVectors, kRowVectors + 64 * (kOrders - kWalkOrders) * kBlocks * kBlockRows);
  clear_results(image);
  if (!load_image(h, image)) return false;

  Program p;
  p.bundle().s0(lui(r1, 0x7000)).s1(lui(r5, kRowVectors)).end();
  p.s0(lui(r11, kScalars)).end();
  p.s0(cfgi(8, 0, 0)).end();
  unsigned slot = 0;
  for (uint32_t o = 0; o < kWalkOrders; ++o) {
    walk_descriptor(p, kWalkRows + o * order_bytes, 0, kBlocks);
    p.s0(cfgi(7, 0, 2)).end();
    for (uint32_t b = 0; b < kBlocks; ++b) {
      p.s0(csr_pop(r4)).end();
      read_block(p, slot);
    }
    p.s0(csr_pop(r4)).end();
  }
  for (uint32_t o = kWalkOrders; o < kOrders; ++o) {
    for (uint32_t b = 0; b < kBlocks; ++b) {
      uint32_t first = ((o - kWalkOrders) * kBlocks + b) * kBlockRows;
      for (uint32_t i = 0; i < kBlockRows; ++i)
        p.ls(vld_ext(V{static_cast<uint8_t>(10 + i)}, r5, static_cast<int32_t>(64 * (first + i)))).end();
      pad(p, 4);
      for (uint32_t i = 0; i < kBlockRows; ++i) p.alu(jacc_row(V{static_cast<uint8_t>(10 + i)})).end();
      p.alu(jacc_swap()).end();
      read_block(p, slot);
    }
  }
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;
  if (!run_kernel(h, 40000)) return false;

  // exact sums of each block, shape 0 layout: JtJ upper triangle, then Jtr
  for (uint32_t b = 0; b < kBlocks; ++b) {
    std::vector<uint32_t> expected;
    for (unsigned i = 0; i < 9; ++i)
      for (unsigned j = i; j < 9; ++j) {
        __int128 sum = 0;
        for (uint32_t k = 0; k < kBlockRows; ++k) sum += half_value(rows[b * kBlockRows + k][i]) * half_value(rows[b * kBlockRows + k][j]);
        expected.push_back(nearest_single(sum));
      }
    for (unsigned i = 0; i < 9; ++i) {
      __int128 sum = 0;
      for (uint32_t k = 0; k < kBlockRows; ++k) sum += half_value(rows[b * kBlockRows + k][i]) * half_value(rows[b * kBlockRows + k][9]);
      expected.push_back(nearest_single(sum));
    }
    expected.resize(64, 0);
    for (uint32_t o = 0; o < kOrders; ++o) {
      uint32_t base = kOut + 64 * 4 * (o * kBlocks + b);
      for (unsigned v = 0; v < 64; ++v) {
        uint32_t seen = model_word(h.model(), base + 4 * v);
        if (seen != expected[v]) {
          return h.fail("order " + std::to_string(o) + " block " + std::to_string(b) + " value " + std::to_string(v) +
                        ": model " + hex(seen) + ", exact sum rounded once " + hex(expected[v]));
        }
      }
    }
  }
  return true;
}

// DESCRIPTOR WRITTEN DURING A WALK
// Walk A runs on its descriptor while the kernel writes fields 1 to 5 for
// walk B, once right after the start and again between pops. The fields
// read back at once, walk A's chunks still come from A's arrays, and the
// next mode write starts walk B on the last fields written. Lanes are
// checked against chunks cut from the arrays here, as well as in lock-step.
constexpr uint32_t kColumnsA = 0x10000;
constexpr uint32_t kValuesA = 0x11000;
constexpr uint32_t kRowPtrB = 0x12000;
constexpr uint32_t kColumnsB = 0x13000;
constexpr uint32_t kValuesB = 0x14000;
constexpr uint32_t kXColumns = 256;

struct SmallWalk {
  std::vector<uint32_t> pointer{0};
  std::vector<uint16_t> column, value;
};

SmallWalk small_walk(Harness& h, const std::vector<uint32_t>& lengths) {
  SmallWalk w;
  for (uint32_t length : lengths) {
    for (uint32_t k = 0; k < length; ++k) {
      w.column.push_back(static_cast<uint16_t>(h.rng() % kXColumns));
      w.value.push_back(random_half(h.rng));
    }
    w.pointer.push_back(static_cast<uint32_t>(w.column.size()));
  }
  return w;
}

void put_small_walk(Image& image, const SmallWalk& w, uint32_t rp, uint32_t col, uint32_t val) {
  for (size_t r = 0; r < w.pointer.size(); ++r) image.put32(rp + 4 * static_cast<uint32_t>(r), w.pointer[r]);
  image.touch(rp, rp + 4 * static_cast<uint32_t>(w.pointer.size()));
  for (size_t k = 0; k < w.column.size(); ++k) {
    image.put16(col + 2 * static_cast<uint32_t>(k), w.column[k]);
    image.put16(val + 2 * static_cast<uint32_t>(k), w.value[k]);
  }
  image.touch(col, col + 2 * static_cast<uint32_t>(w.column.size()));
  image.touch(val, val + 2 * static_cast<uint32_t>(w.value.size()));
}

// Gathered x and values of chunk j of the walk over rows first to end - 1,
// zero above the lane count, and the chunk's row ends.
struct Expected {
  std::array<uint16_t, 32> gathered{};
  std::array<uint16_t, 32> values{};
  uint32_t row_ends = 0;
};

Expected expected_chunk(const SmallWalk& w, const std::vector<uint16_t>& x, uint32_t first, uint32_t end, uint32_t j) {
  Expected e;
  uint32_t begin = w.pointer[first] + 32 * j;
  for (uint32_t i = 0; i < 32 && begin + i < w.pointer[end]; ++i) {
    uint32_t k = begin + i;
    e.gathered[i] = x[w.column[k]];
    e.values[i] = w.value[k];
    for (uint32_t r = first; r < end; ++r)
      if (w.pointer[r + 1] == k + 1 && w.pointer[r + 1] > w.pointer[r]) ++e.row_ends;
  }
  return e;
}

bool csr_descriptor_during_walk(Harness& h) {
  SmallWalk a = small_walk(h, {3, 0, 40, 5, 0, 10});
  SmallWalk b = small_walk(h, {7, 20, 33, 2, 9});
  std::vector<uint16_t> x(kXColumns);
  for (uint16_t& v : x) v = random_half(h.rng);
  Image image;
  put_small_walk(image, a, kRowPtr, kColumnsA, kValuesA);
  put_small_walk(image, b, kRowPtrB, kColumnsB, kValuesB);
  for (uint32_t c = 0; c < kXColumns; ++c) image.put16(kX + 2 * c, x[c]);
  image.touch(kX, kX + 2 * kXColumns);
  clear_results(image);
  if (!load_image(h, image)) return false;

  Program p;
  p.bundle().s0(lui(r1, 0x7000)).s1(lui(r9, kX)).end();
  p.s0(lui(r11, kScalars)).end();
  p.s0(cfgi(7, 1, kRowPtr)).end();
  p.s0(cfgi(7, 2, kColumnsA)).end();
  p.s0(cfgi(7, 3, kValuesA)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, 6)).end();
  p.s0(cfgi(7, 0, 1)).end();

  // walk A runs while B's descriptor is written
  p.s0(cfgi(7, 1, kRowPtrB)).end();
  p.s0(cfgi(7, 2, kColumnsB)).end();
  p.s0(cfgi(7, 3, kValuesB)).end();
  p.s0(cfgi(7, 4, 0)).end();
  p.s0(cfgi(7, 5, 5)).end();
  p.ls(vgather_csr(v1, r9)).alu(csr_val(v2, p1)).end();
  p.s0(csr_pop(r12)).end();
  p.s0(cfgi(7, 4, 1)).end();
  p.s0(cfgi(7, 5, 4)).end();
  for (unsigned f = 1; f <= 5; ++f) p.s0(rdcfg(R{static_cast<uint8_t>(3 + f)}, 7, f)).end();
  p.ls(vgather_csr(v3, r9)).alu(csr_val(v4, p2)).end();
  p.s0(csr_pop(r13)).end();
  p.s0(csr_pop(r14)).ls(vgather_csr(v5, r9)).end();

  // walk B from the last fields written
  p.s0(cfgi(7, 0, 1)).end();
  p.ls(vgather_csr(v6, r9)).alu(csr_val(v7, p3)).end();
  p.s0(csr_pop(r15)).end();
  p.ls(vgather_csr(v8, r9)).alu(csr_val(v9, p4)).end();
  p.s0(csr_pop(r16)).end();
  p.s0(csr_pop(r17)).end();
  p.s0(rdcfg(r18, 7, 6)).end();
  p.s0(rdcfg(r19, 7, 7)).end();
  p.s0(rdcfg(r20, 7, 8)).end();
  p.s0(rdcfg(r21, 7, 9)).end();
  pad(p, 6);
  unsigned slot = 0;
  store_vectors(p, 1, 9, slot);
  const uint8_t stored[15] = {4, 5, 6, 7, 8, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21};
  for (unsigned k = 0; k < 15; ++k) p.ls(sw(R{stored[k]}, r11, static_cast<int32_t>(4 * k))).end();
  p.s0(done()).end();
  p.finish();
  if (!h.load_program(0, 0, p.words())) return false;
  if (!run_kernel(h, 40000)) return false;

  // fields as read back
  const uint32_t fields[5] = {kRowPtrB, kColumnsB, kValuesB, 1, 4};
  for (unsigned f = 0; f < 5; ++f) {
    if (model_scalar(h, f) != fields[f]) {
      return h.fail("field " + std::to_string(f + 1) + " read back " + hex(model_scalar(h, f)) + ", written " + hex(fields[f]));
    }
  }

  // chunks of walk A (rows 0 to 5), then of walk B (rows 1 to 3)
  struct Seen {
    unsigned gathered, values;
    const SmallWalk* walk;
    uint32_t first, end, chunk;
  };
  const Seen chunks[4] = {{1, 2, &a, 0, 6, 0}, {3, 4, &a, 0, 6, 1}, {6, 7, &b, 1, 4, 0}, {8, 9, &b, 1, 4, 1}};
  for (const Seen& c : chunks) {
    Expected e = expected_chunk(*c.walk, x, c.first, c.end, c.chunk);
    std::string what = std::string(c.walk == &a ? "walk A" : "walk B") + " chunk " + std::to_string(c.chunk);
    for (unsigned i = 0; i < 32; ++i) {
      uint16_t gathered = model_half(h.model(), kOut + 64 * (c.gathered - 1) + 2 * i);
      uint16_t value = model_half(h.model(), kOut + 64 * (c.values - 1) + 2 * i);
      if (gathered != e.gathered[i] || value != e.values[i]) {
        return h.fail(what + " lane " + std::to_string(i) + ": gathered " + hex(gathered) + " value " + hex(value) +
                      ", expected " + hex(e.gathered[i]) + " and " + hex(e.values[i]));
      }
    }
  }
  for (unsigned i = 0; i < 32; ++i) {
    if (model_half(h.model(), kOut + 64 * 4 + 2 * i) != 0) return h.fail("walk A gather after its end is not empty");
  }
  // csr.pop results, then walk B's status and queue positions
  const uint32_t after_end = 0xFFFFFFFFu;
  const uint32_t results[10] = {expected_chunk(a, x, 0, 6, 0).row_ends, expected_chunk(a, x, 0, 6, 1).row_ends, after_end,
                                expected_chunk(b, x, 1, 4, 0).row_ends, expected_chunk(b, x, 1, 4, 1).row_ends, after_end,
                                2, 2, 2, 2};
  for (unsigned k = 0; k < 10; ++k) {
    if (model_scalar(h, 5 + k) != results[k]) {
      return h.fail("scalar result " + std::to_string(5 + k) + " is " + hex(model_scalar(h, 5 + k)) + ", expected " +
                    hex(results[k]));
    }
  }
  return true;
}

RegisterTest register_csr_pop_before_walk("csr_pop_before_walk", csr_pop_before_walk);
RegisterTest register_csr_descriptor_during_walk("csr_descriptor_during_walk", csr_descriptor_during_walk);
RegisterTest register_csr_gather_before_walk("csr_gather_before_walk", csr_gather_before_walk);
RegisterTest register_csr_val_before_walk("csr_val_before_walk", csr_val_before_walk);
RegisterTest register_csr_scatter_before_walk("csr_scatter_before_walk", csr_scatter_before_walk);
RegisterTest register_jacc_rd_walk_error("jacc_rd_walk_error", jacc_rd_walk_error);
RegisterTest register_jacc_rd_mode_write("jacc_rd_mode_write", jacc_rd_mode_write);
RegisterTest register_jacc_rd_trailing_empty("jacc_rd_trailing_empty", jacc_rd_trailing_empty);
RegisterTest register_jacc_walk_strided_rows("jacc_walk_strided_rows", jacc_walk_strided_rows);
RegisterTest register_jacc_any_order("jacc_any_order", jacc_any_order);

}  // namespace

}  // namespace tb
