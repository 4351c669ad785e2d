// Two-stage combination of two partial segment values, either of which may be empty.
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

  output logic [EXP_W+MAN_W:0] value_o,      // one cycle after the inputs
  output logic                 has_o,
  output fflags_t              flags_o
);

  localparam int unsigned W = EXP_W + MAN_W + 1;

  // FIRST STAGE
  logic [W-1:0] sum;
  fflags_t      sum_flags;
  logic [W-1:0] float_min;
  logic [W-1:0] float_max;
  logic         float_snan;
  logic         unused_eq;
  logic         unused_lt;
  logic         unused_unord;
  logic         below;
  logic [W-1:0] quick;        // integer result, or fp minimum or maximum
  logic         quick_nv;

  pds_valu_fadd #(
    .EXP_W  (EXP_W),
    .MAN_W  (MAN_W),
    .STAGES (2)
  ) u_add (
    .clk_i   (clk_i),
    .a_i     (lo_i),
    .b_i     (hi_i),
    .rmode_i (rmode_i),
    .sum_o   (sum),
    .flags_o (sum_flags)
  );

  pds_valu_fcmp #(
    .EXP_W (EXP_W),
    .MAN_W (MAN_W)
  ) u_cmp (
    .a_i     (lo_i),
    .b_i     (hi_i),
    .eq_o    (unused_eq),
    .lt_o    (unused_lt),
    .unord_o (unused_unord),
    .snan_o  (float_snan),
    .min_o   (float_min),
    .max_o   (float_max)
  );

  assign below = $signed(lo_i) < $signed(hi_i);

  always_comb begin
    quick_nv = 1'b0;
    if (float_i) begin
      quick    = (op_i == A_SEGMAX) ? float_max : float_min;
      quick_nv = float_snan;
    end else begin
      case (op_i)
        A_SEGMIN: quick = below ? lo_i : hi_i;
        A_SEGMAX: quick = below ? hi_i : lo_i;
        default:  quick = lo_i + hi_i;
      endcase
    end
  end

  // STAGE REGISTER
  logic         both_q;
  logic         has_q;
  logic         use_sum_q;
  logic [W-1:0] pass_q;       // the one present operand
  logic [W-1:0] quick_q;
  logic         quick_nv_q;
  fflags_t      flags_q;

  always_ff @(posedge clk_i) begin
    both_q     <= lo_has_i && hi_has_i;
    has_q      <= lo_has_i || hi_has_i;
    use_sum_q  <= float_i && op_i == A_SEGSUM;
    pass_q     <= lo_has_i ? lo_i : hi_i;
    quick_q    <= quick;
    quick_nv_q <= quick_nv;
    flags_q    <= (lo_has_i ? lo_flags_i : '0) | (hi_has_i ? hi_flags_i : '0);
  end

  // SECOND STAGE
  always_comb begin
    value_o = pass_q;
    flags_o = flags_q;
    if (both_q) begin
      if (use_sum_q) begin
        value_o = sum;
        flags_o = flags_q | sum_flags;
      end else begin
        value_o    = quick_q;
        flags_o.nv = flags_q.nv || quick_nv_q;
      end
    end
  end

  assign has_o = has_q;

endmodule
