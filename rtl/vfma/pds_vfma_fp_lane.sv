// One floating-point fused multiply-add lane, five stages from registered operands to a packed result.
module pds_vfma_fp_lane
  import pds_pkg::*;
  import pds_fp_pkg::*;
#(
  parameter int unsigned EXP_W  = 5,
  parameter int unsigned FRAC_W = 10,
  parameter bit          WIDEN  = 1'b0   // operand a may be fp16 (fwiden)
) (
  input  logic                    clk_i,
  input  logic [EXP_W+FRAC_W:0]   a_i,
  input  logic [EXP_W+FRAC_W:0]   b_i,
  input  logic [EXP_W+FRAC_W:0]   c_i,
  input  rmode_e                  rmode_i,
  input  logic                    mul_only_i,   // no addend: fmul, fwiden
  input  logic                    widen_i,
  input  logic                    neg_prod_i,
  input  logic                    neg_add_i,
  output logic [EXP_W+FRAC_W:0]   result_o,     // E5, combinational
  output fflags_t                 flags_o
);

  localparam int unsigned FMT_W   = EXP_W + FRAC_W + 1;
  localparam int unsigned P       = FRAC_W + 1;
  localparam int unsigned HALF_P  = P / 2;
  localparam int unsigned XEXP_W  = EXP_W + 4;
  localparam int unsigned W       = 3 * P + 5;          // sum window
  localparam int unsigned GUARD   = 2;                  // window bits below the product
  localparam int unsigned CLAMP_D = 2 * P + 2;          // highest addend offset kept exact
  localparam int unsigned ADD_POS = CLAMP_D + GUARD;    // addend LSB before alignment
  localparam int unsigned SH_W    = $clog2(W + 2);
  localparam int unsigned LOW_W   = (W + 1) / 2;         // low half of the E3 sum
  localparam int unsigned HIGH_W  = W + 1 - LOW_W;       // high half, sign bit included
  localparam int          BIAS    = (1 << (EXP_W - 1)) - 1;
  localparam logic [EXP_W-1:0] EXP_ONES = '1;

  localparam logic [FMT_W-1:0] QNAN      = {1'b0, EXP_ONES, 1'b1, {(FRAC_W - 1){1'b0}}};

  typedef logic signed [XEXP_W-1:0] xexp_t;

  // ---------------------------------------------------------------------------
  // E1 UNPACK AND EXPONENTS
  // ---------------------------------------------------------------------------
  logic             a_sign, a_zero, a_inf, a_nan, a_snan;
  logic             b_sign, b_zero, b_inf, b_nan, b_snan;
  logic             c_sign, c_zero_raw, c_inf_raw, c_nan_raw, c_snan_raw;
  logic [P-1:0]     a_sig, b_sig, c_sig;
  xexp_t            a_xexp, b_xexp, c_xexp;

  pds_vfma_unpack #(
    .EXP_W  (EXP_W),
    .FRAC_W (FRAC_W),
    .XEXP_W (XEXP_W),
    .WIDEN  (WIDEN)
  ) u_unpack_a (
    .value_i (a_i),
    .half_i  (widen_i),
    .sign_o  (a_sign),
    .zero_o  (a_zero),
    .inf_o   (a_inf),
    .nan_o   (a_nan),
    .snan_o  (a_snan),
    .sig_o   (a_sig),
    .xexp_o  (a_xexp)
  );

  pds_vfma_unpack #(
    .EXP_W  (EXP_W),
    .FRAC_W (FRAC_W),
    .XEXP_W (XEXP_W),
    .WIDEN  (1'b0)
  ) u_unpack_b (
    .value_i (b_i),
    .half_i  (1'b0),
    .sign_o  (b_sign),
    .zero_o  (b_zero),
    .inf_o   (b_inf),
    .nan_o   (b_nan),
    .snan_o  (b_snan),
    .sig_o   (b_sig),
    .xexp_o  (b_xexp)
  );

  pds_vfma_unpack #(
    .EXP_W  (EXP_W),
    .FRAC_W (FRAC_W),
    .XEXP_W (XEXP_W),
    .WIDEN  (1'b0)
  ) u_unpack_c (
    .value_i (c_i),
    .half_i  (1'b0),
    .sign_o  (c_sign),
    .zero_o  (c_zero_raw),
    .inf_o   (c_inf_raw),
    .nan_o   (c_nan_raw),
    .snan_o  (c_snan_raw),
    .sig_o   (c_sig),
    .xexp_o  (c_xexp)
  );

  logic          prod_sign;
  logic          add_sign;
  logic          add_zero;
  logic          add_inf;
  logic          prod_inf;
  logic          inf_times_zero;
  logic          inf_cancel;
  logic          prod_zero;
  xexp_t         prod_xexp;
  xexp_t         offset;
  logic          clamp;
  xexp_t         align_raw;
  logic [SH_W-1:0] align;

  // A product alone is summed with a zero of its own sign, so fmul and fwiden keep the sign of a zero product in every mode.
  assign prod_sign = a_sign ^ b_sign ^ neg_prod_i;
  assign add_sign  = mul_only_i ? prod_sign : (c_sign ^ neg_add_i);
  assign add_zero  = mul_only_i || c_zero_raw;
  assign add_inf   = !mul_only_i && c_inf_raw;

  assign prod_inf       = (a_inf || b_inf) && !a_nan && !b_nan;
  assign inf_times_zero = (a_inf && b_zero) || (a_zero && b_inf);
  assign inf_cancel     = prod_inf && add_inf && (prod_sign != add_sign);
  assign prod_zero      = a_zero || b_zero;

  // The addend is kept exact up to CLAMP_D bits above the product LSB. Beyond that the
  // product sits wholly below the round bit and is carried as a sticky bit only.
  assign prod_xexp = a_xexp + b_xexp;
  assign offset    = c_xexp - prod_xexp;
  assign clamp     = prod_zero || (!add_zero && (offset > xexp_t'(CLAMP_D - 1)));
  assign align_raw = xexp_t'(CLAMP_D) - offset;
  assign align     = clamp ? '0
                   : (align_raw > xexp_t'(W)) ? SH_W'(W)
                   : SH_W'(align_raw);

  logic [P-1:0]    s1_a_sig, s1_b_sig, s1_c_sig;
  logic [SH_W-1:0] s1_align;
  xexp_t           s1_prod_xexp;
  logic            s1_clamp;
  logic            s1_prod_zero;
  logic            s1_prod_sign, s1_add_sign;
  logic            s1_nan, s1_invalid, s1_inf, s1_inf_sign;
  rmode_e          s1_rmode;

  always_ff @(posedge clk_i) begin
    s1_a_sig     <= clamp ? '0 : a_sig;
    s1_b_sig     <= b_sig;
    s1_c_sig     <= add_zero ? '0 : c_sig;
    s1_align     <= align;
    s1_prod_xexp <= clamp ? (c_xexp - xexp_t'(CLAMP_D)) : prod_xexp;
    s1_clamp     <= clamp;
    s1_prod_zero <= prod_zero;
    s1_prod_sign <= prod_sign;
    s1_add_sign  <= add_sign;
    s1_nan       <= a_nan || b_nan || (!mul_only_i && c_nan_raw) || inf_times_zero || inf_cancel;
    s1_invalid   <= a_snan || b_snan || (!mul_only_i && c_snan_raw) || inf_times_zero || inf_cancel;
    s1_inf       <= prod_inf || add_inf;
    s1_inf_sign  <= prod_inf ? prod_sign : add_sign;
    s1_rmode     <= rmode_i;
  end

  // ---------------------------------------------------------------------------
  // E2 PARTIAL PRODUCTS AND ADDEND ALIGNMENT
  // ---------------------------------------------------------------------------
  logic [W-1:0]     add_field;
  logic [2*W-1:0]   add_shifted;
  logic [W-1:0]     add_aligned;

  assign add_field   = W'(s1_c_sig) << ADD_POS;
  assign add_shifted = {add_field, {W{1'b0}}} >> s1_align;
  assign add_aligned = add_shifted[2*W-1:W] | W'(|add_shifted[W-1:0]);

  logic subtract;

  assign subtract = s1_prod_sign ^ s1_add_sign;

  logic [P+HALF_P-1:0]     s2_pp_lo;
  logic [2*P-HALF_P-1:0]   s2_pp_hi;
  logic [W-1:0]            s2_add;          // complemented for a subtraction
  logic                    s2_subtract;
  logic                    s2_prod_sticky;
  xexp_t                   s2_sub_shift;
  logic                    s2_prod_sign, s2_add_sign;
  logic                    s2_nan, s2_invalid, s2_inf, s2_inf_sign;
  rmode_e                  s2_rmode;

  always_ff @(posedge clk_i) begin
    s2_pp_lo       <= s1_a_sig * s1_b_sig[HALF_P-1:0];
    s2_pp_hi       <= s1_a_sig * s1_b_sig[P-1:HALF_P];
    s2_add         <= add_aligned ^ {W{subtract}};
    s2_subtract    <= subtract;
    s2_prod_sticky <= s1_clamp && !s1_prod_zero;
    s2_sub_shift   <= s1_prod_xexp - xexp_t'(GUARD) + xexp_t'(W - 2) + xexp_t'(BIAS);
    s2_prod_sign   <= s1_prod_sign;
    s2_add_sign    <= s1_add_sign;
    s2_nan         <= s1_nan;
    s2_invalid     <= s1_invalid;
    s2_inf         <= s1_inf;
    s2_inf_sign    <= s1_inf_sign;
    s2_rmode       <= s1_rmode;
  end

  // ---------------------------------------------------------------------------
  // E3 PRODUCT AND SUM
  // ---------------------------------------------------------------------------
  // The partial products and the addend meet in one carry-save sum. A subtraction
  // takes the complemented addend from E2 and a carry-in of one. The reverse
  // difference is the complement of the same sum without the carry-in, so both
  // orders share the carry-save sum. A clamped product was zeroed at the
  // multiplier input in E1 and comes back here as its sticky bit alone.
  logic [W:0] prod_lo;
  logic [W:0] prod_hi;
  logic [W:0] addend;
  logic [W:0] save_sum;
  logic [W:0] save_carry;

  assign prod_lo = ((W + 1)'(s2_pp_lo) << GUARD) | (W + 1)'(s2_prod_sticky);
  assign prod_hi = (W + 1)'(s2_pp_hi) << (HALF_P + GUARD);
  assign addend  = {s2_subtract, s2_add};

  assign save_sum   = prod_lo ^ prod_hi ^ addend;
  assign save_carry = ((prod_lo & prod_hi) | (prod_lo & addend) | (prod_hi & addend)) << 1;

  // CARRY-PROPAGATE HALVES
  // The sum is added in two halves side by side. The high half is formed for
  // both carries out of the low half, and E4 picks one by the registered carry,
  // so no carry runs across the whole window here and no select waits on one.
  logic [LOW_W:0]    low_fwd;
  logic [LOW_W:0]    low_rev;
  logic [HIGH_W-1:0] high_0;
  logic [HIGH_W-1:0] high_1;

  assign low_fwd = (LOW_W + 1)'(save_sum[LOW_W-1:0]) + (LOW_W + 1)'(save_carry[LOW_W-1:0])
                 + (LOW_W + 1)'(s2_subtract);
  assign low_rev = (LOW_W + 1)'(save_sum[LOW_W-1:0]) + (LOW_W + 1)'(save_carry[LOW_W-1:0]);
  assign high_0  = save_sum[W:LOW_W] + save_carry[W:LOW_W];
  assign high_1  = save_sum[W:LOW_W] + save_carry[W:LOW_W] + HIGH_W'(1);

  // NORMALIZE AMOUNTS
  // Both depend on the exponent alone, so they are ready before the sum. A result
  // below the normal range is shifted right by -sub_shift, and the left shift is
  // capped at sub_shift by a marker bit that the leading-zero count stops at.
  logic              right;
  logic [SH_W-1:0]   right_amount;
  logic [W-1:0]      cap;

  assign right        = s2_sub_shift < 0;
  assign right_amount = !right ? '0
                      : (-s2_sub_shift > xexp_t'(W)) ? SH_W'(W)
                      : SH_W'(-s2_sub_shift);

  always_comb begin
    cap = '0;
    if (s2_sub_shift <= 0) begin
      cap[W-1] = 1'b1;
    end else if (s2_sub_shift < xexp_t'(W)) begin
      cap[W - 1 - int'(s2_sub_shift)] = 1'b1;
    end
  end

  logic [LOW_W-1:0]  s3_fwd_low;
  logic              s3_fwd_carry;
  logic [LOW_W-1:0]  s3_rev_low;       // complemented
  logic              s3_rev_carry;
  logic [HIGH_W-1:0] s3_high [2];
  logic [XEXP_W-1:0] s3_exp_base [1:2];   // sub_shift + 1 and + 2
  logic              s3_right;
  logic [SH_W-1:0]   s3_right_amount;
  logic [W-1:0]      s3_cap;
  logic              s3_prod_sign, s3_add_sign;
  logic              s3_zero_sign;
  logic              s3_nan, s3_invalid, s3_inf, s3_inf_sign;
  rmode_e            s3_rmode;

  always_ff @(posedge clk_i) begin
    s3_fwd_low      <= low_fwd[LOW_W-1:0];
    s3_fwd_carry    <= low_fwd[LOW_W];
    s3_rev_low      <= ~low_rev[LOW_W-1:0];
    s3_rev_carry    <= low_rev[LOW_W];
    s3_high[0]      <= high_0;
    s3_high[1]      <= high_1;
    for (int k = 1; k <= 2; k++) begin
      s3_exp_base[k] <= XEXP_W'(s2_sub_shift + xexp_t'(k));
    end
    s3_right        <= right;
    s3_right_amount <= right_amount;
    s3_cap          <= cap;
    s3_prod_sign    <= s2_prod_sign;
    s3_add_sign     <= s2_add_sign;
    s3_zero_sign    <= s2_subtract ? (s2_rmode == RM_RDN) : s2_prod_sign;
    s3_nan          <= s2_nan;
    s3_invalid      <= s2_invalid;
    s3_inf          <= s2_inf;
    s3_inf_sign     <= s2_inf_sign;
    s3_rmode        <= s2_rmode;
  end

  // ---------------------------------------------------------------------------
  // E4 LEADING ZEROS AND NORMALIZE
  // ---------------------------------------------------------------------------
  // Both orders of the difference are counted for both high halves, so the
  // selects by the carries and by the order run beside the counters instead of
  // ahead of them.
  logic [W:0]      forward;
  logic [W-1:0]    reverse;
  logic            use_rev;
  logic [W-1:0]    magnitude;
  logic [SH_W-1:0] fwd_zeros [2];
  logic [SH_W-1:0] rev_zeros [2];
  logic [SH_W-1:0] shift_left;
  logic [W-1:0]    left_win;
  logic [2*W-1:0]  right_win;

  assign forward   = {s3_high[s3_fwd_carry], s3_fwd_low};
  assign reverse   = {~s3_high[s3_rev_carry][HIGH_W-2:0], s3_rev_low};
  assign use_rev   = forward[W];
  assign magnitude = use_rev ? reverse : forward[W-1:0];

  for (genvar carry = 0; carry < 2; carry++) begin : g_count
    pds_vfma_lzc #(
      .WIDTH (W),
      .CNT_W (SH_W)
    ) u_lzc_fwd (
      .value_i ({s3_high[carry][HIGH_W-2:0], s3_fwd_low} | s3_cap),
      .count_o (fwd_zeros[carry])
    );

    pds_vfma_lzc #(
      .WIDTH (W),
      .CNT_W (SH_W)
    ) u_lzc_rev (
      .value_i ({~s3_high[carry][HIGH_W-2:0], s3_rev_low} | s3_cap),
      .count_o (rev_zeros[carry])
    );
  end

  assign shift_left = use_rev ? rev_zeros[s3_rev_carry] : fwd_zeros[s3_fwd_carry];
  assign left_win   = magnitude << shift_left;
  assign right_win  = {magnitude, {W{1'b0}}} >> s3_right_amount;

  // Exponent fields of a normal result, with the hidden bit and with its carry
  logic [XEXP_W-1:0] exp_candidate [1:2];

  for (genvar k = 1; k <= 2; k++) begin : g_exp
    assign exp_candidate[k] = s3_exp_base[k] - XEXP_W'(shift_left);
  end

  logic [W-1:0]      s4_window;
  logic              s4_right_sticky;
  logic              s4_mag_zero;
  logic [EXP_W-1:0]  s4_exp [1:2];
  logic              s4_exp_huge [1:2];
  logic              s4_sign;
  logic              s4_zero_sign;
  logic              s4_nan, s4_invalid, s4_inf, s4_inf_sign;
  rmode_e            s4_rmode;

  always_ff @(posedge clk_i) begin
    s4_window       <= s3_right ? right_win[2*W-1:W] : left_win;
    s4_right_sticky <= s3_right && (|right_win[W-1:0]);
    s4_mag_zero     <= (magnitude == '0);
    for (int k = 1; k <= 2; k++) begin
      s4_exp[k]      <= EXP_W'(exp_candidate[k]);
      s4_exp_huge[k] <= exp_candidate[k] >= XEXP_W'(EXP_ONES);
    end
    s4_sign         <= use_rev ? s3_add_sign : s3_prod_sign;
    s4_zero_sign    <= s3_zero_sign;
    s4_nan          <= s3_nan;
    s4_invalid      <= s3_invalid;
    s4_inf          <= s3_inf;
    s4_inf_sign     <= s3_inf_sign;
    s4_rmode        <= s3_rmode;
  end

  // ---------------------------------------------------------------------------
  // E5 ROUND AND PACK
  // ---------------------------------------------------------------------------
  // The rounded significand is taken from an incrementer beside the rounding
  // decision. Its carry into the hidden bit and beyond comes from an AND of the
  // low bits, so no select here waits on the incrementer.
  logic              normal;
  logic [P-1:0]      sig;
  logic              rnd_bit;
  logic              sticky;
  logic              inexact;
  logic              increment;
  logic [FRAC_W-1:0] sig_plus_one;
  logic [FRAC_W-1:0] frac;
  logic              low_ones;
  logic [1:0]        top;            // bits P and P-1 of the rounded significand
  logic [EXP_W-1:0]  exp_field;
  logic              overflow;
  logic              carry_unbounded;
  logic              one_below;      // exactly one binade below the normal range
  logic              tiny;

  assign normal       = s4_window[W-1];
  assign sig          = s4_window[W-1 -: P];
  assign rnd_bit      = s4_window[W-1-P];
  assign sticky       = (|s4_window[W-2-P:0]) || s4_right_sticky;
  assign inexact      = rnd_bit || sticky;
  assign increment    = round_up(s4_rmode, s4_sign, sig[0], rnd_bit, sticky);
  assign sig_plus_one = sig[FRAC_W-1:0] + FRAC_W'(1);
  assign frac         = increment ? sig_plus_one : sig[FRAC_W-1:0];
  assign low_ones     = &sig[FRAC_W-1:0];

  always_comb begin
    if (increment && low_ones) begin
      top = {sig[P-1], !sig[P-1]};
    end else begin
      top = {1'b0, sig[P-1]};
    end
  end

  // A normal window always has its hidden bit, and a subnormal one no exponent beyond it.
  always_comb begin
    exp_field = '0;
    overflow  = 1'b0;
    case (top)
      2'b10: begin
        exp_field = s4_exp[2];
        overflow  = s4_exp_huge[2];
      end
      2'b01: begin
        exp_field = normal ? s4_exp[1] : EXP_W'(1);
        overflow  = normal && s4_exp_huge[1];
      end
      default: exp_field = '0;
    endcase
  end

  // Tininess is judged after rounding with an unbounded exponent. Only a result one binade
  // below the normal range can round up out of it, and its P-bit rounding is read one bit higher.
  assign one_below       = !s4_window[W-1] && s4_window[W-2];
  assign carry_unbounded = (&s4_window[W-2 -: P])
                        && round_up(s4_rmode, s4_sign, s4_window[W-1-P], s4_window[W-2-P],
                                    (|s4_window[W-3-P:0]) || s4_right_sticky);
  assign tiny = !normal && !(one_below && carry_unbounded);

  always_comb begin
    flags_o = '0;
    if (s4_nan) begin
      result_o   = QNAN;
      flags_o.nv = s4_invalid;
    end else if (s4_inf) begin
      result_o = {s4_inf_sign, EXP_ONES, {FRAC_W{1'b0}}};
    end else if (s4_mag_zero) begin
      result_o = {s4_zero_sign, {(FMT_W - 1){1'b0}}};
    end else if (overflow) begin
      result_o   = overflow_to_inf(s4_rmode, s4_sign) ? {s4_sign, EXP_ONES, {FRAC_W{1'b0}}}
                                                      : {s4_sign, EXP_ONES - EXP_W'(1), {FRAC_W{1'b1}}};
      flags_o.of = 1'b1;
      flags_o.nx = 1'b1;
    end else begin
      result_o   = {s4_sign, exp_field[EXP_W-1:0], frac};
      flags_o.nx = inexact;
      flags_o.uf = tiny && inexact;
    end
  end

endmodule
