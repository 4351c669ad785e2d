// Formal harness of pds_csr on its ports, with a small SpMV walk over a symbolic row_ptr word.
module pds_csr_fv
  import pds_pkg::*;
  import pds_csr_pkg::*;
(
  input  logic                   clk_i,

  // FREE STIMULUS
  input  logic                   mode_wr_i,
  input  logic                   mode_spmv_i,
  input  logic                   resume_i,
  input  logic [4:0]             rd_field_i,
  input  logic [VM_BANKS-1:0]    bank_free_i,   // banks the higher clients leave free
  input  logic [2:0]             pop_i,
  input  logic                   jrow_ready_i,
  input  logic                   jrow_add_i,    // JACC adds its oldest row in flight

  // DESCRIPTOR AND ROW_PTR WORD, held by assumption
  input  logic [4:0]             rp_base_c,
  input  logic [VM_ADDR_W-1:0]   col_base_c,
  input  logic [VM_ADDR_W-1:0]   val_base_c,
  input  logic [2:0]             first_c,
  input  logic [2:0]             end_c,
  input  logic [7:0][31:0]       rp_word_c
);

  localparam int unsigned ROWS        = 2;
  localparam int unsigned WORDS       = 4;

  // RESET AND DESCRIPTOR
  // The descriptor and the row_ptr word are free in the first cycle and hold
  // after it, so every walk of up to seven rows is covered.
  logic       init_q = 1'b1;
  logic [3:0] step_q = '0;
  logic       rst_n;

  logic [7:0][31:0]       rp_c;              // row_ptr[r], from RP_BASE on
  logic [$bits(rp_word_c)+2*VM_ADDR_W+10:0] held;
  logic [$bits(held)-1:0] held_q;

  assign held = {rp_base_c, col_base_c, val_base_c, first_c, end_c, rp_word_c};

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    held_q <= held;
    if (step_q != 4'd7) begin
      step_q <= step_q + 4'd1;
    end
  end

  assign rst_n = !init_q;

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      rp_c[r] = rp_word_c[3'(r) + rp_base_c[4:2]];
    end
  end

  // Row_ptr stays in vector-memory word 0, the arrays above it.
  always_comb begin
    assume (init_q || held == held_q);
    assume ({2'b00, rp_base_c[4:2]} + {2'b00, end_c} <= 5'd7);
    assume (col_base_c >= VM_ADDR_W'(LINE_BYTES));
    assume (val_base_c >= VM_ADDR_W'(LINE_BYTES));
    for (int e = 0; e < 8; e++) begin
      assume (rp_word_c[e] < 32'd128);
    end
  end

  // CONFIGURATION
  // Fields 1 to 5 are written in cycles 1 to 5 and the walk starts in cycle 6.
  // Later mode writes restart or stop the same walk.
  logic  cfg_wr_en;
  logic [4:0] cfg_wr_field;
  word_t cfg_wr_data;
  word_t cfg_rd_data;
  logic  started_q = 1'b0;
  logic  walk_wr;
  logic  resume;

  always_comb begin
    cfg_wr_en    = 1'b0;
    cfg_wr_field = CSR_F_MODE;
    cfg_wr_data  = '0;
    unique case (step_q)
      4'd1: begin cfg_wr_en = 1'b1; cfg_wr_field = CSR_F_RP_BASE;  cfg_wr_data = word_t'(rp_base_c);  end
      4'd2: begin cfg_wr_en = 1'b1; cfg_wr_field = CSR_F_COL_BASE; cfg_wr_data = word_t'(col_base_c); end
      4'd3: begin cfg_wr_en = 1'b1; cfg_wr_field = CSR_F_VAL_BASE; cfg_wr_data = word_t'(val_base_c); end
      4'd4: begin cfg_wr_en = 1'b1; cfg_wr_field = CSR_F_FIRST;    cfg_wr_data = word_t'(first_c);    end
      4'd5: begin cfg_wr_en = 1'b1; cfg_wr_field = CSR_F_END;      cfg_wr_data = word_t'(end_c);      end
      4'd6: begin cfg_wr_en = 1'b1; cfg_wr_data = word_t'(CSR_MODE_SPMV); end
      4'd7: begin
        cfg_wr_en   = mode_wr_i;
        cfg_wr_data = mode_spmv_i ? word_t'(CSR_MODE_SPMV) : word_t'(CSR_MODE_OFF);
      end
      default: ;
    endcase
  end

  assign walk_wr = cfg_wr_en && cfg_wr_field == CSR_F_MODE;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (walk_wr) begin
      started_q <= cfg_wr_data[1:0] == CSR_MODE_SPMV;
    end
  end

  // DESIGN
  pds_cfg_if                      cfg ();
  pds_cfg_load_if #(
    .GROUPS (1),
    .FIELDS (6)
  ) load ();
  pds_csr_line_if                 line ();
  pds_jrow_if                     jrow ();

  logic [2:0]             pop;
  logic                   idx_ready;
  logic [QCOUNT_W-1:0]    idx_count;
  logic [LANES-1:0][15:0] idx_lanes;
  logic [CNT_W-1:0]       idx_lane_count;
  logic                   val_ready;
  logic [QCOUNT_W-1:0]    val_count;
  logic [LANES-1:0][15:0] val_lanes;
  logic [LANES-1:0]       val_mask;
  logic [CNT_W-1:0]       val_lane_count;
  logic                   row_ready;
  logic [QCOUNT_W-1:0]    row_count;
  logic [LANES-1:0][15:0] row_lanes;
  logic [LANES-1:0]       row_mask;
  word_t                  row_result;
  logic                   running;
  logic                   irq_error;

  assign cfg.wr_en    = cfg_wr_en;
  assign cfg.wr_group = CFG_GRP_CSR;
  assign cfg.wr_field = cfg_wr_field;
  assign cfg.wr_data  = cfg_wr_data;
  assign cfg.wr_tag   = '0;
  assign cfg.rd_group = CFG_GRP_CSR;
  assign cfg.rd_field = rd_field_i;
  assign cfg_rd_data  = cfg.rd_data;

  // The harness configures the walk through cfg writes alone.
  assign load.load     = '0;
  assign load.field_en = '0;
  assign load.data     = '0;

  assign jrow.ready = jrow_ready_i;

  // JACC adds the rows taken in order, any number of cycles later, and never drops them here.
  // Rows in flight at a mode write belong to the stopped walk and get no answer.
  logic [2:0] in_flight_q = '0;

  assign jrow.added   = rst_n && jrow_add_i && in_flight_q != '0;
  assign jrow.dropped = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_n || jrow.stop) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 3'(jrow.valid && jrow.ready) - 3'(jrow.added);
    end
  end
  assign resume     = resume_i && started_q;
  assign pop        = pop_i;

  pds_csr #(
    .ROWS  (ROWS),
    .WORDS (WORDS)
  ) u_csr (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg              (cfg),
    .load             (load),
    .line             (line),
    .jrow             (jrow),
    .resume_i         (resume),
    .idx_pop_i        (pop[0]),
    .idx_ready_o      (idx_ready),
    .idx_count_o      (idx_count),
    .idx_lanes_o      (idx_lanes),
    .idx_lane_count_o (idx_lane_count),
    .val_pop_i        (pop[1]),
    .val_ready_o      (val_ready),
    .val_count_o      (val_count),
    .val_lanes_o      (val_lanes),
    .val_mask_o       (val_mask),
    .val_lane_count_o (val_lane_count),
    .row_pop_i        (pop[2]),
    .row_ready_o      (row_ready),
    .row_count_o      (row_count),
    .row_lanes_o      (row_lanes),
    .row_mask_o       (row_mask),
    .row_result_o     (row_result),
    .running_o        (running),
    .irq_error_o      (irq_error),
    .ctx_req_i   ('0),
    .ctx_rdata_o (),
    .hold_i      (1'b0),
    .stopped_i   (1'b0),
    .quiet_o     ()
  );

  // MEMORY
  // Each bank is granted in any cycle the harness leaves it free, and its
  // word comes back two cycles later, the first of them in the bank request
  // registers. Line 0 holds row_ptr in its first 32 bytes, and every other
  // 16-bit element holds its own element address.
  logic [VM_BANKS-1:0]               req_q = '0;
  logic [VM_BANKS-1:0][VM_ROW_W-1:0] req_row_q;
  logic [VM_BANKS-1:0]               read_q = '0;
  logic [VM_BANKS-1:0][VM_ROW_W-1:0] read_row_q;

  assign line.grant        = line.want & bank_free_i;
  assign line.sched_ops    = '0;
  assign line.sched_retire = 1'b0;

  always_ff @(posedge clk_i) begin
    req_q      <= line.grant;
    req_row_q  <= line.row;
    read_q     <= req_q;
    read_row_q <= req_row_q;
  end

  always_comb begin
    for (int b = 0; b < VM_BANKS; b++) begin
      line.rdata[b] = '0;
      if (read_row_q[b] == '0) begin
        if (b < 4) begin
          line.rdata[b] = rp_word_c[2*b +: 2];
        end
      end else begin
        for (int e = 0; e < 4; e++) begin
          line.rdata[b][16*e +: 16] = 16'({read_row_q[b], 4'(b), 2'(e)});
        end
      end
    end
  end

  logic unused_line;
  assign unused_line = ^{read_q, line.aged, line.age_hold};

  // REFERENCE WALK
  // Rows FIRST to END - 1, cut at the first row whose row_ptr[r+1] falls or
  // passes the end of vector memory.
  logic [VM_ADDR_W-1:0] col_al;
  logic [VM_ADDR_W-1:0] val_al;
  logic [7:0]           row_fail;
  logic                 fail_found;
  logic [2:0]           stop_row;
  logic [31:0]          base_nz;
  logic [31:0]          total;
  logic [31:0]          chunks;

  assign col_al = {col_base_c[VM_ADDR_W-1:1], 1'b0};
  assign val_al = {val_base_c[VM_ADDR_W-1:1], 1'b0};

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
  // Each queue's position counts the non-empty chunks it handed out since the
  // last mode write. A chunk is seen on the outputs the cycle after its pop.
  logic [2:0]            popped_q = '0;
  logic [2:0]            ready_q = '0;
  logic [2:0][POS_W-1:0] pos_q = '0;
  logic [2:0]            got;
  logic [2:0]            empty;
  logic                  clear_q = 1'b1;
  logic                  idle_q = 1'b1;  // the pop found no SpMV walk started

  assign empty[0] = idx_lane_count == '0;
  assign empty[1] = val_lane_count == '0;
  assign empty[2] = row_result == '1;
  assign got      = popped_q & ~empty & {3{!clear_q}};

  logic [2:0][POS_W-1:0] pos_now;        // counts a chunk seen in this cycle

  always_comb begin
    for (int q = 0; q < 3; q++) begin
      pos_now[q] = pos_q[q] + POS_W'(got[q]);
    end
  end

  always_ff @(posedge clk_i) begin
    popped_q <= pop;
    ready_q  <= {row_ready, val_ready, idx_ready};
    clear_q  <= !rst_n || walk_wr;
    idle_q   <= !started_q;
    for (int q = 0; q < 3; q++) begin
      if (!rst_n || walk_wr) begin
        pos_q[q] <= '0;
      end else if (got[q]) begin
        pos_q[q] <= pos_q[q] + POS_W'(1);
      end
    end
  end

  // Chunks expected at each queue's position, taken at its pop
  logic [2:0][POS_W-1:0] chk_pos_q = '0;

  always_ff @(posedge clk_i) begin
    chk_pos_q <= pos_now;
  end

  // POSITIONS
  // Any position field may be read in any cycle, so each is checked every cycle.
  logic pos_read_ok;

  always_comb begin
    unique case (rd_field_i)
      CSR_F_POS_IDX: pos_read_ok = cfg_rd_data == word_t'(pos_now[0]);
      CSR_F_POS_VAL: pos_read_ok = cfg_rd_data == word_t'(pos_now[1]);
      CSR_F_POS_ROW: pos_read_ok = cfg_rd_data == word_t'(pos_now[2]);
      default:       pos_read_ok = 1'b1;
    endcase
  end

  a_pos_model: assert property (@(posedge clk_i) !rst_n || pos_read_ok);

  // POPS
  a_idx_granted_ready: assert property (@(posedge clk_i) !got[0] || ready_q[0]);
  a_val_granted_ready: assert property (@(posedge clk_i) !got[1] || ready_q[1]);
  a_row_granted_ready: assert property (@(posedge clk_i) !got[2] || ready_q[2]);

  // CHUNKS
  // A non-empty chunk lies inside the walk and carries exactly its nonzeros, an
  // empty chunk after a ready pop means every chunk has been handed out.
  for (genvar q = 0; q < 3; q++) begin : g_queue
    a_inside: assert property (@(posedge clk_i) !got[q] || 32'(chk_pos_q[q]) < chunks);
    a_all_out: assert property (@(posedge clk_i)
      !(popped_q[q] && ready_q[q] && empty[q] && !clear_q && !idle_q) || 32'(chk_pos_q[q]) == chunks);
    a_idle_empty: assert property (@(posedge clk_i)
      !(popped_q[q] && idle_q && !clear_q) || (ready_q[q] && empty[q]));
  end

  // ERROR
  // The interrupt needs a failing row, and an ended walk reports exactly
  // whether it found one.
  logic status_ok;

  assign status_ok = !(rd_field_i == CSR_F_STATUS && cfg_rd_data[1])
                     || cfg_rd_data[2] == fail_found;

  a_irq_cause: assert property (@(posedge clk_i) !rst_n || !irq_error || fail_found);
  a_status:    assert property (@(posedge clk_i) !rst_n || status_ok);

  logic unused;
  assign unused = ^{idx_count, val_count, row_count, running, jrow.valid, jrow.row,
                    jrow.block_end, cfg_rd_data};

endmodule
