#include <cstdio>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "../../asm/pds_asm.h"
#include "../pds_model.h"

using namespace pds;
using namespace pds::assembler;

namespace {

unsigned long passed = 0, failed = 0, unparsed = 0;
std::map<std::string, unsigned long> per_kind;

void report(bool ok, const std::string& kind, const std::string& line_no, const std::string& detail) {
  if (ok) {
    ++passed;
    ++per_kind[kind];
    return;
  }
  if (failed < 20) std::printf("FAIL %s line %s: %s\n", kind.c_str(), line_no.c_str(), detail.c_str());
  ++failed;
}

// PARSING
bool parse_hex(const std::string& text, uint64_t& out) {
  if (text.empty() || text.size() > 16) return false;
  size_t used = 0;
  try {
    out = std::stoull(text, &used, 16);
  } catch (...) {
    return false;
  }
  return used == text.size();
}

// A vector is written as one number, lane 31 first.
bool parse_vreg(const std::string& text, VReg& out) {
  out.fill(0);
  if (text.empty() || text.size() > 128) return false;
  for (size_t k = 0; k < text.size(); ++k) {
    char c = text[text.size() - 1 - k];
    int digit = (c >= '0' && c <= '9') ? c - '0' : (c >= 'a' && c <= 'f') ? c - 'a' + 10 : -1;
    if (digit < 0) return false;
    out[k / 2] |= static_cast<uint8_t>(digit << (4 * (k % 2)));
  }
  return true;
}

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  std::string part;
  std::istringstream in(text);
  while (std::getline(in, part, separator)) parts.push_back(part);
  return parts;
}

uint16_t lane(const VReg& v, unsigned i) { return static_cast<uint16_t>(v[2 * i] | v[2 * i + 1] << 8); }

std::string differ(const VReg& want, const VReg& got) {
  std::string text;
  char part[40];
  for (unsigned i = 0; i < kLanes; ++i)
    if (lane(want, i) != lane(got, i)) {
      std::snprintf(part, sizeof part, " lane %u want %04x got %04x", i, lane(want, i), lane(got, i));
      text += part;
      if (text.size() > 120) break;
    }
  return text;
}

std::string first_error(const Model& m) {
  return m.program_errors().empty() ? "" : "latency rule: " + m.program_errors()[0].text;
}

// One program, stepped bundle by bundle so that a case can load registers
// before the bundle that reads them.
struct Runner {
  Model m;
  Program p;
  std::vector<uint32_t> starts;
  void bundle_end(Bundle b) { starts.push_back(b.end()); }
  void nops(unsigned count) {
    for (unsigned k = 0; k < count; ++k) bundle_end(p.s0(nop()));
  }
  void load() {
    bundle_end(p.s0(done()));
    p.finish();
    m.load_bank(0, 0, p.words());
    m.start(0, 0);
  }
};

// ONE ALU OP
void alu_case(const std::vector<std::string>& f, const std::string& line_no) {
  uint64_t op, sub, imm, rm, pred, flags;
  VReg va, vb, vd, expect;
  if (f.size() != 11 || !parse_hex(f[1], op) || !parse_hex(f[2], sub) || !parse_hex(f[3], imm) ||
      !parse_hex(f[4], rm) || !parse_hex(f[5], pred) || !parse_vreg(f[6], va) || !parse_vreg(f[7], vb) ||
      !parse_vreg(f[8], vd) || !parse_vreg(f[9], expect) || !parse_hex(f[10], flags)) {
    ++unparsed;
    return;
  }
  Runner r;
  r.bundle_end(r.p.s0(cfgi(0, 0, static_cast<uint32_t>(rm))));
  uint32_t vb_field = (op >= 0x29 && op <= 0x2B) ? static_cast<uint32_t>(imm) : 2u;
  Syl s = raw(ALU, static_cast<uint8_t>(op), (3u << 13) | (1u << 8) | (vb_field << 3) | static_cast<uint32_t>(sub));
  r.bundle_end(r.p.alu(s.pred(p1)));
  r.nops(4);
  r.load();
  r.m.set_vreg(1, va);
  r.m.set_vreg(2, vb);
  r.m.set_vreg(3, vd);
  r.m.set_preg(1, static_cast<uint32_t>(pred));
  while (!r.m.stopped()) r.m.step();
  std::string kind = "alu." + f[1];
  std::string detail = differ(expect, r.m.vreg(3));
  if (r.m.fp_status() != flags) detail += " flags want " + f[10] + " got " + std::to_string(r.m.fp_status());
  detail += first_error(r.m);
  report(detail.empty(), kind, line_no, f[1] + "/" + f[2] + " rm " + f[4] + ":" + detail);
}

// ONE COMPARE into p2
void cmp_case(const std::vector<std::string>& f, const std::string& line_no) {
  uint64_t op, cond, rm, pred, old, expect, flags;
  VReg va, vb;
  if (f.size() != 10 || !parse_hex(f[1], op) || !parse_hex(f[2], cond) || !parse_hex(f[3], rm) ||
      !parse_hex(f[4], pred) || !parse_vreg(f[5], va) || !parse_vreg(f[6], vb) || !parse_hex(f[7], old) ||
      !parse_hex(f[8], expect) || !parse_hex(f[9], flags)) {
    ++unparsed;
    return;
  }
  Runner r;
  r.bundle_end(r.p.s0(cfgi(0, 0, static_cast<uint32_t>(rm))));
  Syl s = op == 0x18 ? vfcmp_h(p2, v1, v2, static_cast<unsigned>(cond)) : vfcmp_s(p2, v1, v2, static_cast<unsigned>(cond));
  r.bundle_end(r.p.alu(s.pred(p1)));
  r.nops(3);
  r.load();
  r.m.set_vreg(1, va);
  r.m.set_vreg(2, vb);
  r.m.set_preg(1, static_cast<uint32_t>(pred));
  r.m.set_preg(2, static_cast<uint32_t>(old));
  while (!r.m.stopped()) r.m.step();
  std::string detail;
  char text[80];
  if (r.m.preg(2) != expect) {
    std::snprintf(text, sizeof text, " pd want %08llx got %08x", static_cast<unsigned long long>(expect), r.m.preg(2));
    detail += text;
  }
  if (r.m.fp_status() != flags) detail += " flags want " + f[9] + " got " + std::to_string(r.m.fp_status());
  detail += first_error(r.m);
  report(detail.empty(), "cmp." + f[1], line_no, "cond " + f[2] + ":" + detail);
}

// SEGMENTED OPS over several vectors, the carry passing between them three to
// five bundles apart, from the carry-to-carry latency up
void seg_case(const std::vector<std::string>& f, const std::string& line_no) {
  uint64_t op, type, rm, count, flags;
  if (f.size() < 5 || !parse_hex(f[1], op) || !parse_hex(f[2], type) || !parse_hex(f[3], rm) ||
      !parse_hex(f[4], count) || f.size() != 6 + 5 * count || !parse_hex(f.back(), flags)) {
    ++unparsed;
    return;
  }
  struct Part {
    uint64_t pred, ends;
    VReg va, vd, expect;
  };
  std::vector<Part> parts(count);
  for (unsigned k = 0; k < count; ++k) {
    const std::string* t = &f[5 + 5 * k];
    if (!parse_hex(t[0], parts[k].pred) || !parse_hex(t[1], parts[k].ends) || !parse_vreg(t[2], parts[k].va) ||
        !parse_vreg(t[3], parts[k].vd) || !parse_vreg(t[4], parts[k].expect)) {
      ++unparsed;
      return;
    }
  }
  Runner r;
  r.bundle_end(r.p.s0(cfgi(0, 0, static_cast<uint32_t>(rm))));
  r.bundle_end(r.p.alu(vsegclr()));
  r.nops(1);
  std::vector<uint32_t> op_at;
  for (unsigned k = 0; k < count; ++k) {
    Syl s = raw(ALU, static_cast<uint8_t>(op), (3u << 13) | (1u << 8) | (2u << 3) | static_cast<uint32_t>(type));
    op_at.push_back(r.p.here());
    r.bundle_end(r.p.alu(s.pred(p1)));
    r.nops(2 + k % 3);
  }
  r.load();
  unsigned next = 0;
  std::string detail;
  while (!r.m.stopped()) {
    bool is_op = next < count && r.m.pc() == op_at[next];
    if (is_op) {
      r.m.set_vreg(1, parts[next].va);
      r.m.set_vreg(3, parts[next].vd);
      r.m.set_preg(1, static_cast<uint32_t>(parts[next].pred));
      r.m.set_preg(2, static_cast<uint32_t>(parts[next].ends));
    }
    r.m.step();
    if (is_op) {
      std::string d = differ(parts[next].expect, r.m.vreg(3));
      if (!d.empty() && detail.empty()) detail = "vector " + std::to_string(next) + ":" + d;
      ++next;
    }
  }
  if (r.m.fp_status() != flags) detail += " flags want " + f.back() + " got " + std::to_string(r.m.fp_status());
  detail += first_error(r.m);
  report(detail.empty(), "seg." + f[1] + "." + f[2], line_no, "rm " + f[3] + " " + detail);
}

// ACCUMULATOR SEQUENCE
// Changes run back to back and each readout comes six bundles after them.
void acc_case(const std::vector<std::string>& f, const std::string& line_no) {
  uint64_t count;
  if (f.size() < 2 || !parse_hex(f[1], count) || count == 0 || f.size() != 2 + 9 * count) {
    ++unparsed;
    return;
  }
  struct Step {
    uint64_t op, sub, shift, pred, coef;
    VReg va, vb, expect;
    bool readout;
    std::array<int64_t, kLanes> acc;
  };
  std::vector<Step> steps(count);
  for (unsigned k = 0; k < count; ++k) {
    const std::string* t = &f[2 + 9 * k];
    Step& s = steps[k];
    if (!parse_hex(t[0], s.op) || !parse_hex(t[1], s.sub) || !parse_hex(t[2], s.shift) ||
        !parse_hex(t[3], s.pred) || !parse_vreg(t[4], s.va) || !parse_vreg(t[5], s.vb) ||
        !parse_hex(t[6], s.coef) || t[8].size() != 320) {
      ++unparsed;
      return;
    }
    s.readout = t[7] != "-";
    if (s.readout && !parse_vreg(t[7], s.expect)) {
      ++unparsed;
      return;
    }
    for (unsigned i = 0; i < kLanes; ++i) {
      uint64_t x;
      if (!parse_hex(t[8].substr(10 * (kLanes - 1 - i), 10), x)) {
        ++unparsed;
        return;
      }
      s.acc[i] = (x >> 39) ? static_cast<int64_t>(x) - (int64_t(1) << 40) : static_cast<int64_t>(x);
    }
  }
  Runner r;
  std::vector<uint32_t> op_at;
  for (unsigned k = 0; k < count; ++k) {
    const Step& s = steps[k];
    if (s.readout) r.nops(5);
    op_at.push_back(r.p.here());
    uint32_t args = (s.readout ? 3u : 1u) << 13 | (1u << 8) | static_cast<uint32_t>(s.readout ? s.shift : 2) << 3 |
                    static_cast<uint32_t>(s.sub);
    Syl syl = raw(FMA, static_cast<uint8_t>(s.op), args);
    r.bundle_end(r.p.fma(syl.pred(p1)));
    if (s.readout) r.nops(5);
  }
  r.load();
  unsigned next = 0;
  std::string detail;
  while (!r.m.stopped()) {
    bool is_op = next < count && r.m.pc() == op_at[next];
    const Step& s = steps[is_op ? next : 0];
    if (is_op) {
      r.m.set_preg(1, static_cast<uint32_t>(s.pred));
      if (s.readout) {
        r.m.set_vreg(3, s.va);
      } else {
        r.m.set_vreg(1, s.va);
        r.m.set_vreg(2, s.vb);
        r.m.set_sreg(1, static_cast<uint32_t>(s.coef));
      }
    }
    r.m.step();
    if (!is_op) continue;
    if (detail.empty()) {
      const AccReg& acc = r.m.acc(s.sub & 1);
      for (unsigned i = 0; i < kLanes && detail.empty(); ++i)
        if (acc[i] != s.acc[i]) {
          char text[120];
          std::snprintf(text, sizeof text, "step %u op %llx lane %u acc want %llx got %llx", next,
                        static_cast<unsigned long long>(s.op), i, static_cast<unsigned long long>(s.acc[i]),
                        static_cast<unsigned long long>(acc[i]));
          detail = text;
        }
      if (s.readout && detail.empty()) {
        std::string d = differ(s.expect, r.m.vreg(3));
        if (!d.empty()) detail = "step " + std::to_string(next) + " readout:" + d;
      }
    }
    ++next;
  }
  detail += first_error(r.m);
  report(detail.empty(), "acc", line_no, detail);
}

// STREAM USES
// Each use has an rdcfg of field 11 beside it, and every 16-bit word of the
// vector memory holds its element index.
void stream_case(const std::vector<std::string>& f, const std::string& line_no) {
  uint64_t number;
  if (f.size() < 3 || !parse_hex(f[1], number) || number > 3) {
    ++unparsed;
    return;
  }
  unsigned group = static_cast<unsigned>(number) + 1;
  struct Event {
    std::string kind;
    uint64_t a = 0, b = 0;
    VReg lanes{};
  };
  std::vector<Event> events;
  for (size_t k = 2; k < f.size(); ++k) {
    std::vector<std::string> t = split(f[k], ':');
    Event e;
    e.kind = t.empty() ? "" : t[0];
    bool ok = false;
    if ((e.kind == "cfg") && t.size() == 3) ok = parse_hex(t[1], e.a) && parse_hex(t[2], e.b);
    if ((e.kind == "ld" || e.kind == "ldc") && t.size() == 3) ok = parse_vreg(t[1], e.lanes) && parse_hex(t[2], e.a);
    if ((e.kind == "st" || e.kind == "ptr") && t.size() == 2) ok = parse_hex(t[1], e.a);
    if (!ok) {
      ++unparsed;
      return;
    }
    events.push_back(e);
  }

  Runner r;
  std::vector<int> at;            // event index of each bundle
  for (size_t k = 0; k < events.size(); ++k) {
    const Event& e = events[k];
    if (e.kind == "ptr") continue;
    if (e.kind == "cfg") {
      r.bundle_end(r.p.s0(cfgi(group, static_cast<unsigned>(e.a), static_cast<uint32_t>(e.b))));
    } else if (e.kind == "ld") {
      r.bundle_end(r.p.s0(rdcfg(r1, group, 11)).ls(vld_s(v1, static_cast<unsigned>(number))));
    } else if (e.kind == "ldc") {
      r.bundle_end(r.p.s0(rdcfg(r1, group, 11)).ls(vldc(v2, static_cast<unsigned>(number))));
    } else {
      r.bundle_end(r.p.ls(vst_s(v3, static_cast<unsigned>(number))));
    }
    at.push_back(static_cast<int>(k));
  }
  r.load();
  for (uint32_t a = 0; a < kVmBytes; a += 2) {
    r.m.vm(a) = static_cast<uint8_t>(a / 2);
    r.m.vm(a + 1) = static_cast<uint8_t>(a / 2 >> 8);
  }
  VReg marker;
  for (unsigned i = 0; i < kVectorBytes; ++i) marker[i] = static_cast<uint8_t>(0xA5 ^ (i * 29));
  r.m.set_vreg(3, marker);

  std::string detail;
  char text[160];
  size_t bundle = 0;
  while (!r.m.stopped() && detail.empty()) {
    if (bundle >= at.size()) {
      r.m.step();
      continue;
    }
    size_t k = static_cast<size_t>(at[bundle++]);
    const Event& e = events[k];
    if (e.kind == "st") {
      std::vector<uint8_t> before(kVectorBytes);
      for (unsigned i = 0; i < kVectorBytes; ++i) before[i] = r.m.vm(static_cast<uint32_t>(e.a) + i);
      r.m.step();
      for (unsigned i = 0; i < kVectorBytes && detail.empty(); ++i)
        if (r.m.vm(static_cast<uint32_t>(e.a) + i) != marker[i]) {
          std::snprintf(text, sizeof text, "event %zu vst.s: byte %u at 0x%llx not stored", k, i,
                        static_cast<unsigned long long>(e.a + i));
          detail = text;
        }
      // restore the index pattern for later loads
      for (unsigned i = 0; i < kVectorBytes; ++i) r.m.vm(static_cast<uint32_t>(e.a) + i) = before[i];
      continue;
    }
    r.m.step();
    if (e.kind == "ld" || e.kind == "ldc") {
      if (r.m.sreg(1) != e.a) {
        std::snprintf(text, sizeof text, "event %zu %s: address want 0x%llx got 0x%x", k, e.kind.c_str(),
                      static_cast<unsigned long long>(e.a), r.m.sreg(1));
        detail = text;
      }
      std::string d = differ(e.lanes, r.m.vreg(e.kind == "ld" ? 1 : 2));
      if (!d.empty() && detail.empty()) detail = "event " + std::to_string(k) + " " + e.kind + ":" + d;
      if (k + 1 < events.size() && events[k + 1].kind == "ptr" && detail.empty() &&
          r.m.streams()[number].pointer != events[k + 1].a) {
        std::snprintf(text, sizeof text, "event %zu: pointer want %llu got %u", k,
                      static_cast<unsigned long long>(events[k + 1].a), r.m.streams()[number].pointer);
        detail = text;
      }
    }
  }
  detail += first_error(r.m);
  report(detail.empty(), std::string("stream.") + (events.size() && events[0].b ? "circular" : "affine"), line_no,
         detail);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: ref_test VECTORS\n");
    return 2;
  }
  std::ifstream in(argv[1]);
  if (!in) {
    std::fprintf(stderr, "cannot open %s\n", argv[1]);
    return 2;
  }
  std::string line;
  unsigned number = 0;
  while (std::getline(in, line)) {
    ++number;
    if (line.empty()) continue;
    std::vector<std::string> f;
    std::istringstream words(line);
    for (std::string w; words >> w;) f.push_back(w);
    std::string at = std::to_string(number);
    if (f[0] == "alu") alu_case(f, at);
    else if (f[0] == "cmp") cmp_case(f, at);
    else if (f[0] == "seg") seg_case(f, at);
    else if (f[0] == "acc") acc_case(f, at);
    else if (f[0] == "stream") stream_case(f, at);
    else ++unparsed;
  }
  for (const auto& [kind, count] : per_kind) std::printf("  %-16s %lu passed\n", kind.c_str(), count);
  if (unparsed) std::printf("%lu unparsed lines\n", unparsed);
  std::printf("ref: %lu passed, %lu failed\n", passed, failed + unparsed);
  return (failed || unparsed || passed == 0) ? 1 : 0;
}
