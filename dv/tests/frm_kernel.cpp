#include <sys/stat.h>

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <optional>
#include <sstream>

#include "top_tests.h"

namespace tb {

using namespace pds::assembler;

namespace {

// FILES, relative to the top folder where the tests run
const char* const kTable = "dv/tests/cases/frm_coeffs.txt";
const char* const kModel = "dv/frm/frm_model.py";
const char* const kWorkDir = "build/top/frm";

// BLOCKS
// A block is 32 L samples, so that 9 G passes of 32 outputs cover it in either addressing. The
// input buffer holds the 1908-sample span of G plus one block computed and one arriving.
constexpr unsigned kPeriod = 9;
constexpr unsigned kBlock = 32 * kPeriod;           // samples
constexpr unsigned kBlocks = 10;
constexpr unsigned kSamples = kBlock * kBlocks;
constexpr unsigned kBufferLength = 9 * kBlock;      // B, in samples
constexpr uint32_t kBlockBytes = 2 * kBlock;

// VECTOR MEMORY
constexpr uint32_t kReverse = 0x1000;               // lane indices 31 down to 0
constexpr uint32_t kStatusWords = 0x1100;
constexpr uint32_t kInput = 0x2000;                 // circular buffer of B samples
constexpr uint32_t kHistory = 96;                   // G outputs kept for F, in samples
constexpr uint32_t kMirrorBytes = 64;              // copy of the first 32 samples after the end
constexpr uint32_t kModelOut = kInput + 2 * kBufferLength + kMirrorBytes;
constexpr uint32_t kModelOutBytes = 2 * (kHistory + kBlock);
constexpr uint32_t kClearBytes = kModelOut + kModelOutBytes - kInput;
constexpr uint32_t kOutput = 0x3800;

// AXI MEMORY
constexpr uint32_t kAxiInput = 0x80000000;
constexpr uint32_t kAxiOutput = 0x80100000;
constexpr uint32_t kAxiZero = 0x80200000;

struct Filter {
  std::vector<int32_t> taps;
  unsigned shift = 0;
};

struct Table {
  unsigned period = 0;
  Filter model, mask;
};

bool load_table(Harness& h, Table& table) {
  std::ifstream source(kTable);
  if (!source) return h.fail(std::string("cannot open ") + kTable + " (the test runs from the top folder)");
  std::vector<std::vector<std::string>> lines;
  for (std::string line; std::getline(source, line);) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::vector<std::string> words;
    for (std::string word; fields >> word;) words.push_back(word);
    if (!words.empty()) lines.push_back(words);
  }
  for (size_t k = 0; k < lines.size();) {
    const std::vector<std::string>& head = lines[k];
    if (head[0] == "period" && head.size() == 2) {
      table.period = static_cast<unsigned>(std::stoul(head[1]));
      ++k;
    } else if ((head[0] == "model" || head[0] == "mask") && head.size() == 3) {
      Filter& filter = head[0] == "model" ? table.model : table.mask;
      size_t length = std::stoul(head[1]);
      filter.shift = static_cast<unsigned>(std::stoul(head[2]));
      if (k + 1 + length > lines.size()) return h.fail(std::string(kTable) + ": " + head[0] + " table is short");
      for (size_t t = 0; t < length; ++t) filter.taps.push_back(std::stoi(lines[k + 1 + t][0]));
      k += 1 + length;
    } else {
      return h.fail(std::string(kTable) + ": cannot parse a line starting with " + head[0]);
    }
  }
  for (const Filter* filter : {&table.model, &table.mask}) {
    size_t length = filter->taps.size();
    if (length % 2 == 0) return h.fail(std::string(kTable) + ": a filter has no middle tap");
    for (size_t t = 0; t < length; ++t)
      if (filter->taps[t] != filter->taps[length - 1 - t]) return h.fail(std::string(kTable) + ": taps not symmetric");
  }
  if (table.period != kPeriod || table.model.taps.empty() || table.mask.taps.empty())
    return h.fail(std::string(kTable) + ": period or filters missing");
  return true;
}

// BUNDLE SCHEDULE
// A pass is laid out as a table of bundles first, so that the ops of overlapping taps can be
// placed by their bundle number.
struct Slots {
  std::optional<Syl> s0, s1, ls, fma, alu;
};

void emit(Program& p, const Slots& slots) {
  Bundle b = p.bundle();
  if (!slots.s0 && !slots.s1 && !slots.ls && !slots.fma && !slots.alu) b.s0(nop());
  if (slots.s0) b.s0(*slots.s0);
  if (slots.s1) b.s1(*slots.s1);
  if (slots.ls) b.ls(*slots.ls);
  if (slots.fma) b.fma(*slots.fma);
  if (slots.alu) b.alu(*slots.alu);
  b.end();
}

// Emits the table as a loop body, with its last bundle bound to the label.
void emit_body(Program& p, const std::vector<Slots>& body, Label& last) {
  for (size_t k = 0; k < body.size(); ++k) {
    if (k + 1 == body.size()) p.bind(last);
    emit(p, body[k]);
  }
}

// reg += step, less span once it reaches limit. A mask does the wrap, so no branch is needed.
std::vector<Syl> wrap_add(R reg, int32_t step, R limit, R span, R temp) {
  return {addi(reg, reg, step), sltu(temp, reg, limit), addi(temp, temp, -1), and_(temp, temp, span),
          sub(reg, reg, temp)};
}

uint32_t coefficient(int32_t tap) { return static_cast<uint32_t>(tap); }

// SCALAR REGISTERS
constexpr R kLength = r1;        // B
constexpr R kPointer0 = r2;      // stream 0, middle tap of the next pass
constexpr R kPointer1 = r3;      // stream 1
constexpr R kStride = r4;        // bytes between G outputs of one pass
constexpr R kModelStore = r5;    // first G output of the pass
constexpr R kMaskBase = r6;      // first F output of the pass, in the G output buffer
constexpr R kOutStore = r7;
constexpr R kNextAxi = r8;       // next input block
constexpr R kNextVm = r9;
constexpr R kModelCoef[2] = {r10, r11};
constexpr R kMaskCoef[2] = {r12, r13};
constexpr R kOutAxi = r14;
constexpr R kErrors = r15;       // OR of every DMA result
constexpr R kInWait = r16, kInGo = r17, kOutWait = r18, kOutGo = r19;
constexpr R kNextBlock = r20, kBlockCount = r21, kTemp = r22;
constexpr R kInputStart = r23, kInputEnd = r24, kInputBytes = r25, kModelBuffer = r26, kStatusBase = r27;
constexpr R kMirrorGo = r28;

// VECTOR REGISTERS
constexpr V kReverseIndex = v0;
constexpr V kModelResult = v15;
constexpr V kMaskResult = v27;

// G pass with circular gathers. Outputs n, n+L, ..., n+31L. Stream 0 walks from the middle tap
// towards the newest sample (+L). Stream 1 walks from the tap after the middle towards the oldest
// one, so its step is B - L, which also makes its lanes descend by L. vperm reverses them to line
// up with stream 0, whose lanes ascend.
std::vector<Slots> model_pass_gather(const Filter& g) {
  constexpr unsigned kA = 6, kRaw = 4, kB = 3;
  constexpr unsigned kPermLag = 3, kFirLag = 4;
  const unsigned middle = static_cast<unsigned>(g.taps.size() / 2);
  const unsigned fir_end = 2 * (middle + kFirLag) + 1;
  const unsigned readout = fir_end + 6;
  const unsigned store = readout + 6;
  std::vector<Slots> body(store + 1);

  auto a_reg = [](unsigned u) { return V{uint8_t(1 + u % kA)}; };
  auto raw_reg = [](unsigned u) { return V{uint8_t(7 + u % kRaw)}; };
  auto b_reg = [](unsigned u) { return V{uint8_t(11 + u % kB)}; };

  for (unsigned u = 0; u <= middle; ++u) {
    body[2 * u].ls = vldc(a_reg(u), 0);
    if (u > 0) {
      body[2 * u + 1].ls = vldc(raw_reg(u), 1);
      body[2 * (u + kPermLag)].alu = vperm(b_reg(u), raw_reg(u), kReverseIndex);
    }
    R coef = kModelCoef[u % 2];
    body[2 * (u + kFirLag)].s0 = lui(coef, coefficient(g.taps[middle - u]));
    body[2 * (u + kFirLag) + 1].fma = u == 0 ? firseed(0, a_reg(u), coef) : fir(0, a_reg(u), b_reg(u), coef);
  }
  body[readout].fma = accrd16(kModelResult, 0, g.shift);
  body[store].ls = vsts(kModelResult, kModelStore, kStride);
  body[store].s1 = addi(kModelStore, kModelStore, 2);
  return body;
}

// Pass of unit-stride loads, one a bundle. Load 0 is the middle tap and loads 2t+1 and 2t+2 the
// two taps of pair t, whose coefficient is pairs[t]. The caller adds the store in the last bundle.
std::vector<Slots> pair_pass(int32_t middle, const std::vector<int32_t>& pairs,
                             const std::function<Syl(unsigned, V)>& load, unsigned acc, const R (&coef)[2],
                             uint8_t ring_base, V result, unsigned shift) {
  constexpr unsigned kRing = 8;
  constexpr unsigned kLoadLatency = 5;   // legal whether loads take four bundles or five
  const unsigned fir_end = 2 * static_cast<unsigned>(pairs.size()) + kLoadLatency;
  const unsigned readout = fir_end + 6;
  std::vector<Slots> body(readout + 7);

  auto ring = [ring_base](unsigned l) { return V{uint8_t(ring_base + l % kRing)}; };
  for (unsigned l = 0; l <= 2 * pairs.size(); ++l) body[l].ls = load(l, ring(l));
  for (unsigned t = 0; t <= pairs.size(); ++t) {
    unsigned bundle = t == 0 ? kLoadLatency : 2 * t + kLoadLatency;
    R reg = coef[t % 2];
    body[bundle - 1].s0 = lui(reg, coefficient(t == 0 ? middle : pairs[t - 1]));
    body[bundle].fma = t == 0 ? firseed(acc, ring(0), reg) : fir(acc, ring(2 * t - 1), ring(2 * t), reg);
  }
  body[readout].fma = accrd16(result, acc, shift);
  return body;
}

// G pass with circular streams. Outputs n to n+31. Each use of a stream returns the address of
// its pointer and steps it, stream 0 by +L from the middle tap and stream 1 by B - L from the tap
// after it. The loads are unit stride, so a vector that starts in the last 31 samples of the buffer
// reads on into a copy of the first 32 samples kept after its end.
std::vector<Slots> model_pass_stream(const Filter& g) {
  const size_t middle = g.taps.size() / 2;
  std::vector<int32_t> pairs;
  for (size_t u = 1; u <= middle; ++u) pairs.push_back(g.taps[middle - u]);
  auto load = [](unsigned l, V reg) { return vld_s(reg, l == 0 || l % 2 ? 0 : 1); };
  std::vector<Slots> body = pair_pass(g.taps[middle], pairs, load, 0, kModelCoef, 1, kModelResult, g.shift);
  body.back().ls = vst(kModelResult, kModelStore, 0);
  body.back().s1 = addi(kModelStore, kModelStore, 64);
  return body;
}

// F pass. Outputs 32 consecutive samples from the G output buffer.
std::vector<Slots> mask_pass(const Filter& f) {
  const int middle = static_cast<int>(f.taps.size() / 2);
  std::vector<int32_t> pairs(f.taps.begin(), f.taps.begin() + middle);
  auto load = [middle](unsigned l, V reg) {
    int t = (static_cast<int>(l) - 1) / 2;
    return vld(reg, kMaskBase, l == 0 ? -middle : l % 2 ? -t : t - 2 * middle);
  };
  std::vector<Slots> body = pair_pass(f.taps[middle], pairs, load, 1, kMaskCoef, 16, kMaskResult, f.shift);
  body[2 * middle + 1].s1 = addi(kMaskBase, kMaskBase, 64);
  body.back().ls = vst(kMaskResult, kOutStore, 0);
  body.back().s1 = addi(kOutStore, kOutStore, 64);
  return body;
}

void stage(Program& p, R axi, R vm, uint32_t bytes, uint32_t flags) {
  p.s0(cfg(5, 0, axi)).end();
  p.s0(cfg(5, 1, vm)).end();
  p.s0(cfgi(5, 2, bytes)).end();
  p.s0(cfgi(5, 3, 1)).end();
  p.s0(cfgi(5, 4, 0)).end();
  p.s0(cfgi(5, 5, 0)).end();
  p.s0(cfgi(5, 6, flags)).end();
}

// In S1, to keep clear of the S0 write port that a dma.go result takes four bundles later
void scalar_chain(Program& p, const std::vector<Syl>& ops) {
  for (const Syl& op : ops) p.s1(op).end();
}

uint32_t wrap(int64_t value) {
  int64_t length = kBufferLength;
  return static_cast<uint32_t>(((value % length) + length) % length);
}

enum class Addressing { gather, stream };

struct Build {
  std::vector<uint32_t> words;
  uint32_t block_start = 0;
};

Build build(const Table& table, Addressing addressing) {
  const Filter& g = table.model;
  const Filter& f = table.mask;
  const bool gather = addressing == Addressing::gather;
  const int64_t middle = static_cast<int64_t>(g.taps.size() / 2);
  const int64_t pointer1 = gather ? -(middle + 1) * kPeriod + 31 * kPeriod : -(middle + 1) * kPeriod;
  const int32_t pass_step = gather ? 1 : 32;
  const int32_t block_step = gather ? kBlock - kPeriod * pass_step : 0;
  Program p;
  Label block, no_push, no_mirror, model_last, mask_last;

  // SETUP
  p.bundle().s0(lui(kLength, kBufferLength)).s1(lui(kPointer0, wrap(-middle * kPeriod))).end();
  p.bundle().s0(lui(kPointer1, wrap(pointer1))).s1(addi(kStride, r0, 2 * kPeriod)).end();
  p.bundle().s0(lui(kInputEnd, kInput + 2 * kBufferLength)).s1(lui(kInputBytes, 2 * kBufferLength)).end();
  p.bundle().s0(lui(kModelBuffer, kModelOut)).s1(lui(kOutAxi, kAxiOutput)).end();
  p.bundle().s0(lui(kNextAxi, kAxiInput + kBlockBytes)).s1(lui(kNextVm, kInput + kBlockBytes)).end();
  p.bundle().s0(addi(kErrors, r0, 0)).s1(addi(kNextBlock, r0, 1)).end();
  p.bundle().s0(addi(kBlockCount, r0, kBlocks)).s1(lui(kStatusBase, kStatusWords)).end();
  p.bundle().s0(lui(kTemp, kReverse)).s1(lui(kInputStart, kInput)).end();
  p.bundle().s0(addi(kMirrorGo, r0, 0)).ls(vld(kReverseIndex, kTemp, 0)).end();

  // circular streams over the input buffer
  for (unsigned group = 1; group <= 2; ++group) {
    p.s0(cfgi(group, 0, 1)).end();
    p.s0(cfgi(group, 1, kInput)).end();
    p.s0(cfgi(group, 8, kBufferLength)).end();
    p.s0(cfgi(group, 9, group == 1 ? kPeriod : kBufferLength - kPeriod)).end();
  }

  // clear the buffers, then the first input block and its copy after the buffer end. The clear
  // is waited for because a channel queues two descriptors.
  p.s0(lui(kTemp, kAxiZero)).end();
  stage(p, kTemp, kInputStart, kClearBytes, 0);
  p.s0(dma_go(kInGo, 0)).end();
  p.s0(dma_wait(kOutWait, 0)).end();
  p.s0(lui(kTemp, kAxiInput)).end();
  stage(p, kTemp, kInputStart, kBlockBytes, 0);
  p.s0(dma_go(kInWait, 0)).end();
  if (!gather) {
    stage(p, kTemp, kInputEnd, kMirrorBytes, 0);
    p.s0(dma_go(kMirrorGo, 0)).end();
  }
  pad(p, 4);
  p.s0(or_(kErrors, kErrors, kInGo)).end();
  p.s0(or_(kErrors, kErrors, kOutWait)).end();
  p.s0(or_(kErrors, kErrors, kInWait)).end();
  p.s0(or_(kErrors, kErrors, kMirrorGo)).end();

  // BLOCK
  p.bind(block);
  uint32_t block_start = p.here();
  p.s0(dma_wait(kInWait, 0)).end();
  p.bundle().s0(or_(kErrors, kErrors, kInWait)).end();
  p.s0(bgeu(kNextBlock, kBlockCount, no_push)).end();
  stage(p, kNextAxi, kNextVm, kBlockBytes, 0);
  p.s0(dma_go(kInGo, 0)).end();
  if (!gather) {
    p.s0(bne(kNextVm, kInputStart, no_mirror)).end();
    stage(p, kNextAxi, kInputEnd, kMirrorBytes, 0);
    p.s0(dma_go(kMirrorGo, 0)).end();
    p.bind(no_mirror);
  }
  p.s1(addi(kNextAxi, kNextAxi, kBlockBytes)).end();
  scalar_chain(p, wrap_add(kNextVm, kBlockBytes, kInputEnd, kInputBytes, kTemp));
  p.s0(or_(kErrors, kErrors, kInGo)).end();
  p.s0(or_(kErrors, kErrors, kMirrorGo)).end();
  p.bind(no_push);
  p.bundle().s0(addi(kModelStore, kModelBuffer, 2 * kHistory)).s1(addi(kNextBlock, kNextBlock, 1)).end();

  // G, 9 passes, each moving both stream pointers on after its configuration writes
  p.s0(loopi(0, kPeriod, model_last)).end();
  p.s0(cfg(1, 10, kPointer0)).end();
  p.s0(cfg(2, 10, kPointer1)).end();
  std::vector<Slots> model = gather ? model_pass_gather(g) : model_pass_stream(g);
  std::vector<Syl> updates = wrap_add(kPointer0, pass_step, kLength, kLength, kTemp);
  std::vector<Syl> more = wrap_add(kPointer1, pass_step, kLength, kLength, kTemp);
  updates.insert(updates.end(), more.begin(), more.end());
  for (size_t k = 0; k < updates.size(); ++k) model[k].s1 = updates[k];
  emit_body(p, model, model_last);

  // F, 9 passes once the G outputs have landed and the last output block has left
  if (gather) {
    p.bundle().s0(dma_wait(kOutWait, 1)).ls(vsync()).end();
  } else {
    p.s0(dma_wait(kOutWait, 1)).end();
  }
  p.bundle().s0(or_(kErrors, kErrors, kOutWait)).s1(addi(kMaskBase, kModelBuffer, 2 * kHistory)).end();
  p.s0(lui(kOutStore, kOutput)).end();
  p.s0(loopi(1, kPeriod, mask_last)).end();
  emit_body(p, mask_pass(f), mask_last);

  // keep the last G outputs as the history of the next block
  for (unsigned k = 0; k < kHistory / 32; ++k) p.ls(vld(V{uint8_t(28 + k)}, kModelBuffer, kBlock + 32 * k)).end();
  pad(p, 2);
  for (unsigned k = 0; k < kHistory / 32; ++k) p.ls(vst(V{uint8_t(28 + k)}, kModelBuffer, 32 * k)).end();

  // output block out
  p.s0(lui(kTemp, kOutput)).end();
  stage(p, kOutAxi, kTemp, kBlockBytes, 1);
  p.s0(dma_go(kOutGo, 1)).end();
  p.s1(addi(kOutAxi, kOutAxi, kBlockBytes)).end();
  if (block_step) {
    scalar_chain(p, wrap_add(kPointer0, block_step, kLength, kLength, kTemp));
    scalar_chain(p, wrap_add(kPointer1, block_step, kLength, kLength, kTemp));
  } else {
    pad(p, 3);
  }
  p.s0(or_(kErrors, kErrors, kOutGo)).end();
  p.s0(bgeu(kBlockCount, kNextBlock, block).far()).end();

  // END
  p.s0(dma_wait(kOutWait, 1)).end();
  p.s0(or_(kErrors, kErrors, kOutWait)).end();
  p.ls(sw(kErrors, kStatusBase, 0)).end();
  p.s0(done()).end();
  p.finish();
  return {p.words(), block_start};
}

// INPUT
// A slow sine with noise, which keeps G below saturation, then one block of full-scale noise,
// which can saturate it.
std::vector<int16_t> make_samples(std::mt19937_64& rng) {
  std::vector<int16_t> samples(kSamples);
  std::uniform_int_distribution<int> noise(-7000, 7000);
  std::uniform_int_distribution<int> full(-32768, 32767);
  const double kPi = 3.14159265358979323846;
  for (unsigned n = 0; n < kSamples; ++n) {
    if (n >= kSamples - kBlock) {
      samples[n] = static_cast<int16_t>(full(rng));
    } else {
      double tone = 6000.0 * std::sin(2 * kPi * 0.004 * n);
      samples[n] = static_cast<int16_t>(std::lround(tone) + noise(rng));
    }
  }
  return samples;
}

bool expected_outputs(Harness& h, const std::vector<int16_t>& samples, std::vector<int32_t>& expected) {
  std::string base = std::string(kWorkDir) + "/" + h.options().test + ".seed" + std::to_string(h.options().seed);
  std::string input = base + ".in", output = base + ".out";
  ::mkdir("build", 0777);
  ::mkdir("build/top", 0777);
  ::mkdir(kWorkDir, 0777);
  {
    std::ofstream file(input);
    for (int16_t sample : samples) file << sample << '\n';
    if (!file) return h.fail("cannot write " + input);
  }
  std::remove(output.c_str());
  std::string command = std::string("python3 ") + kModel + " " + kTable + " " + input + " " + output;
  int status = std::system(command.c_str());
  if (status != 0) return h.fail("fixed-point model failed (" + command + "), status " + std::to_string(status));
  std::ifstream file(output);
  for (long value; file >> value;) expected.push_back(static_cast<int32_t>(value));
  if (expected.size() != samples.size()) {
    return h.fail("fixed-point model gave " + std::to_string(expected.size()) + " outputs for " +
                  std::to_string(samples.size()) + " samples");
  }
  return true;
}

bool run_kernel(Harness& h, Addressing addressing, const char* name) {
  Table table;
  if (!load_table(h, table)) return false;
  // The G span plus a block computed and a block arriving must fit the buffer, and the F span
  // must fit the history and the load offsets.
  size_t model_span = (table.model.taps.size() - 1) * kPeriod;
  size_t mask_span = table.mask.taps.size() - 1;
  if (model_span + 2 * kBlock > kBufferLength || mask_span > kHistory || mask_span > 128)
    return h.fail("filter lengths do not fit the kernel's buffers");

  std::vector<int16_t> samples = make_samples(h.rng);
  std::vector<int32_t> expected;
  if (!expected_outputs(h, samples, expected)) return false;

  // AXI: input samples, zeros for the clear
  for (unsigned n = 0; n < kSamples; ++n) {
    for (unsigned b = 0; b < 2; ++b) {
      uint8_t value = static_cast<uint8_t>(static_cast<uint16_t>(samples[n]) >> (8 * b));
      h.axi_image.write(kAxiInput + 2 * n + b, value);
      h.reference_image.write(kAxiInput + 2 * n + b, value);
    }
  }
  for (uint32_t k = 0; k < kClearBytes; ++k) {
    h.axi_image.write(kAxiZero + k, 0);
    h.reference_image.write(kAxiZero + k, 0);
  }

  std::vector<uint32_t> reverse(16);
  for (unsigned lane = 0; lane < 32; lane += 2) reverse[lane / 2] = (31 - lane) | (30 - lane) << 16;
  if (!h.write_vm(kReverse, reverse) || !h.write_vm(kStatusWords, {0xDEADBEEF})) return false;

  Build kernel = build(table, addressing);
  if (kernel.words.size() > pds::kBankWords) return h.fail("kernel does not fit a program bank");
  if (!h.load_program(0, 0, kernel.words)) return false;

  std::vector<uint64_t> block_cycles;
  h.issue_observer = [&](unsigned pc) {
    if (pc == kernel.block_start) block_cycles.push_back(h.cycle());
  };
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone)) return false;
  uint64_t start = h.cycle();
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(2000000)) return false;
  uint64_t kernel_cycles = h.cycle() - start;
  h.issue_observer = nullptr;
  if (!h.finish_kernel()) return false;

  // DMA RESULTS
  uint32_t errors = 0;
  if (!h.read32(kVmBase + kStatusWords, errors)) return false;
  if (errors != 0) return h.fail("a DMA push or wait of the kernel did not return 0 (OR of results " + std::to_string(errors) + ")");

  // OUTPUTS AGAINST THE FIXED-POINT MODEL
  unsigned mismatches = 0;
  std::string first;
  for (unsigned n = 0; n < kSamples; ++n) {
    uint32_t address = kAxiOutput + 2 * n;
    int16_t seen = static_cast<int16_t>(h.axi_image.read(address) | h.axi_image.read(address + 1) << 8);
    if (seen != expected[n]) {
      if (mismatches++ == 0)
        first = "output " + std::to_string(n) + " is " + std::to_string(seen) + ", model " + std::to_string(expected[n]);
    }
  }
  if (mismatches) return h.fail(std::to_string(mismatches) + " of " + std::to_string(kSamples) + " outputs differ from the fixed-point model, first " + first);
  if (!h.compare_axi()) return false;

  // CYCLES
  if (block_cycles.size() != kBlocks) return h.fail("saw " + std::to_string(block_cycles.size()) + " block starts");
  double overall = double(kernel_cycles) / kSamples;
  double steady = double(block_cycles.back() - block_cycles[1]) / ((kBlocks - 2) * kBlock);
  std::printf("%s: %u outputs in %llu cycles, %.2f cycles per output overall, %.2f per output "
              "over blocks 1 to %u\n",
              name, kSamples, static_cast<unsigned long long>(kernel_cycles), overall, steady, kBlocks - 2);
  return true;
}

bool frm_kernel(Harness& h) { return run_kernel(h, Addressing::stream, "frm_kernel"); }
bool frm_kernel_gather(Harness& h) { return run_kernel(h, Addressing::gather, "frm_kernel_gather"); }

RegisterTest register_frm_kernel("frm_kernel", frm_kernel);
RegisterTest register_frm_kernel_gather("frm_kernel_gather", frm_kernel_gather);

}  // namespace

}  // namespace tb
