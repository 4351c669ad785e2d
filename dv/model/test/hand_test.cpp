#include <array>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "check.h"
#include "../../asm/pds_asm.h"
#include "../pds_model.h"

using namespace pds;
using namespace pds::assembler;
using namespace pds::test;

namespace {

uint32_t element(const VReg& v, unsigned j) { return lane(v, 2 * j) | uint32_t(lane(v, 2 * j + 1)) << 16; }

VReg vector_of(const std::function<uint16_t(unsigned)>& fn) {
  VReg v{};
  for (unsigned i = 0; i < kLanes; ++i) {
    v[2 * i] = static_cast<uint8_t>(fn(i));
    v[2 * i + 1] = static_cast<uint8_t>(fn(i) >> 8);
  }
  return v;
}

VReg elements_of(const std::function<uint32_t(unsigned)>& fn) {
  return vector_of([&](unsigned i) { return static_cast<uint16_t>(fn(i / 2) >> (16 * (i % 2))); });
}

void nops(Program& p, unsigned count) {
  for (unsigned i = 0; i < count; ++i) p.s0(nop()).end();
}

void run(Model& m, Program& p) {
  p.s0(done()).end();
  p.finish();
  m.load_bank(0, 0, p.words());
  m.start(0, 0);
  for (unsigned i = 0; i < 100000 && !m.stopped(); ++i) m.step();
}

bool has_rule(const Model& m, unsigned rule) {
  for (const auto& e : m.program_errors())
    if (e.rule == rule) return true;
  return false;
}

std::string errors(const Model& m) { return m.program_errors().empty() ? "" : m.program_errors()[0].text; }

// ACCUMULATOR CHAINS
// v1 lane i = i+1, v2 = 2 everywhere, r1 = 3
void acc_setup(Model& m) {
  m.set_vreg(1, vector_of([](unsigned i) { return static_cast<uint16_t>(i + 1); }));
  m.set_vreg(2, vector_of([](unsigned) { return 2; }));
  m.set_sreg(1, 3);
}

void acc_chain_cases() {
  {
    // imul, imac, imsu and fir in consecutive bundles leave
    // 2(i+1) + (i+1)^2 - 4 + 3(i+3) in lane i
    Model m;
    acc_setup(m);
    Program p;
    p.fma(imul(0, v1, v2)).end();
    p.fma(imac(0, v1, v1)).end();
    p.fma(imsu(0, v2, v2)).end();
    p.fma(fir(0, v1, v2, r1)).end();
    nops(p, 5);
    p.fma(accrd16(v3, 0, 0)).end();
    nops(p, 5);
    run(m, p);
    check(m.program_errors().empty(), "acc chain: back-to-back imac, imsu and fir are legal", errors(m));
    check_eq(lane(m.vreg(3), 0), 8, "acc chain: lane 0");
    check_eq(lane(m.vreg(3), 4), 52, "acc chain: lane 4");
    check_eq(lane(m.vreg(3), 31), 1186, "acc chain: lane 31");
    check_eq(static_cast<uint64_t>(m.acc(0)[31]), 1186, "acc chain: accumulator lane 31");
  }
  {
    // imac right after accclr starts from zero: lane i = (i+1)^2
    Model m;
    acc_setup(m);
    Program p;
    p.fma(imul(1, v1, v2)).end();
    p.fma(accclr(1)).end();
    p.fma(imac(1, v1, v1)).end();
    p.fma(imac(1, v2, v2)).end();
    nops(p, 5);
    p.fma(accrd16(v4, 1, 0)).end();
    nops(p, 5);
    run(m, p);
    check(m.program_errors().empty(), "acc chain: imac after accclr is legal", errors(m));
    check_eq(lane(m.vreg(4), 2), 13, "acc chain: 3*3 + 2*2 after the clear");
    check_eq(lane(m.vreg(4), 9), 104, "acc chain: 10*10 + 2*2 after the clear");
  }
  {
    // the readout sees the ops of six and more bundles before it
    Model m;
    acc_setup(m);
    Program p;
    p.fma(imul(0, v1, v1)).end();
    nops(p, 5);
    p.fma(accrd16(v3, 0, 0)).end();
    nops(p, 5);
    run(m, p);
    check(m.program_errors().empty(), "acc readout: six bundles after the change is legal", errors(m));
    check_eq(lane(m.vreg(3), 5), 36, "acc readout: 6*6");
  }
  {
    Model m;
    acc_setup(m);
    Program p;
    p.fma(imul(0, v1, v1)).end();
    nops(p, 4);
    p.fma(accrd16(v3, 0, 0)).end();
    nops(p, 5);
    run(m, p);
    check(has_rule(m, 1), "acc readout: five bundles after imul is flagged");
  }
  {
    Model m;
    acc_setup(m);
    Program p;
    p.fma(imac(0, v1, v1)).end();
    p.fma(accrd32(v3, 0, 0, 0)).end();
    nops(p, 5);
    run(m, p);
    check(has_rule(m, 1), "acc readout: accrd32 in the bundle after imac is flagged");
  }
  {
    Model m;
    acc_setup(m);
    Program p;
    p.fma(accclr(1)).end();
    nops(p, 3);
    p.fma(accrd16(v3, 1, 0)).end();
    nops(p, 5);
    run(m, p);
    check(has_rule(m, 1), "acc readout: four bundles after accclr is flagged");
  }
  {
    // the rule covers the lanes read: p1 = lanes 0 to 15, p2 = lanes 16 to 31
    Model m;
    acc_setup(m);
    m.set_preg(1, 0x0000FFFF);
    m.set_preg(2, 0xFFFF0000);
    Program p;
    p.fma(imac(0, v1, v1).pred(p1)).end();
    p.fma(accrd16(v3, 0, 0).pred(p2)).end();
    p.fma(accrd32(v4, 0, 1, 0)).end();
    nops(p, 5);
    run(m, p);
    check(m.program_errors().empty(), "acc readout: lanes the recent imac left alone may be read", errors(m));
  }
  {
    Model m;
    acc_setup(m);
    m.set_preg(1, 0x0000FFFF);
    Program p;
    p.fma(imac(0, v1, v1).pred(p1)).end();
    p.fma(accrd32(v4, 0, 0, 0)).end();
    nops(p, 5);
    run(m, p);
    check(has_rule(m, 1), "acc readout: accrd32 of the lanes imac changed is flagged");
  }
  {
    // other latency rules still hold for the readout destination
    Model m;
    acc_setup(m);
    Program p;
    p.fma(accrd16(v3, 0, 0)).end();
    p.alu(vadd(v5, v3, v3)).end();
    nops(p, 5);
    run(m, p);
    check(has_rule(m, 1), "acc readout: its vector result is bound by the latency rule");
  }
}

// READOUT ROUNDING, SATURATION, PRE-ADD AND WRAP
void acc_value_cases() {
  {
    // firseed with coefficient 1 loads the lanes -3, 3, 5, 6, -6, -5
    Model m;
    const int16_t values[6] = {-3, 3, 5, 6, -6, -5};
    m.set_vreg(1, vector_of([&](unsigned i) { return static_cast<uint16_t>(values[i % 6]); }));
    m.set_sreg(1, 1);
    Program p;
    p.fma(firseed(0, v1, r1)).end();
    nops(p, 5);
    p.fma(accrd16(v3, 0, 1)).end();
    p.fma(accrd16(v4, 0, 2)).end();
    p.fma(accrd32(v5, 0, 0, 2)).end();
    nops(p, 5);
    run(m, p);
    check(m.program_errors().empty(), "readout: no latency errors", errors(m));
    check_eq(lane(m.vreg(3), 0), 0xFFFF, "readout: -3 >> 1 rounds half up to -1");
    check_eq(lane(m.vreg(3), 1), 2, "readout: 3 >> 1 rounds half up to 2");
    check_eq(lane(m.vreg(4), 2), 1, "readout: 5 >> 2 rounds to 1");
    check_eq(lane(m.vreg(4), 3), 2, "readout: 6 >> 2 rounds half up to 2");
    check_eq(lane(m.vreg(4), 4), 0xFFFF, "readout: -6 >> 2 rounds half up to -1");
    check_eq(lane(m.vreg(4), 5), 0xFFFF, "readout: -5 >> 2 rounds to -1");
    check_eq(element(m.vreg(5), 4), 0xFFFFFFFF, "readout: accrd32 -6 >> 2 is -1");
  }
  {
    // (-32768 + -32768) * -32768 = 2^31 needs the 17-bit pre-add
    Model m;
    m.set_vreg(1, vector_of([](unsigned i) { return i < 16 ? 0x8000 : 0x7FFF; }));
    m.set_sreg(1, 0x8000);
    m.set_sreg(2, 1);
    Program p;
    p.fma(fir(0, v1, v1, r1)).end();
    p.fma(fir(1, v1, v1, r2)).end();
    nops(p, 5);
    p.fma(accrd16(v3, 0, 0)).end();
    p.fma(accrd32(v4, 0, 0, 0)).end();
    p.fma(accrd32(v5, 0, 0, 1)).end();
    p.fma(accrd32(v6, 0, 1, 0)).end();
    p.fma(accrd32(v7, 1, 1, 0)).end();
    p.fma(accrd16(v8, 1, 0)).end();
    nops(p, 5);
    run(m, p);
    check(m.program_errors().empty(), "fir: no latency errors", errors(m));
    check_eq(static_cast<uint64_t>(m.acc(0)[0]), 0x80000000u, "fir: (-32768 - 32768) * -32768 is 2^31");
    check_eq(lane(m.vreg(3), 0), 0x7FFF, "fir: accrd16 saturates 2^31");
    check_eq(element(m.vreg(4), 0), 0x7FFFFFFF, "fir: accrd32 saturates 2^31");
    check_eq(element(m.vreg(5), 0), 0x40000000, "fir: accrd32 of 2^31 >> 1");
    // lanes 16 to 31: (32767 + 32767) * -32768 = -2147418112
    check_eq(element(m.vreg(6), 0), 0x80010000, "fir: accrd32 of the upper lanes");
    check_eq(element(m.vreg(7), 3), 65534, "fir: 32767 + 32767 is not wrapped to 16 bits");
    check_eq(lane(m.vreg(8), 20), 0x7FFF, "fir: accrd16 saturates 65534");
    check_eq(lane(m.vreg(8), 0), 0x8000, "fir: accrd16 saturates -65536");
  }
  {
    // 255 firs of 2^31 give 0x7F80000000, the 256th wraps to -2^39
    Model m;
    m.set_vreg(1, vector_of([](unsigned) { return 0x8000; }));
    m.set_sreg(1, 0x8000);
    Program p;
    Label body;
    p.s0(loopi(0, 255, body)).end();
    p.bind(body);
    p.fma(fir(0, v1, v1, r1)).end();
    nops(p, 5);
    p.fma(accrd32(v3, 0, 0, 8)).end();
    p.fma(fir(0, v1, v1, r1)).end();
    nops(p, 5);
    p.fma(accrd32(v4, 0, 1, 8)).end();
    p.fma(accrd32(v5, 0, 1, 31)).end();
    nops(p, 5);
    run(m, p);
    check(m.program_errors().empty(), "wrap: a one-bundle fir loop is legal", errors(m));
    check_eq(element(m.vreg(3), 0), 0x7F800000, "wrap: 255 * 2^31 >> 8");
    check_eq(static_cast<uint64_t>(m.acc(0)[7]), 0xFFFFFF8000000000ull, "wrap: 2^39 wraps to -2^39");
    check_eq(element(m.vreg(4), 15), 0x80000000, "wrap: -2^39 >> 8 is -2^31");
    check_eq(element(m.vreg(5), 15), 0xFFFFFF00, "wrap: -2^39 >> 31 is -256");
  }
}

// SHUFFLES
// v1 lane i = 0x100+i, v2 = 0x200+i, v3 (old vd of vslide) = 0x300+i,
// v4 = 31-i, plus 32 in odd lanes to exercise the index modulo
void shuffle_cases() {
  Model m;
  m.set_vreg(1, vector_of([](unsigned i) { return static_cast<uint16_t>(0x100 + i); }));
  m.set_vreg(2, vector_of([](unsigned i) { return static_cast<uint16_t>(0x200 + i); }));
  m.set_vreg(3, vector_of([](unsigned i) { return static_cast<uint16_t>(0x300 + i); }));
  m.set_vreg(12, vector_of([](unsigned i) { return static_cast<uint16_t>(0x300 + i); }));
  m.set_vreg(4, vector_of([](unsigned i) { return static_cast<uint16_t>(31 - i + 32 * (i & 1)); }));
  m.set_preg(1, 0x00000F0F);
  Program p;
  p.alu(vperm(v5, v1, v4)).end();
  p.alu(vblane(v6, v1, 7)).end();
  p.alu(vrot(v7, v1, 5)).end();
  p.alu(vslide(v3, v1, 5)).end();
  p.alu(vziplo(v8, v1, v2)).end();
  p.alu(vziphi(v9, v1, v2)).end();
  p.alu(vunzipe(v10, v1, v2)).end();
  p.alu(vunzipo(v11, v1, v2)).end();
  p.alu(vslide(v12, v1, 30).pred(p1)).end();
  nops(p, 3);
  run(m, p);
  check(m.program_errors().empty(), "shuffle: no latency errors", errors(m));
  check_eq(lane(m.vreg(5), 0), 0x11F, "vperm: lane 0 takes lane 31");
  check_eq(lane(m.vreg(5), 1), 0x11E, "vperm: index 62 is taken mod 32");
  check_eq(lane(m.vreg(5), 31), 0x100, "vperm: index 32 is lane 0");
  check_eq(lane(m.vreg(6), 0), 0x107, "vblane: lane 0");
  check_eq(lane(m.vreg(6), 31), 0x107, "vblane: lane 31");
  check_eq(lane(m.vreg(7), 0), 0x105, "vrot: lane 0");
  check_eq(lane(m.vreg(7), 26), 0x11F, "vrot: lane 26");
  check_eq(lane(m.vreg(7), 27), 0x100, "vrot: lane 27 wraps");
  check_eq(lane(m.vreg(7), 31), 0x104, "vrot: lane 31");
  check_eq(lane(m.vreg(3), 0), 0x105, "vslide: lane 0 from va");
  check_eq(lane(m.vreg(3), 26), 0x11F, "vslide: lane 26 from va");
  check_eq(lane(m.vreg(3), 27), 0x300, "vslide: lane 27 from old vd lane 0");
  check_eq(lane(m.vreg(3), 31), 0x304, "vslide: lane 31 from old vd lane 4");
  check_eq(lane(m.vreg(8), 0), 0x100, "vziplo: lane 0");
  check_eq(lane(m.vreg(8), 1), 0x200, "vziplo: lane 1");
  check_eq(lane(m.vreg(8), 2), 0x101, "vziplo: lane 2");
  check_eq(lane(m.vreg(8), 31), 0x20F, "vziplo: lane 31");
  check_eq(lane(m.vreg(9), 0), 0x110, "vziphi: lane 0");
  check_eq(lane(m.vreg(9), 1), 0x210, "vziphi: lane 1");
  check_eq(lane(m.vreg(9), 30), 0x11F, "vziphi: lane 30");
  check_eq(lane(m.vreg(9), 31), 0x21F, "vziphi: lane 31");
  check_eq(lane(m.vreg(10), 1), 0x102, "vunzipe: lane 1");
  check_eq(lane(m.vreg(10), 15), 0x11E, "vunzipe: lane 15");
  check_eq(lane(m.vreg(10), 16), 0x200, "vunzipe: lane 16");
  check_eq(lane(m.vreg(10), 31), 0x21E, "vunzipe: lane 31");
  check_eq(lane(m.vreg(11), 0), 0x101, "vunzipo: lane 0");
  check_eq(lane(m.vreg(11), 15), 0x11F, "vunzipo: lane 15");
  check_eq(lane(m.vreg(11), 16), 0x201, "vunzipo: lane 16");
  check_eq(lane(m.vreg(11), 31), 0x21F, "vunzipo: lane 31");
  check_eq(lane(m.vreg(12), 1), 0x11F, "vslide predicated: lane 1 from va lane 31");
  check_eq(lane(m.vreg(12), 2), 0x300, "vslide predicated: lane 2 from old vd lane 0");
  check_eq(lane(m.vreg(12), 9), 0x307, "vslide predicated: lane 9 from old vd lane 7");
  check_eq(lane(m.vreg(12), 4), 0x304, "vslide predicated: disabled lane 4 kept");
}

// STREAMS
// Every 16-bit word of the vector memory holds its element index.
void fill_index(Model& m) {
  for (uint32_t a = 0; a < kVmBytes; a += 2) {
    m.vm(a) = static_cast<uint8_t>(a / 2);
    m.vm(a + 1) = static_cast<uint8_t>(a / 2 >> 8);
  }
}

// Uses a stream n times with rdcfg of field 11 in the same bundle, the
// address landing in r1 to rn.
std::vector<uint32_t> addresses(const std::vector<std::pair<unsigned, uint32_t>>& config, unsigned uses,
                                std::vector<uint16_t>* first_lanes = nullptr) {
  Model m;
  fill_index(m);
  Program p;
  for (const auto& [field, value] : config) p.s0(cfgi(2, field, value)).end();
  for (unsigned k = 0; k < uses; ++k) p.s0(rdcfg(R{static_cast<uint8_t>(k + 1)}, 2, 11)).ls(vld_s(V{static_cast<uint8_t>(k + 1)}, 1)).end();
  nops(p, 4);
  run(m, p);
  check(m.program_errors().empty(), "stream: no latency errors", errors(m));
  std::vector<uint32_t> out;
  for (unsigned k = 0; k < uses; ++k) {
    out.push_back(m.sreg(k + 1));
    if (first_lanes) first_lanes->push_back(lane(m.vreg(k + 1), 0));
  }
  return out;
}

void stream_cases() {
  {
    std::vector<uint16_t> first;
    auto a = addresses({{0, 0}, {1, 0x1000}, {2, 3}, {3, 0x40}, {4, 2}, {5, 0x200}}, 7, &first);
    const uint32_t want[7] = {0x1000, 0x1040, 0x1080, 0x1200, 0x1240, 0x1280, 0x1000};
    for (unsigned k = 0; k < 7; ++k) check_eq(a[k], want[k], "affine 2D: use " + std::to_string(k));
    check_eq(first[3], 0x900, "affine 2D: vld.s data at 0x1200");
  }
  {
    auto a = addresses({{0, 0}, {1, 0x2000}, {2, 2}, {3, 0x10}, {4, 2}, {5, 0x100}, {6, 2}, {7, 0xFFFFF000}}, 9);
    const uint32_t want[9] = {0x2000, 0x2010, 0x2100, 0x2110, 0x1000, 0x1010, 0x1100, 0x1110, 0x2000};
    for (unsigned k = 0; k < 9; ++k) check_eq(a[k], want[k], "affine 3D: use " + std::to_string(k));
  }
  {
    auto a = addresses({{0, 0}, {1, 0x40}, {2, 100}, {3, 0xFFFFFFC0}}, 3);
    check_eq(a[1], 0x0, "affine 1D: negative stride");
    check_eq(a[2], 0x3FFC0, "affine 1D: address wraps below zero");
  }
  {
    // B = 10, L = 4 does not divide B: p = 0, 4, 8, 2, 6, 0
    std::vector<uint16_t> first;
    auto a = addresses({{0, 1}, {1, 0x3000}, {8, 10}, {9, 4}, {10, 0}}, 6, &first);
    const uint32_t want[6] = {0x3000, 0x3008, 0x3010, 0x3004, 0x300C, 0x3000};
    for (unsigned k = 0; k < 6; ++k) check_eq(a[k], want[k], "circular L=4 B=10: use " + std::to_string(k));
    check_eq(first[2], 0x1808, "circular L=4 B=10: vld.s data at element 8");
  }
  {
    // B = 6, L = 14 is reduced to 2: p = 1, 3, 5, 1
    auto a = addresses({{0, 1}, {1, 0x3000}, {8, 6}, {9, 14}, {10, 1}}, 4);
    const uint32_t want[4] = {0x3002, 0x3006, 0x300A, 0x3002};
    for (unsigned k = 0; k < 4; ++k) check_eq(a[k], want[k], "circular L=14 B=6: use " + std::to_string(k));
  }
  {
    // B = 8, L = 2 divides B: p = 6, 0, 2
    auto a = addresses({{0, 1}, {1, 0x3000}, {8, 8}, {9, 2}, {10, 6}}, 3);
    const uint32_t want[3] = {0x300C, 0x3000, 0x3004};
    for (unsigned k = 0; k < 3; ++k) check_eq(a[k], want[k], "circular L=2 B=8: use " + std::to_string(k));
  }
  {
    // vldc with B = 10, L = 3, p = 2: lane i is element (2 + 3i) mod 10, and
    // the pointer steps by L once per use
    Model m;
    fill_index(m);
    Program p;
    p.s0(cfgi(2, 0, 1)).end();
    p.s0(cfgi(2, 1, 0x3000)).end();
    p.s0(cfgi(2, 8, 10)).end();
    p.s0(cfgi(2, 9, 3)).end();
    p.s0(cfgi(2, 10, 2)).end();
    p.ls(vldc(v1, 1)).end();
    p.ls(vldc(v2, 1)).end();
    p.s0(rdcfg(r1, 2, 10)).end();
    p.s0(cfgi(2, 1, 0x3000)).end();
    p.s0(rdcfg(r2, 2, 10)).ls(vldc(v3, 1)).end();
    nops(p, 2);
    run(m, p);
    check(m.program_errors().empty(), "vldc: no latency errors", errors(m));
    check_eq(lane(m.vreg(1), 0), 0x1802, "vldc: lane 0 is element 2");
    check_eq(lane(m.vreg(1), 1), 0x1805, "vldc: lane 1 is element 5");
    check_eq(lane(m.vreg(1), 3), 0x1801, "vldc: lane 3 is element 1");
    check_eq(lane(m.vreg(1), 31), 0x1805, "vldc: lane 31 is element 95 mod 10");
    check_eq(lane(m.vreg(2), 0), 0x1805, "vldc: second use starts at p + L");
    check_eq(lane(m.vreg(2), 2), 0x1801, "vldc: second use lane 2 is element 11 mod 10");
    check_eq(m.sreg(1), 8, "vldc: two uses step the pointer by 2L");
    check_eq(m.sreg(2), 2, "stream: a field write reloads the pointer from field 10");
    check_eq(lane(m.vreg(3), 0), 0x1802, "stream: the use after a reload starts at field 10");
  }
  {
    // B = 7, L = 10 > B: lane i is element (1 + 10i) mod 7
    Model m;
    fill_index(m);
    Program p;
    p.s0(cfgi(3, 0, 1)).end();
    p.s0(cfgi(3, 1, 0x100)).end();
    p.s0(cfgi(3, 8, 7)).end();
    p.s0(cfgi(3, 9, 10)).end();
    p.s0(cfgi(3, 10, 1)).end();
    p.ls(vldc(v1, 2)).end();
    p.s0(rdcfg(r1, 3, 10)).end();
    nops(p, 1);
    run(m, p);
    check_eq(lane(m.vreg(1), 1), 0x80 + 4, "vldc L>B: lane 1 is element 11 mod 7");
    check_eq(lane(m.vreg(1), 2), 0x80 + 0, "vldc L>B: lane 2 is element 21 mod 7");
    check_eq(lane(m.vreg(1), 5), 0x80 + 2, "vldc L>B: lane 5 is element 51 mod 7");
    check_eq(m.sreg(1), 4, "vldc L>B: pointer 1 + 3");
  }
}

// CONVERSIONS
// fp16 2.5 (0x4100) and -2.5 (0xC100) to int16 in each mode
void convert_cases() {
  const uint32_t mode_count = 5;
  const uint16_t plus[5] = {2, 2, 2, 3, 3};
  const uint16_t minus[5] = {0xFFFE, 0xFFFE, 0xFFFD, 0xFFFE, 0xFFFD};
  for (uint32_t rm = 0; rm < mode_count; ++rm) {
    Model m;
    const uint16_t inputs[6] = {0x4100, 0xC100, 0x7BFF, 0x7E00, 0xFC00, 0x3400};
    m.set_vreg(1, vector_of([&](unsigned i) { return inputs[i % 6]; }));
    Program p;
    p.s0(cfgi(0, 0, rm)).end();
    p.alu(vcvt(v2, v1, 3)).end();
    nops(p, 3);
    run(m, p);
    std::string mode = " mode " + std::to_string(rm);
    check_eq(lane(m.vreg(2), 0), plus[rm], "vcvt fp16 to int16: 2.5" + mode);
    check_eq(lane(m.vreg(2), 1), minus[rm], "vcvt fp16 to int16: -2.5" + mode);
    check_eq(lane(m.vreg(2), 2), 0x7FFF, "vcvt fp16 to int16: 65504 saturates" + mode);
    check_eq(lane(m.vreg(2), 3), 0x7FFF, "vcvt fp16 to int16: NaN gives the largest value" + mode);
    check_eq(lane(m.vreg(2), 4), 0x8000, "vcvt fp16 to int16: -inf saturates" + mode);
    check_eq(m.fp_status(), 9, "vcvt fp16 to int16: invalid and inexact" + mode);
  }
  {
    // only the out-of-range lanes: invalid, never inexact
    Model m;
    m.set_vreg(1, vector_of([](unsigned i) { return i % 2 ? 0x7BFF : 0x7E00; }));
    Program p;
    p.alu(vcvt(v2, v1, 3)).end();
    nops(p, 3);
    run(m, p);
    check_eq(m.fp_status(), 8, "vcvt fp16 to int16: out of range raises invalid only");
  }
  {
    // int16 2049 rounds to 2048 (0x6800) or 2050 (0x6801), and fp32 65536 overflows fp16
    const uint16_t from_int[5] = {0x6800, 0x6800, 0x6800, 0x6801, 0x6801};
    const uint16_t narrow[5] = {0x7C00, 0x7BFF, 0x7BFF, 0x7C00, 0x7C00};
    for (uint32_t rm = 0; rm < mode_count; ++rm) {
      Model m;
      m.set_vreg(1, vector_of([](unsigned) { return 2049; }));
      m.set_vreg(3, elements_of([](unsigned) { return 0x47800000u; }));
      m.set_vreg(4, vector_of([](unsigned) { return 0x5555; }));
      Program p;
      p.s0(cfgi(0, 0, rm)).end();
      p.alu(vcvt(v2, v1, 4)).end();
      p.alu(vcvt(v4, v3, 2)).end();
      nops(p, 4);
      run(m, p);
      std::string mode = " mode " + std::to_string(rm);
      check_eq(lane(m.vreg(2), 7), from_int[rm], "vcvt int16 to fp16: 2049" + mode);
      check_eq(lane(m.vreg(4), 15), narrow[rm], "vcvt fp32 to fp16: 65536" + mode);
      check_eq(lane(m.vreg(4), 16), 0x5555, "vcvt fp32 to fp16: lane 16 not written" + mode);
      check_eq(m.fp_status(), 5, "vcvt: overflow and inexact" + mode);
    }
  }
  {
    // fp16 lanes 16 to 31 to fp32, a signalling NaN raising invalid
    Model m;
    m.set_vreg(1, vector_of([](unsigned i) { return i == 17 ? 0x7C01 : i == 16 ? 0x0001 : 0x3C00; }));
    Program p;
    p.alu(vcvt(v2, v1, 1)).end();
    nops(p, 3);
    run(m, p);
    check_eq(element(m.vreg(2), 0), 0x33800000, "vcvt fp16 to fp32: smallest subnormal is exact");
    check_eq(element(m.vreg(2), 1), 0x7FC00000, "vcvt fp16 to fp32: canonical NaN");
    check_eq(element(m.vreg(2), 2), 0x3F800000, "vcvt fp16 to fp32: 1.0");
    check_eq(m.fp_status(), 8, "vcvt fp16 to fp32: signalling NaN raises invalid only");
  }
}

// ROUNDING MODE IN THE SAME BUNDLE
void rounding_cases() {
  // 1 + 2^-11 is a tie in fp16: to even 1.0 (0x3C00), toward plus 0x3C01
  Model m;
  m.set_vreg(1, vector_of([](unsigned) { return 0x3C00; }));
  m.set_vreg(2, vector_of([](unsigned) { return 0x1000; }));
  Program p;
  p.s0(cfgi(0, 0, 3)).fma(fadd_h(v3, v1, v2)).end();
  p.fma(fadd_h(v4, v1, v2)).end();
  nops(p, 6);
  run(m, p);
  check(m.program_errors().empty(), "rounding: no latency errors", errors(m));
  check_eq(lane(m.vreg(3), 0), 0x3C00, "rounding: a cfg in the same bundle does not apply");
  check_eq(lane(m.vreg(4), 0), 0x3C01, "rounding: the cfg applies from the next bundle");
}

// SEGMENTED SUM ACROSS TWO VECTORS
void segmented_cases() {
  // With every lane 1.0 and a segment end at lane 3, the carry holds 28.0,
  // which joins lane 0 of the second vector to give 29.0 (0x4F40).
  Model m;
  m.set_vreg(1, vector_of([](unsigned) { return 0x3C00; }));
  m.set_preg(1, 1u << 3);
  m.set_preg(2, 1u << 0);
  Program p;
  p.alu(vsegclr()).end();
  nops(p, 1);
  p.alu(vsegsum(v2, v1, p1, 2)).end();
  nops(p, 7);
  p.alu(vsegsum(v3, v1, p2, 2)).end();
  nops(p, 7);
  run(m, p);
  check(m.program_errors().empty(), "segsum fp16: no latency errors", errors(m));
  check_eq(lane(m.vreg(2), 3), 0x4400, "segsum fp16: lanes 0 to 3 give 4.0");
  check_eq(lane(m.vreg(3), 0), 0x4F40, "segsum fp16: carry of 28.0 plus lane 0");
  check_eq(lane(m.vreg(3), 1), 0, "segsum fp16: a lane that is not an end is not written");
}

// SEGMENTED SUM OVER FOUR VECTORS, AT THE CARRY-TO-CARRY LATENCY
void segmented_chain_cases() {
  // Only lane 0 is enabled. Three vectors without an end hold 2048, 1 and 1,
  // and the fourth ends at lane 0 with 1. The carry goes (-, 2048), (2048, 1),
  // (1, 2048 + 1 = 2048), and the end lane takes (1 + 1) + 2048 = 2050 (0x6801).
  // Adding in vector order would round to 2048 at every step.
  Model m;
  m.set_vreg(1, vector_of([](unsigned) { return 0x6800; }));
  m.set_vreg(2, vector_of([](unsigned) { return 0x3C00; }));
  m.set_preg(1, 1u);
  m.set_preg(2, 0u);
  Program p;
  p.alu(vsegclr()).end();
  p.alu(vsegsum(v3, v1, p2, 2).pred(p1)).end();
  nops(p, 2);
  p.alu(vsegsum(v4, v2, p2, 2).pred(p1)).end();
  nops(p, 2);
  p.alu(vsegsum(v5, v2, p2, 2).pred(p1)).end();
  nops(p, 2);
  p.alu(vsegsum(v6, v2, p1, 2).pred(p1)).end();
  p.alu(vsegsum(v7, v2, p1, 2).pred(p1)).end();
  nops(p, 15);
  run(m, p);
  check(m.program_errors().empty(), "segsum chain: no latency errors", errors(m));
  check_eq(lane(m.vreg(6), 0), 0x6801, "segsum chain: (first + head) + second");
  check_eq(lane(m.vreg(7), 0), 0x3C00, "segsum chain: the closing op left the carry empty");
  check_eq(m.fp_status() & 1u, 1u, "segsum chain: the rounded carry add raises inexact");
}

// CARRY-TO-CARRY LATENCY
// An op that continues an open segment must come three bundles after the op
// that left it, for every element type. An empty carry (after vsegclr, or
// after a vector whose last lane is an end) binds nothing.
void carry_latency_cases() {
  for (unsigned type = 0; type < 4; ++type) {
    for (unsigned gap = 1; gap <= 3; ++gap) {
      Model m;
      m.set_vreg(1, vector_of([](unsigned i) { return 0x3C00 + i; }));
      m.set_preg(1, 0u);
      m.set_preg(2, 1u);
      Program p;
      p.alu(vsegclr()).end();
      p.alu(vsegsum(v3, v1, p1, type)).end();
      nops(p, gap - 1);
      p.alu(vsegmax(v4, v1, p2, type)).end();
      nops(p, 15);
      run(m, p);
      std::string name = "carry latency, type " + std::to_string(type) + ", " + std::to_string(gap) + " bundles";
      check(has_rule(m, 1) == (gap < 3), name + (gap < 3 ? ": flagged" : ": legal"), errors(m));
    }
  }
  {
    Model m;
    m.set_vreg(1, vector_of([](unsigned) { return 0x3C00; }));
    m.set_preg(1, 0u);
    m.set_preg(2, 0x80000000u);
    Program p;
    p.alu(vsegclr()).end();
    p.alu(vsegsum(v3, v1, p1, 2)).end();
    p.alu(vsegclr()).end();
    p.alu(vsegsum(v4, v1, p2, 2)).end();
    p.alu(vsegsum(v5, v1, p2, 2)).end();
    nops(p, 15);
    run(m, p);
    check(m.program_errors().empty(), "carry latency: empty carries bind nothing", errors(m));
  }
}

// SEGMENTED OPS OF TWO ELEMENT TYPES
// An fp32 op with no end lane leaves a carry, and an fp16 op then meets it
// unless a vsegclr runs between them. A taken branch over the clear leaves
// the carry in place.
void segmented_type_cases() {
  auto program = [](bool clear, bool skip, uint32_t fp32_ends) {
    Model m;
    m.set_vreg(1, vector_of([](unsigned) { return 0x3C00; }));
    m.set_preg(1, 1u << 3);
    m.set_preg(2, fp32_ends);
    Program p;
    Label over;
    p.alu(vsegclr()).end();
    nops(p, 1);
    p.alu(vsegmin(v2, v1, p2, 3)).end();
    nops(p, 15);
    if (skip) p.s0(beq(r0, r0, over)).end();
    if (clear) p.alu(vsegclr()).end();
    p.bind(over);
    nops(p, 2);
    p.alu(vsegmax(v3, v1, p1, 2)).end();
    nops(p, 15);
    run(m, p);
    return m;
  };
  Model mixed = program(false, false, 0);
  check(has_rule(mixed, 5), "segmented types: an fp16 op on an fp32 carry is flagged");
  Model cleared = program(true, false, 0);
  check(cleared.program_errors().empty(), "segmented types: a vsegclr between them is legal", errors(cleared));
  Model skipped = program(true, true, 0);
  check(has_rule(skipped, 5), "segmented types: a clear skipped by a branch is flagged");
  Model empty = program(false, false, 0x8000);
  check(empty.program_errors().empty(), "segmented types: an fp32 op that ends at its last element leaves no carry",
        errors(empty));
}

// FAULT PRIORITY
unsigned cause_of(const std::function<void(Program&)>& build) {
  Model m;
  Program p;
  build(p);
  run(m, p);
  return static_cast<unsigned>(m.fault());
}

void fault_priority_cases() {
  check_eq(cause_of([](Program& p) { p.bundle().put(raw(S0, 0x10, 0)).put(raw(S0, 0, 0)).end(); }), 1,
           "fault priority: slot twice before an undefined opcode");
  check_eq(cause_of([](Program& p) { p.bundle().put(raw(6, 0, 0)).put(raw(S0, 0, 0)).end(); }), 1,
           "fault priority: order before a bad slot field");
  check_eq(cause_of([](Program& p) { p.bundle().put(raw(S0, 0x10, 0)).put(raw(LS, 0x31, 0)).end(); }), 3,
           "fault priority: undefined before reserved");
  check_eq(cause_of([](Program& p) { p.bundle().put(raw(S1, 0x3E, 0)).put(raw(S0, 0x35, 0)).end(); }), 8,
           "fault priority: cfgi without extension before order and reserved");
  check_eq(cause_of([](Program& p) { p.s0(nop()).s1(raw(S1, 0x35, 0)).end(); }), 8,
           "fault priority: cfgi without extension in S1 is cause 8");
  check_eq(cause_of([](Program& p) {
             p.word(raw(S0, 0x35, 0).word(false));
             for (int i = 0; i < 6; ++i) p.word(raw(S0, 0, 0).word(false));
           }),
           9, "fault priority: no end bit before cfgi without extension");
  check_eq(cause_of([](Program& p) { p.ls(raw(LS, 0, 0)).fma(raw(FMA, 0, 0)).alu(raw(ALU, 0, 0)).end(); }), 0,
           "fault priority: opcode 0 is a no-op in every vector slot");
}

// LOOP STATE AT START
void start_cases() {
  // The first kernel ends inside a body with level 0 active and its last
  // bundle at pc 2. A second kernel entered at pc 2 must fall through to pc 3.
  Model m;
  Program p;
  Label last;
  p.s0(loopi(0, 3, last)).end();
  p.s0(done()).end();
  p.bind(last);
  p.s0(addi(r1, r1, 1)).end();
  p.s0(done()).end();
  p.finish();
  m.load_bank(0, 0, p.words());
  m.start(0, 0);
  while (!m.stopped()) m.step();
  check(m.loops()[0].active, "start: the first kernel leaves level 0 active");
  m.start(0, 2);
  check(!m.loops()[0].active && !m.loops()[1].active && !m.loops()[2].active, "start: every level inactive");
  StepResult r;
  while (!m.stopped()) r = m.step();
  check_eq(r.pc, 3, "start: the second kernel falls through the old loop end");
}


// DMA ERROR RESPONSES
// A 512-byte row from AXI 0x1000 with the error on bytes 0x1100 to 0x11FF.
void dma_error_cases() {
  Model m;
  std::vector<uint8_t> axi(0x4000);
  for (size_t i = 0; i < axi.size(); ++i) axi[i] = static_cast<uint8_t>(i * 5 + 1);
  m.set_axi({[&axi](uint32_t a) { return axi[a % axi.size()]; }, [&axi](uint32_t a, uint8_t v) { axi[a % axi.size()] = v; },
             [](uint32_t a) { return a >= 0x1100 && a < 0x1200; }, nullptr});
  Program p;
  const uint32_t first[7] = {0x1000, 0x2000, 512, 1, 0, 0, 0};
  const uint32_t second[7] = {0x2000, 0x3000, 64, 1, 0, 0, 0};
  for (unsigned f = 0; f < 7; ++f) p.s0(cfgi(5, f, first[f])).end();
  p.s0(dma_go(r1, 2)).end();
  for (unsigned f = 0; f < 7; ++f) p.s0(cfgi(5, f, second[f])).end();
  p.s0(dma_go(r2, 2)).end();
  nops(p, 3);
  p.s0(dma_wait(r3, 2)).end();
  p.s0(dma_go(r4, 2)).end();
  nops(p, 3);
  p.s0(dma_wait(r5, 2)).end();
  p.s0(cfgi(5, 1, 0x3800)).end();
  p.s0(dma_go(r6, 1)).end();
  nops(p, 3);
  p.s0(dma_wait(r7, 1)).end();
  p.s0(done()).end();
  p.finish();
  m.load_bank(0, 0, p.words());
  m.start(0, 0);
  uint8_t second_codes = 0, late_codes = 0;
  uint64_t open_push = 0;
  for (unsigned i = 0; i < 200 && !m.stopped(); ++i) {
    // the design accepts the second push before the error arrives
    if (m.next_needs_dma_result()) m.resolve_dma(open_push, 0);
    StepResult r = m.step();
    for (const Write& w : r.writes) {
      if (w.kind != WriteKind::sreg || !w.dma_result) continue;
      open_push = r.bundle;
      if (w.index == 2) second_codes = w.allowed_codes;
      if (w.index == 4) late_codes = w.allowed_codes;
    }
  }
  check_eq(second_codes, 0x11, "dma error: a push behind a failing descriptor may be accepted or refused as stopped");
  check_eq(late_codes, 0, "dma error: a push to a stopped channel is decided at issue");
  check_eq(m.sreg(3), 1, "dma error: dma.wait on the failing channel returns 1");
  check_eq(m.sreg(4), 4, "dma error: a push to the stopped channel gets code 4");
  check_eq(m.sreg(5), 1, "dma error: dma.wait returns 1 until the host clears the error");
  check_eq(m.sreg(7), 0, "dma error: another channel is not stopped");
  check(m.dma_stopped(2) && !m.dma_stopped(1), "dma error: only the failing channel is stopped");
  check(!m.vm_undefined(0x2000) && m.vm(0x200F) == axi[0x100F], "dma error: the first beat is moved");
  check(m.vm_undefined(0x2010) && m.vm_undefined(0x21FF), "dma error: from 15 beats before the error on is undefined");
  check(!m.vm_undefined(0x3000) && m.vm(0x3000) == 0, "dma error: the queued descriptor moves nothing");
  check(m.vm(0x3800) == axi[0x2000], "dma error: another channel moves its descriptor");
  m.clear_dma_error(2);
  check(!m.dma_stopped(2), "dma error: the host clear restarts the channel");
}


// DMA PUSH CODES
// Each push is staged with cfgi and pushed to its channel, or is a dma.wait
// on the channel. Results left to timing are taken as accepted. The masks
// have bit k set for every code k the model allows.
struct PushStep {
  bool wait;
  unsigned channel;
  std::array<uint32_t, 7> fields;
};

std::vector<uint8_t> push_masks(const std::vector<PushStep>& steps, const std::function<bool(uint32_t)>& error = nullptr) {
  Model m;
  m.set_axi({[](uint32_t a) { return static_cast<uint8_t>(a * 3); }, [](uint32_t, uint8_t) {}, error, nullptr});
  Program p;
  uint8_t result = 1;
  for (const PushStep& step : steps) {
    if (step.wait) {
      nops(p, 3);
      p.s0(dma_wait(r31, step.channel)).end();
      continue;
    }
    for (unsigned f = 0; f < 7; ++f) p.s0(cfgi(5, f, step.fields[f])).end();
    p.s0(dma_go(R{result++}, step.channel)).end();
  }
  p.s0(done()).end();
  p.finish();
  m.load_bank(0, 0, p.words());
  m.start(0, 0);

  std::vector<uint8_t> masks;
  std::vector<uint64_t> open;
  for (unsigned i = 0; i < 2000 && !m.stopped(); ++i) {
    if (m.next_needs_dma_result()) {
      for (uint64_t bundle : open) m.resolve_dma(bundle, 0);
      open.clear();
    }
    StepResult r = m.step();
    for (const Write& w : r.writes) {
      if (w.kind != WriteKind::sreg || w.op != "dma.go") continue;
      masks.push_back(w.dma_result ? w.allowed_codes : static_cast<uint8_t>(1u << w.value));
      if (w.dma_result) open.push_back(r.bundle);
    }
  }
  return masks;
}

void dma_push_cases() {
  using Fields = std::array<uint32_t, 7>;
  const Fields plain = {0x1000, 0x2000, 64, 1, 0, 0, 0};

  // FIELDS OUT OF RANGE, WINDOW INSIDE MEMORY
  const std::vector<PushStep> ranges = {
      {false, 0, {0x1000, 0x10000, 0x10000, 1, 0, 0, 0}},
      {false, 0, {0x1000, 0x2000, 16, 0x10000, 0, 0, 0}},
      {false, 0, {0x1000, 0x2000, 64, 2, 0x10000, 64, 0}},
      {false, 0, {0x1000, 0x2000, 64, 2, 64, 0x10000, 0}},
      {false, 0, {0x1000, 0x2000, 0x10040, 1, 0, 0, 0}},
      {false, 0, {0x1000, 0x2000, 16, 65535, 0, 0, 0}},
      {false, 1, {0x1000, 0x4000, 65520, 2, 65520, 65520, 0}},
  };
  std::vector<uint8_t> masks = push_masks(ranges);
  check_eq(masks.size(), ranges.size(), "dma push: every push of the range cases has a result");
  const char* range_names[] = {"ROW_LEN of 65536", "ROWS of 65536", "AXI_PITCH of 65536", "VM_PITCH of 65536",
                               "ROW_LEN of 65600"};
  for (unsigned k = 0; k < 5 && k < masks.size(); ++k)
    check_eq(masks[k], 1u << 3, std::string("dma push: ") + range_names[k] + " gets exactly code 3");
  if (masks.size() == ranges.size()) {
    check_eq(masks[5], 1u << 0, "dma push: ROWS of 65535 with a window inside memory is accepted");
    check_eq(masks[6], 1u << 0, "dma push: ROW_LEN and pitches of 65520 are accepted");
  }

  // SEVERAL RULES BROKEN
  // Channel 0 holds two descriptors. The stopped channel 2 fails on the
  // error bytes at AXI 0x9000.
  const std::vector<PushStep> order = {
      {false, 0, plain},
      {false, 0, {0x1100, 0x2100, 64, 1, 0, 0, 0}},
      {false, 3, {0x1000, 0x3FF00, 0x200, 1, 0, 0, 0}},
      {false, 3, {0x1000, 0x3C008, 64, 1, 0, 0, 0}},
      {false, 0, {0x1000, 0x2200, 0, 1, 0, 0, 0}},
      {false, 0, {0x1000, kContextBase, 64, 1, 0, 0, 0}},
      {false, 1, {0x1200, 0x2020, 64, 1, 0, 0, 0}},
      {false, 2, {0x9000, 0x8000, 64, 1, 0, 0, 0}},
      {true, 2, {}},
      {false, 2, {0x1008, 0x8000, 64, 1, 0, 0, 0}},
      {false, 2, {0x1000, kContextBase, 64, 1, 0, 0, 0}},
  };
  masks = push_masks(order, [](uint32_t a) { return a >= 0x9000 && a < 0x9040; });
  check_eq(masks.size(), order.size() - 1, "dma push: every push of the order cases has a result");
  if (masks.size() == order.size() - 1) {
    check_eq(masks[2], 1u << 3, "dma push: past the end and over a context area gets exactly code 3");
    check_eq(masks[3], 1u << 3, "dma push: misaligned in a context area gets exactly code 3");
    check_eq(masks[4], 1u << 3, "dma push: ROW_LEN of zero on a full channel gets exactly code 3");
    check_eq(masks[5], 1u << 1 | 1u << 2, "dma push: a context area on a full channel gets code 1, or 2 once one finished");
    check_eq(masks[6], 1u << 0 | 1u << 2, "dma push: overlap with another channel depends on timing");
    check_eq(masks[8], 1u << 4, "dma push: misaligned to a stopped channel gets exactly code 4");
    check_eq(masks[9], 1u << 4, "dma push: a context area on a stopped channel gets exactly code 4");
  }

  // REFUSED PUSHES HOLD NOTHING
  const std::vector<PushStep> queue = {
      {false, 1, plain},
      {false, 1, {0x1008, 0x3000, 64, 1, 0, 0, 0}},
      {false, 1, {0x1000, kContextBase + 0x100, 64, 1, 0, 0, 0}},
      {false, 1, {0x1000, 0x3000, 64, 1, 0, 0, 0}},
      {false, 1, {0x1000, 0x3100, 64, 1, 0, 0, 0}},
  };
  masks = push_masks(queue);
  check_eq(masks.size(), queue.size(), "dma push: every push of the queue cases has a result");
  if (masks.size() == queue.size()) {
    check_eq(masks[0], 1u << 0, "dma push: a push to an empty channel is accepted");
    check_eq(masks[1], 1u << 3, "dma push: misaligned push refused with code 3");
    check_eq(masks[2], 1u << 2, "dma push: context area push refused with code 2");
    check_eq(masks[3], 1u << 0, "dma push: after refused pushes a channel holding one takes another");
    check_eq(masks[4], 1u << 0 | 1u << 1, "dma push: a channel holding two may be full");
  }
}
// CONFIGURATION READ-BACK
// Fields read back as written at their context-image widths.
void readback_cases() {
  Model m;
  Program p;
  p.s0(cfgi(7, 1, 0xFFFF7ABD)).end();
  p.s0(cfgi(7, 2, 0x12345677)).end();
  p.s0(cfgi(7, 3, 0x80040003)).end();
  p.s0(cfgi(7, 4, 0xBEEF0009)).end();
  p.s0(cfgi(7, 5, 0xCAFE0003)).end();
  p.s0(cfgi(7, 0, 0xFFFFFFFF)).end();
  for (unsigned f = 0; f <= 6; ++f) p.s0(rdcfg(R{static_cast<uint8_t>(1 + f)}, 7, f)).end();
  p.s0(cfgi(8, 0, 0xFFFFFFFF)).end();
  p.s0(rdcfg(r8, 8, 0)).end();
  p.s0(cfgi(0, 0, 0xFFFFFFFD)).end();
  p.s0(rdcfg(r9, 0, 0)).end();
  nops(p, 2);
  run(m, p);
  check(m.program_errors().empty(), "read-back: no program errors", errors(m));
  check_eq(m.sreg(1), 3, "read-back: walk mode 3 as written");
  check_eq(m.sreg(2), 0x37ABD, "read-back: RP_BASE at 18 bits");
  check_eq(m.sreg(3), 0x05677, "read-back: COL_BASE at 18 bits");
  check_eq(m.sreg(4), 0x00003, "read-back: VAL_BASE at 18 bits");
  check_eq(m.sreg(5), 9, "read-back: FIRST at 16 bits");
  check_eq(m.sreg(6), 3, "read-back: END at 16 bits");
  check_eq(m.sreg(7), 0, "read-back: walk status after mode 3");
  check_eq(m.sreg(8), 3, "read-back: JACC block shape 3 as written");
  check_eq(m.sreg(9), 5, "read-back: rounding mode 5 as written");
}

}  // namespace

int main() {
  acc_chain_cases();
  acc_value_cases();
  shuffle_cases();
  stream_cases();
  convert_cases();
  rounding_cases();
  segmented_cases();
  segmented_chain_cases();
  carry_latency_cases();
  segmented_type_cases();
  fault_priority_cases();
  start_cases();
  dma_error_cases();
  dma_push_cases();
  readback_cases();
  std::printf("hand: %u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
