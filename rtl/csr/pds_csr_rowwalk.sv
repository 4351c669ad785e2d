// Row_ptr line reader and checker of one CSR cursor, one entry a cycle into an eight-row queue.
module pds_csr_rowwalk
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned ROWS = 8      // rows in flight, power of two
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                flush_i,

  // START
  input  logic                go_i,
  input  logic                jacc_i,
  input  vmaddr_t             rp_base_i,
  input  walk_limits_t        limits_i,
  input  logic [ROWN_W-1:0]   start_row_i,
  input  logic [ROWN_W-1:0]   end_row_i,
  input  logic                base_known_i,   // resume with the walk's first row_ptr value known
  input  logic [NZ_W-1:0]     base_i,
  output logic                base_valid_o,
  output logic [NZ_W-1:0]     base_o,

  // MEMORY
  output logic                req_o,
  output logic [WADDR_W-1:0]  addr_o,
  input  logic                accept_i,
  input  logic                resp_valid_i,
  input  logic [MEM_W-1:0]    resp_data_i,

  // ROW ENDS
  output logic                out_valid_o,
  input  logic                out_ready_i,
  output row_end_t            out_o,
  output logic                error_o
);

  localparam int unsigned BUF_CNT_W = $clog2(3);
  localparam int unsigned ENT_OFF_W = LINE_OFF_W - 2;                 // entry within a line

  // READER
  logic [WADDR_W-1:0]   rd_addr_q;
  logic [1:0]           inflight_q;
  logic [BUF_CNT_W-1:0] buf_count;
  logic                 buf_valid;
  logic                 buf_pop;
  logic [MEM_W-1:0]     buf_word;

  // STAGE 1, ENTRY SELECT AND COMPARES
  logic                 walk_q;        // entries left to consume
  logic                 empty_walk_q;  // the walk has no row
  logic                 first_q;       // next entry is the walk's starting row_ptr
  logic [ENT_W-1:0]     ent_q;         // index of the next entry
  logic [ENT_OFF_W-1:0] off_q;         // its place in the head line
  logic [31:0]          prev_q;
  logic [NZ_W-1:0]      base_q;
  logic                 base_valid_q;
  logic                 done_q;        // the walk end has been queued

  logic [31:0]          entry;
  logic                 ent_fail;
  logic                 last_entry;
  logic                 s1_fire;
  logic                 s1_produce;

  // STAGE 2, ERROR DECISION AND ROW END
  logic                 s2_valid_q;
  logic                 s2_entry_q;    // a row_ptr entry, else an end without one
  logic                 s2_error_q;    // error known in stage 1
  logic                 s2_last_q;
  logic                 s2_empty_q;
  logic                 s2_dec_q;
  logic                 s2_spmv_fail_q;
  logic                 s2_big_q;
  logic [VM_ADDR_W:0]   s2_jbytes_q;
  logic [ROWN_W-1:0]    s2_row_q;
  logic [NZ_W-1:0]      s2_value_q;
  logic                 s2_error;
  logic                 s2_push;
  logic                 s2_fire;
  row_end_t             s2_out;
  logic                 rf_ready;
  logic                 error_q;
  logic                 buf_ready;
  logic [$clog2(ROWS+1)-1:0] rf_count;

  // ROW_PTR WORDS
  pds_fifo #(
    .WIDTH (MEM_W),
    .DEPTH (2)
  ) u_words (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .in_valid_i  (resp_valid_i),
    .in_ready_o  (buf_ready),
    .in_data_i   (resp_data_i),
    .out_valid_o (buf_valid),
    .out_ready_i (buf_pop),
    .out_data_o  (buf_word),
    .count_o     (buf_count)
  );

  // READER
  assign req_o  = walk_q && !empty_walk_q && !done_q && (2'(buf_count) + inflight_q < 2'd2);
  assign addr_o = rd_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      inflight_q <= '0;
    end else begin
      if (accept_i && !resp_valid_i) begin
        inflight_q <= inflight_q + 2'd1;
      end else if (resp_valid_i && !accept_i) begin
        inflight_q <= inflight_q - 2'd1;
      end
    end
  end

  // The entry address of the starting row gives both the first word and the
  // entry's place in it.
  logic [VM_ADDR_W-3:0] start_ent_addr;
  assign start_ent_addr = rp_base_i[VM_ADDR_W-1:2] + (VM_ADDR_W-2)'(start_row_i);

  always_ff @(posedge clk_i) begin
    if (go_i) begin
      rd_addr_q <= start_ent_addr[VM_ADDR_W-3:ENT_OFF_W];
    end else if (accept_i) begin
      rd_addr_q <= rd_addr_q + WADDR_W'(1);
    end
  end

  // STAGE 1
  assign entry      = buf_word[32*off_q +: 32];
  assign ent_fail   = (ent_q >= limits_i.entries);
  assign last_entry = (ent_q == ENT_W'(end_row_i));
  assign s1_produce = empty_walk_q || ent_fail || !first_q;
  assign s1_fire    = walk_q && !done_q && (empty_walk_q || ent_fail || buf_valid)
                      && (!s1_produce || !s2_valid_q || s2_fire);
  assign buf_pop    = s1_fire && !empty_walk_q && !ent_fail && (off_q == '1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      walk_q       <= 1'b0;
      empty_walk_q <= 1'b0;
      first_q      <= 1'b0;
      base_valid_q <= 1'b0;
    end else if (go_i) begin
      walk_q       <= 1'b1;
      empty_walk_q <= !(start_row_i < end_row_i);
      first_q      <= 1'b1;
      base_valid_q <= base_known_i;
    end else if (s1_fire) begin
      first_q <= 1'b0;
      if (empty_walk_q || ent_fail || (!first_q && last_entry)) begin
        walk_q <= 1'b0;
      end
      if (first_q && !base_valid_q) begin
        base_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_i) begin
      ent_q  <= ENT_W'(start_row_i);
      off_q  <= start_ent_addr[ENT_OFF_W-1:0];
      base_q <= base_i;
    end else if (s1_fire) begin
      ent_q  <= ent_q + ENT_W'(1);
      off_q  <= off_q + ENT_OFF_W'(1);
      prev_q <= entry;
      if (first_q && !base_valid_q) begin
        base_q <= entry[NZ_W-1:0];
      end
    end
  end

  assign base_valid_o = base_valid_q;
  assign base_o       = base_q;

  // STAGE 1 TO 2
  logic [VM_ADDR_W:0] jacc_times;
  assign jacc_times = (VM_ADDR_W + 1)'({entry[13:0], 4'b0}) + (VM_ADDR_W + 1)'({entry[13:0], 2'b0});

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      s2_valid_q <= 1'b0;
    end else if (s1_fire && s1_produce) begin
      s2_valid_q <= 1'b1;
    end else if (s2_fire) begin
      s2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_fire && s1_produce) begin
      s2_entry_q     <= !empty_walk_q && !ent_fail;
      s2_error_q     <= !empty_walk_q && ent_fail;
      s2_last_q      <= last_entry;
      s2_empty_q     <= (entry == prev_q);
      s2_dec_q       <= (entry < prev_q);
      s2_spmv_fail_q <= (entry > 32'(limits_i.col_nz)) || (entry > 32'(limits_i.val_nz));
      s2_big_q       <= (entry[31:14] != '0);
      s2_jbytes_q    <= jacc_times;
      s2_row_q       <= first_q ? ent_q[ROWN_W-1:0] : ROWN_W'(ent_q - ENT_W'(1));
      s2_value_q     <= entry[NZ_W-1:0];
    end
  end

  // STAGE 2
  logic s2_jacc_fail;
  assign s2_jacc_fail = s2_big_q || (s2_jbytes_q > limits_i.jacc_bytes);
  assign s2_error     = s2_error_q
                        || (s2_entry_q && (s2_dec_q
                                           || (!jacc_i && s2_spmv_fail_q)
                                           || (jacc_i && s2_jacc_fail)));

  always_comb begin
    s2_out          = '0;
    s2_out.walk_end = s2_error || !s2_entry_q || s2_last_q;
    s2_out.has_row  = s2_entry_q && !s2_error && !s2_empty_q;
    s2_out.row      = s2_row_q;
    s2_out.last     = s2_value_q + ~base_q;
  end

  assign s2_push = !done_q && (s2_out.has_row || s2_out.walk_end);
  assign s2_fire = s2_valid_q && (!s2_push || rf_ready);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
    end else if (s2_fire && s2_push && s2_out.walk_end) begin
      done_q  <= 1'b1;
      error_q <= s2_error;
    end
  end

  assign error_o = error_q;

  // ROWS IN FLIGHT
  pds_fifo #(
    .WIDTH ($bits(row_end_t)),
    .DEPTH (ROWS)
  ) u_rows (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .in_valid_i  (s2_valid_q && s2_push),
    .in_ready_o  (rf_ready),
    .in_data_i   (s2_out),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_o),
    .count_o     (rf_count)
  );

  logic unused;
  assign unused = ^{buf_ready, rf_count, rp_base_i[1:0]};

endmodule
