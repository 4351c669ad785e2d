Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan against the
requirements added the cases marked R2. Every fault is fixed in the plan and
in the interface specification unless the table says otherwise.

The last column names the test or run that covers the case. "Planned" means
the test is in the verification plan and has not run yet, usually because the
feature belongs to a later release.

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
     - Planned (later release): preemption at every bundle of a pipelined
       SpMV loop against the uninterrupted run.
   * - DR3
     - A commit could apply a host write to a live stream, or a torn
       descriptor written between two host writes.
     - medium-high
     - Pages are armed by a final host write, only written groups are
       applied, and the live check is repeated at the commit.
     - Planned (later release): commit against a live stream, commit between
       two halves of a host sequence, random configuration injection.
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
       the VLSU unit test.
   * - DR6
     - In JACC mode an empty CSR row closed no block, so readouts were placed
       one block early and the last ``jacc.rd`` hung. A failed walk hung the
       same way.
     - high
     - Block ends push their row number, and a ``jacc.rd`` with no block able
       to close completes at once with zeros and a sticky flag.
     - Planned (later release): bundle-adjustment batch with empty and
       trailing empty blocks and a failed walk, under the cycle watchdog.
   * - DR7
     - Two scheduler ops in flight reach only about 4 nonzeros a cycle in
       SpMV against the target of 6.
     - high
     - Four scheduler ops in flight, and the switch budget recomputed as 240
       cycles.
     - Planned (later release): SpMV target on random matrices and switch
       target with four one-bank gathers in flight.
   * - DR8
     - A JACC bank could be read only after its last row settled, so
       four-row blocks took 7 cycles instead of 4.
     - medium
     - A closed bank is copied into a readout register and freed at once.
     - Planned (later release): JACC target on a 4,096-row batch and minimum
       block lengths per shape.
   * - DR9
     - Segmented fp reductions cannot meet a VALU latency of 2 to 4, because
       each tree level is a rounded add.
     - medium
     - Segmented fp16 and fp32 reductions have latencies 8 and 12.
     - ``make synth-units``: the ALU slot misses 3.0 ns by 44 ps by the
       synthesis estimate (listed in the README's known issues). Random
       lock-step programs use the segmented latencies exactly.
   * - DR10
     - The 2048x39 macro's spare bits cannot serve SECDED, since each macro
       holds one 16-bit column, and the array area is 2.4 times the data.
     - low
     - The plan states the area cost and its reason.
     - None needed beyond the layout run's macro count.
   * - R2-1
     - The CSR engine's three queues advance together. A kernel that gathers
       six chunks ahead of its first scatter fills the eight rows in flight
       with rows whose numbers are not yet popped, the next ``vgather.csr``
       waits on an empty queue, and the ``vscatter.csr`` that would free a row
       comes later in program order. The core hangs.
     - high
     - Each queue prefetches on its own from its own architectural position,
       so a full queue never blocks another and depth affects only speed.
       The rule is in the specification of the later release.
     - Planned (later release): SpMV with one-element and 16-element rows
       and a six-chunk gather lead, under the cycle watchdog.
   * - R2-2
     - A kernel switch leaked the rounding mode, JACC rows and JACC shape
       from one kernel to the other, because only written groups were copied
       and the image had no rounding mode or JACC control state.
     - high
     - The context image holds every active configuration group and all
       JACC control state. A fresh kernel starts from reset values with the
       JACC banks cleared before its shadow page is applied.
     - Planned (later release): two kernels with different rounding modes
       and an open JACC bank, preempted both ways, against uninterrupted
       runs.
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
       applied. The rule is in the specification of the later release.
     - Planned (later release): commit racing a second host update.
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
