// Load-store slot with the vector memory, its scheduler and its bank arbiter.
module pds_vlsu
  import pds_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  pds_vissue_if.slot       issue,
  pds_vrf_rd_if.slot       vrf_rd,
  pds_preg_rd_if.user      mask,
  pds_sreg_rd_if.user      sreg_rs,
  pds_sreg_rd_if.user      sreg_rt,
  pds_vrf_wr_if.slot       vrf_wr,
  pds_sreg_wr_if.slot      sreg_wr,
  pds_agu_if.lsu           agu,
  pds_lsu_status_if.lsu    status,
  pds_vmport_if.lsu        dma_port,
  pds_vmport_if.lsu        host_port,
  pds_csr_line_if.lsu      csr_line,
  pds_trace_if.lsu         trace,

  // CSR QUEUE HEADS (popped at issue, held from the register-read cycle)
  input  logic [LANES16-1:0][VM_COL_W-1:0] csr_index_i,
  input  logic [5:0]                       csr_count_i,
  input  logic [LANES16-1:0][VM_COL_W-1:0] csr_row_i,
  input  pmask_t                           csr_row_end_i,
  pds_vmport_if.lsu                        ctx_port       // context engine rows, first on every column
);

  localparam int unsigned NCOLS     = VM_BANKS * VM_COLS;
  localparam int unsigned WINDOW_OPS = 4;
  localparam int unsigned QUEUE_OPS  = 8;
  localparam int unsigned RDATA_LAT  = 2;
  localparam int unsigned DMA_W     = 128;
  localparam int unsigned HOST_W    = 32;
  localparam int unsigned AGE_LIMIT = 16;
  localparam int unsigned WAIT_W    = 7;
  localparam int unsigned NCLIENTS  = 2;
  localparam int unsigned NHOLDS    = NCLIENTS + 1;

  // OPERANDS (c+1)
  vop_t  op;
  logic  sched_op;
  logic  sched_load;
  logic  sched_strided;
  logic  circular;
  logic  scalar_store;
  logic  csr_gather;
  logic  csr_scatter;
  pmask_t csr_below;
  pmask_t sched_mask;
  pmask_t sched_zero;
  vreg_t sched_index;
  vreg_t port_b_data;
  vreg_t port_c_data;

  assign op = issue.op;

  always_comb begin
    csr_gather    = op.op == LS_VGATHER_CSR;
    csr_scatter   = op.op == LS_VSCATTER_CSR;
    sched_op      = op.valid && ((op.op >= LS_VLDST && op.op <= LS_VLDC) || csr_gather || csr_scatter);
    sched_load    = op.op == LS_VLDST || op.op == LS_VGATHER || op.op == LS_VLDC || csr_gather;
    sched_strided = op.op == LS_VLDST || op.op == LS_VSTST;
    circular      = op.op == LS_VLDC;
    scalar_store  = op.op >= LS_SB && op.op <= LS_SW;

    port_b_data = (op.port_b < vport_t'(VRF_RD_PORTS)) ? vrf_rd.data[op.port_b] : '0;
    port_c_data = (op.port_c < vport_t'(VRF_RD_PORTS)) ? vrf_rd.data[op.port_c] : '0;

    // A CSR gather writes zero, without an access, in the enabled lanes past
    // the chunk's lane count. A CSR scatter stores the enabled row ends only.
    for (int i = 0; i < LANES16; i++) begin
      csr_below[i] = 6'(i) < csr_count_i;
    end
    sched_mask = mask.data;
    sched_zero = '0;
    if (csr_gather) begin
      sched_zero = mask.data & ~csr_below;
    end else if (csr_scatter) begin
      sched_mask = mask.data & csr_row_end_i;
    end

    if (circular) begin
      sched_index = vreg_t'(agu.lane_elem);
    end else if (csr_gather) begin
      sched_index = vreg_t'(csr_index_i);
    end else if (csr_scatter) begin
      sched_index = vreg_t'(csr_row_i);
    end else begin
      sched_index = port_b_data;
    end
  end

  assign sreg_rs.addr = op.va;
  assign sreg_rt.addr = scalar_store ? op.vd : op.vb;
  assign mask.addr    = op.pred;

  // The stream number sits in bits 12:11 of the syllable, the top of the va field.
  assign agu.req      = op.valid && (op.op == LS_VLDS || op.op == LS_VSTS || op.op == LS_VLDC);
  assign agu.stream   = op.va[REG_IDX_W-1 -: 2];
  assign agu.per_lane = circular;

  // BANKS
  // The arbiter's result goes to the bank request registers, and the columns
  // are accessed from them a cycle later.
  logic [NCOLS-1:0]                ram_ce;
  logic [NCOLS-1:0]                ram_we;
  logic [NCOLS-1:0][VM_ROW_W-1:0]  ram_addr;
  logic [NCOLS-1:0][VM_COL_W-1:0]  ram_wdata;
  logic [NCOLS-1:0][1:0]           ram_merge;
  logic [NCOLS-1:0]                col_ce;
  logic [NCOLS-1:0]                col_we;
  logic [NCOLS-1:0][VM_ROW_W-1:0]  col_row;
  logic [NCOLS-1:0][VM_COL_W-1:0]  col_wdata;
  logic [NCOLS-1:0]                col_write;
  logic [NCOLS-1:0][VM_COL_W-1:0]  ram_rdata;

  for (genvar b = 0; b < VM_BANKS; b++) begin : g_bank
    pds_vlsu_bank u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ce_i        (ram_ce[b*VM_COLS +: VM_COLS]),
      .we_i        (ram_we[b*VM_COLS +: VM_COLS]),
      .addr_i      (ram_addr[b*VM_COLS +: VM_COLS]),
      .wdata_i     (ram_wdata[b*VM_COLS +: VM_COLS]),
      .merge_i     (ram_merge[b*VM_COLS +: VM_COLS]),
      .req_ce_o    (col_ce[b*VM_COLS +: VM_COLS]),
      .req_we_o    (col_we[b*VM_COLS +: VM_COLS]),
      .req_addr_o  (col_row[b*VM_COLS +: VM_COLS]),
      .req_wdata_o (col_wdata[b*VM_COLS +: VM_COLS]),
      .rdata_o     (ram_rdata[b*VM_COLS +: VM_COLS])
    );
  end

  assign col_write = col_ce & col_we;

  // HELD ELEMENTS (DMA, host window, fixed-path sb)
  logic [NHOLDS-1:0]                hold;
  logic [NHOLDS-1:0][NCOLS-1:0]     hold_cols;
  logic [NHOLDS-1:0][VM_ROW_W-1:0]  hold_row;

  // FIXED PATH
  logic [NCOLS-1:0]                fixed_use;
  logic [NCOLS-1:0]                fixed_we;
  logic [NCOLS-1:0][VM_ROW_W-1:0]  fixed_row;
  logic [NCOLS-1:0][VM_COL_W-1:0]  fixed_wdata;
  logic                            fixed_issue_hold;
  logic                            fixed_store;
  tag_t                            fixed_trace_tag;
  vmaddr_t                         fixed_trace_addr;
  logic [VBYTES-1:0][7:0]          fixed_trace_data;
  logic [VBYTES-1:0]               fixed_trace_be;
  logic                            fixed_vrf_we;
  ridx_t                           fixed_vrf_addr;
  vreg_t                           fixed_vrf_data;
  pmask_t                          fixed_vrf_lane_en;
  tag_t                            fixed_vrf_tag;

  pds_vlsu_fixed u_fixed (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .op_i          (op),
    .rs_i          (sreg_rs.data),
    .rt_i          (sreg_rt.data),
    .store_vec_i   (port_c_data),
    .mask_i        (mask.data),
    .agu_addr_i    (agu.addr),
    .col_use_o     (fixed_use),
    .col_we_o      (fixed_we),
    .col_row_o     (fixed_row),
    .col_wdata_o   (fixed_wdata),
    .col_rdata_i   (ram_rdata),
    .issue_hold_o  (fixed_issue_hold),
    .hold_o        (hold[NCLIENTS]),
    .hold_cols_o   (hold_cols[NCLIENTS]),
    .hold_row_o    (hold_row[NCLIENTS]),
    .trace_store_o (fixed_store),
    .trace_tag_o   (fixed_trace_tag),
    .trace_addr_o  (fixed_trace_addr),
    .trace_data_o  (fixed_trace_data),
    .trace_be_o    (fixed_trace_be),
    .vrf_we_o      (fixed_vrf_we),
    .vrf_addr_o    (fixed_vrf_addr),
    .vrf_data_o    (fixed_vrf_data),
    .vrf_lane_en_o (fixed_vrf_lane_en),
    .vrf_tag_o     (fixed_vrf_tag),
    .sreg_we_o     (sreg_wr.en),
    .sreg_addr_o   (sreg_wr.addr),
    .sreg_data_o   (sreg_wr.data),
    .sreg_tag_o    (sreg_wr.tag)
  );

  // SCHEDULER
  logic [NCOLS-1:0]                sched_block;
  logic [NCOLS-1:0]                sched_use;
  logic [NCOLS-1:0]                sched_we;
  logic [NCOLS-1:0][VM_ROW_W-1:0]  sched_row;
  logic [NCOLS-1:0][VM_COL_W-1:0]  sched_wdata;
  tag_t [NCOLS-1:0]                sched_tag;
  logic                            sched_vrf_we;
  ridx_t                           sched_vrf_addr;
  vreg_t                           sched_vrf_data;
  pmask_t                          sched_vrf_lane_en;
  tag_t                            sched_vrf_tag;
  logic                            sched_age_hold;

  pds_vlsu_sched #(
    .WINDOW_OPS (WINDOW_OPS),
    .QUEUE_OPS  (QUEUE_OPS),
    .RDATA_LAT  (RDATA_LAT),
    .AGE_LIMIT  (AGE_LIMIT),
    .WAIT_W     (WAIT_W)
  ) u_sched (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .accept_i      (sched_op),
    .load_i        (sched_load),
    .strided_i     (sched_strided),
    .vd_i          (op.vd),
    .tag_i         (op.tag),
    .mask_i        (sched_mask),
    .zero_i        (sched_zero),
    .base_i        (circular ? agu.addr : vmaddr_t'(sreg_rs.data)),
    .stride_i      (vmaddr_t'(sreg_rt.data)),
    .index_i       (sched_index),
    .data_i        (port_c_data),
    .block_i       (sched_block),
    .use_o         (sched_use),
    .we_o          (sched_we),
    .row_o         (sched_row),
    .wdata_o       (sched_wdata),
    .tag_o         (sched_tag),
    .col_rdata_i   (ram_rdata),
    .vrf_busy_i    (fixed_vrf_we),
    .vrf_we_o      (sched_vrf_we),
    .vrf_addr_o    (sched_vrf_addr),
    .vrf_data_o    (sched_vrf_data),
    .vrf_lane_en_o (sched_vrf_lane_en),
    .vrf_tag_o     (sched_vrf_tag),
    .age_hold_o    (sched_age_hold),
    .gather_busy_o (status.gather_busy),
    .gather_vd_o   (status.gather_vd),
    .leave_o       (status.sched_leave),
    .retire_o      (status.sched_retire),
    .window_full_o (status.sched_window_full),
    .queue_full_o  (status.sched_queue_full),
    .empty_o       (status.sched_empty),
    .count_o       (csr_line.sched_ops)
  );

  assign csr_line.sched_retire = status.sched_retire;
  assign trace.sched_window_full = status.sched_window_full;
  assign trace.sched_queue_full  = status.sched_queue_full;

  // DMA AND HOST PORTS
  logic [NCLIENTS-1:0]                           client_want;
  logic [NCLIENTS-1:0]                           client_aged;
  logic [NCLIENTS-1:0]                           client_wb;
  logic [NCLIENTS-1:0][WAIT_W-1:0]               client_wait;
  logic [NCLIENTS-1:0][NCOLS-1:0]                client_need;
  logic [NCLIENTS-1:0][NCOLS-1:0]                client_we;
  logic [NCLIENTS-1:0][VM_ROW_W-1:0]             client_row;
  logic [NCLIENTS-1:0][NCOLS-1:0][VM_COL_W-1:0]  client_wdata;
  logic [NCLIENTS-1:0][NCOLS-1:0][1:0]           client_merge;
  logic [NCLIENTS-1:0]                           client_grant;
  logic [NCLIENTS-1:0]                           client_age_hold;

  pds_vlsu_port #(
    .DATA_W    (DMA_W),
    .AGE_LIMIT (AGE_LIMIT),
    .WAIT_W    (WAIT_W)
  ) u_dma_port (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (dma_port.req),
    .we_i          (dma_port.we),
    .addr_i        (dma_port.addr),
    .wdata_i       (dma_port.wdata),
    .wstrb_i       (dma_port.wstrb),
    .gnt_o         (dma_port.gnt),
    .rvalid_o      (dma_port.rvalid),
    .rdata_o       (dma_port.rdata),
    .want_o        (client_want[0]),
    .aged_o        (client_aged[0]),
    .wb_o          (client_wb[0]),
    .wait_o        (client_wait[0]),
    .need_o        (client_need[0]),
    .we_o          (client_we[0]),
    .row_o         (client_row[0]),
    .wdata_o       (client_wdata[0]),
    .merge_o       (client_merge[0]),
    .grant_i       (client_grant[0]),
    .hold_o        (hold[0]),
    .hold_cols_o   (hold_cols[0]),
    .hold_row_o    (hold_row[0]),
    .col_rdata_i   (ram_rdata),
    .col_write_i   (col_write),
    .col_row_i     (col_row),
    .col_wdata_i   (col_wdata),
    .age_hold_o    (client_age_hold[0])
  );

  pds_vlsu_port #(
    .DATA_W    (HOST_W),
    .AGE_LIMIT (AGE_LIMIT),
    .WAIT_W    (WAIT_W)
  ) u_host_port (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (host_port.req),
    .we_i          (host_port.we),
    .addr_i        (host_port.addr),
    .wdata_i       (host_port.wdata),
    .wstrb_i       (host_port.wstrb),
    .gnt_o         (host_port.gnt),
    .rvalid_o      (host_port.rvalid),
    .rdata_o       (host_port.rdata),
    .want_o        (client_want[1]),
    .aged_o        (client_aged[1]),
    .wb_o          (client_wb[1]),
    .wait_o        (client_wait[1]),
    .need_o        (client_need[1]),
    .we_o          (client_we[1]),
    .row_o         (client_row[1]),
    .wdata_o       (client_wdata[1]),
    .merge_o       (client_merge[1]),
    .grant_i       (client_grant[1]),
    .hold_o        (hold[1]),
    .hold_cols_o   (hold_cols[1]),
    .hold_row_o    (hold_row[1]),
    .col_rdata_i   (ram_rdata),
    .col_write_i   (col_write),
    .col_row_i     (col_row),
    .col_wdata_i   (col_wdata),
    .age_hold_o    (client_age_hold[1])
  );

  // CSR LINE READS
  // Bank words go to the engine straight from the banks, two cycles after
  // their grant.
  for (genvar b = 0; b < VM_BANKS; b++) begin : g_csr_word
    assign csr_line.rdata[b] = ram_rdata[b*VM_COLS +: VM_COLS];
  end

  assign status.age_hold = |client_age_hold || sched_age_hold || csr_line.age_hold || fixed_issue_hold;

  logic unused_csr_aged;
  assign unused_csr_aged = ^csr_line.aged;

  // CONTEXT PORT
  // A context row takes every column at one bank row and is granted at once.
  // The request is registered before the arbiter, because the saved row is
  // an OR over every unit. It reaches the columns from the bank request
  // registers a cycle later, and its data leaves with rvalid straight from
  // the banks three cycles after the grant. A row granted in the cycle
  // before a reset is kept off the banks in the reset cycle.
  logic                            ctx_use_q;
  logic                            ctx_use;
  logic                            ctx_we_q;
  logic [VM_ROW_W-1:0]             ctx_row_q;
  logic [NCOLS-1:0][VM_COL_W-1:0]  ctx_wdata_q;
  logic                            ctx_mac_q;
  logic                            ctx_read_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_use_q  <= 1'b0;
      ctx_we_q   <= 1'b0;
      ctx_mac_q  <= 1'b0;
      ctx_read_q <= 1'b0;
    end else begin
      ctx_use_q  <= ctx_port.req;
      ctx_we_q   <= ctx_port.req && ctx_port.we;
      ctx_mac_q  <= ctx_use_q && !ctx_we_q;
      ctx_read_q <= ctx_mac_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_port.req) begin
      ctx_row_q <= ctx_port.addr[VM_ADDR_W-1 -: VM_ROW_W];
    end
    if (ctx_port.req && ctx_port.we) begin
      ctx_wdata_q <= ctx_port.wdata;
    end
  end

  assign ctx_use         = rst_ni && ctx_use_q;
  assign ctx_port.gnt    = ctx_port.req;
  assign ctx_port.rvalid = ctx_read_q;
  assign ctx_port.rdata  = ram_rdata;

  // Rows are written whole, so the strobes and the low address bits are not used.
  logic unused_ctx;

  assign unused_ctx = ^{ctx_port.wstrb, ctx_port.addr[VM_ADDR_W-VM_ROW_W-1:0]};

  // ARBITER
  pds_vlsu_arb #(
    .NCLIENTS (NCLIENTS),
    .WAIT_W   (WAIT_W),
    .NHOLDS   (NHOLDS)
  ) u_arb (
    .clk_i         (clk_i),
    .ctx_use_i     (ctx_use),
    .ctx_we_i      (ctx_we_q),
    .ctx_row_i     (ctx_row_q),
    .ctx_wdata_i   (ctx_wdata_q),
    .fixed_use_i   (fixed_use),
    .fixed_we_i    (fixed_we),
    .fixed_row_i   (fixed_row),
    .fixed_wdata_i (fixed_wdata),
    .want_i        (client_want),
    .aged_i        (client_aged),
    .wb_i          (client_wb),
    .wait_i        (client_wait),
    .need_i        (client_need),
    .we_i          (client_we),
    .row_i         (client_row),
    .wdata_i       (client_wdata),
    .merge_i       (client_merge),
    .grant_o       (client_grant),
    .hold_i        (hold),
    .hold_cols_i   (hold_cols),
    .hold_row_i    (hold_row),
    .sched_block_o (sched_block),
    .sched_use_i   (sched_use),
    .sched_we_i    (sched_we),
    .sched_row_i   (sched_row),
    .sched_wdata_i (sched_wdata),
    .csr_want_i    (csr_line.want),
    .csr_row_i     (csr_line.row),
    .csr_grant_o   (csr_line.grant),
    .ram_ce_o      (ram_ce),
    .ram_we_o      (ram_we),
    .ram_addr_o    (ram_addr),
    .ram_wdata_o   (ram_wdata),
    .ram_merge_o   (ram_merge)
  );

  // LS WRITE PORT AND STORE TRACE
  // Gathers take the VRF port only in cycles without a fixed-path load
  // result. Every column the scheduler writes is one store trace event.
  always_comb begin
    vrf_wr.en      = fixed_vrf_we || sched_vrf_we;
    vrf_wr.addr    = fixed_vrf_we ? fixed_vrf_addr    : sched_vrf_addr;
    vrf_wr.data    = fixed_vrf_we ? fixed_vrf_data    : sched_vrf_data;
    vrf_wr.lane_en = fixed_vrf_we ? fixed_vrf_lane_en : sched_vrf_lane_en;
    vrf_wr.tag     = fixed_vrf_we ? fixed_vrf_tag     : sched_vrf_tag;

    trace.store      = fixed_store;
    trace.store_tag  = fixed_trace_tag;
    trace.store_addr = fixed_trace_addr;
    trace.store_data = fixed_trace_data;
    trace.store_be   = fixed_trace_be;

    trace.sched_store      = sched_use & sched_we;
    trace.sched_store_tag  = sched_tag;
    trace.sched_store_row  = sched_row;
    trace.sched_store_data = sched_wdata;
  end

endmodule
