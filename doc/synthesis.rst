Synthesis
=========

We synthesize the whole core (``pds_top``) for ASAP7 RVT cells at the slow corner against a 3.0 ns clock (333 MHz). The two RAM macros are kept as cells of their own libraries. The tool for each step is listed in the Tools notes (section Steps). The units can also be synthesized on their own, which we did first to find their long paths before the top level existed.

Running
-------

``make synth`` synthesizes ``pds_top`` and writes its reports to ``build/synth``, and ``make synth-units`` (or ``make synth-unit-vfma``, ``-valu``, ``-scalar``, ``-vrf``) the units to ``build/synth_units/<unit>``. Both need ``FLOW_HOME`` to point at the flow that holds the ASAP7 platform. The reports are listed in the Tools notes under Synthesis. ``units.txt`` groups every timing endpoint by the unit that holds it and shows, for each unit, the failing endpoints, the worst slack, the total negative slack (TNS) and the worst start and end registers, and a table of the failing endpoints by start unit and end unit. A full run takes 4 to 9 minutes on four threads, with the machine's load, and 3.5 GB.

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
=================== ======================= =======================

There are no timing exceptions. Synthesis does not time hold, so the minimum delays take effect only in layout.

Slack figures
-------------

Every run gives two setup slacks:

- The estimate is the slack by synthesis' own estimate of the layout (wires, clock tree and buffers at the ports). Synthesis builds for this figure, and we judge the 3.0 ns target by it. It is given for the latest paths of the design and of each module that is built apart (``estimate.txt``). The design's figure, in the Estimate column below, is the lower of the estimate and a timing of the whole with longer wires.
- The report is the slack of the timing report, with an ideal clock and wire loads by fan-out alone, before any buffering. It is pessimistic on nets with a wide fan-out. ``units.txt`` and the tables below use it, because it is the only figure given for every endpoint.

Full design
-----------

The full design is timed as a whole. All runs below were made by ``make synth`` with the clock at 3.0 ns, on the RTL named in the second column. Each change is described under Changes for timing.

=== ============================================== ======= ========= ========== ======== ======= =============
Run RTL                                            Cells   Registers Area (um2) Estimate Report  Report TNS
=== ============================================== ======= ========= ========== ======== ======= =============
A   before the changes below                       803,561 85,916    339,702    -110 ps  -707 ps -6,358,680 ps
B   host window, DMA head register, FMA E3 select  798,609 89,175    340,654    -350 ps  -869 ps -8,932,517 ps
C   B, FMA normalize amounts, stream divisor       797,487 89,763    340,316    -316 ps  -678 ps -8,219,340 ps
D   C, FMA normalize in E4                         790,852 89,155    339,730    -318 ps  -686 ps -6,137,940 ps
E   D, FMA clamp in E1, DMA handshake reset        785,344 89,149    339,213    -376 ps  -825 ps -6,370,795 ps
F   E, host read data zeroed at the port           788,295 89,152    339,371    -379 ps  -796 ps -7,113,462 ps
G   F, DMA request without the reset               788,531 89,157    339,486    -407 ps  -806 ps -8,281,354 ps
H   G, two DMA head registers                      790,628 89,300    339,634    -356 ps  -751 ps -7,583,388 ps
=== ============================================== ======= ========= ========== ======== ======= =============

The clock is missed in every run, and run H is the state of the RTL. In run A the latest path by the estimate ran from the load-store unit's fixed path (``u_vlsu.u_fixed.acc_q``) through the bank arbiter to the host control's read data (``u_ctrl.rdata_q``). From run B on it runs from the same register through the arbiter to a vector-memory macro pin, in run F to the DMA read buffer. The design's figure is the lower of that estimate and a timing of the whole with longer wires, which in run H names the ALU slot's segmented reduction (``u_valu.rd_seg_q`` to ``u_seg.scan_q``, -356 ps), while the arbiter path is at -329 ps.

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

Changes for timing
------------------

No change alters a latency of the specification's latency table.

- Host control. A host write to vector memory now finishes a cycle after its grant, like a read, so the grant no longer reaches the response registers. In run A that path was the worst of the design (``u_dma.u_rd.u_buffer.rd_idx_q`` to ``u_ctrl.rdata_q``, -707 ps). The zero read data of an error response is now applied at the port from the response register, so the DMA's error, which comes from its push check, no longer reaches ``rdata_q`` (run E -276 ps, run F -10 ps).
- DMA, read engine. The vector-memory write request comes from two head registers behind the read-data buffer instead of the buffer's read mux, and a beat leaves the buffer by the registered fill of the head alone. The grant then moves only the head's read side, its fill count and the burst completion. A burst still completes when its last beat is granted, so completion still means that the data is in vector memory. Of the 200 worst endpoints of run A, 111 in the fetch unit and 24 in the host control started at the buffer's read pointer. With one head register (runs B to G) the grant still loaded it and popped the buffer, and in run F that was the latest register path of the design by the estimate (-317 ps, to ``u_dma.u_rd.u_buffer.count_q``). In run H the DMA's worst endpoint is at -347 ps by the report (run F -622 ps).
- DMA, reset. The reset now gates only the AXI handshakes at the port, not their internal copies, and no longer gates the vector-memory request, which the host window's request never was. In run D ``rst_ni`` reached a channel's ``remain_q`` at -42 ps by the estimate, and in run F the timing of the whole named ``rst_ni`` through the request to the DMA read buffer (-379 ps). A reset during DMA traffic, which the specification allows only together with a reset of the AXI path, can now let one granted beat of the aborted transfer be written in the reset cycle.
- FMA slot. E1 zeroes the multiplier input of a clamped product, whose sticky bit alone enters the E3 sum. The choice between the difference and its reverse, which hangs on the carry out of the difference, moved from E3 to E4. E4 now also normalizes, after the leading-zero count, with the left and right shifts side by side, because only one of them is ever non-zero. E5 holds only the rounding, the packing and the write to the register file. By the estimate the fp32 lane went from -11 ps (run D) to +28 ps (run E), and from run D on no register-file endpoint has its worst path in the FMA slot (run C, 14,331 failing endpoints, -602 ps).
- Stream generators. The divisor of the circular-buffer set-up is shifted one place a cycle in a register, and its bits above the remainder decide the compare alone, so a step is one 32-bit subtraction (run B, -111 ps). They meet from run C.

``make -C dv vfma``, ``ctrl``, ``dma``, ``agu`` and ``top`` pass on the RTL of run H.

Remaining misses
----------------

By the report of run H, these paths fail in units that we do not change here:

- Bank arbitration (load-store unit, with decode and fetch). From a request register (``u_dma.u_wr.beats_left_q``, ``u_vlsu.u_fixed.acc_q``) through the arbiter to the macro write enables and data, the client port registers (``u_host_port``, ``u_dma_port``), the decode hold (``u_decode.drain_q``, ``pending_loop_q``, ``expected_pc_q``, ``de_words_q``) and the fetch state and program macros (``u_fetch.abuf_line_q``, ``fetch_line_q``, ``abuf_data_q``, ``g_macro``). Report -482 ps, estimate -329 ps. The grants need a register of their own before they steer the banks and the hold.
- ALU slot segmented reduction. From ``u_valu.rd_seg_q`` and the first half of the fp16 adder (``u_seg.g_single[*].u_add.mid_s``) to ``u_seg.scan_q`` (report -717 ps, -356 ps by the timing of the whole), and from ``rd_seg_q`` through the write data of the segmented ops to the register file (``u_vrf.slice_q``, 15,392 endpoints, -577 ps). The proposal of the unit runs (load the control state in the register-read cycle) still applies.
- Scalar register write. From the decode issue registers (``u_decode.s0_q``, ``s1_q``) to ``u_scalar.regs_q``, report -336 ps. The scalar ALU result and the write-port select share one cycle.
- Scalar multiplier partial products (``u_mul_s0``, ``u_mul_s1``, ``b_low_q`` to ``pp_high_low_q``), report -221 ps, met by the estimate (+221 ps).

These misses remain in the units that we changed:

- FMA slot. The E4 select (``s3_use_rev`` to ``s4_window``, 77 bits) misses the report by 751 ps and meets the estimate, because the report leaves its buffering out.
- DMA. The grant still reaches the channels' ``outstanding_q`` through the burst completion, the engine arbitration (``u_vm.last_write_q``) and the write engine's read address (``u_wr.read_addr_q``, ``beats_left_q``), at -347 ps by the report. The kernel push check (``kern_check_base_end_q`` and ``kern_check_span_q`` to a channel's ``end_q``, ``desc_q`` and ``fence_mask_q``, run E -343 ps, run H -195 ps) holds the window-end add, the ownership compares and the channel load in one cycle. It can be split only with a change of the order between a kernel push and a host push that the specification fixes, or of the one-cycle response of the DMA's register bus.
- Host control. ``step_q`` is reached by the vector-memory grant (-316 ps), and ``state_q``, ``bus_wdata_q`` and ``rdata_q`` by the DMA's error response (up to -122 ps), both within the cones above.

Unit runs
---------

The unit runs below were made by ``make synth-units`` before the top level existed and before the changes above, and have not been repeated.

========== ======= ========= ========== ======== ========= =========== ======
Unit       Cells   Registers Area (um2) Estimate Report    Report TNS  Target
========== ======= ========= ========== ======== ========= =========== ======
pds_vfma   219,731 29,825    29,216     +88 ps   -181 ps   -20,423 ps  met
pds_valu   237,246 10,792    26,955     -44 ps   -399 ps   -129,049 ps missed
pds_scalar 16,992  1,496     2,329      +26 ps   +108 ps   0           met
pds_vrf    127,240 16,608    17,637     +465 ps  +758 ps   0           met
========== ======= ========= ========== ======== ========= =========== ======

Limitations
-----------

- The clock is missed at the top level by the estimate and by the report. The worst paths are listed above with their figures.
- The unit runs give each port 20 % of the period, which hides the paths that cross units. The top-level run times them, and most of its misses cross units.
- Hold is not timed, and the design has not been through layout.
- No equivalence check was run. Synthesis checked its own netlist against the RTL in part, by proof and by simulation.
