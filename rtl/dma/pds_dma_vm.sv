// DMA vector-memory side: shares the one client port between the read and write engines.
module pds_dma_vm
  import pds_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // WRITES FROM THE READ ENGINE
  input  logic                   wr_valid_i,
  output logic                   wr_ready_o,
  input  vmaddr_t                wr_addr_i,
  input  logic [AXI_DATA_W-1:0]  wr_data_i,

  // READS FOR THE WRITE ENGINE
  input  logic                   rd_valid_i,
  output logic                   rd_ready_o,
  input  vmaddr_t                rd_addr_i,
  output logic                   rd_rvalid_o,
  output logic [AXI_DATA_W-1:0]  rd_rdata_o,

  pds_vmport_if.client           vm
);

  // ARBITRATION
  // A request stays on the port until granted, so the choice is held while
  // the port waits, and otherwise alternates when both engines ask.
  logic hold_q;
  logic hold_write_q;
  logic last_write_q;
  logic pick_write;

  always_comb begin
    if (hold_q) begin
      pick_write = hold_write_q;
    end else if (wr_valid_i && rd_valid_i) begin
      pick_write = !last_write_q;
    end else begin
      pick_write = wr_valid_i;
    end
  end

  // The request is gated by the reset, so a beat of an aborted transfer can
  // never be granted in the reset cycle.
  assign vm.req   = rst_ni && (pick_write ? wr_valid_i : rd_valid_i);
  assign vm.we    = pick_write;
  assign vm.addr  = pick_write ? wr_addr_i : rd_addr_i;
  assign vm.wdata = wr_data_i;
  assign vm.wstrb = '1;

  assign wr_ready_o = pick_write && vm.gnt;
  assign rd_ready_o = !pick_write && vm.gnt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q       <= 1'b0;
      hold_write_q <= 1'b0;
      last_write_q <= 1'b0;
    end else begin
      hold_q       <= vm.req && !vm.gnt;
      hold_write_q <= pick_write;
      if (vm.req && vm.gnt) begin
        last_write_q <= pick_write;
      end
    end
  end

  // READ DATA
  assign rd_rvalid_o = vm.rvalid;
  assign rd_rdata_o  = vm.rdata;

endmodule
