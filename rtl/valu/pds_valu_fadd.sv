// IEEE binary floating-point adder in one or two pipeline stages.
module pds_valu_fadd
  import pds_pkg::*;
  import pds_valu_pkg::*;
#(
  parameter int unsigned EXP_W  = 5,
  parameter int unsigned MAN_W  = 10,
  parameter int unsigned STAGES = 1     // 2 places a register after the significand add
) (
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                   clk_i,      // only the two-stage build has a register
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [EXP_W+MAN_W:0]   a_i,
  input  logic [EXP_W+MAN_W:0]   b_i,
  input  rmode_e                 rmode_i,
  output logic [EXP_W+MAN_W:0]   sum_o,
  output fflags_t                flags_o
);

  localparam int unsigned W      = EXP_W + MAN_W + 1;
  localparam int unsigned EXT_W  = MAN_W + 4;          // significand with guard, round, sticky
  localparam int unsigned SUM_W  = EXT_W + 1;
  localparam int unsigned EXPI_W = EXP_W + 2;
  localparam int unsigned LZ_W   = $clog2(SUM_W + 1);
  localparam int unsigned SH_W   = $clog2(EXT_W + 1);

  typedef struct packed {
    logic                     special;
    logic [W-1:0]             special_value;
    logic                     invalid;
    logic                     sign;
    logic                     zero_sign;
    logic signed [EXPI_W-1:0] exp_greater;
    logic [SUM_W-1:0]         sum;
    rmode_e                   rmode;
  } mid_t;

  // UNPACK
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic             a_nan;
  logic             b_nan;
  logic             a_snan;
  logic             b_snan;
  logic             a_inf;
  logic             b_inf;

  assign a_exp  = a_i[W-2:MAN_W];
  assign b_exp  = b_i[W-2:MAN_W];
  assign a_nan  = (&a_exp) && (|a_i[MAN_W-1:0]);
  assign b_nan  = (&b_exp) && (|b_i[MAN_W-1:0]);
  assign a_snan = a_nan && !a_i[MAN_W-1];
  assign b_snan = b_nan && !b_i[MAN_W-1];
  assign a_inf  = (&a_exp) && !(|a_i[MAN_W-1:0]);
  assign b_inf  = (&b_exp) && !(|b_i[MAN_W-1:0]);

  // ORDER BY MAGNITUDE
  logic [W-1:0]     greater;
  logic [W-2:0]     lesser;
  logic [EXP_W-1:0] greater_exp;
  logic [EXP_W-1:0] lesser_exp;
  logic [EXP_W-1:0] exp_diff;
  logic [EXT_W-1:0] greater_ext;
  logic [EXT_W-1:0] lesser_ext;

  assign greater       = (a_i[W-2:0] < b_i[W-2:0]) ? b_i : a_i;
  assign lesser     = (a_i[W-2:0] < b_i[W-2:0]) ? a_i[W-2:0] : b_i[W-2:0];
  assign greater_exp   = (greater[W-2:MAN_W] == '0) ? EXP_W'(1) : greater[W-2:MAN_W];
  assign lesser_exp = (lesser[W-2:MAN_W] == '0) ? EXP_W'(1) : lesser[W-2:MAN_W];
  assign exp_diff  = greater_exp - lesser_exp;
  assign greater_ext   = {greater[W-2:MAN_W] != '0, greater[MAN_W-1:0], 3'b000};
  assign lesser_ext = {lesser[W-2:MAN_W] != '0, lesser[MAN_W-1:0], 3'b000};

  // ALIGN AND ADD
  logic [SH_W-1:0]    shift;
  logic [2*EXT_W-1:0] spread;
  logic [EXT_W-1:0]   aligned;
  logic               eff_sub;
  mid_t               mid;

  assign shift   = (exp_diff >= EXP_W'(EXT_W)) ? SH_W'(EXT_W) : SH_W'(exp_diff);
  assign spread  = {lesser_ext, {EXT_W{1'b0}}} >> shift;
  assign aligned = {spread[2*EXT_W-1:EXT_W+1], spread[EXT_W] || (|spread[EXT_W-1:0])};
  assign eff_sub = a_i[W-1] ^ b_i[W-1];

  always_comb begin
    mid.special       = a_nan || b_nan || a_inf || b_inf;
    mid.invalid       = a_snan || b_snan || (a_inf && b_inf && eff_sub);
    mid.special_value = (a_nan || b_nan || mid.invalid)
                      ? {1'b0, {EXP_W{1'b1}}, 1'b1, {(MAN_W-1){1'b0}}}
                      : (a_inf ? a_i : b_i);
    mid.sign          = greater[W-1];
    mid.zero_sign     = eff_sub ? (rmode_i == RM_RDN) : a_i[W-1];
    mid.exp_greater       = $signed({2'b00, greater_exp});
    mid.sum           = eff_sub ? ({1'b0, greater_ext} - {1'b0, aligned})
                                : ({1'b0, greater_ext} + {1'b0, aligned});
    mid.rmode         = rmode_i;
  end

  // PIPELINE REGISTER
  mid_t mid_s;

  if (STAGES > 1) begin : g_reg
    always_ff @(posedge clk_i) begin
      mid_s <= mid;
    end
  end else begin : g_comb
    assign mid_s = mid;
  end

  // NORMALIZE
  logic [LZ_W-1:0]          lead_zeros;
  logic [SUM_W-1:0]         norm;
  logic signed [EXPI_W-1:0] norm_exp;
  logic [W-1:0]             rounded;
  logic                     of;
  logic                     uf;
  logic                     nx;

  always_comb begin
    lead_zeros = LZ_W'(SUM_W);
    for (int i = 0; i < SUM_W; i++) begin
      if (mid_s.sum[i]) begin
        lead_zeros = LZ_W'(SUM_W - 1 - i);
      end
    end
  end

  assign norm     = mid_s.sum << lead_zeros;
  assign norm_exp = mid_s.exp_greater + EXPI_W'(1) - $signed(EXPI_W'(lead_zeros));

  pds_valu_fround #(
    .EXP_W  (EXP_W),
    .MAN_W  (MAN_W),
    .SIG_W  (SUM_W),
    .EXPI_W (EXPI_W)
  ) u_round (
    .sign_i      (mid_s.sign),
    .exp_i       (norm_exp),
    .sig_i       (norm),
    .sticky_i    (1'b0),
    .rmode_i     (mid_s.rmode),
    .result_o    (rounded),
    .overflow_o  (of),
    .underflow_o (uf),
    .inexact_o   (nx)
  );

  // RESULT
  always_comb begin
    flags_o = '0;
    if (mid_s.special) begin
      sum_o      = mid_s.special_value;
      flags_o.nv = mid_s.invalid;
    end else if (mid_s.sum == '0) begin
      sum_o = {mid_s.zero_sign, {(W-1){1'b0}}};
    end else begin
      sum_o      = rounded;
      flags_o.of = of;
      flags_o.uf = uf;
      flags_o.nx = nx;
    end
  end

endmodule
