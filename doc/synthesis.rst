Synthesis
=========

We synthesize the whole core (``pds_top``) for ASAP7 RVT cells at the slow corner against a 3.0 ns clock (333 MHz). The two RAM macros are kept as cells of their own libraries. The tool for each step is listed in the Tools notes (section Steps). The units can also be synthesized on their own, which we did first to find their long paths before the top level existed.

Running
-------

``make synth`` synthesizes ``pds_top`` and writes its reports to ``build/synth``, and ``make synth-units`` (or ``make synth-unit-vfma``, ``-valu``, ``-scalar``, ``-vrf``, ``-jacc``, ``-fetch``) the units to ``build/synth_units/<unit>``. Both need ``FLOW_HOME`` to point at the flow that holds the ASAP7 platform. The reports are listed in the Tools notes under Synthesis. ``units.txt`` groups every timing endpoint by the unit that holds it and shows, for each unit, the failing endpoints, the worst slack, the total negative slack (TNS) and the worst start and end registers, and a table of the failing endpoints by start unit and end unit. A full run takes 4 to 9 minutes on four threads, with the machine's load, and 3.5 GB.

Constraints
-----------

Every port has a maximum and a minimum delay. The port delays take 20 % of the period because the ports meet registered neighbours (an AXI interconnect at the top, the other units in a unit run), and half the period would charge one wire twice.

=================== ======================= =======================
Item                ``syn/pds_top.sdc``     ``syn/pds_unit.sdc``
=================== ======================= =======================
clock ``clk_i``     3.0 ns                  3.0 ns
input delay, max    600 ps                  600 ps
input delay, min    60 ps                   0
output delay, max   600 ps                  600 ps
output delay, min   0                       0
``rst_ni`` max      900 ps                  900 ps
``rst_ni`` min      60 ps                   60 ps
=================== ======================= =======================

The reset ``rst_ni`` is synchronous and is timed like the data inputs. Its maximum delay is the top's input delay plus 300 ps (10 % of the period), an allowance for the part of the reset tree that runs from the ``pds_top`` port to the units. Each unit's layout builds and times the rest of the tree inside the unit. The minimum delay takes no allowance, because the loads nearest the port see the early edge. The unit constraint gives ``rst_ni`` the top's figures, not the 0 ps minimum of the other unit ports, because the reset comes from the same port in every unit. Synthesis does not time hold, so the minimum delays take effect only in layout.

The unit constraint has one timing exception. It leaves out the paths to the trace ports (``trace.*``) of a unit. These ports feed the testbench monitor alone. They are not ports of ``pds_top``, where nothing loads them and synthesis removes their logic, and the layout port tables give them no delay for the same reason. With the 600 ps output delay the FMA slot's accumulator trace was the latest path of its unit run by the estimate (-246 ps in the first run M), and synthesis then builds the whole unit for a clock that this path sets.

Slack figures
-------------

Every run gives two setup slacks:

- The estimate is the slack by synthesis' own estimate of the layout (wires, clock tree and buffers at the ports). Synthesis builds for this figure, and we judge the 3.0 ns target by it. It is given for the latest paths of the design and of each module that is built apart (``estimate.txt``). The design's figure, in the Estimate column below, is the lower of the estimate and a timing of the whole with longer wires.
- The report is the slack of the timing report, with an ideal clock and wire loads by fan-out alone, before any buffering. It is pessimistic on nets with a wide fan-out. ``units.txt`` and the tables below use it, because it is the only figure given for every endpoint.

Full design
-----------

The full design is timed as a whole. All runs below were made by ``make synth`` with the clock at 3.0 ns, on the RTL named in the second column. Each change is described under Changes for timing.

=== ============================================== ========= ========= ========== ======== ======= =============
Run RTL                                            Cells     Registers Area (um2) Estimate Report  Report TNS
=== ============================================== ========= ========= ========== ======== ======= =============
A   before the changes below                       803,561   85,916    339,702    -110 ps  -707 ps -6,358,680 ps
B   host window, DMA head register, FMA E3 select  798,609   89,175    340,654    -350 ps  -869 ps -8,932,517 ps
C   B, FMA normalize amounts, stream divisor       797,487   89,763    340,316    -316 ps  -678 ps -8,219,340 ps
D   C, FMA normalize in E4                         790,852   89,155    339,730    -318 ps  -686 ps -6,137,940 ps
E   D, FMA clamp in E1, DMA handshake reset        785,344   89,149    339,213    -376 ps  -825 ps -6,370,795 ps
F   E, host read data zeroed at the port           788,295   89,152    339,371    -379 ps  -796 ps -7,113,462 ps
G   F, DMA request without the reset               788,531   89,157    339,486    -407 ps  -806 ps -8,281,354 ps
H   G, two DMA head registers                      790,628   89,300    339,634    -356 ps  -751 ps -7,583,388 ps
I   H, merged units, bank arbitration              1,143,832 119,626   387,032    +7 ps    -447 ps -1,456,897 ps
J   I, reduction adder and tree (withdrawn)        1,153,716 119,626   388,275    +3 ps    -767 ps -1,139,738 ps
K   I, CSR walk engine and JACC in the top         1,376,666 164,671   419,558    +2 ps    -473 ps -1,634,009 ps
L   K, context engine, switch, context ports       1,436,138 173,228   428,940    +80 ps   -416 ps -424,482 ps
M   L, CSR line reads, run M timing changes        1,609,060 206,572   452,594    -274 ps  -493 ps -713,258 ps
N   M, one-hot CSR bank rotation                   1,574,869 206,596   449,239    +55 ps   -181 ps -7,753 ps
O   N, host window decode, shadow-page strobes     1,567,494 206,588   448,727    +23 ps   -239 ps -28,073 ps
P   RTL of ``7015e9b``, ``rst_ni`` timed           1,605,931 209,462   452,622    +37 ps   -209 ps -84,568 ps
=== ============================================== ========= ========= ========== ======== ======= =============

The clock is missed in runs A to H. Runs I to L meet it by the estimate, run M misses it in the CSR line reads (see Run M of the full design), run N meets it by 55 ps and misses the report by 181 ps (see Run N of the full design), and run O meets it by 23 ps and misses the report by 239 ps (see Run O of the full design). Run P was made on commit ``391416b`` with ``SYNTH_THREADS=2``, on the present RTL and with the reset timed. It meets the clock by 37 ps by the estimate, and its report's worst endpoint is in the ALU slot (-209 ps). Of its 23,405 endpoints reached from ``rst_ni``, 22 fail the report, all bank request registers of the load-store unit (``g_bank[8].u_bank.wdata_q``, worst -8 ps). In run A the latest path by the estimate ran from the load-store unit's fixed path (``u_vlsu.u_fixed.acc_q``) through the bank arbiter to the host control's read data (``u_ctrl.rdata_q``). From run B on it runs from the same register through the arbiter to a vector-memory macro pin, in run F to the DMA read buffer. The design's figure is the lower of that estimate and a timing of the whole with longer wires, which in run H names the ALU slot's segmented reduction (``u_valu.rd_seg_q`` to ``u_seg.scan_q``, -356 ps), while the arbiter path is at -329 ps.

No change touched the arbiter, yet its path moved between -305 ps and -407 ps by the estimate from run to run (about 200 ps worse from run A to run B). We have not found why. Synthesis can move a path by several percent with any change of the text, so a difference of a few tens of picoseconds between two runs does not rank them.

Worst paths of run H
~~~~~~~~~~~~~~~~~~~~

The table gives, for each unit that holds failing endpoints, their count, the worst report slack and where that path starts. The last column is the estimate of the unit's latest path, where synthesis gives one.

========== ======= ======= ================================== ==============================================
End unit   Failing Worst   Worst start                        Estimate
========== ======= ======= ================================== ==============================================
u_vfma     3,465   -751 ps ``s3_use_rev`` (E4 select)         +28 ps (fp32 lane, E3)
u_valu     1,038   -717 ps ``u_seg`` fp16 adder (``mid_s``)   -356 ps (timing of the whole)
u_vrf      15,392  -577 ps ``u_valu.rd_seg_q``                not given
u_vlsu     1,928   -482 ps ``u_dma.u_wr.beats_left_q``        -329 ps (from ``u_vlsu.u_fixed.acc_q``)
u_fetch    1,302   -451 ps ``u_dma.u_wr.beats_left_q``        not given
u_decode   602     -419 ps ``u_dma.u_wr.beats_left_q``        not given
u_dma      776     -347 ps ``u_dma.u_wr.beats_left_q``        not given
u_scalar   1,007   -336 ps ``u_decode.s1_q``                  not given (multiplier +27 ps)
u_ctrl     39      -316 ps ``u_dma.u_wr.beats_left_q``        not given
========== ======= ======= ================================== ==============================================

The stream generators (+351 ps) and the ports (+1,444 ps) meet the report, and every path from an input port to a register meets the estimate (+276 ps). Most failing endpoints outside the ALU and FMA slots lie on one cone. A request of the DMA, the host window or the fixed path reaches the bank arbiter of the load-store unit, whose grants then reach the vector-memory macros, the client ports, the DMA and the host control, the decode hold and, through it, the fetch unit and the program memory, all in one cycle. The DMA's and the host control's share of these paths is a few gates on each side of the arbiter.

Runs I and J
~~~~~~~~~~~~

Run I was made on the RTL after the merges since run H, among them the overlapped load-store scheduler, the reduction tree of the segmented ops, the shadow configuration pages and the loop buffers of fetch, together with the bank arbitration changes listed under Changes for timing. The Jacobian accumulator and the CSR walk engine are not yet part of the top level. Its figures therefore differ from run H's for more reasons than those changes, and we made no run of the merged RTL without them. Run J added a change to the segmented reduction on top of run I. It was withdrawn, and the RTL is that of run I.

By the estimate run I meets the clock with 7 ps to spare, and the latest path is in the FMA slot (``s2_add`` to ``s3_fwd``, E3). No path of the segmented reduction or of the load-store unit is among the latest paths that the estimate lists. By the report, the failing endpoints of run I are:

========== ======= ======= ================================================ ==================================
End unit   Failing Worst   Worst start                                      Worst end
========== ======= ======= ================================================ ==================================
u_valu     1,765   -447 ps ``u_seg.wide_data_q`` (fp32 tree, first level)   ``mid_s`` of a level-1 adder
u_vfma     3,331   -406 ps ``s2_clamp`` (E3)                                ``s3_fwd``
u_dma      1,009   -384 ps ``kern_check_span_q``                            a channel's ``end_q``
u_scalar   995     -273 ps ``u_decode.s0_q``                                ``regs_q``
u_ctrl     32      -256 ps ``u_dma.kern_check_span_q``                      ``rdata_q``
u_vrf      4,779   -204 ps ``u_seg.u_single_join.u_second.u_add.mid_s``     ``slice_q``
u_fetch    233     -187 ps ``u_decode.s0_q``                                ``fetch_line_q``
u_vlsu     31      -100 ps ``u_sched.lane_half_q``                          ``u_sched.req_wdata_q``
u_agu      30      -52 ps  ``u_ctrl.u_page.apply_slot_q``                   a stream's ``last_q``
========== ======= ======= ================================================ ==================================

The bank arbitration cone no longer fails. No failing endpoint starts in the DMA's request registers, the vector-memory macro pins meet the report by 467 ps (worst start ``u_ctrl.addr_q``), the client port registers by more than 1 ns, and decode by 66 ps. The worst paths into decode and fetch now start in decode itself. The segmented reduction still fails the report in the first half of its adders (the fp32 tree's first level at -447 ps, the second level of both trees down to -439 ps, and the join's carry loop at -418 ps), and from the join's last adder to the register file through the write data (-204 ps, against -577 ps from ``u_valu.rd_seg_q`` in run H).

In run J the adders of the reduction ordered their operands by exponent alone, and each tree node registered the operand that the level above takes, so that the adder no longer waited on a 31-bit magnitude compare or on the node's end flag. A SAT proof (Yosys, run by hand) showed the new adder equal to the old one in both formats. The tree change was checked by simulation alone, with ``make -C dv valu`` and six further seeds of 8,000 ops of its testbench. It did not pay. By the report the reduction's worst path grew to -767 ps (second tree level), and a unit run on the same RTL (``make synth-unit-valu``) gave -434 ps by the report and +75 ps by the estimate, against -398 ps and +102 ps on the RTL of run I. The change was withdrawn. Between runs I and J the fetch unit, which neither changed, went from -187 ps to -444 ps by the report, which shows how far the report moves from run to run while the estimate is met and synthesis trades the spare time for area.
Runs K and L
~~~~~~~~~~~~

Run K was made after the CSR walk engine and JACC were wired into the top level, with no change for timing. Run L added the context engine, the switch sequencer, the arbiter's context port and the context ports of every unit. By the estimate run K meets the clock with 2 ps to spare and run L with 80 ps. By the report both still fail in the ALU slot's segmented reduction (the fp32 tree's first level, ``wide_data_q`` to ``u_add.mid_s``, -473 ps in run K and -416 ps in run L) and in the FMA slot's fp32 lanes (``s3_use_rev`` to ``s4_window``, -468 ps and -365 ps). In run L the fetch unit fails the report by 80 ps, the scalar slots by 76 ps and the load-store unit by 24 ps, while the CSR walk engine (+286 ps), JACC (+107 ps), the host control (+42 ps) and the context engine (+1,898 ps) meet it. Every endpoint in the CSR walk engine, where the pop path from decode's issue decision ends, meets the report in run L. Run K's report put the decode-to-scalar cone at -409 ps and the DMA at -289 ps, which run L meets, with no change of those units in between, so these figures move with the whole design as the notes on run J say.

Run M of the full design
~~~~~~~~~~~~~~~~~~~~~~~~

Run M was made with ``make synth`` (``SYNTH_THREADS=3``) on the RTL after the whole-line CSR reads and every change marked run M under Changes for timing. It took 38 minutes on a machine loaded with other jobs. The estimate misses the clock by 274 ps, on a path inside the CSR line reads (``u_csr.u_lines.turn_q`` to ``age_hold_q``), and the same registers reach the vector-memory macro addresses through the bank arbiter at -152 ps. No other path is among the latest of the estimate. A path that misses by this much makes synthesis build the whole design for a longer clock, so every report figure below was taken with less effort on the other units than in run L. The estimate is given for the whole design only, because no module was built apart.

By the report the failing endpoints are:

========== ======= ======= ================================================== ==============================================
End unit   Failing Worst   Worst path                                         Stage
========== ======= ======= ================================================== ==============================================
u_csr      184     -493 ps ``u_lines.turn_q`` to ``age_hold_q``               line request rotation
u_fetch    2,577   -478 ps ``al_pc_q`` to ``al_pc_q``                         bundle extraction and next PC
u_vlsu     997     -411 ps ``u_csr.u_lines.turn_q`` to a vector-memory macro  CSR line request through the bank arbiter
u_dma      500     -342 ps ``kern_check_base_end_q`` to a channel's ``end_q`` kernel push check
u_decode   282     -306 ps ``u_fetch.al_pc_q`` to ``de_nwords_q``             bundle extraction into the decode register
u_valu     136     -245 ps ``both_q2`` of a tree node to the next ``align_q`` segmented reduction, select and next align
u_scalar   992     -230 ps ``u_mul_s0.pp_low_high_q`` to ``regs_q``           multiplier final add and register write
u_vfma     53      -132 ps ``s3_fwd_carry`` to ``s4_exp_huge``                FMA E4 exponent, E1 and the E2 multipliers
u_agu      71      -84 ps  ``u_decode.s0_q`` to a stream's ``last_q``         stream set-up from the issue register
========== ======= ======= ================================================== ==============================================

Host control (+6 ps), the register file (+37 ps), JACC (+183 ps), the context engine (+2,282 ps) and the ports (+1,525 ps) meet the report. The CSR line reads appear in a full run for the first time. Their line data was declared as an unpacked array of 10,240 bits, which synthesis refused as a memory, and is now a packed array (see Changes for timing).

The clock rule concerns the floating-point adds. Of the failing groups, only the ALU and FMA slots hold such adds, and neither breaks the rule:

- ALU slot. The failing stage is a tree node's select, shared with the next add's align, as designed in the first run M change. The select takes a precomputed sum by a registered decision and shifts a near-path difference by a registered count, and the align compares the exponents and shifts each operand. No significand add is in this stage.
- FMA slot. No E3 endpoint fails (the worst meets the report by 143 ps). The failing endpoints are the E4 exponent fields (4, from the registered carry through the carry pick, the leading-zero count and one exponent subtraction, -132 ps), E1 of one fp32 lane (39, from the operand register through the unpack, the exponent sums and the clamp, -119 ps) and the E2 half multipliers (10, -37 ps). E4 holds no significand add, and its exponent subtraction runs beside the normalize shift, not before it. E1 holds the exponent compare and no shift. E2 holds the half multipliers beside the addend alignment, and neither waits on the other.

The other groups are control, integer or address paths: the CSR line rotation and its bank requests, fetch's bundle extraction with the PC add after the bundle length, the DMA push check, the scalar multiplier's last stage and register write, and the stream set-up.

Fetch is worse than in run L (-80 ps). Its worst endpoints are now ``al_pc_q`` itself (-478 ps), the align buffer count (-350 ps) and the program macros (-281 ps), all after the bundle length, while ``fetch_line_q`` is at -250 ps. The unit runs above met the estimate and missed the report by 97 ps, so most of this is the longer clock that the CSR path set.

Run N of the full design
~~~~~~~~~~~~~~~~~~~~~~~~

Run N was made with ``make synth`` (``SYNTH_THREADS=3``) after the one-hot bank rotation of the CSR line reads (see Changes for timing), on the RTL that also holds the reset gates of the load-store unit's bank writes and the hold of ``CTX_STATUS`` bit 2. It took 10 minutes (911 CPU seconds, 5.2 GB) on a machine shared with one top-level test run. It has 1,574,869 cells, 206,596 registers and 449,239 um2. The estimate meets the clock by 55 ps, on the INT16 accumulate of the FMA slot (``s4_stage`` to a lane's ``base_q``). By the report 133 endpoints fail, with a total negative slack of -7,753 ps:

========== ======= ======= ===================================================== ==============================================
End unit   Failing Worst   Worst path                                            Stage
========== ======= ======= ===================================================== ==============================================
u_vfma     71      -181 ps ``s1_b_sig`` to ``s2_pp_hi`` of an fp32 lane          E2 half multipliers
u_valu     53      -124 ps ``use_sum_q2`` of a tree node to the next ``align_q`` segmented reduction, select and next align
u_scalar   3       -43 ps  ``b_low_q`` to ``pp_high_low_q`` of the S0 multiplier  multiplier partial products
u_dma      6       -11 ps  ``host_check_channel_q`` to a channel's ``desc_q``     host push check
========== ======= ======= ===================================================== ==============================================

Every other unit meets the report: fetch (+3 ps), JACC (+28 ps), the load-store unit (+34 ps), the register file (+86 ps), host control (+131 ps), the CSR walk engine (+163 ps), decode (+187 ps), the stream generators (+193 ps) and the context engine (+2,268 ps). The CSR line rotation, which set run M's clock, and fetch's bundle extraction no longer fail. Neither failing floating-point group breaks the clock rule: the FMA endpoints are in the E2 multipliers, which hold no add of the floating-point kind, and the ALU endpoints are the select of a tree node shared with the next add's align, which holds no significand add, as in run M.

The trace ports of the FMA slot are not ports of ``pds_top``. The testbench monitor reads them in simulation, and synthesis removes their logic, so no endpoint of run M is a trace port. The accumulator path of the unit runs' estimate was therefore an artefact of the unit constraint. Its real part, the INT16 accumulate into the accumulators and the new base registers, meets the report in run M (``acc_q`` +64 ps, ``base_q`` +47 ps).


Run O of the full design
~~~~~~~~~~~~~~~~~~~~~~~~

Run O was made with ``make synth`` (``SYNTH_THREADS=2``) after two changes of host control: the DMA window's offsets without a register are now decoded as unmapped, and a shadow-page field write without strobes marks no group. The decode fix of a ``cfgi`` without its extension word in S1 came after this run and is not in it. It took 16 minutes (626 CPU seconds, 4.6 GB) on a machine loaded with layout runs. It has 1,567,494 cells, 206,588 registers and 448,727 um2. The estimate meets the clock by 23 ps, on the INT16 accumulate of the FMA slot (``s4_stage`` to a lane's ``base_q``). By the report 385 endpoints fail, with a total negative slack of -28,073 ps:

========== ======= ======= ===================================================== ==============================================
End unit   Failing Worst   Worst path                                            Stage
========== ======= ======= ===================================================== ==============================================
u_valu     45      -239 ps ``both_q2`` of a tree node to the next ``align_q``    segmented reduction, select and next align
u_dma      294     -160 ps ``host_check_channel_q`` to a channel's ``desc_q``     host push check
u_fetch    10      -104 ps ``u_decode.s0_q`` to ``fetch_line_q``                 bundle extraction
u_vlsu     13      -53 ps  ``lane_half_q`` to ``req_wdata_q``                    scheduler pick
u_vfma     23      -51 ps  ``s1_b_sig`` to ``s2_pp_hi`` of an fp32 lane          E2 half multipliers
========== ======= ======= ===================================================== ==============================================

The scalar slots (+22 ps), host control (+33 ps), JACC (+52 ps), the register file (+125 ps), decode (+145 ps), the CSR walk engine (+147 ps), the stream generators (+305 ps) and the context engine (+2,101 ps) meet the report. None of the RTL on these paths changed between runs N and O, so their moves (the ALU tree from -124 to -239 ps, the DMA from -11 to -160 ps) show again how far the report moves from run to run while the estimate is met. No failing endpoint breaks the clock rule, for the same reasons as in run N.

Changes for timing
------------------

Only the floating-point change of run M alters the specification's latency table: segmented ops go from 15 to 16 bundles, and the carry-to-carry latency of 3 bundles is new. The other changes keep every latency.

- Floating-point adds (run M). Every add of the ALU slot's segmented reduction now has three phases in separate stages. Align compares the exponents and shifts each operand by its own exponent difference, so the shifters do not wait for the compare, and the compare only picks a shifted operand and the order. Add forms the exact sum and two sums with the rounding injected at the two places the result LSB can take (bits 4 and 3 of the sum for an addition, 3 and 2 for a subtraction), counts the leading zeros of a near-path difference with a cap at the subnormal limit, and decides from the exact sum's top bits which rounded sum is the result. Select takes that sum, clears the LSB of a tie under ties-to-even, picks a precomputed exponent by the rounding carry, and shifts a near-path difference by the registered count. The near path (a subtraction with exponents at most one apart that loses its top bit) is exact, so it never rounds, and the far path never shifts by more than one place, so no stage holds a carry-propagate add with a full-width shift or with a wide select that waits on its carry. Select shares a stage with the next add's align, so a tree level still takes two stages, and the carry join's two adds ((first + head) + second) take four. The segmented latency grows by one bundle to 16. The carry loop (old first + tail) closes in three cycles, which the specification states as the carry-to-carry latency. The other combinations (integer sums, minimum and maximum) start from registered operands in the add stage.
- FMA slot, E4 and E5 (run M). Both normalize amounts now come from the exponent alone in E3: the right shift of a result below the normal range, and a marker bit that caps the leading-zero count of the left shift. E4 counts the leading zeros of the difference and of its reverse side by side and shifts, with no compare or negation after the count and with the reverse select beside the counters. E5 takes the rounded significand from an incrementer beside the rounding decision, and the carry into the exponent from an AND of the low bits, so no select waits on the incrementer. The latency stays at 6.
- ALU conversions (run M). The fp32 to fp16 and the integer to floating-point conversions rounded, shifted a subnormal result and selected the overflow result in one stage. The shared rounder now aligns and decides the rounding in one stage and increments and packs in the next, with the overflow and exponent chosen from precomputed values. fp32 to fp16 aligns in the stage that used to only register the operand, and integer to floating point decides in its normalize stage, so the class C latency stays at 4.
- JACC readout conversion (run M). The normalize shift moved from the rounding stage into the leading-zero stage, so the rounding add has a stage of its own. The readout latency is unchanged.
- The rounding decision, the overflow choice and the rounding injection are one package (``pds_fp_pkg``) for the ALU, FMA and JACC conversions.
- FMA slot, E3 (run M, second change). The partial products and the addend are summed once in carry-save form, with the addend complemented in E2 for an effective subtraction and a carry-in of one. E3 then adds the low half of the sum window and, beside it, the high half for both carries out of the low half. E4 picks the high half by the registered carry. It counts the leading zeros of both orders of the difference for both high halves, so the picks run beside the counters. The reverse difference is the complement of the same sum without the carry-in, so no carry runs across the whole window in E3 and no select there waits on one. The sign, and the choice of the reverse difference, come from the picked high half in E4. E3 also registers the two exponent bases (the subnormal shift plus one and plus two), so the E4 exponent fields take one subtraction after the count instead of a subtraction and an add. The leading-zero counter works on groups of eight bits, so its count is a short priority over the groups. A SAT proof (Yosys, run by hand) showed the new counter equal to the old one at the widths 8, 15, 24, 38 and 77. The latency stays at 6.
- FMA slot, register read (run M). ``fadd``, ``fsub`` and ``fwiden`` choose their second and third operands in the register-read cycle, where the op is decoded, instead of in E1 of every lane. The op's control bits reach all 48 floating-point lanes, and in run M's unit runs this fan-out started the latest E1 paths.
- FMA slot, INT16 accumulate (run M). E4 registers the accumulator that E5 adds to, taken from the values the two accumulators will hold after the current cycle, so the 40-bit add starts from a register and the accumulator index selects only after it. The accumulators and their readout are unchanged.
- Fetch (run M, second change). Each loop buffer keeps the numbers of its lines (from the line before its base to its last line) in registers beside its base. The line lookup, and the test of whether the fall-through line is still a buffered line of a body, compare line_a with these registers, with no subtraction of the base. The issue rate is unchanged.
- CSR line reads. The line data of ``pds_csr_lines`` (10,240 bits, written by 16 banks at once) was declared as an unpacked array, which synthesis took as a memory and refused. It is now a packed array, which synthesis builds as registers. Nothing else changed.
- CSR line reads, bank rotation (after run M). Each bank picked its line by comparing a binary rotation counter with every slot at every step, and this pick drove the row mux, the grant bookkeeping and the issue-hole request. The rotation start is now a register of the slots at or after it, which shifts by one slot a cycle. Each bank takes the lowest wanting slot at or after the start, or the lowest wanting slot when there is none, for the aged lines and for all lines side by side, and the one-hot pick selects the row by an AND-OR mux. The client order, the rotation and the cycle of every grant and issue-hole request are unchanged. The row of a bank that no line wants is now zero instead of the row of slot 0, and the arbiter uses the row only with a grant. A lockstep simulation of the old and new modules under random requests, grants and cancels (400,000 cycles, run by hand) found no difference at the ports, with the row compared only while its bank is wanted. In unit runs of the CSR engine before and after the change (``make synth-unit-csr``, ``SYNTH_THREADS=3``) the row outputs went from +97 ps to +1,078 ps by the report and ``age_hold_q`` from +420 ps to +1,485 ps, and the unit's latest path by the estimate moved from the rotation (+1 ps) to the JACC row output of the value reader (+143 ps). The full design was then run again as run N.

- Load-store unit, bank arbitration (run I). The fixed path's column map (which columns its access uses, their rows and the lane each column takes) is worked out in the register-read cycle and registered, so the access stage drives the arbiter from registers and the access itself stays in c+2. While a DMA or host request is aged, the scheduler is kept off every column, and an aged CSR read waits until no client is aged, so the scheduler's block no longer waits for the column decode of the DMA and host requests. The macro inputs select a granted client last, after the sources known early. A client's hole request to decode is registered, so decode sees it a cycle later and the grant no longer reaches the issue hold, and the client port's access registers load every request instead of only the granted one. The grants themselves stay in the request cycle, because a grant means that the access is made in that cycle: a DMA burst completes on its last grant, and ordering with the core rests on that. ``make -C dv vlsu`` passes, with the longest wait at 20 cycles against the bound of 48.

- Host control. A host write to vector memory now finishes a cycle after its grant, like a read, so the grant no longer reaches the response registers. In run A that path was the worst of the design (``u_dma.u_rd.u_buffer.rd_idx_q`` to ``u_ctrl.rdata_q``, -707 ps). The zero read data of an error response is now applied at the port from the response register, so the DMA's error, which comes from its push check, no longer reaches ``rdata_q`` (run E -276 ps, run F -10 ps).
- DMA, read engine. The vector-memory write request comes from two head registers behind the read-data buffer instead of the buffer's read mux, and a beat leaves the buffer by the registered fill of the head alone. The grant then moves only the head's read side, its fill count and the burst completion. A burst still completes when its last beat is granted, so completion still means that the data is in vector memory. Of the 200 worst endpoints of run A, 111 in the fetch unit and 24 in the host control started at the buffer's read pointer. With one head register (runs B to G) the grant still loaded it and popped the buffer, and in run F that was the latest register path of the design by the estimate (-317 ps, to ``u_dma.u_rd.u_buffer.count_q``). In run H the DMA's worst endpoint is at -347 ps by the report (run F -622 ps).
- DMA, reset. The reset now gates only the AXI handshakes at the port, not their internal copies, and no longer gates the vector-memory request, which the host window's request never was. In run D ``rst_ni`` reached a channel's ``remain_q`` at -42 ps by the estimate, and in run F the timing of the whole named ``rst_ni`` through the request to the DMA read buffer (-379 ps). This let one granted beat of an aborted transfer be written in the reset cycle, so the vector-memory requests of the DMA, the host window and the context engine are gated by the reset again. Runs G to L were made with the request ungated and with the reset timed. Runs M to O left every path from ``rst_ni`` out of the constraints, and the reset is now timed again (see Constraints and Reset paths).
- FMA slot. E1 zeroes the multiplier input of a clamped product, whose sticky bit alone enters the E3 sum. The choice between the difference and its reverse, which hangs on the carry out of the difference, moved from E3 to E4. E4 now also normalizes, after the leading-zero count, with the left and right shifts side by side, because only one of them is ever non-zero. E5 holds only the rounding, the packing and the write to the register file. By the estimate the fp32 lane went from -11 ps (run D) to +28 ps (run E), and from run D on no register-file endpoint has its worst path in the FMA slot (run C, 14,331 failing endpoints, -602 ps).
- Stream generators. The divisor of the circular-buffer set-up is shifted one place a cycle in a register, and its bits above the remainder decide the compare alone, so a step is one 32-bit subtraction (run B, -111 ps). They meet from run C.

On the RTL of run M, ``make -C dv vfma``, ``fetch`` and ``csr`` pass, and so do the top-level tests ``main_path``, ``issue_rate``, ``frm_kernel``, ``csr_spmv_ops``, ``illegal_bundles``, ``loop_nesting`` (seed 1) and ``random_lockstep`` (seeds 1 and 5). Seeds 2 to 4 of ``random_lockstep`` and seed 2 of ``loop_nesting`` passed on the same RTL without the grouped leading-zero counter and the CSR declaration change. The rest of the top-level list was not run. ``issue_rate`` gives the same cycle count as before the fetch change (83,116 cycles for 7,048 bundles).

With the one-hot bank rotation, ``make -C dv csr`` and ``vlsu``, the CSR line proofs (``csr_lines.sby`` tasks ``bmc`` and ``cover``), ``make lint`` and ``make elab`` pass, and so do the top-level tests ``csr_spmv_ops``, ``jacc_batch`` and ``random_csr`` (seed 1). ``spmv_kernel_16`` still fails on its figure, 5.81 nonzeros per cycle (1,791 cycles for 10,398 nonzeros), the same as before the change.

``make -C dv vfma``, ``ctrl``, ``dma``, ``agu`` and ``top`` pass on the RTL of run H. ``make -C dv vlsu``, ``valu`` and ``top`` pass on the RTL of run I, with the top level's known issues of the Jacobian accumulator and the CSR walk, which are not yet part of the top level.

Remaining misses
----------------

By the report of run H, unless another run is named, these paths fail in units that we do not change here. The bank arbitration paths of run H no longer fail in run I.

- ALU slot segmented reduction (run I). The first half of the fp32 adders in the reduction tree (``u_seg.u_single_tree``, from ``wide_data_q`` and the level-1 registers to ``u_add.mid_s``) and of the join's carry loop fail the report by up to 447 ps, and the join's last adder reaches the register file through the write data (``u_vrf.slice_q``, 4,779 endpoints, -204 ps). The estimate meets both. The adder's first half holds the magnitude compare, the exponent difference, the alignment shift and the significand add. The unit run M, with the adds split into three phases, no longer fails there (see Run M).
- Scalar register write. From the decode issue registers (``u_decode.s0_q``, ``s1_q``) to ``u_scalar.regs_q``, report -336 ps. The scalar ALU result and the write-port select share one cycle.
- Scalar multiplier partial products (``u_mul_s0``, ``u_mul_s1``, ``b_low_q`` to ``pp_high_low_q``), report -221 ps, met by the estimate (+221 ps).

These misses remain in the units that we changed:

- FMA slot. The E4 select (``s3_use_rev`` to ``s4_window``, 77 bits) misses the report by 751 ps and meets the estimate, because the report leaves its buffering out. In the unit run M it meets the report (see Run M).
- DMA. The grant still reaches the channels' ``outstanding_q`` through the burst completion, the engine arbitration (``u_vm.last_write_q``) and the write engine's read address (``u_wr.read_addr_q``, ``beats_left_q``), at -347 ps by the report. The kernel push check (``kern_check_base_end_q`` and ``kern_check_span_q`` to a channel's ``end_q``, ``desc_q`` and ``fence_mask_q``, run E -343 ps, run H -195 ps) holds the window-end add, the ownership compares and the channel load in one cycle. It can be split only with a change of the order between a kernel push and a host push that the specification fixes, or of the one-cycle response of the DMA's register bus.
- Host control. ``step_q`` is reached by the vector-memory grant (-316 ps), and ``state_q``, ``bus_wdata_q`` and ``rdata_q`` by the DMA's error response (up to -122 ps), both within the cones above.

Unit runs
---------

The unit runs in the table below were made by ``make synth-units`` before the top level existed and before the changes above. Run M repeats three of them on the current RTL.

========== ======= ========= ========== ======== ========= =========== ======
Unit       Cells   Registers Area (um2) Estimate Report    Report TNS  Target
========== ======= ========= ========== ======== ========= =========== ======
pds_vfma   219,731 29,825    29,216     +88 ps   -181 ps   -20,423 ps  met
pds_valu   237,246 10,792    26,955     -44 ps   -399 ps   -129,049 ps missed
pds_scalar 16,992  1,496     2,329      +26 ps   +108 ps   0           met
pds_vrf    127,240 16,608    17,637     +465 ps  +758 ps   0           met
========== ======= ========= ========== ======== ========= =========== ======

Scalar slots and fetch
~~~~~~~~~~~~~~~~~~~~~~

Run L fails the report in the scalar slots (decode's issue registers to the register file, -76 ps) and in fetch (-80 ps). We changed both units for these paths and ran them alone, with ``make synth-unit-scalar`` and ``make synth-unit-fetch`` (fetch was added to ``SYNTH_UNITS`` for this). All runs below were made with the reset paths left out of the constraints.

- Scalar slots. The ALU forms the sum and the difference side by side, so the op decode picks a result after the adders instead of choosing the adder's inputs, and the I-form ops reach their R-form code by clearing bit 4 rather than by a subtraction. The register file is now read through a function argument with constant indices, which the elaboration check asks for. A SAT proof (Yosys, run by hand) showed the new ALU equal to the old one.
- Fetch. The tests of whether a bundle passes the end of its first line, and whether its fall-through PC is in the next line, are worked out for every length from the word offset alone, so the bundle length only selects a result. Both targets of a loop jump are formed before the length picks one, and the lines of the refill and the head-line pop come from line_a and line_b, not from the PC adder. An induction proof over every register (Yosys ``equiv_induct``, run by hand) showed the new fetch equal to the old one.

=========== ======================== ====== ========== ======== ======================= =========== ==========
Unit        RTL                      Cells  Area (um2) Estimate Report (worst endpoint) Report TNS  Failing
=========== ======================== ====== ========== ======== ======================= =========== ==========
pds_scalar  as in run L              21,493 2,886      +16 ps   +84 ps (write data)     0           0
pds_scalar  ALU change only          21,742 2,910      +17 ps   +101 ps (multiplier)    0           0
pds_scalar  ALU and register read    21,784 2,910      +17 ps   +37 ps (multiplier)     0           0
pds_fetch   as in run L              25,355 25,656     +38 ps   -89 ps                  -1,876 ps   42
pds_fetch   first change (withdrawn) 25,292 25,658     +21 ps   -139 ps                 -4,207 ps   43
pds_fetch   as committed             25,706 25,674     +8 ps    -64 ps                  -445 ps     11
=========== ======================== ====== ========== ======== ======================= =========== ==========

A unit run gives the issue fields 600 ps as input delay, so the scalar write path does not fail there, and we compare its own endpoints. The write data at the trace port went from +84 ps to +137 ps with the ALU change and to +74 ps with both changes, and the register file (``regs_q``) from +614 ps to +469 ps and +441 ps. These moves are of the size that synthesis gives any change of the text, so the runs do not show that the scalar path of run L is closed. In fetch the worst path still runs from ``al_pc_q`` through the loop-buffer lookup and the bundle length to ``fetch_line_q``, and misses the report by 64 ps against 89 ps. The first fetch change, which chose the fall-through line by a five-bit sum of offset and length, made it worse and was replaced. We did not repeat the full-design run, so run L's figures for both paths stand.

Run M
~~~~~

Run M synthesized the three units with floating-point adds or roundings alone, after the changes marked run M under Changes for timing, with ``make synth-unit-valu``, ``make synth-unit-vfma`` and ``make synth-unit-jacc`` (``SYNTH_THREADS=4``). The full design was synthesized only after the second changes below (see Run M of the full design).

========== ======= ========= ========== ========= ========= =========== ======= =========================================
Unit       Cells   Registers Area (um2) Estimate  Report    Report TNS  Failing Worst path by the report
========== ======= ========= ========== ========= ========= =========== ======= =========================================
pds_valu   229,764 37,677    30,661     +69 ps    -44 ps    -84 ps      2       fp32 tree, add stage (``align_q`` swap to ``lead_zeros``)
pds_vfma   246,148 36,590    33,203     -246 ps   -174 ps   -66,087 ps  716     fp32 lane, E3 sum (``s2_clamp`` to ``s3_rev``)
pds_jacc   176,366 31,313    24,968     +80 ps    +203 ps   0           0       readout normalize (``norm_sticky_q``)
========== ======= ========= ========== ========= ========= =========== ======= =========================================

- ALU slot. The segmented reduction's first tree level and carry loop no longer fail the report. The two failing endpoints are in the add stage of the fp32 tree's first level, where the operand order (a register with a fan-out of about 50, unbuffered in the report) selects the adder inputs and the exact difference goes through the leading-zero count. That stage holds one carry-propagate add and no shift or wide select after it. The select stages, each shared with the next add's align, meet the report by 73 ps or more.
- FMA slot. No E4 or E5 endpoint fails the report (the E4 registers meet it by 148 ps, against -365 ps in run L). Every failing endpoint is in E3 of an fp32 lane (``s2_clamp`` and ``s2_add`` to ``s3_rev``, ``s3_fwd`` and ``s3_sign``), the significand sum with its carry-save tree, which holds no shift and no wide select. The estimate's latest path is not in the floating-point lanes. It runs from an INT16 accumulator register (``s4_stage``) to the trace port (``trace.acc_data``), an output port with the unit constraint's 600 ps output delay, and misses by 246 ps. We have not changed that path.
- JACC. Every endpoint meets both figures, and the worst is the readout conversion's new normalize stage.

Second changes
~~~~~~~~~~~~~~

The FMA slot and fetch were changed a second time for the misses above (the items marked second change, and the register-read and accumulate items, under Changes for timing). Both units were run alone again with ``make synth-unit-vfma`` and ``make synth-unit-fetch`` (``SYNTH_THREADS`` 2 or 3), under the unit constraint with its trace exception. The row marked "first RTL" is the RTL of the first run M under that constraint, synthesized by hand with the same script and file list.

========== ================== ======= ========= ========== ======== ======= ========== ======= ==========================================
Unit       RTL                Cells   Registers Area (um2) Estimate Report  Report TNS Failing Worst path by the report
========== ================== ======= ========= ========== ======== ======= ========== ======= ==========================================
pds_vfma   first RTL          257,685 36,590    34,841     +96 ps   -50 ps  -795 ps    80      fp32 lane, E3 sum (``s2_clamp`` to ``s3_rev``)
pds_vfma   second change      263,617 38,525    35,623     +30 ps   -6 ps   -38 ps     13      INT16 accumulate (``acc_set`` to ``base_q``)
pds_fetch  second change      25,317  4,047     25,672     +43 ps   -97 ps  -288 ps    9       ``loop_set_level_i`` to ``fetch_line_q``
========== ================== ======= ========= ========== ======== ======= ========== ======= ==========================================

- FMA slot. The trace exception alone took the E3 miss from -174 ps to -50 ps, because the accumulator trace no longer sets the clock that synthesis builds for. After the second change every E3 endpoint meets the report by 276 ps or more, and no E1, E2, E3 or E4 endpoint fails. The 13 failing endpoints are the new accumulator base registers of the INT16 lanes (``base_q``), reached from the ``acc_set`` control bit through the 40-bit accumulate, at -6 ps. That stage holds one integer add and a select by a registered index after it, so it keeps the clock rule. The changes were made one at a time, and each moved the worst endpoint to another stage, because synthesis spends any time that a change frees on area until the estimate is just met. With the E3 change alone the worst was E1 of two lanes (-249 ps, the fan-out of the ``fadd`` control bit), with the operand change the accumulate (-95 ps), with the accumulate change the E4 exponent (-90 ps), and with the exponent change the E4 normalize shift (-204 ps), after a leading-zero count that synthesis had built as one chain of 77 gates. The grouped counter closed that one.
- Fetch. The lookup is now a compare with registers, but the endpoints are the same. The worst path from ``al_pc_q`` to ``fetch_line_q`` misses by 93 ps (lookup, bundle length, then the line tests of the length). The worst of all starts at the loop set-up port (``loop_set_level_i``, with its 600 ps input delay) and runs through the loop-end prediction and the loop-buffer hit. The report is 33 ps worse than the first change's -64 ps, and the estimate 35 ps better, which is within the spread of the report from one build to the next. ``make -C dv fetch`` gives the same bundle counts, redirect latencies and loop stalls before and after the change, and the top-level test ``issue_rate`` passes.

Layout
------

We lay the design out unit by unit. The full design has about 1.4 million cells, far more than one run of the stock flow can place and route in reasonable time on the four threads it gets on the shared build machines, so every unit that ``pds_top`` instantiates is laid out alone, from one configuration (``syn/layout/config.mk``) and one SDC (``syn/layout/unit.sdc``). The load-store unit carries its 64 vector-memory macros (``fakeram7_2048x39``) and fetch its eight program-memory macros (``fakeram7_256x256``). The few gates of ``pds_top`` itself (the OR of the units' context read data) are not laid out.

Each unit is synthesized against the layout SDC inside a shell (``pds_<unit>_shell``) that ``syn/layout/unit_shell.py`` generates from ``pds_top`` for every run. A unit's interface ports have no size of their own, and a unit that is the top of a run would take each interface at its default parameters (a shadow-page load port of one group where ``pds_top`` gives four, for example). The shell instantiates every interface of the unit with the parameters that ``pds_top`` gives it, passes any parameters that ``pds_top`` sets on the unit, and brings each modport member out as a port named ``port.member``, the name synthesis gives an interface port of a top module. The unit is thus built exactly as it is inside ``pds_top``, and the port tables below apply to the shell unchanged. The shell holds no logic of its own.

The shell's netlist goes to the stock OpenROAD flow for ASAP7, which places it, builds the clock tree, routes it and times it at the slow (WC) and fast (BC) corners with the clock at 3.0 ns. The tool of each step is listed in the Tools notes. A unit passes when all of these hold:

- every signal net with two or more pins has wires,
- the router reports no DRC violation,
- no setup or hold slack is negative at either corner,
- no port or endpoint is left without a constraint.

``syn/layout/check_layout.py`` reads these figures from the flow's reports and fails when a report or one of its sections is missing.

Running
~~~~~~~

``make pnr`` lays out every unit into ``build/pnr/<unit>`` and prints one line of figures a unit (``make pnr-summary`` prints them again). ``make pnr PNR_UNITS="agu decode"`` takes some units only. A unit that fails does not stop the others, and the target fails at the end. The flow runs on ``NUM_CORES`` threads and synthesis on ``SYNTH_THREADS``, 4 each unless set. ``FLOW_HOME`` must point at the flow.

Port delays
~~~~~~~~~~~

Every port of a unit has a maximum and a minimum delay taken from the timing of the whole design at the unit's border, so that units that meet alone also meet when joined. ``make pnr-ports`` synthesizes ``pds_top`` with every unit kept in place and with the ports of its text, times that netlist in OpenSTA against ``syn/pds_top.sdc`` (ideal clock and wires, slow corner), and writes one table a unit to ``syn/layout/ports``. The tables are generated and committed with their generator, ``syn/layout/unit_ports.tcl``.

================ ===============================================================================
Delay            Taken from
================ ===============================================================================
input, max       latest arrival at the unit's own loads of the port
input, min       earliest arrival there, and not below 0
output, max      period less the earliest setup required time at the loads outside the unit
output, min      the latest hold required time at those loads, negated
================ ===============================================================================

The bits of a port share its worst figure. A port that the whole design leaves untimed (tied off, or read by nothing that is timed) gets 0 for both delays. The layout SDC has no timing exceptions. The tables were made on commit ``f26d52a``, with ``rst_ni`` timed (on three threads, beside other jobs). The reset arrives at 1,013 ps (max) and 141 ps (min) in twelve units, behind the buffers that synthesis put in ``pds_top``, and at 900 ps and 60 ps in the load-store unit, which it reaches unbuffered. The tables leave out the wire between two units and the clock skew between them, so a joined layout still needs a timing of the whole.

Reset paths
~~~~~~~~~~~

``make pnr-reset`` times the netlist of ``make pnr-ports`` in OpenSTA, with the same constraints and corner, and reports the worst setup and hold path from the ``rst_ni`` port through each unit's own ``rst_ni``. It fails when a unit has no timed reset path. On commit ``f26d52a`` every unit meets:

========== ========== ========
Unit       Setup      Hold
========== ========== ========
pds_agu    +1,100 ps  +238 ps
pds_decode +1,422 ps  +201 ps
pds_ctx    +1,589 ps  +165 ps
pds_ctrl   +616 ps    +232 ps
pds_scalar +1,362 ps  +190 ps
pds_dma    +596 ps    +198 ps
pds_csr    +1,251 ps  +208 ps
pds_jacc   +1,135 ps  +176 ps
pds_fetch  +1,371 ps  +170 ps
pds_vlsu   +407 ps    +153 ps
pds_vrf    +1,228 ps  +165 ps
pds_valu   +1,592 ps  +165 ps
pds_vfma   +1,390 ps  +176 ps
========== ========== ========

The latest reset path ends at a bank request register of the load-store unit (``g_bank[1].u_bank.wdata_q``). The synthesis report of that run, with wire loads by fan-out, fails 87 endpoints of this kind from ``rst_ni`` (bank request registers ``wdata_q``, worst -57 ps in ``g_bank[1]``). These figures rest on ideal wires and clock. In the routed layout of the load-store unit (see Load-store unit) the worst setup path starts at ``rst_ni`` and misses by 252 ps.

Results
~~~~~~~

Every unit but the load-store unit was laid out on commit ``f26d52a`` with the port tables of that commit, in which ``rst_ni`` is timed. Three layouts ran side by side on two threads each, each unit followed by its equivalence check, beside a run of CI and the load-store unit's layout.

========== ========= ======= ====== ========== ========= ======= ========= ======= === ======== ======= ======
Unit       Commit    Cells   Macros Area (um2) Setup WC  Hold WC Setup BC  Hold BC DRC Time     Threads Result
========== ========= ======= ====== ========== ========= ======= ========= ======= === ======== ======= ======
pds_agu    f26d52a   53,765  0      6,832      +646 ps   +30 ps  +1,362 ps +33 ps  0   1.7 min  2       pass
pds_decode f26d52a   10,613  0      1,223      +324 ps   +41 ps  +443 ps   +30 ps  0   0.7 min  2       pass
pds_ctx    f26d52a   5,740   0      683        +1,407 ps +68 ps  +1,518 ps +35 ps  0   0.5 min  2       pass
pds_ctrl   f26d52a   21,364  0      2,787      +529 ps   +47 ps  +602 ps   +34 ps  0   0.9 min  2       pass
pds_scalar f26d52a   28,157  0      3,575      +359 ps   +31 ps  +742 ps   +28 ps  0   8.5 min  2       pass
pds_dma    f26d52a   56,373  0      7,949      +462 ps   +51 ps  +551 ps   +29 ps  0   6.0 min  2       pass
pds_csr    f26d52a   177,200 0      24,352     +770 ps   +42 ps  +1,166 ps +28 ps  0   3.6 min  2       pass
pds_jacc   f26d52a   221,424 0      28,807     +685 ps   +53 ps  +1,172 ps +19 ps  0   16.1 min 2       pass
pds_fetch  f26d52a   33,924  8      27,022     +582 ps   +84 ps  +980 ps   +38 ps  0   5.0 min  2       pass
pds_vlsu   511fa8a   956,943 64     319,472    -252 ps   +61 ps  +752 ps   +14 ps  0            4/8     failed
pds_vrf    f26d52a   205,526 0      25,827     +446 ps   +45 ps  +800 ps   +37 ps  0   18.8 min 2       pass
pds_valu   f26d52a   291,278 0      36,325     +530 ps   +37 ps  +1,556 ps +13 ps  0   16.3 min 2       pass
pds_vfma   f26d52a   293,106 0      38,016     +237 ps   +38 ps  +1,286 ps +12 ps  0   15.0 min 2       pass
========== ========= ======= ====== ========== ========= ======= ========= ======= === ======== ======= ======

Every figure is from ``make pnr-unit-<unit>`` (the steps of ``make pnr``) on the commit given. Cells are the logic cells of the routed unit, buffers of the clock tree and of timing repair included, and fill, tap and decap cells left out. The area is the flow's design area, macros included. Slacks are the worst endpoint of each check at each corner after routing, with the parasitics of the routed wires. The time is that of synthesis and the whole flow on the threads given, with the other layouts of its group beside it. The load-store unit was run in parts and on four and then eight threads, so it has no time (see Load-store unit).

Every unit but the load-store unit passes: all nets routed, no router DRC violation and no negative setup or hold slack at either corner, with no port or endpoint left unconstrained. The smallest margins are the FMA slot's setup at the slow corner (+237 ps) and the hold of the FMA and ALU slots at the fast corner (+12 ps and +13 ps). In every layout the flow buffered ``rst_ni`` inside the unit and timed it with the other inputs. In the layouts of ``127ded9`` we read the worst paths from ``rst_ni`` out of the routed database in OpenROAD by hand (not a make target): the address generators at +1,064 ps setup and +101 ps hold (slow corner), and the DMA at +397 ps and +75 ps, where the latest is the reset-gated vector-memory request (``vm.req``). This was not repeated on later commits.

Load-store unit
~~~~~~~~~~~~~~~

The load-store unit is the only unit whose size is set by its macros. Its 64 vector-memory columns (``fakeram7_2048x39``, 20.33 by 166.6 um, pins on one long edge) cover 217,000 um2, against about 59,000 um2 in its 490,000 standard cells. ``syn/layout/vlsu_macros.tcl`` places the columns in a bottom and a top row of 32. The columns stand in pairs whose pins face each other across a channel of 6 um, 1 um apart back to back, and the logic fills the band of 420 um between the rows. The core is given by its corners (762.5 by 755.5 um) rather than by a utilization.

Most of the unit's wire belongs to the scheduler's pick, which chooses a row and the store data for each of the 64 columns from the 128 lanes of the four window ops. In a global placement of this floorplan the pick's cells spread evenly over the band and drive two thirds of the unit's horizontal wire, and about 17,000 nets cross a vertical line through the middle of the band. That nearly fills the band's horizontal tracks once the global router keeps a quarter of every layer in reserve, the flow's setting for ASAP7. At that reserve the global route overflowed on most gcell edges of the band while every edge kept free tracks, so for this unit the reserve is 10 % (``syn/layout/vlsu_route.tcl``, run just before global routing). Whether the wires fit is still decided by the detailed router and the layout check.

We laid the unit out on the RTL of ``53f3939`` with the configuration of ``511fa8a``, in the steps of ``make pnr-unit-vlsu`` on four threads, with the flow run up to the clock tree first and global routing run from that database with ``syn/layout/vlsu_route.tcl`` added. Every column pin has an access point. The figures, at the slow corner unless named:

================================ ================================================================
Step                             Result
================================ ================================================================
placement                        302,549 um2 of design area, 53 % of the core
clock tree                       balanced, latency 646 to 663 ps, skew 17 ps
repair after the clock tree      setup +8 ps, hold met (+0.3 ps), no failing endpoint
global route, 10 % reserve       2,048 tracks of overflow on 2,048 gcell edges, none short of tracks
timing with the global route     setup -440 ps (total -155,778 ps), hold -0.5 ps at the fast corner
detailed routing, 3 iterations   3,281 violations left, 0 antenna violations
detailed routing, flow's limit   0 violations at the 21st of 64 iterations
sign-off                         setup -252 ps (1,294 ends), hold +61 ps, BC +752 and +14 ps
================================ ================================================================

The worst setup path with the global route's wires runs from the scheduler's ``slot_ready_q`` through the pick to a column's ``req_wdata_q``. The pick crosses the whole band between its window registers and the column request registers, and its logic depth (about 37 levels) already missed the synthesis report by 53 ps in run O. The placement estimate met this path, so the miss comes from the global route's detours and layers, which the repair after global routing did not win back. Closing it needs a shorter pick in the RTL, for example the lane match and the column choice in separate cycles, which changes the scheduler's timing and was not attempted. Detailed routing was run twice more from the global route on eight threads. Cut to three iterations (``DETAILED_ROUTE_END_ITERATION=3``, 15 minutes) it left 3,281 violations. With the flow's own limit of 64 iterations it reached no violation at the 21st, and the flow then finished (51 minutes from the global route): every net routed, no DRC violation, and hold met at both corners, but 1,294 endpoints miss setup at the slow corner, by up to 252 ps. Of those, 878 are the pick's ``req_wdata_q``, 313 bank request registers and 89 the scheduler's lane state (``wait_q``, ``flight_q``, ``reading_q``). The worst runs from ``rst_ni``, which arrives at 900 ps by its port table, to ``flight_q``. ``make pnr-unit-vlsu`` therefore still fails, and ``make equiv-unit-vlsu`` was not run on the routed netlist for lack of time. The clock tree's insertion delay of about 650 ps counts in full against the port delays, which are taken with an ideal clock. The repair after the tree still met hold, and the timing with the global route misses it by 0.5 ps at the fast corner, from a DMA port address input to a bank address register.

Equivalence
-----------

``make equiv`` (or ``make equiv-unit-<unit>``) proves each routed netlist of ``make pnr`` equal to the unit's RTL. The reference is written from the RTL by synthesis' own front end, with the RAM macros as black boxes in both designs, so they are compared at their pins. The check starts both designs from a one-cycle reset, takes the stages of the unit's synthesis as hints, and lets registers without a reset power up as they like in the netlist (mode ``replace``). Where the RTL leaves a value open (an x, an undriven net, a full or parallel case), an x of the reference may take any value, and the result says so. Only a proof passes. A difference or a check that ends without an answer within ``EQUIV_WALL_S`` seconds (3,600 unless set) fails. Results go to ``build/equiv/<unit>``.

========== ========= ================== ===== ============
Unit       Commit    x of the reference Time  Result
========== ========= ================== ===== ============
pds_agu    f26d52a   don't care         15 s  proved
pds_decode f26d52a   don't care         4 s   proved
pds_ctx    f26d52a   don't care         2 s   proved
pds_ctrl   f26d52a   don't care         49 s  proved
pds_scalar f26d52a   free               91 s  proved
pds_dma    f26d52a   don't care         202 s proved
pds_csr    f26d52a   don't care         49 s  proved
pds_jacc   f26d52a   don't care         83 s  proved
pds_fetch  f26d52a   free               7 s   proved
pds_vlsu                                      not run
pds_vrf    f26d52a   don't care         116 s proved
pds_valu   f26d52a   don't care         86 s  proved
pds_vfma   f26d52a   don't care         126 s proved
========== ========= ================== ===== ============

Every check was made by ``make equiv-unit-<unit>`` on the routed netlist of the run of the same unit under Layout and compared the unit's shell. The references of the scalar slots and fetch name no open value, so their x values were left free. Every other reference names an x constant, an x index or a parallel case, so those jobs took an x of the reference as don't care. For the ALU and FMA slots the only such finding is a guarded read of a register-file port above the last one. Fetch's eight program-memory macros were compared at their pins.

Before the shell, ``pds_agu`` differed from its RTL at ``agu.addr[11]``, in the netlist before layout as well as after it. The unit reads ``load.load[k]`` for each of its four streams, while alone it took a load port of one group. Inside the shell the port has four groups, and the routed netlist is proved equal. We did not trace the old difference further than that.

Gate level
----------

``make gate`` runs two checks on the synthesized ``pds_top``, by default the netlist of ``make pnr-ports`` (the units kept in place). ``GATE_NETLIST=build/synth/pds_top.v`` takes the flat netlist of ``make synth`` instead. The cells are simulated from models without delays that synthesis writes from the ASAP7 libraries, and the RAM macros from their own models.

- ``make gate-reset`` takes the netlist from an unknown state through ten cycles of reset in the four-state simulator, with the handshake inputs low and every data input unknown. In the last reset cycle every valid and ready output must be known and low, and for 16 idle cycles after reset every valid and ready output and ``irq_o`` must be known.
- ``make gate-main-path`` builds the top-level testbench around ``dv/gate/pds_gate_top.sv``, which runs the netlist and the RTL side by side on the same inputs. The netlist drives the bus models, and the RTL carries the monitor of the lock-step harness. The top-level test ``main_path`` then runs as in ``make -C dv top``, and every handshake output and ``irq_o`` is compared in every cycle after reset, and each payload while its valid is high. This build is two-state, so it checks the netlist's function only. The unknown states are the subject of ``gate-reset``.

We measured the build on one unit first. The address generator (``pds_agu``, 33,555 cells) took under a second to compile and run in the four-state simulator and 9 s to build two-state, so both checks were run on the whole netlist.

We ran both checks on two netlists. The first is that of ``make pnr-ports`` on the RTL of ``6106aa5`` (1,599,181 cells, 207,654 registers, the units kept in place). The second is the flat netlist of run O (``GATE_NETLIST=build/synth/pds_top.v``), on the RTL with the host control changes but before the decode fix of a ``cfgi`` without its extension word in S1. Both times are on a machine loaded with layout runs. Once the reset was timed, we ran ``make gate-reset`` again on the netlist of ``make pnr-ports`` on commit ``42b40e4`` (1,644,959 cells, 210,752 registers), and did not run ``gate-main-path`` on it. Both checks passed on the netlists of ``make pnr-ports`` on ``5caebbb`` and on ``f26d52a``.

============ ======================= ============================================ ==============================
Netlist      Target                  Result                                       Time
============ ======================= ============================================ ==============================
pnr-ports    ``make gate-reset``     pass, every control output known after reset 17 s to build and run
pnr-ports    ``make gate-main-path`` pass, 4,175 cycles, 96 bundles and 70 writes 5.6 min to build and run
run O        ``make gate-reset``     pass, every control output known after reset not timed on its own
run O        ``make gate-main-path`` pass, 4,175 cycles, 96 bundles and 70 writes 7.2 min to build and run
42b40e4      ``make gate-reset``     pass, every control output known after reset not timed on its own
5caebbb      ``make gate-reset``     pass, every control output known after reset not timed on its own
5caebbb      ``make gate-main-path`` pass, 4,383 cycles, 96 bundles and 70 writes not timed on its own
f26d52a      ``make gate-reset``     pass, every control output known after reset not timed on its own
f26d52a      ``make gate-main-path`` pass, 4,383 cycles, 96 bundles and 70 writes not timed on its own
============ ======================= ============================================ ==============================

A copy of the reset testbench that never asserts ``rst_ni`` failed, with the handshake outputs unknown, so the check can fail. No planted difference between the netlist and the RTL was run through ``gate-main-path``. The netlist drives the bus models there, so a netlist that moves wrong data also fails the test's own compares of the memories and of the AXI writes.

Limitations
-----------

- The clock is met at the top level by the estimate in run O (+23 ps) and missed by the report (-239 ps). The worst paths are listed above with their figures.
- The unit runs of the FMA slot and fetch still miss the report, by 6 ps (INT16 accumulate) and 97 ps (bundle extraction to ``fetch_line_q``). Their best figures are -6 ps and -64 ps, the latter from the first fetch change.
- The unit runs give each port 20 % of the period, which hides the paths that cross units. The top-level run times them, and most of its misses cross units.
- Synthesis does not time hold. Layout times and repairs it unit by unit (see Layout), and the units are not joined in one layout.
- The equivalence check covers the routed units listed under Equivalence, not the joined design.
- The load-store unit (with the 64 vector-memory macros) routes with no DRC violation and meets hold, but misses setup at the slow corner by 252 ps on 1,294 endpoints, mostly the scheduler's pick (see Load-store unit). Its routed netlist has not been checked for equivalence.
- The layout port delays come from a timing with ideal wires and clock, so the wire, the clock insertion delay and the clock skew between two units are not budgeted. The load-store unit's own clock tree has about 650 ps of insertion delay.
- The gate-level run of ``main_path`` is two-state. Only the reset check runs the netlist with unknown values.
