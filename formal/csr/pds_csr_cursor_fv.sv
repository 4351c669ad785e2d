// Formal harness of one CSR queue cursor on a small SpMV walk over a symbolic row_ptr word.
module pds_csr_cursor_fv
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned QUEUE    = 2,     // 0 index, 1 value, 2 row number
  parameter bit          PROGRESS = 1'b0,  // memory always accepts and answers, pops always offered
  parameter int unsigned BOUND    = 16,    // cycles a queue with chunks left may hand out none
  parameter bit          CONTENT  = 1'b0   // also check each lane's row number or element
) (
  input  logic                   clk_i,

  // FREE STIMULUS
  input  logic                   mode_wr_i,
  input  logic                   mode_spmv_i,
  input  logic                   resume_i,
  input  logic [1:0]             accept_i,
  input  logic                   rvalid_i,
  input  logic                   pop_i,

  // DESCRIPTOR AND ROW_PTR WORD, held by assumption
  input  logic [4:0]             rp_base_c,
  input  logic [VM_ADDR_W-1:0]   col_base_c,
  input  logic [VM_ADDR_W-1:0]   val_base_c,
  input  logic [2:0]             first_c,
  input  logic [2:0]             end_c,
  input  logic [7:0][31:0]       rp_word_c
);

  localparam queue_e      KIND  = queue_e'(QUEUE);
  localparam int unsigned ROWS  = 2;
  localparam int unsigned WORDS = 4;
  localparam int unsigned MEMQ  = 8;   // reads in flight that the arbiter allows here

  // RESET AND DESCRIPTOR
  // The descriptor and the row_ptr word are free in the first cycle and hold
  // after it, so every walk of up to seven rows is covered.
  logic       init_q = 1'b1;
  logic       first_wr_q = 1'b1;
  logic       rst_n;
  logic [7:0][31:0] rp_c;              // row_ptr[r], from RP_BASE on
  logic [$bits(rp_word_c)+2*VM_ADDR_W+10:0] held;
  logic [$bits(held)-1:0] held_q;

  assign held  = {rp_base_c, col_base_c, val_base_c, first_c, end_c, rp_word_c};
  assign rst_n = !init_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    held_q <= held;
    if (rst_n) begin
      first_wr_q <= 1'b0;
    end
  end

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      rp_c[r] = rp_word_c[3'(r) + rp_base_c[4:2]];
    end
  end

  // Row_ptr stays in the first 32 bytes of vector-memory line 0, the arrays
  // above that line.
  always_comb begin
    assume (init_q || held == held_q);
    assume ({2'b00, rp_base_c[4:2]} + {2'b00, end_c} <= 5'd7);
    assume (col_base_c >= VM_ADDR_W'(LINE_BYTES));
    assume (val_base_c >= VM_ADDR_W'(LINE_BYTES));
    for (int e = 0; e < 8; e++) begin
      assume (rp_word_c[e] < 32'd128);
    end
  end

  // WALK CONTROL
  // Mode writes and resumes drive clear, flush and go with the timing of the
  // engine's registers. The walk starts with the first cycle after reset.
  logic    mode_wr;
  logic    spmv_wr;
  logic    resume;
  logic    active_q = 1'b0;
  logic    start_q = 1'b0;
  logic    go_q = 1'b0;
  vmaddr_t rp_al;
  vmaddr_t col_al;
  vmaddr_t val_al;
  vmaddr_t data_base;
  walk_limits_t limits;

  assign mode_wr = rst_n && (first_wr_q || (mode_wr_i && !PROGRESS));
  assign spmv_wr = mode_wr && (first_wr_q || mode_spmv_i);
  assign resume  = rst_n && resume_i && !PROGRESS && !first_wr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      start_q  <= 1'b0;
      go_q     <= 1'b0;
    end else begin
      start_q <= spmv_wr;
      go_q    <= (start_q && !mode_wr) || (resume && active_q && !mode_wr);
      if (mode_wr) begin
        active_q <= spmv_wr;
      end
    end
  end

  assign rp_al     = {13'b0, rp_base_c[4:2], 2'b00};
  assign col_al    = {col_base_c[VM_ADDR_W-1:1], 1'b0};
  assign val_al    = {val_base_c[VM_ADDR_W-1:1], 1'b0};
  assign data_base = (KIND == QUEUE_INDEX) ? col_al : val_al;

  // Limits from the end of vector memory, by the specification's rule
  assign limits.entries    = ENT_W'((19'h40000 - 19'(rp_al)) >> 2);
  assign limits.col_nz     = VM_ADDR_W'((19'h40000 - 19'(col_al)) >> 1);
  assign limits.val_nz     = VM_ADDR_W'((19'h40000 - 19'(val_al)) >> 1);
  assign limits.jacc_bytes = 19'h40000 - 19'(val_al);

  // DESIGN
  logic [1:0]               req;
  logic [1:0][WADDR_W-1:0]  addr;
  logic [1:0]               accept;
  logic [1:0]               resp_valid;
  logic [MEM_W-1:0]         rdata;
  logic [1:0][MEM_W-1:0]    rdata_both;

  assign rdata_both = {rdata, rdata};
  logic                     pop;
  logic                     ready;
  logic [QCOUNT_W-1:0]      count;
  chunk_t                   chunk;
  logic                     chunk_empty;
  logic [POS_W-1:0]         pos;
  logic                     done;
  logic                     error;
  logic                     jrow_valid;
  logic [JROW_W-1:0]        jrow_row;
  logic                     jrow_end;
  logic [POS_W-1:0]         blocks;

  assign pop = PROGRESS ? 1'b1 : pop_i;

  pds_csr_cursor #(
    .KIND  (KIND),
    .ROWS  (ROWS),
    .WORDS (WORDS)
  ) u_cursor (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .clear_i          (mode_wr),
    .flush_i          (mode_wr || resume),
    .idle_i           (!active_q),
    .ctx_load_i       (1'b0),
    .ctx_i            ('0),
    .ctx_o            (),
    .go_i             (go_q),
    .jacc_i           (1'b0),
    .rp_base_i        (rp_al),
    .data_base_i      (data_base),
    .limits_i         (limits),
    .first_i          (16'(first_c)),
    .end_i            (16'(end_c)),
    .done_o           (done),
    .error_o          (error),
    .req_o            (req),
    .addr_o           (addr),
    .accept_i         (accept),
    .resp_valid_i     (resp_valid),
    .resp_data_i      (rdata_both),
    .pop_i            (pop),
    .ready_o          (ready),
    .count_o          (count),
    .chunk_o          (chunk),
    .chunk_empty_o    (chunk_empty),
    .pos_o            (pos),
    .jrow_valid_o     (jrow_valid),
    .jrow_ready_i     (1'b0),
    .jrow_added_i     (1'b0),
    .jrow_dropped_i   (1'b0),
    .jrow_row_o       (jrow_row),
    .jrow_block_end_o (jrow_end),
    .blocks_o         (blocks),
    .blocks_i         ('0)
  );

  // MEMORY
  // One read is accepted a cycle, none during a flush, and responses come in
  // grant order. A flush drops the responses of every read still in flight,
  // as the line reads do. Line 0 holds row_ptr, and every other 16-bit
  // element holds its own element address.
  logic [MEMQ-1:0][WADDR_W-1:0] mq_addr_q;
  logic [MEMQ-1:0]              mq_port_q;
  logic [MEMQ-1:0]              mq_drop_q;
  logic [3:0]                   mq_count_q = '0;
  logic                         rvalid;
  logic                         flush;
  logic                         turn_q = 1'b0;

  assign flush = mode_wr || resume;

  always_comb begin
    if (PROGRESS) begin
      accept = '0;
      if (!flush && mq_count_q != 4'(MEMQ)) begin
        if (req[0] && (!req[1] || turn_q)) begin
          accept = 2'b01;
        end else if (req[1]) begin
          accept = 2'b10;
        end
      end
    end else begin
      accept = accept_i;
    end
  end

  assign rvalid = PROGRESS ? (mq_count_q != '0) : rvalid_i;

  always_comb begin
    assume ((accept & ~req) == '0);
    assume (accept != 2'b11);
    assume (!flush || accept == '0);
    assume (mq_count_q != 4'(MEMQ) || accept == '0);
    assume (!rvalid || mq_count_q != '0);
  end

  always_comb begin
    rdata = '0;
    if (mq_addr_q[0] == '0) begin
      rdata[$bits(rp_word_c)-1:0] = rp_word_c;
    end else begin
      for (int e = 0; e < MEM_W / 16; e++) begin
        rdata[16*e +: 16] = 16'({mq_addr_q[0], 6'(e)});
      end
    end
    resp_valid = '0;
    resp_valid[mq_port_q[0]] = rvalid && !mq_drop_q[0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      mq_count_q <= '0;
    end else begin
      if (accept != '0) begin
        turn_q <= accept[1];
      end
      if (rvalid) begin
        for (int slot = 0; slot < MEMQ - 1; slot++) begin
          mq_addr_q[slot] <= mq_addr_q[slot + 1];
          mq_port_q[slot] <= mq_port_q[slot + 1];
          mq_drop_q[slot] <= mq_drop_q[slot + 1] || flush;
        end
      end else if (flush) begin
        mq_drop_q <= '1;
      end
      if (accept != '0) begin
        mq_addr_q[mq_count_q - 4'(rvalid)] <= addr[accept[1]];
        mq_port_q[mq_count_q - 4'(rvalid)] <= accept[1];
        mq_drop_q[mq_count_q - 4'(rvalid)] <= 1'b0;
      end
      mq_count_q <= mq_count_q + 4'(accept != '0) - 4'(rvalid);
    end
  end

  // REFERENCE WALK
  // Rows FIRST to END - 1, cut at the first row whose row_ptr[r+1] falls or
  // passes the end of vector memory.
  logic [7:0]  row_fail;
  logic        fail_found;
  logic [2:0]  stop_row;
  logic [31:0] base_nz;
  logic [31:0] total;
  logic [31:0] chunks;

  always_comb begin
    row_fail   = '0;
    fail_found = 1'b0;
    stop_row   = end_c;
    for (int r = 0; r < 7; r++) begin
      row_fail[r] = (rp_c[r+1] < rp_c[r])
                    || (34'(col_al) + {1'b0, rp_c[r+1], 1'b0} > 34'(VM_END))
                    || (34'(val_al) + {1'b0, rp_c[r+1], 1'b0} > 34'(VM_END));
    end
    for (int r = 6; r >= 0; r--) begin
      if (3'(r) >= first_c && 3'(r) < end_c && row_fail[r]) begin
        fail_found = 1'b1;
        stop_row   = 3'(r);
      end
    end
  end

  assign base_nz = rp_c[first_c];
  assign total   = (end_c > first_c) ? rp_c[stop_row] - base_nz : '0;
  assign chunks  = (total + 32'd31) >> 5;

  // QUEUE MODEL
  // The position counts the non-empty chunks handed out since the last mode
  // write. A chunk is seen on the outputs the cycle after its pop.
  logic             popped_q = 1'b0;
  logic             ready_q = 1'b0;
  logic             clear_q = 1'b1;
  logic             idle_q = 1'b1;     // the pop found no walk started
  logic [POS_W-1:0] pos_q = '0;
  logic             got;
  logic [POS_W-1:0] pos_now;           // counts a chunk seen in this cycle

  assign got     = popped_q && !chunk_empty && !clear_q;
  assign pos_now = pos_q + POS_W'(got);

  always_ff @(posedge clk_i) begin
    popped_q <= pop;
    ready_q  <= ready;
    clear_q  <= !rst_n || mode_wr;
    idle_q   <= !active_q;
    if (!rst_n || mode_wr) begin
      pos_q <= '0;
    end else if (got) begin
      pos_q <= pos_q + POS_W'(1);
    end
  end

  // Expected chunk at the position, taken at the pop
  logic [31:0]            chunk_nz;
  logic [31:0]            left;
  logic [CNT_W-1:0]       exp_count;
  logic [LANES-1:0]       exp_mask;
  logic [LANES-1:0][15:0] exp_rows;
  logic [CNT_W-1:0]       exp_ends;

  always_comb begin
    chunk_nz  = base_nz + {pos_now, 5'b0};
    left      = total - {pos_now, 5'b0};
    exp_count = (left >= 32'd32) ? CNT_W'(LANES) : CNT_W'(left);
    exp_mask  = '0;
    exp_rows  = '0;
    exp_ends  = '0;
    for (int r = 0; r < 7; r++) begin
      logic [31:0] lane;
      lane = rp_c[r+1] - 32'd1 - chunk_nz;
      if (3'(r) >= first_c && 3'(r) < stop_row && rp_c[r+1] > rp_c[r]
          && lane < 32'(exp_count)) begin
        exp_mask[lane[4:0]] = 1'b1;
        exp_rows[lane[4:0]] = 16'(r);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      exp_ends = exp_ends + CNT_W'(exp_mask[l]);
    end
  end

  logic [POS_W-1:0]       chk_pos_q = '0;
  logic [31:0]            chk_nz_q;
  logic [CNT_W-1:0]       chk_count_q;
  logic [LANES-1:0]       chk_mask_q;
  logic [LANES-1:0][15:0] chk_rows_q;
  logic [CNT_W-1:0]       chk_ends_q;

  always_ff @(posedge clk_i) begin
    chk_pos_q   <= pos_now;
    chk_nz_q    <= chunk_nz;
    chk_count_q <= exp_count;
    chk_mask_q  <= exp_mask;
    chk_rows_q  <= exp_rows;
    chk_ends_q  <= exp_ends;
  end

  // Element addresses the lanes must carry
  logic [LANES-1:0][15:0] exp_data;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      exp_data[l] = (CNT_W'(l) < chk_count_q)
                    ? 16'(32'(data_base[VM_ADDR_W-1:1]) + chk_nz_q + 32'(l)) : '0;
    end
  end

  // The safety checks run in the free environment, which contains the progress one.
  if (!PROGRESS) begin : g_safety
    // POSITION AND POPS
    a_pos_model:      assert property (@(posedge clk_i) !rst_n || pos == pos_now);
    a_granted_ready:  assert property (@(posedge clk_i) !got || ready_q);

    // CHUNKS
    // A non-empty chunk lies inside the walk and carries exactly its nonzeros,
    // and an empty chunk after a ready pop means every chunk has been handed out.
    a_inside:  assert property (@(posedge clk_i) !got || 32'(chk_pos_q) < chunks);
    // Without a walk a pop is ready at once and hands out the empty chunk.
    a_all_out: assert property (@(posedge clk_i)
      !(popped_q && ready_q && chunk_empty && !clear_q && !idle_q) || 32'(chk_pos_q) == chunks);
    a_idle_empty: assert property (@(posedge clk_i)
      !(popped_q && idle_q && !clear_q) || (ready_q && chunk_empty));

    if (KIND != QUEUE_ROW) begin : g_count
      a_count: assert property (@(posedge clk_i) !got || chunk.count == chk_count_q);
    end

    // Each lane's contents, a slower proof run as a task of its own
    if (CONTENT && KIND == QUEUE_ROW) begin : g_row
      a_mask:  assert property (@(posedge clk_i) !got || chunk.mask == chk_mask_q);
      a_rows:  assert property (@(posedge clk_i) !got || chunk.lanes == chk_rows_q);
      a_ends:  assert property (@(posedge clk_i) !got || chunk.count == chk_ends_q);
    end

    if (CONTENT && KIND != QUEUE_ROW) begin : g_data
      a_lanes: assert property (@(posedge clk_i) !got || chunk.lanes == exp_data);
      if (KIND == QUEUE_VALUE) begin : g_mask
        a_mask: assert property (@(posedge clk_i) !got || chunk.mask == chk_mask_q);
      end
    end

    // ERROR
    // A cursor that has finished its walk reports exactly whether a row failed.
    a_error: assert property (@(posedge clk_i) !rst_n || !done || error == fail_found);
  end

  // PROGRESS
  // With pops offered and a memory that always answers, a queue with chunks
  // left hands one out within BOUND cycles of its start or of its last chunk.
  logic [7:0] wait_q = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_n || mode_wr || go_q || got || !active_q || 32'(pos_now) >= chunks) begin
      wait_q <= '0;
    end else if (wait_q != 8'hff) begin
      wait_q <= wait_q + 8'd1;
    end
  end

  if (PROGRESS) begin : g_progress
    a_progress: assert property (@(posedge clk_i) wait_q <= 8'(BOUND));
  end

  // REACH
  c_first_chunk:  cover property (@(posedge clk_i) got && chk_pos_q == '0);
  c_second_chunk: cover property (@(posedge clk_i) got && chk_pos_q == POS_W'(1));
  c_all_out:      cover property (@(posedge clk_i) popped_q && ready_q && chunk_empty
                                  && !clear_q && chunks == 32'd2);
  c_error:        cover property (@(posedge clk_i) got && fail_found && chk_pos_q == POS_W'(1));

  logic unused;
  assign unused = ^{count, jrow_valid, jrow_row, jrow_end, blocks, chunk.next_row};

endmodule
