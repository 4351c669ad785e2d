// Lane shuffle network of the ALU slot (class B).
module pds_valu_shuf
  import pds_pkg::*;
(
  input  opcode_t op_i,
  input  ridx_t   imm_i,       // vb field
  input  vreg_t   a_i,
  input  vreg_t   b_i,
  input  vreg_t   c_i,         // old vd, second source of vslide
  output vreg_t   vec_o
);

  // Every lane picks from 64 candidates: va in 0..31, then vb (or old vd for vslide) in 32..63.
  logic [2*VLEN-1:0]       source;
  logic [LANES16-1:0][5:0] index;

  assign source = {(op_i == A_SLIDE) ? c_i : b_i, a_i};

  always_comb begin
    for (int i = 0; i < LANES16; i++) begin
      case (op_i)
        A_PERM:   index[i] = {1'b0, b_i[16*i +: 5]};
        A_BLANE:  index[i] = {1'b0, imm_i};
        A_ROT:    index[i] = {1'b0, 5'(i) + imm_i};
        A_SLIDE:  index[i] = 6'(i) + {1'b0, imm_i};
        A_ZIPLO:  index[i] = {i[0], 5'(i >> 1)};
        A_ZIPHI:  index[i] = {i[0], 5'(i >> 1) + 5'd16};
        A_UNZIPE: index[i] = {i[4], 5'(i << 1)};
        A_UNZIPO: index[i] = {i[4], 5'(i << 1) + 5'd1};
        default:  index[i] = 6'(i);
      endcase
    end
  end

  always_comb begin
    for (int i = 0; i < LANES16; i++) begin
      vec_o[16*i +: 16] = source[16*index[i] +: 16];
    end
  end

endmodule
