#include <cstdio>

#include "host_checks.h"
#include "preempt_common.h"

namespace tb {

using namespace pds::assembler;

namespace {

constexpr uint32_t kLongEntry = 0x000;
constexpr uint32_t kShortEntry = 0x100;
constexpr uint32_t kIllegalEntry = 0x200;
constexpr uint32_t kMediumEntry = 0x300;
constexpr uint32_t kSpareWord = 0x1F00;       // past every program
constexpr uint32_t kVmProbe = 0x100;          // vector memory word an alias could reach

struct RegisterValue {
  uint32_t address;
  uint32_t mask;
  uint32_t value;
  const char* name;
};

// Reset values of the control and status registers. Where the
// specification gives no reset column, only the bits that "every register
// and queue idle" fixes are compared.
std::vector<RegisterValue> reset_values() {
  std::vector<RegisterValue> values = {
      {kRegId, ~0u, 0x50445350, "ID"},
      {kRegVersion, ~0u, 0x00010000, "VERSION"},
      {kRegStatus, ~0u, 0, "STATUS"},
      {kRegEntry0, ~0u, 0, "ENTRY0"},
      {kRegEntry1, ~0u, 0, "ENTRY1"},
      {kRegNext, 0x2, 0, "NEXT queued"},
      {kRegIrqStatus, ~0u, 0, "IRQ_STATUS"},
      {kRegIrqEnable, ~0u, 0, "IRQ_ENABLE"},
      {kRegErrStatus, ~0u, 0, "ERR_STATUS"},
      {kRegFaultPc, ~0u, 0, "FAULT_PC"},
      {kRegRefusedAddress, ~0u, 0, "REFUSED_ADDR"},
      {kRegCtxStatus, 0x4, 0, "CTX_STATUS switch in progress"},
      {kRegBp0 + 0x0, ~0u, 0, "BP0"},
      {kRegBp0 + 0x4, ~0u, 0, "BP1"},
      {kRegBp0 + 0x8, ~0u, 0, "BP2"},
      {kRegBp0 + 0xC, ~0u, 0, "BP3"},
      {kDmaCtrl, 0x1, 0, "DMA_CTRL QUIESCE"},
      {kDmaStatus, 0x1, 1, "DMA_STATUS IDLE"},
  };
  for (unsigned channel = 0; channel < 4; ++channel)
    values.push_back({channel_register(channel, kChannelStatus), 0xF, 0, "DMA channel STATUS queue, running and error"});
  return values;
}

void check_reset_values(HostChecks& c, const std::string& when) {
  for (const RegisterValue& r : reset_values()) c.expect_read(r.address, r.mask, r.value, when + ", " + r.name);
}

// Staging registers of every channel, different values per channel so that
// a channel that aliases another is seen.
std::vector<RegisterValue> staging_values() {
  std::vector<RegisterValue> values;
  for (uint32_t channel = 0; channel < 4; ++channel) {
    const uint32_t fields[7] = {0x80012340u | channel << 20, 0x1230u + 0x1000 * (channel + 1), 0xFFF0u - 0x10 * channel,
                                0xFFFFu - channel,          0x1230u + 0x10 * channel,          0x2340u + 0x10 * channel,
                                channel & 3};
    const char* names[7] = {"AXI_ADDR", "VM_ADDR", "ROW_LEN", "ROWS", "AXI_PITCH", "VM_PITCH", "FLAGS"};
    for (uint32_t k = 0; k < 7; ++k) values.push_back({channel_register(channel, 4 * k), ~0u, fields[k], names[k]});
  }
  return values;
}

std::vector<uint32_t> long_kernel() {
  Program p;
  p.set_origin(kLongEntry);
  Label outer, inner;
  p.s0(addi(r1, r0, 0)).end();
  p.s0(loopi(1, 200, outer)).end();
  p.s0(loopi(0, 250, inner)).end();
  p.bind(inner);
  p.s0(addi(r1, r1, 1)).end();
  p.bind(outer);
  p.s0(addi(r2, r1, 0)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

std::vector<uint32_t> medium_kernel() {
  Program p;
  p.set_origin(kMediumEntry);
  Label last;
  p.s0(loopi(0, 400, last)).end();
  p.bind(last);
  p.s0(addi(r1, r0, 1)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

std::vector<uint32_t> short_kernel() {
  Program p;
  p.set_origin(kShortEntry);
  p.s0(addi(r1, r0, 3)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

std::vector<uint32_t> illegal_kernel() {
  Program p;
  p.set_origin(kIllegalEntry);
  p.s0(addi(r1, r0, 3)).end();
  p.bundle().put(raw(S0, 0x3F, 0)).end();
  p.s0(done()).end();
  p.finish();
  return p.words();
}

bool wait_idle(Harness& h, uint64_t limit) {
  uint32_t status = 0;
  return wait_status(h, kStatusRunning | kStatusHalted, 0, limit, status);
}

// Each address answers SLVERR to a write and a read, sets ERR_STATUS bit 2
// each time and changes nothing, also where a decoder that drops an address
// bit would land on a register, a bank word or a vector-memory word.
bool unmapped_sweep(Harness& h, HostChecks& c, const std::vector<uint32_t>& addresses, const std::string& kind) {
  std::vector<uint32_t> probe = {0x5A5A0000, 0x5A5A0004};
  if (!h.write_vm(kVmProbe, probe)) return false;
  std::vector<RegisterValue> snapshot = staging_values();
  snapshot.push_back({kRegEntry0, ~0u, 0, "ENTRY0"});
  snapshot.push_back({kRegEntry1, ~0u, 0, "ENTRY1"});
  snapshot.push_back({kRegIrqEnable, ~0u, 0, "IRQ_ENABLE"});
  for (uint32_t bp = 0; bp < 4; ++bp) snapshot.push_back({kRegBp0 + 4 * bp, ~0u, 0, "BP"});
  snapshot.push_back({kPageBase, ~0u, 0, "shadow page 0 group 0 field 0"});
  snapshot.push_back({kBank0Base, ~0u, 0, "bank 0 word 0"});
  snapshot.push_back({kBank0Base + 0x100, ~0u, 0, "bank 0 word 0x40"});
  snapshot.push_back({kBank1Base + 0x100, ~0u, 0, "bank 1 word 0x40"});
  snapshot.push_back({kVmBase + kVmProbe, ~0u, 0, "vector memory probe"});
  snapshot.push_back({kVmBase, ~0u, 0, "vector memory word 0"});
  for (RegisterValue& r : snapshot) r.value = c.read_value(r.address);
  for (uint32_t address : addresses) {
    const std::string where = kind + " " + hex_text(address);
    c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");
    c.expect_write(address, 0xFFFFFFFF, kRespSlverr, where);
    c.expect_read(kRegErrStatus, kErrUnmapped, kErrUnmapped, where + " write, ERR_STATUS unmapped bit");
    c.expect_write(kRegErrStatus, kErrUnmapped, kRespOkay, "ERR_STATUS clear");
    c.expect_read_resp(address, kRespSlverr, where);
    c.expect_read(kRegErrStatus, kErrUnmapped, kErrUnmapped, where + " read, ERR_STATUS unmapped bit");
  }
  for (const RegisterValue& r : snapshot)
    c.expect_read(r.address, ~0u, r.value, std::string(r.name) + " after the " + kind + " writes");
  c.expect_read(kRegIrqStatus, ~0u, 0, "IRQ_STATUS after the " + kind + " accesses");
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");
  return !h.failed();
}

// Register map, read-write, read-only and write-only registers, strobes,
// W1C bits, irq_o, unmapped addresses, refused run control and bank
// accesses, the halted bit and reset. The model has no host register map,
// so every expected value here is taken from the specification's text and
// the lock-step engine is off.
bool host_registers(Harness& h) {
  h.lockstep_enabled = false;
  HostChecks c(h);

  // RESET VALUES AT POWER-UP
  check_reset_values(c, "after power-up reset");

  // PROGRAMS
  if (!h.load_program(0, kLongEntry, long_kernel()) || !h.load_program(0, kShortEntry, short_kernel()) ||
      !h.load_program(0, kIllegalEntry, illegal_kernel()) || !h.load_program(0, kMediumEntry, medium_kernel()) ||
      !h.load_program(1, kShortEntry, short_kernel())) {
    return false;
  }

  // READ-WRITE REGISTERS
  c.expect_write(kRegEntry0, 0xFFFFFFFF, kRespOkay, "ENTRY0");
  c.expect_read(kRegEntry0, 0x1FFF, 0x1FFF, "ENTRY0 all ones");
  c.expect_write(kRegEntry0, 0x1234, kRespOkay, "ENTRY0");
  c.expect_write(kRegEntry1, 0x0ABC, kRespOkay, "ENTRY1");
  c.expect_read(kRegEntry0, 0x1FFF, 0x1234, "ENTRY0");
  c.expect_read(kRegEntry1, 0x1FFF, 0x0ABC, "ENTRY1");
  c.expect_write(kRegIrqEnable, 0xFFFFFFFF, kRespOkay, "IRQ_ENABLE");
  c.expect_read(kRegIrqEnable, kIrqAll, kIrqAll, "IRQ_ENABLE all ones");
  for (unsigned bp = 0; bp < 4; ++bp) c.expect_write(kRegBp0 + 4 * bp, 0x80000000u | (0x0A0 + bp), kRespOkay, "BP");
  for (unsigned bp = 0; bp < 4; ++bp)
    c.expect_read(kRegBp0 + 4 * bp, 0x80001FFF, 0x80000000u | (0x0A0 + bp), "BP" + std::to_string(bp));
  for (const RegisterValue& r : staging_values()) c.expect_write(r.address, r.value, kRespOkay, r.name);
  for (const RegisterValue& r : staging_values()) c.expect_read(r.address, r.mask, r.value, std::string("staging ") + r.name);

  // PARTIAL STROBES
  c.expect_write(kRegEntry0, 0xFFFFFF55, kRespOkay, "ENTRY0 byte 0", 0x1);
  c.expect_read(kRegEntry0, 0x1FFF, 0x1255, "ENTRY0 after a byte-0 write");
  c.expect_write(kRegEntry1, 0x00001F00, kRespOkay, "ENTRY1 byte 1", 0x2);
  c.expect_read(kRegEntry1, 0x1FFF, 0x1FBC, "ENTRY1 after a byte-1 write");
  c.expect_write(kRegIrqEnable, kIrqAll, kRespOkay, "IRQ_ENABLE");
  c.expect_write(kRegIrqEnable, 0, kRespOkay, "IRQ_ENABLE byte 1", 0x2);
  c.expect_read(kRegIrqEnable, kIrqAll, 0x0FF, "IRQ_ENABLE after a byte-1 write of zero");
  c.expect_write(kRegIrqEnable, 0x100, kRespOkay, "IRQ_ENABLE byte 0", 0x1);
  c.expect_read(kRegIrqEnable, kIrqAll, 0x000, "IRQ_ENABLE after a byte-0 write of zero");
  c.expect_write(kRegIrqEnable, 0x100, kRespOkay, "IRQ_ENABLE byte 1", 0x2);
  c.expect_read(kRegIrqEnable, kIrqAll, 0x100, "IRQ_ENABLE after a byte-1 write");
  c.expect_write(kRegBp0, 0, kRespOkay, "BP0 byte 3", 0x8);
  c.expect_read(kRegBp0, 0x80001FFF, 0x0A0, "BP0 after clearing the enable byte");
  c.expect_write(kRegBp0, 0x80001100, kRespOkay, "BP0 bytes 1 and 3", 0xA);
  c.expect_read(kRegBp0, 0x80001FFF, 0x800011A0, "BP0 after a write of bytes 1 and 3");
  c.expect_write(channel_register(2, 0x00), 0x11223340, kRespOkay, "channel 2 AXI_ADDR");
  c.expect_write(channel_register(2, 0x00), 0x00AA0000, kRespOkay, "channel 2 AXI_ADDR byte 2", 0x4);
  c.expect_read(channel_register(2, 0x00), ~0u, 0x11AA3340, "channel 2 AXI_ADDR after a byte-2 write");
  c.expect_write(channel_register(1, 0x04), 0x12340, kRespOkay, "channel 1 VM_ADDR");
  c.expect_write(channel_register(1, 0x04), 0x00000500, kRespOkay, "channel 1 VM_ADDR byte 1", 0x2);
  c.expect_read(channel_register(1, 0x04), ~0u, 0x10540, "channel 1 VM_ADDR after a byte-1 write");
  c.expect_write(kRegIrqEnable, 0, kRespOkay, "IRQ_ENABLE");
  for (unsigned bp = 0; bp < 4; ++bp) c.expect_write(kRegBp0 + 4 * bp, 0, kRespOkay, "BP");
  if (h.failed()) return false;

  // WRITE AND READ IN ONE CYCLE
  // The write is served first, so the read returns the new value.
  eager_host(h);
  const RegisterValue together[] = {
      {kRegEntry1, 0x1FFF, 0x0777, "ENTRY1"},
      {kRegIrqEnable, kIrqAll, 0x155, "IRQ_ENABLE"},
      {kRegBp0 + 0x8, 0x80001FFF, 0x80000321, "BP2"},
      {channel_register(3, 0x04), ~0u, 0x2F3C0, "channel 3 VM_ADDR"},
      {kVmBase + 0x200, ~0u, 0xC0FFEE11, "vector-memory word"},
      {kBank1Base + 4 * (kSpareWord + 2), ~0u, 0x0BADCAFE, "bank 1 word"},
  };
  for (const RegisterValue& r : together) {
    auto write = h.host.write(r.address, r.value);
    auto read = h.host.read(r.address);
    if (!h.run_until([&] { return write->complete && read->complete; }, 2000, std::string("write and read of ") + r.name)) {
      return false;
    }
    c.expect(write->issued_at == read->issued_at, std::string("write and read of ") + r.name + " not raised together");
    c.expect(write->resp == kRespOkay && read->resp == kRespOkay, std::string("write and read of ") + r.name + " answered " +
                                                                     std::to_string(write->resp) + " and " + std::to_string(read->resp));
    c.expect((read->data & r.mask) == (r.value & r.mask), std::string("read of ") + r.name + " raised with its write returned " +
                                                             hex_text(read->data) + ", expected " + hex_text(r.value));
  }
  h.host.configure(HostConfig());
  c.expect_write(kRegIrqEnable, 0, kRespOkay, "IRQ_ENABLE");
  c.expect_write(kRegBp0 + 0x8, 0, kRespOkay, "BP2");

  // PROGRAM BANKS: STROBES WHILE IDLE
  const uint32_t bank_word = 0x11223344;
  c.expect_write(kBank1Base + 4 * kSpareWord, bank_word, kRespOkay, "bank 1 spare word");
  c.expect_write(kBank1Base + 4 * kSpareWord, 0xAABBCCDD, kRespOkay, "bank 1 spare word bytes 0 and 2", 0x5);
  c.expect_read(kBank1Base + 4 * kSpareWord, ~0u, 0x11BB33DD, "bank 1 word after a write of bytes 0 and 2");
  c.expect_write(kBank1Base + 4 * (kSpareWord + 1), 0x01020304, kRespOkay, "bank 1 next word");
  c.expect_read(kBank1Base + 4 * (kSpareWord + 1), ~0u, 0x01020304, "bank 1 word beside the partial write");

  // READ-ONLY REGISTERS
  // The response to a write is not specified, only that it has no effect.
  const RegisterValue read_only[] = {
      {kRegId, ~0u, 0x50445350, "ID"},         {kRegVersion, ~0u, 0x00010000, "VERSION"},
      {kRegStatus, ~0u, 0, "STATUS"},          {kRegFaultPc, ~0u, 0, "FAULT_PC"},
      {kRegRefusedAddress, ~0u, 0, "REFUSED_ADDR"}, {kRegCtxStatus, ~0u, 0, "CTX_STATUS"},
      {channel_register(0, kChannelErrorAddress), ~0u, 0, "channel 0 ERR_ADDR"},
  };
  for (const RegisterValue& r : read_only) {
    uint32_t before = c.read_value(r.address);
    auto access = c.write(r.address, 0xFFFFFFFF);
    std::printf("host_registers: write to read-only %s answered resp %u\n", r.name, access->resp);
    c.expect_read(r.address, ~0u, before, std::string("read-only ") + r.name + " after a write of all ones");
  }
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");

  // WRITE-ONLY REGISTERS
  // A read may answer anything, but must not start, step or push.
  uint32_t channel_before = c.read_value(channel_register(3, kChannelStatus));
  const uint32_t write_only[] = {kRegStart, kRegDbgCtrl, kRegPreempt, channel_register(3, kChannelPush)};
  for (uint32_t address : write_only) {
    auto access = c.read(address);
    std::printf("host_registers: read of write-only %s answered resp %u data %s\n", hex_text(address).c_str(),
                access->resp, hex_text(access->data).c_str());
  }
  h.run(200);
  c.expect_read(kRegStatus, kStatusRunning | kStatusHalted, 0, "STATUS after reads of START and DBG_CTRL");
  c.expect(h.issues == 0, "bundles issued after reads of the write-only registers");
  c.expect_read(channel_register(3, kChannelStatus), ~0u, channel_before, "channel 3 STATUS after a read of PUSH");
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");

  c.expect_write(kRegIrqStatus, 0xFFFFFFFF, kRespOkay, "IRQ_STATUS clear");

  // UNMAPPED ADDRESSES
  // Between the windows, above the vector-memory window, and past the two
  // shadow pages.
  c.expect_write(kRegIrqStatus, 0xFFFFFFFF, kRespOkay, "IRQ_STATUS clear");
  if (!unmapped_sweep(h, c, {0x00300, 0x00FFC, 0x02000, 0x07FFC, 0x0A000, 0x0FF00, 0x20000, 0x20100, 0x28000, 0x3FFFC,
                             0x80000, 0x80100, 0x90000, 0xC0100, 0xFFFFC},
                      "unmapped address")) {
    return false;
  }

  // RUN CONTROL WHILE IDLE
  // NEXT is refused, resume, step and abort are ignored, and a halt
  // request has no effect on the next kernel.
  c.expect_write(kRegNext, 0x3, kRespSlverr, "NEXT while idle");
  c.expect_read(kRegErrStatus, kErrRunControlRefused, kErrRunControlRefused, "ERR_STATUS after NEXT while idle");
  c.expect_read(kRegNext, 0x2, 0, "NEXT after the refused write");
  for (uint32_t pulse : {kDbgResume, kDbgStep, kDbgAbort, kDbgHalt}) {
    auto access = c.write(kRegDbgCtrl, pulse);
    std::printf("host_registers: DBG_CTRL %s while idle answered resp %u\n", hex_text(pulse).c_str(), access->resp);
  }
  h.run(100);
  c.expect(h.issues == 0, "bundles issued after DBG_CTRL pulses while idle");
  c.expect_read(kRegStatus, 0xFFFF, 0, "STATUS after DBG_CTRL pulses while idle");
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");
  c.expect_write(kRegIrqStatus, 0xFFFFFFFF, kRespOkay, "IRQ_STATUS clear");

  // A KERNEL RUNS TO DONE AFTER THE IDLE HALT REQUEST
  // A kernel that halts instead is released, so that the later sections run.
  if (!h.start_kernel(0, kShortEntry)) return false;
  for (uint64_t k = 0; k < 2000 && h.done_events == 0 && !h.failed(); ++k) h.step();
  if (!c.expect(h.done_events == 1, "the kernel started after a halt request written while idle did not end")) {
    c.write(kRegDbgCtrl, kDbgResume);
    if (!h.run_until([&] { return h.done_events == 1; }, 2000, "the short kernel's done after a resume")) return false;
  }
  h.run(20);
  c.expect_read(kRegIrqStatus, kIrqAll, kIrqDone, "IRQ_STATUS after a kernel started behind an idle halt request");
  c.expect_read(kRegStatus, kStatusRunning | kStatusHalted, 0, "STATUS after the short kernel");

  // NEXT WITHDRAWN
  // A NEXT write with bit 1 clear removes the queued start, so the core is
  // idle after the kernel's done.
  c.expect_write(kRegEntry1, kShortEntry, kRespOkay, "ENTRY1");
  uint64_t dones = h.done_events;
  if (!h.start_kernel(0, kMediumEntry)) return false;
  c.expect_write(kRegNext, 0x2, kRespSlverr, "NEXT queuing the running slot");
  c.expect_write(kRegNext, 0x3, kRespOkay, "NEXT queuing slot 1");
  c.expect_write(kRegNext, 0x1, kRespOkay, "NEXT with bit 1 clear");
  c.expect_read(kRegNext, 0x2, 0, "NEXT after the queued start was removed");
  if (!h.run_until([&] { return h.done_events > dones; }, 5000, "the medium kernel's done")) return false;
  uint64_t at_done = h.issues;
  h.run(200);
  c.expect(h.done_events == dones + 1 && h.issues == at_done, "slot 1 started after its queued start was removed");
  c.expect_read(kRegStatus, kStatusRunning | kStatusHalted, 0, "STATUS after the medium kernel's done");
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");
  c.expect_write(kRegIrqStatus, kIrqAll & ~kIrqDone, kRespOkay, "IRQ_STATUS clear except done");

  // W1C AND IRQ_O
  // Sets done (already), DMA descriptor refused and DMA descriptor done.
  unsigned code = 0;
  unsigned resp = c.push(2, {0x86000000, 0x30000, 0, 1, 0, 0, 0}, code);
  c.expect(resp == kRespSlverr && code == 3, "push with ROW_LEN 0: resp " + std::to_string(resp) + " code " + std::to_string(code));
  resp = c.push(2, {0x86000000, 0x30000, 16, 1, 0, 0, 0}, code);
  c.expect(resp == kRespOkay && code == 0, "push of 16 bytes: resp " + std::to_string(resp) + " code " + std::to_string(code));
  if (!wait_channel_idle(h, 2, 5000)) return false;
  const uint32_t set_bits = kIrqDone | kIrqDescriptorDone | kIrqDescriptorRefused;
  c.expect_read(kRegIrqStatus, ~0u, set_bits, "IRQ_STATUS with done, descriptor done and descriptor refused");
  auto irq_level = [&](uint32_t enable, bool expected, const std::string& what) {
    c.expect_write(kRegIrqEnable, enable, kRespOkay, "IRQ_ENABLE");
    h.run(2);
    c.expect(h.top_irq() == expected, "irq_o " + std::string(h.top_irq() ? "high" : "low") + " with IRQ_ENABLE " +
                                          hex_text(enable) + ", " + what);
  };
  irq_level(0, false, "nothing enabled");
  irq_level(~set_bits & kIrqAll, false, "only bits that are clear enabled");
  irq_level(0xFFFFFE00, false, "only reserved bits enabled");
  for (uint32_t bit : {kIrqDone, kIrqDescriptorDone, kIrqDescriptorRefused}) irq_level(bit, true, "one set bit enabled");
  irq_level(kIrqDescriptorRefused, true, "descriptor refused enabled");
  c.expect_write(kRegIrqStatus, 0, kRespOkay, "IRQ_STATUS write of zero");
  c.expect_read(kRegIrqStatus, ~0u, set_bits, "IRQ_STATUS after a write of zero");
  c.expect_write(kRegIrqStatus, ~kIrqAll, kRespOkay, "IRQ_STATUS write of reserved bits");
  c.expect_read(kRegIrqStatus, ~0u, set_bits, "IRQ_STATUS after a write of the reserved bits");
  c.expect_write(kRegIrqStatus, kIrqDescriptorDone, kRespOkay, "IRQ_STATUS clear of bit 4");
  c.expect_read(kRegIrqStatus, ~0u, kIrqDone | kIrqDescriptorRefused, "IRQ_STATUS after clearing bit 4");
  c.expect(h.top_irq(), "irq_o low with bit 6 still set and enabled");
  c.expect_write(kRegIrqStatus, kIrqAll, kRespOkay, "IRQ_STATUS byte 1 clear", 0x2);
  c.expect_read(kRegIrqStatus, ~0u, kIrqDone | kIrqDescriptorRefused, "IRQ_STATUS after a byte-1 clear");
  c.expect_write(kRegIrqStatus, kIrqDescriptorRefused, kRespOkay, "IRQ_STATUS clear of bit 6");
  h.run(2);
  c.expect(!h.top_irq(), "irq_o high after the enabled bit was cleared");
  c.expect_read(kRegIrqStatus, ~0u, kIrqDone, "IRQ_STATUS after clearing bit 6");
  irq_level(kIrqAll, true, "every bit enabled with done set");
  c.expect_write(kRegIrqStatus, kIrqDone, kRespOkay, "IRQ_STATUS clear of bit 0");
  h.run(2);
  c.expect(!h.top_irq(), "irq_o high with IRQ_STATUS clear");

  // ERR_STATUS W1C
  c.expect_write(kRegNext, 0x2, kRespSlverr, "NEXT while idle");
  c.expect_write(0x02000, 0, kRespSlverr, "unmapped write");
  const uint32_t errors = kErrRunControlRefused | kErrUnmapped;
  c.expect_read(kRegErrStatus, 0xFF, errors, "ERR_STATUS with run control and unmapped bits");
  c.expect_write(kRegErrStatus, 0, kRespOkay, "ERR_STATUS write of zero");
  c.expect_read(kRegErrStatus, 0xFF, errors, "ERR_STATUS after a write of zero");
  c.expect_write(kRegErrStatus, kErrRunControlRefused, kRespOkay, "ERR_STATUS clear of bit 1");
  c.expect_read(kRegErrStatus, 0xFF, kErrUnmapped, "ERR_STATUS after clearing bit 1");
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");
  c.expect_write(kRegIrqEnable, kIrqDone | kIrqFault, kRespOkay, "IRQ_ENABLE");
  if (h.failed()) return false;

  // RUNNING KERNEL
  h.done_events = 0;
  if (!h.start_kernel(0, kLongEntry)) return false;
  if (!h.run_until([&] { return h.issues > 50; }, 2000, "the long kernel's first bundles")) return false;
  c.expect_read(kRegStatus, kStatusRunning | kStatusHalted | 0x4, kStatusRunning, "STATUS while the long kernel runs");
  c.expect_write(kRegStart, 1, kRespSlverr, "START while running");
  c.expect_read(kRegErrStatus, 0xFF, kErrRunControlRefused, "ERR_STATUS after START while running");
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");
  for (uint32_t pulse : {kDbgResume, kDbgStep, kDbgAbort}) {
    uint64_t before = h.issues;
    auto access = c.write(kRegDbgCtrl, pulse);
    std::printf("host_registers: DBG_CTRL %s while running answered resp %u\n", hex_text(pulse).c_str(), access->resp);
    h.run(60);
    c.expect(h.issues > before + 30, "kernel stopped issuing after DBG_CTRL " + hex_text(pulse) + " while running");
    c.expect_read(kRegStatus, kStatusRunning | kStatusHalted, kStatusRunning,
                  "STATUS after DBG_CTRL " + hex_text(pulse) + " while running");
  }

  // BANK ACCESSES WHILE RUNNING
  // A read of the running bank answers SLVERR and sets no status bit. A
  // write is refused with ERR_STATUS bit 0, IRQ_STATUS bit 3 and
  // REFUSED_ADDR. The other bank takes partial writes.
  c.expect_write(kRegIrqStatus, 0xFFFFFFFF, kRespOkay, "IRQ_STATUS clear");
  c.expect_read_resp(kBank0Base + 4 * kSpareWord, kRespSlverr, "read of the running bank");
  c.expect_read(kRegErrStatus, ~0u, 0, "ERR_STATUS after a read of the running bank");
  c.expect_read(kRegIrqStatus, ~0u, 0, "IRQ_STATUS after a read of the running bank");
  const uint32_t refused_address = kBank0Base + 4 * kSpareWord + 8;
  c.expect_write(refused_address, 0x12345678, kRespSlverr, "write to the running bank");
  c.expect_read(kRegErrStatus, 0xFF, kErrBankRefused, "ERR_STATUS after a write to the running bank");
  c.expect_read(kRegIrqStatus, ~0u, kIrqHostRefused, "IRQ_STATUS after a write to the running bank");
  c.expect_read(kRegRefusedAddress, ~0u, refused_address, "REFUSED_ADDR after a write to the running bank");
  c.expect_write(kBank0Base + 4 * kSpareWord + 12, 0xFF, kRespSlverr, "partial write to the running bank", 0x1);
  c.expect_read(kRegRefusedAddress, ~0u, refused_address + 4, "REFUSED_ADDR after a partial write to the running bank");
  c.expect_write(kBank1Base + 4 * kSpareWord, 0x00EE0000, kRespOkay, "bank 1 byte 2 while bank 0 runs", 0x4);
  c.expect_read(kBank1Base + 4 * kSpareWord, ~0u, 0x11EE33DD, "bank 1 word after a byte-2 write while bank 0 runs");
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");
  c.expect_write(kRegIrqStatus, 0xFFFFFFFF, kRespOkay, "IRQ_STATUS clear");
  if (h.failed()) return false;

  // HALTED BIT
  // Set once per halt. A clear written while halted holds until the next
  // halt, here the one after a single step.
  uint32_t status = 0;
  c.expect_write(kRegDbgCtrl, kDbgHalt, kRespOkay, "halt request");
  if (!wait_status(h, kStatusHalted, kStatusHalted, 2000, status)) return false;
  h.run(20);
  c.expect_read(kRegIrqStatus, kIrqAll, kIrqHalted, "IRQ_STATUS after the halt request");
  c.expect_write(kRegIrqStatus, kIrqHalted, kRespOkay, "IRQ_STATUS clear of the halted bit");
  h.run(300);
  c.expect_read(kRegIrqStatus, kIrqAll, 0, "IRQ_STATUS 300 cycles after the halted bit was cleared while halted");
  c.expect_write(kRegDbgCtrl, kDbgHalt, kRespOkay, "second halt request while halted");
  h.run(50);
  c.expect_read(kRegIrqStatus, kIrqAll, 0, "IRQ_STATUS after a second halt request while halted");
  c.expect_read_resp(kBank0Base + 4 * kSpareWord, kRespSlverr, "read of the halted kernel's bank");
  c.expect_write(kBank0Base + 4 * kSpareWord, 0, kRespSlverr, "write to the halted kernel's bank");
  c.expect_read(kRegErrStatus, 0xFF, kErrBankRefused, "ERR_STATUS after a write to the halted kernel's bank");
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");
  c.expect_write(kRegIrqStatus, 0xFFFFFFFF, kRespOkay, "IRQ_STATUS clear");
  uint64_t before_step = h.issues;
  c.expect_write(kRegDbgCtrl, kDbgStep, kRespOkay, "single step");
  if (!h.run_until([&] { return h.issues > before_step; }, 500, "the stepped bundle")) return false;
  if (!wait_status(h, kStatusHalted, kStatusHalted, 500, status)) return false;
  h.run(20);
  c.expect(h.issues == before_step + 1, std::to_string(h.issues - before_step) + " bundles issued by one step");
  c.expect_read(kRegIrqStatus, kIrqAll, kIrqHalted, "IRQ_STATUS after the step");

  // ABORT
  // The abort clears NEXT, so the queued slot does not start.
  c.expect_write(kRegEntry1, kShortEntry, kRespOkay, "ENTRY1");
  c.expect_write(kRegNext, 0x3, kRespOkay, "NEXT queuing slot 1 while slot 0 is halted");
  c.expect_read(kRegNext, 0x3, 0x3, "NEXT after queuing slot 1");
  c.expect_write(kRegDbgCtrl, kDbgAbort, kRespOkay, "abort while halted");
  if (!wait_idle(h, 500)) return false;
  uint64_t after_abort = h.issues;
  h.run(100);
  c.expect_read(kRegNext, 0x2, 0, "NEXT after the abort");
  c.expect_read(kRegStatus, kStatusRunning | kStatusHalted, 0, "STATUS 100 cycles after the abort");
  c.expect(h.issues == after_abort, "bundles issued after the abort");
  c.expect(h.done_events == 0, "done after the abort");
  c.expect_write(kBank0Base + 4 * kSpareWord, 0x600DF00D, kRespOkay, "write to bank 0 once idle");
  c.expect_read(kBank0Base + 4 * kSpareWord, ~0u, 0x600DF00D, "bank 0 word once idle");
  c.expect_write(kRegIrqStatus, 0xFFFFFFFF, kRespOkay, "IRQ_STATUS clear");

  // FAULT
  // A fault halts without the halted bit.
  if (!h.start_kernel(0, kIllegalEntry)) return false;
  if (!h.run_until([&] { return h.fault_events == 1; }, 2000, "the illegal bundle")) return false;
  h.run(20);
  c.expect_read(kRegIrqStatus, kIrqAll, kIrqFault, "IRQ_STATUS after a fault");
  c.expect_read(kRegStatus, kStatusHalted | kStatusFaulted, kStatusHalted | kStatusFaulted, "STATUS after a fault");
  c.expect_read(kRegFaultPc, 0x1FFF, kIllegalEntry + 1, "FAULT_PC");
  c.expect_read(kRegErrStatus, 0xF00, 4u << 8, "ERR_STATUS cause of the reserved S0 opcode");
  c.expect_write(kRegDbgCtrl, kDbgAbort, kRespOkay, "abort after the fault");
  if (!wait_idle(h, 500)) return false;
  if (h.failed()) return false;

  // RESET WITH EVERY REGISTER WRITTEN
  // Leaves written registers, set status bits and a refused address behind,
  // then checks the reset values again and that the banks kept their words.
  c.expect_write(kRegEntry0, 0x1FFF, kRespOkay, "ENTRY0");
  c.expect_write(kRegEntry1, 0x1FFF, kRespOkay, "ENTRY1");
  c.expect_write(kRegIrqEnable, kIrqAll, kRespOkay, "IRQ_ENABLE");
  for (unsigned bp = 0; bp < 4; ++bp) c.expect_write(kRegBp0 + 4 * bp, 0x80001234, kRespOkay, "BP");
  c.expect_write(kDmaCtrl, 1, kRespOkay, "DMA_CTRL");
  c.expect_write(0x02000, 0, kRespSlverr, "unmapped write");
  resp = c.push(1, {0x86000000, 0x3C000, 16, 1, 0, 0, 0}, code);
  c.expect(resp == kRespSlverr && code == 2, "push into the context area: resp " + std::to_string(resp) + " code " +
                                                 std::to_string(code));
  c.expect_read(kRegErrStatus, 0xF04, 0x404, "ERR_STATUS before the reset");
  c.expect_read(kRegFaultPc, 0x1FFF, kIllegalEntry + 1, "FAULT_PC before the reset");
  if (!wait_channel_idle(h, 1, 2000)) return false;
  c.expect_read(kDmaStatus, 0x1, 1, "DMA_STATUS IDLE before the reset");
  h.reset(5);
  check_reset_values(c, "after a reset with registers written");
  c.expect_read(kBank0Base + 4 * kSpareWord, ~0u, 0x600DF00D, "bank 0 word after the reset");
  c.expect_read(kBank1Base + 4 * kSpareWord, ~0u, 0x11EE33DD, "bank 1 word after the reset");
  c.expect_read(kVmBase + kVmProbe, ~0u, 0x5A5A0000, "vector memory probe after the reset");

  return c.finish("host_registers");
}

// Offsets inside the control, DMA channel and DMA common windows that name
// no register, taken as unmapped addresses.
bool host_reserved_offsets(Harness& h) {
  h.lockstep_enabled = false;
  HostChecks c(h);
  for (const RegisterValue& r : staging_values()) c.expect_write(r.address, r.value, kRespOkay, r.name);
  c.expect_write(kRegEntry0, 0x0123, kRespOkay, "ENTRY0");
  c.expect_write(kRegEntry1, 0x0456, kRespOkay, "ENTRY1");
  c.expect_write(kRegIrqEnable, 0x0AA, kRespOkay, "IRQ_ENABLE");
  for (uint32_t bp = 0; bp < 4; ++bp) c.expect_write(kRegBp0 + 4 * bp, 0x100 + bp, kRespOkay, "BP");
  std::vector<uint32_t> control, channels, common;
  for (uint32_t offset : {0x038u, 0x03Cu, 0x044u, 0x048u, 0x04Cu}) control.push_back(offset);
  for (uint32_t offset = 0x060; offset < 0x100; offset += 4) control.push_back(offset);
  for (uint32_t channel = 0; channel < 4; ++channel)
    for (uint32_t offset = 0x28; offset < 0x40; offset += 4) channels.push_back(channel_register(channel, offset));
  for (uint32_t offset = 0x208; offset < 0x300; offset += 4) common.push_back(offset);
  if (!unmapped_sweep(h, c, control, "control register offset") ||
      !unmapped_sweep(h, c, channels, "DMA channel register offset") ||
      !unmapped_sweep(h, c, common, "DMA common register offset")) {
    return false;
  }

  // address bits 1:0 are ignored in every window
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");
  c.expect_write(channel_register(1, 0x04) + 2, 0x1234, kRespOkay, "DMA staging write, address bits 1:0 = 2");
  c.expect_read(channel_register(1, 0x04), ~0u, 0x1234, "DMA staging word after an unaligned write");
  c.expect_read(channel_register(1, 0x04) + 1, ~0u, 0x1234, "DMA staging read, address bits 1:0 = 1");
  c.expect_write(kRegEntry0 + 3, 0x0321, kRespOkay, "ENTRY0 write, address bits 1:0 = 3");
  c.expect_read(kRegEntry0, ~0u, 0x0321, "ENTRY0 after an unaligned write");
  c.expect_read(kRegErrStatus, ~0u, 0, "ERR_STATUS after unaligned accesses");

  // a write without strobes to an unmapped offset is still unmapped
  c.expect_write(channel_register(2, 0x30), 0xFFFFFFFF, kRespSlverr, "DMA reserved offset, no strobe", 0x0);
  c.expect_read(kRegErrStatus, kErrUnmapped, kErrUnmapped, "ERR_STATUS after a strobeless unmapped write");
  c.expect_write(kRegErrStatus, 0xFFFFFFFF, kRespOkay, "ERR_STATUS clear");

  // a page field write without strobes marks no group
  const uint32_t page1 = kPageBase + 0x1000;
  c.expect_read(page1 + 0xF04, 0x1FF, 0, "slot 1 PAGE_STATUS marks at the start");
  c.expect_write(page1, 0xFFFFFFFF, kRespOkay, "slot 1 page field write without strobes", 0x0);
  c.expect_read(page1 + 0xF04, 0x1FF, 0, "slot 1 PAGE_STATUS marks after a strobeless field write");
  c.expect_write(page1, 0x5, kRespOkay, "slot 1 page field write", 0x1);
  c.expect_read(page1 + 0xF04, 0x1FF, 0x1, "slot 1 PAGE_STATUS marks after a field write");
  return c.finish("host_reserved_offsets");
}

RegisterTest register_host_registers("host_registers", host_registers);
RegisterTest register_host_reserved_offsets("host_reserved_offsets", host_reserved_offsets);

}  // namespace

}  // namespace tb
