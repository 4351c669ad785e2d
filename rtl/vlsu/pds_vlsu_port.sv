// Vector-memory client port (DMA or host window) with aging and partial-column writes.
module pds_vlsu_port
  import pds_pkg::*;
#(
  parameter int unsigned DATA_W    = 128,
  parameter int unsigned AGE_LIMIT = 16,
  parameter int unsigned AGE_RETRY = 8,
  parameter int unsigned WAIT_W    = 7,
  parameter int unsigned NCOLS     = VM_BANKS * VM_COLS,
  parameter int unsigned COL_IDX   = $clog2(NCOLS)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // client side
  input  logic                            req_i,
  input  logic                            we_i,
  input  vmaddr_t                         addr_i,
  input  logic [DATA_W-1:0]               wdata_i,
  input  logic [DATA_W/8-1:0]             wstrb_i,
  output logic                            gnt_o,
  output logic                            rvalid_o,
  output logic [DATA_W-1:0]               rdata_o,

  // request to the arbiter
  output logic                            want_o,
  output logic                            aged_o,
  output logic                            rmw_o,         // needs the columns free in the next cycle too
  output logic [WAIT_W-1:0]               wait_o,
  output logic [NCOLS-1:0]                need_o,
  output logic [NCOLS-1:0]                we_o,
  output logic [VM_ROW_W-1:0]             row_o,
  output logic [NCOLS-1:0][VM_COL_W-1:0]  wdata_o,
  input  logic                            grant_i,

  // merge write of a partial-column write, one cycle after its grant
  output logic [NCOLS-1:0]                merge_use_o,
  output logic [VM_ROW_W-1:0]             merge_row_o,
  output logic [NCOLS-1:0][VM_COL_W-1:0]  merge_wdata_o,

  input  logic [NCOLS-1:0][VM_COL_W-1:0]  col_rdata_i,
  output logic                            age_hold_o
);

  localparam int unsigned PCOLS  = DATA_W / VM_COL_W;
  localparam int unsigned PIDX_W = $clog2(PCOLS);

  // COLUMNS OF THE ACCESS
  logic [COL_IDX-1:0] base_col;
  logic [PCOLS-1:0]   col_full;
  logic [PCOLS-1:0]   col_any;
  logic               partial;

  assign base_col = {addr_i[COL_IDX:PIDX_W+1], PIDX_W'(0)};

  always_comb begin
    for (int j = 0; j < PCOLS; j++) begin
      col_full[j] = &wstrb_i[2*j +: 2];
      col_any[j]  = |wstrb_i[2*j +: 2];
    end
    partial = we_i && (col_any != col_full);
  end

  // REQUEST
  logic merge_q;

  always_comb begin
    need_o  = '0;
    we_o    = '0;
    wdata_o = '0;
    for (int j = 0; j < PCOLS; j++) begin
      need_o[base_col + COL_IDX'(j)]  = !we_i || col_any[j];
      we_o[base_col + COL_IDX'(j)]    = we_i && !partial;
      wdata_o[base_col + COL_IDX'(j)] = wdata_i[j*VM_COL_W +: VM_COL_W];
    end
    row_o  = addr_i[VM_ADDR_W-1:COL_IDX+1];
    want_o = req_i && !merge_q;
    rmw_o  = partial;
    gnt_o  = grant_i;
  end

  // AGING
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !req_i || grant_i) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  // Ask for a hole again every AGE_RETRY cycles, because the first hole can
  // be used by an sb merge or by the other aged client. A partial-column
  // write asks for two holes in a row, since it needs two free cycles.
  // The request reaches decode a cycle late, so that the grant does not
  // reach the issue hold. The hole still opens while the client waits.
  logic at_retry;
  logic age_hold_q;

  assign at_retry = wait_q >= WAIT_W'(AGE_LIMIT)
                    && ((wait_q - WAIT_W'(AGE_LIMIT)) & WAIT_W'(AGE_RETRY - 1)) == '0;
  assign aged_o   = wait_q >= WAIT_W'(AGE_LIMIT);
  assign wait_o   = wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_hold_q <= 1'b0;
    end else begin
      age_hold_q <= req_i && !grant_i && (at_retry || (partial && wait_q > WAIT_W'(AGE_LIMIT)
                    && ((wait_q - WAIT_W'(AGE_LIMIT + 1)) & WAIT_W'(AGE_RETRY - 1)) == '0));
    end
  end

  assign age_hold_o = age_hold_q;

  // GRANTED ACCESS
  logic                    read_q;
  /* verilator lint_off UNUSEDSIGNAL */ // bits below the access size
  vmaddr_t                 acc_addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DATA_W-1:0]       acc_wdata_q;
  logic [DATA_W/8-1:0]     acc_wstrb_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      merge_q <= 1'b0;
    end else begin
      read_q  <= grant_i && !we_i;
      merge_q <= grant_i && partial;
    end
  end

  // Every request is taken, granted or not, so the grant does not steer these
  // registers. A granted one is kept through its merge cycle.
  always_ff @(posedge clk_i) begin
    if (want_o) begin
      acc_addr_q  <= addr_i;
      acc_wdata_q <= wdata_i;
      acc_wstrb_q <= wstrb_i;
    end
  end

  // READ DATA AND MERGE
  logic [COL_IDX-1:0] acc_col;
  logic [DATA_W-1:0]  old_data;

  assign acc_col = {acc_addr_q[COL_IDX:PIDX_W+1], PIDX_W'(0)};

  always_comb begin
    for (int j = 0; j < PCOLS; j++) begin
      old_data[j*VM_COL_W +: VM_COL_W] = col_rdata_i[acc_col + COL_IDX'(j)];
    end

    rvalid_o = read_q;
    rdata_o  = old_data;

    merge_use_o   = '0;
    merge_wdata_o = '0;
    merge_row_o   = acc_addr_q[VM_ADDR_W-1:COL_IDX+1];
    for (int j = 0; j < PCOLS; j++) begin
      logic [VM_COL_W-1:0] merged;
      for (int b = 0; b < 2; b++) begin
        merged[8*b +: 8] = acc_wstrb_q[2*j+b] ? acc_wdata_q[16*j+8*b +: 8] : old_data[16*j+8*b +: 8];
      end
      merge_use_o[acc_col + COL_IDX'(j)]   = merge_q && |acc_wstrb_q[2*j +: 2];
      merge_wdata_o[acc_col + COL_IDX'(j)] = merged;
    end

    // A merge granted in the cycle before a reset would land in the reset
    // cycle, so it is dropped there.
    if (!rst_ni) begin
      merge_use_o = '0;
    end
  end

endmodule
