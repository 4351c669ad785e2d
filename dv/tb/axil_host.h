#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

class Vpds_top;

namespace tb {

constexpr unsigned kRespOkay = 0;
constexpr unsigned kRespSlverr = 2;

struct HostAccess {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;               // write data, or read data once complete
  uint8_t strobe = 0xF;
  unsigned resp = 0;
  bool complete = false;
  bool aborted = false;            // dropped by a reset
  uint64_t issued_at = 0;
  uint64_t accepted_at = 0;        // write: cycle of the later of the AW and W handshakes
  uint64_t responded_at = 0;       // write: first cycle of bvalid
  uint64_t completed_at = 0;
};

struct HostConfig {
  unsigned max_valid_delay = 3;    // cycles before AW, W or AR is raised
  unsigned ready_percent = 60;     // chance bready or rready is high
};

// AXI4-Lite master on the slave port of pds_top. Accesses are queued and
// carried out as cycles are stepped. One write and one read may be in flight
// together, each queue in its own order.
class AxilHost {
 public:
  explicit AxilHost(uint64_t seed) : rng_(seed) {}

  void configure(const HostConfig& config) { config_ = config; }
  std::shared_ptr<HostAccess> write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  std::shared_ptr<HostAccess> read(uint32_t address);
  // A read that waits while any other read is queued and then goes with
  // no valid delay and rready held high, for checks that run beside a test.
  // It also waits while a write is queued or the owner pauses the queue,
  // and an aborted one is dropped unread.
  std::shared_ptr<HostAccess> read_background(uint32_t address);
  void pause_background(bool paused) { background_paused_ = paused; }
  // A write whose AW and W are both raised at the given cycle, or when it
  // reaches the head of the queue if that is later, with no random delay.
  std::shared_ptr<HostAccess> write_at(uint32_t address, uint32_t data, uint64_t cycle, uint8_t strobe = 0xF);

  // CYCLE
  void drive(Vpds_top& top, uint64_t cycle);
  void sample(const Vpds_top& top, uint64_t cycle);
  void reset();

  bool idle() const { return writes_.empty() && reads_.empty(); }
  const std::vector<std::string>& errors() const { return protocol_errors_; }

 private:
  struct WriteState {
    std::shared_ptr<HostAccess> access;
    unsigned aw_delay = 0, w_delay = 0;
    bool aw_done = false, w_done = false;
    bool timed = false;
    uint64_t at = 0;
  };
  struct ReadState {
    std::shared_ptr<HostAccess> access;
    unsigned ar_delay = 0;
    bool ar_done = false;
    bool background = false;
  };

  void protocol_error(uint64_t cycle, const std::string& text);
  unsigned delay() { return std::uniform_int_distribution<unsigned>(0, config_.max_valid_delay)(rng_); }
  bool chance(unsigned percent) { return std::uniform_int_distribution<unsigned>(0, 99)(rng_) < percent; }

  std::mt19937_64 rng_;
  HostConfig config_;
  std::deque<WriteState> writes_;
  std::deque<ReadState> reads_;
  std::deque<ReadState> background_;
  bool background_paused_ = false;
  bool started_write_ = false, started_read_ = false;

  // driven this cycle
  bool aw_valid_ = false, w_valid_ = false, ar_valid_ = false;
  bool b_ready_ = false, r_ready_ = false;

  // response stability
  bool b_pending_ = false, r_pending_ = false;
  unsigned last_bresp_ = 0, last_rresp_ = 0;
  uint32_t last_rdata_ = 0;

  uint64_t cycle_ = 0;
  std::vector<std::string> protocol_errors_;
};

}  // namespace tb
