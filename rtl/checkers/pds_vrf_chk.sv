// Checker for pds_vrf, bound into every instance.
module pds_vrf_chk
  import pds_pkg::*;
(
  input logic   clk_i,
  input logic   rst_ni,
  input logic   ls_en,
  input ridx_t  ls_addr,
  input pmask_t ls_lanes,
  input logic   fma_en,
  input ridx_t  fma_addr,
  input pmask_t fma_lanes,
  input logic   alu_en,
  input ridx_t  alu_addr,
  input pmask_t alu_lanes,
  input logic   preg_en,
  input logic   ctx_wr
);

  // WRITE COLLISIONS
  // A legal program never lands two writes on one register in a cycle; the
  // register file resolves it by port priority, but the program is wrong.
  a_alu_fma_same_reg: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !(alu_en && fma_en && alu_addr == fma_addr && |(alu_lanes & fma_lanes))
  ) else $error("ALU and FMA write v%0d in one cycle", alu_addr);

  a_alu_ls_same_reg: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !(alu_en && ls_en && alu_addr == ls_addr && |(alu_lanes & ls_lanes))
  ) else $error("ALU and LS write v%0d in one cycle", alu_addr);

  a_fma_ls_same_reg: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !(fma_en && ls_en && fma_addr == ls_addr && |(fma_lanes & ls_lanes))
  ) else $error("FMA and LS write v%0d in one cycle", fma_addr);

  // CONTEXT RESTORE
  // Rows are restored only while the core is drained, so no port writes then.
  a_ctx_wr_quiet: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_wr |-> !(ls_en || fma_en || alu_en || preg_en)
  ) else $error("register write during a context restore");

endmodule

bind pds_vrf pds_vrf_chk u_pds_vrf_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .ls_en     (wr_ls.en),
  .ls_addr   (wr_ls.addr),
  .ls_lanes  (wr_ls.lane_en),
  .fma_en    (wr_fma.en),
  .fma_addr  (wr_fma.addr),
  .fma_lanes (wr_fma.lane_en),
  .alu_en    (wr_alu.en),
  .alu_addr  (wr_alu.addr),
  .alu_lanes (wr_alu.lane_en),
  .preg_en   (pw_alu.en),
  .ctx_wr    (ctx_req_i.wr)
);
