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
  // A page write taken while the page apply of the commit bundle just before
  // after_issues may still be pending. The specification orders neither
  // way, so the write goes before or after the apply, whichever the
  // response fits. Where both fit and leave the page differently, stepping
  // waits until choose_page_order() is given the page's PAGE_CTRL and
  // PAGE_STATUS as the host reads them.
  bool page_write_at_commit(uint64_t after_issues, unsigned slot, uint32_t offset, uint32_t value, unsigned resp);
  bool page_order_open() const { return order_open_; }
  // With commit_wait set, a commit bundle is stepped only once the bundle
  // after it has issued (or at flush_commit), so that a page write taken
  // during its apply can still be placed before it.
  void set_commit_wait(bool wait) { commit_wait_ = wait; }
  void flush_commit();
  bool is_commit_pc(uint32_t pc) const { return is_commit(pc); }
  bool choose_page_order(uint32_t page_ctrl, uint32_t page_status);
  // page writes placed before or after a commit's apply
  uint64_t page_writes_before_apply() const { return before_apply_; }
  uint64_t page_writes_after_apply() const { return after_apply_; }
  bool next(uint64_t after_issues, unsigned slot, bool queued, unsigned resp);
  // The running kernel stopped after the given issue and the core switched
  // to the other slot.
  bool preempt(uint64_t after_issues);
  // START of a slot, fresh or resuming its image, applied to the model now.
  bool start_kernel(unsigned slot, bool fresh);

  // SWITCH WINDOWS
  // From a switch stop or a START to the next issue no bundle owns a write.
  // Writes delivered while a window is open are taken as the context
  // engine's and checked against the image of the incoming kernel (or the
  // outgoing one's context area for a store) once the model has switched.
  // Windows and switches pair up in order.
  void open_window();
  void close_window();
  bool window_open() const { return window_open_; }
  uint64_t window_writes() const { return window_writes_; }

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
  // Kernel state on both sides of a switch or START, for the writes of its
  // window.
  struct SwitchImage {
    unsigned from_slot = 0;
    unsigned to_slot = 0;
    bool outgoing = false;         // a kernel was saved (preemption)
    bool fresh = false;            // the incoming slot had no image
    uint32_t image_fp = 0;         // FP status restored from the image, 0 when fresh
    uint32_t final_fp = 0;         // after the page apply
    std::array<uint32_t, kNumSregs> sreg_in{}, sreg_out{};
    std::array<VReg, kNumVregs> vreg_in{}, vreg_out{};
    std::array<uint32_t, kNumPregs> preg_in{};
    std::array<AccReg, 2> acc_in{};
  };
  struct WindowEvent {
    uint64_t window;
    Event event;
  };
  SwitchImage switch_begin(unsigned to_slot) const;
  void switch_end(SwitchImage& image);
  bool check_windows();
  bool check_window_event(const SwitchImage& image, const Event& event);

  struct HostEvent {
    enum class Kind : uint8_t { page_write, next, preempt } kind;
    uint64_t after;
    unsigned slot;
    uint32_t offset;
    uint32_t value;
    unsigned resp;
    bool at_commit = false;        // page write that may go before the apply of the next bundle's commit
  };
  bool place_at_commit(const HostEvent& event);
  bool is_commit(uint32_t pc) const;
  bool page_write_fits(const Model& model, const HostEvent& event) const;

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

  bool commit_wait_ = false;
  bool flushing_ = false;
  bool order_open_ = false;
  uint64_t after_placed_ = 0;      // a page write went after the apply of the commit before this point
  HostEvent open_event_{};
  uint64_t before_apply_ = 0;
  uint64_t after_apply_ = 0;

  std::vector<SwitchImage> switches_;
  std::array<uint32_t, 2> saved_fp_{};
  bool window_open_ = false;
  uint64_t windows_opened_ = 0;
  uint64_t window_writes_ = 0;
  std::vector<WindowEvent> window_events_;
};

}  // namespace pds
