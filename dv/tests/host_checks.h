#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "directed.h"

namespace tb {

constexpr uint32_t kRegRefusedAddress = 0x030;
constexpr uint32_t kChannelPush = 0x1C;
constexpr uint32_t kChannelStatus = 0x20;
constexpr uint32_t kChannelErrorAddress = 0x24;

constexpr uint32_t kIrqHostRefused = 1u << 3;
constexpr uint32_t kIrqDescriptorDone = 1u << 4;
constexpr uint32_t kIrqDescriptorRefused = 1u << 6;
constexpr uint32_t kIrqAll = 0x1FF;

constexpr uint32_t kErrBankRefused = 1u << 0;
constexpr uint32_t kErrRunControlRefused = 1u << 1;
constexpr uint32_t kErrUnmapped = 1u << 2;

// Host accesses whose outcome is compared without ending the test, so that
// one run lists every mismatch. A time-out still fails the run at once.
class HostChecks {
 public:
  explicit HostChecks(Harness& harness) : h_(harness) {}

  std::shared_ptr<HostAccess> write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  std::shared_ptr<HostAccess> read(uint32_t address);
  uint32_t read_value(uint32_t address);

  bool expect(bool ok, const std::string& text);
  bool expect_write(uint32_t address, uint32_t data, unsigned resp, const std::string& what, uint8_t strobe = 0xF);
  bool expect_read(uint32_t address, uint32_t mask, uint32_t value, const std::string& what);
  bool expect_read_resp(uint32_t address, unsigned resp, const std::string& what);

  // Pushes a descriptor through a channel's staging registers and returns
  // the PUSH write's response; code receives STATUS bits 6:4 read after it.
  unsigned push(unsigned channel, const DmaDescriptor& descriptor, unsigned& code);

  unsigned checks() const { return checks_; }
  const std::vector<std::string>& misses() const { return misses_; }
  // Prints every mismatch and fails the run if there was one.
  bool finish(const std::string& test);

 private:
  Harness& h_;
  unsigned checks_ = 0;
  std::vector<std::string> misses_;
};

}  // namespace tb
