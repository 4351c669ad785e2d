#include "axi_memory.h"

#include <cstdio>

#include "Vpds_top.h"

namespace tb {

namespace {

constexpr unsigned kBurstIncr = 1;
constexpr unsigned kSize16 = 4;
constexpr unsigned kMaxLen = 15;
constexpr unsigned kCache = 0x3;
constexpr unsigned kChannels = 4;
constexpr unsigned kMaxOutstanding = 4;
constexpr unsigned kRespOkay = 0;
constexpr unsigned kRespSlverr = 2;

}  // namespace

AxiMemory::AxiMemory(SparseMemory& memory, uint64_t seed) : memory_(memory), rng_(seed) {}

void AxiMemory::protocol_error(uint64_t cycle, const std::string& text) {
  char prefix[48];
  std::snprintf(prefix, sizeof prefix, "cycle %llu: AXI master: ", static_cast<unsigned long long>(cycle));
  if (protocol_errors_.size() < 20) protocol_errors_.push_back(prefix + text);
}

bool AxiMemory::in_error_range(uint32_t address, unsigned len) const {
  uint32_t last = address + 16 * (len + 1) - 1;
  for (const ErrorRange& range : errors_)
    if (address <= range.last && range.first <= last) return true;
  return false;
}

bool AxiMemory::check_address(const AddressPayload& p, const char* channel, uint64_t cycle) {
  char text[160];
  bool ok = true;
  auto report = [&](const char* what) {
    std::snprintf(text, sizeof text, "%s id %u addr 0x%08x len %u: %s", channel, p.id, p.address, p.len, what);
    protocol_error(cycle, text);
    ok = false;
  };
  if (p.burst != kBurstIncr) report("burst is not INCR");
  if (p.size != kSize16) report("size is not 16 bytes");
  if (p.len > kMaxLen) report("more than 16 beats");
  if (p.cache != kCache) report("cache is not 0b0011");
  if (p.prot != 0) report("prot is not 0");
  if (p.address % 16 != 0) report("address not a multiple of 16");
  if ((p.address & 0xFFF) + 16 * (p.len + 1) > 0x1000) report("burst crosses a 4 KiB boundary");
  if (p.id >= kChannels) report("ID is not a channel number");
  return ok;
}

// DRIVE
void AxiMemory::drive(Vpds_top& top) {
  ar_ready_ = !hold_reads_ && chance(config_.ar_ready_percent);
  aw_ready_ = !hold_writes_ && chance(config_.aw_ready_percent);
  w_ready_ = chance(config_.w_ready_percent);

  // A shown beat stays until it is taken. Otherwise any ID with a ready
  // beat may go next, so bursts of different IDs interleave.
  if (!r_showing_ && chance(config_.r_valid_percent)) {
    std::vector<unsigned> ready;
    for (unsigned id = 0; id < reads_.size(); ++id)
      if (!reads_[id].empty() && reads_[id].front().ready_at <= cycle_) ready.push_back(id);
    if (!ready.empty()) {
      r_id_ = static_cast<int>(ready[between(0, static_cast<unsigned>(ready.size()) - 1)]);
      r_showing_ = true;
    }
  }
  top.m_axi_rvalid = r_showing_;
  if (r_showing_) {
    const Burst& burst = reads_[r_id_].front();
    uint32_t address = burst.address + 16 * burst.beat;
    for (unsigned word = 0; word < 4; ++word) top.m_axi_rdata[word] = memory_.read32(address + 4 * word);
    top.m_axi_rid = static_cast<uint8_t>(burst.id);
    top.m_axi_rresp = burst.error ? kRespSlverr : kRespOkay;
    top.m_axi_rlast = burst.beat == burst.len;
  } else {
    for (unsigned word = 0; word < 4; ++word) top.m_axi_rdata[word] = static_cast<uint32_t>(rng_());
    top.m_axi_rid = static_cast<uint8_t>(rng_() & 0xF);
    top.m_axi_rresp = static_cast<uint8_t>(rng_() & 3);
    top.m_axi_rlast = rng_() & 1;
  }

  // Responses of one ID leave in order, different IDs in any order.
  if (!b_showing_ && chance(config_.b_valid_percent)) {
    std::vector<unsigned> ready;
    uint32_t ids_seen = 0;
    for (unsigned k = 0; k < responses_.size(); ++k) {
      unsigned id = responses_[k].id;
      if (ids_seen >> id & 1) continue;
      ids_seen |= 1u << id;
      if (responses_[k].ready_at <= cycle_) ready.push_back(k);
    }
    if (!ready.empty()) {
      b_index_ = static_cast<int>(ready[between(0, static_cast<unsigned>(ready.size()) - 1)]);
      b_showing_ = true;
    }
  }
  top.m_axi_bvalid = b_showing_;
  if (b_showing_) {
    top.m_axi_bid = static_cast<uint8_t>(responses_[b_index_].id);
    top.m_axi_bresp = responses_[b_index_].error ? kRespSlverr : kRespOkay;
  } else {
    top.m_axi_bid = static_cast<uint8_t>(rng_() & 0xF);
    top.m_axi_bresp = static_cast<uint8_t>(rng_() & 3);
  }

  top.m_axi_arready = ar_ready_;
  top.m_axi_awready = aw_ready_;
  top.m_axi_wready = w_ready_;
}

// SAMPLE
void AxiMemory::sample(const Vpds_top& top, uint64_t cycle) {
  cycle_ = cycle;

  // READ ADDRESS
  AddressPayload ar;
  ar.valid = top.m_axi_arvalid;
  ar.id = top.m_axi_arid;
  ar.address = top.m_axi_araddr;
  ar.len = top.m_axi_arlen;
  ar.size = top.m_axi_arsize;
  ar.burst = top.m_axi_arburst;
  ar.cache = top.m_axi_arcache;
  ar.prot = top.m_axi_arprot;
  if (last_ar_.valid && (!ar.valid || ar != last_ar_)) protocol_error(cycle, "AR changed or dropped before arready");
  if (ar.valid && ar_ready_) {
    if (check_address(ar, "AR", cycle)) {
      unsigned id = ar.id & 0xF;
      if (reads_[id].size() >= kMaxOutstanding) protocol_error(cycle, "more than four reads outstanding on one ID");
      Burst burst;
      burst.id = id;
      burst.address = ar.address;
      burst.len = ar.len;
      burst.ready_at = cycle + between(config_.read_latency_min, config_.read_latency_max);
      burst.error = in_error_range(ar.address, ar.len);
      if (burst.error) ++error_responses_;
      reads_[id].push_back(burst);
      ++read_bursts_;
    }
    last_ar_.valid = false;
  } else {
    last_ar_ = ar;
  }

  // READ DATA
  if (r_showing_ && top.m_axi_rready) {
    Burst& burst = reads_[r_id_].front();
    if (++burst.beat > burst.len) reads_[r_id_].pop_front();
    r_showing_ = false;
  }

  // WRITE ADDRESS
  AddressPayload aw;
  aw.valid = top.m_axi_awvalid;
  aw.id = top.m_axi_awid;
  aw.address = top.m_axi_awaddr;
  aw.len = top.m_axi_awlen;
  aw.size = top.m_axi_awsize;
  aw.burst = top.m_axi_awburst;
  aw.cache = top.m_axi_awcache;
  aw.prot = top.m_axi_awprot;
  if (last_aw_.valid && (!aw.valid || aw != last_aw_)) protocol_error(cycle, "AW changed or dropped before awready");
  if (aw.valid && aw_ready_) {
    if (check_address(aw, "AW", cycle)) {
      unsigned id = aw.id & 0xF;
      if (writes_open_[id] >= kMaxOutstanding) protocol_error(cycle, "more than four writes outstanding on one ID");
      ++writes_open_[id];
      Burst burst;
      burst.id = id;
      burst.address = aw.address;
      burst.len = aw.len;
      burst.error = in_error_range(aw.address, aw.len);
      if (burst.error) ++error_responses_;
      write_addresses_.push_back(burst);
    }
    last_aw_.valid = false;
  } else {
    last_aw_ = aw;
  }

  // WRITE DATA
  WriteBeat beat;
  for (unsigned word = 0; word < 4; ++word)
    for (unsigned k = 0; k < 4; ++k) beat.data[4 * word + k] = uint8_t(top.m_axi_wdata[word] >> (8 * k));
  beat.strobe = top.m_axi_wstrb;
  beat.last = top.m_axi_wlast;
  bool w_valid = top.m_axi_wvalid;
  if (last_w_valid_ && (!w_valid || beat.data != last_w_.data || beat.strobe != last_w_.strobe ||
                        beat.last != last_w_.last)) {
    protocol_error(cycle, "W changed or dropped before wready");
  }
  if (w_valid && w_ready_) {
    write_beats_.push_back(beat);
    last_w_valid_ = false;
  } else {
    last_w_valid_ = w_valid;
    last_w_ = beat;
  }
  apply_write_beats(cycle);

  // WRITE RESPONSE
  if (b_showing_ && top.m_axi_bready) {
    unsigned id = responses_[b_index_].id;
    if (writes_open_[id]) --writes_open_[id];
    responses_.erase(responses_.begin() + b_index_);
    b_showing_ = false;
  }
}

void AxiMemory::apply_write_beats(uint64_t cycle) {
  while (!write_addresses_.empty() && !write_beats_.empty()) {
    Burst& burst = write_addresses_.front();
    const WriteBeat& beat = write_beats_.front();
    char text[96];
    if (beat.strobe != 0xFFFF) {
      std::snprintf(text, sizeof text, "W strobe 0x%04x is not full at addr 0x%08x", beat.strobe,
                    burst.address + 16 * burst.beat);
      protocol_error(cycle, text);
    }
    if (beat.last != (burst.beat == burst.len)) {
      std::snprintf(text, sizeof text, "WLAST %d on beat %u of a %u-beat burst", beat.last, burst.beat, burst.len + 1);
      protocol_error(cycle, text);
    }
    if (!burst.error) {
      for (unsigned k = 0; k < 16; ++k)
        if (beat.strobe >> k & 1) memory_.write(burst.address + 16 * burst.beat + k, beat.data[k]);
    }
    write_beats_.pop_front();
    if (++burst.beat > burst.len) {
      responses_.push_back({burst.id, cycle + between(config_.write_latency_min, config_.write_latency_max), burst.error});
      write_addresses_.pop_front();
      ++write_bursts_;
    }
  }
}

// STATE
void AxiMemory::reset() {
  for (auto& queue : reads_) queue.clear();
  write_addresses_.clear();
  write_beats_.clear();
  responses_.clear();
  writes_open_.fill(0);
  r_showing_ = b_showing_ = false;
  r_id_ = b_index_ = -1;
  last_ar_.valid = last_aw_.valid = false;
  last_w_valid_ = false;
  hold_reads_ = hold_writes_ = false;
}

unsigned AxiMemory::reads_outstanding() const {
  unsigned count = 0;
  for (const auto& queue : reads_) count += static_cast<unsigned>(queue.size());
  return count;
}

unsigned AxiMemory::writes_outstanding() const {
  unsigned count = 0;
  for (unsigned open : writes_open_) count += open;
  return count;
}

bool AxiMemory::idle() const {
  return reads_outstanding() == 0 && writes_outstanding() == 0 && write_beats_.empty();
}

}  // namespace tb
