#include <algorithm>
#include <cstdio>

#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kTable = 0x10000;      // 8 KiB gathered from
constexpr uint32_t kInit = 0x13000;       // index vectors, JACC rows and starting registers
constexpr uint32_t kOut = 0x14000;
constexpr uint32_t kOther = 0x20000;
constexpr uint32_t kDmaWindow = 0x30000;  // host DMA during the measured switch, 16 KiB
constexpr uint32_t kDmaSource = 0x90000000;
constexpr unsigned kPasses = 250;
constexpr unsigned kTypicalSamples = 6;
constexpr unsigned kHostReads = 24;

struct WorstKernel {
  std::vector<uint32_t> words;
  uint32_t trigger = 0;                   // last of the one-column gathers
  unsigned column = 0;
};

// Each pass feeds JACC a row a bundle, then issues four gathers whose 128
// lanes all fall in one bank column, with JACC rows, an FMA and a segmented
// sum beside them, and waits for the scheduler with vsync. Four gathers of
// one address in another column follow the first one. They finish their
// access at once and wait to retire behind it, so at the last one-column
// gather the window holds four ops and the queue eight. After the loop the
// JACC block is read out, so the accumulated rows are checked.
WorstKernel build_worst() {
  WorstKernel kernel;
  Program p;
  Label last;
  p.bundle().s0(lui(r1, kTable)).s1(lui(r3, kInit)).end();
  p.s0(lui(r2, kOut)).end();
  p.bundle().s0(lui(r9, 0x80008000u)).s1(addi(r5, r0, 0)).end();
  unsigned offset = 0;
  for (V v : {v20, v21, v22, v23, v1, v2, v3, v5, v9, v12, v11}) {
    p.ls(vld_ext(v, r3, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  p.alu(pfroms(p1, r9)).end();
  p.alu(vsegclr()).end();
  p.s0(cfgi(8, 0, 0)).end();
  pad(p, 5);

  p.s0(loopi(0, kPasses, last)).end();
  p.bundle().fma(fma_h(v9, v5, v1)).alu(jacc_row(v1)).end();
  p.alu(jacc_row(v2)).end();
  p.alu(jacc_row(v3)).end();
  p.bundle().ls(vgather(v6, r1, v20)).alu(jacc_row(v1)).end();
  for (V v : {v13, v14, v15, v16}) p.ls(vgather(v, r1, v11)).end();
  p.bundle().ls(vgather(v7, r1, v21)).alu(jacc_row(v2)).end();
  p.bundle().ls(vgather(v8, r1, v22)).alu(jacc_row(v3)).end();
  kernel.trigger = p.bundle().ls(vgather(v10, r1, v23)).alu(vsegsum(v12, v9, p1, 2)).end();
  p.ls(vsync()).end();
  p.bind(last);
  p.s0(addi(r5, r5, 1)).end();

  pad(p, 16);
  p.alu(jacc_swap()).end();
  for (unsigned part = 0; part < 4; ++part) p.alu(jacc_rd(V{static_cast<uint8_t>(24 + part)}, part)).end();
  pad(p, 6);
  offset = 0;
  for (V v : {v6, v7, v8, v10, v9, v12, v24, v25, v26, v27}) {
    p.ls(vst_ext(v, r2, static_cast<int32_t>(offset))).end();
    offset += 64;
  }
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  kernel.words = p.words();
  return kernel;
}

// Four index vectors in one bank column on random rows, then JACC rows and
// FMA operands of finite fp16 values, then an index vector whose lanes all
// name one element of the next column.
bool fill_inputs(Harness& h, unsigned column) {
  if (!dma_fill_vm(h, kTable, 0x2000)) return false;
  std::vector<uint32_t> words;
  for (unsigned k = 0; k < 4 * 16; ++k) {
    uint32_t low = 64 * static_cast<uint32_t>(h.rng() % 64) + column;
    uint32_t high = 64 * static_cast<uint32_t>(h.rng() % 64) + column;
    words.push_back(low | high << 16);
  }
  for (unsigned k = 0; k < 6 * 16; ++k) {
    auto half = [&] { return static_cast<uint32_t>((h.rng() & 0x8000) | (10 + h.rng() % 8) << 10 | (h.rng() & 0x3FF)); };
    words.push_back(half() | half() << 16);
  }
  uint32_t beside = (column + 1) % 64;
  for (unsigned k = 0; k < 16; ++k) words.push_back(beside | beside << 16);
  if (!h.write_vm(kInit, words)) return false;
  if (!dma_fill_vm(h, kOut, 0x400) || !dma_fill_vm(h, kOther, kBackgroundBytes)) return false;
  for (uint32_t k = 0; k < 0x4000; ++k) h.axi_image.write(kDmaSource + k, static_cast<uint8_t>(h.rng()));
  return true;
}

// Switch time at the top level. The worst case of the specification is
// built in the kernel being stopped: four one-column gathers in the
// scheduler's window and four finished gathers waiting to retire,
// JACC rows entering, a host DMA writing the same banks and host reads of
// the gathers' bank waiting as aged clients, and the other slot resuming
// from its image. The typical figure is a switch out of the background
// kernel, whose FMA and ALU work needs no gather or JACC drain.
bool perf_switch(Harness& h) {
  h.host.configure({0, 100});
  AxiMemoryConfig config;
  config.ar_ready_percent = config.aw_ready_percent = config.w_ready_percent = 100;
  config.r_valid_percent = config.b_valid_percent = 100;
  config.read_latency_min = config.read_latency_max = 2;
  h.axi.configure(config);

  WorstKernel worst = build_worst();
  worst.column = static_cast<unsigned>(h.rng() % 64);
  std::vector<uint32_t> other = background_kernel(kOther, 200, 30);
  if (!fill_inputs(h, worst.column)) return false;
  if (!load_slot(h, {0, 0, worst.words, {}, {}}) || !load_slot(h, {1, 0, other, {}, {}})) return false;
  if (!check_program(h, 20000, 0, 0) || !check_program(h, 20000, 1, 0)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_slot(0, false)) return false;

  // TYPICAL
  // Each visit switches out of the background kernel once.
  std::vector<uint64_t> typical;
  SwitchOptions quiet_options;
  quiet_options.check_time = false;
  quiet_options.poll_busy = false;
  for (unsigned k = 0; k < kTypicalSamples; ++k) {
    uint64_t mark = h.issues;
    if (!run_until_or_done(h, [&] { return h.issues > mark + 200; }, 20000, "the worst-case kernel")) return false;
    if (!h.preempt(nullptr, quiet_options)) return false;
    h.run(300);
    SwitchRecord record;
    if (!h.preempt(&record, quiet_options)) return false;
    typical.push_back(record.cycles());
  }

  // WORST CASE
  const uint32_t channel = kDmaChannelBase;
  const uint32_t fields[7] = {kDmaSource, kDmaWindow, 0x400, 16, 0x400, 0x400, 0};
  for (unsigned k = 0; k < 7; ++k)
    if (!h.write32(channel + 4 * k, fields[k])) return false;
  if (!h.write32(channel + 0x1C, 1)) return false;
  uint64_t mark = h.issues;
  if (!run_until_or_done(h, [&] { return h.issues > mark && h.last_issue_pc == worst.trigger; }, 20000, "the last gather")) {
    return false;
  }
  if (h.done_events) return h.fail("the worst-case kernel ended before the measurement");
  for (unsigned k = 0; k < kHostReads; ++k) h.host.read(kVmBase + kTable + 128 * k + 2 * worst.column);
  SwitchRecord measured;
  if (!h.preempt(&measured, quiet_options)) return false;
  uint32_t dma_status = 0;
  if (!h.read32(channel + 0x20, dma_status)) return false;

  // END OF BOTH KERNELS
  if (!visit_other(h, 300)) return false;
  uint64_t dones = h.done_events;
  if (!h.run_until([&] { return h.done_events > dones; }, 200000, "the worst-case kernel's done")) return false;
  if (!h.run_until([&] { return h.lockstep().settled(); }, 20000, "the last writes")) return false;
  if (!h.start_slot(1, false)) return false;
  if (!h.run_until([&] { return h.done_events == dones + 2; }, 400000, "the background kernel's done")) return false;
  if (!h.finish_kernels(2)) return false;
  if (!h.compare_vm(kOut, 0x400) || !h.compare_vm(kOther, kBackgroundBytes)) return false;

  // FIGURES
  std::sort(typical.begin(), typical.end());
  uint64_t median = typical[typical.size() / 2];
  std::printf("perf_switch: worst case %llu cycles from the PREEMPT write to the other kernel's first bundle "
              "(limit %u, stop after pc %s, %u bundles after the response, DMA channel %s during the switch)\n",
              static_cast<unsigned long long>(measured.cycles()), kSwitchLimit, hex_text(measured.last_pc).c_str(),
              measured.late_bundles, (dma_status & 0x7) ? "busy" : "idle");
  std::printf("perf_switch: typical %llu cycles (median of %zu switches out of the background kernel, %llu to %llu)\n",
              static_cast<unsigned long long>(median), typical.size(), static_cast<unsigned long long>(typical.front()),
              static_cast<unsigned long long>(typical.back()));
  uint64_t longest = 0;
  for (const SwitchRecord& s : h.switch_log) longest = std::max(longest, s.cycles());
  std::printf("perf_switch: longest of all %zu switches in the run %llu cycles\n", h.switch_log.size(),
              static_cast<unsigned long long>(longest));
  if (longest > kSwitchLimit) {
    return h.fail("a switch took " + std::to_string(longest) + " cycles, limit " + std::to_string(kSwitchLimit));
  }
  return true;
}

RegisterTest register_perf_switch("perf_switch", perf_switch);

}  // namespace

}  // namespace tb
