// IEEE binary floating-point adder in three phases: align, add, select.
module pds_valu_fadd
  import pds_pkg::*;
  import pds_fp_pkg::*;
#(
  parameter int unsigned EXP_W = 5,
  parameter int unsigned MAN_W = 10
) (
  input  logic                 clk_i,
  input  logic [EXP_W+MAN_W:0] a_i,
  input  logic [EXP_W+MAN_W:0] b_i,
  input  rmode_e               rmode_i,
  output logic [EXP_W+MAN_W:0] sum_o,        // two cycles after the inputs, not registered
  output fflags_t              flags_o
);

  localparam int unsigned W      = EXP_W + MAN_W + 1;
  localparam int unsigned P      = MAN_W + 1;            // significand with the hidden bit
  localparam int unsigned EXT_W  = P + 3;                // guard, round and sticky below it
  localparam int unsigned SUM_W  = EXT_W + 1;
  localparam int unsigned RND_W  = SUM_W + 1;            // room for the rounding carry
  localparam int unsigned SH_W   = $clog2(EXT_W + 1);
  localparam int unsigned EXPC_W = EXP_W + 2;
  localparam logic [EXPC_W-1:0] EXP_MAX = EXPC_W'((1 << EXP_W) - 1);
  localparam logic [W-1:0] QNAN = {1'b0, {EXP_W{1'b1}}, 1'b1, {(MAN_W-1){1'b0}}};

  // ===========================================================================
  // ALIGN
  // ===========================================================================
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic [EXP_W-1:0] a_exp_eff;
  logic [EXP_W-1:0] b_exp_eff;
  logic [P-1:0]     a_sig;
  logic [P-1:0]     b_sig;
  logic             a_nan;
  logic             b_nan;
  logic             a_inf;
  logic             b_inf;
  logic             eff_sub;

  assign a_exp     = a_i[W-2:MAN_W];
  assign b_exp     = b_i[W-2:MAN_W];
  assign a_exp_eff = (a_exp == '0) ? EXP_W'(1) : a_exp;
  assign b_exp_eff = (b_exp == '0) ? EXP_W'(1) : b_exp;
  assign a_sig     = {a_exp != '0, a_i[MAN_W-1:0]};
  assign b_sig     = {b_exp != '0, b_i[MAN_W-1:0]};
  assign a_nan     = (&a_exp) && (|a_i[MAN_W-1:0]);
  assign b_nan     = (&b_exp) && (|b_i[MAN_W-1:0]);
  assign a_inf     = (&a_exp) && !(|a_i[MAN_W-1:0]);
  assign b_inf     = (&b_exp) && !(|b_i[MAN_W-1:0]);
  assign eff_sub   = a_i[W-1] ^ b_i[W-1];

  // Operands are ordered by exponent alone. With equal exponents nothing is
  // shifted, and the significand compare only orders the subtraction in ADD.
  logic             a_first;
  logic [EXP_W:0]   a_minus_b;
  logic [EXP_W:0]   b_minus_a;
  logic [EXP_W-1:0] diff;
  logic [EXP_W-1:0] hi_exp;
  logic [P-1:0]     hi_sig;
  logic             hi_sign;
  logic             lo_sign;
  logic             swap;

  assign a_minus_b = {1'b0, a_exp_eff} - {1'b0, b_exp_eff};
  assign b_minus_a = {1'b0, b_exp_eff} - {1'b0, a_exp_eff};
  assign a_first   = !a_minus_b[EXP_W];
  assign diff      = a_first ? a_minus_b[EXP_W-1:0] : b_minus_a[EXP_W-1:0];
  assign hi_exp  = a_first ? a_exp_eff : b_exp_eff;
  assign hi_sig  = a_first ? a_sig : b_sig;
  assign hi_sign = a_first ? a_i[W-1] : b_i[W-1];
  assign lo_sign = a_first ? b_i[W-1] : a_i[W-1];
  assign swap    = (a_exp_eff == b_exp_eff) && (a_sig < b_sig);

  // Each operand is shifted by its own difference, and the order picks one
  // afterwards, so the shifters do not wait for the exponent compare.
  function automatic logic [EXT_W-1:0] align_right(input logic [P-1:0] sig, input logic [EXP_W:0] by);
    logic [SH_W-1:0]    amount;
    logic [2*EXT_W-1:0] spread;
    amount = (by >= (EXP_W+1)'(EXT_W)) ? SH_W'(EXT_W) : SH_W'(by);
    spread = {sig, 3'b000, {EXT_W{1'b0}}} >> amount;
    return {spread[2*EXT_W-1:EXT_W+1], spread[EXT_W] || (|spread[EXT_W-1:0])};
  endfunction

  logic [EXT_W-1:0] b_aligned;
  logic [EXT_W-1:0] a_aligned;
  logic [EXT_W-1:0] lo_aligned;

  assign b_aligned  = align_right(b_sig, a_minus_b);
  assign a_aligned  = align_right(a_sig, b_minus_a);
  assign lo_aligned = a_first ? b_aligned : a_aligned;

  // Rounding is injected for the two positions the result LSB can take:
  // bits 4 and 3 of the sum for an addition, 3 and 2 for a subtraction.
  logic             sign;
  logic [3:0]       inject_hi;
  logic [3:0]       inject_lo;

  assign sign      = swap ? lo_sign : hi_sign;
  assign inject_hi = eff_sub ? round_inject(rmode_i, sign, 3) : round_inject(rmode_i, sign, 4);
  assign inject_lo = eff_sub ? round_inject(rmode_i, sign, 2) : round_inject(rmode_i, sign, 3);

  typedef struct packed {
    logic             special;
    logic [W-1:0]     special_value;
    logic             invalid;
    logic             zero_sign;
    logic             sign;
    logic             eff_sub;
    logic             near_path;   // subtraction with exponents at most one apart
    logic             swap;
    logic [EXP_W-1:0] exp;
    logic [EXT_W-1:0] hi;
    logic [EXT_W-1:0] lo;
    logic [3:0]       inject_hi;
    logic [3:0]       inject_lo;
    rmode_e           rmode;
  } align_t;

  align_t align_d;
  align_t align_q;

  always_comb begin
    align_d.special       = a_nan || b_nan || a_inf || b_inf;
    align_d.invalid       = (a_nan && !a_i[MAN_W-1]) || (b_nan && !b_i[MAN_W-1])
                          || (a_inf && b_inf && eff_sub);
    align_d.special_value = (a_nan || b_nan || align_d.invalid) ? QNAN : (a_inf ? a_i : b_i);
    align_d.zero_sign     = eff_sub ? (rmode_i == RM_RDN) : a_i[W-1];
    align_d.sign          = sign;
    align_d.eff_sub       = eff_sub;
    align_d.near_path     = eff_sub && diff <= EXP_W'(1);
    align_d.swap          = swap;
    align_d.exp           = hi_exp;
    align_d.hi            = {hi_sig, 3'b000};
    align_d.lo            = lo_aligned;
    align_d.inject_hi     = inject_hi;
    align_d.inject_lo     = inject_lo;
    align_d.rmode         = rmode_i;
  end

  always_ff @(posedge clk_i) begin
    align_q <= align_d;
  end

  // ===========================================================================
  // ADD
  // ===========================================================================
  logic [EXT_W-1:0] larger;
  logic [EXT_W-1:0] smaller;
  logic [SUM_W-1:0] sum;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RND_W-1:0] sum_hi;          // bits 1:0 lie below every LSB and only carry into it
  logic [RND_W-1:0] sum_lo;
  /* verilator lint_on UNUSEDSIGNAL */

  assign larger   = align_q.swap ? align_q.lo : align_q.hi;
  assign smaller = align_q.swap ? align_q.hi : align_q.lo;

  // Three adders side by side: the exact sum, and the sum rounded at each
  // candidate LSB. SELECT picks one by the exact sum's top bits.
  always_comb begin
    if (align_q.eff_sub) begin
      sum    = {1'b0, larger} - {1'b0, smaller};
      sum_hi = {2'b00, larger} - {2'b00, smaller} + RND_W'(align_q.inject_hi);
      sum_lo = {2'b00, larger} - {2'b00, smaller} + RND_W'(align_q.inject_lo);
    end else begin
      sum    = {1'b0, larger} + {1'b0, smaller};
      sum_hi = {2'b00, larger} + {2'b00, smaller} + RND_W'(align_q.inject_hi);
      sum_lo = {2'b00, larger} + {2'b00, smaller} + RND_W'(align_q.inject_lo);
    end
  end

  // Leading zeros of a near-path difference, capped so that the exponent stops at 1
  logic [EXT_W-1:0] cap;
  logic [EXT_W-1:0] lz_source;
  logic [SH_W-1:0]  lead_zeros;

  always_comb begin
    cap = '0;
    if (align_q.exp <= EXP_W'(EXT_W)) begin
      cap[EXT_W - 32'(align_q.exp)] = 1'b1;
    end
  end

  assign lz_source = sum[EXT_W-1:0] | cap;

  // The near result is normal when the difference has a one at or above the cap.
  logic [EXT_W-1:0] at_or_above_cap;
  logic             near_normal;

  always_comb begin
    for (int i = 0; i < EXT_W; i++) begin
      at_or_above_cap[i] = 32'(align_q.exp) > EXT_W - i;
    end
  end

  assign near_normal = |(sum[EXT_W-1:0] & (at_or_above_cap | cap));

  always_comb begin
    lead_zeros = SH_W'(EXT_W);
    for (int i = 0; i < EXT_W; i++) begin
      if (lz_source[i]) begin
        lead_zeros = SH_W'(EXT_W - 1 - i);
      end
    end
  end

  // Far path: the exact sum's top bits say where the LSB is (one place up after
  // a carry out of an addition, one place down after a subtraction that lost its
  // top bit). The position is decided here on a few bits, and SELECT takes the
  // sum rounded there.
  logic              upper;
  logic [3:0]        pick;           // LSB at bit 4 of sum_hi, 3 of sum_hi, 3 of sum_lo, 2 of sum_lo
  logic [EXPC_W-1:0] exp_cand [4];   // exp - 1 to exp + 2
  logic [3:0]        exp_huge;

  assign upper = align_q.eff_sub ? sum[SUM_W-2] : sum[SUM_W-1];

  always_comb begin
    pick = '0;
    case ({align_q.eff_sub, upper})
      2'b01:   pick[0] = 1'b1;
      2'b11:   pick[1] = 1'b1;
      2'b00:   pick[2] = 1'b1;
      default: pick[3] = 1'b1;
    endcase
    for (int k = 0; k < 4; k++) begin
      exp_cand[k] = EXPC_W'(align_q.exp) + EXPC_W'(k) - EXPC_W'(1);
      exp_huge[k] = exp_cand[k] >= EXP_MAX;
    end
  end

  typedef struct packed {
    logic             special;
    logic [W-1:0]     special_value;
    logic             invalid;
    logic             zero_sign;
    logic             sign;
    logic             use_near;
    logic             zero;
    logic [EXT_W-1:0] diff;
    logic [RND_W-1:3] sum_hi;
    logic [RND_W-1:2] sum_lo;
    logic [3:0]       pick;
    logic             tie_even;
    logic [EXP_W-1:0] exp;
    logic [SH_W-1:0]  lead_zeros;
    logic             near_normal;
    logic [EXP_W-1:0] exp_m1;
    logic [EXP_W-1:0] exp_0;
    logic [EXP_W-1:0] exp_p1;
    logic [EXP_W-1:0] exp_p2;
    logic [3:0]       exp_huge;
    rmode_e           rmode;
  } add_t;

  add_t add_d;
  add_t add_q;

  always_comb begin
    add_d.special       = align_q.special;
    add_d.special_value = align_q.special_value;
    add_d.invalid       = align_q.invalid;
    add_d.zero_sign     = align_q.zero_sign;
    add_d.sign          = align_q.sign;
    add_d.use_near      = align_q.near_path && !sum[SUM_W-2];
    add_d.zero          = sum == '0;
    add_d.diff          = sum[EXT_W-1:0];
    add_d.sum_hi        = sum_hi[RND_W-1:3];
    add_d.sum_lo        = sum_lo[RND_W-1:2];
    add_d.pick          = pick;
    add_d.tie_even      = tie_to_even(align_q.rmode);
    add_d.exp           = align_q.exp;
    add_d.lead_zeros    = lead_zeros;
    add_d.near_normal   = near_normal;
    add_d.exp_m1        = exp_cand[0][EXP_W-1:0];
    add_d.exp_0         = exp_cand[1][EXP_W-1:0];
    add_d.exp_p1        = exp_cand[2][EXP_W-1:0];
    add_d.exp_p2        = exp_cand[3][EXP_W-1:0];
    add_d.exp_huge      = exp_huge;
    add_d.rmode         = align_q.rmode;
  end

  always_ff @(posedge clk_i) begin
    add_q <= add_d;
  end

  // ===========================================================================
  // SELECT
  // ===========================================================================
  // The exact sum's low bits give the tie and the inexact flag below the LSB.
  logic [P:0]       kept;
  logic             tie;
  logic             inexact;
  logic [EXP_W-1:0] exp_base;
  logic [EXP_W-1:0] exp_next;
  logic             huge_base;
  logic             huge_next;
  logic [EXP_W-1:0] far_exp;
  logic             far_huge;
  logic [W-1:0]     far;

  always_comb begin
    case (1'b1)
      add_q.pick[0]: begin
        kept      = add_q.sum_hi[P+4:4];
        tie       = add_q.diff[3] && !(|add_q.diff[2:0]);
        inexact   = |add_q.diff[3:0];
        exp_base  = add_q.exp_p1;
        exp_next  = add_q.exp_p2;
        huge_base = add_q.exp_huge[2];
        huge_next = add_q.exp_huge[3];
      end
      add_q.pick[3]: begin
        kept      = add_q.sum_lo[P+2:2];
        tie       = add_q.diff[1] && !add_q.diff[0];
        inexact   = |add_q.diff[1:0];
        exp_base  = add_q.exp_m1;
        exp_next  = add_q.exp_0;
        huge_base = add_q.exp_huge[0];
        huge_next = add_q.exp_huge[1];
      end
      default: begin
        kept      = add_q.pick[1] ? add_q.sum_hi[P+3:3] : add_q.sum_lo[P+3:3];
        tie       = add_q.diff[2] && !(|add_q.diff[1:0]);
        inexact   = |add_q.diff[2:0];
        exp_base  = add_q.exp_0;
        exp_next  = add_q.exp_p1;
        huge_base = add_q.exp_huge[1];
        huge_next = add_q.exp_huge[2];
      end
    endcase
    if (tie && add_q.tie_even) begin
      kept[0] = 1'b0;
    end
  end

  // kept[P] is the rounding carry, kept[P-1] the hidden bit. A far result without
  // either is an exact subnormal sum.
  always_comb begin
    far_exp  = '0;
    far_huge = 1'b0;
    if (kept[P]) begin
      far_exp  = exp_next;
      far_huge = huge_next;
    end else if (kept[P-1]) begin
      far_exp  = exp_base;
      far_huge = huge_base;
    end
    far = {add_q.sign, far_exp, kept[MAN_W-1:0]};
    if (far_huge) begin
      far = overflow_to_inf(add_q.rmode, add_q.sign)
          ? {add_q.sign, {EXP_W{1'b1}}, {MAN_W{1'b0}}}
          : {add_q.sign, {(EXP_W-1){1'b1}}, 1'b0, {MAN_W{1'b1}}};
    end
  end

  // Near path: exact, shifted left by the capped leading-zero count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EXT_W-1:0] shifted;         // the hidden bit and the three zero bits below the LSB
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EXP_W-1:0] near_exp;
  logic [W-1:0]     near_result;

  assign shifted     = add_q.diff << add_q.lead_zeros;
  assign near_exp    = add_q.near_normal ? add_q.exp - EXP_W'(add_q.lead_zeros) : '0;
  assign near_result = {add_q.sign, near_exp, shifted[EXT_W-2 -: MAN_W]};

  // RESULT
  always_comb begin
    flags_o = '0;
    if (add_q.special) begin
      sum_o      = add_q.special_value;
      flags_o.nv = add_q.invalid;
    end else if (add_q.zero) begin
      sum_o = {add_q.zero_sign, {(W-1){1'b0}}};
    end else if (add_q.use_near) begin
      sum_o = near_result;
    end else begin
      sum_o      = far;
      flags_o.of = far_huge;
      flags_o.nx = inexact || far_huge;
    end
  end

endmodule
