#pragma once

#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../asm/pds_asm.h"
#include "../lockstep.h"
#include "../pds_model.h"

namespace pds::test {

using namespace pds::assembler;

// LOCK-STEP ENGINE
// A second model plays the design. Writes are delivered late and out of
// order, as the trace would give them.
struct Replay {
  std::vector<std::function<bool(Lockstep&)>> events;
};

inline Replay record(Program& p, const std::function<void(Model&)>& init, unsigned corrupt_at,
              unsigned* total = nullptr, unsigned seed = 7,
              const std::function<void(Model&)>& attach = nullptr) {
  auto owner = std::make_shared<Model>();
  Model& design = *owner;
  init(design);
  if (attach) attach(design);
  p.finish();
  design.load_bank(0, 0, p.words());
  design.start(0, 0);
  Replay replay;
  std::vector<std::pair<uint64_t, std::function<bool(Lockstep&)>>> late;
  std::mt19937 rng(seed);
  unsigned count = 0;
  while (!design.stopped()) {
    StepResult r = design.step();
    if (r.status == StepResult::Status::fault) {
      unsigned cause = static_cast<unsigned>(r.cause);
      uint32_t pc = r.pc;
      replay.events.push_back([cause, pc](Lockstep& l) { return l.fault(cause, pc); });
      break;
    }
    uint8_t tag = static_cast<uint8_t>(r.bundle);
    uint32_t pc = r.pc;
    unsigned n = r.nwords;
    replay.events.push_back([tag, pc, n](Lockstep& l) { return l.issue(tag, pc, n); });
    for (Write w : r.writes) {
      // a timing-dependent dma.go result: the design picks one of the codes
      if (w.kind == WriteKind::sreg && w.dma_result) {
        std::vector<uint32_t> codes;
        for (uint32_t code = 0; code < 8; ++code)
          if (w.allowed_codes >> code & 1) codes.push_back(code);
        w.value = codes[rng() % codes.size()];
        design.resolve_dma(r.bundle, w.value);
      }
      if (++count == corrupt_at) {
        w.value ^= 1;
        w.acc[0] ^= 1;
        uint64_t required = w.kind == WriteKind::store ? w.enables & ~w.optional : 1;
        unsigned byte = 0;
        while (!(required >> byte & 1)) ++byte;
        w.data[byte] ^= 1;
      }
      uint64_t when = w.visible_at + rng() % 3;
      std::function<bool(Lockstep&)> fn;
      switch (w.kind) {
        case WriteKind::sreg: {
          ScalarPort port = w.port == Port::s0 ? ScalarPort::s0 : w.port == Port::s1 ? ScalarPort::s1
                            : w.port == Port::ls ? ScalarPort::ls : ScalarPort::alu;
          fn = [port, tag, w](Lockstep& l) { return l.sreg_write(port, tag, w.index, w.value); };
          break;
        }
        case WriteKind::vreg: {
          VectorPort port = w.port == Port::ls ? VectorPort::ls : w.port == Port::fma ? VectorPort::fma : VectorPort::alu;
          fn = [port, tag, w](Lockstep& l) { return l.vreg_write(port, tag, w.index, w.data, static_cast<uint32_t>(w.enables)); };
          break;
        }
        case WriteKind::preg:
          fn = [tag, w](Lockstep& l) { return l.preg_write(tag, w.index, w.value, static_cast<uint32_t>(w.enables)); };
          break;
        case WriteKind::acc:
          fn = [tag, w](Lockstep& l) { return l.acc_write(tag, w.index, w.acc, static_cast<uint32_t>(w.enables)); };
          break;
        case WriteKind::fpstatus:
          fn = [tag, w](Lockstep& l) { return l.fpstat(tag, w.value); };
          break;
        case WriteKind::store:
          fn = [tag, w](Lockstep& l) { return l.store(tag, w.address, w.data, w.enables & ~w.optional); };
          break;
      }
      late.push_back({when, fn});
    }
    for (const auto& f : r.flags) {
      uint64_t lands = f.lands;
      late.push_back({lands, [tag, lands, owner](Lockstep& l) { return l.fpstat(tag, owner->fp_status_landed(lands)); }});
    }
    // release the writes that are due
    for (auto it = late.begin(); it != late.end();) {
      if (it->first <= r.bundle + 1) {
        replay.events.push_back(it->second);
        it = late.erase(it);
      } else {
        ++it;
      }
    }
  }
  for (auto& l : late) replay.events.push_back(l.second);
  if (design.stopped() && design.fault() == Fault::none) replay.events.push_back([](Lockstep& l) { return l.done(); });
  if (total) *total = count;
  return replay;
}

inline bool play(Program& p, const std::function<void(Model&)>& init, unsigned corrupt_at, std::string& message,
                 const std::function<void(Model&)>& attach = nullptr, unsigned seed = 7) {
  Replay replay = record(p, init, corrupt_at, nullptr, seed, attach);
  Model model;
  init(model);
  if (attach) attach(model);
  model.load_bank(0, 0, p.words());
  model.start(0, 0);
  Lockstep lock(model);
  bool ok = true;
  for (auto& e : replay.events) ok = e(lock) && ok;
  ok = lock.finish() && ok;
  message = lock.mismatch();
  return ok && !lock.failed();
}

}  // namespace pds::test
