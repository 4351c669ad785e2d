// Checker for pds_dma, bound into every instance.
module pds_dma_chk
  import pds_pkg::*;
(
  input logic                           clk_i,
  input logic                           rst_ni,

  input logic                           awvalid,
  input logic                           awready,
  input logic [AXI_ID_W-1:0]            awid,
  input logic [AXI_ADDR_W-1:0]          awaddr,
  input logic [7:0]                     awlen,
  input logic                           wvalid,
  input logic                           wready,
  input logic [AXI_DATA_W-1:0]          wdata,
  input logic                           wlast,
  input logic                           bvalid,
  input logic                           bready,
  input logic [AXI_ID_W-1:0]            bid,
  input logic                           arvalid,
  input logic                           arready,
  input logic [AXI_ID_W-1:0]            arid,
  input logic [AXI_ADDR_W-1:0]          araddr,
  input logic [7:0]                     arlen,
  input logic                           rvalid,
  input logic                           rready,
  input logic [AXI_ID_W-1:0]            rid,
  input logic                           rlast,

  input logic                           vm_req,
  input logic                           vm_gnt,
  input logic                           vm_we,
  input vmaddr_t                        vm_addr,

  input logic                           regs_req,
  input logic                           regs_we,
  input logic [9:0]                     regs_addr,
  input logic                           regs_ack,
  input logic                           regs_err,
  input logic                           regs_mapped,
  input logic [2*DMA_CHANNELS-1:0]      slot_valid,
  input vmaddr_t [2*DMA_CHANNELS-1:0]   slot_lo,
  input logic [2*DMA_CHANNELS-1:0][VM_ADDR_W:0] slot_end,
  input logic                           quiesce,
  input logic                           idle,
  input logic                           kern_check,
  input dma_result_e                    kern_result,
  input logic                           host_check,
  input dma_result_e                    host_result,

  input logic                           kern_go,
  input logic                           kern_calc,
  input logic                           stage_cfg_write,
  input logic                           ctx_stage_write,
  input logic                           ctx_clear,

  input logic [1:0]                     kern_channel,
  input word_t [6:0]                    kern_stage,
  input logic [VM_ADDR_W:0]             kern_end,
  input logic [1:0]                     host_channel,
  input word_t [6:0]                    host_stage,
  input logic [VM_ADDR_W:0]             host_end,
  input logic [DMA_CHANNELS-1:0][1:0]   count,
  input logic [DMA_CHANNELS-1:0]        stopped,
  input logic [2*DMA_CHANNELS-1:0]      slot_finish,
  input logic [DMA_CHANNELS-1:0]        burst_fire,
  input logic [DMA_CHANNELS-1:0]        burst_done
);

  localparam int unsigned MAX_OUTSTANDING = 4;

  // AXI HANDSHAKES
  pds_hs_chk #(
    .WIDTH (AXI_ID_W + AXI_ADDR_W + 8)
  ) u_aw_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (awvalid),
    .ready_i (awready),
    .data_i  ({awid, awaddr, awlen})
  );

  pds_hs_chk #(
    .WIDTH (AXI_DATA_W + 1)
  ) u_w_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (wvalid),
    .ready_i (wready),
    .data_i  ({wdata, wlast})
  );

  pds_hs_chk #(
    .WIDTH (AXI_ID_W + AXI_ADDR_W + 8)
  ) u_ar_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (arvalid),
    .ready_i (arready),
    .data_i  ({arid, araddr, arlen})
  );

  pds_hs_chk #(
    .WIDTH (1 + VM_ADDR_W)
  ) u_vm_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (vm_req),
    .ready_i (vm_gnt),
    .data_i  ({vm_we, vm_addr})
  );

  a_valid_low_in_reset: assert property (
    @(posedge clk_i)
    !rst_ni |-> !awvalid && !wvalid && !arvalid
  ) else $error("master valid during reset");

  a_vm_req_low_in_reset: assert property (
    @(posedge clk_i)
    !rst_ni |-> !vm_req
  ) else $error("vector-memory request during reset");

  // BURST SHAPE
  a_ar_no_4k_cross: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    arvalid |-> {1'b0, araddr[11:0]} + {1'b0, arlen, 4'h0} < 13'h1000
  ) else $error("read burst at %h, len %0d crosses 4 KiB", araddr, arlen);

  a_aw_no_4k_cross: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> {1'b0, awaddr[11:0]} + {1'b0, awlen, 4'h0} < 13'h1000
  ) else $error("write burst at %h, len %0d crosses 4 KiB", awaddr, awlen);

  a_burst_len: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (arvalid |-> arlen < 8'd16 && araddr[3:0] == '0 && arid < AXI_ID_W'(DMA_CHANNELS))
    and (awvalid |-> awlen < 8'd16 && awaddr[3:0] == '0 && awid < AXI_ID_W'(DMA_CHANNELS))
  ) else $error("burst length, alignment or ID out of range");

  // OUTSTANDING PER CHANNEL
  // A read is outstanding from AR to its last beat, a write from AW to B.
  int unsigned reads [DMA_CHANNELS];
  int unsigned writes [DMA_CHANNELS];
  int unsigned w_pending;
  logic        ar_fire;
  logic        r_done;
  logic        aw_fire;
  logic        b_fire;

  assign ar_fire = arvalid && arready;
  assign r_done  = rvalid && rready && rlast;
  assign aw_fire = awvalid && awready;
  assign b_fire  = bvalid && bready;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < DMA_CHANNELS; c++) begin
        reads[c]  <= 0;
        writes[c] <= 0;
      end
      w_pending <= 0;
    end else begin
      for (int c = 0; c < DMA_CHANNELS; c++) begin
        reads[c] <= reads[c] + ((ar_fire && arid == AXI_ID_W'(c)) ? 1 : 0)
                    - ((r_done && rid == AXI_ID_W'(c)) ? 1 : 0);
        writes[c] <= writes[c] + ((aw_fire && awid == AXI_ID_W'(c)) ? 1 : 0)
                     - ((b_fire && bid == AXI_ID_W'(c)) ? 1 : 0);
      end
      w_pending <= w_pending + (aw_fire ? 1 : 0) - ((wvalid && wready && wlast) ? 1 : 0);
    end
  end

  for (genvar c = 0; c < DMA_CHANNELS; c++) begin : g_outstanding
    a_read_limit: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      reads[c] <= MAX_OUTSTANDING
    ) else $error("channel %0d has %0d reads outstanding", c, reads[c]);

    a_write_limit: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      writes[c] <= MAX_OUTSTANDING
    ) else $error("channel %0d has %0d writes outstanding", c, writes[c]);
  end

  // W data never runs ahead of its AW.
  a_w_after_aw: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    wvalid |-> w_pending > 0 || aw_fire
  ) else $error("W beat with no AW before it");

  // IDLE AND QUIESCE
  logic any_outstanding;

  always_comb begin
    any_outstanding = 1'b0;
    for (int c = 0; c < DMA_CHANNELS; c++) begin
      if (reads[c] != 0 || writes[c] != 0) begin
        any_outstanding = 1'b1;
      end
    end
  end

  a_idle_means_idle: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    idle |-> !any_outstanding && !arvalid && !awvalid && !wvalid
  ) else $error("IDLE with AXI traffic outstanding");

  // Only an address left waiting in the cycle before may be valid. A valid
  // in the cycle after a handshake is a new burst.
  a_quiesce_no_new_read: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    quiesce && $past(quiesce) && $past(rst_ni) && !$past(arvalid && !arready) |-> !arvalid
  ) else $error("read burst started while quiesced");

  a_quiesce_no_new_write: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    quiesce && $past(quiesce) && $past(rst_ni) && !$past(awvalid && !awready) |-> !awvalid
  ) else $error("write burst started while quiesced");

  // The reset procedure reads IDLE once, so under QUIESCE it must not fall again.
  a_quiesce_idle_holds: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    quiesce && $past(quiesce && idle && rst_ni) |-> idle
  ) else $error("IDLE fell while quiesced");

  // OWNERSHIP
  // Accepted windows of different channels never overlap.
  for (genvar a = 0; a < 2 * DMA_CHANNELS; a++) begin : g_own_a
    for (genvar b = a + 1; b < 2 * DMA_CHANNELS; b++) begin : g_own_b
      if ((a >> 1) != (b >> 1)) begin : g_other
        a_exclusive: assert property (
          @(posedge clk_i) disable iff (!rst_ni)
          slot_valid[a] && slot_valid[b]
          |-> (VM_ADDR_W+1)'(slot_lo[a]) >= slot_end[b] || (VM_ADDR_W+1)'(slot_lo[b]) >= slot_end[a]
        ) else $error("slots %0d and %0d own overlapping windows", a, b);
      end
    end
  end

  // PUSH RULES
  // The window of a pushed descriptor, from its fields as the specification
  // gives it, half open and 34 bits wide so that nothing wraps.
  localparam logic [33:0] CTX_LO = 34'(CTX_AREA0_BASE);
  localparam logic [33:0] VM_END = 34'h4_0000;

  // The rules read only some bits of each field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [33:0] window_end(word_t [6:0] desc);
    return 34'(desc[1][VM_ADDR_W-1:0]) + 34'(desc[3][15:0] - 16'd1) * 34'(desc[5][15:0]) + 34'(desc[2][15:0]);
  endfunction

  function automatic logic well_formed(word_t [6:0] desc);
    return desc[0][3:0] == '0 && desc[1][3:0] == '0 && desc[2][3:0] == '0 && desc[4][3:0] == '0
           && desc[5][3:0] == '0 && desc[2][15:0] != '0 && desc[3][15:0] != '0
           && desc[1][31:VM_ADDR_W] == '0 && desc[2][31:16] == '0 && desc[3][31:16] == '0
           && desc[4][31:16] == '0 && desc[5][31:16] == '0 && window_end(desc) <= VM_END;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic        kern_accept;
  logic        host_accept;
  logic [33:0] kern_window_end;
  logic [33:0] host_window_end;
  logic        kern_clash;
  logic        host_clash;

  assign kern_accept     = kern_check && kern_result == DMA_OK;
  assign host_accept     = host_check && host_result == DMA_OK;
  assign kern_window_end = window_end(kern_stage);
  assign host_window_end = window_end(host_stage);

  always_comb begin
    kern_clash = kern_window_end > CTX_LO;
    host_clash = host_window_end > CTX_LO;
    for (int s = 0; s < 2 * DMA_CHANNELS; s++) begin
      if (slot_valid[s] && 2'(s >> 1) != kern_channel && 34'(kern_stage[1][VM_ADDR_W-1:0]) < 34'(slot_end[s])
          && 34'(slot_lo[s]) < kern_window_end) begin
        kern_clash = 1'b1;
      end
      if (slot_valid[s] && 2'(s >> 1) != host_channel && 34'(host_stage[1][VM_ADDR_W-1:0]) < 34'(slot_end[s])
          && 34'(slot_lo[s]) < host_window_end) begin
        host_clash = 1'b1;
      end
    end
    if (kern_accept && kern_channel != host_channel
        && 34'(kern_stage[1][VM_ADDR_W-1:0]) < host_window_end
        && 34'(host_stage[1][VM_ADDR_W-1:0]) < kern_window_end) begin
      host_clash = 1'b1;
    end
  end

  // An accepted descriptor is well formed, finds room on a running channel,
  // and its window meets no live window of another channel and no context
  // area. The end kept for it is the end of that window.
  a_kern_accept_own: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    kern_accept |-> well_formed(kern_stage) && !kern_clash && count[kern_channel] < 2'd2 && !stopped[kern_channel]
                    && 34'(kern_end) == kern_window_end
  ) else $error("dma.go on channel %0d accepted against the push rules", kern_channel);

  a_host_accept_own: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    host_accept |-> well_formed(host_stage) && !host_clash && !stopped[host_channel]
                    && count[host_channel] + 2'(kern_accept && kern_channel == host_channel) < 2'd2
                    && 34'(host_end) == host_window_end
  ) else $error("host push on channel %0d accepted against the push rules", host_channel);

  // A channel's queue changes only by an accepted push or a finish, so a
  // refused push leaves every slot and window as it was.
  for (genvar s = 0; s < 2 * DMA_CHANNELS; s++) begin : g_queue
    logic               pushed;
    logic               held_q;         // previous cycle, after reset, without a push
    logic               kept_q;         // valid and not finishing in the previous cycle
    vmaddr_t            lo_q;
    logic [VM_ADDR_W:0] end_q;

    assign pushed = (kern_accept && kern_channel == 2'(s >> 1)) || (host_accept && host_channel == 2'(s >> 1));

    always_ff @(posedge clk_i) begin
      held_q <= rst_ni && !pushed;
      kept_q <= slot_valid[s] && !slot_finish[s];
      lo_q   <= slot_lo[s];
      end_q  <= slot_end[s];
    end

    a_queue_model: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      held_q |-> slot_valid[s] == kept_q && (!kept_q || (slot_lo[s] == lo_q && slot_end[s] == end_q))
    ) else $error("slot %0d changed without an accepted push", s);

    a_finish_live: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      slot_finish[s] |-> slot_valid[s]
    ) else $error("slot %0d finished while empty", s);
  end

  // PROGRESS
  // While a descriptor is held and QUIESCE is off, some channel starts a
  // burst, completes one or finishes a descriptor at least once in
  // FINISH_WAIT cycles. The test memories answer far sooner.
  localparam int unsigned FINISH_WAIT = 4096;

  int unsigned stall;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || slot_valid == '0 || quiesce || burst_fire != '0 || burst_done != '0 || slot_finish != '0) begin
      stall <= 0;
    end else begin
      stall <= stall + 1;
    end
  end

  a_finish_bound: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    stall < FINISH_WAIT
  ) else $error("DMA holds descriptors without progress for %0d cycles", stall);

  // REGISTER BUS
  // The host window sizes are recomputed in the cycle after a staging write,
  // which relies on requests being at least two cycles apart.
  a_regbus_spacing: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    regs_req |=> !regs_req
  ) else $error("register requests in back-to-back cycles");

  // Host control reads the kind of an error from the decode of the address
  // it still holds at the ack, so an error at a mapped offset must be a push.
  a_regbus_addr_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    regs_req |=> $stable(regs_addr)
  ) else $error("register address changed before the ack");

  a_regbus_mapped_error: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    regs_ack && regs_err && regs_mapped |-> $past(regs_we && regs_addr[9:8] == 2'b00 && regs_addr[5:0] == 6'h1C)
  ) else $error("error at a mapped offset %h that is not a push", regs_addr);

  c_regbus_refused_push: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    regs_ack && regs_err && regs_mapped
  );

  c_regbus_unmapped: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    regs_ack && regs_err && !regs_mapped
  );

  // COVER POINTS
  // Push results from dma.go and from the host count alike.
  // Coverage in Verilator merges the cover points of a generate loop into one, so
  // every value has a line of its own here.
`define PDS_COVER_PUSH(code) \
  c_``code: cover property (@(posedge clk_i) disable iff (!rst_ni) \
    (kern_check && kern_result == code) || (host_check && host_result == code));
  `PDS_COVER_PUSH(DMA_OK)
  `PDS_COVER_PUSH(DMA_QFULL)
  `PDS_COVER_PUSH(DMA_OVERLAP)
  `PDS_COVER_PUSH(DMA_ALIGN)
  `PDS_COVER_PUSH(DMA_CHAN_ERR)
`undef PDS_COVER_PUSH

  c_quiesce_idle: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    quiesce && idle && $past(quiesce && !idle)
  );

  // KERNEL STAGING CONTEXT
  // A restore or clear of the staging comes only before the kernel's first
  // bundle, so no cfg write or dma.go of a kernel can meet it.
  a_ctx_stage_alone: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (ctx_stage_write || ctx_clear) |-> !stage_cfg_write && !kern_go && !kern_calc
  ) else $error("kernel staging restored or cleared under a cfg write or dma.go");

endmodule

bind pds_dma pds_dma_chk u_pds_dma_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .awvalid    (m_axi_awvalid),
  .awready    (m_axi_awready),
  .awid       (m_axi_awid),
  .awaddr     (m_axi_awaddr),
  .awlen      (m_axi_awlen),
  .wvalid     (m_axi_wvalid),
  .wready     (m_axi_wready),
  .wdata      (m_axi_wdata),
  .wlast      (m_axi_wlast),
  .bvalid     (m_axi_bvalid),
  .bready     (m_axi_bready),
  .bid        (m_axi_bid),
  .arvalid    (m_axi_arvalid),
  .arready    (m_axi_arready),
  .arid       (m_axi_arid),
  .araddr     (m_axi_araddr),
  .arlen      (m_axi_arlen),
  .rvalid     (m_axi_rvalid),
  .rready     (m_axi_rready),
  .rid        (m_axi_rid),
  .rlast      (m_axi_rlast),
  .vm_req     (vm.req),
  .vm_gnt     (vm.gnt),
  .vm_we      (vm.we),
  .vm_addr    (vm.addr),
  .regs_req   (regs.req),
  .regs_we    (regs.we),
  .regs_addr  (regs.addr),
  .regs_ack   (regs.ack),
  .regs_err   (regs.err),
  .regs_mapped (regs.mapped),
  .slot_valid (slot_valid),
  .slot_lo    (slot_lo),
  .slot_end   (slot_end),
  .quiesce    (quiesce_q),
  .idle       (dma_idle),
  .kern_check  (kern_check_q),
  .kern_result (kern_result),
  .host_check  (host_check_q),
  .host_result (host_result),
  .kern_go         (ctl.go),
  .kern_calc       (kern_calc_q),
  .stage_cfg_write (cfg.wr_en && cfg.wr_group == CFG_GRP_DMA),
  .ctx_stage_write (ctx_stage_wr),
  .ctx_clear       (ctx_req_i.clear),
  .kern_channel    (kern_check_channel_q),
  .kern_stage      (kern_check_stage_q),
  .kern_end        (kern_end),
  .host_channel    (host_check_channel_q),
  .host_stage      (host_check_stage),
  .host_end        (host_end),
  .count           (ch_count),
  .stopped         (ch_stopped),
  .slot_finish     (slot_finish),
  .burst_fire      (ch_burst_valid & ch_burst_ready),
  .burst_done      (ch_burst_done)
);
