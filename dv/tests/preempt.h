#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "directed.h"

namespace tb {

constexpr uint32_t kCtxSwitching = 1u << 2;

// HOST-SIDE KERNEL SWITCHING
// The two slots' programs sit at disjoint word addresses, so the issue trace
// tells which kernel a bundle belongs to. The first bundle of the other
// kernel after a PREEMPT write marks the switch. The monitor's switch event,
// which moves the model to the other slot, must have come before it.
class KernelSwitch {
 public:
  struct Stop {
    unsigned slot = 0;          // slot that was stopped
    uint32_t next_pc = ~0u;     // its first bundle when it next runs
    bool resumed = false;
    uint64_t requested = 0;     // cycle of the PREEMPT write
    uint64_t switched = 0;      // cycle of the other kernel's first issue
    uint64_t accepted = 0;      // AW and W handshakes of the write done
  };

  // PCs at or above split belong to slot 1.
  KernelSwitch(Harness& h, uint32_t split) : h_(h), split_(split) {
    h_.issue_observer = [this](unsigned pc) { on_issue(pc); };
  }
  ~KernelSwitch() { h_.issue_observer = nullptr; }

  unsigned slot_of(uint32_t pc) const { return pc >= split_ ? 1 : 0; }
  unsigned running() const { return running_; }
  uint32_t last_pc() const { return last_pc_; }
  bool pending() const { return pending_ != nullptr; }
  // True during the observer call for the first bundle of a stopped kernel
  // that runs again.
  bool just_resumed() const { return just_resumed_; }
  const std::vector<Stop>& stops() const { return stops_; }
  uint64_t worst_switch() const { return worst_; }

  // Called on every issue before the engine sees it.
  std::function<void(uint32_t)> observer;

  // Sends PREEMPT without waiting, so it can be called from the observer.
  void request() {
    if (pending_) return;
    switch_events_ = h_.switch_events;
    pending_ = h_.host.write(kRegPreempt, 1);
    requested_ = h_.cycle();
  }

  // Sends PREEMPT with AW and W raised at the given cycle.
  void request_at(uint64_t cycle) {
    if (pending_) return;
    switch_events_ = h_.switch_events;
    pending_ = h_.preempt_at(cycle);
    requested_ = cycle;
    timed_ = true;
  }

  // Waits until the switch requested last has been seen in the issue trace.
  bool wait(uint64_t limit) {
    auto access = pending_;
    if (!access) return h_.fail("no PREEMPT was requested");
    if (!h_.run_until([&] { return access->complete; }, 2000, "PREEMPT write")) return false;
    if (access->resp != kRespOkay) {
      return h_.fail("PREEMPT answered resp " + std::to_string(access->resp) + " while slot " +
                     std::to_string(running_) + " ran");
    }
    return h_.run_until([&] { return pending_ == nullptr; }, limit, "the other kernel's first bundle after PREEMPT");
  }

  // The engine learns the switch only from the issue trace, so a request
  // still open at the end is a failure of the test.
  bool idle_check() {
    if (pending_ && pending_->complete && pending_->resp != kRespOkay) {
      return h_.fail("PREEMPT answered resp " + std::to_string(pending_->resp) + " while slot " +
                     std::to_string(running_) + " ran");
    }
    if (pending_) return h_.fail("PREEMPT requested at cycle " + std::to_string(requested_) + " but no switch seen");
    return true;
  }

 private:
  void on_issue(uint32_t pc) {
    unsigned slot = slot_of(pc);
    if (slot != running_ && pending_) {
      Stop stop;
      stop.slot = running_;
      // The host raises the write's valid up to max_valid_delay cycles
      // after it starts, so the count begins there.
      stop.requested = pending_->issued_at + (timed_ ? 0 : HostConfig().max_valid_delay);
      stop.accepted = pending_->accepted_at;
      stop.switched = h_.cycle();
      uint64_t cycles = stop.switched > stop.requested ? stop.switched - stop.requested : 0;
      if (cycles > worst_) worst_ = cycles;
      if (cycles > kSwitchLimit) {
        h_.fail("switch took " + std::to_string(cycles) + " cycles from the PREEMPT write, limit " +
                std::to_string(kSwitchLimit));
      }
      if (h_.switch_events != switch_events_ + 1) {
        h_.fail(std::to_string(h_.switch_events - switch_events_) +
                " switch events from the monitor before the other kernel's first bundle, expected 1");
      }
      switch_events_ = h_.switch_events;
      stops_.push_back(stop);
      pending_ = nullptr;
      timed_ = false;
    } else if (slot != running_ && !stops_.empty() && stops_.back().slot == slot && !stops_.back().resumed) {
      stops_.back().next_pc = pc;
      stops_.back().resumed = true;
      just_resumed_ = true;
    }
    running_ = slot;
    last_pc_ = pc;
    if (observer) observer(pc);
    just_resumed_ = false;
  }

  Harness& h_;
  uint32_t split_;
  unsigned running_ = 0;
  uint32_t last_pc_ = 0;
  bool just_resumed_ = false;
  uint64_t switch_events_ = 0;
  std::shared_ptr<HostAccess> pending_;
  bool timed_ = false;
  uint64_t requested_ = 0;
  uint64_t worst_ = 0;
  std::vector<Stop> stops_;
};

// Word addresses of the bundles that a Schedule folded into its loop.
template <typename ScheduleType>
std::map<uint32_t, unsigned> folded_body(const ScheduleType& schedule) {
  std::map<uint32_t, unsigned> copies;
  for (size_t t = 0; t < schedule.size(); ++t) ++copies[schedule.address(t)];
  std::map<uint32_t, unsigned> body;
  unsigned position = 0;
  for (const auto& [address, count] : copies)
    if (count > 1) body[address] = position++;
  return body;
}

// Word addresses from first to last, bundle by bundle, of a loop body
// written by hand.
inline std::map<uint32_t, unsigned> body_between(const std::vector<uint32_t>& bundle_addresses) {
  std::map<uint32_t, unsigned> body;
  for (unsigned k = 0; k < bundle_addresses.size(); ++k) body[bundle_addresses[k]] = k;
  return body;
}

// Expects (CTX_STATUS & 3) to equal the given image-valid bits.
inline bool expect_images(Harness& h, uint32_t valid, const std::string& where) {
  uint32_t status = 0;
  if (!h.read32(kRegCtxStatus, status)) return false;
  if ((status & 3) != valid) {
    return h.fail("CTX_STATUS " + where + ": image bits " + std::to_string(status & 3) + ", expected " +
                  std::to_string(valid));
  }
  return true;
}

// Checks and clears IRQ_STATUS bit 8 after a switch.
inline bool take_switch_irq(Harness& h, const std::string& where) {
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (!(irq & kIrqSwitch)) return h.fail("IRQ_STATUS bit 8 clear " + where);
  return h.write32(kRegIrqStatus, kIrqSwitch);
}

// Waits for a done event beyond the given count and for the core to be idle.
inline bool wait_done(Harness& h, uint64_t dones, uint64_t limit, const std::string& what) {
  if (!h.run_until([&] { return h.done_events > dones || h.fault_events > 0; }, limit, what)) return false;
  if (h.fault_events) return h.fail("fault cause " + std::to_string(h.last_fault_cause) + " at pc " +
                                    std::to_string(h.last_fault_pc) + " while waiting for " + what);
  uint32_t status = 0;
  return wait_status(h, kStatusRunning | kStatusHalted, 0, 1000, status);
}

// End of a multi-kernel run: every issue stepped, every write seen and no
// program error in the model.
inline bool finish_lockstep(Harness& h) {
  if (h.failed()) return false;
  if (!h.lockstep().finish()) return h.fail("lock-step: " + h.lockstep().mismatch());
  if (!h.lockstep().program_errors().empty()) {
    const pds::ProgramError& error = h.lockstep().program_errors().front();
    return h.fail("program error (test bug), rule " + std::to_string(error.rule) + " at pc " +
                  std::to_string(error.pc) + ": " + error.text);
  }
  h.model().complete_dma();
  return true;
}

// Compares vector memory with a model run that was never switched.
inline bool compare_with_run(Harness& h, pds::Model& run, uint32_t address, uint32_t bytes, const std::string& what) {
  for (uint32_t offset = 0; offset < bytes; offset += 4) {
    uint32_t seen = 0, expected = 0;
    if (!h.read32(kVmBase + address + offset, seen)) return false;
    for (unsigned b = 0; b < 4; ++b) expected |= uint32_t(run.vm(address + offset + b)) << (8 * b);
    if (seen != expected) {
      return h.fail(what + ": word at " + std::to_string(address + offset) + " is " + std::to_string(seen) +
                    ", the uninterrupted run has " + std::to_string(expected));
    }
  }
  return true;
}

// Bytes that the design's store events wrote, so that a run's results can
// be compared without host reads.
class StoreCapture {
 public:
  explicit StoreCapture(Harness& h) : h_(h) {
    h_.store_observer = [this](uint32_t address, const pds::VReg& data, uint64_t enables) {
      for (unsigned k = 0; k < pds::kVectorBytes; ++k)
        if (enables >> k & 1) bytes_[(address + k) % pds::kVmBytes] = data[k];
    };
  }
  ~StoreCapture() { h_.store_observer = nullptr; }

  void clear() { bytes_.clear(); }

  // The bytes of the range stored since the last clear must be those that
  // the first compare of the range saw stored, each last written with the
  // reference's value.
  bool compare(pds::Model& reference, uint32_t address, uint32_t bytes, const std::string& what) {
    std::vector<uint32_t> stored;
    for (auto it = bytes_.lower_bound(address); it != bytes_.end() && it->first < address + bytes; ++it) {
      if (it->second != reference.vm(it->first)) {
        return h_.fail(what + ": byte " + std::to_string(it->first) + " stored as " + std::to_string(it->second) +
                       ", the uninterrupted run has " + std::to_string(reference.vm(it->first)));
      }
      stored.push_back(it->first);
    }
    auto first = footprints_.emplace(address, stored).first;
    if (first->second != stored) {
      auto [seen, expected] = std::mismatch(stored.begin(), stored.end(), first->second.begin(), first->second.end());
      uint32_t at = seen != stored.end() ? *seen : *expected;
      return h_.fail(what + ": " + std::to_string(stored.size()) + " bytes stored, " +
                     std::to_string(first->second.size()) + " in the first run, first difference at byte " +
                     std::to_string(at));
    }
    return true;
  }

 private:
  Harness& h_;
  std::map<uint32_t, uint8_t> bytes_;
  std::map<uint32_t, std::vector<uint32_t>> footprints_;   // by range start
};

// TIMED SWEEP OVER LOOP BODIES
// Kernel A first runs alone, and the issue cycle of each of its bundles is
// recorded, counted from its first bundle. Every later run stops it once:
// the PREEMPT write is raised a lead of a few cycles before the recorded
// issue cycle of one loop-body bundle, so that the request takes effect in
// that cycle, and the stop point is A's first bundle after the resume. In a
// run, kernel A is slot 0 at entry 0, kernel B in slot 1 runs fresh to done
// and START resumes A. The test's checks follow every run. The lead that
// reached its bundle last is tried first, then its neighbours, until the
// bundle has been a stop point or the leads are used up.
struct TimedBody {
  std::string name;
  std::map<uint32_t, unsigned> positions;   // word address to position in the body
};

struct TimedAttempt {
  unsigned body = 0;
  unsigned position = 0;
  uint64_t target = 0;         // recorded issue cycle of the aimed bundle
  uint64_t request = 0;        // cycle AW and W were raised
  uint64_t accepted = 0;       // cycle both were accepted
  int lead = 0;
  uint32_t stop_pc = ~0u;      // A's first bundle after the resume
  bool diverged = false;       // A issued off its recorded cycles before the stop
  size_t before_stop = 0;      // A's bundles before the stop
  size_t same = 0;             // of those, issued in their recorded cycle before the first that was not
};

class TimedSweep {
 public:
  static constexpr unsigned kLeads = 7;
  static constexpr size_t kImageWords = pds::Model::kContextRows * pds::Model::kContextRowBytes / 16;

  TimedSweep(Harness& h, KernelSwitch& kernel_switch, std::vector<TimedBody> bodies)
      : h_(h), switch_(kernel_switch), bodies_(std::move(bodies)) {
    for (const TimedBody& body : bodies_) covered_.emplace_back(body.positions.size(), false);
  }

  // after_run takes the run number, 0 and 1 for the runs without a switch.
  bool run(const std::function<bool(unsigned)>& after_run) {
    switch_.observer = [this](uint32_t pc) { observe(pc); };
    bool ok = sweep(after_run);
    switch_.observer = nullptr;
    return ok;
  }

  const std::vector<TimedAttempt>& attempts() const { return attempts_; }
  unsigned diverged() const {
    unsigned count = 0;
    for (const TimedAttempt& attempt : attempts_) count += attempt.diverged;
    return count;
  }
  // The most bundles before a stop that left their recorded cycle.
  size_t most_off_timing() const {
    size_t most = 0;
    for (const TimedAttempt& attempt : attempts_) most = std::max(most, attempt.before_stop - attempt.same);
    return most;
  }
  unsigned hits() const { return hits_; }
  // The two runs without a switch differed in their timing.
  bool unrepeated() const { return unrepeated_; }
  unsigned switches() const { return switches_; }
  uint64_t recorded_cycles() const { return recorded_.empty() ? 0 : recorded_.back().cycle; }
  int lead() const { return lead_; }

  std::string where(uint32_t pc) const {
    for (unsigned b = 0; b < bodies_.size(); ++b) {
      auto it = bodies_[b].positions.find(pc);
      if (it != bodies_[b].positions.end()) return bodies_[b].name + " " + std::to_string(it->second);
    }
    return pc == ~0u ? "no stop" : "word " + std::to_string(pc);
  }

 private:
  void observe(uint32_t) {
    if (started_ || switch_.running() != 0) return;
    started_ = true;
    first_ = h_.cycle();
    if (aimed_) switch_.request_at(first_ + request_);
  }

  // One run of A from START to done, with at most one stop.
  bool round(bool aimed, uint64_t request) {
    trace_.clear();
    started_ = false;
    aimed_ = aimed;
    request_ = request;
    stops_before_ = switch_.stops().size();
    h_.issue_trace.clear();
    h_.trace_issues = true;
    if (!h_.start_kernel(0, 0)) return false;
    uint64_t dones = h_.done_events;
    for (;;) {
      if (!wait_done(h_, dones, 2000000, "a kernel's done")) return false;
      dones = h_.done_events;
      if (switch_.running() == 0) break;
      ++switches_;
      if (!expect_images(h_, 1, "while kernel A is stopped") || !take_switch_irq(h_, "after the switch to kernel B")) return false;
      // The image reads would shift A's timing after its resume. Only a
      // quarter of each image is read, to keep the sweeps' CPU time down,
      // and the rows take turns from run to run.
      if (!h_.drain_image_checks(400000, kImageWords)) return false;
      if (!h_.start_kernel(0, 0)) return false;
    }
    h_.trace_issues = false;
    for (const IssueEvent& event : h_.issue_trace) {
      if (switch_.slot_of(event.pc) != 0) break;
      trace_.push_back({event.cycle - first_, event.pc});
    }
    if (!switch_.idle_check() || !finish_lockstep(h_)) return false;
    if (!expect_images(h_, 0, "after kernel A ended")) return false;
    size_t stops = switch_.stops().size() - stops_before_;
    if (stops != (aimed ? 1u : 0u)) return h_.fail(std::to_string(stops) + " stops in a run of kernel A");
    return true;
  }

  bool sweep(const std::function<bool(unsigned)>& after_run) {
    if (!h_.write32(kRegIrqStatus, 0x1FF)) return false;
    // Two runs without a switch, the second giving the timing, because the
    // first run after loading does not repeat.
    if (!round(false, 0) || !after_run(0)) return false;
    std::vector<IssueEvent> first_run = trace_;
    if (!round(false, 0)) return false;
    recorded_ = trace_;
    unrepeated_ = first_run.size() != recorded_.size() ||
                  !std::equal(first_run.begin(), first_run.end(), recorded_.begin(),
                              [](const IssueEvent& a, const IssueEvent& b) { return a.pc == b.pc && a.cycle == b.cycle; });
    if (!after_run(1)) return false;

    // the middle loop pass of each body bundle
    std::vector<std::vector<uint64_t>> targets;
    for (const TimedBody& body : bodies_) {
      std::vector<uint64_t> cycles(body.positions.size());
      for (const auto& [address, position] : body.positions) {
        std::vector<uint64_t> seen;
        for (const IssueEvent& event : recorded_)
          if (event.pc == address) seen.push_back(event.cycle);
        if (seen.empty()) return h_.fail(body.name + " bundle " + std::to_string(position) + " never issued alone");
        cycles[position] = seen[seen.size() / 2];
      }
      targets.push_back(cycles);
    }

    unsigned runs = 2;
    for (unsigned b = 0; b < bodies_.size(); ++b) {
      for (unsigned position = 0; position < covered_[b].size(); ++position) {
        for (unsigned k = 0; k < kLeads && !covered_[b][position]; ++k) {
          int lead = lead_ + (k % 2 ? -static_cast<int>(k + 1) / 2 : static_cast<int>(k) / 2);
          int64_t request = static_cast<int64_t>(targets[b][position]) - lead;
          if (request < 1) continue;
          TimedAttempt attempt;
          attempt.body = b;
          attempt.position = position;
          attempt.target = targets[b][position];
          attempt.request = static_cast<uint64_t>(request);
          attempt.lead = lead;
          if (!round(true, attempt.request)) return false;
          attempt.stop_pc = switch_.stops().back().next_pc;
          attempt.accepted = switch_.stops().back().accepted - first_;
          attempt.before_stop = trace_.size();
          while (attempt.same < trace_.size() && attempt.same < recorded_.size() &&
                 trace_[attempt.same].pc == recorded_[attempt.same].pc &&
                 trace_[attempt.same].cycle == recorded_[attempt.same].cycle) {
            ++attempt.same;
          }
          attempt.diverged = attempt.same != trace_.size();
          attempts_.push_back(attempt);
          if (!after_run(runs++)) return false;
          for (unsigned c = 0; c < bodies_.size(); ++c) {
            auto it = bodies_[c].positions.find(attempt.stop_pc);
            if (it != bodies_[c].positions.end()) covered_[c][it->second] = true;
          }
          if (covered_[b][position] && where(attempt.stop_pc) == bodies_[b].name + " " + std::to_string(position)) {
            lead_ = lead;
            ++hits_;
          }
        }
      }
    }
    return complete_or_case();
  }

  // A bundle never stopped before fails the test, with the runs aimed at it.
  bool complete_or_case() {
    std::string text;
    for (unsigned b = 0; b < bodies_.size(); ++b) {
      for (unsigned position = 0; position < covered_[b].size(); ++position) {
        if (covered_[b][position]) continue;
        text += " [" + bodies_[b].name + " " + std::to_string(position) + ":";
        for (const TimedAttempt& attempt : attempts_) {
          if (attempt.body != b || attempt.position != position) continue;
          text += " request at " + std::to_string(attempt.request) + " (accepted at " + std::to_string(attempt.accepted) +
                  ") for issue at " + std::to_string(attempt.target) +
                  " stopped before " + where(attempt.stop_pc) + (attempt.diverged ? " (timing differed)" : "") + ",";
        }
        text.back() = ']';
      }
    }
    if (text.empty()) return true;
    return h_.fail("loop-body bundles never stopped before, cycles counted from A's first bundle:" + text);
  }

  Harness& h_;
  KernelSwitch& switch_;
  std::vector<TimedBody> bodies_;
  std::vector<std::vector<bool>> covered_;
  std::vector<IssueEvent> recorded_, trace_;
  std::vector<TimedAttempt> attempts_;
  size_t stops_before_ = 0;   // stops seen before the current run
  bool started_ = false;
  bool aimed_ = false;
  uint64_t first_ = 0;
  uint64_t request_ = 0;
  int lead_ = 4;
  unsigned hits_ = 0;
  unsigned switches_ = 0;
  bool unrepeated_ = false;
};

// fp16 of a small integer (|n| up to 2048), exact.
inline uint16_t half_of(int n) {
  if (n == 0) return 0;
  uint16_t sign = n < 0 ? 0x8000 : 0;
  unsigned m = static_cast<unsigned>(n < 0 ? -n : n);
  unsigned top = 31 - static_cast<unsigned>(__builtin_clz(m));
  unsigned mantissa = (m << (10 - top)) & 0x3FF;
  return static_cast<uint16_t>(sign | (top + 15) << 10 | mantissa);
}

// SPMV MATRIX OF SMALL INTEGERS
// Values and x are small positive integers, so every product and every
// partial sum is exact in fp16. A nonzero counted twice or dropped changes
// its row's sum. The last two rows and about one in twelve others are empty.
struct SpmvMatrix {
  std::vector<uint32_t> pointer{0};
  std::vector<uint16_t> column, value;
  std::vector<uint16_t> x;
  std::vector<int> sum;
  uint32_t chunks = 0;
};

inline SpmvMatrix make_spmv_matrix(Harness& h, uint32_t rows, uint32_t columns) {
  SpmvMatrix m;
  std::vector<uint32_t> all(columns);
  for (uint32_t c = 0; c < columns; ++c) all[c] = c;
  std::vector<int> x(columns);
  for (uint32_t c = 0; c < columns; ++c) {
    x[c] = 1 + static_cast<int>(h.rng() % 4);
    m.x.push_back(half_of(x[c]));
  }
  for (uint32_t r = 0; r < rows; ++r) {
    uint32_t count = (r + 2 >= rows || h.rng() % 12 == 0) ? 0 : 16 + static_cast<uint32_t>(h.rng() % 17);
    std::shuffle(all.begin(), all.end(), h.rng);
    std::vector<uint32_t> picked(all.begin(), all.begin() + count);
    std::sort(picked.begin(), picked.end());
    int sum = 0;
    for (uint32_t c : picked) {
      int a = 1 + static_cast<int>(h.rng() % 4);
      m.column.push_back(static_cast<uint16_t>(c));
      m.value.push_back(half_of(a));
      sum += a * x[c];
    }
    m.sum.push_back(sum);
    m.pointer.push_back(static_cast<uint32_t>(m.column.size()));
  }
  m.chunks = static_cast<uint32_t>((m.column.size() + 31) / 32);
  return m;
}

}  // namespace tb
