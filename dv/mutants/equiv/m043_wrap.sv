// Host control and the DMA joined by their register bus, with every other port of both free.
module m043_wrap
  import pds_pkg::*;
  import pds_ctrl_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // HOST AXI4-LITE
  input  logic                    s_axil_awvalid,
  output logic                    s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]  s_axil_awaddr,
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
  output logic                    s_axil_rvalid,
  input  logic                    s_axil_rready,
  output logic [AXIL_DATA_W-1:0]  s_axil_rdata,
  output logic [1:0]              s_axil_rresp,

  // HOST CONTROL, OTHER PORTS
  output logic                    progwr_req_o,
  output logic                    progwr_we_o,
  output logic                    progwr_bank_o,
  output pc_t                     progwr_addr_o,
  output word_t                   progwr_wdata_o,
  input  logic                    progwr_ack_i,
  input  word_t                   progwr_rdata_i,
  output logic                    host_vm_req_o,
  output logic                    host_vm_we_o,
  output vmaddr_t                 host_vm_addr_o,
  output logic [31:0]             host_vm_wdata_o,
  output logic [3:0]              host_vm_wstrb_o,
  input  logic                    host_vm_gnt_i,
  input  logic                    host_vm_rvalid_i,
  input  logic [31:0]             host_vm_rdata_i,
  output logic                    dbg_sreg_req_o,
  output ridx_t                   dbg_sreg_addr_o,
  input  word_t                   dbg_sreg_data_i,
  output logic                    dbg_vreg_req_o,
  output ridx_t                   dbg_vreg_addr_o,
  output logic [3:0]              dbg_vreg_word_o,
  input  word_t                   dbg_vreg_data_i,
  output pidx_t                   dbg_preg_addr_o,
  input  pmask_t                  dbg_preg_data_i,
  input  logic                    core_active_i,
  input  logic                    core_busy_i,
  input  logic                    busy_slot_i,
  input  logic [NUM_KSLOTS-1:0]   bank_refused_i,
  input  logic                    preempt_ok_i,
  input  logic                    switch_stopping_i,
  input  logic                    halted_i,
  input  logic                    faulted_i,
  input  loop_state_t [NUM_LOOPS-1:0] loop_state_i,
  input  logic                    reg_mapped_i,
  input  logic [AXIL_DATA_W-1:0]  reg_rdata_i,
  output logic                    page_req_o,
  input  logic                    page_unmapped_i,
  input  logic                    page_refused_armed_i,
  input  logic                    page_refused_live_i,
  input  word_t                   page_rdata_i,
  output logic [AXIL_ADDR_W-1:0]  addr_o,
  output logic                    is_write_o,
  output logic [AXIL_DATA_W-1:0]  wdata_o,
  output logic [3:0]              wstrb_o,
  output logic                    reg_write_o,
  output logic [IRQ_W-1:0]        irq_clear_o,
  output logic [ERR_W-1:0]        err_clear_o,
  output logic                    host_refused_o,
  output logic                    start_refused_o,
  output logic                    unmapped_o,
  output logic                    error_o,
  output logic                    start_launch_o,
  output logic                    preempt_write_o,
  output logic                    next_write_o,
  output logic                    resume_pulse_o,
  output logic                    step_pulse_o,
  output logic                    abort_pulse_o,
  output logic                    halt_write_o,
  output logic                    prog_busy_o,

  // DMA, OTHER PORTS
  input  logic                    go_i,
  input  logic [1:0]              go_channel_i,
  output logic                    result_valid_o,
  output dma_result_e             result_o,
  output logic [DMA_CHANNELS-1:0] busy_o,
  output logic [DMA_CHANNELS-1:0] channel_error_o,
  input  logic                    cfg_wr_en_i,
  input  logic [4:0]              cfg_wr_group_i,
  input  logic [4:0]              cfg_wr_field_i,
  input  word_t                   cfg_wr_data_i,
  input  tag_t                    cfg_wr_tag_i,
  input  logic [4:0]              cfg_rd_group_i,
  input  logic [4:0]              cfg_rd_field_i,
  output word_t                   cfg_rd_data_o,
  output logic                    dma_vm_req_o,
  output logic                    dma_vm_we_o,
  output vmaddr_t                 dma_vm_addr_o,
  output logic [AXI_DATA_W-1:0]   dma_vm_wdata_o,
  output logic [AXI_DATA_W/8-1:0] dma_vm_wstrb_o,
  input  logic                    dma_vm_gnt_i,
  input  logic                    dma_vm_rvalid_i,
  input  logic [AXI_DATA_W-1:0]   dma_vm_rdata_i,
  output logic [DMA_CHANNELS-1:0] irq_done_o,
  output logic [DMA_CHANNELS-1:0] irq_error_o,
  output logic [DMA_CHANNELS-1:0] irq_refused_o,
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
  input  ctx_req_t                ctx_req_i,
  output ctx_row_t                ctx_rdata_o,

  output word_t                   dma_read_data_o
);

  localparam logic [3:0] HOST_STEP_REG_READ_WAIT = 4'd4;   // step_e of pds_ctrl_host

  pds_regbus_if dma_regs ();
  pds_progwr_if progwr ();
  pds_dbg_if    dbg ();
  pds_dmactl_if dmactl ();
  pds_cfg_if    cfg ();
  pds_irq_if    irq ();
  pds_vmport_if #(.DATA_W (AXIL_DATA_W)) vm_host ();
  pds_vmport_if #(.DATA_W (AXI_DATA_W))  vm_dma ();

  // FREE INPUTS
  assign progwr.ack       = progwr_ack_i;
  assign progwr.rdata     = progwr_rdata_i;
  assign vm_host.gnt      = host_vm_gnt_i;
  assign vm_host.rvalid   = host_vm_rvalid_i;
  assign vm_host.rdata    = host_vm_rdata_i;
  assign dbg.sreg_data    = dbg_sreg_data_i;
  assign dbg.vreg_data    = dbg_vreg_data_i;
  assign dbg.preg_data    = dbg_preg_data_i;
  assign dmactl.go        = go_i;
  assign dmactl.go_channel = go_channel_i;
  assign cfg.wr_en        = cfg_wr_en_i;
  assign cfg.wr_group     = cfg_wr_group_i;
  assign cfg.wr_field     = cfg_wr_field_i;
  assign cfg.wr_data      = cfg_wr_data_i;
  assign cfg.wr_tag       = cfg_wr_tag_i;
  assign cfg.rd_group     = cfg_rd_group_i;
  assign cfg.rd_field     = cfg_rd_field_i;
  assign vm_dma.gnt       = dma_vm_gnt_i;
  assign vm_dma.rvalid    = dma_vm_rvalid_i;
  assign vm_dma.rdata     = dma_vm_rdata_i;

  // OUTPUTS
  assign progwr_req_o     = progwr.req;
  assign progwr_we_o      = progwr.we;
  assign progwr_bank_o    = progwr.bank;
  assign progwr_addr_o    = progwr.addr;
  assign progwr_wdata_o   = progwr.wdata;
  assign host_vm_req_o    = vm_host.req;
  assign host_vm_we_o     = vm_host.we;
  assign host_vm_addr_o   = vm_host.addr;
  assign host_vm_wdata_o  = vm_host.wdata;
  assign host_vm_wstrb_o  = vm_host.wstrb;
  assign dbg_sreg_req_o   = dbg.sreg_req;
  assign dbg_sreg_addr_o  = dbg.sreg_addr;
  assign dbg_vreg_req_o   = dbg.vreg_req;
  assign dbg_vreg_addr_o  = dbg.vreg_addr;
  assign dbg_vreg_word_o  = dbg.vreg_word;
  assign dbg_preg_addr_o  = dbg.preg_addr;
  assign result_valid_o   = dmactl.result_valid;
  assign result_o         = dmactl.result;
  assign busy_o           = dmactl.busy;
  assign channel_error_o  = dmactl.error;
  assign cfg_rd_data_o    = cfg.rd_data;
  assign dma_vm_req_o     = vm_dma.req;
  assign dma_vm_we_o      = vm_dma.we;
  assign dma_vm_addr_o    = vm_dma.addr;
  assign dma_vm_wdata_o   = vm_dma.wdata;
  assign dma_vm_wstrb_o   = vm_dma.wstrb;
  assign irq_done_o       = irq.done;
  assign irq_error_o      = irq.error;
  assign irq_refused_o    = irq.refused;

  // The DMA's read data as host control takes it, after an answered read with no error. The
  // proofs compare it in place of the DMA's read data register.
  assign dma_read_data_o = (u_host.step_q == HOST_STEP_REG_READ_WAIT && dma_regs.ack && !dma_regs.err)
                         ? dma_regs.rdata : '0;

  pds_ctrl_host u_host (
    .clk_i, .rst_ni,
    .s_axil_awvalid, .s_axil_awready, .s_axil_awaddr, .s_axil_wvalid, .s_axil_wready,
    .s_axil_wdata, .s_axil_wstrb, .s_axil_bvalid, .s_axil_bready, .s_axil_bresp,
    .s_axil_arvalid, .s_axil_arready, .s_axil_araddr, .s_axil_rvalid, .s_axil_rready,
    .s_axil_rdata, .s_axil_rresp,
    .progwr (progwr.ctrl), .vm (vm_host.client), .dma_regs (dma_regs.master), .dbg (dbg.ctrl),
    .core_active_i, .core_busy_i, .busy_slot_i, .bank_refused_i, .preempt_ok_i,
    .switch_stopping_i, .halted_i, .faulted_i, .loop_state_i,
    .reg_mapped_i, .reg_rdata_i, .page_req_o, .page_unmapped_i, .page_refused_armed_i,
    .page_refused_live_i, .page_rdata_i,
    .addr_o, .is_write_o, .wdata_o, .wstrb_o, .reg_write_o, .irq_clear_o, .err_clear_o,
    .host_refused_o, .start_refused_o, .unmapped_o, .error_o, .start_launch_o,
    .preempt_write_o, .next_write_o, .resume_pulse_o, .step_pulse_o, .abort_pulse_o,
    .halt_write_o, .prog_busy_o
  );

  pds_dma u_dma (
    .clk_i, .rst_ni,
    .regs (dma_regs.target), .ctl (dmactl.dma), .cfg (cfg.target), .vm (vm_dma.client),
    .irq (irq.src),
    .m_axi_awvalid, .m_axi_awready, .m_axi_awid, .m_axi_awaddr, .m_axi_awlen, .m_axi_awsize,
    .m_axi_awburst, .m_axi_awcache, .m_axi_awprot, .m_axi_wvalid, .m_axi_wready, .m_axi_wdata,
    .m_axi_wstrb, .m_axi_wlast, .m_axi_bvalid, .m_axi_bready, .m_axi_bid, .m_axi_bresp,
    .m_axi_arvalid, .m_axi_arready, .m_axi_arid, .m_axi_araddr, .m_axi_arlen, .m_axi_arsize,
    .m_axi_arburst, .m_axi_arcache, .m_axi_arprot, .m_axi_rvalid, .m_axi_rready, .m_axi_rid,
    .m_axi_rdata, .m_axi_rresp, .m_axi_rlast,
    .ctx_req_i, .ctx_rdata_o
  );
endmodule
