// Rounds a significand to a binary floating-point format and packs the result.
module pds_valu_fround
  import pds_pkg::*;
  import pds_valu_pkg::*;
#(
  parameter int unsigned EXP_W  = 5,
  parameter int unsigned MAN_W  = 10,
  parameter int unsigned SIG_W  = 16,   // at least MAN_W + 3
  parameter int unsigned EXPI_W = 8
) (
  input  logic                     sign_i,
  input  logic signed [EXPI_W-1:0] exp_i,      // biased exponent of bit SIG_W-1
  input  logic [SIG_W-1:0]         sig_i,      // normalized unless exp_i is far below the range
  input  logic                     sticky_i,
  input  rmode_e                   rmode_i,
  output logic [EXP_W+MAN_W:0]     result_o,
  output logic                     overflow_o,
  output logic                     underflow_o,
  output logic                     inexact_o
);

  localparam int unsigned LOW_W   = SIG_W - MAN_W - 1;
  localparam int unsigned SHIFT_W = $clog2(SIG_W + 1);

  logic [SHIFT_W-1:0]       shift;
  logic [2*SIG_W-1:0]       spread;
  logic [SIG_W-1:0]         aligned;
  logic                     lost;
  logic [MAN_W:0]           kept;
  logic                     guard;
  logic                     rest;
  logic                     up;
  logic [MAN_W+1:0]         rounded;
  logic signed [EXPI_W-1:0] exp_base;
  logic signed [EXPI_W-1:0] exp_out;
  logic                     carry_unbounded;
  logic                     tiny;
  logic                     huge;

  // SUBNORMAL ALIGNMENT
  always_comb begin
    shift = '0;
    if (exp_i < 1) begin
      if (exp_i <= -$signed(EXPI_W'(SIG_W))) begin
        shift = SHIFT_W'(SIG_W);
      end else begin
        shift = SHIFT_W'(1 - exp_i);
      end
    end
  end

  assign spread  = {sig_i, {SIG_W{1'b0}}} >> shift;
  assign aligned = spread[2*SIG_W-1:SIG_W];
  assign lost    = |spread[SIG_W-1:0];

  // ROUNDING
  assign kept  = aligned[SIG_W-1 -: MAN_W+1];
  assign guard = aligned[LOW_W-1];
  assign rest  = |aligned[LOW_W-2:0] || lost || sticky_i;
  assign up    = round_up(rmode_i, sign_i, kept[0], guard, rest);

  assign rounded  = {1'b0, kept} + (MAN_W+2)'(up);
  assign exp_base = (exp_i < 1) ? '0 : exp_i - 1;
  assign exp_out  = exp_base + $signed({{(EXPI_W-2){1'b0}}, rounded[MAN_W+1:MAN_W]});

  // Tininess is judged after rounding, as if the exponent range had no lower end.
  assign carry_unbounded = (&sig_i[SIG_W-1 -: MAN_W+1])
                        && round_up(rmode_i, sign_i, sig_i[LOW_W], sig_i[LOW_W-1],
                                    |sig_i[LOW_W-2:0] || sticky_i);
  assign tiny = (exp_i < 0) || (exp_i == 0 && !carry_unbounded);
  assign huge = exp_out >= $signed(EXPI_W'((1 << EXP_W) - 1));

  // PACK
  always_comb begin
    result_o    = {sign_i, exp_out[EXP_W-1:0], rounded[MAN_W-1:0]};
    overflow_o  = 1'b0;
    inexact_o   = guard || rest;
    underflow_o = tiny && inexact_o;

    if (sig_i == '0 && !sticky_i) begin
      result_o    = {sign_i, {(EXP_W+MAN_W){1'b0}}};
      inexact_o   = 1'b0;
      underflow_o = 1'b0;
    end else if (huge) begin
      overflow_o = 1'b1;
      inexact_o  = 1'b1;
      if (overflow_to_inf(rmode_i, sign_i)) begin
        result_o = {sign_i, {EXP_W{1'b1}}, {MAN_W{1'b0}}};
      end else begin
        result_o = {sign_i, {(EXP_W-1){1'b1}}, 1'b0, {MAN_W{1'b1}}};
      end
    end
  end

endmodule
