// Checker for pds_valu, bound into every instance.
module pds_valu_chk
  import pds_pkg::*;
(
  input logic    clk_i,
  input logic    rst_ni,
  input logic    rd_valid,       // op in its first execute cycle
  input opcode_t code,
  input logic    b_valid,        // class B op in its write cycle
  input opcode_t b_code,
  input logic    c_valid,        // conversion in its write cycle
  input logic    seg_write,
  input logic    fflags_en,
  input logic    issue_valid,    // op at issue
  input opcode_t issue_code,
  input logic [2:0] issue_sub,
  input rmode_e  rmode,
  input logic    ctx_req         // context read, write or clear
);

  logic a_vrf;
  logic a_preg;
  logic a_sreg;
  logic b_vrf;
  logic b_preg;
  logic b_sreg;
  logic seg_start;

  assign a_vrf     = rd_valid && code inside {[A_AND:A_BCAST]};
  assign a_preg    = rd_valid && code inside {[A_PAND:A_PFROMS]};
  assign a_sreg    = rd_valid && code == A_PTOS;
  assign b_vrf     = b_valid && b_code inside {[A_FMIN:A_FNEG], [A_PERM:A_UNZIPO]};
  assign b_preg    = b_valid && b_code inside {[A_FCMP_H:A_ICMP_S]};
  assign b_sreg    = b_valid && b_code == A_EXTRACT;
  assign seg_start = rd_valid && code inside {[A_SEGSUM:A_SEGMAX]};

  // PORT SHARING
  // The classes are separate pipelines merged at the ports, which relies on
  // decode never landing two ops on one port in a cycle.
  a_one_vrf_source: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $onehot0({a_vrf, b_vrf, c_valid, seg_write})
  ) else $error("two ALU results on the vector write port");

  a_one_preg_source: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $onehot0({a_preg, b_preg})
  ) else $error("two ALU results on the predicate write port");

  a_one_sreg_source: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $onehot0({a_sreg, b_sreg})
  ) else $error("two ALU results on the scalar write port");

  a_flags_reported: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (b_valid && b_code inside {A_FCMP_H, A_FCMP_S, A_FMIN, A_FMAX}) || c_valid |-> fflags_en
  ) else $error("an ALU flag source landed without a flag report");

  // SEGMENTED PIPELINE
  // Segmented ops may start in every cycle, and each writes once at its fixed latency.
  logic [LAT_SEG-2:1] seg_started_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seg_started_q <= '0;
    end else begin
      seg_started_q <= {seg_started_q[LAT_SEG-3:1], seg_start};
    end
  end

  a_seg_write_at_latency: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    seg_write == seg_started_q[LAT_SEG-2]
  ) else $error("segmented write not at the latency of an op started before it");

  // CONTEXT PORT
  // The carry is saved, restored and cleared only with no segmented op in
  // flight, as a second value may still be on its way into the carry.
  a_ctx_seg_idle: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_req |-> !seg_start && seg_started_q == '0
  ) else $error("context request with a segmented op in flight");

  // COVER POINTS
  // Each rounding mode with the conversions that round and with the fp segmented sums.
  logic is_cvt;
  logic is_fseg;

  assign is_cvt  = issue_code == A_CVT && issue_sub inside {[CVT_S2H:CVT_I2S]};
  assign is_fseg = issue_code == A_SEGSUM && issue_sub[1];

  // Coverage in Verilator merges the cover points of a generate loop into one, so
  // every value has a line of its own here.
`define PDS_COVER_ROUND(mode, class_name) \
  c_``mode``_``class_name: cover property (@(posedge clk_i) disable iff (!rst_ni) \
    issue_valid && is_``class_name && rmode == mode);
  `PDS_COVER_ROUND(RM_RNE, cvt) `PDS_COVER_ROUND(RM_RNE, fseg)
  `PDS_COVER_ROUND(RM_RTZ, cvt) `PDS_COVER_ROUND(RM_RTZ, fseg)
  `PDS_COVER_ROUND(RM_RDN, cvt) `PDS_COVER_ROUND(RM_RDN, fseg)
  `PDS_COVER_ROUND(RM_RUP, cvt) `PDS_COVER_ROUND(RM_RUP, fseg)
  `PDS_COVER_ROUND(RM_RMM, cvt) `PDS_COVER_ROUND(RM_RMM, fseg)
`undef PDS_COVER_ROUND

endmodule

bind pds_valu pds_valu_chk u_pds_valu_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .rd_valid  (rd_valid_q),
  .code      (rd_code_q),
  .b_valid   (b_valid_q),
  .b_code    (b_code_q),
  .c_valid   (c_valid_q[1]),
  .seg_write (u_seg.wr_en_o),
  .fflags_en (|fflags.en),
  .issue_valid (op.valid),
  .issue_code (op.op),
  .issue_sub (op.sub),
  .rmode     (issue.rmode),
  .ctx_req   (ctx_req_i.rd || ctx_req_i.wr || ctx_req_i.clear)
);
