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

  bool step_pending();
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
  bool done_seen_ = false;
  bool model_done_ = false;
};

}  // namespace pds
