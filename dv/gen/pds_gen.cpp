#include <stdexcept>
#include "pds_gen.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <tuple>

#include "../asm/pds_asm.h"

namespace pds::gen {

using namespace pds::assembler;

namespace {

// KEYS AS IN THE MODEL
constexpr unsigned kKeyS = 0, kKeyV = 32, kKeyP = 64, kKeyAcc = 72, kKeyCarry = 74, kKeyFlags = 75;
constexpr unsigned kKeys = 76;
enum PortClass : int { kNoPort = -1, kVector = 0, kScalar = 1, kPredicate = 2 };
enum Memory : unsigned { kNone, kFixedLoad, kFixedStore, kSchedLoad, kSchedStore };

// Reserved registers: r1 data base, r2 stride, r3 to r5 loop and branch
// operands, r30 and r31 DMA results; v30 holds gather indices.
constexpr unsigned kBaseReg = 1, kStrideReg = 2;
constexpr uint32_t kBaseAddress = kDataBase + 0x8000;
constexpr uint32_t kIndexTable = kDataBase + 0xF000;
constexpr unsigned kCarryLatency = 3;    // segmented op to the next one on its open segment
constexpr unsigned kLoadLatency = 5;     // fixed-path scalar and vector loads

struct Dest {
  unsigned key;
  unsigned latency;
  int port;
  bool interlocked;
};

struct Candidate {
  Syl syl;
  unsigned slot = 0;
  std::vector<unsigned> reads;
  std::vector<Dest> dests;
  unsigned vreads = 0;
  Memory memory = kNone;
  unsigned fp_latency = 0;
  int seg_type = -1;               // element type of a segmented op
  bool clears_carry = false;
};

class Tracker {
 public:
  uint64_t n = 0;
  std::array<uint64_t, kKeys> ready{};
  std::array<uint64_t, kKeys> landing{};
  std::array<uint64_t, kKeys> interlocked_at{};   // bundle + 1 of the last gather into the key
  std::vector<uint64_t> ports[5][3];
  bool sched_load = false;         // gather or strided load not yet synced
  bool sched_store = false;        // scatter or strided store not yet synced
  int carry_type = -1;             // -1: empty or unknown after a clear

  bool readable(unsigned key) const { return ready[key] <= n; }

  bool meets_interlock(const Candidate& c) const {
    auto recent = [&](unsigned key) { return interlocked_at[key] && n + 1 - interlocked_at[key] <= 3; };
    for (unsigned key : c.reads)
      if (recent(key)) return true;
    for (const Dest& d : c.dests)
      if (recent(d.key)) return true;
    return false;
  }

  bool writable(const Dest& d, unsigned slot) const {
    uint64_t lands = n + (d.interlocked ? 1 : d.latency);
    if (landing[d.key] >= lands) return false;
    if (d.port >= 0 && !d.interlocked) {
      const auto& list = ports[slot][d.port];
      if (std::find(list.begin(), list.end(), lands) != list.end()) return false;
    }
    return true;
  }

  void commit(const Candidate& c) {
    for (const Dest& d : c.dests) {
      uint64_t lands = n + (d.interlocked ? 1 : d.latency);
      landing[d.key] = lands;
      ready[d.key] = lands;
      if (d.interlocked) interlocked_at[d.key] = n + 1;
      if (d.port >= 0 && !d.interlocked) ports[c.slot][d.port].push_back(lands);
    }
    if (c.fp_latency) {
      ready[kKeyFlags] = std::max(ready[kKeyFlags], n + c.fp_latency);
      landing[kKeyFlags] = std::max(landing[kKeyFlags], n + c.fp_latency);
    }
    if (c.memory == kSchedLoad) sched_load = true;
    if (c.memory == kSchedStore) sched_store = true;
    if (c.seg_type >= 0) carry_type = c.seg_type;
    if (c.clears_carry) carry_type = -1;
  }

  void advance() {
    ++n;
    for (auto& slot : ports)
      for (auto& list : slot)
        list.erase(std::remove_if(list.begin(), list.end(), [&](uint64_t b) { return b < n; }), list.end());
  }

  // Every write visible at the current bundle and no port reserved beyond.
  bool quiet() const {
    for (unsigned k = 0; k < kKeys; ++k)
      if (ready[k] > n || landing[k] > n) return false;
    for (const auto& slot : ports)
      for (const auto& list : slot)
        for (uint64_t b : list)
          if (b > n) return false;
    return true;
  }
};

// FP OPERANDS
uint16_t special16(std::mt19937_64& rng) {
  static const uint16_t values[] = {0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0x7D01, 0xFD55, 0x0001, 0x83FF,
                                    0x03FF, 0x0400, 0x7BFF, 0xFBFF, 0x7BFE, 0x3C00, 0xBC00, 0x3800, 0x7800};
  if (rng() % 3 == 0) return values[rng() % (sizeof values / sizeof values[0])];
  uint16_t e = static_cast<uint16_t>(8 + rng() % 14);
  return static_cast<uint16_t>((rng() & 0x8000) | e << 10 | (rng() & 0x3FF));
}

uint32_t special32(std::mt19937_64& rng) {
  static const uint32_t values[] = {0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
                                    0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFE, 0x3F800000,
                                    0x4F000000, 0xCF000001, 0x46FFFE00, 0x477FE000};
  if (rng() % 3 == 0) return values[rng() % (sizeof values / sizeof values[0])];
  uint32_t e = static_cast<uint32_t>(110 + rng() % 40);
  return static_cast<uint32_t>((rng() & 0x80000000u) | e << 23 | (rng() & 0x7FFFFF));
}

class Generator {
 public:
  Generator(uint64_t seed, const Options& options)
      : rng_(seed), guard_rng_(seed * 0x9E3779B97F4A7C15ull + 1), options_(options) {
    image_.seed = seed;
  }

  Image run();

 private:
  unsigned pick(unsigned n) { return static_cast<unsigned>(rng_() % n); }
  bool chance(unsigned percent) { return pick(100) < percent; }

  unsigned scratch() { return 6 + pick(24); }                  // r6 to r29
  unsigned any_sreg() { return pick(32); }
  unsigned vdest() { unsigned v = pick(31); return v == 30 ? 31 : v; }
  unsigned vsrc() { return pick(32); }
  unsigned pdest() { return 1 + pick(7); }
  unsigned psrc() { return pick(8); }

  // CANDIDATES BY SLOT
  Candidate scalar_op(unsigned slot);
  Candidate ls_op();
  Candidate fma_op();
  Candidate alu_op();
  void guard(Candidate& c);
  void vpred(Candidate& c);
  Syl control_guard(Syl syl, unsigned percent);
  void sync_pred(Candidate& c);

  bool fits(const Candidate& c, const std::vector<Candidate>& chosen) const;
  void emit(std::vector<Candidate>& chosen);
  void random_bundle();
  void scalar_bundle(bool allow_s1 = true);
  void drain();
  void control(const Syl& s0_syl, int rd = -1, unsigned latency = 1, std::vector<unsigned> reads = {});

  // STRUCTURE
  void prologue();
  void block(unsigned bundles, unsigned depth);
  void loop_block(unsigned depth);
  void branch_block(unsigned depth);
  void dma_block();
  void config_block();

  // CSR WALKS AND JACC
  enum class Walk { none, running, ended, stopped };
  void csr_arrays();
  void csr_block();
  void emit_together(const std::function<std::vector<Candidate>()>& make);
  void sync_bundle();
  void walk_descriptor(uint32_t first, uint32_t end, uint32_t mode);
  void pops_before_walk();
  void spmv_walk();
  void spmv_pops(uint32_t chunks, bool to_end);
  void jacc_walk();
  void jacc_blocks(uint32_t blocks, uint32_t parts);
  void jacc_readout(uint32_t parts, bool pop_between);
  void jacc_rows();
  Candidate csr_pop_op(bool never = false);
  Candidate jacc_rd_op(unsigned part);
  Walk walk_ = Walk::none;
  uint32_t walk_mode_ = 0;

  // ILLEGAL BUNDLES AND STOPPED CHANNELS
  Syl filler(unsigned slot);
  void illegal_bundle(unsigned cause);
  void illegal_tail();
  void stopped_channel_block();

  // DMA
  struct Descriptor {
    uint32_t fields[7];            // AXI, VM, row length, rows, AXI pitch, VM pitch, flags
  };
  Descriptor window_descriptor();
  void refuse(Descriptor& d);
  void stage(const Descriptor& d);
  void push(unsigned channel, unsigned result, bool guarded = false);
  void wait(unsigned channel);
  void load_window(uint32_t vm);

  // LOOP BODIES
  struct Body {
    std::vector<uint32_t> pcs;
    bool has_inner = false;
  };
  void open_body();
  void close_body();
  std::vector<Body> bodies_;

  std::mt19937_64 rng_;
  // Guards and predicates on control ops, vsync and vsegclr draw from a stream of
  // their own, so that the ops of a seed stay those of the generator before them.
  std::mt19937_64 guard_rng_;
  bool guard_chance(unsigned percent) { return guard_rng_() % 100 < percent; }
  Options options_;
  Image image_;
  Program program_;
  Tracker t_;
  unsigned emitted_ = 0;
  unsigned active_levels_ = 0;     // loop levels of the enclosing bodies
  unsigned conditional_ = 0;       // enclosing loop bodies and blocks a branch may skip
  uint32_t circular_length_[4] = {1, 1, 1, 1};   // B of the circular streams, for pointer writes
  std::vector<std::unique_ptr<Label>> labels_;
  Label& label() {
    labels_.push_back(std::make_unique<Label>());
    return *labels_.back();
  }
};

void Generator::guard(Candidate& c) {
  if (!chance(30)) return;
  unsigned p = psrc();
  if (chance(50)) c.syl.when(P{static_cast<uint8_t>(p)});
  else c.syl.unless(P{static_cast<uint8_t>(p)});
  c.reads.push_back(kKeyP + p);
}

void Generator::vpred(Candidate& c) {
  if (!chance(40)) return;
  unsigned p = psrc();
  c.syl.pred(P{static_cast<uint8_t>(p)});
  c.reads.push_back(kKeyP + p);
}

// A guard on a control op. A third of the guards is never true (not p0), so that
// every guarded op is also seen with a false guard. The caller has drained.
Syl Generator::control_guard(Syl syl, unsigned percent) {
  if (!guard_chance(percent)) return syl;
  unsigned form = guard_rng_() % 3;
  P p{static_cast<uint8_t>(guard_rng_() % 8)};
  if (form == 0) syl.unless(p0);
  else if (form == 1) syl.when(p);
  else syl.unless(p);
  return syl;
}

// A predicate on vsync or vsegclr, which write no lanes, when its register is readable
void Generator::sync_pred(Candidate& c) {
  if (!guard_chance(40)) return;
  unsigned p = guard_rng_() % 8;
  if (!t_.readable(kKeyP + p)) return;
  c.syl.pred(P{static_cast<uint8_t>(p)});
  c.reads.push_back(kKeyP + p);
}

Candidate Generator::scalar_op(unsigned slot) {
  Candidate c;
  c.slot = slot;
  R rd{static_cast<uint8_t>(scratch())};
  R a{static_cast<uint8_t>(any_sreg())}, b{static_cast<uint8_t>(any_sreg())};
  unsigned latency = 1;
  int imm = static_cast<int>(pick(128)) - 64;
  if (chance(10)) imm = static_cast<int>(rng_());
  switch (pick(30)) {
    case 0: c.syl = add(rd, a, b); break;
    case 1: c.syl = sub(rd, a, b); break;
    case 2: c.syl = and_(rd, a, b); break;
    case 3: c.syl = or_(rd, a, b); break;
    case 4: c.syl = xor_(rd, a, b); break;
    case 5: c.syl = sll(rd, a, b); break;
    case 6: c.syl = srl(rd, a, b); break;
    case 7: c.syl = sra(rd, a, b); break;
    case 8: c.syl = slt(rd, a, b); break;
    case 9: c.syl = sltu(rd, a, b); break;
    case 10: c.syl = seq(rd, a, b); break;
    case 11: c.syl = sne(rd, a, b); break;
    case 12: {
      unsigned p = pick(4);
      c.syl = sel(rd, a, b, P{static_cast<uint8_t>(p)});
      c.reads.push_back(kKeyP + p);
      break;
    }
    case 13: c.syl = min(rd, a, b); break;
    case 14: c.syl = max(rd, a, b); break;
    case 15: c.syl = addi(rd, a, imm); b = a; break;
    case 16: c.syl = andi(rd, a, imm); b = a; break;
    case 17: c.syl = ori(rd, a, imm); b = a; break;
    case 18: c.syl = xori(rd, a, imm); b = a; break;
    case 19: c.syl = slli(rd, a, imm & 31); b = a; break;
    case 20: c.syl = srli(rd, a, imm & 31); b = a; break;
    case 21: c.syl = srai(rd, a, imm & 31); b = a; break;
    case 22: c.syl = slti(rd, a, imm); b = a; break;
    case 23: c.syl = sltiu(rd, a, imm); b = a; break;
    case 24: c.syl = lui(rd, static_cast<uint32_t>(rng_())); a = b = r0; break;
    case 25: c.syl = mul(rd, a, b); latency = 3; break;
    case 26: c.syl = mulh(rd, a, b); latency = 3; break;
    case 27: c.syl = mulhu(rd, a, b); latency = 3; break;
    case 28: c.syl = mulhsu(rd, a, b); latency = 3; break;
    default: c.syl = nop(); return c;
  }
  if (a.n) c.reads.push_back(kKeyS + a.n);
  if (b.n) c.reads.push_back(kKeyS + b.n);
  c.dests.push_back({kKeyS + rd.n, latency, kScalar, false});
  guard(c);
  return c;
}

Candidate Generator::ls_op() {
  Candidate c;
  c.slot = LS;
  V vd{static_cast<uint8_t>(vdest())};
  V data{static_cast<uint8_t>(vsrc())};
  R base{kBaseReg};
  c.reads.push_back(kKeyS + kBaseReg);
  int imm = static_cast<int>(pick(256)) - 128;
  int far = static_cast<int>(pick(0xE000)) - 0x7000;
  switch (pick(16)) {
    case 0: c.syl = chance(30) ? vld_ext(vd, base, far) : vld(vd, base, imm);
      c.dests.push_back({kKeyV + vd.n, kLoadLatency, kVector, false}); c.memory = kFixedLoad; break;
    case 1: c.syl = chance(30) ? vst_ext(data, base, far) : vst(data, base, imm);
      c.reads.push_back(kKeyV + data.n); c.vreads = 1; c.memory = kFixedStore; break;
    case 2: c.syl = vld_s(vd, pick(4)); c.dests.push_back({kKeyV + vd.n, kLoadLatency, kVector, false}); c.memory = kFixedLoad; break;
    case 3: c.syl = vst_s(data, pick(4)); c.reads.push_back(kKeyV + data.n); c.vreads = 1; c.memory = kFixedStore; break;
    case 4: c.syl = vlds(vd, base, R{kStrideReg}); c.reads.push_back(kKeyS + kStrideReg);
      c.dests.push_back({kKeyV + vd.n, 0, kVector, true}); c.memory = kSchedLoad; break;
    case 5: c.syl = vsts(data, base, R{kStrideReg}); c.reads.push_back(kKeyS + kStrideReg);
      c.reads.push_back(kKeyV + data.n); c.vreads = 1; c.memory = kSchedStore; break;
    case 6: c.syl = vgather(vd, base, v30); c.reads.push_back(kKeyV + 30); c.vreads = 1;
      c.dests.push_back({kKeyV + vd.n, 0, kVector, true}); c.memory = kSchedLoad; break;
    case 7: c.syl = vscatter(data, base, v30); c.reads.push_back(kKeyV + 30); c.reads.push_back(kKeyV + data.n);
      c.vreads = 2; c.memory = kSchedStore; break;
    case 8: c.syl = vldc(vd, chance(50) ? 1 : 3); c.dests.push_back({kKeyV + vd.n, 0, kVector, true}); c.memory = kSchedLoad; break;
    case 9: c.syl = vld_s(vd, 1); c.dests.push_back({kKeyV + vd.n, kLoadLatency, kVector, false}); c.memory = kFixedLoad; break;
    case 10: case 11: {
      R rd{static_cast<uint8_t>(scratch())};
      int off = static_cast<int>(pick(256)) - 128;
      switch (pick(5)) {
        case 0: c.syl = lb(rd, base, off); break;
        case 1: c.syl = lbu(rd, base, off); break;
        case 2: c.syl = lh(rd, base, off); break;
        case 3: c.syl = lhu(rd, base, off); break;
        default: c.syl = lw(rd, base, off); break;
      }
      c.dests.push_back({kKeyS + rd.n, kLoadLatency, kScalar, false});
      c.memory = kFixedLoad;
      break;
    }
    case 12: case 13: {
      R rt{static_cast<uint8_t>(any_sreg())};
      int off = static_cast<int>(pick(256)) - 128;
      switch (pick(3)) {
        case 0: c.syl = sb(rt, base, off); break;
        case 1: c.syl = sh(rt, base, off); break;
        default: c.syl = sw(rt, base, off); break;
      }
      if (rt.n) c.reads.push_back(kKeyS + rt.n);
      c.memory = kFixedStore;
      break;
    }
    default: c.syl = vld(vd, base, imm); c.dests.push_back({kKeyV + vd.n, kLoadLatency, kVector, false}); c.memory = kFixedLoad; break;
  }
  vpred(c);
  return c;
}

Candidate Generator::fma_op() {
  Candidate c;
  c.slot = FMA;
  V vd{static_cast<uint8_t>(vdest())}, va{static_cast<uint8_t>(vsrc())}, vb{static_cast<uint8_t>(vsrc())};
  unsigned acc = pick(2);
  unsigned choice = pick(24);
  auto vread = [&](V v) { c.reads.push_back(kKeyV + v.n); ++c.vreads; };
  auto vwrite = [&] { c.dests.push_back({kKeyV + vd.n, 6, kVector, false}); };
  if (choice < 14) {
    static const uint8_t ops[14] = {0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07, 0x09, 0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F};
    uint8_t op = ops[choice];
    c.syl = raw(FMA, op, 0);
    c.syl.args = (uint32_t(vd.n) << 13) | (uint32_t(va.n) << 8) | (uint32_t(vb.n) << 3);
    vread(va);
    vread(vb);
    if ((op & 7) <= 4 && (op & 7) >= 1) vread(vd);
    vwrite();
    c.fp_latency = 6;
  } else if (choice == 14) {
    c.syl = fwiden(vd, va, pick(2));
    vread(va);
    vwrite();
    c.fp_latency = 6;
  } else if (choice <= 19) {
    R coef{static_cast<uint8_t>(any_sreg())};
    switch (choice) {
      case 15: c.syl = imul(acc, va, vb); vread(va); vread(vb); break;
      case 16: c.syl = imac(acc, va, vb); vread(va); vread(vb); break;
      case 17: c.syl = imsu(acc, va, vb); vread(va); vread(vb); break;
      case 18:
        c.syl = fir(acc, va, vb, coef);
        vread(va);
        vread(vb);
        if (coef.n) c.reads.push_back(kKeyS + coef.n);
        break;
      default:
        c.syl = firseed(acc, va, coef);
        vread(va);
        if (coef.n) c.reads.push_back(kKeyS + coef.n);
        break;
    }
    c.dests.push_back({kKeyAcc + acc, 6, kNoPort, false});
  } else if (choice <= 21) {
    c.syl = accrd16(vd, acc, pick(32));
    c.reads.push_back(kKeyAcc + acc);
    vwrite();
  } else if (choice == 22) {
    c.syl = accrd32(vd, acc, pick(2), pick(32));
    c.reads.push_back(kKeyAcc + acc);
    vwrite();
  } else {
    c.syl = accclr(acc);
    c.dests.push_back({kKeyAcc + acc, 6, kNoPort, false});
  }
  vpred(c);
  return c;
}

Candidate Generator::alu_op() {
  Candidate c;
  c.slot = ALU;
  V vd{static_cast<uint8_t>(vdest())}, va{static_cast<uint8_t>(vsrc())}, vb{static_cast<uint8_t>(vsrc())};
  P pd{static_cast<uint8_t>(pdest())}, pa{static_cast<uint8_t>(psrc())}, pb{static_cast<uint8_t>(psrc())};
  R rs{static_cast<uint8_t>(any_sreg())}, rd{static_cast<uint8_t>(scratch())};
  bool wide = chance(50);
  auto vread = [&](V v) { c.reads.push_back(kKeyV + v.n); ++c.vreads; };
  auto sread = [&](R r) { if (r.n) c.reads.push_back(kKeyS + r.n); };
  auto pread = [&](P p) { c.reads.push_back(kKeyP + p.n); };
  auto vwrite = [&](unsigned lat) { c.dests.push_back({kKeyV + vd.n, lat, kVector, false}); };
  auto pwrite = [&](unsigned lat) { c.dests.push_back({kKeyP + pd.n, lat, kPredicate, false}); };
  auto swrite = [&](unsigned lat) { c.dests.push_back({kKeyS + rd.n, lat, kScalar, false}); };
  V rdv{rd.n};
  switch (pick(44)) {
    case 0: c.syl = vand(vd, va, vb, wide); vread(va); vread(vb); vwrite(2); break;
    case 1: c.syl = vor(vd, va, vb, wide); vread(va); vread(vb); vwrite(2); break;
    case 2: c.syl = vxor(vd, va, vb, wide); vread(va); vread(vb); vwrite(2); break;
    case 3: c.syl = vandn(vd, va, vb, wide); vread(va); vread(vb); vwrite(2); break;
    case 4: c.syl = vadd(vd, va, vb, wide); vread(va); vread(vb); vwrite(2); break;
    case 5: c.syl = vsub(vd, va, vb, wide); vread(va); vread(vb); vwrite(2); break;
    case 6: c.syl = vsll(vd, va, rs, wide); vread(va); sread(rs); vwrite(2); break;
    case 7: c.syl = vsrl(vd, va, rs, wide); vread(va); sread(rs); vwrite(2); break;
    case 8: c.syl = vsra(vd, va, rs, wide); vread(va); sread(rs); vwrite(2); break;
    case 9: c.syl = vslli(vd, va, pick(32), wide); vread(va); vwrite(2); break;
    case 10: c.syl = vsrli(vd, va, pick(32), wide); vread(va); vwrite(2); break;
    case 11: c.syl = vsrai(vd, va, pick(32), wide); vread(va); vwrite(2); break;
    case 12: c.syl = vmov(vd, va, wide); vread(va); vwrite(2); break;
    case 13: c.syl = vbcast(vd, rs, wide); sread(rs); vwrite(2); break;
    case 14: c.syl = vext(rd, va, pick(32), wide); vread(va); swrite(3); break;
    case 15: c.syl = pand(pd, pa, pb); pread(pa); pread(pb); pwrite(2); break;
    case 16: c.syl = por(pd, pa, pb); pread(pa); pread(pb); pwrite(2); break;
    case 17: c.syl = pxor(pd, pa, pb); pread(pa); pread(pb); pwrite(2); break;
    case 18: c.syl = pandn(pd, pa, pb); pread(pa); pread(pb); pwrite(2); break;
    case 19: c.syl = pfroms(pd, rs); sread(rs); pwrite(2); break;
    case 20: c.syl = ptos(rd, pa); pread(pa); swrite(2); break;
    case 21: c.syl = vfcmp_h(pd, va, vb, pick(5)); vread(va); vread(vb); pwrite(3); c.fp_latency = 3; break;
    case 22: c.syl = vfcmp_s(pd, va, vb, pick(5)); vread(va); vread(vb); pwrite(3); c.fp_latency = 3; break;
    case 23: c.syl = vicmp_h(pd, va, vb, pick(4)); vread(va); vread(vb); pwrite(3); break;
    case 24: c.syl = vicmp_s(pd, va, vb, pick(4)); vread(va); vread(vb); pwrite(3); break;
    case 25: c.syl = vfmin(vd, va, vb, wide); vread(va); vread(vb); vwrite(3); c.fp_latency = 3; break;
    case 26: c.syl = vfmax(vd, va, vb, wide); vread(va); vread(vb); vwrite(3); c.fp_latency = 3; break;
    case 27: c.syl = vimin(vd, va, vb, wide); vread(va); vread(vb); vwrite(3); break;
    case 28: c.syl = vimax(vd, va, vb, wide); vread(va); vread(vb); vwrite(3); break;
    case 29: c.syl = vfabs(vd, va, wide); vread(va); vwrite(3); break;
    case 30: c.syl = vfneg(vd, va, wide); vread(va); vwrite(3); break;
    case 31: c.syl = vcvt(vd, va, pick(7)); vread(va); vwrite(4); c.fp_latency = 4; break;
    case 32: c.syl = vperm(vd, va, vb); vread(va); vread(vb); vwrite(3); break;
    case 33: c.syl = vblane(vd, va, pick(32)); vread(va); vwrite(3); break;
    case 34: c.syl = vrot(vd, va, pick(32)); vread(va); vwrite(3); break;
    case 35: c.syl = vslide(vd, va, pick(32)); vread(va); vread(vd); vwrite(3); break;
    case 36: c.syl = vziplo(vd, va, vb); vread(va); vread(vb); vwrite(3); break;
    case 37: c.syl = vziphi(vd, va, vb); vread(va); vread(vb); vwrite(3); break;
    case 38: c.syl = vunzipe(vd, va, vb); vread(va); vread(vb); vwrite(3); break;
    case 39: c.syl = vunzipo(vd, va, vb); vread(va); vread(vb); vwrite(3); break;
    case 40: case 41: case 42: {
      // one element type while the carry may hold a value
      int type = t_.carry_type >= 0 ? t_.carry_type : static_cast<int>(pick(4));
      unsigned lat = 16;
      P ends{static_cast<uint8_t>(psrc())};
      Syl (*fn)(V, V, P, unsigned) = pick(3) == 0 ? vsegsum : pick(2) ? vsegmin : vsegmax;
      c.syl = fn(vd, va, ends, static_cast<unsigned>(type));
      vread(va);
      pread(ends);
      c.reads.push_back(kKeyCarry);
      vwrite(lat);
      c.dests.push_back({kKeyCarry, options_.carry_chain ? kCarryLatency : lat, kNoPort, false});
      if (type >= 2) c.fp_latency = lat;
      c.seg_type = type;
      break;
    }
    default:
      // A clear that may be skipped or repeated leaves the element type in
      // force, because another path reaches the next segmented op without it.
      c.syl = vsegclr();
      c.dests.push_back({kKeyCarry, 2, kNoPort, false});
      {
        // a guarded clear may not take effect, so it clears nothing for the generator
        size_t reads = c.reads.size();
        sync_pred(c);
        c.clears_carry = conditional_ == 0 && c.reads.size() == reads;
      }
      return c;
  }
  (void)rdv;
  vpred(c);
  return c;
}

// LEGALITY OF A CANDIDATE BESIDE THE SLOTS CHOSEN SO FAR
bool Generator::fits(const Candidate& c, const std::vector<Candidate>& chosen) const {
  for (unsigned key : c.reads)
    if (!t_.readable(key)) return false;
  for (const Dest& d : c.dests) {
    if (!t_.writable(d, c.slot)) return false;
    for (const Candidate& other : chosen)
      for (const Dest& e : other.dests)
        if (e.key == d.key) return false;
  }
  unsigned reads = c.vreads;
  for (const Candidate& other : chosen) reads += other.vreads;
  if (reads > 5) return false;
  unsigned exts = c.syl.has_ext;
  for (const Candidate& other : chosen) exts += other.syl.has_ext;
  if (exts > 2) return false;
  if (c.memory != kNone && t_.sched_store) return false;
  if ((c.memory == kFixedStore || c.memory == kSchedStore) && t_.sched_load) return false;
  return true;
}

void Generator::emit(std::vector<Candidate>& chosen) {
  Bundle b = program_.bundle();
  if (chosen.empty()) {
    Candidate c;
    c.syl = nop();
    chosen.push_back(c);
  }
  bool interlock = false, hold = false;
  for (const Candidate& c : chosen) {
    interlock = interlock || t_.meets_interlock(c);
    hold = hold || (c.slot == LS && c.syl.op == 0x0A) || (c.slot == S0 && c.syl.op == 0x39);
  }
  for (const Candidate& c : chosen) {
    switch (c.slot) {
      case S0: b.s0(c.syl); break;
      case S1: b.s1(c.syl); break;
      case LS: b.ls(c.syl); break;
      case FMA: b.fma(c.syl); break;
      default: b.alu(c.syl); break;
    }
    t_.commit(c);
  }
  uint32_t pc = b.end();
  if (interlock) image_.interlock_pcs.push_back(pc);
  if (hold) image_.hold_pcs.push_back(pc);
  if (!bodies_.empty()) bodies_.back().pcs.push_back(pc);
  t_.advance();
  ++emitted_;
}

void Generator::open_body() {
  if (!bodies_.empty()) bodies_.back().has_inner = true;
  bodies_.emplace_back();
}

void Generator::close_body() {
  Body body = bodies_.back();
  bodies_.pop_back();
  if (!body.has_inner) image_.loop_pcs.insert(image_.loop_pcs.end(), body.pcs.begin(), body.pcs.end());
}

void Generator::random_bundle() {
  std::vector<Candidate> chosen;
  unsigned want = 1 + pick(5);
  std::vector<unsigned> slots = {S0, S1, LS, FMA, ALU};
  std::shuffle(slots.begin(), slots.end(), rng_);
  slots.resize(want);
  std::sort(slots.begin(), slots.end());
  for (unsigned slot : slots) {
    for (int attempt = 0; attempt < 8; ++attempt) {
      Candidate c = slot <= S1 ? scalar_op(slot) : slot == LS ? ls_op() : slot == FMA ? fma_op() : alu_op();
      if (slot == LS && c.memory != kNone && (t_.sched_store || ((c.memory == kFixedStore || c.memory == kSchedStore) && t_.sched_load))) {
        c = Candidate();
        c.slot = LS;
        c.syl = vsync();
        c.memory = kNone;
        sync_pred(c);
        chosen.push_back(c);
        t_.sched_load = t_.sched_store = false;
        break;
      }
      if (fits(c, chosen)) {
        chosen.push_back(c);
        break;
      }
    }
  }
  emit(chosen);
}

// S0 and S1 ops of latency one only
void Generator::scalar_bundle(bool allow_s1) {
  std::vector<Candidate> chosen;
  for (unsigned slot = S0; slot <= (allow_s1 ? S1 : S0); ++slot) {
    for (int attempt = 0; attempt < 8; ++attempt) {
      Candidate c = scalar_op(slot);
      if (!c.dests.empty() && c.dests[0].latency != 1) continue;
      if (fits(c, chosen)) {
        chosen.push_back(c);
        break;
      }
    }
  }
  emit(chosen);
}

// Brings the tracker to a point where every write is visible, so that a
// control-flow join sees the same state on every path.
void Generator::drain() {
  if (t_.sched_load || t_.sched_store) {
    std::vector<Candidate> chosen;
    Candidate c;
    c.slot = LS;
    c.syl = vsync();
    sync_pred(c);
    chosen.push_back(c);
    emit(chosen);
    t_.sched_load = t_.sched_store = false;
  }
  while (!t_.quiet()) scalar_bundle();
}

// A control or configuration bundle. The caller has drained where its
// reads need it, and the scalar result, if any, is tracked.
void Generator::control(const Syl& s0_syl, int rd, unsigned latency, std::vector<unsigned> reads) {
  std::vector<Candidate> chosen;
  Candidate c;
  c.slot = S0;
  c.syl = s0_syl;
  c.reads = std::move(reads);
  if (rd > 0) c.dests.push_back({kKeyS + static_cast<unsigned>(rd), latency, kScalar, false});
  while (!fits(c, {})) scalar_bundle(false);
  chosen.push_back(c);
  emit(chosen);
}

// PROLOGUE
void Generator::prologue() {
  // data region with FP specials, gather index table, AXI source
  for (uint32_t a = kDataBase; a < kDataBase + kDataBytes; a += 4) {
    uint32_t word = chance(50) ? special32(rng_) : (uint32_t(special16(rng_)) << 16 | special16(rng_));
    if (chance(20)) word = static_cast<uint32_t>(rng_());
    for (unsigned k = 0; k < 4; ++k) image_.vmem[a + k] = static_cast<uint8_t>(word >> (8 * k));
  }
  for (unsigned i = 0; i < 32; ++i) {
    uint16_t index = static_cast<uint16_t>(pick(0x3F00));
    if (i > 0 && chance(15)) index = static_cast<uint16_t>(image_.vmem[kIndexTable + 2 * (i - 1)] |
                                                          image_.vmem[kIndexTable + 2 * (i - 1) + 1] << 8);
    image_.vmem[kIndexTable + 2 * i] = static_cast<uint8_t>(index);
    image_.vmem[kIndexTable + 2 * i + 1] = static_cast<uint8_t>(index >> 8);
  }
  for (uint32_t a = 0; a < 0x4000; ++a) image_.axi[kAxiBase + a] = static_cast<uint8_t>(rng_());

  // base, stride and streams
  int stride = (static_cast<int>(pick(0x200)) - 0x100);
  control(lui(R{kBaseReg}, kBaseAddress), kBaseReg);
  control(lui(R{kStrideReg}, static_cast<uint32_t>(stride)), kStrideReg);
  control(cfgi(1, 0, 0));
  control(cfgi(1, 1, kDataBase + 0x4000 + 2 * pick(64)));
  control(cfgi(1, 2, pick(5)));
  control(cfgi(1, 3, 64 * pick(4)));
  control(cfgi(1, 4, 1 + pick(3)));
  control(cfgi(1, 5, static_cast<uint32_t>(static_cast<int>(pick(2048)) - 1024)));
  control(cfgi(1, 6, pick(3)));
  control(cfgi(1, 7, static_cast<uint32_t>(-256 * static_cast<int>(pick(3)))));
  for (unsigned stream : {1u, 3u}) {
    uint32_t length = 1 + pick(200);
    circular_length_[stream] = length;
    control(cfgi(1 + stream, 0, 1));
    control(cfgi(1 + stream, 1, kDataBase + (stream == 1 ? 0xC000 : 0xD000)));
    control(cfgi(1 + stream, 8, length));
    control(cfgi(1 + stream, 9, pick(3 * length + 2)));
    control(cfgi(1 + stream, 10, pick(length)));
  }
  control(cfgi(3, 0, 0));
  control(cfgi(3, 1, kDataBase + 0x6000 + 2 * pick(256)));
  control(cfgi(3, 2, pick(40)));
  control(cfgi(3, 3, static_cast<uint32_t>(2 * (static_cast<int>(pick(128)) - 64))));
  control(cfgi(3, 4, pick(3)));
  control(cfgi(3, 5, 32 * pick(16)));
  control(cfgi(0, 0, pick(5)));

  // scalars, vectors by loads, predicates from scalars
  // Half of the programs start with one predicate all off.
  unsigned zero_pred = guard_chance(50) ? 1 + guard_rng_() % 7 : 0;
  for (unsigned r = 3; r < 32; ++r) {
    uint32_t value = chance(50) ? static_cast<uint32_t>(rng_()) : pick(64);
    if (zero_pred && r == 3 + zero_pred) value = 0;
    control(lui(R{static_cast<uint8_t>(r)}, value), static_cast<int>(r));
  }
  for (unsigned v = 0; v < 32; ++v) {
    Candidate c;
    c.slot = LS;
    if (v == 30) {
      c.syl = vld_ext(v30, R{kBaseReg}, static_cast<int32_t>(kIndexTable - kBaseAddress));
    } else {
      c.syl = vld_ext(V{static_cast<uint8_t>(v)}, R{kBaseReg}, static_cast<int32_t>(pick(0xF000)) - 0x8000);
    }
    c.dests.push_back({kKeyV + v, kLoadLatency, kVector, false});
    std::vector<Candidate> chosen{c};
    emit(chosen);
  }
  for (unsigned p = 1; p < 8; ++p) {
    Candidate c;
    c.slot = ALU;
    c.syl = pfroms(P{static_cast<uint8_t>(p)}, R{static_cast<uint8_t>(3 + p)});
    c.dests.push_back({kKeyP + p, 2, kPredicate, false});
    while (!fits(c, {})) scalar_bundle();
    std::vector<Candidate> chosen{c};
    emit(chosen);
  }
  for (unsigned acc = 0; acc < 2; ++acc) {
    Candidate c;
    c.slot = FMA;
    c.syl = accclr(acc);
    c.dests.push_back({kKeyAcc + acc, 6, kNoPort, false});
    std::vector<Candidate> chosen{c};
    emit(chosen);
  }
  Candidate clear;
  clear.slot = ALU;
  clear.syl = vsegclr();
  clear.dests.push_back({kKeyCarry, 2, kNoPort, false});
  clear.clears_carry = true;
  std::vector<Candidate> chosen{clear};
  emit(chosen);
  drain();
  if (options_.csr) csr_arrays();
}

// STRUCTURE
void Generator::block(unsigned bundles, unsigned depth) {
  for (unsigned i = 0; i < bundles; ++i) {
    unsigned roll = pick(100);
    if (depth < 2 && options_.loops && roll < 3) {
      loop_block(depth);
    } else if (depth < 2 && options_.branches && roll < 6) {
      branch_block(depth);
    } else if (depth == 0 && options_.dma && options_.dma_channels && roll < 7) {
      dma_block();
    } else if (roll < 9) {
      config_block();
    } else if (options_.csr && depth == 0 && roll < 12) {
      csr_block();
    } else {
      random_bundle();
    }
  }
}

void Generator::loop_block(unsigned depth) {
  drain();
  Label& last = label();
  unsigned count = pick(10) == 0 ? 0 : pick(4) == 0 ? 1 : 2 + pick(3);
  bool nested = depth == 0 && chance(40);
  bool shared_end = nested && chance(50);
  // a level of an enclosing body is never set up again, and an inner loop
  // sharing the end takes a lower level than its outer loop
  unsigned level = 3;
  for (unsigned k : {2u, 1u, 0u})
    if (!(active_levels_ >> k & 1) && (!nested || k > 0) && (level == 3 || chance(50))) level = k;
  if (level == 3) {
    random_bundle();
    return;
  }
  unsigned inner_level = 3;
  if (nested) {
    for (unsigned k = 0; k < level; ++k)
      if (!(active_levels_ >> k & 1)) inner_level = k;
    if (inner_level == 3) nested = shared_end = false;
  }
  unsigned saved_levels = active_levels_;
  active_levels_ |= 1u << level;
  // A guarded set-up whose guard is false leaves the level inactive, so the
  // body runs once and falls through.
  auto guarded = [&](Syl syl) {
    if (chance(15)) {
      unsigned p = psrc();
      if (chance(50)) syl.when(P{static_cast<uint8_t>(p)});
      else syl.unless(P{static_cast<uint8_t>(p)});
    }
    return syl;
  };
  if (chance(30)) {
    control(lui(R{3}, count), 3);
    drain();
    control(guarded(loop(level, R{3}, last)));
  } else {
    control(guarded(loopi(level, count, last)));
  }
  ++conditional_;
  open_body();
  block(1 + pick(6), depth + 1);
  if (nested) {
    drain();
    Label& inner_last = shared_end ? last : label();
    control(guarded(loopi(inner_level, pick(5) == 0 ? 0 : 1 + pick(3), inner_last)));
    active_levels_ |= 1u << inner_level;
    open_body();
    block(1 + pick(5), depth + 2);
    drain();
    if (!shared_end) {
      program_.bind(inner_last);
      scalar_bundle();
      close_body();
      block(pick(3), depth + 1);
      drain();
    }
  } else {
    drain();
  }
  program_.bind(last);
  scalar_bundle();
  if (nested && shared_end) close_body();
  close_body();
  --conditional_;
  active_levels_ = saved_levels;
}

void Generator::branch_block(unsigned depth) {
  drain();
  Label& target = label();
  R a{static_cast<uint8_t>(3 + pick(3))}, b{static_cast<uint8_t>(any_sreg())};
  static Syl (*const ops[6])(R, R, Label&) = {beq, bne, blt, bge, bltu, bgeu};
  Syl s = ops[pick(6)](a, b, target);
  if (chance(10)) s.unless(P{static_cast<uint8_t>(psrc())});
  else if (chance(10)) s.when(P{static_cast<uint8_t>(psrc())});
  // a short skip fits the 7-bit offset, a longer one takes an extension word
  bool near = chance(50);
  if (!near) s.far();
  if (chance(10)) {
    unsigned link = scratch();
    control(control_guard(jal(R{static_cast<uint8_t>(link)}, target), 50), static_cast<int>(link));
  } else {
    control(s);
  }
  ++conditional_;
  if (near) random_bundle();
  else block(1 + pick(4), depth + 1);
  --conditional_;
  drain();
  program_.bind(target);
  scalar_bundle();
}

// DMA
Generator::Descriptor Generator::window_descriptor() {
  Descriptor d;
  uint32_t row_len = 16 * (1 + pick(8));
  d.fields[0] = kAxiBase + 16 * pick(0x100);
  d.fields[1] = kDmaVmBase + 16 * pick(0x400);
  d.fields[2] = row_len;
  d.fields[3] = 1 + pick(4);
  d.fields[4] = row_len + 16 * pick(3);
  d.fields[5] = row_len + 16 * pick(3);
  d.fields[6] = (chance(30) ? 1u : 0u) | (chance(15) ? 2u : 0u);
  return d;
}

// Breaks one rule of a push, so that it is refused with code 3 (alignment,
// zero length, past the end) or 2 (context area).
void Generator::refuse(Descriptor& d) {
  switch (pick(8)) {
    case 0: d.fields[1] += 4; break;
    case 1: d.fields[0] += 8; break;
    case 2: d.fields[2] = 0; break;
    case 3: d.fields[3] = 0; break;
    case 4: d.fields[2] += 8; break;
    case 5: d.fields[5] += 2; break;
    case 6: d.fields[1] = 0x40000 - 32; d.fields[2] = 64; d.fields[3] = 1; break;
    default: d.fields[1] = 0x3C000 + 16 * pick(0x200); break;
  }
}

// Stages with cfgi, or with cfg from a scalar register for some fields.
void Generator::stage(const Descriptor& d) {
  for (unsigned field = 0; field < 7; ++field) {
    if (chance(15)) {
      R value{static_cast<uint8_t>(scratch())};
      control(lui(value, d.fields[field]), value.n);
      control(cfg(5, field, value), -1, 1, {kKeyS + value.n});
    } else {
      control(cfgi(5, field, d.fields[field]));
    }
  }
}

void Generator::push(unsigned channel, unsigned result, bool guarded) {
  Syl go = dma_go(R{static_cast<uint8_t>(result)}, channel);
  std::vector<unsigned> reads;
  if (guarded) {
    unsigned p = psrc();
    if (chance(50)) go.when(P{static_cast<uint8_t>(p)});
    else go.unless(P{static_cast<uint8_t>(p)});
    reads.push_back(kKeyP + p);
  }
  control(go, static_cast<int>(result), 4, reads);
}

// A wait that is never true comes first now and then. The real wait follows, because the
// model moves the data of an accepted descriptor at the wait on its channel.
void Generator::wait(unsigned channel) {
  drain();
  if (guard_chance(25)) {
    control(dma_wait(R{31}, channel).unless(p0), 31);
    drain();
  }
  control(dma_wait(R{31}, channel), 31);
  drain();
}

void Generator::load_window(uint32_t vm) {
  Candidate c;
  c.slot = LS;
  c.syl = vld_ext(V{static_cast<uint8_t>(vdest())}, R{kBaseReg}, static_cast<int32_t>(vm - kBaseAddress));
  c.reads.push_back(kKeyS + kBaseReg);
  c.dests.push_back({kKeyV + ((c.syl.args >> 13) & 31), kLoadLatency, kVector, false});
  c.memory = kFixedLoad;
  std::vector<Candidate> chosen{c};
  emit(chosen);
}

// Pushes are drawn so that every result code of a kernel push other than
// the stopped channel (4) can come back. Whether a queue is full or a window
// still owned depends on timing, and the model takes that result from the
// design. Waits follow push order, because the model moves an accepted
// descriptor's data at the wait on its channel.
void Generator::dma_block() {
  drain();
  unsigned channels = std::max(1u, std::min(options_.dma_channels, 4u));
  unsigned channel = pick(channels);
  Descriptor d = window_descriptor();
  uint32_t window = d.fields[1];   // loaded afterwards, inside the region the test fills
  unsigned kind = pick(10);
  if (kind >= 7 && channels < 2) kind = 0;
  if (kind < 5) {
    // one push, sometimes refused or under a guard
    if (chance(20)) refuse(d);
    stage(d);
    push(channel, 30, chance(15));
    wait(channel);
  } else if (kind < 7) {
    // several long pushes to one channel, so that its queue of two fills
    d.fields[2] = 128 + 16 * pick(8);
    d.fields[3] = 2 + pick(3);
    d.fields[4] = d.fields[5] = d.fields[2];
    d.fields[1] = window = kDmaVmBase + 16 * pick(0x300);
    stage(d);
    unsigned pushes = 3 + pick(3);
    for (unsigned k = 0; k < pushes; ++k) {
      if (k) control(cfgi(5, 0, kAxiBase + 16 * pick(0x100)));
      push(channel, k % 2 ? 31 : 30);
    }
    wait(channel);
  } else {
    // a second channel asks for a window that overlaps one still owned
    stage(d);
    push(channel, 30);
    unsigned other = (channel + 1 + pick(channels - 1)) % channels;
    uint32_t shift = 16 * pick(8);
    bool below = chance(50) && d.fields[1] >= kDmaVmBase + shift;
    control(cfgi(5, 1, below ? d.fields[1] - shift : d.fields[1] + shift));
    push(other, 31);
    wait(channel);
    wait(other);
  }
  load_window(window);
}

void Generator::config_block() {
  switch (pick(10)) {
    case 0: {
      Syl mode = cfgi(0, 0, pick(8));
      if (chance(30)) {
        drain();
        mode.when(P{static_cast<uint8_t>(psrc())});
      }
      control(mode);
      break;
    }
    case 5:
      drain();
      control(control_guard(cfg(0, 0, R{static_cast<uint8_t>(any_sreg())}), 40));
      break;
    case 6: {
      // jr over a few bundles to an address known when it is emitted
      drain();
      unsigned skipped = 1 + pick(3);
      R target{static_cast<uint8_t>(scratch())};
      uint32_t address = program_.here() + 2 + 1 + skipped;
      control(lui(target, 0).with_ext(address), target.n);
      control(control_guard(jr(target), 50));
      for (unsigned i = 0; i < skipped; ++i) control(nop());
      break;
    }
    case 1: {
      drain();
      unsigned rd = scratch();
      static const unsigned fields[][2] = {{0, 0}, {0, 1}, {5, 0}, {5, 1}, {5, 2}, {5, 3}, {5, 4}, {5, 5}, {5, 6}, {6, 0}};
      const unsigned* field = fields[pick(10)];
      control(control_guard(rdcfg(R{static_cast<uint8_t>(rd)}, field[0], field[1]), 30), static_cast<int>(rd));
      break;
    }
    case 2:
      drain();
      control(cfgi(0, 1, pick(16)));
      break;
    case 3: {
      drain();
      unsigned rd = scratch();
      control(control_guard(rdcfg(R{static_cast<uint8_t>(rd)}, 1 + pick(4), pick(12)), 30), static_cast<int>(rd));
      break;
    }
    case 7: {
      // a new affine walk for stream 2, restarted by the write
      drain();
      switch (pick(3)) {
        case 0: control(cfgi(3, 1, kDataBase + 0x6000 + 2 * pick(256))); break;
        case 1: control(cfgi(3, 3, static_cast<uint32_t>(2 * (static_cast<int>(pick(128)) - 64)))); break;
        default: control(cfgi(3, 2, pick(40))); break;
      }
      break;
    }
    case 8:
      // a guard that is never true, on an op that would end the kernel
      control(done().unless(p0));
      break;
    default: {
      drain();
      unsigned stream = chance(50) ? 1 : 3;
      unsigned limit = chance(20) ? 3 * circular_length_[stream] + 5 : circular_length_[stream];
      control(cfgi(1 + stream, 10, pick(limit)));
      break;
    }
  }
}

// CSR WALKS AND JACC
// The arrays come from a fixed seed, so that two generated kernels that
// share one memory image walk the same matrix. Row 80 is a walk error
// (row_ptr falls), rows 76 to 79 and 92 to 95 are empty. No generated store
// reaches the arrays.
constexpr uint32_t kCsrRowPtr = kCsrBase;
constexpr uint32_t kCsrColumns = kCsrBase + 0x1000;
constexpr uint32_t kCsrValues = kCsrBase + 0x2000;
constexpr uint32_t kCsrJaccRows = kCsrBase + 0x3000;
constexpr uint32_t kCsrRows = 96;
constexpr uint32_t kCsrErrorRow = 80;
constexpr uint32_t kCsrNonzeros = (kCsrBase + kCsrBytes - kCsrJaccRows) / 20;

const std::vector<uint32_t>& csr_row_ptr() {
  static const std::vector<uint32_t> pointer = [] {
    std::mt19937_64 rng(0x2545F491);
    std::vector<uint32_t> p = {0};
    for (uint32_t row = 0; row < kCsrRows; ++row) {
      bool empty = rng() % 4 == 0 || (row >= 76 && row < 80) || row >= 92;
      uint32_t length = empty ? 0 : rng() % 8 == 0 ? 20 + rng() % 21 : 1 + rng() % 10;
      p.push_back(p.back() + length);
    }
    p[kCsrErrorRow + 1] = p[kCsrErrorRow] - 1;
    if (p.back() > kCsrNonzeros) throw std::runtime_error("CSR arrays do not fit their region");
    return p;
  }();
  return pointer;
}

struct WalkShape {
  uint32_t chunks = 0;             // SpMV chunks
  uint32_t blocks = 0;             // JACC blocks (non-empty rows)
};

WalkShape walk_shape(uint32_t first, uint32_t end) {
  const std::vector<uint32_t>& p = csr_row_ptr();
  WalkShape shape;
  uint32_t nonzeros = 0;
  for (uint32_t row = first; row < end; ++row) {
    if (p[row + 1] < p[row]) break;
    nonzeros += p[row + 1] - p[row];
    if (p[row + 1] > p[row]) ++shape.blocks;
  }
  shape.chunks = (nonzeros + 31) / 32;
  return shape;
}

// fp16 for the JACC rows: mostly normal over the whole exponent range, so
// that products reach past the fp16 range, with some subnormals and a rare
// infinity or NaN.
uint16_t jacc_half(std::mt19937_64& rng) {
  uint32_t roll = static_cast<uint32_t>(rng() % 100);
  uint16_t sign = static_cast<uint16_t>(rng() & 0x8000);
  if (roll < 1) return static_cast<uint16_t>(sign | 0x7C00 | (rng() % 2 ? 0x200 : 0));
  if (roll < 6) return static_cast<uint16_t>(sign | (rng() & 0x3FF));
  return static_cast<uint16_t>(sign | (1 + rng() % 30) << 10 | (rng() & 0x3FF));
}

void Generator::csr_arrays() {
  std::mt19937_64 rng(0x9B05688C);
  auto put16 = [&](uint32_t address, uint16_t value) {
    image_.vmem[address] = static_cast<uint8_t>(value);
    image_.vmem[address + 1] = static_cast<uint8_t>(value >> 8);
  };
  const std::vector<uint32_t>& p = csr_row_ptr();
  for (uint32_t row = 0; row < p.size(); ++row) {
    put16(kCsrRowPtr + 4 * row, static_cast<uint16_t>(p[row]));
    put16(kCsrRowPtr + 4 * row + 2, static_cast<uint16_t>(p[row] >> 16));
  }
  for (uint32_t k = 0; k < kCsrNonzeros; ++k) {
    put16(kCsrColumns + 2 * k, static_cast<uint16_t>(rng() % 256));
    put16(kCsrValues + 2 * k, special16(rng));
    for (uint32_t e = 0; e < 10; ++e) put16(kCsrJaccRows + 20 * k + 2 * e, jacc_half(rng));
  }
}

// One walk or JACC sequence from start to end, at the top level only, so
// that every path through the program meets the same walk state.
void Generator::csr_block() {
  drain();
  unsigned roll = pick(100);
  if (walk_ == Walk::none && roll < 40) pops_before_walk();
  else if (roll < 45) spmv_walk();
  else if (roll < 75) jacc_walk();
  else if (roll < 92) jacc_rows();
  else control(control_guard(commit(), 30));
  drain();
}

// Emits the candidates as one bundle, after scalar bundles or a vsync until
// they fit together.
void Generator::emit_together(const std::function<std::vector<Candidate>()>& make) {
  for (;;) {
    std::vector<Candidate> candidates = make();
    bool memory = false, store = false;
    for (const Candidate& c : candidates) {
      memory = memory || c.memory != kNone;
      store = store || c.memory == kSchedStore;
    }
    if (memory && (t_.sched_store || (store && t_.sched_load))) {
      sync_bundle();
      continue;
    }
    std::vector<Candidate> chosen;
    for (const Candidate& c : candidates) {
      if (!fits(c, chosen)) break;
      chosen.push_back(c);
    }
    if (chosen.size() == candidates.size()) {
      emit(chosen);
      return;
    }
    scalar_bundle(false);
  }
}

void Generator::sync_bundle() {
  Candidate c;
  c.slot = LS;
  c.syl = vsync();
  sync_pred(c);
  std::vector<Candidate> chosen{c};
  emit(chosen);
  t_.sched_load = t_.sched_store = false;
}

void Generator::walk_descriptor(uint32_t first, uint32_t end, uint32_t mode) {
  control(cfgi(7, 1, kCsrRowPtr));
  control(cfgi(7, 2, kCsrColumns));
  control(cfgi(7, 3, mode == 2 ? kCsrJaccRows : kCsrValues));
  control(cfgi(7, 4, first));
  control(cfgi(7, 5, end));
  control(cfgi(7, 0, mode));
  walk_ = Walk::running;
  walk_mode_ = mode;
}

Candidate Generator::csr_pop_op(bool never) {
  Candidate c;
  c.slot = S0;
  R rd{static_cast<uint8_t>(scratch())};
  c.syl = csr_pop(rd);
  if (never) c.syl.unless(p0);
  c.dests.push_back({kKeyS + rd.n, 1, kScalar, false});
  return c;
}

Candidate Generator::jacc_rd_op(unsigned part) {
  Candidate c;
  c.slot = ALU;
  V vd{static_cast<uint8_t>(vdest())};
  c.syl = jacc_rd(vd, part);
  c.dests.push_back({kKeyV + vd.n, 6, kVector, false});
  c.fp_latency = 6;
  vpred(c);
  return c;
}

// Pops of the three queues in one bundle: S0 csr.pop (row numbers), LS
// vgather.csr (indices) or vscatter.csr (row numbers), ALU csr.val (values).
// A csr.pop beside a scatter shares its chunk.
struct QueuePops {
  bool pop = false, gather = false, scatter = false, value = false;
};

void Generator::pops_before_walk() {
  unsigned bundles = 1 + pick(3);
  for (unsigned k = 0; k < bundles; ++k) {
    QueuePops q;
    q.pop = chance(60);
    q.value = chance(60);
    if (chance(50)) q.gather = true;
    else q.scatter = true;
    emit_together([&] {
      std::vector<Candidate> list;
      if (q.pop) list.push_back(csr_pop_op());
      Candidate ls;
      ls.slot = LS;
      if (q.gather) {
        V vd{static_cast<uint8_t>(vdest())};
        ls.syl = vgather_csr(vd, R{kBaseReg});
        ls.dests.push_back({kKeyV + vd.n, 0, kVector, true});
        ls.memory = kSchedLoad;
      } else {
        V data{static_cast<uint8_t>(vsrc())};
        ls.syl = vscatter_csr(data, R{kBaseReg});
        ls.reads.push_back(kKeyV + data.n);
        ls.vreads = 1;
        ls.memory = kSchedStore;
      }
      ls.reads.push_back(kKeyS + kBaseReg);
      vpred(ls);
      list.push_back(ls);
      if (q.value) {
        Candidate c;
        c.slot = ALU;
        V vd{static_cast<uint8_t>(vdest())};
        P pd{static_cast<uint8_t>(pdest())};
        c.syl = csr_val(vd, pd);
        c.dests.push_back({kKeyV + vd.n, 2, kVector, false});
        c.dests.push_back({kKeyP + pd.n, 2, kPredicate, false});
        vpred(c);
        list.push_back(c);
      }
      return list;
    });
  }
}

// SPMV WALK
// Rows FIRST to END - 1, now and then across the error row or with no rows.
// Every queue is popped at its own pace, to its end and past it, or the walk
// is restarted or stopped by a mode write while chunks are left.
void Generator::spmv_walk() {
  uint32_t first = pick(kCsrRows - 4);
  uint32_t end = chance(5) ? first : std::min(kCsrRows, first + 1 + pick(24));
  if (chance(10) && first < kCsrErrorRow) end = std::min(kCsrRows, kCsrErrorRow + 1 + pick(4));
  walk_descriptor(first, end, 1);
  uint32_t chunks = walk_shape(first, end).chunks;
  unsigned ending = pick(10);
  if (ending < 6) {
    spmv_pops(chunks, true);
    walk_ = Walk::ended;
    return;
  }
  spmv_pops(chunks, false);
  if (ending < 8) {
    control(cfgi(7, 0, 1));
    spmv_pops(chunks, true);
    walk_ = Walk::ended;
  } else {
    control(cfgi(7, 0, 0));
    walk_ = Walk::stopped;
  }
}

// Pops each queue to past its end (to_end), or to a random point short of it.
void Generator::spmv_pops(uint32_t chunks, bool to_end) {
  std::array<uint32_t, 3> target{};
  for (uint32_t& t : target) t = to_end ? chunks + 1 + (chance(30) ? 1 : 0) : pick(chunks + 1);
  std::array<uint32_t, 3> done{};
  auto left = [&](unsigned q) { return done[q] < target[q]; };
  while (left(0) || left(1) || left(2)) {
    QueuePops q;
    q.value = left(1) && chance(60);
    if (left(0) && (!left(2) || chance(50))) q.gather = true;
    else if (left(2)) q.scatter = chance(60);
    q.pop = left(2) && (!q.scatter || chance(30));
    if (!q.value && !q.gather && !q.scatter && !q.pop) continue;
    emit_together([&] {
      std::vector<Candidate> list;
      if (q.pop) list.push_back(csr_pop_op());
      if (q.gather || q.scatter) {
        Candidate ls;
        ls.slot = LS;
        if (q.gather) {
          V vd{static_cast<uint8_t>(vdest())};
          ls.syl = vgather_csr(vd, R{kBaseReg});
          ls.dests.push_back({kKeyV + vd.n, 0, kVector, true});
          ls.memory = kSchedLoad;
        } else {
          V data{static_cast<uint8_t>(vsrc())};
          ls.syl = vscatter_csr(data, R{kBaseReg});
          ls.reads.push_back(kKeyV + data.n);
          ls.vreads = 1;
          ls.memory = kSchedStore;
        }
        ls.reads.push_back(kKeyS + kBaseReg);
        vpred(ls);
        list.push_back(ls);
      }
      if (q.value) {
        Candidate c;
        c.slot = ALU;
        V vd{static_cast<uint8_t>(vdest())};
        P pd{static_cast<uint8_t>(pdest())};
        c.syl = csr_val(vd, pd);
        c.dests.push_back({kKeyV + vd.n, 2, kVector, false});
        c.dests.push_back({kKeyP + pd.n, 2, kPredicate, false});
        vpred(c);
        list.push_back(c);
      }
      return list;
    });
    done[0] += q.gather;
    done[1] += q.value;
    done[2] += q.pop || q.scatter;
    if (chance(10)) {
      Candidate never = csr_pop_op(true);
      emit_together([&] { return std::vector<Candidate>{never}; });
    }
    if (chance(30)) random_bundle();
  }

  // positions are exact in SpMV mode, whatever the timing
  if (chance(30)) {
    drain();
    unsigned rd = scratch();
    control(rdcfg(R{static_cast<uint8_t>(rd)}, 7, 7 + pick(3)), static_cast<int>(rd));
  }
}

// JACC WALK
// One block per non-empty row, read out in the shape chosen before the
// start. The row number is popped before the block's readout, or after its
// first part. The walk then ends with csr.pop past the end, with a jacc.rd
// that finds no block before or after it, or is restarted or stopped once
// every block has been sent.
void Generator::jacc_walk() {
  uint32_t shape = pick(3);
  uint32_t parts = shape == 0 ? 4 : shape == 1 ? 2 : 1;
  control(cfgi(8, 0, shape));
  uint32_t first = pick(kCsrRows - 4);
  uint32_t end = chance(5) ? first : std::min(kCsrRows, first + 1 + pick(12));
  if (chance(15) && first < kCsrErrorRow) end = std::min(kCsrRows, kCsrErrorRow + 1 + pick(4));
  walk_descriptor(first, end, 2);
  uint32_t blocks = walk_shape(first, end).blocks;
  jacc_blocks(blocks, parts);
  switch (pick(6)) {
    case 0:
      control(cfgi(7, 0, 2));
      jacc_blocks(blocks, parts);
      emit_together([&] { return std::vector<Candidate>{csr_pop_op()}; });
      walk_ = Walk::ended;
      break;
    case 1:
      control(cfgi(7, 0, 0));
      walk_ = Walk::stopped;
      break;
    case 2:
    case 3:
      emit_together([&] { return std::vector<Candidate>{jacc_rd_op(pick(parts))}; });
      emit_together([&] { return std::vector<Candidate>{csr_pop_op()}; });
      walk_ = Walk::ended;
      break;
    default:
      emit_together([&] { return std::vector<Candidate>{csr_pop_op()}; });
      if (chance(50)) emit_together([&] { return std::vector<Candidate>{csr_pop_op()}; });
      if (chance(50)) emit_together([&] { return std::vector<Candidate>{jacc_rd_op(pick(parts))}; });
      walk_ = Walk::ended;
      break;
  }
}

void Generator::jacc_blocks(uint32_t blocks, uint32_t parts) {
  for (uint32_t b = 0; b < blocks; ++b) {
    bool pop_first = chance(70);
    if (pop_first) emit_together([&] { return std::vector<Candidate>{csr_pop_op()}; });
    jacc_readout(parts, !pop_first);
    if (chance(20)) random_bundle();
  }
}

// The parts of one block, the last part last because it releases the
// readout register, now and then a part above the last among them.
void Generator::jacc_readout(uint32_t parts, bool pop_between) {
  std::vector<unsigned> order;
  for (unsigned part = 0; part + 1 < parts; ++part)
    if (chance(85)) order.push_back(part);
  std::shuffle(order.begin(), order.end(), rng_);
  if (parts < 4 && chance(15)) order.insert(order.begin() + pick(static_cast<unsigned>(order.size()) + 1), parts + pick(4 - parts));
  order.push_back(parts - 1);
  for (size_t k = 0; k < order.size(); ++k) {
    bool pop = pop_between && k == 0;
    unsigned part = order[k];
    emit_together([&] {
      std::vector<Candidate> list;
      if (pop) list.push_back(csr_pop_op());
      list.push_back(jacc_rd_op(part));
      return list;
    });
    if (chance(15)) random_bundle();
  }
}

// JACC ROWS
// Blocks of jacc.row rows from the vector registers, closed by jacc.swap and
// read out one at a time, empty blocks included, and a readout with no block.
void Generator::jacc_rows() {
  uint32_t shape = pick(4);
  uint32_t parts = (shape & 3) == 1 ? 2 : (shape & 3) == 2 ? 1 : 4;
  control(cfgi(8, 0, shape));
  unsigned blocks = 1 + pick(3);
  for (unsigned b = 0; b < blocks; ++b) {
    unsigned rows = pick(8) == 0 ? 0 : 1 + pick(6);
    for (unsigned k = 0; k < rows; ++k) {
      emit_together([&] {
        Candidate c;
        c.slot = ALU;
        V va{static_cast<uint8_t>(vsrc())};
        c.syl = jacc_row(va);
        c.reads.push_back(kKeyV + va.n);
        c.vreads = 1;
        return std::vector<Candidate>{c};
      });
      if (chance(20)) random_bundle();
    }
    emit_together([&] {
      Candidate c;
      c.slot = ALU;
      c.syl = jacc_swap();
      return std::vector<Candidate>{c};
    });
    jacc_readout(parts, false);
  }
  if (chance(30)) emit_together([&] { return std::vector<Candidate>{jacc_rd_op(pick(parts))}; });
}

// ILLEGAL BUNDLES
// A legal syllable for a slot. The destinations of the slots differ, so that
// a bundle built from them breaks no rule by chance.
Syl in_s1(Syl syl) {
  syl.slot = S1;
  return syl;
}

Syl Generator::filler(unsigned slot) {
  switch (slot) {
    case S0: return addi(R{static_cast<uint8_t>(6 + pick(8))}, R{static_cast<uint8_t>(pick(32))}, static_cast<int32_t>(pick(64)));
    case S1: return in_s1(add(R{static_cast<uint8_t>(14 + pick(8))}, R{static_cast<uint8_t>(pick(32))}, R{static_cast<uint8_t>(pick(32))}));
    case LS: return vld(V{static_cast<uint8_t>(pick(10))}, R{kBaseReg}, static_cast<int32_t>(pick(64)));
    case FMA: return fadd_h(V{static_cast<uint8_t>(10 + pick(10))}, V{static_cast<uint8_t>(vsrc())}, V{static_cast<uint8_t>(vsrc())});
    default: return vadd(V{static_cast<uint8_t>(20 + pick(10))}, V{static_cast<uint8_t>(vsrc())}, V{static_cast<uint8_t>(vsrc())});
  }
}

// One bundle that breaks the given rule of the illegal-bundle table, with
// random content around it. Some also break a second rule, and the model
// decides which cause is reported.
void Generator::illegal_bundle(unsigned cause) {
  auto random_args = [&] { return static_cast<uint32_t>(rng_() & 0x1FFFFF); };
  auto ascending = [&](unsigned count) {
    std::vector<unsigned> slots = {S0, S1, LS, FMA, ALU};
    std::shuffle(slots.begin(), slots.end(), rng_);
    slots.resize(count);
    std::sort(slots.begin(), slots.end());
    return slots;
  };
  Bundle b = program_.bundle();
  switch (cause) {
    case 1: {
      std::vector<unsigned> slots = ascending(2 + pick(3));
      if (chance(50)) std::swap(slots[pick(static_cast<unsigned>(slots.size()) - 1)], slots.back());
      else {
        unsigned twice = slots[pick(static_cast<unsigned>(slots.size()))];
        slots.insert(slots.begin() + pick(static_cast<unsigned>(slots.size())), twice);
      }
      if (std::is_sorted(slots.begin(), slots.end()) && slots.size() == std::set<unsigned>(slots.begin(), slots.end()).size()) {
        std::reverse(slots.begin(), slots.end());
      }
      for (unsigned slot : slots) b.put(filler(slot));
      break;
    }
    case 2: {
      // a slot field of 5 to 7 ends an ascending bundle; placed earlier it also breaks the order
      std::vector<unsigned> slots = ascending(pick(3));
      size_t at = chance(75) ? slots.size() : pick(static_cast<unsigned>(slots.size()) + 1);
      for (size_t k = 0; k <= slots.size(); ++k) {
        if (k == at) b.put(raw(static_cast<uint8_t>(5 + pick(3)), static_cast<uint8_t>(pick(64)), random_args()));
        if (k < slots.size()) b.put(filler(slots[k]));
      }
      break;
    }
    case 3:
    case 4: {
      static const std::pair<uint8_t, uint8_t> reserved[] = {{S0, 0x3F}, {S1, 0x3F}, {LS, 0x32}, {LS, 0x33},
                                                             {ALU, 0x3C}, {ALU, 0x3D}, {ALU, 0x3E}, {ALU, 0x3F}};
      uint8_t slot = 0, op = 0;
      if (cause == 4) {
        std::tie(slot, op) = reserved[pick(8)];
      } else {
        do {
          slot = static_cast<uint8_t>(pick(5));
          op = static_cast<uint8_t>(pick(64));
        } while (mnemonic(slot, op) != nullptr);
      }
      for (unsigned other : ascending(1 + pick(4))) {
        if (other < slot) b.put(filler(other));
      }
      b.put(raw(slot, op, random_args()));
      for (unsigned other : ascending(1 + pick(4))) {
        if (other > slot) b.put(filler(other));
      }
      break;
    }
    case 5: {
      static const uint8_t control_ops[] = {0x28, 0x29, 0x2A, 0x2B, 0x2C, 0x2D, 0x2E, 0x2F, 0x30, 0x31,
                                            0x34, 0x35, 0x36, 0x38, 0x39, 0x3C, 0x3D, 0x3E};
      uint8_t op = control_ops[pick(sizeof control_ops)];
      if (chance(50)) b.put(filler(S0));
      Syl s1 = raw(S1, op, random_args());
      if (op == 0x35 || chance(20)) s1.with_ext(static_cast<uint32_t>(rng_()));
      b.put(s1);
      if (chance(50)) b.put(filler(LS + pick(3)));
      break;
    }
    case 6: {
      if (chance(50)) b.put(vscatter(V{static_cast<uint8_t>(vsrc())}, R{kBaseReg}, V{static_cast<uint8_t>(vsrc())}));
      else b.put(vst(V{static_cast<uint8_t>(vsrc())}, R{kBaseReg}, static_cast<int32_t>(pick(64))));
      b.put(fma_h(V{static_cast<uint8_t>(10 + pick(10))}, V{static_cast<uint8_t>(vsrc())}, V{static_cast<uint8_t>(vsrc())}));
      b.put(vsub(V{static_cast<uint8_t>(20 + pick(10))}, V{static_cast<uint8_t>(vsrc())}, V{static_cast<uint8_t>(vsrc())}));
      break;
    }
    case 7: {
      R r{static_cast<uint8_t>(1 + pick(31))};
      V v{static_cast<uint8_t>(vsrc())};
      switch (pick(5)) {
        case 0: b.put(addi(r, r0, 1)).put(in_s1(add(r, r0, r0))); break;
        case 1: b.put(vld(v, R{kBaseReg}, 0)).put(vmov(v, V{static_cast<uint8_t>(vsrc())})); break;
        case 2: b.put(fmul_h(v, V{static_cast<uint8_t>(vsrc())}, V{static_cast<uint8_t>(vsrc())})).put(vadd(v, V{static_cast<uint8_t>(vsrc())}, V{static_cast<uint8_t>(vsrc())})); break;
        case 3: b.put(addi(r, r0, 1)).put(lw(r, R{kBaseReg}, 0)); break;
        default: b.put(add(r, r0, r0)).put(filler(LS)).put(vext(r, V{static_cast<uint8_t>(vsrc())}, pick(32))); break;
      }
      break;
    }
    case 8: {
      if (chance(30)) {
        b.put(raw(S0, 0x35, random_args()));
        if (chance(50)) b.put(filler(LS));
      } else {
        std::vector<Syl> syllables = {lui(R{static_cast<uint8_t>(6 + pick(8))}, 0x10000 + pick(0x10000)),
                                      in_s1(lui(R{static_cast<uint8_t>(14 + pick(8))}, 0x10000 + pick(0x10000))),
                                      vld_ext(V{static_cast<uint8_t>(pick(10))}, R{kBaseReg}, static_cast<int32_t>(0x1000 + 2 * pick(0x100)))};
        if (chance(30)) std::swap(syllables[0], syllables[2]);   // out of order as well
        for (const Syl& syl : syllables) b.put(syl);
      }
      break;
    }
    default: {
      // seven words with no end bit; extension words may lie among them
      b.omit_end();
      unsigned words = 0;
      while (words < 7) {
        Syl syl = chance(20) ? raw(static_cast<uint8_t>(pick(8)), static_cast<uint8_t>(pick(64)), random_args()) : filler(pick(5));
        if (words < 6 && chance(20)) syl.with_ext(static_cast<uint32_t>(rng_()) & 0x7FFFFFFFu);
        b.put(syl);
        words += syl.has_ext ? 2 : 1;
      }
      break;
    }
  }
  b.end();
}

// The program ends on an illegal bundle, sometimes after a taken branch
// over another one that must never fault.
void Generator::illegal_tail() {
  unsigned cause = options_.illegal_cause ? options_.illegal_cause : 1 + pick(9);
  if (chance(40)) {
    Label& skip = label();
    control(beq(r0, r0, skip));
    illegal_bundle(1 + pick(9));
    program_.bind(skip);
  }
  illegal_bundle(cause);
}

// STOPPED CHANNEL
// A push whose bursts get error responses stops its channel, which then
// refuses every push with result 4 until the host clears it, so the later
// DMA blocks on that channel see 4 as well. A read from AXI writes only the
// free region, which no load reads.
void Generator::stopped_channel_block() {
  drain();
  unsigned channels = std::max(1u, std::min(options_.dma_channels, 4u));
  unsigned channel = pick(channels);
  Descriptor d = window_descriptor();
  d.fields[0] = kAxiErrorBase + 16 * pick(0x100);
  d.fields[6] = chance(50) ? 1u : 0u;
  if (d.fields[6] == 0) d.fields[1] = kFreeBase + 16 * pick(0x400);
  stage(d);
  push(channel, 30);
  wait(channel);
  control(cfgi(5, 0, kAxiBase + 16 * pick(0x100)));
  push(channel, 31, chance(20));
  wait(channel);
}

constexpr size_t kBankWords = 8192;

Image Generator::run() {
  prologue();
  if (options_.dma_stop) {
    block(options_.bundles / 2, 0);
    stopped_channel_block();
    block(options_.bundles - options_.bundles / 2, 0);
  } else {
    block(options_.bundles, 0);
  }
  drain();
  if (options_.illegal) illegal_tail();
  control(done());
  program_.finish();
  image_.words = program_.words();
  image_.bundle_pcs = program_.bundle_starts();
  image_.bundles = emitted_;

  // A program must fit one 32 KiB bank, or its tail would overwrite its start.
  if (image_.words.size() > kBankWords) {
    throw std::runtime_error("generated program of " + std::to_string(image_.words.size()) +
                             " words does not fit a bank of " + std::to_string(kBankWords));
  }
  return image_;
}

}  // namespace

Image generate(uint64_t seed, const Options& options) {
  Generator g(seed, options);
  return g.run();
}

bool write_image(const Image& image, const std::string& name) {
  FILE* f = std::fopen((name + ".prog.hex").c_str(), "w");
  if (!f) return false;
  std::fprintf(f, "// generated by pds_gen, seed %llu\n", static_cast<unsigned long long>(image.seed));
  for (uint32_t w : image.words) std::fprintf(f, "%08x\n", w);
  std::fclose(f);
  for (int which = 0; which < 2; ++which) {
    const auto& bytes = which ? image.axi : image.vmem;
    f = std::fopen((name + (which ? ".axi.hex" : ".vmem.hex")).c_str(), "w");
    if (!f) return false;
    std::fprintf(f, "// generated by pds_gen, seed %llu\n", static_cast<unsigned long long>(image.seed));
    uint64_t next = UINT64_MAX;
    for (const auto& [address, value] : bytes) {
      if (address != next) std::fprintf(f, "@%08x\n", address);
      std::fprintf(f, "%02x\n", value);
      next = uint64_t(address) + 1;
    }
    std::fclose(f);
  }
  return true;
}

}  // namespace pds::gen
