// One CSR queue with its own walk of row_ptr and its array, chunk assembly and position.
module pds_csr_cursor
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter queue_e      KIND  = QUEUE_INDEX,
  parameter int unsigned ROWS  = 8,   // rows in flight
  parameter int unsigned WORDS = 4    // data lines buffered
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                clear_i,       // mode write, architectural state back to the start
  input  logic                flush_i,       // mode write, resume, restore or switch, prefetched state dropped
  input  logic                idle_i,        // no walk started since reset, a fresh start or a mode write of 0

  // CONTEXT
  input  logic                ctx_load_i,    // architectural state from ctx_i, with a flush
  input  cursor_ctx_t         ctx_i,
  output cursor_ctx_t         ctx_o,

  // WALK
  input  logic                go_i,
  input  logic                jacc_i,
  input  vmaddr_t             rp_base_i,
  input  vmaddr_t             data_base_i,
  input  walk_limits_t        limits_i,
  input  logic [ROWN_W-1:0]   first_i,
  input  logic [ROWN_W-1:0]   end_i,
  output logic                done_o,        // every chunk of the walk has been built
  output logic                error_o,

  // MEMORY (row_ptr reader, then array reader)
  output logic [1:0]                 req_o,
  output logic [1:0][WADDR_W-1:0]    addr_o,
  input  logic [1:0]                 accept_i,
  input  logic [1:0]                 resp_valid_i,
  input  logic [1:0][MEM_W-1:0]      resp_data_i,

  // POP
  input  logic                pop_i,
  output logic                ready_o,       // an entry is ready or the queue has ended
  output logic [QCOUNT_W-1:0] count_o,       // entries ready
  output chunk_t              chunk_o,       // the entry of the last pop, from the next cycle
  output logic                chunk_empty_o, // the last pop found the queue ended
  output logic [POS_W-1:0]    pos_o,

  // JACC ROWS (value queue) and block ends (row-number queue)
  output logic                jrow_valid_o,
  input  logic                jrow_ready_i,
  output logic [JROW_W-1:0]   jrow_row_o,
  output logic                jrow_block_end_o,
  input  logic                jrow_added_i,     // JACC added the oldest row of this walk in flight into a bank
  input  logic                jrow_dropped_i,   // JACC dropped every walk row in flight
  output logic [POS_W-1:0]    blocks_o,         // block ends added into a bank
  input  logic [POS_W-1:0]    blocks_i
);

  localparam bit HAS_DATA = (KIND != QUEUE_ROW);
  localparam int unsigned WCNT_W = $clog2(WORDS + 1);

  // ARCHITECTURAL STATE
  logic [POS_W-1:0]     pos_q;       // entries handed out (JACC rows sent for the value queue)
  logic [ROWN_W-1:0]    row_q;       // row where the next entry starts (an empty row may lead)
  logic [POS_W-1:0]     blocks_q;    // JACC blocks whose end has been sent
  logic                 fresh_q;     // no walk has run since the mode write
  logic [NZ_W-1:0]      base_q;      // row_ptr[FIRST], once read
  logic                 base_known_q;
  logic [ROWN_W-1:0]    start_row;

  // WALK STATE
  logic                 active_q;
  logic                 done_q;
  logic [CHUNK_W:0]     chunk_q;     // chunk being built
  logic [LANES-1:0]     mask_q;
  logic [LANES-1:0][15:0] rows_q;
  logic [CNT_W-1:0]     ends_q;
  logic [LANE_W-1:0]    last_lane_q;
  logic [ROWN_W-1:0]    last_end_row_q;
  logic [ROWN_W-1:0]    cur_row_q;   // restart row of the chunk being built

  // ROW WALKER
  logic                 head_valid;
  logic                 head_pop;
  row_end_t             head;
  logic                 base_valid;
  logic [NZ_W-1:0]      base;
  logic                 walker_go;

  assign walker_go = go_i && !(jacc_i && KIND == QUEUE_INDEX);
  assign start_row = fresh_q ? first_i : row_q;

  pds_csr_rowwalk #(
    .ROWS (ROWS)
  ) u_walk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .go_i         (walker_go),
    .jacc_i       (jacc_i),
    .rp_base_i    (rp_base_i),
    .limits_i     (limits_i),
    .start_row_i  (start_row),
    .end_row_i    (end_i),
    .base_known_i (base_known_q),
    .base_i       (base_q),
    .base_valid_o (base_valid),
    .base_o       (base),
    .req_o        (req_o[0]),
    .addr_o       (addr_o[0]),
    .accept_i     (accept_i[0]),
    .resp_valid_i (resp_valid_i[0]),
    .resp_data_i  (resp_data_i[0]),
    .out_valid_o  (head_valid),
    .out_ready_i  (head_pop),
    .out_o        (head),
    .error_o      (error_o)
  );

  // QUEUE
  logic   q_in_valid;
  logic   q_in_ready;
  chunk_t q_in;
  logic   q_valid;
  logic   q_pop;
  chunk_t q_head;
  logic [QCOUNT_W-1:0] q_count;

  pds_fifo #(
    .WIDTH ($bits(chunk_t)),
    .DEPTH (QUEUE_DEPTH)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .in_valid_i  (q_in_valid),
    .in_ready_o  (q_in_ready),
    .in_data_i   (q_in),
    .out_valid_o (q_valid),
    .out_ready_i (q_pop),
    .out_data_o  (q_head),
    .count_o     (q_count)
  );

  // DATA LINES
  logic                       advance;        // the row head moves into the chunk being built
  logic                       finish;         // and the chunk leaves for the queue
  logic [WCNT_W-1:0]          words_count;
  logic [1:0][MEM_W-1:0]      words;
  logic                       words_pop;
  logic                       data_ready_q;   // the reader has its start address
  logic [LINE_OFF_W-2:0]      elem_off_q;     // fp16 offset of the next chunk in the head line
  logic [JOFF_W-1:0]          jrow_off_q;     // 4-byte offset of the next JACC row

  if (HAS_DATA) begin : g_data
    // START ADDRESS (three stages after the walk's first row_ptr value)
    logic [2:0]             seq_q;
    logic [NZ_W-1:0]        nz_q;
    logic [VM_ADDR_W-1:0]   bytes_q;
    vmaddr_t                addr_q;
    logic                   reader_start;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        seq_q        <= '0;
        data_ready_q <= 1'b0;
      end else begin
        seq_q <= {seq_q[1:0], base_valid && active_q && !data_ready_q && (seq_q == '0)};
        if (seq_q[2]) begin
          data_ready_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (jacc_i) begin
        nz_q <= base + NZ_W'(pos_q);
      end else begin
        nz_q <= base + NZ_W'({pos_q, 5'b0});
      end

      if (jacc_i) begin
        bytes_q <= {nz_q[VM_ADDR_W-5:0], 4'b0} + {nz_q[VM_ADDR_W-3:0], 2'b0};
      end else begin
        bytes_q <= {nz_q, 1'b0};
      end

      addr_q <= data_base_i + bytes_q;
    end

    assign reader_start = seq_q[2];

    logic unused;
    assign unused = addr_q[0];

    // A chunk takes 64 bytes, so the offset alternates between two values
    // and the head line is popped by every chunk that passes its end.
    always_ff @(posedge clk_i) begin
      if (reader_start) begin
        elem_off_q <= addr_q[LINE_OFF_W-1:1];
      end else if (advance && finish) begin
        elem_off_q <= elem_off_q + (LINE_OFF_W - 1)'(LANES);
      end
    end

    pds_csr_words #(
      .DEPTH (WORDS)
    ) u_words (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .start_i      (reader_start),
      .start_addr_i (addr_q[VM_ADDR_W-1:LINE_OFF_W]),
      .stop_i       (done_q),
      .req_o        (req_o[1]),
      .addr_o       (addr_o[1]),
      .accept_i     (accept_i[1]),
      .resp_valid_i (resp_valid_i[1]),
      .resp_data_i  (resp_data_i[1]),
      .count_o      (words_count),
      .word_o       (words),
      .pop_i        (words_pop)
    );

    if (KIND == QUEUE_VALUE) begin : g_joff
      logic jrow_fire;
      assign jrow_fire = jrow_valid_o && jrow_ready_i;

      always_ff @(posedge clk_i) begin
        if (reader_start) begin
          jrow_off_q <= addr_q[LINE_OFF_W-1:2];
        end else if (jrow_fire) begin
          jrow_off_q <= jrow_off_q + JOFF_W'(JROW_BYTES / 4);
        end
      end
    end else begin : g_no_joff
      assign jrow_off_q = '0;
    end
  end else begin : g_no_data
    assign req_o[1]     = 1'b0;
    assign addr_o[1]    = '0;
    assign words_count  = '0;
    assign words        = '0;
    assign data_ready_q = 1'b1;
    assign elem_off_q   = '0;
    assign jrow_off_q   = '0;

    logic unused;
    assign unused = ^{data_base_i, accept_i[1], resp_valid_i[1], resp_data_i[1], base_valid, base, words_pop};
  end

  // CHUNK ASSEMBLY (SpMV)
  logic                 spmv;
  logic                 take_row;
  logic                 beyond;
  logic                 end_here;
  logic                 full_now;
  logic                 data_ok;
  logic [LANE_W-1:0]    lane;
  logic [LANES-1:0]     mask_next;
  logic [LANES-1:0][15:0] rows_next;
  logic [CNT_W-1:0]     ends_next;
  logic [CNT_W-1:0]     lane_count;
  logic                 has_end_next;
  logic [ROWN_W-1:0]    end_row_next;
  logic [LANES-1:0][15:0] lanes_data;
  logic [2*MEM_W-1:0]   window;

  assign spmv     = active_q && !jacc_i;
  assign lane     = head.last[LANE_W-1:0];
  assign take_row = head_valid && head.has_row && !chunk_q[CHUNK_W]
                    && (CHUNK_W'(head.last[NZ_W-1:LANE_W]) == chunk_q[CHUNK_W-1:0]);
  assign beyond   = head_valid && head.has_row && !take_row;
  assign end_here = head_valid && head.walk_end && (take_row || !head.has_row);
  assign full_now = (take_row && lane == LANE_W'(LANES - 1)) || beyond;

  assign has_end_next = (ends_q != '0) || take_row;
  assign finish       = full_now || (end_here && has_end_next);
  assign ends_next    = ends_q + CNT_W'(take_row);
  assign end_row_next = take_row ? head.row : last_end_row_q;
  assign lane_count   = full_now ? CNT_W'(LANES)
                      : take_row ? CNT_W'(lane) + CNT_W'(1)
                      : CNT_W'(last_lane_q) + CNT_W'(1);

  always_comb begin
    mask_next = mask_q;
    rows_next = rows_q;
    if (take_row) begin
      mask_next[lane] = 1'b1;
      rows_next[lane] = 16'(head.row);
    end
  end

  // A chunk takes fp16 elements off to off + 31 of the first two lines.
  assign window = {words[1], words[0]};

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lanes_data[l] = window[16 * (int'(elem_off_q) + l) +: 16];
      if (CNT_W'(l) >= lane_count) begin
        lanes_data[l] = '0;
      end
    end
  end

  assign data_ok = !HAS_DATA
                   || (data_ready_q && (words_count >= ((elem_off_q > (LINE_OFF_W - 1)'(LANES)) ? WCNT_W'(2)
                                                                                              : WCNT_W'(1))));

  assign advance = spmv && head_valid && (!finish || (q_in_ready && data_ok));

  // JACC SENDER (value queue) AND BLOCK ENDS (row-number queue)
  logic                 sent_ready;
  logic                 jacc_run;
  logic                 jrow_words_ok;
  logic                 block_end;
  logic                 jrow_fire;
  logic                 jrow_cross;
  logic                 jblock_push;

  assign jacc_run      = active_q && jacc_i;
  assign block_end     = (head.last == NZ_W'(pos_q));
  assign jrow_cross    = (jrow_off_q > JOFF_W'(LINE_BYTES / 4 - JROW_BYTES / 4));
  assign jrow_words_ok = data_ready_q && (words_count >= (jrow_cross ? WCNT_W'(2) : WCNT_W'(1)));
  assign jrow_valid_o  = (KIND == QUEUE_VALUE) && jacc_run && head_valid && head.has_row
                         && jrow_words_ok && sent_ready;
  assign jrow_row_o    = window[32 * int'(jrow_off_q) +: JROW_W];
  assign jrow_block_end_o = block_end;
  assign jrow_fire     = jrow_valid_o && jrow_ready_i;
  assign jblock_push   = (KIND == QUEUE_ROW) && jacc_run && head_valid && head.has_row
                         && q_in_ready;

  // HEAD OF THE ROW QUEUE
  always_comb begin
    head_pop = 1'b0;
    if (advance) begin
      head_pop = take_row || !head.has_row;
    end else if (jacc_run && head_valid && !head.has_row) begin
      head_pop = 1'b1;
    end else if (jrow_fire) begin
      head_pop = block_end;
    end else if (jblock_push) begin
      head_pop = 1'b1;
    end
  end

  // WORD POPS
  always_comb begin
    words_pop = 1'b0;
    if (advance && finish) begin
      words_pop = elem_off_q >= (LINE_OFF_W - 1)'(LANES);
    end else if (jrow_fire && jrow_off_q >= JOFF_W'(LINE_BYTES / 4 - JROW_BYTES / 4)) begin
      words_pop = 1'b1;
    end
  end

  // QUEUE INPUT
  always_comb begin
    q_in          = '0;
    q_in_valid    = 1'b0;
    if (jacc_i) begin
      q_in_valid      = jblock_push;
      q_in.lanes[0]   = 16'(head.row);
      q_in.mask       = LANES'(1);
      q_in.count      = CNT_W'(1);
      q_in.next_row   = head.row + ROWN_W'(1);
    end else begin
      q_in_valid      = advance && finish;
      q_in.count      = (KIND == QUEUE_ROW) ? ends_next : lane_count;
      q_in.next_row   = has_end_next ? end_row_next + ROWN_W'(1) : cur_row_q;
      unique case (KIND)
        QUEUE_INDEX: q_in.lanes = lanes_data;
        QUEUE_VALUE: begin
          q_in.lanes = lanes_data;
          q_in.mask  = mask_next;
        end
        default: begin
          q_in.lanes = rows_next;
          q_in.mask  = mask_next;
        end
      endcase
    end
  end

  // WALK STATE
  logic walk_over;
  assign walk_over = (advance && end_here)
                     || (jacc_run && head_valid && !head.has_row)
                     || (jrow_fire && block_end && head.walk_end)
                     || (jblock_push && head.walk_end);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      active_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (go_i) begin
      active_q <= !(jacc_i && KIND == QUEUE_INDEX);
      done_q   <= jacc_i && KIND == QUEUE_INDEX;
    end else if (walk_over) begin
      active_q <= 1'b0;
      done_q   <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      chunk_q        <= '0;
      mask_q         <= '0;
      rows_q         <= '0;
      ends_q         <= '0;
      last_lane_q    <= '0;
      last_end_row_q <= '0;
    end else if (go_i) begin
      chunk_q   <= pos_q[CHUNK_W:0];
      cur_row_q <= start_row;
    end else if (advance) begin
      if (finish) begin
        chunk_q   <= chunk_q + (CHUNK_W + 1)'(1);
        mask_q    <= '0;
        rows_q    <= '0;
        ends_q    <= '0;
        cur_row_q <= q_in.next_row;
      end else begin
        mask_q         <= mask_next;
        rows_q         <= (KIND == QUEUE_ROW) ? rows_next : '0;
        ends_q         <= ends_next;
        last_end_row_q <= end_row_next;
        if (take_row) begin
          last_lane_q <= lane;
        end
      end
    end
  end

  // POP
  logic gate;
  logic ended;
  logic jacc_idle_queue;

  assign jacc_idle_queue = jacc_i && (KIND != QUEUE_ROW);
  assign gate    = !(jacc_i && KIND == QUEUE_ROW) || (blocks_i != pos_q);
  assign ended   = ((done_q || idle_i) && !q_valid) || jacc_idle_queue;
  assign q_pop   = pop_i && q_valid && gate && !jacc_idle_queue;
  assign ready_o = (q_valid && gate) || ended;
  assign count_o = jacc_i ? QCOUNT_W'(q_valid && gate && !jacc_idle_queue) : q_count;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chunk_o       <= '0;
      chunk_empty_o <= 1'b1;
    end else if (pop_i) begin
      chunk_o       <= q_pop ? q_head : '0;
      chunk_empty_o <= !q_pop;
    end
  end

  // ROWS IN FLIGHT TO JACC
  // Each row sent keeps the position it was sent from until JACC adds it into
  // a bank. When JACC drops the rows in flight, the position goes back to that
  // of the oldest, so the saved position counts added rows only. Rows still in
  // flight at a mode write belong to the stopped walk, which JACC adds or
  // drops without an answer, so the mode write forgets them.
  typedef struct packed {
    logic [ROWN_W-1:0] row;
    logic [POS_W-1:0]  pos;
    logic [POS_W-1:0]  blocks;
  } restart_t;

  localparam int unsigned SENT_DEPTH = 4;   // JACC holds at most three rows
  localparam int unsigned SENT_CNT_W = $clog2(SENT_DEPTH + 1);

  restart_t              sent_in;
  restart_t              sent_head;
  logic                  sent_valid;
  logic                  sent_pop;
  logic                  sent_flush;
  logic [SENT_CNT_W-1:0] sent_count;
  logic                  rewind;

  assign sent_in.row    = row_q;
  assign sent_in.pos    = pos_q;
  assign sent_in.blocks = blocks_q;
  assign sent_pop       = jrow_added_i;
  assign sent_flush     = clear_i || ctx_load_i || jrow_dropped_i;
  assign rewind         = (KIND == QUEUE_VALUE) && jrow_dropped_i && sent_valid;

  if (KIND == QUEUE_VALUE) begin : g_sent
    pds_fifo #(
      .WIDTH ($bits(restart_t)),
      .DEPTH (SENT_DEPTH)
    ) u_sent (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (sent_flush),
      .in_valid_i  (jrow_fire),
      .in_ready_o  (sent_ready),
      .in_data_i   (sent_in),
      .out_valid_o (sent_valid),
      .out_ready_i (sent_pop),
      .out_data_o  (sent_head),
      .count_o     (sent_count)
    );

    logic unused;
    assign unused = ^sent_count;
  end else begin : g_no_sent
    assign sent_ready = 1'b1;
    assign sent_valid = 1'b0;
    assign sent_head  = '0;
    assign sent_count = '0;

    logic unused;
    assign unused = ^{sent_in, sent_pop, sent_flush, sent_count, jrow_added_i, jrow_dropped_i};
  end

  // POSITION AND RESTART ROW
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      pos_q    <= '0;
      blocks_q <= '0;
    end else if (ctx_load_i) begin
      pos_q    <= ctx_i.pos;
      blocks_q <= ctx_i.blocks;
    end else if (rewind) begin
      pos_q    <= sent_head.pos;
      blocks_q <= sent_head.blocks;
    end else begin
      if (q_pop || (jrow_fire && KIND == QUEUE_VALUE)) begin
        pos_q <= pos_q + POS_W'(1);
      end
      if (jrow_fire && block_end) begin
        blocks_q <= blocks_q + POS_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      fresh_q      <= 1'b1;
      base_known_q <= 1'b0;
    end else if (ctx_load_i) begin
      fresh_q      <= ctx_i.fresh;
      base_known_q <= ctx_i.base_known;
      base_q       <= ctx_i.base;
    end else begin
      if (go_i) begin
        fresh_q <= 1'b0;
      end
      if (base_valid && !base_known_q) begin
        base_known_q <= 1'b1;
        base_q       <= base;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_load_i) begin
      row_q <= ctx_i.row;
    end else if (rewind) begin
      row_q <= sent_head.row;
    end else if (go_i && fresh_q) begin
      row_q <= first_i;
    end else if (q_pop) begin
      row_q <= q_head.next_row;
    end else if (jrow_fire) begin
      row_q <= block_end ? head.row + ROWN_W'(1) : head.row;
    end
  end

  // CONTEXT IMAGE
  // Row and base hold no value before the first go and the first row_ptr
  // read, so they are saved as zeros until then.
  always_comb begin
    ctx_o            = '0;
    ctx_o.pos        = pos_q;
    ctx_o.blocks     = blocks_q;
    ctx_o.fresh      = fresh_q;
    ctx_o.base_known = base_known_q;
    if (!fresh_q) begin
      ctx_o.row = row_q;
    end
    if (base_known_q) begin
      ctx_o.base = base_q;
    end
  end

  assign done_o        = done_q;
  assign pos_o         = pos_q;
  assign blocks_o      = sent_valid ? sent_head.blocks : blocks_q;

endmodule
