Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least
easily: the order of entries, that nothing is lost or handed out twice, the
bound on reads in flight and progress within a bound. Each proof runs on a
harness in ``formal/`` that instantiates the block on its own ports, drives
it with free inputs under a few assumptions and checks it against a reference
model of its own. Yosys reads the sources with its built-in slang front end,
and each property is written as a clocked ``assert property`` of a single
expression, because the proof flow does not read implications or sequences.
The same rules also stand as concurrent assertions in the bound checkers, so
that the unit tests run them under both simulators.

``make formal`` runs every proof, longest first, and fails when any of them
ends in anything but a pass. Under ``make -j`` the proofs take that make's job
slots, one proof a slot, and otherwise ``FORMAL_JOBS`` run at a time (two
unless set). In CI they share the slots of one make with every other check,
so about one job runs a core. A failed, timed-out or undecided proof, or a cover statement that is
not reached, is a failure. A missing ``sby`` or solver fails the proof, and
CI checks for the tools before it starts. The logs and counterexample traces
are placed in ``build/formal``.

With two at a time, on a shared eight-core machine with a load average of
about 10, ``make formal`` took 670 seconds and every proof passed. The proofs
took 1,332 seconds between them, and the row-number cursor's bounded proof
alone took 328 seconds, close to its limit of 400. In one CI run with a proof
on every core and a load average of about 20, six cursor proofs and the
engine proof passed their time limits (the row-number proof had reached step
13 of 14), so CI now runs them on half the cores, and the time limits of
the cursor and engine proofs were raised from 400 and 300 seconds to 900.
After the switch proof was widened, a run with two at a time took 413
seconds on a less loaded machine. With the DMA proof added, a run with two
at a time took 949 seconds at a load average of about 12 and every proof
passed, the DMA own task in 147 seconds and its cover task in 267. The
two value tasks of ``csr_walk`` and its value cover task add about 920
seconds of proof time, so about eight minutes to a run with two at a time,
and the JACC walk task takes about 300 seconds longer than before with the
memory described below. The whole target has not been run with them yet.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 22 40 20 18

   * - proof
     - properties
     - mode and depth
     - sizes
   * - ``fifo`` (common FIFO)
     - The count equals pushes less pops and never passes the depth. Ready
       and valid follow the count. One entry, chosen freely at its push,
       keeps its value and reaches the head after exactly the entries ahead
       of it, so entries are neither lost, duplicated nor reordered.
     - prove, abc pdr (unbounded)
     - 8 bits wide, depths 2 and 4
   * - ``csr_lines`` (CSR line reads) bmc and cover tasks
     - A reader is accepted only while it asks, and none during a hold or a
       cancel. Each reader has at most two lines open. One chosen line, when
       delivered, carries in every bank the word of its own bank row, with
       the banks granted in any order and any number of cycles apart. After a
       cancel no line is delivered to a reader that has opened none since,
       so no line or bank word of an older generation reaches a reader. The
       idle signal is raised only with no bank asked for, and a bank is
       granted only when asked for. Every bank word of a delivered line was
       read in the generation of the delivery (``a_gen``), counted by the
       harness from the cancels. The cover task delivers a followed line to
       the second reader.
     - bmc, depth 12, and cover, depth 12
     - two readers, two lines each, 16 banks
   * - ``csr_cursor`` row, index and value tasks
     - The position equals the number of non-empty chunks handed out since
       the mode write, so it never falls and steps by one per pop at most.
       A chunk is handed out only on a pop while ready. Every non-empty chunk
       lies inside the walk, and the index and value chunks carry 32 lanes
       until the last one, which carries the rest. A ready pop that returns
       the empty chunk comes only after the last chunk, or with no walk
       started, when a pop is ready at once. These counts use the
       walk cut at the first failing row, so the error stops emission there.
       A finished cursor reports an error exactly when a row of the walk
       fails. The index and value cursors hand out no chunk within this
       depth (see below).
     - bmc, depth 14
     - two rows in flight, four lines buffered
   * - ``csr_cursor`` row content task
     - As above, and in addition every lane of a row-number chunk: the
       row-end mask, the row numbers and the row-end count.
     - bmc, depth 13
     - as above
   * - ``csr_cursor`` progress tasks (row, index)
     - With pops always offered and a memory that accepts every read and
       answers it in the next cycle, a queue with chunks left hands one out
       within 16 cycles of the start of the walk or of its last chunk.
     - bmc, depth 24
     - as above
   * - ``csr_cursor`` row cover task
     - A first and a second chunk are handed out, a two-chunk walk runs out,
       and a walk cut by an error hands out its second chunk.
     - cover, depth 16
     - as above
   * - ``csr_rowwalk`` (row_ptr reader) SpMV and JACC tasks
     - Each row end handed out is the next non-empty row of the walk, with
       its row number and the index of its last nonzero counted from
       ``row_ptr[FIRST]``. No row is skipped, repeated or reordered, and
       empty rows give none. The walk end rides on the last row when that
       row is not empty and no row failed, and otherwise comes as one more
       entry without a row, which is the end marker at a failing row.
       Nothing follows the walk end. The base is ``row_ptr[FIRST]`` in a
       walk with rows. The error output needs a failing row and is up at
       the end marker exactly when a row failed. The two tasks differ in
       the rule for the end of vector memory.
     - bmc, depth 12
     - up to four rows, ``row_ptr`` below 40 (16 in JACC mode), two rows
       in flight
   * - ``csr_rowwalk`` cover tasks
     - A complete walk of two rows of one nonzero each and an empty row, and
       a walk cut by an error after two non-empty rows.
     - cover, depth 12
     - as above
   * - ``csr_walk`` index, value and row-number tasks (SpMV walk)
     - Chunk n must hold nonzeros 32n on. One nonzero, chosen by the solver,
       is checked in the lane it owns: its column index or value as the
       memory holds it, its row-end bit, and for the row-number queue its
       row number when it ends a row. A lane past the walk is zero. The
       index and value lane counts and the row-end count of each chunk are
       those of the walk. When the queue returns the empty chunk, every
       chunk of the walk has been handed out and the chosen nonzero exactly
       once (in the row-number queue, as a row end exactly when it ends its
       row). A finished cursor reports an error exactly when a row failed,
       and the chunks stop before that row.
     - bmc, depth 13 (index and value) and 8 (row number). The value
       queue's row-end bit (``a_val_mask``) is checked in a task of its
       own, ``value_mask``, and the other value checks in ``value_bmc``.
     - up to four rows, ``row_ptr`` below 40 (so up to two chunks), the
       array memory of two held values described below, two lines
       buffered
   * - ``csr_walk`` JACC task
     - The value queue sends row m of the stream as nonzero m of the walk.
       The chosen nonzero's row carries the 20 bytes the memory holds at
       ``VAL_BASE + 20k`` and a block end exactly when it is the last
       nonzero of its CSR row. No row is sent past the walk, and a finished
       value cursor has sent every row of the walk, the chosen one once.
       Each pop of the row-number queue returns the next non-empty row of
       the walk in lane 0 with a one-lane mask, only after the block end of
       that row has been sent, and the empty result comes only after the
       last one. Both cursors report an error exactly when a row failed.
       The harness's JACC adds the rows sent into a bank in order, any
       number of cycles later, and never drops them, so the drop of held
       rows at a switch is left to the unit and top-level tests.
     - bmc, depth 14
     - up to four rows, ``row_ptr`` below 16, the same memory with the
       chosen JACC row as the followed value
   * - ``csr_walk`` cover tasks
     - A complete walk of two rows of one nonzero each and an empty row, in
       the index, value and row-number queues and in JACC mode, and a walk
       cut by an error. In JACC mode also rows sent in two cycles in a row.
     - cover, depth 14, and 16 in JACC mode, where the last row number
       waits for its block end to be added into a bank
     - as above
   * - ``csr_engine`` (whole CSR engine)
     - With every bank granted in any cycle the harness leaves it free, the
       positions read through configuration group 7 follow the model above,
       a pop with no walk started is ready and hands out the empty chunk,
       and a chunk is handed out only on a pop while ready. The error
       interrupt needs a failing row, and an ended walk reports exactly
       whether one was found.
     - bmc, depth 19
     - two rows in flight, four lines buffered, two lines in flight per
       reader
   * - ``switch`` prove task (switch sequencer)
     - A kernel starts only after a restore or clear of the same slot has
       finished, and resumes exactly when that was a restore. The page is
       applied after the load, to the slot that starts. A save is of the
       stopped kernel's slot, and the restore of a switch is of the other
       slot and needs a valid image. ``CTX_STATUS`` bits 1:0 follow saves,
       restores and fresh starts. The engine gets one command at a time and
       only under the switch hold. ``PREEMPT`` is accepted only while a
       kernel runs, is not halted and no launch or switch is in progress, and
       always then unless a halt request is pending or the kernel ends in
       that cycle. Every launch and switch ends within 40 cycles.
     - prove, abc pdr (unbounded)
     - abstract core, engine and page apply
   * - ``switch`` prove task, drain, halt and banks
     - No save begins before the CSR walk is quiet and JACC idle, both seen
       high together after the stop (``a_save_after_quiet``). The switch hold
       stays up from the stop until the other kernel starts
       (``a_hold_until_start``). The halt request reaches the core exactly
       when the specification keeps one and no launch or switch holds the
       core (``a_halt_req_exact``), so a kernel started with a kept request
       sees it from its first cycle (``a_halt_first_bundle``), and
       ``PREEMPT`` is refused while one is kept. The switch interrupt comes
       only with a bundle. The active kernel's bank and the incoming slot's
       bank from the accepted ``PREEMPT`` on are refused, the outgoing slot's
       bank is free once its kernel has stopped, and an idle core refuses no
       bank.
     - prove, abc pdr (unbounded)
     - as above
   * - ``switch`` cover task
     - A switch to a fresh slot, a switch that resumes a saved slot, a
       ``START`` that resumes an image, and a switch that starts its kernel
       with a halt request kept are reached.
     - cover, depth 40
     - as above
   * - ``dma_own`` own task (DMA push checks and queues)
     - A descriptor accepted by ``dma.go`` or a host push is well formed,
       finds room in its channel's queue on a channel that is not stopped,
       and its window overlaps no context area and no window of a descriptor
       accepted on the other channel and not yet finished
       (``a_kern_accept_own``, ``a_host_accept_own``). The result of
       ``dma.go`` comes exactly two cycles after it. The queues hold exactly
       the accepted descriptors that have not finished, with their windows,
       so a refused push changes no queue, window or count
       (``a_queue_model``). A descriptor finishes only from a non-empty
       queue (``a_finish_live``), and channels 2 and 3 stay empty.
     - bmc, depth 9
     - channels 0 and 1, windows of up to three rows of 48 bytes, three
       address regions
   * - ``dma_own`` cover task
     - A ``dma.go`` accepted on channel 1, a host push accepted on channel
       0, both queues holding descriptors, a push refused for overlap with a
       live window and a descriptor finished are reached.
     - cover, depth 13
     - as above

Environment
-----------

The CSR harnesses walk up to seven rows. The descriptor and the row_ptr word
are free in the first cycle and held after it. ``row_ptr`` lies in
vector-memory word 0 and its values are below 128, and the column and value
arrays start above word 0 at any address, so that the walk can pass the end
of vector memory. Every other 16-bit element of memory holds its own element
address, which lets the content tasks check each lane. Reads are accepted one
a cycle in any pattern and answered in grant order after any delay, and a
flush drops the answers of reads still in flight, as the read arbiter does.
Pops, resumes and further mode writes (SpMV or off) are free. The cursor
harnesses drive clear, flush and go with the timing of the engine's
registers, and the engine harness writes fields 1 to 5 and then the mode
through the configuration port.

The row-number cursor can hand out its first chunk in cycle 12 after reset,
and its cover task reaches a second chunk in cycle 14. At depth 14 its proof
therefore checks the first chunk of every walk and the end or the error of
walks of one chunk. The index and value cursors read their arrays after the
first row_ptr word, and a cover run found no index chunk up to cycle 15 (it
was stopped in cycle 16 after two minutes). At depth 14 their proofs check
the position, the pop rule and the end of walks without a chunk, but no
lane count, so the 32-lanes rule is not proved for them. The index progress
task passes at depth 24, so there an index chunk is handed out by cycle 20.

The switch harness models the core as idle, running or halted. A start runs
the kernel from the next cycle. The kernel may end, halt or fault in any
cycle, and it stops for a switch within three cycles of the request unless
one of those comes first. It halts in the cycle after it sees a halt
request. The context engine and the page apply finish each command within
three cycles, and the waits on the CSR walk, JACC and a program access to the
bank end within three cycles. After the stop, ``csr_quiet`` and ``jacc_idle``
are free inputs that stay high from the cycle they rise until the start,
because the walk is held and JACC gets no rows once the core has stopped. The
host writes one register at a time, with ``START`` only on an idle core and
an abort only while halted. ``NEXT`` is written only while a kernel runs or
a launch is under way, never during the stop (the ``PREEMPT`` is answered
only after it), and never naming the running slot, the slot being launched
or the slot that a ``done`` starts in that cycle, as the transaction FSM
refuses these. The kernel never ends in the cycle after its start. A halt
request may be written in any cycle, also during the stop, which the host
bus itself cannot reach. The entry PCs, PC, restored PC and issue strobe are
free.

The engine needs six cycles of configuration writes and about 22 cycles to
its first chunk, so at depth 19 its chunk checks are not reached. Its proof
covers the start of the walk, the first reads on the port and walks that end
without a chunk.

The walk proofs are split in two, because the whole cursor does not reach
the end of a walk in the time the target allows. ``csr_rowwalk`` runs the
row_ptr reader alone on the memory above and checks its stream of row ends
entry by entry. ``csr_walk`` builds the cursors with an abstract row walker
(``formal/csr/pds_csr_rowwalk_stub.sv``) in place of the reader. It hands
out exactly that stream at a pace the solver chooses, from the cycle after
go on, and raises the base and the error at any time the reader could. The
cursor proofs thus rely on the stream property, which holds for the reader
to depth 12. The abstract walker can hand out its first row end in the
cycle after go, earlier than the reader, so a depth of ``csr_walk`` covers
walks that the cursor with its reader finishes only some cycles later.

Both walk harnesses start one walk in the first cycle after reset, with no
mode write, resume or restore during it, which the ``csr_cursor`` and
``csr_engine`` proofs cover. ``FIRST`` and ``END`` are free with ``END`` at
most 4. ``COL_BASE`` and ``VAL_BASE`` are free above line 0, so walks that
pass the end of vector memory are included. The memory accepts reads one a
cycle in any pattern and answers them in order after any delay. Pops and
the ready of the JACC row stream are free. One nonzero of the walk is
chosen by the solver and held, so each property is checked for every
nonzero without a scoreboard. The cursors are built with two rows in
flight and two lines buffered.

In ``csr_walk`` line 0 holds ``row_ptr`` in its first 32 bytes and zeros
above. From line 1 on, memory is built from two values that the solver
chooses and holds. The followed nonzero holds the first at its own address,
as a 16-bit element in SpMV mode or a 20-byte row in JACC mode, and every
other 32-bit word of memory holds the second, the fill word. The cursors
move array data into lanes and JACC rows without branching on it, so
these two values stand for any array contents. A lane that takes a wrong
element, a wrong bit or a constant, or keeps data that it should clear,
differs from the reference for some choice of the two. The memory thus
holds 48 free bits in SpMV mode and 192 in JACC mode, where the earlier
harness held 2,048 and 4,096.

The earlier harness never set the line at which its chosen lines began,
and the elaborated model read every line above line 0 as zero. The lane
and JACC row checks of the index and JACC runs made with it therefore
compared with zeros, so only a lane that picked up a nonzero value, such as
a buffer slot not yet written, could fail them.

The walk proofs were run one or two at a time on the shared machine at a
load average of about 19, so the processor times in parentheses are the
better guide. ``csr_rowwalk`` passed in 351 seconds (125) in SpMV mode and
151 seconds (71) in JACC mode. ``csr_walk`` passed in 386 seconds (151) for
the index queue and 348 seconds (181) in JACC mode on the earlier harness,
whose array lines read as zero. With the present memory, run one at a time
at a load average of 10 to 14, the index task passed in 351 seconds (348)
and the JACC task in 649 seconds (637), which leaves less margin to its
limit of 900 than any other walk proof. The row-number task
passed at depth 9 in 870 seconds (424), and at depth 8, which the target
runs, in 139 seconds (126). The cover tasks reached a complete walk of two
rows of one nonzero each and an empty row in step 10 of the row_ptr reader,
step 7 of the row-number queue, step 12 of the index and value queues and
step 13 in JACC mode, so each bounded proof above checks complete walks of
that shape. JACC rows were sent in two cycles in a row from step 11. With
``a_gen`` added, the line-read task passed in 468 seconds (275).

The value task at first did not finish at depth 13. On the earlier
harness it was stopped after 608 seconds in step 11, while the index task,
which has the same checks apart from the row-end mask, passed. The mask was
therefore the costly check there. The first value chunk can be handed out
in step 11, after the start address and two line reads, and from there
``a_val_mask`` must follow every row end of the walk into its lane. With
the present memory, the mask checked alone took about 155 and 330 seconds
for steps 11 and 12, and the other value checks about 65 and 290 seconds,
as their lanes now carry data. The value task is therefore split in two at
depth 13, ``value_bmc`` without ``a_val_mask`` and ``value_mask`` with it
alone, so that each stays well inside its limit, and both are in the
target. Run one at a time at a load average of 10 to 14, ``value_bmc``
passed in 388 seconds (381) and ``value_mask`` in 509 seconds (502). The
value cover task reached the complete walk above and a walk cut by an error
in step 12, in 23 seconds. We also tried ``abc bmc3``, which did
not finish step 11 within four minutes, and ``smtbmc yices``, which took
twice as long as bitwuzla to reach step 11.

Each walk proof failed on a copy of the design with a deliberately planted
fault:

.. list-table::
   :header-rows: 1

   * - copy
     - task
     - failed
   * - row_ptr reader whose failing row ends nothing
     - ``csr_rowwalk`` SpMV
     - ``a_has_row``, step 9
   * - cursor that puts the row end of every odd row one lane late
     - ``csr_walk`` row number
     - ``a_row_lane`` and ``a_row_mask``, step 5
   * - cursor whose index lanes take the element after their own
     - ``csr_walk`` index
     - ``a_lane``, step 11
   * - cursor whose value lanes take the element after their own
     - ``csr_walk`` value
     - ``a_lane``, step 11
   * - cursor whose value chunks leave out the row end taken in the cycle
       that finishes them
     - ``csr_walk`` value mask
     - ``a_val_mask``, step 11
   * - cursor whose JACC rows step by 16 bytes
     - ``csr_walk`` JACC
     - ``a_row_data``, step 10
   * - row-number cursor that ignores the sent block ends
     - ``csr_walk`` JACC
     - ``a_block_sent``, step 5
   * - line reads that keep their open lines at a cancel
     - ``csr_lines``
     - ``a_gen``, step 5

The copies with wrong index or value lanes, the value mask copy and the
copy whose JACC rows step by 16 bytes were run on the present memory, and
the other ``csr_walk`` copies on the earlier harness. On the earlier
harness the 16-byte copy passed at depth 11 and failed only in step 12,
and the value lane copy failed ``a_lane`` at step 11 only because its last
lane read the second line slot before that line had arrived.
The complete walk of the JACC cover needs depth 14, so the JACC task runs
to depth 14. These runs were made by hand and are not part of the target.

Every proof in the table passed. A planted fault in a copy of the FIFO
(the read index never advanced) failed ``a_in_order`` at step 4, and a
progress bound of 11 cycles failed for the row-number queue, which handed
out its first chunk 12 cycles after go. A planted fault in a copy of the switch
sequencer (every engine command named the saved slot) failed
``a_apply_after_load`` at step 6. A copy of the arbiter that accepted readers
during a hold failed ``a_no_accept_hd``. Three more copies of the switch
sequencer failed as follows: a halt request passed to the core during the
hold failed ``a_halt_req_exact`` at step 4, a launched slot's bank refused
only in the start state failed ``a_bank_incoming`` at step 11, and a drain
that waited for the CSR walk alone failed ``a_save_after_quiet`` at step 13.
These runs were made by hand and are not part of the target.

The first runs of the bank properties found a race in the design. A
``NEXT`` written in the cycle of a ``done`` that starts the queued slot could
queue that same slot again, which then restarted instead of the incoming
slot at the next switch. The transaction FSM now refuses such a write, and
the harness assumes the refusal. The two switch tasks took 8 and 35 seconds when run
alone. The arbiter also passed with four reads in flight, in a run of about
three minutes that the target leaves out.

The DMA harness instantiates ``pds_dma`` whole. The channel count and the
vector-memory size are package constants without parameters, so the harness
drives only channels 0 and 1 and keeps the windows small by building every
staged field from 12 free bits: ``VM_ADDR`` in the first 256 bytes of memory,
just below the context areas (0x3BF00) or at the top (0x3FF00), ``ROW_LEN``
below 64, ``ROWS`` below 4, both pitches below 128, and the address bits
below 16 free, so that every refusal code can be reached. Channels 2 and 3
keep their full logic but are never written. The host writes one register at
most every other cycle, never sets ``QUIESCE``, and may push on either
channel in any cycle, also together with a ``dma.go``. The kernel staging
is written a field at a time by ``cfg``, or at once by a context restore or
clear that meets no ``cfg`` write and no ``dma.go``. The harness keeps its
own copy of both stagings and an ordered model of each channel's accepted
windows, which a descriptor leaves when the DMA reports it finished. The own
and cover tasks keep the read, write and vector-memory engines, which meet
an AXI slave that returns bursts in order with any response code and a
memory port that grants and answers, each within two cycles.

A ``dma.go`` is first accepted in cycle 5 and a host push in cycle 7, and
both queues hold a descriptor from cycle 7. At depth 9 the own task therefore
checks the first accepts and refusals on both channels, several ``dma.go``
accepts against each other and one host push against them. It does not
reach a descriptor that finishes, which the cover task first reaches in
cycle 12.

Run alone on the shared machine, the own task passed in 103 seconds (71
seconds of processor time) and the cover task in 408 seconds (251 seconds
of processor time, much of it spent writing the traces). Two copies of the
DMA with planted faults failed the own task: a push check that ignored the
context areas failed ``a_kern_accept_own`` at step 5, and host pushes queued
whatever their result failed ``a_queue_model`` at step 4. The same two
copies failed ``a_host_accept_own``, ``a_kern_accept_own`` and
``a_queue_model`` in the DMA unit test under both simulators, and a copy
that never requested a read burst failed ``a_finish_bound`` there. These
runs were made by hand and are not part of the target.

Simulation counterparts
-----------------------

The switch checker (``pds_ctrl_switch_chk``) holds the properties of the
``switch`` prove task on drain, halt and banks under the same names, and they
run in ``make -C dv ctrl`` and in the top-level tests. It takes the incoming
slot from the sequencer's launch slot rather than from the ``PREEMPT``.

The CSR checker holds the same rules as concurrent assertions, and they run
in ``make -C dv csr`` and ``make -C dv csr-sim``:

- ``a_pos_step`` and ``a_pos_granted``, a position moves by one on a pop
  while ready and never otherwise,
- ``a_idx_lanes`` and ``a_val_lanes``, 32 lanes a chunk until the last one,
- ``a_outstanding_bound``, the reads in flight on the port,
- ``a_one_irq``, one error interrupt a walk, raised with an error,
- ``a_queue_progress``, a running SpMV queue that is empty becomes ready
  within 128 cycles in which the port is not stalled, counted from the
  release of the walk start fence.

The checker does not see ``row_ptr``, so it does not check the failing row.

The DMA checker (``pds_dma_chk``) holds the push rules and the queue rule
under the same names for all four channels. ``a_kern_accept_own`` and
``a_host_accept_own`` compute each window from the staged fields with the
full product and also check that the DMA keeps that window's end, and
``a_queue_model`` checks that a slot changes only by an accepted push on its
channel or its own finish. ``a_finish_bound`` is the progress rule in the
form the test memories allow: while the DMA holds a descriptor and
``QUIESCE`` is off, some channel starts or completes a burst or finishes a
descriptor at least once every 4,096 cycles. They run in ``make -C dv dma``
and in the top-level tests, and hold in every cycle of those runs rather
than up to a depth. The DMA unit test passed with them under both
simulators, and the top-level runs that were repeated with them passed in
the Verilator build.

Left out
--------

- JACC mode in the engine: the switch hold that withdraws a JACC row, the
  index queue that counts as ended, and a mode write or restart during a
  JACC walk. ``csr_walk`` checks the value and row-number cursors alone.
- The rate of one JACC row a cycle as a safety property. ``csr_walk`` only
  covers rows sent in two cycles in a row.
- Index and value chunks handed out after step 12 in ``csr_walk``. At
  depth 13 the proofs check every chunk handed out by step 12, which is
  the first chunk when the memory answers and the pops come at once, and
  the end of walks of one chunk as in the cover tasks.
- Array contents other than the two held values of ``csr_walk``. The
  reduction rests on the cursor never branching on array data, which was
  read in its source and is not itself proved.
- Unbounded walk proofs. The walk proofs are bounded at the depths above,
  and k-induction was not tried on them.
- Walks longer than four rows, ``row_ptr`` values of 40 or more (16 in
  JACC mode), and so more than two chunks or 15 JACC rows.
- Walks with a restart. The walk proofs start one walk and never flush it,
  so the generation drop is proved at the line reads (``a_gen``) and the
  cursor harnesses model the drop of answers at a flush.
- The lane count, lanes and mask of index and value chunks on the whole
  cursor, which need a depth beyond 16. ``csr_walk`` checks the index
  and value chunks with the abstract row walker, and the ``CONTENT``
  parameter of the cursor harness holds the same checks on the whole
  cursor.
- Unbounded proofs of the cursor and the engine. k-induction of the
  arbiter fails without invariants on its internal state, and the cursor
  and engine proofs are bounded at the depths above.
- The row_ptr limit at the end of vector memory, since ``row_ptr`` stays in
  word 0.
- A progress bound for long walks. The row walker takes one cycle for each
  empty row, so a long run of empty rows delays the next chunk without
  limit, and the bound of 16 cycles holds for walks of up to seven rows.
- The lane count, the queue depth and the width of the read port are
  package constants and keep their full values (32 lanes, two chunks a
  queue, 256 bits).
- The context engine and the units. The switch harness replaces the engine
  with a model that finishes each command within three cycles and checks
  only the commands it is given, so the row order, the addresses in the
  context areas and the PC field are left to the engine's checker and the
  ctrl unit test.
- The decode rule that a halt request holds issue in the cycle it is seen,
  which turns ``a_halt_first_bundle`` into a halt before the first bundle.
  The ctrl unit test and ``switch_halt_bank`` check that end to end.
- DMA progress as a proof. The property that every accepted descriptor
  finishes or ends in error within a bound when AXI answers within two
  cycles is in the harness (``a_finish_bound``, bit 2 of ``CHECKS``) but
  in no task, because a
  descriptor first finishes in cycle 12 and the bound needs a depth of at
  least 25. A bounded run of the whole DMA spent 385 seconds on step 8
  alone, and ``abc pdr`` on the own task did not finish in 600 seconds, so
  neither is in the target. The simulation form above is the only check
  of progress.
- DMA ownership beyond depth 9, descriptors of more than three rows or of
  pitches of 128 bytes or more, and windows at other addresses.
