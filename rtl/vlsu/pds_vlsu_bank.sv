// One vector-memory bank of four independently addressed 16-bit columns.
module pds_vlsu_bank
  import pds_pkg::*;
(
  input  logic                              clk_i,
  input  logic [VM_COLS-1:0]                ce_i,
  input  logic [VM_COLS-1:0]                we_i,
  input  logic [VM_COLS-1:0][VM_ROW_W-1:0]  addr_i,
  input  logic [VM_COLS-1:0][VM_COL_W-1:0]  wdata_i,
  output logic [VM_COLS-1:0][VM_COL_W-1:0]  rdata_o
);

  for (genvar c = 0; c < VM_COLS; c++) begin : g_col
    pds_ram_vmcol u_ram (
      .clk_i   (clk_i),
      .ce_i    (ce_i[c]),
      .we_i    (we_i[c]),
      .addr_i  (addr_i[c]),
      .wdata_i (wdata_i[c]),
      .rdata_o (rdata_o[c])
    );
  end

endmodule
