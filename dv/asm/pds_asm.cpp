#include "pds_asm.h"

#include <cstdio>
#include <stdexcept>

namespace pds::assembler {

namespace {

// FIELDS
uint32_t field(uint32_t value, unsigned lsb, unsigned width) {
  return (value & ((1u << width) - 1)) << lsb;
}

bool fits(int64_t value, unsigned width) {
  int64_t low = -(int64_t(1) << (width - 1));
  int64_t high = (int64_t(1) << (width - 1)) - 1;
  return value >= low && value <= high;
}

Syl make(uint8_t slot, uint8_t op, uint32_t args) {
  Syl s;
  s.slot = slot;
  s.op = op;
  s.args = args & 0x1FFFFF;
  return s;
}

Syl scalar_r(uint8_t op, unsigned rd, unsigned rs1, unsigned rs2, unsigned aux = 0) {
  return make(S0, op, field(rd, 12, 5) | field(rs1, 7, 5) | field(rs2, 2, 5) | field(aux, 0, 2));
}

Syl scalar_i(uint8_t op, unsigned rd, unsigned rs1, int32_t imm) {
  Syl s = make(S0, op, field(rd, 12, 5) | field(rs1, 7, 5));
  if (fits(imm, 7)) {
    s.args |= field(static_cast<uint32_t>(imm), 0, 7);
  } else {
    s.has_ext = true;
    s.ext = static_cast<uint32_t>(imm);
  }
  return s;
}

Syl branch_to(uint8_t op, unsigned rs1, unsigned rs2, Label& target) {
  Syl s = make(S0, op, field(rs1, 12, 5) | field(rs2, 7, 5));
  s.target = &target;
  s.fixup = Fixup::off7;
  return s;
}

Syl vec(uint8_t slot, uint8_t op, unsigned vd, unsigned va, unsigned vb, unsigned sub) {
  return make(slot, op, field(vd, 13, 5) | field(va, 8, 5) | field(vb, 3, 5) | field(sub, 0, 3));
}

Syl mem(uint8_t op, unsigned data, unsigned base, int32_t imm) {
  Syl s = make(LS, op, field(data, 13, 5) | field(base, 8, 5));
  if (fits(imm, 8)) {
    s.args |= field(static_cast<uint32_t>(imm), 0, 8);
  } else {
    s.has_ext = true;
    s.ext = static_cast<uint32_t>(imm);
  }
  return s;
}

Syl pred_op(uint8_t op, unsigned pd, unsigned pa, unsigned pb) {
  return make(ALU, op, field(pd, 15, 3) | field(pa, 10, 3) | field(pb, 5, 3));
}

unsigned wide_bit(bool wide) { return wide ? 1 : 0; }

}  // namespace

// SYLLABLE
Syl& Syl::when(P p) {
  args = (args & ~field(0xF, 17, 4)) | field(p.n, 17, 3);
  return *this;
}

Syl& Syl::unless(P p) {
  args = (args & ~field(0xF, 17, 4)) | field(p.n, 17, 3) | field(1, 20, 1);
  return *this;
}

Syl& Syl::pred(P p) {
  args = (args & ~field(7, 18, 3)) | field(p.n, 18, 3);
  return *this;
}

Syl& Syl::with_ext(uint32_t word) {
  has_ext = true;
  ext = word;
  return *this;
}

Syl& Syl::far() {
  has_ext = true;
  if (fixup == Fixup::off7 || fixup == Fixup::off12) fixup = Fixup::ext;
  return *this;
}

uint32_t Syl::word(bool end) const {
  return field(end ? 1 : 0, 31, 1) | field(has_ext ? 1 : 0, 30, 1) | field(slot, 27, 3) |
         field(op, 21, 6) | (args & 0x1FFFFF);
}

// SCALAR OPS
Syl nop() { return make(S0, 0x00, 0); }
Syl add(R rd, R rs1, R rs2) { return scalar_r(0x01, rd.n, rs1.n, rs2.n); }
Syl sub(R rd, R rs1, R rs2) { return scalar_r(0x02, rd.n, rs1.n, rs2.n); }
Syl and_(R rd, R rs1, R rs2) { return scalar_r(0x03, rd.n, rs1.n, rs2.n); }
Syl or_(R rd, R rs1, R rs2) { return scalar_r(0x04, rd.n, rs1.n, rs2.n); }
Syl xor_(R rd, R rs1, R rs2) { return scalar_r(0x05, rd.n, rs1.n, rs2.n); }
Syl sll(R rd, R rs1, R rs2) { return scalar_r(0x06, rd.n, rs1.n, rs2.n); }
Syl srl(R rd, R rs1, R rs2) { return scalar_r(0x07, rd.n, rs1.n, rs2.n); }
Syl sra(R rd, R rs1, R rs2) { return scalar_r(0x08, rd.n, rs1.n, rs2.n); }
Syl slt(R rd, R rs1, R rs2) { return scalar_r(0x09, rd.n, rs1.n, rs2.n); }
Syl sltu(R rd, R rs1, R rs2) { return scalar_r(0x0A, rd.n, rs1.n, rs2.n); }
Syl seq(R rd, R rs1, R rs2) { return scalar_r(0x0B, rd.n, rs1.n, rs2.n); }
Syl sne(R rd, R rs1, R rs2) { return scalar_r(0x0C, rd.n, rs1.n, rs2.n); }
Syl sel(R rd, R rs1, R rs2, P p) { return scalar_r(0x0D, rd.n, rs1.n, rs2.n, p.n); }
Syl min(R rd, R rs1, R rs2) { return scalar_r(0x0E, rd.n, rs1.n, rs2.n); }
Syl max(R rd, R rs1, R rs2) { return scalar_r(0x0F, rd.n, rs1.n, rs2.n); }
Syl mul(R rd, R rs1, R rs2) { return scalar_r(0x20, rd.n, rs1.n, rs2.n); }
Syl mulh(R rd, R rs1, R rs2) { return scalar_r(0x21, rd.n, rs1.n, rs2.n); }
Syl mulhu(R rd, R rs1, R rs2) { return scalar_r(0x22, rd.n, rs1.n, rs2.n); }
Syl mulhsu(R rd, R rs1, R rs2) { return scalar_r(0x23, rd.n, rs1.n, rs2.n); }

Syl addi(R rd, R rs1, int32_t imm) { return scalar_i(0x11, rd.n, rs1.n, imm); }
Syl andi(R rd, R rs1, int32_t imm) { return scalar_i(0x13, rd.n, rs1.n, imm); }
Syl ori(R rd, R rs1, int32_t imm) { return scalar_i(0x14, rd.n, rs1.n, imm); }
Syl xori(R rd, R rs1, int32_t imm) { return scalar_i(0x15, rd.n, rs1.n, imm); }
Syl slli(R rd, R rs1, int32_t imm) { return scalar_i(0x16, rd.n, rs1.n, imm); }
Syl srli(R rd, R rs1, int32_t imm) { return scalar_i(0x17, rd.n, rs1.n, imm); }
Syl srai(R rd, R rs1, int32_t imm) { return scalar_i(0x18, rd.n, rs1.n, imm); }
Syl slti(R rd, R rs1, int32_t imm) { return scalar_i(0x19, rd.n, rs1.n, imm); }
Syl sltiu(R rd, R rs1, int32_t imm) { return scalar_i(0x1A, rd.n, rs1.n, imm); }
Syl lui(R rd, uint32_t value) { return scalar_i(0x1B, rd.n, 0, static_cast<int32_t>(value)); }

// CONTROL OPS
Syl beq(R rs1, R rs2, Label& target) { return branch_to(0x28, rs1.n, rs2.n, target); }
Syl bne(R rs1, R rs2, Label& target) { return branch_to(0x29, rs1.n, rs2.n, target); }
Syl blt(R rs1, R rs2, Label& target) { return branch_to(0x2A, rs1.n, rs2.n, target); }
Syl bge(R rs1, R rs2, Label& target) { return branch_to(0x2B, rs1.n, rs2.n, target); }
Syl bltu(R rs1, R rs2, Label& target) { return branch_to(0x2C, rs1.n, rs2.n, target); }
Syl bgeu(R rs1, R rs2, Label& target) { return branch_to(0x2D, rs1.n, rs2.n, target); }

Syl branch(uint8_t op, R rs1, R rs2, int32_t offset) {
  Syl s = make(S0, op, field(rs1.n, 12, 5) | field(rs2.n, 7, 5));
  if (fits(offset, 7)) {
    s.args |= field(static_cast<uint32_t>(offset), 0, 7);
  } else {
    s.has_ext = true;
    s.ext = static_cast<uint32_t>(offset);
  }
  return s;
}

Syl jal(R rd, Label& target) {
  Syl s = make(S0, 0x2E, field(rd.n, 12, 5));
  s.target = &target;
  s.fixup = Fixup::off12;
  return s;
}

Syl jal(R rd, int32_t offset) {
  Syl s = make(S0, 0x2E, field(rd.n, 12, 5));
  if (fits(offset, 12)) {
    s.args |= field(static_cast<uint32_t>(offset), 0, 12);
  } else {
    s.has_ext = true;
    s.ext = static_cast<uint32_t>(offset);
  }
  return s;
}

Syl jr(R rs1) { return scalar_r(0x2F, 0, rs1.n, 0); }

Syl loop(unsigned level, R count, Label& last_bundle) {
  Syl s = make(S0, 0x30, field(level, 15, 2) | field(count.n, 10, 5));
  s.target = &last_bundle;
  s.fixup = Fixup::last10;
  return s;
}

Syl loopi(unsigned level, uint32_t count, Label& last_bundle) {
  Syl s = make(S0, 0x31, field(level, 15, 2));
  if (count < 32) {
    s.args |= field(count, 10, 5);
  } else {
    s.has_ext = true;
    s.ext = count;
  }
  s.target = &last_bundle;
  s.fixup = Fixup::last10;
  return s;
}

Syl loop_raw(uint8_t op, unsigned level, unsigned count_or_rs, uint32_t last) {
  return make(S0, op, field(level, 15, 2) | field(count_or_rs, 10, 5) | field(last, 0, 10));
}

Syl cfg(unsigned group, unsigned field_index, R rs1) {
  return make(S0, 0x34, field(group, 12, 5) | field(rs1.n, 7, 5) | field(field_index, 2, 5));
}

Syl cfgi(unsigned group, unsigned field_index, uint32_t value) {
  Syl s = make(S0, 0x35, field(group, 12, 5) | field(field_index, 2, 5));
  s.has_ext = true;
  s.ext = value;
  return s;
}

Syl rdcfg(R rd, unsigned group, unsigned field_index) {
  return make(S0, 0x36, field(group, 12, 5) | field(rd.n, 7, 5) | field(field_index, 2, 5));
}

Syl dma_go(R rd, unsigned channel) { return scalar_r(0x38, rd.n, 0, 0, channel); }
Syl dma_wait(R rd, unsigned channel) { return scalar_r(0x39, rd.n, 0, 0, channel); }
Syl done() { return make(S0, 0x3C, 0); }
Syl csr_pop(R rd) { return scalar_r(0x3D, rd.n, 0, 0); }
Syl commit() { return make(S0, 0x3E, 0); }

// LS OPS
Syl vld(V vd, R rs, int32_t imm) {
  Syl s = mem(0x01, vd.n, rs.n, imm);
  if (s.has_ext) s.ext = static_cast<uint32_t>(imm) * 2;
  return s;
}

Syl vst(V vd, R rs, int32_t imm) {
  Syl s = mem(0x02, vd.n, rs.n, imm);
  if (s.has_ext) s.ext = static_cast<uint32_t>(imm) * 2;
  return s;
}

Syl vld_ext(V vd, R rs, int32_t byte_offset) {
  return make(LS, 0x01, field(vd.n, 13, 5) | field(rs.n, 8, 5)).with_ext(byte_offset);
}

Syl vst_ext(V vd, R rs, int32_t byte_offset) {
  return make(LS, 0x02, field(vd.n, 13, 5) | field(rs.n, 8, 5)).with_ext(byte_offset);
}

Syl vld_s(V vd, unsigned stream) { return make(LS, 0x03, field(vd.n, 13, 5) | field(stream, 11, 2)); }
Syl vst_s(V vd, unsigned stream) { return make(LS, 0x04, field(vd.n, 13, 5) | field(stream, 11, 2)); }
Syl vlds(V vd, R rs, R rt) { return vec(LS, 0x05, vd.n, rs.n, rt.n, 0); }
Syl vsts(V vd, R rs, R rt) { return vec(LS, 0x06, vd.n, rs.n, rt.n, 0); }
Syl vgather(V vd, R rs, V vb) { return vec(LS, 0x07, vd.n, rs.n, vb.n, 0); }
Syl vscatter(V vd, R rs, V vb) { return vec(LS, 0x08, vd.n, rs.n, vb.n, 0); }
Syl vldc(V vd, unsigned stream) { return make(LS, 0x09, field(vd.n, 13, 5) | field(stream, 11, 2)); }
Syl vsync() { return make(LS, 0x0A, 0); }
Syl lb(R rd, R rs, int32_t imm) { return mem(0x10, rd.n, rs.n, imm); }
Syl lbu(R rd, R rs, int32_t imm) { return mem(0x11, rd.n, rs.n, imm); }
Syl lh(R rd, R rs, int32_t imm) { return mem(0x12, rd.n, rs.n, imm); }
Syl lhu(R rd, R rs, int32_t imm) { return mem(0x13, rd.n, rs.n, imm); }
Syl lw(R rd, R rs, int32_t imm) { return mem(0x14, rd.n, rs.n, imm); }
Syl sb(R rt, R rs, int32_t imm) { return mem(0x18, rt.n, rs.n, imm); }
Syl sh(R rt, R rs, int32_t imm) { return mem(0x19, rt.n, rs.n, imm); }
Syl sw(R rt, R rs, int32_t imm) { return mem(0x1A, rt.n, rs.n, imm); }
Syl vgather_csr(V vd, R rs) { return vec(LS, 0x30, vd.n, rs.n, 0, 0); }
Syl vscatter_csr(V vd, R rs) { return vec(LS, 0x31, vd.n, rs.n, 0, 0); }

// FMA OPS
Syl fma_h(V vd, V va, V vb) { return vec(FMA, 0x01, vd.n, va.n, vb.n, 0); }
Syl fms_h(V vd, V va, V vb) { return vec(FMA, 0x02, vd.n, va.n, vb.n, 0); }
Syl fnma_h(V vd, V va, V vb) { return vec(FMA, 0x03, vd.n, va.n, vb.n, 0); }
Syl fnms_h(V vd, V va, V vb) { return vec(FMA, 0x04, vd.n, va.n, vb.n, 0); }
Syl fmul_h(V vd, V va, V vb) { return vec(FMA, 0x05, vd.n, va.n, vb.n, 0); }
Syl fadd_h(V vd, V va, V vb) { return vec(FMA, 0x06, vd.n, va.n, vb.n, 0); }
Syl fsub_h(V vd, V va, V vb) { return vec(FMA, 0x07, vd.n, va.n, vb.n, 0); }
Syl fma_s(V vd, V va, V vb) { return vec(FMA, 0x09, vd.n, va.n, vb.n, 0); }
Syl fms_s(V vd, V va, V vb) { return vec(FMA, 0x0A, vd.n, va.n, vb.n, 0); }
Syl fnma_s(V vd, V va, V vb) { return vec(FMA, 0x0B, vd.n, va.n, vb.n, 0); }
Syl fnms_s(V vd, V va, V vb) { return vec(FMA, 0x0C, vd.n, va.n, vb.n, 0); }
Syl fmul_s(V vd, V va, V vb) { return vec(FMA, 0x0D, vd.n, va.n, vb.n, 0); }
Syl fadd_s(V vd, V va, V vb) { return vec(FMA, 0x0E, vd.n, va.n, vb.n, 0); }
Syl fsub_s(V vd, V va, V vb) { return vec(FMA, 0x0F, vd.n, va.n, vb.n, 0); }
Syl fwiden(V vd, V va, unsigned high) { return vec(FMA, 0x10, vd.n, va.n, 0, high & 1); }
Syl imul(unsigned acc, V va, V vb) { return vec(FMA, 0x18, 0, va.n, vb.n, acc & 1); }
Syl imac(unsigned acc, V va, V vb) { return vec(FMA, 0x19, 0, va.n, vb.n, acc & 1); }
Syl imsu(unsigned acc, V va, V vb) { return vec(FMA, 0x1A, 0, va.n, vb.n, acc & 1); }
Syl fir(unsigned acc, V va, V vb, R coef) { return vec(FMA, 0x1B, coef.n, va.n, vb.n, acc & 1); }
Syl firseed(unsigned acc, V va, R coef) { return vec(FMA, 0x1C, coef.n, va.n, 0, acc & 1); }
Syl accrd16(V vd, unsigned acc, unsigned shift) { return vec(FMA, 0x1D, vd.n, 0, shift, acc & 1); }
Syl accrd32(V vd, unsigned acc, unsigned half, unsigned shift) {
  return vec(FMA, 0x1E, vd.n, 0, shift, (acc & 1) | ((half & 1) << 1));
}
Syl accclr(unsigned acc) { return vec(FMA, 0x1F, 0, 0, 0, acc & 1); }

// ALU OPS
Syl vand(V vd, V va, V vb, bool wide) { return vec(ALU, 0x01, vd.n, va.n, vb.n, wide_bit(wide)); }
Syl vor(V vd, V va, V vb, bool wide) { return vec(ALU, 0x02, vd.n, va.n, vb.n, wide_bit(wide)); }
Syl vxor(V vd, V va, V vb, bool wide) { return vec(ALU, 0x03, vd.n, va.n, vb.n, wide_bit(wide)); }
Syl vandn(V vd, V va, V vb, bool wide) { return vec(ALU, 0x04, vd.n, va.n, vb.n, wide_bit(wide)); }
Syl vadd(V vd, V va, V vb, bool wide) { return vec(ALU, 0x05, vd.n, va.n, vb.n, wide_bit(wide)); }
Syl vsub(V vd, V va, V vb, bool wide) { return vec(ALU, 0x06, vd.n, va.n, vb.n, wide_bit(wide)); }
Syl vsll(V vd, V va, R amount, bool wide) { return vec(ALU, 0x07, vd.n, va.n, amount.n, wide_bit(wide)); }
Syl vsrl(V vd, V va, R amount, bool wide) { return vec(ALU, 0x08, vd.n, va.n, amount.n, wide_bit(wide)); }
Syl vsra(V vd, V va, R amount, bool wide) { return vec(ALU, 0x09, vd.n, va.n, amount.n, wide_bit(wide)); }
Syl vslli(V vd, V va, unsigned amount, bool wide) { return vec(ALU, 0x0A, vd.n, va.n, amount, wide_bit(wide)); }
Syl vsrli(V vd, V va, unsigned amount, bool wide) { return vec(ALU, 0x0B, vd.n, va.n, amount, wide_bit(wide)); }
Syl vsrai(V vd, V va, unsigned amount, bool wide) { return vec(ALU, 0x0C, vd.n, va.n, amount, wide_bit(wide)); }
Syl vmov(V vd, V va, bool wide) { return vec(ALU, 0x0D, vd.n, va.n, 0, wide_bit(wide)); }
Syl vbcast(V vd, R rs, bool wide) { return vec(ALU, 0x0E, vd.n, rs.n, 0, wide_bit(wide)); }
Syl vext(R rd, V va, unsigned index, bool wide) { return vec(ALU, 0x0F, rd.n, va.n, index, wide_bit(wide)); }
Syl pand(P pd, P pa, P pb) { return pred_op(0x10, pd.n, pa.n, pb.n); }
Syl por(P pd, P pa, P pb) { return pred_op(0x11, pd.n, pa.n, pb.n); }
Syl pxor(P pd, P pa, P pb) { return pred_op(0x12, pd.n, pa.n, pb.n); }
Syl pandn(P pd, P pa, P pb) { return pred_op(0x13, pd.n, pa.n, pb.n); }
Syl pfroms(P pd, R rs) { return make(ALU, 0x14, field(pd.n, 15, 3) | field(rs.n, 8, 5)); }
Syl ptos(R rd, P pa) { return make(ALU, 0x15, field(rd.n, 13, 5) | field(pa.n, 10, 3)); }
Syl vfcmp_h(P pd, V va, V vb, unsigned cond) { return vec(ALU, 0x18, pd.n << 2, va.n, vb.n, cond); }
Syl vfcmp_s(P pd, V va, V vb, unsigned cond) { return vec(ALU, 0x19, pd.n << 2, va.n, vb.n, cond); }
Syl vicmp_h(P pd, V va, V vb, unsigned cond) { return vec(ALU, 0x1A, pd.n << 2, va.n, vb.n, cond); }
Syl vicmp_s(P pd, V va, V vb, unsigned cond) { return vec(ALU, 0x1B, pd.n << 2, va.n, vb.n, cond); }
Syl vfmin(V vd, V va, V vb, bool wide) { return vec(ALU, 0x1C, vd.n, va.n, vb.n, wide_bit(wide)); }
Syl vfmax(V vd, V va, V vb, bool wide) { return vec(ALU, 0x1D, vd.n, va.n, vb.n, wide_bit(wide)); }
Syl vimin(V vd, V va, V vb, bool wide) { return vec(ALU, 0x1E, vd.n, va.n, vb.n, wide_bit(wide)); }
Syl vimax(V vd, V va, V vb, bool wide) { return vec(ALU, 0x1F, vd.n, va.n, vb.n, wide_bit(wide)); }
Syl vfabs(V vd, V va, bool wide) { return vec(ALU, 0x20, vd.n, va.n, 0, wide_bit(wide)); }
Syl vfneg(V vd, V va, bool wide) { return vec(ALU, 0x21, vd.n, va.n, 0, wide_bit(wide)); }
Syl vcvt(V vd, V va, unsigned kind) { return vec(ALU, 0x22, vd.n, va.n, 0, kind); }
Syl vperm(V vd, V va, V vb) { return vec(ALU, 0x28, vd.n, va.n, vb.n, 0); }
Syl vblane(V vd, V va, unsigned index) { return vec(ALU, 0x29, vd.n, va.n, index, 0); }
Syl vrot(V vd, V va, unsigned amount) { return vec(ALU, 0x2A, vd.n, va.n, amount, 0); }
Syl vslide(V vd, V va, unsigned amount) { return vec(ALU, 0x2B, vd.n, va.n, amount, 0); }
Syl vziplo(V vd, V va, V vb) { return vec(ALU, 0x2C, vd.n, va.n, vb.n, 0); }
Syl vziphi(V vd, V va, V vb) { return vec(ALU, 0x2D, vd.n, va.n, vb.n, 0); }
Syl vunzipe(V vd, V va, V vb) { return vec(ALU, 0x2E, vd.n, va.n, vb.n, 0); }
Syl vunzipo(V vd, V va, V vb) { return vec(ALU, 0x2F, vd.n, va.n, vb.n, 0); }
Syl vsegsum(V vd, V va, P ends, unsigned type) { return vec(ALU, 0x30, vd.n, va.n, ends.n, type & 3); }
Syl vsegmin(V vd, V va, P ends, unsigned type) { return vec(ALU, 0x31, vd.n, va.n, ends.n, type & 3); }
Syl vsegmax(V vd, V va, P ends, unsigned type) { return vec(ALU, 0x32, vd.n, va.n, ends.n, type & 3); }
Syl vsegclr() { return make(ALU, 0x33, 0); }
Syl csr_val(V vd, P pd) { return vec(ALU, 0x38, vd.n, 0, pd.n << 2, 0); }
Syl jacc_row(V va) { return vec(ALU, 0x39, 0, va.n, 0, 0); }
Syl jacc_swap() { return make(ALU, 0x3A, 0); }
Syl jacc_rd(V vd, unsigned part) { return vec(ALU, 0x3B, vd.n, 0, 0, part & 3); }

Syl raw(uint8_t slot, uint8_t op, uint32_t args) { return make(slot, op, args); }

// BUNDLE
Bundle& Bundle::slot(Slot which, const Syl& syl) {
  Syl s = syl;
  s.slot = which;
  if (which != S0 && which != S1 && syl.slot != which) {
    throw std::runtime_error("syllable built for slot " + std::to_string(syl.slot) +
                             " placed in slot " + std::to_string(which));
  }
  if (!syllables_.empty() && syllables_.back().slot >= which) {
    throw std::runtime_error("slots out of ascending order");
  }
  syllables_.push_back(s);
  return *this;
}

Bundle& Bundle::put(const Syl& syl) {
  syllables_.push_back(syl);
  return *this;
}

Bundle& Bundle::omit_end() {
  set_end_ = false;
  return *this;
}

uint32_t Bundle::end() {
  if (syllables_.empty()) throw std::runtime_error("empty bundle");
  uint32_t start = program_.here();
  program_.starts_.push_back(start);
  for (size_t i = 0; i < syllables_.size(); ++i) {
    const Syl& s = syllables_[i];
    bool last = set_end_ && i + 1 == syllables_.size();
    size_t index = program_.words_.size();
    program_.words_.push_back(s.word(last));
    if (s.has_ext) program_.words_.push_back(s.ext);
    if (s.target) {
      Fixup fixup = s.fixup;
      if (s.has_ext && (fixup == Fixup::off7 || fixup == Fixup::off12)) fixup = Fixup::ext;
      size_t at = fixup == Fixup::ext ? index + 1 : index;
      program_.uses_.push_back({at, start, fixup, s.target});
    }
  }
  syllables_.clear();
  return start;
}

// PROGRAM
void Program::bind(Label& label) { label.address_ = here(); }

void Program::word(uint32_t raw_word) { words_.push_back(raw_word); }

void Program::finish() {
  for (const Use& use : uses_) {
    if (!use.label->bound()) throw std::runtime_error("unbound label");
    int64_t offset = static_cast<int64_t>(use.label->address()) - use.bundle;
    uint32_t& w = words_[use.index];
    switch (use.fixup) {
      case Fixup::off7:
        if (!fits(offset, 7)) throw std::runtime_error("branch offset out of range");
        w = (w & ~0x7Fu) | field(static_cast<uint32_t>(offset), 0, 7);
        break;
      case Fixup::off12:
        if (!fits(offset, 12)) throw std::runtime_error("jump offset out of range");
        w = (w & ~0xFFFu) | field(static_cast<uint32_t>(offset), 0, 12);
        break;
      case Fixup::last10:
        if (offset < 0 || offset > 1023) throw std::runtime_error("loop end out of range");
        w = (w & ~0x3FFu) | static_cast<uint32_t>(offset);
        break;
      case Fixup::ext:
        w = static_cast<uint32_t>(offset);
        break;
      case Fixup::none:
        break;
    }
  }
}

// MNEMONICS
const char* mnemonic(unsigned slot, unsigned op) {
  static const char* scalar[64] = {
      "nop", "add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt", "sltu", "seq", "sne",
      "sel", "min", "max", nullptr, "addi", nullptr, "andi", "ori", "xori", "slli", "srli", "srai",
      "slti", "sltiu", "lui", nullptr, nullptr, nullptr, nullptr, "mul", "mulh", "mulhu", "mulhsu",
      nullptr, nullptr, nullptr, nullptr, "beq", "bne", "blt", "bge", "bltu", "bgeu", "jal", "jr",
      "loop", "loopi", nullptr, nullptr, "cfg", "cfgi", "rdcfg", nullptr, "dma.go", "dma.wait",
      nullptr, nullptr, "done", "csr.pop", "commit", "reserved"};
  static const char* ls[64] = {
      "nop", "vld", "vst", "vld.s", "vst.s", "vlds", "vsts", "vgather", "vscatter", "vldc", "vsync",
      nullptr, nullptr, nullptr, nullptr, nullptr, "lb", "lbu", "lh", "lhu", "lw", nullptr, nullptr,
      nullptr, "sb", "sh", "sw", nullptr, nullptr, nullptr, nullptr, nullptr, nullptr, nullptr,
      nullptr, nullptr, nullptr, nullptr, nullptr, nullptr, nullptr, nullptr, nullptr, nullptr,
      nullptr, nullptr, nullptr, nullptr, "vgather.csr", "vscatter.csr", "reserved", "reserved"};
  static const char* fmaops[64] = {
      "nop", "fma.h", "fms.h", "fnma.h", "fnms.h", "fmul.h", "fadd.h", "fsub.h", nullptr, "fma.s",
      "fms.s", "fnma.s", "fnms.s", "fmul.s", "fadd.s", "fsub.s", "fwiden", nullptr, nullptr,
      nullptr, nullptr, nullptr, nullptr, nullptr, "imul", "imac", "imsu", "fir", "firseed",
      "accrd16", "accrd32", "accclr"};
  static const char* alu[64] = {
      "nop", "vand", "vor", "vxor", "vandn", "vadd", "vsub", "vsll", "vsrl", "vsra", "vslli",
      "vsrli", "vsrai", "vmov", "vbcast", "vext", "pand", "por", "pxor", "pandn", "pfroms", "ptos",
      nullptr, nullptr, "vfcmp.h", "vfcmp.s", "vicmp.h", "vicmp.s", "vfmin", "vfmax", "vimin",
      "vimax", "vfabs", "vfneg", "vcvt", nullptr, nullptr, nullptr, nullptr, nullptr, "vperm",
      "vblane", "vrot", "vslide", "vziplo", "vziphi", "vunzipe", "vunzipo", "vsegsum", "vsegmin",
      "vsegmax", "vsegclr", nullptr, nullptr, nullptr, nullptr, "csr.val", "jacc.row",
      "jacc.swap", "jacc.rd", "reserved", "reserved", "reserved", "reserved"};
  if (op >= 64) return nullptr;
  switch (slot) {
    case S0:
    case S1: return scalar[op];
    case LS: return ls[op];
    case FMA: return fmaops[op];
    case ALU: return alu[op];
  }
  return nullptr;
}

std::string disassemble(uint32_t word) {
  unsigned slot = (word >> 27) & 7;
  unsigned op = (word >> 21) & 0x3F;
  const char* name = mnemonic(slot, op);
  static const char* slots[8] = {"s0", "s1", "ls", "fma", "alu", "slot5", "slot6", "slot7"};
  char text[96];
  std::snprintf(text, sizeof text, "%s.%s args=0x%06x%s%s", slots[slot], name ? name : "undef",
                word & 0x1FFFFF, (word >> 30 & 1) ? " +ext" : "", (word >> 31) ? " ;;" : "");
  return text;
}

}  // namespace pds::assembler
