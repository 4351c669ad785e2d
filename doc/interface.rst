Pipestone-DSP interface specification
=====================================

Pipestone-DSP is a five-slot VLIW vector DSP core. It runs on one clock,
``clk_i``, with one synchronous active-low reset, ``rst_ni``. The host reaches
it through a 32-bit AXI4-Lite slave, data moves over a 128-bit AXI4 master, and
one level interrupt, ``irq_o``, reports events. This document fixes everything
that is visible at those ports and in the instruction set. The shared
definitions package (``pds_pkg``) carries the same encodings as constants, and
where the two differ this document is right.

Release 1.0 contains fetch, decode, the scalar slots, the vector register
file, the FMA and ALU slots, the Jacobian accumulator (JACC), the CSR walk
engine, the address generators, the load-store slot with its vector memory,
the DMA and the host control block with shadow configuration, the bank swap
and preemption.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - core clock, 333 MHz
   * - ``rst_ni``
     - in
     - 1
     - synchronous reset, active low, already synchronized by the SoC
   * - ``s_axil_aw{valid,ready,addr,prot}``
     - slave
     - addr 20, prot 3
     - host write address
   * - ``s_axil_w{valid,ready,data,strb}``
     - slave
     - data 32, strb 4
     - host write data
   * - ``s_axil_b{valid,ready,resp}``
     - slave
     - resp 2
     - host write response
   * - ``s_axil_ar{valid,ready,addr,prot}``
     - slave
     - addr 20, prot 3
     - host read address
   * - ``s_axil_r{valid,ready,data,resp}``
     - slave
     - data 32, resp 2
     - host read data
   * - ``m_axi_aw{valid,ready,id,addr,len,size,burst,cache,prot}``
     - master
     - id 4, addr 32, len 8, size 3, burst 2, cache 4, prot 3
     - DMA write address
   * - ``m_axi_w{valid,ready,data,strb,last}``
     - master
     - data 128, strb 16
     - DMA write data
   * - ``m_axi_b{valid,ready,id,resp}``
     - master
     - id 4, resp 2
     - DMA write response
   * - ``m_axi_ar{valid,ready,id,addr,len,size,burst,cache,prot}``
     - master
     - as AW
     - DMA read address
   * - ``m_axi_r{valid,ready,id,data,resp,last}``
     - master
     - id 4, data 128, resp 2
     - DMA read data
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

The master always drives ``size`` = 4 (16 bytes), ``burst`` = INCR,
``cache`` = 0b0011 and ``prot`` = 0. The slave ignores ``prot``.

Reset
-----

While ``rst_ni`` is low every ready output of the slave and every valid output
of the master is low, so no port accepts or starts a transfer. No transfer
writes vector memory in or after its reset cycle. The requests of the DMA, the
host window and the context engine to vector memory, and host writes to the
program banks, are held low while ``rst_ni`` is low, so a beat or write that
had not been granted before the reset cycle is never written. A vector-memory
write that was granted or issued earlier but falls due in the reset cycle is
not written either. This covers a store in its access stage, a scheduler
store, a write granted in the cycle before and standing in the bank request
registers, the write-back of a byte write and a context row. Reset
returns every register, queue and state machine to idle: both kernel slots
idle, no DMA descriptor queued or running, interrupt status and enables
cleared, rounding mode ties-to-even, FP flags clear, loop state inactive. The
program banks and the vector memory keep their contents. Scalar, vector and
predicate register contents are undefined after reset (p0 and r0 still read as
all ones and zero), and a test must write a register before reading it.

The core has one clock and one reset, so a reset of one domain alone is a
reset of the whole block. The AXI master forgets every outstanding
transaction at reset. Because responses to those transactions may still be in
the interconnect, ``rst_ni`` may be asserted alone only while the DMA is idle
(``DMA_STATUS.IDLE``, after ``DMA_CTRL.QUIESCE``). A reset during DMA traffic
must also reset the attached AXI path. The first transfer accepted after reset
ends is handled normally, including one presented in the first cycle.

``rst_ni`` may be asserted alone only while no host access is outstanding,
because a reset drops a pending write or read response without its handshake
and forgets an accepted write. A reset during a host access must also reset
the attached AXI4-Lite path.

Host address map
----------------

All host accesses are 32-bit words. Address bits 1:0 are ignored, so an
unaligned address reaches the word that holds it. ``wstrb`` is honoured in the vector-memory
window and in the program banks. Register writes with a partial strobe update
only the enabled bytes. A write to ``START``, ``NEXT``, ``PREEMPT``,
``DBG_CTRL`` or ``PAGE_CTRL`` acts only when byte 0 is enabled, and a write to
``PUSH`` pushes when any byte is enabled.

.. list-table::
   :header-rows: 1

   * - range
     - window
   * - 0x00000 to 0x000FF
     - control and status registers
   * - 0x00100 to 0x001FF
     - DMA channel registers, 0x40 bytes a channel
   * - 0x00200 to 0x002FF
     - DMA common registers
   * - 0x01000 to 0x01FFF
     - debug window (while halted)
   * - 0x08000 to 0x0FFFF
     - shadow configuration pages, 0x1000 bytes a slot
   * - 0x10000 to 0x17FFF
     - program bank 0 (32 KiB)
   * - 0x18000 to 0x1FFFF
     - program bank 1 (32 KiB)
   * - 0x40000 to 0x7FFFF
     - vector memory (256 KiB)

The slave takes one transaction at a time. When a read and a write address
arrive in the same cycle the write is served first. A write's response is
sent only after its effect is complete, so a later access always sees it.

A write to a read-only register, or to the read-only bits of a register, is
answered OKAY and has no effect. A read of a write-only register is answered
OKAY and returns 0. A write to the debug window is treated as an unmapped
access instead.

An unmapped address gives SLVERR, sets ``ERR_STATUS`` bit 2 and has no effect,
also for a write with no strobe. Every offset without a register, in any
window, is unmapped (for example control offset 0x038, DMA offsets 0x128 to
0x13C and 0x208 to 0x2FC, page offsets 0xF08 to 0xFFC, the pages of slots 2
to 7 and debug offsets without a register, read while halted).

Control and status registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields and side effects
   * - 0x000
     - ``ID``
     - RO
     - 0x50445350
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - release 1.0
   * - 0x008
     - ``START``
     - WO
     - 0
     - bit 0 slot, bit 1 fresh. Starts that slot, resuming its saved image
       if it has one and bit 1 is clear, else at its entry PC. Refused
       (SLVERR, ``ERR_STATUS`` bit 1) unless the core is idle.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - bit 0 running (from the start until the kernel ends, also while
       halted or faulted), bit 1 halted, bit 2 active slot, bit 3 faulted,
       bits 31:16 PC of the next bundle (word address)
   * - 0x010
     - ``ENTRY0``
     - RW
     - 0
     - bits 12:0 entry word address of slot 0
   * - 0x014
     - ``ENTRY1``
     - RW
     - 0
     - bits 12:0 entry word address of slot 1
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit 0 done (set by every ``done``, also one that starts a queued
       slot), bit 1 fault, bit 2 halted (breakpoint, step or halt request),
       bit 3 a refused write to a program bank or a shadow page, or a group
       refused as live when its page is applied, bit 4 DMA descriptor done,
       bit 5 DMA error, bit 6 DMA descriptor refused, bit 7 CSR walk error,
       bit 8 kernel switch done
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x028
     - ``ERR_STATUS``
     - W1C
     - 0
     - bit 0 write to running bank refused, bit 1 start, next or preempt
       refused, bit 2 unmapped access, bit 3 write to an armed page refused,
       bit 4 write to a live descriptor refused, bits 11:8 fault cause of the
       last fault
   * - 0x02C
     - ``FAULT_PC``
     - RO
     - 0
     - bits 12:0 address of the bundle that faulted
   * - 0x030
     - ``REFUSED_ADDR``
     - RO
     - 0
     - byte address of the last refused write to a program bank or a shadow
       page (a refused ``START``, ``NEXT`` or ``PREEMPT`` leaves it)
   * - 0x040
     - ``DBG_CTRL``
     - WO
     - 0
     - bit 0 halt request (held until a resume, step or abort), bit 1 resume, bit 2
       single step, bit 3 abort. Resume, step and abort are pulses and are
       ignored unless halted.
   * - 0x050 to 0x05C
     - ``BP0`` to ``BP3``
     - RW
     - 0
     - bit 31 enable, bits 12:0 bundle address. A breakpoint halts the
       core before the bundle at its address issues, with that address in
       ``STATUS``. A resume or step from there issues the bundle.

The core is idle when no kernel is running or halted and no kernel switch or
start of a queued slot is in progress. ``STATUS`` bits 1:0 read 0 during
those, and ``CTX_STATUS`` bit 2 shows a switch, but ``START`` is still
refused. A fault leaves the core halted with ``STATUS.faulted`` set. It
returns to idle when the host writes ``DBG_CTRL`` bit 3 (abort), which is
accepted only while halted.

The fault cause codes are those of the illegal-bundle table below.

Program banks
~~~~~~~~~~~~~

Each bank is 32 KiB, 8192 words. Word ``w`` of a bank is at host offset
``4*w`` from the bank's base and is instruction word ``w`` for the kernel. A
host write to the bank of a running or halted kernel is refused: it has no
effect, sets ``ERR_STATUS`` bit 0 and ``IRQ_STATUS`` bit 3, latches
``REFUSED_ADDR`` and answers SLVERR. A host read of that bank also answers
SLVERR (no status bit). A write to the other bank reads the 256-bit line,
merges the word and writes it back before the response. A ``START`` and a
program write cannot overlap, because the slave serves one at a time.

During a kernel switch the same rule covers the two slots as follows:

- The incoming slot's bank is refused from the accepted ``PREEMPT`` on.
- The outgoing slot's bank is refused until that kernel has stopped issuing
  and its fetch has drained, which is when the ``PREEMPT`` is answered. It can
  be read and written from then on, also while the switch saves its image.
- When a kernel ends with ``done`` and a slot is queued in ``NEXT``, the
  queued slot's bank is refused from that ``done`` on. A write to it that was
  accepted before is completed, line merge included, before the queued
  kernel fetches its first bundle.

Vector-memory window
~~~~~~~~~~~~~~~~~~~~

Host offset ``0x40000 + a`` reaches vector-memory byte address ``a``
(bits 17:2 used). Accesses go through the memory arbiter at the lowest
priority, beside the DMA, and are served at any time. The order between a
host access and kernel or DMA accesses to the same bytes is free, except
that a byte write is ordered after a kernel store that meets its merge (see
"Vector memory").

Debug window
~~~~~~~~~~~~

While halted, the host reads ``0x01000 + 4*i`` for scalar register ``i``,
``0x01080 + 4*i`` for predicate register ``i``, ``0x010C0`` upwards for the
loop state (per level: start, last, count, active, four words each) and
``0x01800 + 64*v + 4*w`` for word ``w`` of vector register ``v``. Reads while
not halted answer SLVERR and set no status bit, at any offset.

DMA registers
~~~~~~~~~~~~~

Channel ``c`` has its registers at ``0x100 + 0x40*c``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x00
     - ``AXI_ADDR``
     - RW
     - 0
     - AXI byte address, multiple of 16
   * - 0x04
     - ``VM_ADDR``
     - RW
     - 0
     - vector-memory byte address, multiple of 16, below 0x40000
   * - 0x08
     - ``ROW_LEN``
     - RW
     - 0
     - bytes per row, multiple of 16, 16 to 65520
   * - 0x0C
     - ``ROWS``
     - RW
     - 0
     - number of rows, 1 to 65535
   * - 0x10
     - ``AXI_PITCH``
     - RW
     - 0
     - bytes between row starts on AXI, multiple of 16, 0 to 65520
   * - 0x14
     - ``VM_PITCH``
     - RW
     - 0
     - bytes between row starts in vector memory, multiple of 16, 0 to 65520
   * - 0x18
     - ``FLAGS``
     - RW
     - 0
     - bit 0 direction (1 = vector memory to AXI), bit 1 fence, bits 31:2
       ignored
   * - 0x1C
     - ``PUSH``
     - WO
     - 0
     - a write pushes the staged descriptor (the seven registers above)
   * - 0x20
     - ``STATUS``
     - RO/W1C
     - 0
     - bits 1:0 descriptors held, the running one included (0 to 2), bit 2
       running, bit 3 error (W1C, clears the stopped state), bits 6:4 result
       of the last push to the channel, from the host or from a kernel's
       ``dma.go``, bits 15:8 descriptors finished, those that finished with
       error included (wrapping count)
   * - 0x24
     - ``ERR_ADDR``
     - RO
     - 0
     - AXI address of the burst that got the error response

The seven staging registers hold all 32 bits as written and are read back
unchanged. Their ranges are checked only at a push, and a value outside its
range makes the push fail with code 3.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - meaning
   * - 0x200
     - ``DMA_CTRL``
     - RW
     - 0
     - bit 0 QUIESCE: no channel starts a new burst, outstanding ones
       complete
   * - 0x204
     - ``DMA_STATUS``
     - RO
     - 0x00000001
     - bit 0 IDLE: no AXI transaction outstanding and no burst being started.
       With QUIESCE set, IDLE reads 1 while a granted burst is still held
       before its address is presented, and a reset then drops that burst
       with its descriptor.

A host push whose descriptor is refused answers SLVERR, as well as setting the
result code and ``IRQ_STATUS`` bit 6.

Interrupts
----------

``irq_o`` is ``|(IRQ_STATUS & IRQ_ENABLE)``, a level. Each status bit is set by
its event and cleared by writing one. An event in the same cycle as the clear
wins, so no event is lost. ``irq_o`` is a register loaded at the same clock
edge as ``IRQ_STATUS`` and ``IRQ_ENABLE``, so it changes in the cycle in which
they change, with no added latency.

Bit 2 is set once per halt, when the core halts on a breakpoint, a step or a
halt request. A clear written while the core stays halted holds until the core
halts again. A fault halts the core without setting bit 2.

Instruction set
---------------

Bundles
~~~~~~~

A bundle is one to five 32-bit syllables, at most one per slot, in ascending
slot order: S0, S1, LS, FMA, ALU. A syllable may be followed by one 32-bit
extension word, and a bundle holds at most two, so the longest bundle is
seven words. The syllable with the end bit set is the last of its bundle.
Absent slots do nothing. Bundles start at any word address and may straddle
256-bit lines. PCs are word addresses inside the running kernel's bank. A
bundle that runs past the end of its bank gives undefined results.

.. list-table:: Syllable
   :header-rows: 1

   * - bits
     - field
   * - 31
     - end of bundle
   * - 30
     - an extension word follows this syllable
   * - 29:27
     - slot (0 S0, 1 S1, 2 LS, 3 FMA, 4 ALU; 5 to 7 illegal)
   * - 26:21
     - opcode of that slot
   * - 20:0
     - arguments

Scalar arguments (S0, S1):

.. list-table::
   :header-rows: 1

   * - form
     - 20:17
     - 16:12
     - 11:7
     - 6:0
   * - R
     - guard
     - rd
     - rs1
     - rs2 in 6:2, aux in 1:0
   * - I
     - guard
     - rd
     - rs1
     - imm7 (signed)
   * - B
     - guard
     - rs1
     - rs2
     - off7 (signed words)
   * - J
     - guard
     - rd
     - off12 in 11:0 (signed words)
     -
   * - LOOP
     - guard
     - level in 16:15
     - rs1 (``loop``) or count5 (``loopi``) in 14:10
     - last in 9:0 (words after the loop op)
   * - CFG
     - guard
     - group
     - rs1
     - field in 6:2

The guard is ``{neg, preg[2:0]}``. The syllable takes effect when bit 0 of
predicate register ``preg`` differs from ``neg``. Guard 0 (p0, not negated)
is always true. A false guard suppresses every effect of the syllable,
including branches, loop set-up, ``done``, configuration writes and
``dma.go`` (whose result register is then not written).

With an extension word, the word replaces the immediate, offset or count field:
``imm``, ``off`` and ``count`` become the full 32-bit word. An extension word
on a syllable that has no immediate, offset or count gives undefined results,
except on ``cfgi``, which takes it as its value.

Vector arguments (LS, FMA, ALU): ``pred`` 20:18, ``vd`` 17:13, ``va`` 12:8,
``vb`` 7:3, ``sub`` 2:0. LS memory ops use ``vd`` 17:13 (data or destination),
``rs`` 12:8 (base), and ``imm8`` 7:0 (signed), or ``rt`` 7:3 as given below.
Every vector syllable is predicated. Lane ``i`` of a 16-bit op is written
only where bit ``i`` of ``pred`` is set. For 32-bit elements, element ``j``
is written where bit ``j`` is set (bits 0 to 15). ``p0`` reads all ones.
Scalar results of vector slots (scalar loads, ``vext``, ``ptos``) are written,
and scalar stores (``sb``, ``sh``, ``sw``) store, only where bit 0 of ``pred``
is set.

Elements
~~~~~~~~

A vector register holds 32 16-bit lanes or 16 32-bit elements, lane ``i`` in
bits ``16i+15:16i``, element ``j`` in bits ``32j+31:32j``. Memory is
little-endian. fp16 is IEEE binary16 and fp32 is binary32.

Latency rules
~~~~~~~~~~~~~

Latencies are counted in issued bundles. An op issued in bundle ``n`` with
latency ``L`` makes its result visible to bundles ``n+L`` and later. Hardware
checks none of the three rules below; the reference model flags a program
that breaks one, and such a program has undefined results. The FP status and
the JACC status are not destinations under these rules. Reads and writes of
those fields near a flag-raising op are defined in "Floating-point rules" and
"Jacobian accumulation".

1. No bundle from ``n+1`` to ``n+L-1`` reads the destination of the op.
2. No later op writes the same destination so that it would land at or
   before ``n+L`` (write-after-write must land in program order).
3. Two ops of one slot whose ``issue bundle + latency`` is equal must not
   both write the same class of register (vector, scalar or predicate) of
   that slot's write port. S0 and S1 each have one scalar write port; LS has
   one vector and one scalar port; FMA one vector port; ALU one vector, one
   scalar and one predicate port.

Stalls add cycles but no bundles, so they never change which value a bundle
reads. Decode holds a bundle for a cycle when a write port it needs is
already reserved in the landing cycle because of an earlier stall; this is
never a fault.

Every vector-memory latency counts the cycle of the bank request register.
The arbiter serves the columns in one cycle and loads its result into a
register of each column, and the column is accessed in the next cycle from
that register alone. The memory latencies are:

.. list-table:: Vector-memory latencies
   :header-rows: 1

   * - access
     - latency
   * - fixed-path scalar and vector loads
     - 5 bundles
   * - fixed-path store
     - seen by the next bundle
   * - DMA or host-window read
     - data with ``rvalid`` 2 cycles after the grant
   * - DMA or host-window write of whole columns
     - written 1 cycle after the grant
   * - host-window byte write
     - read 1 cycle after the grant, write-back asked for 3 cycles after
       the grant and written 1 cycle after its own grant
   * - CSR line and JACC row, each bank word
     - 2 cycles from its grant to the engine
   * - context row, restore
     - data with ``rvalid`` 3 cycles after the request
   * - context row, save
     - written 2 cycles after the request
   * - gather or strided load, each element
     - 2 cycles from its grant to the scheduler, the op interlocked

.. list-table:: Latencies
   :header-rows: 1

   * - class
     - bundles
   * - scalar ALU, ``jal`` link, ``rdcfg``, ``dma.wait`` result
     - 1
   * - scalar multiply
     - 3
   * - scalar and vector loads (fixed path)
     - 5
   * - ``dma.go`` result
     - 4
   * - VFMA, every op
     - 6
   * - VALU class A: logic, integer add, sub, shifts, moves, broadcast,
       predicate ops
     - 2
   * - VALU class B: compares, min, max, abs, neg, shuffles, extract
     - 3
   * - VALU class C: conversions
     - 4
   * - VALU segmented ops, every element type
     - 16
   * - carry-to-carry, from a segmented op to the next one that continues
       its open segment (see Segmented reductions)
     - 3
   * - ``csr.pop``
     - 1
   * - ``jacc.rd``
     - 6
   * - gathers, strided loads and ``vgather.csr``
     - interlocked (see below)

Memory effects of stores, configuration writes and loop set-up are seen by
every later bundle.

Interlocks and holds
~~~~~~~~~~~~~~~~~~~~

Only three things interlock.

- Gathers and strided or circular loads. Their destination is written when
  the op retires from the scheduler. A bundle that reads or writes the
  destination of a gather that has issued and not retired waits, whether the
  gather still has elements to access or is waiting to retire. A bundle with
  a scheduler op waits while four ops are in the pick window or eight have
  issued and not retired (see "Gather and scatter scheduler").
- CSR queues. A bundle that pops a CSR queue (``vgather.csr``,
  ``vscatter.csr``, ``csr.val``, ``csr.pop``) waits while that queue is empty
  and the walk has not ended. A pop after the walk has ended, or before any
  walk has started, completes at once with an empty chunk, so a finished,
  failed or missing walk never hangs the core.
- Accumulator readout. ``jacc.rd`` waits until the readout register holds a
  closed block. When no block can close, it completes at once (see
  "Jacobian accumulation").

Decode also holds issue, with no effect on results, for: ``dma.wait`` until
the channel has no queued or running descriptor, ``vsync`` until every
scheduler op issued before it has retired, an aged memory client's request for
one hole, a use or ``rdcfg`` of a stream in the two cycles after a
configuration write to that stream issues (the write reaches the stream
generator only then), a stream whose per-lane offsets are still being computed
after a configuration write, a write-port collision after a stall, and halt
requests. No op that has issued is ever frozen.

Illegal bundles
~~~~~~~~~~~~~~~

An illegal bundle is found before issue. It is not issued, the core halts
with ``STATUS.faulted``, ``ERR_STATUS`` holds the cause, ``FAULT_PC`` its
address, and ``IRQ_STATUS`` bit 1 is set.

.. list-table::
   :header-rows: 1

   * - cause
     - code
   * - slot out of ascending order, or a slot twice
     - 1
   * - slot field 5 to 7
     - 2
   * - undefined opcode for its slot
     - 3
   * - reserved opcode (S0 0x3F, LS 0x32 and 0x33, ALU 0x3C to 0x3F)
     - 4
   * - branch, jump, loop, cfg, rdcfg, DMA op, ``csr.pop``, ``commit`` or
       done in S1
     - 5
   * - more than five vector register reads
     - 6
   * - two slots write one register
     - 7
   * - more than two extension words, or a ``cfgi`` without one
     - 8
   * - no end bit within seven words
     - 9

When several causes apply, cause 9 is reported first, then 8, then the lowest
remaining code. A ``cfgi`` without an extension word is cause 8. Opcode 0 is a
no-op in every slot.

Vector register reads are counted per syllable as listed with each op (a
predicate or scalar operand does not count). "Two slots write one register"
compares the destinations of different slots in one bundle in the same
register class, whatever their latencies; r0 and p0 are exempt.

S0 and S1 ops
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - op
     - code
     - form
     - semantics
   * - ``nop``
     - 0x00
     - R
     -
   * - ``add sub and or xor``
     - 0x01 to 0x05
     - R
     - rd = rs1 op rs2
   * - ``sll srl sra``
     - 0x06 to 0x08
     - R
     - shift rs1 by rs2[4:0]
   * - ``slt sltu seq sne``
     - 0x09 to 0x0C
     - R
     - rd = 1 if true, else 0
   * - ``sel``
     - 0x0D
     - R
     - rd = bit 0 of p(aux) ? rs1 : rs2 (aux selects p0 to p3)
   * - ``min max``
     - 0x0E, 0x0F
     - R
     - signed
   * - ``addi andi ori xori``
     - 0x11, 0x13 to 0x15
     - I
     - rd = rs1 op imm
   * - ``slli srli srai``
     - 0x16 to 0x18
     - I
     - shift by imm[4:0]
   * - ``slti sltiu``
     - 0x19, 0x1A
     - I
     - set if less than imm
   * - ``lui``
     - 0x1B
     - I
     - rd = imm (with an extension word, any 32-bit constant)
   * - ``mul mulh mulhu mulhsu``
     - 0x20 to 0x23
     - R
     - low word, high word signed, unsigned, signed by unsigned; latency 3
   * - ``beq bne blt bge bltu bgeu``
     - 0x28 to 0x2D
     - B
     - if true, branch to bundle pc + off (S0 only)
   * - ``jal``
     - 0x2E
     - J
     - rd = address of the next bundle, branch to pc + off (S0 only)
   * - ``jr``
     - 0x2F
     - R
     - branch to rs1[12:0] (S0 only)
   * - ``loop``
     - 0x30
     - LOOP
     - set up level with count rs1 (S0 only)
   * - ``loopi``
     - 0x31
     - LOOP
     - set up level with count immediate (S0 only)
   * - ``cfg``
     - 0x34
     - CFG
     - write rs1 to configuration field (S0 only)
   * - ``cfgi``
     - 0x35
     - CFG
     - write the extension word to the field (S0 only, extension required)
   * - ``rdcfg``
     - 0x36
     - CFG
     - read a configuration field into rd; rd is in 11:7 (S0 only)
   * - ``dma.go``
     - 0x38
     - R
     - push the kernel's staged descriptor to channel aux; rd = result
       code (S0 only, latency 4)
   * - ``dma.wait``
     - 0x39
     - R
     - hold until channel aux has nothing queued or running; rd = 0, or 1 if
       the channel is stopped on an error (S0 only)
   * - ``done``
     - 0x3C
     - R
     - end the kernel (S0 only)
   * - ``csr.pop``
     - 0x3D
     - R
     - pop the row-number queue into rd (S0 only, see "CSR walk")
   * - ``commit``
     - 0x3E
     - R
     - apply the slot's armed shadow page (S0 only, see "Shadow
       configuration")
   * - reserved
     - 0x3F
     -
     - illegal (cause 4)

Other codes are undefined (cause 3). Immediates are sign-extended. There are
no delay slots. Decode issues nothing in the cycle after a bundle holding a
branch, jump, loop set-up or ``done``, so a branch not taken and a loop set-up
cost one cycle and a taken branch costs four. Every slot of a bundle
holding a taken branch executes. Branch offsets are in words from the
branching bundle's first word.

Zero-overhead loops
~~~~~~~~~~~~~~~~~~~

There are three loop levels. ``loop``/``loopi`` at address ``a`` sets level
``k`` active with ``start`` = the next bundle's address, ``last`` =
``a + last`` (the first word of the body's last bundle) and ``count``. A count
of zero makes the loop inactive and continues after the bundle at ``last``.
Such a set-up costs five cycles, whatever the length of the body, against one
for a set-up that enters its body.
When a bundle whose address equals ``last`` of an active level issues, the
levels are checked from 0 to 2. The first active level whose ``last`` matches
and whose count is above one decrements its count and the next bundle is its
``start``. Every matching level checked before it has count one and becomes
inactive. If no level loops, the matching levels become inactive and
execution falls through. A taken branch in the last bundle of a body wins over
the loop end, and the loop level keeps its state. A branch out of a loop body
leaves the level active. Setting up a level that is active replaces it. A loop
set-up in the last bundle of an active level's body gives undefined results. A
loop end costs no cycle. Loop state is architectural at the issue boundary, and
every level is inactive when a kernel starts.

Configuration
~~~~~~~~~~~~~

Kernel ``cfg`` ops write the active configuration in program order. After
reset every field is zero, except the circular length B of each stream, which
is 1. A written B of 0 gives undefined addresses. ``rdcfg`` returns a field as
written, at the width of its context-image field, with the bits above zero.

.. list-table::
   :header-rows: 1

   * - group
     - field
     - meaning
   * - 0 FP
     - 0
     - rounding mode: 0 ties to even, 1 toward zero, 2 toward minus
       infinity, 3 toward plus infinity, 4 ties away (5 to 7 act as 0)
   * - 0 FP
     - 1
     - FP status flags: bit 0 inexact, 1 underflow, 2 overflow, 3 invalid.
       A write replaces them.
   * - 1 to 4 stream 0 to 3
     - 0
     - mode: 0 affine, 1 circular. Writing any field restarts the stream.
   * -
     - 1
     - base byte address
   * -
     - 2, 4, 6
     - count of dimension 0, 1, 2 (0 is taken as 1)
   * -
     - 3, 5, 7
     - byte stride of dimension 0, 1, 2 (signed)
   * -
     - 8
     - circular length B in 16-bit elements (1 to 65535, 1 after reset)
   * -
     - 9
     - circular step L in 16-bit elements
   * -
     - 10
     - circular pointer in elements
   * -
     - 11
     - read only: the byte address the next use returns, modulo 256 KiB
   * - 5 DMA staging
     - 0 to 6
     - the kernel's staged descriptor: AXI address, vector-memory address,
       row length, rows, AXI pitch, vector-memory pitch, flags, with the
       host register meanings
   * - 6 kernel
     - 0
     - read only: active slot
   * - 7 CSR walk
     - 0
     - mode: 0 off, 1 SpMV, 2 JACC (3 acts as 0). Writing 1 or 2 starts a
       walk from ``FIRST`` with every queue position at 0, and writing 0
       stops the walk and empties the queues. Either also clears the status.
   * -
     - 1, 2, 3
     - ``RP_BASE``, ``COL_BASE``, ``VAL_BASE`` byte addresses (``RP_BASE`` a
       multiple of 4, the others of 2, ``VAL_BASE`` of 4 in JACC mode)
   * -
     - 4, 5
     - ``FIRST`` and ``END`` rows (16 bits)
   * -
     - 6
     - read only: bit 0 running (started and not ended), bit 1 ended, bit 2
       error
   * -
     - 7, 8, 9
     - read only: positions of the index, value and row-number queues, in
       chunks (SpMV) or row numbers (JACC) handed out, not counting the
       empty ones after the end
   * - 8 JACC
     - 0
     - block shape: 0 6+3, 1 6, 2 3 (3 acts as 0)
   * -
     - 1
     - status: bit 0 no block (a ``jacc.rd`` found no block able to close),
       bit 1 overflow. A write replaces them.

Streams
~~~~~~~

An affine stream returns the address ``base + i0*s0 + i1*s1 + i2*s2`` and then
steps ``i0``. When ``i0`` reaches ``count0`` it returns to 0 and ``i1`` steps,
and so on. After the last element the stream wraps to its first address.
An affine stream is never busy, so apart from the two cycles after a
configuration write (see "Interlocks and holds") a use never waits on it. Its
pointer field reads back as written.

A circular stream keeps a pointer ``p`` in a buffer of ``B`` elements at
``base``. A use returns ``base + 2p`` and then sets ``p = p + L`` wrapped by
one compare and subtract. The step is first reduced below ``B`` at
configuration time (``L mod B``, computed by repeated subtraction), so any
``L`` is allowed, including one that does not divide ``B`` or exceeds it.
A write of any field restarts a circular stream at its written pointer,
reduced the same way, so a pointer at or above ``B`` starts at ``p mod B``, and
field 10 reads back the reduced value. A per-lane use (``vldc``) gives lane
``i`` the element at ``(p + i*L) mod B``, from offsets computed serially after
each configuration write, during which the stream is busy and decode holds its
users.

A use (``vld.s``, ``vst.s``, ``vldc``) steps its stream also when ``pred``
enables no lane.

LS ops
~~~~~~

.. list-table::
   :header-rows: 1

   * - op
     - code
     - VRF reads
     - semantics
   * - ``vld vd, imm(rs)``
     - 0x01
     - 0
     - 64 bytes at rs + 2*imm8 (or + extension word in bytes); any 2-byte
       alignment
   * - ``vst vd, imm(rs)``
     - 0x02
     - 1
     - store the enabled lanes of vd
   * - ``vld.s vd, stream``
     - 0x03
     - 0
     - unit stride at the stream's address (stream in 12:11)
   * - ``vst.s vd, stream``
     - 0x04
     - 1
     - unit-stride store at the stream's address
   * - ``vlds vd, rs, rt``
     - 0x05
     - 0
     - lane i at rs + i*rt (rt in 7:3, bytes); scheduler, interlocked
   * - ``vsts vd, rs, rt``
     - 0x06
     - 1
     - strided store, scheduler
   * - ``vgather vd, rs, vb``
     - 0x07
     - 1
     - lane i at rs + 2*vb[i] (unsigned); scheduler, interlocked
   * - ``vscatter vd, rs, vb``
     - 0x08
     - 2
     - indexed store; with equal indices the higher lane wins
   * - ``vldc vd, stream``
     - 0x09
     - 0
     - circular per-lane gather from the stream, then steps the pointer
   * - ``vsync``
     - 0x0A
     - 0
     - hold until the scheduler is empty
   * - ``lb lbu lh lhu lw rd, imm(rs)``
     - 0x10 to 0x14
     - 0
     - scalar load at rs + imm8 bytes
   * - ``sb sh sw rt, imm(rs)``
     - 0x18 to 0x1A
     - 0
     - scalar store of rt (in 17:13)
   * - ``vgather.csr vd, rs``
     - 0x30
     - 0
     - pop an index chunk and gather lane i at rs + 2*index[i]; scheduler,
       interlocked (see "CSR walk")
   * - ``vscatter.csr vd, rs``
     - 0x31
     - 1
     - pop a row-number chunk and store each row-end lane of vd at
       rs + 2*row[i]; scheduler
   * - reserved
     - 0x32, 0x33
     -
     - illegal (cause 4)

Addresses wrap modulo 256 KiB. An element access ignores the address bits
below its size. The core has no memory faults. A byte store (``sb``) is
a read-merge-write of its element, because the memory columns are 16 bits
wide with no write mask. Its write-back uses the banks three cycles after
its read, so decode issues nothing in the three cycles after a bundle holding
``sb``.

FMA ops
~~~~~~~

All FMA ops have latency 6 and read the VRF as listed: two-operand ops read
va and vb, the fused forms also read vd.

.. list-table::
   :header-rows: 1

   * - op
     - code (fp16 / fp32)
     - semantics
   * - ``fma``
     - 0x01 / 0x09
     - vd = va*vb + vd, one rounding
   * - ``fms``
     - 0x02 / 0x0A
     - vd = va*vb - vd
   * - ``fnma``
     - 0x03 / 0x0B
     - vd = -(va*vb) + vd
   * - ``fnms``
     - 0x04 / 0x0C
     - vd = -(va*vb) - vd
   * - ``fmul``
     - 0x05 / 0x0D
     - vd = va*vb
   * - ``fadd``
     - 0x06 / 0x0E
     - vd = va + vb
   * - ``fsub``
     - 0x07 / 0x0F
     - vd = va - vb
   * - ``fwiden``
     - 0x10
     - vd (fp32) = fp16 lanes 0 to 15 (sub[0] = 0) or 16 to 31 of va, exact
   * - ``imul``
     - 0x18
     - acc[sub0] = va*vb, int16 lanes into 40-bit accumulators
   * - ``imac``
     - 0x19
     - acc[sub0] += va*vb
   * - ``imsu``
     - 0x1A
     - acc[sub0] -= va*vb
   * - ``fir``
     - 0x1B
     - acc[sub0] += (va + vb) * rs[15:0], rs in 17:13, 17-bit pre-add
   * - ``firseed``
     - 0x1C
     - acc[sub0] = va * rs[15:0]
   * - ``accrd16``
     - 0x1D
     - vd lane i = sat16(round(acc[sub0][i] >> vb)), vb field is the shift 0 to 31
   * - ``accrd32``
     - 0x1E
     - vd element j = sat32(round(acc[sub0][j + 16*sub1] >> vb))
   * - ``accclr``
     - 0x1F
     - acc[sub0] = 0 in enabled lanes

Accumulator lanes are written only in enabled lanes. The accumulators are
written at latency 6 and are zero after reset. ``imac``, ``imsu`` and ``fir``
add into the accumulator at their write point, so one may follow any earlier
FMA op on the same accumulator in the next bundle. ``accrd16`` and ``accrd32``
read the accumulator under the latency rule: a readout sees the ops of bundles
up to six before it and must not come sooner after an op that changes the
lanes it reads. Readout rounds half up
(adds ``2^(shift-1)`` before the arithmetic shift when shift > 0, exactly
and without wrapping) and saturates. Accumulators wrap modulo ``2^40``. The FMA slot reads VRF ports:
``fma``-family 3, two-operand ops 2, ``fwiden`` 1, ``imul``/``imac``/``imsu``/
``fir`` 2, ``firseed`` 1, readout and clear 0.

Floating-point rules (FMA and ALU)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The rounding mode is the active one in program order at the op's bundle.
- Subnormal inputs and outputs are kept, never flushed.
- Tininess is detected after rounding. Underflow is raised when the result is
  tiny and inexact.
- A NaN result is the canonical quiet NaN (0x7E00, 0x7FC00000), with the sign
  positive. Invalid is raised for a signalling NaN input, ``inf * 0`` and
  ``inf - inf`` in fused and plain forms, and ``0 * inf + qNaN`` also raises
  invalid.
- An exact zero sum has sign positive except toward minus infinity, where it
  is negative; ``x + x`` keeps the sign of ``x``.
- Flags of enabled lanes only are ORed into the FP status at the op's write
  point. For an op of bundle ``n`` with latency ``L`` this is the issue of
  bundle ``n+L-1``, after a ``cfg`` write of the field in that bundle. A
  write of the field in bundle ``n+L-1`` or earlier therefore keeps the
  flags, a write in bundle ``n+L`` or later replaces them, and a ``rdcfg`` of
  the field sees them from bundle ``n+L`` on. Holds, halts and stops do not
  move the write point, because it is counted in issued bundles.
- Flags still pending when issue stops for a preemption are saved in the
  context image and are ORed in at their write point after the resume.
- Flags whose write point lies after the kernel's ``done`` are ORed in when
  the ``done`` bundle issues, or as soon as the op reports them, because no
  later bundle of the kernel issues.
- While the core is halted, pending flags wait for their bundles to issue
  after the resume or a step. The host cannot read the active field, and the
  field of the shadow page reads the page's own value.

ALU ops
~~~~~~~

``sub[0]`` selects 32-bit elements (1) or 16-bit lanes (0) where it applies.

.. list-table::
   :header-rows: 1

   * - op
     - code
     - reads
     - class
     - semantics
   * - ``vand vor vxor vandn``
     - 0x01 to 0x04
     - 2
     - A
     - bitwise, vandn = va & ~vb
   * - ``vadd vsub``
     - 0x05, 0x06
     - 2
     - A
     - integer, wrapping
   * - ``vsll vsrl vsra``
     - 0x07 to 0x09
     - 1
     - A
     - shift every lane by scalar register vb-field (amount mod lane width)
   * - ``vslli vsrli vsrai``
     - 0x0A to 0x0C
     - 1
     - A
     - shift by the vb field (mod lane width)
   * - ``vmov``
     - 0x0D
     - 1
     - A
     - vd = va
   * - ``vbcast``
     - 0x0E
     - 0
     - A
     - every lane or element = scalar register in the va field
   * - ``vext``
     - 0x0F
     - 1
     - B
     - scalar rd (vd field) = lane or element vb-field of va, zero-extended
   * - ``pand por pxor pandn``
     - 0x10 to 0x13
     - 0
     - A
     - pd = pa op pb, pandn = pa & ~pb; pd in 17:15, pa in 12:10, pb in
       7:5; pred masks lanes
   * - ``pfroms``
     - 0x14
     - 0
     - A
     - pd = scalar register in the va field
   * - ``ptos``
     - 0x15
     - 0
     - A
     - scalar rd = pa (in 12:10)
   * - ``vfcmp.h vfcmp.s``
     - 0x18, 0x19
     - 2
     - B
     - pd = va cond vb, cond in sub: 0 eq, 1 ne, 2 lt, 3 le, 4 unordered;
       eq, ne and unordered raise invalid only for a signalling NaN, lt and
       le for any NaN
   * - ``vicmp.h vicmp.s``
     - 0x1A, 0x1B
     - 2
     - B
     - signed integer compare, same conditions (4 is undefined)
   * - ``vfmin vfmax``
     - 0x1C, 0x1D
     - 2
     - B
     - IEEE 754-2019 minimumNumber and maximumNumber, -0 < +0
   * - ``vimin vimax``
     - 0x1E, 0x1F
     - 2
     - B
     - signed
   * - ``vfabs vfneg``
     - 0x20, 0x21
     - 1
     - B
     - sign bit cleared or flipped, no flags, NaNs unchanged
   * - ``vcvt``
     - 0x22
     - 1
     - C
     - conversion selected by sub, below
   * - ``vperm``
     - 0x28
     - 2
     - B
     - vd[i] = va[vb[i] mod 32], 16-bit lanes
   * - ``vblane``
     - 0x29
     - 1
     - B
     - vd[i] = va[imm], imm in the vb field
   * - ``vrot``
     - 0x2A
     - 1
     - B
     - vd[i] = va[(i + imm) mod 32]
   * - ``vslide``
     - 0x2B
     - 2
     - B
     - vd[i] = va[i + imm] if i + imm < 32, else old vd[i + imm - 32]; imm
       in the vb field
   * - ``vziplo vziphi``
     - 0x2C, 0x2D
     - 2
     - B
     - vd[2i] = va[i + h], vd[2i+1] = vb[i + h], h = 0 or 16
   * - ``vunzipe vunzipo``
     - 0x2E, 0x2F
     - 2
     - B
     - vd = even (or odd) lanes of va, then of vb
   * - ``vsegsum vsegmin vsegmax``
     - 0x30 to 0x32
     - 1
     - 16
     - segmented reduction of va, segment ends in p(vb[2:0]); type in sub[1:0]
   * - ``vsegclr``
     - 0x33
     - 0
     - A
     - empty both carry values
   * - ``csr.val vd, pd``
     - 0x38
     - 0
     - A
     - pop a value chunk into vd and its row-end mask into pd (pd in 7:5)
   * - ``jacc.row va``
     - 0x39
     - 1
     -
     - feed lanes 0 to 9 of va to JACC as one row
   * - ``jacc.swap``
     - 0x3A
     - 0
     -
     - end the open JACC block
   * - ``jacc.rd vd``
     - 0x3B
     - 0
     - 6
     - read part sub[1:0] of the JACC readout register as 16 fp32 values
   * - reserved
     - 0x3C to 0x3F
     -
     -
     - illegal (cause 4)

Ops that write a predicate take ``pd`` from bits 17:15. A 32-bit compare
writes predicate bits 0 to 15 (element ``j`` to bit ``j``, where enabled) and
leaves bits 16 to 31 unchanged. Ops that write a
scalar register take ``rd`` from the vd field.

Conversions (``sub``): 0 fp16 lanes 0..15 to fp32, 1 fp16 lanes 16..31 to
fp32, 2 fp32 to fp16 into lanes 0..15 (lanes 16..31 not written), 3 fp16 to
int16, 4 int16 to fp16, 5 fp32 to int32, 6 int32 to fp32. Float to integer
rounds in the active mode and saturates; NaN gives the largest positive value;
out of range and NaN raise invalid, not inexact. A fp16-to-fp32 conversion is
exact (a signalling NaN raises invalid).

Segmented reductions
^^^^^^^^^^^^^^^^^^^^

A segmented op reduces the lanes of ``va`` (the elements, for 32-bit types)
segment by segment. Bit ``i`` of the segment predicate set marks lane ``i`` as
the last lane of a segment, its end. Lanes disabled by ``pred`` take no part,
but an end bit closes its segment whether or not its lane is enabled. The
result of a segment is written to its end lane when that lane is enabled, and
no other lane is written. The element type is in ``sub[1:0]`` (0 int16, 1
int32, 2 fp16, 3 fp32). Integer sums wrap, integer minimum and maximum are
signed, and fp minimum and maximum are IEEE 754 ``minimumNumber`` and
``maximumNumber`` with -0 below +0.

The lanes are reduced by a fixed binary tree, so fp results are exact
functions of the inputs. A leaf is one lane, and a node joins two aligned
halves of equal size. Every node holds two partial values:

- its head, the reduction of its lanes up to and including its first end
  (empty when it has no end);
- its tail, the reduction of its lanes after its last end, or of all its
  lanes when it has no end.

A leaf that is enabled and is an end has its value as head, and one that is
enabled and is no end has it as tail. A node forms ``x = L.tail + y``, where
``L`` is its lower half and ``y`` is the upper half's head, or the upper
half's tail when the upper half has no end. Then:

.. list-table::
   :header-rows: 1

   * - lower half has an end
     - upper half has an end
     - node head
     - node tail
     - closed segment
   * - yes
     - yes
     - lower head
     - upper tail
     - ``x``, at the upper half's first end
   * - no
     - yes
     - ``x``
     - upper tail
     - none
   * - yes
     - no
     - lower head
     - ``x``
     - none
   * - no
     - no
     - empty
     - ``x``
     - none

Here ``+`` is the op's combination (sum, minimum or maximum), with the lower
lanes as the first operand and one rounding in the op's mode. A combination
with one empty operand gives the other operand unchanged and raises nothing,
and two empty operands give an empty value. Every segment that ends in the
vector after its first end lane closes at exactly one node. The root's head is
the vector's first segment, and it is completed by the carry.

The carry holds two values, the first and the second, each empty or a
running value. For a vector with an end lane, the first end lane takes
``(first + head) + second`` with the root's head. Then the first value becomes
the root's tail (empty when the last lane is an end or when no enabled lane
follows the last end), and the second becomes empty. For a vector without an
end lane, the first value becomes the old second, and the second becomes
``old first + tail`` with the root's tail. ``vsegclr`` empties both. A
segment that spans two vectors therefore gives ``tail + head``, and the second
value is used only by segments that span more than two.

Segmented ops and ``vsegclr`` act on the carry in program order, and each
sees the carry left by the one before it. A segmented op that finds the
carry not empty continues its open segment, and it must issue at least 3
bundles (the carry-to-carry latency) after the segmented op before it. The
reference model flags a program that breaks this rule, and the results of
such a program are undefined, as for the rules under Latency rules. A
segmented op that finds the carry empty, and ``vsegclr``, may issue in the
bundle right after a segmented op. Holds add cycles but no bundles, so they
never break the rule. Mixing element types between segmented ops while the
carry is not empty gives undefined results.

A segmented fp op raises the flags of every combination whose value reaches
a lane it writes or a carry value it leaves, including the combinations
below it in the tree. The combinations that formed the old carry values are
not counted again.

CSR walk
~~~~~~~~

The CSR engine walks a sparse matrix in compressed-sparse-row form and feeds
the kernel through three queues. The walk is described by configuration group
7 and started by writing its mode field.

- ``row_ptr`` holds 32-bit entries. Row ``r`` owns the nonzeros
  ``row_ptr[r]`` to ``row_ptr[r+1] - 1``. An empty row owns none.
- ``col_idx`` holds one 16-bit column index per nonzero, nonzero ``k`` at
  ``COL_BASE + 2k``.
- In SpMV mode the value array holds one fp16 value per nonzero, at
  ``VAL_BASE + 2k``. In JACC mode it holds one 20-byte JACC row per nonzero
  (nine fp16 Jacobian entries, then the fp16 residual), at
  ``VAL_BASE + 20k``, and ``col_idx`` is not read.
- The walk covers rows ``FIRST`` to ``END - 1`` and reads ``row_ptr[FIRST]``
  to ``row_ptr[END]``. Its nonzeros are numbered from ``row_ptr[FIRST]``.
  A walk with ``END`` not above ``FIRST`` has no rows, reads nothing and
  ends at once without error.

A walk uses the descriptor it was started with. Fields 1 to 5 written while
it runs read back at once but take effect at the next mode write. Address
bits below the alignment of a base are ignored.

A walk sees every store of the bundles issued before its start. Fixed-path
stores are in the banks by then, and the walk's first read waits until every
scheduler op issued before the starting bundle has completed. From the walk
start until the walk has ended, the bytes of ``row_ptr[FIRST..END]`` and of
``col_idx`` and the value array for the walk's nonzeros are read-only. A
kernel store, DMA or host-window write to them is a program error with
undefined walk results. The reference model flags such kernel stores. The
engine reads these bytes at any time while the walk runs, ahead of the pops.

Before any walk has started since reset or a fresh kernel start, and after a
mode write of 0 or 3, every queue behaves as after an ended walk:
``vgather.csr``, ``csr.val`` and ``vscatter.csr`` complete at once with an
empty chunk, and ``csr.pop`` returns all ones. This holds in both modes.

The walk checks each ``row_ptr[r+1]`` as it reads it. It ends with an error
when ``row_ptr[r+1] < row_ptr[r]``, or when row ``r``'s entries would pass the
end of vector memory (``RP_BASE + 4(r+1) + 4``, ``COL_BASE + 2 row_ptr[r+1]``
in SpMV mode, or ``VAL_BASE + 2 row_ptr[r+1]`` (SpMV) or
``VAL_BASE + 20 row_ptr[r+1]`` (JACC) greater than 0x40000). Row ``r`` and
the rows after it are then not emitted, and every row before it is emitted
whole. The error is sticky in the walk status, sets ``IRQ_STATUS`` bit 7, and
the walk counts as ended. A walk whose last row ends exactly at the end of
vector memory, or that ends with empty rows, is normal.

Each queue walks ``row_ptr`` on its own and stops at the same failing row.
The first queue to reach it sets the error bit and raises the interrupt, and
the others still hand out every chunk before that row. The walk has ended
(status bit 1) once every queue has read its last row or found the error.
Entries may then still wait in the queues, and the walk reads no more vector
memory. After a mode write of 0 or 3 the status reads 0.

SpMV mode
^^^^^^^^^

The nonzeros of the walk are cut into chunks of 32 in order, whatever their
rows, so chunk ``j`` holds nonzeros ``32j`` to ``32j + 31`` of the walk, in
lanes 0 to 31. The last chunk may be shorter. A lane is a row end when its
nonzero is the last one of its row. Empty rows give no lane. The engine keeps
three queues of chunks, and each queue has its own position, the number of
chunks it has handed out.

.. list-table::
   :header-rows: 1

   * - queue
     - popped by
     - chunk contents
   * - index
     - ``vgather.csr``
     - column index of each lane and the lane count
   * - value
     - ``csr.val``
     - fp16 value of each lane, row-end mask and lane count
   * - row number
     - ``vscatter.csr`` (``csr.pop`` returns its row-end count)
     - row number of each row-end lane and the row-end mask

Each queue fetches ahead from its own position. A full queue never stops
another queue from advancing, so a kernel may pop any number of chunks from
one queue ahead of another without a hang. Queue depth affects only speed.
When every chunk of the walk has been handed out by a queue, a pop of that
queue completes at once with an empty chunk (lane count 0, no row ends).
This holds for each queue on its own, also while the other queues still walk,
and the interlock of a queue ends with it.
Index and value lanes above the lane count are zero, and so are the row
numbers of lanes that are not row ends. In one bundle, ``vscatter.csr`` and
``csr.pop`` pop a single row-number chunk between them, and ``csr.pop``
returns its row-end count.

- ``vgather.csr vd, rs`` writes lane ``i`` of vd with the 16-bit element at
  ``rs + 2*index[i]`` for lanes below the lane count, and zero for the other
  lanes, in the lanes enabled by ``pred``. It goes through the scheduler and
  interlocks like ``vgather``.
- ``csr.val vd, pd`` writes the values (zero above the lane count) into vd and
  the row-end mask into pd, in the lanes enabled by ``pred``, with class A
  latency. pd is named in bits 7:5.
- ``vscatter.csr vd, rs`` stores lane ``i`` of vd at ``rs + 2*row[i]`` for
  each row-end lane enabled by ``pred``. It goes through the scheduler like
  ``vscatter``.
- ``csr.pop rd`` in SpMV mode pops one row-number chunk and writes its number
  of row ends to rd, or all ones for an empty chunk after the end.

Row numbers are 16 bits, so ``END`` is at most 65535. A typical chunk is
processed as ``vgather.csr`` (x), ``csr.val``, ``fmul``, ``vsegsum`` with the
row-end mask as segment ends, and ``vscatter.csr`` of the sums into y, which
the kernel clears first because empty rows are never stored. Accumulation is
in fp16. Each row sum is then the fp16 sum of its rounded products along the
fixed order of the segmented reduction, with at most five rounded adds inside
a chunk and one carry join per chunk boundary. Against the exact product the
error of a row with nonzeros in ``c`` chunks is at most
``gamma(1 + 6c) * sum(|a_ij x_j|)``, where ``gamma(m) = m u / (1 - m u)`` and
``u = 2^-11``, as long as no partial sum overflows.

JACC mode
^^^^^^^^^

Each CSR row is one JACC block and each nonzero is one JACC row. The engine
sends the walk's JACC rows to JACC at up to one a cycle, marks the last row of
each non-empty block as its block end, and queues the block's row number in
the row-number queue. A row number can be popped once its block end has been
added into a bank. Empty blocks send nothing and push nothing, so the kernel
pops one row number (``csr.pop``) with each block's readout and places the
block by it. After the walk has ended and every row
number has been popped, ``csr.pop`` returns all ones. ``vgather.csr``,
``vscatter.csr`` and ``csr.val`` are undefined in JACC mode. The index and
value queues count as ended in JACC mode, so a pop of them never waits.

A walk that stops short (a walk error, a mode write during the walk, or
trailing empty blocks) closes no further block once its last row has been
sent, so a ``jacc.rd`` issued before the matching ``csr.pop`` completes as
"Jacobian accumulation" describes for a readout with no block able to close.

In JACC mode the value-queue position counts the JACC rows sent, the
row-number position counts the row numbers handed out, and the index position
stays 0. A mode write during a JACC-mode walk stops the row stream between
two rows. Rows already sent stay in JACC, except those that find no bank: a
row of the stopped walk that would wait for a closed bank is dropped, and
every later row of that walk with it. Such a row always starts a block, so
the stopped walk leaves whole blocks out and no row of it waits in JACC.
This holds as well for a walk that has sent its last row. Every block of a
walk has reached a bank once its last row number has been popped, so a
kernel that needs all of them pops that row number before the mode write.

The readout register and both banks hold three closed blocks, and a block's
row number is handed out only once its block end has been added into a bank.
A kernel that pops the row number of block ``b + 3`` before it issues the
``jacc.rd`` of the last part of block ``b`` therefore never proceeds. The pop
waits in decode, so a switch still stops such a kernel before it.

A switch can find walk rows that JACC has taken but not yet added into a
bank, because the bank they belong to is still closed. These rows are
dropped in the drain, the open bank returns to its state before the oldest
of them, and the value-queue position, block-end count and restart row return
to that row. The resumed walk sends them again, so the saved image counts
only rows added into a bank.

Line reads
^^^^^^^^^^

The engine reads vector memory only in aligned 128-byte lines, one row of all
16 banks. Five readers ask for lines on their own: the ``row_ptr`` reader of
each queue, the ``col_idx`` reader of the index queue, and the value reader
(fp16 values, or JACC rows in JACC mode). A reader asks for a line only when
its buffer has room for the whole line, and it has at most two lines in
flight, so the engine has at most 10 lines outstanding (the limit is 16). A
line that waits for a bank holds up no other reader.

.. list-table::
   :header-rows: 1

   * - buffer
     - size
   * - ``row_ptr`` lines per queue
     - 2 (64 entries)
   * - ``col_idx`` or value lines
     - 4
   * - row ends in flight per queue
     - 8
   * - chunks per queue
     - 4

Each line request carries the walk generation, which changes at a mode
write, at the walk's start and end (an error end included), when issue has
stopped for a switch (before the save), at a context restore and at a
resume. Lines of an older generation are cancelled if not yet read, and bank
words of an older generation are dropped, so no line of one walk reaches the
queues of another. From a preemption request on, the engine asks for no new
line. When issue has stopped, it drops every line and prefetched entry,
since the restart refetches them from the positions, so the drain waits
only for bank words already read (at most three cycles). A request that the
kernel ends or halts ahead of drops nothing.

A ``row_ptr`` error found by a reader ahead of the pops is held as an end
marker at the failing row, so each queue hands out every entry before that
row whatever the prefetch timing, and then ends.

Restart
^^^^^^^

The walk restarts exactly, mid-row included, from this state: the position of
each queue, the row where the next entry of each queue starts, the value of
``row_ptr[FIRST]`` and, in JACC mode, the number of block ends added into a
bank. A restart
drops every prefetched entry, and each queue fetches again from its own
position. The walk counts as running until its queues have found the end
again, and an error found a second time raises no second interrupt.

Jacobian accumulation
~~~~~~~~~~~~~~~~~~~~~

JACC accumulates whitened rows into the normal equations of one block. A row
is nine fp16 Jacobian entries ``J0`` to ``J8`` and an fp16 residual ``r``. For
each row JACC forms the 45 products ``Ji*Jj`` (``i <= j``) and the nine
products ``Ji*r`` exactly and adds each into its own accumulator. An
accumulator is a 97-bit two's-complement fixed-point number with its LSB at
2^-48, which holds any sum of up to 65536 products of fp16 values exactly.
Rows come from the CSR walk in JACC mode, or from ``jacc.row va`` (lanes 0 to
8 of va are ``J0`` to ``J8``, lane 9 is ``r``; ``jacc.row`` and ``jacc.swap``
ignore ``pred``). A kernel must not issue
``jacc.row`` or ``jacc.swap`` while a JACC-mode walk is running; the result
is undefined.

There are two banks of accumulators. Rows go into the open bank. A block end
(the last row of a CSR block, or ``jacc.swap``) closes the open bank and opens
the other one, with no lost cycle. A ``jacc.swap`` with no row since the last
block end closes an empty block, which reads out as zeros. Once a closed bank
has taken all its rows, its sums are copied into the readout register, and the
bank is cleared and free again. A block end while the other bank is still
closed and waiting for the readout register holds the row input until it is
free; no row is dropped. JACC takes one row a cycle as long as every block
has at least 4 rows for shape 0, 2 for shape 1 and 1 for shape 2, and each
block is read out as soon as its ``jacc.rd`` ops may issue.

The throughput target is measured on one batch of 4,096 rows in shape 0, fed
by a JACC-mode walk and read out at four ``jacc.rd`` ops a block. Its 512
non-empty blocks take their lengths from the repeating sequence 4, 12, 5, 11,
6, 10, 7, 9, 8, 8 rows (8 on average, never below the shape's minimum). An
empty block follows every 16th non-empty one, so the walk covers 544 CSR rows
and ends with an empty row. Counted from the ``cfg`` write that starts the
walk to the issue of the last block's last ``jacc.rd``, the batch must take at
most 1.05 x 4,096 + 64 = 4,364 cycles.

Rows that ``jacc.row`` and ``jacc.swap`` bring are never dropped either.
Decode holds these two ops, with no effect on results, until the block they
feed or close has a bank, counting the ``jacc.swap`` ops that have issued and
not yet reached JACC as closed blocks and a ``jacc.rd`` of a last part that
has issued as a freed readout register. An issued ``jacc.row`` or
``jacc.swap`` therefore reaches a bank with no help from a later bundle, and a
drain never waits on it. Because of this, a kernel that feeds rows with
``jacc.row`` must issue the ``jacc.rd`` of the last part of block ``b`` before
any ``jacc.row`` or ``jacc.swap`` of block ``b + 3``. Three closed blocks fill
the readout register and both banks, and the ops of a fourth block wait in
decode until the first one has been read out, so a program that breaks this
rule never proceeds, and a switch stops it before the held op.

The readout register holds one block. ``jacc.rd vd`` with part ``p`` in
``sub[1:0]`` writes values ``16p`` to ``16p + 15`` of the block's layout as
fp32 into the 16 elements of vd, each the exact sum rounded once in the
rounding mode of the ``jacc.rd`` bundle, with the inexact flag ORed into the
FP status like other ops. The layout follows the block shape in configuration
group 8 at the time the block enters the readout register. A kernel must not
change the shape while a closed block has not been read out, because the time
at which that block enters the readout register depends on how fast earlier
blocks are read. Such a block reads out in either layout.

.. list-table::
   :header-rows: 1

   * - shape
     - layout (values in order, then zeros)
     - parts
   * - 0 (6+3)
     - ``JtJ[i][j]`` for ``0 <= i <= j <= 8`` row by row (45), then
       ``Jtr[0..8]``
     - 4
   * - 1 (6)
     - ``JtJ[i][j]`` for ``0 <= i <= j <= 5`` row by row (21), then
       ``Jtr[0..5]``
     - 2
   * - 2 (3)
     - ``JtJ[i][j]`` for ``6 <= i <= j <= 8`` row by row (6), then
       ``Jtr[6..8]``
     - 1

A ``jacc.rd`` sees every ``jacc.row`` and ``jacc.swap`` of earlier bundles.
The ``jacc.rd`` whose part is the shape's last part releases the readout
register to the next closed block. A part above the last one reads zeros and
releases nothing. ``jacc.rd`` waits while the readout register is empty and a
block can still close: a bank is closed and waiting, or a JACC-mode walk has
rows left to send, or the open bank has taken rows from a walk that has not
ended. When no block can close, it completes at once, writes zeros and sets
the sticky no-block bit of the JACC status. Rows that a stopped walk left in
the open bank stay there and become part of the next block.

Readout follows the floating-point rules of the FMA and ALU slots, with the
differences below.

- The 97-bit range and the LSB at 2^-48 put every nonzero sum between 2^-48
  and 2^48 in magnitude, inside the normal fp32 range. Readout therefore never
  overflows or underflows, and inexact is the only flag that rounding raises.
- An accumulator keeps no sign of zero, so a zero sum reads out as +0 in every
  rounding mode, toward minus infinity included.
- A block any of whose rows had an infinite or NaN entry (quiet or signalling)
  among the entries that the block's shape reads reads out as the canonical
  NaN (0x7FC00000) in every value of its layout. Shape 1 reads ``J0`` to
  ``J5`` and ``r``, shape 2 ``J6`` to ``J8`` and ``r``, and shape 0 all ten.
  The shape is taken when the block enters the readout register. Invalid is
  raised by such a readout, and it is the only source of invalid. The zeros
  after the layout stay zeros.
- Flags count only the elements enabled by ``pred`` that hold a value of the
  layout.

A block of more than 65536 rows sets the sticky overflow bit of the JACC
status when its 65537th row is taken, and reads out undefined values. The
no-block bit is set at the write point of its ``jacc.rd``, which for a
``jacc.rd`` of bundle ``n`` is the issue of bundle ``n+5``, after a ``cfg``
write of the status field in that bundle. As with the FP status, holds and
halts do not move it, and a no-block bit still pending when issue stops for a
preemption is saved in the context image and set at its write point after the
resume. An overflow event in the cycle of a ``cfg`` write of the status field
is kept in the written value.

Vector memory
-------------

The vector memory is 256 KiB in 16 banks of 2048 x 64 bits. The bank of a
byte address is bits 6:3 and the row bits 17:7. Each bank is four 16-bit
columns, so every 16-bit element is written without read-modify-write. The
context areas of slots 0 and 1 are the 8 KiB at 0x3C000 and 0x3E000; DMA
descriptors may not touch them.

Ordering rules:

- Fixed-path accesses (``vld``, ``vst``, ``vld.s``, ``vst.s``, scalar loads
  and stores) happen in program order.
- A scheduler op (strided, indexed, circular) sees every fixed-path store of
  earlier bundles. A fixed-path access of a later bundle may pass it. A program
  uses ``vsync`` between a scatter and a later access to the same bytes, and
  between a gather and a later store to the bytes it reads.
- Scheduler ops complete in issue order among themselves, and their accesses
  to one address keep issue order, so two scheduler ops need no ``vsync``
  between them.
- A CSR walk sees the stores of the bundles before its start, and its arrays
  are read-only until it has ended (see "CSR walk").
- There is no order between DMA and the core except through ``dma.wait`` and
  window ownership, and none between host-window accesses and the core or the
  DMA.

Each 16-bit column has its own address, and the arbiter serves the clients
column by column in this order:

1. the context engine, which takes every column of one bank row;
2. the fixed path;
3. aged clients, on the columns they need and no others, among themselves
   in order of waiting time with ties to the DMA;
4. CSR lines, bank by bank (all four columns of a bank);
5. the gather/scatter scheduler;
6. DMA and the host window, in arrival order with ties to the DMA.

A DMA or host-window request that has waited 16 cycles is aged. It keeps the
CSR lines and the scheduler off its columns until it is granted, and asks
decode for an issue hole every 8 cycles, so the fixed path leaves the banks
free a few cycles later. A CSR line is granted on each bank in any cycle in
which the higher clients leave that bank free, and the engine assembles the
line from its bank words. A line that has waited 16 cycles since its
request is aged on the banks it still misses. It then goes first among the
CSR lines on those banks and asks for an issue hole every 8 cycles in the
same way.

.. list-table::
   :header-rows: 1

   * - client
     - longest wait
   * - context engine
     - none, granted in the cycle it asks
   * - fixed path
     - none, never refused
   * - DMA, host window
     - 48 cycles from request to grant
   * - CSR line, each bank it needs
     - 48 cycles from request to grant
   * - scheduler
     - no bound of its own

A DMA or host-window write whose strobes cover whole 16-bit columns reaches
them in the cycle after its grant. The client can be granted its next
access in the following cycle, and a read of the same bytes granted then
returns the new data.

A host-window write that covers part of any column (a byte write) reads,
merges and writes back its element, which is the columns it touches at its
row. The read reaches the columns in the cycle after the grant. Its data is
merged under the write's bytes into a held copy, and the write-back is asked
for in the next cycle with the read's waiting time, so it is aged when the
read was. The write-back is then served like any request of the host window.
A byte write therefore takes two grants.

From the read's grant until the write-back has reached the columns, the
element is held:

- a DMA or scheduler write to the element waits;
- a fixed-path or context-engine write to the element, which is never
  refused, is written and also merged into the held copy under the host's
  bytes, so the element ends as the kernel's store followed by the host's;
- a read of the element returns the memory as it is, without the host's
  bytes;
- other rows of the same columns stay free for every client.

The host window holds one element at a time. Its byte write is answered
with ``gnt`` at the write-back's grant, so its next access is granted in the
cycle after that at the earliest, when the write-back reaches the columns.
A fixed-path ``sb`` holds its element in the same way from its read until
its write-back is granted, and a DMA, scheduler or host write-back to that
element waits.

The 48-cycle bounds leave out the cycles in which the context engine holds
the banks or takes them in the next cycle. The scheduler waits on a column
only while a higher client holds it. A CSR line holds a bank for one cycle,
an aged client for one grant, and the fixed path for as long as the kernel
issues accesses to that bank, which the program controls.

Gather and scatter scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Strided, indexed and circular accesses, ``vgather.csr`` and
``vscatter.csr`` included, go through the scheduler. The scheduler accepts
an op in the register-read cycle of its bundle, and every op then passes
through two phases.

- Access. While an op has elements left to read or write, it is in the pick
  window. Each cycle, every column serves one row for the oldest window op
  that has an element waiting on it, and every lane of that op at that
  address takes the same access. A scatter with equal indices writes the
  data of the highest such lane. An op's accesses begin once its addresses
  are prepared, which takes one cycle for an indexed or circular op and
  three for a strided one. A younger op does not begin before an older one.
- Retirement. When an op's last element has been read or written, the op
  leaves the window and waits, a gather with its gathered data, until every
  older op has retired. Ops retire in issue order, at most one a cycle. A
  gather writes its whole destination when it retires, through the LS write
  port, in a cycle in which no fixed-path load result uses the port. A
  scatter retires with no write.

.. list-table::
   :header-rows: 1

   * - limit
     - value
   * - ops in the pick window
     - 4
   * - ops issued and not retired, window ops included
     - 8
   * - ops retired a cycle
     - 1

Decode counts both limits itself. An op takes a window place and a queue
place when it issues. It gives back the window place once its last element
has been read or written and the queue place when it retires, and decode
can issue into either in the next cycle. A bundle with a scheduler op
therefore issues only when both have room, and every op it issues starts on
the banks at once. ``vsync``, a CSR walk start and a preemption wait for
the whole queue, not only for the window.

Because each column serves the oldest window op that wants it, and a
younger op starts no earlier than an older one, the accesses to one address
keep issue order. A scatter followed by a gather of the same address
returns the scattered data, and a gather followed by a scatter returns the
old data, whether the first op is still in the window or waiting to
retire. A finished gather that a run of fixed-path loads keeps off the LS
port for 16 cycles asks decode for an issue hole, and again every 8 cycles
while it waits.

DMA
---

Four channels share the master. A descriptor moves ``ROWS`` rows of
``ROW_LEN`` bytes between AXI (row ``r`` at ``AXI_ADDR + r*AXI_PITCH``) and
vector memory (row ``r`` at ``VM_ADDR + r*VM_PITCH``). Each channel holds up to
two descriptors, the running one included, and runs them in order. A
descriptor is held from its acceptance until it finishes, so a channel can
take one push while a descriptor runs. Bursts are INCR of up to 16
beats of 16 bytes, never crossing a 4 KiB boundary, with the channel number as
ID and full strobes. A channel has at most four reads and four writes
outstanding.

A descriptor's window is the vector-memory bytes from ``VM_ADDR`` to
``VM_ADDR + (ROWS-1)*VM_PITCH + ROW_LEN - 1``. An accepted push gets code 0.
A push is refused when it breaks one of the rules below. The rules are checked
in this order and the first one broken gives the code, so a window that passes
the end of vector memory and also covers a context area gets code 3.

- The channel is stopped on an error that has not been cleared (code 4).
- An address, length or pitch is not a multiple of 16, a field is outside its
  range in the DMA register table (``ROW_LEN`` or ``ROWS`` of zero included),
  or the window passes the end of vector memory (code 3).
- The channel already holds two descriptors (code 1).
- The window overlaps the window of a descriptor accepted on another channel
  and not yet finished, queued or running, or a context area (code 2).

A descriptor owns its window from acceptance until it finishes. A descriptor
with the fence flag starts only when every descriptor accepted before it on
any channel has finished. A descriptor whose AXI bytes pass 2^32
(``AXI_ADDR + (ROWS-1)*AXI_PITCH + ROW_LEN`` above 2^32) gives undefined
results.

An error response (SLVERR or DECERR) stops the channel: it starts no new
burst, waits for its outstanding transactions, records ``ERR_ADDR``, sets
``STATUS.error`` and raises ``IRQ_STATUS`` bit 5. The failing descriptor and
those queued behind it on that channel finish with error; their windows are
released, fences waiting on them proceed, and ``dma.wait`` returns 1 until the host clears the error. Data
already written by the failing descriptor stays. The channel refuses pushes
until the host clears ``STATUS.error``.

DMA runs on when the core halts or ends a kernel. A finished descriptor sets
``IRQ_STATUS`` bit 4, also one that finishes with error.

The kernel stages a descriptor with ``cfg`` group 5 and pushes it with
``dma.go``. The host stages and pushes through the channel registers. The
kernel's staging descriptor and the host's are separate. A kernel push and a
host push to one channel in the same cycle are served kernel first, so the
result field of the channel's ``STATUS`` then holds the host push's code.

Accesses that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - S0 and S1 write one scalar register in one bundle
     - illegal bundle (cause 7)
   * - two slots write one vector or predicate register in one bundle
     - illegal bundle (cause 7)
   * - two ops of one slot land in one cycle after a stall
     - decode holds the later bundle one cycle
   * - host write to the running or halted kernel's bank
     - refused, ``ERR_STATUS`` bit 0, ``REFUSED_ADDR``, SLVERR
   * - host ``START`` while a program write is in progress
     - cannot happen; the slave serves one access at a time
   * - host write to a shadow page field that the kernel also writes with
       ``cfg``
     - the page is a separate copy; when it is applied it overwrites the
       kernel's value, in program order at the ``commit`` or at the start
   * - ``commit`` in the same cycle as a host write to that page
     - the host write is served first, so it is refused if the page is
       armed, or else lands before the apply
   * - ``PREEMPT`` while the running kernel executes ``done`` with a slot
       queued in ``NEXT``
     - whichever reaches the issue boundary first wins. When ``done``
       issues first, the request is answered OKAY without a switch or
       refused, as the ``PREEMPT`` register says, and the queued slot
       starts as queued
   * - DMA and the core on one bank
     - the core wins; the DMA is aged after 16 cycles and then served
   * - CSR line and a scheduler op on one bank
     - the CSR line wins the bank for one cycle
   * - CSR line and a fixed-path access on one bank
     - the fixed path wins; the line takes the bank in a later free cycle
       and is aged on it after 16 cycles
   * - walk start after a scatter or strided store that has not completed
     - the walk's first read waits for the store, so the walk sees it
   * - kernel store, DMA or host-window write to a running walk's arrays
     - program error, undefined walk results; the model flags kernel stores
   * - preemption while CSR lines are waiting or in flight
     - no new line is asked for; once issue has stopped, the lines and the
       prefetched entries are dropped, and the resumed walk refetches from
       its positions
   * - DMA and the host window on one bank
     - served in arrival order, ties to DMA
   * - host byte write and a fixed-path store or a context row on the same
       element, from the byte write's grant until its write-back is written
     - both are written; the element ends with the kernel's or the
       context row's data under the host's bytes
   * - host byte write and a DMA write or scheduler store on the same
       element while the element is held
     - the DMA write or scheduler store waits for the write-back
   * - two DMA descriptors of different channels on overlapping windows
     - the later push is refused (code 2)
   * - kernel and host push to one channel in one cycle
     - kernel first; the host push sees the queue after it

Shadow configuration
--------------------

Each kernel slot has a shadow page of its configuration in the host window at
``0x08000 + 0x1000*k``. Field ``f`` of group ``g`` is at page offset
``0x80*g + 4*f``, with the meanings of the configuration table. The page
holds group 0 (rounding mode and FP flags), groups 1 to 4 (the four streams,
fields 0 to 10), group 7 (the CSR walk, fields 0 to 5) and group 8 (the JACC
block shape and status). Other offsets below 0xF00 answer SLVERR. Reads return
the page's own value, not the active one. After reset every page field holds
the reset value of its configuration field.

.. list-table::
   :header-rows: 1

   * - page offset
     - name
     - access
     - fields
   * - 0xF00
     - ``PAGE_CTRL``
     - RW
     - bit 0 armed. Writing bit 0 as one arms the page. Writing bit 1 as one
       withdraws an armed page, and such a write never arms. A withdraw of a
       page that is not armed, and an arm of an armed page, change nothing.
   * - 0xF04
     - ``PAGE_STATUS``
     - RO
     - bits 8:0 written mark of groups 0 to 8, bits 17:16 outcome of the last
       arming (0 none, 1 applied, 2 withdrawn, 0 while it is pending), bits
       28:20 groups refused as live when it was applied

A host write to a field with at least one byte enabled marks its group as
written. A write with no byte enabled changes nothing. The host writes the
fields it wants to change and then arms the page. An armed page is applied at
that slot's next kernel start, or at a ``commit`` bundle of that slot while it
runs. Only the written groups are copied into the active configuration,
field by field as written, and the arm bit and the written marks then clear
and the outcome reads applied. A withdraw write before that clears the arm bit
and the marks, and the outcome reads withdrawn, so the host always learns
whether the whole setting took effect or none of it did.

- A host write to a field of an armed page is refused: no effect,
  ``ERR_STATUS`` bit 3, ``IRQ_STATUS`` bit 3, ``REFUSED_ADDR`` and SLVERR.
- A stream is live while it is configured and, in affine mode, not past its
  last element. A CSR walk is live while it runs. A host write to a field of a
  group that is live in the active configuration of the running slot is
  refused in the same way, with ``ERR_STATUS`` bit 4 instead of bit 3.
- The live check is made again whenever the page is applied, at a
  ``commit`` and at a kernel start. At a fresh start no group is live, but a
  resumed image can hold live streams and a running walk. A group that is
  live when the page is applied is not applied, its bit is set in ``PAGE_STATUS`` bits 28:20, and
  ``ERR_STATUS`` bit 4 and ``IRQ_STATUS`` bit 3 are set. The other written
  groups are applied as usual.
- Applying a group counts as kernel ``cfg`` writes of its written fields, in
  field order except that a written mode field (field 0 of a stream or of the
  walk) comes last. A page that carries a new walk descriptor and a mode
  therefore starts the walk on the new descriptor.
- A ``PAGE_CTRL`` write with both bits set withdraws. Arming clears the
  outcome and the refused mask. Writes to ``PAGE_STATUS`` have no effect.
- A halted kernel counts as running for the live check.

``commit`` (S0 0x3E) applies the running slot's armed page, if any, between
its own bundle and the next one. Bundles before the commit see none of the
page and bundles after it see all of it. Decode holds issue after the commit
bundle until the page is applied. A ``commit`` with no armed page does
nothing.

Kernel slots, bank swap and preemption
--------------------------------------

Slot ``k`` runs from program bank ``k``. The host starts a slot with
``START`` when the core is idle. While a kernel runs, the host may load the
other slot's bank and queue that slot with ``NEXT``. When the running kernel
executes ``done``, the queued slot starts at once, as a start would, and
``NEXT`` clears. Writes to the running slot's bank stay refused.

A preemption is requested with ``PREEMPT`` while a kernel runs. Issue stops at
the next bundle boundary, also inside a loop and also when the next bundle is
waiting on an interlock, because such a bundle has not issued. The core then
lets every issued op finish (the slot pipelines, the gather and scatter
scheduler and the JACC row input, while the CSR walk drops its lines and
prefetched entries, see "CSR walk"). JACC walk rows held for a closed bank
are dropped and refetched when the walk resumes ("CSR walk", "JACC mode").
After the drain the core saves the running slot's context image into that
slot's context area and switches to the other slot. The other slot resumes from its
saved image when it has one, or else starts fresh at its entry PC. A fresh
start sets every configuration group to its reset value and clears both JACC
banks, the readout register, the INT16 accumulators, the ALU
carry and the loop state. In either case the slot's armed page is then applied
and its first bundle is fetched. Scalar, vector and predicate registers are
undefined at a fresh start, as after reset.

A launch that is not a switch (a ``START``, also after an abort, or the start
of the queued slot at ``done``) does not wait for the kernel that ended. Its
JACC rows that have not been added into a bank are dropped, together with its
queued ``jacc.row`` and ``jacc.swap`` ops, because the launch then clears JACC
or restores it from an image. Its CSR walk sends no further row.

A switch to the slot queued in ``NEXT`` clears ``NEXT``. The switch takes at most 256 cycles from the
``PREEMPT`` write to the other kernel's first bundle issuing. DMA keeps
running throughout, and its descriptors keep their windows.

The scheduler drain sets the worst case of a switch. At most four ops have
elements left to access, and a column serves one element a cycle, so four
window ops of 32 elements in one column take 128 cycles. Aged DMA and
host-window requests on that column, each taking one grant in 17 cycles and
a host byte write counting as two grants, stretch this to at most 151
cycles. The ops waiting to retire behind them, four at most, then retire one
a cycle. The worst case is therefore 254 cycles: 2 to stop issue, 151 for
the access phase, 4 for the retirements, 1 for the bank request register,
45 each for the save and the restore, and 6 to the first bundle. The window
limit stays at four for this reason, whatever the queue depth.

A saved image stays valid until the slot resumes from it or the host starts
that slot with ``START`` bit 1 set (fresh), and ``CTX_STATUS`` shows it. A
``START`` of a slot with a valid image resumes from it unless bit 1 is set.
Reset clears both image bits, so the first start of a slot after reset is
fresh.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x018
     - ``NEXT``
     - RW
     - 0
     - bit 0 slot, bit 1 queued. Refused (SLVERR, ``ERR_STATUS`` bit 1) when
       it queues the running slot, the slot being started or the core is
       idle. A write with bit 1
       clear removes the queued start, and an abort clears ``NEXT``.
   * - 0x01C
     - ``PREEMPT``
     - WO
     - 0
     - bit 0 request. Refused (SLVERR, ``ERR_STATUS`` bit 1) unless a kernel
       runs and is not halted or waiting to halt. An accepted write is
       answered once the kernel has stopped issuing and its issued ops have
       finished, so no bundle of it issues after the response. A request
       that arrives after the kernel's ``done`` has issued is refused in the
       same way once the kernel has ended, unless a slot is queued in
       ``NEXT``. From that ``done`` until the queued slot's first bundle
       issues, a request is answered OKAY without a switch or refused
       (SLVERR, ``ERR_STATUS`` bit 1). The queued slot starts as queued in
       both cases.
   * - 0x034
     - ``CTX_STATUS``
     - RO
     - 0
     - bit 0 slot 0 image valid, bit 1 slot 1 image valid, bit 2 switch in
       progress (from the accepted ``PREEMPT`` until the incoming kernel's
       first bundle issues, or until it halts, faults or is aborted first)

``IRQ_STATUS`` bit 8 is set when a switch ends with the other kernel's first
bundle.

A halt request (``DBG_CTRL`` bit 0) written during a switch is kept, and the
incoming kernel halts at its first bundle boundary, before its first bundle
issues. The debugger then finds the switch complete: ``STATUS`` shows the
core halted in the incoming slot at its entry PC or resumed PC,
``CTX_STATUS`` bit 2 is clear and ``IRQ_STATUS`` bit 2 is set. ``IRQ_STATUS``
bit 8 is not set by the halt. It is set when the first bundle issues after a
resume or step, and it is never set for that switch if the kernel is aborted
first. The same holds for a halt request written while a queued slot is being
started at ``done``, or pending when the kernel reaches ``done`` with a slot
queued. A halt request written while the core is idle has no effect.

Context image
-------------

The image of slot ``k`` is kept in its context area (``0x3C000 + 0x2000*k``)
in 128-byte rows. The context engine moves one row a cycle through the
arbiter's context port, which goes before every other client on every column.
Row ``r`` is at offset ``128*r``. Inside the core each unit that holds context
state answers the engine's row reads two cycles later with its part of the row
and zeros elsewhere, and takes its part of each restored row. Software must
treat the image as opaque. Bytes of a row that no unit owns are written as
zero.

.. list-table::
   :header-rows: 1

   * - rows
     - offset
     - contents
   * - 0 to 15
     - 0x0000
     - vector registers, v(2i) in bytes 0 to 63 of row i and v(2i+1) in
       bytes 64 to 127
   * - 16 to 31
     - 0x0800
     - JACC: both banks, the readout register and the JACC control state
       (open bank, rows in each bank, readout register state, shape, status,
       pending no-block bits)
   * - 32 to 34
     - 0x1000
     - INT16 accumulators 0 and 1 (32 lanes of 40 bits each)
   * - 35, 36
     - 0x1180
     - the four streams with their configuration and positions
   * - 37
     - 0x1280
     - the CSR walk descriptor, walk state and the three queue positions
   * - 38
     - 0x1300
     - the kernel's DMA staging descriptor in bits 511:0, the ALU carry
       values in bits 1023:512
   * - 39
     - 0x1380
     - scalar registers, r(i) in bits 32i+31:32i
   * - 40
     - 0x1400
     - predicate register p(i) in bits 32i+31:32i (p0 zero), the PC in bits
       287:256, loop level l in bits 128l+415:128l+288, the rounding mode and
       FP status in bits 735:672, pending FP flags in bits 827:768

A switch saves the 41 rows of the running slot and then restores the 41 rows
of the other slot, or clears the state of a fresh start, so it moves 82 rows
in all.

Row packing
~~~~~~~~~~~

Bits not listed are written as zero. A field "as written" holds what the
kernel or the page last wrote, so that a ``rdcfg`` after the resume reads it
back.

The INT16 accumulators take 25 entries of 40 bits a row. Entry ``j = 32a + l``
is lane ``l`` of accumulator ``a`` and sits in row ``32 + j/25``, bits
``40k+39:40k`` with ``k = j mod 25``, so no lane spans two rows.

The JACC rows 16 to 31 are read as one 16384-bit image, image bit
``1024*(row-16) + bit``. Accumulator ``n`` takes image bits ``97n+96:97n`` as
a plain 97-bit two's complement sum with its LSB at 2^-48. Accumulators 0 to
53 are bank 0, 54 to 107 bank 1 and 108 to 161 the readout register (zeros
while it is empty). Inside each group of 54 the upper triangle of JtJ comes
first, row by row (45 entries), then Jtr (9 entries). The control state is in
row 31:

.. list-table::
   :header-rows: 1

   * - row 31 bits
     - field
   * - 512
     - open bank
   * - 513
     - the open bank has taken rows from the CSR walk
   * - 530:514
     - rows in the open block
   * - 532:531
     - closed flags of banks 1 and 0
   * - 533
     - bank to copy next
   * - 543:534, 553:544
     - non-finite flags of banks 0 and 1 (J0 to J8, r)
   * - 554, 556:555, 557
     - readout register full, its shape, its NaN flag
   * - 559:558
     - block shape (group 8) as written
   * - 560, 561
     - sticky no-block and overflow status
   * - 561+j, j = 1 to 5
     - a no-block bit pending at the stop, set when the ``j``-th bundle after
       the resume issues

Each stream takes half a row (stream 0 the low half of row 35, stream 1 its
high half, streams 2 and 3 likewise in row 36). Word ``w`` of a half is bits
``32w+31:32w`` of that half. A circular stream's affine walk stays at its
base, so its words 10 to 15 carry the circular set-up instead, and a restored
circular stream rebuilds only the lane offsets above the fourth, in 3 cycles.
A stream saved while its set-up after a ``cfg`` write was still running
resumes that set-up and stays busy for the cycles it had left, up to 37.

.. list-table::
   :header-rows: 1

   * - word
     - affine stream
     - circular stream
   * - 0
     - base
     - base
   * - 1 to 6
     - count and stride of dimensions 0, 1 and 2
     - the same
   * - 7, 8
     - step L and pointer as written
     - the same
   * - 9
     - B in bits 15:0, the current pointer in bits 31:16
     - the same
   * - 10
     - plane address in bits 17:0
     - divisor bits 47:32 in bits 15:0, while the reduction runs
   * - 10, both
     - reduction shift in bits 22:18, tree stage to resume in bits 27:26,
       circular 28, configured 29, exhausted 30, reduction unfinished 31
     -
   * - 11 to 13
     - indices of dimensions 0 to 2
     - step remainder, pointer remainder, divisor bits 31:0
   * - 14
     - next address, bits 17:0
     - L mod B (lane offset 1) in bits 15:0, lane offset 2 in bits 31:16
   * - 15
     - run address, bits 17:0
     - lane offsets 3 and 4

The CSR walk row 37 holds the group as written and the running walk's copy,
then one 128-bit field per queue ``q`` (0 index, 1 value, 2 row number) at bit
``256 + 128q``.

.. list-table::
   :header-rows: 1

   * - row 37 bits
     - field
   * - 1:0
     - mode
   * - 19:2, 37:20, 55:38
     - ``RP_BASE``, ``COL_BASE``, ``VAL_BASE`` as written
   * - 71:56, 87:72
     - ``FIRST``, ``END`` as written
   * - 105:88 to 173:158
     - the running walk's five fields in the same order and widths, zero
       when no walk is active
   * - 174, 175, 176
     - walk active, JACC mode, sticky error
   * - queue field +15:0
     - entries handed out (for the value queue of a JACC-mode walk, rows
       added into a bank)
   * - +31:16
     - row where the next entry starts
   * - +47:32
     - JACC block ends added into a bank (value queue only)
   * - +64:48, +65
     - ``row_ptr[FIRST]`` and whether it has been read
   * - +66
     - no walk has run since the mode write

After reset, and after the clear of a fresh start, row 37 is zero except bit
+66 of each queue field. The JACC mode bit is set only by a mode write of 2
and by a restored row that holds it.

Row 38 holds the kernel's DMA staging descriptor and the ALU carry.

.. list-table::
   :header-rows: 1

   * - row 38 bits
     - field
   * - 32f+31:32f, f = 0 to 6
     - staging field ``f`` (AXI address, vector-memory address, row length,
       rows, AXI pitch, vector-memory pitch, flags)
   * - 527:512, 559:544
     - 16-bit carry, first and second value
   * - 607:576, 639:608
     - 32-bit carry, first and second value
   * - 643:640
     - carry valid flags (16-bit first, 16-bit second, 32-bit first, 32-bit
       second)

Row 40, beside the predicate registers and the PC, holds loop level ``l`` at
``b = 288 + 128l``: the count in bits ``b+31:b``, the start in ``b+44:b+32``,
the last bundle in ``b+60:b+48`` and the active flag in bit ``b+64``. The
rounding mode as written is in bits 674:672 and the FP status in bits 707:704
(inexact, underflow, overflow, invalid from the low bit up). The flags pending
at the stop are in bits ``4j+767:4j+764`` for ``j`` = 1 to 15, in the same bit
order. Entry ``j`` holds the flags that are ORed in when the ``j``-th bundle
after the resume issues, after that bundle's own ``cfg`` write of the field.
Flags of ops with one write point share an entry. A fresh start has no
pending flags or no-block bits.


Errors
------

.. list-table::
   :header-rows: 1

   * - event
     - effect
   * - illegal bundle
     - not issued, core halts, cause and PC, interrupt bit 1
   * - host write to running bank
     - refused, status bit, address latched, SLVERR, interrupt bit 3
   * - unmapped host address, including an offset without a register in
       any window
     - SLVERR, ``ERR_STATUS`` bit 2, no effect, also for a write with no
       strobe
   * - DMA error response
     - channel stops after its outstanding transactions, ``ERR_ADDR``,
       interrupt bit 5, ``dma.wait`` returns 1
   * - DMA descriptor refused
     - never starts, result code, interrupt bit 6; a kernel's ``dma.go``
       gets the code in its result register
   * - CSR walk error
     - walk ends, sticky error in its status, interrupt bit 7, later pops
       return empty chunks
   * - FP exceptions, JACC overflow or a readout with no block
     - sticky flags only
