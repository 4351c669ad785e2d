#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "pds_model.h"

namespace pds {

// Scalar write ports in trace order (sreg_we[3:0] of the trace interface).
enum class ScalarPort : uint8_t { s0 = 0, s1 = 1, ls = 2, alu = 3 };
enum class VectorPort : uint8_t { ls = 0, fma = 1, alu = 2 };

// Compares the design's trace with the model. Events may arrive in any
// interleaving as long as issues come in issue order. Every call returns
// false once a mismatch has been found, and the first one is kept.
class Lockstep {
 public:
  explicit Lockstep(Model& model) : model_(model) {}

  // DESIGN EVENTS
  bool issue(uint8_t tag, uint32_t pc, unsigned nwords);
  bool sreg_write(ScalarPort port, uint8_t tag, unsigned index, uint32_t data);
  bool vreg_write(VectorPort port, uint8_t tag, unsigned index, const VReg& data,
                  uint32_t lane_enables);
  bool preg_write(uint8_t tag, unsigned index, uint32_t data, uint32_t lane_enables);
  bool acc_write(uint8_t tag, unsigned index, const AccReg& data, uint32_t lane_enables);
  bool fpstat(uint8_t tag, uint32_t value);
  bool store(uint8_t tag, uint32_t address, const VReg& data, uint64_t byte_enables);

  // The design halted on an illegal bundle, or ended the kernel.
  bool fault(unsigned cause, uint32_t pc);
  bool done();

  // HOST EVENTS
  // Each takes effect after the given number of issues since this engine
  // was made (issues() for "now"). The model must not have stepped past that
  // point, so a testbench that learns the point late holds stepping first.
  // resp is the design's AXI response (0 OKAY, 2 SLVERR).
  uint64_t issues() const { return bundles_ + issues_.size(); }
  void hold(bool held);
  bool page_write(uint64_t after_issues, unsigned slot, uint32_t offset, uint32_t value, unsigned resp);
  bool next(uint64_t after_issues, unsigned slot, bool queued, unsigned resp);
  // The running kernel stopped after the given issue and the core switched
  // to the other slot.
  bool preempt(uint64_t after_issues);

  // End of test: every issued bundle stepped, every expected write seen,
  // the last FP status equal to the model's.
  bool finish();

  // Every issued bundle stepped and every write it expects seen, so the
  // model's registers are the design's.
  bool settled() const;

  // RESULTS
  bool failed() const { return !mismatch_.empty(); }
  const std::string& mismatch() const { return mismatch_; }
  const std::vector<ProgramError>& program_errors() const { return model_.program_errors(); }
  uint64_t bundles_checked() const { return bundles_; }
  uint64_t writes_checked() const { return writes_; }
  // dma.go results seen from the design, by code
  const std::array<unsigned, 8>& push_results() const { return push_results_; }

 private:
  struct Expected {
    Write write;
    bool seen = false;
  };
  struct StoreByte {
    uint8_t final_value;
    std::vector<uint8_t> allowed;
    bool optional;
    bool seen;
    int last = -1;
  };
  struct Record {
    uint8_t tag = 0;
    uint32_t pc = 0;
    uint64_t bundle = 0;
    std::vector<std::string> ops;
    std::vector<Expected> writes;
    std::map<uint32_t, StoreByte> store_bytes;
    std::vector<StepResult::Flags> flags;
    bool stepped = false;
  };
  struct Event {
    enum class Kind : uint8_t { sreg, vreg, preg, acc, fpstat, store } kind;
    uint8_t tag;
    unsigned port;
    unsigned index;
    uint32_t value;
    VReg data;
    AccReg acc;
    uint64_t enables;
    uint32_t address;
  };
  struct IssueEvent {
    uint8_t tag;
    uint32_t pc;
    unsigned nwords;
  };
  struct HostEvent {
    enum class Kind : uint8_t { page_write, next, preempt } kind;
    uint64_t after;
    unsigned slot;
    uint32_t offset;
    uint32_t value;
    unsigned resp;
  };

  bool step_pending();
  bool apply_host_events();
  bool apply(const HostEvent& event);
  bool add_host_event(const HostEvent& event);
  bool deliver(const Event& event);
  bool match(Record& record, const Event& event);
  bool fail(const Record* record, const std::string& op, const std::string& expected,
            const std::string& seen);
  bool record_complete(const Record& record, std::string* missing = nullptr) const;
  std::string where(const Record& record) const;

  Model& model_;
  std::array<Record, 256> records_{};
  std::array<bool, 256> live_{};
  std::deque<IssueEvent> issues_;                 // not yet stepped
  std::vector<Event> early_;                      // writes for unstepped tags
  std::string mismatch_;
  uint64_t bundles_ = 0;
  uint64_t writes_ = 0;
  std::array<unsigned, 8> push_results_{};
  uint32_t fp_seen_ = 0;
  uint64_t starts_seen_ = 0;
  std::vector<HostEvent> host_events_;             // in order of their points
  bool held_ = false;
  uint64_t model_dones_ = 0;
  uint64_t design_dones_ = 0;
};

}  // namespace pds
