#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <iterator>
#include <utility>

#include "Vpds_top.h"
#include "Vpds_top__Dpi.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace tb {

namespace {

Harness* current = nullptr;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

pds::VReg to_vreg(const svBitVecVal* data) {
  pds::VReg value{};
  for (unsigned k = 0; k < pds::kVectorBytes; ++k) value[k] = uint8_t(data[k / 4] >> (8 * (k % 4)));
  return value;
}

}  // namespace

std::vector<TestEntry>& test_list() {
  static std::vector<TestEntry> list;
  return list;
}

Harness::Harness(const Options& options, VerilatedContext& context)
    : reference_image(),
      axi(axi_image, options.seed * 7919 + 1),
      host(options.seed * 104729 + 2),
      rng(options.seed),
      options_(options),
      top_(std::make_unique<Vpds_top>(&context)) {
  current = this;
  new_reference();
#if VM_TRACE
  if (!options.vcd.empty()) {
    context.traceEverOn(true);
    vcd_ = new VerilatedVcdC;
    top_->trace(vcd_, 99);
    vcd_->open(options.vcd.c_str());
  }
#endif
}

Harness::~Harness() {
  top_->final();
#if VM_TRACE
  if (vcd_) {
    vcd_->close();
    delete vcd_;
  }
#endif
  current = nullptr;
}

// CYCLES
void Harness::step() {
  Vpds_top& top = *top_;
  if (in_reset_) {
    top.s_axil_awvalid = 0;
    top.s_axil_wvalid = 0;
    top.s_axil_arvalid = 0;
    top.s_axil_bready = 0;
    top.s_axil_rready = 0;
    top.m_axi_arready = 0;
    top.m_axi_awready = 0;
    top.m_axi_wready = 0;
    top.m_axi_rvalid = 0;
    top.m_axi_bvalid = 0;
  } else {
    axi.drive(top);
    host.pause_background(!draining_images_ && (quiet_ || (kernel_running_ && active_slot_ == image_quiet_slot)));
    host.drive(top, cycle_);
  }
  top.rst_ni = !in_reset_;
  top.clk_i = 0;
  top.eval();
#if VM_TRACE
  if (vcd_) vcd_->dump(2 * cycle_);
#endif

  if (in_reset_) {
    if (powered_up_ || clocked_in_reset_) check_reset_outputs();
  } else {
    axi.sample(top, cycle_);
    host.sample(top, cycle_);
    check_bus_models();
    if (cycle_observer) cycle_observer();
    if (!image_checks_.empty()) poll_image_checks();
  }

  top.clk_i = 1;
  top.eval();
#if VM_TRACE
  if (vcd_) vcd_->dump(2 * cycle_ + 1);
#endif
  if (in_reset_) clocked_in_reset_ = true;
  ++cycle_;
  if (top.contextp()->gotError() && !failed()) fail("assertion or $error in the design");
  if (cycle_ > options_.max_cycles && !failed()) fail("cycle watchdog: test ran past " + std::to_string(options_.max_cycles) + " cycles");
}

void Harness::run(uint64_t cycles) {
  for (uint64_t k = 0; k < cycles && !failed(); ++k) step();
}

bool Harness::run_until(const std::function<bool()>& condition, uint64_t limit, const std::string& what) {
  for (uint64_t k = 0;; ++k) {
    if (failed()) return false;
    if (condition()) return true;
    if (k >= limit) return fail("time-out after " + std::to_string(limit) + " cycles waiting for " + what);
    step();
  }
}

void Harness::set_reset(bool asserted) {
  if (asserted && !in_reset_) {
    images_dropped += image_checks_.size();
    image_checks_.clear();
    in_reset_ = true;
    clocked_in_reset_ = false;
    axi.reset();
    host.reset();
  } else if (!asserted && in_reset_) {
    in_reset_ = false;
    powered_up_ = true;
    new_reference();
  }
}

void Harness::reset(unsigned cycles) {
  set_reset(true);
  run(cycles);
  set_reset(false);
}

// While rst_ni is low no port may accept or start a transfer. At power-up
// the check waits for the first clock edge, because a synchronous reset has
// set nothing before it.
void Harness::check_reset_outputs() {
  const Vpds_top& top = *top_;
  struct Output {
    const char* name;
    bool high;
  };
  const Output outputs[] = {
      {"s_axil_awready", top.s_axil_awready != 0}, {"s_axil_wready", top.s_axil_wready != 0},
      {"s_axil_arready", top.s_axil_arready != 0}, {"s_axil_bvalid", top.s_axil_bvalid != 0},
      {"s_axil_rvalid", top.s_axil_rvalid != 0},   {"m_axi_awvalid", top.m_axi_awvalid != 0},
      {"m_axi_wvalid", top.m_axi_wvalid != 0},     {"m_axi_arvalid", top.m_axi_arvalid != 0},
      {"m_axi_bready", top.m_axi_bready != 0},     {"m_axi_rready", top.m_axi_rready != 0},
  };
  for (const Output& output : outputs) {
    if (output.high) {
      fail(std::string(output.name) + " high during reset at cycle " + std::to_string(cycle_) +
           (clocked_in_reset_ ? "" : " (before the first clock edge of the reset)"));
      return;
    }
  }
}

void Harness::check_bus_models() {
  if (!axi.errors().empty()) fail(axi.errors().front());
  if (!host.errors().empty()) fail(host.errors().front());
}

// HOST ACCESS
bool Harness::write32(uint32_t address, uint32_t data, unsigned expected_resp, uint8_t strobe) {
  auto access = host.write(address, data, strobe);
  if (!run_until([&] { return access->complete; }, 2000, "host write to " + hex(address))) return false;
  if (access->resp != expected_resp) {
    return fail("host write to " + hex(address) + ": expected resp " + std::to_string(expected_resp) + ", seen " +
                std::to_string(access->resp));
  }
  return true;
}

bool Harness::read32(uint32_t address, uint32_t& data, unsigned expected_resp) {
  auto access = host.read(address);
  if (!run_until([&] { return access->complete; }, 2000, "host read of " + hex(address))) return false;
  if (access->resp != expected_resp) {
    return fail("host read of " + hex(address) + ": expected resp " + std::to_string(expected_resp) + ", seen " +
                std::to_string(access->resp));
  }
  data = access->data;
  return true;
}

// REFERENCE MODEL
void Harness::new_reference() {
  slot_saves_[0] = slot_saves_[1] = 0;
  lockstep_.reset();
  model_ = std::make_unique<pds::Model>();
  model_->set_base_core(base_core_);
  model_->set_axi({[this](uint32_t address) { return reference_image.read(address); },
                   [this](uint32_t address, uint8_t value) { reference_image.write(address, value); },
                   [this](uint32_t address) { return axi.error_at(address); },
                   [this](uint32_t address) { axi_undefined.insert(address); }});
  lockstep_ = std::make_unique<pds::Lockstep>(*model_);
}

void Harness::set_base_core(bool base) {
  base_core_ = base;
  model_->set_base_core(base);
}

bool Harness::load_program(unsigned bank, uint32_t word_address, const std::vector<uint32_t>& words) {
  uint32_t base = bank ? kBank1Base : kBank0Base;
  for (size_t k = 0; k < words.size(); ++k)
    if (!write32(base + 4 * ((word_address + k) % pds::kBankWords), words[k])) return false;
  model_->load_bank(bank, word_address, words);
  return true;
}

bool Harness::write_vm(uint32_t address, const std::vector<uint32_t>& words) {
  for (size_t k = 0; k < words.size(); ++k) {
    uint32_t byte_address = (address + 4 * k) % pds::kVmBytes;
    if (!write32(kVmBase + byte_address, words[k])) return false;
    for (unsigned b = 0; b < 4; ++b) model_->vm(byte_address + b) = uint8_t(words[k] >> (8 * b));
  }
  return true;
}

bool Harness::start_kernel(unsigned slot, uint32_t entry) {
  if (!write32(slot ? kRegEntry1 : kRegEntry0, entry)) return false;
  model_->start(slot, entry);
  active_slot_ = slot & 1;
  kernel_running_ = true;
  images_[slot & 1] = false;
  return write32(kRegStart, slot & 1);
}

bool Harness::write_page(unsigned slot, uint32_t offset, uint32_t data, uint64_t at_cycle) {
  uint32_t address = kPageBase + 0x1000 * (slot & 1) + offset;
  // Stepping is held only from just before the write is raised, so that
  // the issues waiting in the lock-step engine never reuse a tag.
  while (at_cycle > cycle_ + 1 && !failed()) step();
  lockstep_->hold(true);
  auto access = at_cycle ? host.write_at(address, data, at_cycle) : host.write(address, data);
  if (!run_until([&] { return access->complete; }, 2000, "host write to page offset " + hex(offset))) {
    lockstep_->hold(false);
    return false;
  }

  // PLACE IN THE BUNDLE ORDER
  // The event goes in before the hold ends, so bundles that issued during
  // the write are stepped after it.
  uint64_t later = 0;
  const IssueEvent* before = nullptr;
  for (auto it = issue_history_.rbegin(); it != issue_history_.rend(); ++it) {
    if (it->cycle < access->accepted_at) {
      before = &*it;
      break;
    }
    if (it->cycle == access->accepted_at && lockstep_->is_commit_pc(it->pc)) {
      ++page_writes_at_commit;
      // deliberate test bug: the commit of the same cycle goes first
      if (options_.plant == "page-order") {
        before = &*it;
        break;
      }
    }
    ++later;
  }
  uint64_t at = lockstep_->issues() - std::min(later, lockstep_->issues());
  bool in_apply = kernel_running_ && before && at > lockstep_->bundles_checked() && lockstep_->is_commit_pc(before->pc);
  if (options_.plant == "page-order") in_apply = false;
  note("page " + std::to_string(slot) + " offset " + hex(offset) + " = " + hex(data) + " resp " +
       std::to_string(access->resp) + " taken in cycle " + std::to_string(access->accepted_at) + " after issue " +
       std::to_string(at) + (before ? " (last issue pc " + hex(before->pc) + " in cycle " + std::to_string(before->cycle) + ")" : "") +
       (in_apply ? ", during a commit's apply" : ""));
  page_writes_in_apply += in_apply;
  bool ok = in_apply ? lockstep_->page_write_at_commit(at, slot, offset, data, access->resp)
                     : lockstep_->page_write(at, slot, offset, data, access->resp);
  lockstep_->hold(false);

  // The model reaches the commit once the hold ends. Where the order stays
  // open, bundles wait until the page has been read.
  if (ok && lockstep_->page_order_open()) {
    uint32_t control = 0, status = 0;
    uint32_t page = kPageBase + 0x1000 * (slot & 1);
    if (!read32(page + 0xF00, control) || !read32(page + 0xF04, status)) return false;
    ok = lockstep_->choose_page_order(control, status);
  }
  if (!ok || lockstep_->failed()) return fail("lock-step: " + lockstep_->mismatch());
  return true;
}

bool Harness::write_next(unsigned slot, bool queued) {
  uint64_t at = lockstep_->issues();
  lockstep_->hold(true);
  auto access = host.write(kRegNext, (slot & 1) | (queued ? 2u : 0u));
  bool complete = run_until([&] { return access->complete; }, 2000, "host write to NEXT");
  bool ok = !complete || lockstep_->next(at, slot, queued, access->resp);
  lockstep_->hold(false);
  if (!complete) return false;
  if (!ok || lockstep_->failed()) return fail("lock-step: " + lockstep_->mismatch());
  return true;
}

bool Harness::wait_irq(uint64_t limit) {
  return run_until([&] { return top_->irq_o != 0; }, limit, "irq_o");
}

// The kernel has ended: every issued bundle stepped, every expected write
// seen, and the DMA the model still holds performed.
bool Harness::finish_kernel() {
  if (failed()) return false;
  if (done_events != 1) return fail("expected one done event from the core, seen " + std::to_string(done_events));
  if (!lockstep_->finish()) return fail("lock-step: " + lockstep_->mismatch());
  if (!lockstep_->program_errors().empty()) {
    const pds::ProgramError& error = lockstep_->program_errors().front();
    return fail("program error (test or generator bug), rule " + std::to_string(error.rule) + " at pc " +
                hex(error.pc) + ": " + error.text);
  }
  model_->complete_dma();
  return true;
}

// KERNEL SWITCHING
bool Harness::set_entry(unsigned slot, uint32_t entry) {
  if (!write32(slot ? kRegEntry1 : kRegEntry0, entry)) return false;
  model_->set_entry(slot, entry);
  return true;
}

bool Harness::start_slot(unsigned slot, bool fresh) {
  if (lockstep_enabled && !lockstep_->start_kernel(slot, fresh)) {
    if (lockstep_->failed()) return fail("lock-step: " + lockstep_->mismatch());
    return fail("START of slot " + std::to_string(slot) + " while the model runs a kernel");
  }
  quiet_ = true;
  if (lockstep_enabled) lockstep_->open_window();
  active_slot_ = slot & 1;
  kernel_running_ = true;
  images_[slot & 1] = false;
  return write32(kRegStart, (slot & 1) | (fresh ? 2u : 0u));
}

bool Harness::preempt(SwitchRecord* record, const SwitchOptions& options) {
  if (failed()) return false;
  if (!kernel_running_) return fail("preempt: no kernel runs");
  SwitchRecord entry;
  entry.from_slot = active_slot_;
  entry.to_slot = entry.from_slot ^ 1;
  entry.resumed = images_[entry.to_slot];
  entry.issues_at_request = issues;
  uint64_t switches_before = switch_events;
  uint64_t dones_before = done_events;
  if (options.check_status && switch_irq_left_ && !write32(kRegIrqStatus, kIrqSwitch)) return false;

  // REQUEST
  auto access = host.write(kRegPreempt, 1);
  if (options.after_request) options.after_request();
  if (!run_until([&] { return access->complete; }, 2000, "host write to PREEMPT")) return false;
  unsigned resp = access->resp;
  if (options_.plant == "preempt-resp" && options.may_meet_done) resp ^= kRespSlverr;
  entry.request_cycle = access->accepted_at;
  entry.response_cycle = access->responded_at;
  if (resp == kRespSlverr && options.may_meet_done) return preempt_met_done(entry, dones_before, switches_before, record);
  if (resp != kRespOkay) {
    return fail("PREEMPT answered resp " + std::to_string(resp) + " while slot " +
                std::to_string(entry.from_slot) + " runs after pc " + hex(last_issue_pc));
  }

  // STOP AND SWITCH
  // CTX_STATUS is read over and over, and a read made wholly between the
  // stop and the first bundle must show the switch in progress.
  std::shared_ptr<HostAccess> busy_read;
  bool stopped = false;
  auto reached = [&] {
    if (!stopped && switch_events > switches_before) {
      stopped = true;
      entry.stop_cycle = last_switch_cycle;
      entry.stop_issues = last_switch_issues;
      entry.last_pc = last_issue_pc;
      if (options.may_meet_done && done_events != dones_before) {
        fail("PREEMPT accepted, but the kernel reached done before its stop");
      }
    }
    if (options.poll_busy && !failed()) {
      if (busy_read && busy_read->complete) {
        bool inside = stopped && busy_read->issued_at > entry.stop_cycle && issues == entry.stop_issues;
        if (inside) {
          ++entry.busy_reads;
          if (!(busy_read->data & kCtxBusy)) {
            fail("CTX_STATUS " + hex(busy_read->data) + " read between the stop and the first bundle, bit 2 clear");
          }
        }
        busy_read.reset();
      }
      if (!busy_read && !(stopped && issues > entry.stop_issues)) busy_read = host.read(kRegCtxStatus);
    }
    return stopped && issues > entry.stop_issues;
  };
  if (!run_until(reached, options.limit, "the other kernel's first bundle after PREEMPT")) {
    if (!stopped && issues > entry.issues_at_request + 64) {
      fail("no stop reported after PREEMPT, " + std::to_string(issues - entry.issues_at_request) +
           " bundles issued since the write");
    }
    return false;
  }
  if (busy_read && !run_until([&] { return busy_read->complete; }, 2000, "CTX_STATUS read")) return false;
  entry.first_issue_cycle = first_issue_after_switch_;
  entry.first_pc = first_pc_after_switch_;
  entry.late_bundles = static_cast<unsigned>(issues_after_response(entry));

  // The write is answered once the kernel has stopped, so none of its
  // bundles may issue after the response.
  if (entry.late_bundles > 0) {
    return fail("PREEMPT: " + std::to_string(entry.late_bundles) + " bundles issued after the write's response");
  }
  if (options.check_time && entry.cycles() > kSwitchLimit) {
    return fail("kernel switch took " + std::to_string(entry.cycles()) + " cycles, limit " + std::to_string(kSwitchLimit));
  }

  // STATUS AFTER THE SWITCH
  if (options.check_status) {
    uint32_t status = 0, context = 0, irq = 0;
    if (!read32(kRegStatus, status) || !read32(kRegCtxStatus, context) || !read32(kRegIrqStatus, irq)) return false;
    uint32_t expected = entry.from_slot ? kCtxImage1 : kCtxImage0;
    if ((context & (kCtxImage0 | kCtxImage1 | kCtxBusy)) != expected) {
      return fail("CTX_STATUS " + hex(context) + " after the switch from slot " + std::to_string(entry.from_slot) +
                  ", expected " + hex(expected));
    }
    if (!(irq & kIrqSwitch)) return fail("IRQ_STATUS " + hex(irq) + " after the switch, bit 8 clear");
    if (done_events == dones_before && ((status & 1) == 0 || (status >> 2 & 1) != entry.to_slot)) {
      return fail("STATUS " + hex(status) + " after the switch to slot " + std::to_string(entry.to_slot));
    }
    if (!write32(kRegIrqStatus, kIrqSwitch)) return false;
  }
  note("switch " + std::to_string(switch_log.size()) + " slot " + std::to_string(entry.from_slot) + " to " +
       std::to_string(entry.to_slot) + (entry.resumed ? " (resume)" : " (fresh)") + " after pc " + hex(entry.last_pc) +
       ": " + std::to_string(entry.cycles()) + " cycles, first pc " + hex(entry.first_pc));
  switch_log.push_back(entry);
  if (record) *record = entry;
  return !failed();
}

// The kernel's done reached the issue boundary before the request, so the
// core was idle when the request arrived: no switch, the done seen, and
// ERR_STATUS bit 1 set. No NEXT is queued in these runs.
bool Harness::preempt_met_done(SwitchRecord& entry, uint64_t dones_before, uint64_t switches_before,
                               SwitchRecord* record) {
  entry.refused = true;
  if (done_events == dones_before) {
    return fail("PREEMPT refused while slot " + std::to_string(entry.from_slot) + " ran, its done not seen (last pc " +
                hex(last_issue_pc) + ")");
  }
  uint32_t error = 0, status = 0;
  if (!read32(kRegErrStatus, error) || !read32(kRegStatus, status)) return false;
  if (!(error & kErrRunControl)) return fail("PREEMPT refused at done, ERR_STATUS " + hex(error) + " with bit 1 clear");
  if (status & 1) return fail("PREEMPT refused at done, STATUS " + hex(status) + " shows a kernel running");
  if (!write32(kRegErrStatus, kErrRunControl)) return false;
  run(200);
  if (switch_events != switches_before) return fail("a PREEMPT refused at done switched kernels");
  note("PREEMPT after pc " + hex(last_issue_pc) + " of slot " + std::to_string(entry.from_slot) + " refused at its done");
  if (record) *record = entry;
  return !failed();
}

// Bundles of the stopped kernel that issued after the PREEMPT response. The
// newest entry is the other kernel's first bundle.
uint64_t Harness::issues_after_response(const SwitchRecord& record) const {
  uint64_t late = 0;
  for (const IssueEvent& issue : issue_history_)
    if (issue.cycle > record.response_cycle && issue.cycle < record.first_issue_cycle) ++late;
  return late;
}

std::shared_ptr<HostAccess> Harness::preempt_at(uint64_t cycle) {
  return host.write_at(kRegPreempt, 1, cycle);
}

bool Harness::preempt_refused() {
  if (!write32(kRegErrStatus, kErrRunControl)) return false;
  uint64_t switches_before = switch_events;
  if (!write32(kRegPreempt, 1, kRespSlverr)) return false;
  uint32_t error = 0;
  if (!read32(kRegErrStatus, error)) return false;
  if (!(error & kErrRunControl)) return fail("refused PREEMPT left ERR_STATUS " + hex(error) + ", bit 1 clear");
  run(300);
  if (switch_events != switches_before) return fail("a refused PREEMPT switched kernels");
  return write32(kRegErrStatus, kErrRunControl);
}

bool Harness::finish_kernels(unsigned dones) {
  if (failed()) return false;
  if (done_events != dones) {
    return fail("expected " + std::to_string(dones) + " done events from the core, seen " + std::to_string(done_events));
  }
  done_events = 1;
  return finish_kernel();
}

bool Harness::compare_vm(uint32_t address, uint32_t bytes) {
  for (uint32_t offset = 0; offset < bytes; offset += 4) {
    uint32_t byte_address = (address + offset) % pds::kVmBytes;
    uint32_t seen = 0;
    if (!read32(kVmBase + byte_address, seen)) return false;
    uint32_t expected = 0, defined = 0;
    for (unsigned b = 0; b < 4; ++b) {
      expected |= uint32_t(model_->vm(byte_address + b)) << (8 * b);
      if (!model_->vm_undefined(byte_address + b)) defined |= 0xFFu << (8 * b);
    }
    if ((seen ^ expected) & defined) {
      return fail("vector memory word " + hex(byte_address) + ": expected " + hex(expected) + ", seen " + hex(seen));
    }
  }
  return true;
}

bool Harness::compare_axi() {
  std::vector<uint32_t> addresses = axi_image.written();
  std::vector<uint32_t> more = reference_image.written();
  addresses.insert(addresses.end(), more.begin(), more.end());
  for (uint32_t address : addresses) {
    if (axi_undefined.count(address)) continue;
    if (axi_image.read(address) != reference_image.read(address)) {
      return fail("AXI memory byte " + hex(address) + ": expected " + hex(reference_image.read(address)) +
                  ", seen " + hex(axi_image.read(address)));
    }
  }
  return true;
}

std::string Harness::dry_run(uint64_t max_bundles, unsigned slot, uint32_t entry_pc) const {
  pds::Model copy = *model_;
  copy.set_axi({[this](uint32_t address) { return reference_image.read(address); }, [](uint32_t, uint8_t) {},
                [this](uint32_t address) { return axi.error_at(address); }, [](uint32_t) {}});

  // The copy is taken before the kernel starts, so it is started here as START will.
  if (copy.stopped()) copy.start(slot, entry_pc);
  uint64_t executed = 0;
  for (; executed < max_bundles && !copy.stopped() && !copy.next_needs_dma_result(); ++executed) copy.step();
  if (executed == 0) return "no bundle ran in the dry run";
  if (copy.program_errors().empty()) return "";
  const pds::ProgramError& error = copy.program_errors().front();
  return "rule " + std::to_string(error.rule) + " at pc " + hex(error.pc) + ": " + error.text;
}

bool Harness::top_irq() const { return top_->irq_o != 0; }

// CONTEXT IMAGES
// A read-back is often cut short by the next save of its slot, so each save
// starts at another row and the rows take turns. Row 31 goes first, because
// its control bits place the JACC banks, and each row is read from its top
// word down, so that the bits placing a stream's pointer or the running CSR
// walk come before the fields they place.
void Harness::start_read_back(ImageCheck& check) {
  check.started = true;
  if (check.overtaken_at) return;
  constexpr unsigned kRows = pds::Model::kContextRows;
  constexpr unsigned kWords = pds::Model::kContextRowBytes / 4;
  std::vector<unsigned> rows{31};
  unsigned first = static_cast<unsigned>(images_started_++ * 7 % (kRows - 1));
  for (unsigned k = 0; k < kRows - 1; ++k) {
    unsigned row = (first + k) % (kRows - 1);
    rows.push_back(row < 31 ? row : row + 1);
  }
  uint32_t area = pds::kContextBase + pds::kContextBytes * check.slot;
  auto read = [&](unsigned row, unsigned word) {
    uint32_t offset = row * pds::Model::kContextRowBytes + 4 * word;
    check.offsets.push_back(offset);
    check.reads.push_back(host.read_background(kVmBase + area + offset));
  };
  // The model places some fields by the design's own bits (the JACC open
  // bank, copy order and readout-full bit, the walk's mode, active bit and
  // rows added into a bank, the streams' set-up flags), so those words go
  // first and no compared field ever rests on a word that was not read.
  const std::pair<unsigned, unsigned> keys[] = {{31, 16}, {31, 17}, {37, 0},  {37, 12},
                                                {37, 5},  {35, 10}, {35, 26}, {36, 10}, {36, 26}};
  for (const auto& [row, word] : keys) read(row, word);
  for (unsigned row : rows) {
    for (unsigned word = kWords; word-- > 0;) {
      if (std::find(std::begin(keys), std::end(keys), std::make_pair(row, word)) == std::end(keys)) read(row, word);
    }
  }
}

// A check ends when its reads are all answered or the slot is saved again.
// The model saves a slot's state when it reaches the stop, which can be
// after the design's switch, and it must be compared before the model
// saves the slot again.
void Harness::poll_image_checks() {
  for (auto it = image_checks_.begin(); it != image_checks_.end() && !failed();) {
    ImageCheck& check = *it;
    bool ready = check.overtaken_at || (check.started && check.reads.back()->complete);
    uint64_t model_saves = model_->saves(check.slot);
    if (!ready || model_saves < check.save) {
      ++it;
      continue;
    }
    if (model_saves > check.save) {
      fail("context image of slot " + std::to_string(check.slot) + " not compared before the model saved the slot again");
      return;
    }
    compare_image(check);
    it = image_checks_.erase(it);
  }
}

bool Harness::compare_image(const ImageCheck& check) {
  std::string which = "context image of slot " + std::to_string(check.slot) + " (save " + std::to_string(check.save) + ")";
  const size_t size = pds::Model::kContextRows * pds::Model::kContextRowBytes;
  std::vector<uint8_t> seen(size, 0), read(size, 0);
  size_t words = 0;
  for (size_t k = 0; k < check.reads.size(); ++k) {
    const HostAccess& access = *check.reads[k];
    if (!access.complete || (check.overtaken_at && access.completed_at >= check.overtaken_at)) continue;
    if (access.resp != kRespOkay) return fail(which + ": host read of " + hex(access.address) + " answered resp " + std::to_string(access.resp));
    ++words;
    image_rows_read_[check.offsets[k] / pds::Model::kContextRowBytes] = true;
    for (unsigned b = 0; b < 4; ++b) {
      seen[check.offsets[k] + b] = static_cast<uint8_t>(access.data >> (8 * b));
      read[check.offsets[k] + b] = 1;
    }
  }
  if (words == 0) {
    ++images_unread;
    return true;
  }
  pds::Model::ContextImage image;
  if (!model_->context_image(check.slot, seen, image, &read)) return fail(which + ": the model holds no saved state");
  // deliberate test bug: the expected PC of the image is one off
  if (options_.plant == "image-pc") image.bytes[40 * pds::Model::kContextRowBytes + 32] ^= 1;
  ++images_compared;
  image_words_read += words;
  if (words == check.reads.size() && !check.reads.empty()) {
    ++images_whole;
    image_read_cycles += check.reads.back()->completed_at - check.reads.front()->issued_at;
  }

  auto bits_of = [&](const std::vector<uint8_t>& bytes, const pds::Model::ImageField& field) {
    std::string text;
    unsigned __int128 value = 0;
    for (unsigned b = 0; b < field.width && b < 128; ++b) {
      size_t position = static_cast<size_t>(field.row) * 1024 + field.low + b;
      if (bytes[position / 8] >> (position % 8) & 1) value |= static_cast<unsigned __int128>(1) << b;
    }
    if (field.width > 64) text = hex(static_cast<uint64_t>(value >> 64)) + "_";
    return text + hex(static_cast<uint64_t>(value));
  };
  auto field_text = [](const pds::Model::ImageField& field) {
    unsigned row = field.row + field.low / 1024, low = field.low % 1024;
    return field.name + ", row " + std::to_string(row) + " bits " + std::to_string(low + field.width - 1) + ":" +
           std::to_string(low);
  };
  // every differing field in a verbose run, for the report
  if (options_.verbose) {
    pds::Model::ImageField control{31, 512, 50, "JACC control"};
    note(which + ": JACC control bits 561:512 expected " + bits_of(image.bytes, control) + ", seen " + bits_of(seen, control));
    for (const pds::Model::ImageField& field : image.fields) {
      bool differs = false;
      for (unsigned b = 0; b < field.width && !differs; ++b) {
        size_t position = static_cast<size_t>(field.row) * 1024 + field.low + b;
        differs = read[position / 8] && ((seen[position / 8] ^ image.bytes[position / 8]) >> (position % 8) & 1);
      }
      if (differs) note(which + ": " + field_text(field) + ": expected " + bits_of(image.bytes, field) + ", seen " + bits_of(seen, field));
    }
  }
  for (size_t byte = 0; byte < size; ++byte) {
    if (!read[byte]) continue;
    image_bits_compared += static_cast<uint64_t>(__builtin_popcount(image.mask[byte]));
    uint8_t differ = static_cast<uint8_t>((seen[byte] ^ image.bytes[byte]) & image.mask[byte]);
    if (!differ) continue;
    size_t position = 8 * byte + static_cast<size_t>(__builtin_ctz(differ));
    for (const pds::Model::ImageField& field : image.fields) {
      size_t first = static_cast<size_t>(field.row) * 1024 + field.low;
      if (position < first || position >= first + field.width) continue;
      return fail(which + ": " + field_text(field) + ": expected " + bits_of(image.bytes, field) + ", seen " +
                  bits_of(seen, field));
    }
    return fail(which + ": row " + std::to_string(position / 1024) + " bit " + std::to_string(position % 1024) +
                " differs outside every field (packing bug)");
  }
  for (const pds::Model::ImageChoice& choice : image.choices) {
    size_t first = static_cast<size_t>(choice.field.row) * 1024 + choice.field.low;
    if (!read[first / 8]) continue;
    std::string value = bits_of(seen, choice.field);
    bool allowed = false;
    for (uint64_t candidate : choice.values) allowed = allowed || value == hex(candidate);
    if (allowed) continue;
    std::string expected;
    for (uint64_t candidate : choice.values) expected += (expected.empty() ? "" : " or ") + hex(candidate);
    return fail(which + ": " + field_text(choice.field) + ": expected " + expected + ", seen " + value);
  }
  return true;
}

// A save whose incoming kernel has not issued yet (it halted first or was
// aborted) is read once CTX_STATUS shows no switch in progress.
bool Harness::drain_image_checks(uint64_t limit, size_t words) {
  bool waiting = false;
  for (const ImageCheck& check : image_checks_) waiting = waiting || !check.started;
  if (waiting) {
    uint32_t context = kCtxBusy;
    for (unsigned k = 0; k < 200 && (context & kCtxBusy); ++k) {
      if (!read32(kRegCtxStatus, context)) return false;
    }
    if (context & kCtxBusy) return fail("CTX_STATUS " + hex(context) + ": switch still in progress, its image cannot be read");
    for (ImageCheck& check : image_checks_)
      if (!check.started) start_read_back(check);
  }
  // Past the word budget the reads left are given up, as if the slot had
  // been saved again, and the words read so far are compared.
  auto answered = [&] {
    size_t count = image_words_read;
    for (const ImageCheck& check : image_checks_)
      for (const auto& read : check.reads) count += read->complete && !check.overtaken_at;
    return count;
  };
  size_t before = answered();
  draining_images_ = true;
  bool drained = run_until([&] { return image_checks_.empty() || answered() - before >= words; }, limit,
                           "context image read-backs and the model's saves");
  draining_images_ = false;
  if (!drained || image_checks_.empty()) return drained;
  for (ImageCheck& check : image_checks_) {
    if (check.overtaken_at) continue;
    check.overtaken_at = cycle_ + 1;
    for (auto& read : check.reads)
      if (!read->complete) read->aborted = true;
  }
  poll_image_checks();
  return run_until([&] { return image_checks_.empty(); }, limit, "the model's saves");
}

bool Harness::finish_image_checks() {
  if (!drain_image_checks()) return false;
  uint64_t missing = image_saves - images_compared - images_unread - images_dropped - image_saves_unmodelled;
  if (missing) return fail(std::to_string(missing) + " saved context images never compared");
  return !failed();
}

std::string Harness::image_report() const {
  std::string unread;
  for (unsigned row = 0; row < pds::Model::kContextRows; ++row)
    if (!image_rows_read_[row]) unread += (unread.empty() ? "" : " ") + std::to_string(row);
  return "context images: " + std::to_string(image_saves) + " saved, " + std::to_string(images_compared) + " compared, " +
         std::to_string(images_whole) + " of them whole (" + std::to_string(image_read_cycles) + " cycles of reads), " +
         std::to_string(images_unread) + " saved again before a word was read, " +
         std::to_string(image_words_read) + " words read, " + std::to_string(image_bits_compared) + " bits compared, " +
         std::to_string(images_dropped) + " dropped by a reset" +
         (images_compared ? ", rows never read " + (unread.empty() ? std::string("none") : unread) : "") +
         (image_saves_unmodelled ? ", " + std::to_string(image_saves_unmodelled) + " not compared with the lock-step engine off" : "");
}

// RESULTS
bool Harness::fail(const std::string& text) {
  if (failure_.empty()) failure_ = "cycle " + std::to_string(cycle_) + ": " + text;
  return false;
}

std::string Harness::describe() {
  if (in_reset_) return "in reset";
  const std::pair<const char*, uint32_t> registers[] = {
      {"STATUS", kRegStatus}, {"IRQ_STATUS", kRegIrqStatus}, {"ERR_STATUS", kRegErrStatus}, {"FAULT_PC", kRegFaultPc}};
  std::string text;
  for (const auto& [name, address] : registers) {
    auto access = host.read(address);
    for (unsigned k = 0; k < 2000 && !access->complete; ++k) step();
    text += std::string(text.empty() ? "" : ", ") + name + " " + (access->complete ? hex(access->data) : "no answer");
  }
  return text + ", " + std::to_string(issues) + " issues seen";
}

void Harness::note(const std::string& text) const {
  if (options_.verbose) std::printf("  %s\n", text.c_str());
}

// MONITOR EVENTS
void Harness::lockstep_result(bool ok) {
  if (!ok && lockstep_->failed()) fail("lock-step: " + lockstep_->mismatch());
}

void Harness::on_issue(unsigned tag, unsigned pc, unsigned nwords) {
  ++issues;
  if (quiet_) {
    quiet_ = false;
    for (ImageCheck& check : image_checks_)
      if (!check.started) start_read_back(check);
    if (lockstep_enabled) lockstep_->close_window();
    first_issue_after_switch_ = cycle_;
    first_pc_after_switch_ = pc;
  }
  issue_history_.push_back({cycle_, pc});
  if (issue_history_.size() > 256) issue_history_.pop_front();
  last_issue_cycle = cycle_;
  last_issue_pc = pc;
  if (trace_issues) issue_trace.push_back({cycle_, pc});
  if (issue_observer) issue_observer(pc);
  if (!lockstep_enabled) return;
  lockstep_result(lockstep_->issue(uint8_t(tag), pc, nwords));
}

void Harness::on_sreg(unsigned port, unsigned tag, unsigned index, uint32_t data) {
  // deliberate test bug: a dma.go result of 4 in r30 or r31 is reported as 0
  if (options_.plant == "dma-code" && port == 0 && index >= 30 && data == 4) data = 0;
  if (sreg_observer) sreg_observer(port, index, data);
  if (quiet_) ++quiet_writes;
  if (lockstep_enabled) lockstep_result(lockstep_->sreg_write(static_cast<pds::ScalarPort>(port & 3), uint8_t(tag), index, data));
}

void Harness::on_vreg(unsigned port, unsigned tag, unsigned index, const pds::VReg& data, uint32_t lanes) {
  if (vreg_observer) vreg_observer(port, index);
  if (quiet_) {
    ++quiet_writes;
    note("cycle " + std::to_string(cycle_) + ": v" + std::to_string(index) + " write on port " + std::to_string(port) +
         " with tag " + std::to_string(tag) + " between a stop and the next issue");
  } else if (options_.plant == "late-write") {
    // deliberate test bug: each vector write goes in one write later, so the
    // last one before a stop lands in the switch window
    std::swap(planted_port_, port);
    std::swap(planted_tag_, tag);
    std::swap(planted_index_, index);
    pds::VReg held = planted_data_;
    planted_data_ = data;
    std::swap(planted_lanes_, lanes);
    bool was_held = planted_late_;
    planted_late_ = true;
    if (!was_held) return;
    if (lockstep_enabled) lockstep_result(lockstep_->vreg_write(static_cast<pds::VectorPort>(port), uint8_t(tag), index, held, lanes));
    return;
  }
  if (lockstep_enabled) lockstep_result(lockstep_->vreg_write(static_cast<pds::VectorPort>(port), uint8_t(tag), index, data, lanes));
}

void Harness::on_preg(unsigned tag, unsigned index, uint32_t data, uint32_t lanes) {
  if (quiet_) ++quiet_writes;
  if (lockstep_enabled) lockstep_result(lockstep_->preg_write(uint8_t(tag), index, data, lanes));
}

void Harness::on_acc(unsigned tag, unsigned index, const pds::AccReg& data, uint32_t lanes) {
  if (quiet_) ++quiet_writes;
  if (lockstep_enabled) lockstep_result(lockstep_->acc_write(uint8_t(tag), index, data, lanes));
}

void Harness::on_fpstat(unsigned tag, uint32_t value) {
  if (quiet_) {
    ++quiet_writes;
    note("cycle " + std::to_string(cycle_) + ": FP status " + hex(value) + " with tag " + std::to_string(tag) +
         " between a stop and the next issue");
  }
  if (lockstep_enabled) lockstep_result(lockstep_->fpstat(uint8_t(tag), value));
}

void Harness::on_store(unsigned tag, uint32_t address, const pds::VReg& data, uint64_t bytes) {
  if (store_observer) store_observer(address, data, bytes);
  if (quiet_) ++quiet_writes;
  if (lockstep_enabled) lockstep_result(lockstep_->store(uint8_t(tag), address, data, bytes));
}

void Harness::on_fault(unsigned cause, unsigned pc) {
  if (options_.plant == "fault-cause") cause = cause % 9 + 1;   // deliberate test bug
  ++fault_events;
  last_fault_cause = cause;
  last_fault_pc = pc;
  if (lockstep_enabled) lockstep_result(lockstep_->fault(cause, pc));
}

void Harness::on_done() {
  ++done_events;
  kernel_running_ = false;
  if (lockstep_enabled) lockstep_result(lockstep_->done());
}

// Every bundle of the stopped kernel has been reported and none of the
// next one, so the switch is placed at the current issue count. Writes up
// to the next issue go to the lock-step engine's switch window.
void Harness::on_switch() {
  ++switch_events;
  ++image_saves;
  if (!lockstep_enabled) ++image_saves_unmodelled;
  if (lockstep_enabled) {
    unsigned slot = active_slot_;
    for (ImageCheck& check : image_checks_) {
      if (check.slot != slot || check.overtaken_at) continue;
      check.overtaken_at = cycle_;
      for (auto& read : check.reads)
        if (!read->complete) read->aborted = true;
    }
    poll_image_checks();
    ImageCheck check;
    check.slot = slot;
    check.save = ++slot_saves_[slot];
    image_checks_.push_back(std::move(check));
  }
  last_switch_cycle = cycle_;
  last_switch_issues = issues;
  quiet_ = true;
  images_[active_slot_] = true;
  active_slot_ ^= 1;
  images_[active_slot_] = false;
  if (!lockstep_enabled) return;
  lockstep_result(lockstep_->preempt(lockstep_->issues()));
  lockstep_->open_window();
  if (planted_late_) {
    planted_late_ = false;
    lockstep_result(lockstep_->vreg_write(static_cast<pds::VectorPort>(planted_port_), uint8_t(planted_tag_), planted_index_,
                                          planted_data_, planted_lanes_));
  }
}

// Only the first clock edge of a reset after power-up counts: there the
// trace still shows the state from before the reset, and later in the
// reset it holds no defined value.
void Harness::on_reset_store(uint32_t address, uint64_t bytes) {
  if (!bytes || !powered_up_ || clocked_in_reset_) return;
  if (!reset_stores++) first_reset_store = address;
  note("cycle " + std::to_string(cycle_) + ": store to " + hex(address) + " while rst_ni is low");
}

}  // namespace tb

// DPI-C
void pds_mon_issue(unsigned int tag, unsigned int pc, unsigned int nwords) {
  if (tb::current) tb::current->on_issue(tag, pc, nwords);
}

void pds_mon_sreg(unsigned int port, unsigned int tag, unsigned int index, unsigned int data) {
  if (tb::current) tb::current->on_sreg(port, tag, index, data);
}

void pds_mon_vreg(unsigned int port, unsigned int tag, unsigned int index, const svBitVecVal* data,
                  unsigned int lane_en) {
  if (tb::current) tb::current->on_vreg(port, tag, index, tb::to_vreg(data), lane_en);
}

void pds_mon_preg(unsigned int tag, unsigned int index, unsigned int data, unsigned int lane_en) {
  if (tb::current) tb::current->on_preg(tag, index, data, lane_en);
}

// Lane i of the accumulator is bits 40i+39 to 40i, sign-extended here.
void pds_mon_acc(unsigned int tag, unsigned int index, const svBitVecVal* data, unsigned int lane_en) {
  if (!tb::current) return;
  pds::AccReg value{};
  for (unsigned lane = 0; lane < pds::kLanes; ++lane) {
    uint64_t bits = 0;
    for (unsigned b = 0; b < 40; ++b) {
      unsigned position = 40 * lane + b;
      bits |= uint64_t(data[position / 32] >> (position % 32) & 1) << b;
    }
    value[lane] = static_cast<int64_t>(bits << 24) >> 24;
  }
  tb::current->on_acc(tag, index, value, lane_en);
}

void pds_mon_fpstat(unsigned int tag, unsigned int value) {
  if (tb::current) tb::current->on_fpstat(tag, value);
}

void pds_mon_store(unsigned int tag, unsigned int address, const svBitVecVal* data, unsigned long long byte_en) {
  if (tb::current) tb::current->on_store(tag, address, tb::to_vreg(data), byte_en);
}

void pds_mon_fault(unsigned int cause, unsigned int pc) {
  if (tb::current) tb::current->on_fault(cause, pc);
}

void pds_mon_done() {
  if (tb::current) tb::current->on_done();
}

void pds_mon_reset_store(unsigned int address, unsigned long long byte_en) {
  if (tb::current) tb::current->on_reset_store(address, byte_en);
}

// Called by the monitor in every cycle in which either scheduler limit is reached.
extern "C" void pds_mon_sched_full(unsigned int window_full, unsigned int queue_full) {
  if (!tb::current) return;
  tb::current->sched_window_full_cycles += window_full;
  tb::current->sched_queue_full_cycles += queue_full;
}

// Called by the monitor once the core has stopped issue for a preemption.
extern "C" void pds_mon_switch() {
  if (tb::current) tb::current->on_switch();
}
