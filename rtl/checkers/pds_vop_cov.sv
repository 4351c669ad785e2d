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

  function automatic logic [63:0] span(input opcode_t first, input opcode_t last);
    logic [63:0] bits;
    bits = '0;
    for (int code = 0; code < 64; code++) begin
      if (code >= int'(first) && code <= int'(last)) begin
        bits[code] = 1'b1;
      end
    end
    return bits;
  endfunction

  // OPCODE LISTS
  localparam logic [63:0] LS_OPS  = span(LS_VLD, LS_VSYNC) | span(LS_LB, LS_LW) | span(LS_SB, LS_SW);
  localparam logic [63:0] FMA_OPS = span(F_FMA_H, F_SUB_H) | span(F_FMA_S, F_WIDEN)
                                  | span(F_IMUL, F_ACCCLR);
  localparam logic [63:0] ALU_OPS = span(A_AND, A_PTOS) | span(A_FCMP_H, A_CVT)
                                  | span(A_PERM, A_SEGCLR);
  localparam logic [63:0] OPS     = SLOT == SLOT_LS ? LS_OPS : SLOT == SLOT_FMA ? FMA_OPS : ALU_OPS;

  // PREDICATE STATES
  // Partial means neither all zeros nor all ones over the 32 lane bits.
  logic all_off;
  logic partial;

  assign all_off = mask == '0;
  assign partial = mask != '0 && mask != '1;

  for (genvar code = 0; code < 64; code++) begin : g_op
    if (OPS[code]) begin : g_legal
      c_all_off: cover property (
        @(posedge clk_i) disable iff (!rst_ni)
        valid && op == opcode_t'(code) && all_off
      );

      c_partial: cover property (
        @(posedge clk_i) disable iff (!rst_ni)
        valid && op == opcode_t'(code) && partial
      );
    end
  end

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
