Coverage
========

We measure line and branch coverage of the shipped RTL with Verilator and
check the cover points of the verification plan in the same run. The target
is 90 percent of lines and 90 percent of branches over the whole RTL, with
every cover point of the plan hit. ``make coverage`` builds every testbench a
second time with ``--coverage-line --coverage-user`` (toggle coverage off)
under ``build/cov``, apart from the test builds, runs the Verilator tests of
``make test``, merges the data and fails when a target is missed. The other
simulator counts no coverage, so its runs are not part of it, and the C++
model test holds no RTL. CI runs the target beside its other checks.

Counting
--------

The RTL is every file of the shipped list ``rtl/pds_top.f``. The macro models
(``rtl/macros``), the bound checkers and cover modules (``rtl/checkers``) and
the testbenches are left out. The checker script ``dv/cov/report.py`` merges
the data of all runs by source position, so a line counts as reached when any
instance in any testbench reached it.

- A line is a source line inside one of Verilator's line or branch points. It
  is reached when one of the points that hold it was hit.
- A branch is one of Verilator's branch points: each arm of an ``if``,
  including the implied ``else``, and each arm of a ``?:``. Case items are
  counted as lines.
- A cover point is a ``cover property`` in a bound checker. Verilator merges
  the points of a generate loop into one, so every value that a plan item
  lists (an opcode, a length, a cause) has a cover on a line of its own.

The check fails when a data file is missing, a line of it cannot be parsed, a
waiver matches no line or no point, a cover pattern matches no cover, or a
shipped file with processes has no points at all (no testbench simulated it).
A failing test also fails the target, except a known issue of the top-level
list, whose data is kept. A plan item whose line in ``dv/cov/points.txt``
ends in a known-issue reason is reported as missed without failing the
check, and it has its line among the known issues of the README. The report is ``build/cov/report.txt`` and the
unreached points are listed in ``build/cov/report_missed.txt``.

What was run
------------

.. list-table::
   :header-rows: 1

   * - testbench
     - runs
   * - FIFO
     - widths and depths 8x4, 33x2 and 64x16, seeds 1 to 5
   * - RAM wrappers
     - seeds 1 and 2
   * - host control block
     - seeds 1 to 3
   * - fetch align buffer
     - seeds 1 to 4
   * - VALU, VFMA
     - the vector sets of their test targets (VALU seed 1, VFMA seeds 1 and 2)
   * - VLSU, DMA, AGU
     - the runs of their test targets
   * - JACC
     - seeds 1 to 3, the rate set and the long set
   * - top level
     - every run of the test list of ``dv/top/Makefile``, 98 runs

The top-level runs go through the same script as ``make test``, with the
same verdicts and known issues, several at a time (``TEST_JOBS``, half the
cores unless set), and CI takes its Verilator verdicts of the top level from
them. CI sets ``TEST_JOBS`` to the number of cores, because these runs are
most of the CPU time of CI and the second simulator runs only a short list
there. Under a ``make -j`` whose job slots are offered by a named pipe (GNU
make 4.4) every run also takes one of those slots, so in CI the runs share
the cores with the other checks. Every run of ``RUNS`` in ``dv/top/Makefile`` is a coverage
run, a new test included. The script writes each run's CPU seconds (user and
system) next to its log as ``TEST.seedN.cpu``, which is what the order of
``FIRST_RUNS`` is taken from. The unit runs and their seeds are repeated in ``dv/Makefile`` under
the coverage section, so a change to a unit's test list must be made there
too. The CSR walk, the register files and fetch with decode have no unit
coverage build, and their RTL is measured by the top-level runs. The cover modules for opcodes and the DMA channel are bound in the top-level
build and are added to the coverage builds of the VALU, VFMA, VLSU and DMA
unit tests.

Results
-------

The figures below are from ``make coverage`` in one full CI run on a clean
clone, on six cores of an eight-core machine. Of the 174 top-level runs of
the coverage build 170 passed and two are listed known issues. The other two,
``vector_fma_edges`` seeds 1 and 2, aborted on a test bug (a loop label used
after it had gone out of scope) and were run again in the same coverage
build after the fix, and the report was made from that run's data files. Earlier CI
runs with 98 and 84 top-level runs gave 99.4 percent of lines and 98.4 and
98.3 percent of branches.

.. list-table::
   :header-rows: 1

   * - measure (``make coverage``)
     - reached
     - percent
     - target
   * - lines
     - 5029 of 5055
     - 99.5
     - 90
   * - branches
     - 1536 of 1550
     - 99.1
     - 90
   * - cover points of the plan
     - 29 of 30 items (409 of 411 covers), the other one a known issue
     - 
     - all

One file is below 90 percent on its own:

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
     - unreached
   * - ``rtl/valu/pds_valu_cmp.sv``
     - 61 of 73 (83.6)
     - 17 of 18 (94.4)
     - every arm of ``fp_cond`` and ``int_cond``, and the ``if`` of
       ``fp_cond_invalid``

In ``pds_valu_cmp.sv`` even the ``CMP_EQ`` arm shows no count, although the
compare ops are issued in both the unit and the top-level tests. The ALU unit
test now runs every ordered pair of the special values through every
condition of both compares in both sizes, and its coverage run
(``make -C dv cov-valu``) still counts 61 of 73 lines of that file. A probe of
our own (``make -C dv cov-return-probe``) shows that Verilator counts no line
of a case arm that returns from a function: each of the four arms is taken
10 times, and the arms that return show 0 while the same arms assigning a
result show 10. ``fp_cond`` and ``int_cond`` return from every case arm and
``fp_cond_invalid`` from an ``if``, as a reading of the file shows, but we did
not map each missed line to one of them, so these lines and branches stay
counted as unreached.

The saturating wait counters of the client ports and the CSR read port
(``pds_vlsu_port.sv`` line 88, ``pds_vlsu_csrport.sv`` line 81) would need a
request to wait for the full count, which the aging rules prevent in the runs
made. We have not shown that it cannot happen, so the
branches are not waived.

The unreached points are listed in ``build/cov/report_missed.txt``. Beyond
the two files above they are single branches in decode (five of the
duplicate-destination checks between the LS scalar result and the scalar
slots, and a bundle that reads all five VRF ports), the host control block
and its page and switch logic, the context engine, fetch, the VALU, the VRF,
JACC, the CSR cursor and the VLSU arbiter and scheduler.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - plan item
     - result (``make coverage``)
   * - every release-1 opcode of every slot with a true and a false guard
     - hit, the false guards of ``jal``, ``jr``, ``cfg``, ``rdcfg`` and
       ``dma.wait`` by the random generator
   * - every release-1 vector opcode with an all-off and a partial predicate
     - hit, ``vsync`` and ``vsegclr`` by the random generator
   * - bundle lengths, a bundle straddling a line, illegal-bundle causes
     - hit
   * - the five loop cases
     - hit
   * - rounding modes with op classes, each FP flag raised
     - hit
   * - DR1 collision hold, gather interlock, fifth scheduler op, ``vsync``
       hold
     - hit
   * - DR5 aged DMA and host clients granted on a bank busy with a strided
       op
     - hit
   * - DR5 aged DMA and host clients held by a scheduler op
     - missed, a known issue: unreachable by reasoning, since an aged client
       keeps the scheduler off every column from the cycle it ages, and the
       hold is raised only for a client still aged in the next cycle
   * - DMA push codes, fence waiting, error with a queued descriptor,
       quiesce then idle
     - hit
   * - AXI4-Lite SLVERR for an unmapped address and a refused bank write
     - hit
   * - halt, single step, each breakpoint, resume inside a loop
     - hit
   * - resume from a breakpoint while an interlock waits
     - hit, by ``resume_held_wait``

The opcode lists of the cover modules are written from the opcode table of
the interface specification and leave out the NOPs and the reserved CSR and
JACC opcodes. A partial predicate is one that is neither all zeros nor all
ones over the 32 lane bits, so a 32-bit op with only its 16 element bits set
also counts as partial. The FP classes of the FMA slot are FMA, multiply and
add for each format. In the ALU slot they are the conversions that round and
the fp segmented sums. The FP status has four flags (NV, OF, UF, NX), and each must be raised by the FMA slot.

The cases of the design review that are run as directed top-level tests are
listed in the report as not measured, because no checker holds a cover
property for them: the CSR queues (R2-1), the kernel switch (R2-2), shadow
pages (R2-5), preemption (DR2), commits against live streams (DR3), JACC
batches (DR6) and the performance targets (DR7, DR8).

Waivers
-------

Waivers are kept in ``dv/cov/waivers.txt``, one line each with the file, the
source text that finds the line, and the reason. A waiver removes the points
that start on that line. Only code that cannot be reached by construction is
waived.

.. list-table::
   :header-rows: 1

   * - file
     - line
     - reason
   * - ``rtl/ctrl/pds_ctrl_host.sv``
     - ``default`` of the ``step_q`` case
     - every named state has its own item and the register is loaded only
       with named states, reset included
   * - ``rtl/ctrl/pds_ctrl_host.sv``
     - ``default`` of the ``state_q`` case
     - as above
   * - ``rtl/dma/pds_dma_channel.sv``
     - ``default`` of the ``state_q`` case
     - as above
   * - ``rtl/fetch/pds_fetch.sv``
     - ``default`` of the host state case
     - the four states fill the two-bit encoding
