// Checker for pds_scalar, bound into every instance.
module pds_scalar_chk
  import pds_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
  input logic  [3:0]      wr_en,
  input logic  [3:0]      trace_we,
  input logic             s0_direct_write,
  input logic             s0_mul_valid,
  input logic             dma_write,
  input logic             s0_valid,
  input logic             br_valid,
  input logic             loop_valid,
  input logic             done,
  input logic             dma_go,
  input logic             dma_result_valid,
  input ridx_t [3:0]      read_addr,
  input word_t [3:0]      read_data,
  input logic             fp_flags_write,
  input fflags_t          fpstat_q,
  input fflags_t          fpstat_next,
  input logic  [ALU_FLAG_SOURCES:0] report_en,
  input tag_t  [ALU_FLAG_SOURCES:0] report_left,
  input rmode_e           rmode_o,
  input logic             ctx_sreg_wr,
  input logic             ctx_fp_wr
);

  // S0 WRITE PORT
  a_s0_one_source: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $onehot0({s0_direct_write, s0_mul_valid, dma_write})
  ) else $error("two results on the S0 write port in one cycle");

  // TRACE
  a_trace_every_write: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    trace_we == wr_en
  ) else $error("trace.sreg_we %b, writes %b", trace_we, wr_en);

  // S0 RESULTS NEED AN ISSUED OP
  a_branch_needs_op: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (br_valid || loop_valid || done || dma_go) |-> s0_valid
  ) else $error("branch, loop, done or dma.go without an S0 op");

  // DMA.GO RESULT
  a_dma_result_timing: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    dma_go |-> ##2 dma_result_valid
  ) else $error("no dma.go result two cycles after go");

  // R0 READS ZERO
  for (genvar port = 0; port < 4; port++) begin : g_r0
    a_r0_zero: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      read_addr[port] == '0 |-> read_data[port] == '0
    ) else $error("r0 read as %h on vector read port %0d", read_data[port], port);
  end

  // FP STATUS
  a_flags_sticky: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !fp_flags_write |-> (fpstat_next & fpstat_q) == fpstat_q
  ) else $error("FP flag cleared without a cfg write");

  // A report is never late in bundles, and never earlier than the longest latency allows.
  for (genvar source = 0; source <= ALU_FLAG_SOURCES; source++) begin : g_report
    a_report_in_window: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      report_en[source] |-> report_left[source] < tag_t'(MAX_LAT)
    ) else $error("flag source %0d reports %0d bundles before its write point", source, report_left[source]);
  end

  a_rmode_legal: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rmode_o inside {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM}
  ) else $error("rmode_o %0d is not a rounding mode", rmode_o);

  // CONTEXT RESTORE
  // A restore takes the place of every other write, so none may come with it.
  a_ctx_sreg_quiet: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_sreg_wr |-> wr_en == '0
  ) else $error("scalar register write during a context restore");

  a_ctx_fp_quiet: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_fp_wr |-> !fp_flags_write && fpstat_next == fpstat_q
  ) else $error("FP status change during a context restore");

endmodule

bind pds_scalar pds_scalar_chk u_pds_scalar_chk (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .wr_en            (wr_en),
  .trace_we         (trace.sreg_we),
  .s0_direct_write  (s0_direct_write),
  .s0_mul_valid     (s0_mul_valid),
  .dma_write        (dma_valid_q[2]),
  .s0_valid         (s0.valid),
  .br_valid         (sissue.br_valid),
  .loop_valid       (sissue.loop_valid),
  .done             (sissue.done),
  .dma_go           (dma.go),
  .dma_result_valid (dma.result_valid),
  .read_addr        ({rd_alu.addr, rd_fma.addr, rd_ls_rt.addr, rd_ls_rs.addr}),
  .read_data        ({rd_alu.data, rd_fma.data, rd_ls_rt.data, rd_ls_rs.data}),
  .fp_flags_write   (fp_flags_write),
  .fpstat_q         (fpstat_q),
  .fpstat_next      (fpstat_next),
  .report_en        (report_en),
  .report_left      (report_left),
  .rmode_o          (rmode_o),
  .ctx_sreg_wr      (ctx_sreg_wr),
  .ctx_fp_wr        (ctx_fp_wr)
);
