#include <algorithm>
#include <cstdio>
#include <map>
#include <numeric>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kTable = 0x10000;       // 32 KiB gathered from, every bank
constexpr uint32_t kIndices = 0x20000;     // 16 index vectors
constexpr uint32_t kTarget = 0x24000;      // 32 KiB scattered into
constexpr uint32_t kOut = 0x30000;
constexpr unsigned kOps = 512;             // scheduler ops of each stream
constexpr unsigned kBody = 8;              // ops of one loop pass

// INDEX VECTORS
// Vectors 0 to 7 are random halfword indices over the whole table. Vectors
// 8 to 15 give every lane its own bank column (a random 32 of the 64) on a
// random row, so a gather meets no conflict within itself.
bool write_indices(Harness& h) {
  std::vector<uint32_t> words(16 * 16);
  for (unsigned v = 0; v < 16; ++v) {
    std::vector<uint32_t> columns(64);
    std::iota(columns.begin(), columns.end(), 0);
    std::shuffle(columns.begin(), columns.end(), h.rng);
    uint32_t lane[32];
    for (unsigned i = 0; i < 32; ++i) {
      lane[i] = v < 8 ? static_cast<uint32_t>(h.rng() % 16384)
                      : static_cast<uint32_t>(64 * (h.rng() % 256) + columns[i]);
    }
    for (unsigned k = 0; k < 16; ++k) words[16 * v + k] = lane[2 * k] | lane[2 * k + 1] << 16;
  }
  return h.write_vm(kIndices, words);
}

// One stream: kOps ops in a loop of kBody bundles, then vsync and a marker
// bundle. The stream's time runs from the issue of its first op to the
// issue of the marker, which vsync holds until the scheduler is empty.
struct Stream {
  const char* name;
  uint32_t first = 0;
  uint32_t marker = 0;
  Label last;                      // patched by finish(), so it lives here
};

void emit_stream(Program& p, Stream& stream, unsigned kind) {
  p.s0(loopi(0, kOps / kBody, stream.last)).end();
  for (unsigned k = 0; k < kBody; ++k) {
    V destination{static_cast<uint8_t>(16 + k)};
    uint32_t at = 0;
    if (k == kBody - 1) p.bind(stream.last);
    if (kind == 0) {
      at = p.ls(vgather(destination, r1, V{static_cast<uint8_t>(k)})).end();
    } else if (kind == 1) {
      at = p.ls(vgather(destination, r1, V{static_cast<uint8_t>(8 + k)})).end();
    } else if (k % 2 == 0) {
      at = p.ls(vgather(destination, r1, V{static_cast<uint8_t>(k)})).end();
    } else {
      at = p.ls(vscatter(V{static_cast<uint8_t>(24 + k / 2)}, r2, V{static_cast<uint8_t>(k)})).end();
    }
    if (k == 0) stream.first = at;
  }
  p.ls(vsync()).end();
  stream.marker = p.s0(addi(r4, r4, 1)).end();
}

std::vector<uint32_t> build(Stream* streams) {
  Program p;
  p.bundle().s0(lui(r1, kTable)).s1(lui(r2, kIndices)).end();
  for (unsigned v = 0; v < 16; ++v) p.ls(vld_ext(V{static_cast<uint8_t>(v)}, r2, static_cast<int32_t>(64 * v))).end();
  p.bundle().s0(lui(r2, kTarget)).s1(lui(r3, kOut)).end();
  p.s0(addi(r4, r0, 0)).end();
  for (unsigned v = 24; v < 28; ++v) p.ls(vld_ext(V{static_cast<uint8_t>(v)}, r1, static_cast<int32_t>(64 * v))).end();
  pad(p, 3);

  for (unsigned kind = 0; kind < 3; ++kind) emit_stream(p, streams[kind], kind);

  for (unsigned k = 0; k < kBody; ++k) {
    p.ls(vst_ext(V{static_cast<uint8_t>(16 + k)}, r3, static_cast<int32_t>(64 * k))).end();
  }
  p.ls(sw(r4, r3, 0)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool perf_gather(Harness& h) {
  if (!dma_fill_vm(h, kTable, 0x8000) || !dma_fill_vm(h, kTarget, 0x8000) || !dma_fill_vm(h, kOut, 1024)) return false;
  if (!write_indices(h)) return false;

  Stream streams[3] = {{"random 32-lane gathers over 16 banks"}, {"conflict-free 32-lane gathers"},
                       {"gathers and scatters alternating"}};
  std::vector<uint32_t> program = build(streams);
  std::map<uint32_t, uint64_t> first_issue;
  std::map<uint32_t, unsigned> issue_count;
  h.issue_observer = [&](unsigned pc) {
    first_issue.emplace(pc, h.cycle());
    ++issue_count[pc];
  };

  if (!h.load_program(0, 0, program)) return false;
  // The dry run steps a copy of the model, which runs only once started.
  h.model().start(0, 0);
  if (!check_program(h, 20000)) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  bool ok = h.wait_irq(200000) && h.finish_kernel();
  h.issue_observer = nullptr;
  if (!ok) return false;
  if (!h.compare_vm(kTarget, 0x8000) || !h.compare_vm(kOut, 1024)) return false;

  // FIGURES
  for (const Stream& s : streams) {
    if (!first_issue.count(s.first) || !first_issue.count(s.marker)) return h.fail(std::string("no issue seen for ") + s.name);
    if (issue_count[s.first] != kOps / kBody) {
      return h.fail(std::string(s.name) + ": first op issued " + std::to_string(issue_count[s.first]) + " times");
    }
    uint64_t cycles = first_issue[s.marker] - first_issue[s.first];
    std::printf("perf_gather: %-38s %5.2f elements per cycle (%u ops, %llu cycles)\n", s.name,
                32.0 * kOps / static_cast<double>(cycles), kOps, static_cast<unsigned long long>(cycles));
  }
  return true;
}

RegisterTest register_perf_gather("perf_gather", perf_gather);

}  // namespace

}  // namespace tb
