// Splits one FMA operand into class bits, a normalized significand and an LSB exponent.
module pds_vfma_unpack #(
  parameter int unsigned EXP_W  = 8,
  parameter int unsigned FRAC_W = 23,
  parameter int unsigned XEXP_W = EXP_W + 4,
  parameter bit          WIDEN  = 1'b0    // also accepts fp16 in bits 15:0
) (
  input  logic [EXP_W+FRAC_W:0]    value_i,
  input  logic                     half_i,
  output logic                     sign_o,
  output logic                     zero_o,
  output logic                     inf_o,
  output logic                     nan_o,
  output logic                     snan_o,
  output logic [FRAC_W:0]          sig_o,     // leading one at the top unless zero
  output logic signed [XEXP_W-1:0] xexp_o     // exponent of the significand LSB
);

  localparam int unsigned SIG_W    = FRAC_W + 1;
  localparam int unsigned LZ_W     = $clog2(SIG_W + 1);
  localparam int unsigned H_EXP_W  = 5;
  localparam int unsigned H_FRAC_W = 10;
  localparam int          BIAS     = (1 << (EXP_W - 1)) - 1;
  localparam int          H_BIAS   = 15;

  logic              sign;
  logic [EXP_W-1:0]  exp_field;
  logic [FRAC_W-1:0] frac;
  logic              exp_max;
  logic              exp_zero;
  logic [SIG_W-1:0]  sig_raw;
  logic [LZ_W-1:0]   lead_zeros;
  int                bias_sel;

  // FIELDS
  // A widened fp16 is left-aligned in the fraction so one normalizer serves both.
  logic              half_sign;
  logic [EXP_W-1:0]  half_exp;
  logic [FRAC_W-1:0] half_frac;
  logic              half_exp_max;

  if (WIDEN) begin : g_half
    assign half_sign    = value_i[H_EXP_W+H_FRAC_W];
    assign half_exp     = EXP_W'(value_i[H_EXP_W+H_FRAC_W-1:H_FRAC_W]);
    assign half_frac    = {value_i[H_FRAC_W-1:0], {(FRAC_W - H_FRAC_W){1'b0}}};
    assign half_exp_max = &value_i[H_EXP_W+H_FRAC_W-1:H_FRAC_W];
  end else begin : g_no_half
    assign half_sign    = 1'b0;
    assign half_exp     = '0;
    assign half_frac    = '0;
    assign half_exp_max = 1'b0;
  end

  always_comb begin
    if (WIDEN && half_i) begin
      sign      = half_sign;
      exp_field = half_exp;
      frac      = half_frac;
      exp_max   = half_exp_max;
      bias_sel  = H_BIAS;
    end else begin
      sign      = value_i[EXP_W+FRAC_W];
      exp_field = value_i[EXP_W+FRAC_W-1:FRAC_W];
      frac      = value_i[FRAC_W-1:0];
      exp_max   = &exp_field;
      bias_sel  = BIAS;
    end
  end

  assign exp_zero = (exp_field == '0);
  assign sig_raw  = {!exp_zero, frac};

  // CLASS
  assign sign_o = sign;
  assign zero_o = exp_zero && (frac == '0);
  assign inf_o  = exp_max && (frac == '0);
  assign nan_o  = exp_max && (frac != '0);
  assign snan_o = exp_max && (frac != '0) && !frac[FRAC_W-1];

  // NORMALIZE
  pds_vfma_lzc #(
    .WIDTH (SIG_W)
  ) u_lzc (
    .value_i (sig_raw),
    .count_o (lead_zeros)
  );

  assign sig_o  = sig_raw << lead_zeros;
  assign xexp_o = XEXP_W'((exp_zero ? 1 : int'(exp_field)) - bias_sel - int'(FRAC_W) - int'(lead_zeros));

endmodule
