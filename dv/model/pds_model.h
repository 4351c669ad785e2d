#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

namespace pds {

// CONSTANTS
constexpr unsigned kNumSregs = 32;
constexpr unsigned kNumVregs = 32;
constexpr unsigned kNumPregs = 8;
constexpr unsigned kLanes = 32;
constexpr unsigned kVectorBytes = 64;
constexpr uint32_t kVmBytes = 256 * 1024;
constexpr uint32_t kBankWords = 8192;
constexpr unsigned kNumLoops = 3;
constexpr unsigned kNumStreams = 4;
constexpr unsigned kDmaChannels = 4;
constexpr unsigned kCfgGroups = 9;
constexpr unsigned kJaccSums = 54;          // 45 JtJ entries, then 9 Jtr
constexpr uint32_t kContextBase = 0x3C000;
constexpr uint32_t kContextBytes = 0x2000;

using VReg = std::array<uint8_t, kVectorBytes>;     // little-endian lanes
using AccReg = std::array<int64_t, kLanes>;         // 40-bit values, sign-extended

enum class Port : uint8_t { s0, s1, ls, fma, alu };

enum class WriteKind : uint8_t { sreg, vreg, preg, acc, fpstatus, store };

enum class Fault : uint8_t {
  none = 0,
  slot_order = 1,
  bad_slot = 2,
  bad_opcode = 3,
  reserved = 4,
  s1_control = 5,
  vrf_reads = 6,
  duplicate_dest = 7,
  extension = 8,
  too_long = 9,
};

// One architectural write of a bundle. Vector data and store data are kept
// as bytes, lane i in bytes 2i and 2i+1.
struct Write {
  WriteKind kind = WriteKind::sreg;
  Port port = Port::s0;
  unsigned index = 0;          // register, accumulator or 0
  uint32_t value = 0;          // sreg, preg, fpstatus
  VReg data{};                 // vreg, store
  AccReg acc{};                // acc
  uint64_t enables = 0;        // lanes (vreg, preg, acc) or bytes (store)
  uint64_t optional = 0;       // store bytes that may be rewritten unchanged
  uint32_t address = 0;        // store: byte address of data[0], wrapping
  uint64_t visible_at = 0;     // bundle index from which the write is seen
  bool interlocked = false;    // gathers and strided loads
  bool dma_result = false;     // dma.go result left to timing, see allowed_codes
  uint8_t allowed_codes = 0;   // bit k set: result code k is acceptable
  bool any_data = false;       // vreg: values the specification leaves undefined
  std::string op;              // mnemonic of the writing op
};

// A latency rule broken by the program. It is a program error, never a
// design mismatch.
struct ProgramError {
  unsigned rule;               // 1, 2 or 3 of the latency rules, 4 for a read of undefined bytes,
                               // 5 for an op the specification leaves undefined, 6 for a result
                               // that depends on timing
  uint64_t bundle;
  uint32_t pc;
  std::string text;
};

struct StepResult {
  enum class Status : uint8_t { issued, done, fault, stopped };
  Status status = Status::issued;
  uint32_t pc = 0;
  unsigned nwords = 0;
  uint64_t bundle = 0;         // index of this bundle in issue order
  uint32_t next_pc = 0;
  bool next_started = false;   // done started the slot queued in NEXT
  Fault cause = Fault::none;
  std::vector<Write> writes;
  std::vector<std::string> ops;   // mnemonics by slot, for reports
  struct Flags {
    uint64_t lands;
    uint32_t value;
  };
  std::vector<Flags> flags;       // FP status ORs of the bundle's FP ops
};

struct LoopLevel {
  bool active = false;
  uint32_t start = 0;
  uint32_t last = 0;
  uint32_t count = 0;
};

struct Stream {
  uint32_t mode = 0;
  uint32_t base = 0;
  std::array<uint32_t, 3> count{};
  std::array<int32_t, 3> stride{};
  uint32_t length = 1;         // circular B, 1 after reset
  uint32_t step = 0;           // circular L as written
  uint32_t step_reduced = 0;   // L mod B
  uint32_t pointer_cfg = 0;     // pointer as written
  uint32_t pointer = 0;
  std::array<uint32_t, 3> index{};
  bool configured = false;     // a field written since the kernel started
  uint64_t uses = 0;           // uses since the last restart, for the live check
};

// Fields 1 to 5 of configuration group 7.
struct CsrDescriptor {
  uint32_t rp_base = 0;
  uint32_t col_base = 0;
  uint32_t val_base = 0;
  uint32_t first = 0;
  uint32_t end = 0;
};

// CSR walk descriptor and queue positions (configuration group 7). The
// nonzeros themselves are read from memory when a chunk is popped.
struct CsrWalk {
  uint32_t mode = 0;           // 0 off, 1 SpMV, 2 JACC
  uint32_t mode_written = 0;   // as read back, 3 kept
  CsrDescriptor written;       // as read back
  CsrDescriptor running;       // taken at the mode write, used by the walk
  bool started = false;
  bool ended_seen = false;     // a pop completed after the end, so the walk has ended
  bool any_walk = false;       // a walk started since reset or the fresh start
  std::array<uint32_t, 3> position{};   // index, value and row-number queues
  uint32_t blocks_fed = 0;     // JACC mode: non-empty blocks sent to JACC
  uint8_t queues_ended = 0;    // bit q: queue q popped past its end
  // Byte ranges [begin, end) of row_ptr, col_idx and the value array that
  // the walk reads, taken at its start. They are read-only until it ends.
  std::array<std::pair<uint64_t, uint64_t>, 3> read_only{};
};

// One CSR walk read from memory: its nonzeros in walk order and whether it
// stops on a row_ptr error.
struct CsrNonzero {
  uint32_t k;                  // index into col_idx and the value array
  uint32_t row;
  bool row_end;
};
struct CsrLayout {
  std::vector<CsrNonzero> nonzeros;
  std::vector<uint32_t> block_ends;     // JACC mode: walk index of each block's last row
  bool error = false;
  uint32_t error_row = 0;
};

// JACC accumulators hold sums in units of 2^-48.
struct JaccBlock {
  std::array<__int128, kJaccSums> sums{};
  uint64_t rows = 0;
  uint32_t invalid = 0;        // Inf or NaN seen: bit 0 in J0 to J5, bit 1 in J6 to J8, bit 2 in r
};

struct Jacc {
  JaccBlock open;
  std::deque<JaccBlock> closed;          // closed banks waiting for the readout register
  bool readout_full = false;
  JaccBlock readout;
  uint32_t readout_shape = 0;
  uint32_t shape = 0;                    // group 8 field 0
  uint32_t status = 0;                   // group 8 field 1: bit 0 no block, bit 1 overflow
  struct StatusEvent {
    uint64_t lands;
    uint32_t bits;
  };
  std::vector<StatusEvent> status_events;  // no-block bits of jacc.rd ops not yet at their write point
};

// Shadow configuration page of one kernel slot.
struct ShadowPage {
  ShadowPage() {
    for (unsigned group = 1; group <= kNumStreams; ++group) field[group][8] = 1;   // circular length B
  }
  std::array<std::array<uint32_t, 11>, kCfgGroups> field{};
  std::array<uint16_t, kCfgGroups> field_written{};   // per field, in field order
  bool armed = false;
  uint32_t outcome = 0;        // 0 none, 1 applied, 2 withdrawn
  uint32_t refused = 0;        // groups refused as live at the last apply
  uint32_t written_groups() const;
  uint32_t status() const;     // PAGE_STATUS
};

enum class HostResult : uint8_t { okay, refused_armed, refused_live, unmapped };

// Outcome of a host write as the model sees it. Where the walk may or may
// not have ended, either outcome is possible and the design's is taken.
struct HostPrediction {
  HostResult result = HostResult::okay;
  bool either = false;         // refused_live or okay, depending on timing
};

struct DmaDescriptor {
  uint32_t axi_addr = 0;
  uint32_t vm_addr = 0;
  uint32_t row_len = 0;
  uint32_t rows = 0;
  uint32_t axi_pitch = 0;
  uint32_t vm_pitch = 0;
  uint32_t flags = 0;
};

// AXI memory seen by the DMA. The testbench supplies the same image its AXI
// slave model serves, and says which bytes answer with an error response.
// Bytes that a failing descriptor may or may not have written are reported
// through undefined.
struct AxiMemory {
  std::function<uint8_t(uint32_t)> read;
  std::function<void(uint32_t, uint8_t)> write;
  std::function<bool(uint32_t)> error;
  std::function<void(uint32_t)> undefined;
};

class Model {
 public:
  Model();

  // SET-UP
  void reset();                                  // registers as after rst_ni
  void load_bank(unsigned bank, uint32_t word_address, const std::vector<uint32_t>& words);
  void start(unsigned slot, uint32_t entry_pc);  // START of a kernel slot
  void set_axi(AxiMemory memory) { axi_ = std::move(memory); }
  uint8_t& vm(uint32_t address) { return vmem_[address % kVmBytes]; }
  // Left open by a DMA error until the core or a DMA writes the byte again.
  bool vm_undefined(uint32_t address) const { return vm_undefined_[address % kVmBytes]; }
  std::vector<uint8_t>& vmem() { return vmem_; }

  // Decode and start as the core did before the CSR walk, JACC and kernel
  // switching were added: their opcodes are reserved, and START keeps the
  // configuration.
  void set_base_core(bool base) { base_core_ = base; }
  bool base_core() const { return base_core_; }

  // KERNEL SLOTS
  // START (fresh: bit 1), entry PCs, NEXT and a preemption that takes
  // effect at the current bundle boundary. The switch saves the running
  // slot and resumes or starts the other one. Returns false where the
  // specification refuses the request.
  void set_entry(unsigned slot, uint32_t entry_pc) { entry_[slot & 1] = entry_pc % kBankWords; }
  bool start_kernel(unsigned slot, bool fresh);
  bool queue_next(unsigned slot, bool queued);
  bool preempt();
  bool running() const { return !stopped_; }
  unsigned active_slot() const { return slot_; }
  bool image_valid(unsigned slot) const { return image_valid_[slot & 1]; }
  bool next_queued() const { return next_queued_; }
  uint64_t kernel_starts() const { return kernel_starts_; }   // starts, resumes and switches so far
  uint64_t saves(unsigned slot) const { return saves_[slot & 1]; }

  // CONTEXT IMAGE
  // The image that the last preemption of a slot must have left in its
  // context area, packed from the state the model saved. Only the bits set
  // in mask are fixed by the specification. A few fields are placed by bits
  // of the design's own image (seen), which are named in the packing.
  struct ImageField {
    unsigned row = 0;
    unsigned low = 0;            // first bit in the row
    unsigned width = 0;
    std::string name;
  };
  // A field whose bit order the specification leaves open, with every
  // value it may hold.
  struct ImageChoice {
    ImageField field;
    std::vector<uint64_t> values;
  };
  struct ContextImage {
    std::vector<uint8_t> bytes;
    std::vector<uint8_t> mask;
    std::vector<ImageField> fields;
    std::vector<ImageChoice> choices;
  };
  static constexpr unsigned kContextRows = 41;
  static constexpr unsigned kContextRowBytes = 128;
  // With read given, a field is placed by the design's bits only where they were read.
  bool context_image(unsigned slot, const std::vector<uint8_t>& seen, ContextImage& image,
                     const std::vector<uint8_t>* read = nullptr) const;

  // SHADOW PAGES
  // Host access at a page offset of a slot's page.
  HostPrediction predict_page_write(unsigned slot, uint32_t offset) const;
  HostResult page_write(unsigned slot, uint32_t offset, uint32_t value, bool refused_live = false);
  bool page_read(unsigned slot, uint32_t offset, uint32_t& value) const;
  const ShadowPage& page(unsigned slot) const { return page_[slot & 1]; }
  uint32_t err_status() const { return err_status_; }   // bits 3 and 4 only

  // CSR WALK AND JACC
  const CsrWalk& walk() const { return walk_; }
  CsrLayout walk_layout() const;
  const Jacc& jacc() const { return jacc_; }
  bool walk_error_seen() const;

  // EXECUTION
  // Runs the bundle at the PC atomically and returns its writes. After done
  // or a fault every further call returns Status::stopped.
  StepResult step();
  bool stopped() const { return stopped_; }
  Fault fault() const { return fault_; }
  uint32_t fault_pc() const { return fault_pc_; }
  uint64_t bundles() const { return bundle_; }

  // dma.go result whose outcome depends on timing, taken from the design.
  // Must be called before the bundle that reads it is stepped.
  void resolve_dma(uint64_t bundle, uint32_t code);
  bool dma_unresolved() const;
  bool next_needs_dma_result() const;            // next bundle reads or pushes

  // Decodes the bundle at an address without running it (length, fault).
  StepResult peek(uint32_t pc) const;

  // STATE
  uint32_t pc() const { return pc_; }
  uint32_t sreg(unsigned i) const { return i ? sreg_[i] : 0; }
  void set_sreg(unsigned i, uint32_t value) { if (i) sreg_[i] = value; }
  const VReg& vreg(unsigned i) const { return vreg_[i]; }
  void set_vreg(unsigned i, const VReg& value) { vreg_[i] = value; }
  uint32_t preg(unsigned i) const { return i ? preg_[i] : 0xFFFFFFFFu; }
  // written by a bundle since reset, so no longer undefined
  bool sreg_written(unsigned i) const { return i == 0 || written_[i]; }
  bool vreg_written(unsigned i) const { return written_[32 + i]; }
  bool preg_written(unsigned i) const { return i == 0 || written_[64 + i]; }
  void set_preg(unsigned i, uint32_t value) { if (i) preg_[i] = value; }
  const AccReg& acc(unsigned i) const { return acc_[i]; }
  uint32_t fp_status() const { return fp_status_; }
  uint32_t rounding_mode() const { return rmode_; }
  const std::array<LoopLevel, kNumLoops>& loops() const { return loops_; }
  const std::array<Stream, kNumStreams>& streams() const { return streams_; }
  const DmaDescriptor& dma_staging() const { return staging_; }
  uint32_t program_word(uint32_t pc) const;

  // Latency rule violations found so far.
  const std::vector<ProgramError>& program_errors() const { return errors_; }

  // FP status as the design holds it once every flag write landing at or
  // before the given bundle is done (flags are sticky ORs), and the most it
  // can hold then: the same base with every later OR before the next
  // replacing write.
  uint32_t fp_status_landed(uint64_t bundle) const;
  uint32_t fp_status_upper(uint64_t bundle) const;
  uint32_t fp_flags_landing(uint64_t bundle) const;  // ORs whose write point is that bundle

  // Performs every accepted descriptor still held (DMA runs on after done).
  void complete_dma();

  // A channel stopped on an error response until the host clears
  // STATUS.error.
  bool dma_stopped(unsigned channel) const { return dma_stopped_[channel % kDmaChannels]; }
  void clear_dma_error(unsigned channel) { dma_stopped_[channel % kDmaChannels] = false; }

 private:
  struct Syllable {
    unsigned slot;
    unsigned op;
    uint32_t args;
    bool has_ext;
    uint32_t ext;
  };
  struct Decoded {
    uint32_t pc = 0;
    unsigned nwords = 0;
    Fault cause = Fault::none;
    std::vector<Syllable> syllables;
  };
  class Bundle;
  friend class Bundle;

  Decoded decode(uint32_t pc) const;
  void run_dma(unsigned channel);
  bool descriptor_fails(const DmaDescriptor& d) const;
  uint8_t push_codes(unsigned channel, const DmaDescriptor& d) const;
  void move_dma(const DmaDescriptor& d);
  void note_error(unsigned rule, const std::string& text);

  // CONFIGURATION WRITES (cfg, cfgi and page applies)
  void cfg_write(unsigned group, unsigned fieldno, uint32_t value);
  bool cfg_read(unsigned group, unsigned fieldno, uint32_t& value);
  void reset_configuration();
  bool group_live(unsigned group) const;
  bool walk_may_run() const;
  bool walk_read_only(uint32_t address) const;
  void walk_take_ranges();
  void apply_page(unsigned slot, bool at_commit);

  // CSR QUEUES
  struct Chunk {
    unsigned count = 0;
    std::array<uint32_t, kLanes> k{};
    std::array<uint32_t, kLanes> row{};
    uint32_t row_ends = 0;
    bool after_end = false;
  };
  Chunk pop_chunk(unsigned queue);
  Chunk pop_row_chunk();
  uint32_t pop_row_number();
  void check_walk_op(const char* op);

  // JACC
  void jacc_feed_row(const std::array<uint16_t, 10>& row);
  void jacc_block_end();
  void jacc_feed_walk_block();
  void jacc_walk_until(uint32_t blocks);
  bool jacc_fill_readout();
  void jacc_stop_walk(const char* why);
  bool jacc_read(unsigned part, uint32_t rmode, uint32_t elements, VReg& out, uint32_t& flags,
                 bool& undefined_values);
  void jacc_release();
  void jacc_status_land(uint64_t bundle);
  void fp_status_land(uint64_t bundle);

  // KERNEL SWITCHING
  struct Context;
  void save_context(Context& context) const;
  void load_context(const Context& context);
  void fresh_state();
  void settle_latencies();
  void begin_kernel(unsigned slot, bool fresh);

  std::vector<uint32_t> bank_[2];
  std::vector<uint8_t> vmem_;
  std::vector<bool> vm_undefined_;
  AxiMemory axi_;

  std::array<uint32_t, kNumSregs> sreg_{};
  std::array<VReg, kNumVregs> vreg_{};
  std::array<uint32_t, kNumPregs> preg_{};
  std::array<AccReg, 2> acc_{};
  uint32_t fp_status_ = 0;
  uint32_t rmode_ = 0;
  std::array<LoopLevel, kNumLoops> loops_{};
  std::array<Stream, kNumStreams> streams_{};
  DmaDescriptor staging_;

  // segmented carry: first and second value, each empty or a running value
  std::array<bool, 2> carry_valid_{};
  std::array<uint32_t, 2> carry_value_{};
  unsigned carry_type_ = 0;        // element type of the op that left the carry

  struct DmaJob {
    DmaDescriptor desc;
    uint64_t bundle;
    bool resolved;
    bool accepted;
    unsigned sreg;
    uint8_t allowed;
  };
  std::array<std::vector<DmaJob>, kDmaChannels> dma_jobs_;
  std::array<bool, kDmaChannels> dma_stopped_{};

  CsrWalk walk_;
  Chunk row_chunk_;                  // row-number chunk popped by this bundle
  bool row_chunk_popped_ = false;
  Jacc jacc_;
  std::array<ShadowPage, 2> page_{};
  uint32_t err_status_ = 0;
  std::array<uint32_t, 2> entry_{};
  std::array<bool, 2> image_valid_{};
  std::array<std::shared_ptr<Context>, 2> image_;
  bool next_queued_ = false;
  unsigned next_slot_ = 0;
  uint64_t kernel_starts_ = 0;
  std::array<uint64_t, 2> saves_{};
  bool base_core_ = false;
  uint8_t staging_defined_ = 0x7F;   // group 5 fields holding a value of this kernel

  unsigned slot_ = 0;
  uint32_t pc_ = 0;
  uint64_t bundle_ = 0;
  bool stopped_ = true;
  Fault fault_ = Fault::none;
  uint32_t fault_pc_ = 0;

  std::vector<ProgramError> errors_;
  struct FlagEvent {
    uint64_t lands;
    bool replace;
    uint32_t value;
    bool start = false;        // a kernel's start or resume, before any OR landing with it
  };
  std::vector<FlagEvent> flag_events_;
  static bool or_after(const FlagEvent& event, const FlagEvent* base);
  struct PendingFlags {
    uint64_t lands;
    uint32_t bits;
  };
  std::vector<PendingFlags> fp_pending_;   // flags of issued ops not yet at their write point

  // LATENCY TRACKING
  // keys: scalar 0-31, vector 32-63, predicate 64-71, accumulators 72-73,
  // segmented carry 74
  static constexpr unsigned kKeys = 75;
  std::array<uint64_t, kKeys> ready_{};
  std::array<uint64_t, kKeys> landing_{};
  std::array<bool, kKeys> written_{};

  // Registers written since reset or the kernel's fresh start, by lane for
  // vector and predicate registers. A vector lane written with a value the
  // specification leaves open counts as not written.
  uint32_t sreg_defined_ = 0;
  std::array<uint32_t, kNumVregs> vreg_defined_{};
  std::array<uint32_t, kNumPregs> preg_defined_{};
  std::vector<uint64_t> port_landings_[5][3];
  std::array<std::array<uint64_t, kLanes>, 2> acc_ready_{};   // per lane, for readouts only
};

std::string format_vreg(const VReg& value);

}  // namespace pds
