// Picks one row for every bank column from the waiting lanes of the scheduler ops, oldest op first.
module pds_vlsu_pick
  import pds_pkg::*;
#(
  parameter int unsigned SCHED_OPS = 4,
  parameter int unsigned NCOLS     = VM_BANKS * VM_COLS,
  parameter int unsigned COL_IDX   = $clog2(NCOLS),
  parameter int unsigned PTR_W     = $clog2(SCHED_OPS),
  parameter int unsigned HADDR_W   = VM_ADDR_W - 1
) (
  input  logic [PTR_W-1:0]                                   head_i,
  input  logic [SCHED_OPS-1:0]                               load_i,
  input  pmask_t [SCHED_OPS-1:0]                             wait_i,      // lanes not yet picked
  input  logic [SCHED_OPS-1:0][LANES16-1:0][HADDR_W-1:0]     lane_half_i,
  input  vreg_t [SCHED_OPS-1:0]                              data_i,

  output logic [NCOLS-1:0]                                   valid_o,
  output logic [NCOLS-1:0][PTR_W-1:0]                        op_o,
  output logic [NCOLS-1:0]                                   we_o,
  output logic [NCOLS-1:0][VM_ROW_W-1:0]                     row_o,
  output logic [NCOLS-1:0][VM_COL_W-1:0]                     wdata_o,
  output pmask_t [SCHED_OPS-1:0]                             lanes_o      // lanes served by the picked rows
);

  // LANE FIELDS
  logic [SCHED_OPS-1:0][LANES16-1:0][COL_IDX-1:0]   lane_col;
  logic [SCHED_OPS-1:0][LANES16-1:0][VM_ROW_W-1:0]  lane_row;

  always_comb begin
    for (int e = 0; e < SCHED_OPS; e++) begin
      for (int i = 0; i < LANES16; i++) begin
        lane_col[e][i] = lane_half_i[e][i][COL_IDX-1:0];
        lane_row[e][i] = lane_half_i[e][i][HADDR_W-1:COL_IDX];
      end
    end
  end

  // LOWEST WAITING LANE OF EACH OP ON EACH COLUMN
  logic [SCHED_OPS-1:0][NCOLS-1:0]                  op_any;
  logic [SCHED_OPS-1:0][NCOLS-1:0][VM_ROW_W-1:0]    op_row;

  always_comb begin
    op_any = '0;
    op_row = '0;
    for (int e = 0; e < SCHED_OPS; e++) begin
      for (int i = LANES16 - 1; i >= 0; i--) begin
        if (wait_i[e][i]) begin
          op_any[e][lane_col[e][i]] = 1'b1;
          op_row[e][lane_col[e][i]] = lane_row[e][i];
        end
      end
    end
  end

  // OLDEST OP ON EACH COLUMN
  // Every access to one address goes through one column, so serving each
  // column in op order keeps loads and stores to an address in issue order.
  always_comb begin
    valid_o = '0;
    op_o    = '0;
    row_o   = '0;
    we_o    = '0;
    for (int age = SCHED_OPS - 1; age >= 0; age--) begin
      logic [PTR_W-1:0] e;
      e = head_i + PTR_W'(age);
      for (int k = 0; k < NCOLS; k++) begin
        if (op_any[e][k]) begin
          valid_o[k] = 1'b1;
          op_o[k]    = e;
          row_o[k]   = op_row[e][k];
          we_o[k]    = !load_i[e];
        end
      end
    end
  end

  // SERVED LANES AND STORE DATA
  // Lanes of the picked op on the picked row share one address and one
  // access. A store writes the data of its highest such lane.
  always_comb begin
    wdata_o = '0;
    for (int e = 0; e < SCHED_OPS; e++) begin
      for (int i = 0; i < LANES16; i++) begin
        logic [COL_IDX-1:0] k;
        k = lane_col[e][i];
        lanes_o[e][i] = wait_i[e][i] && op_o[k] == PTR_W'(e) && row_o[k] == lane_row[e][i];
        if (lanes_o[e][i]) begin
          wdata_o[k] = data_i[e][i*VM_COL_W +: VM_COL_W];
        end
      end
    end
  end

endmodule
