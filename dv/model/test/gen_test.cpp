#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <set>
#include <string>

#include "check.h"
#include "../../asm/pds_asm.h"
#include "../../gen/pds_gen.h"
#include "../lockstep.h"
#include "../pds_model.h"
#include "replay.h"

using namespace pds;
using namespace pds::test;

namespace {

void load(Model& m, const gen::Image& image) {
  for (const auto& [address, value] : image.vmem) m.vm(address) = value;
  auto axi = std::make_shared<std::map<uint32_t, uint8_t>>(image.axi);
  m.set_axi({[axi](uint32_t a) { auto it = axi->find(a); return it == axi->end() ? uint8_t(0) : it->second; },
             [axi](uint32_t a, uint8_t v) { (*axi)[a] = v; }, nullptr, nullptr});
}

}  // namespace

int main(int argc, char** argv) {
  unsigned seeds = argc > 1 ? static_cast<unsigned>(std::atoi(argv[1])) : 40;
  unsigned replayed = argc > 2 ? static_cast<unsigned>(std::atoi(argv[2])) : 10;
  std::map<std::string, unsigned> used;
  unsigned long bundles = 0;
  unsigned push_codes = 0;         // dma.go results a seed can give

  for (unsigned seed = 1; seed <= seeds; ++seed) {
    gen::Image image = gen::generate(seed);
    std::string name = "seed " + std::to_string(seed);
    Model m;
    load(m, image);
    m.load_bank(0, 0, image.words);
    m.start(0, 0);
    StepResult last;
    unsigned steps = 0;
    while (!m.stopped() && steps < 500000) {
      last = m.step();
      ++steps;
      if (last.status == StepResult::Status::fault) break;
      for (unsigned k = 0; k < last.ops.size(); ++k) used[last.ops[k]]++;
      for (const Write& w : last.writes)
        if (w.kind == WriteKind::sreg && w.op == "dma.go") push_codes |= w.dma_result ? w.allowed_codes : 1u << w.value;
    }
    bundles += steps;
    check(last.status == StepResult::Status::done, name + ": reaches done",
          "status " + std::to_string(static_cast<int>(last.status)) + " cause " +
              std::to_string(static_cast<int>(last.cause)) + " at pc " + std::to_string(last.pc));
    check(m.program_errors().empty(), name + ": obeys the latency rules",
          m.program_errors().empty() ? "" : "rule " + std::to_string(m.program_errors()[0].rule) + " at pc " +
              std::to_string(m.program_errors()[0].pc) + ": " + m.program_errors()[0].text);

    if (seed <= replayed) {
      assembler::Program program;
      for (uint32_t w : image.words) program.word(w);
      std::string message;
      auto init = [](Model&) {};
      auto attach = [&image](Model& model) { load(model, image); };
      check(play(program, init, 0, message, attach, seed), name + ": lock-step against the model", message);
      bool caught = !play(program, init, 37 + seed, message, attach, seed);
      check(caught && !message.empty(), name + ": a corrupted write is reported", message);
    }
  }

  // A kernel of preempt_random (seed 1, slot 1) branches over a vsegclr and
  // then meets an fp32 carry with an fp16 segmented op.
  {
    gen::Options options;
    options.bundles = 700;
    gen::Image image = gen::generate(1 * 7919 + 13, options);
    Model m;
    load(m, image);
    m.load_bank(0, 0, image.words);
    m.start(0, 0);
    for (unsigned steps = 0; !m.stopped() && steps < 500000; ++steps)
      if (m.step().status == StepResult::Status::fault) break;
    check(m.stopped() && m.fault() == Fault::none, "preempt_random slot 1 kernel: reaches done");
    check(m.program_errors().empty(), "preempt_random slot 1 kernel: one element type on a carry",
          m.program_errors().empty() ? "" : "rule " + std::to_string(m.program_errors()[0].rule) + " at pc " +
              std::to_string(m.program_errors()[0].pc) + ": " + m.program_errors()[0].text);
  }

  // every release-1 op of every slot issued at least once
  std::set<std::string> missing;
  for (unsigned slot = 0; slot < 5; ++slot)
    for (unsigned op = 0; op < 64; ++op) {
      const char* name = assembler::mnemonic(slot, op);
      if (!name) continue;
      std::string text = name;
      bool later = text == "reserved" || text == "commit" || text.find("csr") != std::string::npos ||
                   text.rfind("jacc.", 0) == 0;
      if (later) continue;
      if (!used.count(name)) missing.insert(name);
    }
  std::string list;
  for (const auto& n : missing) list += " " + n;
  check(missing.empty(), "generator: every op issued", "missing:" + list);
  check_eq(push_codes, 0xF, "generator: dma.go results accepted, queue full, overlap and refused by rule");

  // CSR WALKS, JACC AND CARRY CHAINS
  // Legal programs that issue every CSR, JACC and commit op, pop before any
  // walk, hit the walk error, and chain segmented ops at the carry-to-carry
  // latency.
  {
    std::map<std::string, unsigned> csr_used;
    unsigned chained = 0, walk_errors = 0, early_pops = 0;
    for (unsigned seed = 1; seed <= seeds; ++seed) {
      gen::Options options;
      options.csr = true;
      options.carry_chain = true;
      gen::Image image = gen::generate(seed, options);
      std::string name = "csr seed " + std::to_string(seed);
      Model m;
      load(m, image);
      m.load_bank(0, 0, image.words);
      m.start(0, 0);
      StepResult last;
      uint64_t last_segment = 0;
      bool walked = false;
      for (unsigned steps = 0; !m.stopped() && steps < 500000; ++steps) {
        last = m.step();
        if (last.status == StepResult::Status::fault) break;
        for (const std::string& op : last.ops) {
          csr_used[op]++;
          if (op.rfind("vseg", 0) == 0 && op != "vsegclr") {
            if (last_segment && last.bundle - last_segment == 3) ++chained;
            last_segment = last.bundle;
          }
          bool pop = op == "csr.pop" || op == "vgather.csr" || op == "csr.val" || op == "vscatter.csr";
          if (pop && !walked && !m.walk().started) ++early_pops;
        }
        walked = walked || m.walk().started;
        if (m.walk_error_seen()) ++walk_errors;
      }
      check(last.status == StepResult::Status::done, name + ": reaches done");
      check(m.program_errors().empty(), name + ": obeys the latency rules",
            m.program_errors().empty() ? "" : "rule " + std::to_string(m.program_errors()[0].rule) + " at pc " +
                std::to_string(m.program_errors()[0].pc) + ": " + m.program_errors()[0].text);
    }
    std::string absent;
    for (const char* op : {"csr.pop", "vgather.csr", "csr.val", "vscatter.csr", "jacc.row", "jacc.swap", "jacc.rd", "commit"})
      if (!csr_used.count(op)) absent += std::string(" ") + op;
    check(absent.empty(), "csr generator: every CSR, JACC and commit op issued", "missing:" + absent);
    check(chained > 0, "csr generator: segmented ops three bundles apart");
    check(walk_errors > 0, "csr generator: a walk error");
    check(early_pops > 0, "csr generator: pops before any walk");
    std::printf("gen: csr options, %u segmented ops three bundles apart, %u pops before a walk\n", chained, early_pops);
  }
  std::printf("gen: %lu bundles run over %u seeds\n", bundles, seeds);
  std::printf("gen: %u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
