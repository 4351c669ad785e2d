// Floating-point to signed integer conversion with rounding and saturation, three stages.
module pds_valu_f2i
  import pds_pkg::*;
  import pds_valu_pkg::*, pds_fp_pkg::*;
#(
  parameter int unsigned EXP_W = 5,
  parameter int unsigned MAN_W = 10,
  parameter int unsigned INT_W = 16
) (
  input  logic                 clk_i,
  input  logic [EXP_W+MAN_W:0] a_i,
  input  rmode_e               rmode_i,
  output logic [INT_W-1:0]     result_o,     // two cycles after a_i
  output fflags_t              flags_o
);

  localparam int unsigned W      = EXP_W + MAN_W + 1;
  localparam int unsigned SIG_W  = MAN_W + 1;
  localparam int unsigned WIDE_W = SIG_W + INT_W;
  localparam int unsigned SH_W   = $clog2(WIDE_W + 1);
  localparam int unsigned E_TOP  = (1 << (EXP_W - 1)) - 1 + INT_W - 1;   // exponent of 2^(INT_W-1)

  // ALIGN (first stage)
  logic [EXP_W-1:0]    exp;
  logic [EXP_W-1:0]    exp_eff;
  logic [SIG_W-1:0]    sig;
  logic [EXP_W-1:0]    distance;
  logic [SH_W-1:0]     shift;
  logic [2*WIDE_W-1:0] spread;

  assign exp     = a_i[W-2:MAN_W];
  assign exp_eff = (exp == '0) ? EXP_W'(1) : exp;
  assign sig     = {exp != '0, a_i[MAN_W-1:0]};
  assign distance    = EXP_W'(E_TOP) - exp_eff;
  assign shift   = (exp_eff > EXP_W'(E_TOP) || distance >= EXP_W'(WIDE_W)) ? SH_W'(WIDE_W) : SH_W'(distance);
  assign spread  = {sig, {INT_W{1'b0}}, {WIDE_W{1'b0}}} >> shift;

  logic             s1_sign;
  logic             s1_nan;
  logic             s1_big;
  logic [INT_W-1:0] s1_int;
  logic             s1_guard;
  logic             s1_sticky;
  rmode_e           s1_rmode;

  always_ff @(posedge clk_i) begin
    s1_sign   <= a_i[W-1];
    s1_nan    <= (&exp) && (|a_i[MAN_W-1:0]);
    s1_big    <= exp > EXP_W'(E_TOP);
    s1_int    <= spread[2*WIDE_W-1 -: INT_W];
    s1_guard  <= spread[WIDE_W+SIG_W-1];
    s1_sticky <= (|spread[WIDE_W+SIG_W-2:WIDE_W]) || (|spread[WIDE_W-1:0]);
    s1_rmode  <= rmode_i;
  end

  // ROUND (second stage)
  logic             s2_sign;
  logic             s2_nan;
  logic             s2_big;
  logic [INT_W:0]   s2_mag;
  logic             s2_inexact;

  always_ff @(posedge clk_i) begin
    s2_sign    <= s1_sign;
    s2_nan     <= s1_nan;
    s2_big     <= s1_big;
    s2_mag     <= {1'b0, s1_int}
                + (INT_W+1)'(round_up(s1_rmode, s1_sign, s1_int[0], s1_guard, s1_sticky));
    s2_inexact <= s1_guard || s1_sticky;
  end

  // SATURATE (third stage)
  localparam logic [INT_W:0] LIMIT = (INT_W+1)'(1) << (INT_W - 1);

  logic out_of_range;

  assign out_of_range = s2_big || (s2_sign ? (s2_mag > LIMIT) : (s2_mag >= LIMIT));

  always_comb begin
    flags_o = '0;
    if (s2_nan) begin
      result_o   = {1'b0, {(INT_W-1){1'b1}}};
      flags_o.nv = 1'b1;
    end else if (out_of_range) begin
      result_o   = s2_sign ? {1'b1, {(INT_W-1){1'b0}}} : {1'b0, {(INT_W-1){1'b1}}};
      flags_o.nv = 1'b1;
    end else begin
      result_o   = s2_sign ? INT_W'(-s2_mag) : s2_mag[INT_W-1:0];
      flags_o.nx = s2_inexact;
    end
  end

endmodule
