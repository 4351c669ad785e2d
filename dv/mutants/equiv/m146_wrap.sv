// The FMA operand unpacker at every parameter set that the FMA slot instantiates.
module m146_wrap (
  input  logic [15:0] half_value_i,
  input  logic [31:0] single_value_i,
  input  logic [31:0] wide_value_i,
  input  logic [2:0]  half_i,
  output logic [2:0]  sign_o,
  output logic [2:0]  zero_o,
  output logic [2:0]  inf_o,
  output logic [2:0]  nan_o,
  output logic [2:0]  snan_o,
  output logic [10:0] half_sig_o,
  output logic [8:0]  half_xexp_o,
  output logic [23:0] single_sig_o,
  output logic [11:0] single_xexp_o,
  output logic [23:0] wide_sig_o,
  output logic [11:0] wide_xexp_o
);

  // fp16 lanes, all three operands
  pds_vfma_unpack #(
    .EXP_W  (5),
    .FRAC_W (10),
    .XEXP_W (9),
    .WIDEN  (1'b0)
  ) u_half (
    .value_i (half_value_i),
    .half_i  (half_i[0]),
    .sign_o  (sign_o[0]),
    .zero_o  (zero_o[0]),
    .inf_o   (inf_o[0]),
    .nan_o   (nan_o[0]),
    .snan_o  (snan_o[0]),
    .sig_o   (half_sig_o),
    .xexp_o  (half_xexp_o)
  );

  // fp32 lanes, operands b and c
  pds_vfma_unpack #(
    .EXP_W  (8),
    .FRAC_W (23),
    .XEXP_W (12),
    .WIDEN  (1'b0)
  ) u_single (
    .value_i (single_value_i),
    .half_i  (half_i[1]),
    .sign_o  (sign_o[1]),
    .zero_o  (zero_o[1]),
    .inf_o   (inf_o[1]),
    .nan_o   (nan_o[1]),
    .snan_o  (snan_o[1]),
    .sig_o   (single_sig_o),
    .xexp_o  (single_xexp_o)
  );

  // fp32 lanes, operand a with fwiden
  pds_vfma_unpack #(
    .EXP_W  (8),
    .FRAC_W (23),
    .XEXP_W (12),
    .WIDEN  (1'b1)
  ) u_wide (
    .value_i (wide_value_i),
    .half_i  (half_i[2]),
    .sign_o  (sign_o[2]),
    .zero_o  (zero_o[2]),
    .inf_o   (inf_o[2]),
    .nan_o   (nan_o[2]),
    .snan_o  (snan_o[2]),
    .sig_o   (wide_sig_o),
    .xexp_o  (wide_xexp_o)
  );
endmodule
