#pragma once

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
// kernel after a PREEMPT write marks the switch, and the engine is told that
// the stopped kernel ended after the bundles issued so far.
class KernelSwitch {
 public:
  struct Stop {
    unsigned slot = 0;          // slot that was stopped
    uint32_t next_pc = ~0u;     // its first bundle when it next runs
    bool resumed = false;
    uint64_t requested = 0;     // cycle of the PREEMPT write
    uint64_t switched = 0;      // cycle of the other kernel's first issue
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
    pending_ = h_.host.write(kRegPreempt, 1);
    requested_ = h_.cycle();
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
      stop.requested = pending_->issued_at + HostConfig().max_valid_delay;
      stop.switched = h_.cycle();
      uint64_t cycles = stop.switched > stop.requested ? stop.switched - stop.requested : 0;
      if (cycles > worst_) worst_ = cycles;
      if (cycles > kSwitchLimit) {
        h_.fail("switch took " + std::to_string(cycles) + " cycles from the PREEMPT write, limit " +
                std::to_string(kSwitchLimit));
      }
      // A harness that reports the switch itself has already moved the
      // model to the other slot.
      bool placed = h_.model().running() && h_.model().active_slot() == slot;
      if (h_.lockstep_enabled && !placed && !h_.lockstep().preempt(h_.lockstep().issues())) {
        h_.fail("lock-step: " + h_.lockstep().mismatch());
      }
      stops_.push_back(stop);
      pending_ = nullptr;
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
  std::shared_ptr<HostAccess> pending_;
  uint64_t requested_ = 0;
  uint64_t worst_ = 0;
  std::vector<Stop> stops_;
};

// SWEEP OVER A LOOP BODY
// Stops kernel A once at every bundle of a loop body. Each PREEMPT is sent
// when the body bundle chosen as trigger issues, aimed at the nearest
// position not yet stopped at, using the distance from trigger to stop seen
// last. The body is keyed by word address.
class BodySweep {
 public:
  explicit BodySweep(std::map<uint32_t, unsigned> body)
      : body_(std::move(body)), covered_(body_.size(), false) {}

  unsigned length() const { return static_cast<unsigned>(body_.size()); }
  bool contains(uint32_t pc) const { return body_.count(pc) != 0; }
  bool complete() const {
    for (bool c : covered_)
      if (!c) return false;
    return true;
  }
  std::string missing() const {
    std::string text;
    for (unsigned k = 0; k < covered_.size(); ++k)
      if (!covered_[k]) text += " " + std::to_string(k);
    return text;
  }

  // True when the issued bundle is the armed trigger.
  bool fires(uint32_t pc) {
    auto it = body_.find(pc);
    if (!armed_ || it == body_.end() || it->second != trigger_) return false;
    armed_ = false;
    fired_ = true;
    return true;
  }

  // Takes a stop of kernel A. Returns false when it is outside this body.
  bool note_stop(uint32_t next_pc) {
    auto it = body_.find(next_pc);
    if (it == body_.end()) {
      if (fired_) arm(trigger_);
      fired_ = false;
      return false;
    }
    unsigned at = it->second;
    if (fired_) lead_ = (at + length() - trigger_) % length();
    fired_ = false;
    covered_[at] = true;
    arm(at);
    return true;
  }

  void arm(unsigned from) {
    armed_ = false;
    for (unsigned d = 0; d < length(); ++d) {
      if (!covered_[(from + lead_ + d) % length()]) {
        trigger_ = (from + d) % length();
        armed_ = true;
        return;
      }
    }
  }

  // A new round starts from the top of the kernel.
  void restart() {
    fired_ = false;
    arm(trigger_);
  }

 private:
  std::map<uint32_t, unsigned> body_;
  std::vector<bool> covered_;
  unsigned lead_ = 2;
  unsigned trigger_ = 0;
  bool armed_ = false;
  bool fired_ = false;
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

// Runs kernel A (slot 0, entry 0) to done once a round, until every sweep
// is complete or the rounds run out. Every switch goes to slot 1's kernel,
// which runs fresh to done, after which START resumes kernel A. After each
// round the test's own checks run.
struct SweepCount {
  unsigned switches = 0;
  unsigned outside = 0;          // stops outside every swept body
  unsigned rounds = 0;
};

inline bool sweep_rounds(Harness& h, KernelSwitch& kernel_switch, const std::vector<BodySweep*>& sweeps, unsigned rounds,
                         const std::function<bool(unsigned)>& after_round, SweepCount& count) {
  kernel_switch.observer = [&](uint32_t pc) {
    if (kernel_switch.just_resumed()) {
      bool inside = false;
      for (BodySweep* sweep : sweeps) inside = sweep->note_stop(pc) || inside;
      if (!inside) ++count.outside;
    }
    if (kernel_switch.running() != 0 || kernel_switch.pending()) return;
    for (BodySweep* sweep : sweeps) {
      if (sweep->fires(pc)) {
        kernel_switch.request();
        return;
      }
    }
  };
  for (BodySweep* sweep : sweeps) sweep->arm(0);
  if (!h.write32(kRegIrqStatus, 0x1FF)) return false;
  for (unsigned round = 0; round < rounds; ++round) {
    bool complete = true;
    for (BodySweep* sweep : sweeps) complete = complete && sweep->complete();
    if (complete) break;
    if (round) for (BodySweep* sweep : sweeps) sweep->restart();
    if (!h.start_kernel(0, 0)) return false;
    uint64_t dones = h.done_events;
    for (;;) {
      if (!wait_done(h, dones, 2000000, "a kernel's done")) return false;
      dones = h.done_events;
      if (kernel_switch.running() == 0) break;

      // kernel B has ended: resume A, whose first bundle is where it stopped
      ++count.switches;
      if (!expect_images(h, 1, "while kernel A is stopped") || !take_switch_irq(h, "after the switch to kernel B")) return false;
      if (!h.start_kernel(0, 0)) return false;
    }
    if (!kernel_switch.idle_check() || !finish_lockstep(h)) return false;
    if (!expect_images(h, 0, "after kernel A ended")) return false;
    ++count.rounds;
    if (!after_round(round)) return false;
  }
  for (unsigned k = 0; k < sweeps.size(); ++k) {
    if (!sweeps[k]->complete()) {
      return h.fail("loop body " + std::to_string(k) + " positions never stopped at:" + sweeps[k]->missing());
    }
  }
  return true;
}

inline bool run_sweeps(Harness& h, KernelSwitch& kernel_switch, const std::vector<BodySweep*>& sweeps, unsigned rounds,
                       const std::function<bool(unsigned)>& after_round, SweepCount& count) {
  bool ok = sweep_rounds(h, kernel_switch, sweeps, rounds, after_round, count);
  kernel_switch.observer = nullptr;
  return ok;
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

// fp16 of a small integer (|n| up to 2048), exact.
inline uint16_t half_of(int n) {
  if (n == 0) return 0;
  uint16_t sign = n < 0 ? 0x8000 : 0;
  unsigned m = static_cast<unsigned>(n < 0 ? -n : n);
  unsigned top = 31 - static_cast<unsigned>(__builtin_clz(m));
  unsigned mantissa = (m << (10 - top)) & 0x3FF;
  return static_cast<uint16_t>(sign | (top + 15) << 10 | mantissa);
}

}  // namespace tb
