// CSR walk descriptor, mode, status and positions of configuration group 7.
module pds_csr_regs
  import pds_pkg::*;
  import pds_csr_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  pds_cfg_if.target             cfg,
  pds_cfg_load_if.target        load,           // shadow page, fields 0 to 5
  input  logic                  resume_i,       // refetch every queue from its position

  // CONTEXT
  input  logic                  ctx_clear_i,    // fresh start, group back to its reset value
  input  logic                  ctx_load_i,     // restore the walk from ctx_i
  input  logic                  hold_i,         // switch pending, error state frozen
  input  walk_ctx_t             ctx_i,
  output walk_ctx_t             ctx_o,
  output logic                  busy_o,         // a start or restore is still on its way to the cursors
  output logic                  start_o,        // a mode write that starts a walk
  output logic                  idle_o,         // no walk since reset, a fresh start or a mode write of 0

  // WALK CONTROL
  output logic                  clear_o,        // mode write or context clear, positions back to 0
  output logic                  flush_o,        // mode write, resume or context load, empty the queues
  output logic                  go_o,           // start the cursors two cycles after the mode write
  output logic                  jacc_o,         // the walk is in JACC mode
  output vmaddr_t               rp_base_o,
  output vmaddr_t               col_base_o,
  output vmaddr_t               val_base_o,
  output logic [ROWN_W-1:0]     first_o,
  output logic [ROWN_W-1:0]     end_o,
  output walk_limits_t          limits_o,

  // STATUS
  input  logic                  walk_done_i,    // every cursor has finished its walk
  input  logic                  error_i,        // a cursor found a row_ptr error
  input  logic [2:0][POS_W-1:0] pos_i,
  output logic                  running_o,
  output logic                  irq_error_o
);

  // FIELDS AS WRITTEN
  logic [1:0]        mode_q;
  vmaddr_t           rp_base_q;
  vmaddr_t           col_base_q;
  vmaddr_t           val_base_q;
  logic [ROWN_W-1:0] first_q;
  logic [ROWN_W-1:0] end_q;

  // WALK STATE
  logic              active_q;
  logic              jacc_q;
  logic              error_q;
  logic              start_q;
  logic              restore_q;
  logic              go_q;
  vmaddr_t           walk_rp_base_q;
  vmaddr_t           walk_col_base_q;
  vmaddr_t           walk_val_base_q;
  logic [ROWN_W-1:0] walk_first_q;
  logic [ROWN_W-1:0] walk_end_q;
  walk_limits_t      limits_q;

  localparam int unsigned DESC_FIELDS = 6;
  localparam int unsigned F_MODE      = int'(CSR_F_MODE);
  localparam int unsigned F_RP_BASE   = int'(CSR_F_RP_BASE);
  localparam int unsigned F_COL_BASE  = int'(CSR_F_COL_BASE);
  localparam int unsigned F_VAL_BASE  = int'(CSR_F_VAL_BASE);
  localparam int unsigned F_FIRST     = int'(CSR_F_FIRST);
  localparam int unsigned F_END       = int'(CSR_F_END);

  logic [DESC_FIELDS-1:0] field_wr;
  word_t [DESC_FIELDS-1:0] field_value;
  logic              wr_group;
  logic              mode_wr;
  logic              start_walk;
  logic              ended;
  vmaddr_t           next_rp_base;
  vmaddr_t           next_col_base;
  vmaddr_t           next_val_base;
  logic [ROWN_W-1:0] next_first;
  logic [ROWN_W-1:0] next_end;

  // A page load writes its marked fields in the one cycle, so a loaded mode
  // starts the walk on the loaded descriptor. Loads never meet a cfg write.
  assign wr_group = cfg.wr_en && (cfg.wr_group == CFG_GRP_CSR);

  always_comb begin
    for (int field = 0; field < DESC_FIELDS; field++) begin
      if (load.load[0]) begin
        field_wr[field]    = load.field_en[0][field];
        field_value[field] = load.data[0][field];
      end else begin
        field_wr[field]    = wr_group && (cfg.wr_field == 5'(field));
        field_value[field] = cfg.wr_data;
      end
    end
  end

  assign mode_wr    = field_wr[F_MODE];
  assign start_walk = mode_wr && (field_value[F_MODE][1:0] == CSR_MODE_SPMV
                                  || field_value[F_MODE][1:0] == CSR_MODE_JACC);

  assign next_rp_base  = field_wr[F_RP_BASE]  ? field_value[F_RP_BASE][VM_ADDR_W-1:0]  : rp_base_q;
  assign next_col_base = field_wr[F_COL_BASE] ? field_value[F_COL_BASE][VM_ADDR_W-1:0] : col_base_q;
  assign next_val_base = field_wr[F_VAL_BASE] ? field_value[F_VAL_BASE][VM_ADDR_W-1:0] : val_base_q;
  assign next_first    = field_wr[F_FIRST]    ? field_value[F_FIRST][ROWN_W-1:0]       : first_q;
  assign next_end      = field_wr[F_END]      ? field_value[F_END][ROWN_W-1:0]         : end_q;

  // WRITES
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear_i) begin
      mode_q     <= CSR_MODE_OFF;
      rp_base_q  <= '0;
      col_base_q <= '0;
      val_base_q <= '0;
      first_q    <= '0;
      end_q      <= '0;
    end else if (ctx_load_i) begin
      mode_q     <= ctx_i.mode;
      rp_base_q  <= ctx_i.rp_base;
      col_base_q <= ctx_i.col_base;
      val_base_q <= ctx_i.val_base;
      first_q    <= ctx_i.first_row;
      end_q      <= ctx_i.end_row;
    end else begin
      if (mode_wr) begin
        mode_q <= field_value[F_MODE][1:0];
      end
      rp_base_q  <= next_rp_base;
      col_base_q <= next_col_base;
      val_base_q <= next_val_base;
      first_q    <= next_first;
      end_q      <= next_end;
    end
  end

  // WALK COPY
  // The running walk keeps the descriptor it started with, so a later write
  // to fields 1 to 5 prepares the next walk only.
  always_ff @(posedge clk_i) begin
    if (ctx_load_i) begin
      walk_rp_base_q  <= ctx_i.walk_rp_base;
      walk_col_base_q <= ctx_i.walk_col_base;
      walk_val_base_q <= ctx_i.walk_val_base;
      walk_first_q    <= ctx_i.walk_first;
      walk_end_q      <= ctx_i.walk_end;
    end else if (start_walk) begin
      walk_rp_base_q  <= {next_rp_base[VM_ADDR_W-1:2], 2'b00};
      walk_col_base_q <= {next_col_base[VM_ADDR_W-1:1], 1'b0};
      walk_first_q    <= next_first;
      walk_end_q      <= next_end;
      if (field_value[F_MODE][1:0] == CSR_MODE_JACC) begin
        walk_val_base_q <= {next_val_base[VM_ADDR_W-1:2], 2'b00};
      end else begin
        walk_val_base_q <= {next_val_base[VM_ADDR_W-1:1], 1'b0};
      end
    end
  end

  // LIMITS (the cycle after the mode write or the restore)
  always_ff @(posedge clk_i) begin
    if (start_q || restore_q) begin
      limits_q.entries    <= ENT_W'(VM_END >> 2) - ENT_W'(walk_rp_base_q[VM_ADDR_W-1:2]);
      limits_q.col_nz     <= VM_ADDR_W'(VM_END >> 1) - VM_ADDR_W'(walk_col_base_q[VM_ADDR_W-1:1]);
      limits_q.val_nz     <= VM_ADDR_W'(VM_END >> 1) - VM_ADDR_W'(walk_val_base_q[VM_ADDR_W-1:1]);
      limits_q.jacc_bytes <= VM_END - (VM_ADDR_W + 1)'(walk_val_base_q);
    end
  end

  // WALK CONTROL
  // A restored walk starts its cursors the way a resume does, once its limits
  // are known again. A mode write right after a start cancels its go.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear_i) begin
      active_q  <= 1'b0;
      jacc_q    <= 1'b0;
      error_q   <= 1'b0;
      start_q   <= 1'b0;
      restore_q <= 1'b0;
      go_q      <= 1'b0;
    end else begin
      start_q   <= start_walk;
      restore_q <= ctx_load_i;
      go_q      <= (start_q && !mode_wr) || (restore_q && active_q) || (resume_i && active_q && !mode_wr);

      if (ctx_load_i) begin
        active_q <= ctx_i.active;
        jacc_q   <= ctx_i.jacc;
        error_q  <= ctx_i.error;
      end else if (mode_wr) begin
        active_q <= start_walk;
        jacc_q   <= (field_value[F_MODE][1:0] == CSR_MODE_JACC);
        error_q  <= 1'b0;
      end else if (active_q && error_i && !hold_i) begin
        error_q <= 1'b1;
      end
    end
  end

  assign clear_o    = mode_wr || ctx_clear_i;
  assign flush_o    = mode_wr || resume_i || ctx_clear_i || ctx_load_i;
  assign go_o       = go_q;
  assign jacc_o     = jacc_q;
  assign rp_base_o  = walk_rp_base_q;
  assign col_base_o = walk_col_base_q;
  assign val_base_o = walk_val_base_q;
  assign first_o    = walk_first_q;
  assign end_o      = walk_end_q;
  assign limits_o   = limits_q;

  // STATUS
  // The cursors clear their done flags on the mode write itself, so the
  // bundle after it already reads a running walk.
  assign ended       = active_q && walk_done_i;
  assign running_o   = active_q && !walk_done_i;
  // A held walk may still find an error in row_ptr words it has already read.
  // The error is neither recorded nor signalled until the hold ends, because
  // the saved image must not miss an error whose interrupt was raised. A
  // restored walk finds it again from its positions.
  assign irq_error_o = active_q && error_i && !error_q && !mode_wr && !hold_i;

  // READS
  always_comb begin
    cfg.rd_data = '0;
    if (cfg.rd_group == CFG_GRP_CSR) begin
      unique case (cfg.rd_field)
        CSR_F_MODE:     cfg.rd_data = word_t'(mode_q);
        CSR_F_RP_BASE:  cfg.rd_data = word_t'(rp_base_q);
        CSR_F_COL_BASE: cfg.rd_data = word_t'(col_base_q);
        CSR_F_VAL_BASE: cfg.rd_data = word_t'(val_base_q);
        CSR_F_FIRST:    cfg.rd_data = word_t'(first_q);
        CSR_F_END:      cfg.rd_data = word_t'(end_q);
        CSR_F_STATUS:   cfg.rd_data = word_t'({error_q, ended, running_o});
        CSR_F_POS_IDX:  cfg.rd_data = word_t'(pos_i[QUEUE_INDEX]);
        CSR_F_POS_VAL:  cfg.rd_data = word_t'(pos_i[QUEUE_VALUE]);
        CSR_F_POS_ROW:  cfg.rd_data = word_t'(pos_i[QUEUE_ROW]);
        default:        cfg.rd_data = '0;
      endcase
    end
  end

  // CONTEXT IMAGE
  // The walk copy is only defined once a walk has started, so it is saved as
  // zeros otherwise.
  always_comb begin
    ctx_o            = '0;
    ctx_o.mode       = mode_q;
    ctx_o.rp_base    = rp_base_q;
    ctx_o.col_base   = col_base_q;
    ctx_o.val_base   = val_base_q;
    ctx_o.first_row  = first_q;
    ctx_o.end_row    = end_q;
    ctx_o.active     = active_q;
    ctx_o.jacc       = jacc_q;
    ctx_o.error      = error_q;
    if (active_q) begin
      ctx_o.walk_rp_base  = walk_rp_base_q;
      ctx_o.walk_col_base = walk_col_base_q;
      ctx_o.walk_val_base = walk_val_base_q;
      ctx_o.walk_first    = walk_first_q;
      ctx_o.walk_end      = walk_end_q;
    end
  end

  assign busy_o  = start_q || restore_q || go_q;
  assign start_o = start_walk;
  assign idle_o  = !active_q;

  logic unused;
  assign unused = ^{cfg.wr_tag, cfg.bundle, field_value};

endmodule
