#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "sparse_memory.h"

class Vpds_top;

namespace tb {

struct AxiMemoryConfig {
  unsigned ar_ready_percent = 70;
  unsigned aw_ready_percent = 70;
  unsigned w_ready_percent = 70;
  unsigned r_valid_percent = 80;     // chance a ready beat is shown in a cycle
  unsigned b_valid_percent = 80;
  unsigned read_latency_min = 2;
  unsigned read_latency_max = 24;
  unsigned write_latency_min = 1;
  unsigned write_latency_max = 16;
};

struct ErrorRange {
  uint32_t first;
  uint32_t last;                     // inclusive
};

// AXI4 slave with random timing on the master port of pds_top.
class AxiMemory {
 public:
  AxiMemory(SparseMemory& memory, uint64_t seed);

  void configure(const AxiMemoryConfig& config) { config_ = config; }
  void add_error_range(uint32_t first, uint32_t last) { errors_.push_back({first, last}); }
  void clear_error_ranges() { errors_.clear(); }
  bool error_at(uint32_t address) const { return in_error_range(address, 0); }

  // Address handshakes are refused while held, to keep bursts waiting.
  void hold_reads(bool hold) { hold_reads_ = hold; }
  void hold_writes(bool hold) { hold_writes_ = hold; }

  // CYCLE
  void drive(Vpds_top& top);
  void sample(const Vpds_top& top, uint64_t cycle);
  void reset();

  // STATUS
  bool idle() const;
  unsigned reads_outstanding() const;
  unsigned writes_outstanding() const;
  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t write_bursts() const { return write_bursts_; }
  uint64_t error_responses() const { return error_responses_; }
  const std::vector<std::string>& errors() const { return protocol_errors_; }

 private:
  struct Burst {
    unsigned id = 0;
    uint32_t address = 0;
    unsigned len = 0;
    unsigned beat = 0;
    uint64_t ready_at = 0;
    bool error = false;
  };
  struct WriteBeat {
    std::array<uint8_t, 16> data;
    uint16_t strobe;
    bool last;
  };
  struct Response {
    unsigned id;
    uint64_t ready_at;
    bool error;
  };
  struct AddressPayload {
    bool valid = false;
    unsigned id = 0;
    uint32_t address = 0;
    unsigned len = 0, size = 0, burst = 0, cache = 0, prot = 0;
    bool operator!=(const AddressPayload& other) const {
      return id != other.id || address != other.address || len != other.len || size != other.size ||
             burst != other.burst || cache != other.cache || prot != other.prot;
    }
  };

  void protocol_error(uint64_t cycle, const std::string& text);
  bool check_address(const AddressPayload& payload, const char* channel, uint64_t cycle);
  bool in_error_range(uint32_t address, unsigned len) const;
  void apply_write_beats(uint64_t cycle);
  bool chance(unsigned percent) { return std::uniform_int_distribution<unsigned>(0, 99)(rng_) < percent; }
  unsigned between(unsigned low, unsigned high) { return std::uniform_int_distribution<unsigned>(low, high)(rng_); }

  SparseMemory& memory_;
  std::mt19937_64 rng_;
  AxiMemoryConfig config_;
  std::vector<ErrorRange> errors_;
  bool hold_reads_ = false;
  bool hold_writes_ = false;

  // driven this cycle
  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false;
  bool r_showing_ = false;
  int r_id_ = -1;
  bool b_showing_ = false;
  int b_index_ = -1;

  // last cycle's master payloads, for the stability rules
  AddressPayload last_ar_, last_aw_;
  bool last_w_valid_ = false;
  WriteBeat last_w_{};

  std::array<std::deque<Burst>, 16> reads_;       // by ID, in order
  std::deque<Burst> write_addresses_;              // in AW order
  std::deque<WriteBeat> write_beats_;              // W beats ahead of their AW
  std::vector<Response> responses_;
  std::array<unsigned, 16> writes_open_{};         // AW accepted, B not yet taken

  uint64_t cycle_ = 0;
  uint64_t read_bursts_ = 0, write_bursts_ = 0, error_responses_ = 0;
  std::vector<std::string> protocol_errors_;
};

}  // namespace tb
