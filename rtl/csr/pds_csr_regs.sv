// CSR walk descriptor, mode, status and positions of configuration group 7.
module pds_csr_regs
  import pds_pkg::*;
  import pds_csr_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  pds_cfg_if.target             cfg,
  input  logic                  resume_i,       // refetch every queue from its position

  // WALK CONTROL
  output logic                  clear_o,        // mode write, positions back to 0
  output logic                  flush_o,        // mode write or resume, empty the queues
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
  logic              go_q;
  vmaddr_t           walk_rp_base_q;
  vmaddr_t           walk_col_base_q;
  vmaddr_t           walk_val_base_q;
  logic [ROWN_W-1:0] walk_first_q;
  logic [ROWN_W-1:0] walk_end_q;
  walk_limits_t      limits_q;

  logic              wr_group;
  logic              mode_wr;
  logic              start_walk;
  logic              ended;

  assign wr_group   = cfg.wr_en && (cfg.wr_group == CFG_GRP_CSR);
  assign mode_wr    = wr_group && (cfg.wr_field == CSR_F_MODE);
  assign start_walk = mode_wr
                      && (cfg.wr_data[1:0] == CSR_MODE_SPMV || cfg.wr_data[1:0] == CSR_MODE_JACC);

  // WRITES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q     <= CSR_MODE_OFF;
      rp_base_q  <= '0;
      col_base_q <= '0;
      val_base_q <= '0;
      first_q    <= '0;
      end_q      <= '0;
    end else if (wr_group) begin
      unique case (cfg.wr_field)
        CSR_F_MODE:     mode_q     <= cfg.wr_data[1:0];
        CSR_F_RP_BASE:  rp_base_q  <= cfg.wr_data[VM_ADDR_W-1:0];
        CSR_F_COL_BASE: col_base_q <= cfg.wr_data[VM_ADDR_W-1:0];
        CSR_F_VAL_BASE: val_base_q <= cfg.wr_data[VM_ADDR_W-1:0];
        CSR_F_FIRST:    first_q    <= cfg.wr_data[ROWN_W-1:0];
        CSR_F_END:      end_q      <= cfg.wr_data[ROWN_W-1:0];
        default: ;
      endcase
    end
  end

  // WALK COPY
  // The running walk keeps the descriptor it started with, so a later write
  // to fields 1 to 5 prepares the next walk only.
  always_ff @(posedge clk_i) begin
    if (start_walk) begin
      walk_rp_base_q  <= {rp_base_q[VM_ADDR_W-1:2], 2'b00};
      walk_col_base_q <= {col_base_q[VM_ADDR_W-1:1], 1'b0};
      walk_first_q    <= first_q;
      walk_end_q      <= end_q;
      if (cfg.wr_data[1:0] == CSR_MODE_JACC) begin
        walk_val_base_q <= {val_base_q[VM_ADDR_W-1:2], 2'b00};
      end else begin
        walk_val_base_q <= {val_base_q[VM_ADDR_W-1:1], 1'b0};
      end
    end
  end

  // LIMITS (the cycle after the mode write)
  always_ff @(posedge clk_i) begin
    if (start_q) begin
      limits_q.entries    <= ENT_W'(VM_END >> 2) - ENT_W'(walk_rp_base_q[VM_ADDR_W-1:2]);
      limits_q.col_nz     <= VM_ADDR_W'(VM_END >> 1) - VM_ADDR_W'(walk_col_base_q[VM_ADDR_W-1:1]);
      limits_q.val_nz     <= VM_ADDR_W'(VM_END >> 1) - VM_ADDR_W'(walk_val_base_q[VM_ADDR_W-1:1]);
      limits_q.jacc_bytes <= VM_END - (VM_ADDR_W + 1)'(walk_val_base_q);
    end
  end

  // WALK CONTROL
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      jacc_q   <= 1'b0;
      error_q  <= 1'b0;
      start_q  <= 1'b0;
      go_q     <= 1'b0;
    end else begin
      start_q <= start_walk;
      go_q    <= start_q || (resume_i && active_q && !mode_wr);

      if (mode_wr) begin
        active_q <= start_walk;
        jacc_q   <= (cfg.wr_data[1:0] == CSR_MODE_JACC);
        error_q  <= 1'b0;
      end else if (active_q && error_i) begin
        error_q <= 1'b1;
      end
    end
  end

  assign clear_o    = mode_wr;
  assign flush_o    = mode_wr || resume_i;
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
  assign irq_error_o = active_q && error_i && !error_q && !mode_wr;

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

  logic unused;
  assign unused = ^{cfg.wr_tag, cfg.wr_data[31:VM_ADDR_W]};

endmodule
