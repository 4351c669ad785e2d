// Single-cycle integer ALU of one scalar slot.
module pds_scalar_alu
  import pds_pkg::*;
(
  input  opcode_t op_i,
  input  word_t   a_i,
  input  word_t   b_i,        // rs2, or the immediate of an I-form op
  input  logic    pick_a_i,   // bit 0 of p(aux) for sel
  output word_t   result_o
);

  // I-form ops 0x11 to 0x1A share the R-form code 0x10 below them
  opcode_t base_op;

  assign base_op = (op_i >= S_ADDI && op_i <= S_SLTIU) ? (op_i - 6'h10) : op_i;

  // SHARED ADDER
  logic        subtract;
  logic [32:0] sum;
  logic        less_signed;
  logic        less_unsigned;

  assign subtract = (base_op == S_SUB)
                 || (base_op == S_SLT)
                 || (base_op == S_SLTU)
                 || (base_op == S_MIN)
                 || (base_op == S_MAX);

  assign sum           = {1'b0, a_i} + {1'b0, subtract ? ~b_i : b_i} + 33'(subtract);
  assign less_unsigned = !sum[XLEN];
  assign less_signed   = (a_i[XLEN-1] != b_i[XLEN-1]) ? a_i[XLEN-1] : sum[XLEN-1];

  // SHIFTER
  logic [4:0] shamt;

  assign shamt = b_i[4:0];

  // RESULT
  always_comb begin
    unique case (base_op)
      S_ADD,
      S_SUB:   result_o = sum[XLEN-1:0];
      S_AND:   result_o = a_i & b_i;
      S_OR:    result_o = a_i | b_i;
      S_XOR:   result_o = a_i ^ b_i;
      S_SLL:   result_o = a_i << shamt;
      S_SRL:   result_o = a_i >> shamt;
      S_SRA:   result_o = word_t'($signed(a_i) >>> shamt);
      S_SLT:   result_o = word_t'(less_signed);
      S_SLTU:  result_o = word_t'(less_unsigned);
      S_SEQ:   result_o = word_t'(a_i == b_i);
      S_SNE:   result_o = word_t'(a_i != b_i);
      S_SEL:   result_o = pick_a_i ? a_i : b_i;
      S_MIN:   result_o = less_signed ? a_i : b_i;
      S_MAX:   result_o = less_signed ? b_i : a_i;
      S_LUI:   result_o = b_i;
      default: result_o = '0;
    endcase
  end

endmodule
