// One program-memory bank of 256 lines on a fakeram7_256x256 macro.
module pds_ram_prog
  import pds_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                ce_i,
  input  logic                                we_i,
  input  logic [$clog2(PROG_MACRO_DEPTH)-1:0] addr_i,
  input  logic [PROG_LINE_W-1:0]              wdata_i,
  output logic [PROG_LINE_W-1:0]              rdata_o
);

  fakeram7_256x256 u_macro (
    .clk     (clk_i),
    .ce_in   (ce_i),
    .we_in   (we_i),
    .addr_in (addr_i),
    .wd_in   (wdata_i),
    .rd_out  (rdata_o)
  );

endmodule
