// Reference results of the S0 and S1 syllables, written from the interface specification.
package scalar_model_pkg;
  import pds_pkg::*;

  // OP CLASSES
  function automatic bit is_alu_r(opcode_t op);
    return op >= S_ADD && op <= S_MAX;
  endfunction

  function automatic bit is_alu_i(opcode_t op);
    return op == S_ADDI || (op >= S_ANDI && op <= S_LUI);
  endfunction

  function automatic bit is_mul(opcode_t op);
    return op >= S_MUL && op <= S_MULHSU;
  endfunction

  function automatic bit is_branch(opcode_t op);
    return op >= S_BEQ && op <= S_BGEU;
  endfunction

  // Destination register of an op that writes one, as the syllable forms place it.
  function automatic bit writes_rd(opcode_t op);
    return is_alu_r(op) || is_alu_i(op) || is_mul(op) || op == S_JAL || op == S_RDCFG
           || op == S_DMAGO || op == S_DMAWAIT || op == S_CSRPOP;
  endfunction

  function automatic int unsigned latency(opcode_t op);
    if (is_mul(op)) return 3;
    if (op == S_DMAGO) return 4;
    return 1;
  endfunction

  // ALU AND MULTIPLIER
  function automatic word_t alu(opcode_t op, word_t a, word_t b, logic sel_bit);
    logic signed [31:0] sa;
    logic signed [31:0] sb;
    sa = a;
    sb = b;
    case (op)
      S_ADD, S_ADDI:   return a + b;
      S_SUB:           return a - b;
      S_AND, S_ANDI:   return a & b;
      S_OR, S_ORI:     return a | b;
      S_XOR, S_XORI:   return a ^ b;
      S_SLL, S_SLLI:   return a << b[4:0];
      S_SRL, S_SRLI:   return a >> b[4:0];
      S_SRA, S_SRAI:   return word_t'(sa >>> b[4:0]);
      S_SLT, S_SLTI:   return word_t'(sa < sb);
      S_SLTU, S_SLTIU: return word_t'(a < b);
      S_SEQ:           return word_t'(a == b);
      S_SNE:           return word_t'(a != b);
      S_SEL:           return sel_bit ? a : b;
      S_MIN:           return (sa < sb) ? a : b;
      S_MAX:           return (sa < sb) ? b : a;
      S_LUI:           return b;
      default:         return 'x;
    endcase
  endfunction

  function automatic word_t mul(opcode_t op, word_t a, word_t b);
    logic [63:0] wide_a;
    logic [63:0] wide_b;
    logic [63:0] product;
    wide_a = (op == S_MULH || op == S_MULHSU) ? {{32{a[31]}}, a} : {32'd0, a};
    wide_b = (op == S_MULH) ? {{32{b[31]}}, b} : {32'd0, b};
    product = wide_a * wide_b;
    return (op == S_MUL) ? product[31:0] : product[63:32];
  endfunction

  function automatic bit branch_taken(opcode_t op, word_t a, word_t b);
    logic signed [31:0] sa;
    logic signed [31:0] sb;
    sa = a;
    sb = b;
    case (op)
      S_BEQ:   return a == b;
      S_BNE:   return a != b;
      S_BLT:   return sa < sb;
      S_BGE:   return sa >= sb;
      S_BLTU:  return a < b;
      default: return a >= b;
    endcase
  endfunction

  // CONFIGURATION GROUPS
  // Number of fields a group has, or zero where the group has none the slots may address.
  function automatic int unsigned write_fields(int unsigned group);
    case (group)
      0:          return 2;
      1, 2, 3, 4: return 11;
      5:          return 7;
      7:          return 6;
      8:          return 2;
      default:    return 0;
    endcase
  endfunction

  function automatic int unsigned read_fields(int unsigned group);
    case (group)
      0:          return 2;
      1, 2, 3, 4: return 12;
      5:          return 7;
      6:          return 1;
      7:          return 10;
      8:          return 2;
      default:    return 0;
    endcase
  endfunction

  // Value a testbench target returns for a field of its own group.
  function automatic word_t target_value(logic [4:0] group, logic [4:0] field, word_t salt);
    return salt ^ {group, 3'd0, field, 19'h5A5A5} ^ (word_t'(field) * 32'h9E37_79B1);
  endfunction

endpackage
