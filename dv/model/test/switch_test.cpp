#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "check.h"
#include "../../asm/pds_asm.h"
#include "../lockstep.h"
#include "../pds_model.h"

using namespace pds;
using namespace pds::assembler;
using namespace pds::test;

namespace {

constexpr uint32_t kCtrl = 0xF00;
constexpr uint32_t kStatus = 0xF04;

uint32_t field_offset(unsigned group, unsigned fieldno) { return 0x80 * group + 4 * fieldno; }

void put16(Model& m, uint32_t address, uint16_t value) {
  m.vm(address) = value & 0xFF;
  m.vm(address + 1) = value >> 8;
}

void put32(Model& m, uint32_t address, uint32_t value) {
  put16(m, address, value & 0xFFFF);
  put16(m, address + 2, value >> 16);
}

void nops(Program& p, unsigned count) {
  for (unsigned i = 0; i < count; ++i) p.s0(nop()).end();
}

std::string first_error(const Model& m) { return m.program_errors().empty() ? "" : m.program_errors()[0].text; }

bool has_rule(const Model& m, unsigned rule) {
  for (const auto& e : m.program_errors())
    if (e.rule == rule) return true;
  return false;
}

void load(Model& m, unsigned slot, Program& p) {
  p.finish();
  m.load_bank(slot, 0, p.words());
  m.set_entry(slot, 0);
}

void run_to_stop(Model& m, unsigned limit = 100000) {
  for (unsigned i = 0; i < limit && !m.stopped(); ++i) m.step();
}

uint32_t page_status(const Model& m, unsigned slot) {
  uint32_t value = 0;
  m.page_read(slot, kStatus, value);
  return value;
}

// PAGE WRITES, ARM AND WITHDRAW
void page_cases() {
  Model m;
  check(m.page_write(0, field_offset(0, 0), 1) == HostResult::okay, "page: field write accepted");
  check(m.page_write(0, field_offset(1, 10), 7) == HostResult::okay, "page: stream pointer accepted");
  check(m.page_write(0, field_offset(7, 5), 9) == HostResult::okay, "page: CSR END accepted");
  check(m.page_write(0, field_offset(8, 1), 2) == HostResult::okay, "page: JACC status accepted");
  check_eq(page_status(m, 0), 0x183, "page: written marks of groups 0, 1, 7 and 8");
  uint32_t value = 0;
  m.page_read(0, field_offset(1, 10), value);
  check_eq(value, 7, "page: reads return the page's own value");
  check_eq(page_status(m, 1), 0, "page: the other slot's page is untouched");
  m.page_read(1, field_offset(2, 8), value);
  check_eq(value, 1, "page: a stream's circular length B reads 1 after reset");

  check(m.page_write(0, field_offset(5, 0), 1) == HostResult::unmapped, "page: DMA group is not on the page");
  check(m.page_write(0, field_offset(1, 11), 1) == HostResult::unmapped, "page: stream field 11 is not on the page");
  check(m.page_write(0, field_offset(7, 6), 1) == HostResult::unmapped, "page: walk status is not on the page");
  check(m.page_write(0, 0xF08, 1) == HostResult::unmapped, "page: offset past PAGE_STATUS");

  m.page_write(0, kCtrl, 1);
  check(m.page(0).armed, "page: armed");
  check(m.page_write(0, field_offset(0, 1), 3) == HostResult::refused_armed, "page: write to an armed page refused");
  check_eq(m.err_status(), 1u << 3, "page: ERR_STATUS bit 3");
  m.page_read(0, field_offset(0, 1), value);
  check_eq(value, 0, "page: refused write has no effect");

  m.page_write(0, kCtrl, 2);
  check(!m.page(0).armed, "page: withdrawn");
  check_eq(page_status(m, 0), 2u << 16, "page: outcome withdrawn, marks cleared");

  m.page_write(0, kCtrl, 2);
  check_eq(page_status(m, 0), 2u << 16, "page: withdraw of an unarmed page does nothing");
  m.page_write(0, kCtrl, 3);
  check(!m.page(0).armed, "page: a write with both bits never arms");
}

// LIVE GROUPS OF THE RUNNING SLOT
void live_cases() {
  Model m;
  for (uint32_t a = 0; a < 0x100; a += 2) put16(m, 0x2000 + a, static_cast<uint16_t>(a));
  put32(m, 0x1000, 0);
  put32(m, 0x1004, 2);
  Program p;
  p.s0(cfgi(1, 1, 0x2000)).end();     // stream 0: affine, two elements
  p.s0(cfgi(1, 2, 2)).end();
  p.s0(cfgi(7, 1, 0x1000)).end();     // walk of one row with two nonzeros
  p.s0(cfgi(7, 3, 0x3000)).end();
  p.s0(cfgi(7, 5, 1)).end();
  p.s0(cfgi(7, 0, 1)).end();
  p.ls(vld_s(v1, 0)).end();           // bundle 6
  p.ls(vld_s(v2, 0)).end();
  p.s0(csr_pop(r1)).end();            // bundle 8
  p.s0(csr_pop(r2)).end();
  nops(p, 4);
  p.s0(done()).end();
  load(m, 0, p);
  m.start_kernel(0, true);
  for (unsigned i = 0; i < 7; ++i) m.step();

  check(m.predict_page_write(0, field_offset(1, 1)).result == HostResult::refused_live,
        "live: configured affine stream before its last element");
  check(m.page_write(0, field_offset(1, 1), 0) == HostResult::refused_live, "live: write refused");
  check_eq(m.err_status(), 1u << 4, "live: ERR_STATUS bit 4");
  check(m.page_write(1, field_offset(1, 1), 0) == HostResult::okay, "live: the other slot's page is not checked");
  check(m.page_write(0, field_offset(2, 1), 0) == HostResult::okay, "live: an unconfigured stream is not live");
  check(m.page_write(0, field_offset(0, 0), 2) == HostResult::okay, "live: group 0 is never live");
  HostPrediction walk = m.predict_page_write(0, field_offset(7, 4));
  check(walk.result == HostResult::refused_live && walk.either, "live: a walk that may run gives either outcome");

  m.step();   // second use of stream 0, its last element
  check(m.page_write(0, field_offset(1, 1), 0) == HostResult::okay, "live: affine stream past its last element");
  m.step();
  m.step();   // csr.pop after the end
  check(m.predict_page_write(0, field_offset(7, 4)).result == HostResult::okay, "live: ended walk is not live");
  run_to_stop(m);
  check(m.page_write(0, field_offset(1, 1), 0) == HostResult::okay, "live: nothing is live while idle");
}

// COMMIT
void commit_cases() {
  {
    // rounding mode and stream base from a page armed while the kernel runs
    // take effect between the commit bundle and the next
    Model m;
    Program p;
    p.s0(cfgi(2, 1, 0x4000)).end();
    p.ls(vld_s(v1, 1)).end();          // the stream's only element: no longer live
    p.s0(cfgi(0, 0, 1)).end();
    p.s0(rdcfg(r1, 0, 0)).end();
    p.s0(commit()).end();
    p.s0(rdcfg(r2, 0, 0)).end();
    p.s0(rdcfg(r3, 2, 1)).end();
    p.s0(rdcfg(r4, 2, 10)).end();
    p.s0(cfgi(0, 0, 2)).end();
    p.s0(rdcfg(r5, 0, 0)).end();
    p.s0(commit()).end();
    p.s0(rdcfg(r6, 0, 0)).end();
    p.s0(done()).end();
    load(m, 0, p);
    m.start_kernel(0, true);
    for (unsigned i = 0; i < 3; ++i) m.step();
    m.page_write(0, field_offset(0, 0), 3);
    m.page_write(0, field_offset(2, 10), 4);
    m.page_write(0, field_offset(2, 1), 0x5000);
    m.page_write(0, kCtrl, 1);
    run_to_stop(m);
    check(m.program_errors().empty(), "commit: legal program", first_error(m));
    check_eq(m.sreg(1), 1, "commit: bundles before the commit see the kernel's value");
    check_eq(m.sreg(2), 3, "commit: bundles after the commit see the page");
    check_eq(m.sreg(3), 0x5000, "commit: page stream base overwrites the kernel's");
    check_eq(m.sreg(4), 4, "commit: stream restarted at the page's pointer");
    check_eq(m.sreg(5), 2, "commit: a later cfg overwrites the page value");
    check_eq(m.sreg(6), 2, "commit: commit without an armed page does nothing");
    check_eq(page_status(m, 0), 1u << 16, "commit: outcome applied, marks cleared");
  }
  {
    // a group live at the commit is refused as a whole; the others apply
    Model m;
    Program p;
    p.s0(cfgi(1, 1, 0x2000)).end();
    p.s0(cfgi(1, 2, 8)).end();
    p.s0(commit()).end();
    p.s0(rdcfg(r1, 1, 1)).end();
    p.s0(rdcfg(r2, 1, 2)).end();
    p.s0(rdcfg(r3, 0, 0)).end();
    p.s0(done()).end();
    load(m, 0, p);
    m.page_write(0, field_offset(1, 1), 0x3000);
    m.page_write(0, field_offset(1, 2), 1);
    m.page_write(0, field_offset(0, 0), 4);
    m.start_kernel(0, true);
    m.step();
    m.step();
    m.page_write(0, kCtrl, 1);
    run_to_stop(m);
    check_eq(m.sreg(1), 0x2000, "commit refused: live stream keeps its base");
    check_eq(m.sreg(2), 8, "commit refused: and its count");
    check_eq(m.sreg(3), 4, "commit refused: group 0 applied");
    check_eq(page_status(m, 0), 1u << 16 | 1u << 21, "commit refused: outcome applied, group 1 refused");
    check_eq(m.err_status(), 1u << 4, "commit refused: ERR_STATUS bit 4");
  }
  {
    // FP flags from the page are a write of the commit bundle
    Model m;
    Program p;
    p.s0(commit()).end();
    p.s0(rdcfg(r1, 0, 1)).end();
    p.s0(done()).end();
    load(m, 0, p);
    m.start_kernel(0, true);
    m.page_write(0, field_offset(0, 1), 0xA);
    m.page_write(0, kCtrl, 1);
    StepResult r = m.step();
    bool flag_write = false;
    for (const Write& w : r.writes) flag_write = flag_write || (w.kind == WriteKind::fpstatus && w.value == 0xA);
    check(flag_write, "commit flags: FP status write expected from the commit bundle");
    run_to_stop(m);
    check_eq(m.sreg(1), 0xA, "commit flags: seen by the next bundle");
  }
  {
    // a page mode write starts a walk as a kernel cfg would
    Model m;
    put32(m, 0x1000, 0);
    put32(m, 0x1004, 3);
    Program p;
    p.s0(cfgi(7, 1, 0x1000)).end();
    p.s0(cfgi(7, 3, 0x3000)).end();
    p.s0(cfgi(7, 5, 1)).end();
    p.s0(commit()).end();
    p.s0(csr_pop(r1)).end();
    p.s0(rdcfg(r2, 7, 9)).end();
    p.s0(done()).end();
    load(m, 0, p);
    m.start_kernel(0, true);
    m.page_write(0, field_offset(7, 0), 1);
    m.page_write(0, kCtrl, 1);
    run_to_stop(m);
    check(m.program_errors().empty(), "commit walk: legal program", first_error(m));
    check_eq(m.sreg(1), 1, "commit walk: the page started the walk");
    check_eq(m.sreg(2), 1, "commit walk: row-number position");
  }
  {
    // The mode is applied after the other fields, so a page that carries
    // a descriptor and a mode starts the walk on the new descriptor.
    Model m;
    Program p;
    p.s0(commit()).end();
    p.s0(done()).end();
    load(m, 0, p);
    m.start_kernel(0, true);
    m.page_write(0, field_offset(7, 1), 0x1000);
    m.page_write(0, field_offset(7, 0), 1);
    m.page_write(0, kCtrl, 1);
    run_to_stop(m);
    check(m.program_errors().empty(), "commit walk: mode and descriptor on one page", first_error(m));
    check_eq(m.walk().running.rp_base, 0x1000, "commit walk: the walk runs on the page's descriptor");
  }
}

// STARTS AND NEXT
void start_cases() {
  {
    // a fresh start resets every group and applies the armed page
    Model m;
    Program a;
    a.s0(cfgi(0, 0, 2)).end();
    a.s0(cfgi(3, 1, 0x1234)).end();
    a.s0(cfgi(8, 0, 1)).end();
    a.s0(done()).end();
    load(m, 0, a);
    m.start_kernel(0, true);
    run_to_stop(m);
    Program b;
    b.s0(rdcfg(r1, 0, 0)).end();
    b.s0(rdcfg(r2, 3, 1)).end();
    b.s0(rdcfg(r3, 8, 0)).end();
    b.s0(rdcfg(r4, 3, 8)).end();
    b.s0(rdcfg(r5, 6, 0)).end();
    b.s0(done()).end();
    load(m, 1, b);
    m.page_write(1, field_offset(8, 0), 2);
    m.page_write(1, kCtrl, 1);
    check(m.start_kernel(1, false), "start: accepted while idle");
    run_to_stop(m);
    check_eq(m.sreg(1), 0, "start: rounding mode reset");
    check_eq(m.sreg(2), 0, "start: stream base reset");
    check_eq(m.sreg(3), 2, "start: page applied at the start");
    check_eq(m.sreg(4), 1, "start: circular length B back to 1");
    check_eq(m.sreg(5), 1, "start: active slot");
    check_eq(page_status(m, 1), 1u << 16, "start: outcome applied");
  }
  {
    // NEXT: the queued slot starts at done
    Model m;
    Program a;
    a.s0(addi(r1, r0, 5)).end();
    a.s0(addi(r1, r1, 1)).end();
    a.s0(done()).end();
    load(m, 0, a);
    Program b;
    b.s0(addi(r2, r1, 10)).end();
    b.s0(rdcfg(r3, 0, 0)).end();
    b.s0(done()).end();
    load(m, 1, b);
    m.set_entry(1, 0);
    check(!m.queue_next(1, true), "next: refused while idle");
    m.start_kernel(0, true);
    check(!m.queue_next(0, true), "next: refused for the running slot");
    m.page_write(1, field_offset(0, 0), 3);
    m.page_write(1, kCtrl, 1);
    check(m.queue_next(1, true), "next: accepted while running");
    StepResult last;
    unsigned dones = 0;
    for (unsigned i = 0; i < 20 && !m.stopped(); ++i) {
      last = m.step();
      if (last.status == StepResult::Status::done) ++dones;
      if (last.next_started) check_eq(m.active_slot(), 1, "next: slot 1 started at done");
    }
    check_eq(dones, 2, "next: both kernels ran to done");
    check_eq(m.sreg(2), 16, "next: slot 1 ran after slot 0 with its registers");
    check_eq(m.sreg(3), 3, "next: page of slot 1 applied at its start");
    check(!m.next_queued(), "next: cleared");
  }
}

// PREEMPTION
// Kernel A: an SpMV walk over three chunks in a loop (fmul, vsegsum with
// carry, vscatter.csr), INT16 accumulation and JACC rows, then a JACC-mode
// walk read block by block. Kernel B clobbers the same registers, uses its
// own rounding mode, stream, JACC blocks and walk, and stores its results.
const std::vector<uint32_t> kRowPtr = {0, 0, 3, 3, 43, 44, 44, 44, 69, 69, 69};

void matrix(Model& m, uint32_t rp, uint32_t col, uint32_t val, uint32_t x, uint16_t scale) {
  for (size_t i = 0; i < kRowPtr.size(); ++i) put32(m, rp + 4 * static_cast<uint32_t>(i), kRowPtr[i]);
  for (uint32_t k = 0; k < 69; ++k) {
    put16(m, col + 2 * k, static_cast<uint16_t>((7 * k) % 50));
    put16(m, val + 2 * k, static_cast<uint16_t>(0x3C00 + scale * k));
  }
  for (uint32_t c = 0; c < 50; ++c) put16(m, x + 2 * c, static_cast<uint16_t>(0x3800 + 3 * c));
}

struct Layout {
  uint32_t rp, col, val, x, y, out, jrp, jval;
  uint32_t mode;
};

Program kernel(const Layout& l) {
  Program p;
  Label last;
  p.s0(cfgi(0, 0, l.mode)).end();
  p.s0(cfgi(7, 1, l.rp)).end();
  p.s0(cfgi(7, 2, l.col)).end();
  p.s0(cfgi(7, 3, l.val)).end();
  p.s0(cfgi(7, 5, 10)).end();
  p.s0(cfgi(7, 0, 1)).end();
  p.s0(cfgi(1, 1, l.x)).end();
  p.s0(cfgi(1, 2, 4)).end();
  p.s0(lui(r1, l.x)).s1(lui(r2, l.y)).end();
  p.s0(lui(r3, l.out)).alu(vsegclr()).end();
  p.fma(accclr(0)).end();
  p.s0(loopi(0, 3, last)).end();
  p.ls(vgather_csr(v1, r1)).alu(csr_val(v2, p1)).end();
  p.ls(vld_s(v7, 0)).end();
  p.fma(fmul_h(v3, v1, v2)).end();
  p.fma(imac(0, v1, v2)).end();
  p.alu(jacc_row(v1)).end();
  nops(p, 3);
  p.alu(vsegsum(v4, v3, p1, 2)).end();
  nops(p, 15);
  p.bind(last);
  p.ls(vscatter_csr(v4, r2)).alu(jacc_row(v7)).end();
  p.ls(vsync()).alu(jacc_swap()).end();
  p.alu(jacc_rd(v10, 0)).end();
  p.alu(jacc_rd(v11, 1)).end();
  p.alu(jacc_rd(v12, 2)).end();
  p.alu(jacc_rd(v13, 3)).end();
  p.fma(accrd32(v14, 0, 0, 0)).end();
  nops(p, 5);
  p.ls(vst(v10, r3, 0)).end();
  p.ls(vst(v11, r3, 32)).end();
  p.ls(vst(v12, r3, 64)).end();
  p.ls(vst(v13, r3, 96)).end();
  p.ls(vst(v14, r3, -128)).end();

  // JACC-mode walk of the same row pointers with 20-byte rows
  p.s0(cfgi(7, 0, 0)).end();
  p.s0(cfgi(7, 1, l.jrp)).end();
  p.s0(cfgi(7, 3, l.jval)).end();
  p.s0(cfgi(7, 0, 2)).end();
  for (unsigned block = 0; block < 5; ++block) {
    p.s0(csr_pop(R{uint8_t(20 + block)})).end();
    for (unsigned part = 0; part < 4; ++part) p.alu(jacc_rd(V{uint8_t(16 + part)}, part)).end();
    nops(p, 5);
    for (unsigned part = 0; part < 4; ++part) {
      p.ls(vst(V{uint8_t(16 + part)}, r3, static_cast<int32_t>(256 + 32 * (4 * block + part)))).end();
    }
  }
  p.s0(rdcfg(r26, 0, 1)).end();
  p.s0(rdcfg(r27, 8, 1)).end();
  p.s0(rdcfg(r28, 7, 6)).end();
  p.s0(done()).end();
  return p;
}

void jacc_rows(Model& m, uint32_t rp, uint32_t val, unsigned seed) {
  // rows 1, 3, 4 and 7 of the same pointers: 69 JACC rows
  for (size_t i = 0; i < kRowPtr.size(); ++i) put32(m, rp + 4 * static_cast<uint32_t>(i), kRowPtr[i]);
  for (uint32_t k = 0; k < 69; ++k)
    for (unsigned e = 0; e < 10; ++e) {
      uint32_t mix = (k * 31 + e * 7 + seed * 13) % 97;
      put16(m, val + 20 * k + 2 * e, static_cast<uint16_t>((mix & 1) << 15 | (5 + mix % 20) << 10 | (mix * 37 & 0x3FF)));
    }
}

const Layout kA = {0x1000, 0x1100, 0x1200, 0x1300, 0x1400, 0x2000, 0x3000, 0x3100, 3};
const Layout kB = {0x9000, 0x9100, 0x9200, 0x9300, 0x9400, 0xA000, 0xB000, 0xB100, 1};
constexpr uint32_t kOutBytes = 0x800;   // from 256 bytes below out

void prepare(Model& m) {
  Program a = kernel(kA);
  Program b = kernel(kB);
  load(m, 0, a);
  load(m, 1, b);
  matrix(m, kA.rp, kA.col, kA.val, kA.x, 1);
  matrix(m, kB.rp, kB.col, kB.val, kB.x, 3);
  jacc_rows(m, kA.jrp, kA.jval, 1);
  jacc_rows(m, kB.jrp, kB.jval, 2);
}

struct Outcome {
  std::vector<uint8_t> memory;
  std::array<uint32_t, kNumSregs> sregs{};
  std::array<VReg, kNumVregs> vregs{};
  std::array<uint32_t, kNumPregs> pregs{};
  AccReg acc{};
  uint32_t fp_status = 0;
  uint64_t bundles = 0;
  bool clean = true;
  std::string error;
};

void capture(Model& m, Outcome& o) {
  for (unsigned i = 0; i < kNumSregs; ++i) o.sregs[i] = m.sreg(i);
  for (unsigned i = 0; i < kNumVregs; ++i) o.vregs[i] = m.vreg(i);
  for (unsigned i = 0; i < kNumPregs; ++i) o.pregs[i] = m.preg(i);
  o.acc = m.acc(0);
  o.fp_status = m.fp_status();
  o.clean = m.program_errors().empty();
  o.error = first_error(m);
}

std::vector<uint8_t> outputs(Model& m) {
  std::vector<uint8_t> bytes;
  for (const Layout* l : {&kA, &kB}) {
    for (uint32_t a = 0; a < 0x20; ++a) bytes.push_back(m.vm(l->y + a));
    for (uint32_t a = 0; a < kOutBytes; ++a) bytes.push_back(m.vm(l->out - 256 + a));
  }
  return bytes;
}

bool same_registers(const Outcome& a, const Outcome& b, std::string& where) {
  for (unsigned i = 0; i < kNumSregs; ++i)
    if (a.sregs[i] != b.sregs[i]) return where = "r" + std::to_string(i), false;
  for (unsigned i = 0; i < kNumVregs; ++i)
    if (a.vregs[i] != b.vregs[i]) return where = "v" + std::to_string(i), false;
  for (unsigned i = 0; i < kNumPregs; ++i)
    if (a.pregs[i] != b.pregs[i]) return where = "p" + std::to_string(i), false;
  if (a.acc != b.acc) return where = "acc0", false;
  if (a.fp_status != b.fp_status) return where = "FP status", false;
  return true;
}

void preemption_cases() {
  // uninterrupted runs: A alone, B alone, and both one after the other
  Outcome alone_a, alone_b, both;
  {
    Model m;
    prepare(m);
    m.start_kernel(0, true);
    run_to_stop(m);
    capture(m, alone_a);
    alone_a.bundles = m.bundles();
    check(alone_a.clean, "preempt: kernel A alone is legal", alone_a.error);
    check_eq(alone_a.sregs[28], 2, "preempt: kernel A's JACC walk ended");
    check_eq(alone_a.sregs[24], 0xFFFFFFFF, "preempt: kernel A popped every block");
  }
  {
    Model m;
    prepare(m);
    m.start_kernel(1, true);
    run_to_stop(m);
    capture(m, alone_b);
    alone_b.bundles = m.bundles();
    check(alone_b.clean, "preempt: kernel B alone is legal", alone_b.error);
  }
  {
    Model m;
    prepare(m);
    m.start_kernel(0, true);
    run_to_stop(m);
    m.start_kernel(1, true);
    run_to_stop(m);
    both.memory = outputs(m);
  }

  // one preemption at every bundle of A: B runs to done, then A resumes
  unsigned mismatches = 0;
  std::string first;
  for (uint64_t at = 0; at <= alone_a.bundles; ++at) {
    Model m;
    prepare(m);
    m.start_kernel(0, true);
    for (uint64_t i = 0; i < at && !m.stopped(); ++i) m.step();
    if (m.stopped()) break;
    bool switched = m.preempt();
    bool b_running = switched && m.active_slot() == 1;
    run_to_stop(m);
    bool a_image = m.image_valid(0);
    bool resumed = m.start_kernel(0, false);
    run_to_stop(m);
    Outcome o;
    capture(m, o);
    std::string where;
    bool ok = b_running && a_image && resumed && o.clean && outputs(m) == both.memory &&
              same_registers(o, alone_a, where) && !m.image_valid(0);
    if (!ok) {
      ++mismatches;
      if (first.empty()) first = "at bundle " + std::to_string(at) + (o.clean ? " " + where : ": " + o.error);
    }
  }
  check(mismatches == 0, "preempt: A preempted at every bundle matches the uninterrupted runs", first);

  // two preemptions: A at a, B at b, A finishes, then B resumes from its image
  mismatches = 0;
  first.clear();
  for (uint64_t a = 3; a < alone_a.bundles; a += 17)
    for (uint64_t b = 1; b < alone_b.bundles; b += 29) {
      Model m;
      prepare(m);
      m.start_kernel(0, true);
      for (uint64_t i = 0; i < a; ++i) m.step();
      m.preempt();
      for (uint64_t i = 0; i < b && !m.stopped(); ++i) m.step();
      if (m.stopped()) continue;
      m.preempt();
      bool resumed_a = m.active_slot() == 0;
      run_to_stop(m);
      Outcome after_a;
      capture(m, after_a);
      std::string where_a;
      bool a_same = same_registers(after_a, alone_a, where_a);
      m.start_kernel(1, false);
      run_to_stop(m);
      Outcome o;
      capture(m, o);
      std::string where;
      bool ok = resumed_a && a_same && o.clean && same_registers(o, alone_b, where) && outputs(m) == both.memory;
      if (!ok) {
        ++mismatches;
        if (first.empty()) {
          first = "A at " + std::to_string(a) + ", B at " + std::to_string(b) + ": " +
                  (!a_same ? "A " + where_a : o.clean ? "B " + where : o.error);
        }
      }
    }
  check(mismatches == 0, "preempt: A and B both preempted match the uninterrupted runs", first);

  {
    // refusals, context area and a fresh START that drops the image
    Model m;
    prepare(m);
    check(!m.preempt(), "preempt: refused while idle");
    m.start_kernel(0, true);
    for (unsigned i = 0; i < 20; ++i) m.step();
    m.preempt();
    check(m.image_valid(0), "preempt: slot 0 image valid");
    check(m.vm_undefined(0x3C000) && m.vm_undefined(0x3DFFF) && !m.vm_undefined(0x3E000),
          "preempt: slot 0 context area held as undefined");
    run_to_stop(m);
    m.start_kernel(0, true);
    check(!m.image_valid(0), "preempt: fresh START drops the image");
    check_eq(m.pc(), 0, "preempt: fresh START at the entry PC");
  }
}

// STAGING AND NEXT ACROSS A SWITCH
// The DMA staging descriptor is part of the image (row 38), so a resumed
// kernel reads it back and may push it without writing it again. A switch
// to the slot queued in NEXT clears NEXT.
void staging_cases() {
  Model m;
  Program a;
  a.s0(cfgi(5, 0, 0x80001000u)).end();
  a.s0(cfgi(5, 1, 0x2000)).end();
  a.s0(cfgi(5, 2, 64)).end();
  a.s0(cfgi(5, 3, 1)).end();
  a.s0(cfgi(5, 4, 0)).end();
  a.s0(cfgi(5, 5, 0)).end();
  a.s0(cfgi(5, 6, 0)).end();
  nops(a, 2);
  a.s0(rdcfg(r1, 5, 1)).end();
  a.s0(rdcfg(r2, 5, 2)).end();
  a.s0(dma_go(r3, 0)).end();
  nops(a, 4);
  a.s0(done()).end();
  load(m, 0, a);
  Program b;
  b.s0(cfgi(5, 1, 0x7000)).end();
  b.s0(done()).end();
  load(m, 1, b);
  m.start_kernel(0, true);
  for (unsigned i = 0; i < 8; ++i) m.step();
  check(m.queue_next(1, true), "staging: NEXT of slot 1 accepted");
  check(m.preempt(), "staging: preempted");
  check(!m.next_queued(), "staging: a switch to the queued slot clears NEXT");
  run_to_stop(m);
  check(m.start_kernel(0, false), "staging: resumed");
  run_to_stop(m);
  check(m.program_errors().empty(), "staging: dma.go after the resume is legal", first_error(m));
  check_eq(m.sreg(1), 0x2000, "staging: vector-memory address kept across the switch");
  check_eq(m.sreg(2), 64, "staging: row length kept across the switch");
}

// LOCK-STEP HOST EVENTS
// A second model plays the design; host events reach the engine at their
// issue counts.
void lockstep_cases() {
  auto design = std::make_unique<Model>();
  Model model;
  prepare(*design);
  prepare(model);
  Lockstep engine(model);
  design->start_kernel(0, true);
  model.start_kernel(0, true);
  uint64_t issued = 0;
  bool ok = true;
  auto feed = [&](const StepResult& r) {
    uint8_t tag = static_cast<uint8_t>(issued++);
    ok = ok && engine.issue(tag, r.pc, r.nwords);
    for (const Write& w : r.writes) {
      switch (w.kind) {
        case WriteKind::sreg: {
          static const ScalarPort ports[5] = {ScalarPort::s0, ScalarPort::s1, ScalarPort::ls, ScalarPort::alu, ScalarPort::alu};
          ok = ok && engine.sreg_write(ports[static_cast<unsigned>(w.port)], tag, w.index, w.value);
          break;
        }
        case WriteKind::vreg: {
          VectorPort port = w.port == Port::ls ? VectorPort::ls : w.port == Port::fma ? VectorPort::fma : VectorPort::alu;
          ok = ok && engine.vreg_write(port, tag, w.index, w.data, static_cast<uint32_t>(w.enables));
          break;
        }
        case WriteKind::preg: ok = ok && engine.preg_write(tag, w.index, w.value, static_cast<uint32_t>(w.enables)); break;
        case WriteKind::acc: ok = ok && engine.acc_write(tag, w.index, w.acc, static_cast<uint32_t>(w.enables)); break;
        case WriteKind::fpstatus: ok = ok && engine.fpstat(tag, w.value); break;
        case WriteKind::store: ok = ok && engine.store(tag, w.address, w.data, w.enables); break;
      }
    }
    for (const auto& f : r.flags) {
      if (f.value) ok = ok && engine.fpstat(tag, design->fp_status_landed(f.lands));
    }
    if (r.status == StepResult::Status::done) ok = ok && engine.done();
  };

  for (unsigned i = 0; i < 40; ++i) feed(design->step());
  // page write of the other slot, then a preemption at this issue count
  for (uint32_t offset : {field_offset(0, 0), kCtrl}) {
    uint32_t value = offset == kCtrl ? 1 : 4;
    HostResult result = design->page_write(1, offset, value);
    ok = ok && engine.page_write(engine.issues(), 1, offset, value, result == HostResult::okay ? 0 : 2);
  }
  design->preempt();
  ok = ok && engine.preempt(engine.issues());
  check_eq(model.rounding_mode(), 4, "lock-step: B started with its page applied");
  while (!design->stopped() && ok) feed(design->step());

  // A resumes; NEXT queues B, which starts fresh at A's done
  design->start_kernel(0, false);
  model.start_kernel(0, false);
  for (unsigned i = 0; i < 5; ++i) feed(design->step());
  bool next_ok = design->queue_next(1, true);
  ok = ok && engine.next(engine.issues(), 1, true, next_ok ? 0 : 2);
  while (!design->stopped() && ok) feed(design->step());
  ok = ok && engine.finish();
  check(ok, "lock-step: host events and switches", engine.mismatch());
  check(outputs(*design) == outputs(model), "lock-step: memory of both models");

  // a wrong response is reported
  Model other;
  Lockstep engine2(other);
  bool caught = !engine2.page_write(0, 0, field_offset(5, 0), 1, 0);
  check(caught, "lock-step: a page write the model refuses is reported", engine2.mismatch());

  // A commit's FP status reported with the next bundle's tag, before that
  // bundle issues, is taken as the commit's. A wrong value is reported.
  for (uint32_t reported : {0x6u, 0x2u}) {
    Model m;
    Program p;
    p.s0(nop()).end();
    p.s0(commit()).end();
    p.s0(rdcfg(r1, 0, 1)).end();
    p.s0(done()).end();
    load(m, 0, p);
    m.set_entry(0, 0);
    Lockstep late(m);
    m.start_kernel(0, false);
    bool fine = late.issue(0, 0, 1);
    fine = fine && late.page_write(late.issues(), 0, field_offset(0, 1), 6, 0);
    fine = fine && late.page_write(late.issues(), 0, kCtrl, 1, 0);
    fine = fine && late.issue(1, 1, 1);
    fine = fine && late.fpstat(2, reported);
    fine = fine && late.issue(2, 2, 1) && late.sreg_write(ScalarPort::s0, 2, 1, 6);
    fine = fine && late.issue(3, 3, 1) && late.done() && late.finish();
    if (reported == 6) check(fine, "lock-step: commit FP status under the next tag", late.mismatch());
    else check(!fine, "lock-step: wrong commit FP status under the next tag is reported");
  }
}

}  // namespace

// STATUS EVENTS PENDING AT A STOP
uint64_t image_bits(const Model& m, unsigned slot, unsigned row, unsigned low, unsigned width) {
  Model::ContextImage image;
  std::vector<uint8_t> seen(Model::kContextRows * Model::kContextRowBytes);
  if (!m.context_image(slot, seen, image)) return ~uint64_t(0);
  uint64_t value = 0;
  for (unsigned b = 0; b < width; ++b) {
    size_t position = static_cast<size_t>(row) * 1024 + low + b;
    value |= static_cast<uint64_t>(image.bytes[position / 8] >> (position % 8) & 1u) << b;
  }
  return value;
}

void status_pending_cases() {
  VReg largest{}, two{};
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    largest[2 * lane] = 0xFF;
    largest[2 * lane + 1] = 0x7B;
    two[2 * lane + 1] = 0x40;
  }

  // fmul.h overflows at bundle 1 and the FP status is written at bundle 4
  unsigned mismatches = 0;
  std::string first;
  for (uint64_t at = 0; at <= 16; ++at) {
    Model m;
    Program a, b;
    a.s0(cfgi(0, 1, 0)).end();
    a.fma(fmul_h(v10, v1, v2)).end();
    nops(a, 2);
    a.s0(cfgi(0, 1, 8)).end();
    nops(a, 8);
    a.s0(rdcfg(r5, 0, 1)).end();
    a.s0(done()).end();
    b.s0(done()).end();
    load(m, 0, a);
    load(m, 1, b);
    m.start_kernel(0, true);
    m.set_vreg(1, largest);
    m.set_vreg(2, two);
    for (uint64_t i = 0; i < at && !m.stopped(); ++i) m.step();
    if (m.stopped()) break;
    m.preempt();
    if (at == 2) {
      check_eq(image_bits(m, 0, 40, 704, 4), 0, "pending flags: FP status saved without the fmul.h flags");
      check_eq(image_bits(m, 0, 40, 764 + 4 * 5, 4), 5, "pending flags: fmul.h flags in entry 5");
      check_eq(image_bits(m, 0, 40, 768, 60) & ~(uint64_t(0xF) << 16), 0, "pending flags: other entries clear");
    }
    run_to_stop(m);
    m.start_kernel(0, false);
    run_to_stop(m);
    if (m.sreg(5) != 0xD || !m.program_errors().empty()) {
      ++mismatches;
      if (first.empty()) first = "stop before bundle " + std::to_string(at) + ": r5 " + std::to_string(m.sreg(5)) + " " + first_error(m);
    }
  }
  check(mismatches == 0, "pending flags: status 0xd at every stop", first);

  // a jacc.rd with no block at bundle 0, stopped after it, and a status write at bundle 2
  {
    Model m;
    Program a, b;
    a.alu(jacc_rd(v11, 0)).end();
    a.s0(nop()).end();
    a.s0(cfgi(8, 1, 2)).end();
    nops(a, 6);
    a.s0(rdcfg(r5, 8, 1)).end();
    a.s0(done()).end();
    b.s0(done()).end();
    load(m, 0, a);
    load(m, 1, b);
    m.start_kernel(0, true);
    m.step();
    m.preempt();
    check_eq(image_bits(m, 0, 31, 560, 1), 0, "pending no-block: status saved clear");
    check_eq(image_bits(m, 0, 31, 562, 5), 1u << 4, "pending no-block: set at the fifth bundle after the resume");
    run_to_stop(m);
    m.start_kernel(0, false);
    run_to_stop(m);
    check_eq(m.sreg(5), 3, "pending no-block: kept over the write after the resume");
    check(m.program_errors().empty(), "pending no-block: legal program", first_error(m));
  }
}

int main() {
  page_cases();
  live_cases();
  commit_cases();
  start_cases();
  preemption_cases();
  status_pending_cases();
  staging_cases();
  lockstep_cases();
  std::printf("switch: %u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
