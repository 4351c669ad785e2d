// Vector-memory client port (DMA or host window) with aging and the byte write's element hold.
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
  output logic                            wb_o,          // the request is the write-back of a byte write
  output logic [WAIT_W-1:0]               wait_o,
  output logic [NCOLS-1:0]                need_o,
  output logic [NCOLS-1:0]                we_o,
  output logic [VM_ROW_W-1:0]             row_o,
  output logic [NCOLS-1:0][VM_COL_W-1:0]  wdata_o,
  output logic [NCOLS-1:0][1:0]           merge_o,       // the write-back's own bytes
  input  logic                            grant_i,

  // element held from the read of a byte write until its write-back is granted
  output logic                            hold_o,
  output logic [NCOLS-1:0]                hold_cols_o,
  output logic [VM_ROW_W-1:0]             hold_row_o,

  // bank columns: read data and the bank request registers
  input  logic [NCOLS-1:0][VM_COL_W-1:0]  col_rdata_i,
  input  logic [NCOLS-1:0]                col_write_i,
  input  logic [NCOLS-1:0][VM_ROW_W-1:0]  col_row_i,
  input  logic [NCOLS-1:0][VM_COL_W-1:0]  col_wdata_i,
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

  // Bits below the access size are not used.
  logic unused_addr;

  assign unused_addr = ^addr_i[PIDX_W:0];

  // BYTE WRITE STATE
  // A byte write reads its element in the cycle after the grant (first),
  // takes the data a cycle later (second) and then asks for the write-back.
  // The client keeps its request up and sees gnt only at the write-back's
  // grant, so the port serves nothing else meanwhile.
  logic                          first_q;
  logic                          second_q;
  logic                          wb_q;
  logic                          busy;
  logic [COL_IDX-1:0]            hold_col_q;
  logic [VM_ROW_W-1:0]           hold_row_q;
  logic [DATA_W-1:0]             hold_wdata_q;
  logic [DATA_W/8-1:0]           hold_wstrb_q;
  logic [PCOLS-1:0][VM_COL_W-1:0] held_q;

  assign busy = first_q || second_q || wb_q;

  // REQUEST
  // A write-back still waiting in a reset cycle is dropped there, as the
  // client's own request is.
  always_comb begin
    need_o  = '0;
    we_o    = '0;
    wdata_o = '0;
    merge_o = '0;
    if (wb_q) begin
      for (int j = 0; j < PCOLS; j++) begin
        need_o[hold_col_q + COL_IDX'(j)]  = |hold_wstrb_q[2*j +: 2];
        we_o[hold_col_q + COL_IDX'(j)]    = 1'b1;
        wdata_o[hold_col_q + COL_IDX'(j)] = held_q[j];
        merge_o[hold_col_q + COL_IDX'(j)] = hold_wstrb_q[2*j +: 2];
      end
      row_o  = hold_row_q;
      want_o = rst_ni;
    end else begin
      for (int j = 0; j < PCOLS; j++) begin
        need_o[base_col + COL_IDX'(j)]  = !we_i || col_any[j];
        we_o[base_col + COL_IDX'(j)]    = we_i && !partial;
        wdata_o[base_col + COL_IDX'(j)] = wdata_i[j*VM_COL_W +: VM_COL_W];
      end
      row_o  = addr_i[VM_ADDR_W-1:COL_IDX+1];
      want_o = req_i && !busy;
    end
    wb_o  = wb_q;
    gnt_o = grant_i && (wb_q || !partial);
  end

  // AGING
  // The count runs from the client's request to its gnt, so a write-back
  // asks with the age of its read.
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !req_i || gnt_o) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  // Ask for a hole again every AGE_RETRY cycles, because the first hole can
  // be used by an sb write-back or by the other aged client. The request
  // reaches decode a cycle late, so that the grant does not reach the issue
  // hold. The hole still opens while the client waits.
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
      age_hold_q <= want_o && !grant_i && at_retry;
    end
  end

  assign age_hold_o = age_hold_q;

  // READS
  logic               read_first_q;
  logic               read_second_q;
  logic [COL_IDX-1:0] read_col_first_q;
  logic [COL_IDX-1:0] read_col_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_first_q  <= 1'b0;
      read_second_q <= 1'b0;
    end else begin
      read_first_q  <= grant_i && !wb_q && !we_i;
      read_second_q <= read_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_col_first_q <= base_col;
    read_col_q       <= read_col_first_q;
  end

  always_comb begin
    for (int j = 0; j < PCOLS; j++) begin
      rdata_o[j*VM_COL_W +: VM_COL_W] = col_rdata_i[read_col_q + COL_IDX'(j)];
    end
    rvalid_o = read_second_q;
  end

  // BYTE WRITE SEQUENCE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_q  <= 1'b0;
      second_q <= 1'b0;
      wb_q     <= 1'b0;
    end else begin
      first_q  <= grant_i && !wb_q && partial;
      second_q <= first_q;
      if (second_q) begin
        wb_q <= 1'b1;
      end else if (grant_i) begin
        wb_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!busy) begin
      hold_col_q   <= base_col;
      hold_row_q   <= addr_i[VM_ADDR_W-1:COL_IDX+1];
      hold_wdata_q <= wdata_i;
      hold_wstrb_q <= wstrb_i;
    end
  end

  // HELD COPY
  // The copy starts from the read data and takes every later write to the
  // element that the request registers show, a fixed-path or context-row
  // write, with the host's bytes kept over it. The write standing in the
  // registers in the write-back's own grant cycle is merged in the column.
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < PCOLS; j++) begin
      logic [COL_IDX-1:0]  k;
      logic                later;
      logic [VM_COL_W-1:0] base;

      k     = hold_col_q + COL_IDX'(j);
      later = col_write_i[k] && col_row_i[k] == hold_row_q;
      base  = later ? col_wdata_i[k] : (second_q ? col_rdata_i[k] : held_q[j]);
      if (second_q || wb_q) begin
        for (int b = 0; b < 2; b++) begin
          held_q[j][8*b +: 8] <= hold_wstrb_q[2*j+b] ? hold_wdata_q[16*j+8*b +: 8] : base[8*b +: 8];
        end
      end
    end
  end

  always_comb begin
    hold_o      = busy;
    hold_row_o  = hold_row_q;
    hold_cols_o = '0;
    for (int j = 0; j < PCOLS; j++) begin
      hold_cols_o[hold_col_q + COL_IDX'(j)] = |hold_wstrb_q[2*j +: 2];
    end
  end

endmodule
