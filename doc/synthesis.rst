Unit synthesis
==============

We synthesize the finished units on their own, before the top level exists, to find the long paths early. The units are the FMA slot (``pds_vfma``), the ALU slot (``pds_valu``), the scalar slots (``pds_scalar``) and the vector register file (``pds_vrf``). Each unit is the top of its own run and keeps its interface ports. Synthesis turns every interface port of the top into one plain port per modport member (``vrf_wr.data``, for example), so no wrapper modules are needed.

The libraries and cell restrictions are those of ``make synth``: ASAP7 RVT cells at the slow corner, with the same cells excluded. The tool for each step is listed in the Tools notes (section Steps).

Running
-------

``make synth-units`` synthesizes the four units, and ``make synth-unit-vfma`` (or ``-valu``, ``-scalar``, ``-vrf``) one of them. ``FLOW_HOME`` must point at the flow that holds the ASAP7 platform. The file list of a unit is written to ``build/synth_units/<unit>/files.f`` from ``rtl/common`` and the unit's own folder, and the reports go to the same folder, in the files that the Tools notes list under Synthesis.

Constraints
-----------

All units share one constraint file, ``syn/pds_unit.sdc``:

=================== ==========================
Item                Value
=================== ==========================
clock ``clk_i``     3.0 ns (333 MHz)
input delay, max    600 ps (20 % of the period)
input delay, min    0
output delay, max   600 ps (20 % of the period)
output delay, min   0
=================== ==========================

The units meet through wide buses, and half the period at every port would charge a 512-bit read or write port twice for one wire. We therefore give each port 20 % of the period. The minimum delays take effect only in layout, because synthesis does not time hold.

Slack figures
-------------

Every run gives two setup slacks, and the tables show both:

- The estimate is the slack by synthesis' own estimate of the layout (wires, clock tree and buffers at the ports). Synthesis builds for this figure, and we judge the 3.0 ns target by it.
- The report is the worst slack of the timing report, with an ideal clock and wire loads by fan-out alone, before any buffering. It is pessimistic on nets with a wide fan-out and is shown with its total negative slack (TNS).

Logic depth is the number of cells on a path, counted in the full report of the 20 worst paths. A path outside those 20 has no depth in the tables.

Results
-------

All figures below were measured by ``make synth-units``, before the ALU slot's flag report was changed to OR the flags of ops that land in one cycle. They have not been measured again since.

========== ======= ========= ========== ======== ========= =========== ======
Unit       Cells   Registers Area (um2) Estimate Report    Report TNS  Target
========== ======= ========= ========== ======== ========= =========== ======
pds_vfma   219,731 29,825    29,216     +88 ps   -181 ps   -20,423 ps  met
pds_valu   237,246 10,792    26,955     -44 ps   -399 ps   -129,049 ps missed
pds_scalar 16,992  1,496     2,329      +26 ps   +108 ps   0           met
pds_vrf    127,240 16,608    17,637     +465 ps  +758 ps   0           met
========== ======= ========= ========== ======== ========= =========== ======

pds_vfma
~~~~~~~~

================================== ==================================== ======= =====
Start                              End                                  Slack   Depth
================================== ==================================== ======= =====
``g_fp32[13].u_lane.s2_prod_sign`` ``g_fp32[13].u_lane.s3_mag[76]``     -181 ps 68
``g_fp32[1].u_lane.s2_clamp``      ``g_fp32[1].u_lane.s3_mag[76]``      -179 ps 72
``g_int[10].u_lane.s1_mul_b[1]``   ``g_int[10].u_lane.s2_prod[31]``     -163 ps 48
``g_fp32[14].u_lane.s1_b_sig[2]``  ``g_fp32[14].u_lane.s2_pp_lo[35]``   -133 ps
================================== ==================================== ======= =====

By the estimate, the latest path runs from the E4 control register to ``trace.acc_data``, through the accumulator add of E5. The trace port is for the testbench and is not connected at the top.

pds_valu
~~~~~~~~

============ ========================================= ======= =====
Start        End                                       Slack   Depth
============ ========================================= ======= =====
``rd_seg_q`` ``u_seg.scan_q[293]``                     -399 ps 71
``rd_seg_q`` ``u_seg.scan_q[292]``                     -376 ps 69
``rd_seg_q`` ``vrf_wr.data[502]``                      -225 ps
``rd_seg_q`` ``u_seg.g_single[3].u_add.mid_s[29]``     -209 ps
============ ========================================= ======= =====

pds_scalar
~~~~~~~~~~

=============================== ===================================== ======= =====
Start                           End                                   Slack   Depth
=============================== ===================================== ======= =====
``u_mul_s0.b_low_q[2]``         ``u_mul_s0.pp_high_low_q[31]``        +108 ps 50
``u_mul_s1.b_high_q[1]``        ``u_mul_s1.pp_low_high_q[32]``        +112 ps 50
``sissue.s1[89]``               ``trace.sreg_data[58]``               +141 ps 28
=============================== ===================================== ======= =====

pds_vrf
~~~~~~~

===================== ======================= ======= =====
Start                 End                     Slack   Depth
===================== ======================= ======= =====
``dbg.vreg_addr[3]``  ``dbg.vreg_data[30]``   +758 ps 17
``rd.addr[16]``       ``rd.data[1962]``       +852 ps 10
===================== ======================= ======= =====

Both are paths from port to port. The read mux of the register file takes about 950 ps from ``rd.addr`` to ``rd.data``.

Changes to the FMA slot
-----------------------

In the first run the FMA slot missed the clock by 132 ps by the estimate (report -309 ps, TNS -36,749 ps, 220,683 cells). Of the 200 worst endpoints, 180 were in E4 of the fp32 lanes, which held the 77-bit sum, the two subtractions, the magnitude select, the leading-zero count and the zero test, 71 cells deep on the worst path. The other 20 were the fp32 partial products of E2. E3 held only the 48-bit product add and its clamp select.

We moved the sum into E3. The two partial products now enter the sum window directly, so synthesis builds the sum and both differences each as one carry-save tree with a single carry chain, and the separate product add is gone. E3 registers the magnitude and the result signs, and E4 keeps the leading-zero count and the zero test. The latency stays at ``LAT_VFMA`` and the register count fell by 2,098. ``make -C dv/unit/vfma test`` passes with both seeds after the change.

A second rebalancing was tried and not kept. It zeroed a clamped product at the multiplier input, registered the effective subtraction in E2, and split the INT16 multiply into two partial products in E2, summed in E3 and negated in E4. It met the estimate by only 37 ps, with a report slack of -195 ps and a TNS of -54,629 ps, which is worse than the first change on all three figures.

The fp32 partial products in E2 (two 24x12 multiplies) and the 17x16 INT16 multiply in E2 now lead the report. They are within the estimate, and we leave them to layout.

Changes to the ALU slot
-----------------------

In the first run the ALU slot missed by 501 ps by the estimate (report -484 ps, TNS -221,464 ps). The 200 worst endpoints were the write port, the flags port and the first half of the fp32 adders in the segmented-reduction unit, nearly all fed from the opcode register. We made two changes, and ``make -C dv/unit/valu test`` passes after them:

- A float segmented op takes no step in its write cycle, so the write data, the flags and the carry now read the scan register there instead of the adder outputs. This removed the fp adders from the paths to ``vrf_wr.data`` and ``fflags.flags``.
- The start of a segmented op is decoded in the register-read cycle into ``rd_seg_q``, which takes the opcode decode off the scan path.

The unit still misses by 44 ps. The remaining paths are the one-cycle fp16 scan step, from ``rd_seg_q`` through the start muxes, the partner shift, a complete fp16 add with rounding and the result select into ``scan_q``, and the first half of the fp32 add into ``mid_s``. About 800 ps of the worst path is control, from ``rd_seg_q`` through the count and width muxes and their fan-out to the partner and scan muxes.

We propose the following fix, which keeps ``LAT_SEG_F16``, ``LAT_SEG_F32`` and ``LAT_VALU_C``. The unit's control state (count, operation, type, rounding mode, segment ends and enables) is loaded in the register-read cycle from the issue and predicate ports, so that the first execute cycle is an ordinary busy cycle. The start muxes on the control then disappear, and the step schedule (partner distance, carry, latch) can be registered one cycle ahead from the next count. Only the mux that selects the first data into the scan remains. This is safe because a segmented op never starts while the previous one is busy (the ALU slot checker asserts it), so a load at the end of the register-read cycle cannot disturb the write cycle of the previous op. We have not tried it yet.

The integer segmented ops take two scan steps a cycle, so their write cycle holds two 32-bit adds in series, more than a stage should hold. The fix would be to build the two steps as one masked four-input sum. The reports do not separate these paths from the float ones.

Limitations
-----------

- The 20 % port budget hides paths that cross units. The register-read path runs from the decode register through the VRF read mux (about 950 ps) into the operand registers of a slot. Each unit assumes 600 ps for its own share, and the whole path is timed only at the top level.
- Hold is not timed, and no unit has been through layout. The FMA slot meets by 88 ps, which is within the few percent by which a layout can differ from the estimate.
- The testbench trace ports are timed like real outputs. The latest path of the FMA slot by the estimate ends on one of them.
- No equivalence check was run. Synthesis checked its own netlist against the RTL as a full proof for the scalar slots and the VRF, and partly by simulation for the FMA and ALU slots.
