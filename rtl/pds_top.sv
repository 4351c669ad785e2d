// Pipestone-DSP top level with flat ports.
module pds_top
  import pds_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // AXI4-LITE HOST PORT
  input  logic                    s_axil_awvalid,
  output logic                    s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]  s_axil_awaddr,
  input  logic [2:0]              s_axil_awprot,
  input  logic                    s_axil_wvalid,
  output logic                    s_axil_wready,
  input  logic [AXIL_DATA_W-1:0]  s_axil_wdata,
  input  logic [3:0]              s_axil_wstrb,
  output logic                    s_axil_bvalid,
  input  logic                    s_axil_bready,
  output logic [1:0]              s_axil_bresp,
  input  logic                    s_axil_arvalid,
  output logic                    s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]  s_axil_araddr,
  input  logic [2:0]              s_axil_arprot,
  output logic                    s_axil_rvalid,
  input  logic                    s_axil_rready,
  output logic [AXIL_DATA_W-1:0]  s_axil_rdata,
  output logic [1:0]              s_axil_rresp,

  // AXI4 DATA PORT
  output logic                    m_axi_awvalid,
  input  logic                    m_axi_awready,
  output logic [AXI_ID_W-1:0]     m_axi_awid,
  output logic [AXI_ADDR_W-1:0]   m_axi_awaddr,
  output logic [7:0]              m_axi_awlen,
  output logic [2:0]              m_axi_awsize,
  output logic [1:0]              m_axi_awburst,
  output logic [3:0]              m_axi_awcache,
  output logic [2:0]              m_axi_awprot,
  output logic                    m_axi_wvalid,
  input  logic                    m_axi_wready,
  output logic [AXI_DATA_W-1:0]   m_axi_wdata,
  output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
  output logic                    m_axi_wlast,
  input  logic                    m_axi_bvalid,
  output logic                    m_axi_bready,
  input  logic [AXI_ID_W-1:0]     m_axi_bid,
  input  logic [1:0]              m_axi_bresp,
  output logic                    m_axi_arvalid,
  input  logic                    m_axi_arready,
  output logic [AXI_ID_W-1:0]     m_axi_arid,
  output logic [AXI_ADDR_W-1:0]   m_axi_araddr,
  output logic [7:0]              m_axi_arlen,
  output logic [2:0]              m_axi_arsize,
  output logic [1:0]              m_axi_arburst,
  output logic [3:0]              m_axi_arcache,
  output logic [2:0]              m_axi_arprot,
  input  logic                    m_axi_rvalid,
  output logic                    m_axi_rready,
  input  logic [AXI_ID_W-1:0]     m_axi_rid,
  input  logic [AXI_DATA_W-1:0]   m_axi_rdata,
  input  logic [1:0]              m_axi_rresp,
  input  logic                    m_axi_rlast,

  // INTERRUPT
  output logic                    irq_o
);

  // ---------------------------------------------------------------------------
  // INTERFACES
  // ---------------------------------------------------------------------------
  pds_bundle_if      bundle_if ();
  pds_sissue_if      sissue_if ();
  pds_vissue_if      vissue_ls ();
  pds_vissue_if      vissue_fma ();
  pds_vissue_if      vissue_alu ();
  pds_vrf_rd_if      vrf_rd ();
  pds_vrf_wr_if      vrf_wr_ls ();
  pds_vrf_wr_if      vrf_wr_fma ();
  pds_vrf_wr_if      vrf_wr_alu ();
  pds_preg_rd_if     preg_rd_s0g ();
  pds_preg_rd_if     preg_rd_s0sel ();
  pds_preg_rd_if     preg_rd_s1g ();
  pds_preg_rd_if     preg_rd_s1sel ();
  pds_preg_rd_if     preg_rd_ls ();
  pds_preg_rd_if     preg_rd_fma ();
  pds_preg_rd_if     preg_rd_alu ();
  pds_preg_rd_if     preg_rd_alu_a ();
  pds_preg_rd_if     preg_rd_alu_b ();
  pds_preg_wr_if     preg_wr_alu ();
  pds_sreg_rd_if     sreg_rd_ls_rs ();
  pds_sreg_rd_if     sreg_rd_ls_rt ();
  pds_sreg_rd_if     sreg_rd_fma ();
  pds_sreg_rd_if     sreg_rd_alu ();
  pds_sreg_wr_if     sreg_wr_ls ();
  pds_sreg_wr_if     sreg_wr_alu ();
  pds_fflags_if      fflags_fma ();
  pds_fflags_if #(.SOURCES(ALU_FLAG_SOURCES)) fflags_alu ();
  pds_cfg_if         cfg_agu ();
  pds_cfg_if         cfg_dma ();
  pds_cfg_if         cfg_csr ();
  pds_cfg_if         cfg_jacc ();
  pds_cfg_load_if #(
    .GROUPS (1),
    .FIELDS (2)
  ) load_fp ();
  pds_cfg_load_if #(
    .GROUPS (NUM_STREAMS),
    .FIELDS (11)
  ) load_stream ();
  pds_cfg_load_if #(
    .GROUPS (1),
    .FIELDS (6)
  ) load_csr ();
  pds_cfg_load_if #(
    .GROUPS (1),
    .FIELDS (2)
  ) load_jacc ();
  pds_agu_if         agu_if ();
  pds_lsu_status_if  lsu_status ();
  pds_dmactl_if      dmactl_if ();
  pds_vmport_if #(
    .DATA_W (AXI_DATA_W)
  ) vm_dma ();
  pds_vmport_if #(
    .DATA_W (AXIL_DATA_W)
  ) vm_host ();
  pds_csr_line_if    csr_line ();
  pds_vmport_if #(
    .DATA_W (CTX_ROW_W)
  ) vm_ctx ();
  pds_jrow_if        jrow_if ();
  pds_jacc_op_if     jacc_op ();
  pds_jacc_status_if jacc_status ();
  pds_regbus_if      dma_regs ();
  pds_progwr_if      progwr_if ();
  pds_runctl_if      runctl_if ();
  pds_dbg_if         dbg_if ();
  pds_irq_if         dma_irq ();
  pds_trace_if       trace ();

  rmode_e            rmode;

  // CSR WALK QUEUES
  logic [2:0]                       csr_ready;
  logic [2:0]                       csr_pop;
  logic                             csr_pop_late;
  logic                             csr_pop_scalar;
  logic [LANES16-1:0][15:0]         csr_index;
  logic [5:0]                       csr_index_count;
  logic [LANES16-1:0][15:0]         csr_value;
  pmask_t                           csr_value_end;
  logic [LANES16-1:0][15:0]         csr_row;
  pmask_t                           csr_row_end;
  word_t                            csr_pop_result;
  logic                             walk_running;
  logic                             walk_jacc_rows;
  logic                             walk_error;

  // CONTEXT BUS
  ctx_req_t          ctx_req;
  ctx_row_t          ctx_rdata;
  ctx_row_t          ctx_rdata_vrf;
  ctx_row_t          ctx_rdata_scalar;
  ctx_row_t          ctx_rdata_decode;
  ctx_row_t          ctx_rdata_vfma;
  ctx_row_t          ctx_rdata_valu;
  ctx_row_t          ctx_rdata_jacc;
  ctx_row_t          ctx_rdata_agu;
  ctx_row_t          ctx_rdata_csr;
  ctx_row_t          ctx_rdata_dma;
  logic              switch_hold;
  logic              csr_quiet;
  logic              jacc_idle;
  logic              jacc_flush;
  logic              jacc_rewind;
  logic              ctx_save;
  logic              ctx_restore;
  logic              ctx_clear;
  logic              ctx_slot;
  pc_t               ctx_save_pc;
  logic              ctx_busy;
  logic              ctx_done;
  pc_t               ctx_restore_pc;

  assign ctx_rdata = ctx_rdata_vrf | ctx_rdata_scalar | ctx_rdata_decode | ctx_rdata_vfma
                   | ctx_rdata_valu | ctx_rdata_jacc | ctx_rdata_agu | ctx_rdata_csr
                   | ctx_rdata_dma;

  // FRONT-END SIDEBAND
  logic              fetch_run;
  logic              fetch_slot;
  logic              loop_set;
  logic              commit_applied;
  logic [1:0]        loop_set_level;
  loop_state_t       loop_set_state;

  // ---------------------------------------------------------------------------
  // HOST CONTROL
  // ---------------------------------------------------------------------------
  pds_ctrl u_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awprot  (s_axil_awprot),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arprot  (s_axil_arprot),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .run            (runctl_if.ctrl),
    .progwr         (progwr_if.ctrl),
    .vm             (vm_host.client),
    .dma_regs       (dma_regs.master),
    .dbg            (dbg_if.ctrl),
    .dma_irq        (dma_irq.ctrl),
    .load_fp        (load_fp.ctrl),
    .load_stream    (load_stream.ctrl),
    .load_csr       (load_csr.ctrl),
    .load_jacc      (load_jacc.ctrl),
    .commit_i       (sissue_if.commit),
    .commit_applied_o (commit_applied),
    .stream_live_i  (agu_if.running),
    .walk_live_i    (walk_running),
    .walk_error_i   (walk_error),
    .issue_i        (trace.issue),
    .csr_quiet_i    (csr_quiet),
    .jacc_idle_i    (jacc_idle),
    .switch_hold_o  (switch_hold),
    .jacc_flush_o   (jacc_flush),
    .jacc_rewind_o  (jacc_rewind),
    .ctx_save_o     (ctx_save),
    .ctx_restore_o  (ctx_restore),
    .ctx_clear_o    (ctx_clear),
    .ctx_slot_o     (ctx_slot),
    .ctx_save_pc_o  (ctx_save_pc),
    .ctx_done_i     (ctx_done),
    .ctx_pc_i       (ctx_restore_pc),
    .irq_o          (irq_o)
  );

  // ---------------------------------------------------------------------------
  // FRONT END
  // ---------------------------------------------------------------------------
  pds_fetch u_fetch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .bundle           (bundle_if.fetch),
    .progwr           (progwr_if.fetch),
    .run_i            (fetch_run),
    .slot_i           (fetch_slot),
    .loop_set_i       (loop_set),
    .loop_set_level_i (loop_set_level),
    .loop_set_state_i (loop_set_state)
  );

  pds_decode u_decode (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .bundle         (bundle_if.decode),
    .sissue         (sissue_if.decode),
    .vissue_ls      (vissue_ls.decode),
    .vissue_fma     (vissue_fma.decode),
    .vissue_alu     (vissue_alu.decode),
    .vrf_rd         (vrf_rd.decode),
    .lsu_status     (lsu_status.decode),
    .run            (runctl_if.core),
    .trace          (trace.decode),
    .dma_busy_i     (dmactl_if.busy),
    .agu_busy_i     (agu_if.busy),
    .jacc_status      (jacc_status.decode),
    .rmode_i          (rmode),
    .commit_applied_i (commit_applied),
    .csr_ready_i      (csr_ready),
    .walk_running_i   (walk_running),
    .jacc_rows_i      (walk_jacc_rows),
    .csr_pop_o        (csr_pop),
    .csr_pop_late_o   (csr_pop_late),
    .fetch_run_o      (fetch_run),
    .fetch_slot_o     (fetch_slot),
    .loop_set_o       (loop_set),
    .loop_set_level_o (loop_set_level),
    .loop_set_state_o (loop_set_state),
    .ctx_req_i        (ctx_req),
    .ctx_rdata_o      (ctx_rdata_decode)
  );

  pds_scalar u_scalar (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sissue         (sissue_if.scalar),
    .guard_s0       (preg_rd_s0g.user),
    .sel_s0         (preg_rd_s0sel.user),
    .guard_s1       (preg_rd_s1g.user),
    .sel_s1         (preg_rd_s1sel.user),
    .rd_ls_rs       (sreg_rd_ls_rs.scalar),
    .rd_ls_rt       (sreg_rd_ls_rt.scalar),
    .rd_fma         (sreg_rd_fma.scalar),
    .rd_alu         (sreg_rd_alu.scalar),
    .wr_ls          (sreg_wr_ls.scalar),
    .wr_alu         (sreg_wr_alu.scalar),
    .fflags_fma     (fflags_fma.scalar),
    .fflags_alu     (fflags_alu.scalar),
    .cfg_agu        (cfg_agu.master),
    .cfg_dma        (cfg_dma.master),
    .cfg_csr        (cfg_csr.master),
    .cfg_jacc       (cfg_jacc.master),
    .load_fp        (load_fp.target),
    .dma            (dmactl_if.core),
    .dbg            (dbg_if.scalar),
    .trace          (trace.scalar),
    .active_slot_i  (runctl_if.active_slot),
    .rmode_o        (rmode),
    .csr_pop_late_i   (csr_pop_late),
    .csr_pop_o        (csr_pop_scalar),
    .csr_pop_result_i (csr_pop_result),
    .ctx_req_i        (ctx_req),
    .ctx_rdata_o      (ctx_rdata_scalar)
  );

  // ---------------------------------------------------------------------------
  // VECTOR DATAPATH
  // ---------------------------------------------------------------------------
  pds_vrf u_vrf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd             (vrf_rd.vrf),
    .wr_ls          (vrf_wr_ls.vrf),
    .wr_fma         (vrf_wr_fma.vrf),
    .wr_alu         (vrf_wr_alu.vrf),
    .pr_s0g         (preg_rd_s0g.vrf),
    .pr_s0sel       (preg_rd_s0sel.vrf),
    .pr_s1g         (preg_rd_s1g.vrf),
    .pr_s1sel       (preg_rd_s1sel.vrf),
    .pr_ls          (preg_rd_ls.vrf),
    .pr_fma         (preg_rd_fma.vrf),
    .pr_alu         (preg_rd_alu.vrf),
    .pr_alu_a       (preg_rd_alu_a.vrf),
    .pr_alu_b       (preg_rd_alu_b.vrf),
    .pw_alu         (preg_wr_alu.vrf),
    .dbg            (dbg_if.vrf),
    .ctx_req_i      (ctx_req),
    .ctx_rdata_o    (ctx_rdata_vrf)
  );

  pds_vfma u_vfma (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .issue          (vissue_fma.slot),
    .vrf_rd         (vrf_rd.slot),
    .mask           (preg_rd_fma.user),
    .coef           (sreg_rd_fma.user),
    .vrf_wr         (vrf_wr_fma.slot),
    .fflags         (fflags_fma.slot),
    .trace          (trace.vfma),
    .ctx_req_i      (ctx_req),
    .ctx_rdata_o    (ctx_rdata_vfma)
  );

  pds_valu u_valu (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .issue          (vissue_alu.slot),
    .vrf_rd         (vrf_rd.slot),
    .mask           (preg_rd_alu.user),
    .pred_a         (preg_rd_alu_a.user),
    .pred_b         (preg_rd_alu_b.user),
    .sreg           (sreg_rd_alu.user),
    .vrf_wr         (vrf_wr_alu.slot),
    .preg_wr        (preg_wr_alu.slot),
    .sreg_wr        (sreg_wr_alu.slot),
    .fflags         (fflags_alu.slot),
    .jacc           (jacc_op.alu),
    .csr_value_i    (vreg_t'(csr_value)),
    .csr_row_end_i  (csr_value_end),
    .ctx_req_i      (ctx_req),
    .ctx_rdata_o    (ctx_rdata_valu)
  );

  pds_jacc u_jacc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rows           (jrow_if.jacc),
    .op             (jacc_op.jacc),
    .status         (jacc_status.jacc),
    .cfg            (cfg_jacc.target),
    .load           (load_jacc.target),
    .ctx_req_i      (ctx_req),
    .ctx_rdata_o    (ctx_rdata_jacc),
    .flush_i        (jacc_flush),
    .rewind_i       (jacc_rewind),
    .idle_o         (jacc_idle)
  );

  // ---------------------------------------------------------------------------
  // MEMORY AND DATA MOVEMENT
  // ---------------------------------------------------------------------------
  pds_agu u_agu (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg            (cfg_agu.target),
    .load           (load_stream.target),
    .agu            (agu_if.agu),
    .ctx_req_i      (ctx_req),
    .ctx_rdata_o    (ctx_rdata_agu)
  );

  pds_vlsu u_vlsu (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .issue          (vissue_ls.slot),
    .vrf_rd         (vrf_rd.slot),
    .mask           (preg_rd_ls.user),
    .sreg_rs        (sreg_rd_ls_rs.user),
    .sreg_rt        (sreg_rd_ls_rt.user),
    .vrf_wr         (vrf_wr_ls.slot),
    .sreg_wr        (sreg_wr_ls.slot),
    .agu            (agu_if.lsu),
    .status         (lsu_status.lsu),
    .dma_port       (vm_dma.lsu),
    .host_port      (vm_host.lsu),
    .csr_line       (csr_line.lsu),
    .trace          (trace.lsu),
    .csr_index_i    (csr_index),
    .csr_count_i    (csr_index_count),
    .csr_row_i      (csr_row),
    .csr_row_end_i  (csr_row_end),
    .ctx_port       (vm_ctx.lsu)
  );

  // Decode reads the ready flags alone, because it pops at issue.
  logic [2:0][pds_csr_pkg::QCOUNT_W-1:0] csr_queue_count;
  logic [pds_csr_pkg::CNT_W-1:0]         csr_value_count;
  logic                                  unused_csr_counts;

  assign unused_csr_counts = ^{csr_queue_count, csr_value_count};

  // The context engine of a later release drives the restart of the walk.
  pds_csr u_csr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg              (cfg_csr.target),
    .load             (load_csr.target),
    .line             (csr_line.engine),
    .jrow             (jrow_if.csr),
    .resume_i         (1'b0),
    .idx_pop_i        (csr_pop[0]),
    .idx_ready_o      (csr_ready[0]),
    .idx_count_o      (csr_queue_count[0]),
    .idx_lanes_o      (csr_index),
    .idx_lane_count_o (csr_index_count),
    .val_pop_i        (csr_pop[1]),
    .val_ready_o      (csr_ready[1]),
    .val_count_o      (csr_queue_count[1]),
    .val_lanes_o      (csr_value),
    .val_mask_o       (csr_value_end),
    .val_lane_count_o (csr_value_count),
    .row_pop_i        (csr_pop[2] || csr_pop_scalar),
    .row_ready_o      (csr_ready[2]),
    .row_count_o      (csr_queue_count[2]),
    .row_lanes_o      (csr_row),
    .row_mask_o       (csr_row_end),
    .row_result_o     (csr_pop_result),
    .running_o        (walk_running),
    .jacc_rows_o      (walk_jacc_rows),
    .irq_error_o      (walk_error),
    .ctx_req_i        (ctx_req),
    .ctx_rdata_o      (ctx_rdata_csr),
    .hold_i           (switch_hold),
    .stopped_i        (runctl_if.preempted),
    .quiet_o          (csr_quiet)
  );

  pds_dma u_dma (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .regs           (dma_regs.target),
    .ctl            (dmactl_if.dma),
    .cfg            (cfg_dma.target),
    .vm             (vm_dma.client),
    .irq            (dma_irq.src),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bid      (m_axi_bid),
    .m_axi_bresp    (m_axi_bresp),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rdata    (m_axi_rdata),
    .m_axi_rresp    (m_axi_rresp),
    .m_axi_rlast    (m_axi_rlast),
    .ctx_req_i      (ctx_req),
    .ctx_rdata_o    (ctx_rdata_dma)
  );

  // CONTEXT ENGINE
  pds_ctx u_ctx (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .save_i       (ctx_save),
    .restore_i    (ctx_restore),
    .clear_i      (ctx_clear),
    .slot_i       (ctx_slot),
    .save_pc_i    (ctx_save_pc),
    .busy_o       (ctx_busy),
    .done_o       (ctx_done),
    .restore_pc_o (ctx_restore_pc),
    .ctx_req_o    (ctx_req),
    .ctx_rdata_i  (ctx_rdata),
    .vm           (vm_ctx.client)
  );

  logic unused_ctx_busy;

  assign unused_ctx_busy = ctx_busy;

endmodule
