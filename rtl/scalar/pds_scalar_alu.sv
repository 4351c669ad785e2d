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

  assign base_op = (op_i >= S_ADDI && op_i <= S_SLTIU) ? {op_i[5], 1'b0, op_i[3:0]} : op_i;

  // ADDERS
  // The sum and the difference are both formed, so that the op decode selects
  // a result after the adders instead of reaching their inputs.
  word_t       sum;
  logic [32:0] difference;
  logic        less_signed;
  logic        less_unsigned;

  assign sum           = a_i + b_i;
  assign difference    = {1'b0, a_i} + {1'b0, ~b_i} + 33'd1;
  assign less_unsigned = !difference[XLEN];
  assign less_signed   = (a_i[XLEN-1] != b_i[XLEN-1]) ? a_i[XLEN-1] : difference[XLEN-1];

  // SHIFTER
  logic [4:0] shamt;

  assign shamt = b_i[4:0];

  // RESULT
  always_comb begin
    unique case (base_op)
      S_ADD:   result_o = sum;
      S_SUB:   result_o = difference[XLEN-1:0];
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
