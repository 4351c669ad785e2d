#include <deque>
#include <functional>
#include <random>
#include <map>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

// Cycles a bundle adds beyond its own issue cycle, as the specification
// gives them (sections "S0 and S1 ops", "Zero-overhead loops", "LS ops").
constexpr uint64_t kNotTakenCost = 1;
constexpr uint64_t kTakenCost = 4;
constexpr uint64_t kSetupCost = 1;
constexpr uint64_t kZeroCountSetupCost = 5;
constexpr uint64_t kLoopEndCost = 0;
constexpr uint64_t kByteStoreCost = 3;

constexpr uint32_t kVmData = 0x6000;

// One shape of code between two marker bundles, emitted at a size. The
// emitter returns the cycles from the first marker's issue to the second's,
// counted with the figures above.
using Emit = std::function<uint64_t(Program&, unsigned size)>;
using Body = std::function<uint64_t(Program&, Label& last)>;

struct Shape {
  const char* name;
  unsigned small;
  unsigned large;
  Emit emit;
};

// RANDOM BUNDLES
// Every slot writes its own registers with one latency class, and nothing
// reads them, so no bundle depends on another and none breaks a latency rule.
class Filler {
 public:
  void reseed(uint64_t seed) { rng_.seed(seed); }

  Bundle bundle(Program& p, const Syl* control = nullptr) {
    Bundle b = p.bundle();
    bool any = control != nullptr;
    unsigned ext = 0;
    if (control) {
      b.s0(*control);
      ext += control->has_ext;
    } else if (chance(60)) {
      bool wide = chance(30);
      b.s0(wide ? lui(R{uint8_t(20 + pick(4))}, 0x10000u + pick(4096)) : addi(R{uint8_t(20 + pick(4))}, r0, int32_t(pick(60))));
      ext += wide;
      any = true;
    }
    if (chance(50)) {
      b.s1(addi(R{uint8_t(24 + pick(4))}, r0, int32_t(pick(60))));
      any = true;
    }
    if (chance(40)) {
      bool wide = ext < 2 && chance(40);
      V vd{uint8_t(8 + pick(4))};
      b.ls(wide ? vld_ext(vd, r1, int32_t(64 * pick(16))) : vld(vd, r1, int32_t(32 * pick(8))));
      any = true;
    }
    if (chance(40)) {
      b.fma(fadd_h(V{uint8_t(16 + pick(4))}, v1, v2));
      any = true;
    }
    if (chance(40) || !any) b.alu(vadd(V{uint8_t(24 + pick(4))}, v3, v4));
    return b;
  }

  // Straight-line bundles, each issuing once
  uint64_t line(Program& p, unsigned n) {
    for (unsigned k = 0; k < n; ++k) bundle(p).end();
    return n;
  }

  // Labels must outlive the program's finish()
  Label& label() { return labels_.emplace_back(); }

 private:
  bool chance(unsigned percent) { return rng_() % 100 < percent; }
  unsigned pick(unsigned n) { return unsigned(rng_() % n); }
  std::mt19937_64 rng_;
  std::deque<Label> labels_;
};

// A body of n bundles of which the last is bound to the label
Body plain_body(Filler& fill, unsigned n) {
  return [&fill, n](Program& p, Label& last) {
    fill.line(p, n - 1);
    p.bind(last);
    fill.bundle(p).end();
    return uint64_t(n);
  };
}

// A loop set-up and its body, with a count of at least one
uint64_t emit_loop(Program& p, unsigned level, uint32_t count, Label& last, const Body& body) {
  p.s0(loopi(level, count, last)).end();
  uint64_t pass = body(p, last);
  return 1 + kSetupCost + count * (pass + kLoopEndCost);
}

// Loop set-ups with a count of zero, each skipping a body of its own, in
// the loop buffer and past it
uint64_t zero_count_loops(Program& p, Filler& fill, unsigned n) {
  uint64_t cycles = 0;
  for (unsigned k = 0; k < n; ++k) {
    Label& last = fill.label();
    p.s0(loopi(k % 3, 0, last)).end();
    plain_body(fill, k % 2 ? 12 : 3)(p, last);
    cycles += 1 + kZeroCountSetupCost;
  }
  return cycles;
}

// A loop whose body ends in an inner loop and shares its last bundle
Body shared_end_body(Filler& fill, unsigned lead, unsigned inner_level, uint32_t inner_count, unsigned inner_size) {
  return [&fill, lead, inner_level, inner_count, inner_size](Program& p, Label& last) {
    uint64_t cycles = fill.line(p, lead);
    return cycles + emit_loop(p, inner_level, inner_count, last, plain_body(fill, inner_size));
  };
}

// A body with an inner loop in the middle
Body nest_body(Filler& fill, unsigned lead, unsigned inner_level, uint32_t inner_count, const Body& inner, unsigned tail) {
  return [&fill, lead, inner_level, inner_count, inner, tail](Program& p, Label& last) {
    uint64_t cycles = fill.line(p, lead);
    cycles += emit_loop(p, inner_level, inner_count, fill.label(), inner);
    cycles += fill.line(p, tail - 1);
    p.bind(last);
    fill.bundle(p).end();
    return cycles + 1;
  };
}

// A body with a branch not taken, a taken branch over two bundles and a
// byte store
Body branch_body(Filler& fill, unsigned n) {
  return [&fill, n](Program& p, Label& last) {
    uint64_t cycles = fill.line(p, n);
    Label& never = fill.label();
    Label& over = fill.label();
    Syl not_taken = bne(r0, r0, never);
    fill.bundle(p, &not_taken).end();
    cycles += 1 + kNotTakenCost;
    p.bundle().s0(beq(r0, r0, over)).end();
    fill.line(p, 2);
    p.bind(over);
    cycles += 1 + kTakenCost;
    p.bundle().ls(sb(r2, r1, 5)).end();
    cycles += 1 + kByteStoreCost;
    p.bind(never);
    p.bind(last);
    fill.bundle(p).end();
    return cycles + 1;
  };
}

// Taken branches whose target bundle starts two words before the end of a
// line and runs into the next one
uint64_t branches_across_lines(Program& p, Filler& fill, unsigned n) {
  constexpr uint32_t kLineWords = 8;
  uint64_t cycles = 0;
  for (unsigned k = 0; k < n; ++k) {
    Label& over = fill.label();
    p.bundle().s0(beq(r0, r0, over)).end();
    fill.bundle(p).end();
    while (p.here() % kLineWords != kLineWords - 2) p.s1(addi(r27, r0, 1)).end();
    p.bind(over);
    p.bundle().s0(lui(r20, 0x12345)).s1(addi(r24, r0, 1)).alu(vadd(v24, v3, v4)).end();
    cycles += 1 + kTakenCost + 1;
  }
  return cycles;
}

// A body whose taken branch skips at least one whole line of its first
// three, which the first pass therefore never reads
Body skip_line_body(Filler& fill) {
  return [&fill](Program& p, Label& last) {
    Label& over = fill.label();
    p.bundle().s0(beq(r0, r0, over)).end();
    for (unsigned k = 0; k < 4; ++k) p.bundle().s0(lui(r21, 0x54321)).s1(addi(r25, r0, 3)).alu(vadd(v25, v3, v4)).end();
    p.bind(over);
    uint64_t cycles = 1 + kTakenCost + fill.line(p, 2);
    p.bind(last);
    fill.bundle(p).end();
    return cycles + 1;
  };
}

struct Run {
  uint64_t measured = 0;
  uint64_t expected = 0;
};

bool run_shape(Harness& h, const Shape& shape, unsigned size, Run& run) {
  Program p;

  // PROLOGUE
  p.bundle().s0(lui(r1, kVmData)).s1(addi(r2, r0, 0x5A)).end();
  p.ls(vld(v1, r1, 0)).end();
  p.ls(vld(v2, r1, 32)).end();
  p.ls(vld(v3, r1, 64)).end();
  p.ls(vld(v4, r1, 96)).end();
  pad(p, 8);

  // MEASURED CODE
  uint32_t first = p.s1(addi(r3, r0, 1)).end();
  run.expected = 1 + shape.emit(p, size);
  uint32_t second = p.s1(addi(r3, r0, 2)).end();
  pad(p, 8);
  p.s0(done()).end();
  p.finish();

  std::map<uint32_t, uint64_t> issued_at;
  h.issue_observer = [&](unsigned pc) {
    if ((pc == first || pc == second) && !issued_at.count(pc)) issued_at[pc] = h.cycle();
  };
  h.done_events = 0;
  if (!h.load_program(0, 0, p.words())) return false;
  if (!check_program(h, 400000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(400000)) return false;
  h.issue_observer = nullptr;
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq & kIrqFault) return h.fail(std::string(shape.name) + ": legal program faulted");
  if (!h.finish_kernel()) return false;
  if (!issued_at.count(first) || !issued_at.count(second)) return h.fail(std::string(shape.name) + ": a marker never issued");
  run.measured = issued_at[second] - issued_at[first];
  return true;
}

bool issue_rate(Harness& h) {
  std::vector<uint32_t> data(1024);
  for (uint32_t& word : data) word = static_cast<uint32_t>(h.rng());
  if (!h.write_vm(kVmData, data)) return false;

  // Fillers live as long as the shapes that capture them
  Filler fill;
  std::vector<Shape> shapes;

  shapes.push_back({"straight line", 60, 260, [&](Program& p, unsigned n) { return fill.line(p, n); }});

  for (unsigned level = 0; level < 3; ++level) {
    // a body of three lines or less stays in the loop buffer
    shapes.push_back({"loop in buffer", 3, 17, [&, level](Program& p, unsigned count) {
                        return emit_loop(p, level, count, fill.label(), plain_body(fill, 5));
                      }});
    shapes.push_back({"loop past buffer", 2, 7, [&, level](Program& p, unsigned count) {
                        return emit_loop(p, level, count, fill.label(), plain_body(fill, 36));
                      }});
  }
  shapes.push_back({"one-bundle loop", 2, 40, [&](Program& p, unsigned count) {
                      return emit_loop(p, 1, count, fill.label(), plain_body(fill, 1));
                    }});
  shapes.push_back({"two-bundle loop", 2, 40, [&](Program& p, unsigned count) {
                      return emit_loop(p, 0, count, fill.label(), plain_body(fill, 2));
                    }});

  shapes.push_back({"loops with a count of zero", 2, 10, [&](Program& p, unsigned n) {
                      return zero_count_loops(p, fill, n);
                    }});

  // NESTED LOOPS
  shapes.push_back({"two levels, outer count", 2, 9, [&](Program& p, unsigned count) {
                      return emit_loop(p, 2, count, fill.label(), nest_body(fill, 2, 0, 5, plain_body(fill, 4), 2));
                    }});
  shapes.push_back({"two levels, inner past buffer", 2, 6, [&](Program& p, unsigned count) {
                      return emit_loop(p, 1, count, fill.label(), nest_body(fill, 3, 0, 2, plain_body(fill, 30), 3));
                    }});
  shapes.push_back({"two levels, outer past buffer", 2, 6, [&](Program& p, unsigned count) {
                      return emit_loop(p, 2, count, fill.label(), nest_body(fill, 20, 1, 4, plain_body(fill, 3), 20));
                    }});
  shapes.push_back({"three levels, outer count", 2, 5, [&](Program& p, unsigned count) {
                      Body middle = nest_body(fill, 1, 0, 3, plain_body(fill, 3), 1);
                      return emit_loop(p, 2, count, fill.label(), nest_body(fill, 2, 1, 3, middle, 2));
                    }});
  shapes.push_back({"three levels, inner count", 2, 12, [&](Program& p, unsigned count) {
                      Body middle = nest_body(fill, 1, 0, count, plain_body(fill, 2), 1);
                      return emit_loop(p, 2, 3, fill.label(), nest_body(fill, 1, 1, 2, middle, 1));
                    }});
  shapes.push_back({"three levels, set-ups back to back", 2, 6, [&](Program& p, unsigned count) {
                      Body middle = nest_body(fill, 0, 0, 2, plain_body(fill, 1), 1);
                      return emit_loop(p, 2, count, fill.label(), nest_body(fill, 0, 1, 2, middle, 1));
                    }});
  // Two bodies take turns in one level's buffer, so every inner set-up
  // moves it and the buffer is filled again on each first pass.
  shapes.push_back({"one level for two bodies", 2, 8, [&](Program& p, unsigned count) {
                      Body outer = [&](Program& q, Label& last) {
                        uint64_t cycles = fill.line(q, 1);
                        cycles += emit_loop(q, 0, 3, fill.label(), plain_body(fill, 6));
                        cycles += emit_loop(q, 0, 2, fill.label(), plain_body(fill, 30));
                        cycles += emit_loop(q, 0, 4, fill.label(), branch_body(fill, 2));
                        q.bind(last);
                        fill.bundle(q).end();
                        return cycles + 1;
                      };
                      return emit_loop(p, 2, count, fill.label(), outer);
                    }});
  shapes.push_back({"one level for two bodies, lines skipped", 2, 8, [&](Program& p, unsigned count) {
                      Body outer = [&](Program& q, Label& last) {
                        uint64_t cycles = fill.line(q, 1);
                        cycles += emit_loop(q, 0, 3, fill.label(), skip_line_body(fill));
                        cycles += emit_loop(q, 0, 2, fill.label(), plain_body(fill, 4));
                        q.bind(last);
                        fill.bundle(q).end();
                        return cycles + 1;
                      };
                      return emit_loop(p, 1, count, fill.label(), outer);
                    }});
  shapes.push_back({"shared ends", 2, 8, [&](Program& p, unsigned count) {
                      return emit_loop(p, 1, count, fill.label(), shared_end_body(fill, 2, 0, 3, 3));
                    }});
  shapes.push_back({"shared ends, three levels", 2, 6, [&](Program& p, unsigned count) {
                      Body middle = shared_end_body(fill, 1, 0, 2, 2);
                      Body outer = [&, middle](Program& q, Label& end) { return fill.line(q, 2) + emit_loop(q, 1, 3, end, middle); };
                      return emit_loop(p, 2, count, fill.label(), outer);
                    }});

  // BRANCHES AND BYTE STORES
  shapes.push_back({"branches in a loop", 2, 12, [&](Program& p, unsigned count) {
                      return emit_loop(p, 0, count, fill.label(), branch_body(fill, 3));
                    }});
  shapes.push_back({"branches in a loop past buffer", 2, 6, [&](Program& p, unsigned count) {
                      return emit_loop(p, 1, count, fill.label(), branch_body(fill, 30));
                    }});
  shapes.push_back({"branches in straight line", 4, 24, [&](Program& p, unsigned n) {
                      uint64_t cycles = 0;
                      for (unsigned k = 0; k < n; ++k) {
                        cycles += branch_body(fill, 2)(p, fill.label());
                      }
                      return cycles;
                    }});

  shapes.push_back({"taken branches across lines", 4, 24, [&](Program& p, unsigned n) {
                      return branches_across_lines(p, fill, n);
                    }});
  shapes.push_back({"taken branches across lines in a loop", 2, 10, [&](Program& p, unsigned count) {
                      Body body = [&](Program& q, Label& last) {
                        uint64_t cycles = branches_across_lines(q, fill, 2);
                        q.bind(last);
                        fill.bundle(q).end();
                        return cycles + 1;
                      };
                      return emit_loop(p, 2, count, fill.label(), body);
                    }});

  unsigned failures = 0;
  for (const Shape& shape : shapes) {
    // Both sizes get the same bundles, so a loop differs only in its count
    // and the shorter straight line is the start of the longer.
    Run small, large;
    uint64_t seed = h.rng();
    fill.reseed(seed);
    if (!run_shape(h, shape, shape.small, small)) return false;
    fill.reseed(seed);
    if (!run_shape(h, shape, shape.large, large)) return false;
    int64_t seen = int64_t(large.measured) - int64_t(small.measured);
    int64_t expected = int64_t(large.expected) - int64_t(small.expected);
    h.note(std::string(shape.name) + ": sizes " + std::to_string(shape.small) + " and " + std::to_string(shape.large) +
           ", cycles " + std::to_string(small.measured) + " and " + std::to_string(large.measured) + ", difference " +
           std::to_string(seen) + ", by the specification " + std::to_string(expected) + ", constant " +
           std::to_string(int64_t(small.measured) - int64_t(small.expected)));
    if (seen != expected) ++failures;
  }
  if (failures) return h.fail(std::to_string(failures) + " shapes do not issue at the specified rate");
  return true;
}

RegisterTest register_issue_rate("issue_rate", issue_rate);

}  // namespace

}  // namespace tb
