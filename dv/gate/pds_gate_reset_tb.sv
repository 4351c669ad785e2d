// Takes the synthesized pds_top from an unknown state through reset and checks that its control outputs are known.
module pds_gate_reset_tb;
  import pds_pkg::*;

  localparam int ResetCycles = 10;
  localparam int IdleCycles  = 16;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  // HOST PORT
  logic                    s_axil_awvalid, s_axil_awready;
  logic [AXIL_ADDR_W-1:0]  s_axil_awaddr;
  logic [2:0]              s_axil_awprot;
  logic                    s_axil_wvalid, s_axil_wready;
  logic [AXIL_DATA_W-1:0]  s_axil_wdata;
  logic [3:0]              s_axil_wstrb;
  logic                    s_axil_bvalid, s_axil_bready;
  logic [1:0]              s_axil_bresp;
  logic                    s_axil_arvalid, s_axil_arready;
  logic [AXIL_ADDR_W-1:0]  s_axil_araddr;
  logic [2:0]              s_axil_arprot;
  logic                    s_axil_rvalid, s_axil_rready;
  logic [AXIL_DATA_W-1:0]  s_axil_rdata;
  logic [1:0]              s_axil_rresp;

  // DATA PORT
  logic                    m_axi_awvalid, m_axi_awready;
  logic [AXI_ID_W-1:0]     m_axi_awid;
  logic [AXI_ADDR_W-1:0]   m_axi_awaddr;
  logic [7:0]              m_axi_awlen;
  logic [2:0]              m_axi_awsize;
  logic [1:0]              m_axi_awburst;
  logic [3:0]              m_axi_awcache;
  logic [2:0]              m_axi_awprot;
  logic                    m_axi_wvalid, m_axi_wready;
  logic [AXI_DATA_W-1:0]   m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_bvalid, m_axi_bready;
  logic [AXI_ID_W-1:0]     m_axi_bid;
  logic [1:0]              m_axi_bresp;
  logic                    m_axi_arvalid, m_axi_arready;
  logic [AXI_ID_W-1:0]     m_axi_arid;
  logic [AXI_ADDR_W-1:0]   m_axi_araddr;
  logic [7:0]              m_axi_arlen;
  logic [2:0]              m_axi_arsize;
  logic [1:0]              m_axi_arburst;
  logic [3:0]              m_axi_arcache;
  logic [2:0]              m_axi_arprot;
  logic                    m_axi_rvalid, m_axi_rready;
  logic [AXI_ID_W-1:0]     m_axi_rid;
  logic [AXI_DATA_W-1:0]   m_axi_rdata;
  logic [1:0]              m_axi_rresp;
  logic                    m_axi_rlast;

  logic                    irq_o;

  pds_top u_dut (.*);

  always #5 clk_i = ~clk_i;

  // IDLE INPUTS
  // Handshake inputs are held low and every data input stays unknown, so a control output
  // that depends on the data of an idle port shows up as unknown.
  initial begin
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    m_axi_awready  = 1'b0;
    m_axi_wready   = 1'b0;
    m_axi_bvalid   = 1'b0;
    m_axi_arready  = 1'b0;
    m_axi_rvalid   = 1'b0;
  end

  logic [10:0] control;
  assign control = {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                    m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, irq_o};

  int errors = 0;

  task automatic check_control(input string phase, input int cycle, input bit must_be_low);
    if ($isunknown(control)) begin
      $error("%s cycle %0d: control outputs %b hold unknown bits", phase, cycle, control);
      errors++;
    end else if (must_be_low && control[10:1] != '0) begin
      $error("%s cycle %0d: a valid or ready output is high in reset (%b)", phase, cycle, control);
      errors++;
    end
  endtask

  // SEQUENCE
  // The outputs are sampled just before each rising edge. In reset only the last cycle must be
  // known, because the first edges load the reset values.
  initial begin
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk_i);
      if (cycle == ResetCycles - 1) check_control("reset", cycle, 1'b1);
    end
    rst_ni = 1'b1;
    for (int cycle = 0; cycle < IdleCycles; cycle++) begin
      @(negedge clk_i);
      check_control("idle", cycle, 1'b0);
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d checks", errors);
    $finish;
  end

endmodule
