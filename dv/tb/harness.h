#pragma once

#include <cstddef>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "axil_host.h"
#include "lockstep.h"
#include "pds_model.h"
#include "sparse_memory.h"

class Vpds_top;
class VerilatedContext;
class VerilatedVcdC;

namespace tb {

// HOST ADDRESS MAP
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegVersion = 0x004;
constexpr uint32_t kRegStart = 0x008;
constexpr uint32_t kRegStatus = 0x00C;
constexpr uint32_t kRegEntry0 = 0x010;
constexpr uint32_t kRegEntry1 = 0x014;
constexpr uint32_t kRegIrqStatus = 0x020;
constexpr uint32_t kRegIrqEnable = 0x024;
constexpr uint32_t kRegErrStatus = 0x028;
constexpr uint32_t kRegFaultPc = 0x02C;
constexpr uint32_t kRegNext = 0x018;
constexpr uint32_t kRegPreempt = 0x01C;
constexpr uint32_t kRegCtxStatus = 0x034;
constexpr uint32_t kDmaChannelBase = 0x100;
constexpr uint32_t kDmaCtrl = 0x200;
constexpr uint32_t kDmaStatus = 0x204;
constexpr uint32_t kPageBase = 0x08000;   // 0x1000 a slot
constexpr uint32_t kBank0Base = 0x10000;
constexpr uint32_t kBank1Base = 0x18000;
constexpr uint32_t kVmBase = 0x40000;

constexpr uint32_t kIrqDone = 1u << 0;
constexpr uint32_t kIrqFault = 1u << 1;
constexpr uint32_t kIrqDmaDone = 1u << 4;
constexpr uint32_t kIrqSwitch = 1u << 8;

constexpr uint32_t kCtxImage0 = 1u << 0;
constexpr uint32_t kCtxImage1 = 1u << 1;
constexpr uint32_t kCtxBusy = 1u << 2;
constexpr uint32_t kErrRunControl = 1u << 1;
constexpr unsigned kSwitchLimit = 256;     // cycles from the PREEMPT write to the next kernel's first bundle

// One kernel switch as the harness saw it.
struct SwitchRecord {
  unsigned from_slot = 0;
  unsigned to_slot = 0;
  bool resumed = false;              // the other slot had a saved image
  uint64_t request_cycle = 0;        // PREEMPT write accepted (AW and W handshakes)
  uint64_t response_cycle = 0;       // its bvalid
  uint64_t issues_at_request = 0;
  uint64_t stop_issues = 0;          // bundles of the stopped kernel, counted since the test began
  unsigned late_bundles = 0;         // issued after the write's response
  uint64_t stop_cycle = 0;           // run control reported the stop
  uint64_t first_issue_cycle = 0;    // the other kernel's first bundle
  uint32_t last_pc = 0;              // last bundle of the stopped kernel
  uint32_t first_pc = 0;
  unsigned busy_reads = 0;           // CTX_STATUS reads made inside the switch
  bool refused = false;              // done came first and the request was refused
  uint64_t cycles() const { return first_issue_cycle - request_cycle; }
};

struct SwitchOptions {
  bool check_status = true;          // STATUS, CTX_STATUS and IRQ_STATUS after the switch
  bool poll_busy = true;             // read CTX_STATUS while the switch runs
  bool check_time = true;            // fail past kSwitchLimit cycles
  uint64_t limit = 20000;            // cycles to wait for the other kernel's first bundle
  std::function<void()> after_request;   // called once the PREEMPT write is queued, to queue more host traffic
  bool may_meet_done = false;        // the kernel may reach done first, and then the request is refused
};

// One bundle of the issue trace.
struct IssueEvent {
  uint64_t cycle = 0;
  uint32_t pc = 0;
};

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t max_cycles = 3000000;
  bool verbose = false;
  std::string vcd;                   // waveform file, in a build with tracing
  std::string plant;                 // deliberate testbench fault, to show that a check fails
};

class Harness;
using TestFunction = bool (*)(Harness&);

struct TestEntry {
  const char* name;
  TestFunction run;
};

std::vector<TestEntry>& test_list();

struct RegisterTest {
  RegisterTest(const char* name, TestFunction run) { test_list().push_back({name, run}); }
};

class Harness {
 public:
  Harness(const Options& options, VerilatedContext& context);
  ~Harness();

  // CYCLES
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& condition, uint64_t limit, const std::string& what);
  // Holds rst_ni low for the given cycles. Both bus models reset with the
  // core, and a fresh reference model is made.
  void reset(unsigned cycles);
  void set_reset(bool asserted);
  bool in_reset() const { return in_reset_; }
  uint64_t cycle() const { return cycle_; }

  // HOST ACCESS
  bool write32(uint32_t address, uint32_t data, unsigned expected_resp = kRespOkay, uint8_t strobe = 0xF);
  bool read32(uint32_t address, uint32_t& data, unsigned expected_resp = kRespOkay);

  // REFERENCE MODEL
  void new_reference();
  // With base set, runs the model as the core was before the CSR walk, JACC
  // and kernel switching were decoded. Kept for later references made by reset().
  void set_base_core(bool base);
  pds::Model& model() { return *model_; }
  pds::Lockstep& lockstep() { return *lockstep_; }

  bool load_program(unsigned bank, uint32_t word_address, const std::vector<uint32_t>& words);
  bool write_vm(uint32_t address, const std::vector<uint32_t>& words);
  bool start_kernel(unsigned slot, uint32_t entry);
  // Shadow page and NEXT writes, checked by the model in lock-step. A page
  // write takes effect in the cycle its address and data are both taken:
  // after every bundle issued before that cycle and before any issued in it
  // or later. A page write taken after a commit bundle and before the next
  // issue may land before or after that commit's apply. With a cycle given,
  // AW and W are raised together in that cycle. A NEXT write is placed at
  // the issue count when it is sent.
  bool write_page(unsigned slot, uint32_t offset, uint32_t data, uint64_t at_cycle = 0);
  uint64_t page_writes_at_commit = 0;     // taken in the issue cycle of a commit
  uint64_t page_writes_in_apply = 0;      // taken after a commit issued and before the next issue
  bool write_next(unsigned slot, bool queued);
  bool wait_irq(uint64_t limit);
  bool finish_kernel();

  // KERNEL SWITCHING
  // ENTRYn and the model's entry PC.
  bool set_entry(unsigned slot, uint32_t entry);
  // START of a slot, fresh or resuming its image, mirrored in the model.
  bool start_slot(unsigned slot, bool fresh);
  // Writes PREEMPT and follows the switch to the other kernel's first
  // bundle. The stop point is the issue count when run control reports the
  // stop, and the lock-step engine switches the model there.
  bool preempt(SwitchRecord* record = nullptr, const SwitchOptions& options = SwitchOptions());
  // Queues a PREEMPT write whose AW and W are raised together at the given
  // cycle, so that a test can place the request on any bundle boundary. The
  // caller follows the switch itself.
  std::shared_ptr<HostAccess> preempt_at(uint64_t cycle);
  // PREEMPT where the specification refuses it: SLVERR and ERR_STATUS bit 1.
  bool preempt_refused();
  // finish_kernel for a run with the given number of kernel ends.
  bool finish_kernels(unsigned dones);
  std::vector<SwitchRecord> switch_log;
  // Slot state as the harness has driven and seen it, kept with the
  // lock-step engine off too.
  unsigned active_slot() const { return active_slot_; }
  bool kernel_running() const { return kernel_running_; }
  bool image_expected(unsigned slot) const { return images_[slot & 1]; }
  bool compare_vm(uint32_t address, uint32_t bytes);
  bool compare_axi();

  // CONTEXT IMAGES
  // Every image a switch saves is read back through the host window, in
  // the background from the incoming kernel's first bundle, and compared
  // with the model's packing of the state it saved. A read-back takes about
  // ten thousand cycles, so when the slot is saved again first only the
  // words read by then are compared. A test that needs quiet host traffic
  // drains the read-backs.
  // With a word budget, the words read past it are given up.
  bool drain_image_checks(uint64_t limit = 400000, size_t words = SIZE_MAX);
  // At the end of a test: every save compared, or dropped by a reset.
  bool finish_image_checks();
  std::string image_report() const;
  uint64_t image_saves = 0;
  uint64_t images_compared = 0;
  uint64_t images_whole = 0;            // every word read before the next save
  uint64_t images_unread = 0;           // saved again before the first word was read
  uint64_t images_dropped = 0;          // lost to a reset of the test
  uint64_t image_saves_unmodelled = 0;  // saved while the lock-step engine was off
  uint64_t image_words_read = 0;
  uint64_t image_bits_compared = 0;
  uint64_t image_read_cycles = 0;       // first read sent to last answered, whole read-backs
  // The reads wait while this slot runs, for a test whose requests must
  // not queue behind them, and always between a stop and the next issue.
  int image_quiet_slot = -1;

  // RESULTS
  bool fail(const std::string& text);
  // Host view of the core after a failure, for the report.
  std::string describe();
  bool failed() const { return !failure_.empty(); }
  const std::string& failure() const { return failure_; }
  void note(const std::string& text) const;
  const Options& options() const { return options_; }

  Vpds_top& top() { return *top_; }
  bool top_irq() const;
  SparseMemory axi_image;            // served to the design
  SparseMemory reference_image;      // seen by the reference model
  std::set<uint32_t> axi_undefined;  // AXI bytes a failing DMA may have written
  AxiMemory axi;
  AxilHost host;
  std::mt19937_64 rng;

  // MONITOR EVENTS
  void on_issue(unsigned tag, unsigned pc, unsigned nwords);
  void on_sreg(unsigned port, unsigned tag, unsigned index, uint32_t data);
  void on_vreg(unsigned port, unsigned tag, unsigned index, const pds::VReg& data, uint32_t lanes);
  void on_preg(unsigned tag, unsigned index, uint32_t data, uint32_t lanes);
  void on_acc(unsigned tag, unsigned index, const pds::AccReg& data, uint32_t lanes);
  void on_fpstat(unsigned tag, uint32_t value);
  void on_store(unsigned tag, uint32_t address, const pds::VReg& data, uint64_t bytes);
  void on_fault(unsigned cause, unsigned pc);
  void on_done();
  void on_switch();                  // the core stopped issue and switched kernels
  void on_reset_store(uint32_t address, uint64_t bytes);
  uint64_t reset_stores = 0;          // store events while rst_ni was low
  uint32_t first_reset_store = 0;

  uint64_t sched_window_full_cycles = 0;   // the scheduler's pick window held four ops
  uint64_t sched_queue_full_cycles = 0;    // eight scheduler ops not retired
  uint64_t switch_events = 0;
  uint64_t last_switch_cycle = 0;
  uint64_t last_switch_issues = 0;
  uint64_t last_issue_cycle = 0;
  uint32_t last_issue_pc = 0;
  uint64_t quiet_writes = 0;          // write events between a stop or START and the next issue
  uint64_t issues = 0;
  uint64_t done_events = 0;
  uint64_t fault_events = 0;
  unsigned last_fault_cause = 0;
  uint32_t last_fault_pc = 0;
  std::function<void(unsigned, unsigned, uint32_t)> sreg_observer;   // port, index, data
  std::function<void(unsigned)> issue_observer;                       // pc
  std::function<void(uint32_t, const pds::VReg&, uint64_t)> store_observer;   // address, data, byte enables
  std::function<void(unsigned, unsigned)> vreg_observer;                      // port, index
  std::function<void()> cycle_observer;   // every clock edge out of reset, after the bus models sample
  // Every issue while trace_issues is set.
  bool trace_issues = false;
  std::vector<IssueEvent> issue_trace;

  // With the lock-step engine off, events are only counted and the test
  // checks the results itself. Used where the model does not cover a case.
  bool lockstep_enabled = true;

  // Runs a copy of the reference model from its current state, without AXI
  // writes, and returns the first latency-rule error as text (empty if
  // none). Stops at done, a fault, an unresolved dma.go result or the limit.
  std::string dry_run(uint64_t max_bundles, unsigned slot, uint32_t entry_pc) const;

 private:
  void check_reset_outputs();
  void check_bus_models();
  void lockstep_result(bool ok);
  struct ImageCheck {
    unsigned slot = 0;
    uint64_t save = 0;                  // the slot's save count that the image belongs to
    bool started = false;
    uint64_t overtaken_at = 0;          // cycle of the next save of the slot, 0 if none
    std::vector<uint32_t> offsets;      // byte offset of each read in the context area
    std::vector<std::shared_ptr<HostAccess>> reads;
  };
  void start_read_back(ImageCheck& check);
  void poll_image_checks();
  bool compare_image(const ImageCheck& check);
  std::deque<ImageCheck> image_checks_;
  uint64_t images_started_ = 0;
  bool draining_images_ = false;
  bool image_rows_read_[pds::Model::kContextRows] = {};
  uint64_t slot_saves_[2] = {0, 0};

  Options options_;
  std::unique_ptr<Vpds_top> top_;
  VerilatedVcdC* vcd_ = nullptr;
  std::unique_ptr<pds::Model> model_;
  std::unique_ptr<pds::Lockstep> lockstep_;
  uint64_t cycle_ = 0;
  bool base_core_ = false;
  bool quiet_ = false;                // between a switch stop or a START and the next issue
  unsigned active_slot_ = 0;
  bool kernel_running_ = false;
  bool images_[2] = {false, false};
  bool switch_irq_left_ = false;      // IRQ_STATUS bit 8 of an unchecked switch may still be set
  uint64_t first_issue_after_switch_ = 0;
  uint32_t first_pc_after_switch_ = 0;
  std::deque<IssueEvent> issue_history_;  // the latest issues
  bool planted_late_ = false;         // plant late-write: the last vector write before a stop is held
  unsigned planted_port_ = 0, planted_tag_ = 0, planted_index_ = 0;
  pds::VReg planted_data_{};
  uint32_t planted_lanes_ = 0;
  uint64_t issues_after_response(const SwitchRecord& record) const;
  bool preempt_met_done(SwitchRecord& entry, uint64_t dones_before, uint64_t switches_before, SwitchRecord* record);
  bool in_reset_ = false;
  bool clocked_in_reset_ = false;     // a clock edge has been seen in this reset
  bool powered_up_ = false;
  std::string failure_;
};

}  // namespace tb
