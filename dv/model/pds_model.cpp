#include "pds_model.h"

#include <algorithm>
#include <cstdio>
#include <functional>

#include "../asm/pds_asm.h"
#include "softfp.h"

namespace pds {

namespace {

// SLOTS, CLASSES AND KEYS
enum SlotIndex : unsigned { kS0 = 0, kS1 = 1, kLs = 2, kFma = 3, kAlu = 4 };
enum PortClass : unsigned { kVector = 0, kScalar = 1, kPredicate = 2 };

constexpr unsigned kKeyS = 0, kKeyV = 32, kKeyP = 64, kKeyAcc = 72, kKeyCarry = 74;

// latencies in bundles
constexpr unsigned kLatSalu = 1, kLatSmul = 3, kLatLoad = 5, kLatDmaGo = 4, kLatFma = 6;
constexpr unsigned kLatA = 2, kLatB = 3, kLatC = 4, kLatSeg = 16;
constexpr unsigned kLatCarry = 3;   // segmented op to the next one that continues its open segment

uint32_t bits(uint32_t value, unsigned lsb, unsigned width) {
  return (value >> lsb) & ((width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1));
}

int32_t sext(uint32_t value, unsigned width) {
  uint32_t m = 1u << (width - 1);
  value &= (width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1);
  return static_cast<int32_t>((value ^ m) - m);
}

uint16_t lane16(const VReg& v, unsigned i) { return static_cast<uint16_t>(v[2 * i] | v[2 * i + 1] << 8); }
void set16(VReg& v, unsigned i, uint32_t x) {
  v[2 * i] = static_cast<uint8_t>(x);
  v[2 * i + 1] = static_cast<uint8_t>(x >> 8);
}
uint32_t lane32(const VReg& v, unsigned j) { return lane16(v, 2 * j) | uint32_t(lane16(v, 2 * j + 1)) << 16; }
void set32(VReg& v, unsigned j, uint32_t x) {
  set16(v, 2 * j, x & 0xFFFF);
  set16(v, 2 * j + 1, x >> 16);
}

// Lane enables of a 32-bit element op: element j covers lanes 2j and 2j+1.
uint32_t wide_lanes(uint32_t pred) {
  uint32_t lanes = 0;
  for (unsigned j = 0; j < 16; ++j)
    if (pred >> j & 1) lanes |= 3u << (2 * j);
  return lanes;
}

int64_t wrap40(int64_t x) {
  x &= (int64_t(1) << 40) - 1;
  if (x >> 39) x -= int64_t(1) << 40;
  return x;
}

// Readout: round half up by adding 2^(shift-1), arithmetic shift, saturate.
int64_t readout(int64_t acc, unsigned shift, int width) {
  int64_t v = acc;
  if (shift > 0) v += int64_t(1) << (shift - 1);
  v >>= shift;
  int64_t most = (int64_t(1) << (width - 1)) - 1;
  int64_t least = -(int64_t(1) << (width - 1));
  return std::min(most, std::max(least, v));
}

bool is_fma_family(unsigned op) { return (op >= 0x01 && op <= 0x04) || (op >= 0x09 && op <= 0x0C); }
bool is_fma_two(unsigned op) { return (op >= 0x05 && op <= 0x07) || (op >= 0x0D && op <= 0x0F); }

bool scalar_defined(unsigned op) {
  const char* name = assembler::mnemonic(0, op);
  return name && op < 0x3D;
}

bool scalar_writes_rd(unsigned op) {
  return (op >= 0x01 && op <= 0x0F) || (op >= 0x11 && op <= 0x1B) || (op >= 0x20 && op <= 0x23) ||
         op == 0x2E || op == 0x36 || op == 0x38 || op == 0x39;
}

bool scalar_control(unsigned op) {
  return (op >= 0x28 && op <= 0x31) || (op >= 0x34 && op <= 0x36) || op == 0x38 || op == 0x39 ||
         op == 0x3C;
}

unsigned ls_reads(unsigned op) {
  switch (op) {
    case 0x02: case 0x04: case 0x06: case 0x07: return 1;
    case 0x08: return 2;
    default: return 0;
  }
}

unsigned fma_reads(unsigned op) {
  if (is_fma_family(op)) return 3;
  if (is_fma_two(op)) return 2;
  if (op == 0x10 || op == 0x1C) return 1;
  if (op >= 0x18 && op <= 0x1B) return 2;
  return 0;
}

unsigned alu_reads(unsigned op) {
  if (op >= 0x01 && op <= 0x06) return 2;
  if (op >= 0x07 && op <= 0x0D) return 1;
  if (op == 0x0F) return 1;
  if (op >= 0x18 && op <= 0x1F) return 2;
  if (op == 0x20 || op == 0x21 || op == 0x22) return 1;
  if (op == 0x28 || op == 0x2B || (op >= 0x2C && op <= 0x2F)) return 2;
  if (op == 0x29 || op == 0x2A) return 1;
  if (op >= 0x30 && op <= 0x32) return 1;
  return 0;
}

bool alu_writes_pred(unsigned op) { return (op >= 0x10 && op <= 0x14) || (op >= 0x18 && op <= 0x1B); }
bool alu_writes_sreg(unsigned op) { return op == 0x0F || op == 0x15; }
bool alu_writes_vreg(unsigned op) {
  return (op >= 0x01 && op <= 0x0E) || (op >= 0x1C && op <= 0x22) || (op >= 0x28 && op <= 0x32);
}

bool ls_defined(unsigned op) { return (op <= 0x0A) || (op >= 0x10 && op <= 0x14) || (op >= 0x18 && op <= 0x1A); }
bool ls_reserved(unsigned op) { return op >= 0x30 && op <= 0x33; }
bool ls_loads_vector(unsigned op) { return op == 0x01 || op == 0x03 || op == 0x05 || op == 0x07 || op == 0x09; }
bool ls_loads_scalar(unsigned op) { return op >= 0x10 && op <= 0x14; }

bool fma_defined(unsigned op) {
  return (op <= 0x07) || (op >= 0x09 && op <= 0x10) || (op >= 0x18 && op <= 0x1F);
}
bool fma_writes_vreg(unsigned op) { return (op >= 0x01 && op <= 0x10 && op != 0x08) || op == 0x1D || op == 0x1E; }

bool alu_defined(unsigned op) {
  return (op <= 0x15) || (op >= 0x18 && op <= 0x22) || (op >= 0x28 && op <= 0x33);
}
bool alu_reserved(unsigned op) { return op >= 0x38; }

unsigned alu_latency(unsigned op, unsigned sub) {
  if (op <= 0x0E || (op >= 0x10 && op <= 0x15) || op == 0x33) return kLatA;
  if (op == 0x0F || (op >= 0x18 && op <= 0x21) || (op >= 0x28 && op <= 0x2F)) return kLatB;
  if (op == 0x22) return kLatC;
  (void)sub;
  return kLatSeg;
}

}  // namespace

// ---------------------------------------------------------------------------
// SET-UP
// ---------------------------------------------------------------------------
Model::Model() : vmem_(kVmBytes, 0), vm_undefined_(kVmBytes, false) {
  bank_[0].assign(kBankWords, 0);
  bank_[1].assign(kBankWords, 0);
  reset();
}

void Model::reset() {
  sreg_.fill(0);
  preg_.fill(0);
  for (auto& v : vreg_) v.fill(0);
  for (auto& a : acc_) a.fill(0);
  fp_status_ = 0;
  rmode_ = 0;
  loops_ = {};
  streams_ = {};
  staging_ = {};
  carry_valid_ = {};
  walk_ = CsrWalk();
  jacc_ = Jacc();
  page_ = {};
  err_status_ = 0;
  image_valid_.fill(false);
  image_ = {};
  next_queued_ = false;
  staging_defined_ = 0x7F;
  for (auto& jobs : dma_jobs_) jobs.clear();
  dma_stopped_.fill(false);
  stopped_ = true;
  fault_ = Fault::none;
  fault_pc_ = 0;
  bundle_ = 0;
  errors_.clear();
  flag_events_.clear();
  fp_pending_.clear();
  ready_.fill(0);
  landing_.fill(0);
  written_.fill(false);
  sreg_defined_ = 0;
  vreg_defined_.fill(0);
  preg_defined_.fill(0);
  saves_ = {};
  for (auto& lanes : acc_ready_) lanes.fill(0);
  for (auto& slot : port_landings_)
    for (auto& list : slot) list.clear();
}

void Model::load_bank(unsigned bank, uint32_t word_address, const std::vector<uint32_t>& words) {
  for (size_t i = 0; i < words.size(); ++i) bank_[bank & 1][(word_address + i) % kBankWords] = words[i];
}

void Model::start(unsigned slot, uint32_t entry_pc) {
  set_entry(slot, entry_pc);
  stopped_ = true;
  start_kernel(slot, false);
}

uint32_t Model::program_word(uint32_t pc) const { return bank_[slot_][pc % kBankWords]; }

void Model::note_error(unsigned rule, const std::string& text) {
  errors_.push_back({rule, bundle_, pc_, text});
}

// ---------------------------------------------------------------------------
// DECODE
// ---------------------------------------------------------------------------
// When several causes apply, 9 is reported first, then 8, then the lowest
// remaining code.
Model::Decoded Model::decode(uint32_t pc) const {
  Decoded d;
  d.pc = pc;
  unsigned words = 0;
  unsigned exts = 0;
  bool ended = false;
  while (words < 7) {
    uint32_t w = program_word(pc + words);
    ++words;
    Syllable s{bits(w, 27, 3), bits(w, 21, 6), bits(w, 0, 21), bits(w, 30, 1) != 0, 0};
    if (s.has_ext) {
      ++exts;
      if (words < 7 || !bits(w, 31, 1)) s.ext = program_word(pc + words);
      ++words;
    }
    d.syllables.push_back(s);
    if (bits(w, 31, 1)) {
      ended = true;
      break;
    }
  }
  d.nwords = words;

  // FRAMING
  // An end bit on the seventh word whose extension would be the eighth is
  // taken as a bundle too long.
  if (!ended || words > 7) {
    d.cause = Fault::too_long;
    return d;
  }
  bool cfgi_alone = false;
  for (const Syllable& s : d.syllables)
    if (s.slot <= kS1 && s.op == 0x35 && !s.has_ext) cfgi_alone = true;
  if (exts > 2 || cfgi_alone) {
    d.cause = Fault::extension;
    return d;
  }

  // PER SYLLABLE
  unsigned lowest = 0;
  auto raise = [&](Fault cause) {
    unsigned code = static_cast<unsigned>(cause);
    if (lowest == 0 || code < lowest) lowest = code;
  };
  int previous = -1;
  unsigned reads = 0;
  for (const Syllable& s : d.syllables) {
    if (static_cast<int>(s.slot) <= previous) raise(Fault::slot_order);
    previous = static_cast<int>(s.slot);
    switch (s.slot) {
      case kS0:
      case kS1:
        if (s.op == 0x3F || (base_core_ && s.op >= 0x3D)) raise(Fault::reserved);
        else if (!scalar_defined(s.op) && s.op != 0x3D && s.op != 0x3E) raise(Fault::bad_opcode);
        else if (s.slot == kS1 && (scalar_control(s.op) || s.op == 0x3D || s.op == 0x3E)) raise(Fault::s1_control);
        break;
      case kLs:
        if (ls_reserved(s.op) && (base_core_ || s.op >= 0x32)) raise(Fault::reserved);
        else if (!ls_defined(s.op) && !ls_reserved(s.op)) raise(Fault::bad_opcode);
        else reads += s.op == 0x31 ? 1 : ls_reads(s.op);
        break;
      case kFma:
        if (!fma_defined(s.op)) raise(Fault::bad_opcode);
        else reads += fma_reads(s.op);
        break;
      case kAlu:
        if (alu_reserved(s.op) && (base_core_ || s.op >= 0x3C)) raise(Fault::reserved);
        else if (!alu_defined(s.op) && !alu_reserved(s.op)) raise(Fault::bad_opcode);
        else reads += s.op == 0x39 ? 1 : alu_reads(s.op);
        break;
      default:
        raise(Fault::bad_slot);
        break;
    }
  }
  if (reads > 5) raise(Fault::vrf_reads);

  // DESTINATIONS OF DIFFERENT SLOTS, PER CLASS
  std::vector<std::pair<unsigned, unsigned>> dests;
  std::vector<unsigned> owners;
  auto add_dest = [&](unsigned cls, unsigned index, unsigned slot) {
    if (index == 0 && cls != kVector) return false;
    for (size_t i = 0; i < dests.size(); ++i)
      if (dests[i].first == cls && dests[i].second == index && owners[i] != slot) return true;
    dests.push_back({cls, index});
    owners.push_back(slot);
    return false;
  };
  for (const Syllable& s : d.syllables) {
    bool clash = false;
    switch (s.slot) {
      case kS0:
      case kS1:
        if (s.op == 0x3D && !base_core_) clash = add_dest(kScalar, bits(s.args, 12, 5), s.slot);
        if (!scalar_defined(s.op)) break;
        if (s.op == 0x36) clash = add_dest(kScalar, bits(s.args, 7, 5), s.slot);
        else if (scalar_writes_rd(s.op)) clash = add_dest(kScalar, bits(s.args, 12, 5), s.slot);
        break;
      case kLs:
        if (ls_loads_vector(s.op) || (s.op == 0x30 && !base_core_)) clash = add_dest(kVector, bits(s.args, 13, 5), s.slot);
        if (ls_loads_scalar(s.op)) clash = add_dest(kScalar, bits(s.args, 13, 5), s.slot);
        break;
      case kFma:
        if (fma_writes_vreg(s.op)) clash = add_dest(kVector, bits(s.args, 13, 5), s.slot);
        break;
      case kAlu:
        if (!base_core_ && (s.op == 0x38 || s.op == 0x3B)) clash = add_dest(kVector, bits(s.args, 13, 5), s.slot);
        if (!base_core_ && s.op == 0x38) clash = add_dest(kPredicate, bits(s.args, 5, 3), s.slot) || clash;
        if (!alu_defined(s.op)) break;
        if (alu_writes_vreg(s.op)) clash = add_dest(kVector, bits(s.args, 13, 5), s.slot);
        if (alu_writes_sreg(s.op)) clash = clash || add_dest(kScalar, bits(s.args, 13, 5), s.slot);
        if (alu_writes_pred(s.op)) clash = clash || add_dest(kPredicate, bits(s.args, 15, 3), s.slot);
        break;
      default:
        break;
    }
    if (clash) raise(Fault::duplicate_dest);
  }
  if (lowest) d.cause = static_cast<Fault>(lowest);
  return d;
}

StepResult Model::peek(uint32_t pc) const {
  Decoded d = decode(pc);
  StepResult r;
  r.pc = pc;
  r.nwords = d.nwords;
  r.cause = d.cause;
  r.status = d.cause == Fault::none ? StepResult::Status::issued : StepResult::Status::fault;
  for (const Syllable& s : d.syllables) {
    const char* name = assembler::mnemonic(s.slot, s.op);
    r.ops.push_back(name ? name : "undefined");
  }
  return r;
}

// ---------------------------------------------------------------------------
// EXECUTION OF ONE BUNDLE
// ---------------------------------------------------------------------------
// Every slot reads the state from before the bundle. Register updates are
// queued and applied once all slots have run.
class Model::Bundle {
 public:
  Bundle(Model& m, StepResult& r) : m_(m), r_(r), n_(m.bundle_) {}

  // READS WITH RULE 1
  void touch(unsigned key, const char* what) {
    if (m_.written_[key] && m_.ready_[key] > n_) {
      char text[160];
      std::snprintf(text, sizeof text, "%s %s read at bundle %llu, visible from bundle %llu",
                    op_, what, static_cast<unsigned long long>(n_),
                    static_cast<unsigned long long>(m_.ready_[key]));
      m_.note_error(1, text);
    }
  }
  uint32_t s(unsigned i) {
    if (i) touch(kKeyS + i, ("r" + std::to_string(i)).c_str());
    return m_.sreg(i);
  }
  const VReg& v(unsigned i) {
    touch(kKeyV + i, ("v" + std::to_string(i)).c_str());
    return m_.vreg_[i];
  }
  uint32_t p(unsigned i) {
    if (i) touch(kKeyP + i, ("p" + std::to_string(i)).c_str());
    return m_.preg(i);
  }

  // DESTINATIONS WITH RULES 2 AND 3
  // Landings are recorded at the end of the bundle, because the slots of one
  // bundle read the state from before it.
  void reserve(unsigned key, unsigned latency, unsigned slot, int cls, const char* what,
               bool interlocked = false) {
    uint64_t lands = n_ + (interlocked ? 1 : latency);
    if (m_.written_[key] && m_.landing_[key] >= lands) {
      char text[160];
      std::snprintf(text, sizeof text, "%s %s lands at bundle %llu, not after an earlier write at %llu",
                    op_, what, static_cast<unsigned long long>(lands),
                    static_cast<unsigned long long>(m_.landing_[key]));
      m_.note_error(2, text);
    }
    if (cls >= 0 && !interlocked) {
      auto& list = m_.port_landings_[slot][cls];
      list.erase(std::remove_if(list.begin(), list.end(), [&](uint64_t b) { return b <= n_; }),
                 list.end());
      if (std::find(list.begin(), list.end(), lands) != list.end()) {
        char text[160];
        std::snprintf(text, sizeof text, "%s %s shares the slot's write port at bundle %llu", op_,
                      what, static_cast<unsigned long long>(lands));
        m_.note_error(3, text);
      }
      list.push_back(lands);
    }
    landings_.push_back({key, lands});
  }

  // ACCUMULATOR LANES
  // Only readouts are bound by the latency rule, and only on the lanes they
  // read.
  void acc_read(unsigned accno, uint32_t lanes) {
    for (unsigned l = 0; l < kLanes; ++l) {
      uint64_t ready = m_.acc_ready_[accno][l];
      if (!(lanes >> l & 1) || ready <= n_) continue;
      char text[160];
      std::snprintf(text, sizeof text, "%s acc%u lane %u read at bundle %llu, changed until bundle %llu", op_,
                    accno, l, static_cast<unsigned long long>(n_), static_cast<unsigned long long>(ready));
      m_.note_error(1, text);
      return;
    }
  }
  void acc_changed(unsigned accno, uint32_t lanes) {
    uint64_t lands = n_ + kLatFma;
    commits_.push_back([this, accno, lanes, lands] {
      for (unsigned l = 0; l < kLanes; ++l)
        if (lanes >> l & 1) m_.acc_ready_[accno][l] = lands;
    });
  }

  void record_landings() {
    for (const auto& [key, lands] : landings_) {
      m_.written_[key] = true;
      m_.landing_[key] = lands;
      m_.ready_[key] = lands;
    }
  }

  // WRITES
  void write_s(Port port, unsigned i, uint32_t value, unsigned latency) {
    if (i == 0) return;
    Write w;
    w.kind = WriteKind::sreg;
    w.port = port;
    w.index = i;
    w.value = value;
    w.visible_at = n_ + latency;
    w.op = op_;
    r_.writes.push_back(w);
    commits_.push_back([this, i, value] { m_.sreg_[i] = value; });
  }
  void write_v(Port port, unsigned i, const VReg& value, uint32_t lanes, unsigned latency,
               bool interlocked = false) {
    if (lanes == 0) return;
    Write w;
    w.kind = WriteKind::vreg;
    w.port = port;
    w.index = i;
    w.data = m_.vreg_[i];
    for (unsigned l = 0; l < kLanes; ++l)
      if (lanes >> l & 1) set16(w.data, l, lane16(value, l));
    w.enables = lanes;
    w.visible_at = n_ + latency;
    w.interlocked = interlocked;
    w.op = op_;
    r_.writes.push_back(w);
    VReg merged = w.data;
    commits_.push_back([this, i, merged] { m_.vreg_[i] = merged; });
  }
  void write_p(unsigned i, uint32_t value, uint32_t lanes, unsigned latency) {
    if (i == 0 || lanes == 0) return;
    uint32_t merged = (m_.preg_[i] & ~lanes) | (value & lanes);
    Write w;
    w.kind = WriteKind::preg;
    w.port = Port::alu;
    w.index = i;
    w.value = merged;
    w.enables = lanes;
    w.visible_at = n_ + latency;
    w.op = op_;
    r_.writes.push_back(w);
    commits_.push_back([this, i, merged] { m_.preg_[i] = merged; });
  }
  void write_acc(unsigned i, const AccReg& value, uint32_t lanes) {
    if (lanes == 0) return;
    Write w;
    w.kind = WriteKind::acc;
    w.port = Port::fma;
    w.index = i;
    w.acc = m_.acc_[i];
    for (unsigned l = 0; l < kLanes; ++l)
      if (lanes >> l & 1) w.acc[l] = value[l];
    w.enables = lanes;
    w.visible_at = n_ + kLatFma;
    w.op = op_;
    r_.writes.push_back(w);
    AccReg merged = w.acc;
    commits_.push_back([this, i, merged] { m_.acc_[i] = merged; });
  }
  void raise(uint32_t flags, unsigned latency) {
    r_.flags.push_back({n_ + latency, flags});
    if (!flags) return;
    uint64_t lands = n_ + latency;
    m_.flag_events_.push_back({lands, false, flags});
    commits_.push_back([this, lands, flags] { m_.fp_pending_.push_back({lands, flags}); });
  }
  // byte-wise store; bytes of one op are grouped into one write
  void store_bytes(uint32_t address, const std::vector<std::pair<uint32_t, uint8_t>>& bytes,
                   uint64_t optional_count = 0) {
    if (bytes.empty()) return;
    Write w;
    w.kind = WriteKind::store;
    w.port = Port::ls;
    w.address = address % kVmBytes;
    for (size_t k = 0; k < bytes.size(); ++k) {
      uint32_t offset = (bytes[k].first - w.address) % kVmBytes;
      if (offset >= kVectorBytes) {
        // spread ops (scatter, strided) give one write per lane
        flush_store(w);
        w = Write();
        w.kind = WriteKind::store;
        w.port = Port::ls;
        w.address = bytes[k].first % kVmBytes;
        offset = 0;
      }
      w.data[offset] = bytes[k].second;
      w.enables |= uint64_t(1) << offset;
      if (k < optional_count) w.optional |= uint64_t(1) << offset;
    }
    flush_store(w);
    // Checked at commit, after a walk start in this bundle's S0 slot.
    std::string op = op_;
    commits_.push_back([this, bytes, op] {
      for (const auto& b : bytes) {
        if (!m_.walk_read_only(b.first)) continue;
        m_.note_error(5, op + " writes byte " + std::to_string(b.first % kVmBytes) +
                             " of the CSR walk's arrays before the walk has ended");
        break;
      }
    });
    for (const auto& b : bytes) {
      uint32_t a = b.first % kVmBytes;
      uint8_t value = b.second;
      commits_.push_back([this, a, value] {
        m_.vmem_[a] = value;
        m_.vm_undefined_[a] = false;
      });
    }
  }
  void flush_store(Write& w) {
    if (!w.enables) return;
    w.visible_at = n_ + 1;
    w.op = op_;
    r_.writes.push_back(w);
  }

  void commit() {
    record_landings();
    for (auto& c : commits_) c();
  }

  uint16_t mem16(uint32_t address) const {
    address &= ~1u;
    check_defined(address);
    check_defined(address + 1);
    return static_cast<uint16_t>(m_.vmem_[address % kVmBytes] | m_.vmem_[(address + 1) % kVmBytes] << 8);
  }
  uint8_t mem8(uint32_t address) const {
    check_defined(address);
    return m_.vmem_[address % kVmBytes];
  }
  void check_defined(uint32_t address) const {
    if (!m_.vm_undefined_[address % kVmBytes]) return;
    for (const ProgramError& e : m_.errors_)
      if (e.rule == 4 && e.bundle == m_.bundle_) return;
    m_.note_error(4, "reads vector memory byte " + std::to_string(address % kVmBytes) +
                         ", left undefined by a DMA error response");
  }

  Model& m_;
  StepResult& r_;
  uint64_t n_;
  const char* op_ = "";
  std::vector<std::function<void()>> commits_;
  std::vector<std::pair<unsigned, uint64_t>> landings_;

  // control results
  bool commit_page = false;
  bool taken = false;
  uint32_t target = 0;
  bool done = false;
  bool loop_setup = false;
  unsigned loop_level = 0;
  uint32_t loop_count = 0;
  uint32_t loop_last = 0;
};

namespace {

uint32_t stream_address(const Stream& st) {
  if (st.mode == 1) return (st.base + 2 * st.pointer) % kVmBytes;
  int64_t a = st.base;
  for (unsigned k = 0; k < 3; ++k) a += int64_t(st.index[k]) * st.stride[k];
  return static_cast<uint32_t>(a) % kVmBytes;
}

void stream_step(Stream& st) {
  ++st.uses;
  if (st.mode == 1) {
    uint32_t b = st.length ? st.length : 1;
    st.pointer += st.step_reduced;
    if (st.pointer >= b) st.pointer -= b;
    return;
  }
  for (unsigned k = 0; k < 3; ++k) {
    uint32_t count = st.count[k] ? st.count[k] : 1;
    if (++st.index[k] < count) return;
    st.index[k] = 0;
  }
}

void stream_restart(Stream& st, uint32_t pointer) {
  st.index = {};
  uint32_t b = st.length ? st.length : 1;
  st.pointer = st.mode == 1 ? pointer % b : pointer;
  uint32_t l = st.step;
  while (l >= b) l -= b;   // repeated subtraction, as at configuration time
  st.step_reduced = l;
}

}  // namespace

// ---------------------------------------------------------------------------
// CONFIGURATION
// ---------------------------------------------------------------------------
void Model::reset_configuration() {
  rmode_ = 0;
  fp_status_ = 0;
  streams_ = {};
  staging_ = {};
  staging_defined_ = 0x7F;
  walk_ = CsrWalk();
  jacc_.shape = 0;
  jacc_.status = 0;
}

void Model::cfg_write(unsigned group, unsigned fieldno, uint32_t value) {
  if (group == 0 && fieldno == 0) {
    rmode_ = value & 7;
  } else if (group == 0 && fieldno == 1) {
    fp_status_land(bundle_);
    fp_status_ = value & 0xF;
  } else if (group >= 1 && group <= 4 && fieldno <= 10) {
    Stream& st = streams_[group - 1];
    switch (fieldno) {
      case 0: st.mode = value & 1; break;
      case 1: st.base = value; break;
      case 2: st.count[0] = value; break;
      case 3: st.stride[0] = static_cast<int32_t>(value); break;
      case 4: st.count[1] = value; break;
      case 5: st.stride[1] = static_cast<int32_t>(value); break;
      case 6: st.count[2] = value; break;
      case 7: st.stride[2] = static_cast<int32_t>(value); break;
      case 8: st.length = value & 0xFFFF; break;
      case 9: st.step = value; break;
      case 10: st.pointer_cfg = value; break;
    }
    stream_restart(st, st.pointer_cfg);
    st.configured = true;
    st.uses = 0;
  } else if (group == 5 && fieldno <= 6) {
    uint32_t* f[7] = {&staging_.axi_addr, &staging_.vm_addr, &staging_.row_len, &staging_.rows,
                      &staging_.axi_pitch, &staging_.vm_pitch, &staging_.flags};
    *f[fieldno] = value;
    staging_defined_ |= static_cast<uint8_t>(1u << fieldno);
  } else if (group == 7 && fieldno <= 5 && !base_core_) {
    if (fieldno == 0) {
      uint32_t mode = value & 3;
      walk_.mode_written = mode;
      walk_.mode = mode == 3 ? 0 : mode;
      walk_.running = walk_.written;
      walk_.started = walk_.mode != 0;
      walk_.any_walk = walk_.any_walk || walk_.started;
      walk_.ended_seen = false;
      walk_.position = {};
      walk_.blocks_fed = 0;
      walk_.queues_ended = 0;
      walk_take_ranges();
      return;
    }
    CsrDescriptor& d = walk_.written;
    uint32_t* f[6] = {nullptr, &d.rp_base, &d.col_base, &d.val_base, &d.first, &d.end};
    *f[fieldno] = value & (fieldno >= 4 ? 0xFFFF : 0x3FFFF);
  } else if (group == 8 && fieldno <= 1 && !base_core_) {
    if (fieldno == 0) {
      jacc_.shape = value & 3;
    } else {
      jacc_status_land(bundle_);
      jacc_.status = value & 3;
    }
  }
}

bool Model::cfg_read(unsigned group, unsigned fieldno, uint32_t& v) {
  v = 0;
  if (group == 0 && fieldno == 0) v = rmode_;
  else if (group == 0 && fieldno == 1) {
    fp_status_land(bundle_);
    v = fp_status_;
  }
  else if (group >= 1 && group <= 4) {
    const Stream& st = streams_[group - 1];
    switch (fieldno) {
      case 0: v = st.mode; break;
      case 1: v = st.base; break;
      case 2: v = st.count[0]; break;
      case 3: v = static_cast<uint32_t>(st.stride[0]); break;
      case 4: v = st.count[1]; break;
      case 5: v = static_cast<uint32_t>(st.stride[1]); break;
      case 6: v = st.count[2]; break;
      case 7: v = static_cast<uint32_t>(st.stride[2]); break;
      case 8: v = st.length; break;
      case 9: v = st.step; break;
      case 10: v = st.pointer; break;
      case 11: v = stream_address(st); break;
    }
  } else if (group == 5 && fieldno <= 6) {
    const uint32_t f[7] = {staging_.axi_addr, staging_.vm_addr, staging_.row_len, staging_.rows,
                           staging_.axi_pitch, staging_.vm_pitch, staging_.flags};
    v = f[fieldno];
  } else if (group == 6 && fieldno == 0) {
    v = slot_;
  } else if (group == 7 && !base_core_) {
    switch (fieldno) {
      case 0: v = walk_.mode_written; break;
      case 1: v = walk_.written.rp_base; break;
      case 2: v = walk_.written.col_base; break;
      case 3: v = walk_.written.val_base; break;
      case 4: v = walk_.written.first; break;
      case 5: v = walk_.written.end; break;
      case 6:
        // Whether a started walk has ended is known only once a pop has
        // completed after its end.
        if (!walk_.started) break;
        if (!walk_.ended_seen) {
          note_error(6, "CSR walk status read before a pop completed after the end");
          v = 1;
          break;
        }
        v = 2 | (walk_layout().error ? 4 : 0);
        break;
      case 7: case 9: v = walk_.position[fieldno - 7]; break;
      case 8:
        v = walk_.position[1];
        if (walk_.mode != 2 || !walk_.started) break;
        // JACC mode counts the rows sent, which runs ahead of the pops
        // until every block has been sent.
        {
          CsrLayout layout = walk_layout();
          if (walk_.blocks_fed < layout.block_ends.size()) {
            note_error(6, "CSR value-queue position read while a JACC-mode walk has rows left to send");
          }
          v = walk_.blocks_fed ? layout.block_ends[walk_.blocks_fed - 1] + 1 : 0;
        }
        break;
    }
  } else if (group == 8 && !base_core_) {
    if (fieldno == 0) {
      v = jacc_.shape;
    } else if (fieldno == 1) {
      jacc_status_land(bundle_);
      v = jacc_.status;
    }
  } else {
    return false;
  }
  return true;
}

// ---------------------------------------------------------------------------
// STEP
// ---------------------------------------------------------------------------
StepResult Model::step() {
  StepResult r;
  r.pc = pc_;
  r.bundle = bundle_;
  if (stopped_) {
    r.status = StepResult::Status::stopped;
    return r;
  }
  Decoded d = decode(pc_);
  r.nwords = d.nwords;
  for (const Syllable& s : d.syllables) {
    const char* name = assembler::mnemonic(s.slot, s.op);
    r.ops.push_back(name ? name : "undefined");
  }
  if (d.cause != Fault::none) {
    r.status = StepResult::Status::fault;
    r.cause = d.cause;
    stopped_ = true;
    fault_ = d.cause;
    fault_pc_ = pc_;
    fp_status_land(UINT64_MAX);
    jacc_status_land(UINT64_MAX);
    return r;
  }

  // STATUS EVENTS DUE BEFORE THIS BUNDLE
  fp_status_land(bundle_);
  jacc_status_land(bundle_);

  Bundle b(*this, r);
  row_chunk_popped_ = false;
  uint32_t fall = (pc_ + d.nwords) % kBankWords;
  const uint32_t rm_field = rmode_;
  const softfp::Round rm = softfp::mode(rm_field);

  for (const Syllable& s : d.syllables) {
    b.op_ = assembler::mnemonic(s.slot, s.op);
    const uint32_t a = s.args;

    // SCALAR SLOTS
    if (s.slot == kS0 || s.slot == kS1) {
      Port port = s.slot == kS0 ? Port::s0 : Port::s1;
      unsigned guard_preg = bits(a, 17, 3);
      bool neg = bits(a, 20, 1);
      bool go = ((b.p(guard_preg) & 1) != 0) != neg;
      unsigned rd = bits(a, 12, 5), rs1 = bits(a, 7, 5), rs2 = bits(a, 2, 5), aux = bits(a, 0, 2);
      int32_t imm = s.has_ext ? static_cast<int32_t>(s.ext) : sext(a, 7);
      unsigned op = s.op;
      auto rrd = [&](unsigned lat) { if (rd) b.reserve(kKeyS + rd, lat, s.slot, kScalar, "rd"); };

      if ((op >= 0x01 && op <= 0x0F) || (op >= 0x20 && op <= 0x23)) {
        uint32_t x = b.s(rs1), y = b.s(rs2);
        if (op == 0x0D) b.p(aux);
        unsigned lat = op >= 0x20 ? kLatSmul : kLatSalu;
        rrd(lat);
        if (!go) continue;
        uint32_t v = 0;
        int64_t sx = static_cast<int32_t>(x), sy = static_cast<int32_t>(y);
        switch (op) {
          case 0x01: v = x + y; break;
          case 0x02: v = x - y; break;
          case 0x03: v = x & y; break;
          case 0x04: v = x | y; break;
          case 0x05: v = x ^ y; break;
          case 0x06: v = x << (y & 31); break;
          case 0x07: v = x >> (y & 31); break;
          case 0x08: v = static_cast<uint32_t>(static_cast<int32_t>(x) >> (y & 31)); break;
          case 0x09: v = sx < sy; break;
          case 0x0A: v = x < y; break;
          case 0x0B: v = x == y; break;
          case 0x0C: v = x != y; break;
          case 0x0D: v = (b.m_.preg(aux) & 1) ? x : y; break;
          case 0x0E: v = static_cast<uint32_t>(std::min(sx, sy)); break;
          case 0x0F: v = static_cast<uint32_t>(std::max(sx, sy)); break;
          case 0x20: v = x * y; break;
          case 0x21: v = static_cast<uint32_t>(static_cast<uint64_t>(sx * sy) >> 32); break;
          case 0x22: v = static_cast<uint32_t>((uint64_t(x) * y) >> 32); break;
          case 0x23: v = static_cast<uint32_t>(static_cast<uint64_t>(sx * static_cast<int64_t>(y)) >> 32); break;
        }
        b.write_s(port, rd, v, lat);
        continue;
      }
      if (op >= 0x11 && op <= 0x1B) {
        uint32_t x = op == 0x1B ? 0 : b.s(rs1);
        rrd(kLatSalu);
        if (!go) continue;
        uint32_t u = static_cast<uint32_t>(imm), v = 0;
        switch (op) {
          case 0x11: v = x + u; break;
          case 0x13: v = x & u; break;
          case 0x14: v = x | u; break;
          case 0x15: v = x ^ u; break;
          case 0x16: v = x << (u & 31); break;
          case 0x17: v = x >> (u & 31); break;
          case 0x18: v = static_cast<uint32_t>(static_cast<int32_t>(x) >> (u & 31)); break;
          case 0x19: v = static_cast<int32_t>(x) < imm; break;
          case 0x1A: v = x < u; break;
          case 0x1B: v = u; break;
        }
        b.write_s(port, rd, v, kLatSalu);
        continue;
      }
      if (op >= 0x28 && op <= 0x2D) {
        uint32_t x = b.s(bits(a, 12, 5)), y = b.s(bits(a, 7, 5));
        if (!go) continue;
        int32_t sx = static_cast<int32_t>(x), sy = static_cast<int32_t>(y);
        bool t = false;
        switch (op) {
          case 0x28: t = x == y; break;
          case 0x29: t = x != y; break;
          case 0x2A: t = sx < sy; break;
          case 0x2B: t = sx >= sy; break;
          case 0x2C: t = x < y; break;
          case 0x2D: t = x >= y; break;
        }
        if (t) {
          b.taken = true;
          b.target = static_cast<uint32_t>(pc_ + imm) % kBankWords;
        }
        continue;
      }
      if (op == 0x2E) {
        rrd(kLatSalu);
        if (!go) continue;
        int32_t off = s.has_ext ? static_cast<int32_t>(s.ext) : sext(a, 12);
        b.write_s(port, rd, fall, kLatSalu);
        b.taken = true;
        b.target = static_cast<uint32_t>(pc_ + off) % kBankWords;
        continue;
      }
      if (op == 0x2F) {
        uint32_t x = b.s(rs1);
        if (!go) continue;
        b.taken = true;
        b.target = x % kBankWords;
        continue;
      }
      if (op == 0x30 || op == 0x31) {
        uint32_t count = op == 0x30 ? b.s(bits(a, 10, 5)) : (s.has_ext ? s.ext : bits(a, 10, 5));
        if (!go) continue;
        b.loop_setup = true;
        b.loop_level = bits(a, 15, 2);
        b.loop_count = count;
        b.loop_last = (pc_ + bits(a, 0, 10)) % kBankWords;
        continue;
      }
      if (op == 0x34 || op == 0x35) {
        unsigned group = bits(a, 12, 5), fieldno = bits(a, 2, 5);
        uint32_t value = op == 0x34 ? b.s(rs1) : s.ext;
        if (!go) continue;
        if (group == 0 && fieldno == 1) {
          uint32_t flags = value & 0xF;
          flag_events_.push_back({bundle_ + kLatSalu, true, flags});
          Write w;
          w.kind = WriteKind::fpstatus;
          w.value = flags;
          w.visible_at = bundle_ + 1;
          w.op = b.op_;
          r.writes.push_back(w);
        }
        if (group == 7 && fieldno == 0 && !base_core_) jacc_stop_walk("a write of the walk mode");
        b.commits_.push_back([this, group, fieldno, value] { cfg_write(group, fieldno, value); });
        continue;
      }
      if (op == 0x36) {
        unsigned group = bits(a, 12, 5), fieldno = bits(a, 2, 5), dest = bits(a, 7, 5);
        if (dest) b.reserve(kKeyS + dest, kLatSalu, s.slot, kScalar, "rd");
        if (!go) continue;
        uint32_t v = 0;
        cfg_read(group, fieldno, v);
        b.write_s(port, dest, v, kLatSalu);
        continue;
      }
      if (op == 0x38) {
        rrd(kLatDmaGo);
        if (!go) continue;
        if (staging_defined_ != 0x7F) {
          note_error(6, "dma.go with staging fields not written since the kernel resumed");
        }
        unsigned channel = aux;
        const DmaDescriptor& desc = staging_;
        uint8_t allowed = push_codes(channel, desc);
        DmaJob job{desc, bundle_, false, false, rd, allowed};
        Write w;
        w.kind = WriteKind::sreg;
        w.port = port;
        w.index = rd;
        w.visible_at = bundle_ + kLatDmaGo;
        w.dma_result = true;
        w.allowed_codes = allowed;
        w.op = b.op_;
        // A single possible outcome is decided here, otherwise the design's
        // result is taken through resolve_dma.
        if ((allowed & (allowed - 1)) == 0) {
          uint32_t code = 0;
          while (!(allowed >> code & 1)) ++code;
          job.resolved = true;
          job.accepted = code == 0;
          w.value = code;
          w.dma_result = false;
          if (rd) b.commits_.push_back([this, rd, code] { sreg_[rd] = code; });
        }
        if (rd) r.writes.push_back(w);
        if (job.resolved && !job.accepted) continue;
        b.commits_.push_back([this, channel, job] { dma_jobs_[channel].push_back(job); });
        continue;
      }
      if (op == 0x39) {
        rrd(kLatSalu);
        if (!go) continue;
        unsigned channel = aux;
        bool stops = dma_stopped_[channel];
        for (const DmaJob& j : dma_jobs_[channel])
          if (j.accepted && descriptor_fails(j.desc)) stops = true;
        b.write_s(port, rd, stops ? 1 : 0, kLatSalu);
        b.commits_.push_back([this, channel] { run_dma(channel); });
        continue;
      }
      if (op == 0x3C) {
        if (go) b.done = true;
        continue;
      }
      if (op == 0x3D) {
        rrd(kLatSalu);
        if (!go) continue;
        b.write_s(port, rd, pop_row_number(), kLatSalu);
        continue;
      }
      if (op == 0x3E) {
        if (go) b.commit_page = true;
        continue;
      }
      continue;   // nop
    }

    // VECTOR SLOTS
    unsigned predreg = bits(a, 18, 3);
    uint32_t pred = b.p(predreg);
    unsigned vd = bits(a, 13, 5), va = bits(a, 8, 5), vb = bits(a, 3, 5), sub = bits(a, 0, 3);
    unsigned op = s.op;

    if (s.slot == kLs) {
      unsigned rs = bits(a, 8, 5);
      int32_t imm8 = sext(a, 8);
      switch (op) {
        case 0x01:
        case 0x02:
        case 0x03:
        case 0x04: {
          // unit stride, at rs + offset (vld, vst) or at a stream's address (vld.s, vst.s)
          uint32_t addr;
          if (op <= 0x02) {
            addr = (b.s(rs) + (s.has_ext ? s.ext : static_cast<uint32_t>(2 * imm8))) & ~1u;
          } else {
            Stream& st = streams_[bits(a, 11, 2)];
            addr = stream_address(st) & ~1u;
            stream_step(st);
          }
          if (op == 0x01 || op == 0x03) {
            b.reserve(kKeyV + vd, kLatLoad, kLs, kVector, "vd");
            VReg x{};
            for (unsigned i = 0; i < kLanes; ++i) set16(x, i, b.mem16(addr + 2 * i));
            b.write_v(Port::ls, vd, x, pred, kLatLoad);
          } else {
            const VReg& x = b.v(vd);
            std::vector<std::pair<uint32_t, uint8_t>> bytes;
            for (unsigned i = 0; i < kLanes; ++i)
              if (pred >> i & 1) {
                bytes.push_back({(addr + 2 * i) % kVmBytes, x[2 * i]});
                bytes.push_back({(addr + 2 * i + 1) % kVmBytes, x[2 * i + 1]});
              }
            b.store_bytes(addr, bytes);
          }
          break;
        }
        case 0x05:
        case 0x06:
        case 0x07:
        case 0x08: {
          uint32_t base = b.s(rs);
          std::array<uint32_t, kLanes> addr{};
          if (op <= 0x06) {
            uint32_t stride = b.s(vb);
            for (unsigned i = 0; i < kLanes; ++i) addr[i] = (base + i * stride) & ~1u;
          } else {
            const VReg& index = b.v(vb);
            for (unsigned i = 0; i < kLanes; ++i) addr[i] = (base + 2u * lane16(index, i)) & ~1u;
          }
          if (op == 0x05 || op == 0x07) {
            b.reserve(kKeyV + vd, 0, kLs, kVector, "vd", true);
            VReg x{};
            for (unsigned i = 0; i < kLanes; ++i) set16(x, i, b.mem16(addr[i]));
            b.write_v(Port::ls, vd, x, pred, 1, true);
          } else {
            const VReg& x = b.v(vd);
            std::vector<std::pair<uint32_t, uint8_t>> bytes;
            for (unsigned i = 0; i < kLanes; ++i)
              if (pred >> i & 1) {
                bytes.push_back({addr[i] % kVmBytes, x[2 * i]});
                bytes.push_back({(addr[i] + 1) % kVmBytes, x[2 * i + 1]});
              }
            b.store_bytes(addr[0], bytes);
          }
          break;
        }
        case 0x09: {
          unsigned k = bits(a, 11, 2);
          Stream& st = streams_[k];
          uint32_t length = st.length ? st.length : 1;
          b.reserve(kKeyV + vd, 0, kLs, kVector, "vd", true);
          VReg x{};
          for (unsigned i = 0; i < kLanes; ++i) {
            uint32_t element = static_cast<uint32_t>((uint64_t(st.pointer) + uint64_t(i) * st.step_reduced) % length);
            set16(x, i, b.mem16(st.base + 2 * element));
          }
          stream_step(st);
          b.write_v(Port::ls, vd, x, pred, 1, true);
          break;
        }
        case 0x10: case 0x11: case 0x12: case 0x13: case 0x14: {
          uint32_t addr = b.s(rs) + (s.has_ext ? s.ext : static_cast<uint32_t>(imm8));
          if (vd) b.reserve(kKeyS + vd, kLatLoad, kLs, kScalar, "rd");
          if (!(pred & 1)) break;
          uint32_t v = 0;
          switch (op) {
            case 0x10: v = static_cast<uint32_t>(static_cast<int8_t>(b.mem8(addr))); break;
            case 0x11: v = b.mem8(addr); break;
            case 0x12: v = static_cast<uint32_t>(static_cast<int16_t>(b.mem16(addr))); break;
            case 0x13: v = b.mem16(addr); break;
            case 0x14: v = b.mem16(addr & ~3u) | uint32_t(b.mem16((addr & ~3u) + 2)) << 16; break;
          }
          b.write_s(Port::ls, vd, v, kLatLoad);
          break;
        }
        case 0x18: case 0x19: case 0x1A: {
          uint32_t addr = b.s(rs) + (s.has_ext ? s.ext : static_cast<uint32_t>(imm8));
          uint32_t x = b.s(vd);
          if (!(pred & 1)) break;
          std::vector<std::pair<uint32_t, uint8_t>> bytes;
          if (op == 0x18) {
            // the other byte of the 16-bit column may be rewritten unchanged
            uint32_t other = addr ^ 1;
            bytes.push_back({other % kVmBytes, b.mem8(other)});
            bytes.push_back({addr % kVmBytes, static_cast<uint8_t>(x)});
            b.store_bytes(addr & ~1u, bytes, 1);
          } else {
            uint32_t base = op == 0x19 ? addr & ~1u : addr & ~3u;
            unsigned n = op == 0x19 ? 2 : 4;
            for (unsigned k = 0; k < n; ++k) bytes.push_back({(base + k) % kVmBytes, static_cast<uint8_t>(x >> (8 * k))});
            b.store_bytes(base, bytes);
          }
          break;
        }
        case 0x30: {
          uint32_t base = b.s(rs);
          b.reserve(kKeyV + vd, 0, kLs, kVector, "vd", true);
          check_walk_op(b.op_);
          Chunk chunk = pop_chunk(0);
          VReg x{};
          for (unsigned i = 0; i < chunk.count; ++i) {
            uint32_t column = b.mem16(walk_.running.col_base + 2 * chunk.k[i]);
            set16(x, i, b.mem16((base + 2 * column) & ~1u));
          }
          b.write_v(Port::ls, vd, x, pred, 1, true);
          break;
        }
        case 0x31: {
          uint32_t base = b.s(rs);
          const VReg& x = b.v(vd);
          check_walk_op(b.op_);
          Chunk chunk = pop_row_chunk();
          std::vector<std::pair<uint32_t, uint8_t>> bytes;
          for (unsigned i = 0; i < kLanes; ++i) {
            if (!(chunk.row_ends >> i & 1) || !(pred >> i & 1)) continue;
            uint32_t address = (base + 2 * chunk.row[i]) & ~1u;
            bytes.push_back({address % kVmBytes, x[2 * i]});
            bytes.push_back({(address + 1) % kVmBytes, x[2 * i + 1]});
          }
          if (!bytes.empty()) b.store_bytes(bytes[0].first, bytes);
          break;
        }
        default:
          break;   // nop, vsync
      }
      continue;
    }

    if (s.slot == kFma) {
      if (op == 0) continue;
      bool single = (op >= 0x09 && op <= 0x0F);
      const softfp::Format& f = single ? softfp::kSingle : softfp::kHalf;
      if (is_fma_family(op) || is_fma_two(op)) {
        const VReg& x = b.v(va);
        const VReg& y = b.v(vb);
        VReg z = is_fma_family(op) ? b.v(vd) : VReg{};
        b.reserve(kKeyV + vd, kLatFma, kFma, kVector, "vd");
        unsigned base = op & 7;   // 1 fma 2 fms 3 fnma 4 fnms 5 mul 6 add 7 sub
        VReg out{};
        uint32_t flags = 0;
        unsigned count = single ? 16 : 32;
        for (unsigned e = 0; e < count; ++e) {
          if (!(pred >> e & 1)) continue;
          uint32_t p = single ? lane32(x, e) : lane16(x, e);
          uint32_t q = single ? lane32(y, e) : lane16(y, e);
          uint32_t c = single ? lane32(z, e) : lane16(z, e);
          uint32_t v = 0;
          switch (base) {
            case 1: v = softfp::fma(f, p, q, c, false, false, rm, flags); break;
            case 2: v = softfp::fma(f, p, q, c, false, true, rm, flags); break;
            case 3: v = softfp::fma(f, p, q, c, true, false, rm, flags); break;
            case 4: v = softfp::fma(f, p, q, c, true, true, rm, flags); break;
            case 5: v = softfp::mul(f, p, q, rm, flags); break;
            case 6: v = softfp::add(f, p, q, rm, flags); break;
            case 7: v = softfp::sub(f, p, q, rm, flags); break;
          }
          if (single) set32(out, e, v); else set16(out, e, v);
        }
        b.write_v(Port::fma, vd, out, single ? wide_lanes(pred) : pred, kLatFma);
        b.raise(flags, kLatFma);
        continue;
      }
      if (op == 0x10) {
        const VReg& x = b.v(va);
        b.reserve(kKeyV + vd, kLatFma, kFma, kVector, "vd");
        VReg out{};
        uint32_t flags = 0;
        for (unsigned j = 0; j < 16; ++j)
          if (pred >> j & 1) set32(out, j, softfp::widen(lane16(x, j + 16 * (sub & 1)), flags));
        b.write_v(Port::fma, vd, out, wide_lanes(pred), kLatFma);
        b.raise(flags, kLatFma);
        continue;
      }
      unsigned accno = sub & 1;
      if (op >= 0x18 && op <= 0x1C) {
        const VReg& x = b.v(va);
        VReg y{};
        if (op != 0x1C) y = b.v(vb);
        uint32_t coef = (op == 0x1B || op == 0x1C) ? b.s(vd) : 0;
        // imac, imsu and fir add at their write point, so they never wait
        // for an earlier FMA op on the accumulator
        b.reserve(kKeyAcc + accno, kLatFma, kFma, -1, "accumulator");
        b.acc_changed(accno, pred);
        AccReg out = acc_[accno];
        int64_t c = static_cast<int16_t>(coef & 0xFFFF);
        for (unsigned i = 0; i < kLanes; ++i) {
          int64_t p = static_cast<int16_t>(lane16(x, i));
          int64_t q = static_cast<int16_t>(lane16(y, i));
          switch (op) {
            case 0x18: out[i] = wrap40(p * q); break;
            case 0x19: out[i] = wrap40(out[i] + p * q); break;
            case 0x1A: out[i] = wrap40(out[i] - p * q); break;
            case 0x1B: out[i] = wrap40(out[i] + (p + q) * c); break;
            case 0x1C: out[i] = wrap40(p * c); break;
          }
        }
        b.write_acc(accno, out, pred);
        continue;
      }
      if (op == 0x1D || op == 0x1E) {
        unsigned half = (sub >> 1) & 1;
        uint32_t read_lanes = op == 0x1D ? pred : (pred & 0xFFFF) << (16 * half);
        b.acc_read(accno, read_lanes);
        b.reserve(kKeyV + vd, kLatFma, kFma, kVector, "vd");
        unsigned shift = vb;
        VReg out{};
        if (op == 0x1D) {
          for (unsigned i = 0; i < kLanes; ++i)
            set16(out, i, static_cast<uint32_t>(readout(acc_[accno][i], shift, 16)));
          b.write_v(Port::fma, vd, out, pred, kLatFma);
        } else {
          for (unsigned j = 0; j < 16; ++j)
            set32(out, j, static_cast<uint32_t>(readout(acc_[accno][j + 16 * half], shift, 32)));
          b.write_v(Port::fma, vd, out, wide_lanes(pred), kLatFma);
        }
        continue;
      }
      if (op == 0x1F) {
        b.reserve(kKeyAcc + accno, kLatFma, kFma, -1, "accumulator");
        b.acc_changed(accno, pred);
        b.write_acc(accno, AccReg{}, pred);
        continue;
      }
      continue;
    }

    // ALU SLOT
    if (op == 0) continue;

    // CSR VALUES AND JACC
    if (op == 0x38) {
      unsigned pd = bits(a, 5, 3);
      b.reserve(kKeyV + vd, kLatA, kAlu, kVector, "vd");
      if (pd) b.reserve(kKeyP + pd, kLatA, kAlu, kPredicate, "pd");
      check_walk_op(b.op_);
      Chunk chunk = pop_chunk(1);
      VReg x{};
      for (unsigned i = 0; i < chunk.count; ++i) set16(x, i, b.mem16(walk_.running.val_base + 2 * chunk.k[i]));
      b.write_v(Port::alu, vd, x, pred, kLatA);
      b.write_p(pd, chunk.row_ends, pred, kLatA);
      continue;
    }
    if (op == 0x39) {
      const VReg& x = b.v(va);
      if (walk_.mode == 2 && walk_.started && !walk_.ended_seen && walk_.blocks_fed < walk_layout().block_ends.size()) {
        note_error(5, "jacc.row while a JACC-mode walk has rows left to send");
      }
      std::array<uint16_t, 10> row{};
      for (unsigned i = 0; i < 10; ++i) row[i] = lane16(x, i);
      jacc_feed_row(row);
      continue;
    }
    if (op == 0x3A) {
      if (walk_.mode == 2 && walk_.started && !walk_.ended_seen && walk_.blocks_fed < walk_layout().block_ends.size()) {
        note_error(6, "jacc.swap while a JACC-mode walk has rows left to send");
      }
      jacc_block_end();
      continue;
    }
    if (op == 0x3B) {
      const unsigned latency = 6;
      b.reserve(kKeyV + vd, latency, kAlu, kVector, "vd");
      VReg out{};
      uint32_t flags = 0;
      bool any = false;
      if (jacc_read(sub & 3, rm_field, pred & 0xFFFF, out, flags, any)) {
        b.commits_.push_back([this] { jacc_release(); });
      }
      if (!jacc_.readout_full) {
        jacc_.status_events.push_back({bundle_ + latency, 1});
      }
      b.write_v(Port::alu, vd, out, wide_lanes(pred), latency);
      if (any && !r.writes.empty() && r.writes.back().kind == WriteKind::vreg) r.writes.back().any_data = true;
      b.raise(flags, latency);
      continue;
    }
    bool wide = sub & 1;
    unsigned lat = alu_latency(op, sub);
    uint32_t lanes = wide ? wide_lanes(pred) : pred;
    auto each = [&](const std::function<uint32_t(uint32_t, uint32_t, unsigned)>& fn, const VReg& x,
                    const VReg& y) {
      VReg out{};
      if (wide) {
        for (unsigned j = 0; j < 16; ++j) set32(out, j, fn(lane32(x, j), lane32(y, j), j));
      } else {
        for (unsigned i = 0; i < kLanes; ++i) set16(out, i, fn(lane16(x, i), lane16(y, i), i) & 0xFFFF);
      }
      return out;
    };
    auto sx = [&](uint32_t v) -> int32_t { return wide ? static_cast<int32_t>(v) : static_cast<int16_t>(v); };
    unsigned width = wide ? 32 : 16;

    if (op >= 0x01 && op <= 0x06) {
      const VReg& x = b.v(va);
      const VReg& y = b.v(vb);
      b.reserve(kKeyV + vd, lat, kAlu, kVector, "vd");
      VReg out = each([&](uint32_t p, uint32_t q, unsigned) -> uint32_t {
        switch (op) {
          case 0x01: return p & q;
          case 0x02: return p | q;
          case 0x03: return p ^ q;
          case 0x04: return p & ~q;
          case 0x05: return p + q;
          default: return p - q;
        }
      }, x, y);
      b.write_v(Port::alu, vd, out, lanes, lat);
      continue;
    }
    if (op >= 0x07 && op <= 0x0C) {
      const VReg& x = b.v(va);
      uint32_t amount = (op <= 0x09 ? b.s(vb) : vb) % width;
      b.reserve(kKeyV + vd, lat, kAlu, kVector, "vd");
      unsigned kind = (op - 0x07) % 3;
      VReg out = each([&](uint32_t p, uint32_t, unsigned) -> uint32_t {
        if (kind == 0) return p << amount;
        if (kind == 1) return p >> amount;
        return static_cast<uint32_t>(sx(p) >> amount);
      }, x, x);
      b.write_v(Port::alu, vd, out, lanes, lat);
      continue;
    }
    if (op == 0x0D || op == 0x0E) {
      VReg x{};
      if (op == 0x0D) {
        x = b.v(va);
      } else {
        uint32_t value = b.s(va);
        for (unsigned j = 0; j < 16; ++j) {
          if (wide) set32(x, j, value);
          else set32(x, j, (value & 0xFFFF) * 0x10001u);
        }
      }
      b.reserve(kKeyV + vd, lat, kAlu, kVector, "vd");
      b.write_v(Port::alu, vd, x, lanes, lat);
      continue;
    }
    if (op == 0x0F) {
      const VReg& x = b.v(va);
      if (vd) b.reserve(kKeyS + vd, lat, kAlu, kScalar, "rd");
      if (!(pred & 1)) continue;
      uint32_t v = wide ? lane32(x, vb % 16) : lane16(x, vb);
      b.write_s(Port::alu, vd, v, lat);
      continue;
    }
    if (op >= 0x10 && op <= 0x14) {
      unsigned pd = bits(a, 15, 3);
      uint32_t v;
      if (op == 0x14) {
        v = b.s(va);
      } else {
        uint32_t x = b.p(bits(a, 10, 3)), y = b.p(bits(a, 5, 3));
        v = op == 0x10 ? (x & y) : op == 0x11 ? (x | y) : op == 0x12 ? (x ^ y) : (x & ~y);
      }
      if (pd) b.reserve(kKeyP + pd, lat, kAlu, kPredicate, "pd");
      b.write_p(pd, v, pred, lat);
      continue;
    }
    if (op == 0x15) {
      uint32_t x = b.p(bits(a, 10, 3));
      if (vd) b.reserve(kKeyS + vd, lat, kAlu, kScalar, "rd");
      if (pred & 1) b.write_s(Port::alu, vd, x, lat);
      continue;
    }
    if (op >= 0x18 && op <= 0x1B) {
      unsigned pd = bits(a, 15, 3);
      const VReg& x = b.v(va);
      const VReg& y = b.v(vb);
      bool single = op == 0x19 || op == 0x1B;
      bool fp = op <= 0x19;
      if (pd) b.reserve(kKeyP + pd, lat, kAlu, kPredicate, "pd");
      uint32_t result = 0, flags = 0;
      unsigned count = single ? 16 : 32;
      uint32_t en = single ? (pred & 0xFFFF) : pred;
      for (unsigned e = 0; e < count; ++e) {
        if (!(en >> e & 1)) continue;
        uint32_t p = single ? lane32(x, e) : lane16(x, e);
        uint32_t q = single ? lane32(y, e) : lane16(y, e);
        bool t;
        if (fp) {
          t = softfp::compare(single ? softfp::kSingle : softfp::kHalf, p, q, sub, flags);
        } else {
          int32_t ip = single ? static_cast<int32_t>(p) : static_cast<int16_t>(p);
          int32_t iq = single ? static_cast<int32_t>(q) : static_cast<int16_t>(q);
          switch (sub) {
            case 0: t = ip == iq; break;
            case 1: t = ip != iq; break;
            case 2: t = ip < iq; break;
            case 3: t = ip <= iq; break;
            default: t = false; break;
          }
        }
        if (t) result |= 1u << e;
      }
      b.write_p(pd, result, en, lat);
      if (fp) b.raise(flags, lat);
      continue;
    }
    if (op >= 0x1C && op <= 0x21) {
      const VReg& x = b.v(va);
      VReg y{};
      if (op <= 0x1F) y = b.v(vb);
      b.reserve(kKeyV + vd, lat, kAlu, kVector, "vd");
      bool fp = op == 0x1C || op == 0x1D;
      const softfp::Format& f = wide ? softfp::kSingle : softfp::kHalf;
      uint32_t flags = 0;
      uint32_t sign = wide ? 0x80000000u : 0x8000u;
      VReg out = each([&](uint32_t p, uint32_t q, unsigned e) -> uint32_t {
        bool on = (pred >> e) & 1;
        uint32_t unused = 0;
        uint32_t& fl = on ? flags : unused;
        switch (op) {
          case 0x1C: return softfp::minimum_number(f, p, q, fl);
          case 0x1D: return softfp::maximum_number(f, p, q, fl);
          case 0x1E: return static_cast<uint32_t>(std::min(sx(p), sx(q)));
          case 0x1F: return static_cast<uint32_t>(std::max(sx(p), sx(q)));
          case 0x20: return p & ~sign;
          default: return p ^ sign;
        }
      }, x, y);
      b.write_v(Port::alu, vd, out, lanes, lat);
      if (fp) b.raise(flags, lat);
      continue;
    }
    if (op == 0x22) {
      const VReg& x = b.v(va);
      b.reserve(kKeyV + vd, lat, kAlu, kVector, "vd");
      VReg out{};
      uint32_t flags = 0;
      uint32_t en = 0;
      switch (sub) {
        case 0:
        case 1:
          for (unsigned j = 0; j < 16; ++j)
            if (pred >> j & 1) set32(out, j, softfp::widen(lane16(x, j + 16 * sub), flags));
          en = wide_lanes(pred);
          break;
        case 2:
          for (unsigned j = 0; j < 16; ++j)
            if (pred >> j & 1) set16(out, j, softfp::narrow(lane32(x, j), rm, flags));
          en = pred & 0xFFFF;
          break;
        case 3:
          for (unsigned i = 0; i < kLanes; ++i)
            if (pred >> i & 1) set16(out, i, static_cast<uint32_t>(softfp::to_int(softfp::kHalf, lane16(x, i), 16, rm, flags)));
          en = pred;
          break;
        case 4:
          for (unsigned i = 0; i < kLanes; ++i)
            if (pred >> i & 1) set16(out, i, softfp::from_int(softfp::kHalf, static_cast<int16_t>(lane16(x, i)), rm, flags));
          en = pred;
          break;
        case 5:
          for (unsigned j = 0; j < 16; ++j)
            if (pred >> j & 1) set32(out, j, static_cast<uint32_t>(softfp::to_int(softfp::kSingle, lane32(x, j), 32, rm, flags)));
          en = wide_lanes(pred);
          break;
        case 6:
          for (unsigned j = 0; j < 16; ++j)
            if (pred >> j & 1) set32(out, j, softfp::from_int(softfp::kSingle, static_cast<int32_t>(lane32(x, j)), rm, flags));
          en = wide_lanes(pred);
          break;
        default:
          break;   // kind 7 is not defined; nothing is written
      }
      b.write_v(Port::alu, vd, out, en, lat);
      b.raise(flags, lat);
      continue;
    }
    if (op >= 0x28 && op <= 0x2F) {
      const VReg& x = b.v(va);
      VReg y{};
      if (op == 0x28 || op >= 0x2C) y = b.v(vb);
      if (op == 0x2B) y = b.v(vd);
      b.reserve(kKeyV + vd, lat, kAlu, kVector, "vd");
      VReg out{};
      for (unsigned i = 0; i < kLanes; ++i) {
        uint32_t v = 0;
        switch (op) {
          case 0x28: v = lane16(x, lane16(y, i) % 32); break;
          case 0x29: v = lane16(x, vb); break;
          case 0x2A: v = lane16(x, (i + vb) % 32); break;
          case 0x2B: v = i + vb < 32 ? lane16(x, i + vb) : lane16(y, i + vb - 32); break;
          case 0x2C: v = (i & 1) ? lane16(y, i / 2) : lane16(x, i / 2); break;
          case 0x2D: v = (i & 1) ? lane16(y, i / 2 + 16) : lane16(x, i / 2 + 16); break;
          case 0x2E: v = i < 16 ? lane16(x, 2 * i) : lane16(y, 2 * (i - 16)); break;
          case 0x2F: v = i < 16 ? lane16(x, 2 * i + 1) : lane16(y, 2 * (i - 16) + 1); break;
        }
        set16(out, i, v);
      }
      b.write_v(Port::alu, vd, out, pred, lat);
      continue;
    }
    if (op >= 0x30 && op <= 0x32) {
      const VReg& x = b.v(va);
      uint32_t ends = b.p(vb & 7);
      b.reserve(kKeyV + vd, lat, kAlu, kVector, "vd");
      unsigned type = sub & 3;
      bool w32 = type == 1 || type == 3;
      bool fp = type >= 2;
      const softfp::Format& f = w32 ? softfp::kSingle : softfp::kHalf;
      unsigned count = w32 ? 16 : 32;
      auto combine = [&](uint32_t lo, uint32_t hi, uint32_t& flags) -> uint32_t {
        if (fp) {
          if (op == 0x30) return softfp::add(f, lo, hi, rm, flags);
          if (op == 0x31) return softfp::minimum_number(f, lo, hi, flags);
          return softfp::maximum_number(f, lo, hi, flags);
        }
        int32_t p = w32 ? static_cast<int32_t>(lo) : static_cast<int16_t>(lo);
        int32_t q = w32 ? static_cast<int32_t>(hi) : static_cast<int16_t>(hi);
        uint32_t mask = w32 ? 0xFFFFFFFFu : 0xFFFFu;
        if (op == 0x30) return (lo + hi) & mask;
        if (op == 0x31) return static_cast<uint32_t>(std::min(p, q)) & mask;
        return static_cast<uint32_t>(std::max(p, q)) & mask;
      };
      // a partial value with the flags of the combinations that formed it
      struct Part {
        bool has = false;
        uint32_t value = 0;
        uint32_t flags = 0;
      };
      auto join = [&](const Part& lo, const Part& hi) {
        if (!lo.has) return hi;
        if (!hi.has) return lo;
        Part r{true, 0, lo.flags | hi.flags};
        r.value = combine(lo.value, hi.value, r.flags);
        return r;
      };
      struct Node {
        bool end = false;
        Part head, tail;
      };
      auto first_end = [&](unsigned from, unsigned size) {
        for (unsigned e = from; e < from + size; ++e)
          if (ends >> e & 1) return e;
        return from;
      };

      // leaves
      std::vector<Node> level(count);
      std::vector<Part> closed(count);
      for (unsigned e = 0; e < count; ++e) {
        Part leaf{(pred >> e & 1) != 0, w32 ? lane32(x, e) : lane16(x, e), 0};
        level[e].end = ends >> e & 1;
        (level[e].end ? level[e].head : level[e].tail) = leaf;
      }

      // tree: the lower tail meets the upper head, a closed segment leaves at its end
      for (unsigned size = 1; level.size() > 1; size *= 2) {
        std::vector<Node> up(level.size() / 2);
        for (unsigned k = 0; k < up.size(); ++k) {
          const Node& lo = level[2 * k];
          const Node& hi = level[2 * k + 1];
          Part sum = join(lo.tail, hi.end ? hi.head : hi.tail);
          Node& n = up[k];
          n.end = lo.end || hi.end;
          n.head = lo.end ? lo.head : hi.end ? sum : Part{};
          n.tail = hi.end ? hi.tail : sum;
          if (lo.end && hi.end) closed[first_end((2 * k + 1) * size, size)] = sum;
        }
        level = up;
      }

      // The carry of the op before is joined late, so an op that continues
      // its open segment must come kLatCarry bundles after it.
      if ((carry_valid_[0] || carry_valid_[1]) && written_[kKeyCarry] && ready_[kKeyCarry] > bundle_) {
        note_error(1, std::string(b.op_) + " continues an open segment at bundle " + std::to_string(bundle_) +
                          ", carry visible from bundle " + std::to_string(ready_[kKeyCarry]));
      }

      // The specification leaves the result undefined when the carry holds
      // values of another element type, so the program is at fault.
      bool mixed = (carry_valid_[0] || carry_valid_[1]) && carry_type_ != type;
      if (mixed) {
        note_error(5, "segmented op of element type " + std::to_string(type) + " on a carry of element type " +
                          std::to_string(carry_type_));
      }

      // carry
      const Node& root = level[0];
      Part first{carry_valid_[0], carry_value_[0], 0};
      Part second{carry_valid_[1], carry_value_[1], 0};
      Part new_first, new_second;
      uint32_t flags = 0;
      if (root.end) {
        closed[first_end(0, count)] = join(join(first, root.head), second);
        new_first = root.tail;
        flags |= root.tail.flags;
      } else {
        new_first = second;
        new_second = join(first, root.tail);
        flags |= new_second.flags;
      }

      VReg out{};
      uint32_t written = 0;
      for (unsigned e = 0; e < count; ++e) {
        if (!((ends >> e) & 1) || !((pred >> e) & 1)) continue;
        written |= 1u << e;
        flags |= closed[e].flags;
        if (w32) set32(out, e, closed[e].value); else set16(out, e, closed[e].value);
      }
      uint64_t carry_ready = bundle_ + kLatCarry;
      b.commits_.push_back([this, new_first, new_second, type, carry_ready] {
        carry_valid_ = {new_first.has, new_second.has};
        carry_value_ = {new_first.value, new_second.value};
        carry_type_ = type;
        written_[kKeyCarry] = true;
        ready_[kKeyCarry] = carry_ready;
      });
      b.write_v(Port::alu, vd, out, w32 ? wide_lanes(written) : written, lat);
      if (mixed && written && !r.writes.empty()) r.writes.back().any_data = true;
      if (fp) b.raise(flags, lat);
      continue;
    }
    if (op == 0x33) {
      b.commits_.push_back([this] { carry_valid_ = {}; });
      continue;
    }
  }

  b.commit();
  if (b.commit_page) {
    // group 0 is never live, so written FP flags always apply
    bool flags = page_[slot_].armed && (page_[slot_].field_written[0] >> 1 & 1);
    apply_page(slot_, true);
    if (flags) {
      Write w;
      w.kind = WriteKind::fpstatus;
      w.value = fp_status_;
      w.visible_at = bundle_ + 1;
      w.op = "commit";
      r.writes.push_back(w);
    }
  }

  // NEXT PC: taken branch, then loop ends, then loop set-up
  uint32_t next = fall;
  if (b.taken) {
    next = b.target;
  } else {
    bool looped = false;
    std::vector<unsigned> matching;
    for (unsigned k = 0; k < kNumLoops; ++k) {
      LoopLevel& l = loops_[k];
      if (!l.active || l.last != pc_) continue;
      if (l.count > 1) {
        --l.count;
        next = l.start;
        looped = true;
        break;
      }
      matching.push_back(k);
    }
    if (!looped) {
      for (unsigned k = 0; k < kNumLoops; ++k)
        if (loops_[k].active && loops_[k].last == pc_) loops_[k].active = false;
    } else {
      for (unsigned k : matching) loops_[k].active = false;
    }
  }
  if (b.loop_setup) {
    LoopLevel& l = loops_[b.loop_level % kNumLoops];
    if (b.loop_count == 0) {
      l.active = false;
      Decoded last = decode(b.loop_last);
      next = (b.loop_last + last.nwords) % kBankWords;
    } else {
      l.active = true;
      l.start = fall;
      l.last = b.loop_last;
      l.count = b.loop_count;
    }
  }

  for (const Write& w : r.writes) {
    uint32_t lanes = static_cast<uint32_t>(w.enables);
    if (w.kind == WriteKind::sreg && w.index) {
      sreg_defined_ |= 1u << (w.index % kNumSregs);
    } else if (w.kind == WriteKind::vreg) {
      uint32_t& defined = vreg_defined_[w.index % kNumVregs];
      defined = w.any_data ? defined & ~lanes : defined | lanes;
    } else if (w.kind == WriteKind::preg) {
      preg_defined_[w.index % kNumPregs] |= lanes;
    }
  }

  r.next_pc = next;
  r.status = b.done ? StepResult::Status::done : StepResult::Status::issued;
  pc_ = next;
  ++bundle_;
  if (b.done) {
    stopped_ = true;
    fp_status_land(UINT64_MAX);
    jacc_status_land(UINT64_MAX);
    if (next_queued_ && !base_core_) {
      next_queued_ = false;
      begin_kernel(next_slot_, false);
      r.next_started = true;
    }
  }
  return r;
}

// ---------------------------------------------------------------------------
// DMA
// ---------------------------------------------------------------------------
// dma.go is checked at issue, but whether the design finds its channel
// stopped, its queue full or the window taken can depend on timing. Such a
// result is taken from the design (resolve_dma), and an accepted descriptor
// is performed in one piece at the next dma.wait on its channel, which the
// program must use before touching the window.
void Model::resolve_dma(uint64_t bundle, uint32_t code) {
  for (auto& jobs : dma_jobs_) {
    for (DmaJob& j : jobs)
      if (j.bundle == bundle && !j.resolved) {
        j.resolved = true;
        j.accepted = code == 0;
        if (j.sreg) sreg_[j.sreg] = code;
      }

    // refused pushes hold nothing
    jobs.erase(std::remove_if(jobs.begin(), jobs.end(), [](const DmaJob& j) { return j.resolved && !j.accepted; }),
               jobs.end());
  }
}

bool Model::dma_unresolved() const {
  for (const auto& jobs : dma_jobs_)
    for (const DmaJob& j : jobs)
      if (!j.resolved) return true;
  return false;
}

bool Model::next_needs_dma_result() const {
  if (stopped_) return false;
  for (const auto& jobs : dma_jobs_)
    for (const DmaJob& j : jobs) {
      if (j.resolved) continue;
      if (bundle_ >= j.bundle + kLatDmaGo) return true;
      Decoded d = decode(pc_);
      for (const Syllable& s : d.syllables)
        if ((s.slot == kS0 || s.slot == kS1) && (s.op == 0x38 || s.op == 0x39)) return true;
    }
  return false;
}

// Result codes a push can get. The rules are taken in the order of the
// specification. One that depends on when earlier descriptors finish adds
// its code and the check goes on, and the first rule certainly broken ends
// it, so a push that breaks only rules known at issue has exactly one code.
uint8_t Model::push_codes(unsigned channel, const DmaDescriptor& d) const {
  const auto& own = dma_jobs_[channel];
  uint8_t codes = 0;

  // STOPPED CHANNEL
  // A held descriptor that meets an error response may stop the channel
  // before this push arrives.
  if (dma_stopped_[channel]) return 1u << 4;
  for (const DmaJob& j : own)
    if (descriptor_fails(j.desc)) codes |= 1u << 4;

  // FIELDS AND WINDOW END
  bool aligned = d.axi_addr % 16 == 0 && d.vm_addr % 16 == 0 && d.row_len % 16 == 0 && d.axi_pitch % 16 == 0 &&
                 d.vm_pitch % 16 == 0;
  bool in_range = d.vm_addr < kVmBytes && d.row_len >= 16 && d.row_len <= 65520 && d.rows >= 1 && d.rows <= 65535 &&
                  d.axi_pitch <= 65520 && d.vm_pitch <= 65520;
  uint64_t end = in_range ? uint64_t(d.vm_addr) + uint64_t(d.rows - 1) * d.vm_pitch + d.row_len : 0;
  if (!aligned || !in_range || end > kVmBytes) return codes | 1u << 3;

  // QUEUE FULL
  // A held descriptor may have finished before the push arrives.
  if (own.size() >= 2) codes |= 1u << 1;

  // WINDOW TAKEN
  // Context areas are certain, the windows of other channels depend on
  // when their descriptors finish.
  uint64_t lo = d.vm_addr, hi = end;
  if (hi > kContextBase) return codes | 1u << 2;
  for (unsigned c = 0; c < kDmaChannels; ++c) {
    if (c == channel) continue;
    for (const DmaJob& j : dma_jobs_[c]) {
      uint64_t jl = j.desc.vm_addr;
      uint64_t jh = jl + uint64_t(j.desc.rows - 1) * j.desc.vm_pitch + j.desc.row_len;
      if (lo < jh && jl < hi) codes |= 1u << 2;
    }
  }
  return codes | 1u;
}

// An error response stops the channel. Bytes of the failing descriptor
// that lie in bursts before the failing one are moved. The failing burst
// starts no lower than the row start, the 4 KiB page of the error and 15
// beats before it, and every byte from there on may or may not have been
// written, so those bytes become undefined. Descriptors queued behind finish
// without moving data.
bool Model::descriptor_fails(const DmaDescriptor& d) const {
  if (!axi_.error) return false;
  for (uint32_t row = 0; row < d.rows; ++row)
    for (uint32_t k = 0; k < d.row_len; ++k)
      if (axi_.error(d.axi_addr + row * d.axi_pitch + k)) return true;
  return false;
}

void Model::move_dma(const DmaDescriptor& d) {
  for (uint32_t row = 0; row < d.rows; ++row) {
    uint32_t axi = d.axi_addr + row * d.axi_pitch;
    uint32_t vm = d.vm_addr + row * d.vm_pitch;
    for (uint32_t k = 0; k < d.row_len; ++k) {
      uint32_t a = (vm + k) % kVmBytes;
      if (d.flags & 1) {
        if (axi_.write) axi_.write(axi + k, vmem_[a]);
      } else if (axi_.read) {
        vmem_[a] = axi_.read(axi + k);
        vm_undefined_[a] = false;
      }
    }
  }
}

void Model::run_dma(unsigned channel) {
  for (const DmaJob& j : dma_jobs_[channel]) {
    if (!j.accepted || dma_stopped_[channel]) continue;
    const DmaDescriptor& d = j.desc;
    if (!descriptor_fails(d)) {
      move_dma(d);
      continue;
    }
    dma_stopped_[channel] = true;
    bool open = false;
    for (uint32_t row = 0; row < d.rows; ++row) {
      uint32_t axi = d.axi_addr + row * d.axi_pitch;
      uint32_t vm = d.vm_addr + row * d.vm_pitch;
      uint32_t first_open = d.row_len;
      if (open) {
        first_open = 0;
      } else {
        for (uint32_t k = 0; k < d.row_len && first_open == d.row_len; ++k) {
          if (!axi_.error(axi + k)) continue;
          uint32_t beat = (axi + k) & ~15u;
          uint32_t lowest = std::max({axi, beat & ~0xFFFu, beat >= 240 ? beat - 240 : 0u});
          first_open = lowest - axi;
        }
        open = first_open < d.row_len;
      }
      for (uint32_t k = 0; k < d.row_len; ++k) {
        uint32_t a = (vm + k) % kVmBytes;
        if (k < first_open) {
          if (d.flags & 1) {
            if (axi_.write) axi_.write(axi + k, vmem_[a]);
          } else if (axi_.read) {
            vmem_[a] = axi_.read(axi + k);
            vm_undefined_[a] = false;
          }
        } else if (d.flags & 1) {
          if (axi_.undefined) axi_.undefined(axi + k);
        } else {
          vm_undefined_[a] = true;
        }
      }
    }
  }
  dma_jobs_[channel].clear();
}

void Model::complete_dma() {
  for (unsigned c = 0; c < kDmaChannels; ++c) run_dma(c);
}

uint32_t Model::fp_status_landed(uint64_t bundle) const {
  // replacing writes land in program order, so the last one before the
  // bundle is the base and later sticky ORs add to it
  const FlagEvent* base = nullptr;
  for (const FlagEvent& e : flag_events_)
    if (e.replace && e.lands <= bundle && (!base || e.lands >= base->lands)) base = &e;
  uint32_t value = base ? base->value : 0;
  for (const FlagEvent& e : flag_events_)
    if (!e.replace && e.lands <= bundle && or_after(e, base)) value |= e.value;
  return value;
}

uint32_t Model::fp_status_upper(uint64_t bundle) const {
  const FlagEvent* base = nullptr;
  for (const FlagEvent& e : flag_events_)
    if (e.replace && e.lands <= bundle && (!base || e.lands >= base->lands)) base = &e;
  uint32_t value = base ? base->value : 0;
  uint64_t next_base = UINT64_MAX;
  for (const FlagEvent& e : flag_events_)
    if (e.replace && e.lands > bundle) next_base = std::min(next_base, e.lands);
  for (const FlagEvent& e : flag_events_)
    if (!e.replace && or_after(e, base) && e.lands < next_base) value |= e.value;
  return value;
}

uint32_t Model::fp_flags_landing(uint64_t bundle) const {
  uint32_t value = 0;
  for (const FlagEvent& e : flag_events_)
    if (!e.replace && e.lands == bundle) value |= e.value;
  return value;
}

// An OR landing at the same bundle as a cfg write comes after it, because
// the write acts in its issue bundle and the OR at the write point. Only a
// kernel's start or resume goes after the ORs landing with it.
bool Model::or_after(const FlagEvent& event, const FlagEvent* base) {
  if (!base) return true;
  return event.lands > base->lands || (event.lands == base->lands && !base->start);
}

std::string format_vreg(const VReg& value) {
  std::string text;
  char part[8];
  for (int i = kLanes - 1; i >= 0; --i) {
    std::snprintf(part, sizeof part, "%04x", lane16(value, static_cast<unsigned>(i)));
    text += part;
    if (i) text += '_';
  }
  return text;
}

}  // namespace pds
