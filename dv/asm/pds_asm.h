#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace pds::assembler {

// REGISTERS
struct R { uint8_t n; };
struct V { uint8_t n; };
struct P { uint8_t n; };

inline constexpr R r0{0}, r1{1}, r2{2}, r3{3}, r4{4}, r5{5}, r6{6}, r7{7},
    r8{8}, r9{9}, r10{10}, r11{11}, r12{12}, r13{13}, r14{14}, r15{15},
    r16{16}, r17{17}, r18{18}, r19{19}, r20{20}, r21{21}, r22{22}, r23{23},
    r24{24}, r25{25}, r26{26}, r27{27}, r28{28}, r29{29}, r30{30}, r31{31};
inline constexpr V v0{0}, v1{1}, v2{2}, v3{3}, v4{4}, v5{5}, v6{6}, v7{7},
    v8{8}, v9{9}, v10{10}, v11{11}, v12{12}, v13{13}, v14{14}, v15{15},
    v16{16}, v17{17}, v18{18}, v19{19}, v20{20}, v21{21}, v22{22}, v23{23},
    v24{24}, v25{25}, v26{26}, v27{27}, v28{28}, v29{29}, v30{30}, v31{31};
inline constexpr P p0{0}, p1{1}, p2{2}, p3{3}, p4{4}, p5{5}, p6{6}, p7{7};

enum Slot : uint8_t { S0 = 0, S1 = 1, LS = 2, FMA = 3, ALU = 4 };

// A label marks a word address. Branch offsets and loop ends that name a
// label are patched when the program is finished.
class Label {
 public:
  bool bound() const { return address_ >= 0; }
  uint32_t address() const { return static_cast<uint32_t>(address_); }

 private:
  friend class Program;
  int64_t address_ = -1;
  int id_ = -1;
};

enum class Fixup : uint8_t { none, off7, off12, last10, ext };

// One syllable with its optional extension word. The slot and the opcode are
// kept apart from the argument bits so that illegal bundles can be built by
// editing them.
struct Syl {
  uint8_t slot = 0;
  uint8_t op = 0;
  uint32_t args = 0;          // bits 20:0
  bool has_ext = false;
  uint32_t ext = 0;
  Label* target = nullptr;    // resolved by Program::finish
  Fixup fixup = Fixup::none;

  Syl& when(P p);             // scalar guard: p[0] set
  Syl& unless(P p);           // scalar guard: p[0] clear
  Syl& pred(P p);             // vector predicate
  Syl& with_ext(uint32_t word);
  Syl& far();                 // put a label offset in an extension word
  uint32_t word(bool end) const;
};

// SCALAR OPS (S0 or S1)
Syl nop();
Syl add(R rd, R rs1, R rs2);
Syl sub(R rd, R rs1, R rs2);
Syl and_(R rd, R rs1, R rs2);
Syl or_(R rd, R rs1, R rs2);
Syl xor_(R rd, R rs1, R rs2);
Syl sll(R rd, R rs1, R rs2);
Syl srl(R rd, R rs1, R rs2);
Syl sra(R rd, R rs1, R rs2);
Syl slt(R rd, R rs1, R rs2);
Syl sltu(R rd, R rs1, R rs2);
Syl seq(R rd, R rs1, R rs2);
Syl sne(R rd, R rs1, R rs2);
Syl sel(R rd, R rs1, R rs2, P p);   // p0 to p3
Syl min(R rd, R rs1, R rs2);
Syl max(R rd, R rs1, R rs2);
Syl mul(R rd, R rs1, R rs2);
Syl mulh(R rd, R rs1, R rs2);
Syl mulhu(R rd, R rs1, R rs2);
Syl mulhsu(R rd, R rs1, R rs2);

// Immediates outside the signed 7-bit range take an extension word.
Syl addi(R rd, R rs1, int32_t imm);
Syl andi(R rd, R rs1, int32_t imm);
Syl ori(R rd, R rs1, int32_t imm);
Syl xori(R rd, R rs1, int32_t imm);
Syl slli(R rd, R rs1, int32_t imm);
Syl srli(R rd, R rs1, int32_t imm);
Syl srai(R rd, R rs1, int32_t imm);
Syl slti(R rd, R rs1, int32_t imm);
Syl sltiu(R rd, R rs1, int32_t imm);
Syl lui(R rd, uint32_t value);

// CONTROL OPS (S0 only)
Syl beq(R rs1, R rs2, Label& target);
Syl bne(R rs1, R rs2, Label& target);
Syl blt(R rs1, R rs2, Label& target);
Syl bge(R rs1, R rs2, Label& target);
Syl bltu(R rs1, R rs2, Label& target);
Syl bgeu(R rs1, R rs2, Label& target);
Syl branch(uint8_t op, R rs1, R rs2, int32_t offset);   // raw word offset
Syl jal(R rd, Label& target);
Syl jal(R rd, int32_t offset);
Syl jr(R rs1);
Syl loop(unsigned level, R count, Label& last_bundle);
Syl loopi(unsigned level, uint32_t count, Label& last_bundle);
Syl loop_raw(uint8_t op, unsigned level, unsigned count_or_rs, uint32_t last);
Syl cfg(unsigned group, unsigned field, R rs1);
Syl cfgi(unsigned group, unsigned field, uint32_t value);
Syl rdcfg(R rd, unsigned group, unsigned field);
Syl dma_go(R rd, unsigned channel);
Syl dma_wait(R rd, unsigned channel);
Syl done();
Syl csr_pop(R rd);
Syl commit();

// LS OPS
Syl vld(V vd, R rs, int32_t imm);       // imm in 16-bit elements, or ext bytes
Syl vst(V vd, R rs, int32_t imm);
Syl vld_ext(V vd, R rs, int32_t byte_offset);
Syl vst_ext(V vd, R rs, int32_t byte_offset);
Syl vld_s(V vd, unsigned stream);
Syl vst_s(V vd, unsigned stream);
Syl vlds(V vd, R rs, R rt);
Syl vsts(V vd, R rs, R rt);
Syl vgather(V vd, R rs, V vb);
Syl vscatter(V vd, R rs, V vb);
Syl vldc(V vd, unsigned stream);
Syl vsync();
Syl lb(R rd, R rs, int32_t imm);
Syl lbu(R rd, R rs, int32_t imm);
Syl lh(R rd, R rs, int32_t imm);
Syl lhu(R rd, R rs, int32_t imm);
Syl lw(R rd, R rs, int32_t imm);
Syl sb(R rt, R rs, int32_t imm);
Syl sh(R rt, R rs, int32_t imm);
Syl sw(R rt, R rs, int32_t imm);
Syl vgather_csr(V vd, R rs);
Syl vscatter_csr(V vd, R rs);

// FMA OPS
Syl fma_h(V vd, V va, V vb);
Syl fms_h(V vd, V va, V vb);
Syl fnma_h(V vd, V va, V vb);
Syl fnms_h(V vd, V va, V vb);
Syl fmul_h(V vd, V va, V vb);
Syl fadd_h(V vd, V va, V vb);
Syl fsub_h(V vd, V va, V vb);
Syl fma_s(V vd, V va, V vb);
Syl fms_s(V vd, V va, V vb);
Syl fnma_s(V vd, V va, V vb);
Syl fnms_s(V vd, V va, V vb);
Syl fmul_s(V vd, V va, V vb);
Syl fadd_s(V vd, V va, V vb);
Syl fsub_s(V vd, V va, V vb);
Syl fwiden(V vd, V va, unsigned high);
Syl imul(unsigned acc, V va, V vb);
Syl imac(unsigned acc, V va, V vb);
Syl imsu(unsigned acc, V va, V vb);
Syl fir(unsigned acc, V va, V vb, R coef);
Syl firseed(unsigned acc, V va, R coef);
Syl accrd16(V vd, unsigned acc, unsigned shift);
Syl accrd32(V vd, unsigned acc, unsigned half, unsigned shift);
Syl accclr(unsigned acc);

// ALU OPS (wide = 32-bit elements)
Syl vand(V vd, V va, V vb, bool wide = false);
Syl vor(V vd, V va, V vb, bool wide = false);
Syl vxor(V vd, V va, V vb, bool wide = false);
Syl vandn(V vd, V va, V vb, bool wide = false);
Syl vadd(V vd, V va, V vb, bool wide = false);
Syl vsub(V vd, V va, V vb, bool wide = false);
Syl vsll(V vd, V va, R amount, bool wide = false);
Syl vsrl(V vd, V va, R amount, bool wide = false);
Syl vsra(V vd, V va, R amount, bool wide = false);
Syl vslli(V vd, V va, unsigned amount, bool wide = false);
Syl vsrli(V vd, V va, unsigned amount, bool wide = false);
Syl vsrai(V vd, V va, unsigned amount, bool wide = false);
Syl vmov(V vd, V va, bool wide = false);
Syl vbcast(V vd, R rs, bool wide = false);
Syl vext(R rd, V va, unsigned index, bool wide = false);
Syl pand(P pd, P pa, P pb);
Syl por(P pd, P pa, P pb);
Syl pxor(P pd, P pa, P pb);
Syl pandn(P pd, P pa, P pb);
Syl pfroms(P pd, R rs);
Syl ptos(R rd, P pa);
Syl vfcmp_h(P pd, V va, V vb, unsigned cond);
Syl vfcmp_s(P pd, V va, V vb, unsigned cond);
Syl vicmp_h(P pd, V va, V vb, unsigned cond);
Syl vicmp_s(P pd, V va, V vb, unsigned cond);
Syl vfmin(V vd, V va, V vb, bool wide = false);
Syl vfmax(V vd, V va, V vb, bool wide = false);
Syl vimin(V vd, V va, V vb, bool wide = false);
Syl vimax(V vd, V va, V vb, bool wide = false);
Syl vfabs(V vd, V va, bool wide = false);
Syl vfneg(V vd, V va, bool wide = false);
Syl vcvt(V vd, V va, unsigned kind);
Syl vperm(V vd, V va, V vb);
Syl vblane(V vd, V va, unsigned index);
Syl vrot(V vd, V va, unsigned amount);
Syl vslide(V vd, V va, unsigned amount);
Syl vziplo(V vd, V va, V vb);
Syl vziphi(V vd, V va, V vb);
Syl vunzipe(V vd, V va, V vb);
Syl vunzipo(V vd, V va, V vb);
Syl vsegsum(V vd, V va, P ends, unsigned type);
Syl vsegmin(V vd, V va, P ends, unsigned type);
Syl vsegmax(V vd, V va, P ends, unsigned type);
Syl vsegclr();
Syl csr_val(V vd, P pd);
Syl jacc_row(V va);
Syl jacc_swap();
Syl jacc_rd(V vd, unsigned part);

// Any slot, opcode and argument bits, for illegal bundles.
Syl raw(uint8_t slot, uint8_t op, uint32_t args);

class Program;

// Collects the syllables of one bundle. The slot calls check ascending
// order, put() does not, and end() writes the words to the program.
class Bundle {
 public:
  explicit Bundle(Program& program) : program_(program) {}
  Bundle& s0(const Syl& syl) { return slot(S0, syl); }
  Bundle& s1(const Syl& syl) { return slot(S1, syl); }
  Bundle& ls(const Syl& syl) { return slot(LS, syl); }
  Bundle& fma(const Syl& syl) { return slot(FMA, syl); }
  Bundle& alu(const Syl& syl) { return slot(ALU, syl); }
  Bundle& put(const Syl& syl);       // no order check
  Bundle& omit_end();                // no end bit on the last syllable
  uint32_t end();                    // returns the bundle's word address

 private:
  Bundle& slot(Slot which, const Syl& syl);
  Program& program_;
  std::vector<Syl> syllables_;
  bool set_end_ = true;
};

class Program {
 public:
  Bundle bundle() { return Bundle(*this); }
  Bundle s0(const Syl& syl) { return Bundle(*this).s0(syl); }
  Bundle s1(const Syl& syl) { return Bundle(*this).s1(syl); }
  Bundle ls(const Syl& syl) { return Bundle(*this).ls(syl); }
  Bundle fma(const Syl& syl) { return Bundle(*this).fma(syl); }
  Bundle alu(const Syl& syl) { return Bundle(*this).alu(syl); }

  uint32_t here() const { return origin_ + static_cast<uint32_t>(words_.size()); }
  void set_origin(uint32_t word_address) { origin_ = word_address; }
  uint32_t origin() const { return origin_; }
  void bind(Label& label);
  void word(uint32_t raw);           // any word, unchecked

  // A label that lives as long as the program, for code that binds a label
  // and returns before finish() patches its uses.
  Label& label() { return labels_.emplace_back(); }

  // Patches every label use. Throws std::runtime_error on an unbound label
  // or an offset that does not fit its field.
  void finish();
  const std::vector<uint32_t>& words() const { return words_; }
  const std::vector<uint32_t>& bundle_starts() const { return starts_; }

 private:
  friend class Bundle;
  struct Use {
    size_t index;                    // word holding the field
    uint32_t bundle;                 // address the offset is counted from
    Fixup fixup;
    Label* label;
  };
  uint32_t origin_ = 0;
  std::vector<uint32_t> words_;
  std::vector<uint32_t> starts_;
  std::vector<Use> uses_;
  std::deque<Label> labels_;
};

// Mnemonic of an opcode in a slot, or nullptr where the code is undefined.
const char* mnemonic(unsigned slot, unsigned op);
std::string disassemble(uint32_t word);

}  // namespace pds::assembler
