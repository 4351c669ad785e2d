// Checker for pds_csr, bound into every instance.
module pds_csr_chk
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned NSLOTS      = 10,
  parameter int unsigned WAIT_BOUND  = 128   // unstalled cycles a running queue may stay empty
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   clear,     // mode write
  input logic                   flush,     // mode write, resume or restore
  input logic                   jacc,

  // CONTEXT
  input logic                   ctx_load,  // restore of the walk state
  input logic                   ctx_error, // sticky error bit of the walk
  input logic                   ctx_rd,
  input logic                   ctx_wr,
  input logic                   ctx_clear,
  input ctx_ridx_t              ctx_row,
  input ctx_row_t               ctx_rdata,
  input logic                   hold,
  input logic                   quiet,

  // LINE READS
  input logic [NSLOTS-1:0]      line_slots,     // slots holding a line
  input logic [VM_BANKS-1:0]    line_want,
  input logic [VM_BANKS-1:0]    line_grant,
  input logic [4:0]             line_accept,
  input logic [4:0]             line_resp,
  input logic                   line_cancel,
  input logic                   line_idle,
  input logic                   fence,          // scheduler ops before the walk start not yet done

  // JACC ROWS
  input logic                   jrow_valid,
  input logic                   jrow_ready,
  input logic [JROW_W-1:0]      jrow_row,
  input logic                   jrow_block_end,
  input logic                   jrow_dropped,
  input logic [POS_W-1:0]       blocks,

  // QUEUES
  input logic                   idx_pop,
  input logic                   idx_ready,
  input logic [CNT_W-1:0]       idx_lane_count,
  input logic                   val_pop,
  input logic                   val_ready,
  input logic [LANES-1:0]       val_mask,
  input logic [CNT_W-1:0]       val_lane_count,
  input logic                   row_pop,
  input logic                   row_ready,
  input logic [LANES-1:0][15:0] row_lanes,
  input logic [LANES-1:0]       row_mask,
  input word_t                  row_result,
  input logic [2:0]             chunk_empty,
  input logic [2:0][POS_W-1:0]  pos,

  input logic                   running,
  input logic                   irq_error,
  input logic [2:0]             error
);

  // LINE READS
  a_line_limit: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $countones(line_slots) <= LINE_MAX
  ) else $error("%0d lines outstanding, limit %0d", $countones(line_slots), LINE_MAX);

  a_grant_wanted: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (line_grant & ~line_want) == '0
  ) else $error("bank granted to a CSR line that did not ask for it");

  a_no_line_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (hold || fence) |-> line_accept == '0
  ) else $error("new line accepted during a hold or before the walk start fence cleared");

  a_cancel_drops: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    line_cancel |=> line_slots == '0 && line_resp == '0
  ) else $error("a line of an older generation survived its cancel");

  // JACC ROWS
  // A mode write may withdraw a row that JACC has not taken, and so may a hold,
  // which drops valid in its own first cycle.
  a_jrow_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    jrow_valid && !jrow_ready && !flush |=> jrow_valid || hold
  ) else $error("JACC row withdrawn with no mode write or hold");

  a_jrow_stable: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    jrow_valid && !jrow_ready && !flush |=> !jrow_valid || $stable({jrow_row, jrow_block_end})
  ) else $error("JACC row changed while waiting");

  a_jrow_known: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(jrow_valid)
  ) else $error("JACC row valid is X after reset");

  a_held_no_row: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    hold |-> !jrow_valid
  ) else $error("JACC row offered while the walk is held");

  a_jrow_only_jacc: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    jrow_valid |-> jacc
  ) else $error("JACC row offered outside JACC mode");

  // POPS ONLY WHEN READY
  a_idx_pop_ready: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    idx_pop |-> idx_ready
  ) else $error("index queue popped while not ready");

  a_val_pop_ready: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    val_pop |-> val_ready
  ) else $error("value queue popped while not ready");

  a_row_pop_ready: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    row_pop |-> row_ready
  ) else $error("row-number queue popped while not ready");

  // POSITIONS
  // A position moves by one for each entry handed out and never decreases
  // within a walk; the JACC value position counts rows sent instead.
  logic [2:0][POS_W-1:0] pos_q;
  logic [2:0]            pop_q;
  logic [2:0]            ready_q;
  logic                  clear_q;
  logic                  jump_q;     // positions may jump: mode write, reset or restore
  logic                  ctx_load_q;
  logic                  jrow_fire_q;
  logic                  jrow_dropped_q;
  logic                  jacc_q;

  always_ff @(posedge clk_i) begin
    pos_q       <= pos;
    pop_q       <= {row_pop, val_pop, idx_pop};
    ready_q     <= {row_ready, val_ready, idx_ready};
    clear_q     <= clear || !rst_ni;
    jump_q      <= clear || ctx_load || !rst_ni;
    ctx_load_q  <= ctx_load;
    jrow_fire_q <= jrow_valid && jrow_ready;
    jrow_dropped_q <= jrow_dropped;
    jacc_q      <= jacc;
  end

  for (genvar q = 0; q < 3; q++) begin : g_pos
    a_pos_step: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      !jump_q && !(jacc_q && q == 1) |-> pos[q] == pos_q[q] + POS_W'(pop_q[q] && !chunk_empty[q])
    ) else $error("queue %0d position %0d after %0d", q, pos[q], pos_q[q]);

    a_pos_granted: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      !jump_q && !(jacc_q && q == 1) && pos[q] != pos_q[q] |-> pop_q[q] && ready_q[q]
    ) else $error("queue %0d position moved without a pop at ready", q);

    a_pos_cleared: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      clear_q |-> pos[q] == '0
    ) else $error("queue %0d position not cleared by the mode write", q);
  end

  a_jacc_pos_step: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !jump_q && jacc_q && !jrow_dropped_q |-> pos[1] == pos_q[1] + POS_W'(jrow_fire_q)
  ) else $error("JACC row count does not follow the rows sent");

  // JACC holds at most three rows, so a drop takes the count back by that many at most.
  a_jacc_pos_rewind: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !jump_q && jacc_q && jrow_dropped_q |-> pos[1] <= pos_q[1] && pos_q[1] - pos[1] <= POS_W'(3)
  ) else $error("JACC row count %0d after a drop from %0d", pos[1], pos_q[1]);

  a_block_gate: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    jacc |-> pos[2] <= blocks
  ) else $error("row number %0d handed out before its block end was added into a bank (%0d)", pos[2], blocks);

  // EACH NONZERO ONCE, IN ROW ORDER
  // Only the last chunk of a walk may be short, so the lanes handed out by a
  // queue equal 32 times its position until then. A restore starts the count
  // again from the restored positions.
  logic [1:0] short_seen_q;
  logic       popped_q [3];
  logic [31:0] lanes_out_q [2];
  logic [16:0] last_row_q;       // bit 16 set when no row end has been seen
  logic [CNT_W-1:0] ends;

  always_comb begin
    ends = '0;
    for (int l = 0; l < LANES; l++) begin
      ends = ends + CNT_W'(row_mask[l]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      short_seen_q <= '0;
      popped_q     <= '{default: 1'b0};
      lanes_out_q  <= '{default: '0};
    end else if (ctx_load_q) begin
      short_seen_q   <= '0;
      popped_q       <= '{default: 1'b0};
      lanes_out_q[0] <= 32 * 32'(pos[0]);
      lanes_out_q[1] <= 32 * 32'(pos[1]);
    end else begin
      popped_q[0] <= idx_pop;
      popped_q[1] <= val_pop;
      popped_q[2] <= row_pop;
      if (popped_q[0] && !chunk_empty[0]) begin
        lanes_out_q[0] <= lanes_out_q[0] + 32'(idx_lane_count);
        if (idx_lane_count != CNT_W'(LANES)) begin
          short_seen_q[0] <= 1'b1;
        end
      end
      if (popped_q[1] && !chunk_empty[1]) begin
        lanes_out_q[1] <= lanes_out_q[1] + 32'(val_lane_count);
        if (val_lane_count != CNT_W'(LANES)) begin
          short_seen_q[1] <= 1'b1;
        end
      end
    end
  end

  a_idx_lanes: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !clear && !ctx_load_q && !jacc && !short_seen_q[0] |-> lanes_out_q[0] == 32 * 32'(pos[0]) || popped_q[0]
  ) else $error("index queue handed out %0d lanes at position %0d", lanes_out_q[0], pos[0]);

  a_val_lanes: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !clear && !ctx_load_q && !jacc && !short_seen_q[1] |-> lanes_out_q[1] == 32 * 32'(pos[1]) || popped_q[1]
  ) else $error("value queue handed out %0d lanes at position %0d", lanes_out_q[1], pos[1]);

  a_idx_short_last: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !clear && popped_q[0] && short_seen_q[0] |-> chunk_empty[0]
  ) else $error("index chunk after a short chunk");

  a_val_short_last: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !clear && popped_q[1] && short_seen_q[1] |-> chunk_empty[1]
  ) else $error("value chunk after a short chunk");

  a_chunk_count: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    popped_q[1] && !jacc
    |-> (chunk_empty[1] == (val_lane_count == '0)) && val_lane_count <= CNT_W'(LANES)
  ) else $error("value chunk lane count %0d", val_lane_count);

  // A short chunk ends on a row end, and no row end lies above the lane count.
  a_val_mask: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    popped_q[1] && !jacc && !chunk_empty[1]
    |-> (val_mask >> val_lane_count) == '0 && val_mask[LANE_W'(val_lane_count - CNT_W'(1))]
        || val_lane_count == CNT_W'(LANES)
  ) else $error("value chunk mask %h with %0d lanes", val_mask, val_lane_count);

  a_row_result: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    popped_q[2] && !jacc |-> row_result == (chunk_empty[2] ? '1 : word_t'(ends))
  ) else $error("csr.pop result %h, row ends %0d", row_result, ends);

  // Row numbers of row ends rise strictly through the walk.
  logic [16:0] prev_row;
  logic        order_ok;

  always_comb begin
    prev_row = last_row_q;
    order_ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (row_mask[l]) begin
        if (!prev_row[16] && 16'(row_lanes[l]) <= prev_row[15:0]) begin
          order_ok = 1'b0;
        end
        prev_row = {1'b0, row_lanes[l]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear || ctx_load) begin
      last_row_q <= 17'h10000;
    end else if (popped_q[2] && !chunk_empty[2]) begin
      last_row_q <= prev_row;
    end
  end

  a_row_order: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !clear && popped_q[2] && !chunk_empty[2] |-> order_ok
  ) else $error("row numbers out of row order");

  // PROGRESS
  // A running SpMV queue that is empty becomes ready within WAIT_BOUND cycles
  // in which no line waits for a bank. The count starts again while the walk
  // start fence holds the first read, because the scheduler ops it waits for
  // have no bound of their own.
  logic [2:0]       ready_now;
  logic [2:0][15:0] wait_q;

  assign ready_now = {row_ready, val_ready, idx_ready};

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < 3; q++) begin
      if (!rst_ni || flush || hold || fence || ready_now[q] || !running || jacc) begin
        wait_q[q] <= '0;
      end else if ((line_want & ~line_grant) == '0 && wait_q[q] != '1) begin
        wait_q[q] <= wait_q[q] + 16'd1;
      end
    end
  end

  for (genvar q = 0; q < 3; q++) begin : g_progress
    a_queue_progress: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      wait_q[q] <= 16'(WAIT_BOUND)
    ) else $error("queue %0d empty for %0d unstalled cycles of a running walk", q, wait_q[q]);
  end

  // ERRORS
  logic error_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      error_seen_q <= 1'b0;
    end else if (ctx_load_q) begin
      error_seen_q <= ctx_error;
    end else if (irq_error) begin
      error_seen_q <= 1'b1;
    end
  end

  a_one_irq: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    irq_error |-> !error_seen_q && (|error)
  ) else $error("CSR error interrupt repeated or without an error");

  // CONTEXT PORT
  // Row data only two cycles after a read of the row, and quiet only while
  // held with no line in flight.
  logic [1:0] ctx_rd_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_rd_q <= '0;
    end else begin
      ctx_rd_q <= {ctx_rd_q[0], ctx_rd && ctx_row == CTX_ROW_CSR};
    end
  end

  a_ctx_rdata_zero: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !ctx_rd_q[1] |-> ctx_rdata == '0
  ) else $error("CSR context data outside a read of its row");

  a_ctx_one_request: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $onehot0({ctx_rd, ctx_wr, ctx_clear})
  ) else $error("context read, write and clear in one cycle");

  a_quiet_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    quiet |-> hold && line_idle && !jrow_valid
  ) else $error("CSR walk quiet while not held or with a read in flight");

  a_quiet_no_read: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    quiet && $past(quiet) |-> line_resp == '0
  ) else $error("read response while the walk is quiet");

  a_running_known: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({running, idx_ready, val_ready, row_ready})
  ) else $error("CSR status is X after reset");

endmodule

bind pds_csr pds_csr_chk #(
  .NSLOTS (5 * pds_csr_pkg::LINE_SLOTS)
) u_pds_csr_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .clear          (clear),
  .flush          (flush),
  .jacc           (jacc),
  .ctx_load       (ctx_load),
  .ctx_error      (u_regs.error_q),
  .ctx_rd         (ctx_req_i.rd),
  .ctx_wr         (ctx_req_i.wr),
  .ctx_clear      (ctx_req_i.clear),
  .ctx_row        (ctx_req_i.row),
  .ctx_rdata      (ctx_rdata_o),
  .hold           (hold_i),
  .quiet          (quiet_o),
  .line_slots     (u_lines.valid_q),
  .line_want      (line.want),
  .line_grant     (line.grant),
  .line_accept    (accept),
  .line_resp      (resp_valid),
  .line_cancel    (cancel),
  .line_idle      (mem_idle),
  .fence          (fence_q != '0),
  .jrow_valid     (jrow.valid),
  .jrow_ready     (jrow.ready),
  .jrow_row       (jrow.row),
  .jrow_block_end (jrow.block_end),
  .jrow_dropped   (jrow.dropped),
  .blocks         (blocks),
  .idx_pop        (idx_pop_i),
  .idx_ready      (idx_ready_o),
  .idx_lane_count (idx_lane_count_o),
  .val_pop        (val_pop_i),
  .val_ready      (val_ready_o),
  .val_mask       (val_mask_o),
  .val_lane_count (val_lane_count_o),
  .row_pop        (row_pop_i),
  .row_ready      (row_ready_o),
  .row_lanes      (row_lanes_o),
  .row_mask       (row_mask_o),
  .row_result     (row_result_o),
  .chunk_empty    (chunk_empty),
  .pos            (pos),
  .running        (running_o),
  .irq_error      (irq_error_o),
  .error          (error)
);
