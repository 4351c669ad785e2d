#include <algorithm>
#include <cstdio>
#include <memory>

#include "pds_model.h"

namespace pds {

namespace {

uint32_t word_at(const std::vector<uint8_t>& memory, uint64_t address) {
  uint32_t value = 0;
  for (unsigned b = 0; b < 4; ++b) value |= uint32_t(memory[(address + b) % kVmBytes]) << (8 * b);
  return value;
}

uint16_t half_at(const std::vector<uint8_t>& memory, uint64_t address) {
  address &= ~uint64_t(1);
  return static_cast<uint16_t>(memory[address % kVmBytes] | memory[(address + 1) % kVmBytes] << 8);
}

// fp16 as an integer in units of 2^-24
int64_t half_units(uint16_t h) {
  unsigned exponent = h >> 10 & 0x1F;
  int64_t mantissa = h & 0x3FF;
  int64_t magnitude = exponent ? (mantissa | 0x400) << (exponent - 1) : mantissa;
  return (h & 0x8000) ? -magnitude : magnitude;
}

unsigned jtj_index(unsigned i, unsigned j) {
  unsigned index = 0;
  for (unsigned a = 0; a < i; ++a) index += 9 - a;
  return index + (j - i);
}

// Sum positions of the readout layout of a block shape.
std::vector<unsigned> layout_of(uint32_t shape) {
  unsigned low = 0, high = 8;
  if (shape == 1) high = 5;
  if (shape == 2) low = 6;
  std::vector<unsigned> order;
  for (unsigned i = low; i <= high; ++i)
    for (unsigned j = i; j <= high; ++j) order.push_back(jtj_index(i, j));
  for (unsigned i = low; i <= high; ++i) order.push_back(45 + i);
  return order;
}

unsigned parts_of(uint32_t shape) { return shape == 0 ? 4 : shape == 1 ? 2 : 1; }

// Entries a shape reads, as JaccBlock::invalid bits
uint32_t entries_read(uint32_t shape) { return shape == 1 ? 5 : shape == 2 ? 6 : 7; }

uint32_t effective_shape(uint32_t shape) { return (shape & 3) == 3 ? 0 : shape & 3; }

// Adds one JACC row into a block. Returns false once the block has passed 65536 rows.
bool add_jacc_row(JaccBlock& block, const std::array<uint16_t, 10>& row) {
  std::array<int64_t, 10> units{};
  for (unsigned i = 0; i < 10; ++i) {
    if ((row[i] & 0x7C00) == 0x7C00) block.invalid |= i < 6 ? 1u : i < 9 ? 2u : 4u;
    units[i] = half_units(row[i]);
  }
  unsigned index = 0;
  for (unsigned i = 0; i < 9; ++i)
    for (unsigned j = i; j < 9; ++j) block.sums[index++] += static_cast<__int128>(units[i]) * units[j];
  for (unsigned i = 0; i < 9; ++i) block.sums[45 + i] += static_cast<__int128>(units[i]) * units[9];
  return ++block.rows <= 65536;
}

// Closes the open block, which goes to the readout register if that is free.
void close_jacc_block(Jacc& jacc) {
  jacc.closed.push_back(jacc.open);
  jacc.open = JaccBlock();
  if (jacc.readout_full) return;
  jacc.readout = jacc.closed.front();
  jacc.closed.pop_front();
  jacc.readout_shape = effective_shape(jacc.shape);
  jacc.readout_full = true;
}

}  // namespace

// Rounds a sum in units of 2^-48 once to binary32. Every such sum is a
// normal number or zero, so only the inexact flag can arise.
uint32_t round_jacc_sum(__int128 sum, uint32_t rmode, bool& inexact) {
  inexact = false;
  if (sum == 0) return 0;
  bool negative = sum < 0;
  unsigned __int128 magnitude = negative ? -static_cast<unsigned __int128>(sum) : static_cast<unsigned __int128>(sum);
  int top = 127;
  while (!(magnitude >> top & 1)) --top;
  int shift = top - 23;
  unsigned __int128 q;
  if (shift <= 0) {
    q = magnitude << -shift;
  } else {
    q = magnitude >> shift;
    unsigned __int128 rest = magnitude & ((static_cast<unsigned __int128>(1) << shift) - 1);
    unsigned __int128 half = static_cast<unsigned __int128>(1) << (shift - 1);
    inexact = rest != 0;
    bool up = false;
    switch (rmode > 4 ? 0 : rmode) {
      case 0: up = rest > half || (rest == half && (q & 1)); break;
      case 1: up = false; break;
      case 2: up = negative && rest != 0; break;
      case 3: up = !negative && rest != 0; break;
      case 4: up = rest >= half; break;
    }
    if (up) ++q;
    if (q >> 24) {
      q >>= 1;
      ++shift;
    }
  }
  uint32_t exponent = static_cast<uint32_t>(shift - 48 + 23 + 127);
  return (negative ? 0x80000000u : 0) | exponent << 23 | (static_cast<uint32_t>(q) & 0x7FFFFF);
}

// ---------------------------------------------------------------------------
// CSR WALK
// ---------------------------------------------------------------------------
CsrLayout Model::walk_layout() const {
  CsrLayout layout;
  if (!walk_.started || walk_.mode == 0) return layout;
  const uint64_t rp = walk_.running.rp_base;
  uint32_t previous = word_at(vmem_, rp + 4ull * walk_.running.first);
  for (uint32_t row = walk_.running.first; row < walk_.running.end; ++row) {
    uint32_t next = word_at(vmem_, rp + 4ull * (row + 1));
    bool bad = next < previous || rp + 4ull * (row + 1) + 4 > kVmBytes;
    if (walk_.mode == 1) {
      bad = bad || walk_.running.col_base + 2ull * next > kVmBytes || walk_.running.val_base + 2ull * next > kVmBytes;
    } else {
      bad = bad || walk_.running.val_base + 20ull * next > kVmBytes;
    }
    if (bad) {
      layout.error = true;
      layout.error_row = row;
      break;
    }
    for (uint32_t k = previous; k < next; ++k) layout.nonzeros.push_back({k, row, k + 1 == next});
    if (walk_.mode == 2 && next > previous) {
      layout.block_ends.push_back(static_cast<uint32_t>(layout.nonzeros.size() - 1));
    }
    previous = next;
  }
  return layout;
}

bool Model::walk_error_seen() const { return walk_.started && walk_.ended_seen && walk_layout().error; }

bool Model::walk_may_run() const { return walk_.started && walk_.mode != 0 && !walk_.ended_seen; }

// A pop before any walk since reset or a fresh start finds every queue
// ended. After a mode write of 0 the pops stay undefined.
void Model::check_walk_op(const char* op) {
  if (!walk_.started && walk_.any_walk) note_error(5, std::string(op) + " after the CSR walk was stopped");
  else if (walk_.mode == 2) note_error(5, std::string(op) + " in JACC mode");
}

// READ-ONLY ARRAYS
void Model::walk_take_ranges() {
  walk_.read_only = {};
  if (!walk_.started || walk_.running.end <= walk_.running.first) return;
  auto clip = [](uint64_t a) { return std::min<uint64_t>(a, kVmBytes); };
  walk_.read_only[0] = {clip(walk_.running.rp_base + 4ull * walk_.running.first), clip(walk_.running.rp_base + 4ull * walk_.running.end + 4)};
  CsrLayout layout = walk_layout();
  if (layout.nonzeros.empty()) return;
  uint64_t first = layout.nonzeros.front().k;
  uint64_t last = layout.nonzeros.back().k + 1;
  if (walk_.mode == 1) {
    walk_.read_only[1] = {clip(walk_.running.col_base + 2 * first), clip(walk_.running.col_base + 2 * last)};
    walk_.read_only[2] = {clip(walk_.running.val_base + 2 * first), clip(walk_.running.val_base + 2 * last)};
  } else {
    walk_.read_only[2] = {clip(walk_.running.val_base + 20 * first), clip(walk_.running.val_base + 20 * last)};
  }
}

// The model knows the walk has ended once every queue that walks (all three
// in SpMV mode, the row-number queue in JACC mode) has been popped past its
// end, or a mode write has stopped or restarted it.
bool Model::walk_read_only(uint32_t address) const {
  if (!walk_.started || walk_.mode == 0) return false;
  uint8_t walking = walk_.mode == 1 ? 7 : 4;
  if ((walk_.queues_ended & walking) == walking) return false;
  address %= kVmBytes;
  for (const auto& [begin, end] : walk_.read_only)
    if (address >= begin && address < end) return true;
  return false;
}

Model::Chunk Model::pop_chunk(unsigned queue) {
  Chunk chunk;
  CsrLayout layout = walk_layout();
  uint32_t total = static_cast<uint32_t>((layout.nonzeros.size() + 31) / 32);
  uint32_t& position = walk_.position[queue];
  if (!walk_.started || position >= total) {
    chunk.after_end = true;
    if (walk_.started) {
      walk_.ended_seen = true;
      walk_.queues_ended |= static_cast<uint8_t>(1u << queue);
    }
    return chunk;
  }
  for (unsigned i = 0; i < kLanes; ++i) {
    size_t index = 32ull * position + i;
    if (index >= layout.nonzeros.size()) break;
    const CsrNonzero& nz = layout.nonzeros[index];
    chunk.k[i] = nz.k;
    chunk.row[i] = nz.row;
    if (nz.row_end) chunk.row_ends |= 1u << i;
    ++chunk.count;
  }
  ++position;
  return chunk;
}

// A scatter and a csr.pop in one bundle share one row-number chunk.
Model::Chunk Model::pop_row_chunk() {
  if (!row_chunk_popped_) {
    row_chunk_ = pop_chunk(2);
    row_chunk_popped_ = true;
  }
  return row_chunk_;
}

uint32_t Model::pop_row_number() {
  if (!walk_.started) {
    if (walk_.any_walk) note_error(5, "csr.pop after the CSR walk was stopped");
    return 0xFFFFFFFFu;
  }
  if (walk_.mode == 1) {
    Chunk chunk = pop_row_chunk();
    return chunk.after_end ? 0xFFFFFFFFu : static_cast<uint32_t>(__builtin_popcount(chunk.row_ends));
  }
  CsrLayout layout = walk_layout();
  uint32_t& position = walk_.position[2];
  if (position >= layout.block_ends.size()) {
    walk_.ended_seen = true;
    walk_.queues_ended |= 4;
    return 0xFFFFFFFFu;
  }
  jacc_walk_until(position + 1);
  return layout.nonzeros[layout.block_ends[position++]].row;
}

// ---------------------------------------------------------------------------
// JACC
// ---------------------------------------------------------------------------
// Rows of a JACC-mode walk reach JACC at the bundle that pops the block's
// row number, or at a jacc.rd that waits for the block, whichever is first.
void Model::jacc_feed_row(const std::array<uint16_t, 10>& row) {
  if (jacc_.closed.size() >= 2) {
    note_error(6, "JACC row while both banks wait for the readout register");
  }
  if (!add_jacc_row(jacc_.open, row)) jacc_.status |= 2;
}

void Model::jacc_block_end() {
  if (jacc_.closed.size() >= 2) {
    note_error(6, "JACC block end while both banks wait for the readout register");
  }
  close_jacc_block(jacc_);
}

void Model::jacc_feed_walk_block() {
  CsrLayout layout = walk_layout();
  uint32_t block = walk_.blocks_fed;
  if (block >= layout.block_ends.size()) return;
  uint32_t begin = block == 0 ? 0 : layout.block_ends[block - 1] + 1;
  for (uint32_t index = begin; index <= layout.block_ends[block]; ++index) {
    std::array<uint16_t, 10> row{};
    uint64_t address = walk_.running.val_base + 20ull * layout.nonzeros[index].k;
    for (unsigned e = 0; e < 10; ++e) row[e] = half_at(vmem_, address + 2 * e);
    jacc_feed_row(row);
  }
  jacc_block_end();
  ++walk_.blocks_fed;
}

void Model::jacc_walk_until(uint32_t blocks) {
  while (walk_.mode == 2 && walk_.started && walk_.blocks_fed < blocks) {
    uint32_t before = walk_.blocks_fed;
    jacc_feed_walk_block();
    if (walk_.blocks_fed == before) break;
  }
}

bool Model::jacc_fill_readout() {
  if (jacc_.readout_full) return true;
  if (walk_.mode == 2 && walk_.started) jacc_walk_until(walk_.blocks_fed + 1);
  return jacc_.readout_full;
}

// Descriptor fields written after the end already read back, so an ended
// walk is not measured against them.
void Model::jacc_stop_walk(const char* why) {
  if (walk_.mode != 2 || !walk_.started || walk_.ended_seen) return;
  if (walk_.blocks_fed < walk_layout().block_ends.size()) {
    note_error(6, std::string(why) + " while a JACC-mode walk has rows left: how many reached JACC depends on timing");
  }
}

bool Model::jacc_read(unsigned part, uint32_t rmode, uint32_t elements, VReg& out, uint32_t& flags,
                      bool& undefined_values) {
  out.fill(0);
  undefined_values = false;
  if (!jacc_fill_readout()) return false;
  const JaccBlock& block = jacc_.readout;
  std::vector<unsigned> order = layout_of(jacc_.readout_shape);
  undefined_values = block.rows > 65536;
  for (unsigned j = 0; j < 16; ++j) {
    unsigned position = 16 * part + j;
    if (position >= order.size()) continue;
    bool enabled = elements >> j & 1;
    uint32_t value;
    if (block.invalid & entries_read(jacc_.readout_shape)) {
      value = 0x7FC00000u;
      if (enabled) flags |= 8;
    } else {
      bool inexact = false;
      value = round_jacc_sum(block.sums[order[position]], rmode, inexact);
      if (enabled && inexact) flags |= 1;
    }
    for (unsigned b = 0; b < 4; ++b) out[4 * j + b] = static_cast<uint8_t>(value >> (8 * b));
  }
  return part == parts_of(jacc_.readout_shape) - 1;
}

// No-block bits reach the status at the write point of their jacc.rd.
void Model::jacc_status_land(uint64_t bundle) {
  auto& events = jacc_.status_events;
  for (const Jacc::StatusEvent& e : events)
    if (e.lands <= bundle) jacc_.status |= e.bits;
  events.erase(std::remove_if(events.begin(), events.end(), [&](const Jacc::StatusEvent& e) { return e.lands <= bundle; }),
               events.end());
}

// Flags of FP ops reach the FP status at the write point of their op.
void Model::fp_status_land(uint64_t bundle) {
  for (const PendingFlags& p : fp_pending_)
    if (p.lands <= bundle) fp_status_ |= p.bits;
  fp_pending_.erase(std::remove_if(fp_pending_.begin(), fp_pending_.end(), [&](const PendingFlags& p) { return p.lands <= bundle; }),
                    fp_pending_.end());
}

void Model::jacc_release() {
  jacc_.readout_full = false;
  if (jacc_.closed.empty()) return;
  jacc_.readout = jacc_.closed.front();
  jacc_.closed.pop_front();
  jacc_.readout_shape = effective_shape(jacc_.shape);
  jacc_.readout_full = true;
}

// ---------------------------------------------------------------------------
// SHADOW PAGES
// ---------------------------------------------------------------------------
namespace {

bool page_field(uint32_t offset, unsigned& group, unsigned& fieldno) {
  if (offset >= 0xF00 || offset % 4) return false;
  group = offset / 0x80;
  fieldno = (offset % 0x80) / 4;
  switch (group) {
    case 0: return fieldno <= 1;
    case 1: case 2: case 3: case 4: return fieldno <= 10;
    case 7: return fieldno <= 5;
    case 8: return fieldno <= 1;
    default: return false;
  }
}

}  // namespace

uint32_t ShadowPage::written_groups() const {
  uint32_t groups = 0;
  for (unsigned g = 0; g < kCfgGroups; ++g)
    if (field_written[g]) groups |= 1u << g;
  return groups;
}

uint32_t ShadowPage::status() const { return written_groups() | outcome << 16 | refused << 20; }

bool Model::group_live(unsigned group) const {
  if (group >= 1 && group <= 4) {
    const Stream& st = streams_[group - 1];
    if (!st.configured) return false;
    if (st.mode == 1) return true;
    uint64_t total = 1;
    for (unsigned k = 0; k < 3; ++k) total *= st.count[k] ? st.count[k] : 1;
    return st.uses < total;
  }
  if (group == 7) return walk_may_run();
  return false;
}

HostPrediction Model::predict_page_write(unsigned slot, uint32_t offset) const {
  HostPrediction prediction;
  unsigned group = 0, fieldno = 0;
  if (offset == 0xF00 || offset == 0xF04) return prediction;
  if (!page_field(offset, group, fieldno)) {
    prediction.result = HostResult::unmapped;
    return prediction;
  }
  if (page_[slot & 1].armed) {
    prediction.result = HostResult::refused_armed;
    return prediction;
  }
  if (!stopped_ && slot_ == (slot & 1) && group_live(group)) {
    prediction.result = HostResult::refused_live;
    prediction.either = group == 7;
  }
  return prediction;
}

HostResult Model::page_write(unsigned slot, uint32_t offset, uint32_t value, bool refused_live) {
  ShadowPage& page = page_[slot & 1];
  HostPrediction prediction = predict_page_write(slot, offset);
  HostResult result = prediction.result;
  if (prediction.either) result = refused_live ? HostResult::refused_live : HostResult::okay;
  switch (result) {
    case HostResult::unmapped:
      return result;
    case HostResult::refused_armed:
      err_status_ |= 1u << 3;
      return result;
    case HostResult::refused_live:
      err_status_ |= 1u << 4;
      return result;
    case HostResult::okay:
      break;
  }
  if (offset == 0xF04) return result;
  if (offset == 0xF00) {
    if ((value & 2) && page.armed) {
      page.armed = false;
      page.field_written.fill(0);
      page.outcome = 2;
    } else if ((value & 3) == 1) {
      page.armed = true;
      page.outcome = 0;
      page.refused = 0;
    }
    return result;
  }
  unsigned group = 0, fieldno = 0;
  page_field(offset, group, fieldno);
  page.field[group][fieldno] = value;
  page.field_written[group] |= static_cast<uint16_t>(1u << fieldno);
  return result;
}

bool Model::page_read(unsigned slot, uint32_t offset, uint32_t& value) const {
  const ShadowPage& page = page_[slot & 1];
  unsigned group = 0, fieldno = 0;
  if (offset == 0xF00) value = page.armed ? 1 : 0;
  else if (offset == 0xF04) value = page.status();
  else if (page_field(offset, group, fieldno)) value = page.field[group][fieldno];
  else return false;
  return true;
}

// Written groups in group order, each as cfg writes of its written fields in
// field order with a written mode field last. A group live at this point is
// refused as a whole.
void Model::apply_page(unsigned slot, bool at_commit) {
  ShadowPage& page = page_[slot & 1];
  if (!page.armed) return;
  uint64_t lands = at_commit ? bundle_ + 1 : bundle_;
  uint32_t refused = 0;
  for (unsigned g = 0; g < kCfgGroups; ++g) {
    if (!page.field_written[g]) continue;
    if (g == 7 && walk_may_run() && !walk_.ended_seen) {
      note_error(6, "shadow page applied with a CSR group while the walk may still run");
    }
    if (group_live(g)) {
      refused |= 1u << g;
      err_status_ |= 1u << 4;
      continue;
    }
    for (unsigned k = 1; k <= 11; ++k) {
      unsigned f = k % 11;
      if (!(page.field_written[g] >> f & 1)) continue;
      if (g == 7 && f == 0) jacc_stop_walk("a shadow page write of the walk mode");
      if (g == 0 && f == 1) flag_events_.push_back({lands, true, page.field[g][f] & 0xF, !at_commit});
      cfg_write(g, f, page.field[g][f]);
    }
  }
  page.armed = false;
  page.field_written.fill(0);
  page.outcome = 1;
  page.refused = refused;
}

// ---------------------------------------------------------------------------
// KERNEL SLOTS AND SWITCHING
// ---------------------------------------------------------------------------
struct Model::Context {
  std::array<uint32_t, kNumSregs> sreg;
  std::array<VReg, kNumVregs> vreg;
  std::array<uint32_t, kNumPregs> preg;
  std::array<AccReg, 2> acc;
  uint32_t fp_status;
  std::vector<PendingFlags> fp_pending;   // bundles left to the write point, as are the JACC events
  uint32_t rmode;
  std::array<LoopLevel, kNumLoops> loops;
  std::array<Stream, kNumStreams> streams;
  DmaDescriptor staging;
  uint8_t staging_defined;
  std::array<bool, 2> carry_valid;
  std::array<uint32_t, 2> carry_value;
  unsigned carry_type;
  CsrWalk walk;
  Jacc jacc;
  uint32_t pc;
  std::array<bool, kKeys> written;
  uint32_t sreg_defined;
  std::array<uint32_t, kNumVregs> vreg_defined;
  std::array<uint32_t, kNumPregs> preg_defined;
  // JACC-mode walk: the rows not yet fed at the save, each with whether it
  // ends its block, and the walk's totals.
  std::vector<std::array<uint16_t, 10>> walk_rows;
  std::vector<bool> walk_row_ends;
  uint32_t walk_rows_fed = 0;
  uint32_t walk_rows_total = 0;
  uint32_t walk_blocks_total = 0;
};

void Model::save_context(Context& context) const {
  context.sreg = sreg_;
  context.vreg = vreg_;
  context.preg = preg_;
  context.acc = acc_;
  context.fp_status = fp_status_;
  context.fp_pending = fp_pending_;
  for (PendingFlags& p : context.fp_pending) p.lands -= bundle_;
  context.rmode = rmode_;
  context.loops = loops_;
  context.streams = streams_;
  context.staging = staging_;
  context.staging_defined = staging_defined_;
  context.carry_valid = carry_valid_;
  context.carry_value = carry_value_;
  context.carry_type = carry_type_;
  context.walk = walk_;
  context.jacc = jacc_;
  for (Jacc::StatusEvent& e : context.jacc.status_events) e.lands -= bundle_;
  context.pc = pc_;
  context.written = written_;
  context.sreg_defined = sreg_defined_;
  context.vreg_defined = vreg_defined_;
  context.preg_defined = preg_defined_;
  context.walk_rows.clear();
  context.walk_row_ends.clear();
  if (walk_.mode == 2 && walk_.started) {
    CsrLayout layout = walk_layout();
    context.walk_rows_total = static_cast<uint32_t>(layout.nonzeros.size());
    context.walk_blocks_total = static_cast<uint32_t>(layout.block_ends.size());
    context.walk_rows_fed = walk_.blocks_fed ? layout.block_ends[walk_.blocks_fed - 1] + 1 : 0;
    for (uint32_t index = context.walk_rows_fed; !walk_.ended_seen && index < layout.nonzeros.size(); ++index) {
      std::array<uint16_t, 10> row{};
      uint64_t address = walk_.running.val_base + 20ull * layout.nonzeros[index].k;
      for (unsigned e = 0; e < 10; ++e) row[e] = half_at(vmem_, address + 2 * e);
      context.walk_rows.push_back(row);
      context.walk_row_ends.push_back(layout.nonzeros[index].row_end);
    }
  }
}

void Model::load_context(const Context& context) {
  sreg_ = context.sreg;
  vreg_ = context.vreg;
  preg_ = context.preg;
  acc_ = context.acc;
  fp_status_ = context.fp_status;
  fp_pending_ = context.fp_pending;
  for (PendingFlags& p : fp_pending_) p.lands += bundle_;
  rmode_ = context.rmode;
  loops_ = context.loops;
  streams_ = context.streams;
  staging_ = context.staging;
  staging_defined_ = context.staging_defined;
  carry_valid_ = context.carry_valid;
  carry_value_ = context.carry_value;
  carry_type_ = context.carry_type;
  walk_ = context.walk;
  jacc_ = context.jacc;
  for (Jacc::StatusEvent& e : jacc_.status_events) e.lands += bundle_;
  pc_ = context.pc;
  written_ = context.written;
  sreg_defined_ = context.sreg_defined;
  vreg_defined_ = context.vreg_defined;
  preg_defined_ = context.preg_defined;
}

void Model::fresh_state() {
  reset_configuration();
  for (auto& a : acc_) a.fill(0);
  carry_valid_ = {};
  loops_ = {};
  jacc_ = Jacc();
  sreg_defined_ = 0;
  vreg_defined_.fill(0);
  preg_defined_.fill(0);
}

// Every issued op finishes before a switch, so every result has landed.
void Model::settle_latencies() {
  fp_status_land(UINT64_MAX);
  jacc_status_land(UINT64_MAX);
  for (unsigned k = 0; k < kKeys; ++k) {
    ready_[k] = std::min(ready_[k], bundle_);
    landing_[k] = std::min(landing_[k], bundle_);
  }
  for (auto& slot : port_landings_)
    for (auto& list : slot) list.clear();
  for (auto& lanes : acc_ready_)
    for (auto& ready : lanes) ready = std::min(ready, bundle_);
  for (FlagEvent& e : flag_events_) e.lands = std::min(e.lands, bundle_);
}

void Model::begin_kernel(unsigned slot, bool fresh) {
  slot &= 1;
  ++kernel_starts_;
  settle_latencies();
  slot_ = slot;
  if (fresh) image_valid_[slot] = false;
  if (image_valid_[slot]) {
    load_context(*image_[slot]);
    image_valid_[slot] = false;
  } else {
    fresh_state();
    pc_ = entry_[slot];
  }
  apply_page(slot, false);
  flag_events_.push_back({bundle_, true, fp_status_, true});
  for (const PendingFlags& p : fp_pending_) flag_events_.push_back({p.lands, false, p.bits});
  stopped_ = false;
  fault_ = Fault::none;
}

bool Model::start_kernel(unsigned slot, bool fresh) {
  if (!stopped_) return false;
  if (base_core_) {
    pc_ = entry_[slot & 1];
    slot_ = slot & 1;
    loops_ = {};
    stopped_ = false;
    fault_ = Fault::none;
    return true;
  }
  begin_kernel(slot, fresh);
  return true;
}

bool Model::queue_next(unsigned slot, bool queued) {
  if (stopped_ || (slot & 1) == slot_) return false;
  next_queued_ = queued;
  next_slot_ = slot & 1;
  return true;
}

// The context area of the saved slot is left to the context engine, so the
// model holds its bytes as undefined.
bool Model::preempt() {
  if (stopped_ || base_core_) return false;

  // Status events are counted in issued bundles, so those past the stop
  // are saved with the image and land after the resume.
  fp_status_land(bundle_);
  jacc_status_land(bundle_);
  image_[slot_] = std::make_shared<Context>();
  save_context(*image_[slot_]);
  fp_pending_.clear();
  jacc_.status_events.clear();
  flag_events_.erase(std::remove_if(flag_events_.begin(), flag_events_.end(),
                                    [&](const FlagEvent& e) { return !e.replace && e.lands > bundle_; }),
                     flag_events_.end());
  settle_latencies();
  image_valid_[slot_] = true;
  ++saves_[slot_];
  uint32_t area = kContextBase + kContextBytes * slot_;
  for (uint32_t a = 0; a < kContextBytes; ++a) vm_undefined_[area + a] = true;
  stopped_ = true;
  if (next_queued_ && next_slot_ == (slot_ ^ 1)) next_queued_ = false;
  begin_kernel(slot_ ^ 1, false);
  return true;
}

}  // namespace pds

// ---------------------------------------------------------------------------
// CONTEXT IMAGE
// ---------------------------------------------------------------------------
namespace pds {

namespace {

using Wide = unsigned __int128;

class ImagePacker {
 public:
  ImagePacker(Model::ContextImage& image, const std::vector<uint8_t>& seen, const std::vector<uint8_t>* read)
      : image_(image), seen_(seen), read_(read) {
    image_.bytes.assign(Model::kContextRows * Model::kContextRowBytes, 0);
    image_.mask.assign(image_.bytes.size(), 0);
    image_.fields.clear();
    image_.choices.clear();
  }

  // A bit past the end of the row goes on in the next row.
  void put(unsigned row, unsigned low, unsigned width, Wide value, const std::string& name) {
    for (unsigned b = 0; b < width; ++b) set(row, low + b, b < 128 && ((value >> b) & 1));
    image_.fields.push_back({row, low, width, name});
  }
  void zero(unsigned row, unsigned low, unsigned width, const std::string& name) { put(row, low, width, 0, name); }
  void choice(unsigned row, unsigned low, unsigned width, std::vector<uint64_t> values, const std::string& name) {
    image_.choices.push_back({{row, low, width, name}, std::move(values)});
  }

  // Whether every byte of a field of the design's image was read.
  bool known(unsigned row, unsigned low, unsigned width) const {
    if (!read_) return true;
    for (size_t bit = static_cast<size_t>(row) * 1024 + low; bit < static_cast<size_t>(row) * 1024 + low + width; ++bit)
      if (bit / 8 >= read_->size() || !(*read_)[bit / 8]) return false;
    return true;
  }

  uint64_t seen(unsigned row, unsigned low, unsigned width) const {
    uint64_t value = 0;
    for (unsigned b = 0; b < width; ++b) {
      size_t bit = static_cast<size_t>(row) * 1024 + low + b;
      if (bit / 8 < seen_.size() && (seen_[bit / 8] >> (bit % 8) & 1)) value |= uint64_t(1) << b;
    }
    return value;
  }

 private:
  void set(unsigned row, unsigned bit, bool value) {
    size_t position = static_cast<size_t>(row) * 1024 + bit;
    uint8_t m = static_cast<uint8_t>(1u << (position % 8));
    image_.mask[position / 8] |= m;
    if (value) image_.bytes[position / 8] |= m;
    else image_.bytes[position / 8] &= static_cast<uint8_t>(~m);
  }

  Model::ContextImage& image_;
  const std::vector<uint8_t>& seen_;
  const std::vector<uint8_t>* read_;
};

std::string named(const std::string& name, unsigned index) { return name + std::to_string(index); }

uint64_t reversed(uint64_t value, unsigned width) {
  uint64_t out = 0;
  for (unsigned b = 0; b < width; ++b) out |= (value >> b & 1) << (width - 1 - b);
  return out;
}

}  // namespace

bool Model::context_image(unsigned slot, const std::vector<uint8_t>& seen, ContextImage& image,
                          const std::vector<uint8_t>* read) const {
  const std::shared_ptr<Context>& saved = image_[slot & 1];
  if (!saved) return false;
  const Context& c = *saved;
  ImagePacker pack(image, seen, read);

  // VECTOR REGISTERS
  for (unsigned v = 0; v < kNumVregs; ++v)
    for (unsigned lane = 0; lane < kLanes; ++lane)
      if (c.vreg_defined[v] >> lane & 1) {
        pack.put(v / 2, 512 * (v % 2) + 16 * lane, 16, c.vreg[v][2 * lane] | c.vreg[v][2 * lane + 1] << 8,
                 named("v", v) + " lane " + std::to_string(lane));
      }

  // JACC
  // The banks are placed by the design's open-bank bit, and with both banks
  // closed by its bank-to-copy-next bit, because the specification does not
  // say which bank opens first.
  Jacc j = c.jacc;
  const Wide sum_mask = (Wide(1) << 97) - 1;
  // A sum that took an infinite or NaN entry is left open, because such a
  // block reads out as NaN whatever its sums hold.
  auto entry_group = [](unsigned e) { return e < 6 ? 1u : e < 9 ? 2u : 4u; };
  std::array<uint32_t, kJaccSums> sum_entries{};
  for (unsigned i = 0, n = 0; i < 9; ++i)
    for (unsigned k = i; k < 9; ++k) sum_entries[n++] = entry_group(i) | entry_group(k);
  for (unsigned i = 0; i < 9; ++i) sum_entries[45 + i] = entry_group(i) | 4u;
  auto put_sums = [&](unsigned group, const JaccBlock* block, const std::string& name) {
    for (unsigned n = 0; n < kJaccSums; ++n) {
      if (block && (block->invalid & sum_entries[n])) continue;
      Wide value = block ? static_cast<Wide>(block->sums[n]) & sum_mask : 0;
      pack.put(16, 97 * (kJaccSums * group + n), 97, value, name + " sum " + std::to_string(n));
    }
  };
  auto put_flags = [&](unsigned bank, const JaccBlock* block) {
    std::string name = named("JACC bank ", bank) + " non-finite flags";
    uint32_t invalid = block ? block->invalid : 0;
    if (invalid == 0) pack.zero(31, bank ? 544 : 534, 10, name);
    else if (invalid == 4) pack.choice(31, bank ? 544 : 534, 10, {1u << 9, 1u}, name);
  };
  // While a JACC-mode walk feeds, the rows added into a bank at the stop
  // depend on timing. The design's own count in row 37, where it was read
  // with the mode, then places them: the model's banks take the walk's next
  // rows up to that count, as long as a bank is open for them, and the
  // block-end count and every bank must agree with it.
  bool walk_feeds = c.walk.mode == 2 && c.walk.started && !c.walk.ended_seen;
  bool walk_placed = walk_feeds && pack.known(37, 0, 2) && pack.known(37, 256 + 128, 16) && pack.seen(37, 0, 2) == 2;
  uint64_t rows_added = c.walk_rows_fed, ends_added = c.walk.blocks_fed;
  if (walk_placed) {
    uint64_t seen_rows = pack.seen(37, 256 + 128, 16);
    for (size_t r = 0; rows_added < seen_rows && r < c.walk_rows.size() && j.closed.size() < 2; ++r, ++rows_added) {
      add_jacc_row(j.open, c.walk_rows[r]);
      if (!c.walk_row_ends[r]) continue;
      close_jacc_block(j);
      ++ends_added;
    }
  }
  // A block that has just closed with the readout register free may still
  // be waiting in its bank for the copy at the stop, which the model makes
  // at once. The image's own readout-full bit then puts it back into a
  // closed bank, where the design resumes the copy.
  bool copy_pending = j.readout_full && pack.known(31, 554, 1) && !pack.seen(31, 554, 1) &&
                      (j.closed.empty() || (j.closed.size() == 1 && j.open.rows == 0));
  if (copy_pending) {
    j.closed.push_front(j.readout);
    j.readout = JaccBlock();
    j.readout_full = false;
  }
  if ((!walk_feeds || walk_placed) && pack.known(31, 512, 64) && j.closed.size() <= 2) {
    std::array<const JaccBlock*, 2> bank{};
    std::array<bool, 2> closed{};
    unsigned open = static_cast<unsigned>(pack.seen(31, 512, 1));
    if (j.closed.size() == 2) {
      unsigned first = static_cast<unsigned>(pack.seen(31, 533, 1));
      bank[first] = &j.closed[0];
      bank[first ^ 1] = &j.closed[1];
      closed = {true, true};
    } else {
      bank[open] = &j.open;
      if (j.closed.size() == 1) {
        bank[open ^ 1] = &j.closed[0];
        closed[open ^ 1] = true;
      }
    }
    for (unsigned b = 0; b < 2; ++b) {
      put_sums(b, bank[b], named("JACC bank ", b));
      put_flags(b, bank[b]);
    }
    pack.put(31, 531, 1, closed[0], "JACC bank 0 closed");
    pack.put(31, 532, 1, closed[1], "JACC bank 1 closed");
    pack.put(31, 514, 17, j.closed.size() == 2 ? 0 : j.open.rows, "rows in the open JACC block");
    put_sums(2, j.readout_full ? &j.readout : nullptr, "JACC readout");
    pack.put(31, 554, 1, j.readout_full, "JACC readout full");
    if (j.readout_full) {
      pack.put(31, 555, 2, j.readout_shape, "JACC readout shape");
      pack.put(31, 557, 1, (j.readout.invalid & entries_read(j.readout_shape)) != 0, "JACC readout NaN flag");
    }
  }
  pack.zero(16, 3 * kJaccSums * 97, 15 * 1024 + 512 - 3 * kJaccSums * 97, "JACC image between the sums and row 31 bit 512");
  pack.put(31, 558, 2, j.shape & 3, "JACC block shape");
  pack.put(31, 560, 1, j.status & 1, "JACC no-block status");
  pack.put(31, 561, 1, j.status >> 1 & 1, "JACC overflow status");
  uint32_t no_block_pending = 0;
  for (const Jacc::StatusEvent& e : j.status_events)
    if (e.lands >= 1 && e.lands <= 5 && (e.bits & 1)) no_block_pending |= 1u << (e.lands - 1);
  pack.put(31, 562, 5, no_block_pending, "JACC no-block bits pending");
  pack.zero(31, 567, 1024 - 567, "row 31 above the JACC state");

  // INT16 ACCUMULATORS
  for (unsigned e = 0; e < 2 * kLanes; ++e) {
    uint64_t value = static_cast<uint64_t>(c.acc[e / kLanes][e % kLanes]) & ((uint64_t(1) << 40) - 1);
    pack.put(32 + e / 25, 40 * (e % 25), 40, value, named("acc", e / kLanes) + " lane " + std::to_string(e % kLanes));
  }
  pack.zero(32, 1000, 24, "row 32 above the accumulators");
  pack.zero(33, 1000, 24, "row 33 above the accumulators");
  pack.zero(34, 14 * 40, 1024 - 14 * 40, "row 34 above the accumulators");

  // STREAMS
  for (unsigned s = 0; s < kNumStreams; ++s) {
    const Stream& st = c.streams[s];
    unsigned row = 35 + s / 2, half = 512 * (s % 2);
    std::string prefix = named("stream ", s) + " ";
    auto word = [&](unsigned w, unsigned low, unsigned width, uint64_t value, const std::string& what) {
      pack.put(row, half + 32 * w + low, width, value, prefix + what);
    };
    bool circular = st.mode == 1;
    word(0, 0, 32, st.base, "base");
    for (unsigned k = 0; k < 3; ++k) {
      word(1 + 2 * k, 0, 32, st.count[k], named("count ", k));
      word(2 + 2 * k, 0, 32, static_cast<uint32_t>(st.stride[k]), named("stride ", k));
    }
    word(7, 0, 32, st.step, "step as written");
    word(8, 0, 32, st.pointer_cfg, "pointer as written");
    word(9, 0, 16, st.length & 0xFFFF, "circular length");
    word(10, 28, 1, circular, "circular flag");
    word(10, 29, 1, st.configured, "configured flag");
    if (!circular) {
      uint64_t total = 1;
      for (unsigned k = 0; k < 3; ++k) total *= st.count[k] ? st.count[k] : 1;
      word(10, 30, 1, st.configured && st.uses >= total, "exhausted flag");
      int64_t address = st.base;
      for (unsigned k = 0; k < 3; ++k) {
        word(11 + k, 0, 32, st.index[k], named("index ", k));
        address += int64_t(st.index[k]) * st.stride[k];
      }
      word(14, 0, 18, static_cast<uint64_t>(address) & 0x3FFFF, "next address");
    } else if (!pack.seen(row, half + 32 * 10 + 31, 1)) {
      // the pointer is reduced by the set-up, so it is fixed once that ends
      word(9, 16, 16, st.pointer & 0xFFFF, "current pointer");
    }
  }

  // CSR WALK
  const CsrWalk& w = c.walk;
  auto descriptor = [&](unsigned low, const CsrDescriptor& d, const std::string& name) {
    pack.put(37, low, 18, d.rp_base & 0x3FFFF, name + " RP_BASE");
    pack.put(37, low + 18, 18, d.col_base & 0x3FFFF, name + " COL_BASE");
    pack.put(37, low + 36, 18, d.val_base & 0x3FFFF, name + " VAL_BASE");
    pack.put(37, low + 54, 16, d.first & 0xFFFF, name + " FIRST");
    pack.put(37, low + 70, 16, d.end & 0xFFFF, name + " END");
  };
  pack.put(37, 0, 2, w.mode_written, "walk mode");
  descriptor(2, w.written, "written");
  bool active = pack.seen(37, 174, 1) != 0;
  if (!w.started) pack.zero(37, 174, 1, "walk active");
  if (w.started && active) descriptor(88, w.running, "running walk");
  else descriptor(88, CsrDescriptor(), "inactive walk");
  if (w.started) pack.put(37, 175, 1, w.mode == 2, "walk JACC mode");
  else if (!w.any_walk) pack.zero(37, 175, 1, "walk JACC mode");
  if (!w.started) pack.zero(37, 176, 1, "walk sticky error");
  pack.zero(37, 177, 256 - 177, "row 37 below the queue fields");
  for (unsigned q = 0; q < 3; ++q) {
    unsigned base = 256 + 128 * q;
    std::string name = named("queue ", q);
    bool rows_sent = q == 1 && w.mode == 2 && w.started;
    if (!rows_sent) pack.put(37, base, 16, w.position[q] & 0xFFFF, name + " entries handed out");
    if (q != 1 || (w.started && w.mode == 1)) pack.zero(37, base + 32, 16, name + " block ends sent");
    if (rows_sent && (walk_placed || w.ended_seen)) {
      pack.put(37, base, 16, (walk_placed ? rows_added : c.walk_rows_total) & 0xFFFF, name + " JACC rows added into a bank");
      pack.put(37, base + 32, 16, (walk_placed ? ends_added : c.walk_blocks_total) & 0xFFFF,
               name + " JACC block ends added into a bank");
    }
    if (!w.any_walk) pack.put(37, base + 66, 1, 1, name + " no walk since the mode write");
    else if (w.started) pack.zero(37, base + 66, 1, name + " no walk since the mode write");
    pack.zero(37, base + 67, 128 - 67, name + " unused bits");
  }
  pack.zero(37, 640, 1024 - 640, "row 37 above the queue fields");

  // DMA STAGING AND ALU CARRY
  const uint32_t staging[7] = {c.staging.axi_addr, c.staging.vm_addr,   c.staging.row_len, c.staging.rows,
                               c.staging.axi_pitch, c.staging.vm_pitch, c.staging.flags};
  for (unsigned f = 0; f < 7; ++f)
    if (c.staging_defined >> f & 1) pack.put(38, 32 * f, 32, staging[f], named("DMA staging field ", f));
  pack.zero(38, 224, 512 - 224, "row 38 above the staging descriptor");
  bool wide = c.carry_type & 1;
  for (unsigned k = 0; k < 2; ++k) {
    if (!c.carry_valid[k]) continue;
    std::string name = std::string(wide ? "32-bit" : "16-bit") + (k ? " second" : " first") + " carry";
    pack.put(38, (wide ? 576 + 32 * k : 512 + 32 * k), wide ? 32 : 16, wide ? c.carry_value[k] : c.carry_value[k] & 0xFFFF, name);
  }
  pack.zero(38, 528, 16, "row 38 bits 543:528");
  pack.zero(38, 560, 16, "row 38 bits 575:560");
  uint64_t flags = (c.carry_valid[0] ? 1u : 0u) | (c.carry_valid[1] ? 2u : 0u);
  if (wide) flags <<= 2;
  if (flags == reversed(flags, 4)) pack.put(38, 640, 4, flags, "carry valid flags");
  else pack.choice(38, 640, 4, {flags, reversed(flags, 4)}, "carry valid flags");
  pack.zero(38, 644, 1024 - 644, "row 38 above the carry");

  // SCALAR REGISTERS
  pack.zero(39, 0, 32, "r0");
  for (unsigned i = 1; i < kNumSregs; ++i)
    if (c.sreg_defined >> i & 1) pack.put(39, 32 * i, 32, c.sreg[i], named("r", i));

  // PREDICATES, PC, LOOPS AND FP STATE
  pack.zero(40, 0, 32, "p0");
  for (unsigned i = 1; i < kNumPregs; ++i)
    for (unsigned b = 0; b < 32; ++b)
      if (c.preg_defined[i] >> b & 1) pack.put(40, 32 * i + b, 1, c.preg[i] >> b & 1, named("p", i) + " bit " + std::to_string(b));
  pack.put(40, 256, 32, c.pc, "PC");
  for (unsigned l = 0; l < kNumLoops; ++l) {
    const LoopLevel& level = c.loops[l];
    unsigned b = 288 + 128 * l;
    std::string name = named("loop level ", l);
    pack.put(40, b + 64, 1, level.active, name + " active");
    if (level.active) {
      pack.put(40, b, 32, level.count, name + " count");
      pack.put(40, b + 32, 13, level.start, name + " start");
      pack.put(40, b + 48, 13, level.last, name + " last");
    }
    pack.zero(40, b + 45, 3, name + " bits 47:45");
    pack.zero(40, b + 61, 3, name + " bits 63:61");
    pack.zero(40, b + 65, 63, name + " bits 127:65");
  }
  pack.put(40, 672, 3, c.rmode & 7, "rounding mode");
  pack.zero(40, 675, 704 - 675, "row 40 bits 703:675");
  pack.put(40, 704, 4, c.fp_status & 0xF, "FP status");
  pack.zero(40, 708, 768 - 708, "row 40 bits 767:708");
  std::array<uint32_t, 16> pending{};
  for (const PendingFlags& p : c.fp_pending)
    if (p.lands >= 1 && p.lands <= 15) pending[p.lands] |= p.bits & 0xF;
  for (unsigned entry = 1; entry <= 15; ++entry)
    pack.put(40, 764 + 4 * entry, 4, pending[entry], named("FP flags pending for bundle ", entry));
  pack.zero(40, 828, 1024 - 828, "row 40 above the pending FP flags");
  return true;
}

}  // namespace pds
