// Four-channel DMA between the AXI4 master and the vector memory.
module pds_dma
  import pds_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  pds_regbus_if.target           regs,
  pds_dmactl_if.dma              ctl,
  pds_cfg_if.target              cfg,
  pds_vmport_if.client           vm,
  pds_irq_if.src                 irq,

  output logic                   m_axi_awvalid,
  input  logic                   m_axi_awready,
  output logic [AXI_ID_W-1:0]    m_axi_awid,
  output logic [AXI_ADDR_W-1:0]  m_axi_awaddr,
  output logic [7:0]             m_axi_awlen,
  output logic [2:0]             m_axi_awsize,
  output logic [1:0]             m_axi_awburst,
  output logic [3:0]             m_axi_awcache,
  output logic [2:0]             m_axi_awprot,
  output logic                   m_axi_wvalid,
  input  logic                   m_axi_wready,
  output logic [AXI_DATA_W-1:0]  m_axi_wdata,
  output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
  output logic                   m_axi_wlast,
  input  logic                   m_axi_bvalid,
  output logic                   m_axi_bready,
  input  logic [AXI_ID_W-1:0]    m_axi_bid,
  input  logic [1:0]             m_axi_bresp,
  output logic                   m_axi_arvalid,
  input  logic                   m_axi_arready,
  output logic [AXI_ID_W-1:0]    m_axi_arid,
  output logic [AXI_ADDR_W-1:0]  m_axi_araddr,
  output logic [7:0]             m_axi_arlen,
  output logic [2:0]             m_axi_arsize,
  output logic [1:0]             m_axi_arburst,
  output logic [3:0]             m_axi_arcache,
  output logic [2:0]             m_axi_arprot,
  input  logic                   m_axi_rvalid,
  output logic                   m_axi_rready,
  input  logic [AXI_ID_W-1:0]    m_axi_rid,
  input  logic [AXI_DATA_W-1:0]  m_axi_rdata,
  input  logic [1:0]             m_axi_rresp,
  input  logic                   m_axi_rlast,
  input  ctx_req_t     ctx_req_i,
  output ctx_row_t     ctx_rdata_o
);

  localparam int unsigned FIELDS  = 7;
  localparam int unsigned SLOTS   = 2 * DMA_CHANNELS;

  // channel register offsets
  localparam logic [5:0] REG_FLAGS    = 6'h18;
  localparam logic [5:0] REG_PUSH     = 6'h1C;
  localparam logic [5:0] REG_STATUS   = 6'h20;
  localparam logic [5:0] REG_ERR_ADDR = 6'h24;
  // common register offsets
  localparam logic [9:0] REG_DMA_CTRL   = 10'h100;
  localparam logic [9:0] REG_DMA_STATUS = 10'h104;

  localparam logic [2:0] F_AXI_ADDR  = 3'(CFG_DMA_AXI_ADDR);
  localparam logic [2:0] F_VM_ADDR   = 3'(CFG_DMA_VM_ADDR);
  localparam logic [2:0] F_ROW_LEN   = 3'(CFG_DMA_ROW_LEN);
  localparam logic [2:0] F_ROWS      = 3'(CFG_DMA_ROWS);
  localparam logic [2:0] F_AXI_PITCH = 3'(CFG_DMA_AXI_PITCH);
  localparam logic [2:0] F_VM_PITCH  = 3'(CFG_DMA_VM_PITCH);
  localparam logic [2:0] F_FLAGS     = 3'(CFG_DMA_FLAGS);

  typedef word_t [FIELDS-1:0] stage_t;

  function automatic dma_desc_t to_desc(stage_t fields);
    dma_desc_t desc;
    desc.axi_addr  = fields[F_AXI_ADDR];
    desc.vm_addr   = fields[F_VM_ADDR][VM_ADDR_W-1:0];
    desc.row_len   = fields[F_ROW_LEN][15:0];
    desc.rows      = fields[F_ROWS][15:0];
    desc.axi_pitch = fields[F_AXI_PITCH][15:0];
    desc.vm_pitch  = fields[F_VM_PITCH][15:0];
    desc.to_axi    = fields[F_FLAGS][0];
    desc.fence     = fields[F_FLAGS][1];
    return desc;
  endfunction

  // CHANNEL VIEW
  logic [DMA_CHANNELS-1:0]                ch_push_a;
  logic [DMA_CHANNELS-1:0]                ch_push_b;
  logic [DMA_CHANNELS-1:0]                ch_tail;
  logic [SLOTS-1:0]                       slot_valid;
  vmaddr_t [SLOTS-1:0]                    slot_lo;
  logic [SLOTS-1:0][VM_ADDR_W:0]          slot_end;
  logic [SLOTS-1:0]                       slot_finish;
  logic [DMA_CHANNELS-1:0]                ch_burst_valid;
  logic [DMA_CHANNELS-1:0]                ch_burst_ready;
  logic [DMA_CHANNELS-1:0]                ch_burst_write;
  logic [DMA_CHANNELS-1:0][AXI_ADDR_W-1:0] ch_burst_axi_addr;
  vmaddr_t [DMA_CHANNELS-1:0]             ch_burst_vm_addr;
  logic [DMA_CHANNELS-1:0][7:0]           ch_burst_len;
  logic [DMA_CHANNELS-1:0]                ch_burst_done;
  logic [DMA_CHANNELS-1:0]                ch_fail;
  logic [DMA_CHANNELS-1:0][AXI_ADDR_W-1:0] ch_fail_addr;
  logic [DMA_CHANNELS-1:0]                ch_clear_error;
  logic [DMA_CHANNELS-1:0][1:0]           ch_count;
  logic [DMA_CHANNELS-1:0]                ch_running;
  logic [DMA_CHANNELS-1:0]                ch_stopped;
  logic [DMA_CHANNELS-1:0]                ch_error;
  logic [DMA_CHANNELS-1:0][AXI_ADDR_W-1:0] ch_err_addr;
  logic [DMA_CHANNELS-1:0][2:0]           ch_outstanding;
  logic [DMA_CHANNELS-1:0]                ch_done;
  logic [DMA_CHANNELS-1:0]                ch_error_event;
  logic [DMA_CHANNELS-1:0][7:0]           ch_finished;

  // REGISTER DECODE
  logic [1:0]  reg_channel;
  logic [5:0]  reg_offset;
  logic [2:0]  reg_field;
  logic        reg_in_channel;
  logic        reg_mapped;
  logic        reg_read_write;
  logic        reg_write;
  logic        stage_write;
  logic        push_write;

  assign reg_channel    = regs.addr[7:6];
  assign reg_offset     = regs.addr[5:0];
  assign reg_field      = reg_offset[4:2];
  assign reg_in_channel = (regs.addr[9:8] == 2'b00);
  assign reg_mapped     = (regs.addr[1:0] == 2'b00)
                          && ((reg_in_channel && reg_offset <= REG_ERR_ADDR)
                              || regs.addr == REG_DMA_CTRL || regs.addr == REG_DMA_STATUS);
  assign reg_read_write = reg_mapped && ((reg_in_channel && reg_offset <= REG_FLAGS) || regs.addr == REG_DMA_CTRL);
  assign reg_write      = regs.req && regs.we && reg_mapped;
  assign stage_write    = reg_write && reg_in_channel && reg_offset <= REG_FLAGS;
  assign push_write     = reg_write && reg_in_channel && reg_offset == REG_PUSH;

  // HOST STAGING
  stage_t [DMA_CHANNELS-1:0] host_stage_q;
  stage_t                    host_next;
  logic                      quiesce_q;

  always_comb begin
    host_next = host_stage_q[reg_channel];
    host_next[reg_field] = regs.wdata;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      host_stage_q <= '0;
      quiesce_q    <= 1'b0;
    end else begin
      if (stage_write) begin
        host_stage_q[reg_channel] <= host_next;
      end
      if (reg_write && regs.addr == REG_DMA_CTRL) begin
        quiesce_q <= regs.wdata[0];
      end
    end
  end

  // Every staging write recomputes that channel's window size in two stages,
  // which is done before the earliest following PUSH reaches its check.
  logic                      host_calc_q;
  logic [1:0]                host_calc_channel_q;
  logic [15:0]               host_calc_rows_m1_q;
  logic [15:0]               host_calc_pitch_q;
  logic [VM_ADDR_W:0]        host_calc_base_end_q;
  word_t [DMA_CHANNELS-1:0]  host_span_q;
  logic [DMA_CHANNELS-1:0][VM_ADDR_W:0] host_base_end_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      host_calc_q <= 1'b0;
    end else begin
      host_calc_q <= stage_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_write) begin
      host_calc_channel_q  <= reg_channel;
      host_calc_rows_m1_q  <= host_next[F_ROWS][15:0] - 16'd1;
      host_calc_pitch_q    <= host_next[F_VM_PITCH][15:0];
      host_calc_base_end_q <= (VM_ADDR_W+1)'(host_next[F_VM_ADDR][VM_ADDR_W-1:0])
                              + (VM_ADDR_W+1)'(host_next[F_ROW_LEN][15:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      host_span_q     <= '0;
      host_base_end_q <= '0;
    end else if (host_calc_q) begin
      host_span_q[host_calc_channel_q]     <= host_calc_rows_m1_q * host_calc_pitch_q;
      host_base_end_q[host_calc_channel_q] <= host_calc_base_end_q;
    end
  end

  // KERNEL STAGING
  // Context row 38 holds staging field f in bits 32f+31:32f, so bits 223:0
  // are used. The staged fields are all that dma.go reads.
  stage_t kern_stage_q;
  logic   ctx_stage_wr;

  assign ctx_stage_wr = ctx_req_i.wr && ctx_req_i.row == CTX_ROW_MISC;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_req_i.clear) begin
      kern_stage_q <= '0;
    end else if (ctx_stage_wr) begin
      kern_stage_q <= ctx_req_i.data[CTX_MISC_DMA_LSB +: $bits(stage_t)];
    end else if (cfg.wr_en && cfg.wr_group == CFG_GRP_DMA && cfg.wr_field <= CFG_DMA_FLAGS) begin
      kern_stage_q[cfg.wr_field[2:0]] <= cfg.wr_data;
    end
  end

  always_comb begin
    cfg.rd_data = '0;
    if (cfg.rd_group == CFG_GRP_DMA) begin
      for (int f = 0; f < FIELDS; f++) begin
        if (cfg.rd_field == 5'(f)) begin
          cfg.rd_data = kern_stage_q[f];
        end
      end
    end
  end

  // KERNEL PUSH PIPELINE
  // dma.go is checked two cycles after it arrives, on a copy taken at go, so
  // a cfg write of a later bundle cannot change the descriptor under check.
  logic               kern_calc_q;
  logic [1:0]         kern_calc_channel_q;
  stage_t             kern_calc_stage_q;
  logic [15:0]        kern_calc_rows_m1_q;
  logic [VM_ADDR_W:0] kern_calc_base_end_q;
  logic               kern_check_q;
  logic [1:0]         kern_check_channel_q;
  stage_t             kern_check_stage_q;
  word_t              kern_check_span_q;
  logic [VM_ADDR_W:0] kern_check_base_end_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kern_calc_q  <= 1'b0;
      kern_check_q <= 1'b0;
    end else begin
      kern_calc_q  <= ctl.go;
      kern_check_q <= kern_calc_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl.go) begin
      kern_calc_channel_q  <= ctl.go_channel;
      kern_calc_stage_q    <= kern_stage_q;
      kern_calc_rows_m1_q  <= kern_stage_q[F_ROWS][15:0] - 16'd1;
      kern_calc_base_end_q <= (VM_ADDR_W+1)'(kern_stage_q[F_VM_ADDR][VM_ADDR_W-1:0])
                              + (VM_ADDR_W+1)'(kern_stage_q[F_ROW_LEN][15:0]);
    end
    if (kern_calc_q) begin
      kern_check_channel_q  <= kern_calc_channel_q;
      kern_check_stage_q    <= kern_calc_stage_q;
      kern_check_span_q     <= kern_calc_rows_m1_q * kern_calc_stage_q[F_VM_PITCH][15:0];
      kern_check_base_end_q <= kern_calc_base_end_q;
    end
  end

  // HOST PUSH
  logic        host_check_q;
  logic [1:0]  host_check_channel_q;
  stage_t      host_check_stage;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      host_check_q <= 1'b0;
    end else begin
      host_check_q <= push_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_write) begin
      host_check_channel_q <= reg_channel;
    end
  end

  assign host_check_stage = host_stage_q[host_check_channel_q];

  // PUSH CHECKS
  // The kernel push is served first, and the host push in the same cycle
  // sees the queue and windows as they are after it.
  dma_result_e        kern_result;
  dma_result_e        host_result;
  logic [VM_ADDR_W:0] kern_end;
  logic [VM_ADDR_W:0] host_end;
  logic               kern_accept;
  logic               host_accept;

  pds_dma_own u_kern_own (
    .channel_i       (kern_check_channel_q),
    .axi_addr_i      (kern_check_stage_q[F_AXI_ADDR]),
    .vm_addr_i       (kern_check_stage_q[F_VM_ADDR]),
    .row_len_i       (kern_check_stage_q[F_ROW_LEN]),
    .rows_i          (kern_check_stage_q[F_ROWS]),
    .axi_pitch_i     (kern_check_stage_q[F_AXI_PITCH]),
    .vm_pitch_i      (kern_check_stage_q[F_VM_PITCH]),
    .base_end_i      (kern_check_base_end_q),
    .span_i          (kern_check_span_q),
    .slot_valid_i    (slot_valid),
    .slot_lo_i       (slot_lo),
    .slot_end_i      (slot_end),
    .count_i         (ch_count),
    .stopped_i       (ch_stopped),
    .extra_valid_i   (1'b0),
    .extra_channel_i (2'd0),
    .extra_lo_i      ('0),
    .extra_end_i     ('0),
    .result_o        (kern_result),
    .end_o           (kern_end)
  );

  assign kern_accept = kern_check_q && kern_result == DMA_OK;

  pds_dma_own u_host_own (
    .channel_i       (host_check_channel_q),
    .axi_addr_i      (host_check_stage[F_AXI_ADDR]),
    .vm_addr_i       (host_check_stage[F_VM_ADDR]),
    .row_len_i       (host_check_stage[F_ROW_LEN]),
    .rows_i          (host_check_stage[F_ROWS]),
    .axi_pitch_i     (host_check_stage[F_AXI_PITCH]),
    .vm_pitch_i      (host_check_stage[F_VM_PITCH]),
    .base_end_i      (host_base_end_q[host_check_channel_q]),
    .span_i          (host_span_q[host_check_channel_q]),
    .slot_valid_i    (slot_valid),
    .slot_lo_i       (slot_lo),
    .slot_end_i      (slot_end),
    .count_i         (ch_count),
    .stopped_i       (ch_stopped),
    .extra_valid_i   (kern_accept),
    .extra_channel_i (kern_check_channel_q),
    .extra_lo_i      (kern_check_stage_q[F_VM_ADDR][VM_ADDR_W-1:0]),
    .extra_end_i     (kern_end),
    .result_o        (host_result),
    .end_o           (host_end)
  );

  assign host_accept = host_check_q && host_result == DMA_OK;

  assign ctl.result_valid = kern_check_q;
  assign ctl.result       = kern_result;

  // FENCE MASKS
  // A fence waits for the slots that hold a descriptor when it is accepted.
  logic [SLOTS-1:0] fence_base;
  logic [SLOTS-1:0] kern_slot;
  logic [SLOTS-1:0] kern_fence_mask;
  logic [SLOTS-1:0] host_fence_mask;

  always_comb begin
    fence_base = slot_valid & ~slot_finish;
    kern_slot  = '0;
    kern_slot[{kern_check_channel_q, ch_tail[kern_check_channel_q]}] = kern_accept;
    kern_fence_mask = fence_base;
    host_fence_mask = fence_base | kern_slot;
  end

  // CHANNELS
  for (genvar c = 0; c < DMA_CHANNELS; c++) begin : g_channel
    assign ch_push_a[c] = kern_accept && kern_check_channel_q == 2'(c);
    assign ch_push_b[c] = host_accept && host_check_channel_q == 2'(c);

    pds_dma_channel u_channel (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_a_i            (ch_push_a[c]),
      .push_a_desc_i       (to_desc(kern_check_stage_q)),
      .push_a_end_i        (kern_end),
      .push_a_fence_mask_i (kern_fence_mask),
      .push_b_i            (ch_push_b[c]),
      .push_b_desc_i       (to_desc(host_check_stage)),
      .push_b_end_i        (host_end),
      .push_b_fence_mask_i (host_fence_mask),
      .tail_slot_o         (ch_tail[c]),
      .slot_valid_o        (slot_valid[2*c +: 2]),
      .slot_lo_o           (slot_lo[2*c +: 2]),
      .slot_end_o          (slot_end[2*c +: 2]),
      .finish_o            (slot_finish[2*c +: 2]),
      .finish_all_i        (slot_finish),
      .burst_valid_o       (ch_burst_valid[c]),
      .burst_ready_i       (ch_burst_ready[c]),
      .burst_write_o       (ch_burst_write[c]),
      .burst_axi_addr_o    (ch_burst_axi_addr[c]),
      .burst_vm_addr_o     (ch_burst_vm_addr[c]),
      .burst_len_o         (ch_burst_len[c]),
      .burst_done_i        (ch_burst_done[c]),
      .fail_i              (ch_fail[c]),
      .fail_addr_i         (ch_fail_addr[c]),
      .clear_error_i       (ch_clear_error[c]),
      .count_o             (ch_count[c]),
      .running_o           (ch_running[c]),
      .stopped_o           (ch_stopped[c]),
      .error_o             (ch_error[c]),
      .err_addr_o          (ch_err_addr[c]),
      .outstanding_o       (ch_outstanding[c]),
      .done_o              (ch_done[c]),
      .error_event_o       (ch_error_event[c]),
      .finished_o          (ch_finished[c])
    );

    assign ch_clear_error[c] = reg_write && reg_in_channel && reg_channel == 2'(c)
                               && reg_offset == REG_STATUS && regs.wdata[3];
  end

  // BURST ARBITRATION
  // Reads and writes each go round-robin over the channels. QUIESCE stops
  // new grants here, and the write engine also holds back the AW of a burst
  // granted before it.
  logic [DMA_CHANNELS-1:0] read_request;
  logic [DMA_CHANNELS-1:0] write_request;
  logic [DMA_CHANNELS-1:0] read_grant;
  logic [DMA_CHANNELS-1:0] write_grant;
  logic [1:0]              read_last_q;
  logic [1:0]              write_last_q;
  logic [1:0]              read_pick;
  logic [1:0]              write_pick;
  logic                    rd_load_ready;
  logic                    wr_load_ready;

  function automatic logic [DMA_CHANNELS-1:0] round_robin(logic [DMA_CHANNELS-1:0] request,
                                                          logic [1:0] last);
    logic [DMA_CHANNELS-1:0] grant;
    logic [1:0]              index;
    grant = '0;
    for (int step = 1; step <= DMA_CHANNELS; step++) begin
      index = last + 2'(step);
      if (request[index] && grant == '0) begin
        grant[index] = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic logic [1:0] encode(logic [DMA_CHANNELS-1:0] onehot);
    logic [1:0] index;
    index = '0;
    for (int c = 0; c < DMA_CHANNELS; c++) begin
      if (onehot[c]) begin
        index = 2'(c);
      end
    end
    return index;
  endfunction

  assign read_request  = ch_burst_valid & ~ch_burst_write & {DMA_CHANNELS{!quiesce_q}};
  assign write_request = ch_burst_valid & ch_burst_write & {DMA_CHANNELS{!quiesce_q}};
  assign read_grant    = rd_load_ready ? round_robin(read_request, read_last_q) : '0;
  assign write_grant   = wr_load_ready ? round_robin(write_request, write_last_q) : '0;
  assign read_pick     = encode(read_grant);
  assign write_pick    = encode(write_grant);
  assign ch_burst_ready = read_grant | write_grant;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_last_q  <= 2'd3;
      write_last_q <= 2'd3;
    end else begin
      if (read_grant != '0) begin
        read_last_q <= read_pick;
      end
      if (write_grant != '0) begin
        write_last_q <= write_pick;
      end
    end
  end

  // ENGINES
  logic [DMA_CHANNELS-1:0] rd_done;
  logic [DMA_CHANNELS-1:0] rd_fail;
  logic [AXI_ADDR_W-1:0]   rd_fail_addr;
  logic                    rd_idle;
  logic [DMA_CHANNELS-1:0] wr_done;
  logic [DMA_CHANNELS-1:0] wr_fail;
  logic [AXI_ADDR_W-1:0]   wr_fail_addr;
  logic                    wr_idle;
  logic                    wr_quiet;
  logic                    vm_wr_valid;
  logic                    vm_wr_ready;
  vmaddr_t                 vm_wr_addr;
  logic [AXI_DATA_W-1:0]   vm_wr_data;
  logic                    vm_rd_valid;
  logic                    vm_rd_ready;
  vmaddr_t                 vm_rd_addr;
  logic                    vm_rd_rvalid;
  logic [AXI_DATA_W-1:0]   vm_rd_rdata;

  pds_dma_rd u_rd (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .load_ready_o    (rd_load_ready),
    .load_i          (read_grant != '0),
    .load_channel_i  (read_pick),
    .load_axi_addr_i (ch_burst_axi_addr[read_pick]),
    .load_vm_addr_i  (ch_burst_vm_addr[read_pick]),
    .load_len_i      (ch_burst_len[read_pick]),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axi_rid       (m_axi_rid),
    .m_axi_rdata     (m_axi_rdata),
    .m_axi_rresp     (m_axi_rresp),
    .m_axi_rlast     (m_axi_rlast),
    .vm_valid_o      (vm_wr_valid),
    .vm_ready_i      (vm_wr_ready),
    .vm_addr_o       (vm_wr_addr),
    .vm_data_o       (vm_wr_data),
    .done_o          (rd_done),
    .fail_o          (rd_fail),
    .fail_addr_o     (rd_fail_addr),
    .idle_o          (rd_idle)
  );

  pds_dma_wr u_wr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .load_ready_o    (wr_load_ready),
    .load_i          (write_grant != '0),
    .load_channel_i  (write_pick),
    .load_axi_addr_i (ch_burst_axi_addr[write_pick]),
    .load_vm_addr_i  (ch_burst_vm_addr[write_pick]),
    .load_len_i      (ch_burst_len[write_pick]),
    .hold_i          (quiesce_q),
    .vm_valid_o      (vm_rd_valid),
    .vm_ready_i      (vm_rd_ready),
    .vm_addr_o       (vm_rd_addr),
    .vm_rvalid_i     (vm_rd_rvalid),
    .vm_rdata_i      (vm_rd_rdata),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_bid       (m_axi_bid),
    .m_axi_bresp     (m_axi_bresp),
    .done_o          (wr_done),
    .fail_o          (wr_fail),
    .fail_addr_o     (wr_fail_addr),
    .idle_o          (wr_idle),
    .quiet_o         (wr_quiet)
  );

  pds_dma_vm u_vm (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_valid_i  (vm_wr_valid),
    .wr_ready_o  (vm_wr_ready),
    .wr_addr_i   (vm_wr_addr),
    .wr_data_i   (vm_wr_data),
    .rd_valid_i  (vm_rd_valid),
    .rd_ready_o  (vm_rd_ready),
    .rd_addr_i   (vm_rd_addr),
    .rd_rvalid_o (vm_rd_rvalid),
    .rd_rdata_o  (vm_rd_rdata),
    .vm          (vm)
  );

  assign ch_burst_done = rd_done | wr_done;
  assign ch_fail       = rd_fail | wr_fail;

  always_comb begin
    for (int c = 0; c < DMA_CHANNELS; c++) begin
      ch_fail_addr[c] = rd_fail[c] ? rd_fail_addr : wr_fail_addr;
    end
  end

  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wstrb   = '1;

  // STATUS
  logic                         dma_idle;
  logic [DMA_CHANNELS-1:0][2:0] last_result_q;

  // Under QUIESCE a granted write burst whose AW is held never completes, so
  // IDLE then waits only for the bursts that can still finish.
  always_comb begin
    dma_idle = wr_idle;
    for (int c = 0; c < DMA_CHANNELS; c++) begin
      if (ch_outstanding[c] != '0) begin
        dma_idle = 1'b0;
      end
    end
    if (quiesce_q && rd_idle && wr_quiet) begin
      dma_idle = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_result_q <= '0;
    end else begin
      if (kern_check_q) begin
        last_result_q[kern_check_channel_q] <= kern_result;
      end
      if (host_check_q) begin
        last_result_q[host_check_channel_q] <= host_result;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < DMA_CHANNELS; c++) begin
      ctl.busy[c]    = (slot_valid[2*c +: 2] != '0);
      ctl.error[c]   = ch_error[c];
      irq.refused[c] = (kern_check_q && kern_check_channel_q == 2'(c) && kern_result != DMA_OK)
                       || (host_check_q && host_check_channel_q == 2'(c) && host_result != DMA_OK);
    end
  end

  assign irq.done  = ch_done;
  assign irq.error = ch_error_event;

  // REGISTER READ AND RESPONSE
  logic  ack_q;
  logic  unmapped_q;
  word_t rdata_q;
  word_t read_value;

  always_comb begin
    read_value = '0;
    if (regs.addr == REG_DMA_CTRL) begin
      read_value[0] = quiesce_q;
    end else if (regs.addr == REG_DMA_STATUS) begin
      read_value[0] = dma_idle;
    end else if (reg_in_channel) begin
      if (reg_offset <= REG_FLAGS) begin
        for (int f = 0; f < FIELDS; f++) begin
          if (reg_field == 3'(f)) begin
            read_value = host_stage_q[reg_channel][f];
          end
        end
      end else if (reg_offset == REG_STATUS) begin
        read_value[1:0]  = ch_count[reg_channel];
        read_value[2]    = ch_running[reg_channel];
        read_value[3]    = ch_error[reg_channel];
        read_value[6:4]  = last_result_q[reg_channel];
        read_value[15:8] = ch_finished[reg_channel];
      end else if (reg_offset == REG_ERR_ADDR) begin
        read_value = ch_err_addr[reg_channel];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_q      <= 1'b0;
      unmapped_q <= 1'b0;
    end else begin
      ack_q      <= regs.req;
      unmapped_q <= regs.req && !reg_mapped;
    end
  end

  always_ff @(posedge clk_i) begin
    if (regs.req) begin
      rdata_q <= (regs.we || !reg_mapped) ? '0 : read_value;
    end
  end

  assign regs.ack        = ack_q;
  assign regs.err        = ack_q && (unmapped_q || (host_check_q && host_result != DMA_OK));
  assign regs.rdata      = rdata_q;
  assign regs.mapped     = reg_mapped;
  assign regs.read_write = reg_read_write;

  logic unused;
  assign unused = ^{cfg.wr_tag, cfg.wr_field[4:3], cfg.rd_field[4:3], host_end[VM_ADDR_W]};

  // CONTEXT PORT
  logic     ctx_stage_rd_q;
  ctx_row_t ctx_rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_stage_rd_q <= 1'b0;
    end else begin
      ctx_stage_rd_q <= ctx_req_i.rd && ctx_req_i.row == CTX_ROW_MISC;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_rdata_q <= '0;
    end else begin
      ctx_rdata_q <= '0;
      if (ctx_stage_rd_q) begin
        ctx_rdata_q[CTX_MISC_DMA_LSB +: $bits(stage_t)] <= kern_stage_q;
      end
    end
  end

  assign ctx_rdata_o = ctx_rdata_q;

endmodule
