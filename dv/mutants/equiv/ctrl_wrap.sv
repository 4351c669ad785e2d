// Host control on plain ports, with the checks that the survivor proofs of host control need.
module ctrl_wrap
  import pds_pkg::*;
#(
  parameter bit MASK_IDLE_RESPONSE = 1'b0,  // show the response fields only with their valid
  parameter bit MASK_READ_WRITES   = 1'b0   // show write data and strobes only with a write request
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // HOST BUS
  input  logic                            s_axil_awvalid,
  output logic                            s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]          s_axil_awaddr,
  input  logic [2:0]                      s_axil_awprot,
  input  logic                            s_axil_wvalid,
  output logic                            s_axil_wready,
  input  logic [AXIL_DATA_W-1:0]          s_axil_wdata,
  input  logic [3:0]                      s_axil_wstrb,
  output logic                            s_axil_bvalid,
  input  logic                            s_axil_bready,
  output logic [1:0]                      s_axil_bresp,
  input  logic                            s_axil_arvalid,
  output logic                            s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]          s_axil_araddr,
  input  logic [2:0]                      s_axil_arprot,
  output logic                            s_axil_rvalid,
  input  logic                            s_axil_rready,
  output logic [AXIL_DATA_W-1:0]          s_axil_rdata,
  output logic [1:0]                      s_axil_rresp,

  // RUN CONTROL
  output logic                            start_o,
  output logic                            start_slot_o,
  output pc_t                             start_pc_o,
  output logic                            halt_req_o,
  output logic                            resume_o,
  output logic                            step_o,
  output logic                            abort_o,
  output logic                            preempt_req_o,
  output logic                            start_resume_o,
  output logic [3:0]                      bp_en_o,
  output pc_t [3:0]                       bp_pc_o,
  input  logic                            running_i,
  input  logic                            halted_i,
  input  logic                            active_slot_i,
  input  pc_t                             pc_i,
  input  logic                            done_i,
  input  logic                            fault_i,
  input  fault_e                          fault_cause_i,
  input  pc_t                             fault_pc_i,
  input  logic                            bp_hit_i,
  input  logic                            preempted_i,
  input  loop_state_t [NUM_LOOPS-1:0]     loop_state_i,

  // PROGRAM BANKS, VECTOR MEMORY AND DMA REGISTERS
  output logic                            prog_req_o,
  output logic                            prog_we_o,
  output logic                            prog_bank_o,
  output pc_t                             prog_addr_o,
  output word_t                           prog_wdata_o,
  input  logic                            prog_ack_i,
  input  word_t                           prog_rdata_i,
  output logic                            vm_req_o,
  output logic                            vm_we_o,
  output vmaddr_t                         vm_addr_o,
  output logic [AXIL_DATA_W-1:0]          vm_wdata_o,
  output logic [AXIL_DATA_W/8-1:0]        vm_wstrb_o,
  input  logic                            vm_gnt_i,
  input  logic                            vm_rvalid_i,
  input  logic [AXIL_DATA_W-1:0]          vm_rdata_i,
  output logic                            dma_req_o,
  output logic                            dma_we_o,
  output logic [9:0]                      dma_addr_o,
  output word_t                           dma_wdata_o,
  input  logic                            dma_ack_i,
  input  logic                            dma_err_i,
  input  word_t                           dma_rdata_i,
  input  logic                            dma_mapped_i,
  input  logic                            dma_read_write_i,

  // DEBUG READS AND DMA INTERRUPTS
  output logic                            sreg_req_o,
  output ridx_t                           sreg_addr_o,
  input  word_t                           sreg_data_i,
  output logic                            vreg_req_o,
  output ridx_t                           vreg_addr_o,
  output logic [3:0]                      vreg_word_o,
  input  word_t                           vreg_data_i,
  output pidx_t                           preg_addr_o,
  input  pmask_t                          preg_data_i,
  input  logic [DMA_CHANNELS-1:0]         irq_done_i,
  input  logic [DMA_CHANNELS-1:0]         irq_error_i,
  input  logic [DMA_CHANNELS-1:0]         irq_refused_i,

  // PAGE LOADS
  output logic                            fp_load_o,
  output logic [1:0]                      fp_field_en_o,
  output word_t [1:0]                     fp_data_o,
  output logic [NUM_STREAMS-1:0]          stream_load_o,
  output logic [NUM_STREAMS-1:0][10:0]    stream_field_en_o,
  output word_t [NUM_STREAMS-1:0][10:0]   stream_data_o,
  output logic                            csr_load_o,
  output logic [5:0]                      csr_field_en_o,
  output word_t [5:0]                     csr_data_o,
  output logic                            jacc_load_o,
  output logic [1:0]                      jacc_field_en_o,
  output word_t [1:0]                     jacc_data_o,

  // CORE STATUS, SWITCHES AND INTERRUPT
  input  logic                            commit_i,
  output logic                            commit_applied_o,
  input  logic [NUM_STREAMS-1:0]          stream_live_i,
  input  logic                            walk_live_i,
  input  logic                            walk_error_i,
  input  logic                            issue_i,
  input  logic                            csr_quiet_i,
  input  logic                            jacc_idle_i,
  output logic                            switch_hold_o,
  output logic                            ctx_save_o,
  output logic                            ctx_restore_o,
  output logic                            ctx_clear_o,
  output logic                            ctx_slot_o,
  output pc_t                             ctx_save_pc_o,
  input  logic                            ctx_done_i,
  input  pc_t                             ctx_pc_i,
  output logic                            irq_o,

  output logic                            step_known_o,  // the host step register holds a named step
  output logic                            post_reset_o,  // first cycle after reset
  output logic                            halted_prev_o, // halted flag of the last cycle, after the first
  output logic [AXIL_DATA_W/8-1:0]        write_strb_o,  // strobes of the transaction while it is a write
  output logic                            merge_write_o  // a merge step belongs to a write
);

  localparam int unsigned NUM_STEPS = 12;   // members of the host step type of pds_ctrl_host
  localparam int unsigned HOST_EXEC = 3;    // ST_EXEC of the host state type

  pds_runctl_if  run ();
  pds_progwr_if  progwr ();
  pds_vmport_if #(
    .DATA_W (AXIL_DATA_W)
  ) vm ();
  pds_regbus_if  dma_regs ();
  pds_dbg_if     dbg ();
  pds_irq_if     dma_irq ();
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

  // INPUTS
  assign run.running     = running_i;
  assign run.halted      = halted_i;
  assign run.active_slot = active_slot_i;
  assign run.pc          = pc_i;
  assign run.done        = done_i;
  assign run.fault       = fault_i;
  assign run.fault_cause = fault_cause_i;
  assign run.fault_pc    = fault_pc_i;
  assign run.bp_hit      = bp_hit_i;
  assign run.preempted   = preempted_i;
  assign run.loop_state  = loop_state_i;

  assign progwr.ack   = prog_ack_i;
  assign progwr.rdata = prog_rdata_i;
  assign vm.gnt       = vm_gnt_i;
  assign vm.rvalid    = vm_rvalid_i;
  assign vm.rdata     = vm_rdata_i;
  assign dma_regs.ack        = dma_ack_i;
  assign dma_regs.err        = dma_err_i;
  assign dma_regs.rdata      = dma_rdata_i;
  assign dma_regs.mapped     = dma_mapped_i;
  assign dma_regs.read_write = dma_read_write_i;

  assign dbg.sreg_data = sreg_data_i;
  assign dbg.vreg_data = vreg_data_i;
  assign dbg.preg_data = preg_data_i;
  assign dma_irq.done    = irq_done_i;
  assign dma_irq.error   = irq_error_i;
  assign dma_irq.refused = irq_refused_i;

  // DUT
  logic [1:0]             bresp;
  logic [1:0]             rresp;
  logic [AXIL_DATA_W-1:0] rdata;

  pds_ctrl u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_awprot    (s_axil_awprot),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_arprot    (s_axil_arprot),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (rdata),
    .s_axil_rresp     (rresp),
    .run              (run),
    .progwr           (progwr),
    .vm               (vm),
    .dma_regs         (dma_regs),
    .dbg              (dbg),
    .dma_irq          (dma_irq),
    .load_fp          (load_fp),
    .load_stream      (load_stream),
    .load_csr         (load_csr),
    .load_jacc        (load_jacc),
    .commit_i         (commit_i),
    .commit_applied_o (commit_applied_o),
    .stream_live_i    (stream_live_i),
    .walk_live_i      (walk_live_i),
    .walk_error_i     (walk_error_i),
    .issue_i          (issue_i),
    .csr_quiet_i      (csr_quiet_i),
    .jacc_idle_i      (jacc_idle_i),
    .switch_hold_o    (switch_hold_o),
    .ctx_save_o       (ctx_save_o),
    .ctx_restore_o    (ctx_restore_o),
    .ctx_clear_o      (ctx_clear_o),
    .ctx_slot_o       (ctx_slot_o),
    .ctx_save_pc_o    (ctx_save_pc_o),
    .ctx_done_i       (ctx_done_i),
    .ctx_pc_i         (ctx_pc_i),
    .irq_o            (irq_o)
  );

  // OUTPUTS
  // The host samples a response only with its valid. The fields hold the last response in
  // between, and after reset whatever the registers took while reset was asserted.
  logic show_write;
  logic show_read;

  assign show_write   = !MASK_IDLE_RESPONSE || s_axil_bvalid;
  assign show_read    = !MASK_IDLE_RESPONSE || s_axil_rvalid;
  assign s_axil_bresp = show_write ? bresp : '0;
  assign s_axil_rresp = show_read ? rresp : '0;
  assign s_axil_rdata = show_read ? rdata : '0;

  logic post_reset_q;

  always_ff @(posedge clk_i) begin
    post_reset_q <= !rst_ni;
  end

  assign post_reset_o = post_reset_q;

  assign halt_req_o     = run.halt_req;
  assign start_o        = run.start;
  assign start_slot_o   = run.start_slot;
  assign start_pc_o     = run.start_pc;
  assign resume_o       = run.resume;
  assign step_o         = run.step;
  assign abort_o        = run.abort;
  assign preempt_req_o  = run.preempt_req;
  assign start_resume_o = run.start_resume;
  assign bp_en_o        = run.bp_en;
  assign bp_pc_o        = run.bp_pc;

  // Fetch, the DMA registers and the VLSU host port take write data and strobes
  // only with a write request.
  logic show_prog_wdata;
  logic show_dma_wdata;
  logic show_vm_wstrb;

  assign show_prog_wdata = !MASK_READ_WRITES || (progwr.req && progwr.we);
  assign show_dma_wdata  = !MASK_READ_WRITES || (dma_regs.req && dma_regs.we);
  assign show_vm_wstrb   = !MASK_READ_WRITES || (vm.req && vm.we);

  assign prog_req_o   = progwr.req;
  assign prog_we_o    = progwr.we;
  assign prog_bank_o  = progwr.bank;
  assign prog_addr_o  = progwr.addr;
  assign prog_wdata_o = show_prog_wdata ? progwr.wdata : '0;
  assign vm_req_o     = vm.req;
  assign vm_we_o      = vm.we;
  assign vm_addr_o    = vm.addr;
  assign vm_wdata_o   = vm.wdata;
  assign vm_wstrb_o   = show_vm_wstrb ? vm.wstrb : '0;
  assign dma_req_o    = dma_regs.req;
  assign dma_we_o     = dma_regs.we;
  assign dma_addr_o   = dma_regs.addr;
  assign dma_wdata_o  = show_dma_wdata ? dma_regs.wdata : '0;

  assign sreg_req_o  = dbg.sreg_req;
  assign sreg_addr_o = dbg.sreg_addr;
  assign vreg_req_o  = dbg.vreg_req;
  assign vreg_addr_o = dbg.vreg_addr;
  assign vreg_word_o = dbg.vreg_word;
  assign preg_addr_o = dbg.preg_addr;

  assign fp_load_o         = load_fp.load[0];
  assign fp_field_en_o     = load_fp.field_en[0];
  assign fp_data_o         = load_fp.data[0];
  assign stream_load_o     = load_stream.load;
  assign stream_field_en_o = load_stream.field_en;
  assign stream_data_o     = load_stream.data;
  assign csr_load_o        = load_csr.load[0];
  assign csr_field_en_o    = load_csr.field_en[0];
  assign csr_data_o        = load_csr.data[0];
  assign jacc_load_o       = load_jacc.load[0];
  assign jacc_field_en_o   = load_jacc.field_en[0];
  assign jacc_data_o       = load_jacc.data[0];

  // Yosys cannot name the enum members of the instance, so their count and the two values
  // used here are written out. A new step makes the step check fail rather than pass.
  assign step_known_o = int'(u_dut.u_host.step_q) < NUM_STEPS;

  // The halted flag of the last cycle is the reset value in the first cycle after reset.
  assign halted_prev_o = !post_reset_q && u_dut.halted_prev_q;

  assign write_strb_o  = u_dut.u_host.is_write_q ? u_dut.u_host.wstrb_q : '0;
  assign merge_write_o = !(int'(u_dut.u_host.state_q) == HOST_EXEC && u_dut.u_host.step_q != '0
                           && u_dut.u_host.merge_q) || u_dut.u_host.is_write_q;

endmodule
