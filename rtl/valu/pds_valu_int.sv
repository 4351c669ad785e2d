// Integer, logic, move and predicate operations of the ALU slot (class A).
module pds_valu_int
  import pds_pkg::*;
(
  input  opcode_t op_i,
  input  logic    wide_i,       // 32-bit elements
  input  ridx_t   imm_i,        // vb field
  input  vreg_t   a_i,
  input  vreg_t   b_i,
  input  word_t   scalar_i,
  input  pmask_t  pa_i,
  input  pmask_t  pb_i,
  output vreg_t   vec_o,
  output pmask_t  pred_o,
  output word_t   scalar_o
);

  logic [4:0] amount;
  vreg_t      narrow;
  vreg_t      wide;

  assign amount = (op_i inside {A_SLL, A_SRL, A_SRA}) ? scalar_i[4:0] : imm_i;

  // 16-BIT LANES
  always_comb begin
    narrow = '0;
    for (int i = 0; i < LANES16; i++) begin
      logic [15:0] a;
      logic [15:0] b;
      a = a_i[16*i +: 16];
      b = b_i[16*i +: 16];
      case (op_i)
        A_ADD:                narrow[16*i +: 16] = a + b;
        A_SUB:                narrow[16*i +: 16] = a - b;
        A_SLL, A_SLLI:        narrow[16*i +: 16] = a << amount[3:0];
        A_SRL, A_SRLI:        narrow[16*i +: 16] = a >> amount[3:0];
        A_SRA, A_SRAI:        narrow[16*i +: 16] = $signed(a) >>> amount[3:0];
        A_BCAST:              narrow[16*i +: 16] = scalar_i[15:0];
        default:              narrow[16*i +: 16] = a;
      endcase
    end
  end

  // 32-BIT ELEMENTS
  always_comb begin
    wide = '0;
    for (int j = 0; j < LANES32; j++) begin
      logic [31:0] a;
      logic [31:0] b;
      a = a_i[32*j +: 32];
      b = b_i[32*j +: 32];
      case (op_i)
        A_ADD:                wide[32*j +: 32] = a + b;
        A_SUB:                wide[32*j +: 32] = a - b;
        A_SLL, A_SLLI:        wide[32*j +: 32] = a << amount;
        A_SRL, A_SRLI:        wide[32*j +: 32] = a >> amount;
        A_SRA, A_SRAI:        wide[32*j +: 32] = $signed(a) >>> amount;
        A_BCAST:              wide[32*j +: 32] = scalar_i;
        default:              wide[32*j +: 32] = a;
      endcase
    end
  end

  // RESULT
  always_comb begin
    case (op_i)
      A_AND:   vec_o = a_i & b_i;
      A_OR:    vec_o = a_i | b_i;
      A_XOR:   vec_o = a_i ^ b_i;
      A_ANDN:  vec_o = a_i & ~b_i;
      default: vec_o = wide_i ? wide : narrow;
    endcase
  end

  always_comb begin
    case (op_i)
      A_PAND:   pred_o = pa_i & pb_i;
      A_POR:    pred_o = pa_i | pb_i;
      A_PXOR:   pred_o = pa_i ^ pb_i;
      A_PANDN:  pred_o = pa_i & ~pb_i;
      default:  pred_o = scalar_i;
    endcase
  end

  assign scalar_o = pa_i;

endmodule
