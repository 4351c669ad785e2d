// Program-driven testbench for pds_jacc, with a decode model for the readout interlock.
module tb_pds_jacc;
  import pds_pkg::*;
  import pds_jacc_pkg::*;

  localparam int unsigned MAX_OPS     = 32768;
  localparam int unsigned MAX_CSR     = 262144;
  localparam int unsigned MAX_EXPECT  = 32768;
  localparam int unsigned MAX_GROUPS  = 64;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned WATCHDOG    = 2000;   // cycles without progress
  localparam int unsigned RESET_LEN   = 3;
  localparam int unsigned IMAGES      = 4;
  localparam int unsigned CTX_SETTLE  = 4;      // cycles from the last restored row to the next op
  localparam int unsigned FLUSH_IDLE  = 4;      // flush cycle and the three carry-settle cycles
  localparam int unsigned FEED_WAIT   = 16;     // cycles a held jacc.row or jacc.swap is watched

  typedef struct packed {
    logic [3:0]   kind;
    logic [7:0]   gap;
    logic [3:0]   part;
    logic [3:0]   rmode;
    logic [15:0]  elem;
    logic [15:0]  group;
    logic [19:0]  expect_idx;
    logic [19:0]  count;
    logic [159:0] data;
  } prog_t;

  typedef struct packed {
    logic [7:0]   gap;
    logic [3:0]   block_end;
    logic [159:0] row;
  } csr_t;

  typedef struct packed {
    logic [3:0]   no_block;
    logic [3:0]   skip;
    logic [31:0]  lane_en;
    logic [3:0]   flags;
    logic [511:0] data;
  } expect_t;

  typedef struct {
    int unsigned expect_idx;
    int unsigned group;
    int unsigned part;
  } pending_t;

  localparam logic [3:0] K_ROW        = 4'd1;    // part 1 must be held, part 2 must issue at once
  localparam logic [3:0] K_SWAP       = 4'd2;
  localparam logic [3:0] K_RD         = 4'd3;
  localparam logic [3:0] K_SHAPE      = 4'd4;
  localparam logic [3:0] K_STATUS_WR  = 4'd5;
  localparam logic [3:0] K_STATUS_CHK = 4'd6;
  localparam logic [3:0] K_WALK       = 4'd7;    // part 1 stops the walk, as a mode write does
  localparam logic [3:0] K_WAIT_WALK  = 4'd8;
  localparam logic [3:0] K_RESET      = 4'd9;    // part 1 writes the shape in data at the release edge
  localparam logic [3:0] K_CHECK_HOLD = 4'd10;
  localparam logic [3:0] K_MARK_START = 4'd11;
  localparam logic [3:0] K_MARK_END   = 4'd12;
  localparam logic [3:0] K_CHECK_OPEN = 4'd13;
  localparam logic [3:0] K_CTX        = 4'd14;   // part 0 save, 1 clear, 2 restore, 3 launch flush, 4 switch save; group is the image
  localparam logic [3:0] K_HOLD       = 4'd0;    // count cycles in which no bundle issues
  localparam logic [3:0] K_END        = 4'hF;

  prog_t   prog_mem   [MAX_OPS];
  csr_t    csr_mem    [MAX_CSR];
  expect_t expect_mem [MAX_EXPECT];

  // DUT
  logic clk;
  logic rst_n = 1'b0;

  pds_jrow_if        rows ();
  pds_jacc_op_if     op ();
  pds_jacc_status_if status ();
  pds_cfg_if         cfg ();
  pds_cfg_load_if #(
    .GROUPS (1),
    .FIELDS (2)
  ) load ();

  assign load.load     = '0;
  assign load.field_en = '0;
  assign load.data     = '0;

  ctx_req_t ctx_req;
  ctx_row_t ctx_rdata;
  logic     idle;
  logic     flush = 1'b0;
  logic     rewind = 1'b0;

  pds_jacc u_dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .rows   (rows),
    .op     (op),
    .status (status),
    .cfg    (cfg),
    .load   (load),
    .ctx_req_i   (ctx_req),
    .ctx_rdata_o (ctx_rdata),
    .flush_i     (flush),
    .rewind_i    (rewind),
    .idle_o      (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign cfg.rd_group = pds_pkg::CFG_GRP_JACC;
  assign cfg.rd_field = 5'd1;
  assign cfg.wr_group = pds_pkg::CFG_GRP_JACC;

  // Every cycle out of reset is a bundle except the cycles of a hold, so outside holds
  // each no-block bit lands with its result.
  tag_t        bundle_tag = '0;
  int unsigned hold_left  = 0;

  // STATE
  int unsigned errors;
  int unsigned cycle;
  int unsigned last_progress;
  int unsigned pc;
  int unsigned gap_left;
  logic        gap_loaded;
  logic        in_reset;
  int unsigned reset_left;
  logic        reset_shape;
  word_t       reset_shape_value;
  int unsigned csr_next;
  int unsigned csr_gap_left;
  int unsigned walk_left;
  int unsigned hold_cycles;
  int unsigned hold_total;
  int unsigned rows_fed;
  int unsigned readouts;
  int unsigned no_block_reads;
  int unsigned group_reads;
  int unsigned skipped;
  int unsigned mark_cycle;
  int unsigned mark_rows;
  int unsigned rate_cycles;
  int unsigned open_checks;
  int unsigned rate_bound;
  int unsigned feed_wait;
  int unsigned feed_holds;
  logic        stop_request;
  logic        stopping;
  int unsigned walks_stopped;
  logic        old_hold;
  logic        done;
  pending_t    pending [$];

  // CONTEXT SWITCHES
  // A save holds the CSR source, waits for an idle JACC and reads the sixteen
  // rows into an image; a restore writes them back and releases the source.
  logic        csr_held;
  logic        ctx_active;
  int unsigned ctx_step;
  int unsigned ctx_slot;
  logic [2:0]  ctx_rd_valid;
  int unsigned ctx_rd_row [3];
  ctx_row_t    images [IMAGES][CTX_ROWS];
  int unsigned ctx_saves;
  int unsigned ctx_clears;
  int unsigned ctx_restores;
  int unsigned ctx_flushes;
  int unsigned flush_drops;      // launch flushes that found walk rows in flight
  int unsigned ctx_rewinds;
  int unsigned walk_in_flight;   // walk rows taken and not yet added into a bank
  int unsigned rows_dropped;
  logic        save_dropped;
  logic [511:0] group_data  [MAX_GROUPS][4];
  logic         group_known [MAX_GROUPS][4];

  function automatic void fail(string what);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("MISMATCH cycle %0d: %s", cycle, what);
    end
  endfunction

  // DECODE MODEL
  // A jacc.rd issues when a block is readable after the op already on its way to JACC, or
  // when no block can close. The op on the interface this cycle is the one in flight. The
  // walk of this testbench ends when its last row is taken, so a walk that has not ended
  // always has rows left to send.
  function automatic logic rd_may_issue();
    logic       in_flight_release;
    logic [2:0] readable;
    logic       can_close;
    in_flight_release = op.rd_valid && status.ro_full && (op.part == status.ro_last);
    readable  = 3'(status.blocks) - 3'(in_flight_release);
    can_close = status.closing || op.swap_valid || (walk_left != 0);
    return (readable != 0) || !can_close;
  endfunction

  // A jacc.row or jacc.swap issues when its block will find a bank: blocks ahead, with the
  // op on its way counted, at most two. +old_hold keeps only the queue-room rule, for
  // showing that the held cases hang without the rest.
  function automatic logic feed_may_issue();
    logic       in_flight_release;
    logic [2:0] ahead;
    in_flight_release = op.rd_valid && status.ro_full && (op.part == status.ro_last);
    ahead = status.ahead + 3'(op.swap_valid) - 3'(in_flight_release);
    return !status.row_hold && (old_hold || ahead <= 3'd2);
  endfunction

  task automatic idle_ops();
    op.row_valid  <= 1'b0;
    op.swap_valid <= 1'b0;
    op.rd_valid   <= 1'b0;
    cfg.wr_en     <= 1'b0;
    ctx_req       <= '0;
    flush         <= 1'b0;
    rewind        <= 1'b0;
  endtask

  task automatic check_result();
    pending_t want;
    expect_t  exp;
    if (pending.size() == 0) begin
      fail("jacc.rd result with none pending");
      return;
    end
    want = pending.pop_front();
    exp  = expect_mem[want.expect_idx];
    readouts++;
    if (exp.no_block[0]) no_block_reads++;
    if (op.res_lane_en !== exp.lane_en) begin
      fail($sformatf("readout %0d lane_en %h, expected %h", want.expect_idx, op.res_lane_en, exp.lane_en));
    end
    if (exp.skip[0]) begin
      skipped++;
      return;
    end
    if (op.res_data !== exp.data) begin
      for (int value = 0; value < OUT_VALUES; value++) begin
        if (op.res_data[32*value +: 32] !== exp.data[32*value +: 32]) begin
          fail($sformatf("readout %0d part %0d value %0d: %h, expected %h", want.expect_idx, want.part,
                         value, op.res_data[32*value +: 32], exp.data[32*value +: 32]));
        end
      end
    end
    if (op.res_flags !== exp.flags) begin
      fail($sformatf("readout %0d flags %b, expected %b", want.expect_idx, op.res_flags, exp.flags));
    end
    if (want.group != 0) begin
      group_reads++;
      if (group_known[want.group][want.part]) begin
        if (op.res_data !== group_data[want.group][want.part]) begin
          fail($sformatf("order group %0d part %0d differs between orders", want.group, want.part));
        end
      end else begin
        group_known[want.group][want.part] = 1'b1;
        group_data[want.group][want.part]  = op.res_data;
      end
    end
  endtask

  // MAIN LOOP
  // Everything is sampled at the clock edge, so status and handshakes are those of the
  // cycle that just ended, and the ops driven now reach JACC in the next cycle.
  always @(posedge clk) begin
    prog_t cur;
    logic  issue;
    logic  no_bundle;
    logic  csr_taken;
    logic  stale_taken;
    cycle++;

    // results
    if (rst_n && op.res_valid) begin
      check_result();
      last_progress = cycle;
    end

    // context rows read three edges ago, and zeros otherwise
    if (rst_n && !in_reset) begin
      if (ctx_rd_valid[2]) begin
        images[ctx_slot][ctx_rd_row[2]] = ctx_rdata;
      end else if (ctx_rdata !== '0) begin
        fail("JACC context data outside a read");
      end
    end
    ctx_rd_valid  = {ctx_rd_valid[1:0], 1'b0};
    ctx_rd_row[2] = ctx_rd_row[1];
    ctx_rd_row[1] = ctx_rd_row[0];

    csr_taken   = rst_n && rows.valid && rows.ready;
    stale_taken = csr_taken && stopping;

    // walk rows in flight, and their refetch after a drop
    if (rst_n && !in_reset) begin
      if (rows.added) begin
        if (walk_in_flight == 0) begin
          fail("walk row added with none in flight");
        end else begin
          walk_in_flight--;
        end
      end
      // A launch flush drops the ended kernel's walk rows for good.
      if (rows.dropped && flush) begin
        if (walk_in_flight != 0) flush_drops++;
        walk_in_flight = 0;
      end else if (rows.dropped) begin
        if (!(prog_mem[pc].kind == K_CTX && prog_mem[pc].part == 4'd4)) begin
          fail("walk rows dropped outside a switch save");
        end
        if (walk_in_flight == 0) fail("walk rows dropped with none in flight");
        if (walk_left == 0) csr_gap_left = 32'(csr_mem[csr_next - walk_in_flight].gap);
        csr_next       = csr_next - walk_in_flight;
        walk_left      = walk_left + walk_in_flight;
        mark_rows      = mark_rows - walk_in_flight;
        rows_dropped   = rows_dropped + walk_in_flight;
        walk_in_flight = 0;
        save_dropped   = 1'b1;
      end
    end
    if (rst_n && flush && walk_in_flight != 0) fail("launch flush dropped walk rows without telling the walk");
    if (!rst_n || flush) walk_in_flight = 0;
    if (csr_taken && !stale_taken) walk_in_flight++;
    if (rst_n && rows.valid && !rows.ready) begin
      hold_cycles++;
      hold_total++;
    end

    idle_ops();
    issue     = 1'b0;
    no_bundle = 1'b0;
    cur   = prog_mem[pc];

    if (in_reset) begin
      if (reset_left == 0) begin
        rst_n      <= 1'b1;
        in_reset   = 1'b0;
        gap_loaded = 1'b0;
        // The write reaches JACC at the first edge after reset, the earliest the interface allows.
        if (reset_shape) begin
          cfg.wr_en    <= 1'b1;
          cfg.wr_field <= 5'd0;
          cfg.wr_data  <= reset_shape_value;
          reset_shape  = 1'b0;
        end
        if (cycle > RESET_LEN + 1) pc++;
      end else begin
        reset_left--;
      end
    end else if (!done) begin
      if (!gap_loaded) begin
        gap_left   = 32'(cur.gap);
        gap_loaded = 1'b1;
      end
      if (hold_left != 0) begin
        hold_left--;
        no_bundle = 1'b1;
      end else if (gap_left != 0) begin
        gap_left--;
      end else begin
        case (cur.kind)
          K_ROW, K_SWAP: begin
            // A held op of a fourth block is watched, then left out as a switch before it
            // would leave it, so the records after it are the next kernel's.
            if (cur.part == 4'd1 && !feed_may_issue()) begin
              feed_wait++;
              if (feed_wait == FEED_WAIT) begin
                feed_holds++;
                issue = 1'b1;
              end
            end else if (feed_may_issue()) begin
              if (cur.part == 4'd1) fail("jacc.row or jacc.swap of a fourth block not held");
              if (cur.part == 4'd2 && feed_wait != 0) fail("jacc.row held after the readout that frees its bank");
              op.row_valid  <= (cur.kind == K_ROW);
              op.swap_valid <= (cur.kind == K_SWAP);
              op.row        <= cur.data;
              issue = 1'b1;
              if (cur.kind == K_ROW) rows_fed++;
            end else begin
              feed_wait++;
            end
          end
          K_RD: begin
            if (rd_may_issue()) begin
              op.rd_valid <= 1'b1;
              op.part     <= cur.part[1:0];
              op.rmode    <= rmode_e'(cur.rmode[2:0]);
              op.elem_en  <= cur.elem;
              op.vd       <= ridx_t'(pc);
              op.tag      <= bundle_tag;
              pending.push_back('{expect_idx: 32'(cur.expect_idx), group: 32'(cur.group), part: 32'(cur.part)});
              issue = 1'b1;
            end
          end
          K_SHAPE, K_STATUS_WR: begin
            cfg.wr_en    <= 1'b1;
            cfg.wr_field <= (cur.kind == K_SHAPE) ? 5'd0 : 5'd1;
            cfg.wr_data  <= word_t'(cur.data);
            issue = 1'b1;
          end
          K_STATUS_CHK: begin
            if (pending.size() == 0 && !op.rd_valid && !op.res_valid && !cfg.wr_en) begin
              if (cfg.rd_data !== word_t'(cur.data)) begin
                fail($sformatf("JACC status %b, expected %b", cfg.rd_data[1:0], cur.data[1:0]));
              end
              issue = 1'b1;
            end
          end
          K_WALK: begin
            if (cur.part == 4'd1) begin
              stop_request = 1'b1;
            end else begin
              if (walk_left == 0) csr_gap_left = 32'(csr_mem[csr_next].gap);
              walk_left = walk_left + 32'(cur.count);
            end
            issue = 1'b1;
          end
          K_CHECK_OPEN: begin
            if (!op.row_valid && !op.swap_valid && !status.row_hold) begin
              if (status.open_walk !== cur.data[0]) begin
                fail($sformatf("open bank walk rows %b, expected %b", status.open_walk, cur.data[0]));
              end
              open_checks++;
              issue = 1'b1;
            end
          end
          K_WAIT_WALK: begin
            issue = (walk_left == 0);
          end
          K_CTX: begin
            ctx_slot = int'(cur.group) % IMAGES;
            case (cur.part)
              // A switch save asks JACC to drop held walk rows until it is idle, and
              // must see them dropped.
              4'd0, 4'd4: begin
                csr_held = 1'b1;
                if (!ctx_active && pending.size() == 0 && !op.rd_valid && !op.row_valid && !op.swap_valid
                    && !cfg.wr_en && !rows.valid && idle) begin
                  if (cur.part == 4'd4) begin
                    if (!save_dropped) fail("switch save found no walk row to drop");
                    ctx_rewinds++;
                  end
                  ctx_active = 1'b1;
                  ctx_step   = 0;
                end
                if (!ctx_active && cur.part == 4'd4) begin
                  rewind <= 1'b1;
                end
                if (ctx_active) begin
                  if (ctx_step < CTX_ROWS) begin
                    ctx_req.rd    <= 1'b1;
                    ctx_req.row   <= CTX_ROW_JACC + ctx_ridx_t'(ctx_step);
                    ctx_rd_valid[0] = 1'b1;
                    ctx_rd_row[0]   = ctx_step;
                  end
                  ctx_step++;
                  if (ctx_step == CTX_ROWS + 3) begin
                    jacc_ctx_t saved;
                    saved = images[ctx_slot][CTX_ROWS-1][CTX_ROW_W/2 +: $bits(jacc_ctx_t)];
                    if (images[ctx_slot][CTX_ROWS-1][CTX_ROW_W-1:CTX_ROW_W/2 + $bits(jacc_ctx_t)] !== '0) begin
                      fail("JACC context bits above the control state are not zero");
                    end
                    // The architectural part of the control state, from the model. The model
                    // takes a walk's rows all at once, so the open rows of a save with walk
                    // rows still to send are not known to it.
                    if ((walk_left == 0 && saved.open_rows !== ROWS_W'(cur.count)) || saved.shape !== cur.data[1:0]
                        || saved.no_block !== cur.data[2] || saved.overflow !== cur.data[3]) begin
                      fail($sformatf("saved open rows %0d shape %0d status %b%b, expected %0d, %0d, %b%b",
                                     saved.open_rows, saved.shape, saved.overflow, saved.no_block,
                                     cur.count, cur.data[1:0], cur.data[3], cur.data[2]));
                    end
                    ctx_active   = 1'b0;
                    save_dropped = 1'b0;
                    ctx_saves++;
                    issue = 1'b1;
                  end
                end
              end
              // A launch after a kernel that ended: its walk stops sending and JACC must go
              // idle under the flush alone, whatever rows wait for the readout register.
              4'd3: begin
                csr_held = 1'b1;
                if (!ctx_active && !rows.valid) begin
                  ctx_active = 1'b1;
                  ctx_step   = 0;
                  csr_next   = csr_next + walk_left;
                  walk_left  = 0;
                end
                if (ctx_active) begin
                  if (ctx_step != 0 && idle) begin
                    ctx_active = 1'b0;
                    csr_held   = 1'b0;
                    ctx_flushes++;
                    issue = 1'b1;
                  end else if (ctx_step > FLUSH_IDLE) begin
                    fail($sformatf("JACC not idle %0d cycles into a launch flush", ctx_step));
                    ctx_active = 1'b0;
                    csr_held   = 1'b0;
                    issue = 1'b1;
                  end else begin
                    flush <= 1'b1;
                    ctx_step++;
                  end
                end
              end
              4'd1: begin
                ctx_req.clear <= 1'b1;
                ctx_clears++;
                issue = 1'b1;
              end
              default: begin
                if (!ctx_active) begin
                  ctx_active = 1'b1;
                  ctx_step   = 0;
                end
                if (ctx_step < CTX_ROWS) begin
                  ctx_req.wr   <= 1'b1;
                  ctx_req.row  <= CTX_ROW_JACC + ctx_ridx_t'(ctx_step);
                  ctx_req.data <= images[ctx_slot][ctx_step];
                end
                ctx_step++;
                if (ctx_step == CTX_ROWS + CTX_SETTLE) begin
                  ctx_active = 1'b0;
                  csr_held   = 1'b0;
                  ctx_restores++;
                  issue = 1'b1;
                end
              end
            endcase
          end
          K_RESET: begin
            if (pending.size() == 0 && !op.rd_valid && walk_left == 0) begin
              rst_n             <= 1'b0;
              in_reset          = 1'b1;
              reset_left        = RESET_LEN;
              reset_shape       = cur.part[0];
              reset_shape_value = word_t'(cur.data);
            end
          end
          K_CHECK_HOLD: begin
            if (hold_cycles == 0) fail("the row input was never held");
            hold_cycles = 0;
            issue = 1'b1;
          end
          K_MARK_START: begin
            mark_cycle = cycle;
            mark_rows  = 0;
            issue = 1'b1;
          end
          K_MARK_END: begin
            if (pending.size() == 0 && !op.rd_valid) begin
              rate_cycles = cycle - mark_cycle;
              rate_bound  = (32'(cur.count) * 105) / 100 + 64;
              $display("tb_pds_jacc rate shape %0d, %s blocks: %0d rows in %0d cycles, %0.3f rows a cycle, bound 1.05 x rows + 64 = %0d",
                       cur.part, cur.rmode[0] ? "with longer" : "all minimum", cur.count, rate_cycles,
                       real'(cur.count) / real'(rate_cycles), rate_bound);
              if (rate_cycles > rate_bound) fail("rate batch over 1.05 x rows + 64 cycles");
              if (mark_rows != 32'(cur.count)) fail($sformatf("rate batch took %0d rows, expected %0d", mark_rows, cur.count));
              issue = 1'b1;
            end
          end
          K_HOLD: begin
            hold_left = 32'(cur.count) - 1;
            no_bundle = 1'b1;
            issue = 1'b1;
          end
          K_END: begin
            if (pending.size() == 0 && !op.rd_valid && walk_left == 0) done = 1'b1;
          end
          default: begin
            fail($sformatf("unknown program record %0d", pc));
            done = 1'b1;
          end
        endcase
        if (issue) begin
          pc++;
          feed_wait     = 0;
          gap_loaded    = 1'b0;
          last_progress = cycle;
        end
      end
    end

    // CSR walk source
    if (csr_taken && !stale_taken) begin
      walk_left--;
      csr_next++;
      mark_rows++;
      last_progress = cycle;
      if (walk_left != 0) csr_gap_left = 32'(csr_mem[csr_next].gap);
    end

    // A stop leaves the offered row up for its own cycle, as the engine may, and a row
    // taken then belongs to the stopped walk. Rows of a stopped walk get no answer.
    rows.stop <= stop_request;
    stopping  = stop_request;
    if (stop_request) begin
      stop_request   = 1'b0;
      csr_next       = csr_next + walk_left;
      walk_left      = 0;
      walk_in_flight = 0;
      walks_stopped++;
    end
    if (stopping) begin
      rows.valid <= rows.valid && !csr_taken;
    end else if (!rst_n || in_reset || walk_left == 0 || csr_held) begin
      rows.valid <= 1'b0;
    end else if (rows.valid && !csr_taken) begin
      rows.valid <= 1'b1;
    end else if (csr_gap_left != 0) begin
      csr_gap_left--;
      rows.valid <= 1'b0;
    end else begin
      rows.valid     <= 1'b1;
      rows.row       <= csr_mem[csr_next].row;
      rows.block_end <= csr_mem[csr_next].block_end[0];
    end

    // the ops driven now reach JACC in the next cycle, with this bundle flag
    cfg.bundle <= rst_n && !in_reset && !no_bundle;
    cfg.wr_tag <= bundle_tag;
    if (rst_n && !in_reset && !no_bundle) bundle_tag <= bundle_tag + 1'b1;

    if (cycle - last_progress > WATCHDOG) begin
      $display("FAIL watchdog: no progress for %0d cycles at program record %0d", WATCHDOG, pc);
      $finish;
    end
  end

  // START AND END
  string dir;

  initial begin
    errors = 0;
    cycle = 0;
    last_progress = 0;
    pc = 0;
    gap_left = 0;
    gap_loaded = 1'b0;
    csr_next = 0;
    csr_gap_left = 0;
    walk_left = 0;
    hold_cycles = 0;
    hold_total = 0;
    rows_fed = 0;
    readouts = 0;
    no_block_reads = 0;
    group_reads = 0;
    skipped = 0;
    mark_cycle = 0;
    mark_rows = 0;
    open_checks = 0;
    feed_wait = 0;
    feed_holds = 0;
    stop_request = 1'b0;
    stopping = 1'b0;
    walks_stopped = 0;
    old_hold = $test$plusargs("old_hold");
    done = 1'b0;
    csr_held = 1'b0;
    ctx_active = 1'b0;
    ctx_step = 0;
    ctx_slot = 0;
    ctx_rd_valid = '0;
    ctx_rd_row = '{default: 0};
    ctx_saves = 0;
    ctx_clears = 0;
    ctx_restores = 0;
    ctx_flushes = 0;
    flush_drops = 0;
    ctx_rewinds = 0;
    walk_in_flight = 0;
    rows_dropped = 0;
    save_dropped = 1'b0;
    ctx_req = '0;
    for (int group = 0; group < MAX_GROUPS; group++) begin
      for (int part = 0; part < 4; part++) begin
        group_known[group][part] = 1'b0;
        group_data[group][part]  = '0;
      end
    end

    if (!$value$plusargs("vectors=%s", dir)) begin
      $display("FAIL no +vectors=DIR given");
      $finish;
    end
    for (int i = 0; i < MAX_OPS; i++) prog_mem[i] = '{kind: K_END, default: '0};
    $readmemh({dir, "/prog.hex"}, prog_mem);
    $readmemh({dir, "/csr.hex"}, csr_mem);
    $readmemh({dir, "/expect.hex"}, expect_mem);

    in_reset = 1'b1;
    reset_left = RESET_LEN;
    reset_shape = 1'b0;
    reset_shape_value = '0;
    rows.valid = 1'b0;
    rows.row = '0;
    rows.block_end = 1'b0;
    rows.stop = 1'b0;
    op.row_valid = 1'b0;
    op.swap_valid = 1'b0;
    op.rd_valid = 1'b0;
    op.row = '0;
    op.part = '0;
    op.rmode = RM_RNE;
    op.elem_en = '0;
    op.vd = '0;
    op.tag = '0;
    cfg.wr_en = 1'b0;
    cfg.wr_field = '0;
    cfg.wr_data = '0;
    wait (done);
    repeat (8) @(posedge clk);
    $display("tb_pds_jacc %s: %0d records, %0d ALU rows, %0d CSR rows, %0d readouts (%0d no-block, %0d in order groups, %0d undefined skipped), row input held %0d cycles, %0d open-bank checks",
             dir, pc, rows_fed, csr_next, readouts, no_block_reads, group_reads, skipped, hold_total, open_checks);
    $display("tb_pds_jacc %s: %0d context saves, %0d clears, %0d restores, %0d launch flushes (%0d with walk rows in flight), %0d switch saves dropping %0d walk rows",
             dir, ctx_saves, ctx_clears, ctx_restores, ctx_flushes, flush_drops, ctx_rewinds, rows_dropped);
    $display("tb_pds_jacc %s: %0d jacc.row or jacc.swap ops held for a fourth block, %0d walks stopped",
             dir, feed_holds, walks_stopped);
    if (errors == 0 && readouts != 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
