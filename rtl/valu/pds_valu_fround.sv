// Rounds a significand to a binary floating-point format and packs it, in two stages.
module pds_valu_fround
  import pds_pkg::*;
  import pds_fp_pkg::*;
#(
  parameter int unsigned EXP_W     = 5,
  parameter int unsigned MAN_W     = 10,
  parameter int unsigned SIG_W     = 16,   // at least MAN_W + 3
  parameter int unsigned EXPI_W    = 8,
  parameter bit          SUBNORMAL = 1'b1  // 0 where no input can fall below the normal range
) (
  input  logic                     clk_i,
  input  logic                     sign_i,
  input  logic signed [EXPI_W-1:0] exp_i,      // biased exponent of bit SIG_W-1
  input  logic [SIG_W-1:0]         sig_i,      // normalized unless exp_i is far below the range
  input  logic                     sticky_i,
  input  rmode_e                   rmode_i,
  output logic [EXP_W+MAN_W:0]     result_o,   // a cycle after the inputs, not registered
  output logic                     overflow_o,
  output logic                     underflow_o,
  output logic                     inexact_o
);

  localparam int unsigned LOW_W   = SIG_W - MAN_W - 1;
  localparam int unsigned SHIFT_W = $clog2(SIG_W + 1);
  localparam logic signed [EXPI_W+1:0] EXP_MAX = (EXPI_W+2)'((1 << EXP_W) - 1);

  // ===========================================================================
  // ALIGN AND DECIDE
  // ===========================================================================
  logic [SIG_W-1:0]         aligned;
  logic                     lost;
  logic [MAN_W:0]           kept;
  logic                     guard;
  logic                     rest;
  logic signed [EXPI_W-1:0] exp_base;
  logic                     carry_unbounded;

  if (SUBNORMAL) begin : g_subnormal
    logic [SHIFT_W-1:0] shift;
    logic [2*SIG_W-1:0] spread;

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
  end else begin : g_normal_only
    assign aligned = sig_i;
    assign lost    = 1'b0;
  end

  assign kept     = aligned[SIG_W-1 -: MAN_W+1];
  assign guard    = aligned[LOW_W-1];
  assign rest     = |aligned[LOW_W-2:0] || lost || sticky_i;
  assign exp_base = (exp_i < 1) ? '0 : exp_i - 1;

  // Tininess is judged after rounding, as if the exponent range had no lower end.
  assign carry_unbounded = (&sig_i[SIG_W-1 -: MAN_W+1])
                        && round_up(rmode_i, sign_i, sig_i[LOW_W], sig_i[LOW_W-1],
                                    |sig_i[LOW_W-2:0] || sticky_i);

  logic           zero_q;
  logic           sign_q;
  logic [MAN_W:0] kept_q;
  logic           up_q;
  logic           inexact_q;
  logic           tiny_q;
  logic [EXP_W-1:0] exp_q [1:2];          // field with the hidden bit, and with its carry
  logic           huge_q [1:2];
  rmode_e         rmode_q;

  always_ff @(posedge clk_i) begin
    zero_q    <= sig_i == '0 && !sticky_i;
    sign_q    <= sign_i;
    kept_q    <= kept;
    up_q      <= round_up(rmode_i, sign_i, kept[0], guard, rest);
    inexact_q <= guard || rest;
    tiny_q    <= (exp_i < 0) || (exp_i == 0 && !carry_unbounded);
    for (int k = 1; k <= 2; k++) begin
      exp_q[k]  <= EXP_W'(exp_base + EXPI_W'(k));
      huge_q[k] <= $signed((EXPI_W+2)'(exp_base)) + (EXPI_W+2)'(k) >= EXP_MAX;
    end
    rmode_q   <= rmode_i;
  end

  // ===========================================================================
  // INCREMENT AND PACK
  // ===========================================================================
  // The carry into the hidden bit and beyond comes from an AND of the kept bits,
  // so no select waits on the incrementer.
  logic [MAN_W-1:0] frac;
  logic [1:0]       top;         // bits MAN_W+1 and MAN_W of the rounded significand
  logic [EXP_W-1:0] exp_out;
  logic             huge;

  assign frac = up_q ? kept_q[MAN_W-1:0] + MAN_W'(1) : kept_q[MAN_W-1:0];

  always_comb begin
    if (up_q && (&kept_q[MAN_W-1:0])) begin
      top = {kept_q[MAN_W], !kept_q[MAN_W]};
    end else begin
      top = {1'b0, kept_q[MAN_W]};
    end
    case (top)
      2'b10: begin
        exp_out = exp_q[2];
        huge    = huge_q[2];
      end
      2'b01: begin
        exp_out = exp_q[1];
        huge    = huge_q[1];
      end
      default: begin
        exp_out = '0;
        huge    = 1'b0;
      end
    endcase
  end

  always_comb begin
    result_o    = {sign_q, exp_out, frac};
    overflow_o  = 1'b0;
    inexact_o   = inexact_q;
    underflow_o = tiny_q && inexact_q;

    if (zero_q) begin
      result_o    = {sign_q, {(EXP_W+MAN_W){1'b0}}};
      inexact_o   = 1'b0;
      underflow_o = 1'b0;
    end else if (huge) begin
      overflow_o = 1'b1;
      inexact_o  = 1'b1;
      if (overflow_to_inf(rmode_q, sign_q)) begin
        result_o = {sign_q, {EXP_W{1'b1}}, {MAN_W{1'b0}}};
      end else begin
        result_o = {sign_q, {(EXP_W-1){1'b1}}, 1'b0, {MAN_W{1'b1}}};
      end
    end
  end

endmodule
