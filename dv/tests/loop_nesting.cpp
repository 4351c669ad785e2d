#include <deque>
#include <random>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

// Random programs of nested loops run in lock-step with the model: every
// depth, counts of zero and one, shared last bundles, loop counts from
// registers, branches inside a body, out of it and in its last bundle,
// one-bundle bodies right after their set-up and set-ups that replace an
// enclosing level. Branches only go forward and every loop end counts down,
// so every program ends.
class LoopProgram {
 public:
  explicit LoopProgram(std::mt19937_64& rng) : rng_(rng) {}

  std::vector<uint32_t> build() {
    // PROLOGUE
    p_.bundle().s0(lui(r1, 0x7000)).s1(addi(r2, r0, 0)).end();
    p_.bundle().s0(addi(r3, r0, 0)).s1(addi(r4, r0, 0)).end();
    p_.ls(vld(v1, r1, 0)).end();
    p_.ls(vld(v2, r1, 32)).end();
    pad(p_, 4);
    for (unsigned k = 0; k < 4; ++k) sequence(0, 0, nullptr);
    p_.s0(done()).end();
    p_.finish();
    return p_.words();
  }

  unsigned loops() const { return loops_; }

 private:
  // Body bundles count with r2 and r3 and add them into r4, each result
  // read only by later bundles of latency one.
  void plain(const Syl* control = nullptr) {
    Bundle b = p_.bundle();
    if (control) {
      b.s0(*control);
    } else if (chance(50)) {
      b.s0(addi(r2, r2, 1));
    }
    b.s1(add(r4, r4, chance(50) ? r2 : r3));
    if (chance(30)) b.alu(vadd(V{uint8_t(24 + pick(4))}, v1, v2));
    b.end();
  }

  // Emits a sequence of items at one depth. With last set, the sequence
  // ends in a bundle bound to it, possibly the last bundle of an inner loop.
  void sequence(unsigned depth, unsigned used_levels, Label* last) {
    unsigned items = 1 + pick(3);
    for (unsigned k = 0; k < items; ++k) {
      bool final_item = k + 1 == items;
      unsigned free_levels = 7u & ~used_levels;
      unsigned kind = pick(6);
      if (kind <= 1 && depth < 3 && free_levels) {
        // a loop, sharing the caller's last bundle when it comes last
        emit_loop(depth, used_levels, final_item && chance(40) ? last : nullptr);
        if (final_item && last && !last->bound()) {
          p_.bind(*last);
          plain();
        }
        continue;
      }
      if (kind == 2) {
        branch_over(chance(50));
      } else if (kind == 3 && depth > 0 && exit_ != nullptr && chance(30)) {
        // leave the enclosing body, which keeps its level active
        Syl leave = chance(50) ? beq(r0, r0, *exit_) : bne(r0, r0, *exit_);
        leave.far();
        plain(&leave);
      } else {
        plain();
      }
      if (final_item && last) {
        p_.bind(*last);
        if (depth > 0 && chance(20)) {
          // a taken branch in the last bundle wins over the loop end
          Label& after = label();
          Syl jump = beq(r0, r0, after);
          plain(&jump);
          p_.bind(after);
          plain();
        } else {
          plain();
        }
      }
    }
  }

  void branch_over(bool taken) {
    Label& over = label();
    Syl branch = taken ? beq(r0, r0, over) : bne(r0, r0, over);
    plain(&branch);
    unsigned skipped = pick(3);
    for (unsigned k = 0; k < skipped; ++k) plain();
    p_.bind(over);
  }

  void emit_loop(unsigned depth, unsigned used_levels, Label* shared_last) {
    // Now and then a set-up replaces the level of an enclosing loop.
    unsigned free_levels = chance(10) ? 7u : 7u & ~used_levels;
    unsigned level = 0;
    do {
      level = pick(3);
    } while (!(free_levels & (1u << level)));

    static const uint32_t kCounts[] = {0, 1, 1, 2, 2, 3, 4};
    uint32_t count = kCounts[pick(7)];
    Label& last = shared_last ? *shared_last : label();
    ++loops_;

    if (chance(40)) {
      p_.s1(addi(r5, r0, int32_t(count))).end();
      p_.s0(loop(level, r5, last)).end();
    } else {
      p_.s0(loopi(level, count, last)).end();
    }

    Label* outer_exit = exit_;
    Label& exit = label();
    exit_ = &exit;
    if (chance(25)) {
      // one-bundle body right after the set-up
      p_.bind(last);
      plain();
    } else {
      sequence(depth + 1, used_levels | (1u << level), &last);
    }
    exit_ = outer_exit;
    if (shared_last == nullptr) {
      p_.bind(exit);
      plain();
    } else {
      bind_later_.push_back(&exit);
    }
    flush_exits();
  }

  // An exit label of a loop that shares its last bundle is bound after the
  // enclosing loop, the first place past both bodies.
  void flush_exits() {
    if (bind_later_.empty() || exit_ != nullptr) return;
    for (Label* exit : bind_later_) p_.bind(*exit);
    bind_later_.clear();
    plain();
  }

  Label& label() { return labels_.emplace_back(); }
  bool chance(unsigned percent) { return rng_() % 100 < percent; }
  unsigned pick(unsigned n) { return unsigned(rng_() % n); }

  std::mt19937_64& rng_;
  Program p_;
  std::deque<Label> labels_;
  Label* exit_ = nullptr;
  std::vector<Label*> bind_later_;
  unsigned loops_ = 0;
};

bool loop_nesting(Harness& h) {
  std::vector<uint32_t> data(64);
  for (uint32_t& word : data) word = static_cast<uint32_t>(h.rng());
  if (!h.write_vm(0x7000, data)) return false;

  constexpr unsigned kPrograms = 40;
  unsigned loops = 0;
  for (unsigned k = 0; k < kPrograms; ++k) {
    LoopProgram program(h.rng);
    std::vector<uint32_t> words = program.build();
    loops += program.loops();
    h.done_events = 0;
    if (!h.load_program(0, 0, words)) return false;
    if (!check_program(h, 200000)) return false;
    if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
    if (!h.start_kernel(0, 0)) return false;
    if (!h.wait_irq(400000)) return false;
    uint32_t irq = 0;
    if (!h.read32(kRegIrqStatus, irq)) return false;
    if (irq & kIrqFault) return h.fail("program " + std::to_string(k) + " faulted, cause " + std::to_string(h.last_fault_cause));
    if (!h.finish_kernel()) return false;
  }
  h.note(std::to_string(kPrograms) + " programs with " + std::to_string(loops) + " loops, " + std::to_string(h.issues) +
         " bundles issued");
  return true;
}

RegisterTest register_loop_nesting("loop_nesting", loop_nesting);

}  // namespace

}  // namespace tb
