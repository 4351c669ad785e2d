#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <optional>
#include <stdexcept>
#include <string>
#include <vector>

#include "preempt.h"
#include "preempt_common.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

// SLOT REGIONS
// Offsets inside each slot's region. The two regions are disjoint, so each
// kernel's results can be set against its own uninterrupted model run.
constexpr uint32_t kRegion[2] = {0x00000, 0x1C000};
constexpr uint32_t kRowSource = 0x0000;      // eight fed rows, 64 bytes each
constexpr uint32_t kOperands = 0x0200;       // four FP operand vectors
constexpr uint32_t kRowPointers = 0x0400;    // 0x100 a walk
constexpr uint32_t kValues = 0x1000;         // 0x3800 a walk
constexpr uint32_t kOut = 0xF000;            // 256 bytes a readout
constexpr uint32_t kResults = 0x1B000;       // one word a stored scalar
constexpr uint32_t kPointerBytes = 0x100;
constexpr uint32_t kValueBytes = 0x3800;
constexpr uint32_t kOutSlots = 0xC000 / 256;
constexpr uint32_t kResultSlots = 0x1000 / 4;
constexpr unsigned kWalksMax = 4;
constexpr uint32_t kWindowMax = 40;          // CSR rows in a walk
constexpr uint32_t kMarginMax = 3;           // rows of the matrix outside the window, each side
constexpr uint32_t kLengthMax = 15;
constexpr uint32_t kFedBlocksMax = 10;
constexpr uint64_t kRunLimit = 800000;
constexpr uint64_t kStallLimit = 20000;      // no bundle issued, with no switch pending

// REGISTERS
// v1 to v7 are finite fed rows and v8 a row with a non-finite entry. v9 to
// v12 are FP operands, readouts rotate through v13 to v27 and FMA results
// through v28 to v31. Scalars rotate through r10 to r27.
constexpr uint8_t kFedFirst = 1, kFedCount = 7, kFedSpecial = 8;
constexpr uint8_t kOperandFirst = 9;
constexpr uint8_t kReadoutFirst = 13, kReadoutCount = 15;
constexpr uint8_t kFmaFirst = 28, kFmaCount = 4;
constexpr uint8_t kScalarFirst = 10, kScalarCount = 18;

unsigned parts_of(unsigned shape) { return shape == 1 ? 2 : shape == 2 ? 1 : 4; }

uint16_t finite_entry(Harness& h) {
  uint16_t sign = static_cast<uint16_t>(h.rng() & 0x8000);
  uint16_t mantissa = static_cast<uint16_t>(h.rng() & 0x3FF);
  switch (h.rng() % 8) {
    case 0: return sign | mantissa;                                   // subnormal
    case 1: return 0;
    case 2: return static_cast<uint16_t>(sign | (24 + h.rng() % 7) << 10 | mantissa);
    default: return static_cast<uint16_t>(sign | (5 + h.rng() % 20) << 10 | mantissa);
  }
}

uint16_t special_entry(Harness& h) {
  const uint16_t values[] = {0x7C00, 0xFC00, 0x7E00, 0x7D01, 0xFE00};
  return values[h.rng() % 5];
}

// WALK MATRICES
// Each walk has its own matrix. The window FIRST to END leaves up to three
// rows of the matrix out on each side, and about one block in ten has a
// non-finite entry in one of its rows.
struct Walk {
  uint32_t rp_base = 0, val_base = 0;
  uint32_t first = 0, end = 0;
  std::vector<uint32_t> lengths;
  uint32_t blocks = 0;           // non-empty rows inside the window
};

Walk make_walk(Harness& h, Image& image, uint32_t region, unsigned index) {
  Walk w;
  w.rp_base = region + kRowPointers + kPointerBytes * index;
  w.val_base = region + kValues + kValueBytes * index;
  uint32_t before = static_cast<uint32_t>(h.rng() % (kMarginMax + 1));
  uint32_t after = static_cast<uint32_t>(h.rng() % (kMarginMax + 1));
  uint32_t window = 1 + static_cast<uint32_t>(h.rng() % kWindowMax);
  uint32_t rows = before + window + after;
  bool empties = h.rng() % 5 == 0;               // a matrix with many empty blocks
  for (uint32_t r = 0; r < rows; ++r) {
    bool empty = h.rng() % (empties ? 2 : 6) == 0;
    w.lengths.push_back(empty ? 0 : 1 + static_cast<uint32_t>(h.rng() % kLengthMax));
  }
  w.first = before;
  w.end = before + window;
  if (h.rng() % 15 == 0) w.end = w.first - (w.first ? static_cast<uint32_t>(h.rng() % 2) : 0);   // no rows
  for (uint32_t r = w.first; r < w.end; ++r) w.blocks += w.lengths[r] ? 1 : 0;

  uint32_t pointer = 0, k = 0;
  image.put32(w.rp_base, 0);
  for (uint32_t r = 0; r < rows; ++r) {
    bool special = w.lengths[r] && h.rng() % 10 == 0;
    uint32_t special_row = special ? static_cast<uint32_t>(h.rng() % w.lengths[r]) : 0;
    for (uint32_t row = 0; row < w.lengths[r]; ++row, ++k) {
      for (uint32_t e = 0; e < 10; ++e) image.put16(w.val_base + 20 * k + 2 * e, finite_entry(h));
      if (special && row == special_row) image.put16(w.val_base + 20 * k + 2 * (h.rng() % 10), special_entry(h));
    }
    pointer += w.lengths[r];
    image.put32(w.rp_base + 4 * (r + 1), pointer);
  }
  image.touch(w.rp_base, w.rp_base + 4 * (rows + 1));
  image.touch(w.val_base, w.val_base + 20 * std::max<uint32_t>(k, 1));
  return w;
}

// KERNEL GENERATOR
// The kernel is built as a list of bundles first. Stores of readouts and
// scalars are held until their source has landed and then go into the LS
// slot of a later bundle, so pacing never breaks a latency rule. Spin-loop
// bodies hold nops only. Row distances count each loop body once, so the
// issued distance is never shorter.
struct Row {
  std::array<std::optional<Syl>, 5> slot;
  uint32_t spin = 0;             // loop count of a spin set-up
  bool body_last = false;
  bool locked = false;           // a loop body row, kept free of stores
};

struct PendingStore {
  size_t ready = 0;
  Syl store;
  int vector = -1, scalar = -1;
};

struct Counts {
  unsigned walks = 0, walk_blocks = 0, fed_blocks = 0, leftover_rows = 0, no_block_reads = 0;
  unsigned status_ops = 0, spins = 0, shape_changes = 0, stops_with_zero = 0, left_walks = 0;
};

class KernelBuilder {
 public:
  KernelBuilder(Harness& h, uint32_t region, Counts& counts) : h_(h), region_(region), counts_(counts) {}

  std::vector<uint32_t> build(Image& image);
  uint32_t readouts() const { return readouts_; }
  uint32_t results() const { return results_; }

 private:
  size_t new_row() {
    rows_.emplace_back();
    size_t index = rows_.size() - 1;
    place_ready_store(index);
    return index;
  }

  void place_ready_store(size_t index) {
    Row& row = rows_[index];
    if (row.locked || row.slot[LS]) return;
    for (auto it = pending_.begin(); it != pending_.end(); ++it) {
      if (it->ready > index) continue;
      row.slot[LS] = it->store;
      pending_.erase(it);
      return;
    }
  }

  // Places every held store that reads the register before it is written again.
  void flush_vector(int v) {
    while (std::any_of(pending_.begin(), pending_.end(), [&](const PendingStore& s) { return s.vector == v; })) new_row();
  }
  void flush_scalar(int r) {
    while (std::any_of(pending_.begin(), pending_.end(), [&](const PendingStore& s) { return s.scalar == r; })) new_row();
  }
  void flush_all() {
    while (!pending_.empty()) new_row();
  }

  V next_readout_register() {
    uint8_t v = static_cast<uint8_t>(kReadoutFirst + readout_register_++ % kReadoutCount);
    flush_vector(v);
    return V{v};
  }
  R next_scalar() {
    uint8_t r = static_cast<uint8_t>(kScalarFirst + scalar_++ % kScalarCount);
    flush_scalar(r);
    return R{r};
  }

  // A scalar produced in the given row, stored to the next result word.
  void store_scalar(size_t row, R r) {
    if (results_ >= kResultSlots) throw std::logic_error("result area full");
    pending_.push_back({row + 1, sw(r, r2, static_cast<int32_t>(4 * results_++)), -1, r.n});
  }

  void gap();
  void spin();
  void status_op();
  void maybe_status() {
    if (h_.rng() % 3 == 0) status_op();
  }
  void set_shape();
  size_t readout(unsigned part, V v, uint32_t out_slot, size_t row = SIZE_MAX);
  void no_block_read();
  void walk_phase(const Walk& w, uint32_t read_limit = UINT32_MAX);
  void fed_phase();

  Harness& h_;
  uint32_t region_;
  Counts& counts_;
  std::vector<Row> rows_;
  std::vector<PendingStore> pending_;
  unsigned readout_register_ = 0, scalar_ = 0, fma_ = 0;
  uint32_t readouts_ = 0, results_ = 0;
  unsigned shape_ = 0;
  bool walk_readable_ = true;    // no walk, or the last one has been popped past its end
};

void KernelBuilder::spin() {
  size_t setup = new_row();
  rows_[setup].spin = 2 + static_cast<uint32_t>(h_.rng() % 60);
  rows_[setup].slot[S0] = nop();
  unsigned body = 1 + static_cast<unsigned>(h_.rng() % 2);
  for (unsigned k = 0; k < body; ++k) {
    rows_.emplace_back();
    rows_.back().locked = true;
    rows_.back().slot[k % 2 ? S1 : S0] = nop();
  }
  rows_.back().body_last = true;
  ++counts_.spins;
}

// Random pacing: nothing, a few nops, a longer run of nops or a spin loop.
void KernelBuilder::gap() {
  unsigned pick = static_cast<unsigned>(h_.rng() % 20);
  if (pick < 7) return;
  if (pick < 15) {
    for (unsigned k = 1 + static_cast<unsigned>(h_.rng() % 6); k; --k) new_row();
  } else if (pick < 17) {
    for (unsigned k = 7 + static_cast<unsigned>(h_.rng() % 14); k; --k) new_row();
  } else {
    spin();
  }
}

// FP-flag-raising ops and writes and reads of the FP and JACC status.
void KernelBuilder::status_op() {
  ++counts_.status_ops;
  // the walk's status and positions, once its end has been popped
  if (walk_readable_ && h_.rng() % 10 == 0) {
    R r = next_scalar();
    size_t row = new_row();
    rows_[row].slot[S0] = rdcfg(r, 7, 6 + static_cast<unsigned>(h_.rng() % 4));
    store_scalar(row, r);
    return;
  }
  switch (h_.rng() % 8) {
    case 0:
    case 1: {
      // overflow, exact, invalid and underflow pairs of the operand vectors
      const uint8_t pairs[4][2] = {{0, 1}, {1, 1}, {2, 3}, {0, 0}};
      const uint8_t* pair = pairs[h_.rng() % 4];
      V d{static_cast<uint8_t>(kFmaFirst + fma_++ % kFmaCount)};
      size_t row = new_row();
      rows_[row].slot[FMA] = fmul_h(d, V{static_cast<uint8_t>(kOperandFirst + pair[0])},
                                     V{static_cast<uint8_t>(kOperandFirst + pair[1])});
      break;
    }
    case 2: {
      size_t row = new_row();
      rows_[row].slot[S0] = cfgi(0, 1, static_cast<uint32_t>(h_.rng() % 16));
      break;
    }
    case 3:
    case 4: {
      R r = next_scalar();
      size_t row = new_row();
      rows_[row].slot[S0] = rdcfg(r, 0, 1);
      store_scalar(row, r);
      break;
    }
    case 5: {
      size_t row = new_row();
      rows_[row].slot[S0] = cfgi(8, 1, static_cast<uint32_t>(h_.rng() % 4));
      break;
    }
    case 6: {
      R r = next_scalar();
      size_t row = new_row();
      rows_[row].slot[S0] = rdcfg(r, 8, 1);
      store_scalar(row, r);
      break;
    }
    default: {
      size_t row = new_row();
      rows_[row].slot[S0] = cfgi(0, 0, static_cast<uint32_t>(h_.rng() % 8));
      break;
    }
  }
}

// The shape changes only where no closed block waits for its readout.
void KernelBuilder::set_shape() {
  if (h_.rng() % 2) return;
  unsigned shape = static_cast<unsigned>(h_.rng() % 4);
  counts_.shape_changes += shape != shape_;
  shape_ = shape;
  size_t row = new_row();
  rows_[row].slot[S0] = cfgi(8, 0, shape);
}

size_t KernelBuilder::readout(unsigned part, V v, uint32_t out_slot, size_t row) {
  if (row == SIZE_MAX) row = new_row();
  rows_[row].slot[ALU] = jacc_rd(v, part);
  int32_t offset = static_cast<int32_t>(256 * out_slot + 64 * part);
  pending_.push_back({row + 6, vst_ext(v, r1, offset), v.n, -1});
  return row;
}

// A readout where no block can close: zeros and the no-block bit.
void KernelBuilder::no_block_read() {
  if (readouts_ >= kOutSlots) return;
  V v = next_readout_register();
  readout(0, v, readouts_++);
  ++counts_.no_block_reads;
}

// JACC-mode walk read out block by block. Pops run up to two blocks ahead
// of the readouts, and the pop of block b + 3 always follows the last part
// of block b. A pop after the last block waits for the walk's end. A walk
// with a read limit is left running at the kernel's done after that many
// blocks.
void KernelBuilder::walk_phase(const Walk& w, uint32_t read_limit) {
  uint32_t blocks = std::min(w.blocks, read_limit);
  ++counts_.walks;
  counts_.walk_blocks += blocks;
  set_shape();
  size_t row = new_row();
  rows_[row].slot[S0] = cfgi(7, 1, w.rp_base);
  rows_[new_row()].slot[S0] = cfgi(7, 3, w.val_base);
  rows_[new_row()].slot[S0] = cfgi(7, 4, w.first);
  rows_[new_row()].slot[S0] = cfgi(7, 5, w.end);
  maybe_status();
  rows_[new_row()].slot[S0] = cfgi(7, 0, 2);
  walk_readable_ = false;

  unsigned parts = parts_of(shape_);
  uint32_t popped = 0, read_blocks = 0, part = 0;
  unsigned lead = static_cast<unsigned>(h_.rng() % 3);
  uint32_t out_first = readouts_;
  readouts_ += blocks;
  if (readouts_ > kOutSlots) throw std::logic_error("readout area full");
  while (popped < blocks || read_blocks < blocks) {
    gap();
    maybe_status();
    bool pop_allowed = popped < blocks && popped <= read_blocks + 2;
    bool pop = pop_allowed && (read_blocks == blocks || popped <= read_blocks + lead);
    // now and then a part of the current block in the pop's bundle
    bool both = pop && read_blocks < blocks && h_.rng() % 3 == 0;
    std::optional<V> v;
    if (!pop || both) v = next_readout_register();
    R r = pop ? next_scalar() : r0;
    row = SIZE_MAX;
    if (pop) {
      row = new_row();
      rows_[row].slot[S0] = csr_pop(r);
      store_scalar(row, r);
      ++popped;
      if (!both) continue;
    }
    readout(part, *v, out_first + read_blocks, row);
    if (++part == parts) {
      part = 0;
      ++read_blocks;
      if (h_.rng() % 4 == 0) lead = static_cast<unsigned>(h_.rng() % 3);
    }
  }

  if (blocks < w.blocks || read_limit != UINT32_MAX) {
    ++counts_.left_walks;
    return;
  }

  // the end of the walk, its status and positions
  gap();
  R r = next_scalar();
  row = new_row();
  rows_[row].slot[S0] = csr_pop(r);
  store_scalar(row, r);
  walk_readable_ = true;
  maybe_status();
  if (h_.rng() % 2) {
    for (unsigned field = 6; field <= 9; ++field) {
      R f = next_scalar();
      row = new_row();
      rows_[row].slot[S0] = rdcfg(f, 7, field);
      store_scalar(row, f);
    }
  }
  if (h_.rng() % 3 == 0) {
    rows_[new_row()].slot[S0] = cfgi(7, 0, 0);
    ++counts_.stops_with_zero;
  }
  if (h_.rng() % 3 == 0) no_block_read();
  maybe_status();
}

// Blocks fed by jacc.row and closed by jacc.swap. The ops of block b + 3
// follow the last part of block b's readout, and a block is read only
// after its jacc.swap. Sometimes a few rows are left in the open bank for
// the next phase's first block.
void KernelBuilder::fed_phase() {
  set_shape();
  unsigned parts = parts_of(shape_);
  uint32_t blocks = 1 + static_cast<uint32_t>(h_.rng() % kFedBlocksMax);
  if (readouts_ + blocks > kOutSlots) blocks = kOutSlots - readouts_;
  counts_.fed_blocks += blocks;
  std::vector<uint32_t> lengths;
  for (uint32_t b = 0; b < blocks; ++b) lengths.push_back(h_.rng() % 8 == 0 ? 0 : 1 + static_cast<uint32_t>(h_.rng() % 12));
  uint32_t out_first = readouts_;
  readouts_ += blocks;

  uint32_t fed = 0, fed_rows = 0, read_blocks = 0, part = 0;
  auto fed_register = [&] {
    uint8_t v = h_.rng() % 20 == 0 ? kFedSpecial : static_cast<uint8_t>(kFedFirst + h_.rng() % kFedCount);
    return V{v};
  };
  while (read_blocks < blocks) {
    gap();
    maybe_status();
    if (read_blocks == fed && h_.rng() % 6 == 0) no_block_read();
    bool feed_allowed = fed < blocks && fed <= read_blocks + 2;
    bool read_allowed = read_blocks < fed;
    bool feed = feed_allowed && (!read_allowed || h_.rng() % 2);
    size_t row = 0;
    if (feed) {
      row = new_row();
      if (fed_rows < lengths[fed]) {
        rows_[row].slot[ALU] = jacc_row(fed_register());
        ++fed_rows;
      } else {
        rows_[row].slot[ALU] = jacc_swap();
        ++fed;
        fed_rows = 0;
      }
      continue;
    }
    V v = next_readout_register();
    readout(part, v, out_first + read_blocks);
    if (++part == parts) {
      part = 0;
      ++read_blocks;
    }
  }
  if (h_.rng() % 4 == 0) {
    unsigned left = 1 + static_cast<unsigned>(h_.rng() % 3);
    counts_.leftover_rows += left;
    for (unsigned k = 0; k < left; ++k) rows_[new_row()].slot[ALU] = jacc_row(fed_register());
  }
  if (h_.rng() % 3 == 0) no_block_read();
  maybe_status();
}

std::vector<uint32_t> KernelBuilder::build(Image& image) {
  // data: fed rows (v8 with one non-finite entry) and the FP operands
  for (uint32_t k = 0; k < 8; ++k)
    for (uint32_t e = 0; e < 32; ++e) image.put16(region_ + kRowSource + 64 * k + 2 * e, finite_entry(h_));
  image.put16(region_ + kRowSource + 64 * 7 + 2 * (h_.rng() % 10), special_entry(h_));
  for (uint32_t e = 0; e < 32; ++e) {
    image.put16(region_ + kOperands + 2 * e, 0x7BFF);
    image.put16(region_ + kOperands + 64 + 2 * e, 0x4000);
    image.put16(region_ + kOperands + 128 + 2 * e, e % 2 ? 0x0401 : 0x0000);
    image.put16(region_ + kOperands + 192 + 2 * e, e % 2 ? 0x3555 : 0x7C00);
  }
  image.touch(region_ + kRowSource, region_ + kOperands + 256);

  // SET-UP
  rows_[new_row()].slot[S0] = lui(r1, region_ + kOut);
  rows_[new_row()].slot[S0] = lui(r2, region_ + kResults);
  rows_[new_row()].slot[S0] = lui(r3, region_ + kRowSource);
  for (uint8_t k = 0; k < 12; ++k) {
    rows_[new_row()].slot[LS] = vld_ext(V{static_cast<uint8_t>(kFedFirst + k)}, r3, 64 * k);
  }
  rows_[new_row()].slot[S0] = cfgi(0, 0, static_cast<uint32_t>(h_.rng() % 8));
  for (unsigned k = 0; k < 5; ++k) new_row();

  // PHASES
  unsigned walks = 1 + static_cast<unsigned>(h_.rng() % kWalksMax);
  unsigned fed = static_cast<unsigned>(h_.rng() % 3);
  std::vector<bool> order(walks, true);
  order.insert(order.end(), fed, false);
  std::shuffle(order.begin(), order.end(), h_.rng);
  unsigned walk_index = 0;
  for (bool is_walk : order) {
    if (is_walk) walk_phase(make_walk(h_, image, region_, walk_index++));
    else fed_phase();
  }
  // now and then a walk still sending rows at done
  if (walk_index < kWalksMax && h_.rng() % 2) {
    Walk w = make_walk(h_, image, region_, walk_index);
    walk_phase(w, static_cast<uint32_t>(h_.rng() % (w.blocks + 1)));
  }

  // END
  for (unsigned k = h_.rng() % 3; k; --k) status_op();
  flush_all();
  image.touch(region_ + kOut, region_ + kOut + 256 * std::max<uint32_t>(readouts_, 1));
  image.touch(region_ + kResults, region_ + kResults + 4 * std::max<uint32_t>(results_, 1));

  Program p;
  std::vector<Label*> loops;
  for (const Row& row : rows_) {
    if (row.body_last) p.bind(*loops.back());
    Bundle bundle = p.bundle();
    bool any = false;
    for (unsigned s = 0; s < 5; ++s) {
      std::optional<Syl> syl = row.slot[s];
      if (s == S0 && row.spin) {
        loops.push_back(&p.label());
        syl = loopi(0, row.spin, *loops.back());
      }
      if (!syl) continue;
      switch (s) {
        case S0: bundle.s0(*syl); break;
        case S1: bundle.s1(*syl); break;
        case LS: bundle.ls(*syl); break;
        case FMA: bundle.fma(*syl); break;
        default: bundle.alu(*syl); break;
      }
      any = true;
    }
    if (!any) bundle.s0(nop());
    bundle.end();
  }
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  return p.words();
}

// THE TEST
// Both slots run generated JACC kernels: JACC-mode walks over random CSR
// matrices read out with random pacing, jacc.row phases once a walk has
// ended, and status reads and writes between them. The host preempts the
// running kernel at random cycles until both kernels have reached done. A
// kernel whose slot is switched to after its done starts again fresh and is
// finished by START at the end, and now and then a fresh START runs one
// kernel again after the last done. Every bundle is checked in lock-step,
// every saved image against the model, every readout and scalar stored
// against each kernel's uninterrupted model run.
bool preempt_jacc_random(Harness& h) {
  h.set_base_core(false);
  Image image;
  Counts counts[2];
  std::vector<uint32_t> words[2];
  uint32_t readouts[2] = {}, results[2] = {};
  for (unsigned slot = 0; slot < 2; ++slot) {
    KernelBuilder builder(h, kRegion[slot], counts[slot]);
    words[slot] = builder.build(image);
    readouts[slot] = builder.readouts();
    results[slot] = builder.results();
  }
  // the programs, for a failure report
  if (h.options().verbose) {
    for (unsigned slot = 0; slot < 2; ++slot)
      for (size_t w = 0; w < words[slot].size(); ++w)
        std::printf("slot %u word 0x%04zx: %s\n", slot, w, disassemble(words[slot][w]).c_str());
  }
  if (!load_image(h, image)) return false;
  for (unsigned slot = 0; slot < 2; ++slot) {
    if (!load_slot(h, {slot, 0, words[slot], {}, {}}) || !check_program(h, 400000, slot, 0)) return false;
  }
  pds::Model alone[2] = {h.model(), h.model()};
  for (unsigned slot = 0; slot < 2; ++slot)
    if (!uninterrupted_run(h, alone[slot], slot, 400000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;

  StoreCapture stores(h);
  const uint64_t means[4] = {60, 150, 400, 1000};
  uint64_t mean = means[h.rng() % 4];
  unsigned first = static_cast<unsigned>(h.rng() % 2);
  std::array<bool, 2> started{}, ended{};
  SwitchOptions request;
  request.may_meet_done = true;
  unsigned refused = 0, drains = 0, reruns = 0;
  bool fresh_launch = false;
  std::array<uint64_t, 2> stalled{};       // cycles of each slot's turns with no bundle issued
  uint64_t dones = h.done_events, begin = h.cycle();
  if (!h.start_slot(first, false)) return false;
  started[first] = true;

  // SWITCHES
  for (;;) {
    if (h.failed()) return false;
    if (h.fault_events) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause) + " at pc " +
                                      std::to_string(h.last_fault_pc));
    if (h.cycle() - begin > kRunLimit) return h.fail("kernels still running after " + std::to_string(kRunLimit) + " cycles");
    if (!h.kernel_running()) {
      if (h.done_events != dones) {
        reruns += ended[h.active_slot()];
        ended[h.active_slot()] = true;
        dones = h.done_events;
      }
      if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the ended kernel's last writes")) return false;
      int next = -1;
      for (unsigned slot = 0; slot < 2; ++slot)
        if (h.image_expected(slot) || !started[slot]) next = static_cast<int>(slot);
      // now and then a fresh START after the last done, a launch that must
      // flush what the ended kernel left in JACC
      bool fresh = next < 0 && !fresh_launch && h.rng() % 2;
      if (fresh) {
        next = static_cast<int>(h.rng() % 2);
        fresh_launch = true;
      }
      if (next < 0) break;
      if (!h.start_slot(static_cast<unsigned>(next), fresh)) return false;
      started[next] = true;
      continue;
    }
    // once both kernels have ended, the one left runs to done
    if (ended[0] && ended[1]) {
      auto stalled = [&] { return h.cycle() - h.last_issue_cycle > kStallLimit; };
      if (!run_until_or_done(h, stalled, kRunLimit, "the last kernel's done")) return false;
      if (h.kernel_running() && stalled()) {
        return h.fail("slot " + std::to_string(h.active_slot()) + " issued no bundle for " + std::to_string(kStallLimit) +
                      " cycles after pc " + hex_text(h.last_issue_pc) + " with no switch to stop it");
      }
      continue;
    }
    // the first request comes early, so that short kernels are switched too
    uint64_t wait = 5 + h.rng() % (h.switch_log.empty() ? 200 : 2 * mean);
    uint64_t until = h.cycle() + wait;
    uint64_t issues = h.issues, from = h.cycle();
    unsigned running = h.active_slot();
    if (!run_until_or_done(h, [&] { return h.cycle() >= until; }, wait + 10, "the next PREEMPT")) return false;
    if (!h.kernel_running() || h.fault_events) continue;
    stalled[running] = h.issues == issues ? stalled[running] + (h.cycle() - from) : 0;
    if (stalled[running] > kStallLimit) {
      return h.fail("slot " + std::to_string(running) + " issued no bundle in its last " +
                    std::to_string(stalled[running]) + " cycles of running, after pc " + hex_text(h.last_issue_pc));
    }
    SwitchRecord record;
    if (!h.preempt(&record, request)) return false;
    refused += record.refused;
    if (!record.refused) started[record.to_slot] = true;
    if (!record.refused && drains < 2 && h.rng() % 12 == 0) {
      ++drains;
      if (!h.drain_image_checks()) return false;
    }
  }
  if (!h.finish_kernels(static_cast<unsigned>(h.done_events))) return false;

  report_switches(h, "preempt_jacc_random");
  for (unsigned slot = 0; slot < 2; ++slot) {
    const Counts& c = counts[slot];
    std::printf("preempt_jacc_random: slot %u: %u walks (%u blocks), %u fed blocks, %u rows left open, %u readouts "
                "without a block, %u shape changes, %u mode writes of 0, %u status ops, %u spin loops, %u walks left "
                "at done, %u readouts and %u scalars stored\n",
                slot, c.walks, c.walk_blocks, c.fed_blocks, c.leftover_rows, c.no_block_reads, c.shape_changes,
                c.stops_with_zero, c.status_ops, c.spins, c.left_walks, readouts[slot], results[slot]);
  }
  std::printf("preempt_jacc_random: PREEMPT every %llu cycles on average, %u refused at done, %u images drained whole, "
              "%u kernels started again after their done, %s\n",
              static_cast<unsigned long long>(mean), refused, drains, reruns,
              fresh_launch ? "a fresh START at the end" : "no fresh START at the end");
  if (h.switch_log.empty()) return h.fail("no switch took place");

  // RESULTS
  for (unsigned slot = 0; slot < 2; ++slot) {
    std::string name = "slot " + std::to_string(slot);
    uint32_t out = kRegion[slot] + kOut;
    if (!stores.compare(alone[slot], out, 256 * readouts[slot], name + " readouts")) return false;
    if (!stores.compare(alone[slot], kRegion[slot] + kResults, 4 * results[slot], name + " scalars")) return false;
    if (!compare_with(h, alone[slot], kRegion[slot] + kResults, 4 * results[slot], name + " scalars")) return false;
    if (readouts[slot]) {
      uint32_t pick = static_cast<uint32_t>(h.rng() % readouts[slot]);
      if (!compare_with(h, alone[slot], out + 256 * pick, 256, name + " readout " + std::to_string(pick))) return false;
    }
  }
  return h.compare_vm(kRegion[0] + kResults, 4 * results[0]) && h.compare_vm(kRegion[1] + kResults, 4 * results[1]);
}

RegisterTest register_preempt_jacc_random("preempt_jacc_random", preempt_jacc_random);

}  // namespace

}  // namespace tb
