// Cover points of every release-1 vector opcode with an all-off and a partial predicate.
module pds_vop_cov
  import pds_pkg::*;
#(
  parameter slot_e SLOT = SLOT_LS
) (
  input logic    clk_i,
  input logic    rst_ni,
  input logic    valid,
  input opcode_t op,
  input pmask_t  mask
);

  // PREDICATE STATES
  // Partial means neither all zeros nor all ones over the 32 lane bits.
  logic all_off;
  logic partial;

  assign all_off = mask == '0;
  assign partial = mask != '0 && mask != '1;

  // Coverage in Verilator merges the cover points of a generate loop into one, so
  // every opcode has a line of its own here.
`define PDS_COVER_VOP(slot, code) \
  if (SLOT == slot) begin : g_``code \
    c_all_off: cover property (@(posedge clk_i) disable iff (!rst_ni) valid && op == code && all_off); \
    c_partial: cover property (@(posedge clk_i) disable iff (!rst_ni) valid && op == code && partial); \
  end

  // LS SLOT
  `PDS_COVER_VOP(SLOT_LS, LS_VLD)
  `PDS_COVER_VOP(SLOT_LS, LS_VST)
  `PDS_COVER_VOP(SLOT_LS, LS_VLDS)
  `PDS_COVER_VOP(SLOT_LS, LS_VSTS)
  `PDS_COVER_VOP(SLOT_LS, LS_VLDST)
  `PDS_COVER_VOP(SLOT_LS, LS_VSTST)
  `PDS_COVER_VOP(SLOT_LS, LS_VGATHER)
  `PDS_COVER_VOP(SLOT_LS, LS_VSCATTER)
  `PDS_COVER_VOP(SLOT_LS, LS_VLDC)
  `PDS_COVER_VOP(SLOT_LS, LS_VSYNC)
  `PDS_COVER_VOP(SLOT_LS, LS_LB)
  `PDS_COVER_VOP(SLOT_LS, LS_LBU)
  `PDS_COVER_VOP(SLOT_LS, LS_LH)
  `PDS_COVER_VOP(SLOT_LS, LS_LHU)
  `PDS_COVER_VOP(SLOT_LS, LS_LW)
  `PDS_COVER_VOP(SLOT_LS, LS_SB)
  `PDS_COVER_VOP(SLOT_LS, LS_SH)
  `PDS_COVER_VOP(SLOT_LS, LS_SW)

  // FMA SLOT
  `PDS_COVER_VOP(SLOT_FMA, F_FMA_H)
  `PDS_COVER_VOP(SLOT_FMA, F_FMS_H)
  `PDS_COVER_VOP(SLOT_FMA, F_FNMA_H)
  `PDS_COVER_VOP(SLOT_FMA, F_FNMS_H)
  `PDS_COVER_VOP(SLOT_FMA, F_MUL_H)
  `PDS_COVER_VOP(SLOT_FMA, F_ADD_H)
  `PDS_COVER_VOP(SLOT_FMA, F_SUB_H)
  `PDS_COVER_VOP(SLOT_FMA, F_FMA_S)
  `PDS_COVER_VOP(SLOT_FMA, F_FMS_S)
  `PDS_COVER_VOP(SLOT_FMA, F_FNMA_S)
  `PDS_COVER_VOP(SLOT_FMA, F_FNMS_S)
  `PDS_COVER_VOP(SLOT_FMA, F_MUL_S)
  `PDS_COVER_VOP(SLOT_FMA, F_ADD_S)
  `PDS_COVER_VOP(SLOT_FMA, F_SUB_S)
  `PDS_COVER_VOP(SLOT_FMA, F_WIDEN)
  `PDS_COVER_VOP(SLOT_FMA, F_IMUL)
  `PDS_COVER_VOP(SLOT_FMA, F_IMAC)
  `PDS_COVER_VOP(SLOT_FMA, F_IMSU)
  `PDS_COVER_VOP(SLOT_FMA, F_FIR)
  `PDS_COVER_VOP(SLOT_FMA, F_FIRSEED)
  `PDS_COVER_VOP(SLOT_FMA, F_ACCRD16)
  `PDS_COVER_VOP(SLOT_FMA, F_ACCRD32)
  `PDS_COVER_VOP(SLOT_FMA, F_ACCCLR)

  // ALU SLOT
  `PDS_COVER_VOP(SLOT_ALU, A_AND)
  `PDS_COVER_VOP(SLOT_ALU, A_OR)
  `PDS_COVER_VOP(SLOT_ALU, A_XOR)
  `PDS_COVER_VOP(SLOT_ALU, A_ANDN)
  `PDS_COVER_VOP(SLOT_ALU, A_ADD)
  `PDS_COVER_VOP(SLOT_ALU, A_SUB)
  `PDS_COVER_VOP(SLOT_ALU, A_SLL)
  `PDS_COVER_VOP(SLOT_ALU, A_SRL)
  `PDS_COVER_VOP(SLOT_ALU, A_SRA)
  `PDS_COVER_VOP(SLOT_ALU, A_SLLI)
  `PDS_COVER_VOP(SLOT_ALU, A_SRLI)
  `PDS_COVER_VOP(SLOT_ALU, A_SRAI)
  `PDS_COVER_VOP(SLOT_ALU, A_MOV)
  `PDS_COVER_VOP(SLOT_ALU, A_BCAST)
  `PDS_COVER_VOP(SLOT_ALU, A_EXTRACT)
  `PDS_COVER_VOP(SLOT_ALU, A_PAND)
  `PDS_COVER_VOP(SLOT_ALU, A_POR)
  `PDS_COVER_VOP(SLOT_ALU, A_PXOR)
  `PDS_COVER_VOP(SLOT_ALU, A_PANDN)
  `PDS_COVER_VOP(SLOT_ALU, A_PFROMS)
  `PDS_COVER_VOP(SLOT_ALU, A_PTOS)
  `PDS_COVER_VOP(SLOT_ALU, A_FCMP_H)
  `PDS_COVER_VOP(SLOT_ALU, A_FCMP_S)
  `PDS_COVER_VOP(SLOT_ALU, A_ICMP_H)
  `PDS_COVER_VOP(SLOT_ALU, A_ICMP_S)
  `PDS_COVER_VOP(SLOT_ALU, A_FMIN)
  `PDS_COVER_VOP(SLOT_ALU, A_FMAX)
  `PDS_COVER_VOP(SLOT_ALU, A_IMIN)
  `PDS_COVER_VOP(SLOT_ALU, A_IMAX)
  `PDS_COVER_VOP(SLOT_ALU, A_FABS)
  `PDS_COVER_VOP(SLOT_ALU, A_FNEG)
  `PDS_COVER_VOP(SLOT_ALU, A_CVT)
  `PDS_COVER_VOP(SLOT_ALU, A_PERM)
  `PDS_COVER_VOP(SLOT_ALU, A_BLANE)
  `PDS_COVER_VOP(SLOT_ALU, A_ROT)
  `PDS_COVER_VOP(SLOT_ALU, A_SLIDE)
  `PDS_COVER_VOP(SLOT_ALU, A_ZIPLO)
  `PDS_COVER_VOP(SLOT_ALU, A_ZIPHI)
  `PDS_COVER_VOP(SLOT_ALU, A_UNZIPE)
  `PDS_COVER_VOP(SLOT_ALU, A_UNZIPO)
  `PDS_COVER_VOP(SLOT_ALU, A_SEGSUM)
  `PDS_COVER_VOP(SLOT_ALU, A_SEGMIN)
  `PDS_COVER_VOP(SLOT_ALU, A_SEGMAX)
  `PDS_COVER_VOP(SLOT_ALU, A_SEGCLR)

`undef PDS_COVER_VOP

endmodule

bind pds_vlsu pds_vop_cov #(.SLOT(pds_pkg::SLOT_LS)) u_pds_ls_cov (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid  (op.valid),
  .op     (op.op),
  .mask   (mask.data)
);

bind pds_vfma pds_vop_cov #(.SLOT(pds_pkg::SLOT_FMA)) u_pds_fma_cov (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid  (op.valid),
  .op     (op.op),
  .mask   (mask.data)
);

bind pds_valu pds_vop_cov #(.SLOT(pds_pkg::SLOT_ALU)) u_pds_alu_cov (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid  (op.valid),
  .op     (op.op),
  .mask   (mask.data)
);
