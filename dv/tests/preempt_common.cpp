#include "preempt_common.h"

#include <cstdio>
#include <map>
#include <memory>

namespace tb {

namespace {

constexpr uint32_t kStagingCopy = 0xA0000000;

}  // namespace

std::string hex_text(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

uint32_t finite_half_pair(Harness& harness) {
  auto half = [&] { return static_cast<uint32_t>((harness.rng() & 0x8000) | (12 + harness.rng() % 6) << 10 | (harness.rng() & 0x3FF)); };
  return half() | half() << 16;
}

bool load_slot(Harness& h, const SlotProgram& program) {
  return h.load_program(program.slot, program.entry, program.words) && h.set_entry(program.slot, program.entry);
}

bool load_generated_data(Harness& h, const pds::gen::Image& image) {
  for (const auto& [address, value] : image.axi) {
    h.axi_image.write(address, value);
    h.reference_image.write(address, value);
  }
  std::map<uint32_t, uint8_t> bytes(image.vmem.begin(), image.vmem.end());
  for (uint32_t address = pds::gen::kDmaVmBase; address < pds::gen::kDmaVmBase + 0x5000; ++address)
    if (!bytes.count(address)) bytes[address] = static_cast<uint8_t>(h.rng());

  // whole 4 KiB rows, so a host DMA of each run of rows carries them
  std::set<uint32_t> rows;
  for (const auto& entry : bytes) rows.insert(entry.first & ~0xFFFu);
  for (uint32_t row : rows) {
    for (uint32_t address = row; address < row + 0x1000; ++address) {
      auto it = bytes.find(address);
      uint8_t value = it != bytes.end() ? it->second : static_cast<uint8_t>(h.rng());
      h.axi_image.write(kStagingCopy + address, value);
      h.reference_image.write(kStagingCopy + address, value);
      h.model().vm(address) = value;
    }
    if (!host_dma(h, 0, {kStagingCopy + row, row, 0x1000, 1, 0, 0, 0})) return false;
  }
  return true;
}

bool run_until_or_done(Harness& h, const std::function<bool()>& condition, uint64_t limit, const std::string& what) {
  uint64_t dones = h.done_events;
  return h.run_until([&] { return h.done_events != dones || h.fault_events != 0 || condition(); }, limit, what);
}

bool uninterrupted_run(Harness& h, pds::Model& copy, unsigned slot, uint64_t limit) {
  auto written = std::make_shared<std::map<uint32_t, uint8_t>>();
  copy.set_axi({[&h, written](uint32_t address) {
                  auto it = written->find(address);
                  return it != written->end() ? it->second : h.reference_image.read(address);
                },
                [written](uint32_t address, uint8_t value) { (*written)[address] = value; },
                [&h](uint32_t address) { return h.axi.error_at(address); }, [](uint32_t) {}});
  if (!copy.start_kernel(slot, true)) return h.fail("uninterrupted model run: a kernel is still running");
  uint64_t bundles = 0;
  for (; bundles < limit && !copy.stopped(); ++bundles) {
    // Timing-dependent dma.go results are taken as accepted here.
    if (copy.next_needs_dma_result()) {
      for (uint64_t b = copy.bundles() > 8 ? copy.bundles() - 8 : 0; b < copy.bundles(); ++b) copy.resolve_dma(b, 0);
    }
    copy.step();
  }
  if (!copy.stopped()) return h.fail("uninterrupted model run of slot " + std::to_string(slot) + " did not reach done");
  if (copy.fault() != pds::Fault::none) return h.fail("uninterrupted model run faulted (test bug)");
  if (!copy.program_errors().empty()) {
    return h.fail("program error in the uninterrupted model run (test bug): " + copy.program_errors().front().text);
  }
  copy.complete_dma();
  return true;
}

bool compare_with(Harness& h, pds::Model& reference, uint32_t address, uint32_t bytes, const std::string& what) {
  for (uint32_t offset = 0; offset < bytes; offset += 4) {
    uint32_t at = (address + offset) % pds::kVmBytes;
    uint32_t seen = 0;
    if (!h.read32(kVmBase + at, seen)) return false;
    uint32_t expected = 0;
    for (unsigned b = 0; b < 4; ++b) expected |= uint32_t(reference.vm(at + b)) << (8 * b);
    if (seen != expected) {
      return h.fail(what + ": vector memory word " + hex_text(at) + " " + hex_text(seen) + ", uninterrupted model " +
                    hex_text(expected));
    }
  }
  return true;
}

void fp_epilogue(pds::assembler::Program& p) {
  using namespace pds::assembler;
  p.s0(rdcfg(r29, 0, 1)).end();
  p.s0(cfgi(0, 1, 0)).end();
}

// The generator's last bundle is done alone, so it is replaced by the
// epilogue and a new done.
void append_fp_epilogue(std::vector<uint32_t>& words, std::vector<uint32_t>& bundle_pcs) {
  using namespace pds::assembler;
  words.pop_back();
  bundle_pcs.pop_back();
  uint32_t at = static_cast<uint32_t>(words.size());
  Syl read = rdcfg(r29, 0, 1);
  Syl clear = cfgi(0, 1, 0);
  bundle_pcs.push_back(at);
  words.push_back(read.word(true));
  bundle_pcs.push_back(at + 1);
  words.push_back(clear.word(true));
  words.push_back(clear.ext);
  bundle_pcs.push_back(at + 3);
  words.push_back(done().word(true));
}

std::vector<uint32_t> background_kernel(uint32_t region, unsigned outer, unsigned inner) {
  using namespace pds::assembler;
  Program p;
  Label outer_last, inner_last;
  p.s0(cfgi(0, 0, 3)).end();
  p.s0(lui(r1, region)).end();
  for (unsigned v = 1; v <= 5; ++v) p.ls(vld_ext(V{static_cast<uint8_t>(v)}, r1, static_cast<int32_t>(64 * ((v - 1) % 4)))).end();
  p.bundle().s0(addi(r2, r0, 0)).s1(addi(r3, r0, 0)).end();
  p.s0(addi(r4, r0, 0)).end();
  pad(p, 4);

  // LOOP NEST
  p.s0(loopi(1, outer, outer_last)).end();
  p.s0(loopi(0, inner, inner_last)).end();
  p.bundle().s0(addi(r2, r2, 3)).fma(fma_h(v3, v1, v2)).end();
  p.alu(vadd(v4, v4, v1)).end();
  p.s0(nop()).end();
  p.bundle().s0(add(r3, r3, r2)).ls(vst_ext(v4, r1, 256)).end();
  p.s0(nop()).end();
  p.bind(inner_last);
  p.alu(vfmax(v5, v5, v2)).end();
  p.bind(outer_last);
  p.s0(addi(r4, r4, 1)).end();

  // RESULTS
  pad(p, 8);
  p.ls(vst_ext(v3, r1, 320)).end();
  p.ls(vst_ext(v5, r1, 384)).end();
  p.ls(sw(r2, r1, 448)).end();
  p.ls(sw(r3, r1, 452)).end();
  p.ls(sw(r4, r1, 456)).end();
  fp_epilogue(p);
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool visit_other(Harness& h, uint64_t cycles) {
  unsigned slot = h.active_slot();
  uint64_t until = h.cycle() + cycles;
  if (!run_until_or_done(h, [&] { return h.cycle() >= until; }, cycles + 10, "the other kernel's turn")) return false;
  if (!h.kernel_running() || h.active_slot() != slot) return h.fail("the other kernel ended during its turn");
  return h.preempt();
}

void report_switches(Harness& h, const char* test) {
  uint64_t longest = 0, total = 0;
  unsigned resumes = 0, late = 0;
  for (const SwitchRecord& s : h.switch_log) {
    longest = std::max(longest, s.cycles());
    total += s.cycles();
    resumes += s.resumed ? 1 : 0;
    late += s.late_bundles;
  }
  unsigned most_late = 0;
  for (const SwitchRecord& s : h.switch_log) most_late = std::max(most_late, s.late_bundles);
  std::printf("%s: %zu switches (%u resumes), longest %llu cycles, mean %.1f, up to %u bundles after the PREEMPT "
              "response (%u in all), %llu write events between a stop and the next issue\n",
              test, h.switch_log.size(), resumes, static_cast<unsigned long long>(longest),
              h.switch_log.empty() ? 0.0 : static_cast<double>(total) / static_cast<double>(h.switch_log.size()),
              most_late, late, static_cast<unsigned long long>(h.quiet_writes));
}

}  // namespace tb
