Verification plan
=================

We verify Pipestone-DSP against one bundle-level reference model written from
the interface specification by engineers who did not read the RTL. The model
executes each bundle atomically and checks the three latency rules, so a
random program that breaks them is reported as a generator error rather than
a design mismatch. The FP status and the JACC status are not destinations
under those rules. The model ORs an op's flags and a ``jacc.rd``'s no-block
bit into them at the op's write point counted in issued bundles, after a
``cfg`` write of the field in an earlier bundle, and an ``rdcfg`` before that
point reads the status without them. Flags still pending at a preemption
stay with the kernel's state and land after its resume. The top-level testbench runs ``pds_top`` under Verilator
and under the simulator's Verilator front end from one C++ harness, with an
AXI4 memory model (random latency, backpressure, error responses) and an
AXI4-Lite host model.

Bound monitors watch every architectural write with its bundle tag: the three
VRF write ports, the predicate write port, every scalar write port, the FP
status, the INT16 accumulators and the store trace of the VLSU. The lock-step
engine steps the model at each issued bundle, checks the PC, and matches each
write of the design against the model's write of the same tag. A test ends
with every expected write seen and the touched memory compared.

Between a kernel's stop (or a ``START``) and the next issue no bundle owns a
write. The engine takes a write in that window as the context engine's and
checks it against the image layout once the model has switched: the FP
status must be the incoming image's or the value after its page is applied,
registers must equal the resumed image (a fresh start leaves them undefined
but clears the INT16 accumulators), and a store must hit the outgoing slot's
context area with its vector and scalar register rows as saved. Any other
write there fails the test.

Context image read-back
-----------------------

After every switch the harness reads the saved image back through the
vector-memory window and compares it with the model's packing of the state
that the model saved at the same stop. The packing follows the context image
and row packing of the specification. It covers the bits those sections fix,
and every bit they leave unlisted must read as zero:

- vector, scalar and predicate registers (by lane or bit) written since the
  slot's fresh start or reset, r0 and p0 as zero;
- both JACC banks, the readout register (zeros while empty), the rows in
  the open block, the closed, full, shape, NaN and status bits, and the
  no-block bits still pending at the stop;
- the INT16 accumulators;
- each stream's base, counts, strides, step and pointer as written, B, its
  circular, configured and exhausted flags, and for an affine stream its
  indices and next address;
- the CSR descriptor as written, the running copy, the JACC-mode bit and
  the queue positions;
- the DMA staging descriptor, the ALU carry, the PC, the loop levels and the
  rounding mode, the FP status and the FP flags still pending at the stop.

The specification leaves these open, so they are not compared:

- registers never written since the fresh start, and vector lanes last
  written with a value the specification leaves undefined;
- which JACC bank opens first. The open bank, and with both banks closed the
  bank to copy next, are taken from the image itself to place the banks;
- whether a block that closed with the readout register free has been
  copied into it at the stop. The model copies at once, so where the image
  shows the register empty, that block is placed back into a closed bank;
- the walk flag of the open JACC bank (bit 513);
- a JACC sum that took an infinite or NaN entry, because its block reads
  out as NaN whatever the sum holds;
- the order of the ten non-finite flags of a bank. They must be zero when
  the model saw no infinite or NaN entry, and a lone residual flag may sit at
  either end;
- the readout shape and NaN flag while the readout register is empty;
- a stream's plane address, reduction state, run address and circular
  set-up words, the exhausted flag of a circular stream, its current
  pointer while its set-up runs, and the current pointer of an affine
  stream;
- the walk-active and sticky-error bits of a walk started by the last mode
  write, the row where each queue's next entry starts, ``row_ptr[FIRST]``
  with its read flag, and the JACC-mode bit after a mode write of 0;
- carry values while the carry is empty, and the order of the four carry
  valid flags, of which either order is accepted;
- the count, start and last of an inactive loop level.

While a JACC-mode walk still has rows to send, the rows added into a bank
at the stop depend on how far the engine ran ahead of the pops. The model
then takes the image's own value-queue position as that count. Its banks
take the walk's next rows up to it, as long as a bank is open for them,
and the block-end count, both banks, the readout register and the row
count must agree. A count below the rows the kernel has already popped or
read, or above what the banks can hold, fails the compare. Once the walk
has ended, the position and the block-end count must equal the walk's rows
and blocks.

Two orders of bits were read from the tables: the closed flags in bits
532:531 are taken as bank 1 then bank 0, and the non-finite flags of bank 0
as bits 543:534.

The design has no back-door read of its memories, and one host-window read
takes about eight cycles with the core idle and up to about fifty beside a
kernel that keeps the banks busy, so a whole image takes ten thousand cycles
or more. The reads run in the background behind the test's own host
accesses and are held while a write waits or a switch is in progress. When
the slot is saved again first, only the words read by then are compared.
Each read-back first reads the words that the model places fields by (the
JACC open bank, copy order and readout-full bit, the walk's mode, active bit
and value-queue position, and the streams' set-up flags), and a field is
placed by them only where they were read, so no compared field rests on a
word that was not read. It then starts at another row after row 31, so the
rows take turns over a test, and each run's summary line gives the images read whole and
the rows never read. The timed sweeps read a quarter of each image before
the stopped kernel resumes, to keep their CPU time down, so that the rows
take turns over a sweep. Every image still held at the end of a test is read
whole.

The deliberate test bug ``--plant image-pc`` puts the expected PC one off,
and ``preempt_refused`` then fails at the PC field of its only image.

A host write to a shadow page takes effect in the cycle that its address and
data are both taken, after the bundles issued before that cycle. A write
taken in the issue cycle of a ``commit`` therefore lands before the apply.
The specification does not order a write taken after the commit issued and
before the next bundle, so the engine accepts it on either side of the
apply, as its response and, where both fit, the page read back at once
show.

Only the hardest units get a testbench of their own: the VFMA against
softfloatpy vectors, the VALU conversions and segmented reductions, the VLSU
scheduler and arbiter, and the DMA against the AXI memory model. The fetch
align buffer and the host register block also have small unit tests.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - level
     - what it shows
   * - FIFO and RAM wrapper tests
     - unit
     - ordering, full and empty, flush, reset in mid-traffic; read-back of
       both RAM wrappers
   * - fetch align test
     - unit
     - one bundle a cycle with back-to-back seven-word bundles, straddling
       lines, random decode backpressure
   * - host register test
     - unit
     - every register, W1C, ``irq_o``, SLVERR cases, refusal of the running
       bank, reset in mid-transfer, access in the first cycle after reset
   * - VFMA vectors
     - unit
     - every fp op, format and rounding mode against softfloatpy, with
       specials and random operands, the sticky flags checked lane by lane
       (each enabled lane of a wider op is issued again alone, because the
       unit reports one flag set an op); INT16 and FIR against an integer model;
       accumulator context rows saved, restored from saved and from random
       images, and cleared, each followed by readouts and accumulation
   * - VALU vectors
     - unit
     - conversions, compares, min and max against softfloatpy; segmented
       reductions and shuffles against a model of the specified order;
       segmented chains broken by a carry save, another chain and a restore,
       chains continued from a written carry image, and a clear. The unit
       reports one flag set an op, so flags are checked lane by lane where a
       lane is issued alone: every lane of each flag-raising op and format
       raises a flag alone under a mask of that lane, of every other lane
       and of all lanes, and 150 random ops whose lanes raise different
       flags are issued again once for each enabled lane. Every ordered pair
       of the special values goes through the compare, minimum, maximum, abs
       and neg ops in both sizes
   * - register context test
     - unit
     - rows 0 to 15, 39 and 40 of the vector, predicate and scalar registers
       and the FP control group read against the row table, restored in
       reverse order from saved and random images and read back through the
       register ports, and the FP group after a clear
   * - scalar slots test
     - unit
     - every S0 and S1 op against an independent model, in random streams
       that issue in both slots on most cycles, dependent ops at every bypass
       distance of the ALU, multiplier, ``dma.go`` and vector-slot writes,
       corner operands of each op, guards, branches, loop set-up, ``cfg``
       and ``rdcfg`` of every group, sticky flags, and the scalar context
       rows saved, disturbed, restored, written at random and cleared
   * - VLSU scheduler
     - unit
     - ordering, nothing lost or duplicated, conflicts, combining, aging
       bound with CSR lines on the hammered bank, reset in mid-traffic, a
       reset aimed at a due bank write of each client (no column written at
       a reset edge), and the cycle in which a full or partial-column DMA or
       host write is written and a read right behind it is granted
   * - scheduler alone
     - unit
     - ``pds_vlsu_sched`` against an in-order model of its ops, at read
       latencies of one and two cycles, with random column blocks and a
       busy write port: a full window with room in the queue, a full queue
       behind a gather held off the port, younger ops leaving the window
       before an older gather retires, a scatter and a gather on one address
       with the first op in the window and waiting to retire, reset with ops
       in both phases, an op, blocked columns and a busy port in the first
       cycle after reset, and the flags checked against credits kept as
       decode keeps them
   * - DMA
     - unit
     - 2D shapes, 4 KiB crossings, backpressure, error responses,
       ownership refusals against queued descriptors, fences, quiesce of
       reads and of a write with a granted burst held before its AW, reset
       in mid-transfer, first access after reset, and a dma.go after the
       kernel staging is saved, overwritten and restored, or cleared
   * - main path
     - top
     - host loads a program, starts slot 0, scalar, loop, vector load, FMA,
       ALU and store ops, DMA in and out, ``done`` and the interrupt
   * - vector edge operands
     - top
     - ``vector_alu_edges``, ``vector_fcmp_edges`` and ``vector_fma_edges``:
       every ALU and FMA op and format of the specification on edge operands
       (signed and unsigned extremes, both zeros, subnormals, infinities,
       quiet and signalling NaNs, equal operands, ties, overflow and
       underflow), rounding ops in every mode, some under masks of no lane
       or part of the lanes, each op alone between a flag clear and a flag
       read, so the FP status of every op is stored. Some ops follow a
       written FP status, and each fp FMA op runs once with a rounding mode
       written in its own bundle, which takes effect from the next bundle. Besides the lock-step
       check, the results and flags of every op except the segmented ones
       and the masked scalar results, and the results of segmented integer
       ops and fp minimum and maximum over one vector, are compared with an
       exact integer computation written in the test, and so are the INT16
       accumulator readouts
   * - random lock-step
     - top
     - random legal programs on fixed seeds over every release-1 op and slot
       with AXI backpressure, compared at every architectural write
   * - random faults
     - top
     - generated programs that end on an illegal bundle built for each cause
       in turn (some with a second cause, some after a branch over another
       illegal bundle), the halt, cause and PC taken from the model; and
       programs whose push meets AXI error responses, so that ``dma.wait``
       returns 1 and later pushes to that channel get result 4
   * - reset
     - top
     - reset in mid-traffic on both AXI ports (the AXI path reset with it),
       and an access in the first cycle after reset ends; the core reset
       while a kernel runs, both DMA directions have bursts outstanding and a
       host-window access is in flight, then vector memory compared byte by
       byte (exact outside the aborted read window, where a byte may keep
       its old value or take the AXI data), no store on the trace while
       ``rst_ni`` is low, the START and a host read in the first cycle after
       reset, and every other port used right behind. DMA writes to vector
       memory are not on the trace, so for them only the contents are
       checked
   * - host registers and DMA descriptors (``host_registers``,
       ``host_reserved_offsets``, ``irq_clear_race``,
       ``irq_clear_every_bit``, ``push_race``, ``push_race_order``,
       ``window_dma_order``, ``dma_host_descriptors``)
     - top
     - reset values at power-up and after a reset with every register
       written, read-back and partial strobes of the read-write registers
       and the program banks, a write and a read of one register raised in
       one cycle, writes to read-only and reads of write-only registers,
       SLVERR and ``ERR_STATUS`` bit 2 for unmapped addresses and for
       offsets inside a register window that name no register, W1C of
       ``IRQ_STATUS`` and ``ERR_STATUS``, ``irq_o`` against each enable,
       refused run control and bank accesses, the halted bit held clear
       while halted and never set by a fault, and ``NEXT`` withdrawn by a
       write and cleared by an abort. A clear of ``IRQ_STATUS`` is swept
       over every cycle around each event of the nine ``IRQ_STATUS`` bits,
       and no event may be lost. Bit 3 comes only from a refused host write,
       which the slave serves alone, so no clear can meet it, and bit 6 is
       raised by a kernel's ``dma.go`` for the sweep. A host push is swept
       over the cycles around a ``dma.go`` to the same channel with one
       queue place left, where exactly one of the two must be taken, and on
       an empty channel, where both are taken and the shared target shows
       which ran last. Each sweep must turn from host first to kernel first
       once, at the same offset in both. The trial in which the two pushes
       meet is not visible at the ports, so the tie rule is checked only
       through that agreement. A host-window write or read is swept across a
       DMA write to the same word. Either order is allowed, but each 16-bit
       column must come out whole (a partial write merged in one step, no
       write lost), and a descriptor pushed after a window write's response
       must move the written bytes. Arrival order and its tie rule cannot be
       seen at the ports. Host descriptors with zero
       pitches, rows across 4 KiB, ``ROW_LEN`` 65520 and ``ROWS`` 65535 are
       checked byte by byte, with every refusal code,
       windows that touch without overlapping, a fence behind unfinished
       descriptors, the finished count past 255, ``QUIESCE``, a write error
       and the burst IDs. The model has no host register map, so these
       expected values are computed from the specification, except for the
       ``dma.go`` results
   * - issue rate
     - top
     - each code shape run at two lengths, the cycle difference equal to
       the bundle difference plus the specified costs of branches, loop
       set-ups and ``sb``: straight lines, loops of every level inside and
       past the loop buffers, nesting to three levels, shared ends, one
       level reused for two bodies, taken branches to bundles across lines
   * - nested loops
     - top
     - random loop nests to three levels in lock-step, with counts of zero
       and one, counts from registers, shared ends, branches inside, out of
       and in the last bundle of a body, one-bundle bodies and set-ups that
       replace an enclosing level
   * - scalar edges
     - top
     - every S0 and S1 op on all ordered pairs of sixteen corner operands in
       both slots at once, immediates as imm7 and as extension words over
       ignored imm7 bits; same-bundle reads, bypass at distance one between
       the slots, multiply results at three and scalar loads at four, into
       the scalar slots, the vector slots, branches and loop counts; every
       guard form; r0 written by both slots. Results are compared with
       values worked out in the test from the op tables as well as with the
       model
   * - branch and loop edges
     - top
     - each conditional branch on all pairs of eight signed and unsigned
       corners, forward and backward, short and with an extension word;
       ``jal`` links, ``jr`` with the upper bits set, false guards, and a
       seven-word bundle with a taken branch to a bundle across a line.
       Loops with counts of 0 over a seven-word last bundle, 1, 31, 1000 and
       an extension word of 0, counts of 0x80000000 and 0xFFFFFFFF left by
       a branch, a branch out of a body and back in, a taken and a false
       branch in the last bundle, shared ends in both level orders and on
       three levels, the farthest last bundle, and a kernel started at an
       old last bundle. Iteration counts are worked out from the loop rules
   * - configuration edges
     - top
     - ``rdcfg`` of every field after reset, writes seen by the next
       bundle, false guards on ``cfg`` and ``rdcfg``, an affine stream with
       a count of 0 restarted by a write, a circular stream whose step and
       pointer exceed B, CSR mode 3, the active slot from slot 1, and every
       rounding mode on fp32 adds that set them apart (codes 5 to 7 acting
       as ties to even). ``config_readback`` writes every writable field of
       groups 0 to 5, 7 and 8 with values that set bits above its
       context-image width, including CSR walk modes 1 to 3 on walks with
       no rows and JACC block shape 3, and compares each ``rdcfg`` with the
       model and with the field widths of the interface specification
       ("Row packing")
   * - scalar illegal bundles
     - top
     - every S0-only op in S1, a false guard on one, destinations shared
       by S0 or S1 with ``rdcfg``, a multiply, a scalar load, ``vext``,
       ``ptos``, ``dma.go`` and ``csr.pop``, every undefined S0 and S1
       opcode, and a ``cfgi`` without its extension word in S1 (cause 8)
   * - scheduler credits
     - top
     - four strided loads issue on consecutive cycles into an empty
       scheduler and a fifth waits for a window place, ``vsync`` orders a strided store before
       loads of its bytes, and a halt with four ops in flight drains them
       before the debug window and memory are compared
   * - load-store edges
     - top
     - fixed, strided, gather, scatter and scalar accesses that wrap at the
       top of vector memory or start from bases and offsets above it, odd
       and negative strides, unsigned gather indices up to 0xFFFF, repeated
       scatter indices under a mask, byte stores merged next to other
       accesses of their column, beside a queued scatter and beside
       host-window byte writes to the same columns in the same cycles,
       circular streams with B of 1 and 65535 and steps, pointers and counts
       above 16 bits, an affine walk through its wrap and a restart, and the
       vector-read and write-conflict rules of LS syllables. Each result is
       compared with a value the test works out from the address rules, and
       all but the host-window case, whose order is open, also run in
       lock-step. The issue trace is checked for the cycle after ``sb`` and
       for uses of an affine stream right after its configuration
   * - preemption
     - top
     - two generated kernels switched at random bundles in both directions,
       with shadow pages armed for either slot; a loop nest stopped after
       every bundle of its innermost body in turn; stops while a gather
       confined to one bank column is in flight; two kernels with different
       rounding modes, streams and JACC shapes switched many times; DMA
       started by the host and by ``dma.go`` running on across a switch with
       its window still refused to others. The model switches at the stop
       point that the design reports, and memory is also compared with
       uninterrupted model runs. Near a kernel's end most requests are aimed
       at its last 40 bundles, where a request that meets ``done`` must either
       stop the kernel before it or be refused with ``ERR_STATUS`` bit 1 and
       no switch. After every switch ``CTX_STATUS``,
       ``STATUS`` and ``IRQ_STATUS`` bit 8 are checked, and the switch time
       is held to its limit
   * - random preemption of JACC kernels (``preempt_jacc_random``)
     - top
     - both slots run generated JACC kernels, switched at random cycles
       (every 60 to 1,000 cycles on average, by seed): JACC-mode walks over
       random matrices (blocks of 0 to 15 rows, empty blocks, windows of 1
       to 40 CSR rows inside the matrix, a few blocks with an infinite or
       NaN entry) read out with random nops and spin loops between the
       parts, pops up to two blocks ahead of the readouts, phases fed by
       ``jacc.row`` after a walk has ended, sometimes with rows left in
       the open bank, readouts without a block, shape changes between
       phases, and ``fmul.h`` ops that raise flags and writes and reads of
       the FP and JACC status anywhere, and of the walk status and
       positions once the kernel has popped past a walk's end. Half of the
       kernels end with a walk still sending rows at ``done``. A slot
       switched to after its ``done`` starts again fresh, and half of the
       runs end with a fresh ``START`` of one kernel after the last
       ``done``. Every bundle is checked in lock-step, every image as
       above, and the stored readouts and scalars against each kernel's
       uninterrupted model run. A kernel that issues no bundle for 20,000
       cycles of its turns fails the run
   * - preemption with waiting walk reads (``preempt_spmv_loads``)
     - top
     - the pipelined SpMV loop with a unit-stride load in its free LS slot
       of every pair period, alternating between two lines of the index
       array so that the walk's line reads wait behind the fixed path,
       stopped once at every bundle of the loop body. Each run's y is
       compared with the model, with an uninterrupted model run and with
       the exact row sums, which are exact in fp16, so a nonzero dropped or
       counted twice is seen, and the queue positions with the
       uninterrupted run
   * - new walk after a walk error (``csr_restart_after_error``)
     - top
     - a walk fails at row 3 under unit-stride loads to its own index and
       value lines, the kernel pops its chunk and the empty chunk after the
       end, and a new walk on other arrays is written and started after 0
       to 23 extra bundles. The failing walk's columns meet an x of 64, so
       any of its entries in the new walk's queues changes a sum. Runs
       whose new mode write issues within 16 cycles of the error interrupt
       are counted, and at least one is required
   * - walk error in a prefetched row_ptr line (``csr_error_prefetched``,
       ``csr_error_prefetched_preempt``)
     - top
     - short rows before a failing row whose row_ptr entry lies inside the
       second row_ptr line, with the kernel waiting 150 loop passes before
       its first pop. Every row before the failing row must hold its exact
       sum and every row from it on must stay zero, with the walk status
       and positions of the model. The preempt variant stops the kernel
       once at every bundle from the walk start to the last scatter, with a
       kernel in the other slot that runs a walk of its own
   * - kernel switch time
     - top
     - the specification's worst case (four one-column gathers in flight,
       JACC rows entering, host DMA and aged host reads on the same bank,
       the other slot resuming) and a typical switch, measured from the
       ``PREEMPT`` write to the other kernel's first bundle
   * - switch time out of a CSR walk (``perf_switch_spmv``,
       ``perf_switch_jacc``)
     - top
     - the pipelined SpMV kernel with its unit-stride loads, and a
       JACC-mode walk read out block by block, are each stopped ten times:
       a few bundles after the walk start, at the first bundle after a
       resume while every queue refetches, and at eight points 8 to 360
       bundles into the loop after a resume. A host DMA on every bank runs
       into each switch and the other slot always resumes its image. The
       eleven switches back into the walking kernel, whose first bundle
       after a resume may be a CSR pop waiting for its queue to refetch,
       are measured too. Each switch is measured like ``perf_switch`` and
       must stay within 256 cycles, and both kernels run to done in
       lock-step, with y also checked against its exact sums. Whether lines
       are outstanding at a given request is arranged by timing and is not
       observed at the ports. ``switch_busy_walk_resume`` repeats the SpMV
       run with ``CTX_STATUS`` read throughout each switch back into the
       walking kernel, where bit 2 must stay set until its first bundle
       issues
   * - CSR and JACC model rules
     - model
     - pops of every queue before any walk give empty chunks and ``csr.pop``
       all ones, and after a stop they stay undefined; kernel stores to
       ``row_ptr[FIRST..END]``, to ``col_idx`` and to the values of the
       walk's nonzeros are flagged until every walking queue is popped past
       its end, and stores beside them or before the start are not;
       segmented ops that continue an open segment one and two bundles
       apart are flagged in every element type, three apart are legal
       (design review DR16)
   * - walk fields written during a walk (``csr_descriptor_during_walk``)
     - top, model
     - a kernel writes fields 1 to 5 for a second walk right after starting
       a first one and again between its pops, reads them back, pops the
       first walk to its end and then starts the second with a mode write.
       The fields must read back at once, the first walk's chunks must come
       from its own arrays and the second must start on the last fields
       written, checked in lock-step and against chunks cut from the arrays
       in the test. The model's own test does the same on a smaller walk
   * - pops before any walk
     - top
     - ``csr_pop_before_walk``, ``csr_gather_before_walk``,
       ``csr_val_before_walk`` and ``csr_scatter_before_walk`` pop their
       queue first, then every other queue alone and together, with no walk
       since reset, in lock-step under a watchdog of 2,000 cycles
   * - readout with no block
     - top
     - a ``jacc.rd`` issued ahead of the ``csr.pop`` of a JACC-mode walk
       that stops short, after a walk error (``jacc_rd_walk_error``), after
       a mode write of 0 once every block is sent and before the walk has
       ended, followed by a new walk (``jacc_rd_mode_write``), and before
       trailing empty rows (``jacc_rd_trailing_empty``); zeros and the
       no-block bit, no hang (design review DR6)
   * - rows stored before the walk
     - top
     - ``jacc_walk_strided_rows`` writes the 32 JACC rows of a walk with ten
       strided stores in the ten bundles before the mode write that starts
       it, over older rows, and reads the blocks out in lock-step (design
       review DR14)
   * - JACC in any row order
     - top
     - ``jacc_any_order`` feeds three blocks of ten rows with subnormal
       entries and entries near the fp16 maximum in five row orders, three
       through JACC-mode walks and two through ``jacc.row``. Every readout
       must equal the exact sum rounded once, computed in the test, and the
       design is compared in lock-step
   * - JACC ops held for a bank (``jacc_row_held``, ``jacc_pop_held``)
     - top
     - a kernel that feeds a fourth closed block with ``jacc.row``, or pops
       the row number of a fourth block, before it reads the first block
       out must stay at that bundle, with ``STATUS`` giving it as the next
       PC. ``PREEMPT`` is raised once the kernel is held, and in other
       trials at every cycle from 12 before its last bundle ahead of the
       held one to 8 after, and 40 and 400 after. Each switch must take at
       most 256 cycles, the other kernel must run to done, and the resumed
       kernel must stay held. Every trial ends with a halt, an abort and a
       fresh ``START`` of a kernel that keeps the rule, checked against the
       model's run of it alone and against exact sums. The lock-step engine
       is off, because the model has no held state
   * - JACC readout just in time (``jacc_row_in_time``, ``jacc_pop_ahead``)
     - top
     - 24 blocks of 1 to 12 rows, some empty, fed by ``jacc.row`` and
       closed by ``jacc.swap``, with block b read out right before the
       first op of block b + 3. ``PREEMPT`` is raised at every cycle of two
       windows around such a boundary, one of them opening an empty block,
       and each run is compared in lock-step. A JACC-mode walk pops the row
       number of block b + 2 ahead of block b's readout, in lock-step.
       Both tests also check the readouts against exact sums
   * - launch after a full JACC walk (``jacc_walk_left_launch``)
     - top
     - a kernel starts a JACC-mode walk, reads nothing while the walk fills
       the readout register and both banks, and ends at ``done`` or is
       halted and aborted. A fresh ``START`` of a kernel that walks the
       same matrix must then run to done with the model's results of it
       alone, the exact sums and the row numbers of the matrix
   * - mode write during a JACC walk (``jacc_walk_mode_write``)
     - top
     - walk A fills the readout register and both banks while nothing is
       read out, and walk B starts on new bases with a mode write. The
       readouts, each followed by one ``csr.pop``, must give A's first
       three blocks, then B's blocks with none of A's rows, then a readout
       with no block. The run is repeated with ``PREEMPT`` 1 to 24 and 32
       cycles after the mode write. The model leaves open how far a stopped
       walk got, so the lock-step engine is off and the readouts, row
       numbers and status words are checked against values computed in the
       test, the sums exactly in Python
   * - random CSR lock-step
     - top
     - ``random_csr`` runs generated programs with CSR walks in both modes
       (pops past the end, pops before any walk, walk errors, restarts and
       stops mid-walk), JACC rows, swaps and readout, ``commit`` bundles
       with no page armed, and segmented ops chained three bundles apart
   * - shadow pages
     - top
     - directed commits against live streams, half-written pages, withdraws
       and pages applied at a start; ``page_random`` writes, arms and
       withdraws pages both while the kernel is halted and while it runs,
       half of the running ones aimed at the cycle of the next ``commit``,
       with every response, commit and ``rdcfg`` in lock-step

Cover points
------------

The coverage run (``make coverage``) checks these points in addition to 90
percent of lines and branches of the RTL. Its figures, waivers and the
unreached parts are given in the coverage notes.

- Every release-1 opcode of every slot issued at least once, with a true and
  a false guard or an all-off and a partial predicate.
- Bundles of every length from one to seven words, and a bundle straddling a
  256-bit line.
- Every illegal-bundle cause, in directed bundles and in generated ones.
- Loops: count zero, count one, nested levels ending on one bundle, a taken
  branch out of a body, a loop set up right before its body.
- Each FP rounding mode with each fp op class, and each FP flag raised.
- A write-port collision hold after a stall (design review DR1).
- Gather destination interlock, a scheduler op held on a full window and on
  a full queue, ``vsync`` hold.
- An aged DMA and an aged host-window client on a bank busy with a strided
  loop (design review DR5).
- DMA push results of every code, result 4 from a kernel push included, a
  fence waiting, an error with a queued descriptor behind it, quiesce then
  idle.
- A ``PREEMPT`` refused because the kernel reached ``done`` first, and one
  that stops a kernel in its last bundles.
- A shadow-page write taken in the issue cycle of a ``commit``, and one taken
  during its apply.
- AXI4-Lite SLVERR for an unmapped address and for a refused bank write.
- Halt, single step, each breakpoint, and resume from a breakpoint inside a
  loop and while an interlock waits.
- A pop of each CSR queue before any walk, a walk restarted and one
  stopped while chunks are left, and a walk error.
- A ``jacc.rd`` that finds no block after a walk error, after a stop and
  before trailing empty rows.
- Segmented ops that continue one segment exactly three bundles apart.

With its CSR option the generator places fixed CSR arrays outside the
data region, the same for every seed, so that two kernels on one memory
image walk the same matrix, and no generated store reaches them. It runs
each walk at the top level of the program, pops every queue at its own
pace, and reads every JACC block out before the next one closes. A second
option chains segmented ops at the carry-to-carry latency. Both are off
in the other random tests, so that their programs stay those of earlier
runs.

The random generator puts false guards on the control ops (a guard on p0
negated, or a predicate register whose bit 0 is clear) and predicates on
``vsync`` and ``vsegclr``, and ``resume_held_wait`` resumes from a
breakpoint into a ``dma.wait`` whose channel is still busy. The VLSU
checker also covers an aged client held by a scheduler op. That cannot
happen, because an aged client keeps the scheduler off every column from
the cycle it ages, so the report lists those two covers as a known issue
rather than failing on them.

Cases planned for later releases
--------------------------------

These cases come from the design review and wait for their units. Each will
run under the cycle watchdog, so a hang fails the test.

- CSR queues: SpMV with one-element rows and with 16-element rows, where the
  kernel gathers six chunks ahead of its first scatter. The walk must finish,
  and y must equal the uninterrupted result (review R2-1).
- Kernel switch: kernel A with round-toward-zero and five rows in an open
  JACC bank is preempted, B starts fresh with a page that writes only stream
  groups and selects round-to-nearest, then A resumes. Both results must
  equal uninterrupted runs (review R2-2).
- Shadow pages: the host arms a page, then writes a newer base into it before
  the kernel's commit. The write must be refused with its status bit, and a
  disarm must report whether the page was withdrawn or applied (review R2-5).
- Preemption at every bundle of a pipelined SpMV loop (review DR2), commits
  against live streams (DR3), JACC batches with empty and trailing empty
  blocks (DR6), and the three performance targets (DR7, DR8).
