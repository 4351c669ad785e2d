// One 16-bit column of a vector-memory bank on a fakeram7_2048x39 macro.
module pds_ram_vmcol
  import pds_pkg::*;
(
  input  logic                clk_i,
  input  logic                ce_i,
  input  logic                we_i,
  input  logic [VM_ROW_W-1:0] addr_i,
  input  logic [VM_COL_W-1:0] wdata_i,
  output logic [VM_COL_W-1:0] rdata_o
);

  localparam int unsigned MACRO_W = 39;

  logic [MACRO_W-1:0]          macro_wdata;
  logic [MACRO_W-1:0]          macro_rdata;
  logic [MACRO_W-1:VM_COL_W]   unused_rdata;  // spare macro bits, written as zero

  assign macro_wdata = {{(MACRO_W - VM_COL_W){1'b0}}, wdata_i};

  fakeram7_2048x39 u_macro (
    .clk     (clk_i),
    .ce_in   (ce_i),
    .we_in   (we_i),
    .addr_in (addr_i),
    .wd_in   (macro_wdata),
    .rd_out  (macro_rdata)
  );

  assign {unused_rdata, rdata_o} = macro_rdata;

endmodule
