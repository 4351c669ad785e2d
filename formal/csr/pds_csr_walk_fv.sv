// Formal harness of one whole CSR walk over a memory whose row_ptr, col_idx and values the solver chooses.
module pds_csr_walk_fv
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned QUEUE = 2,     // SpMV queue: 0 index, 1 value, 2 row number
  parameter bit          JACC  = 1'b0,  // JACC walk on the value and row-number queues instead
  parameter int unsigned NZ    = 40,    // row_ptr values stay below this
  parameter int unsigned PICK_BYTES = JACC ? 20 : 2  // bytes of the followed nonzero
) (
  input  logic                          clk_i,

  // FREE STIMULUS
  input  logic [2:0]                    accept_i,      // read ports: 0, 1 first cursor, 2 row-number cursor
  input  logic                          rvalid_i,
  input  logic                          pop_i,
  input  logic                          jrow_ready_i,
  input  logic                          jrow_add_i,    // JACC adds its oldest row in flight
  input  logic [63:0]                   walk_pace_i,   // free choices of the abstract row walkers
  input  logic [63:0]                   row_pace_i,

  // WALK AND MEMORY, held by assumption
  input  logic [VM_ADDR_W-1:0]          data_base_c,
  input  logic [2:0]                    first_c,
  input  logic [2:0]                    end_c,
  input  logic [7:0][31:0]              rp_word_c,
  input  logic [8*PICK_BYTES-1:0]       pick_data_c,   // the followed nonzero's element or JACC row
  input  logic [31:0]                   fill_c,        // every other word from line 1 on
  input  logic [5:0]                    pick_c         // the followed nonzero of the walk
);

  localparam queue_e      KIND       = JACC ? QUEUE_VALUE : queue_e'(QUEUE);
  localparam int unsigned ROWS       = 2;
  localparam int unsigned WORDS      = 2;
  localparam int unsigned MEMQ       = 4;   // reads in flight in the memory
  localparam int unsigned WALK_ROWS  = 4;   // rows 0 to 3 of row_ptr

  // RESET AND HELD INPUTS
  logic init_q = 1'b1;
  logic go_q = 1'b0;
  logic rst_n;
  logic [7:0][7:0] rp_c;                // row_ptr[r], whose upper bits are zero
  logic [$bits(rp_word_c)+$bits(pick_data_c)+VM_ADDR_W+43:0] held;
  logic [$bits(held)-1:0] held_q;

  assign held  = {data_base_c, first_c, end_c, rp_word_c, pick_data_c, fill_c, pick_c};
  assign rst_n = !init_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    go_q   <= init_q;
    held_q <= held;
  end

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      rp_c[r] = rp_word_c[r][7:0];
    end
  end

  // Row_ptr stays in the first 32 bytes of line 0, the array above that line.
  // The abstract row walkers take row_ptr from the harness, so its place in
  // the line is left to the proof of the line reader.
  always_comb begin
    assume (init_q || held == held_q);
    assume (end_c <= 3'(WALK_ROWS));
    assume (data_base_c >= VM_ADDR_W'(LINE_BYTES));
    for (int e = 0; e < 8; e++) begin
      assume (rp_word_c[e] < 32'(NZ));
      assume (rp_word_c[e][31:8] == '0);
    end
  end

  // DESCRIPTOR
  // The base is aligned as the configuration registers align it, and the
  // limits follow the specification's rule for the end of vector memory.
  vmaddr_t      rp_al;
  vmaddr_t      data_al;
  walk_limits_t limits;

  assign rp_al   = '0;
  assign data_al = JACC ? {data_base_c[VM_ADDR_W-1:2], 2'b00} : {data_base_c[VM_ADDR_W-1:1], 1'b0};

  assign limits.entries    = ENT_W'((19'h40000 - 19'(rp_al)) >> 2);
  assign limits.col_nz     = VM_ADDR_W'((19'h40000 - 19'(data_al)) >> 1);
  assign limits.val_nz     = VM_ADDR_W'((19'h40000 - 19'(data_al)) >> 1);
  assign limits.jacc_bytes = 19'h40000 - 19'(data_al);

  // ROW WALKERS
  // The cursors are built with the abstract row walker, which takes row_ptr
  // and its own free choices from the row_ptr read data. The line reader
  // itself is checked against the same walk in a proof of its own.
  logic [MEM_W-1:0] walk_line;
  logic [MEM_W-1:0] row_line;

  always_comb begin
    walk_line = '0;
    row_line  = '0;
    for (int r = 0; r < 8; r++) begin
      walk_line[32*r +: 32] = 32'(rp_c[r]);
      row_line[32*r +: 32]  = 32'(rp_c[r]);
    end
    walk_line[512 +: 64] = walk_pace_i;
    row_line[512 +: 64]  = row_pace_i;
  end

  // DESIGN
  // The SpMV tasks run the chosen queue alone. The JACC tasks run the value
  // queue, which sends the rows, and the row-number queue gated by its block
  // ends. The walk starts in the first cycle after reset, a state the same as
  // that after a mode write.
  logic [2:0]               req;
  logic [2:0][WADDR_W-1:0]  addr;
  logic [2:0]               accept;
  logic [2:0]               resp_valid;
  logic [MEM_W-1:0]         rdata;

  logic                     ready;
  chunk_t                   chunk;
  logic                     chunk_empty;
  logic                     done;
  logic                     error;
  logic                     jrow_valid;
  logic [JROW_W-1:0]        jrow_row;
  logic                     jrow_end;
  logic [POS_W-1:0]         blocks;
  logic                     jrow_added;
  logic [2:0]               in_flight_q = '0;

  // JACC adds the rows sent in order, any number of cycles later, and never drops them here.
  assign jrow_added = rst_n && jrow_add_i && in_flight_q != '0;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 3'(jrow_valid && jrow_ready_i) - 3'(jrow_added);
    end
  end

  pds_csr_cursor #(
    .KIND  (KIND),
    .ROWS  (ROWS),
    .WORDS (WORDS)
  ) u_cursor (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .clear_i          (1'b0),
    .flush_i          (1'b0),
    .idle_i           (1'b0),
    .ctx_load_i       (1'b0),
    .ctx_i            ('0),
    .ctx_o            (),
    .go_i             (go_q),
    .jacc_i           (JACC),
    .rp_base_i        (rp_al),
    .data_base_i      (data_al),
    .limits_i         (limits),
    .first_i          (16'(first_c)),
    .end_i            (16'(end_c)),
    .done_o           (done),
    .error_o          (error),
    .req_o            (req[1:0]),
    .addr_o           (addr[1:0]),
    .accept_i         (accept[1:0]),
    .resp_valid_i     (resp_valid[1:0]),
    .resp_data_i      ({rdata, walk_line}),
    .pop_i            (JACC ? 1'b0 : pop_i),
    .ready_o          (ready),
    .count_o          (),
    .chunk_o          (chunk),
    .chunk_empty_o    (chunk_empty),
    .pos_o            (),
    .jrow_valid_o     (jrow_valid),
    .jrow_ready_i     (jrow_ready_i),
    .jrow_added_i     (jrow_added),
    .jrow_dropped_i   (1'b0),
    .jrow_row_o       (jrow_row),
    .jrow_block_end_o (jrow_end),
    .blocks_o         (blocks),
    .blocks_i         ('0)
  );

  logic   row_ready;
  chunk_t row_chunk;
  logic   row_empty;
  logic   row_done;
  logic   row_error;

  if (JACC) begin : g_row
    logic [1:0]              row_req;
    logic [1:0][WADDR_W-1:0] row_addr;

    pds_csr_cursor #(
      .KIND  (QUEUE_ROW),
      .ROWS  (ROWS),
      .WORDS (WORDS)
    ) u_row (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .clear_i          (1'b0),
      .flush_i          (1'b0),
      .idle_i           (1'b0),
      .ctx_load_i       (1'b0),
      .ctx_i            ('0),
      .ctx_o            (),
      .go_i             (go_q),
      .jacc_i           (1'b1),
      .rp_base_i        (rp_al),
      .data_base_i      (data_al),
      .limits_i         (limits),
      .first_i          (16'(first_c)),
      .end_i            (16'(end_c)),
      .done_o           (row_done),
      .error_o          (row_error),
      .req_o            (row_req),
      .addr_o           (row_addr),
      .accept_i         ({1'b0, accept[2]}),
      .resp_valid_i     ({1'b0, resp_valid[2]}),
      .resp_data_i      ({{MEM_W{1'b0}}, row_line}),
      .pop_i            (pop_i),
      .ready_o          (row_ready),
      .count_o          (),
      .chunk_o          (row_chunk),
      .chunk_empty_o    (row_empty),
      .pos_o            (),
      .jrow_valid_o     (),
      .jrow_ready_i     (1'b0),
      .jrow_added_i     (1'b0),
      .jrow_dropped_i   (1'b0),
      .jrow_row_o       (),
      .jrow_block_end_o (),
      .blocks_o         (),
      .blocks_i         (blocks)
    );

    assign req[2]  = row_req[0];
    assign addr[2] = row_addr[0];

    logic unused_row;
    assign unused_row = ^{row_req[1], row_addr[1]};
  end else begin : g_no_row
    assign req[2]    = 1'b0;
    assign addr[2]   = '0;
    assign row_ready = 1'b0;
    assign row_chunk = '0;
    assign row_empty = 1'b1;
    assign row_done  = 1'b0;
    assign row_error = 1'b0;
  end

  // MEMORY
  // One read is accepted a cycle on any port that asks, and the answers come
  // in accept order after any delay.
  logic [MEMQ-1:0][WADDR_W-1:0] mq_addr_q;
  logic [MEMQ-1:0][1:0]         mq_port_q;
  logic [2:0]                   mq_count_q = '0;
  logic [1:0]                   accept_port;
  logic                         rvalid;

  assign accept = accept_i;
  assign rvalid = rvalid_i;

  always_comb begin
    assume ((accept & ~req) == '0);
    assume ((accept & (accept - 3'd1)) == '0);
    assume (mq_count_q != 3'(MEMQ) || accept == '0);
    assume (!rvalid || mq_count_q != '0);
  end

  always_comb begin
    accept_port = '0;
    for (int p = 0; p < 3; p++) begin
      if (accept[p]) begin
        accept_port = 2'(p);
      end
    end
  end

  always_comb begin
    resp_valid = '0;
    resp_valid[mq_port_q[0]] = rvalid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      mq_count_q <= '0;
    end else begin
      if (rvalid) begin
        for (int slot = 0; slot < MEMQ - 1; slot++) begin
          mq_addr_q[slot] <= mq_addr_q[slot + 1];
          mq_port_q[slot] <= mq_port_q[slot + 1];
        end
      end
      if (accept != '0) begin
        mq_addr_q[mq_count_q - 3'(rvalid)] <= addr[accept_port];
        mq_port_q[mq_count_q - 3'(rvalid)] <= accept_port;
      end
      mq_count_q <= mq_count_q + 3'(accept != '0) - 3'(rvalid);
    end
  end

  // REFERENCE WALK
  // Rows FIRST to END - 1, cut at the first row whose row_ptr[r+1] falls or
  // puts the array past the end of vector memory.
  logic [7:0]  row_fail;
  logic        fail_found;
  logic [2:0]  stop_row;
  logic [7:0]  base_nz;
  logic [7:0]  total;
  logic [7:0]  chunks;
  logic [2:0]  full_rows;              // non-empty rows emitted
  logic [2:0]  single_rows;            // rows of one nonzero emitted
  logic [2:0]  empty_rows;             // empty rows inside the walk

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
  assign total   = (end_c > first_c) ? rp_c[stop_row] - base_nz : '0;
  assign chunks  = (total + 8'd31) >> 5;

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

  // FOLLOWED NONZERO
  // Its row, whether it ends that row, and its array contents
  logic [7:0]          pick_abs;
  logic                pick_in;
  logic                pick_end;
  logic [15:0]         pick_row;
  logic [VM_ADDR_W:0]  pick_addr;
  logic [15:0]         pick_elem;
  logic [JROW_W-1:0]   pick_jrow;

  assign pick_abs = base_nz + 8'(pick_c);
  assign pick_in  = 8'(pick_c) < total;

  always_comb begin
    pick_end = 1'b0;
    pick_row = '0;
    for (int r = 0; r < WALK_ROWS; r++) begin
      if (3'(r) >= first_c && 3'(r) < stop_row && pick_abs >= rp_c[r] && pick_abs < rp_c[r+1]) begin
        pick_row = 16'(r);
        pick_end = pick_abs == rp_c[r+1] - 8'd1;
      end
    end
    pick_end = pick_end && pick_in;
  end

  always_comb begin
    if (JACC) begin
      pick_addr = (VM_ADDR_W + 1)'(data_al) + (VM_ADDR_W + 1)'(pick_abs) * (VM_ADDR_W + 1)'(JROW_BYTES);
    end else begin
      pick_addr = (VM_ADDR_W + 1)'(data_al) + (VM_ADDR_W + 1)'({pick_abs, 1'b0});
    end
  end

  assign pick_elem = pick_data_c[15:0];
  assign pick_jrow = JROW_W'(pick_data_c);

  // MEMORY CONTENTS
  // Line 0 holds row_ptr in its first 32 bytes and zeros above. From line 1
  // on, the followed nonzero holds the solver's value at its own address and
  // every other 32-bit word holds the fill word. The cursor only moves array
  // data, so a lane that takes a wrong element or bit, or keeps data it
  // should clear, differs from the reference for some choice of the two.
  function automatic logic [MEM_W-1:0] line_of(logic [WADDR_W-1:0] line);
    logic [VM_ADDR_W:0] delta;
    for (int e = 0; e < MEM_W / 16; e++) begin
      delta = {1'b0, line, LINE_OFF_W'(2 * e)} - pick_addr;
      line_of[16*e +: 16] = fill_c[16 * (e % 2) +: 16];
      if (JACC && delta < (VM_ADDR_W + 1)'(PICK_BYTES)) begin
        line_of[16*e +: 16] = 16'(pick_data_c >> (8 * delta[4:0]));
      end
      if (!JACC && {1'b0, line, LINE_OFF_W'(2 * e)} == pick_addr) begin
        line_of[16*e +: 16] = pick_data_c[15:0];
      end
    end
    if (line == '0) begin
      line_of = '0;
      line_of[$bits(rp_word_c)-1:0] = rp_word_c;
    end
  endfunction

  assign rdata = line_of(mq_addr_q[0]);

  // SPMV CHUNKS
  // A chunk is seen on the outputs the cycle after its pop. Chunk n must hold
  // nonzeros 32n on, so the followed one is checked in the lane it owns.
  logic             popped_q = 1'b0;
  logic             ready_q = 1'b0;
  logic             got;
  logic             ended;
  logic [3:0]       taken_q = '0;      // chunks handed out
  logic [1:0]       seen_q = '0;       // chunks that held the followed nonzero, as a row end in the row-number queue
  logic             in_chunk;
  logic [4:0]       lane;
  logic [7:0]       left;
  logic [CNT_W-1:0] exp_count;
  logic [CNT_W-1:0] exp_ends;

  assign got      = popped_q && !chunk_empty;
  assign ended    = popped_q && ready_q && chunk_empty;
  assign lane     = pick_c[4:0];
  assign in_chunk = got && 4'(pick_c[5]) == taken_q;
  assign left     = total - {taken_q, 5'b0};

  always_comb begin
    exp_count = (left >= 8'd32) ? CNT_W'(LANES) : CNT_W'(left);
    exp_ends  = '0;
    for (int r = 0; r < WALK_ROWS; r++) begin
      if (3'(r) >= first_c && 3'(r) < stop_row && rp_c[r+1] > rp_c[r]
          && ((rp_c[r+1] - 8'd1 - base_nz) >> 5) == 8'(taken_q)) begin
        exp_ends = exp_ends + CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    popped_q <= pop_i && !JACC && rst_n;
    ready_q  <= ready;
    if (got) begin
      taken_q <= taken_q + 4'd1;
    end
    if (in_chunk && (KIND == QUEUE_ROW ? chunk.mask[lane] : CNT_W'(lane) < chunk.count)) begin
      seen_q <= seen_q + 2'd1;
    end
  end

  if (!JACC) begin : g_spmv
    a_inside:   assert property (@(posedge clk_i) !got || 8'(taken_q) < chunks);
    a_all_out:  assert property (@(posedge clk_i) !ended || 8'(taken_q) == chunks);
    a_once:     assert property (@(posedge clk_i)
      !ended || seen_q == 2'(KIND == QUEUE_ROW ? pick_end : pick_in));
    a_granted:  assert property (@(posedge clk_i) !got || ready_q);

    if (KIND == QUEUE_ROW) begin : g_row_chk
      a_ends:     assert property (@(posedge clk_i) !got || chunk.count == exp_ends);
      a_row_mask: assert property (@(posedge clk_i) !in_chunk || chunk.mask[lane] == pick_end);
      a_row_lane: assert property (@(posedge clk_i)
        !in_chunk || chunk.lanes[lane] == (pick_end ? pick_row : 16'd0));
    end else begin : g_data_chk
      a_count:    assert property (@(posedge clk_i) !got || chunk.count == exp_count);
      a_lane:     assert property (@(posedge clk_i)
        !in_chunk || chunk.lanes[lane] == (pick_in ? pick_elem : 16'd0));
      if (KIND == QUEUE_VALUE) begin : g_mask
        a_val_mask: assert property (@(posedge clk_i) !in_chunk || chunk.mask[lane] == pick_end);
      end
    end

    a_error: assert property (@(posedge clk_i) !rst_n || !done || error == fail_found);

    // A complete walk of two single-nonzero rows and an empty one, and a walk cut by an error
    c_walk:  cover property (@(posedge clk_i)
      ended && !fail_found && single_rows >= 3'd2 && empty_rows != '0);
    c_error: cover property (@(posedge clk_i) ended && fail_found && total != '0);
  end

  // JACC ROWS
  // Row m of the stream must be nonzero m of the walk, with its block end
  // exactly at the last nonzero of its CSR row.
  logic       fire;
  logic [5:0] sent_q = '0;             // rows sent
  logic [2:0] block_ends_q = '0;       // block ends sent
  logic [1:0] pick_sent_q = '0;
  logic       pick_fire;
  logic       fire_q = 1'b0;

  assign fire      = rst_n && jrow_valid && jrow_ready_i;
  assign pick_fire = fire && sent_q == pick_c;

  always_ff @(posedge clk_i) begin
    fire_q <= fire;
    if (fire) begin
      sent_q <= sent_q + 6'd1;
    end
    if (fire && jrow_end) begin
      block_ends_q <= block_ends_q + 3'd1;
    end
    if (pick_fire) begin
      pick_sent_q <= pick_sent_q + 2'd1;
    end
  end

  // ROW NUMBERS (JACC)
  // Each pop must return the next non-empty row of the walk, and only after
  // that row's block end has been sent.
  logic       row_popped_q = 1'b0;
  logic       row_ready_q = 1'b0;
  logic       row_got;
  logic       row_ended;
  logic [2:0] rows_taken_q = '0;
  logic [2:0] block_q = '0;            // row to search from for the next pop
  logic       exp_block;
  logic [2:0] exp_block_row;

  assign row_got   = row_popped_q && !row_empty;
  assign row_ended = row_popped_q && row_ready_q && row_empty;

  always_comb begin
    exp_block     = 1'b0;
    exp_block_row = '0;
    for (int r = WALK_ROWS - 1; r >= 0; r--) begin
      if (3'(r) >= block_q && 3'(r) < stop_row && rp_c[r+1] != rp_c[r]) begin
        exp_block     = 1'b1;
        exp_block_row = 3'(r);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_popped_q <= pop_i && JACC && rst_n;
    row_ready_q  <= row_ready;
    if (go_q) begin
      block_q <= first_c;
    end else if (row_got) begin
      block_q <= exp_block_row + 3'd1;
    end
    if (row_got) begin
      rows_taken_q <= rows_taken_q + 3'd1;
    end
  end

  if (JACC) begin : g_jacc
    a_rows_inside: assert property (@(posedge clk_i) !fire || 8'(sent_q) < total);
    a_rows_all:    assert property (@(posedge clk_i) !rst_n || !done || 8'(sent_q) == total);
    a_row_once:    assert property (@(posedge clk_i) !rst_n || !done || pick_sent_q == 2'(pick_in));
    a_row_data:    assert property (@(posedge clk_i) !pick_fire || jrow_row == pick_jrow);
    a_row_end:     assert property (@(posedge clk_i) !pick_fire || jrow_end == pick_end);
    a_error:       assert property (@(posedge clk_i) !rst_n || !done || error == fail_found);

    a_block_row:   assert property (@(posedge clk_i)
      !row_got || (exp_block && row_chunk.lanes[0] == 16'(exp_block_row) && row_chunk.mask == LANES'(1)
                   && row_chunk.count == CNT_W'(1)));
    a_block_sent:  assert property (@(posedge clk_i) !row_got || rows_taken_q < block_ends_q);
    a_blocks_all:  assert property (@(posedge clk_i) !row_ended || !exp_block);
    a_row_granted: assert property (@(posedge clk_i) !row_got || row_ready_q);
    a_row_error:   assert property (@(posedge clk_i) !rst_n || !row_done || row_error == fail_found);

    c_walk:   cover property (@(posedge clk_i)
      row_ended && done && !fail_found && single_rows >= 3'd2 && empty_rows != '0);
    c_stream: cover property (@(posedge clk_i) fire && fire_q && sent_q >= 6'd2 && full_rows >= 3'd2);
    c_error:  cover property (@(posedge clk_i) row_ended && done && fail_found && total != '0);
  end

  logic unused;
  assign unused = ^{chunk.next_row, row_chunk.next_row, blocks, jrow_end,
                    row_done, row_error, ready_q, row_ready_q};

endmodule
