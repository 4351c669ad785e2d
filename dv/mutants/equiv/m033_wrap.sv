// Both VLSU client ports, showing only the write enables that the arbiter reads.
module m033_wrap
  import pds_pkg::*;
#(
  parameter int unsigned NCOLS = VM_BANKS * VM_COLS
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic [1:0]                      req_i,
  input  logic [1:0]                      we_i,
  input  vmaddr_t [1:0]                   addr_i,
  input  logic [127:0]                    wdata_dma_i,
  input  logic [15:0]                     wstrb_dma_i,
  input  logic [31:0]                     wdata_host_i,
  input  logic [3:0]                      wstrb_host_i,
  input  logic [1:0]                      grant_i,
  input  logic [NCOLS-1:0][VM_COL_W-1:0]  col_rdata_i,
  input  logic [NCOLS-1:0]                col_write_i,
  input  logic [NCOLS-1:0][VM_ROW_W-1:0]  col_row_i,
  input  logic [NCOLS-1:0][VM_COL_W-1:0]  col_wdata_i,
  output logic [1:0][NCOLS-1:0]           used_we_o
);
  logic [1:0][NCOLS-1:0] need_o;
  logic [1:0] gnt_o;
  logic [1:0] rvalid_o;
  logic [127:0] rdata_dma_o;
  logic [31:0] rdata_host_o;
  logic [1:0] want_o;
  logic [1:0] aged_o;
  logic [1:0] wb_o;
  logic [1:0][6:0] wait_o;
  logic [1:0][VM_ROW_W-1:0] row_o;
  logic [1:0][NCOLS-1:0][VM_COL_W-1:0] wdata_o;
  logic [1:0][NCOLS-1:0][1:0] merge_o;
  logic [1:0] hold_o;
  logic [1:0][NCOLS-1:0] hold_cols_o;
  logic [1:0][VM_ROW_W-1:0] hold_row_o;
  logic [1:0] age_hold_o;
  logic [1:0][NCOLS-1:0] we;

  // The arbiter reads a client's write enable of a column only where the client needs it.
  assign used_we_o = we & need_o;

  pds_vlsu_port #(.DATA_W (128)) u_dma (
    .clk_i, .rst_ni, .req_i (req_i[0]), .we_i (we_i[0]), .addr_i (addr_i[0]),
    .wdata_i (wdata_dma_i), .wstrb_i (wstrb_dma_i), .gnt_o (gnt_o[0]), .rvalid_o (rvalid_o[0]),
    .rdata_o (rdata_dma_o), .want_o (want_o[0]), .aged_o (aged_o[0]), .wb_o (wb_o[0]),
    .wait_o (wait_o[0]), .need_o (need_o[0]), .we_o (we[0]), .row_o (row_o[0]), .wdata_o (wdata_o[0]),
    .merge_o (merge_o[0]), .grant_i (grant_i[0]), .hold_o (hold_o[0]), .hold_cols_o (hold_cols_o[0]),
    .hold_row_o (hold_row_o[0]), .col_rdata_i, .col_write_i, .col_row_i, .col_wdata_i,
    .age_hold_o (age_hold_o[0])
  );

  pds_vlsu_port #(.DATA_W (32)) u_host (
    .clk_i, .rst_ni, .req_i (req_i[1]), .we_i (we_i[1]), .addr_i (addr_i[1]),
    .wdata_i (wdata_host_i), .wstrb_i (wstrb_host_i), .gnt_o (gnt_o[1]), .rvalid_o (rvalid_o[1]),
    .rdata_o (rdata_host_o), .want_o (want_o[1]), .aged_o (aged_o[1]), .wb_o (wb_o[1]),
    .wait_o (wait_o[1]), .need_o (need_o[1]), .we_o (we[1]), .row_o (row_o[1]), .wdata_o (wdata_o[1]),
    .merge_o (merge_o[1]), .grant_i (grant_i[1]), .hold_o (hold_o[1]), .hold_cols_o (hold_cols_o[1]),
    .hold_row_o (hold_row_o[1]), .col_rdata_i, .col_write_i, .col_row_i, .col_wdata_i,
    .age_hold_o (age_hold_o[1])
  );
endmodule
