// CSR walk engine with three SpMV queues and the JACC row stream, fed by whole-line reads.
module pds_csr
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned ROWS        = 8,   // rows in flight per queue
  parameter int unsigned WORDS       = 4    // array lines buffered per array reader
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  pds_cfg_if.target           cfg,
  pds_cfg_load_if.target      load,          // shadow page of group 7
  pds_csr_line_if.engine      line,
  pds_jrow_if.csr             jrow,
  input  logic                resume_i,      // context restore, refetch from the positions

  // INDEX QUEUE (vgather.csr)
  input  logic                idx_pop_i,
  output logic                idx_ready_o,
  output logic [QCOUNT_W-1:0] idx_count_o,
  output logic [LANES-1:0][15:0] idx_lanes_o,
  output logic [CNT_W-1:0]    idx_lane_count_o,

  // VALUE QUEUE (csr.val)
  input  logic                val_pop_i,
  output logic                val_ready_o,
  output logic [QCOUNT_W-1:0] val_count_o,
  output logic [LANES-1:0][15:0] val_lanes_o,
  output logic [LANES-1:0]    val_mask_o,
  output logic [CNT_W-1:0]    val_lane_count_o,

  // ROW-NUMBER QUEUE (vscatter.csr, csr.pop)
  input  logic                row_pop_i,
  output logic                row_ready_o,
  output logic [QCOUNT_W-1:0] row_count_o,
  output logic [LANES-1:0][15:0] row_lanes_o,
  output logic [LANES-1:0]    row_mask_o,
  output word_t               row_result_o,  // csr.pop result

  // STATUS
  output logic                running_o,
  output logic                jacc_rows_o,   // a JACC-mode walk has rows left to send
  output logic                irq_error_o,
  // CONTEXT
  input  ctx_req_t            ctx_req_i,
  output ctx_row_t            ctx_rdata_o,
  input  logic                hold_i,        // switch pending: no new line read or JACC row
  input  logic                stopped_i,     // issue has stopped for a switch: prefetched state dropped
  output logic                quiet_o        // held, and no read or row in flight
);

  localparam int unsigned CLIENTS = 5;

  // Memory clients are 0 index row_ptr, 1 col_idx, 2 value row_ptr, 3 values, 4 row-number row_ptr
  localparam int unsigned CL_IDX = 0;
  localparam int unsigned CL_VAL = 2;
  localparam int unsigned CL_ROW = 4;

  // DESCRIPTOR AND STATUS
  logic                  clear;
  logic                  flush;
  logic                  go;
  logic                  jacc;
  vmaddr_t               rp_base;
  vmaddr_t               col_base;
  vmaddr_t               val_base;
  logic [ROWN_W-1:0]     first_row;
  logic [ROWN_W-1:0]     end_row;
  walk_limits_t          limits;
  logic [2:0]            done;
  logic [2:0]            error;
  logic [2:0][POS_W-1:0] pos;
  logic                  regs_busy;
  logic                  start;
  logic                  idle;

  // CONTEXT REQUESTS (registered)
  logic                  ctx_load;
  logic                  ctx_clear;
  walk_ctx_t             walk_ctx;
  walk_ctx_t             walk_ctx_load;
  cursor_ctx_t [2:0]     cursor_ctx;
  cursor_ctx_t [2:0]     cursor_ctx_load;

  pds_csr_regs u_regs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg         (cfg),
    .load        (load),
    .resume_i    (resume_i),
    .ctx_clear_i (ctx_clear),
    .ctx_load_i  (ctx_load),
    .hold_i      (hold_i),
    .ctx_i       (walk_ctx_load),
    .ctx_o       (walk_ctx),
    .busy_o      (regs_busy),
    .start_o     (start),
    .idle_o      (idle),
    .clear_o     (clear),
    .flush_o     (flush),
    .go_o        (go),
    .jacc_o      (jacc),
    .rp_base_o   (rp_base),
    .col_base_o  (col_base),
    .val_base_o  (val_base),
    .first_o     (first_row),
    .end_o       (end_row),
    .limits_o    (limits),
    .walk_done_i (&done),
    .error_i     (|error),
    .pos_i       (pos),
    .running_o   (running_o),
    .irq_error_o (irq_error_o)
  );

  // SWITCH
  // A switch hold stops new line requests. Once issue has stopped for the
  // switch, no pop can come before the save, so every line and prefetched
  // entry is dropped and the drain waits only for bank words already read.
  // The restart refetches them from the positions. A hold that ends without
  // a stop (the kernel ended or halted at the boundary) drops nothing.
  logic walk_end_q;
  logic walk_end;
  logic stop_flush;
  logic cancel;
  logic cursor_flush;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_end_q <= 1'b0;
    end else begin
      walk_end_q <= &done;
    end
  end

  assign stop_flush   = stopped_i && running_o;
  assign cursor_flush = flush || stop_flush;
  assign walk_end     = (&done) && !walk_end_q;

  // WALK START FENCE
  // A walk reads nothing until the scheduler ops of the bundles before its
  // start have completed, so it sees their stores. They complete in order,
  // so a count of retires is enough.
  logic [SCHED_CNT_W-1:0] fence_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear || ctx_load) begin
      fence_q <= '0;
    end else if (start) begin
      fence_q <= line.sched_ops - SCHED_CNT_W'(line.sched_retire);
    end else if (line.sched_retire && fence_q != '0) begin
      fence_q <= fence_q - SCHED_CNT_W'(1);
    end
  end

  // LINE READS
  // The generation moves on at walk start, end, mode write, resume, the stop
  // before a save, and restore, and every line of an older one is dropped.
  logic [CLIENTS-1:0]              req;
  logic [CLIENTS-1:0][WADDR_W-1:0] addr;
  logic [CLIENTS-1:0]              accept;
  logic [CLIENTS-1:0]              resp_valid;
  logic [CLIENTS-1:0][MEM_W-1:0]   resp_data;
  logic                            mem_idle;
  logic [GEN_W-1:0]                gen;

  assign cancel = cursor_flush || walk_end;

  pds_csr_lines #(
    .CLIENTS (CLIENTS)
  ) u_lines (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cancel_i     (cancel),
    .hold_i       (hold_i || fence_q != '0),
    .idle_o       (mem_idle),
    .gen_o        (gen),
    .req_i        (req),
    .addr_i       (addr),
    .accept_o     (accept),
    .resp_valid_o (resp_valid),
    .resp_data_o  (resp_data),
    .line         (line)
  );

  // CURSORS
  chunk_t                idx_chunk;
  chunk_t                val_chunk;
  chunk_t                row_chunk;
  logic                  value_jrow_valid;
  logic [2:0]            chunk_empty;
  logic [POS_W-1:0]      blocks;
  logic [1:0]            row_req;
  logic [1:0][WADDR_W-1:0] row_addr;
  logic                  idx_jrow_valid;
  logic                  row_jrow_valid;
  logic [JROW_W-1:0]     idx_jrow_row;
  logic [JROW_W-1:0]     row_jrow_row;
  logic                  idx_jrow_end;
  logic                  row_jrow_end;
  logic [POS_W-1:0]      idx_blocks;
  logic [POS_W-1:0]      row_blocks;

  pds_csr_cursor #(
    .KIND    (QUEUE_INDEX),
    .ROWS    (ROWS),
    .WORDS   (WORDS)
  ) u_index (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear),
    .flush_i          (cursor_flush),
    .idle_i           (idle),
    .ctx_load_i       (ctx_load),
    .ctx_i            (cursor_ctx_load[QUEUE_INDEX]),
    .ctx_o            (cursor_ctx[QUEUE_INDEX]),
    .go_i             (go),
    .jacc_i           (jacc),
    .rp_base_i        (rp_base),
    .data_base_i      (col_base),
    .limits_i         (limits),
    .first_i          (first_row),
    .end_i            (end_row),
    .done_o           (done[QUEUE_INDEX]),
    .error_o          (error[QUEUE_INDEX]),
    .req_o            (req[CL_IDX +: 2]),
    .addr_o           (addr[CL_IDX +: 2]),
    .accept_i         (accept[CL_IDX +: 2]),
    .resp_valid_i     (resp_valid[CL_IDX +: 2]),
    .resp_data_i      (resp_data[CL_IDX +: 2]),
    .pop_i            (idx_pop_i),
    .ready_o          (idx_ready_o),
    .count_o          (idx_count_o),
    .chunk_o          (idx_chunk),
    .chunk_empty_o    (chunk_empty[QUEUE_INDEX]),
    .pos_o            (pos[QUEUE_INDEX]),
    .jrow_valid_o     (idx_jrow_valid),
    .jrow_ready_i     (1'b0),
    .jrow_row_o       (idx_jrow_row),
    .jrow_block_end_o (idx_jrow_end),
    .jrow_added_i     (1'b0),
    .jrow_dropped_i   (1'b0),
    .blocks_o         (idx_blocks),
    .blocks_i         ('0)
  );

  pds_csr_cursor #(
    .KIND    (QUEUE_VALUE),
    .ROWS    (ROWS),
    .WORDS   (WORDS)
  ) u_value (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear),
    .flush_i          (cursor_flush),
    .idle_i           (idle),
    .ctx_load_i       (ctx_load),
    .ctx_i            (cursor_ctx_load[QUEUE_VALUE]),
    .ctx_o            (cursor_ctx[QUEUE_VALUE]),
    .go_i             (go),
    .jacc_i           (jacc),
    .rp_base_i        (rp_base),
    .data_base_i      (val_base),
    .limits_i         (limits),
    .first_i          (first_row),
    .end_i            (end_row),
    .done_o           (done[QUEUE_VALUE]),
    .error_o          (error[QUEUE_VALUE]),
    .req_o            (req[CL_VAL +: 2]),
    .addr_o           (addr[CL_VAL +: 2]),
    .accept_i         (accept[CL_VAL +: 2]),
    .resp_valid_i     (resp_valid[CL_VAL +: 2]),
    .resp_data_i      (resp_data[CL_VAL +: 2]),
    .pop_i            (val_pop_i),
    .ready_o          (val_ready_o),
    .count_o          (val_count_o),
    .chunk_o          (val_chunk),
    .chunk_empty_o    (chunk_empty[QUEUE_VALUE]),
    .pos_o            (pos[QUEUE_VALUE]),
    .jrow_valid_o     (value_jrow_valid),
    .jrow_ready_i     (jrow.ready && !hold_i),
    .jrow_row_o       (jrow.row),
    .jrow_block_end_o (jrow.block_end),
    .jrow_added_i     (jrow.added),
    .jrow_dropped_i   (jrow.dropped),
    .blocks_o         (blocks),
    .blocks_i         ('0)
  );

  pds_csr_cursor #(
    .KIND    (QUEUE_ROW),
    .ROWS    (ROWS),
    .WORDS   (WORDS)
  ) u_row (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear),
    .flush_i          (cursor_flush),
    .idle_i           (idle),
    .ctx_load_i       (ctx_load),
    .ctx_i            (cursor_ctx_load[QUEUE_ROW]),
    .ctx_o            (cursor_ctx[QUEUE_ROW]),
    .go_i             (go),
    .jacc_i           (jacc),
    .rp_base_i        (rp_base),
    .data_base_i      (val_base),
    .limits_i         (limits),
    .first_i          (first_row),
    .end_i            (end_row),
    .done_o           (done[QUEUE_ROW]),
    .error_o          (error[QUEUE_ROW]),
    .req_o            (row_req),
    .addr_o           (row_addr),
    .accept_i         ({1'b0, accept[CL_ROW]}),
    .resp_valid_i     ({1'b0, resp_valid[CL_ROW]}),
    .resp_data_i      ({{MEM_W{1'b0}}, resp_data[CL_ROW]}),
    .pop_i            (row_pop_i),
    .ready_o          (row_ready_o),
    .count_o          (row_count_o),
    .chunk_o          (row_chunk),
    .chunk_empty_o    (chunk_empty[QUEUE_ROW]),
    .pos_o            (pos[QUEUE_ROW]),
    .jrow_valid_o     (row_jrow_valid),
    .jrow_ready_i     (1'b0),
    .jrow_row_o       (row_jrow_row),
    .jrow_block_end_o (row_jrow_end),
    .jrow_added_i     (1'b0),
    .jrow_dropped_i   (1'b0),
    .blocks_o         (row_blocks),
    .blocks_i         (blocks)
  );

  // A held walk withdraws its JACC row, as a mode write would, so the switch
  // never waits on a JACC whose row input is held for the readout register.
  assign jrow.valid = value_jrow_valid && !hold_i;
  assign jrow.stop  = clear;

  assign req[CL_ROW]  = row_req[0];
  assign addr[CL_ROW] = row_addr[0];

  assign jacc_rows_o = running_o && jacc && !done[QUEUE_VALUE];

  // POP OUTPUTS
  assign idx_lanes_o      = idx_chunk.lanes;
  assign idx_lane_count_o = idx_chunk.count;
  assign val_lanes_o      = val_chunk.lanes;
  assign val_mask_o       = val_chunk.mask;
  assign val_lane_count_o = val_chunk.count;
  assign row_lanes_o      = row_chunk.lanes;
  assign row_mask_o       = row_chunk.mask;

  // csr.pop gives the row-end count in SpMV mode and the block's row in JACC mode.
  logic jacc_popped_q;

  always_ff @(posedge clk_i) begin
    if (row_pop_i) begin
      jacc_popped_q <= jacc;
    end
  end

  always_comb begin
    if (chunk_empty[QUEUE_ROW]) begin
      row_result_o = '1;
    end else if (jacc_popped_q) begin
      row_result_o = word_t'(row_chunk.lanes[0]);
    end else begin
      row_result_o = word_t'(row_chunk.count);
    end
  end

  logic unused;
  assign unused = ^{idx_chunk.mask, idx_chunk.next_row, val_chunk.next_row, row_chunk.next_row,
                    row_chunk.count, chunk_empty[1:0], row_req[1], row_addr[1],
                    idx_jrow_valid, idx_jrow_row, idx_jrow_end, idx_blocks,
                    row_jrow_valid, row_jrow_row, row_jrow_end, row_blocks};

  // CONTEXT PORT
  // Row CTX_ROW_CSR holds the walk descriptor and state in its low bits and
  // the three cursors from CTX_CURSOR_LSB on. Requests are registered, so a
  // read answers from the flop two cycles after rd, and a write loads the
  // next cycle.
  logic     ctx_row_hit;
  logic     ctx_rd_q;
  ctx_row_t ctx_image;
  ctx_row_t ctx_rdata_q;

  assign ctx_row_hit = (ctx_req_i.row == CTX_ROW_CSR);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_rd_q  <= 1'b0;
      ctx_load  <= 1'b0;
      ctx_clear <= 1'b0;
    end else begin
      ctx_rd_q  <= ctx_req_i.rd && ctx_row_hit;
      ctx_load  <= ctx_req_i.wr && ctx_row_hit;
      ctx_clear <= ctx_req_i.clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_req_i.wr && ctx_row_hit) begin
      walk_ctx_load <= ctx_req_i.data[CTX_WALK_LSB +: $bits(walk_ctx_t)];
      for (int q = 0; q < 3; q++) begin
        cursor_ctx_load[q] <= ctx_req_i.data[CTX_CURSOR_LSB + CTX_CURSOR_STEP * q +: $bits(cursor_ctx_t)];
      end
    end
  end

  always_comb begin
    ctx_image = '0;
    ctx_image[CTX_WALK_LSB +: $bits(walk_ctx_t)] = walk_ctx;
    for (int q = 0; q < 3; q++) begin
      ctx_image[CTX_CURSOR_LSB + CTX_CURSOR_STEP * q +: $bits(cursor_ctx_t)] = cursor_ctx[q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !ctx_rd_q) begin
      ctx_rdata_q <= '0;
    end else begin
      ctx_rdata_q <= ctx_image;
    end
  end

  assign ctx_rdata_o = ctx_rdata_q;

  assign quiet_o = hold_i && !stopped_i && mem_idle && !regs_busy;

  logic unused_gen;
  assign unused_gen = ^gen;

endmodule
