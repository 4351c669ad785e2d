Mutation testing
================

We measure how well each unit test notices a wrong design by planting one-line
faults in the RTL. Every fault is applied to a copy of the committed RTL, never
to ``rtl/`` itself, and the copy is built and run against the unit test of the
row. These are deliberate test bugs. A fault is killed when that test fails,
which includes a bound checker firing and the testbench's own cycle watchdog.

The faults live in one table, ``dv/mutants/table.csv``, with the id, file,
line, class, operator, test target, old text and new text of each. The table
is written only by ``dv/mutants/draw.py`` and is committed before any run. A
row leaves it only when it does not build or its statement is gone from the
design, and later draws only add rows. A row whose line moves stays, and is
put on the line that now does the same job.

Drawing the lines
-----------------

A line is eligible when it holds a statement that computes a value: a
continuous or procedural assignment, an if condition, a function return, or a
continuation line of one of these. We never draw comments, blank lines,
declarations, begin/end/else/case lines, loop and generate headers, instance
connections or the bare reset test ``if (!rst_ni)``. Inverting the reset test
holds the unit in reset, which every test notices, so it would only spend a
row.

A line is control when a name it assigns, or a name its if condition reads,
has a control word as one of its underscore-separated parts and no data word.
Every other line is datapath.

- Control words: state, step, valid, ready, busy, stall, flush, en, enable,
  we, ce, cnt, count, ptr, head, tail, full, empty, req, ack, grant, gnt,
  done, start, push, pop, retire, accept, issue, fire, halt, halted, run,
  running, pending, irq, kill, hold, finish, rst, use, wait, redirect, keep,
  and the AXI channel forms such as bvalid and arready.
- Data words: data, rdata, wdata, addr, value, result.

Each line gets the first operator of this fixed list that applies to it.
Operators act only on the right-hand side or the condition, and never inside
an index, a replication count or a cast width, so that the widths stay legal.

============ ============================================================
Operator     Change
============ ============================================================
eq           ``==`` and ``!=`` swapped
rel          ``<`` and ``>=`` swapped, ``>`` and ``<=`` swapped
andor        ``&&`` and ``||`` swapped, binary ``&`` and ``|`` swapped
arith        binary ``+`` and ``-`` swapped
not          if condition or ternary select inverted
const        ``1'b0`` and ``1'b1`` swapped, ``'0`` and ``'1`` swapped
offbyone     first constant plus one (minus one if it would overflow)
enum         enum constant replaced by the next member of its type
stuck0       right-hand side replaced by ``'0``
============ ============================================================

The first draw had 30 rows, half control and half datapath. Each half is
shared among the units by their eligible lines of that class (largest
remainder), and every unit gets at least one row. Within a unit and class,
``shuf`` orders the lines with the fixed random source
``dv/mutants/random_source.bin``, and the first lines in that order are kept.
The random source holds 64 KiB that ``draw.py`` makes from a fixed text seed
with SHA-256, so it can be rebuilt, and the same commit always gives the same
table.

Later draws only add rows, and they skip every line already in the table.

- A unit that lost rows gets replacements drawn from its own lines with
  ``draw.py --units <unit> --control <n> --datapath <m>``.
- A unit whose own tests pass gets its share of a 30-row draw over every unit
  with tests, drawn with ``draw.py --units <new units> --share-of <all units>``.
  The shares of the units that already hold rows are computed but not drawn.
- Rows aimed at one part of a unit are drawn with ``--sections <words>``,
  which keeps the lines under the capitals section headings that begin with
  those words, and ``--matching <pattern>``, which adds the lines whose code
  matches the pattern. A section ends at the next heading indented no deeper
  than its own, or at the first code line indented less than its heading,
  so that a heading inside a block covers only the rest of that block.

The table's header keeps the highest id drawn so far, and a new row takes the
next one, so the id of a row that left the table is never used again.

Rows leave the table through ``draw.py --drop <id>``, which refuses a row
while any line of its file holds the old text. A row whose line moved is
moved with ``draw.py --move <id> --line <n>`` (and ``--file`` when the
statement went to another file), which keeps the fault and checks that the
new line holds the same text, up to spacing. A row that left the table in
error comes back with ``draw.py --restore <id> --from <commit> --line <n>``,
which takes the row as it stood at that commit and keeps its id. No row has
failed to build so far, and ``--drop`` has no form for that case yet.

The counts below are eligible lines at commit 86f86f0, where the fourth draw
was made. The rows column gives the control rows and then the datapath rows
held in the table now (85 rows). The scalar slots were drawn apart from the
register files later and hold two control and two datapath rows of their
own, run by the scalar test, which the regs line does not count.

====== ============================== ====== ============= ============== ====
Unit   RTL                            Test   Control lines Datapath lines Rows
====== ============================== ====== ============= ============== ====
fifo   ``rtl/common/pds_fifo.sv``     fifo   14            6              1 0
ctrl   ``rtl/ctrl``                   ctrl   169           288            8 4
fetch  ``rtl/fetch``                  fetch  77            156            2 1
valu   ``rtl/valu``                   valu   112           553            4 9
vfma   ``rtl/vfma``                   vfma   32            287            2 4
vlsu   ``rtl/vlsu``                   vlsu   154           256            8 4
jacc   ``rtl/jacc``                   jacc   42            268            2 4
dma    ``rtl/dma``                    dma    131           280            4 4
agu    ``rtl/agu``                    agu    74            141            2 2
csr    ``rtl/csr``                    csr    145           370            4 4
regs   ``rtl/vrf``, ``rtl/scalar``    regs   54            265            2 2
front  ``rtl/decode``                 front  186           468            2 2
====== ============================== ====== ============= ============== ====

The table holds 64 rows, 32 control and 32 datapath. The vector, predicate
and scalar register files share one testbench, so the VRF and the scalar
slots form the unit regs. Decode is the unit front, whose testbench runs
fetch and decode together. The fetch unit keeps its own rows and test. The
RAM wrappers are not part of the draw.

Running
-------

``dv/mutants/run.py`` copies ``rtl/``, ``dv/`` and ``tools/`` of one commit
(``HEAD`` unless ``--rev`` is given) to ``build/mutants/<id>/``, checks that
the row's line still holds the old text, replaces it with the new text and
runs the build goals of the test target before the test itself. One
unmutated copy of each test target runs first, and rows of a target whose
baseline fails are not run. A failed baseline fails the run, and every
target named by ``--tests`` has its baseline run even when it has no rows,
because CI takes the verdicts of those unit tests from the baselines and does
not run them again. The copies are deleted after the run, and the
make output of each is kept in ``build/mutants/<id>.log`` with a summary in
``build/mutants/results.csv``. The script clears the caller's make flags in
every copy, so a ``make -j`` around it does not set the build width. Under a
``make -j`` whose job slots are offered by a named pipe (GNU make 4.4), every
copy also takes one of those slots while it runs, so the copies share the
cores with the other targets of that make.

``make mutants`` runs the rows of every test target in ``MUTANT_TESTS`` of the
top Makefile (fifo, ctrl, fetch, valu, vfma, vlsu, jacc, dma, csr, agu, regs,
scalar and front). It runs one copy per core (``MUTANT_PARALLEL``, ``nproc``
by default), and a copy is stopped after 1200 s (``MUTANT_TIMEOUT``). A copy
builds with one compile job. CI runs it beside the lint, tests,
elaboration and proofs, on the job slots of one make. A unit is added to the list in the change where its rows are
drawn, which is after its own tests pass.

Most of a copy's time is its build, so the copies are set up for build time:

- The unit testbenches are compiled at ``-O0``, and the simulator's run-time
  library at ``-O1``. The CSR walk, JACC and VLSU tests run long enough that
  their testbenches are compiled at ``-O1``, so that a row that hangs one of
  them still reaches the testbench's watchdog well inside the time limit.
  ``make test`` uses the same options.
- When ``ccache`` is on the path, every compile of a copy goes through it,
  with the cache in ``build/ccache``. A row's copy then takes the run-time
  library and every generated file that its line does not change from the
  cache. ``.ci/run`` installs ``ccache``. Without it the copies still run,
  and the script says so.
- The baselines start first, and then the rows of the targets whose copies
  take the most CPU time (``COST`` in ``run.py``, used only for this order),
  so that the copies left running at the end are short ones.

The script prints each copy's CPU seconds for its build and its test, and
the cache's hits and misses at the end. ``results.csv`` has the same
figures.

============== ==============================================================
Result         Meaning
============== ==============================================================
killed         the build passed and the test failed
survived       the build and the test both passed
does not build the build failed, so the row leaves the table
line gone      the line no longer holds the old text, so the row leaves it
time-out       the copy passed the wall-clock limit (``--timeout``,
               1200 s under ``make mutants``), which is not a kill
baseline fails the test fails without the fault, so the row was not run
stopped        the copy's make was ended by a signal from outside the
               script, so the test gave no verdict, which is not a kill
============== ==============================================================

A survivor is listed in ``dv/mutants/known.csv`` with its planned action until
a new test kills it or a proof shows it is equivalent. A listed survivor does
not fail the run. Every other result except killed does. At most two
equivalent survivors may be waived, each with a written reason.

Results
-------

The first draw was made from commit 205f527, and drawing it again from
scratch gave the same table. All 30 rows were run with ``python3
dv/mutants/run.py --parallel 3`` on copies of that commit, the script and settings that ``make mutants`` uses. Every baseline passed,
every row built, and 28 rows were killed. The two survivors were run a second
time with the same result. Row m002 was killed by the testbench's cycle
watchdog, and the other kills were value or protocol checks of the
testbenches and bound checkers.

After the new VFMA test step and VLSU check described below, rows m024 and
m027 were run again with ``python3 dv/mutants/run.py --parallel 2
--build-jobs 2 m024 m027`` on copies of the change that adds them. Both
baselines passed and both rows were killed. The other 28 rows were not run
again.

==== ===== ======== ======== ====== ========= ==================================
Id   Unit  Class    Operator Test   Result    Action
==== ===== ======== ======== ====== ========= ==================================
m001 ctrl  control  const    ctrl   killed
m002 ctrl  control  const    ctrl   killed
m003 ctrl  control  const    ctrl   killed
m004 ctrl  control  enum     ctrl   killed
m005 ctrl  control  andor    ctrl   killed
m006 ctrl  datapath rel      ctrl   killed
m007 ctrl  datapath stuck0   ctrl   killed
m008 fetch control  const    fetch  killed
m009 fetch control  eq       fetch  killed
m010 fetch datapath stuck0   fetch  killed
m011 fetch datapath stuck0   fetch  killed
m012 fifo  control  andor    fifo   killed
m013 valu  control  const    valu   killed
m014 valu  control  const    valu   line gone removed from the table
m015 valu  datapath stuck0   valu   killed
m016 valu  datapath arith    valu   killed
m017 valu  datapath eq       valu   killed
m018 valu  datapath andor    valu   killed
m019 valu  datapath const    valu   killed
m020 valu  datapath not      valu   line gone removed, replaced by m036
m021 vfma  control  stuck0   vfma   killed
m022 vfma  datapath const    vfma   killed
m023 vfma  datapath stuck0   vfma   killed
m024 vfma  datapath const    vfma   killed    new test, see below
m025 vlsu  control  stuck0   vlsu   line gone removed, replaced by m032 to m035
m026 vlsu  control  andor    vlsu   line gone removed, replaced by m032 to m035
m027 vlsu  control  andor    vlsu   killed    new check, see below
m028 vlsu  control  stuck0   vlsu   line gone removed, replaced by m032 to m035
m029 vlsu  datapath andor    vlsu   killed
m030 vlsu  datapath arith    vlsu   line gone removed, replaced by m032 to m035
m031 valu  datapath stuck0   valu   killed    drawn to replace m014
m032 vlsu  control  eq       vlsu   killed    new check, see below
m033 vlsu  control  const    vlsu   survived  waived, see below
m034 vlsu  control  offbyone vlsu   killed
m035 vlsu  datapath stuck0   vlsu   killed
m036 valu  control  not      valu   killed
m037 jacc  control  andor    jacc   killed
m038 jacc  datapath andor    jacc   killed
m039 jacc  datapath const    jacc   killed
m040 dma   control  eq       dma    killed    new check, see below
m041 dma   control  eq       dma    killed
m042 dma   control  eq       dma    killed
m043 dma   datapath andor    dma    survived  waived, see below
m044 dma   datapath stuck0   dma    killed
==== ===== ======== ======== ====== ========= ==================================

Row m014 left the table when the ALU slot's flag report was rewritten to OR
the flags of ops that land in one cycle, because its line no longer holds the
old text. A later draw from the ALU slot added m031, which was run with
``python3 dv/mutants/run.py m031`` and killed. The table then held 30 rows,
14 control and 16 datapath, all killed.

The load-store scheduler was rewritten (with the new ``pds_vlsu_pick``) and
the segmented reduction of the ALU slot was rebuilt. We ran the VLSU and VALU
rows again with ``python3 dv/mutants/run.py --tests vlsu valu --parallel 2
--build-jobs 2`` on copies of commit 38e2c6f. Both baselines passed, and
m013, m015 to m019, m027, m029 and m031 were killed. Five rows left the table
with ``draw.py --drop``, which removes a row only when its line no longer
holds the old text:

- m020, because ``pds_valu_seg.sv`` is now 320 lines long and has no line 419.
- m025, because line 260 of ``pds_vlsu.sv`` is now a comment.
- m026, because line 111 of ``pds_vlsu_arb.sv`` is now a declaration.
- m028 and m030, because lines 146 and 229 of the rewritten
  ``pds_vlsu_sched.sv`` are now a declaration and a blank line.

The second draw was made from commit 38e2c6f and committed before any of its
rows ran. It added 13 rows, m032 to m044, in three calls:

- ``--units vlsu --control 3 --datapath 1`` replaces m025, m026, m028 and
  m030 in kind.
- ``--units valu --control 1 --datapath 0`` replaces m020. It is a control
  row, because m031 took a datapath row for the control row m014, and this
  brings the ALU slot back to its first-draw share of 2 control and
  6 datapath rows.
- ``--units jacc dma --share-of fifo ctrl fetch valu vfma vlsu jacc dma agu``
  gives the JACC 1 control and 2 datapath rows and the DMA 3 and 2, their
  shares of a 30-row draw over those nine units.

The stream address generators' share (1 control and 1 datapath) was left out.
Both lines it would take are in ``pds_agu_stream.sv``, which is being changed
for the configuration load path and for timing, and both lines move in that
work, so the rows would be gone once it lands. The DMA lines drawn hold the
same text in that pending work.

The new rows were first run with ``python3 dv/mutants/run.py m032 ... m044
--parallel 3 --build-jobs 2`` on copies of commit a8d2f79. The four baselines
(vlsu, valu, jacc, dma) passed, every row built, and m032, m033, m040 and
m043 survived. Two got new checks and two were waived, as described under
Survivors.

After the new checks, every row of the table was run with ``make mutants
MUTANT_PARALLEL=3`` with ``MUTANT_TESTS`` still holding ctrl and fetch, on
copies of commit de0dd02. All eight baselines passed, every row built, 36
rows were killed and the waived rows m033 and m043 survived, so the run
passed. It took 1403 s on the shared machine. Row m002 was again killed by
the cycle watchdog, and every other kill was a value, protocol or count check
of a testbench or a bound checker.

That run queued every row behind all the baselines. ``run.py`` now queues
the rows of a target as soon as its own baseline passes. Replaying the run's
copy times in that order, the rows of ``MUTANT_TESTS`` (27 rows and six
baselines) take about 410 s on 8 cores, 990 s on 3 and 1430 s on 2. These
figures are estimates. ``make mutants`` was not run on 8 cores, because the
machine was shared, and a copy may run slower when 8 of them share one
machine. A baseline that times out fails ``make mutants``, which was checked
with ``MUTANT_TIMEOUT=10`` on the FIFO row, and a row that times out or
survives without a line in ``known.csv`` takes the same path.

The front end, the host control block, the FMA lanes, the bank arbitration
and the JACC and CSR wiring then moved the lines of 19 rows (m001 to m011,
m013, m023, m029, m031, m032, m034, m035 and m037), which left the table with
``draw.py --drop``. The third draw, made from the merged RTL and committed
before its rows ran, added m045 to m063 with ``--units ctrl fetch valu vfma
vlsu jacc --control 11 --datapath 8``, which brings the table back to half
control and half datapath. Two more calls gave the CSR walk engine its first
rows (m064 to m067, ``--units csr --control 2 --datapath 2``) and the stream
generators theirs (m068 and m069, ``--units agu --control 1 --datapath 1``).

The new rows were run with ``python3 dv/mutants/run.py --parallel 4`` on
copies of the commits that add them. All baselines passed except that of the
stream generators, whose unit test found a fault in the merged RTL (a page
load of the buffer length did not reach the divisor of the circular set-up).
After the fix their two rows were run again and both were killed. Of m045
to m067, 18 were killed and five survived (m046, m048, m059, m064 and m066). They are listed in
``known.csv`` with the test or proof planned for each, so they do not fail
the run.

A full ``make mutants`` on 8 cores then ended with m027 at the 600 s limit:
with the fault the load-store test runs on without failing, and its cycle
watchdog (2,000,000 cycles) lay beyond the wall-clock limit, so the row was a
time-out and not a kill. The watchdog is now 500,000 cycles, about ten times
a passing run. ``python3 dv/mutants/run.py m027`` then passed the baseline
and killed the row by the watchdog in 246 s. Every other row of that run was
killed or is listed in ``known.csv``.

The context ports of the FMA and ALU slots, the JACC, the CSR walk, the
stream generators and the DMA then moved the lines of 16 rows: m021, m022,
m024, m036, m039, m040, m043, m052, m053, m062 and m064 to m069. We compared
the line of every row of the table with the RTL of commit 86f86f0, and no
other row had moved. The 16 rows left the table with ``draw.py --drop``, and
the entries of m043, m064 and m066 left ``known.csv`` with them. The checks
added for m024 and m040 stay in their testbenches.

The fourth draw was made from commit 86f86f0 and committed before any of its
rows ran. It added 36 rows, m070 to m105, with one call per unit:

- m070 to m085 replace the dropped rows in kind: ``--units vfma --control 1
  --datapath 2``, ``--units valu --control 3 --datapath 0``, ``--units dma
  --control 1 --datapath 1``, ``--units jacc --control 1 --datapath 1``,
  ``--units csr --control 2 --datapath 2`` and ``--units agu --control 1
  --datapath 1``.
- m086 to m105 are drawn from the context logic with ``--sections CONTEXT
  SWITCH --matching 'ctx|preempt'``, with ``--count 4`` for regs and front
  and ``--count 2`` for vfma, valu, dma, agu, jacc and csr. This keeps the
  lines under the headings that begin with CONTEXT (the context ports,
  requests and images), the SWITCH block of decode's run control, and every
  line that names a context signal or the preemption stop.

The host control block and the load-store slot got no rows in this draw,
because their RTL was being changed at the time.

The new rows were run with ``python3 dv/mutants/run.py m070 ... m105
--parallel 2 --build-jobs 1 --timeout 600`` on copies of commit 18ab5ba,
held to two cores. All eight baselines (vfma, valu, dma, jacc, csr, agu,
regs and front) passed, every row built and no row timed out. 32 rows were
killed, and m078, m084, m090 and m103 survived. Every kill was a value,
field, protocol or count check of a testbench or a bound checker, and none
came from a cycle watchdog. m092 was stopped by the front end test's own
bound on the length of a kernel.

After the new stream generator check described under Survivors, the four
stream generator rows were run again with ``python3 dv/mutants/run.py m084
m085 m100 m101 --parallel 2 --build-jobs 1 --timeout 600`` on copies of
commit 9d0adb1. The baseline passed and all four rows were killed. The other
three survivors were run again on copies of the same commit with ``python3
dv/mutants/run.py m078 m090 m103 --parallel 2 --build-jobs 1 --timeout 600``.
Both baselines passed, all three survived again, and the run passed because
``known.csv`` lists them.

==== ===== ======== ======== ===== ========= ==================================
Id   Unit  Class    Operator Test  Result    Action
==== ===== ======== ======== ===== ========= ==================================
m070 vfma  control  not      vfma  killed
m071 vfma  datapath stuck0   vfma  killed
m072 vfma  datapath stuck0   vfma  killed
m073 valu  control  const    valu  killed
m074 valu  control  not      valu  killed
m075 valu  control  andor    valu  killed
m076 dma   control  enum     dma   killed
m077 dma   datapath andor    dma   killed
m078 jacc  control  const    jacc  survived  waived, see below
m079 jacc  datapath stuck0   jacc  killed
m080 csr   control  andor    csr   killed
m081 csr   control  not      csr   killed
m082 csr   datapath stuck0   csr   killed
m083 csr   datapath stuck0   csr   killed
m084 agu   control  const    agu   killed    new check, see below
m085 agu   datapath stuck0   agu   killed
m086 regs  control  andor    regs  killed
m087 regs  control  not      regs  killed
m088 regs  datapath stuck0   regs  killed
m089 regs  datapath stuck0   regs  killed
m090 front control  const    front survived  proof planned, see below
m091 front control  stuck0   front killed
m092 front datapath not      front killed
m093 front datapath stuck0   front killed
m094 vfma  control  eq       vfma  killed
m095 vfma  datapath eq       vfma  killed
m096 valu  control  not      valu  killed
m097 valu  datapath stuck0   valu  killed
m098 dma   control  andor    dma   killed
m099 dma   datapath not      dma   killed
m100 agu   control  stuck0   agu   killed
m101 agu   datapath not      agu   killed
m102 jacc  control  andor    jacc  killed
m103 jacc  datapath const    jacc  survived  test planned, see below
m104 csr   control  andor    csr   killed
m105 csr   datapath andor    csr   killed
==== ===== ======== ======== ===== ========= ==================================

The fast restore of circular streams, the context engine and the switch
sequencer then moved the lines of m045 to m048 (host control), m058 (bank
arbiter) and m084, m085, m100 and m101 (stream generators), which left the
table with ``draw.py --drop``, together with the entries of m046 and m048 in
``known.csv``. The fifth draw, committed before its rows ran, added m106 to
m120:

- m106 to m109 for the stream generators (``--units agu --control 1
  --datapath 1``, then ``--count 2 --sections CONTEXT --matching 'ctx'``).
- m110 to m112 for the load-store slot (``--units vlsu --control 1
  --datapath 0``, then ``--count 2`` in the context port).
- m113 to m116 replace the host control rows in kind (``--units ctrl
  --control 3 --datapath 1``), and m117 to m120 are drawn from the switch
  sequencer and the context engine (``--count 4 --sections SEQUENCE
  COMMANDS REQUESTS ROW CONTEXT ARBITER RESTORED --matching
  'preempt|ctx|image|save|restore'``).

The rows were run with ``python3 dv/mutants/run.py ... --parallel 3`` (stream
generators and load-store) and ``--parallel 4 --timeout 900`` (host control).
Every baseline passed. m117 survived the first run: it keeps the sequencer
waiting for a stop after the kernel ended at the boundary instead, and no
case raced a ``PREEMPT`` with ``done`` when no slot was queued. The host
control test now has that case, in which the ``PREEMPT`` must be answered and
``START`` taken again, and m117 was run again with ``python3
dv/mutants/run.py m117``: the baseline passed and the row was killed by the
testbench's cycle watchdog, because the ``PREEMPT`` is never answered. m113 and m114 survived and are listed in
``known.csv``: m113 changes the default branch of the host transaction's
step case, which no enumerated step reaches, and m114 resets the halt
request to one, which clears in the first cycle after reset. Both look
equivalent, and since both waivers are in use they wait for a proof.

==== ===== ======== ======== ===== ========= ==================================
Id   Unit  Class    Operator Test  Result    Action
==== ===== ======== ======== ===== ========= ==================================
m106 agu   control  stuck0   agu   killed
m107 agu   datapath eq       agu   killed
m108 agu   control  andor    agu   killed
m109 agu   datapath stuck0   agu   killed
m110 vlsu  control  andor    vlsu  killed
m111 vlsu  control  andor    vlsu  killed
m112 vlsu  datapath stuck0   vlsu  killed
m113 ctrl  control  const    ctrl  survived  proof planned
m114 ctrl  control  const    ctrl  survived  proof planned
m115 ctrl  control  stuck0   ctrl  killed
m116 ctrl  datapath stuck0   ctrl  killed
m117 ctrl  control  enum     ctrl  killed    new check, see below
m118 ctrl  control  const    ctrl  killed
m119 ctrl  datapath not      ctrl  killed
m120 ctrl  datapath stuck0   ctrl  killed
==== ===== ======== ======== ===== ========= ==================================

The full ``make mutants`` of the CI run that followed, on 8 cores with 1200 s
a copy, killed 64 of the 70 rows. m033 and m078 survived as waived, and m090,
m103, m113 and m114 as listed. m059, a survivor since the third draw, was
killed in that run, so it left ``known.csv``.


The scalar slots then got a unit test of their own (``make -C dv scalar``)
and a mutant unit of their own (``scalar``, the files of ``rtl/scalar``),
so the register file unit now draws from ``rtl/vrf`` only. The sixth draw
added m121 to m124 in the scalar slots (``--units scalar --control 2
--datapath 2``). The affine pointer fix in the stream generators moved the
lines of m106 and m107, and the halt and bank rules of the switch sequencer
moved m113, m116 and m117 and removed the line of m114 from ``pds_ctrl``.
These six rows left the table with ``draw.py --drop``, and m125 to m130
replace them in kind (``--units agu --control 1 --datapath 1``, then
``--units ctrl --control 3 --datapath 1``). The draw picked the line of m113
again for m127, with the same fault.

The rows were run with ``python3 dv/mutants/run.py ... --parallel 2`` (scalar)
and ``--parallel 3 --timeout 1500`` (the others). Every baseline passed.
The full ``make mutants`` of the CI run that followed, on 8 cores with 1200 s
a copy, killed 69 of the 74 rows. m033 and m078 survived as waived, m090 and
m127 as proved equivalent, and m128 as listed.

==== ====== ======== ======== ====== ========= ==============================
Id   Unit   Class    Operator Test   Result    Action
==== ====== ======== ======== ====== ========= ==============================
m121 scalar control  stuck0   scalar killed
m122 scalar control  eq       scalar killed
m123 scalar datapath const    scalar killed
m124 scalar datapath not      scalar killed
m125 agu    control  stuck0   agu    killed
m126 agu    datapath stuck0   agu    killed
m127 ctrl   control  const    ctrl   survived  proved equivalent, see below
m128 ctrl   control  const    ctrl   survived  listed, proof planned
m129 ctrl   control  not      ctrl   killed
m130 ctrl   datapath const    ctrl   killed
==== ====== ======== ======== ====== ========= ==============================

Host control was then split into ``pds_ctrl`` and ``pds_ctrl_host``, the
shadow page reads its fields through a function, and the scalar register
file is read through one. These changes moved the lines of m115, m127 and
m128 in host control and of m121 to m124 in the scalar slots, so the seven
rows left the table with ``draw.py --drop``. The seventh draw, committed
before its rows ran, added m131 to m137 in kind (``--units ctrl --control 3
--datapath 0``, then ``--units scalar --control 2 --datapath 2``). It picked
the four scalar lines of m121 to m124 again, with the same faults. The proof
of m127 left with its row. m128 is equivalent at the core by reasoning
alone, because decode clears its halted flag with the same reset, but no
proof or test of it was finished before its row left.

The seven rows were run with ``python3 dv/mutants/run.py m131 m132 m133 m134
m135 m136 m137 --parallel 2 --build-jobs 1 --timeout 2400`` on copies of the
commit that adds them. Both baselines passed and all seven rows were killed,
the host control rows by the testbench's page check and by the bound
checkers of host control and the switch sequencer, the scalar rows by the
scalar test's value and trace checks.

The floating-point timing changes rewrote the segmented reduction's adder,
combination, tree and carry join, the ALU rounder, the FMA lane's last three
stages and the JACC readout conversion, which removed or moved the lines of
m015, m017, m018, m019, m056, m075, m096 and m097 in the ALU slot, m057 in
the FMA slot and m038 in JACC. These ten rows left the table with
``draw.py --drop``, and a draw made beside the seventh replaces them in kind
(``--units valu --control 2 --datapath 6``, then ``--units vfma --control 0
--datapath 1`` and ``--units jacc --control 0 --datapath 1``). Both draws
numbered their rows from m131, so these ten were renumbered m138 to m147 when
the two were merged. The ten rows were run, under their first numbers, with
``python3 dv/mutants/run.py --parallel 2 --build-jobs 1
--timeout 900`` on copies of the change that describes them. The three
baselines passed, and nine rows were killed. m146 survived. It sets
``half_exp`` to all ones in the branch of ``pds_vfma_unpack`` that is built
where ``WIDEN`` is 0, and there ``half_exp`` is read only under
``WIDEN && half_i``, which is constant false. It looks equivalent, but no
proof was run, so it is listed in ``known.csv`` and not waived. It has since
been proved (see Closing the datapath survivors).

==== ====== ======== ======== ====== ========= ==============================
Id   Unit   Class    Operator Test   Result    Action
==== ====== ======== ======== ====== ========= ==============================
m115 ctrl   control  stuck0   ctrl   line gone removed, see m131 to m133
m121 scalar control  stuck0   scalar line gone removed, replaced by m134
m122 scalar control  eq       scalar line gone removed, replaced by m135
m123 scalar datapath const    scalar line gone removed, replaced by m136
m124 scalar datapath not      scalar line gone removed, replaced by m137
m127 ctrl   control  const    ctrl   line gone removed with its proof
m128 ctrl   control  const    ctrl   line gone removed, neither proved nor killed
m131 ctrl   control  andor    ctrl   killed
m132 ctrl   control  andor    ctrl   killed
m133 ctrl   control  enum     ctrl   killed
m134 scalar control  stuck0   scalar killed
m135 scalar control  eq       scalar killed
m136 scalar datapath const    scalar killed
m137 scalar datapath not      scalar killed
m138 valu   control  stuck0   valu   killed
m139 valu   control  not      valu   killed
m140 valu   datapath stuck0   valu   killed
m141 valu   datapath stuck0   valu   killed
m142 valu   datapath stuck0   valu   killed
m143 valu   datapath andor    valu   killed
m144 valu   datapath stuck0   valu   killed
m145 valu   datapath stuck0   valu   killed
m146 vfma   datapath const    vfma   survived  listed in known.csv
m147 jacc   datapath not      jacc   killed
==== ====== ======== ======== ====== ========= ==============================

The whole-line CSR reads replaced the CSR read arbiter and the 32-byte CSR
port, and moved or removed the lines of m080 to m083, m104, m105 and m110
to m112. These nine rows left the table with ``draw.py --drop``, and m131 to
m139 replace them in kind (``--units csr --control 3 --datapath 3``, then
``--units vlsu --control 2 --datapath 1``). The draw took m131 from the new
line reads and m137 from the new CSR grant of the bank arbiter. These nine
rows have not been run yet. That draw also numbered its rows from m131, so
they were renumbered m148 to m156 (m131 became m148 and m137 became m154) when
it was merged. The bank rotation of ``pds_csr_lines`` was then rewritten so
that no slot index can pass the end of its array, which moved the unchanged
line of m148 from 132 to 138, and its row now names line 138. The refusal of a
``PREEMPT`` that loses to ``done`` in ``pds_ctrl_host`` moved the unchanged
line of m132 from 422 to 426 in the same way.

The CI run of the merged change (on eight cores, 1200 s a copy) killed 69
rows. m033 and m078 survived as waived, m090 as proved, m146 as listed, and
m059 survived again. Its fault sends every write of the load-store port
through the two-cycle read-merge-write path, which writes the same data a
cycle later, so only a check of the write's timing can kill it. It was killed
once by timing in an earlier run, and it is listed in ``known.csv`` with a
planned test. The nine rows m148 to m156 of the CSR line reads were all killed
there, and so were the seventh draw's rows m131 to m145 and m147.

The timing changes of run M in the fetch unit and the FMA slot moved or
removed the lines of eight rows. Fetch now finds a line in a loop buffer by
comparing line_a with stored line numbers, so the old text of m050 (the
compare of ``offset_b``) is gone. m050 left the table with ``draw.py --drop``,
and ``--units fetch --control 1 --datapath 0 --sections "LINE LOOKUP"``
replaces it in kind with m157. The statements of m051 (fetch), m070 (the
accumulator write of ``pds_vfma_int_lane``), m071, m072, m094 and m095 are
unchanged and were moved to their new lines with ``draw.py --move``. m157,
m051 and m070 were run with ``python3 dv/mutants/run.py m157 m051 m070
--parallel 1 --build-jobs 1`` on copies of commit 8447878. Both baselines
passed and all three rows were killed, m157 and m051 by the align buffer's
progress assertion in the fetch checker and m070 by a write-data mismatch of
the VFMA testbench. m071, m072, m094 and m095 were not run again.

The one-hot bank rotation of ``pds_csr_lines`` removed the compare loops of
the old rotation, which no row named. The unchanged line of m148 moved from
138 to 136 and was moved with ``draw.py --move``. ``python3 dv/mutants/run.py
m148 --parallel 2 --build-jobs 1`` on a copy of commit 3f258cc passed its
baseline and killed m148 by a row chunk mismatch of the CSR testbench.

The bank request registers and the element hold of a host byte write moved
the unchanged statements of m033, m059, m060 (``pds_vlsu_port``), m154
(``pds_vlsu_arb``) and m148 (``pds_csr_lines``), which were moved with
``draw.py --move``. The wait count of the port now restarts at the client's
``gnt`` instead of the arbiter's grant, and the merge write of a partial
column is gone, so the old text of m027 and m155 is no longer in the file.
Both left the table with ``draw.py --drop``, and ``--units vlsu --control 2
--datapath 0 --sections HELD BYTE`` replaces them in kind with m162 (the row
compare of a held element in the arbiter) and m163 (the capture of the held
element in the port). The equivalence script of m033 was given the new
ports of ``pds_vlsu_port``, and ``python3 dv/mutants/equiv/prove.py m033``
proved it again. ``python3 dv/mutants/run.py m033 m059 m060 m154 m162 m163
m148 --parallel 2 --build-jobs 1`` on copies of commit c2c9b11 passed both
baselines (vlsu and csr) and killed every row but the waived m033. m059 was
killed by the write timing check of the VLSU testbench, m060 by the aging
assertion of the VLSU checker, m154 by its CSR line order assertion, m162 by
its held-element assertion, m163 by a scalar load value of the VLSU
testbench and m148 by a row chunk mismatch of the CSR testbench.
The two rows were drawn as m158 and m159 while the scheduler's draw took
the same ids, so they were renumbered m162 and m163 when the two changes
were joined, with their lines and faults unchanged.

The load-store scheduler was rebuilt in two phases, a pick window of four
ops and a retire queue of eight. The pick now takes the age order of the
window ops from an age matrix instead of the queue head, which moved the
unchanged lines of m061 and m156 in ``pds_vlsu_pick``, and decode's wider
scheduler credits moved the unchanged lines of m090 to m093. The six rows
were moved with ``draw.py --move``. No row named a line of the old
``pds_vlsu_sched``. The eighth draw, committed before its rows ran, added
m158 to m161 from the window and queue logic of ``pds_vlsu_sched`` with
``--units vlsu --control 2 --datapath 2 --sections "RETIRE QUEUE" "PICK
WINDOW" "WINDOW PLACES" "LANE STATE" "GATHER DATA" "RETIRE IN ISSUE
ORDER"``. The vlsu target now also builds and runs the scheduler's own
testbench (``tb_pds_vlsu_sched``) at read latencies of one and two cycles.

The four new rows and the two moved pick rows were run with ``python3
dv/mutants/run.py --tests vlsu --parallel 1 --build-jobs 1 --timeout 1500
m061 m156 m158 m159 m160 m161`` on copies of commit 2e7bb07. The baseline
passed, every row built, and five rows were killed by the scheduler
testbench: m061, m156 and m161 by its column read and store checks, m158 by
its check of the flags against the credits, and m160 by its cycle watchdog,
because a freed slot keeps every later op out of the pick. m159 survived. It
resets ``wait_q`` to all ones, but a slot's waiting lanes reach the pick only
while the slot is ready, the window leave also needs ready, and the address
preparation writes ``wait_q`` in the cycle that sets ready. It looks
equivalent, so it is listed in ``known.csv`` and not waived. A SymbiYosys
miter of the scheduler in the form of ``m090.sby``, with every register
compared except ``wait_q``, which was compared only for ready slots, passed
its base case, but the induction step at depth 1 was still undecided when
``prove.py`` stopped it after 1400 s, so the row is not proved and the miter
was not committed. m090 to m093 were not run again, because only their line numbers
changed.

==== ===== ======== ======== ===== ========= ==============================
Id   Unit  Class    Operator Test  Result    Action
==== ===== ======== ======== ===== ========= ==============================
m061 vlsu  datapath not      vlsu  killed    moved
m156 vlsu  datapath const    vlsu  killed    moved
m158 vlsu  control  andor    vlsu  killed
m159 vlsu  control  const    vlsu  survived  listed, proof planned
m160 vlsu  datapath const    vlsu  killed
m161 vlsu  datapath stuck0   vlsu  killed
==== ===== ======== ======== ===== ========= ==============================

Survivors
---------

The first run left two survivors, m024 and m027. Neither looked equivalent,
and no equivalence proof was run. Both are killed now.

m024 changes the reset value of the INT16 accumulators in
``pds_vfma_int_lane`` from zero to all ones. The Pipestone-DSP interface
specification (section FMA ops) says the accumulators are zero after reset,
but the VFMA vectors started both accumulators with a full-mask ``imul``, so
the reset value never reached an output. The vectors now begin with a reset
step. It reads both accumulators with ``accrd16`` and with ``accrd32`` in both
halves, all with a full mask, then does a partial-mask ``imac`` on each
accumulator and reads both halves again. The expected values come from the
generator's integer model, which starts from zero. The reads use shift 0,
because a rounding shift would also read a reset value of all ones as zero.
The fault is killed by the first ``accrd16``, which returns 0xFFFF instead of
zero.

m027 changes the wait counter of ``pds_vlsu_port`` so that it is cleared only
by a grant, or by reset while no request is raised. The counter keeps
counting while the client is idle, so the next request of that client is aged
at once. It then outranks the scheduler and asks decode for a hole before it
has waited the 16 cycles that the specification (section Vector memory)
requires. Memory contents stay right, and the earlier checks bounded the wait
only from above. We added the assertion ``a_aged_after_limit`` to
``pds_vlsu_chk``. The checker counts the cycles of each unbroken DMA and host
request without a grant, and the assertion fails when a client raises its
``age_hold`` or takes an aged grant before that count reaches 16. The VLSU
testbench also has a new phase under the one-bank strided loop, in which DMA
and host idle for 20 to 39 cycles after every access.

- The fault is killed by ``a_aged_after_limit`` on a DMA request in the first
  strided-loop phase, which is the first DMA request after a long idle spell.
- In a probe copy with the first two strided-loop phases left out and the
  simulator's error limit raised, the assertion failed 193 times in the new
  phase, on requests of both DMA and host.

The second draw left four survivors. Two are killed by new checks and two
are waived as equivalent, which used both waivers that the rules allow.

m032 inverts the first compare of the stream request in ``pds_vlsu``, so a
``vld.s`` no longer uses its stream and most non-stream ops do. The VLSU
testbench stands in for the stream generators and returned the address
without looking at the request. It now checks the request in every cycle in
which the request or a stream op is present. A ``vld.s``, ``vst.s`` or
``vldc`` must raise the request once, in its register-read cycle, with the
stream from the top two bits of ``va`` and the per-lane flag set only for
``vldc``. No other op may raise it. The expected values come from the ops that
the testbench issues. The run ends with a check that streams 1 to 3 were each
used (52, 48 and 186 uses in the passing run). The fault is killed at the
first ``vld.s``, which raises no request.

m040 inverts the channel compare of the refused interrupt in ``pds_dma``, so
a refused ``dma.go`` pulses the refused line of the three other channels. The
DMA testbench checked every push's result code but not the interrupt lines.
It now counts the refused pulses of each channel and compares them at the end
with the refusals that its model predicted for host pushes and ``dma.go``
(117, 74, 92 and 100 in the passing run). Note that ``pds_ctrl`` ORs the four
lines into ``IRQ_STATUS`` bit 6, so this fault cannot be seen at the core's
pins. The per-channel lines are still part of the DMA's interface. The fault
is killed by the new comparison, with 183, 186, 176 and 194 pulses seen.

m033 sets the default of the client port's column write enables to one. We
waived it as equivalent, because those defaults are kept only on columns
outside the access, where the port's ``need_o`` is clear, and
``pds_vlsu_arb`` reads a client's write enable only on a column that the
client needs. ``dv/mutants/equiv/prove.py m033`` checks with Yosys's
equivalence passes that the needed write enables (``we_o & need_o``) of both
ports, with DMA and host widths, are unchanged. A copy with a real fault in
the enable (``we_i || !partial``) fails the same check. The arbiter side of
the argument was read, not proved. A full eqy run on the wrapper was stopped
after 5 minutes, because it split the ports into thousands of one-bit
partitions. The row is now listed as proved rather than waived (see Closing
the datapath survivors).

m043 changes the DMA's register read data on writes and on unmapped offsets
to the value of the decoded field instead of zero. We waived it as equivalent
at the core. ``pds_ctrl`` is the only reader of that data, and it returns zero
for a register write and for any error response, and every unmapped offset
answers with an error. This was read, not proved by a tool. The register bus
interface sets no value for read data in those cases, so no unit check was
added. The row was restored later and is now proved by a tool (see Closing
the datapath survivors).

The fourth draw left four survivors. One is killed by a new check, one is
waived as equivalent, and two are listed in ``known.csv`` with a planned proof
or test. Row m043 has left the table, so the two waivers in use are m033 and
m078.

m084 sets the clear value of the written circular pointer (``ptr_cfg_q``) in
``pds_agu_stream`` to all ones. Writing any field restarts a circular stream
from that pointer, and the stream generator test always wrote the pointer when
it set up a circular stream, so the cleared value was never used. In the
clear case of its save and restore step, the test now sets up one stream with
mode, length and step only, with a length that is a power of two from 2 to
1024, and checks every readable field and four uses against its model, whose
pointer is zero after a clear. The run must make at least 20 such set-ups
(20 in the passing run). The fault is killed by the field check, which reads
a pointer of 255 with a length of 256.

m078 changes the default of ``lane_en`` in ``pds_jacc_rd`` from zero to all
ones. We waived it as equivalent. The loop that follows the default assigns
both lanes of each of the 16 output values, which is all 32 bits of
``lane_en``, in every evaluation, so the default never reaches an output. This
was read, not proved by a tool. It is now proved (see Closing the datapath
survivors).

m090 sets ``step_q`` instead of clearing it when a preempted kernel stops in
``pds_decode``. ``step_q`` is read only while ``running_q`` is set, only a
kernel start sets ``running_q``, and the start clears ``step_q`` on the same
edge. ``dv/mutants/equiv/m090.sby`` proves the row equivalent (see
Equivalence proofs below). It compares every register of decode except
``step_q``, which is compared only while ``running_q`` is set.

m103 sets the reset value of the JACC's registered context clear to one, so
the JACC clears its state once more at the first edge after reset, and a
shape write taken at that edge is lost. At the core nothing reaches the JACC
that early, but the unit's interface allows it. The JACC test now ends with
two resets whose release cycle also drives a shape write (shapes 1 and 2), so
that JACC takes the write at the first edge after reset. Each is followed by
a status check and two blocks that are closed and read out against the
generator's model, which holds the written shape. ``python3
dv/mutants/run.py m103 --build-jobs 2 --timeout 900`` on copies of the change
that adds the step passed the baseline and killed the row in 50 s. The first
readout after the reset mismatched, because the shape stayed at the full
layout, so m103 has left ``known.csv``.

m113, and m127 on the same line after the line moved, clear ``finish`` in
the default branch of the host transaction's step case, which is in
``pds_ctrl_host`` since host control was split. The step register is reset to
``STEP_DECIDE`` and only ever takes named steps, so the branch is not taken
after reset. It can be taken while reset is asserted, though. The response
registers (``resp_q``,
``rdata_q``) have no reset and load on ``finish`` from the state found at
power-up, so the response fields at the pins can differ from reset until the
first response. The host does not sample them then, because ``bvalid`` and
``rvalid`` are low. ``m127.sby`` compares the response fields only while
their valid is high, compares every other register and output, and asserts
that the step register holds one of the 12 named steps.

m114 reset the halt request of ``pds_ctrl`` to one. It was proved
equivalent by a miter like the others, but the halt and bank rules of the
switch sequencer then moved the halt request into ``pds_ctrl_switch``, so its
line is gone and the row and its proof have left.

m128 resets ``halted_prev_q`` in ``pds_ctrl`` to one, so a core that is
halted in the cycle after reset would raise no halt interrupt. Decode clears
its halted flag with the same reset, so the flag is low in that cycle and the
two copies agree from the next one. A first miter, which compared every
register from the second cycle after reset on, failed its base case, because
the miter let reset stay asserted into that cycle, where the faulted copy
takes its reset value again. It was not finished, and the row left the
table when host control was split, before any proof or test of it was done.

m059 ties ``col_full`` of ``pds_vlsu_port`` to zero, so every write of the
DMA and host ports takes the partial-column path. The port then reads its
columns in the grant cycle, writes the same data one cycle later and takes no
request in between. Memory contents stay right, and the testbench's DMA and
host drivers left an idle cycle after every grant, so the later write was
never seen. The Pipestone-DSP interface specification (section Vector memory)
now gives the cycle in which a full-column and a partial-column client write
land and the earliest grant of the client's next access. A new phase of the
VLSU testbench makes 64 writes on otherwise idle banks, each from the DMA or
the host port and each full or with one partial column, at random. Every
write is followed in the next cycle by a read of the same bytes from the same
port. The testbench compares the bank write enables of the grant cycle and of
the next cycle with the columns of the write, checks that the read is granted
in the next cycle after a full write and one cycle later after a partial
one, and checks the read data against its memory model.

- ``python3 dv/mutants/run.py m059 --parallel 1 --build-jobs 2`` on copies
  of the change that adds the phase passed the baseline and killed the row
  in 128 s, with 105 failed checks. The first was a full host write whose
  columns were not written in its grant cycle.
- m059 has left ``known.csv``.

The same change gated the load-store unit's bank writes by the reset and
kept CSR line traffic on through the strided-loop phases of the VLSU
testbench. We ran the other VLSU rows again with ``python3
dv/mutants/run.py m027 m033 m060 m061 m154 m155 m156 --parallel 2
--build-jobs 1`` on copies of it. The baseline passed, six rows were killed,
and m033 survived as waived, and ``dv/mutants/equiv/prove.py m033`` still
proves it. m027 is now first caught by ``a_csr_wait_bound`` in the first
strided-loop phase, because a client that is aged at once keeps the CSR line
off its bank for longer than 48 cycles, before ``a_aged_after_limit`` is
reached.

Equivalence proofs
------------------

``make mutant-proofs`` runs every script in ``dv/mutants/equiv`` one after
another through ``dv/mutants/equiv/prove.py <id>``, and fails unless each one
ends in a proof. The script copies the RTL to ``build/mutants/equiv_<id>``
and applies the row's fault to a second copy of the row's file from the
table's line, old text and new text, as ``run.py`` does. A row whose line has
moved is refused. m033, m043 and m146 are checked by Yosys equivalence
scripts (``.ys``), and m048, m078, m090, m127 and m128 by SymbiYosys miters
(``.sby``), which are built as follows. A script may come with
``<id>_base.sby``, a bounded check of its first cycles that ``prove.py`` runs
after it and that must pass too (m033 and m043).

- A wrapper puts the unit on plain ports (``m090_wrap.sv`` for decode,
  ``ctrl_wrap.sv`` for host control). It is read twice, once with the
  original file and once with the faulted copy, and memories are mapped to
  registers.
- ``expose -dff`` makes every register of both copies an output, except the
  few that the script names, and ``miter -equiv`` compares all outputs of the
  two copies on shared inputs.
- The top (``<id>_top.v``) assumes that both copies start in the same
  arbitrary state. The m090 top also holds reset low in the first cycle, and
  the m078 top leaves reset free. From the next cycle on
  it asserts equal outputs, and so equal registers. The registers left out
  are compared through wrapper outputs that state their invariant.
- Since every register is compared, the assertion is inductive, and
  k-induction with bitwuzla proves it at depth 1 without a bound.

``make mutant-proofs`` passed all four (m033, m090, m113, m114) in 305 s,
sharing the machine with other builds. The miters of m090, m113 and m114 took
88, 130 and 79 s, and m033 took 2.5 s on its own. After the switch sequencer
changed ``pds_ctrl``, ``python3 dv/mutants/equiv/prove.py m127`` proved the
m113 miter, renamed for its new row, again. ``make mutant-proofs`` runs in CI.
With the host control miters of the restored rows, it proved all five (m033,
m048, m090, m127 and m128) in 510 s, beside a top-level test run.

We checked that each miter can fail, on copies with faults that do change
the behaviour. Keeping ``step_q`` set after a stepped bundle in decode
(line 610), inverting ``finish`` in ``STEP_WAIT_STOP`` and never setting the
halt request (line 693) each gave an induction counterexample in the miter of
m090, m113 and m114 respectively, so none was proved. The m113 miter without
the response mask also failed, on the power-up case described above. A
first decode miter that let the two copies start in different states failed
at step 1 on registers without reset, which is why the top assumes one
starting state.

Restored rows
-------------

Before the rule above, ``--drop`` accepted any row whose numbered line no
longer held its old text, so rows left the table when their statements only
moved. Seven of them had survived their last run and were neither killed nor
proved when they left, or their proof was deleted with them:

==== ============================== ======================= ==================
Id   Now at                         Dropped when            State when dropped
==== ============================== ======================= ==================
m043 ``pds_dma.sv`` 668             context ports           waived on a reading
m064 ``pds_csr_cursor.sv`` 196      context ports           test planned
m066 ``pds_csr_regs.sv`` 178        context ports           test planned
m046 ``pds_ctrl.sv`` 248            switch sequencer        test planned
m048 ``pds_ctrl_host.sv`` 478       switch sequencer        proof planned
m127 ``pds_ctrl_host.sv`` 408       host control split      proved, proof
                                                            deleted
m128 ``pds_ctrl.sv`` 246            host control split      proof planned
==== ============================== ======================= ==================

Each came back with ``draw.py --restore``, with its own id and its fault
unchanged, on the line that does its job now. Only m066's line changed, in
its spacing. m127 carries the fault of m113, whose row was dropped after its
proof, so it stands for both. m114's statement (the halt request's reset
value) is gone from the design, so it stays out. No other row that left
the table was a listed survivor when it left (checked against the history
of ``known.csv``).

The four host control rows are settled as follows. One is killed by a new
test and three are proved equivalent. The three miters share ``ctrl_wrap.sv``,
the wrapper of the earlier m113 miter. It now reads the host transaction's
registers in ``pds_ctrl_host`` and has the outputs and masks that the m048
and m128 miters need.

m046 loads ``halted_prev_q`` with zero instead of the halted flag, so
``IRQ_STATUS`` bit 2 is set again in every cycle while the core stays halted.
The host control test read the bit after a halt but never cleared it while
the core was halted. The specification (section Interrupts) now says that the
bit is set once per halt. The test clears the bit while the core is halted,
once after the halt request and once after a single step, and reads
``IRQ_STATUS`` eight cycles after each clear, expecting the bit clear. It also
expects the step to set the bit again. ``python3 dv/mutants/run.py m046
--parallel 2 --build-jobs 1`` passed the baseline (162 s) and killed the row
in 16 s, at the first read after the clear, so m046 has left ``known.csv``.

m048 sets the host transaction's strobe register to all ones on a read
instead of zero. A read then shows all-ones strobes on the vector-memory
port, and a read of a program bank or a DMA register loads the last write's
data into the bus write register, which fetch and the DMA registers see as
write data. None of the three takes write data or strobes without a write
request. The VLSU host port (``pds_vlsu_port``) forms its column needs, write
enables and merge only under ``we_i``, the DMA writes a register only under
``regs.we``, and fetch writes the merged line only for a request with ``we``
set. This was read, not proved. ``m048.sby`` compares every register and
output of the two copies of ``pds_ctrl``, with these exceptions:

- Write data and strobes of the three ports are compared only while the port
  raises a write request.
- The strobe register is compared only while the transaction is a write.
- The bus write register is compared only through the ports.

The miter also asserts that a merge step belongs to a write, because a merge
loads write data under the strobes. ``python3 dv/mutants/equiv/prove.py
m048`` proved it in 118 s. Without the masks the miter is not proved, and a
bounded run of it (depth 6) fails at step 1, where a start state that takes a
read in the reset cycle shows all-ones strobes on the vector-memory port.

m127 is the m113 miter on the split files. ``m127.sby`` reads the original
and the faulted ``pds_ctrl_host.sv``, with ``pds_ctrl.sv`` and the other host
control files from the RTL, and masks, compares and asserts as described for
m113 above. ``python3 dv/mutants/equiv/prove.py m127`` proved it in 99 s.

m128 resets ``halted_prev_q`` to one. ``m128.sby`` compares every register
except ``halted_prev_q``, which the wrapper shows as zero in the first cycle
after reset, so the miter holds for a reset of any length. The miter assumes
that the halted input is low in the first cycle after reset, and it needs
that assumption. Without it the miter is not proved, and a bounded run
(depth 6) fails at step 2 with the core halted in the first cycle after reset,
where only the original copy sets ``IRQ_STATUS`` bit 2. The assumption holds
in ``pds_top``, because the input is decode's halted flag, which is low while
decode's ``running_q`` is low, and decode clears ``running_q`` with the same
reset. The specification (section Reset) also leaves both kernel slots idle
after reset. The new assertion ``a_idle_after_reset`` in ``pds_ctrl_chk``
checks in simulation that the core is neither running nor halted in the cycle
after a reset cycle. It held in the three seeds of the host control test
under both simulators, and in 36 of the 130 Verilator runs of the top-level
list, which include every reset test and the debug and run-control tests
(``reset_core_mid_traffic`` seed 1 failed as its known issue does). The
other top-level runs were not made with it.
``python3 dv/mutants/equiv/prove.py m128`` proved the miter in 91 s.

Each of the three miters fails on a copy that holds a behaviour-changing
fault besides the row's own. Inverting ``finish`` in ``STEP_WAIT_STOP``
(m127), the fault of m046 (m128) and all-ones strobes on every write (m048)
each gave an induction counterexample, in 157, 123 and 148 s, so none was
proved. The proofs ran two at a time on a machine shared with other builds.

Closing the datapath survivors
------------------------------

The restored rows of the DMA and the CSR walk and the listed or waived rows of
the FMA slot, JACC and load-store slot were each killed or proved as follows.
The rows were run with ``python3 dv/mutants/run.py <ids> --parallel 2
--build-jobs 1`` and the proofs with ``python3 dv/mutants/equiv/prove.py
<id>``, on a machine shared with other builds.

m043 changes the DMA's register read data after a mapped write and after an
unmapped read from zero to the decoded field. The interface specification
gives no value for the DMA's register port in those cases, so no unit check
can kill the row, and we proved it equivalent at the level of host control
and the DMA together, which is where it is equivalent. ``m043_wrap.sv``
joins ``pds_ctrl_host`` and ``pds_dma`` by their register bus and leaves every
other port of both free in every cycle. ``pds_ctrl_host`` is the only reader
of that bus in the core, which was read, not proved. The proof has two parts:

- ``m043.ys`` matches every register and named wire of the original and
  faulted copies, except the read data registers of both modules and the two
  wires between them. The wrapper adds ``dma_read_data_o``, the DMA's read
  data gated by an answered read with no error while host control waits for
  it, and the host's own AXI4-Lite read data is zero with an error response.
  ``equiv_simple -seq 2`` and ``equiv_induct -seq 2`` prove every matched
  signal, so the two copies never diverge once they have agreed for two
  cycles.
- ``m043_base.sby`` checks that base case. It is a miter with every matched
  wire as an output, both copies in one arbitrary start state (the read data
  registers included), reset free, and a bounded check with bitwuzla of the
  first three cycles.

``python3 dv/mutants/equiv/prove.py m043`` proved all 29,101 matched bits in
281 s and passed the base case in 59 s. On a copy with a fault in the same
statement that does change behaviour (reads answered with zero, writes with
the field), the equivalence script left 64 bits unproved and the base case
gave a counterexample at cycle 1. m043 is therefore listed as proved, with
the level and the reading above.

m064 inverts ``reader_start`` where a CSR cursor loads the element offset of
its array in the head line. It survived when the CSR port read 32 bytes at a
time. With the whole-line reads the fault reloads the offset from the pop
position in every cycle, so a chunk built ahead of the pops takes its lanes
from the wrong half of the line. The CSR unit test already draws every array
base at a 2-byte alignment. Run on copies of the restored table (commit
42abdbd) and again on the change below, the baseline passed and the row was
killed both times by the value queue check (``value chunk 1``), so m064 has
left ``known.csv`` with no new test.

m066 resets the CSR walk's JACC mode flag to one. The queues behave alike in
both modes before a walk starts, so pops and the group 7 fields are the same
either way, and the row survived the first run above. The flag is saved in the
walk's context row (bit 175), though, and that row is written to the context
area in vector memory, where the host can read it. The interface
specification (section Row packing) now states the row after reset and after
the clear of a fresh start: zero except the no-walk flag of each queue field.
The CSR unit test reads the row back over the context port right after the
first reset, after each reset in the middle of a walk, and after each cleared
fresh start (31 to 44 reads a seed, at least 9 required), and about half of
the walks that are reset are now JACC walks. The five seeds of ``make -C
dv/unit/csr test`` pass. On copies of the change the baseline passed and the
row was killed by the first read after reset, which found bit 175 set.

m146 sets ``half_exp`` to all ones in the ``g_no_half`` branch of
``pds_vfma_unpack``. ``m146.ys`` reads the unpacker at the three parameter
sets that ``pds_vfma_fp_lane`` instantiates (fp16 with ``WIDEN`` 0, fp32 with
``WIDEN`` 0 and fp32 with ``WIDEN`` 1) and proves all 107 output bits of the
original and faulted copies equal with ``equiv_simple``. The unpacker is
combinational, so no unrolling or start state is involved. ``half_i`` is a
free input, which covers more than the FMA slot, where it is tied low for
both ``WIDEN`` 0 instances. The proof took about a second. A copy that also
sets ``half_exp`` to all ones in the ``g_half`` branch, a fault that does
change fwiden, left 22 output bits unproved.

m078 changes the default of ``lane_en`` in ``pds_jacc_rd``. ``m078.sby`` is a
miter of the readout module on its own ports, built as in Equivalence proofs,
with every register compared (the control pipeline mapped from a memory to
registers). It passed by k-induction at depth 1 in 57 s. A copy that also
sets the odd bits of ``lane_en`` from ``present`` instead of ``enable`` was
not proved (induction counterexample). A first Yosys ``equiv_induct`` script
also proved the row, but without a start state (see Limits), so the miter
replaced it.

m033 is proved by ``m033.ys`` as described under Survivors, which uses
``equiv_induct`` with its default of four cycles. ``m033_base.sby`` now checks
that base case: both ports of the wrapper from one start, with every register
and every wire that the script matches compared for five cycles. It passed
in 4 s, and on the copy with the fault in the enable (``we_i || !partial``)
it gave a counterexample at cycle 1. ``python3 dv/mutants/equiv/prove.py
m033`` passed with both parts, so its line in ``known.csv`` now reads proved
rather than waived. With m043 and m078 proved, no row of the table is waived.

On the commit that lists the proved rows, ``python3 dv/mutants/run.py m043
m078 m146 --parallel 1 --build-jobs 1`` passed the DMA, JACC and FMA
baselines, and the three rows survived as listed in ``known.csv``, so the
run passed. After the base case of m033 was added, ``make mutant-proofs``
passed all five rows (m033, m043, m078, m090 and m146, with the base cases
of m033 and m043) in 582 s on a machine shared with other builds.

In the CI run of the merged change (``.ci/run`` on a clean clone, eight
cores) ``make mutants`` ran all 81 rows: 73 were killed and 8 survived
(m033, m043, m048, m078, m090, m127, m128 and m146), and ``make
mutant-proofs`` proved each of the eight equivalent in the same run. No row
is waived.

DMA register decode
-------------------

Host control no longer decodes the DMA window. The DMA gives the decode of
the held offset on the register bus (``mapped`` and ``read_write``), and host
control takes from it the answer to a write with no strobes, the choice of a
merge, and whether an error is an unmapped offset or a refused push. Eight
rows moved with their lines, and we moved them with ``draw.py --move``, each
with its own fault:

==== ===================== ======== ========
Id   File                  Old line New line
==== ===================== ======== ========
m043 ``pds_dma.sv``        668      670
m077 ``pds_dma.sv``        569      571
m098 ``pds_dma.sv``        206      208
m099 ``pds_dma.sv``        696      700
m048 ``pds_ctrl_host.sv``  487      480
m127 ``pds_ctrl_host.sv``  417      410
m131 ``pds_ctrl_host.sv``  310      303
m132 ``pds_ctrl_host.sv``  435      428
==== ===================== ======== ========

The lines that the change removed or rewrote held no row, so no row left the
table.

m043 is proved on the reading that host control is the only reader of the
DMA's register bus. The change keeps that reading. ``pds_top`` joins the bus
only between ``pds_ctrl`` and ``pds_dma`` (read, not proved), and the two new
wires carry the decode of the offset, not read data, while the row's fault
changes only the read data register. ``m043_wrap.sv`` joins the two modules by
the interface, so ``m043.ys`` matches the new wires like any other.
``python3 dv/mutants/equiv/prove.py m043`` proved all 29,103 matched bits in
137 s and passed the base case in 37 s. ``ctrl_wrap.sv`` takes the two wires
as free inputs, and ``prove.py`` proved m048, m127 and m128 again in 54, 55 and
73 s.

``python3 dv/mutants/run.py m077 m098 m099 m043 m131 m132 m048 m127
--parallel 1 --build-jobs 1`` passed the DMA and host control baselines,
killed m077, m098, m099, m131 and m132, and m043, m048 and m127 survived as
listed in ``known.csv``.

The DMA test target used to pass while a bound checker reported a failed
assertion. The run goes on to 100 errors, and the verdict came from the
testbench's own count. The target now also fails on any error message. A copy
with ``mapped`` tied high, run with the new decode sweep left out, failed the
target on ``a_regbus_mapped_error``, and it passed the target before this fix.

Limits
------

- Yosys's ``equiv_induct`` proves only that the two copies do not diverge
  once every matched signal has agreed for as many cycles as its ``-seq``.
  It has no base case, so each script that uses it (m033 and m043) comes
  with a bounded check of its first cycles from a common start.
- A SymbiYosys miter of host control and the DMA for m043, proved by
  k-induction at depth 1 or 3 with bitwuzla or yices, had not finished after
  15 to 25 minutes and was stopped, which is why m043 uses the equivalence
  script with a bounded base case instead.
- The class comes from signal names, so it can miss. For example ``read_q`` in
  ``pds_vlsu_port`` acts as a read-valid flag but counts as datapath.
- A row names a line number. Any later edit that moves the line makes the row
  ``line gone`` in ``run.py`` until it is moved with ``draw.py --move``.
- Rows run only the Verilator targets of their tests. The second simulator's
  targets were not used for mutants.
- A fault can stay silent in one test target and show only at the top level.
  Those rows still count as survivors of their unit.
- The build options were chosen from one baseline and one row of each
  target, run with ``python3 dv/mutants/run.py --parallel 2`` on a machine
  shared with other builds. Compiling the host control testbench at ``-O0``
  instead of the default ``-Os`` took its build from 355 to 129 CPU seconds,
  and its test from 1 to 2. In their baseline copies the VLSU, JACC and CSR
  tests took 85, 137 and 70 CPU seconds at ``-O0`` against 20, 31 and 7 at
  ``-O1``, and a VLSU row (m027) was stopped by hand after it had run for
  over 700 CPU seconds at ``-O0``, which is why those three stay at ``-O1``.
- How much the cache saves depends on the row. A line in a module that the
  simulator keeps apart changes only its own files (m091, m049 and m118
  built in 5 to 18 CPU seconds), but a line in a module that is inlined into
  the top changes every generated file, and the copy builds in full (m115,
  146 CPU seconds against 185 for its baseline).
- With ``-O1`` the VLSU row m027 was killed by the testbench's cycle
  watchdog after 186 CPU seconds of its test, so a row that hangs one of the
  long tests costs minutes even so.
- A full ``make mutants`` has not been run with these options, so the
  stage's time is known only from the CPU seconds of the rows above.
- A copy that is ended from outside the script shows as ``stopped`` only
  when make itself dies by the signal. When make outlives its ended child,
  the copy shows as ``killed`` or ``does not build``, and that result says
  nothing about the row.
- ``--sections`` and ``--matching`` select lines by heading words and by a
  pattern, so a line of the context logic under another heading that names
  no context signal is not drawn.
