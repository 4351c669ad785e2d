// Host control: control registers, interrupts, run control, kernel switch and shadow pages.
module pds_ctrl
  import pds_pkg::*;
  import pds_ctrl_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  /* verilator lint_off UNUSEDSIGNAL */ // the slave ignores prot
  input  logic [2:0]             s_axil_awprot,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                   s_axil_wvalid,
  output logic                   s_axil_wready,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic [3:0]             s_axil_wstrb,
  output logic                   s_axil_bvalid,
  input  logic                   s_axil_bready,
  output logic [1:0]             s_axil_bresp,
  input  logic                   s_axil_arvalid,
  output logic                   s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  /* verilator lint_off UNUSEDSIGNAL */ // the slave ignores prot
  input  logic [2:0]             s_axil_arprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [1:0]             s_axil_rresp,
  pds_runctl_if.ctrl             run,
  pds_progwr_if.ctrl             progwr,
  pds_vmport_if.client           vm,
  pds_regbus_if.master           dma_regs,
  pds_dbg_if.ctrl                dbg,
  pds_irq_if.ctrl                dma_irq,
  pds_cfg_load_if.ctrl           load_fp,
  pds_cfg_load_if.ctrl           load_stream,
  pds_cfg_load_if.ctrl           load_csr,
  pds_cfg_load_if.ctrl           load_jacc,
  input  logic                   commit_i,          // commit bundle executed with a true guard
  output logic                   commit_applied_o,  // pulse: the page of that commit is applied
  input  logic [NUM_STREAMS-1:0] stream_live_i,
  input  logic                   walk_live_i,
  input  logic                   walk_error_i,
  input  logic                   issue_i,           // a bundle issues
  input  logic                   csr_quiet_i,
  input  logic                   jacc_idle_i,
  output logic                   switch_hold_o,
  output logic                   jacc_flush_o,
  output logic                   jacc_rewind_o,

  // CONTEXT ENGINE
  output logic                   ctx_save_o,
  output logic                   ctx_restore_o,
  output logic                   ctx_clear_o,
  output logic                   ctx_slot_o,
  output pc_t                    ctx_save_pc_o,
  input  logic                   ctx_done_i,
  input  pc_t                    ctx_pc_i,

  output logic                   irq_o
);

  // HOST TRANSACTIONS
  logic [ADDR_W-1:0] host_addr;
  logic              host_write;
  logic [DATA_W-1:0] host_wdata;
  logic [3:0]        host_wstrb;
  logic              host_error;
  logic              prog_busy;
  logic              host_refused;
  logic              start_refused;
  logic              unmapped;
  logic [IRQ_W-1:0]  irq_clear;
  logic [ERR_W-1:0]  err_clear;
  logic              reg_write;
  logic              start_launch;
  logic              preempt_write;
  logic              next_write;
  logic              resume_pulse;
  logic              step_pulse;
  logic              abort_pulse;
  logic              halt_write;

  // CORE STATE
  // A kernel start that is being launched counts as running, so START and
  // NEXT see a busy core. A NEXT in the cycle of a done that starts the
  // queued slot must not name that slot again. The switch sequencer decides
  // which banks are refused.
  logic    core_active;
  logic    core_busy;
  logic    busy_slot;
  logic    faulted_q;
  logic    halted_prev_q;
  logic    next_queued;
  logic    next_slot;
  logic    switch_busy;
  logic    switch_stopping;
  logic    switch_slot;
  logic    switching;
  logic    switch_applying;
  logic    switch_done;
  logic    preempt_ok;
  logic [NUM_KSLOTS-1:0] image_valid;
  logic [NUM_KSLOTS-1:0] bank_refused;

  assign core_active = run.running || run.halted;
  assign core_busy   = core_active || switch_busy || (run.done && next_queued);
  assign busy_slot   = switch_busy ? switch_slot : (run.done && next_queued) ? next_slot : run.active_slot;

  // CONTROL REGISTERS
  pc_t  [NUM_KSLOTS-1:0]  entry_q;
  logic [IRQ_W-1:0]       irq_status_q;
  logic [IRQ_W-1:0]       irq_enable_q;
  logic [ERR_W-1:0]       err_status_q;
  pc_t                    fault_pc_q;
  logic [ADDR_W-1:0]      refused_addr_q;
  logic [NUM_BP-1:0]      bp_en_q;
  pc_t  [NUM_BP-1:0]      bp_pc_q;

  logic [7:0]             reg_offset;
  logic                   reg_mapped;
  logic [DATA_W-1:0]      reg_rdata;
  logic [DATA_W-1:0]      reg_wvalue;

  assign reg_offset = host_addr[7:0] & 8'hFC;

  always_comb begin
    reg_mapped = 1'b1;
    reg_rdata  = '0;
    unique case (reg_offset)
      REG_ID:           reg_rdata = ID_VALUE;
      REG_VERSION:      reg_rdata = VERSION_VALUE;
      REG_START:        reg_rdata = '0;
      REG_STATUS:       reg_rdata = {3'b000, run.pc, 12'h000, faulted_q, run.active_slot,
                                     run.halted, run.running};
      REG_ENTRY0:       reg_rdata = DATA_W'(entry_q[0]);
      REG_ENTRY1:       reg_rdata = DATA_W'(entry_q[1]);
      REG_NEXT:         reg_rdata = DATA_W'({next_queued, next_slot});
      REG_PREEMPT:      reg_rdata = '0;
      REG_CTX_STATUS:   reg_rdata = DATA_W'({switching, image_valid});
      REG_IRQ_STATUS:   reg_rdata = DATA_W'(irq_status_q);
      REG_IRQ_ENABLE:   reg_rdata = DATA_W'(irq_enable_q);
      REG_ERR_STATUS:   reg_rdata = DATA_W'(err_status_q);
      REG_FAULT_PC:     reg_rdata = DATA_W'(fault_pc_q);
      REG_REFUSED_ADDR: reg_rdata = DATA_W'(refused_addr_q);
      REG_DBG_CTRL:     reg_rdata = '0;
      default: begin
        if (reg_offset >= REG_BP0 && reg_offset <= REG_BP3) begin
          reg_rdata[BP_EN_BIT]  = bp_en_q[reg_offset[3:2]];
          reg_rdata[PC_W-1:0]   = bp_pc_q[reg_offset[3:2]];
        end else begin
          reg_mapped = 1'b0;
        end
      end
    endcase
  end

  // Byte-merged value of a write to a read-write control register
  logic [DATA_W-1:0] wmask;

  assign wmask      = {{8{host_wstrb[3]}}, {8{host_wstrb[2]}}, {8{host_wstrb[1]}}, {8{host_wstrb[0]}}};
  assign reg_wvalue = (reg_rdata & ~wmask) | (host_wdata & wmask);

  // SHADOW PAGES
  logic  page_req;
  logic  page_unmapped;
  logic  page_refused_armed;
  logic  page_refused_live;
  word_t page_rdata;
  logic  apply_req;
  logic  apply_slot;
  logic  apply_done;
  logic  apply_refused;


  // HOST SLAVE
  pds_ctrl_host u_host (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .progwr               (progwr),
    .vm                   (vm),
    .dma_regs             (dma_regs),
    .dbg                  (dbg),
    .core_active_i        (core_active),
    .core_busy_i          (core_busy),
    .busy_slot_i          (busy_slot),
    .bank_refused_i       (bank_refused),
    .preempt_ok_i         (preempt_ok),
    .switch_stopping_i    (switch_stopping),
    .halted_i             (run.halted),
    .faulted_i            (faulted_q),
    .loop_state_i         (run.loop_state),
    .reg_mapped_i         (reg_mapped),
    .reg_rdata_i          (reg_rdata),
    .page_req_o           (page_req),
    .page_unmapped_i      (page_unmapped),
    .page_refused_armed_i (page_refused_armed),
    .page_refused_live_i  (page_refused_live),
    .page_rdata_i         (page_rdata),
    .addr_o               (host_addr),
    .is_write_o           (host_write),
    .wdata_o              (host_wdata),
    .wstrb_o              (host_wstrb),
    .reg_write_o          (reg_write),
    .irq_clear_o          (irq_clear),
    .err_clear_o          (err_clear),
    .host_refused_o       (host_refused),
    .start_refused_o      (start_refused),
    .unmapped_o           (unmapped),
    .error_o              (host_error),
    .start_launch_o       (start_launch),
    .preempt_write_o      (preempt_write),
    .next_write_o         (next_write),
    .resume_pulse_o       (resume_pulse),
    .step_pulse_o         (step_pulse),
    .abort_pulse_o        (abort_pulse),
    .halt_write_o         (halt_write),
    .prog_busy_o          (prog_busy)
  );

  // RUN CONTROL
  logic halted_rise;

  assign halted_rise = run.halted && !halted_prev_q && !faulted_q && !run.fault;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      faulted_q     <= 1'b0;
      halted_prev_q <= 1'b0;
    end else begin
      halted_prev_q <= run.halted;

      if (run.fault) begin
        faulted_q <= 1'b1;
      end else if (run.start || abort_pulse) begin
        faulted_q <= 1'b0;
      end
    end
  end

  // KERNEL LAUNCH AND SWITCH
  logic switch_apply_req;
  logic switch_apply_slot;

  pds_ctrl_switch u_switch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_launch),
    .start_slot_i   (host_wdata[START_SLOT]),
    .start_fresh_i  (host_wdata[START_FRESH]),
    .preempt_i      (preempt_write),
    .preempt_ok_o   (preempt_ok),
    .next_write_i   (next_write),
    .next_queued_i  (host_wdata[NEXT_QUEUED]),
    .next_slot_i    (host_wdata[NEXT_SLOT]),
    .abort_i        (abort_pulse),
    .halt_write_i   (halt_write),
    .entry_i        (entry_q),
    .prog_busy_i    (prog_busy),
    .prog_bank_i    (host_addr[BANK_BIT]),
    .running_i      (run.running),
    .halted_i       (run.halted),
    .active_slot_i  (run.active_slot),
    .pc_i           (run.pc),
    .done_i         (run.done),
    .fault_i        (run.fault),
    .preempted_i    (run.preempted),
    .issue_i        (issue_i),
    .preempt_req_o  (run.preempt_req),
    .halt_req_o     (run.halt_req),
    .start_o        (run.start),
    .start_slot_o   (run.start_slot),
    .start_pc_o     (run.start_pc),
    .start_resume_o (run.start_resume),
    .csr_quiet_i    (csr_quiet_i),
    .jacc_idle_i    (jacc_idle_i),
    .switch_hold_o  (switch_hold_o),
    .jacc_flush_o   (jacc_flush_o),
    .jacc_rewind_o  (jacc_rewind_o),
    .ctx_save_o     (ctx_save_o),
    .ctx_restore_o  (ctx_restore_o),
    .ctx_clear_o    (ctx_clear_o),
    .ctx_slot_o     (ctx_slot_o),
    .ctx_save_pc_o  (ctx_save_pc_o),
    .ctx_done_i     (ctx_done_i),
    .ctx_pc_i       (ctx_pc_i),
    .apply_req_o    (switch_apply_req),
    .apply_slot_o   (switch_apply_slot),
    .apply_done_i   (apply_done),
    .busy_o         (switch_busy),
    .stopping_o     (switch_stopping),
    .busy_slot_o    (switch_slot),
    .applying_o     (switch_applying),
    .switching_o    (switching),
    .image_valid_o  (image_valid),
    .next_queued_o  (next_queued),
    .next_slot_o    (next_slot),
    .switch_done_o  (switch_done),
    .bank_busy_o    (bank_refused)
  );

  assign run.resume     = resume_pulse;
  assign run.step       = step_pulse;
  assign run.abort      = abort_pulse;
  assign run.bp_en      = bp_en_q;
  assign run.bp_pc      = bp_pc_q;

  // PAGE STORAGE AND APPLY
  // The kernel's commit and a launch never overlap: issue is held after a
  // commit until its page is applied, and a launch needs the kernel stopped.
  assign apply_req        = commit_i || switch_apply_req;
  assign apply_slot       = commit_i ? run.active_slot : switch_apply_slot;
  assign commit_applied_o = apply_done && !switch_applying;

  pds_ctrl_page u_page (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .host_req_i           (page_req),
    .host_write_i         (host_write),
    .host_offset_i        (host_addr[14:2]),
    .host_wdata_i         (host_wdata),
    .host_wstrb_i         (host_wstrb),
    .host_unmapped_o      (page_unmapped),
    .host_refused_armed_o (page_refused_armed),
    .host_refused_live_o  (page_refused_live),
    .host_rdata_o         (page_rdata),
    .core_active_i        (core_active),
    .active_slot_i        (run.active_slot),
    .stream_live_i        (stream_live_i),
    .walk_live_i          (walk_live_i),
    .apply_req_i          (apply_req),
    .apply_slot_i         (apply_slot),
    .apply_done_o         (apply_done),
    .apply_refused_o      (apply_refused),
    .load_fp              (load_fp),
    .load_stream          (load_stream),
    .load_csr             (load_csr),
    .load_jacc            (load_jacc)
  );

  // READ-WRITE REGISTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_q      <= '0;
      irq_enable_q <= '0;
      bp_en_q      <= '0;
      bp_pc_q      <= '0;
    end else if (reg_write) begin
      unique case (reg_offset)
        REG_ENTRY0:     entry_q[0]   <= reg_wvalue[PC_W-1:0];
        REG_ENTRY1:     entry_q[1]   <= reg_wvalue[PC_W-1:0];
        REG_IRQ_ENABLE: irq_enable_q <= reg_wvalue[IRQ_W-1:0];
        default: begin
          if (reg_offset >= REG_BP0 && reg_offset <= REG_BP3) begin
            bp_en_q[reg_offset[3:2]] <= reg_wvalue[BP_EN_BIT];
            bp_pc_q[reg_offset[3:2]] <= reg_wvalue[PC_W-1:0];
          end
        end
      endcase
    end
  end

  // STATUS REGISTERS
  // A status event in the cycle of a W1C clear is kept.
  logic [IRQ_W-1:0] irq_event;
  logic [ERR_W-1:0] err_event;
  logic [IRQ_W-1:0] irq_status_next;
  logic [IRQ_W-1:0] irq_enable_next;

  assign irq_event[IRQ_DONE]        = run.done;
  assign irq_event[IRQ_FAULT]       = run.fault;
  assign irq_event[IRQ_HALTED]      = halted_rise;
  assign irq_event[IRQ_REFUSED]     = host_refused || page_refused_armed || page_refused_live || apply_refused;
  assign irq_event[IRQ_DMA_DONE]    = |dma_irq.done;
  assign irq_event[IRQ_DMA_ERROR]   = |dma_irq.error;
  assign irq_event[IRQ_DMA_REFUSED] = |dma_irq.refused;
  assign irq_event[IRQ_WALK_ERROR]  = walk_error_i;
  assign irq_event[IRQ_SWITCH_DONE] = switch_done;

  always_comb begin
    err_event                 = '0;
    err_event[ERR_BANK]       = host_refused;
    err_event[ERR_START_BUSY] = start_refused;
    err_event[ERR_UNMAPPED]   = unmapped;
    err_event[ERR_PAGE_ARMED] = page_refused_armed;
    err_event[ERR_LIVE]       = page_refused_live || apply_refused;
  end

  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_next = (reg_write && reg_offset == REG_IRQ_ENABLE) ? reg_wvalue[IRQ_W-1:0] : irq_enable_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q   <= '0;
      err_status_q   <= '0;
      fault_pc_q     <= '0;
      refused_addr_q <= '0;
      irq_o          <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_o        <= |(irq_status_next & irq_enable_next);

      err_status_q <= ((err_status_q & ~err_clear) | err_event) & ERR_MASK;
      if (run.fault) begin
        err_status_q[ERR_CAUSE_LSB +: 4] <= run.fault_cause;
        fault_pc_q                       <= run.fault_pc;
      end

      if (host_refused || page_refused_armed || page_refused_live) begin
        refused_addr_q <= host_addr;
      end
    end
  end

endmodule
