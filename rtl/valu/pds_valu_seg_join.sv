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

  output logic [EXP_W+MAN_W:0] first_o,          // first segment, three cycles after step_i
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
  // The second value of an op without an end lands a cycle after the op, so
  // second_pending_q marks it in flight and the next op takes it from the loop
  // combination. The loop always reads the first value from its register.
  logic [W-1:0] first_q;
  logic         first_has_q;
  logic [W-1:0] second_q;
  logic         second_has_q;
  logic         second_pending_q;

  logic [W-1:0] loop_value;
  logic         loop_has;
  fflags_t      loop_flags;
  logic [W-1:0] second_now;
  logic         second_now_has;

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
    .has_o      (loop_has),
    .flags_o    (loop_flags)
  );

  assign second_now     = second_pending_q ? loop_value : second_q;
  assign second_now_has = second_pending_q ? loop_has : second_has_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_has_q      <= 1'b0;
      second_has_q     <= 1'b0;
      second_pending_q <= 1'b0;
    end else if (clear_i || ctx_clear_i) begin
      first_has_q      <= 1'b0;
      second_has_q     <= 1'b0;
      second_pending_q <= 1'b0;
    end else if (ctx_we_i) begin
      first_has_q      <= ctx_carry_i[2*W];
      second_has_q     <= ctx_carry_i[2*W+1];
      second_pending_q <= 1'b0;
    end else if (step_i && root_end_i) begin
      first_has_q      <= root_tail_has_i;
      second_has_q     <= 1'b0;
      second_pending_q <= 1'b0;
    end else if (step_i) begin
      first_has_q      <= second_now_has;
      second_pending_q <= 1'b1;
    end else if (second_pending_q) begin
      second_has_q     <= loop_has;
      second_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_we_i) begin
      first_q  <= ctx_carry_i[W-1:0];
      second_q <= ctx_carry_i[2*W-1:W];
    end else begin
      if (step_i) begin
        first_q <= root_end_i ? root_tail_i : second_now;
      end
      if (!step_i && second_pending_q) begin
        second_q <= loop_value;
      end
    end
  end

  // The core is drained before a save, so no second value is in flight then.
  assign carry_o = {second_has_q, first_has_q, second_q, first_q};

  // FIRST SEGMENT
  // (first + head) + second, where second may still be in flight when the op arrives
  logic [W-1:0] head_sum;
  logic         head_sum_has;
  fflags_t      head_sum_flags;
  logic [W-1:0] second_hold_q;
  logic         second_hold_has_q;
  logic [W-1:0] second_late_q;
  logic         second_late_has_q;
  logic [W-1:0] head_sum_q;
  logic         head_sum_has_q;
  fflags_t      head_sum_flags_q;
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
    second_hold_q     <= second_now;
    second_hold_has_q <= second_now_has;
    second_late_q     <= second_hold_q;
    second_late_has_q <= second_hold_has_q;
    head_sum_q        <= head_sum;
    head_sum_has_q    <= head_sum_has;
    head_sum_flags_q  <= head_sum_flags;
    op_q[0]           <= op_i;
    float_q[0]        <= float_i;
    rmode_q[0]        <= rmode_i;
    op_q[1]           <= op_q[0];
    float_q[1]        <= float_q[0];
    rmode_q[1]        <= rmode_q[0];
  end

  pds_valu_seg_combine #(
    .EXP_W (EXP_W),
    .MAN_W (MAN_W)
  ) u_second (
    .clk_i      (clk_i),
    .op_i       (op_q[1]),
    .float_i    (float_q[1]),
    .rmode_i    (rmode_q[1]),
    .lo_i       (head_sum_q),
    .lo_has_i   (head_sum_has_q),
    .lo_flags_i (head_sum_flags_q),
    .hi_i       (second_late_q),
    .hi_has_i   (second_late_has_q),
    .hi_flags_i ('0),
    .value_o    (first_o),
    .has_o      (first_has_unused),
    .flags_o    (first_flags_o)
  );

  // CARRY FLAGS
  logic    end_q;
  fflags_t tail_flags_q;
  fflags_t carry_flags_q [2];

  always_ff @(posedge clk_i) begin
    end_q            <= root_end_i;
    tail_flags_q     <= root_tail_has_i ? root_tail_flags_i : '0;
    carry_flags_q[0] <= end_q ? tail_flags_q : (loop_has ? loop_flags : '0);
    carry_flags_q[1] <= carry_flags_q[0];
  end

  assign carry_flags_o = carry_flags_q[1];

endmodule
