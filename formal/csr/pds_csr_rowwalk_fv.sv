// Formal harness of the row walker that checks its row-end stream entry by entry against the walk.
module pds_csr_rowwalk_fv
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter bit          JACC = 1'b0,
  parameter int unsigned NZ   = 40      // row_ptr values stay below this
) (
  input  logic                 clk_i,

  // FREE STIMULUS
  input  logic                 accept_i,
  input  logic                 rvalid_i,
  input  logic                 pop_i,

  // WALK, held by assumption
  input  logic [4:0]           rp_base_c,
  input  logic [VM_ADDR_W-1:0] data_base_c,
  input  logic [2:0]           first_c,
  input  logic [2:0]           end_c,
  input  logic [7:0][31:0]     rp_word_c
);

  localparam int unsigned MEMQ      = 2;   // the reader keeps two reads in flight at most
  localparam int unsigned WALK_ROWS = 4;

  logic init_q = 1'b1;
  logic go_q = 1'b0;
  logic rst_n;
  logic [7:0][7:0] rp_c;                // row_ptr[r], whose upper bits are zero
  logic [$bits(rp_word_c)+VM_ADDR_W+10:0] held;
  logic [$bits(held)-1:0] held_q;

  assign held  = {rp_base_c, data_base_c, first_c, end_c, rp_word_c};
  assign rst_n = !init_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    go_q   <= init_q;
    held_q <= held;
  end

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      rp_c[r] = rp_word_c[3'(r) + rp_base_c[4:2]][7:0];
    end
  end

  always_comb begin
    assume (init_q || held == held_q);
    assume (end_c <= 3'(WALK_ROWS));
    assume ({2'b00, rp_base_c[4:2]} + {2'b00, end_c} <= 5'd7);
    assume (data_base_c >= VM_ADDR_W'(LINE_BYTES));
    for (int e = 0; e < 8; e++) begin
      assume (rp_word_c[e] < 32'(NZ));
      assume (rp_word_c[e][31:8] == '0);
    end
  end

  // DESCRIPTOR
  vmaddr_t      rp_al;
  vmaddr_t      data_al;
  walk_limits_t limits;

  assign rp_al   = {13'b0, rp_base_c[4:2], 2'b00};
  assign data_al = JACC ? {data_base_c[VM_ADDR_W-1:2], 2'b00} : {data_base_c[VM_ADDR_W-1:1], 1'b0};

  assign limits.entries    = ENT_W'((19'h40000 - 19'(rp_al)) >> 2);
  assign limits.col_nz     = VM_ADDR_W'((19'h40000 - 19'(data_al)) >> 1);
  assign limits.val_nz     = VM_ADDR_W'((19'h40000 - 19'(data_al)) >> 1);
  assign limits.jacc_bytes = 19'h40000 - 19'(data_al);

  // DESIGN
  logic             req;
  logic [WADDR_W-1:0] addr;
  logic             rvalid;
  logic [MEM_W-1:0] rdata;
  logic             base_valid;
  logic [NZ_W-1:0]  base;
  logic             out_valid;
  row_end_t         out;
  logic             error;

  pds_csr_rowwalk #(
    .ROWS (2)
  ) u_walk (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .flush_i      (1'b0),
    .go_i         (go_q),
    .jacc_i       (JACC),
    .rp_base_i    (rp_al),
    .limits_i     (limits),
    .start_row_i  (16'(first_c)),
    .end_row_i    (16'(end_c)),
    .base_known_i (1'b0),
    .base_i       ('0),
    .base_valid_o (base_valid),
    .base_o       (base),
    .req_o        (req),
    .addr_o       (addr),
    .accept_i     (accept_i),
    .resp_valid_i (rvalid),
    .resp_data_i  (rdata),
    .out_valid_o  (out_valid),
    .out_ready_i  (pop_i),
    .out_o        (out),
    .error_o      (error)
  );

  // MEMORY
  // Reads are accepted one a cycle and answered in order after any delay.
  // Line 0 holds row_ptr in its first 32 bytes and every other line reads
  // as zero.
  logic [MEMQ-1:0][WADDR_W-1:0] mq_addr_q;
  logic [2:0]                   mq_count_q = '0;

  assign rvalid = rvalid_i;

  always_comb begin
    assume (!accept_i || req);
    assume (mq_count_q != 3'(MEMQ) || !accept_i);
    assume (!rvalid || mq_count_q != '0);
  end

  always_comb begin
    rdata = '0;
    if (mq_addr_q[0] == '0) begin
      rdata[$bits(rp_word_c)-1:0] = rp_word_c;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      mq_count_q <= '0;
    end else begin
      if (rvalid) begin
        for (int slot = 0; slot < MEMQ - 1; slot++) begin
          mq_addr_q[slot] <= mq_addr_q[slot + 1];
        end
      end
      if (accept_i) begin
        mq_addr_q[mq_count_q - 3'(rvalid)] <= addr;
      end
      mq_count_q <= mq_count_q + 3'(accept_i) - 3'(rvalid);
    end
  end

  // REFERENCE WALK
  logic [7:0] row_fail;
  logic       fail_found;
  logic [2:0] stop_row;
  logic [7:0] base_nz;
  logic [2:0] full_rows;
  logic [2:0] single_rows;
  logic [2:0] empty_rows;
  logic       last_full;                // the walk's last row is emitted and not empty

  always_comb begin
    row_fail   = '0;
    fail_found = 1'b0;
    stop_row   = end_c;
    for (int r = 0; r < WALK_ROWS; r++) begin
      if (JACC) begin
        row_fail[r] = (rp_c[r+1] < rp_c[r])
                      || (34'(data_al) + 34'(rp_c[r+1]) * 34'(JROW_BYTES) > 34'(VM_END));
      end else begin
        row_fail[r] = (rp_c[r+1] < rp_c[r])
                      || (34'(data_al) + {1'b0, rp_c[r+1], 1'b0} > 34'(VM_END));
      end
    end
    for (int r = WALK_ROWS - 1; r >= 0; r--) begin
      if (3'(r) >= first_c && 3'(r) < end_c && row_fail[r]) begin
        fail_found = 1'b1;
        stop_row   = 3'(r);
      end
    end
  end

  assign base_nz = rp_c[first_c];

  always_comb begin
    full_rows   = '0;
    single_rows = '0;
    empty_rows  = '0;
    for (int r = 0; r < WALK_ROWS; r++) begin
      if (3'(r) >= first_c && 3'(r) < stop_row) begin
        full_rows   = full_rows + 3'(rp_c[r+1] != rp_c[r]);
        single_rows = single_rows + 3'(rp_c[r+1] == rp_c[r] + 8'd1);
        empty_rows  = empty_rows + 3'(rp_c[r+1] == rp_c[r]);
      end
    end
  end

  assign last_full = !fail_found && end_c > first_c && rp_c[end_c] != rp_c[end_c - 3'd1];

  // EXPECTED STREAM
  // The next entry is the first non-empty row from the row pointer on, and
  // the walk end rides on the last row when that row is full. Otherwise one
  // more entry, with no row, ends the walk.
  logic [2:0]  row_q = '0;
  logic        over_q = 1'b0;          // the walk end has been popped
  logic        fire;
  logic        exp_has_row;
  logic        exp_end;
  logic [2:0]  exp_row;
  logic [7:0]  exp_last;

  assign fire = rst_n && out_valid && pop_i;

  always_comb begin
    exp_has_row = 1'b0;
    exp_row     = '0;
    for (int r = WALK_ROWS - 1; r >= 0; r--) begin
      if (3'(r) >= row_q && 3'(r) < stop_row && rp_c[r+1] != rp_c[r]) begin
        exp_has_row = 1'b1;
        exp_row     = 3'(r);
      end
    end
    exp_last = rp_c[exp_row + 3'd1] - base_nz - 8'd1;
    exp_end  = exp_has_row ? (last_full && exp_row == end_c - 3'd1) : 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (go_q) begin
      row_q <= first_c;
    end else if (fire) begin
      row_q <= exp_row + 3'd1;
      if (out.walk_end) begin
        over_q <= 1'b1;
      end
    end
  end

  a_has_row: assert property (@(posedge clk_i) !fire || out.has_row == exp_has_row);
  a_end:     assert property (@(posedge clk_i) !fire || out.walk_end == exp_end);
  a_row:     assert property (@(posedge clk_i) !fire || !exp_has_row || out.row == 16'(exp_row));
  a_last:    assert property (@(posedge clk_i) !fire || !exp_has_row || out.last == NZ_W'(exp_last));
  a_over:    assert property (@(posedge clk_i) !rst_n || !over_q || !out_valid);

  // BASE AND ERROR
  // The base may be read for a walk without rows, where it is never used.
  a_base:       assert property (@(posedge clk_i)
    !rst_n || !base_valid || end_c <= first_c || base == NZ_W'(base_nz));
  a_error_cause: assert property (@(posedge clk_i) !rst_n || !error || fail_found);
  a_error_end:   assert property (@(posedge clk_i)
    !(rst_n && out_valid && out.walk_end && !out.has_row) || error == fail_found);

  // A complete walk of two single-nonzero rows and an empty one, and a cut walk
  c_walk:  cover property (@(posedge clk_i) fire && out.walk_end && !fail_found
                           && single_rows >= 3'd2 && empty_rows != '0);
  c_error: cover property (@(posedge clk_i) fire && out.walk_end && fail_found && full_rows >= 3'd2);

endmodule
