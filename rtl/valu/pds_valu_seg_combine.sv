// Combination of two partial segment values, either of which may be empty, in three phases.
module pds_valu_seg_combine
  import pds_pkg::*;
#(
  parameter int unsigned EXP_W = 5,
  parameter int unsigned MAN_W = 10
) (
  input  logic                 clk_i,

  input  opcode_t              op_i,         // A_SEGSUM, A_SEGMIN or A_SEGMAX
  input  logic                 float_i,
  input  rmode_e               rmode_i,
  input  logic [EXP_W+MAN_W:0] lo_i,
  input  logic                 lo_has_i,
  input  fflags_t              lo_flags_i,
  input  logic [EXP_W+MAN_W:0] hi_i,
  input  logic                 hi_has_i,
  input  fflags_t              hi_flags_i,

  output logic [EXP_W+MAN_W:0] value_o,      // two cycles after the inputs, not registered
  output logic                 has_o,
  output fflags_t              flags_o
);

  localparam int unsigned W = EXP_W + MAN_W + 1;

  // FLOATING-POINT SUM
  logic [W-1:0] sum;
  fflags_t      sum_flags;

  pds_valu_fadd #(
    .EXP_W (EXP_W),
    .MAN_W (MAN_W)
  ) u_add (
    .clk_i   (clk_i),
    .a_i     (lo_i),
    .b_i     (hi_i),
    .rmode_i (rmode_i),
    .sum_o   (sum),
    .flags_o (sum_flags)
  );

  // FIRST REGISTER
  // The other combinations start from registered operands, so that none of
  // them follows the previous level's select in one cycle.
  logic         both_q;
  logic         has_q;
  logic         use_sum_q;
  logic         float_q;
  opcode_t      op_q;
  logic [W-1:0] lo_q;
  logic [W-1:0] hi_q;
  logic         lo_has_q;
  fflags_t      flags_q;

  always_ff @(posedge clk_i) begin
    both_q    <= lo_has_i && hi_has_i;
    has_q     <= lo_has_i || hi_has_i;
    use_sum_q <= float_i && op_i == A_SEGSUM;
    float_q   <= float_i;
    op_q      <= op_i;
    lo_q      <= lo_i;
    hi_q      <= hi_i;
    lo_has_q  <= lo_has_i;
    flags_q   <= (lo_has_i ? lo_flags_i : '0) | (hi_has_i ? hi_flags_i : '0);
  end

  // MINIMUM, MAXIMUM AND INTEGER SUM
  logic [W-1:0] float_min;
  logic [W-1:0] float_max;
  logic         float_snan;
  logic         unused_eq;
  logic         unused_lt;
  logic         unused_unord;
  logic         below;
  logic [W-1:0] quick;
  logic         quick_nv;

  pds_valu_fcmp #(
    .EXP_W (EXP_W),
    .MAN_W (MAN_W)
  ) u_cmp (
    .a_i     (lo_q),
    .b_i     (hi_q),
    .eq_o    (unused_eq),
    .lt_o    (unused_lt),
    .unord_o (unused_unord),
    .snan_o  (float_snan),
    .min_o   (float_min),
    .max_o   (float_max)
  );

  assign below = $signed(lo_q) < $signed(hi_q);

  always_comb begin
    quick_nv = 1'b0;
    if (float_q) begin
      quick    = (op_q == A_SEGMAX) ? float_max : float_min;
      quick_nv = float_snan;
    end else begin
      case (op_q)
        A_SEGMIN: quick = below ? lo_q : hi_q;
        A_SEGMAX: quick = below ? hi_q : lo_q;
        default:  quick = lo_q + hi_q;
      endcase
    end
  end

  // SECOND REGISTER
  logic         both_q2;
  logic         has_q2;
  logic         use_sum_q2;
  logic [W-1:0] pass_q2;       // the one present operand
  logic [W-1:0] quick_q2;
  logic         quick_nv_q2;
  fflags_t      flags_q2;

  always_ff @(posedge clk_i) begin
    both_q2     <= both_q;
    has_q2      <= has_q;
    use_sum_q2  <= use_sum_q;
    pass_q2     <= lo_has_q ? lo_q : hi_q;
    quick_q2    <= quick;
    quick_nv_q2 <= quick_nv;
    flags_q2    <= flags_q;
  end

  // RESULT
  always_comb begin
    value_o = pass_q2;
    flags_o = flags_q2;
    if (both_q2) begin
      if (use_sum_q2) begin
        value_o = sum;
        flags_o = flags_q2 | sum_flags;
      end else begin
        value_o    = quick_q2;
        flags_o.nv = flags_q2.nv || quick_nv_q2;
      end
    end
  end

  assign has_o = has_q2;

endmodule
