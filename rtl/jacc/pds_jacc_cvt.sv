// One accumulator value to fp32: carry resolve, magnitude, normalize, then round and pack.
module pds_jacc_cvt
  import pds_pkg::*;
  import pds_fp_pkg::*;
  import pds_jacc_pkg::*;
(
  input  logic        clk_i,
  input  acc_t        value_i,     // registered select output
  input  rmode_e      rmode_i,     // for the round stage, three cycles after value_i
  output logic [31:0] result_o,    // combinational in the round stage
  output logic        inexact_o
);

  localparam int unsigned LZ_W     = 7;
  localparam int unsigned SIG_W    = 24;
  localparam int unsigned EXP_BASE = 127 + (ACC_W - 1) - LSB_EXP;   // biased exponent of bit 96

  function automatic int unsigned seg_lo(input int unsigned seg);
    return seg * SEG_W;
  endfunction

  function automatic int unsigned seg_width(input int unsigned seg);
    return (seg == SEGS - 1) ? TOP_W : SEG_W;
  endfunction

  // ---------------------------------------------------------------------------
  // RESOLVE
  // ---------------------------------------------------------------------------
  // Segment k takes its saved carry plus the carry out of segment k-1, so 0, 1 or 2. All
  // three sums are formed at once and the carries then ripple through three selects.
  logic [ACC_W-1:0] resolved;
  logic [SEGS-1:0]  carry_out;

  always_comb begin
    logic [TOP_W-1:0] bits;
    logic [TOP_W:0]   plus [3];
    logic [1:0]       amount;
    resolved  = '0;
    carry_out = '0;
    resolved[SEG_W-1:0] = value_i.sum[SEG_W-1:0];
    for (int unsigned seg = 1; seg < SEGS; seg++) begin
      bits = '0;
      for (int unsigned bit_idx = 0; bit_idx < seg_width(seg); bit_idx++) begin
        bits[bit_idx] = value_i.sum[seg_lo(seg) + bit_idx];
      end
      for (int unsigned add = 0; add < 3; add++) begin
        plus[add] = {1'b0, bits} + (TOP_W+1)'(add);
      end
      amount = 2'(value_i.carry[seg-1]) + 2'(carry_out[seg-1]);
      for (int unsigned bit_idx = 0; bit_idx < seg_width(seg); bit_idx++) begin
        resolved[seg_lo(seg) + bit_idx] = plus[amount][bit_idx];
      end
      carry_out[seg] = plus[amount][seg_width(seg)];
    end
  end

  logic [ACC_W-1:0] resolved_q;

  always_ff @(posedge clk_i) begin
    resolved_q <= resolved;
  end

  // ---------------------------------------------------------------------------
  // MAGNITUDE
  // ---------------------------------------------------------------------------
  // The negation ~v + 1 carries into a segment only when every bit below it is zero, so each
  // segment needs one increment of its own.
  logic             sign;
  logic [ACC_W-1:0] magnitude;

  assign sign = resolved_q[ACC_W-1];

  always_comb begin
    logic [TOP_W-1:0] flipped;
    logic             below_zero;
    magnitude  = resolved_q;
    flipped    = '0;
    below_zero = 1'b0;
    if (sign) begin
      for (int unsigned seg = 0; seg < SEGS; seg++) begin
        below_zero = ((resolved_q & ((ACC_W'(1) << seg_lo(seg)) - ACC_W'(1))) == '0);
        flipped    = ~resolved_q[seg_lo(seg) +: TOP_W] + TOP_W'(below_zero);
        for (int unsigned bit_idx = 0; bit_idx < seg_width(seg); bit_idx++) begin
          magnitude[seg_lo(seg) + bit_idx] = flipped[bit_idx];
        end
      end
    end
  end

  logic [ACC_W-1:0] magnitude_q;
  logic             sign_q;

  always_ff @(posedge clk_i) begin
    magnitude_q <= magnitude;
    sign_q      <= sign;
  end

  // ---------------------------------------------------------------------------
  // LEADING ZEROS AND NORMALIZE
  // ---------------------------------------------------------------------------
  // The rounding add has a stage of its own, so this stage ends with the
  // significand, its round bit and the sticky bit of everything below.
  logic [LZ_W-1:0]  lead_zeros;
  logic [ACC_W-1:0] window;

  always_comb begin
    lead_zeros = LZ_W'(ACC_W);
    for (int unsigned bit_idx = 0; bit_idx < ACC_W; bit_idx++) begin
      if (magnitude_q[bit_idx]) lead_zeros = LZ_W'(ACC_W - 1 - bit_idx);
    end
  end

  assign window = magnitude_q << lead_zeros;

  logic [SIG_W-1:0] norm_significand_q;
  logic             norm_rnd_q;
  logic             norm_sticky_q;
  logic [7:0]       norm_exp_m1_q;
  logic             norm_zero_q;
  logic             norm_sign_q;

  always_ff @(posedge clk_i) begin
    norm_significand_q <= window[ACC_W-1 -: SIG_W];
    norm_rnd_q         <= window[ACC_W-1-SIG_W];
    norm_sticky_q      <= |window[ACC_W-2-SIG_W:0];
    norm_exp_m1_q      <= 8'(EXP_BASE - 1) - 8'(lead_zeros);
    norm_zero_q        <= (magnitude_q == '0);
    norm_sign_q        <= sign_q;
  end

  // ---------------------------------------------------------------------------
  // ROUND AND PACK
  // ---------------------------------------------------------------------------
  // The hidden bit lands in the exponent field, so a rounding carry out of the significand
  // moves the value to the next binade. The exponent stays far inside the fp32 range.
  logic        increment;
  logic [30:0] packed_value;

  assign increment    = round_up(rmode_i, norm_sign_q, norm_significand_q[0], norm_rnd_q, norm_sticky_q);
  assign packed_value = {norm_exp_m1_q, 23'b0} + 31'(norm_significand_q) + 31'(increment);

  assign result_o  = norm_zero_q ? '0 : {norm_sign_q, packed_value};
  assign inexact_o = !norm_zero_q && (norm_rnd_q || norm_sticky_q);

endmodule
