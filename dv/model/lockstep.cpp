#include "lockstep.h"

#include <cstdio>

namespace pds {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string lanes_text(const VReg& data, uint64_t enables) {
  std::string text;
  char part[16];
  for (unsigned i = 0; i < kLanes; ++i) {
    if (!(enables >> i & 1)) continue;
    std::snprintf(part, sizeof part, "%s%u:%04x", text.empty() ? "" : " ", i,
                  data[2 * i] | data[2 * i + 1] << 8);
    text += part;
  }
  return text.empty() ? "no lanes" : text;
}

uint16_t lane(const VReg& data, unsigned i) { return static_cast<uint16_t>(data[2 * i] | data[2 * i + 1] << 8); }

const char* kind_name(WriteKind kind) {
  switch (kind) {
    case WriteKind::sreg: return "sreg";
    case WriteKind::vreg: return "vreg";
    case WriteKind::preg: return "preg";
    case WriteKind::acc: return "acc";
    case WriteKind::fpstatus: return "fpstatus";
    case WriteKind::store: return "store";
  }
  return "?";
}

}  // namespace

std::string Lockstep::where(const Record& record) const {
  std::string ops;
  for (const auto& op : record.ops) ops += (ops.empty() ? "" : " ") + op;
  char text[96];
  std::snprintf(text, sizeof text, "bundle pc 0x%04x tag %u (#%llu: ", record.pc, record.tag,
                static_cast<unsigned long long>(record.bundle));
  return text + ops + ")";
}

bool Lockstep::fail(const Record* record, const std::string& op, const std::string& expected,
                    const std::string& seen) {
  if (!mismatch_.empty()) return false;
  mismatch_ = (record ? where(*record) : std::string("no bundle")) + ", op " + op +
              ": expected " + expected + ", seen " + seen;

  // A result the program left undefined may differ later on, so the first
  // program error goes with the mismatch.
  if (!model_.program_errors().empty()) {
    const ProgramError& error = model_.program_errors().front();
    mismatch_ += " (after a program error, rule " + std::to_string(error.rule) + " at pc " + hex(error.pc) + ": " +
                 error.text + ")";
  }
  return false;
}

// ISSUE
bool Lockstep::issue(uint8_t tag, uint32_t pc, unsigned nwords) {
  if (failed()) return false;
  issues_.push_back({tag, pc, nwords});
  return step_pending();
}

// Steps the model for queued issues. A bundle waits while a timing-dependent
// dma.go result it may depend on has not been seen from the design.
// A kernel that has ended waits for a start or NEXT before its successor's
// issues are stepped.
bool Lockstep::step_pending() {
  while (!failed()) {
    if (!apply_host_events()) return false;
    // A kernel that starts, resumes or is switched to brings its own FP
    // status, and the core reports no write for it.
    if (model_.kernel_starts() != starts_seen_) {
      starts_seen_ = model_.kernel_starts();
      fp_seen_ = model_.fp_status();
    }
    if (issues_.empty() || held_) return true;
    if (model_.stopped() && model_.fault() == Fault::none && model_dones_ > 0) return true;
    if (model_.next_needs_dma_result()) return true;
    IssueEvent e = issues_.front();
    issues_.pop_front();
    Record& rec = records_[e.tag];
    std::string missing;
    if (live_[e.tag] && !record_complete(rec, &missing)) {
      return fail(&rec, "tag reuse", "all writes of the earlier bundle with this tag", missing);
    }
    StepResult r = model_.step();
    rec = Record();
    rec.tag = e.tag;
    rec.pc = r.pc;
    rec.bundle = r.bundle;
    rec.ops = r.ops;
    rec.stepped = true;
    live_[e.tag] = true;
    ++bundles_;
    if (r.status == StepResult::Status::stopped) {
      return fail(&rec, "issue", "no issue after the kernel ended or faulted", "pc " + hex(e.pc));
    }
    if (r.status == StepResult::Status::fault) {
      return fail(&rec, "issue", "fault cause " + std::to_string(static_cast<unsigned>(r.cause)),
                  "issue of pc " + hex(e.pc));
    }
    if (r.pc != e.pc) return fail(&rec, "issue", "pc " + hex(r.pc), "pc " + hex(e.pc));
    if (r.nwords != e.nwords) {
      return fail(&rec, "issue", std::to_string(r.nwords) + " words", std::to_string(e.nwords) + " words");
    }
    if (r.status == StepResult::Status::done) ++model_dones_;
    for (const Write& w : r.writes) {
      if (w.kind == WriteKind::store) {
        for (unsigned k = 0; k < kVectorBytes; ++k) {
          if (!(w.enables >> k & 1)) continue;
          uint32_t a = (w.address + k) % kVmBytes;
          auto it = rec.store_bytes.find(a);
          bool optional = (w.optional >> k & 1) != 0;
          if (it == rec.store_bytes.end()) {
            rec.store_bytes[a] = StoreByte{w.data[k], {w.data[k]}, optional, false, -1};
          } else {
            it->second.final_value = w.data[k];
            it->second.allowed.push_back(w.data[k]);
            it->second.optional = it->second.optional && optional;
          }
        }
      }
      rec.writes.push_back({w, false});
    }
    rec.flags = r.flags;

    // writes that arrived before the issue was stepped
    std::vector<Event> waiting;
    waiting.swap(early_);
    for (const Event& ev : waiting) {
      if (ev.tag == e.tag) {
        if (!match(rec, ev)) return false;
      } else {
        early_.push_back(ev);
      }
    }
  }
  return !failed();
}

bool Lockstep::deliver(const Event& event) {
  if (failed()) return false;
  bool queued = false;
  for (const IssueEvent& e : issues_)
    if (e.tag == event.tag) queued = true;
  if (queued) {
    early_.push_back(event);
    return true;
  }
  uint8_t before = static_cast<uint8_t>(event.tag - 1);
  if (!live_[event.tag] && !(event.kind == Event::Kind::fpstat && live_[before])) {
    return fail(nullptr, "write", "a write of an issued bundle", "a write with tag " + std::to_string(event.tag));
  }
  if (!live_[event.tag]) {
    Record& rec = records_[event.tag];
    rec = Record();
    rec.tag = event.tag;
  }
  if (!match(records_[event.tag], event)) return false;
  return step_pending();
}

// MATCHING
bool Lockstep::match(Record& rec, const Event& ev) {
  ++writes_;
  switch (ev.kind) {
    case Event::Kind::sreg: {
      if (ev.index == 0) return true;
      static const Port ports[4] = {Port::s0, Port::s1, Port::ls, Port::alu};
      Port port = ports[ev.port & 3];
      for (Expected& x : rec.writes) {
        const Write& w = x.write;
        if (x.seen || w.kind != WriteKind::sreg || w.port != port || w.index != ev.index) continue;
        x.seen = true;
        if (w.op == "dma.go") ++push_results_[ev.value & 7];
        if (w.dma_result) {
          if (ev.value > 7 || !(w.allowed_codes >> ev.value & 1)) {
            return fail(&rec, w.op + " r" + std::to_string(w.index), "result code in mask " + hex(w.allowed_codes),
                        std::to_string(ev.value));
          }
          model_.resolve_dma(rec.bundle, ev.value);
          return true;
        }
        if (w.value != ev.value) {
          return fail(&rec, w.op + " r" + std::to_string(w.index), hex(w.value), hex(ev.value));
        }
        return true;
      }
      return fail(&rec, "sreg write", "no write on this port", "r" + std::to_string(ev.index) + " = " + hex(ev.value));
    }
    case Event::Kind::vreg: {
      static const Port ports[3] = {Port::ls, Port::fma, Port::alu};
      Port port = ports[ev.port % 3];
      for (Expected& x : rec.writes) {
        const Write& w = x.write;
        if (x.seen || w.kind != WriteKind::vreg || w.port != port || w.index != ev.index) continue;
        x.seen = true;
        std::string name = w.op + " v" + std::to_string(w.index);
        if (w.enables != ev.enables) return fail(&rec, name, "lanes " + hex(w.enables), "lanes " + hex(ev.enables));
        if (w.any_data) return true;
        for (unsigned i = 0; i < kLanes; ++i)
          if ((w.enables >> i & 1) && lane(w.data, i) != lane(ev.data, i)) {
            return fail(&rec, name, lanes_text(w.data, w.enables), lanes_text(ev.data, ev.enables));
          }
        return true;
      }
      if (ev.enables == 0) return true;
      return fail(&rec, "vreg write", "no write on this port", "v" + std::to_string(ev.index) + " " +
                  lanes_text(ev.data, ev.enables));
    }
    case Event::Kind::preg: {
      if (ev.index == 0) return true;
      for (Expected& x : rec.writes) {
        const Write& w = x.write;
        if (x.seen || w.kind != WriteKind::preg || w.index != ev.index) continue;
        x.seen = true;
        std::string name = w.op + " p" + std::to_string(w.index);
        if (w.enables != ev.enables) return fail(&rec, name, "lanes " + hex(w.enables), "lanes " + hex(ev.enables));
        if ((w.value ^ ev.value) & w.enables) return fail(&rec, name, hex(w.value & w.enables), hex(ev.value & w.enables));
        return true;
      }
      if (ev.enables == 0) return true;
      return fail(&rec, "preg write", "no predicate write", "p" + std::to_string(ev.index) + " = " + hex(ev.value));
    }
    case Event::Kind::acc: {
      for (Expected& x : rec.writes) {
        const Write& w = x.write;
        if (x.seen || w.kind != WriteKind::acc || w.index != ev.index) continue;
        x.seen = true;
        std::string name = w.op + " acc" + std::to_string(w.index);
        if (w.enables != ev.enables) return fail(&rec, name, "lanes " + hex(w.enables), "lanes " + hex(ev.enables));
        const uint64_t mask = (uint64_t(1) << 40) - 1;
        for (unsigned i = 0; i < kLanes; ++i)
          if ((w.enables >> i & 1) && ((uint64_t(w.acc[i]) ^ uint64_t(ev.acc[i])) & mask)) {
            return fail(&rec, name + " lane " + std::to_string(i), hex(uint64_t(w.acc[i]) & mask),
                        hex(uint64_t(ev.acc[i]) & mask));
          }
        return true;
      }
      if (ev.enables == 0) return true;
      return fail(&rec, "acc write", "no accumulator write", "acc" + std::to_string(ev.index));
    }
    case Event::Kind::fpstat: {
      uint32_t value = ev.value & 0xF;
      for (Expected& x : rec.writes) {
        const Write& w = x.write;
        if (x.seen || w.kind != WriteKind::fpstatus) continue;
        x.seen = true;
        fp_seen_ = value;
        if (w.value != value) return fail(&rec, w.op + " FP status", hex(w.value), hex(value));
        return true;
      }
      // The core reports the FP status that a commit's page writes with the
      // tag of the bundle after the commit, which may not have issued yet.
      Record& before = records_[static_cast<uint8_t>(rec.tag - 1)];
      for (Expected& x : before.writes) {
        if (x.seen || x.write.kind != WriteKind::fpstatus || x.write.op != "commit") continue;
        x.seen = true;
        fp_seen_ = value;
        if (x.write.value != value) return fail(&before, "commit FP status", hex(x.write.value), hex(value));
        return true;
      }
      // A sticky OR from one of the bundle's FP ops: the value holds that
      // op's flags and what was seen before, and nothing that cannot have
      // landed yet.
      if (rec.flags.empty()) return fail(&rec, "FP status", "no FP status change", hex(value));
      bool ok = false;
      uint32_t lower = 0, upper = 0;
      for (const auto& f : rec.flags) {
        upper = model_.fp_status_upper(f.lands);
        lower = f.value | (fp_seen_ & upper);
        uint32_t floor = lower;
        if ((value & floor) == floor && (value & ~upper) == 0) ok = true;
      }
      fp_seen_ = value;
      if (!ok) return fail(&rec, "FP status", "between " + hex(lower) + " and " + hex(upper), hex(value));
      return true;
    }
    case Event::Kind::store: {
      for (unsigned k = 0; k < kVectorBytes; ++k) {
        if (!(ev.enables >> k & 1)) continue;
        uint32_t a = (ev.address + k) % kVmBytes;
        uint8_t v = ev.data[k];
        auto it = rec.store_bytes.find(a);
        if (it == rec.store_bytes.end()) {
          return fail(&rec, "store", "no store to byte " + hex(a), hex(v));
        }
        bool allowed = false;
        for (uint8_t c : it->second.allowed) allowed = allowed || c == v;
        if (!allowed) return fail(&rec, "store", "byte " + hex(a) + " = " + hex(it->second.final_value), hex(v));
        it->second.seen = true;
        it->second.last = v;
      }
      return true;
    }
  }
  return true;
}

bool Lockstep::record_complete(const Record& rec, std::string* missing) const {
  for (const Expected& x : rec.writes) {
    if (x.seen || x.write.kind == WriteKind::store) continue;
    if (missing) *missing = std::string(kind_name(x.write.kind)) + " " + std::to_string(x.write.index) + " of " + x.write.op;
    return false;
  }
  for (const auto& [address, b] : rec.store_bytes) {
    if (b.optional) continue;
    if (!b.seen || b.last != b.final_value) {
      if (missing) *missing = "store byte " + hex(address);
      return false;
    }
  }
  return true;
}

// DESIGN EVENTS
bool Lockstep::sreg_write(ScalarPort port, uint8_t tag, unsigned index, uint32_t data) {
  Event e{};
  e.kind = Event::Kind::sreg;
  e.tag = tag;
  e.port = static_cast<unsigned>(port);
  e.index = index;
  e.value = data;
  return deliver(e);
}

bool Lockstep::vreg_write(VectorPort port, uint8_t tag, unsigned index, const VReg& data,
                          uint32_t lane_enables) {
  Event e{};
  e.kind = Event::Kind::vreg;
  e.tag = tag;
  e.port = static_cast<unsigned>(port);
  e.index = index;
  e.data = data;
  e.enables = lane_enables;
  return deliver(e);
}

bool Lockstep::preg_write(uint8_t tag, unsigned index, uint32_t data, uint32_t lane_enables) {
  Event e{};
  e.kind = Event::Kind::preg;
  e.tag = tag;
  e.index = index;
  e.value = data;
  e.enables = lane_enables;
  return deliver(e);
}

bool Lockstep::acc_write(uint8_t tag, unsigned index, const AccReg& data, uint32_t lane_enables) {
  Event e{};
  e.kind = Event::Kind::acc;
  e.tag = tag;
  e.index = index;
  e.acc = data;
  e.enables = lane_enables;
  return deliver(e);
}

bool Lockstep::fpstat(uint8_t tag, uint32_t value) {
  Event e{};
  e.kind = Event::Kind::fpstat;
  e.tag = tag;
  e.value = value;
  return deliver(e);
}

bool Lockstep::store(uint8_t tag, uint32_t address, const VReg& data, uint64_t byte_enables) {
  Event e{};
  e.kind = Event::Kind::store;
  e.tag = tag;
  e.address = address % kVmBytes;
  e.data = data;
  e.enables = byte_enables;
  return deliver(e);
}

bool Lockstep::fault(unsigned cause, uint32_t pc) {
  if (failed() || !step_pending()) return false;
  if (!issues_.empty()) return fail(nullptr, "fault", "issued bundles stepped first", "fault at " + hex(pc));
  StepResult r = model_.step();
  Record rec;
  rec.pc = r.pc;
  rec.bundle = r.bundle;
  rec.ops = r.ops;
  if (r.status != StepResult::Status::fault) {
    return fail(&rec, "fault", "no fault", "cause " + std::to_string(cause) + " at " + hex(pc));
  }
  if (static_cast<unsigned>(r.cause) != cause || r.pc != pc) {
    return fail(&rec, "fault", "cause " + std::to_string(static_cast<unsigned>(r.cause)) + " at " + hex(r.pc),
                "cause " + std::to_string(cause) + " at " + hex(pc));
  }
  return true;
}

bool Lockstep::done() {
  if (failed() || !step_pending()) return false;
  ++design_dones_;
  if (design_dones_ > model_dones_) {
    return fail(nullptr, "done", "kernel still running at pc " + hex(model_.pc()), "done");
  }
  return true;
}

// HOST EVENTS
void Lockstep::hold(bool held) {
  held_ = held;
  if (!held) step_pending();
}

bool Lockstep::add_host_event(const HostEvent& event) {
  if (failed()) return false;
  if (event.after < bundles_) {
    return fail(nullptr, "host event", "a point at or after issue " + std::to_string(bundles_) + " (already stepped)",
                "issue " + std::to_string(event.after));
  }
  auto at = host_events_.end();
  while (at != host_events_.begin() && (at - 1)->after > event.after) --at;
  host_events_.insert(at, event);
  return step_pending();
}

bool Lockstep::page_write(uint64_t after_issues, unsigned slot, uint32_t offset, uint32_t value, unsigned resp) {
  return add_host_event({HostEvent::Kind::page_write, after_issues, slot, offset, value, resp});
}

bool Lockstep::next(uint64_t after_issues, unsigned slot, bool queued, unsigned resp) {
  return add_host_event({HostEvent::Kind::next, after_issues, slot, 0, queued ? 1u : 0u, resp});
}

bool Lockstep::preempt(uint64_t after_issues) {
  return add_host_event({HostEvent::Kind::preempt, after_issues, 0, 0, 0, 0});
}

bool Lockstep::apply_host_events() {
  while (!host_events_.empty() && host_events_.front().after <= bundles_ && !failed()) {
    HostEvent event = host_events_.front();
    host_events_.erase(host_events_.begin());
    if (!apply(event)) return false;
  }
  return !failed();
}

bool Lockstep::apply(const HostEvent& event) {
  constexpr unsigned kOkay = 0, kSlverr = 2;
  std::string where_text = "host event after issue " + std::to_string(event.after);
  switch (event.kind) {
    case HostEvent::Kind::page_write: {
      HostPrediction prediction = model_.predict_page_write(event.slot, event.offset);
      unsigned expected = prediction.result == HostResult::okay ? kOkay : kSlverr;
      std::string name = "shadow page " + std::to_string(event.slot) + " offset " + hex(event.offset);
      if (!prediction.either && event.resp != expected) {
        return fail(nullptr, name + " (" + where_text + ")", "resp " + std::to_string(expected),
                    "resp " + std::to_string(event.resp));
      }
      model_.page_write(event.slot, event.offset, event.value, event.resp == kSlverr);
      return true;
    }
    case HostEvent::Kind::next: {
      bool queued = event.value != 0;
      bool accepted = model_.queue_next(event.slot, queued);
      // NEXT and done race to the issue boundary. A NEXT the design took
      // just before the done it reports after it starts the slot now.
      if (!accepted && event.resp == kOkay && queued && model_.stopped() && model_.fault() == Fault::none &&
          model_dones_ > 0 && model_.active_slot() != (event.slot & 1)) {
        accepted = model_.start_kernel(event.slot, false);
        fp_seen_ = model_.fp_status();
      }
      if (accepted != (event.resp == kOkay)) {
        return fail(nullptr, "NEXT (" + where_text + ")", accepted ? "accepted" : "refused",
                    "resp " + std::to_string(event.resp));
      }
      return true;
    }
    case HostEvent::Kind::preempt:
      if (!model_.preempt()) return fail(nullptr, "preemption (" + where_text + ")", "a running kernel", "a switch");
      fp_seen_ = model_.fp_status();
      return true;
  }
  return true;
}

bool Lockstep::settled() const {
  if (!issues_.empty() || !early_.empty()) return false;
  for (unsigned t = 0; t < 256; ++t)
    if (live_[t] && !record_complete(records_[t])) return false;
  return true;
}

bool Lockstep::finish() {
  if (failed() || !step_pending()) return false;
  if (!issues_.empty()) {
    return fail(nullptr, "finish", "every issue stepped", std::to_string(issues_.size()) +
                " issues waiting for a dma.go result");
  }
  if (!early_.empty()) return fail(nullptr, "finish", "no write without an issue", "tag " + std::to_string(early_.front().tag));
  for (unsigned t = 0; t < 256; ++t) {
    std::string missing;
    if (live_[t] && !record_complete(records_[t], &missing)) return fail(&records_[t], "finish", missing, "nothing");
  }
  if (fp_seen_ != model_.fp_status()) {
    return fail(nullptr, "final FP status", hex(model_.fp_status()), hex(fp_seen_));
  }
  return true;
}

}  // namespace pds
