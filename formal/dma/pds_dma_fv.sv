// Formal harness of pds_dma that keeps the accepted windows of channels 0 and 1 in a model of its own.
module pds_dma_fv
  import pds_pkg::*;
#(
  parameter int unsigned FINISH_BOUND = 40,  // cycles from acceptance to finish
  parameter int unsigned WAIT_MAX     = 2,   // longest stall of any AXI or memory response
  parameter logic [2:0]  CHECKS       = '1   // accept rules, queue model, finish bound
) (
  input  logic                   clk_i,

  // HOST REGISTER BUS
  input  logic                   req_i,
  input  logic                   we_i,
  input  logic [9:0]             addr_i,
  input  logic [11:0]            wdata_i,

  // KERNEL
  input  logic                   go_i,
  input  logic [1:0]             go_channel_i,
  input  logic                   cfg_wr_i,
  input  logic [2:0]             cfg_field_i,
  input  logic [11:0]            cfg_data_i,
  input  logic                   ctx_wr_i,
  input  logic                   ctx_clear_i,
  input  logic [6:0][11:0]       ctx_stage_i,

  // AXI AND MEMORY RESPONSES
  input  logic                   awready_i,
  input  logic                   wready_i,
  input  logic                   b_go_i,
  input  logic [1:0]             bresp_i,
  input  logic                   arready_i,
  input  logic                   r_go_i,
  input  logic [1:0]             rresp_i,
  input  logic                   vm_gnt_i,
  input  logic                   vm_rvalid_i
);

  localparam int unsigned CH       = 2;                  // channels driven
  localparam int unsigned AGE_W    = 8;
  localparam int unsigned AXQ      = 8;                  // bursts the slave holds
  localparam int unsigned END_W    = VM_ADDR_W + 1;
  localparam logic [33:0] CTX_LO   = 34'(CTX_AREA0_BASE);
  localparam logic [33:0] VM_END   = 34'h4_0000;

  typedef word_t [6:0] stage_t;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // FIELD RANGES
  // Every staged field is built from 12 free bits, so the windows are small
  // and lie in three regions: the bottom of memory, just below the context
  // areas and at the top, which makes every refusal code reachable.
  function automatic word_t shape(logic [2:0] field, logic [11:0] raw);
    unique case (field)
      3'd1:    shape = {14'd0, raw[9:8] == 2'd0 ? 10'h000 : raw[9:8] == 2'd1 ? 10'h3BF : 10'h3FF, raw[7:0]};
      3'd2:    shape = {26'd0, raw[5:0]};
      3'd3:    shape = {30'd0, raw[1:0]};
      3'd4:    shape = {25'd0, raw[6:0]};
      3'd5:    shape = {25'd0, raw[6:0]};
      3'd6:    shape = {30'd0, raw[1:0]};
      default: shape = {20'd0, raw};
    endcase
  endfunction

  word_t            host_data;
  word_t            cfg_data;
  stage_t           ctx_stage;

  assign host_data = shape(addr_i[4:2], wdata_i);
  assign cfg_data  = shape(cfg_field_i, cfg_data_i);

  always_comb begin
    for (int f = 0; f < 7; f++) begin
      ctx_stage[f] = shape(3'(f), ctx_stage_i[f]);
    end
  end

  // DESIGN
  pds_regbus_if  regs ();
  pds_dmactl_if  ctl ();
  pds_cfg_if     cfg ();
  pds_vmport_if  vm ();
  pds_irq_if     irq ();

  logic                   m_axi_awvalid;
  logic [AXI_ID_W-1:0]    m_axi_awid;
  logic [AXI_ADDR_W-1:0]  m_axi_awaddr;
  logic [7:0]             m_axi_awlen;
  logic                   m_axi_wvalid;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [AXI_ID_W-1:0]    m_axi_bid;
  logic                   m_axi_arvalid;
  logic [AXI_ID_W-1:0]    m_axi_arid;
  logic [7:0]             m_axi_arlen;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;
  logic [AXI_ID_W-1:0]    m_axi_rid;
  logic                   m_axi_rlast;
  ctx_req_t               ctx_req;

  assign regs.req   = req_i;
  assign regs.we    = we_i;
  assign regs.addr  = addr_i;
  assign regs.wdata = host_data;

  assign ctl.go         = go_i;
  assign ctl.go_channel = go_channel_i;

  assign cfg.wr_en    = cfg_wr_i;
  assign cfg.wr_group = CFG_GRP_DMA;
  assign cfg.wr_field = {2'b00, cfg_field_i};
  assign cfg.wr_data  = cfg_data;
  assign cfg.wr_tag   = '0;
  assign cfg.rd_group = '0;
  assign cfg.rd_field = '0;

  always_comb begin
    ctx_req       = '0;
    ctx_req.wr    = ctx_wr_i;
    ctx_req.clear = ctx_clear_i;
    ctx_req.row   = CTX_ROW_MISC;
    ctx_req.data[CTX_MISC_DMA_LSB +: 224] = ctx_stage;
  end

  assign vm.gnt    = vm_gnt_i;
  assign vm.rvalid = vm_rvalid_i;
  assign vm.rdata  = '0;

  pds_dma u_dma (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .regs          (regs.target),
    .ctl           (ctl.dma),
    .cfg           (cfg.target),
    .vm            (vm.client),
    .irq           (irq.src),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (awready_i),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (),
    .m_axi_awburst (),
    .m_axi_awcache (),
    .m_axi_awprot  (),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (wready_i),
    .m_axi_wdata   (),
    .m_axi_wstrb   (),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (bresp_i),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (arready_i),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (),
    .m_axi_arburst (),
    .m_axi_arcache (),
    .m_axi_arprot  (),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   ('0),
    .m_axi_rresp   (rresp_i),
    .m_axi_rlast   (m_axi_rlast),
    .ctx_req_i     (ctx_req),
    .ctx_rdata_o   ()
  );

  // HOST AND KERNEL ASSUMPTIONS
  // The register bus leaves a cycle between requests. Only channels 0 and 1
  // and the common registers are addressed, and QUIESCE is never set. A
  // restore or clear of the kernel staging meets no cfg write or dma.go.
  logic       req_q;
  logic       go_q;
  logic       host_stage_wr;
  logic       host_push;
  logic [1:0] reg_channel;

  assign reg_channel   = addr_i[7:6];
  assign host_stage_wr = req_i && we_i && addr_i[9:8] == 2'b00 && addr_i[5:0] <= 6'h18 && addr_i[1:0] == 2'b00;
  assign host_push     = req_i && we_i && addr_i[9:8] == 2'b00 && addr_i[5:0] == 6'h1C;

  always_ff @(posedge clk_i) begin
    req_q <= rst_n && req_i;
    go_q  <= rst_n && go_i;
  end

  always_comb begin
    assume (!(req_i && req_q));
    assume (!req_i || (addr_i[9:8] == 2'b00 && addr_i[7] == 1'b0) || addr_i == 10'h100 || addr_i == 10'h104);
    assume (!(req_i && we_i && addr_i == 10'h100 && wdata_i[0]));
    assume (!go_i || go_channel_i[1] == 1'b0);
    assume (!cfg_wr_i || cfg_field_i <= 3'd6);
    assume (!(ctx_wr_i || ctx_clear_i) || !(cfg_wr_i || go_i || go_q));
  end

  // STAGING MIRRORS
  stage_t [CH-1:0] host_stage_q;
  stage_t          kern_stage_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      host_stage_q <= '0;
      kern_stage_q <= '0;
    end else begin
      if (host_stage_wr) begin
        host_stage_q[reg_channel[0]][addr_i[4:2]] <= host_data;
      end
      if (ctx_clear_i) begin
        kern_stage_q <= '0;
      end else if (ctx_wr_i) begin
        kern_stage_q <= ctx_stage;
      end else if (cfg_wr_i) begin
        kern_stage_q[cfg_field_i] <= cfg_data;
      end
    end
  end

  // PUSHES IN FLIGHT
  // dma.go answers two cycles later on ctl, a host push with its ack.
  logic [1:0] kern_valid_q;
  logic [1:0] kern_channel_q [2];
  stage_t     kern_desc_q [2];
  logic       host_valid_q;
  logic       host_channel_q;
  stage_t     host_desc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      kern_valid_q <= '0;
      host_valid_q <= 1'b0;
    end else begin
      kern_valid_q <= {kern_valid_q[0], go_i};
      host_valid_q <= host_push;
    end
    kern_channel_q[0] <= go_channel_i;
    kern_desc_q[0]    <= kern_stage_q;
    kern_channel_q[1] <= kern_channel_q[0];
    kern_desc_q[1]    <= kern_desc_q[0];
    host_channel_q    <= reg_channel[0];
    host_desc_q       <= host_stage_q[reg_channel[0]];
  end

  // DESCRIPTOR RULES
  // The field ranges keep ROWS below 4, so the span of the rows is 0, one or
  // two pitches. Rows of zero are refused on their own.
  function automatic logic [33:0] window_end(stage_t desc);
    logic [33:0] span;
    unique case (desc[3][1:0])
      2'd2:    span = 34'(desc[5][15:0]);
      2'd3:    span = 34'(desc[5][15:0]) << 1;
      default: span = '0;
    endcase
    return 34'(desc[1][17:0]) + span + 34'(desc[2][15:0]);
  endfunction

  function automatic logic well_formed(stage_t desc);
    return desc[0][3:0] == '0 && desc[1][3:0] == '0 && desc[2][3:0] == '0 && desc[4][3:0] == '0
           && desc[5][3:0] == '0 && desc[2][15:0] != '0 && desc[3][15:0] != '0
           && desc[1][31:18] == '0 && window_end(desc) <= VM_END;
  endfunction

  // WINDOW MODEL
  // Each channel keeps its accepted descriptors in order, with their windows
  // and ages, until the DMA reports one finished.
  logic [CH-1:0][1:0]           live_q;
  logic [CH-1:0]                head_q;
  logic [CH-1:0][1:0][17:0]     lo_q;
  logic [CH-1:0][1:0][33:0]     end_q;
  logic [CH-1:0][1:0][AGE_W-1:0] age_q;

  logic             kern_done;
  logic             kern_accept;
  logic             kern_ch;
  logic [33:0]      kern_end;
  logic             host_done;
  logic             host_accept;
  logic [33:0]      host_end;
  logic [CH-1:0]    finish;

  assign kern_done   = kern_valid_q[1];
  assign kern_accept = ctl.result_valid && ctl.result == DMA_OK;
  assign kern_ch     = kern_channel_q[1][0];
  assign kern_end    = window_end(kern_desc_q[1]);
  assign host_done   = host_valid_q;
  assign host_accept = host_valid_q && regs.ack && !regs.err;
  assign host_end    = window_end(host_desc_q);
  assign finish      = irq.done[CH-1:0];

  function automatic logic overlaps(logic [33:0] lo_a, logic [33:0] end_a, logic [33:0] lo_b,
                                    logic [33:0] end_b);
    return lo_a < end_b && lo_b < end_a;
  endfunction

  // Windows that an accept in this cycle must not overlap, from the state
  // before it. A host push also sees a dma.go accepted in the same cycle.
  logic kern_clash;
  logic host_clash;

  always_comb begin
    kern_clash = kern_end > CTX_LO;
    host_clash = host_end > CTX_LO;
    for (int c = 0; c < CH; c++) begin
      for (int s = 0; s < 2; s++) begin
        if (live_q[c][s] && 1'(c) != kern_ch
            && overlaps(34'(kern_desc_q[1][1][17:0]), kern_end, 34'(lo_q[c][s]), end_q[c][s])) begin
          kern_clash = 1'b1;
        end
        if (live_q[c][s] && 1'(c) != host_channel_q
            && overlaps(34'(host_desc_q[1][17:0]), host_end, 34'(lo_q[c][s]), end_q[c][s])) begin
          host_clash = 1'b1;
        end
      end
    end
    if (kern_accept && kern_ch != host_channel_q
        && overlaps(34'(kern_desc_q[1][1][17:0]), kern_end, 34'(host_desc_q[1][17:0]), host_end)) begin
      host_clash = 1'b1;
    end
  end

  logic [CH-1:0][1:0] live_next;
  logic [CH-1:0]      head_next;
  logic [CH-1:0][1:0] count_before;

  always_comb begin
    for (int c = 0; c < CH; c++) begin
      count_before[c] = 2'(live_q[c][0]) + 2'(live_q[c][1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      live_q <= '0;
      head_q <= '0;
      age_q  <= '0;
    end else begin
      for (int c = 0; c < CH; c++) begin
        logic       push_k;
        logic       push_h;
        logic       tail;
        for (int s = 0; s < 2; s++) begin
          if (live_q[c][s]) begin
            age_q[c][s] <= age_q[c][s] + AGE_W'(age_q[c][s] != '1);
          end
        end
        if (finish[c] && live_q[c][head_q[c]]) begin
          live_q[c][head_q[c]] <= 1'b0;
          head_q[c]            <= !head_q[c];
        end
        push_k = kern_accept && kern_ch == 1'(c);
        push_h = host_accept && host_channel_q == 1'(c);
        tail   = live_q[c][head_q[c]] ? !head_q[c] : head_q[c];
        if (push_k) begin
          live_q[c][tail] <= 1'b1;
          lo_q[c][tail]   <= kern_desc_q[1][1][17:0];
          end_q[c][tail]  <= kern_end;
          age_q[c][tail]  <= '0;
        end
        if (push_h) begin
          live_q[c][tail ^ push_k] <= 1'b1;
          lo_q[c][tail ^ push_k]   <= host_desc_q[1][17:0];
          end_q[c][tail ^ push_k]  <= host_end;
          age_q[c][tail ^ push_k]  <= '0;
        end
      end
    end
  end

  // AXI READ SLAVE
  // Bursts are answered in the order of their AR, whatever their IDs, after
  // stalls of at most WAIT_MAX cycles, with any response code.
  logic [AXQ-1:0][5:0] ar_fifo_q;
  logic [3:0]          ar_count_q;
  logic [3:0]          r_beat_q;
  logic                ar_fire;
  logic                r_fire;
  logic [3:0]          ar_wait_q;
  logic [3:0]          r_wait_q;
  logic                r_hold_q;
  logic [1:0]          rresp_q;

  assign ar_fire      = m_axi_arvalid && arready_i;
  assign m_axi_rvalid = ar_count_q != '0 && r_go_i;
  assign m_axi_rid    = AXI_ID_W'(ar_fifo_q[0][5:4]);
  assign m_axi_rlast  = r_beat_q == ar_fifo_q[0][3:0];
  assign r_fire       = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ar_count_q <= '0;
      r_beat_q   <= '0;
      ar_wait_q  <= '0;
      r_wait_q   <= '0;
      r_hold_q   <= 1'b0;
    end else begin
      if (r_fire && m_axi_rlast) begin
        for (int i = 0; i < AXQ - 1; i++) begin
          ar_fifo_q[i] <= ar_fifo_q[i + 1];
        end
      end
      if (ar_fire) begin
        ar_fifo_q[ar_count_q - 4'(r_fire && m_axi_rlast)] <= {m_axi_arid[1:0], m_axi_arlen[3:0]};
      end
      ar_count_q <= ar_count_q + 4'(ar_fire) - 4'(r_fire && m_axi_rlast);
      r_beat_q   <= r_fire ? (m_axi_rlast ? 4'd0 : r_beat_q + 4'd1) : r_beat_q;
      ar_wait_q  <= (m_axi_arvalid && !arready_i) ? ar_wait_q + 4'd1 : '0;
      r_wait_q   <= (ar_count_q != '0 && !m_axi_rvalid) ? r_wait_q + 4'd1 : '0;
      r_hold_q   <= m_axi_rvalid && !m_axi_rready;
      rresp_q    <= rresp_i;
    end
  end

  always_comb begin
    assume (ar_count_q < 4'(AXQ) || !ar_fire);
    assume (ar_wait_q < 4'(WAIT_MAX) || !m_axi_arvalid || arready_i);
    assume (r_wait_q < 4'(WAIT_MAX) || ar_count_q == '0 || r_go_i);
    assume (!r_hold_q || (r_go_i && rresp_i == rresp_q));
  end

  // AXI WRITE SLAVE
  logic [AXQ-1:0][1:0] aw_fifo_q;
  logic [3:0]          aw_count_q;
  logic [3:0]          w_done_q;
  logic                aw_fire;
  logic                w_last_fire;
  logic                b_fire;
  logic [3:0]          aw_wait_q;
  logic [3:0]          w_wait_q;
  logic [3:0]          b_wait_q;

  assign aw_fire      = m_axi_awvalid && awready_i;
  assign w_last_fire  = m_axi_wvalid && wready_i && m_axi_wlast;
  assign m_axi_bvalid = aw_count_q != '0 && w_done_q != '0 && b_go_i;
  assign m_axi_bid    = AXI_ID_W'(aw_fifo_q[0]);
  assign b_fire       = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_done_q   <= '0;
      aw_wait_q  <= '0;
      w_wait_q   <= '0;
      b_wait_q   <= '0;
    end else begin
      if (b_fire) begin
        for (int i = 0; i < AXQ - 1; i++) begin
          aw_fifo_q[i] <= aw_fifo_q[i + 1];
        end
      end
      if (aw_fire) begin
        aw_fifo_q[aw_count_q - 4'(b_fire)] <= m_axi_awid[1:0];
      end
      aw_count_q <= aw_count_q + 4'(aw_fire) - 4'(b_fire);
      w_done_q   <= w_done_q + 4'(w_last_fire) - 4'(b_fire);
      aw_wait_q  <= (m_axi_awvalid && !awready_i) ? aw_wait_q + 4'd1 : '0;
      w_wait_q   <= (m_axi_wvalid && !wready_i) ? w_wait_q + 4'd1 : '0;
      b_wait_q   <= (aw_count_q != '0 && w_done_q != '0 && !m_axi_bvalid) ? b_wait_q + 4'd1 : '0;
    end
  end

  always_comb begin
    assume (aw_count_q < 4'(AXQ) || !aw_fire);
    assume (aw_wait_q < 4'(WAIT_MAX) || !m_axi_awvalid || awready_i);
    assume (w_wait_q < 4'(WAIT_MAX) || !m_axi_wvalid || wready_i);
    assume (b_wait_q < 4'(WAIT_MAX) || aw_count_q == '0 || w_done_q == '0 || b_go_i);
  end

  // VECTOR-MEMORY PORT
  // Grants come within WAIT_MAX cycles of a request, and read data in grant
  // order within WAIT_MAX cycles of the grant before it is answered.
  logic [3:0] vm_wait_q;
  logic [3:0] vm_reads_q;
  logic [3:0] vm_rwait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      vm_wait_q  <= '0;
      vm_reads_q <= '0;
      vm_rwait_q <= '0;
    end else begin
      vm_wait_q  <= (vm.req && !vm_gnt_i) ? vm_wait_q + 4'd1 : '0;
      vm_reads_q <= vm_reads_q + 4'(vm.req && vm_gnt_i && !vm.we) - 4'(vm_rvalid_i);
      vm_rwait_q <= (vm_reads_q != '0 && !vm_rvalid_i) ? vm_rwait_q + 4'd1 : '0;
    end
  end

  always_comb begin
    assume (!vm_gnt_i || vm.req);
    assume (vm_wait_q < 4'(WAIT_MAX) || !vm.req || vm_gnt_i);
    assume (!vm_rvalid_i || vm_reads_q != '0);
    assume (vm_rwait_q < 4'(WAIT_MAX) || vm_reads_q == '0 || vm_rvalid_i);
    assume (vm_reads_q != '1);
  end

  // PROPERTIES
  // An accepted descriptor is well formed, finds room in its queue and a
  // running channel, and its window meets no live window of the other
  // channel and no context area.
  logic kern_rules_ok;
  logic host_rules_ok;

  assign kern_rules_ok = well_formed(kern_desc_q[1]) && !kern_clash && count_before[kern_ch] < 2'd2;
  assign host_rules_ok = well_formed(host_desc_q) && !host_clash
                         && count_before[host_channel_q] + 2'(kern_accept && kern_ch == host_channel_q) < 2'd2;

  if (CHECKS[0]) begin : g_accept
    a_kern_result_time: assert property (@(posedge clk_i) !rst_n || ctl.result_valid == kern_done);
    a_kern_accept_own: assert property (@(posedge clk_i) !rst_n || !kern_accept || kern_rules_ok);
    a_host_accept_own: assert property (@(posedge clk_i) !rst_n || !host_accept || host_rules_ok);
  end

  // The DMA keeps exactly the accepted descriptors that have not finished, so
  // a refused push leaves its queues and windows as they were.
  logic [CH-1:0] queue_match;

  always_comb begin
    for (int c = 0; c < CH; c++) begin
      queue_match[c] = u_dma.ch_count[c] == count_before[c];
      for (int s = 0; s < 2; s++) begin
        if (live_q[c][s]) begin
          logic found;
          found = 1'b0;
          for (int d = 0; d < 2; d++) begin
            if (u_dma.slot_valid[2*c + d] && 34'(u_dma.slot_lo[2*c + d]) == 34'(lo_q[c][s])
                && 34'(u_dma.slot_end[2*c + d]) == end_q[c][s]) begin
              found = 1'b1;
            end
          end
          queue_match[c] = queue_match[c] && found;
        end
      end
    end
  end

  if (CHECKS[1]) begin : g_queue
    a_queue_model: assert property (@(posedge clk_i) !rst_n || queue_match == '1);
    a_finish_live: assert property (@(posedge clk_i) !rst_n || (finish & ~{live_q[1] != '0, live_q[0] != '0}) == '0);
    a_idle_channels: assert property (@(posedge clk_i) !rst_n || u_dma.slot_valid[2*DMA_CHANNELS-1:2*CH] == '0);
  end

  // Every accepted descriptor finishes, with or without error, within the bound.
  logic too_old;

  always_comb begin
    too_old = 1'b0;
    for (int c = 0; c < CH; c++) begin
      for (int s = 0; s < 2; s++) begin
        if (live_q[c][s] && age_q[c][s] >= AGE_W'(FINISH_BOUND)) begin
          too_old = 1'b1;
        end
      end
    end
  end

  if (CHECKS[2]) begin : g_bound
    a_finish_bound: assert property (@(posedge clk_i) !rst_n || !too_old);
  end

  // REACHABILITY
  c_kern_accept: cover property (@(posedge clk_i) rst_n && kern_accept && kern_ch);
  c_host_accept: cover property (@(posedge clk_i) rst_n && host_accept && !host_channel_q);
  c_both_queues: cover property (@(posedge clk_i) rst_n && count_before[0] != '0 && count_before[1] != '0);
  c_overlap:     cover property (@(posedge clk_i) rst_n && irq.refused[1] && ctl.result == DMA_OVERLAP
                                 && end_q[0][0] < CTX_LO && live_q[0][0]);
  c_finish:      cover property (@(posedge clk_i) rst_n && finish[1]);

endmodule
