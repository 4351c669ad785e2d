#pragma once

#include <array>
#include <cstddef>
#include <optional>
#include <stdexcept>
#include <string>
#include <vector>

#include "pds_asm.h"

namespace tb {

// Software-pipelined kernel laid out bundle by bundle. Ops are placed at
// their bundle number, and emit() writes the table with the longest
// repeating run folded into a zero-overhead loop.
class Schedule {
 public:
  void place(size_t bundle, pds::assembler::Slot slot, const pds::assembler::Syl& syl) {
    if (bundle >= rows_.size()) rows_.resize(bundle + 1);
    std::optional<pds::assembler::Syl>& cell = rows_[bundle][slot];
    if (cell) throw std::logic_error("two ops in slot " + std::to_string(slot) + " of bundle " + std::to_string(bundle));
    cell = syl;
    if (slot == pds::assembler::S0 || slot == pds::assembler::S1) cell->slot = slot;
  }

  size_t size() const { return rows_.size(); }

  // Word address of a placed bundle once emitted. Bundles folded into the
  // loop give the address of their copy in the loop body.
  uint32_t address(size_t bundle) const { return addresses_.at(bundle); }

  // The loop set-up goes into S0 of the bundle before the loop body, so the
  // emitted program has exactly the scheduled bundles and every distance in
  // bundles stays as placed. Returns the loop count (0 when no loop). The
  // loop label lives in the schedule, which must outlive Program::finish().
  uint32_t emit(pds::assembler::Program& program, size_t body, unsigned level = 0) {
    using namespace pds::assembler;
    size_t best_start = 0, best_count = 0;
    for (size_t start = 1; start + 2 * body <= rows_.size(); ++start) {
      if (rows_[start - 1][S0]) continue;
      size_t count = 1;
      while (start + (count + 1) * body <= rows_.size() && same_block(start, start + count * body, body)) ++count;
      if (count > best_count) {
        best_count = count;
        best_start = start;
      }
    }
    addresses_.assign(rows_.size(), 0);
    if (best_count < 2) {
      for (size_t t = 0; t < rows_.size(); ++t) addresses_[t] = emit_row(program, rows_[t], nullptr);
      return 0;
    }
    Label& last = loop_end_;
    for (size_t t = 0; t + 1 < best_start; ++t) addresses_[t] = emit_row(program, rows_[t], nullptr);
    Row setup = rows_[best_start - 1];
    setup[S0] = loopi(level, static_cast<uint32_t>(best_count), last);
    addresses_[best_start - 1] = emit_row(program, setup, nullptr);
    for (size_t t = best_start; t < best_start + body; ++t) {
      addresses_[t] = emit_row(program, rows_[t], t + 1 == best_start + body ? &last : nullptr);
      for (size_t copy = 1; copy < best_count; ++copy) addresses_[t + copy * body] = addresses_[t];
    }
    for (size_t t = best_start + best_count * body; t < rows_.size(); ++t) addresses_[t] = emit_row(program, rows_[t], nullptr);
    return static_cast<uint32_t>(best_count);
  }

 private:
  using Row = std::array<std::optional<pds::assembler::Syl>, 5>;

  static bool same_syllable(const std::optional<pds::assembler::Syl>& a, const std::optional<pds::assembler::Syl>& b) {
    if (!a || !b) return !a && !b;
    return a->word(false) == b->word(false) && a->has_ext == b->has_ext && (!a->has_ext || a->ext == b->ext) &&
           !a->target && !b->target;
  }

  bool same_block(size_t first, size_t second, size_t length) const {
    for (size_t k = 0; k < length; ++k)
      for (unsigned s = 0; s < 5; ++s)
        if (!same_syllable(rows_[first + k][s], rows_[second + k][s])) return false;
    return true;
  }

  static uint32_t emit_row(pds::assembler::Program& program, const Row& row, pds::assembler::Label* bind) {
    using namespace pds::assembler;
    if (bind) program.bind(*bind);
    Bundle bundle = program.bundle();
    bool any = false;
    for (unsigned s = 0; s < 5; ++s) {
      if (!row[s]) continue;
      switch (s) {
        case S0: bundle.s0(*row[s]); break;
        case S1: bundle.s1(*row[s]); break;
        case LS: bundle.ls(*row[s]); break;
        case FMA: bundle.fma(*row[s]); break;
        default: bundle.alu(*row[s]); break;
      }
      any = true;
    }
    if (!any) bundle.s0(nop());
    return bundle.end();
  }

  std::vector<Row> rows_;
  std::vector<uint32_t> addresses_;
  pds::assembler::Label loop_end_;
};

}  // namespace tb
