Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan against the
requirements added the cases marked R2. Every fault is fixed in the plan and
in the interface specification unless the table says otherwise.

The last column names the test or run that covers the case, or says why it
has not run. A code review of the first landing added DR11, and the code
review of the third landing with the review of the CSR line reads added
DR12 to DR17. The code review of the seventh landing with the review of the
load-store change added DR18 to DR22.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR1
     - The write-port check counted cycles while latencies count bundles.
       After a one-cycle hold, a latency-2 ALU op issued after a latency-4 op
       lands on the same port in the same cycle, and the core faulted on a
       legal program.
     - high
     - The port rule is stated in issued bundles and checked by the model.
       A collision that appears only after a stall is a one-cycle structural
       hold in decode, never a fault.
     - Top-level test ``port_collision_hold``: 150 legal ALU-port and S1
       pairs that collide after a branch, loop, ``sb``, ``vsync`` or
       ``dma.wait`` hold, in lock-step with no fault. Top-level test
       ``random_runctl``: random programs with halts, steps, breakpoints,
       background DMA and host-window traffic, in lock-step with no fault.
   * - DR2
     - One saved CSR position cannot restore three queues popped at
       different times by a software-pipelined SpMV, so a preemption stores
       sums at the wrong rows or gathers chunks twice.
     - high
     - Each CSR queue keeps its own architectural position and refetches
       from it on resume.
     - Top-level test ``preempt_spmv``: the software-pipelined SpMV loop
       is stopped once at every bundle of its loop body while a second
       kernel disturbs registers, streams, the carry and the walk, and y is
       compared with the model, the uninterrupted run and exact integer
       sums. The ``PREEMPT`` write is timed from the issue cycles of a run
       without a switch, and the test passes only if each of the 60
       loop-body bundles has been a stop point. The reference model's switch test preempts a kernel
       with an SpMV walk at every bundle and compares it with the
       uninterrupted run.
   * - DR3
     - A commit could apply a host write to a live stream, or a torn
       descriptor written between two host writes.
     - medium-high
     - Pages are armed by a final host write, only written groups are
       applied, and the live check is repeated at the commit.
     - Top-level tests ``commit_live_stream`` and ``commit_half_written``,
       checked against values worked out from the specification in the
       tests, and ``page_random``: host page writes, arms and withdraws at
       random bundles of a kernel that commits and reads every page field,
       in lock-step with the model's pages. A commit refusing a live
       stream, a commit between two halves, a write to an armed page and a
       withdraw before and after a commit are made sure of in every run.
   * - DR4
     - A kernel ``dma.go`` to a full channel queue was dropped silently and
       ``dma.wait`` then returned with the buffer unfilled.
     - medium
     - ``dma.go`` writes accepted or refused into a scalar register.
     - Top-level test ``dma_refusals``: ``dma.go`` on a full queue and on an
       overlapping window, checking the result codes and that nothing
       moves.
   * - DR5
     - Aging freed only the fixed path, so a one-bank strided loop starved a
       DMA write or a host-window read and the AXI4-Lite read hung.
     - medium
     - An aged client outranks the scheduler for one grant on its bank and
       asks decode for an issue hole.
     - Top-level test ``strided_bank_starvation`` (stride-128 loop on one
       bank with host-window and DMA traffic to it, bounded waits checked)
       and the VLSU checker's wait-bound and aging-start assertions, run in
       the VLSU unit test. Top-level test ``sched_aging`` runs four scheduler
       ops in flight under aging and DMA traffic.
   * - DR6
     - In JACC mode an empty CSR row closed no block, so readouts were placed
       one block early and the last ``jacc.rd`` hung. A failed walk hung the
       same way.
     - high
     - Block ends push their row number, and a ``jacc.rd`` with no block able
       to close completes at once with zeros and a sticky flag.
     - Top-level tests ``jacc_batch`` (empty blocks and a trailing empty
       row), ``jacc_walk_error`` (a failed walk, then readouts with no block
       able to close) and ``csr_jacc_ops``, in lock-step under the cycle
       watchdog.
   * - DR7
     - Two scheduler ops in flight reach only about 4 nonzeros a cycle in
       SpMV against the target of 6.
     - high
     - Four scheduler ops in flight, and the switch budget recomputed as 240
       cycles.
     - ``make perf-spmv`` on two random matrices: 4.68 and 4.90 nonzeros a
       cycle against 6, a miss listed in the README. ``make perf-gather`` and
       the scheduler unit test show four ops in flight. ``make perf-switch``
       measures the switch with four gathers in one bank column in flight,
       JACC rows entering and DMA and aged host traffic on that bank: 215
       cycles against the limit of 256.
   * - DR8
     - A JACC bank could be read only after its last row settled, so
       four-row blocks took 7 cycles instead of 4.
     - medium
     - A closed bank is copied into a readout register and freed at once.
     - ``make perf-jacc``: the 4,096-row batch takes 4,121 cycles against the
       limit of 4,364, and ``jacc_min_blocks`` runs each shape at its minimum
       block length.
   * - DR9
     - Segmented fp reductions cannot meet a VALU latency of 2 to 4, because
       each tree level is a rounded add.
     - medium
     - Segmented reductions have a latency class of their own, now 15
       bundles for every element type after the reduction was pipelined
       (DR11).
     - ``make synth``: the segmented reduction meets 3.0 ns by the synthesis
       estimate and misses it in the plain timing report (README). Random
       lock-step programs and ``seg_chain`` use the latency exactly.
   * - DR10
     - The 2048x39 macro's spare bits cannot serve SECDED, since each macro
       holds one 16-bit column, and the array area is 2.4 times the data.
     - low
     - The plan states the area cost and its reason.
     - None needed beyond the layout run's macro count.
   * - DR11
     - The segmented reduction and the load-store scheduler were built one
       op at a time, and decode started a scheduler op at most every third
       cycle, so an SpMV chunk took well over 12 cycles against 5.3.
     - high
     - The reduction is a pipelined tree that takes an op every bundle, with
       a two-value carry joined after it. The scheduler overlaps four ops on
       per-column requests and writes every granted bank in one cycle.
       Decode keeps an exact count of free scheduler entries.
     - Top-level tests ``seg_chain`` (back-to-back segmented ops in every
       element type chained through the carry), ``sched_overlap``,
       ``sched_credit`` and ``perf_gather`` (``make perf-gather``), the
       scheduler and ALU unit tests, and the SpMV target.
   * - DR12
     - The CSR engine read through one 32-byte port, one request at a time,
       granted only when the scheduler left all 16 of its columns free. An
       SpMV chunk needs about 4.25 such reads, the index queue starved while
       gathers ran, and ``make perf-spmv`` measured 4.68 and 4.90 nonzeros a
       cycle against 6.
     - high
     - The engine reads whole 128-byte lines, granted bank by bank above the
       scheduler, and each of its five readers has its own lines in flight.
     - ``make perf-spmv``: 5.82 and 5.88 nonzeros a cycle against 6, a
       miss listed in the README, and 5.82 beside DMA writes to every bank.
       The four scheduler ops in flight now set the figure: the scheduler
       is full in 29 percent of the walk's cycles, and the index queue is
       empty in about one percent.
   * - DR13
     - A line that needs all 64 columns in one cycle never finds them free
       while JACC readout stores hold eight or nine banks every cycle, so
       each line ages and costs an issue hole, and JACC misses its target.
     - high
     - A line is granted bank by bank and assembled in the engine, and only
       its missing banks age.
     - ``make perf-jacc``: the 4,096-row batch takes 4,119 cycles against
       4,364, and ``jacc_min_blocks`` (readouts stored every cycle in shape
       0) takes 356, 188 and 110 cycles against 412, 238 and 151. The CSR
       unit test measures 0.98 JACC rows a cycle with nine banks held every
       cycle.
   * - DR14
     - A line that outranks the scheduler could be read before the kernel's
       own strided stores of the arrays, issued just before the walk start,
       had left the scheduler, so the walk read stale rows.
     - high
     - The walk's first read waits until every scheduler op issued before
       the start has completed, and the arrays are read-only while the walk
       runs.
     - CSR unit test ``fence_walk`` (no line asked for until the scheduler
       ops before the start have retired) and ``read_only_walk`` (writes
       beside the read-only bytes during the walk change no result). The
       top-level lock-step test of strided stores just before the walk start
       comes from the model side and has not run here.
   * - DR15
     - Lines still waiting at a preemption were granted after the next
       slot's walk was restored and landed in its queues. A new walk started
       right after a walk error could take lines of the old one the same way.
     - high
     - Every line carries the walk generation, which changes at walk start,
       end, mode write, resume, switch hold and restore. Lines of an older
       generation are cancelled and their bank words dropped.
     - Formal ``csr_lines`` (no line delivered across a cancel, every
       delivered line holds the words of its own row), the CSR checker's
       ``a_cancel_drops``, and the CSR unit test's context switches, stops
       and restarts under random bank blocking. ``preempt_spmv`` and
       ``preempt_jacc`` pass in lock-step. The top-level test with unit-stride
       loads beside the SpMV loop and a walk started right after a walk
       error comes from the model side and has not run here.
   * - DR16
     - A segmented op that continues an open segment in the next bundle
       reads a carry that is not ready, and nothing interlocks on it.
     - medium
     - The specification gives a carry-to-carry latency. The SpMV kernel
       puts its segmented ops three bundles apart.
     - ``seg_chain`` belongs to the ALU work. The SpMV kernels of
       ``make perf-spmv`` keep three bundles between segmented ops in
       lock-step with the model.
   * - DR17
     - With row_ptr read a line ahead, a walk error found early could end a
       queue before the rows in front of the failing row were handed out.
     - medium
     - The error is an end marker at the failing row in each queue's row
       stream, so every earlier row is handed out whatever the timing, and
       the line generation changes only when every queue has ended.
     - CSR unit test error walks (faults at random rows, with random bank
       blocking, run-ahead and resumes) and ``spmv_row_ptr_error`` and
       ``jacc_walk_error`` at the top level.
   * - DR18
     - With four scheduler ops each held until it retired in issue order, a
       one-lane scatter waited behind the gathers before it, and ``make
       perf-spmv`` measured 5.81 and 5.87 nonzeros a cycle against 6. Eight
       ops held the same way would break the switch limit, since eight
       one-column gathers take 256 cycles to drain.
     - high
     - The scheduler has two phases: a pick window of at most four ops with
       elements left to access, and at most eight ops accepted and not
       retired, which retire in issue order with their gathered data. Decode
       issues a scheduler op only when both have room.
     - ``make perf-spmv`` (7.15 and 7.39 nonzeros a cycle, met). The
       scheduler unit testbench (``make -C dv vlsu``): window full with the
       queue not full, queue full, a write-back held off the port while
       younger ops finish, a scatter and a gather on one address in each
       phase, reset with ops in both phases and an access on every port in
       the first cycle after reset, at read latencies of one and two
       cycles. Top-level tests ``preempt_sched_phases`` (preemption with
       seven ops accepted before the first retires, compared in lock-step
       and with an uninterrupted model run), ``gather_retire_interlock`` (a
       reader of a finished gather waiting to retire), ``sched_credit`` (a
       ninth op waits on a full queue) and ``perf_switch_drain``.
   * - DR19
     - The load-store layout missed by 517 ps at the slow corner, because
       the arbiter's grant and column muxes drove the pins of 64 macros
       spread over about a millimetre in the same cycle.
     - high
     - Every macro input comes from a bank request register of its own
       column. Every vector-memory latency grows by one cycle, and
       fixed-path loads take 5 bundles.
     - The lock-step suite on the new latencies, with the reference model
       and the random generator at 5 bundles for fixed-path loads, and the
       load-store, CSR, DMA, host control and scalar unit tests on the new
       timing. ``make pnr-unit-vlsu`` and ``make equiv-unit-vlsu`` have not
       run on this RTL.
   * - DR20
     - The switch budget left out CSR line requests left partly granted by
       a JACC-mode kernel that stores a readout every cycle. Each takes the
       hot bank once more in the drain and outranks the scheduler, so 16 of
       them with two aged clients give about 266 cycles against 256.
     - medium
     - A preemption cancels every line request, partly granted ones
       included, and each queue refetches from its own position on resume.
       The budget is 254 cycles.
     - ``perf_switch_drain`` (``make perf-switch``, 222 cycles): a JACC-mode
       walk read out by one ``jacc.rd`` and one store a bundle, four
       one-column gathers with elements left and four more ops in the
       queue, and a host DMA on every bank at the request. The test fails
       past 256 cycles or when the request does not meet both phases, and
       the resumed walk is compared in lock-step and with an uninterrupted
       model run. ``preempt_walk_gathers`` stops the same kernel while its
       first one-column gather runs. With seed 8 the switch never reaches
       the other kernel's first bundle, which is a known issue.
   * - DR21
     - A host byte write that locked its whole column while it read, merged
       and wrote back cost a hot column three or four scheduler cycles per
       byte, which pushes the switch drain past the limit.
     - medium
     - Only the element is held, the write-back follows the read at once
       with the read's age, and the budget counts a host byte write as two
       grants.
     - ``perf_switch_drain``, with host byte writes to other rows of the
       gathers' column. The slave serves one access at a time and answers
       ``PREEMPT`` only after the drain, so a host byte write cannot wait in
       the arbiter during the drain. The test queues one just ahead of the
       ``PREEMPT`` write, where it waits on the column, and 16 behind it,
       which land in the save and restore, and checks every byte. The
       load-store unit test runs host byte writes beside DMA writes and
       scheduler stores on other rows of the held column.
   * - DR22
     - A fixed-path store or a context-engine write, which is never refused,
       could land on the element between the host's merge read and its
       write-back, and the write-back then left a value that matches
       neither order.
     - medium
     - A fixed-path or context-engine write to the held element is merged
       into the held copy under the host's bytes, so the outcome is the
       kernel's store followed by the host's. DMA and scheduler writes to
       the element wait.
     - The load-store unit test meets a host byte write with a fixed-path
       store and a context row at 0 to 3 cycles into the merge and with a
       DMA beat and a scheduler store at 1 to 3 cycles, and compares memory
       with the stated outcome. Top-level test ``element_hold`` times host
       byte writes at every cycle from 8 before to 8 after an ``sh``, a
       one-lane strided store and a DMA beat on the same element.
       ``element_hold_context`` sweeps a host byte write over a
       preemption's save, but the core answers ``PREEMPT`` after the save
       of the scalar-register row and the slave serves one access at a
       time, so no host byte write can meet that save at the top level. It
       fails and is a known issue.
   * - R2-1
     - The CSR engine's three queues advance together. A kernel that gathers
       six chunks ahead of its first scatter fills the eight rows in flight
       with rows whose numbers are not yet popped, the next ``vgather.csr``
       waits on an empty queue, and the ``vscatter.csr`` that would free a row
       comes later in program order. The core hangs.
     - high
     - Each queue prefetches on its own from its own architectural position,
       so a full queue never blocks another and depth affects only speed.
     - CSR unit test (one queue popped many chunks ahead of the others) and
       the top-level SpMV kernels, whose gathers run 14 chunks ahead of their
       scatters, in lock-step under the cycle watchdog.
   * - R2-2
     - A kernel switch leaked the rounding mode, JACC rows and JACC shape
       from one kernel to the other, because only written groups were copied
       and the image had no rounding mode or JACC control state.
     - high
     - The context image holds every active configuration group and all
       JACC control state. A fresh kernel starts from reset values with the
       JACC banks cleared before its shadow page is applied.
     - Top-level tests ``fresh_start_next``, ``fresh_start_same_slot``,
       ``fresh_start_preempted`` (a fresh START over a saved image) and
       ``resume_start``: every group, the JACC banks, the accumulators and
       the carry read their reset values after a start by NEXT, by START and
       by a switch, checked against the specification and in lock-step,
       passing on the RTL with the switch controller. ``preempt_jacc`` (JACC
       rows and readouts of one shape stopped before every loop-body bundle,
       the other kernel using two other shapes) and ``switch_jacc_shape``
       (a fresh kernel reads the reset shape while the preempted one holds
       shape 2, and each resumes in its own shape) compare every readout with
       the model and with uninterrupted runs.
   * - R2-3
     - A queued descriptor did not own its window, so a second channel could
       be accepted on the same buffer and the data mixed when the queued one
       started.
     - high
     - A descriptor owns its window from acceptance until it finishes, and a
       push is checked against queued and running descriptors of the other
       channels.
     - DMA unit test, directed case (a): a push overlapping a queued
       descriptor of another channel is refused with code 2.
   * - R2-4
     - After an AXI error, ``dma.wait`` either hung or released the kernel
       onto a partly filled buffer, and the fate of a queued second
       descriptor was open.
     - high
     - The failing descriptor and those queued behind it finish with error
       for waits and fences, and ``dma.wait`` returns the channel's error
       state in a scalar register.
     - DMA unit test, directed case (b), and the top-level test
       ``dma_wait_error``: ``dma.wait`` returns 1, the queued descriptor
       finishes with error, a fence on another channel proceeds.
   * - R2-5
     - A host update of an armed shadow page could be applied half written,
       pairing a new base with an old count.
     - medium-high
     - A write to an armed page is refused with a status bit, and an atomic
       disarm tells the host whether the page was withdrawn or already
       applied.
     - Top-level tests ``page_armed_withdraw``, ``commit_half_written`` and
       ``page_random``, and the host control unit test's random page
       traffic.
   * - R2-6
     - Resetting the core alone during DMA left live AXI transactions whose
       late responses were taken as data of the next transfer.
     - high
     - A DMA quiesce control with an idle status. ``rst_ni`` may be asserted
       alone only when the DMA is idle, and a reset during traffic must also
       reset the attached AXI path.
     - DMA unit test, directed case (c): quiesce, idle, then reset with no
       stale response. The top-level ``reset_mid_traffic`` test resets the
       AXI models with the core.
