#include <cstdio>
#include <string>
#include <vector>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

// FIELD WIDTHS
// Bits a written field keeps in the context image.
unsigned field_width(unsigned group, unsigned field) {
  if (group == 0) return field == 0 ? 3 : 4;
  if (group >= 1 && group <= 4) return field == 0 ? 1 : field == 8 ? 16 : 32;
  if (group == 7) return field == 0 ? 2 : field <= 3 ? 18 : 16;
  if (group == 8) return 2;
  return 32;
}

uint32_t as_written(unsigned group, unsigned field, uint32_t value) {
  unsigned width = field_width(group, field);
  return width >= 32 ? value : value & ((1u << width) - 1);
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// READ-BACK PROGRAM
// Every rdcfg lands in r20. Its writes are compared in order with the values
// worked out here, and the lock-step model checks each one as it lands.
class ReadBack {
 public:
  explicit ReadBack(Program& program) : program_(program) {}

  // The harness keeps stepping to describe a failure after the test returns.
  ~ReadBack() {
    if (harness_) harness_->sreg_observer = nullptr;
  }

  void write(unsigned group, unsigned field, uint32_t value) { program_.s0(cfgi(group, field, value)).end(); }

  // A cfg from a register, so that both write forms are seen.
  void write_register(unsigned group, unsigned field, uint32_t value) {
    program_.s0(lui(r5, value)).end();
    program_.s0(cfg(group, field, r5)).end();
  }

  void read(unsigned group, unsigned field, uint32_t expected, const std::string& name) {
    program_.s0(rdcfg(r20, group, field)).end();
    reads_.push_back({"group " + std::to_string(group) + " field " + std::to_string(field) + " " + name, expected});
  }

  void attach(Harness& h) {
    harness_ = &h;
    seen_.clear();
    h.sreg_observer = [this](unsigned, unsigned index, uint32_t data) {
      if (index == 20) seen_.push_back(data);
    };
  }

  bool compare(Harness& h) {
    h.sreg_observer = nullptr;
    bool ok = true;
    for (size_t k = 0; k < reads_.size(); ++k) {
      if (k >= seen_.size()) return h.fail("config_readback: " + reads_[k].name + " never landed");
      if (seen_[k] != reads_[k].expected) {
        h.note("config_readback: " + reads_[k].name + " read " + hex(seen_[k]) + ", expected " + hex(reads_[k].expected));
        ok = false;
      }
    }
    if (seen_.size() > reads_.size()) return h.fail("config_readback: more r20 writes than reads");
    return ok || h.fail("config_readback: read-back values differ from the field widths");
  }

 private:
  struct Read {
    std::string name;
    uint32_t expected;
  };
  Program& program_;
  Harness* harness_ = nullptr;
  std::vector<Read> reads_;
  std::vector<uint32_t> seen_;
};

// Odd, with the top bit set, so that every narrow field has bits to drop.
uint32_t wide_odd(Harness& h) { return static_cast<uint32_t>(h.rng()) | 0x80000001u; }

}  // namespace

// CONFIGURATION READ-BACK
bool config_readback(Harness& h) {
  Program p;
  ReadBack rb(p);

  // FP CONTROL
  const uint32_t rounding[2] = {0xFFFFFFFD, wide_odd(h) | 0x6};
  for (uint32_t value : rounding) {
    rb.write(0, 0, value);
    rb.read(0, 0, as_written(0, 0, value), "rounding mode " + hex(value));
  }
  const uint32_t flags = wide_odd(h) | 0x8;
  rb.write_register(0, 1, flags);
  rb.read(0, 1, as_written(0, 1, flags), "FP status " + hex(flags));

  // STREAMS
  // Streams 1 and 3 are circular. Their set-up may run up to 37 cycles after
  // the last write, so the reads wait it out behind empty bundles.
  struct StreamValues {
    uint32_t mode;
    uint32_t fields[11];
  };
  StreamValues streams[4];
  const uint32_t modes[4] = {0xFFFFFFFE, 0xFFFFFFFF, 0x00000002, 0x7FFFFFF3};
  for (unsigned s = 0; s < 4; ++s) {
    unsigned group = s + 1;
    StreamValues& values = streams[s];
    values.mode = modes[s];
    values.fields[0] = values.mode;
    for (unsigned field = 1; field <= 10; ++field) values.fields[field] = wide_odd(h);
    rb.write(group, 0, values.mode);
    rb.write(group, 8, values.fields[8]);
    for (unsigned field = 1; field <= 10; ++field) {
      if (field == 8) continue;
      if (field % 2) rb.write(group, field, values.fields[field]);
      else rb.write_register(group, field, values.fields[field]);
    }
  }
  pad(p, 40);
  for (unsigned s = 0; s < 4; ++s) {
    unsigned group = s + 1;
    const StreamValues& values = streams[s];
    bool circular = as_written(group, 0, values.mode) == 1;
    for (unsigned field = 0; field <= 9; ++field)
      rb.read(group, field, as_written(group, field, values.fields[field]), hex(values.fields[field]));
    uint32_t length = as_written(group, 8, values.fields[8]);
    uint32_t pointer = circular ? values.fields[10] % length : values.fields[10];
    uint32_t address = circular ? values.fields[1] + 2 * pointer : values.fields[1];
    rb.read(group, 10, pointer, circular ? "circular pointer reduced" : "affine pointer as written");
    rb.read(group, 11, address & 0x3FFFF, "next address");
  }

  // A circular stream made affine reads its pointer back as written again.
  for (unsigned s : {1u, 3u}) {
    unsigned group = s + 1;
    rb.write(group, 0, 0xFFFFFFF0);
    rb.read(group, 0, 0, "mode 0xfffffff0");
    rb.read(group, 10, streams[s].fields[10], "pointer as written once affine");
    rb.read(group, 11, streams[s].fields[1] & 0x3FFFF, "affine next address");
  }

  // DMA STAGING
  for (unsigned field = 0; field <= 6; ++field) {
    uint32_t value = wide_odd(h);
    if (field % 2) rb.write_register(5, field, value);
    else rb.write(5, field, value);
    rb.read(5, field, value, hex(value));
  }

  // ACTIVE SLOT
  rb.read(6, 0, 0, "active slot");

  // CSR WALK
  // END is not above FIRST, so the walks started below have no rows and
  // read nothing, and the misaligned bases are never used.
  uint32_t walk[6] = {};
  for (unsigned field = 1; field <= 3; ++field) walk[field] = wide_odd(h) | 0x00030000;
  uint32_t first = 0x100 + static_cast<uint32_t>(h.rng() % 0xFE00);
  walk[4] = 0xBEEF0000 | first;
  walk[5] = 0xCAFE0000 | static_cast<uint32_t>(h.rng() % first);
  for (unsigned field = 1; field <= 5; ++field) {
    if (field % 2) rb.write(7, field, walk[field]);
    else rb.write_register(7, field, walk[field]);
    rb.read(7, field, as_written(7, field, walk[field]), hex(walk[field]));
  }
  rb.read(7, 0, 0, "mode after reset");

  const uint32_t walk_modes[5] = {0xFFFFFFFD, 0x00000003, 0x7FFFFFFE, 0xFFFFFFFF, 0xFFFFFFFC};
  for (uint32_t mode : walk_modes) {
    uint32_t kept = as_written(7, 0, mode);
    rb.write(7, 0, mode);
    rb.read(7, 0, kept, "mode " + hex(mode));
    for (unsigned field = 1; field <= 5; ++field)
      rb.read(7, field, as_written(7, field, walk[field]), "after mode " + hex(mode));

    // Status and positions are read only while no walk is running, because
    // a started walk's status is known only after a pop.
    if (kept == 0 || kept == 3) {
      rb.read(7, 6, 0, "status after mode " + hex(mode));
      for (unsigned field = 7; field <= 9; ++field) rb.read(7, field, 0, "queue position after mode " + hex(mode));
    }
  }

  // JACC
  const uint32_t shapes[3] = {0xFFFFFFFF, 0x12345676, 0xFFFFFFFD};
  for (uint32_t shape : shapes) {
    rb.write(8, 0, shape);
    rb.read(8, 0, as_written(8, 0, shape), "block shape " + hex(shape));
  }
  const uint32_t statuses[3] = {0xFFFFFFFE, 0x80000001, 0xFFFFFFFC};
  for (uint32_t status : statuses) {
    rb.write_register(8, 1, status);
    rb.read(8, 1, as_written(8, 1, status), "status " + hex(status));
  }

  // Leave the FP and JACC groups as after reset.
  rb.write(0, 0, 0);
  rb.write(0, 1, 0);
  rb.write(8, 0, 0);
  p.s0(done()).end();
  p.finish();

  h.done_events = 0;
  if (!h.load_program(0, p.origin(), p.words())) return false;
  if (!check_program(h, 100000, 0, p.origin())) return false;
  if (!h.write32(kRegIrqStatus, 0x7F) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  rb.attach(h);
  if (!h.start_kernel(0, p.origin())) return false;
  if (!h.wait_irq(50000)) return h.fail("config_readback: no interrupt");
  uint32_t irq = 0;
  if (!h.read32(kRegIrqStatus, irq)) return false;
  if (irq & kIrqFault) return h.fail("config_readback: faulted, cause " + std::to_string(h.last_fault_cause));
  if (!h.finish_kernel()) return false;
  return rb.compare(h);
}

RegisterTest register_config_readback("config_readback", config_readback);

}  // namespace tb
