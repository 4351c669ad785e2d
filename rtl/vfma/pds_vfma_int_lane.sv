// One INT16 lane: multiply, FIR pre-add, the two 40-bit accumulators and their rounded readout.
module pds_vfma_int_lane
  import pds_pkg::*;
#(
  parameter int unsigned ACC_W = 40
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  // register-read stage
  input  logic [15:0]        a_i,
  input  logic [15:0]        b_i,
  input  logic [15:0]        coef_i,
  input  logic               pre_add_i,    // fir
  input  logic               use_coef_i,   // fir, firseed
  input  logic               negate_i,     // imsu
  input  logic               read_idx_i,
  input  logic [4:0]         shift_i,

  // E5
  input  logic               acc_we_i,
  input  logic               acc_idx_i,
  input  logic               next_idx_i,   // E4, acc_idx_i of the next cycle
  input  logic               acc_set_i,    // imul, firseed
  input  logic               acc_clear_i,
  output logic [ACC_W-1:0]   acc_next_o,   // accumulator acc_idx_i after this cycle
  output logic [15:0]        read16_o,
  output logic [31:0]        read32_o,

  // context save and restore
  input  logic               ctx_clear_i,
  input  logic [1:0]         ctx_we_i,
  input  logic [ACC_W-1:0]   ctx_data_i,
  output logic [1:0][ACC_W-1:0] acc_o
);

  localparam int unsigned PROD_W = 34;

  logic [1:0][ACC_W-1:0] acc_q;

  // ---------------------------------------------------------------------------
  // E1 PRE-ADD AND READOUT SHIFT
  // ---------------------------------------------------------------------------
  logic signed [16:0]    pre_sum;
  logic signed [ACC_W:0] acc_doubled;

  assign pre_sum     = $signed({a_i[15], a_i}) + $signed({b_i[15], b_i});
  assign acc_doubled = $signed({acc_q[read_idx_i], 1'b0});

  logic signed [16:0]    s1_mul_a;
  logic signed [15:0]    s1_mul_b;
  logic                  s1_negate;
  logic signed [ACC_W:0] s1_read;

  // Rounding half up is done as ((2*acc >>> shift) + 1) >>> 1, so shift 0 needs no special case.
  always_ff @(posedge clk_i) begin
    s1_mul_a  <= pre_add_i ? pre_sum : $signed({a_i[15], a_i});
    s1_mul_b  <= $signed(use_coef_i ? coef_i : b_i);
    s1_negate <= negate_i;
    s1_read   <= acc_doubled >>> shift_i;
  end

  // ---------------------------------------------------------------------------
  // E2 MULTIPLY AND ROUND
  // ---------------------------------------------------------------------------
  logic signed [ACC_W:0] read_inc;

  assign read_inc = s1_read + (ACC_W+1)'(1);

  logic signed [32:0]      s2_prod;
  logic                    s2_negate;
  logic signed [ACC_W-1:0] s2_read;

  always_ff @(posedge clk_i) begin
    s2_prod   <= s1_mul_a * s1_mul_b;
    s2_negate <= s1_negate;
    s2_read   <= ACC_W'(read_inc >>> 1);
  end

  // ---------------------------------------------------------------------------
  // E3 NEGATE AND SATURATE
  // ---------------------------------------------------------------------------
  localparam logic signed [ACC_W-1:0] MAX16 = ACC_W'(32767);
  localparam logic signed [ACC_W-1:0] MIN16 = -ACC_W'(32768);
  localparam logic signed [ACC_W-1:0] MAX32 = ACC_W'(64'sh7FFF_FFFF);
  localparam logic signed [ACC_W-1:0] MIN32 = -ACC_W'(64'sh8000_0000);

  logic signed [PROD_W-1:0] s3_prod;
  logic [15:0]              s3_read16;
  logic [31:0]              s3_read32;

  always_ff @(posedge clk_i) begin
    s3_prod   <= s2_negate ? -PROD_W'(s2_prod) : PROD_W'(s2_prod);
    s3_read16 <= (s2_read > MAX16) ? 16'h7FFF
               : (s2_read < MIN16) ? 16'h8000
               : s2_read[15:0];
    s3_read32 <= (s2_read > MAX32) ? 32'h7FFF_FFFF
               : (s2_read < MIN32) ? 32'h8000_0000
               : s2_read[31:0];
  end

  // ---------------------------------------------------------------------------
  // E4 STAGING
  // ---------------------------------------------------------------------------
  logic [ACC_W-1:0] s4_prod;
  logic [15:0]      s4_read16;
  logic [31:0]      s4_read32;

  always_ff @(posedge clk_i) begin
    s4_prod   <= ACC_W'(s3_prod);
    s4_read16 <= s3_read16;
    s4_read32 <= s3_read32;
  end

  assign read16_o = s4_read16;
  assign read32_o = s4_read32;

  // ---------------------------------------------------------------------------
  // E5 ACCUMULATE
  // ---------------------------------------------------------------------------
  // The accumulator that E5 adds to is chosen a cycle early from the values it
  // will hold, so the add starts from a register and the index, which reaches
  // every lane, selects only after it.
  logic [1:0][ACC_W-1:0] acc_d;
  logic [ACC_W-1:0]      base_q;

  always_comb begin
    acc_next_o = base_q;
    if (acc_we_i) begin
      if (acc_clear_i) begin
        acc_next_o = '0;
      end else if (acc_set_i) begin
        acc_next_o = s4_prod;
      end else begin
        acc_next_o = base_q + s4_prod;
      end
    end
  end

  // Accumulators are cleared at reset so the trace never shows undefined lanes.
  always_comb begin
    acc_d = acc_q;
    if (!rst_ni || ctx_clear_i) begin
      acc_d = '0;
    end else if (|ctx_we_i) begin
      for (int i = 0; i < 2; i++) begin
        if (ctx_we_i[i]) begin
          acc_d[i] = ctx_data_i;
        end
      end
    end else if (acc_we_i) begin
      acc_d[acc_idx_i] = acc_next_o;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q  <= acc_d;
    base_q <= acc_d[next_idx_i];
  end

  assign acc_o = acc_q;

endmodule
