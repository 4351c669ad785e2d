// One exact fp16 product, multiplied and then placed in the 97-bit accumulator frame.
module pds_jacc_prod
  import pds_jacc_pkg::*;
(
  input  logic             clk_i,
  input  logic             advance_i,   // the row pipeline moves this cycle
  input  logic [15:0]      a_i,
  input  logic [15:0]      b_i,
  output logic [ACC_W-1:0] addend_o,    // ones' complement of the product when negative
  output logic             negate_o     // the +1 that completes a negative addend
);

  localparam int unsigned SIG_W = 11;

  // MULTIPLY
  // A subnormal has exponent field 0, no hidden bit and the exponent of field 1. The product
  // of significands m_a*m_b then weighs 2^(e_a + e_b - 50), which is bit e_a + e_b - 2 of
  // the frame.
  logic [SIG_W-1:0]   sig_a;
  logic [SIG_W-1:0]   sig_b;
  logic [4:0]         exp_a;
  logic [4:0]         exp_b;
  logic [SHIFT_W-1:0] position;

  assign sig_a    = {a_i[14:10] != '0, a_i[9:0]};
  assign sig_b    = {b_i[14:10] != '0, b_i[9:0]};
  assign exp_a    = (a_i[14:10] == '0) ? 5'd1 : a_i[14:10];
  assign exp_b    = (b_i[14:10] == '0) ? 5'd1 : b_i[14:10];
  assign position = SHIFT_W'(exp_a) + SHIFT_W'(exp_b) - SHIFT_W'(2);

  logic [PROD_W-1:0]  mul_product_q;
  logic [SHIFT_W-1:0] mul_position_q;
  logic               mul_sign_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      mul_product_q  <= sig_a * sig_b;
      mul_position_q <= position;
      mul_sign_q     <= a_i[15] ^ b_i[15];
    end
  end

  // ALIGN
  logic [ACC_W-1:0] placed;

  assign placed = ACC_W'(mul_product_q) << mul_position_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      addend_o <= mul_sign_q ? ~placed : placed;
      negate_o <= mul_sign_q;
    end
  end

endmodule
