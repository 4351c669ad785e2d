// Runs the synthesized pds_top beside its RTL, on the same inputs, and flags any difference at the ports.
module pds_gate_top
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

  // RTL TWIN
  // The RTL carries the lock-step harness' monitor, and the netlist drives the ports.
  logic rtl_s_axil_awready;
  logic rtl_s_axil_wready;
  logic rtl_s_axil_bvalid;
  logic [1:0] rtl_s_axil_bresp;
  logic rtl_s_axil_arready;
  logic rtl_s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] rtl_s_axil_rdata;
  logic [1:0] rtl_s_axil_rresp;
  logic rtl_m_axi_awvalid;
  logic [AXI_ID_W-1:0] rtl_m_axi_awid;
  logic [AXI_ADDR_W-1:0] rtl_m_axi_awaddr;
  logic [7:0] rtl_m_axi_awlen;
  logic [2:0] rtl_m_axi_awsize;
  logic [1:0] rtl_m_axi_awburst;
  logic [3:0] rtl_m_axi_awcache;
  logic [2:0] rtl_m_axi_awprot;
  logic rtl_m_axi_wvalid;
  logic [AXI_DATA_W-1:0] rtl_m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] rtl_m_axi_wstrb;
  logic rtl_m_axi_wlast;
  logic rtl_m_axi_bready;
  logic rtl_m_axi_arvalid;
  logic [AXI_ID_W-1:0] rtl_m_axi_arid;
  logic [AXI_ADDR_W-1:0] rtl_m_axi_araddr;
  logic [7:0] rtl_m_axi_arlen;
  logic [2:0] rtl_m_axi_arsize;
  logic [1:0] rtl_m_axi_arburst;
  logic [3:0] rtl_m_axi_arcache;
  logic [2:0] rtl_m_axi_arprot;
  logic rtl_m_axi_rready;
  logic rtl_irq_o;

  pds_top u_rtl (
    .*,
    .s_axil_awready (rtl_s_axil_awready),
    .s_axil_wready (rtl_s_axil_wready),
    .s_axil_bvalid (rtl_s_axil_bvalid),
    .s_axil_bresp (rtl_s_axil_bresp),
    .s_axil_arready (rtl_s_axil_arready),
    .s_axil_rvalid (rtl_s_axil_rvalid),
    .s_axil_rdata (rtl_s_axil_rdata),
    .s_axil_rresp (rtl_s_axil_rresp),
    .m_axi_awvalid (rtl_m_axi_awvalid),
    .m_axi_awid (rtl_m_axi_awid),
    .m_axi_awaddr (rtl_m_axi_awaddr),
    .m_axi_awlen (rtl_m_axi_awlen),
    .m_axi_awsize (rtl_m_axi_awsize),
    .m_axi_awburst (rtl_m_axi_awburst),
    .m_axi_awcache (rtl_m_axi_awcache),
    .m_axi_awprot (rtl_m_axi_awprot),
    .m_axi_wvalid (rtl_m_axi_wvalid),
    .m_axi_wdata (rtl_m_axi_wdata),
    .m_axi_wstrb (rtl_m_axi_wstrb),
    .m_axi_wlast (rtl_m_axi_wlast),
    .m_axi_bready (rtl_m_axi_bready),
    .m_axi_arvalid (rtl_m_axi_arvalid),
    .m_axi_arid (rtl_m_axi_arid),
    .m_axi_araddr (rtl_m_axi_araddr),
    .m_axi_arlen (rtl_m_axi_arlen),
    .m_axi_arsize (rtl_m_axi_arsize),
    .m_axi_arburst (rtl_m_axi_arburst),
    .m_axi_arcache (rtl_m_axi_arcache),
    .m_axi_arprot (rtl_m_axi_arprot),
    .m_axi_rready (rtl_m_axi_rready),
    .irq_o (rtl_irq_o)
  );

  // NETLIST
  pds_top_gate u_gate (.*);

  // PORT COMPARE
  // Handshakes and the interrupt are compared in every cycle out of reset, and a payload only
  // while its valid is high, because registers without a reset start unlike in the two.
  logic [10:0] handshakes, rtl_handshakes;

  assign handshakes = {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                       m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, irq_o};
  assign rtl_handshakes = {rtl_s_axil_awready, rtl_s_axil_wready, rtl_s_axil_bvalid, rtl_s_axil_arready,
                           rtl_s_axil_rvalid, rtl_m_axi_awvalid, rtl_m_axi_wvalid, rtl_m_axi_bready,
                           rtl_m_axi_arvalid, rtl_m_axi_rready, rtl_irq_o};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (handshakes !== rtl_handshakes) begin
        $error("handshakes %b, RTL %b", handshakes, rtl_handshakes);
      end
      if (s_axil_bvalid && s_axil_bresp !== rtl_s_axil_bresp) begin
        $error("host B payload %h, RTL %h", s_axil_bresp, rtl_s_axil_bresp);
      end
      if (s_axil_rvalid && {s_axil_rdata, s_axil_rresp} !== {rtl_s_axil_rdata, rtl_s_axil_rresp}) begin
        $error("host R payload %h, RTL %h", {s_axil_rdata, s_axil_rresp}, {rtl_s_axil_rdata, rtl_s_axil_rresp});
      end
      if (m_axi_awvalid && {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
                            m_axi_awcache, m_axi_awprot}
                        !== {rtl_m_axi_awid, rtl_m_axi_awaddr, rtl_m_axi_awlen, rtl_m_axi_awsize,
                             rtl_m_axi_awburst, rtl_m_axi_awcache, rtl_m_axi_awprot}) begin
        $error("data AW payload differs from the RTL's (address %h, RTL %h)", m_axi_awaddr, rtl_m_axi_awaddr);
      end
      if (m_axi_wvalid && {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
                       !== {rtl_m_axi_wdata, rtl_m_axi_wstrb, rtl_m_axi_wlast}) begin
        $error("data W payload differs from the RTL's (strobes %h, RTL %h)", m_axi_wstrb, rtl_m_axi_wstrb);
      end
      if (m_axi_arvalid && {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
                            m_axi_arcache, m_axi_arprot}
                        !== {rtl_m_axi_arid, rtl_m_axi_araddr, rtl_m_axi_arlen, rtl_m_axi_arsize,
                             rtl_m_axi_arburst, rtl_m_axi_arcache, rtl_m_axi_arprot}) begin
        $error("data AR payload differs from the RTL's (address %h, RTL %h)", m_axi_araddr, rtl_m_axi_araddr);
      end
    end
  end

endmodule
