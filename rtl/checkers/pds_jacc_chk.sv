// Checker for pds_jacc, bound into the Jacobian accumulator.
module pds_jacc_chk
  import pds_pkg::*;
  import pds_jacc_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
  input logic             rows_valid,
  input logic             rows_ready,
  input logic [ROW_W-1:0] rows_row,
  input logic             rows_block_end,
  input logic             row_op,
  input logic             swap_op,
  input logic             rd_op,
  input logic             queue_ready,
  input logic             add,
  input logic             add_bank,
  input logic             hold,
  input logic             accept,
  input logic             flush,
  input logic             rewind,
  input logic             drop_stale,
  input logic [2:0]       stage_valid,   // input, multiply and align stages
  input logic [2:0]       stage_walk,
  input logic [2:0]       stage_stale,
  input logic [1:0]       closed,
  input logic             copy,
  input logic             copy_bank,
  input logic             ro_full,
  input logic             release_ro,
  input logic             closing,
  input logic             res_valid,
  input logic [ROWS_W-1:0] open_rows,
  input acc_t [ACCS-1:0]   readout,
  input acc_t [1:0][ACCS-1:0] banks,

  // CONTEXT PORT
  input logic              idle,
  input logic              ctx_rd,
  input logic              ctx_wr,
  input logic              ctx_clear,
  input ctx_ridx_t         ctx_row,
  input ctx_row_t          ctx_rdata
);

  localparam int unsigned RD_DEPTH = 5;   // request to result

  // ROW STREAM
  // The walk may withdraw a row it has offered (a mode write or a switch), so
  // only the row itself is held while it is offered.
  a_row_stable: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rows_valid && !rows_ready |=> !rows_valid || $stable({rows_block_end, rows_row})
  ) else $error("pds_jacc: offered row changed before it was taken");

  a_row_valid_known: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(rows_valid)
  ) else $error("pds_jacc: row valid is X after reset");

  // ALU-SLOT OPS
  a_one_op: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $onehot0({row_op, swap_op, rd_op})
  ) else $error("pds_jacc: two JACC ops in one cycle");

  a_queue_room: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (row_op || swap_op) |-> queue_ready
  ) else $error("pds_jacc: jacc.row or jacc.swap issued into a full queue");

  // BANKS
  a_add_open_bank: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    add |-> !closed[add_bank]
  ) else $error("pds_jacc: row added into a closed bank");

  a_copy_closed: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    copy |-> closed[copy_bank] && (!ro_full || release_ro)
  ) else $error("pds_jacc: copy from an open bank or into a full readout register");

  a_copy_not_added: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    copy && add |-> add_bank != copy_bank
  ) else $error("pds_jacc: bank copied while a row adds into it");

  // Decode issues jacc.row and jacc.swap only when their block will find a
  // bank, so an ALU-slot entry waits at align only for a copy out of its
  // bank, never for a readout.
  a_feed_no_readout_wait: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    hold && !stage_walk[2] |-> !ro_full
  ) else $error("pds_jacc: jacc.row or jacc.swap waits for a readout");

  // STOPPED WALK
  // A row of a stopped walk that waits for a readout is dropped at once, with
  // only rows of that walk behind it, and a switch rewind never meets one.
  a_stale_no_readout_wait: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    hold && stage_stale[2] |-> !ro_full || (drop_stale && (stage_stale | ~stage_valid) == '1)
  ) else $error("pds_jacc: row of a stopped walk waits for a readout");

  a_stale_walk: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (stage_stale & ~(stage_valid & stage_walk)) == '0
  ) else $error("pds_jacc: stale mark on an entry that is not a walk row");

  a_rewind_running_walk: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rewind |-> stage_stale == '0
  ) else $error("pds_jacc: switch drop of rows of a stopped walk");

  // A bank closes only at a block end and takes no row while closed, so a row
  // waits at align only as the first entry of its block. The switch rewind and
  // the drop of a stopped walk's rows rely on it.
  logic [2:0] first_q;   // entry taken with no row since the last block end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush || rewind || drop_stale) begin
      first_q <= '0;
    end else if (!hold) begin
      first_q <= {first_q[1:0], accept && open_rows == '0};
    end
  end

  a_held_starts_block: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    hold |-> first_q[2]
  ) else $error("pds_jacc: entry waits for a closed bank inside its block");

  a_rows_bounded: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    open_rows <= ROWS_W'(MAX_ROWS)
  ) else $error("pds_jacc: open row count past 65536");

  // READOUT INTERLOCK
  // Decode lets a jacc.rd find the readout register empty only when no block can close.
  a_no_block_only: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rd_op && !ro_full |-> closed == 2'b00 && !closing
  ) else $error("pds_jacc: jacc.rd found no block while one could still close");

  // READOUT CARRIES
  // The readout register folds its deferred carries while no copy arrives, so a context
  // save after a drain reads plain sums.
  localparam int unsigned SETTLE = SEGS - 1;

  logic [1:0]      since_copy_q;
  logic [ACCS-1:0] carry_left;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || copy) begin
      since_copy_q <= '0;
    end else if (since_copy_q != 2'(SETTLE)) begin
      since_copy_q <= since_copy_q + 2'd1;
    end
  end

  always_comb begin
    for (int acc = 0; acc < ACCS; acc++) begin
      carry_left[acc] = readout[acc].carry != '0;
    end
  end

  a_readout_settled: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ro_full && since_copy_q == 2'(SETTLE) |-> carry_left == '0
  ) else $error("pds_jacc: readout carries left three cycles after the copy");

  // CONTEXT PORT
  // Idle promises plain sums, the engine reads only an idle JACC, and row data
  // appears only two cycles after a read of a JACC row.
  logic            ctx_hit;
  logic [1:0]      ctx_rd_q;
  logic [ACCS-1:0] carry_bank0;
  logic [ACCS-1:0] carry_bank1;

  assign ctx_hit = (ctx_row >= CTX_ROW_JACC) && (ctx_row < CTX_ROW_JACC + ctx_ridx_t'(CTX_ROWS));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_rd_q <= '0;
    end else begin
      ctx_rd_q <= {ctx_rd_q[0], ctx_rd && ctx_hit};
    end
  end

  always_comb begin
    for (int acc = 0; acc < ACCS; acc++) begin
      carry_bank0[acc] = banks[0][acc].carry != '0;
      carry_bank1[acc] = banks[1][acc].carry != '0;
    end
  end

  a_idle_plain_sums: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    idle |-> carry_bank0 == '0 && carry_bank1 == '0 && (!ro_full || carry_left == '0)
  ) else $error("pds_jacc: idle with deferred carries left");

  a_idle_no_row: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    idle |-> !add && !res_valid && !rows_valid
  ) else $error("pds_jacc: idle while a row or readout is moving");

  a_ctx_read_idle: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_rd && ctx_hit |-> idle
  ) else $error("pds_jacc: context read of a JACC that is not idle");

  a_ctx_rdata_zero: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !ctx_rd_q[1] |-> ctx_rdata == '0
  ) else $error("pds_jacc: context data outside a read of a JACC row");

  a_ctx_one_request: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $onehot0({ctx_rd, ctx_wr, ctx_clear})
  ) else $error("pds_jacc: context read, write and clear in one cycle");

  // RESULT TIMING
  logic [RD_DEPTH-1:0] rd_shadow_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_shadow_q <= '0;
    end else begin
      rd_shadow_q <= {rd_shadow_q[RD_DEPTH-2:0], rd_op};
    end
  end

  a_result_latency: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    res_valid == rd_shadow_q[RD_DEPTH-1]
  ) else $error("pds_jacc: jacc.rd result not five cycles after its request");

endmodule

bind pds_jacc pds_jacc_chk u_pds_jacc_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .rows_valid     (rows.valid),
  .rows_ready     (rows.ready),
  .rows_row       (rows.row),
  .rows_block_end (rows.block_end),
  .row_op         (op.row_valid),
  .swap_op        (op.swap_valid),
  .rd_op          (op.rd_valid),
  .queue_ready    (alu_push_ready),
  .add            (add),
  .add_bank       (align_q.bank),
  .hold           (hold),
  .accept         (accept),
  .flush          (flush_i),
  .rewind         (rewind),
  .drop_stale     (drop_stale),
  .stage_valid    ({align_q.valid, mul_q.valid, in_q.valid}),
  .stage_walk     ({align_q.walk, mul_q.walk, in_q.walk}),
  .stage_stale    ({align_q.stale, mul_q.stale, in_q.stale}),
  .closed         (closed_q),
  .copy           (copy),
  .copy_bank      (copy_bank_q),
  .ro_full        (ro_full_q),
  .release_ro     (release_ro),
  .closing        (status.closing),
  .res_valid      (op.res_valid),
  .open_rows      (open_rows_q),
  .readout        (readout),
  .banks          (banks),
  .idle           (idle_o),
  .ctx_rd         (ctx_req_i.rd),
  .ctx_wr         (ctx_req_i.wr),
  .ctx_clear      (ctx_req_i.clear),
  .ctx_row        (ctx_req_i.row),
  .ctx_rdata      (ctx_rdata_o)
);
