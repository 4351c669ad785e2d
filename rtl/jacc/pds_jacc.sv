// Jacobian accumulator: exact normal-equation blocks from whitened rows, two banks and a readout register.
module pds_jacc
  import pds_pkg::*;
  import pds_jacc_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  pds_jrow_if.jacc           rows,
  pds_jacc_op_if.jacc        op,
  pds_jacc_status_if.jacc    status,
  pds_cfg_if.target          cfg,
  pds_cfg_load_if.target     load,      // shadow page of group 8
  input  ctx_req_t           ctx_req_i,
  output ctx_row_t           ctx_rdata_o,
  input  logic               flush_i,   // launch after an end or abort, rows and queued ops dropped
  input  logic               rewind_i,  // switch drain, walk rows held for a closed bank dropped
  output logic               idle_o     // no row or op in the pipeline and the banks hold plain sums
);

  localparam int unsigned OP_DEPTH  = 4;
  localparam int unsigned OP_CNT_W  = $clog2(OP_DEPTH + 1);
  localparam int unsigned OP_HOLD   = 2;   // queued ops at which decode holds jacc.row and jacc.swap

  localparam logic [4:0] CFG_JACC_SHAPE  = 5'd0;
  localparam logic [4:0] CFG_JACC_STATUS = 5'd1;

  typedef struct packed {
    logic             swap;
    logic [ROW_W-1:0] row;
  } alu_entry_t;

  // CONTEXT REQUESTS (registered, applied the next cycle)
  localparam int unsigned CTX_ROW_OFF_W = $clog2(CTX_ROWS);
  localparam int unsigned CTX_CTL_ROW   = CTX_CTL_LSB / CTX_ROW_W;
  localparam int unsigned CTX_CTL_BIT   = CTX_CTL_LSB % CTX_ROW_W;

  logic                     ctx_hit;
  logic                     ctx_rd_q;
  logic                     ctx_wr_q;
  logic                     ctx_clear;
  logic [CTX_ROW_OFF_W-1:0] ctx_row_q;
  ctx_row_t                 ctx_data_q;
  logic                     ctl_load;
  jacc_ctx_t                ctl_in;

  assign ctx_hit = (ctx_req_i.row >= CTX_ROW_JACC) && (ctx_req_i.row < CTX_ROW_JACC + ctx_ridx_t'(CTX_ROWS));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_rd_q  <= 1'b0;
      ctx_wr_q  <= 1'b0;
      ctx_clear <= 1'b0;
    end else begin
      ctx_rd_q  <= ctx_req_i.rd && ctx_hit;
      ctx_wr_q  <= ctx_req_i.wr && ctx_hit;
      ctx_clear <= ctx_req_i.clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((ctx_req_i.rd || ctx_req_i.wr) && ctx_hit) begin
      ctx_row_q <= CTX_ROW_OFF_W'(ctx_req_i.row - CTX_ROW_JACC);
    end
    if (ctx_req_i.wr && ctx_hit) begin
      ctx_data_q <= ctx_req_i.data;
    end
  end

  assign ctl_load = ctx_wr_q && (ctx_row_q == CTX_ROW_OFF_W'(CTX_CTL_ROW));
  assign ctl_in   = ctx_data_q[CTX_CTL_BIT +: $bits(jacc_ctx_t)];

  // ---------------------------------------------------------------------------
  // CONFIGURATION GROUP 8
  // ---------------------------------------------------------------------------
  logic [SHAPE_W-1:0] shape_q;
  logic               no_block_q;
  logic               overflow_q;
  logic               no_block_event;
  logic               overflow_event;
  localparam int unsigned F_SHAPE  = int'(CFG_JACC_SHAPE);
  localparam int unsigned F_STATUS = int'(CFG_JACC_STATUS);

  logic               cfg_write;
  logic               shape_write;
  logic               status_write;
  word_t              shape_value;
  word_t              status_value;

  // A page load writes its marked fields as cfg writes would. Loads never meet a cfg write.
  assign cfg_write    = cfg.wr_en && (cfg.wr_group == pds_pkg::CFG_GRP_JACC);
  assign shape_write  = load.load[0] ? load.field_en[0][F_SHAPE]
                                     : cfg_write && cfg.wr_field == CFG_JACC_SHAPE;
  assign status_write = load.load[0] ? load.field_en[0][F_STATUS]
                                     : cfg_write && cfg.wr_field == CFG_JACC_STATUS;
  assign shape_value  = load.load[0] ? load.data[0][F_SHAPE] : cfg.wr_data;
  assign status_value = load.load[0] ? load.data[0][F_STATUS] : cfg.wr_data;

  // NO-BLOCK WRITE POINT
  // The readout reports a jacc.rd a fixed number of cycles after issue, which
  // is early in bundles after a hold or a stop. The bit waits in the pending
  // entry of the bundles left and lands when that bundle reaches execute,
  // after the bundle's own status write.
  tag_t                  last_tag_q;
  tag_t                  no_block_left;
  logic [NB_PENDING:1]   no_block_pending_q;
  logic [NB_PENDING:1]   no_block_pending_next;
  logic                  no_block_land;

  assign no_block_left = op.res_tag + tag_t'(LAT_JACCRD - 1) - (cfg.bundle ? cfg.wr_tag : last_tag_q);

  always_comb begin
    no_block_land         = 1'b0;
    no_block_pending_next = no_block_pending_q;
    if (cfg.bundle) begin
      no_block_land         = no_block_pending_q[1];
      no_block_pending_next = {1'b0, no_block_pending_q[NB_PENDING:2]};
    end
    if (no_block_event) begin
      if (no_block_left == '0) begin
        no_block_land = 1'b1;
      end
      for (int unsigned entry = 1; entry <= NB_PENDING; entry++) begin
        if (no_block_left == tag_t'(entry)) begin
          no_block_pending_next[entry] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_tag_q <= '0;
    end else if (cfg.bundle) begin
      last_tag_q <= cfg.wr_tag;
    end
  end

  // An overflow event in the cycle of a status write is kept, so no event is lost.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear) begin
      shape_q    <= SHAPE_FULL;
      no_block_q <= 1'b0;
      overflow_q <= 1'b0;
      no_block_pending_q <= '0;
    end else if (ctl_load) begin
      shape_q    <= ctl_in.shape;
      no_block_q <= ctl_in.no_block;
      overflow_q <= ctl_in.overflow;
      no_block_pending_q <= ctl_in.no_block_pending;
    end else begin
      no_block_pending_q <= no_block_pending_next;
      if (shape_write) begin
        shape_q <= shape_value[SHAPE_W-1:0];
      end
      if (status_write) begin
        no_block_q <= status_value[0] || no_block_land;
        overflow_q <= status_value[1] || overflow_event;
      end else begin
        no_block_q <= no_block_q || no_block_land;
        overflow_q <= overflow_q || overflow_event;
      end
    end
  end

  logic unused_value_bits;
  assign unused_value_bits = ^{shape_value[XLEN-1:SHAPE_W], status_value[XLEN-1:2]};

  always_comb begin
    cfg.rd_data = '0;
    if (cfg.rd_group == pds_pkg::CFG_GRP_JACC) begin
      case (cfg.rd_field)
        CFG_JACC_SHAPE:  cfg.rd_data[SHAPE_W-1:0] = shape_q;
        CFG_JACC_STATUS: cfg.rd_data[1:0]         = {overflow_q, no_block_q};
        default:         cfg.rd_data              = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // ALU-SLOT ROW QUEUE
  // ---------------------------------------------------------------------------
  // Issued ops are never frozen, so jacc.row and jacc.swap wait here while the row
  // pipeline is held. Decode stops issuing them while their block would find no bank, and
  // at OP_HOLD entries, which leaves room for the ops already on their way.
  alu_entry_t           alu_in;
  alu_entry_t           alu_head;
  logic                 alu_push;
  logic                 alu_push_ready;
  logic                 alu_valid;
  logic                 alu_pop;
  logic [OP_CNT_W-1:0]  alu_count;
  logic [OP_CNT_W-1:0]  swaps_queued_q;

  assign alu_push    = op.row_valid || op.swap_valid;
  assign alu_in.swap = op.swap_valid;
  assign alu_in.row  = op.row;

  pds_fifo #(
    .WIDTH ($bits(alu_entry_t)),
    .DEPTH (OP_DEPTH)
  ) u_alu_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .in_valid_i  (alu_push),
    .in_ready_o  (alu_push_ready),
    .in_data_i   (alu_in),
    .out_valid_o (alu_valid),
    .out_ready_i (alu_pop),
    .out_data_o  (alu_head),
    .count_o     (alu_count)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      swaps_queued_q <= '0;
    end else begin
      swaps_queued_q <= swaps_queued_q + OP_CNT_W'(alu_push && op.swap_valid)
                                       - OP_CNT_W'(alu_pop && alu_head.swap);
    end
  end

  // ---------------------------------------------------------------------------
  // ROW INPUT
  // ---------------------------------------------------------------------------
  // The queued ALU ops go first. A kernel does not feed jacc.row during a walk, so the
  // order between the two sources only matters for jacc.swap. Nothing enters behind rows
  // of a stopped walk, so that those rows are always the youngest in the pipeline.
  logic             advance;
  logic             rewind;
  logic             drop_stale;
  logic             stale_ahead;
  logic             take_alu;
  logic             take_csr;
  logic             accept;
  logic             entry_row;
  logic             entry_end;
  logic [ROW_W-1:0] entry_data;
  logic [ENTRIES-1:0] entry_nonfinite;
  logic [ROW_W-1:0] entry_clean;

  assign take_alu   = alu_valid && !stale_ahead;
  assign take_csr   = !alu_valid && rows.valid && !stale_ahead;
  assign accept     = advance && (take_alu || take_csr);
  assign alu_pop    = advance && take_alu;
  assign rows.ready = advance && !alu_valid && !stale_ahead;

  assign entry_row  = take_csr || !alu_head.swap;
  assign entry_end  = take_csr ? rows.block_end : alu_head.swap;
  assign entry_data = take_csr ? rows.row : alu_head.row;

  // Infinite and NaN entries mark the block and enter the products as zeros.
  always_comb begin
    entry_clean = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_nonfinite[entry] = entry_row && (entry_data[16*entry+10 +: 5] == 5'h1F);
      if (entry_row && !entry_nonfinite[entry]) begin
        entry_clean[16*entry +: 16] = entry_data[16*entry +: 16];
      end
    end
  end

  // OPEN BANK
  logic              open_bank_q;
  logic [ROWS_W-1:0] open_rows_q;
  logic              open_walk_q;

  assign overflow_event = accept && entry_row && (open_rows_q == ROWS_W'(MAX_ROWS));

  // ---------------------------------------------------------------------------
  // ROW PIPELINE
  // ---------------------------------------------------------------------------
  // Stages: input register, multiply, align, then the add into the bank. A row may enter
  // a bank only after the block before it there has been copied out, and the whole
  // pipeline holds while the align stage waits for that.
  typedef struct packed {
    logic               valid;
    logic               block_end;
    logic               bank;
    logic [ENTRIES-1:0] nonfinite;
    logic               walk;        // from the CSR walk
    logic               stale;       // from a walk stopped by a mode write
  } stage_t;

  stage_t           in_q;
  stage_t           mul_q;
  stage_t           align_q;
  logic [ROW_W-1:0] in_row_q;
  logic [1:0]       closed_q;
  logic             hold;

  assign hold    = align_q.valid && closed_q[align_q.bank];
  assign advance = !hold;

  // REWIND
  // A held pipeline that carries walk rows only is emptied during a switch
  // drain, and the open bank goes back to its state before the oldest of them.
  // The walk refetches those rows on resume. Rows from the ALU slot cannot be
  // refetched, so a pipeline that holds one is left to drain. A bank closes
  // only at a block end, so the held row starts its block and the open block
  // it leaves behind is empty.
  logic walk_only;

  assign walk_only = !alu_valid && (!in_q.valid || in_q.walk) && (!mul_q.valid || mul_q.walk)
                     && align_q.walk;
  assign rewind    = rewind_i && hold && walk_only && !align_q.stale;

  // STOPPED WALK
  // A mode write marks the walk rows in flight as stale. The first of them
  // that finds its bank closed starts its block, as above, and is dropped with
  // every row behind it, which are all stale. The stopped walk therefore leaves
  // whole blocks out, and no row is left waiting that a switch could not refetch.
  // An ALU-slot entry taken just before the stop can sit behind stale rows, but
  // then their wait is for a copy and ends by itself, so nothing is dropped.
  stage_t in_mark;
  stage_t mul_mark;
  logic   align_stale;

  always_comb begin
    in_mark        = in_q;
    mul_mark       = mul_q;
    in_mark.stale  = in_q.stale || (rows.stop && in_q.walk);
    mul_mark.stale = mul_q.stale || (rows.stop && mul_q.walk);
    align_stale    = align_q.stale || (rows.stop && align_q.walk);
  end

  assign stale_ahead = in_mark.stale || mul_mark.stale || align_stale;
  assign drop_stale  = hold && align_q.stale && (!in_q.valid || in_q.stale) && (!mul_q.valid || mul_q.stale);

  // OPEN BANK STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear) begin
      open_bank_q <= 1'b0;
      open_rows_q <= '0;
      open_walk_q <= 1'b0;
    end else if (ctl_load) begin
      open_bank_q <= ctl_in.open_bank;
      open_rows_q <= ctl_in.open_rows;
      open_walk_q <= ctl_in.open_walk;
    end else if (rewind || drop_stale) begin
      open_bank_q <= align_q.bank;
      open_rows_q <= '0;
      open_walk_q <= 1'b0;
    end else if (accept) begin
      if (entry_end) begin
        open_bank_q <= !open_bank_q;
        open_rows_q <= '0;
        open_walk_q <= 1'b0;
      end else begin
        if (open_rows_q != ROWS_W'(MAX_ROWS)) begin
          open_rows_q <= open_rows_q + ROWS_W'(1);
        end
        open_walk_q <= open_walk_q || take_csr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || rewind || drop_stale) begin
      in_q    <= '0;
      mul_q   <= '0;
      align_q <= '0;
    end else if (advance) begin
      in_q.valid     <= accept;
      in_q.block_end <= entry_end;
      in_q.bank      <= open_bank_q;
      in_q.nonfinite <= entry_nonfinite;
      in_q.walk      <= take_csr;
      in_q.stale     <= take_csr && rows.stop;
      mul_q          <= in_mark;
      align_q        <= mul_mark;
    end else begin
      in_q.stale     <= in_mark.stale;
      mul_q.stale    <= mul_mark.stale;
      align_q.stale  <= align_stale;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_row_q <= entry_clean;
    end
  end

  // PRODUCTS
  logic [ACCS-1:0][ACC_W-1:0] addend;
  logic [ACCS-1:0]            negate;

  for (genvar acc = 0; acc < ACCS; acc++) begin : g_prod
    localparam int unsigned LHS = lhs_entry(acc);
    localparam int unsigned RHS = rhs_entry(acc);

    pds_jacc_prod u_prod (
      .clk_i     (clk_i),
      .advance_i (advance),
      .a_i       (in_row_q[16*LHS +: 16]),
      .b_i       (in_row_q[16*RHS +: 16]),
      .addend_o  (addend[acc]),
      .negate_o  (negate[acc])
    );
  end

  // ---------------------------------------------------------------------------
  // BANKS AND READOUT REGISTER
  // ---------------------------------------------------------------------------
  // With no row in flight every deferred carry is zero within three cycles, so a drained
  // JACC holds plain 97-bit sums.
  logic                 add;
  logic                 release_ro;
  logic                 copy;
  logic                 copy_bank_q;
  logic                 ro_full_q;
  logic [SHAPE_W-1:0]   ro_shape_q;
  logic                 ro_nan_q;
  logic [ENTRIES-1:0]   bank_nonfinite_q [2];
  acc_t [ACCS-1:0]      readout;
  acc_t [1:0][ACCS-1:0] banks;
  logic [CTX_IMAGE_W-1:0] ctx_wr_en;
  logic [CTX_IMAGE_W-1:0] ctx_wr_image;

  // A restored row lands on every slot bit of its rows.
  always_comb begin
    for (int row = 0; row < CTX_ROWS; row++) begin
      ctx_wr_en[CTX_ROW_W*row +: CTX_ROW_W]    = {CTX_ROW_W{ctx_wr_q && ctx_row_q == CTX_ROW_OFF_W'(row)}};
      ctx_wr_image[CTX_ROW_W*row +: CTX_ROW_W] = ctx_data_q;
    end
  end

  assign add        = align_q.valid && !hold;
  assign rows.added = add && align_q.walk && !align_q.stale;
  assign rows.dropped = rewind || flush_i;
  assign release_ro = op.rd_valid && ro_full_q && (op.part == last_part(ro_shape_q));
  assign copy       = closed_q[copy_bank_q] && (!ro_full_q || release_ro);

  for (genvar acc = 0; acc < ACCS; acc++) begin : g_acc
    pds_jacc_acc u_acc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .add_i       (add),
      .add_bank_i  (align_q.bank),
      .addend_i    (addend[acc]),
      .negate_i    (negate[acc]),
      .copy_i      (copy),
      .copy_bank_i (copy_bank_q),
      .clear_i     (ctx_clear),
      .wr_en_i     ({ctx_wr_en[ACC_W*(2*ACCS+acc) +: ACC_W],
                     ctx_wr_en[ACC_W*(ACCS+acc) +: ACC_W],
                     ctx_wr_en[ACC_W*acc +: ACC_W]}),
      .wr_data_i   ({ctx_wr_image[ACC_W*(2*ACCS+acc) +: ACC_W],
                     ctx_wr_image[ACC_W*(ACCS+acc) +: ACC_W],
                     ctx_wr_image[ACC_W*acc +: ACC_W]}),
      .bank_o      ({banks[1][acc], banks[0][acc]}),
      .readout_o   (readout[acc])
    );
  end

  // Blocks close and are copied in the same order, so the bank to copy next alternates.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear) begin
      closed_q         <= '0;
      copy_bank_q      <= 1'b0;
      bank_nonfinite_q <= '{default: '0};
    end else if (ctl_load) begin
      closed_q            <= ctl_in.closed;
      copy_bank_q         <= ctl_in.copy_bank;
      bank_nonfinite_q[0] <= ctl_in.nonfinite0;
      bank_nonfinite_q[1] <= ctl_in.nonfinite1;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (copy && copy_bank_q == 1'(bank)) begin
          closed_q[bank]         <= 1'b0;
          bank_nonfinite_q[bank] <= '0;
        end else if (add && align_q.bank == 1'(bank)) begin
          closed_q[bank]         <= closed_q[bank] || align_q.block_end;
          bank_nonfinite_q[bank] <= bank_nonfinite_q[bank] | align_q.nonfinite;
        end
      end
      if (copy) begin
        copy_bank_q <= !copy_bank_q;
      end
    end
  end

  // The layout and the entries that can mark the block follow the shape at the copy.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear) begin
      ro_full_q  <= 1'b0;
      ro_shape_q <= SHAPE_FULL;
      ro_nan_q   <= 1'b0;
    end else if (ctl_load) begin
      ro_full_q  <= ctl_in.ro_full;
      ro_shape_q <= ctl_in.ro_shape;
      ro_nan_q   <= ctl_in.ro_nan;
    end else if (copy) begin
      ro_full_q  <= 1'b1;
      ro_shape_q <= shape_of(shape_q);
      ro_nan_q   <= (bank_nonfinite_q[copy_bank_q] & shape_entries(shape_of(shape_q))) != '0;
    end else if (release_ro) begin
      ro_full_q  <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // READOUT
  // ---------------------------------------------------------------------------
  logic rd_busy;

  pds_jacc_rd u_rd (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (op.rd_valid),
    .part_i         (op.part),
    .rmode_i        (op.rmode),
    .elem_en_i      (op.elem_en),
    .vd_i           (op.vd),
    .tag_i          (op.tag),
    .ro_full_i      (ro_full_q),
    .ro_shape_i     (ro_shape_q),
    .ro_nan_i       (ro_nan_q),
    .readout_i      (readout),
    .res_valid_o    (op.res_valid),
    .res_vd_o       (op.res_vd),
    .res_data_o     (op.res_data),
    .res_lane_en_o  (op.res_lane_en),
    .res_flags_o    (op.res_flags),
    .res_tag_o      (op.res_tag),
    .res_no_block_o (no_block_event),
    .busy_o         (rd_busy)
  );

  // ---------------------------------------------------------------------------
  // STATUS TO DECODE
  // ---------------------------------------------------------------------------
  logic [3:0] ahead;

  assign status.ro_full   = ro_full_q;
  assign status.blocks    = 2'(ro_full_q) + 2'(closed_q[0]) + 2'(closed_q[1]);
  assign status.ro_last   = last_part(ro_shape_q);

  assign ahead = 4'(ro_full_q) + 4'(closed_q[0]) + 4'(closed_q[1]) + 4'(swaps_queued_q)
               + 4'(in_q.valid && in_q.block_end) + 4'(mul_q.valid && mul_q.block_end)
               + 4'(align_q.valid && align_q.block_end);

  assign status.closing   = (swaps_queued_q != '0) || (in_q.valid && in_q.block_end)
                         || (mul_q.valid && mul_q.block_end) || (align_q.valid && align_q.block_end);
  assign status.ahead     = (ahead > 4'd4) ? 3'd4 : ahead[2:0];
  assign status.open_walk = open_walk_q;
  assign status.row_hold  = (alu_count >= OP_CNT_W'(OP_HOLD));

  // ---------------------------------------------------------------------------
  // CONTEXT PORT
  // ---------------------------------------------------------------------------
  // Carries settle three cycles after the last add or copy, as in pds_jacc_acc.
  localparam int unsigned SETTLE = SEGS - 1;

  logic [1:0] settle_q;
  jacc_ctx_t  ctl_now;
  logic [CTX_IMAGE_W-1:0] ctx_image;
  ctx_row_t   ctx_rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear) begin
      settle_q <= 2'(SETTLE);
    end else if (add || copy) begin
      settle_q <= '0;
    end else if (settle_q != 2'(SETTLE)) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  assign idle_o = !alu_valid && !rows.valid && !op.row_valid && !op.swap_valid && !op.rd_valid
                  && !in_q.valid && !mul_q.valid && !align_q.valid && !rd_busy
                  && (settle_q == 2'(SETTLE));

  always_comb begin
    ctl_now            = '0;
    ctl_now.open_bank  = open_bank_q;
    ctl_now.open_walk  = open_walk_q;
    ctl_now.open_rows  = open_rows_q;
    ctl_now.closed     = closed_q;
    ctl_now.copy_bank  = copy_bank_q;
    ctl_now.nonfinite0 = bank_nonfinite_q[0];
    ctl_now.nonfinite1 = bank_nonfinite_q[1];
    ctl_now.ro_full    = ro_full_q;
    ctl_now.ro_shape   = ro_shape_q;
    ctl_now.ro_nan     = ro_nan_q;
    ctl_now.shape      = shape_q;
    ctl_now.no_block   = no_block_q;
    ctl_now.overflow   = overflow_q;
    ctl_now.no_block_pending = no_block_pending_q;
  end

  // The engine reads only after idle_o, so the carries are zero and only the sums are saved.
  // The readout slots hold no value before the first copy, so an empty readout register
  // is saved as zeros.
  localparam int unsigned CTL_W  = $bits(jacc_ctx_t);
  localparam int unsigned SUMS_W = CTX_SLOTS * ACC_W;

  for (genvar acc = 0; acc < ACCS; acc++) begin : g_image
    assign ctx_image[ACC_W*acc +: ACC_W]          = banks[0][acc].sum;
    assign ctx_image[ACC_W*(ACCS+acc) +: ACC_W]   = banks[1][acc].sum;
    assign ctx_image[ACC_W*(2*ACCS+acc) +: ACC_W] = ro_full_q ? readout[acc].sum : '0;
  end

  assign ctx_image[CTX_CTL_LSB-1:SUMS_W]           = '0;
  assign ctx_image[CTX_CTL_LSB +: CTL_W]           = ctl_now;
  assign ctx_image[CTX_IMAGE_W-1:CTX_CTL_LSB+CTL_W] = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !ctx_rd_q) begin
      ctx_rdata_q <= '0;
    end else begin
      ctx_rdata_q <= ctx_image[CTX_ROW_W*ctx_row_q +: CTX_ROW_W];
    end
  end

  assign ctx_rdata_o = ctx_rdata_q;

  logic unused_ctx_tail;
  assign unused_ctx_tail = ^{ctx_wr_en[CTX_IMAGE_W-1:SUMS_W], ctx_wr_image[CTX_IMAGE_W-1:SUMS_W]};

endmodule
