// Abstract row walker for the cursor proofs that hands out the walk's row ends at any pace.
module pds_csr_rowwalk
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned ROWS = 8
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                flush_i,

  // START
  input  logic                go_i,
  input  logic                jacc_i,
  input  vmaddr_t             rp_base_i,
  input  walk_limits_t        limits_i,
  input  logic [ROWN_W-1:0]   start_row_i,
  input  logic [ROWN_W-1:0]   end_row_i,
  input  logic                base_known_i,
  input  logic [NZ_W-1:0]     base_i,
  output logic                base_valid_o,
  output logic [NZ_W-1:0]     base_o,

  // MEMORY
  output logic                req_o,
  output logic [WADDR_W-1:0]  addr_o,
  input  logic                accept_i,
  input  logic                resp_valid_i,
  input  logic [MEM_W-1:0]    resp_data_i,

  // ROW ENDS
  output logic                out_valid_o,
  input  logic                out_ready_i,
  output row_end_t            out_o,
  output logic                error_o
);

  localparam int unsigned WALK_ROWS = 4;   // rows the harness walks, 0 to 3

  // The harness drives the read data with row_ptr[0..7] in the low 256 bits
  // and the free choices of this walker from bit 512 on.
  logic [7:0][7:0]   rp;
  logic              emit;                // the next entry may appear
  logic              base_rise;
  logic              error_rise;
  logic [ROWN_W-1:0] free_row;
  logic [NZ_W-1:0]   free_last;
  logic [NZ_W-1:0]   free_base;
  logic [2:0]        first;
  logic [2:0]        last_row;

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      rp[r] = resp_data_i[32*r +: 8];
    end
  end

  assign emit       = resp_data_i[512];
  assign base_rise  = resp_data_i[513];
  assign error_rise = resp_data_i[514];
  assign free_row   = resp_data_i[515 +: ROWN_W];
  assign free_last  = resp_data_i[531 +: NZ_W];
  assign free_base  = resp_data_i[548 +: NZ_W];
  // The rows are taken at go, as the start row input moves with the pops.
  always_ff @(posedge clk_i) begin
    if (go_i) begin
      first    <= start_row_i[2:0];
      last_row <= end_row_i[2:0];
    end
  end

  // WALK
  // Rows fail by the rule the line reader checks, with the limits of the walk.
  logic [7:0] row_fail;
  logic       fail_found;
  logic [2:0] stop_row;
  logic       last_full;

  always_comb begin
    row_fail   = '0;
    fail_found = 1'b0;
    stop_row   = last_row;
    for (int r = 0; r < WALK_ROWS; r++) begin
      if (jacc_i) begin
        row_fail[r] = (rp[r+1] < rp[r])
                      || ((VM_ADDR_W + 1)'(rp[r+1]) * (VM_ADDR_W + 1)'(JROW_BYTES) > limits_i.jacc_bytes);
      end else begin
        row_fail[r] = (rp[r+1] < rp[r])
                      || (VM_ADDR_W'(rp[r+1]) > limits_i.col_nz)
                      || (VM_ADDR_W'(rp[r+1]) > limits_i.val_nz);
      end
    end
    for (int r = WALK_ROWS - 1; r >= 0; r--) begin
      if (3'(r) >= first && 3'(r) < last_row && row_fail[r]) begin
        fail_found = 1'b1;
        stop_row   = 3'(r);
      end
    end
  end

  assign last_full = !fail_found && last_row > first && rp[last_row] != rp[last_row - 3'd1];

  // STREAM
  // The next entry is the first non-empty row from the row pointer on, or
  // the end of the walk when no such row is left.
  logic       active_q;
  logic       avail_q;
  logic       over_q;
  logic       base_valid_q;
  logic       error_q;
  logic [2:0] row_q;
  logic       exp_has_row;
  logic [2:0] exp_row;
  logic       pop;

  always_comb begin
    exp_has_row = 1'b0;
    exp_row     = '0;
    for (int r = WALK_ROWS - 1; r >= 0; r--) begin
      if (3'(r) >= row_q && 3'(r) < stop_row && rp[r+1] != rp[r]) begin
        exp_has_row = 1'b1;
        exp_row     = 3'(r);
      end
    end
  end

  assign out_valid_o = avail_q;
  assign pop         = avail_q && out_ready_i;

  always_comb begin
    out_o          = '0;
    out_o.has_row  = exp_has_row;
    out_o.walk_end = exp_has_row ? (last_full && exp_row == last_row - 3'd1) : 1'b1;
    out_o.row      = exp_has_row ? ROWN_W'(exp_row) : free_row;
    out_o.last     = exp_has_row ? NZ_W'(rp[exp_row + 3'd1] - rp[first] - 8'd1) : free_last;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      active_q     <= 1'b0;
      avail_q      <= 1'b0;
      over_q       <= 1'b0;
      base_valid_q <= 1'b0;
      error_q      <= 1'b0;
    end else if (go_i) begin
      active_q     <= 1'b1;
      row_q        <= start_row_i[2:0];
      avail_q      <= emit;
      base_valid_q <= base_rise;
    end else if (active_q) begin
      if (pop) begin
        row_q <= exp_row + 3'd1;
        if (out_o.walk_end) begin
          over_q <= 1'b1;
        end
      end
      avail_q <= (avail_q && !pop) || (emit && !over_q && !(pop && out_o.walk_end));
      if (base_rise) begin
        base_valid_q <= 1'b1;
      end
      if (fail_found && (error_rise || (avail_q && !exp_has_row))) begin
        error_q <= 1'b1;
      end
    end
  end

  assign base_valid_o = base_valid_q;
  assign base_o       = (last_row > first) ? NZ_W'(rp[first]) : free_base;
  assign error_o      = error_q || (fail_found && avail_q && !exp_has_row);
  assign req_o        = 1'b0;
  assign addr_o       = '0;

  logic unused;
  assign unused = ^{rp_base_i, base_known_i, base_i, accept_i, resp_valid_i, limits_i.entries, ROWS,
                   start_row_i[ROWN_W-1:3], end_row_i[ROWN_W-1:3]};

endmodule
