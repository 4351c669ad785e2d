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
  if (issues_.size() > 16) {
    mismatch_ += " (" + std::to_string(issues_.size()) + " issues not stepped" + (held_ ? ", held" : "") +
                 (order_open_ ? ", page order open" : "") + ", next pc " + hex(issues_.front().pc) + ", " +
                 std::to_string(host_events_.size()) + " host events waiting)";
  }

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
  if (issues_.size() >= 192) {
    return fail(nullptr, "issue", "fewer than 192 issues waiting to be stepped, so that no tag is reused",
                std::to_string(issues_.size()) + (held_ ? ", held" : ""));
  }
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
    if (issues_.empty() || held_ || order_open_) return true;
    if (model_.stopped() && model_.fault() == Fault::none && model_dones_ > 0) return true;
    if (model_.next_needs_dma_result()) return true;
    if (commit_wait_ && !flushing_ && issues_.size() == 1 && is_commit(issues_.front().pc)) return true;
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

bool Lockstep::is_commit(uint32_t pc) const {
  for (const std::string& op : model_.peek(pc).ops)
    if (op == "commit") return true;
  return false;
}

void Lockstep::flush_commit() {
  flushing_ = true;
  step_pending();
  flushing_ = false;
}

bool Lockstep::deliver(const Event& event) {
  if (failed()) return false;
  if (window_open_) {
    ++window_writes_;
    window_events_.push_back({windows_opened_ - 1, event});
    return check_windows();
  }
  bool queued = false;
  for (const IssueEvent& e : issues_) {
    if (e.tag == event.tag) queued = true;
    // a commit's page FP status comes with the next tag, and the commit may still wait
    if (event.kind == Event::Kind::fpstat && static_cast<uint8_t>(e.tag + 1) == event.tag) queued = true;
  }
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
        // Flags whose write point is the first bundle after the write may
        // be reported with it.
        uint32_t upper = model_.fp_status_upper(w.visible_at);
        if ((value & w.value) != w.value || (value & ~upper) != 0) {
          return fail(&rec, w.op + " FP status", w.value == upper ? hex(w.value) : "between " + hex(w.value) + " and " + hex(upper),
                      hex(value));
        }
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
      // Flags pending at a stop land after the resume under the tag of the
      // bundle whose issue is their write point, because the op's own tag is
      // not kept across the switch.
      if (rec.flags.empty()) {
        uint32_t landing = model_.fp_flags_landing(rec.bundle + 1);
        uint32_t upper = model_.fp_status_upper(rec.bundle + 1);
        uint32_t floor = landing | (fp_seen_ & upper);
        if (landing == 0) return fail(&rec, "FP status", "no FP status change", hex(value));
        if ((value & floor) != floor || (value & ~upper) != 0) {
          return fail(&rec, "FP status", "between " + hex(floor) + " and " + hex(upper), hex(value));
        }
        fp_seen_ = value;
        return true;
      }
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

bool Lockstep::page_write_at_commit(uint64_t after_issues, unsigned slot, uint32_t offset, uint32_t value,
                                    unsigned resp) {
  if (after_issues == 0) return page_write(after_issues, slot, offset, value, resp);
  HostEvent event{HostEvent::Kind::page_write, after_issues - 1, slot, offset, value, resp};
  event.at_commit = true;
  return add_host_event(event);
}

bool Lockstep::page_write_fits(const Model& model, const HostEvent& event) const {
  HostPrediction prediction = model.predict_page_write(event.slot, event.offset);
  unsigned expected = prediction.result == HostResult::okay ? 0 : 2;
  return prediction.either || event.resp == expected;
}

namespace {

// Page and page error bits as the host reads them.
std::vector<uint32_t> page_view(const Model& model, unsigned slot) {
  std::vector<uint32_t> view;
  for (uint32_t offset = 0; offset < 0xF08; offset += 4) {
    uint32_t value = 0;
    if (model.page_read(slot, offset, value)) view.push_back(value);
  }
  view.push_back(model.err_status());
  return view;
}

}  // namespace

// The model stands before the commit bundle. The branch after the apply is
// a copy that steps it.
bool Lockstep::place_at_commit(const HostEvent& event) {
  // Writes keep their order, so none goes before an apply that an earlier
  // write was placed after.
  if (after_placed_ == event.after + 1) {
    HostEvent later = event;
    later.at_commit = false;
    later.after = event.after + 1;
    ++after_apply_;
    auto at = host_events_.end();
    while (at != host_events_.begin() && (at - 1)->after > later.after) --at;
    host_events_.insert(at, later);
    return true;
  }
  Model after(model_);
  after.step();
  bool before_fits = page_write_fits(model_, event), after_fits = page_write_fits(after, event);
  HostEvent later = event;
  later.at_commit = false;
  later.after = event.after + 1;
  auto defer = [&] {
    ++after_apply_;
    after_placed_ = later.after;
    auto at = host_events_.end();
    while (at != host_events_.begin() && (at - 1)->after > later.after) --at;
    host_events_.insert(at, later);
    return true;
  };
  auto now = [&] {
    ++before_apply_;
    model_.page_write(event.slot, event.offset, event.value, event.resp == 2);
    return true;
  };
  std::string name = "shadow page " + std::to_string(event.slot) + " offset " + hex(event.offset) +
                     " written during the commit after issue " + std::to_string(event.after);
  if (!before_fits && !after_fits) {
    return fail(nullptr, name, "the response of the write before or after the apply", "resp " + std::to_string(event.resp));
  }
  if (!before_fits) return defer();
  if (!after_fits) return now();
  Model before(model_);
  before.page_write(event.slot, event.offset, event.value, event.resp == 2);
  before.step();
  after.page_write(event.slot, event.offset, event.value, event.resp == 2);
  if (page_view(before, event.slot) == page_view(after, event.slot)) return now();
  order_open_ = true;
  open_event_ = event;
  return true;
}

bool Lockstep::choose_page_order(uint32_t page_ctrl, uint32_t page_status) {
  if (!order_open_ || failed()) return !failed();
  order_open_ = false;
  const HostEvent& event = open_event_;
  Model before(model_), after(model_);
  before.page_write(event.slot, event.offset, event.value, event.resp == 2);
  before.step();
  after.step();
  after.page_write(event.slot, event.offset, event.value, event.resp == 2);
  auto fits = [&](const Model& branch) {
    uint32_t control = 0, status = 0;
    branch.page_read(event.slot, 0xF00, control);
    branch.page_read(event.slot, 0xF04, status);
    return control == page_ctrl && status == page_status;
  };
  if (fits(before)) {
    ++before_apply_;
    model_.page_write(event.slot, event.offset, event.value, event.resp == 2);
  } else if (fits(after)) {
    ++after_apply_;
    HostEvent later = event;
    later.at_commit = false;
    later.after = event.after + 1;
    after_placed_ = later.after;
    auto at = host_events_.end();
    while (at != host_events_.begin() && (at - 1)->after > later.after) --at;
    host_events_.insert(at, later);
  } else {
    uint32_t control[2] = {}, status[2] = {};
    before.page_read(event.slot, 0xF00, control[0]);
    before.page_read(event.slot, 0xF04, status[0]);
    after.page_read(event.slot, 0xF00, control[1]);
    after.page_read(event.slot, 0xF04, status[1]);
    return fail(nullptr, "shadow page " + std::to_string(event.slot) + " after the write of " + hex(event.value) +
                " to offset " + hex(event.offset) + " (resp " + std::to_string(event.resp) + ") during the commit after issue " +
                std::to_string(event.after),
                "PAGE_CTRL " + hex(control[0]) + ", PAGE_STATUS " + hex(status[0]) + " (write before the apply) or " +
                hex(control[1]) + ", " + hex(status[1]) + " (after)",
                "PAGE_CTRL " + hex(page_ctrl) + ", PAGE_STATUS " + hex(page_status));
  }
  return step_pending();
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
      if (event.at_commit) return place_at_commit(event);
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
    case HostEvent::Kind::preempt: {
      SwitchImage image = switch_begin(model_.active_slot() ^ 1);
      image.outgoing = true;
      saved_fp_[model_.active_slot()] = model_.fp_status();
      if (!model_.preempt()) return fail(nullptr, "preemption (" + where_text + ")", "a running kernel", "a switch");
      fp_seen_ = model_.fp_status();
      switch_end(image);
      return check_windows();
    }
  }
  return true;
}

bool Lockstep::start_kernel(unsigned slot, bool fresh) {
  if (failed()) return false;
  SwitchImage image = switch_begin(slot);
  if (fresh) {
    image.fresh = true;
    image.image_fp = 0;
  }
  if (!model_.start_kernel(slot, fresh)) return false;
  switch_end(image);
  return check_windows();
}

// SWITCH WINDOWS
Lockstep::SwitchImage Lockstep::switch_begin(unsigned to_slot) const {
  SwitchImage image;
  image.from_slot = model_.active_slot();
  image.to_slot = to_slot & 1;
  image.fresh = !model_.image_valid(to_slot);
  image.image_fp = image.fresh ? 0 : saved_fp_[to_slot & 1];
  for (unsigned i = 0; i < kNumSregs; ++i) image.sreg_out[i] = model_.sreg(i);
  for (unsigned i = 0; i < kNumVregs; ++i) image.vreg_out[i] = model_.vreg(i);
  return image;
}

void Lockstep::switch_end(SwitchImage& image) {
  image.final_fp = model_.fp_status();
  for (unsigned i = 0; i < kNumSregs; ++i) image.sreg_in[i] = model_.sreg(i);
  for (unsigned i = 0; i < kNumVregs; ++i) image.vreg_in[i] = model_.vreg(i);
  for (unsigned i = 0; i < kNumPregs; ++i) image.preg_in[i] = model_.preg(i);
  for (unsigned i = 0; i < 2; ++i) image.acc_in[i] = model_.acc(i);
  switches_.push_back(image);
}

void Lockstep::open_window() {
  window_open_ = true;
  ++windows_opened_;
}

void Lockstep::close_window() { window_open_ = false; }

bool Lockstep::check_windows() {
  while (!failed() && !window_events_.empty() && window_events_.front().window < switches_.size()) {
    WindowEvent pending = window_events_.front();
    window_events_.erase(window_events_.begin());
    if (!check_window_event(switches_[pending.window], pending.event)) return false;
  }
  return !failed();
}

// A resumed kernel's registers are the model's after the switch. Those of a
// fresh start are undefined, except the INT16 accumulators, which it clears.
// A store may only be a row of the outgoing kernel's image in its context
// area: vector registers in rows 0 to 15, scalar registers in row 39.
bool Lockstep::check_window_event(const SwitchImage& image, const Event& ev) {
  std::string op = "write between slot " + std::to_string(image.from_slot) + "'s stop and slot " +
                   std::to_string(image.to_slot) + "'s first issue, tag " + std::to_string(ev.tag);
  switch (ev.kind) {
    case Event::Kind::fpstat: {
      uint32_t value = ev.value & 0xF;
      if (value == image.image_fp || value == image.final_fp) return true;
      return fail(nullptr, op + ", FP status", hex(image.image_fp) + " (image) or " + hex(image.final_fp) + " (page applied)",
                  hex(value));
    }
    case Event::Kind::sreg:
      if (ev.index == 0 || image.fresh || ev.value == image.sreg_in[ev.index % kNumSregs]) return true;
      return fail(nullptr, op + ", r" + std::to_string(ev.index), hex(image.sreg_in[ev.index % kNumSregs]), hex(ev.value));
    case Event::Kind::vreg: {
      if (ev.enables == 0 || image.fresh) return true;
      const VReg& expected = image.vreg_in[ev.index % kNumVregs];
      for (unsigned i = 0; i < kLanes; ++i)
        if ((ev.enables >> i & 1) && lane(expected, i) != lane(ev.data, i)) {
          return fail(nullptr, op + ", v" + std::to_string(ev.index), lanes_text(expected, ev.enables),
                      lanes_text(ev.data, ev.enables));
        }
      return true;
    }
    case Event::Kind::preg: {
      if (ev.index == 0 || ev.enables == 0 || image.fresh) return true;
      uint32_t expected = image.preg_in[ev.index % kNumPregs];
      if (((expected ^ ev.value) & ev.enables) == 0) return true;
      return fail(nullptr, op + ", p" + std::to_string(ev.index), hex(expected & ev.enables), hex(ev.value & ev.enables));
    }
    case Event::Kind::acc: {
      const uint64_t mask = (uint64_t(1) << 40) - 1;
      for (unsigned i = 0; i < kLanes; ++i) {
        if (!(ev.enables >> i & 1)) continue;
        uint64_t expected = image.fresh ? 0 : uint64_t(image.acc_in[ev.index & 1][i]) & mask;
        if ((uint64_t(ev.acc[i]) & mask) != expected) {
          return fail(nullptr, op + ", acc" + std::to_string(ev.index) + " lane " + std::to_string(i), hex(expected),
                      hex(uint64_t(ev.acc[i]) & mask));
        }
      }
      return true;
    }
    case Event::Kind::store: {
      uint32_t area = kContextBase + kContextBytes * image.from_slot;
      for (unsigned k = 0; k < kVectorBytes; ++k) {
        if (!(ev.enables >> k & 1)) continue;
        uint32_t a = (ev.address + k) % kVmBytes;
        if (!image.outgoing || a < area || a >= area + kContextBytes) {
          return fail(nullptr, op + ", store", image.outgoing ? "a byte of slot " + std::to_string(image.from_slot) +
                      "'s context area" : "no store", "byte " + hex(a) + " = " + hex(ev.data[k]));
        }
        uint32_t offset = a - area;
        int expected = -1;
        if (offset < 0x800) expected = image.vreg_out[2 * (offset / 128) + (offset % 128) / 64][offset % 64];
        if (offset >= 0x1380 && offset < 0x1400) {
          unsigned reg = (offset - 0x1380) / 4;
          expected = reg ? static_cast<int>(image.sreg_out[reg] >> (8 * (offset % 4)) & 0xFF) : 0;
        }
        if (expected >= 0 && ev.data[k] != expected) {
          return fail(nullptr, op + ", context row " + std::to_string(offset / 128) + " byte " + hex(offset),
                      hex(static_cast<unsigned>(expected)), hex(ev.data[k]));
        }
      }
      return true;
    }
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
  flushing_ = true;
  bool stepped = !failed() && step_pending();
  flushing_ = false;
  if (!stepped) return false;
  if (!issues_.empty()) {
    return fail(nullptr, "finish", "every issue stepped", std::to_string(issues_.size()) +
                " issues waiting for a dma.go result");
  }
  if (!early_.empty()) return fail(nullptr, "finish", "no write without an issue", "tag " + std::to_string(early_.front().tag));
  if (!window_events_.empty()) {
    return fail(nullptr, "finish", "a switch for every write between kernels",
                "tag " + std::to_string(window_events_.front().event.tag) + " in a window with no switch");
  }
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
