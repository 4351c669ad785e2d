// One vector-memory bank of four independently addressed 16-bit columns behind their bank request registers.
module pds_vlsu_bank
  import pds_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // arbiter result
  input  logic [VM_COLS-1:0]                ce_i,
  input  logic [VM_COLS-1:0]                we_i,
  input  logic [VM_COLS-1:0][VM_ROW_W-1:0]  addr_i,
  input  logic [VM_COLS-1:0][VM_COL_W-1:0]  wdata_i,
  input  logic [VM_COLS-1:0][1:0]           merge_i,   // bytes of a byte write-back, the rest may come from the register

  // bank request registers, as the column pins see them
  output logic [VM_COLS-1:0]                req_ce_o,
  output logic [VM_COLS-1:0]                req_we_o,
  output logic [VM_COLS-1:0][VM_ROW_W-1:0]  req_addr_o,
  output logic [VM_COLS-1:0][VM_COL_W-1:0]  req_wdata_o,

  output logic [VM_COLS-1:0][VM_COL_W-1:0]  rdata_o
);

  logic [VM_COLS-1:0]                ce_q;
  logic [VM_COLS-1:0]                pin_ce;
  logic [VM_COLS-1:0]                we_q;
  logic [VM_COLS-1:0][VM_ROW_W-1:0]  addr_q;
  logic [VM_COLS-1:0][VM_COL_W-1:0]  wdata_q;

  // REQUEST REGISTERS
  // Only the enables are reset. A write standing in the register in a reset
  // cycle was granted before the reset, so the enable is also gated there.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ce_q <= '0;
    end else begin
      ce_q <= ce_i;
    end
  end

  // A byte write-back granted while the register writes its element keeps the
  // other bytes of that write, which reach the column a cycle before it. The
  // host port has not seen them yet, and this keeps the merge inside the column.
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < VM_COLS; c++) begin
      logic earlier;
      earlier = ce_q[c] && we_q[c] && addr_q[c] == addr_i[c];

      we_q[c]   <= we_i[c];
      addr_q[c] <= addr_i[c];
      for (int b = 0; b < 2; b++) begin
        wdata_q[c][8*b +: 8] <= (earlier && merge_i[c] != '0 && !merge_i[c][b]) ? wdata_q[c][8*b +: 8]
                                                                                : wdata_i[c][8*b +: 8];
      end
    end
  end

  assign pin_ce      = ce_q & {VM_COLS{rst_ni}};
  assign req_ce_o    = pin_ce;
  assign req_we_o    = we_q;
  assign req_addr_o  = addr_q;
  assign req_wdata_o = wdata_q;

  // COLUMNS
  for (genvar c = 0; c < VM_COLS; c++) begin : g_col
    pds_ram_vmcol u_ram (
      .clk_i   (clk_i),
      .ce_i    (pin_ce[c]),
      .we_i    (we_q[c]),
      .addr_i  (addr_q[c]),
      .wdata_i (wdata_q[c]),
      .rdata_o (rdata_o[c])
    );
  end

endmodule
