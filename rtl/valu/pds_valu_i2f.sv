// Signed integer to floating-point conversion with rounding, three stages.
module pds_valu_i2f
  import pds_pkg::*;
#(
  parameter int unsigned EXP_W = 5,
  parameter int unsigned MAN_W = 10,
  parameter int unsigned INT_W = 16
) (
  input  logic                 clk_i,
  input  logic [INT_W-1:0]     a_i,
  input  rmode_e               rmode_i,
  output logic [EXP_W+MAN_W:0] result_o,     // two cycles after a_i
  output fflags_t              flags_o
);

  localparam int unsigned EXPI_W = EXP_W + 3;
  localparam int unsigned LZ_W   = $clog2(INT_W + 1);
  localparam int unsigned E_TOP  = (1 << (EXP_W - 1)) - 1 + INT_W - 1;

  // MAGNITUDE (first stage)
  logic             s1_sign;
  logic [INT_W-1:0] s1_mag;
  rmode_e           s1_rmode;

  always_ff @(posedge clk_i) begin
    s1_sign  <= a_i[INT_W-1];
    s1_mag   <= a_i[INT_W-1] ? -a_i : a_i;
    s1_rmode <= rmode_i;
  end

  // NORMALIZE AND DECIDE (second stage), INCREMENT AND PACK (third stage)
  // A converted integer is never below the normal range, so the rounder has no
  // subnormal shift here.
  logic [LZ_W-1:0]          lead_zeros;
  logic [INT_W-1:0]         normalized;
  logic signed [EXPI_W-1:0] exp;
  logic                     unused_underflow;

  always_comb begin
    lead_zeros = LZ_W'(INT_W);
    for (int i = 0; i < INT_W; i++) begin
      if (s1_mag[i]) begin
        lead_zeros = LZ_W'(INT_W - 1 - i);
      end
    end
  end

  assign normalized = s1_mag << lead_zeros;
  assign exp        = $signed(EXPI_W'(E_TOP)) - $signed(EXPI_W'(lead_zeros));

  pds_valu_fround #(
    .EXP_W     (EXP_W),
    .MAN_W     (MAN_W),
    .SIG_W     (INT_W),
    .EXPI_W    (EXPI_W),
    .SUBNORMAL (1'b0)
  ) u_round (
    .clk_i       (clk_i),
    .sign_i      (s1_sign),
    .exp_i       (exp),
    .sig_i       (normalized),
    .sticky_i    (1'b0),
    .rmode_i     (s1_rmode),
    .result_o    (result_o),
    .overflow_o  (flags_o.of),
    .underflow_o (unused_underflow),
    .inexact_o   (flags_o.nx)
  );

  assign flags_o.nv = 1'b0;
  assign flags_o.uf = 1'b0;

endmodule
