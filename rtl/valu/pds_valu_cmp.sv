// Compares, minimum and maximum, sign operations and lane extract of the ALU slot (class B).
module pds_valu_cmp
  import pds_pkg::*;
(
  input  opcode_t      op_i,
  input  logic [2:0]   sub_i,
  input  ridx_t        imm_i,       // vb field, lane index of vext
  input  vreg_t        a_i,
  input  vreg_t        b_i,
  output vreg_t        vec_o,
  output pmask_t       pred_o,
  output word_t        scalar_o,
  output pmask_t       invalid_o    // per lane, or per element in bits 15:0
);

  // FP LANES
  logic [LANES16-1:0]       h_eq;
  logic [LANES16-1:0]       h_lt;
  logic [LANES16-1:0]       h_un;
  logic [LANES16-1:0]       h_snan;
  logic [LANES16-1:0][15:0] h_min;
  logic [LANES16-1:0][15:0] h_max;
  logic [LANES32-1:0]       s_eq;
  logic [LANES32-1:0]       s_lt;
  logic [LANES32-1:0]       s_un;
  logic [LANES32-1:0]       s_snan;
  logic [LANES32-1:0][31:0] s_min;
  logic [LANES32-1:0][31:0] s_max;

  for (genvar i = 0; i < LANES16; i++) begin : g_half
    pds_valu_fcmp #(
      .EXP_W (5),
      .MAN_W (10)
    ) u_fcmp (
      .a_i     (a_i[16*i +: 16]),
      .b_i     (b_i[16*i +: 16]),
      .eq_o    (h_eq[i]),
      .lt_o    (h_lt[i]),
      .unord_o (h_un[i]),
      .snan_o  (h_snan[i]),
      .min_o   (h_min[i]),
      .max_o   (h_max[i])
    );
  end

  for (genvar j = 0; j < LANES32; j++) begin : g_single
    pds_valu_fcmp #(
      .EXP_W (8),
      .MAN_W (23)
    ) u_fcmp (
      .a_i     (a_i[32*j +: 32]),
      .b_i     (b_i[32*j +: 32]),
      .eq_o    (s_eq[j]),
      .lt_o    (s_lt[j]),
      .unord_o (s_un[j]),
      .snan_o  (s_snan[j]),
      .min_o   (s_min[j]),
      .max_o   (s_max[j])
    );
  end

  // CONDITIONS
  function automatic logic fp_cond(
    input logic [2:0] cond,
    input logic       eq,
    input logic       lt,
    input logic       un
  );
    case (cond)
      CMP_EQ:  return eq;
      CMP_NE:  return !eq;
      CMP_LT:  return lt;
      CMP_LE:  return lt || eq;
      CMP_UN:  return un;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic fp_cond_invalid(
    input logic [2:0] cond,
    input logic       un,
    input logic       snan
  );
    if (cond == CMP_LT || cond == CMP_LE) begin
      return un;
    end
    return snan;
  endfunction

  function automatic logic int_cond(
    input logic [2:0] cond,
    input logic       eq,
    input logic       lt
  );
    case (cond)
      CMP_EQ:  return eq;
      CMP_NE:  return !eq;
      CMP_LT:  return lt;
      CMP_LE:  return lt || eq;
      default: return 1'b0;
    endcase
  endfunction

  // PREDICATE RESULTS AND FLAGS
  always_comb begin
    pred_o    = '0;
    invalid_o = '0;
    case (op_i)
      A_FCMP_H: begin
        for (int i = 0; i < LANES16; i++) begin
          pred_o[i]    = fp_cond(sub_i, h_eq[i], h_lt[i], h_un[i]);
          invalid_o[i] = fp_cond_invalid(sub_i, h_un[i], h_snan[i]);
        end
      end
      A_FCMP_S: begin
        for (int j = 0; j < LANES32; j++) begin
          pred_o[j]    = fp_cond(sub_i, s_eq[j], s_lt[j], s_un[j]);
          invalid_o[j] = fp_cond_invalid(sub_i, s_un[j], s_snan[j]);
        end
      end
      A_ICMP_H: begin
        for (int i = 0; i < LANES16; i++) begin
          pred_o[i] = int_cond(sub_i, a_i[16*i +: 16] == b_i[16*i +: 16],
                               $signed(a_i[16*i +: 16]) < $signed(b_i[16*i +: 16]));
        end
      end
      A_ICMP_S: begin
        for (int j = 0; j < LANES32; j++) begin
          pred_o[j] = int_cond(sub_i, a_i[32*j +: 32] == b_i[32*j +: 32],
                               $signed(a_i[32*j +: 32]) < $signed(b_i[32*j +: 32]));
        end
      end
      A_FMIN, A_FMAX: begin
        invalid_o = sub_i[0] ? {16'b0, s_snan} : h_snan;
      end
      default: ;
    endcase
  end

  // VECTOR RESULTS
  always_comb begin
    vec_o = a_i;
    for (int i = 0; i < LANES16; i++) begin
      logic [15:0] a;
      logic [15:0] b;
      a = a_i[16*i +: 16];
      b = b_i[16*i +: 16];
      if (!sub_i[0]) begin
        case (op_i)
          A_FMIN:  vec_o[16*i +: 16] = h_min[i];
          A_FMAX:  vec_o[16*i +: 16] = h_max[i];
          A_IMIN:  vec_o[16*i +: 16] = ($signed(a) < $signed(b)) ? a : b;
          A_IMAX:  vec_o[16*i +: 16] = ($signed(a) < $signed(b)) ? b : a;
          A_FABS:  vec_o[16*i + 15]  = 1'b0;
          A_FNEG:  vec_o[16*i + 15]  = !a[15];
          default: ;
        endcase
      end
    end
    for (int j = 0; j < LANES32; j++) begin
      logic [31:0] a;
      logic [31:0] b;
      a = a_i[32*j +: 32];
      b = b_i[32*j +: 32];
      if (sub_i[0]) begin
        case (op_i)
          A_FMIN:  vec_o[32*j +: 32] = s_min[j];
          A_FMAX:  vec_o[32*j +: 32] = s_max[j];
          A_IMIN:  vec_o[32*j +: 32] = ($signed(a) < $signed(b)) ? a : b;
          A_IMAX:  vec_o[32*j +: 32] = ($signed(a) < $signed(b)) ? b : a;
          A_FABS:  vec_o[32*j + 31]  = 1'b0;
          A_FNEG:  vec_o[32*j + 31]  = !a[31];
          default: ;
        endcase
      end
    end
  end

  // LANE EXTRACT
  assign scalar_o = sub_i[0] ? a_i[32*imm_i[3:0] +: 32] : {16'b0, a_i[16*imm_i +: 16]};

endmodule
