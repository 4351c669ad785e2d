// Carry of the segmented reduction of one element width, joined after the tree.
module pds_valu_seg_join
  import pds_pkg::*;
#(
  parameter int unsigned EXP_W = 5,
  parameter int unsigned MAN_W = 10
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,

  input  logic                 step_i,           // segmented op of this width, first join cycle
  input  logic                 clear_i,          // vsegclr in the same cycle
  input  opcode_t              op_i,
  input  logic                 float_i,
  input  rmode_e               rmode_i,
  input  logic                 root_end_i,
  input  logic [EXP_W+MAN_W:0] root_head_i,
  input  logic                 root_head_has_i,
  input  fflags_t              root_head_flags_i,
  input  logic [EXP_W+MAN_W:0] root_tail_i,
  input  logic                 root_tail_has_i,
  input  fflags_t              root_tail_flags_i,

  output logic [EXP_W+MAN_W:0] first_o,          // first segment, four cycles after step_i
  output fflags_t              first_flags_o,
  output fflags_t              carry_flags_o,    // flags of the carry values the op leaves

  // context save and restore: {second has, first has, second, first}
  input  logic                 ctx_clear_i,
  input  logic                 ctx_we_i,
  input  logic [2*(EXP_W+MAN_W+1)+1:0] ctx_carry_i,
  output logic [2*(EXP_W+MAN_W+1)+1:0] carry_o
);

  localparam int unsigned W = EXP_W + MAN_W + 1;

  // CARRY
  // An op without an end lane moves the second value to the first and starts
  // old first + tail, which reaches second_q two cycles later. The valid bits
  // change at once, so a value still in flight is never read while it counts:
  // a segmented op that reads a non-empty carry comes at least three bundles
  // after the op before it, which the carry-to-carry latency guarantees.
  logic [W-1:0] first_q;
  logic         first_has_q;
  logic [W-1:0] second_q;
  logic         second_has_q;
  logic [1:0]   loop_pending_q;

  logic [W-1:0] loop_value;
  logic         unused_loop_has;
  fflags_t      loop_flags;

  pds_valu_seg_combine #(
    .EXP_W (EXP_W),
    .MAN_W (MAN_W)
  ) u_loop (
    .clk_i      (clk_i),
    .op_i       (op_i),
    .float_i    (float_i),
    .rmode_i    (rmode_i),
    .lo_i       (first_q),
    .lo_has_i   (first_has_q),
    .lo_flags_i ('0),
    .hi_i       (root_tail_i),
    .hi_has_i   (root_tail_has_i),
    .hi_flags_i (root_tail_flags_i),
    .value_o    (loop_value),
    .has_o      (unused_loop_has),
    .flags_o    (loop_flags)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_has_q    <= 1'b0;
      second_has_q   <= 1'b0;
      loop_pending_q <= '0;
    end else begin
      loop_pending_q <= {loop_pending_q[0], step_i && !root_end_i && !clear_i && !ctx_clear_i
                                            && !ctx_we_i};
      if (clear_i || ctx_clear_i) begin
        first_has_q  <= 1'b0;
        second_has_q <= 1'b0;
      end else if (ctx_we_i) begin
        first_has_q  <= ctx_carry_i[2*W];
        second_has_q <= ctx_carry_i[2*W+1];
      end else if (step_i && root_end_i) begin
        first_has_q  <= root_tail_has_i;
        second_has_q <= 1'b0;
      end else if (step_i) begin
        first_has_q  <= second_has_q;
        second_has_q <= first_has_q || root_tail_has_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_we_i) begin
      first_q  <= ctx_carry_i[W-1:0];
      second_q <= ctx_carry_i[2*W-1:W];
    end else begin
      if (step_i) begin
        first_q <= root_end_i ? root_tail_i : second_q;
      end
      if (loop_pending_q[1]) begin
        second_q <= loop_value;
      end
    end
  end

  // The core is drained before a save, so no second value is in flight then.
  assign carry_o = {second_has_q, first_has_q, second_q, first_q};

  // FIRST SEGMENT
  // (first + head) + second, the second sum starting in the cycle the first leaves
  logic [W-1:0] head_sum;
  logic         head_sum_has;
  fflags_t      head_sum_flags;
  logic [W-1:0] second_hold_q [2];
  logic         second_hold_has_q [2];
  opcode_t      op_q [2];
  logic         float_q [2];
  rmode_e       rmode_q [2];
  /* verilator lint_off UNUSEDSIGNAL */
  logic         first_has_unused;    // an enabled first end lane always has a value
  /* verilator lint_on UNUSEDSIGNAL */

  pds_valu_seg_combine #(
    .EXP_W (EXP_W),
    .MAN_W (MAN_W)
  ) u_head (
    .clk_i      (clk_i),
    .op_i       (op_i),
    .float_i    (float_i),
    .rmode_i    (rmode_i),
    .lo_i       (first_q),
    .lo_has_i   (first_has_q),
    .lo_flags_i ('0),
    .hi_i       (root_head_i),
    .hi_has_i   (root_head_has_i),
    .hi_flags_i (root_head_flags_i),
    .value_o    (head_sum),
    .has_o      (head_sum_has),
    .flags_o    (head_sum_flags)
  );

  always_ff @(posedge clk_i) begin
    second_hold_q[0]     <= second_q;
    second_hold_has_q[0] <= second_has_q;
    second_hold_q[1]     <= second_hold_q[0];
    second_hold_has_q[1] <= second_hold_has_q[0];
    op_q[0]              <= op_i;
    float_q[0]           <= float_i;
    rmode_q[0]           <= rmode_i;
    op_q[1]              <= op_q[0];
    float_q[1]           <= float_q[0];
    rmode_q[1]           <= rmode_q[0];
  end

  pds_valu_seg_combine #(
    .EXP_W (EXP_W),
    .MAN_W (MAN_W)
  ) u_second (
    .clk_i      (clk_i),
    .op_i       (op_q[1]),
    .float_i    (float_q[1]),
    .rmode_i    (rmode_q[1]),
    .lo_i       (head_sum),
    .lo_has_i   (head_sum_has),
    .lo_flags_i (head_sum_flags),
    .hi_i       (second_hold_q[1]),
    .hi_has_i   (second_hold_has_q[1]),
    .hi_flags_i ('0),
    .value_o    (first_o),
    .has_o      (first_has_unused),
    .flags_o    (first_flags_o)
  );

  // CARRY FLAGS
  logic    end_q [2];
  fflags_t tail_flags_q [2];
  logic    loop_has_q [2];
  fflags_t carry_flags_q [2];

  always_ff @(posedge clk_i) begin
    end_q[0]         <= root_end_i;
    tail_flags_q[0]  <= root_tail_has_i ? root_tail_flags_i : '0;
    loop_has_q[0]    <= first_has_q || root_tail_has_i;
    end_q[1]         <= end_q[0];
    tail_flags_q[1]  <= tail_flags_q[0];
    loop_has_q[1]    <= loop_has_q[0];
    carry_flags_q[0] <= end_q[1] ? tail_flags_q[1] : (loop_has_q[1] ? loop_flags : '0);
    carry_flags_q[1] <= carry_flags_q[0];
  end

  assign carry_flags_o = carry_flags_q[1];

endmodule
