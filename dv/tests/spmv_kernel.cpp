#include <sys/stat.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "directed.h"
#include "schedule.h"
#include "spmv_program.h"
#include "vm_image.h"

namespace tb {

using namespace pds::assembler;

namespace {

const char* const kCheck = "dv/model/test/spmv_check.py";
const char* const kWorkDir = "build/top/spmv";

constexpr uint32_t kX = 0x4000;             // 4096 fp16 columns
constexpr uint32_t kY = 0x8000;
constexpr uint32_t kResults = 0x9F00;       // scalar results of the kernel's tail
constexpr uint32_t kColumns = 4096;

// MATRIX
struct Matrix {
  std::string name;
  uint32_t rows = 0;
  std::vector<uint32_t> pointer;       // as stored, after any corruption
  std::vector<uint16_t> column, value;
  std::vector<uint16_t> x;
  uint32_t rp_base = 0, col_base = 0, val_base = 0;
  uint32_t error_row = 0;              // rows walked before the error (rows when none)
  uint32_t chunks = 0;                 // chunks the kernel pops from each queue
  bool measured = false;               // the figure must reach the target
  bool dma = false;                    // DMA writes run beside the walk
};

uint16_t random_half(std::mt19937_64& rng) {
  return static_cast<uint16_t>((rng() & 0x8000) | (13 + rng() % 4) << 10 | (rng() & 0x3FF));
}

// Rows of low to high nonzeros on distinct random columns. About one row in
// twelve is empty, and so are the last two.
Matrix random_matrix(Harness& h, const std::string& name, uint32_t rows, uint32_t low, uint32_t high) {
  Matrix m;
  m.name = name;
  m.rows = rows;
  m.pointer.push_back(0);
  std::vector<uint32_t> all(kColumns);
  for (uint32_t c = 0; c < kColumns; ++c) all[c] = c;
  for (uint32_t r = 0; r < rows; ++r) {
    uint32_t count = (r + 2 >= rows || h.rng() % 12 == 0) ? 0 : low + static_cast<uint32_t>(h.rng() % (high - low + 1));
    std::shuffle(all.begin(), all.end(), h.rng);
    std::vector<uint32_t> picked(all.begin(), all.begin() + count);
    std::sort(picked.begin(), picked.end());
    for (uint32_t c : picked) {
      m.column.push_back(static_cast<uint16_t>(c));
      m.value.push_back(random_half(h.rng));
    }
    m.pointer.push_back(static_cast<uint32_t>(m.column.size()));
  }
  m.x.resize(kColumns);
  for (uint16_t& v : m.x) v = random_half(h.rng);
  m.error_row = rows;
  m.chunks = static_cast<uint32_t>((m.column.size() + 31) / 32);
  return m;
}

Image matrix_image(const Matrix& m) {
  Image image;
  for (size_t r = 0; r < m.pointer.size(); ++r) image.put32(m.rp_base + 4 * static_cast<uint32_t>(r), m.pointer[r]);
  image.touch(m.rp_base, m.rp_base + 4 * static_cast<uint32_t>(m.pointer.size()));
  for (size_t k = 0; k < m.column.size(); ++k) {
    image.put16(m.col_base + 2 * static_cast<uint32_t>(k), m.column[k]);
    image.put16(m.val_base + 2 * static_cast<uint32_t>(k), m.value[k]);
  }
  uint32_t bytes = 2 * static_cast<uint32_t>(m.column.size());
  image.touch(m.col_base, m.col_base + bytes);
  image.touch(m.val_base, m.val_base + bytes);
  for (uint32_t c = 0; c < kColumns; ++c) image.put16(kX + 2 * c, m.x[c]);
  image.touch(kX, kX + 2 * kColumns);
  // y starts as garbage, so the kernel's clear is seen
  for (uint32_t r = 0; r < m.rows; ++r) image.put16(kY + 2 * r, 0xBEEF);
  image.touch(kY, kY + 2 * m.rows);
  return image;
}

constexpr double kTarget = 6.0;            // nonzeros per cycle

std::vector<uint32_t> build_kernel(const Matrix& m, Schedule& schedule, SpmvMarks& marks) {
  SpmvKernel kernel;
  kernel.x = kX;
  kernel.y = kY;
  kernel.results = kResults;
  kernel.rp_base = m.rp_base;
  kernel.col_base = m.col_base;
  kernel.val_base = m.val_base;
  kernel.rows = m.rows;
  kernel.chunks = m.chunks;
  std::vector<uint32_t> words = build_spmv_kernel(kernel, schedule, &marks);
  std::printf("spmv_kernel: %s schedule of %zu bundles for %u chunks, loop of %u passes\n", m.name.c_str(),
              schedule.size(), m.chunks, marks.passes);
  return words;
}

// SCIPY CHECK
// A copy of the model runs the kernel to done before the core starts, and
// its y goes to the SciPy check. The core's y is then compared with the
// model's in vector memory.
bool scipy_check(Harness& h, const Matrix& m, pds::Model& model) {
  mkdir("build", 0755);
  mkdir("build/top", 0755);
  mkdir(kWorkDir, 0755);
  std::string path = std::string(kWorkDir) + "/" + m.name + ".txt";
  uint32_t rows = m.error_row;
  uint32_t nonzeros = m.pointer[rows];
  {
    std::ofstream out(path);
    out << rows << " " << kColumns << "\n";
    for (uint32_t r = 0; r <= rows; ++r) out << m.pointer[r] << " ";
    out << "\n";
    for (uint32_t k = 0; k < nonzeros; ++k) out << m.column[k] << " ";
    out << "\n";
    for (uint32_t k = 0; k < nonzeros; ++k) out << m.value[k] << " ";
    out << "\n";
    for (uint16_t v : m.x) out << v << " ";
    out << "\n";
    for (uint32_t r = 0; r < rows; ++r) out << model_half(model, kY + 2 * r) << " ";
    out << "\n";
    if (!out.good()) return h.fail("cannot write " + path);
  }
  std::string command = std::string("python3 ") + kCheck + " " + path;
  std::fflush(stdout);
  int status = std::system(command.c_str());
  if (status != 0) return h.fail("SciPy check of y failed: " + command);
  return true;
}

// DMA TRAFFIC
// Two channels each queue two 8 KiB writes into vector memory away from the
// walk's arrays, x and y. Every 128-byte row of them touches all 16 banks.
constexpr uint32_t kDmaAxi = 0x80000000u;
constexpr uint32_t kDmaVm = 0x30000;
constexpr uint32_t kDmaBytes = 0x2000;

bool dma_push(Harness& h, unsigned channel, uint32_t axi, uint32_t vm) {
  const uint32_t fields[7] = {axi, vm, kDmaBytes, 1, 0, 0, 0};
  for (unsigned k = 0; k < 7; ++k)
    if (!h.write32(channel_register(channel, 4 * k), fields[k])) return false;
  return h.write32(channel_register(channel, 0x1C), 1);
}

bool dma_traffic(Harness& h) {
  for (unsigned d = 0; d < 4; ++d) {
    uint32_t offset = d * kDmaBytes;
    if (!dma_push(h, d % 2, kDmaAxi + offset, kDmaVm + offset)) return false;
  }
  return true;
}

// Both channels finish, and sampled words of every descriptor read back
// through the host window as the AXI memory held them.
bool dma_check(Harness& h) {
  if (!wait_channel_idle(h, 0, 40000) || !wait_channel_idle(h, 1, 40000)) return false;
  for (uint32_t k = 0; k < 4 * kDmaBytes; k += 0x7F4) {
    uint32_t seen = 0;
    if (!h.read32(kVmBase + kDmaVm + k, seen)) return false;
    uint32_t want = h.axi_image.read32(kDmaAxi + k);
    if (seen != want) return h.fail("DMA word at " + std::to_string(kDmaVm + k) + " reads " + std::to_string(seen));
  }
  return true;
}

// TEST
bool spmv_run(Harness& h, Matrix& m) {
  h.set_base_core(false);
  Image image = matrix_image(m);
  if (!load_image(h, image)) return false;

  Schedule schedule;
  SpmvMarks marks;
  std::vector<uint32_t> program = build_kernel(m, schedule, marks);
  if (!h.load_program(0, 0, program)) return false;

  // model run and the checks that need no core
  pds::Model copy = h.model();
  if (!run_model_copy(h, copy, 200000)) return false;
  uint32_t walked_chunks = (m.pointer[m.error_row] + 31) / 32;
  uint32_t status = m.error_row < m.rows ? 6 : 2;
  const uint32_t want[5] = {0xFFFFFFFFu, status, walked_chunks, walked_chunks, walked_chunks};
  const char* what[5] = {"csr.pop after the end", "walk status", "index position", "value position",
                         "row-number position"};
  for (unsigned k = 0; k < 5; ++k) {
    if (copy.sreg(4 + k) != want[k]) {
      return h.fail(std::string("model ") + what[k] + " " + std::to_string(copy.sreg(4 + k)) + ", expected " +
                    std::to_string(want[k]));
    }
  }
  for (uint32_t r = m.error_row; r < m.rows; ++r) {
    if (model_half(copy, kY + 2 * r) != 0) return h.fail("model stored row " + std::to_string(r) + " past the walk");
  }
  if (!scipy_check(h, m, copy)) return false;

  // core in lock-step
  std::map<uint32_t, uint64_t> issued;
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> full_cycles;   // window and queue at each first issue
  h.issue_observer = [&](unsigned pc) {
    issued.emplace(pc, h.cycle());
    full_cycles.emplace(pc, std::make_pair(h.sched_window_full_cycles, h.sched_queue_full_cycles));
  };
  h.model().start(0, 0);
  if (!check_program(h, 200000)) return false;
  if (!h.write32(kRegIrqStatus, 0xFF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (m.dma && !dma_traffic(h)) return false;
  uint64_t dma_pushed = h.cycle();
  bool ok = h.wait_irq(400000) && h.finish_kernel();
  h.issue_observer = nullptr;
  if (!ok) return false;
  if (m.dma) {
    if (!dma_check(h)) return false;
    std::printf("spmv_kernel: DMA descriptors pushed by cycle %llu, walk from cycle %llu to %llu\n",
                static_cast<unsigned long long>(dma_pushed),
                static_cast<unsigned long long>(issued.count(marks.walk_start) ? issued[marks.walk_start] : 0),
                static_cast<unsigned long long>(issued.count(marks.finished) ? issued[marks.finished] : 0));
  }
  if (!h.compare_vm(kY, (2 * m.rows + 3) & ~3u) || !h.compare_vm(kResults, 20)) return false;

  // FIGURE
  if (!issued.count(marks.walk_start) || !issued.count(marks.finished)) return h.fail("walk start or end not seen");
  uint64_t cycles = issued[marks.finished] - issued[marks.walk_start];
  uint32_t nonzeros = m.pointer[m.error_row];
  std::printf("spmv_kernel: %-28s %u rows, %u nonzeros, %llu cycles, %.2f nonzeros per cycle\n", m.name.c_str(),
              m.error_row, nonzeros, static_cast<unsigned long long>(cycles), nonzeros / static_cast<double>(cycles));
  std::printf("spmv_kernel: %-28s scheduler window full %llu cycles, queue full %llu cycles\n", m.name.c_str(),
              static_cast<unsigned long long>(full_cycles[marks.finished].first - full_cycles[marks.walk_start].first),
              static_cast<unsigned long long>(full_cycles[marks.finished].second - full_cycles[marks.walk_start].second));
  if (m.measured && nonzeros < kTarget * static_cast<double>(cycles)) {
    return h.fail("SpMV below the target of " + std::to_string(kTarget) + " nonzeros per cycle");
  }
  return true;
}

// Rows of 16 to 32 nonzeros. row_ptr ends at the end of vector memory, and
// the matrix ends with two empty rows.
bool spmv_kernel_16(Harness& h) {
  Matrix m = random_matrix(h, "random_16_to_32", 480, 16, 32);
  m.rp_base = pds::kVmBytes - 4 * (m.rows + 1);
  m.col_base = 0x10000;
  m.val_base = 0x20000;
  m.measured = true;
  return spmv_run(h, m);
}

// The same matrix with DMA writes to every bank during the walk. The figure
// is reported without a target.
bool spmv_kernel_dma(Harness& h) {
  Matrix m = random_matrix(h, "random_16_to_32_dma", 480, 16, 32);
  m.rp_base = pds::kVmBytes - 4 * (m.rows + 1);
  m.col_base = 0x10000;
  m.val_base = 0x20000;
  m.dma = true;
  for (uint32_t k = 0; k < 4 * kDmaBytes; k += 4) {
    uint32_t word = 0x9E370001u * (k + 1);
    h.axi_image.write32(kDmaAxi + k, word);
    h.reference_image.write32(kDmaAxi + k, word);
  }
  return spmv_run(h, m);
}

// Rows of 32 to 64 nonzeros. The value array ends at the end of vector
// memory.
bool spmv_kernel_32(Harness& h) {
  Matrix m = random_matrix(h, "random_32_to_64", 320, 32, 64);
  m.rp_base = 0x1C000;
  m.col_base = 0x20000;
  m.val_base = pds::kVmBytes - 2 * static_cast<uint32_t>(m.column.size());
  m.measured = true;
  return spmv_run(h, m);
}

// row_ptr falls at row 200, so the walk ends with an error there. The
// kernel pops the chunks of the whole matrix, and every pop after the end
// is empty.
bool spmv_row_ptr_error(Harness& h) {
  Matrix m = random_matrix(h, "row_ptr_error", 400, 16, 32);
  const uint32_t bad = 200;
  m.pointer[bad + 1] = m.pointer[bad] - 1;
  m.error_row = bad;
  m.rp_base = 0x1C000;
  m.col_base = 0x10000;
  m.val_base = 0x20000;
  return spmv_run(h, m);
}

RegisterTest register_spmv_16("spmv_kernel_16", spmv_kernel_16);
RegisterTest register_spmv_32("spmv_kernel_32", spmv_kernel_32);
RegisterTest register_spmv_dma("spmv_kernel_dma", spmv_kernel_dma);
RegisterTest register_spmv_error("spmv_row_ptr_error", spmv_row_ptr_error);

}  // namespace

}  // namespace tb
