// Checker for pds_ctrl, bound into every instance.
module pds_ctrl_chk
  import pds_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   awvalid,
  input logic                   awready,
  input logic                   wvalid,
  input logic                   wready,
  input logic                   bvalid,
  input logic                   bready,
  input logic [1:0]             bresp,
  input logic                   arvalid,
  input logic                   arready,
  input logic                   rvalid,
  input logic                   rready,
  input logic [AXIL_DATA_W-1:0] rdata,
  input logic [1:0]             rresp,
  input logic                   irq_o,
  input logic [8:0]             irq_status,
  input logic [8:0]             irq_enable,
  input logic                   core_running,
  input logic                   core_halted,
  input logic                   active_slot,
  input logic                   run_start,
  input logic                   run_start_slot,
  input logic                   run_abort,
  input logic                   run_start_resume,
  input logic                   preempt_req,
  input logic                   preempted,
  input logic                   switch_hold,
  input logic                   ctx_save,
  input logic                   ctx_restore,
  input logic                   ctx_clear,
  input logic                   ctx_slot,
  input logic                   ctx_done,
  input logic                   progwr_req,
  input logic                   progwr_we,
  input logic                   progwr_bank,
  input pc_t                    progwr_addr,
  input word_t                  progwr_wdata,
  input logic                   progwr_ack,
  input logic                   regs_req,
  input logic                   vm_req,
  input logic                   vm_gnt,
  input logic                   vm_we,
  input vmaddr_t                vm_addr,
  input word_t                  vm_wdata,
  input logic [3:0]             vm_wstrb,
  input logic                   finish_error,
  input logic                   unmapped,
  input logic                   bank_refused
);

  // RESET
  a_quiet_in_reset: assert property (
    @(posedge clk_i)
    !rst_ni |-> !(awready || wready || arready || bvalid || rvalid)
  ) else $error("AXI4-Lite ready or valid during reset");

  a_requests_low_in_reset: assert property (
    @(posedge clk_i)
    !rst_ni |-> !(vm_req || progwr_req || regs_req)
  ) else $error("host window, program bank or DMA register request during reset");

  a_idle_after_reset: assert property (
    @(posedge clk_i)
    !rst_ni |=> !(core_running || core_halted)
  ) else $error("core running or halted in the first cycle after reset");

  // ONE TRANSACTION AT A TIME
  logic write_open;
  logic read_open;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        write_open <= 1'b1;
      end else if (bvalid && bready) begin
        write_open <= 1'b0;
      end
      if (arvalid && arready) begin
        read_open <= 1'b1;
      end else if (rvalid && rready) begin
        read_open <= 1'b0;
      end
    end
  end

  a_aw_with_w: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    awready == wready
  ) else $error("awready and wready differ");

  a_write_taken_whole: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    awready |-> awvalid && wvalid
  ) else $error("write address taken without its data");

  a_no_second_accept: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (awready || arready) |-> !(write_open || read_open) && !(awready && arready)
  ) else $error("address accepted while a transaction is open");

  a_bvalid_after_write: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    bvalid |-> write_open
  ) else $error("write response without a write");

  a_rvalid_after_read: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rvalid |-> read_open
  ) else $error("read response without a read");

  // RESPONSE HANDSHAKES
  pds_hs_chk #(
    .WIDTH (2)
  ) u_b_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (bvalid),
    .ready_i (bready),
    .data_i  (bresp)
  );

  pds_hs_chk #(
    .WIDTH (AXIL_DATA_W + 2)
  ) u_r_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (rvalid),
    .ready_i (rready),
    .data_i  ({rdata, rresp})
  );

  // NEIGHBOUR HANDSHAKES
  pds_hs_chk #(
    .WIDTH (1 + 1 + PC_W + XLEN)
  ) u_progwr_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (progwr_req),
    .ready_i (progwr_ack),
    .data_i  ({progwr_we, progwr_bank, progwr_addr, progwr_wdata})
  );

  pds_hs_chk #(
    .WIDTH (1 + VM_ADDR_W + XLEN + 4)
  ) u_vm_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (vm_req),
    .ready_i (vm_gnt),
    .data_i  ({vm_we, vm_addr, vm_wdata, vm_wstrb})
  );

  a_regs_req_pulse: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    regs_req |=> !regs_req
  ) else $error("DMA register request longer than one cycle");

  // INTERRUPT LEVEL
  a_irq_level: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    irq_o == |(irq_status & irq_enable)
  ) else $error("irq_o %b, status %b enable %b", irq_o, irq_status, irq_enable);

  // RUN CONTROL
  a_running_bank_untouched: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    progwr_req |-> !((core_running || core_halted) && progwr_bank == active_slot)
  ) else $error("program bank %0d accessed while its kernel is running", progwr_bank);

  a_start_when_idle: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    run_start |-> !(core_running || core_halted)
  ) else $error("start while the core is not idle");

  a_start_bank_quiet: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    run_start |-> !(progwr_req && progwr_bank == run_start_slot)
  ) else $error("start of slot %0d during a program write to its bank", run_start_slot);

  a_abort_when_halted: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    run_abort |-> core_halted
  ) else $error("abort while not halted");

  // LAUNCH AND SWITCH
  // Every start follows a restore or a clear of the slot it starts, done
  // with no context command left open, and a save is of the running slot.
  logic ctx_open;
  logic loaded;
  logic load_slot;
  logic load_resume;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_open    <= 1'b0;
      loaded      <= 1'b0;
      load_slot   <= 1'b0;
      load_resume <= 1'b0;
    end else begin
      if (ctx_save || ctx_restore || ctx_clear) begin
        ctx_open <= 1'b1;
      end else if (ctx_done) begin
        ctx_open <= 1'b0;
      end
      if (ctx_restore || ctx_clear) begin
        loaded      <= 1'b0;
        load_slot   <= ctx_slot;
        load_resume <= ctx_restore;
      end else if (ctx_done && ctx_open) begin
        loaded <= 1'b1;
      end
      if (run_start) begin
        loaded <= 1'b0;
      end
    end
  end

  a_start_after_load: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    run_start |-> loaded && !ctx_open && run_start_slot == load_slot && run_start_resume == load_resume
  ) else $error("start of slot %0d without a finished restore or clear of it", run_start_slot);

  a_save_running_slot: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_save |-> ctx_slot == active_slot && !core_halted
  ) else $error("save of slot %0d while slot %0d was stopped", ctx_slot, active_slot);

  a_commands_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (ctx_save || ctx_restore || ctx_clear || preempt_req) |-> switch_hold
  ) else $error("context command or preemption request without the switch hold");

  a_preempted_asked: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    preempted |-> preempt_req
  ) else $error("core stopped for a switch nobody asked for");

  // COVER POINTS
  c_slverr_unmapped: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    finish_error && unmapped
  );

  c_slverr_bank: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    finish_error && bank_refused
  );

endmodule

bind pds_ctrl pds_ctrl_chk u_pds_ctrl_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .awvalid      (s_axil_awvalid),
  .awready      (s_axil_awready),
  .wvalid       (s_axil_wvalid),
  .wready       (s_axil_wready),
  .bvalid       (s_axil_bvalid),
  .bready       (s_axil_bready),
  .bresp        (s_axil_bresp),
  .arvalid      (s_axil_arvalid),
  .arready      (s_axil_arready),
  .rvalid       (s_axil_rvalid),
  .rready       (s_axil_rready),
  .rdata        (s_axil_rdata),
  .rresp        (s_axil_rresp),
  .irq_o        (irq_o),
  .irq_status   (irq_status_q),
  .irq_enable   (irq_enable_q),
  .core_running (run.running),
  .core_halted  (run.halted),
  .active_slot  (run.active_slot),
  .run_start    (run.start),
  .run_start_slot (run.start_slot),
  .run_abort    (run.abort),
  .run_start_resume (run.start_resume),
  .preempt_req  (run.preempt_req),
  .preempted    (run.preempted),
  .switch_hold  (switch_hold_o),
  .ctx_save     (ctx_save_o),
  .ctx_restore  (ctx_restore_o),
  .ctx_clear    (ctx_clear_o),
  .ctx_slot     (ctx_slot_o),
  .ctx_done     (ctx_done_i),
  .progwr_req   (progwr.req),
  .progwr_we    (progwr.we),
  .progwr_bank  (progwr.bank),
  .progwr_addr  (progwr.addr),
  .progwr_wdata (progwr.wdata),
  .progwr_ack   (progwr.ack),
  .regs_req     (dma_regs.req),
  .vm_req       (vm.req),
  .vm_gnt       (vm.gnt),
  .vm_we        (vm.we),
  .vm_addr      (vm.addr),
  .vm_wdata     (vm.wdata),
  .vm_wstrb     (vm.wstrb),
  .finish_error (host_error),
  .unmapped     (unmapped),
  .bank_refused (host_refused)
);
