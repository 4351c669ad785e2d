#include "host_checks.h"

#include <cstdio>

#include "preempt_common.h"

namespace tb {

std::shared_ptr<HostAccess> HostChecks::write(uint32_t address, uint32_t data, uint8_t strobe) {
  auto access = h_.host.write(address, data, strobe);
  h_.run_until([&] { return access->complete; }, 4000, "host write to " + hex_text(address));
  return access;
}

std::shared_ptr<HostAccess> HostChecks::read(uint32_t address) {
  auto access = h_.host.read(address);
  h_.run_until([&] { return access->complete; }, 4000, "host read of " + hex_text(address));
  return access;
}

uint32_t HostChecks::read_value(uint32_t address) {
  auto access = read(address);
  expect(access->resp == kRespOkay, "read of " + hex_text(address) + " answered resp " + std::to_string(access->resp));
  return access->data;
}

bool HostChecks::expect(bool ok, const std::string& text) {
  ++checks_;
  if (!ok) {
    misses_.push_back(text);
    std::printf("MISMATCH at cycle %llu: %s\n", static_cast<unsigned long long>(h_.cycle()), text.c_str());
  }
  return ok;
}

bool HostChecks::expect_write(uint32_t address, uint32_t data, unsigned resp, const std::string& what, uint8_t strobe) {
  auto access = write(address, data, strobe);
  return expect(access->resp == resp, what + ": write of " + hex_text(address) + " answered resp " +
                                          std::to_string(access->resp) + ", expected " + std::to_string(resp));
}

bool HostChecks::expect_read(uint32_t address, uint32_t mask, uint32_t value, const std::string& what) {
  auto access = read(address);
  if (!expect(access->resp == kRespOkay, what + ": read of " + hex_text(address) + " answered resp " +
                                            std::to_string(access->resp))) {
    return false;
  }
  return expect((access->data & mask) == (value & mask), what + ": " + hex_text(address) + " reads " +
                                                             hex_text(access->data) + ", expected " + hex_text(value) +
                                                             " under mask " + hex_text(mask));
}

bool HostChecks::expect_read_resp(uint32_t address, unsigned resp, const std::string& what) {
  auto access = read(address);
  return expect(access->resp == resp, what + ": read of " + hex_text(address) + " answered resp " +
                                          std::to_string(access->resp) + ", expected " + std::to_string(resp));
}

unsigned HostChecks::push(unsigned channel, const DmaDescriptor& d, unsigned& code) {
  const uint32_t fields[7] = {d.axi_addr, d.vm_addr, d.row_len, d.rows, d.axi_pitch, d.vm_pitch, d.flags};
  for (unsigned k = 0; k < 7; ++k)
    expect_write(channel_register(channel, 4 * k), fields[k], kRespOkay, "staging register");
  auto access = write(channel_register(channel, kChannelPush), 1);
  code = read_value(channel_register(channel, kChannelStatus)) >> 4 & 7;
  return access->resp;
}

bool HostChecks::finish(const std::string& test) {
  std::printf("%s: %u checks, %zu mismatches\n", test.c_str(), checks_, misses_.size());
  if (h_.failed()) return false;
  if (misses_.empty()) return true;
  std::string text = std::to_string(misses_.size()) + " mismatches, the first: " + misses_.front();
  return h_.fail(text);
}

}  // namespace tb
