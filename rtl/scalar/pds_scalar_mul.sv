// Three-stage 32x32 multiplier of one scalar slot (mul, mulh, mulhu, mulhsu).
module pds_scalar_mul
  import pds_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       valid_i,    // execute cycle, guard already applied
  input  logic [1:0] kind_i,     // low bits of the opcode
  input  word_t      a_i,
  input  word_t      b_i,
  input  ridx_t      rd_i,
  input  tag_t       tag_i,
  output logic       valid_o,    // third cycle, write at its end
  output ridx_t      rd_o,
  output tag_t       tag_o,
  output word_t      result_o
);

  localparam int unsigned HALF_W = XLEN / 2;
  localparam int unsigned PP_W   = 2 * (HALF_W + 1);

  typedef logic signed [HALF_W:0] half_t;
  typedef logic signed [PP_W-1:0] partial_t;

  // OPERAND STAGE
  logic  operand_valid_q;
  logic  operand_high_q;
  ridx_t operand_rd_q;
  tag_t  operand_tag_q;
  half_t a_high_q;
  half_t a_low_q;
  half_t b_high_q;
  half_t b_low_q;
  logic  a_signed;
  logic  b_signed;

  assign a_signed = (kind_i == S_MULH[1:0]) || (kind_i == S_MULHSU[1:0]);
  assign b_signed = (kind_i == S_MULH[1:0]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      operand_high_q <= (kind_i != S_MUL[1:0]);
      operand_rd_q   <= rd_i;
      operand_tag_q  <= tag_i;
      a_high_q       <= {a_signed && a_i[XLEN-1], a_i[XLEN-1:HALF_W]};
      a_low_q        <= {1'b0, a_i[HALF_W-1:0]};
      b_high_q       <= {b_signed && b_i[XLEN-1], b_i[XLEN-1:HALF_W]};
      b_low_q        <= {1'b0, b_i[HALF_W-1:0]};
    end
  end

  // PARTIAL PRODUCT STAGE
  logic     product_valid_q;
  logic     product_high_q;
  ridx_t    product_rd_q;
  tag_t     product_tag_q;
  partial_t pp_low_low_q;
  partial_t pp_low_high_q;
  partial_t pp_high_low_q;
  partial_t pp_high_high_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= operand_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (operand_valid_q) begin
      product_high_q <= operand_high_q;
      product_rd_q   <= operand_rd_q;
      product_tag_q  <= operand_tag_q;
      pp_low_low_q   <= a_low_q * b_low_q;
      pp_low_high_q  <= a_low_q * b_high_q;
      pp_high_low_q  <= a_high_q * b_low_q;
      pp_high_high_q <= a_high_q * b_high_q;
    end
  end

  // SUM STAGE
  // The four terms are left to synthesis as a compressor tree ahead of one
  // 64-bit carry-propagate add.
  logic signed [2*XLEN-1:0] product;

  assign product = (2*XLEN)'(pp_low_low_q)
                 + ((2*XLEN)'(pp_low_high_q) <<< HALF_W)
                 + ((2*XLEN)'(pp_high_low_q) <<< HALF_W)
                 + ((2*XLEN)'(pp_high_high_q) <<< XLEN);

  assign valid_o  = product_valid_q;
  assign rd_o     = product_rd_q;
  assign tag_o    = product_tag_q;
  assign result_o = product_high_q ? product[2*XLEN-1:XLEN] : product[XLEN-1:0];

endmodule
