// Cover points of every release-1 scalar opcode with a true and a false guard.
module pds_sop_cov
  import pds_pkg::*;
#(
  parameter bit S1 = 1'b0
) (
  input logic    clk_i,
  input logic    rst_ni,
  input logic    valid,
  input opcode_t op,
  input logic    go
);

  // Coverage in Verilator merges the cover points of a generate loop into one, so
  // every opcode has a line of its own here.
`define PDS_COVER_SOP(code, s0_only) \
  if (!(S1 && s0_only)) begin : g_``code \
    c_guard_true: cover property (@(posedge clk_i) disable iff (!rst_ni) valid && op == code && go); \
    c_guard_false: cover property (@(posedge clk_i) disable iff (!rst_ni) valid && op == code && !go); \
  end

  // ALU, IMMEDIATE AND MULTIPLY OPS
  `PDS_COVER_SOP(S_ADD, 1'b0)
  `PDS_COVER_SOP(S_SUB, 1'b0)
  `PDS_COVER_SOP(S_AND, 1'b0)
  `PDS_COVER_SOP(S_OR, 1'b0)
  `PDS_COVER_SOP(S_XOR, 1'b0)
  `PDS_COVER_SOP(S_SLL, 1'b0)
  `PDS_COVER_SOP(S_SRL, 1'b0)
  `PDS_COVER_SOP(S_SRA, 1'b0)
  `PDS_COVER_SOP(S_SLT, 1'b0)
  `PDS_COVER_SOP(S_SLTU, 1'b0)
  `PDS_COVER_SOP(S_SEQ, 1'b0)
  `PDS_COVER_SOP(S_SNE, 1'b0)
  `PDS_COVER_SOP(S_SEL, 1'b0)
  `PDS_COVER_SOP(S_MIN, 1'b0)
  `PDS_COVER_SOP(S_MAX, 1'b0)
  `PDS_COVER_SOP(S_ADDI, 1'b0)
  `PDS_COVER_SOP(S_ANDI, 1'b0)
  `PDS_COVER_SOP(S_ORI, 1'b0)
  `PDS_COVER_SOP(S_XORI, 1'b0)
  `PDS_COVER_SOP(S_SLLI, 1'b0)
  `PDS_COVER_SOP(S_SRLI, 1'b0)
  `PDS_COVER_SOP(S_SRAI, 1'b0)
  `PDS_COVER_SOP(S_SLTI, 1'b0)
  `PDS_COVER_SOP(S_SLTIU, 1'b0)
  `PDS_COVER_SOP(S_LUI, 1'b0)
  `PDS_COVER_SOP(S_MUL, 1'b0)
  `PDS_COVER_SOP(S_MULH, 1'b0)
  `PDS_COVER_SOP(S_MULHU, 1'b0)
  `PDS_COVER_SOP(S_MULHSU, 1'b0)

  // S0 ONLY
  `PDS_COVER_SOP(S_BEQ, 1'b1)
  `PDS_COVER_SOP(S_BNE, 1'b1)
  `PDS_COVER_SOP(S_BLT, 1'b1)
  `PDS_COVER_SOP(S_BGE, 1'b1)
  `PDS_COVER_SOP(S_BLTU, 1'b1)
  `PDS_COVER_SOP(S_BGEU, 1'b1)
  `PDS_COVER_SOP(S_JAL, 1'b1)
  `PDS_COVER_SOP(S_JR, 1'b1)
  `PDS_COVER_SOP(S_LOOP, 1'b1)
  `PDS_COVER_SOP(S_LOOPI, 1'b1)
  `PDS_COVER_SOP(S_CFG, 1'b1)
  `PDS_COVER_SOP(S_CFGI, 1'b1)
  `PDS_COVER_SOP(S_RDCFG, 1'b1)
  `PDS_COVER_SOP(S_DMAGO, 1'b1)
  `PDS_COVER_SOP(S_DMAWAIT, 1'b1)
  `PDS_COVER_SOP(S_DONE, 1'b1)

`undef PDS_COVER_SOP

endmodule

bind pds_scalar pds_sop_cov #(.S1(1'b0)) u_pds_s0_cov (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid  (s0.valid),
  .op     (s0.op),
  .go     (s0_go)
);

bind pds_scalar pds_sop_cov #(.S1(1'b1)) u_pds_s1_cov (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid  (s1.valid),
  .op     (s1.op),
  .go     (s1_go)
);
