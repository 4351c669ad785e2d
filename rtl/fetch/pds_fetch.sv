// Instruction fetch: program banks, align buffer, loop buffer and bundle extraction.
module pds_fetch
  import pds_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  pds_bundle_if.fetch          bundle,
  pds_progwr_if.fetch          progwr,
  input  logic                 run_i,             // kernel running, fetch may read
  input  logic                 slot_i,            // bank of the running kernel
  input  logic                 loop_set_i,        // decode committed a loop set-up
  input  logic [1:0]           loop_set_level_i,
  input  loop_state_t          loop_set_state_i
);

  localparam int unsigned MACROS_PER_BANK = PROG_LINES / PROG_MACRO_DEPTH;
  localparam int unsigned NUM_MACROS      = NUM_KSLOTS * MACROS_PER_BANK;
  localparam int unsigned MACRO_SEL_W     = $clog2(MACROS_PER_BANK);
  localparam int unsigned MACRO_ADDR_W    = $clog2(PROG_MACRO_DEPTH);
  localparam int unsigned MACRO_IDX_W     = $clog2(NUM_MACROS);
  localparam int unsigned WORDS_PER_LINE  = PROG_LINE_W / SYL_W;
  localparam int unsigned OFFSET_W        = $clog2(WORDS_PER_LINE);
  localparam int unsigned ABUF_DEPTH      = 4;
  localparam int unsigned ABUF_IDX_W      = $clog2(ABUF_DEPTH);
  localparam int unsigned ABUF_CNT_W      = $clog2(ABUF_DEPTH + 1);
  localparam int unsigned LBUF_LINES      = 3;

  typedef logic [PROG_LINE_IDX_W-1:0]          line_idx_t;
  typedef logic [PROG_LINE_W-1:0]              line_t;
  typedef logic [MACRO_IDX_W-1:0]              macro_idx_t;
  typedef logic [2*WORDS_PER_LINE-1:0][SYL_W-1:0] window_t;

  // ---------------------------------------------------------------------------
  // PROGRAM MACROS
  // ---------------------------------------------------------------------------
  logic  [NUM_MACROS-1:0]                    macro_ce;
  logic  [NUM_MACROS-1:0]                    macro_we;
  logic  [NUM_MACROS-1:0][MACRO_ADDR_W-1:0]  macro_addr;
  line_t [NUM_MACROS-1:0]                    macro_rdata;
  line_t                                     host_line_wdata;

  for (genvar m = 0; m < NUM_MACROS; m++) begin : g_macro
    pds_ram_prog u_ram (
      .clk_i   (clk_i),
      .ce_i    (macro_ce[m]),
      .we_i    (macro_we[m]),
      .addr_i  (macro_addr[m]),
      .wdata_i (host_line_wdata),
      .rdata_o (macro_rdata[m])
    );
  end

  // ---------------------------------------------------------------------------
  // F1 LINE READ
  // ---------------------------------------------------------------------------
  line_idx_t  fetch_line_q;
  line_idx_t  read_line;
  macro_idx_t read_macro;
  logic       read_en;
  line_idx_t  pair_line;
  macro_idx_t pair_macro;
  logic       pair_en;           // second line of a redirect target
  logic       loop_jump;         // AL hands over a predicted loop end
  logic       lbuf_refill;       // a loop buffer moved away from the lines in use
  line_idx_t  jump_fetch_line;
  line_idx_t  refill_line;
  logic       f2_valid_q;
  line_idx_t  f2_line_q;
  macro_idx_t f2_macro_q;
  logic       f2_pair_q;
  macro_idx_t f2_pair_macro_q;
  logic [ABUF_CNT_W-1:0] abuf_count_q;

  // Consecutive lines sit in different macros, so a redirect reads the
  // target line and the one after it together. A target bundle that runs
  // into the next line then costs no more than any other.
  assign read_line  = bundle.redirect ? bundle.redirect_pc[PC_W-1:OFFSET_W] : fetch_line_q;
  assign read_macro = {slot_i, read_line[MACRO_SEL_W-1:0]};
  assign pair_line  = read_line + 1'b1;
  assign pair_macro = {slot_i, pair_line[MACRO_SEL_W-1:0]};
  assign pair_en    = run_i && bundle.redirect;

  // The space test uses registered state only and ignores this cycle's pop,
  // which keeps the bundle handshake off the macro enable path.
  assign read_en = run_i
                && (bundle.redirect
                    || (!loop_jump && !lbuf_refill
                        && (32'(abuf_count_q) + 32'(f2_valid_q) + 32'(f2_pair_q) < ABUF_DEPTH)));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_line_q    <= '0;
      f2_valid_q      <= 1'b0;
      f2_line_q       <= '0;
      f2_macro_q      <= '0;
      f2_pair_q       <= 1'b0;
      f2_pair_macro_q <= '0;
    end else begin
      f2_valid_q <= read_en;
      f2_pair_q  <= pair_en;
      if (read_en) begin
        f2_line_q  <= read_line;
        f2_macro_q <= read_macro;
      end
      if (pair_en) begin
        f2_pair_macro_q <= pair_macro;
      end

      if (bundle.redirect) begin
        fetch_line_q <= pair_line + 1'b1;
      end else if (loop_jump) begin
        fetch_line_q <= jump_fetch_line;
      end else if (lbuf_refill) begin
        fetch_line_q <= refill_line;
      end else if (read_en) begin
        fetch_line_q <= fetch_line_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // HOST ACCESS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_READ,
    HOST_MERGE,
    HOST_WRITE
  } host_state_e;

  host_state_e host_state_q;
  logic        host_we_q;
  macro_idx_t  host_macro_q;
  logic [MACRO_ADDR_W-1:0] host_row_q;
  logic [OFFSET_W-1:0] host_word_q;
  word_t       host_wdata_q;
  line_t       host_merged_q;
  logic        host_ack_q;
  word_t       host_rdata_q;
  logic        host_macro_free;
  logic        host_access;
  line_t       host_read_line;

  // Fetch owns a macro in any cycle it reads it, and the host access waits.
  assign host_macro_free = !(read_en && read_macro == host_macro_q)
                        && !(pair_en && pair_macro == host_macro_q);
  assign host_access     = (host_state_q == HOST_READ || host_state_q == HOST_WRITE)
                        && host_macro_free;
  assign host_read_line  = macro_rdata[host_macro_q];
  assign host_line_wdata = host_merged_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      host_state_q <= HOST_IDLE;
      host_ack_q   <= 1'b0;
    end else begin
      host_ack_q <= 1'b0;
      unique case (host_state_q)
        HOST_IDLE: begin
          if (progwr.req && !host_ack_q) begin
            host_state_q <= HOST_READ;
          end
        end
        HOST_READ: begin
          if (host_access) begin
            host_state_q <= HOST_MERGE;
          end
        end
        HOST_MERGE: begin
          if (host_we_q) begin
            host_state_q <= HOST_WRITE;
          end else begin
            host_state_q <= HOST_IDLE;
            host_ack_q   <= 1'b1;
          end
        end
        HOST_WRITE: begin
          if (host_access) begin
            host_state_q <= HOST_IDLE;
            host_ack_q   <= 1'b1;
          end
        end
        default: host_state_q <= HOST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_state_q == HOST_IDLE && progwr.req) begin
      host_we_q    <= progwr.we;
      host_macro_q <= {progwr.bank, progwr.addr[OFFSET_W +: MACRO_SEL_W]};
      host_row_q   <= progwr.addr[PC_W-1 -: MACRO_ADDR_W];
      host_word_q  <= progwr.addr[OFFSET_W-1:0];
      host_wdata_q <= progwr.wdata;
    end

    if (host_state_q == HOST_MERGE) begin
      host_merged_q <= host_read_line;
      host_merged_q[host_word_q*SYL_W +: SYL_W] <= host_wdata_q;
      host_rdata_q  <= host_read_line[host_word_q*SYL_W +: SYL_W];
    end
  end

  assign progwr.ack   = host_ack_q;
  assign progwr.rdata = host_rdata_q;

  // MACRO PORTS
  always_comb begin
    for (int m = 0; m < NUM_MACROS; m++) begin
      macro_ce[m]   = 1'b0;
      macro_we[m]   = 1'b0;
      macro_addr[m] = read_line[PROG_LINE_IDX_W-1:MACRO_SEL_W];
      if (host_access && macro_idx_t'(m) == host_macro_q) begin
        macro_ce[m]   = 1'b1;
        macro_we[m]   = (host_state_q == HOST_WRITE);
        macro_addr[m] = host_row_q;
      end
      if (read_en && macro_idx_t'(m) == read_macro) begin
        macro_ce[m] = 1'b1;
      end
      if (pair_en && macro_idx_t'(m) == pair_macro) begin
        macro_ce[m]   = 1'b1;
        macro_addr[m] = pair_line[PROG_LINE_IDX_W-1:MACRO_SEL_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // F2 ALIGN BUFFER
  // ---------------------------------------------------------------------------
  line_t      f2_data;
  line_t      f2_pair_data;
  line_idx_t  f2_pair_line;
  logic       f2_keep;
  logic       f2_pair_keep;
  logic       flush;

  line_t     [ABUF_DEPTH-1:0] abuf_data_q;
  line_idx_t [ABUF_DEPTH-1:0] abuf_line_q;
  logic [ABUF_IDX_W-1:0] abuf_rd_q;
  logic [ABUF_IDX_W-1:0] abuf_wr_q;
  logic       abuf_pop;
  logic [ABUF_IDX_W-1:0] abuf_second;

  assign f2_data      = macro_rdata[f2_macro_q];
  assign f2_pair_data = macro_rdata[f2_pair_macro_q];
  assign f2_pair_line = f2_line_q + 1'b1;

  // A redirect or a loop jump discards every line already read.
  assign flush   = bundle.redirect || loop_jump || lbuf_refill || !run_i;
  assign f2_keep      = f2_valid_q && !flush;
  assign f2_pair_keep = f2_pair_q && !flush;
  assign abuf_second = abuf_rd_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      abuf_rd_q    <= '0;
      abuf_wr_q    <= '0;
      abuf_count_q <= '0;
    end else if (flush) begin
      abuf_rd_q    <= '0;
      abuf_wr_q    <= '0;
      abuf_count_q <= '0;
    end else begin
      abuf_wr_q    <= abuf_wr_q + ABUF_IDX_W'(f2_keep) + ABUF_IDX_W'(f2_pair_keep);
      if (abuf_pop) begin
        abuf_rd_q <= abuf_rd_q + 1'b1;
      end
      abuf_count_q <= abuf_count_q + ABUF_CNT_W'(f2_keep) + ABUF_CNT_W'(f2_pair_keep)
                    - ABUF_CNT_W'(abuf_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (f2_keep) begin
      abuf_data_q[abuf_wr_q] <= f2_data;
      abuf_line_q[abuf_wr_q] <= f2_line_q;
    end
    if (f2_pair_keep) begin
      abuf_data_q[abuf_wr_q + 1'b1] <= f2_pair_data;
      abuf_line_q[abuf_wr_q + 1'b1] <= f2_pair_line;
    end
  end

  // ---------------------------------------------------------------------------
  // LOOP BUFFERS
  // ---------------------------------------------------------------------------
  // Each loop level keeps the first three lines of its body. A loop end that
  // jumps to a body is served from its buffer while the line after them is
  // read, so nested loops each end with no lost cycle.
  line_t     [NUM_LOOPS-1:0][LBUF_LINES-1:0] lbuf_data_q;
  logic      [NUM_LOOPS-1:0][LBUF_LINES-1:0] lbuf_valid_q;
  logic      [NUM_LOOPS-1:0][LBUF_LINES-1:0] lbuf_valid_next;
  logic      [NUM_LOOPS-1:0][LBUF_LINES-1:0] lbuf_fill_f2;
  logic      [NUM_LOOPS-1:0][LBUF_LINES-1:0] lbuf_fill_pair;
  logic      [NUM_LOOPS-1:0][LBUF_LINES-1:0] lbuf_fill_a;
  logic      [NUM_LOOPS-1:0][LBUF_LINES-1:0] lbuf_fill_b;
  line_idx_t [NUM_LOOPS-1:0]                 lbuf_base_q;
  line_idx_t [NUM_LOOPS-1:0][LBUF_LINES:0]   lbuf_line_q;      // base - 1 to base + LBUF_LINES - 1
  line_idx_t [NUM_LOOPS-1:0]                 lbuf_base_next;
  logic      [NUM_LOOPS-1:0]                 lbuf_retarget;
  logic      [NUM_LOOPS-1:0]                 lbuf_serving_q;   // extraction relies on it since a jump
  logic      [NUM_LOOPS-1:0]                 lbuf_refill_level;

  // ---------------------------------------------------------------------------
  // AL BUNDLE EXTRACTION
  // ---------------------------------------------------------------------------
  pc_t        al_pc_q;
  logic       redirect_wait_q;
  line_idx_t  line_a;
  line_idx_t  line_b;
  line_t      data_a;
  line_t      data_b;
  logic       have_a;
  logic       have_b;
  window_t    window;
  logic [MAX_BUNDLE_WORDS-1:0][SYL_W-1:0] words;
  logic [MAX_BUNDLE_WORDS-1:0] is_ext;
  logic [3:0] length;
  logic       too_long;
  logic [OFFSET_W-1:0] offset;
  logic       need_b;
  logic       fire;
  pc_t        fall_through_pc;
  pc_t        next_pc;

  assign offset = al_pc_q[OFFSET_W-1:0];
  assign line_a = al_pc_q[PC_W-1:OFFSET_W];
  assign line_b = line_a + 1'b1;

  // LINE LOOKUP
  // The line numbers of each buffer are kept beside its base, so a lookup is
  // a compare with line_a alone. Entry i of lbuf_line_q is the line before
  // buffered line i, which is where line_b finds it.
  always_comb begin
    have_a = 1'b0;
    data_a = abuf_data_q[abuf_rd_q];
    have_b = 1'b0;
    data_b = abuf_data_q[abuf_rd_q];
    for (int k = 0; k < NUM_LOOPS; k++) begin
      for (int i = 0; i < LBUF_LINES; i++) begin
        if (lbuf_valid_q[k][i] && line_a == lbuf_line_q[k][i+1]) begin
          have_a = 1'b1;
          data_a = lbuf_data_q[k][i];
        end
        if (lbuf_valid_q[k][i] && line_a == lbuf_line_q[k][i]) begin
          have_b = 1'b1;
          data_b = lbuf_data_q[k][i];
        end
      end
    end

    if (!have_a && abuf_count_q != '0 && abuf_line_q[abuf_rd_q] == line_a) begin
      have_a = 1'b1;
    end

    if (!have_b) begin
      if (abuf_count_q != '0 && abuf_line_q[abuf_rd_q] == line_b) begin
        have_b = 1'b1;
      end else if (abuf_count_q > 1 && abuf_line_q[abuf_second] == line_b) begin
        have_b = 1'b1;
        data_b = abuf_data_q[abuf_second];
      end
    end
  end

  assign window = {data_b, data_a};

  assign is_ext[0] = 1'b0;
  for (genvar i = 1; i < MAX_BUNDLE_WORDS; i++) begin : g_is_ext
    assign is_ext[i] = !is_ext[i-1] && words[i-1][SYL_EXT_BIT];
  end

  // BUNDLE LENGTH
  // An extension word carries data in bits 31 and 30, so only syllables are
  // looked at for the end and extension bits.
  always_comb begin
    for (int i = 0; i < MAX_BUNDLE_WORDS; i++) begin
      words[i] = window[32'(offset) + i];
    end

    length   = 4'(MAX_BUNDLE_WORDS);
    too_long = 1'b1;
    for (int i = MAX_BUNDLE_WORDS - 1; i >= 0; i--) begin
      if (!is_ext[i] && words[i][SYL_END_BIT]) begin
        length   = 4'(i + 1) + 4'(words[i][SYL_EXT_BIT]);
        too_long = 1'b0;
      end
    end

    // An end syllable in the last word whose extension would be an eighth word
    if (length > 4'(MAX_BUNDLE_WORDS)) begin
      length   = 4'(MAX_BUNDLE_WORDS);
      too_long = 1'b1;
    end
  end

  // The line tests are worked out for every length from the offset alone,
  // so the bundle length, which comes late, only selects their result.
  logic [MAX_BUNDLE_WORDS:0] past_a;      // offset + length > WORDS_PER_LINE
  logic [MAX_BUNDLE_WORDS:0] reaches_b;   // offset + length >= WORDS_PER_LINE

  always_comb begin
    for (int i = 0; i <= MAX_BUNDLE_WORDS; i++) begin
      past_a[i]    = 5'(offset) + 5'(i) > 5'(WORDS_PER_LINE);
      reaches_b[i] = 5'(offset) + 5'(i) >= 5'(WORDS_PER_LINE);
    end
  end

  assign need_b = past_a[length[2:0]];

  // A target found in a loop buffer is held back for the cycle that the
  // line read takes, so a taken branch costs the same wherever it lands.
  assign bundle.valid    = run_i && !bundle.redirect && !redirect_wait_q && have_a && (!need_b || have_b);
  assign bundle.words    = words;
  assign bundle.nwords   = length[2:0];
  assign bundle.too_long = too_long;
  assign bundle.pc       = al_pc_q;

  assign fire            = bundle.valid && bundle.ready;
  assign fall_through_pc = al_pc_q + PC_W'(length);

  // The line of the fall-through PC is line_a or line_b, so the line paths
  // do not wait for the PC adder.
  line_idx_t fall_line;

  assign fall_line = reaches_b[length[2:0]] ? line_b : line_a;

  // ---------------------------------------------------------------------------
  // LOOP PREDICTION
  // ---------------------------------------------------------------------------
  loop_state_t [NUM_LOOPS-1:0] loop_q;
  loop_state_t [NUM_LOOPS-1:0] loop_now;
  loop_state_t [NUM_LOOPS-1:0] loop_end_state;
  logic       loop_back;
  pc_t        loop_target;
  line_idx_t  target_line;
  line_idx_t  span_a;
  line_idx_t  span_b;
  logic       hit_a;
  logic       hit_b;
  logic [NUM_LOOPS-1:0] hit_level_a;
  logic [NUM_LOOPS-1:0] hit_level_b;
  logic [NUM_LOOPS-1:0] lbuf_hit_level;   // one-hot

  // A set-up committed this cycle already counts for the bundle after it,
  // which decode takes in this cycle.
  always_comb begin
    loop_now = loop_q;
    if (loop_set_i) begin
      loop_now[loop_set_level_i] = loop_set_state_i;
    end
  end

  // Same rule as decode applies at issue
  pds_loop_end u_loop_end (
    .loops_i  (loop_now),
    .pc_i     (al_pc_q),
    .loops_o  (loop_end_state),
    .back_o   (loop_back),
    .target_o (loop_target)
  );

  // The jump needs the buffered lines of the body up to the line that holds
  // the last word of this, its last bundle. That line is line_a or line_b,
  // and both cases are worked out before the bundle length selects one.
  assign target_line = loop_target[PC_W-1:OFFSET_W];
  assign span_a      = line_a - target_line;
  assign span_b      = line_b - target_line;

  always_comb begin
    logic [LBUF_LINES-1:0] needed_a;
    logic [LBUF_LINES-1:0] needed_b;
    for (int i = 0; i < LBUF_LINES; i++) begin
      needed_a[i] = span_a >= line_idx_t'(i);
      needed_b[i] = span_b >= line_idx_t'(i);
    end
    hit_a       = 1'b0;
    hit_b       = 1'b0;
    hit_level_a = '0;
    hit_level_b = '0;
    for (int k = 0; k < NUM_LOOPS; k++) begin
      if (!hit_a && lbuf_base_next[k] == target_line && &(lbuf_valid_next[k] | ~needed_a)) begin
        hit_a          = 1'b1;
        hit_level_a[k] = 1'b1;
      end
      if (!hit_b && lbuf_base_next[k] == target_line && &(lbuf_valid_next[k] | ~needed_b)) begin
        hit_b          = 1'b1;
        hit_level_b[k] = 1'b1;
      end
    end
  end

  assign lbuf_hit_level = need_b ? hit_level_b : hit_level_a;

  assign loop_jump = fire && loop_back;
  assign next_pc   = loop_back ? loop_target : fall_through_pc;

  // After a hit the read resumes past the buffered lines, or right after
  // the body when it is shorter.
  line_idx_t resume_a;
  line_idx_t resume_b;

  assign resume_a = (span_a < line_idx_t'(LBUF_LINES - 1)) ? line_b : target_line + line_idx_t'(LBUF_LINES);
  assign resume_b = (span_b < line_idx_t'(LBUF_LINES - 1)) ? line_a + line_idx_t'(2)
                                                            : target_line + line_idx_t'(LBUF_LINES);

  // Both choices are made before the bundle length selects one.
  line_idx_t jump_line_a;
  line_idx_t jump_line_b;

  assign jump_line_a     = hit_a ? resume_a : target_line;
  assign jump_line_b     = hit_b ? resume_b : target_line;
  assign jump_fetch_line = need_b ? jump_line_b : jump_line_a;

  assign refill_line = !fire ? line_a : loop_back ? target_line : fall_line;

  // The head line leaves the buffer once the next bundle starts past it.
  // Extraction can also pass a line while it is served from a loop buffer
  // and the same line is still in F2, so a head line found behind line_a is
  // dropped as well. Kept, it would fill the buffer and stop fetch for good.
  line_idx_t head_distance;
  logic      head_behind;

  assign head_distance = line_a - abuf_line_q[abuf_rd_q];
  assign head_behind   = abuf_count_q != '0 && head_distance != '0
                      && !head_distance[PROG_LINE_IDX_W-1];

  assign abuf_pop = head_behind
                 || (fire && !loop_back && abuf_count_q != '0
                     && abuf_line_q[abuf_rd_q] == line_a && fall_line != line_a);

  // LOOP BUFFER TARGETS
  // A set-up points its level's buffer at the new body, and a redirect
  // points every active level at its body, as after a resume.
  always_comb begin
    for (int k = 0; k < NUM_LOOPS; k++) begin
      lbuf_base_next[k] = lbuf_base_q[k];
      if (bundle.redirect) begin
        if (bundle.loop_state[k].active) begin
          lbuf_base_next[k] = bundle.loop_state[k].start[PC_W-1:OFFSET_W];
        end
      end else if (loop_set_i && loop_set_level_i == 2'(k) && loop_set_state_i.active) begin
        lbuf_base_next[k] = loop_set_state_i.start[PC_W-1:OFFSET_W];
      end
      lbuf_retarget[k] = lbuf_base_next[k] != lbuf_base_q[k];
    end
  end

  // LOOP BUFFER FILL
  // Lines are taken from F2 and from both extraction lines, so the lines of
  // a body that were read before its set-up are kept on the first pass.
  always_comb begin
    line_idx_t offset_f2;
    line_idx_t offset_pair;
    line_idx_t offset_a;
    line_idx_t offset_b;
    for (int k = 0; k < NUM_LOOPS; k++) begin
      offset_f2   = f2_line_q - lbuf_base_next[k];
      offset_pair = f2_pair_line - lbuf_base_next[k];
      offset_a    = line_a - lbuf_base_next[k];
      offset_b    = line_b - lbuf_base_next[k];
      for (int i = 0; i < LBUF_LINES; i++) begin
        lbuf_fill_f2[k][i]   = f2_valid_q && offset_f2 == line_idx_t'(i);
        lbuf_fill_pair[k][i] = f2_pair_q && offset_pair == line_idx_t'(i);
        lbuf_fill_a[k][i]    = have_a && offset_a == line_idx_t'(i);
        lbuf_fill_b[k][i]    = have_b && offset_b == line_idx_t'(i);
      end
      lbuf_valid_next[k] = (lbuf_retarget[k] ? '0 : lbuf_valid_q[k])
                         | lbuf_fill_f2[k] | lbuf_fill_pair[k] | lbuf_fill_a[k] | lbuf_fill_b[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lbuf_valid_q <= '0;
      lbuf_base_q  <= '0;
      for (int k = 0; k < NUM_LOOPS; k++) begin
        for (int j = 0; j <= LBUF_LINES; j++) begin
          lbuf_line_q[k][j] <= line_idx_t'(j - 1);
        end
      end
    end else if (!run_i) begin
      lbuf_valid_q <= '0;
    end else begin
      lbuf_valid_q <= lbuf_valid_next;
      lbuf_base_q  <= lbuf_base_next;
      for (int k = 0; k < NUM_LOOPS; k++) begin
        for (int j = 0; j <= LBUF_LINES; j++) begin
          lbuf_line_q[k][j] <= lbuf_base_next[k] + line_idx_t'(j - 1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NUM_LOOPS; k++) begin
      for (int i = 0; i < LBUF_LINES; i++) begin
        if (lbuf_fill_f2[k][i]) begin
          lbuf_data_q[k][i] <= f2_data;
        end else if (lbuf_fill_pair[k][i]) begin
          lbuf_data_q[k][i] <= f2_pair_data;
        end else if (lbuf_fill_a[k][i]) begin
          lbuf_data_q[k][i] <= data_a;
        end else if (lbuf_fill_b[k][i]) begin
          lbuf_data_q[k][i] <= data_b;
        end
      end
    end
  end

  // After a loop jump the lines of the body start sit in a loop buffer alone.
  // The two lines extraction reads are copied when a set-up moves that
  // buffer, so the lines are read again from the current line only when
  // extraction is still in the first of them and the third is buffered.
  always_comb begin
    for (int k = 0; k < NUM_LOOPS; k++) begin
      lbuf_refill_level[k] = lbuf_serving_q[k] && lbuf_retarget[k] && line_a == lbuf_base_q[k]
                          && lbuf_valid_q[k][LBUF_LINES-1];
    end
  end

  assign lbuf_refill = !bundle.redirect && !loop_jump && |lbuf_refill_level;

  // Whether line_a or line_b is a line of the buffered part of a body, worked
  // out before the bundle length picks the fall-through line
  logic [NUM_LOOPS-1:0] body_a;
  logic [NUM_LOOPS-1:0] body_b;

  always_comb begin
    for (int k = 0; k < NUM_LOOPS; k++) begin
      body_a[k] = 1'b0;
      body_b[k] = 1'b0;
      for (int i = 0; i < LBUF_LINES; i++) begin
        body_a[k] = body_a[k] || line_a == lbuf_line_q[k][i+1];
        body_b[k] = body_b[k] || line_a == lbuf_line_q[k][i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lbuf_serving_q <= '0;
    end else if (bundle.redirect || !run_i || lbuf_refill) begin
      lbuf_serving_q <= '0;
    end else if (loop_jump) begin
      lbuf_serving_q <= lbuf_hit_level;
    end else if (fire) begin
      for (int k = 0; k < NUM_LOOPS; k++) begin
        if (!(reaches_b[length[2:0]] ? body_b[k] : body_a[k])) begin
          lbuf_serving_q[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      al_pc_q         <= '0;
      loop_q          <= '0;
      redirect_wait_q <= 1'b0;
    end else begin
      redirect_wait_q <= bundle.redirect;
      if (bundle.redirect) begin
        al_pc_q <= bundle.redirect_pc;
        loop_q  <= bundle.loop_state;
      end else if (fire) begin
        al_pc_q <= next_pc;
        loop_q  <= loop_end_state;
      end else begin
        loop_q  <= loop_now;
      end
    end
  end

endmodule
