#include "axil_host.h"

#include <algorithm>
#include <cstdio>

#include "Vpds_top.h"

namespace tb {

std::shared_ptr<HostAccess> AxilHost::write(uint32_t address, uint32_t data, uint8_t strobe) {
  auto access = std::make_shared<HostAccess>();
  access->write = true;
  access->address = address;
  access->data = data;
  access->strobe = strobe;
  writes_.push_back({access});
  return access;
}

std::shared_ptr<HostAccess> AxilHost::write_at(uint32_t address, uint32_t data, uint64_t cycle, uint8_t strobe) {
  auto access = write(address, data, strobe);
  writes_.back().timed = true;
  writes_.back().at = cycle;
  return access;
}

std::shared_ptr<HostAccess> AxilHost::read(uint32_t address) {
  auto access = std::make_shared<HostAccess>();
  access->address = address;
  reads_.push_back({access});
  return access;
}

std::shared_ptr<HostAccess> AxilHost::read_background(uint32_t address) {
  auto access = std::make_shared<HostAccess>();
  access->address = address;
  background_.push_back({access, 0, false, true});
  return access;
}

void AxilHost::protocol_error(uint64_t cycle, const std::string& text) {
  char prefix[48];
  std::snprintf(prefix, sizeof prefix, "cycle %llu: AXI4-Lite slave: ", static_cast<unsigned long long>(cycle));
  if (protocol_errors_.size() < 20) protocol_errors_.push_back(prefix + text);
}

// DRIVE
void AxilHost::drive(Vpds_top& top, uint64_t cycle) {
  cycle_ = cycle;

  // new accesses draw their delays once, when they reach the head
  if (!writes_.empty() && !started_write_) {
    WriteState& head = writes_.front();
    head.aw_delay = head.timed ? 0 : delay();
    head.w_delay = head.timed ? 0 : delay();
    head.access->issued_at = head.timed ? std::max(cycle_, head.at) : cycle_;
    started_write_ = true;
  }
  while (!background_.empty() && background_.front().access->aborted) background_.pop_front();
  if (reads_.empty() && writes_.empty() && !background_paused_ && !background_.empty()) {
    reads_.push_back(background_.front());
    background_.pop_front();
  }
  if (!reads_.empty() && !started_read_) {
    reads_.front().ar_delay = reads_.front().background ? 0 : delay();
    reads_.front().access->issued_at = cycle_;
    started_read_ = true;
  }

  aw_valid_ = w_valid_ = ar_valid_ = false;
  if (!writes_.empty()) {
    const WriteState& state = writes_.front();
    aw_valid_ = !state.aw_done && cycle_ >= state.access->issued_at + state.aw_delay;
    w_valid_ = !state.w_done && cycle_ >= state.access->issued_at + state.w_delay;
  }
  if (!reads_.empty()) {
    const ReadState& state = reads_.front();
    ar_valid_ = !state.ar_done && cycle_ >= state.access->issued_at + state.ar_delay;
  }
  b_ready_ = chance(config_.ready_percent);
  r_ready_ = chance(config_.ready_percent) || (!reads_.empty() && reads_.front().background);

  top.s_axil_awvalid = aw_valid_;
  top.s_axil_awaddr = aw_valid_ ? writes_.front().access->address : static_cast<uint32_t>(rng_() & 0xFFFFF);
  top.s_axil_awprot = static_cast<uint8_t>(rng_() & 7);
  top.s_axil_wvalid = w_valid_;
  top.s_axil_wdata = w_valid_ ? writes_.front().access->data : static_cast<uint32_t>(rng_());
  top.s_axil_wstrb = w_valid_ ? writes_.front().access->strobe : static_cast<uint8_t>(rng_() & 0xF);
  top.s_axil_bready = b_ready_;
  top.s_axil_arvalid = ar_valid_;
  top.s_axil_araddr = ar_valid_ ? reads_.front().access->address : static_cast<uint32_t>(rng_() & 0xFFFFF);
  top.s_axil_arprot = static_cast<uint8_t>(rng_() & 7);
  top.s_axil_rready = r_ready_;
}

// SAMPLE
void AxilHost::sample(const Vpds_top& top, uint64_t cycle) {
  cycle_ = cycle;

  // WRITE
  if (!writes_.empty()) {
    WriteState& state = writes_.front();
    bool was_accepted = state.aw_done && state.w_done;
    if (aw_valid_ && top.s_axil_awready) state.aw_done = true;
    if (w_valid_ && top.s_axil_wready) state.w_done = true;
    if (!was_accepted && state.aw_done && state.w_done) state.access->accepted_at = cycle;
  }
  if (top.s_axil_bvalid) {
    if (!b_pending_ && !writes_.empty()) writes_.front().access->responded_at = cycle;
    if (b_pending_ && top.s_axil_bresp != last_bresp_) protocol_error(cycle, "bresp changed before bready");
    if (writes_.empty() || !(writes_.front().aw_done && writes_.front().w_done)) {
      protocol_error(cycle, "bvalid without a complete write");
    } else if (b_ready_) {
      HostAccess& access = *writes_.front().access;
      access.resp = top.s_axil_bresp;
      access.complete = true;
      access.completed_at = cycle;
      writes_.pop_front();
      started_write_ = false;
    }
    b_pending_ = !b_ready_;
    last_bresp_ = top.s_axil_bresp;
  } else {
    if (b_pending_) protocol_error(cycle, "bvalid dropped before bready");
    b_pending_ = false;
  }

  // READ
  if (!reads_.empty() && ar_valid_ && top.s_axil_arready) reads_.front().ar_done = true;
  if (top.s_axil_rvalid) {
    if (r_pending_ && (top.s_axil_rresp != last_rresp_ || top.s_axil_rdata != last_rdata_)) {
      protocol_error(cycle, "rdata or rresp changed before rready");
    }
    if (reads_.empty() || !reads_.front().ar_done) {
      protocol_error(cycle, "rvalid without a read address");
    } else if (r_ready_) {
      HostAccess& access = *reads_.front().access;
      access.data = top.s_axil_rdata;
      access.resp = top.s_axil_rresp;
      access.complete = true;
      access.completed_at = cycle;
      reads_.pop_front();
      started_read_ = false;
    }
    r_pending_ = !r_ready_;
    last_rresp_ = top.s_axil_rresp;
    last_rdata_ = top.s_axil_rdata;
  } else {
    if (r_pending_) protocol_error(cycle, "rvalid dropped before rready");
    r_pending_ = false;
  }
}

// Accesses in flight are dropped and marked, as a host reset with the core
// would lose them.
void AxilHost::reset() {
  for (auto& state : writes_) state.access->aborted = true;
  for (auto& state : reads_) state.access->aborted = true;
  for (auto& state : background_) state.access->aborted = true;
  writes_.clear();
  reads_.clear();
  background_.clear();
  started_write_ = started_read_ = false;
  aw_valid_ = w_valid_ = ar_valid_ = false;
  b_pending_ = r_pending_ = false;
}

}  // namespace tb
