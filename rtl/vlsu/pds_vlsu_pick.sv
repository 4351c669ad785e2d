// Picks one row for every bank column from the waiting lanes of the window ops, oldest op first.
module pds_vlsu_pick
  import pds_pkg::*;
#(
  parameter int unsigned WINDOW_OPS = 4,
  parameter int unsigned NCOLS      = VM_BANKS * VM_COLS,
  parameter int unsigned COL_IDX    = $clog2(NCOLS),
  parameter int unsigned SLOT_W     = $clog2(WINDOW_OPS),
  parameter int unsigned HADDR_W    = VM_ADDR_W - 1
) (
  input  logic [WINDOW_OPS-1:0][WINDOW_OPS-1:0]              older_i,     // [a][b]: op a is older than op b
  input  logic [WINDOW_OPS-1:0]                              load_i,
  input  pmask_t [WINDOW_OPS-1:0]                            wait_i,      // lanes not yet picked
  input  logic [WINDOW_OPS-1:0][LANES16-1:0][HADDR_W-1:0]    lane_half_i,
  input  vreg_t [WINDOW_OPS-1:0]                             data_i,

  output logic [NCOLS-1:0]                                   valid_o,
  output logic [NCOLS-1:0][SLOT_W-1:0]                       slot_o,
  output logic [NCOLS-1:0]                                   we_o,
  output logic [NCOLS-1:0][VM_ROW_W-1:0]                     row_o,
  output logic [NCOLS-1:0][VM_COL_W-1:0]                     wdata_o,
  output pmask_t [WINDOW_OPS-1:0]                            lanes_o      // lanes served by the picked rows
);

  // LANE FIELDS
  logic [WINDOW_OPS-1:0][LANES16-1:0][COL_IDX-1:0]   lane_col;
  logic [WINDOW_OPS-1:0][LANES16-1:0][VM_ROW_W-1:0]  lane_row;

  always_comb begin
    for (int e = 0; e < WINDOW_OPS; e++) begin
      for (int i = 0; i < LANES16; i++) begin
        lane_col[e][i] = lane_half_i[e][i][COL_IDX-1:0];
        lane_row[e][i] = lane_half_i[e][i][HADDR_W-1:COL_IDX];
      end
    end
  end

  // LOWEST WAITING LANE OF EACH OP ON EACH COLUMN
  // The priority picks below are written as prefix ORs and AND-OR selects,
  // so their depth grows with the log of the lane count.
  function automatic pmask_t lanes_below(input pmask_t lanes);
    pmask_t seen;
    seen = lanes << 1;
    for (int step = 1; step < LANES16; step *= 2) begin
      seen |= seen << step;
    end
    return seen;
  endfunction

  function automatic pmask_t lanes_above(input pmask_t lanes);
    pmask_t seen;
    seen = lanes >> 1;
    for (int step = 1; step < LANES16; step *= 2) begin
      seen |= seen >> step;
    end
    return seen;
  endfunction

  pmask_t [WINDOW_OPS-1:0][NCOLS-1:0]                hit;
  logic   [WINDOW_OPS-1:0][NCOLS-1:0]                op_any;
  logic   [WINDOW_OPS-1:0][NCOLS-1:0][VM_ROW_W-1:0]  op_row;

  always_comb begin
    for (int e = 0; e < WINDOW_OPS; e++) begin
      for (int k = 0; k < NCOLS; k++) begin
        pmask_t first;
        for (int i = 0; i < LANES16; i++) begin
          hit[e][k][i] = wait_i[e][i] && lane_col[e][i] == COL_IDX'(k);
        end
        first        = hit[e][k] & ~lanes_below(hit[e][k]);
        op_any[e][k] = hit[e][k] != '0;
        op_row[e][k] = '0;
        for (int i = 0; i < LANES16; i++) begin
          op_row[e][k] |= first[i] ? lane_row[e][i] : '0;
        end
      end
    end
  end

  // OLDEST OP ON EACH COLUMN
  // Every access to one address goes through one column, so serving each
  // column in op order keeps loads and stores to an address in issue order.
  logic [WINDOW_OPS-1:0][NCOLS-1:0]  win;

  always_comb begin
    valid_o = '0;
    slot_o  = '0;
    row_o   = '0;
    we_o    = '0;
    for (int k = 0; k < NCOLS; k++) begin
      for (int e = 0; e < WINDOW_OPS; e++) begin
        win[e][k] = op_any[e][k];
        for (int older = 0; older < WINDOW_OPS; older++) begin
          if (op_any[older][k] && older_i[older][e]) begin
            win[e][k] = 1'b0;
          end
        end
        valid_o[k] |= win[e][k];
        slot_o[k]  |= win[e][k] ? SLOT_W'(e) : '0;
        row_o[k]   |= win[e][k] ? op_row[e][k] : '0;
        we_o[k]    |= win[e][k] && !load_i[e];
      end
    end
  end

  // SERVED LANES AND STORE DATA
  // Lanes of the winning op on the picked row share one address and one
  // access. A store writes the data of its highest such lane.
  always_comb begin
    lanes_o = '0;
    wdata_o = '0;
    for (int e = 0; e < WINDOW_OPS; e++) begin
      for (int k = 0; k < NCOLS; k++) begin
        pmask_t served;
        pmask_t top;
        for (int i = 0; i < LANES16; i++) begin
          served[i] = hit[e][k][i] && win[e][k] && lane_row[e][i] == op_row[e][k];
        end
        top         = served & ~lanes_above(served);
        lanes_o[e] |= served;
        for (int i = 0; i < LANES16; i++) begin
          wdata_o[k] |= top[i] ? data_i[e][i*VM_COL_W +: VM_COL_W] : '0;
        end
      end
    end
  end

endmodule
