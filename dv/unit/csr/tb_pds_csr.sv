// Unit testbench for pds_csr against a reference walker written from the CSR walk rules.
module tb_pds_csr;
  import pds_pkg::*;
  import pds_csr_pkg::*;

  localparam int unsigned VM_SIZE      = 1 << VM_ADDR_W;
  localparam longint      WATCHDOG     = 4_000_000;
  localparam int unsigned WALK_LIMIT   = 200_000;   // cycles one walk may take
  localparam int unsigned RANDOM_WALKS = 120;
  localparam int unsigned JACC_WALKS   = 24;
  localparam int unsigned CONTEXT_WALKS = 16;     // of each mode

  logic clk;
  logic rst_n;

  // DUT
  pds_cfg_if                      cfg ();
  pds_cfg_load_if #(
    .GROUPS (1),
    .FIELDS (6)
  ) load ();
  pds_csr_line_if                 line ();
  pds_jrow_if                     jrow ();

  logic                   idx_pop, val_pop, row_pop;
  logic                   idx_ready, val_ready, row_ready;
  logic [QCOUNT_W-1:0]    idx_count, val_count, row_count;
  logic [LANES-1:0][15:0] idx_lanes, val_lanes, row_lanes;
  logic [LANES-1:0]       val_mask, row_mask;
  logic [CNT_W-1:0]       idx_lane_count, val_lane_count;
  word_t                  row_result;
  logic                   running;
  logic                   jacc_rows;
  logic                   irq_error;
  logic                   resume;
  ctx_req_t               ctx_req;
  ctx_row_t               ctx_rdata;
  logic                   hold;
  logic                   stopped;
  logic                   quiet;

  pds_csr u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg              (cfg),
    .load             (load),
    .line             (line),
    .jrow             (jrow),
    .resume_i         (resume),
    .idx_pop_i        (idx_pop),
    .idx_ready_o      (idx_ready),
    .idx_count_o      (idx_count),
    .idx_lanes_o      (idx_lanes),
    .idx_lane_count_o (idx_lane_count),
    .val_pop_i        (val_pop),
    .val_ready_o      (val_ready),
    .val_count_o      (val_count),
    .val_lanes_o      (val_lanes),
    .val_mask_o       (val_mask),
    .val_lane_count_o (val_lane_count),
    .row_pop_i        (row_pop),
    .row_ready_o      (row_ready),
    .row_count_o      (row_count),
    .row_lanes_o      (row_lanes),
    .row_mask_o       (row_mask),
    .row_result_o     (row_result),
    .running_o        (running),
    .jacc_rows_o      (jacc_rows),
    .irq_error_o      (irq_error),
    .ctx_req_i        (ctx_req),
    .ctx_rdata_o      (ctx_rdata),
    .hold_i           (hold),
    .stopped_i        (stopped),
    .quiet_o          (quiet)
  );

  assign load.load     = '0;
  assign load.field_en = '0;
  assign load.data     = '0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned errors;

  // RANDOM NUMBERS
  logic [31:0] rng_state;

  function automatic logic [31:0] rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned n);
    return (n == 0) ? 0 : rnd() % n;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // VECTOR MEMORY MODEL
  logic [7:0] vm [VM_SIZE];

  function automatic logic [7:0] rd8(longint unsigned addr);
    return vm[addr % VM_SIZE];
  endfunction

  function automatic logic [15:0] rd16(longint unsigned addr);
    return {rd8(addr + 1), rd8(addr)};
  endfunction

  function automatic longint unsigned rd32(longint unsigned addr);
    return {32'b0, rd16(addr + 2), rd16(addr)};
  endfunction

  task automatic wr32(longint unsigned addr, logic [31:0] value);
    for (int b = 0; b < 4; b++) begin
      vm[(addr + b) % VM_SIZE] = value[8*b +: 8];
    end
  endtask

  // Each bank is free in a cycle with grant_pct percent, and a fixed-path
  // access holds a run of nine banks in a cycle with store_pct percent.
  // Bank words come back two cycles after their grant, the first of them
  // in the bank request registers.
  int unsigned                        grant_pct;
  int unsigned                        store_pct;
  logic [VM_BANKS-1:0]                read_q;
  logic [VM_BANKS-1:0][VM_ROW_W-1:0]  read_row_q;
  logic [VM_BANKS-1:0]                data_q;
  logic [VM_BANKS-1:0][VM_ROW_W-1:0]  data_row_q;
  longint                             reads;       // bank words granted
  longint                             line_waits;  // cycles a wanted bank was refused

  // Every grant is decided at the falling edge, from requests that stay
  // stable until the rising edge that takes it.
  task automatic drive_memory();
    logic [VM_BANKS-1:0] blocked;
    int unsigned         first;

    for (int b = 0; b < VM_BANKS; b++) begin
      line.rdata[b] = '0;
      if (data_q[b]) begin
        for (int k = 0; k < 8; k++) begin
          line.rdata[b][8*k +: 8] = rd8(longint'(data_row_q[b]) * LINE_BYTES + b * 8 + k);
        end
      end
      blocked[b] = !chance(grant_pct);
    end
    if (chance(store_pct)) begin
      first = below(VM_BANKS);
      for (int k = 0; k < 9; k++) begin
        blocked[(first + k) % VM_BANKS] = 1'b1;
      end
    end
    line.grant = line.want & ~blocked;
    data_q     = read_q;
    data_row_q = read_row_q;
    read_q     = line.grant;
    read_row_q = line.row;
    reads      += $countones(line.grant);
    line_waits += $countones(line.want & blocked);
  endtask

  // CONFIGURATION BUS
  task automatic cfg_write(logic [4:0] field, logic [31:0] data);
    @(negedge clk);
    cfg.wr_en    = 1'b1;
    cfg.wr_group = CFG_GRP_CSR;
    cfg.wr_field = field;
    cfg.wr_data  = data;
    @(negedge clk);
    cfg.wr_en    = 1'b0;
  endtask

  // Reads sample 1 ns after a falling edge, by default the next one. A task
  // delay that ended on a clock edge was seen to lose that edge under version
  // 5.052 of Verilator, so reads never chain their delays.
  task automatic cfg_read(logic [4:0] field, output logic [31:0] data, input bit this_cycle = 1'b0);
    if (!this_cycle) begin
      @(negedge clk);
    end
    cfg.rd_group = CFG_GRP_CSR;
    cfg.rd_field = field;
    #1;
    data = cfg.rd_data;
  endtask

  // WALK DESCRIPTION AND REFERENCE
  typedef struct {
    bit                jacc;
    longint unsigned   rp_base;
    longint unsigned   col_base;
    longint unsigned   val_base;
    int unsigned       first;
    int unsigned       end_row;
  } walk_t;

  typedef struct {
    logic [LANES-1:0][15:0] lanes;
    logic [LANES-1:0]       mask;
    int unsigned            count;
  } ref_chunk_t;

  walk_t       walk;
  bit          ref_error;
  int unsigned ref_nz;
  ref_chunk_t  ref_idx [$];
  ref_chunk_t  ref_val [$];
  ref_chunk_t  ref_row [$];
  logic [JROW_W-1:0] ref_jrow [$];
  bit          ref_jend [$];
  int unsigned ref_blocks [$];

  // The walk rules of the specification, read literally. Row r owns
  // row_ptr[r] to row_ptr[r+1] - 1, and the first failing row ends the walk.
  task automatic reference();
    int unsigned     rows [$];
    longint unsigned ks [$];
    bit              ends [$];
    ref_error = 0;
    ref_idx.delete();
    ref_val.delete();
    ref_row.delete();
    ref_jrow.delete();
    ref_jend.delete();
    ref_blocks.delete();

    for (int unsigned r = walk.first; r < walk.end_row; r++) begin
      longint unsigned lo;
      longint unsigned hi;
      bit              fail;
      lo = rd32(walk.rp_base + 4 * r);
      hi = rd32(walk.rp_base + 4 * (r + 1));
      fail = (hi < lo) || (walk.rp_base + 4 * (r + 1) + 4 > VM_SIZE);
      if (!walk.jacc) begin
        fail |= (walk.col_base + 2 * hi > VM_SIZE) || (walk.val_base + 2 * hi > VM_SIZE);
      end else begin
        fail |= (walk.val_base + 20 * hi > VM_SIZE);
      end
      if (fail) begin
        ref_error = 1;
        break;
      end
      for (longint unsigned k = lo; k < hi; k++) begin
        rows.push_back(r);
        ks.push_back(k);
        ends.push_back(k == hi - 1);
      end
    end
    ref_nz = ks.size();

    if (!walk.jacc) begin
      for (int unsigned j = 0; 32 * j < ref_nz; j++) begin
        ref_chunk_t ci, cv, cr;
        ci = '{default: '0};
        cv = '{default: '0};
        cr = '{default: '0};
        for (int unsigned l = 0; l < 32 && 32 * j + l < ref_nz; l++) begin
          int unsigned n;
          n = 32 * j + l;
          ci.lanes[l] = rd16(walk.col_base + 2 * ks[n]);
          cv.lanes[l] = rd16(walk.val_base + 2 * ks[n]);
          if (ends[n]) begin
            cv.mask[l]  = 1'b1;
            cr.mask[l]  = 1'b1;
            cr.lanes[l] = 16'(rows[n]);
            cr.count++;
          end
          ci.count++;
          cv.count++;
        end
        ref_idx.push_back(ci);
        ref_val.push_back(cv);
        ref_row.push_back(cr);
      end
    end else begin
      for (int unsigned n = 0; n < ref_nz; n++) begin
        logic [JROW_W-1:0] row;
        for (int b = 0; b < JROW_W / 8; b++) begin
          row[8*b +: 8] = rd8(walk.val_base + 20 * ks[n] + b);
        end
        ref_jrow.push_back(row);
        ref_jend.push_back(ends[n]);
        if (ends[n]) begin
          ref_blocks.push_back(rows[n]);
        end
      end
    end
  endtask

  // MATRIX GENERATION
  // Row lengths mix empty rows, single nonzeros, rows longer than a chunk
  // and a few long ones; the arrays go anywhere in memory.
  function automatic int unsigned row_length(int unsigned style);
    case (style)
      0: return chance(30) ? 0 : 1 + below(40);
      1: return 16 + below(33);
      2: return chance(50) ? 0 : 1;
      3: return chance(10) ? 32 + below(100) : below(6);
      default: return chance(20) ? 0 : below(70);
    endcase
  endfunction

  task automatic fill_memory();
    for (int unsigned a = 0; a < VM_SIZE; a += 4) begin
      wr32(a, rnd());
    end
  endtask

  // Writes row_ptr for rows first..end_row and returns the last row_ptr value.
  task automatic place_rows(int unsigned nrows, int unsigned style, longint unsigned start_nz,
                            bit lead_empty, bit trail_empty, output longint unsigned last_nz);
    longint unsigned nz;
    nz = start_nz;
    wr32(walk.rp_base + 4 * walk.first, 32'(nz));
    for (int unsigned i = 0; i < nrows; i++) begin
      int unsigned len;
      len = row_length(style);
      if ((lead_empty && i < 3) || (trail_empty && i + 3 >= nrows)) begin
        len = 0;
      end
      nz += len;
      wr32(walk.rp_base + 4 * (walk.first + i + 1), 32'(nz));
    end
    last_nz = nz;
  endtask

  function automatic longint unsigned aligned(longint unsigned addr, int unsigned align);
    return addr - (addr % align);
  endfunction

  // Picks bases so that every array fits, given the walk's nonzero range.
  task automatic random_walk(bit jacc, int unsigned nrows, int unsigned style);
    longint unsigned start_nz, last_nz, span;
    walk.jacc    = jacc;
    walk.first   = below(200);
    walk.end_row = walk.first + nrows;
    walk.rp_base = aligned(below(VM_SIZE - 4 * (walk.end_row + 1)), 4);
    start_nz     = below(300);
    place_rows(nrows, style, start_nz, chance(30), chance(30), last_nz);
    span = jacc ? 20 * last_nz : 2 * last_nz;
    walk.col_base = aligned(below(VM_SIZE - 2 * last_nz), 2);
    walk.val_base = aligned(below(VM_SIZE - span), jacc ? 4 : 2);
  endtask

  // QUEUE DRIVERS
  int unsigned pace [3];          // pop chance of each queue, percent
  int unsigned jrow_pace;
  int unsigned exp_pos [3];       // entries the testbench has taken
  int unsigned extra_pops [3];    // pops after the end
  bit          checking;
  bit          check_pending [3];
  bit          manual_pop [3];    // pops of the directed tests, with checking off
  int unsigned jrows_taken;
  int unsigned resumes_left;
  int unsigned resumes_done;
  int unsigned jblocks_taken;
  int unsigned irq_count;

  // JACC MODEL
  // A row taken is added into a bank three or more cycles later, in order, and
  // at most three rows are in flight. A switch may drop the rows in flight
  // instead, and the walk must send them again. Rows in flight at a mode write
  // are marked stale by its stop, and are added or dropped without an answer.
  typedef struct {
    int unsigned walk_id;
    bit          block_end;
    longint      taken;
    bit          stale;
  } flight_t;

  bit jrow_stop_q;

  always @(posedge clk) begin
    if (rst_n && jrow.stop) begin
      jrow_stop_q <= 1'b1;
    end
  end

  flight_t     in_flight [$];
  int unsigned walk_id;
  int unsigned add_pace;           // add chance of the oldest row in flight, percent
  int unsigned jblocks_added;
  bit          drop_request;
  int unsigned rows_dropped;
  int unsigned switch_drops;
  longint      chunks_checked;

  // Walk scoreboard, from what the queues hand out. Nonzeros are counted once
  // each, and row ends must come in rising row order.
  longint      lanes_out [2];
  int unsigned row_ends_out;
  int          last_row_out;
  longint      lanes_checked;

  task automatic check_chunk(int q);
    ref_chunk_t expected;
    bit         empty;
    empty = (exp_pos[q] >= (q == 0 ? ref_idx.size() : q == 1 ? ref_val.size() : ref_row.size()));
    if (walk.jacc && q != 2) begin
      empty = 1;
    end
    if (walk.jacc && q == 2) begin
      empty = (exp_pos[q] >= ref_blocks.size());
    end
    if (empty) begin
      expected = '{default: '0};
      extra_pops[q]++;
    end else if (walk.jacc) begin
      expected = '{default: '0};
      expected.lanes[0] = 16'(ref_blocks[exp_pos[q]]);
      expected.mask     = 1;
      if (exp_pos[q] >= jblocks_added) begin
        errors++;
        $error("row number %0d handed out before its block end was added into a bank", exp_pos[q]);
      end
    end else begin
      expected = (q == 0) ? ref_idx[exp_pos[q]] : (q == 1) ? ref_val[exp_pos[q]] : ref_row[exp_pos[q]];
    end

    unique case (q)
      0: begin
        if (idx_lanes !== expected.lanes || idx_lane_count !== CNT_W'(expected.count)) begin
          errors++;
          $error("index chunk %0d: count %0d expected %0d, lanes %h expected %h",
                 exp_pos[q], idx_lane_count, expected.count, idx_lanes, expected.lanes);
        end
      end
      1: begin
        if (val_lanes !== expected.lanes || val_mask !== expected.mask
            || val_lane_count !== CNT_W'(expected.count)) begin
          errors++;
          $error("value chunk %0d: count %0d expected %0d, mask %h expected %h",
                 exp_pos[q], val_lane_count, expected.count, val_mask, expected.mask);
        end
      end
      default: begin
        word_t result;
        result = empty ? '1 : walk.jacc ? word_t'(expected.lanes[0]) : word_t'(expected.count);
        if (row_lanes !== expected.lanes || row_mask !== expected.mask || row_result !== result) begin
          errors++;
          $error("row chunk %0d: result %h expected %h, mask %h expected %h",
                 exp_pos[q], row_result, result, row_mask, expected.mask);
        end
      end
    endcase
    if (q == 0 && !empty) begin
      lanes_out[0] += idx_lane_count;
    end
    if (q == 1 && !empty) begin
      lanes_out[1] += val_lane_count;
    end
    if (q == 2 && !empty) begin
      for (int l = 0; l < LANES; l++) begin
        if (row_mask[l]) begin
          if (int'(row_lanes[l]) <= last_row_out) begin
            errors++;
            $error("row %0d handed out after row %0d", row_lanes[l], last_row_out);
          end
          last_row_out = int'(row_lanes[l]);
          row_ends_out++;
        end
      end
    end
    if (!empty) begin
      exp_pos[q]++;
      chunks_checked++;
      lanes_checked += expected.count;
    end
  endtask

  // Pops start in the cycle after the mode write, and a pop in the mode
  // write's own cycle would belong to the old walk.
  bit checking_q;

  always @(posedge clk) begin
    checking_q <= checking;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      read_q         = '0;
      data_q         = '0;
      line.grant     = '0;
      line.rdata     = '0;
      idx_pop        = 1'b0;
      val_pop        = 1'b0;
      row_pop        = 1'b0;
      jrow.ready     = 1'b0;
      jrow.added     = 1'b0;
      jrow.dropped   = 1'b0;
      in_flight.delete();
      drop_request   = 1'b0;
      resume         = 1'b0;
      check_pending  = '{default: 1'b0};
    end else begin
      drive_memory();

      jrow.added   = 1'b0;
      jrow.dropped = 1'b0;
      if (jrow_stop_q) begin
        jrow_stop_q = 1'b0;
        foreach (in_flight[k]) begin
          in_flight[k].stale = 1'b1;
        end
      end
      if (drop_request) begin
        drop_request = 1'b0;
        jrow.dropped = 1'b1;
        foreach (in_flight[k]) begin
          if (in_flight[k].walk_id == walk_id && !in_flight[k].stale) begin
            jrows_taken--;
            jblocks_taken -= int'(in_flight[k].block_end);
            rows_dropped++;
          end
        end
        in_flight.delete();
      end else if (in_flight.size() != 0 && cycle - in_flight[0].taken >= 3 && chance(add_pace)) begin
        if (in_flight[0].walk_id != walk_id && !in_flight[0].stale) begin
          errors++;
          $error("JACC row of an earlier walk in flight with no stop");
        end
        if (!in_flight[0].stale) begin
          jrow.added = 1'b1;
          jblocks_added += int'(in_flight[0].block_end);
        end
        void'(in_flight.pop_front());
      end

      if (irq_error) begin
        irq_count++;
      end

      // chunks of the pops decided at the last falling edge
      for (int q = 0; q < 3; q++) begin
        if (check_pending[q]) begin
          check_chunk(q);
        end
      end

      idx_pop    = (checking_q && idx_ready && chance(pace[0])) || manual_pop[0];
      val_pop    = (checking_q && val_ready && chance(pace[1])) || manual_pop[1];
      row_pop    = (checking_q && row_ready && chance(pace[2])) || manual_pop[2];
      if (scribbling) begin
        scribble();
      end
      jrow.ready = checking_q && chance(jrow_pace) && in_flight.size() < 3;
      // A resume drops every prefetched entry, and each queue refetches from
      // its own position, pops of the same cycle included.
      resume = checking_q && resumes_left > 0 && chance(1);
      if (resume) begin
        resumes_left--;
        resumes_done++;
      end

      check_pending[0] = idx_pop && !manual_pop[0];
      check_pending[1] = val_pop && !manual_pop[1];
      check_pending[2] = row_pop && !manual_pop[2];

      if (jrow.valid && jrow.ready) begin
        if (jrows_taken >= ref_jrow.size()) begin
          errors++;
          $error("JACC row %0d beyond the walk's %0d", jrows_taken, ref_jrow.size());
        end else if (jrow.row !== ref_jrow[jrows_taken] || jrow.block_end !== ref_jend[jrows_taken]) begin
          errors++;
          $error("JACC row %0d: %h end %b, expected %h end %b", jrows_taken, jrow.row,
                 jrow.block_end, ref_jrow[jrows_taken], ref_jend[jrows_taken]);
        end
        jblocks_taken += int'(jrow.block_end);
        last_jend = jrow.block_end;
        jrows_taken++;
        in_flight.push_back('{walk_id: walk_id, block_end: jrow.block_end, taken: cycle, stale: 1'b0});
      end
    end
  end

  // WALK CONTROL
  task automatic write_descriptor();
    logic [31:0] fields [6];
    logic [31:0] value;
    fields[CSR_F_RP_BASE]  = 32'(walk.rp_base);
    fields[CSR_F_COL_BASE] = 32'(walk.col_base);
    fields[CSR_F_VAL_BASE] = 32'(walk.val_base);
    fields[CSR_F_FIRST]    = 32'(walk.first);
    fields[CSR_F_END]      = 32'(walk.end_row);
    for (int f = 1; f <= 5; f++) begin
      cfg_write(5'(f), fields[f]);
    end
    for (int f = 1; f <= 5; f++) begin
      cfg_read(5'(f), value);
      if (value !== fields[f]) begin
        errors++;
        $error("field %0d reads %h, written %h", f, value, fields[f]);
      end
    end
  endtask

  task automatic start_walk();
    reference();
    checking = 1'b0;
    write_descriptor();
    @(negedge clk);
    exp_pos       = '{default: 0};
    extra_pops    = '{default: 0};
    jrows_taken   = 0;
    jblocks_taken = 0;
    jblocks_added = 0;
    walk_id++;
    irq_count     = 0;
    lanes_out     = '{default: 0};
    row_ends_out  = 0;
    last_row_out  = -1;
    cfg.wr_en    = 1'b1;
    cfg.wr_group = CFG_GRP_CSR;
    cfg.wr_field = CSR_F_MODE;
    cfg.wr_data  = walk.jacc ? 32'(CSR_MODE_JACC) : 32'(CSR_MODE_SPMV);
    checking     = 1'b1;
    @(negedge clk);
    cfg.wr_en = 1'b0;
  endtask

  function automatic bit walk_finished();
    if (walk.jacc) begin
      return jrows_taken == ref_jrow.size() && exp_pos[2] == ref_blocks.size() && extra_pops[2] > 0
             && extra_pops[0] > 0;
    end
    return exp_pos[0] == ref_idx.size() && exp_pos[1] == ref_val.size() && exp_pos[2] == ref_row.size()
           && extra_pops[0] > 0 && extra_pops[1] > 0 && extra_pops[2] > 0;
  endfunction

  function automatic int unsigned count_row_ends();
    int unsigned n;
    n = 0;
    foreach (ref_row[j]) begin
      n += ref_row[j].count;
    end
    return n;
  endfunction

  // Runs the walk to its end and checks the status, positions and interrupt.
  task automatic finish_walk(string name);
    longint      start;
    logic [31:0] value;
    start = cycle;
    while (!walk_finished() && cycle - start < WALK_LIMIT) begin
      @(negedge clk);
    end
    if (!walk_finished()) begin
      errors++;
      $error("%s: walk did not finish: idx %0d/%0d val %0d/%0d row %0d/%0d jrows %0d/%0d",
             name, exp_pos[0], ref_idx.size(), exp_pos[1], ref_val.size(), exp_pos[2],
             walk.jacc ? ref_blocks.size() : ref_row.size(), jrows_taken, ref_jrow.size());
    end
    // A resume just before the end sends the queues over their last rows
    // again, and the walk counts as running until they have found the end.
    resumes_left = 0;
    repeat (4) @(negedge clk);
    checking = 1'b0;
    repeat (2) @(negedge clk);
    start = cycle;
    while (running && cycle - start < 1000) begin
      @(negedge clk);
    end

    if (!walk.jacc && (lanes_out[0] != ref_nz || lanes_out[1] != ref_nz)) begin
      errors++;
      $error("%s: %0d index and %0d value lanes for %0d nonzeros", name, lanes_out[0], lanes_out[1], ref_nz);
    end
    if (row_ends_out != (walk.jacc ? ref_blocks.size() : count_row_ends())) begin
      errors++;
      $error("%s: %0d row ends handed out", name, row_ends_out);
    end

    if (jacc_rows) begin
      errors++;
      $error("%s: JACC rows still pending after the walk has ended", name);
    end
    cfg_read(CSR_F_STATUS, value);
    if (value !== {29'b0, 1'(ref_error), 2'b10}) begin
      errors++;
      $error("%s: status %h, expected error %0d and ended", name, value, ref_error);
    end
    if (irq_count != 32'(ref_error)) begin
      errors++;
      $error("%s: %0d error interrupts, expected %0d", name, irq_count, ref_error);
    end
    cfg_read(CSR_F_POS_IDX, value);
    if (value !== (walk.jacc ? 0 : ref_idx.size())) begin
      errors++;
      $error("%s: index position %0d", name, value);
    end
    cfg_read(CSR_F_POS_VAL, value);
    if (value !== (walk.jacc ? ref_jrow.size() : ref_val.size())) begin
      errors++;
      $error("%s: value position %0d", name, value);
    end
    cfg_read(CSR_F_POS_ROW, value);
    if (value !== (walk.jacc ? ref_blocks.size() : ref_row.size())) begin
      errors++;
      $error("%s: row-number position %0d", name, value);
    end

    // Read-only fields ignore writes, and fields past the last read 0.
    cfg_write(5'(CSR_F_STATUS + below(4)), rnd());
    cfg_read(CSR_F_POS_IDX, value);
    if (value !== (walk.jacc ? 0 : ref_idx.size())) begin
      errors++;
      $error("%s: index position %0d after a write to a read-only field", name, value);
    end
    cfg_read(CSR_F_MODE, value);
    if (value !== (walk.jacc ? 32'(CSR_MODE_JACC) : 32'(CSR_MODE_SPMV))) begin
      errors++;
      $error("%s: mode reads %0d", name, value);
    end
    cfg_read(5'(10 + below(22)), value);
    if (value !== '0) begin
      errors++;
      $error("%s: unused field reads %h", name, value);
    end
  endtask

  task automatic random_paces();
    resumes_left = chance(40) ? 1 + below(4) : 0;
    for (int q = 0; q < 3; q++) begin
      pace[q] = chance(25) ? 100 : 5 + below(96);
    end
    jrow_pace = chance(40) ? 100 : 10 + below(91);
    add_pace  = chance(50) ? 100 : 10 + below(91);
    grant_pct = chance(30) ? 100 : 20 + below(81);
    store_pct = chance(50) ? 0 : below(101);
  endtask

  // One queue runs many chunks ahead while the other two wait.
  task automatic run_ahead(int lead);
    int unsigned saved [3];
    saved = pace;
    for (int q = 0; q < 3; q++) begin
      pace[q] = (q == lead) ? 100 : 0;
    end
    repeat (300 + below(2000)) @(negedge clk);
    pace = saved;
  endtask

  int unsigned walks_done;
  int unsigned error_walks;
  int unsigned jacc_walks;
  int unsigned ahead_runs;

  // A decrease or an oversized row_ptr at a random row of the walk
  task automatic inject_fault();
    int unsigned bad;
    if (walk.end_row <= walk.first) begin
      return;
    end
    bad = walk.first + 1 + below(walk.end_row - walk.first);
    if (chance(50)) begin
      wr32(walk.rp_base + 4 * bad, 32'(rd32(walk.rp_base + 4 * (bad - 1)) - 1));
    end else begin
      wr32(walk.rp_base + 4 * bad, 32'h0002_0000 + below(32'h0010_0000));
    end
  endtask

  task automatic spmv_walk(string name, int unsigned nrows, int unsigned style);
    random_walk(0, nrows, style);
    if (chance(15)) begin
      inject_fault();
    end
    random_paces();
    start_walk();
    if (chance(40)) begin
      run_ahead(int'(below(3)));
      ahead_runs++;
    end
    finish_walk(name);
    walks_done++;
    error_walks += ref_error;
  endtask

  // DIRECTED WALKS
  // The walk's arrays end exactly at the end of vector memory, with empty
  // rows after the last nonzero when trail is set.
  task automatic end_of_memory(bit jacc, bit trail);
    longint unsigned last_nz, start_nz;
    walk.jacc    = jacc;
    walk.first   = 5;
    walk.end_row = 5 + 40 + below(40);
    walk.rp_base = VM_SIZE - 4 * (walk.end_row + 1);
    start_nz     = below(50);
    place_rows(walk.end_row - walk.first, 0, start_nz, 0, trail, last_nz);
    walk.col_base = VM_SIZE - 2 * last_nz;
    walk.val_base = jacc ? aligned(VM_SIZE - 20 * last_nz, 4) : VM_SIZE - 2 * last_nz;
    random_paces();
    start_walk();
    finish_walk(jacc ? "end of memory, JACC" : "end of memory");
    if (ref_error) begin
      errors++;
      $error("end-of-memory walk is expected to be normal");
    end
    walks_done++;
  endtask

  typedef enum int {
    FAULT_DECREASE,
    FAULT_COL_END,
    FAULT_VAL_END,
    FAULT_RP_END,
    FAULT_FIRST_RP_END
  } fault_e;

  task automatic error_walk(bit jacc, fault_e fault);
    int unsigned bad;
    random_walk(jacc, 20 + below(60), 4);
    bad = walk.first + 1 + below(walk.end_row - walk.first);
    unique case (fault)
      FAULT_DECREASE: begin
        wr32(walk.rp_base + 4 * bad, 32'(rd32(walk.rp_base + 4 * (bad - 1)) - 1 - below(5)));
      end
      FAULT_COL_END: begin
        wr32(walk.rp_base + 4 * bad, 32'((VM_SIZE - walk.col_base) / 2 + 1 + below(3)));
      end
      FAULT_VAL_END: begin
        if (jacc) begin
          wr32(walk.rp_base + 4 * bad, 32'((VM_SIZE - walk.val_base) / 20 + 1));
        end else begin
          wr32(walk.rp_base + 4 * bad, 32'((VM_SIZE - walk.val_base) / 2 + 1));
        end
      end
      FAULT_RP_END: begin
        // Moving the array so that row_ptr[bad] is the first entry past the end
        longint unsigned old_base;
        old_base     = walk.rp_base;
        walk.rp_base = VM_SIZE - 4 * bad;
        for (int unsigned r = walk.first; r < bad; r++) begin
          wr32(walk.rp_base + 4 * r, 32'(rd32(old_base + 4 * r)));
        end
        // The wrapped address holds a value that would pass every other check.
        wr32(0, 32'(rd32(walk.rp_base + 4 * (bad - 1)) + 1));
      end
      default: begin
        if (walk.first == 0) begin
          walk.first++;
          walk.end_row++;
        end
        walk.rp_base = VM_SIZE - 4 * walk.first;
      end
    endcase
    random_paces();
    start_walk();
    finish_walk("row_ptr error");
    if (!ref_error) begin
      errors++;
      $error("fault %0d did not give an error in the reference", fault);
    end
    walks_done++;
    error_walks++;
  endtask

  task automatic jacc_walk(int unsigned style);
    random_walk(1, 10 + below(120), style);
    if (chance(20)) begin
      inject_fault();
    end
    random_paces();
    start_walk();
    finish_walk("JACC walk");
    walks_done++;
    jacc_walks++;
    error_walks += ref_error;
  endtask

  // A new mode write lands while reads of the old walk are in flight.
  task automatic restart_walk(bit stop);
    logic [31:0] value;
    random_walk(chance(30), 50 + below(150), 0);
    random_paces();
    grant_pct = chance(50) ? 100 : 30 + below(70);
    store_pct = below(101);
    start_walk();
    repeat (below(300)) @(negedge clk);
    checking = 1'b0;
    repeat (2) @(negedge clk);
    if (stop) begin
      cfg_write(CSR_F_MODE, chance(50) ? 32'(CSR_MODE_OFF) : 32'd3);
      cfg_read(CSR_F_STATUS, value);
      if (value !== '0) begin
        errors++;
        $error("status %h after a stop", value);
      end
      if (jacc_rows) begin
        errors++;
        $error("JACC rows still pending after a stop");
      end
      idle_pops("pops after a stop");
      for (int f = 7; f <= 9; f++) begin
        cfg_read(5'(f), value);
        if (value !== '0) begin
          errors++;
          $error("position %0d reads %0d after a stop", f, value);
        end
      end
      repeat (below(20)) @(negedge clk);
    end
    random_walk(chance(30), 30 + below(100), 0);
    start_walk();
    cfg_read(CSR_F_STATUS, value, 1'b1);
    if (value !== 32'd1) begin
      errors++;
      $error("status %h in the cycle after the mode write", value);
    end
    finish_walk(stop ? "walk after a stop" : "restarted walk");
    walks_done++;
  endtask

  task automatic reset_in_walk();
    random_walk(chance(50), 100 + below(100), 1);
    random_paces();
    start_walk();
    repeat (20 + below(300)) @(negedge clk);
    checking = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    repeat (1 + below(3)) @(negedge clk);
    rst_n = 1'b1;
    check_idle_image("reset in a walk");
    spmv_walk("walk after reset", 50 + below(100), 0);
  endtask

  // POPS WITHOUT A WALK
  // Every queue acts as after an ended walk: ready at once, an empty chunk,
  // and csr.pop all ones. No JACC block can close.
  int unsigned idle_checks;

  task automatic idle_pops(string name);
    for (int q = 0; q < 3; q++) begin
      @(negedge clk);
      if (!(q == 0 ? idx_ready : q == 1 ? val_ready : row_ready)) begin
        errors++;
        $error("%s: queue %0d not ready without a walk", name, q);
      end
      manual_pop[q] = 1'b1;
      @(negedge clk);
      manual_pop[q] = 1'b0;
      if ((q == 0 && idx_lane_count !== '0) || (q == 1 && (val_lane_count !== '0 || val_mask !== '0))
          || (q == 2 && (row_result !== '1 || row_mask !== '0))) begin
        errors++;
        $error("%s: pop of queue %0d without a walk gave a chunk", name, q);
      end
    end
    if (jacc_rows || running) begin
      errors++;
      $error("%s: walk running or JACC rows pending without a walk", name);
    end
    idle_checks++;
  endtask

  // WALK START FENCE
  // Scheduler ops issued before the start hold the walk's first line until
  // they have completed.
  int unsigned fence_walks;

  task automatic fence_walk();
    int unsigned ops;
    random_walk(chance(30), 20 + below(100), below(5));
    random_paces();
    ops = 1 + below(4);
    line.sched_ops = 3'(ops);
    start_walk();
    for (int r = 0; r < int'(ops); r++) begin
      repeat (below(40)) begin
        @(negedge clk);
        if (line.want != '0) begin
          errors++;
          $error("fence: line asked for with %0d scheduler ops before the start left", ops - r);
        end
      end
      line.sched_retire = 1'b1;
      @(negedge clk);
      line.sched_retire = 1'b0;
      line.sched_ops    = line.sched_ops - 3'd1;
    end
    finish_walk("walk after a fence");
    walks_done++;
    fence_walks++;
  endtask

  // READ-ONLY ARRAYS
  // While the walk runs, bytes outside its read-only set are overwritten at
  // random, in and around the lines the walk reads. The results must not
  // change, since only the read-only bytes may decide them.
  bit              scribbling;
  longint unsigned guard_lo [3];
  longint unsigned guard_hi [3];
  longint          scribbles;

  function automatic bit read_only_byte(longint unsigned addr);
    for (int k = 0; k < 3; k++) begin
      if (addr >= guard_lo[k] && addr < guard_hi[k]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic scribble();
    longint unsigned addr;
    int unsigned     k;
    k    = below(3);
    addr = chance(50) ? guard_lo[k] - 1 - below(192) : guard_hi[k] + below(192);
    addr = addr % VM_SIZE;
    if (!read_only_byte(addr)) begin
      vm[addr] = 8'(rnd());
      scribbles++;
    end
  endtask

  task automatic read_only_walk();
    longint unsigned nz_first, nz_end;
    random_walk(chance(30), 20 + below(200), below(5));
    random_paces();
    nz_first    = rd32(walk.rp_base + 4 * walk.first);
    nz_end      = rd32(walk.rp_base + 4 * walk.end_row);
    guard_lo[0] = walk.rp_base + 4 * walk.first;
    guard_hi[0] = walk.rp_base + 4 * (walk.end_row + 1);
    guard_lo[1] = walk.jacc ? 0 : walk.col_base + 2 * nz_first;
    guard_hi[1] = walk.jacc ? 0 : walk.col_base + 2 * nz_end;
    guard_lo[2] = walk.val_base + (walk.jacc ? 20 : 2) * nz_first;
    guard_hi[2] = walk.val_base + (walk.jacc ? 20 : 2) * nz_end;
    start_walk();
    scribbling = 1'b1;
    finish_walk("walk beside writes outside its arrays");
    scribbling = 1'b0;
    walks_done++;
    jacc_walks += walk.jacc;
  endtask

  // CONTEXT SWITCHES
  // A walk is held, saved over the context port, then the unit is cleared or
  // runs another walk, and the saved row is written back. The resumed queues
  // are checked against the uninterrupted reference, positions included.
  int unsigned switches_done;
  int unsigned switch_clears;
  int unsigned switch_disturbs;
  int unsigned switch_mid_row;    // saved with the value queue inside a row or block
  bit          last_jend;

  task automatic ctx_read(ctx_ridx_t row, output ctx_row_t data);
    @(negedge clk);
    ctx_req     = '0;
    ctx_req.rd  = 1'b1;
    ctx_req.row = row;
    @(negedge clk);
    ctx_req = '0;
    if (ctx_rdata !== '0) begin
      errors++;
      $error("context data one cycle after the read");
    end
    @(negedge clk);
    data = ctx_rdata;
    @(negedge clk);
    if (ctx_rdata !== '0) begin
      errors++;
      $error("context data three cycles after the read");
    end
  endtask

  task automatic ctx_write(ctx_ridx_t row, ctx_row_t data);
    @(negedge clk);
    ctx_req      = '0;
    ctx_req.wr   = 1'b1;
    ctx_req.row  = row;
    ctx_req.data = data;
    @(negedge clk);
    ctx_req = '0;
  endtask

  task automatic ctx_clear();
    @(negedge clk);
    ctx_req       = '0;
    ctx_req.clear = 1'b1;
    @(negedge clk);
    ctx_req = '0;
  endtask

  // IDLE IMAGE
  // After reset or the clear of a fresh start the walk's row is zero but for
  // the no-walk flag of each queue field.
  localparam int unsigned IMAGE_QUEUE_LSB  = 256;
  localparam int unsigned IMAGE_QUEUE_STEP = 128;
  localparam int unsigned IMAGE_FRESH_BIT  = 66;

  int unsigned idle_images;

  task automatic check_idle_image(string name);
    ctx_row_t image;
    ctx_row_t expected;
    expected = '0;
    for (int q = 0; q < 3; q++) begin
      expected[IMAGE_QUEUE_LSB + IMAGE_QUEUE_STEP * q + IMAGE_FRESH_BIT] = 1'b1;
    end
    ctx_read(CTX_ROW_CSR, image);
    if (image !== expected) begin
      errors++;
      $error("%s: walk row %h, expected %h", name, image, expected);
    end
    idle_images++;
  endtask

  int unsigned quiet_max;    // cycles from a hold to quiet
  int unsigned stops_done;

  task automatic wait_quiet(string name);
    longint start;
    start = cycle;
    while (!quiet && cycle - start < 2000) begin
      @(negedge clk);
    end
    if (!quiet) begin
      errors++;
      $error("%s: walk not quiet 2000 cycles after the hold", name);
    end
    if (cycle - start > longint'(quiet_max)) begin
      quiet_max = int'(cycle - start);
    end
  endtask

  task automatic check_field(string name, logic [4:0] field, logic [31:0] expected);
    logic [31:0] value;
    cfg_read(field, value);
    if (value !== expected) begin
      errors++;
      $error("%s: field %0d reads %h, expected %h", name, field, value, expected);
    end
  endtask

  // A walk on a random descriptor, started without a reference while the
  // saved one is away. Its error interrupt is not counted.
  task automatic other_walk();
    int unsigned saved_irq;
    saved_irq = irq_count;
    hold = 1'b0;
    cfg_write(CSR_F_RP_BASE, 32'(aligned(below(VM_SIZE), 4)));
    cfg_write(CSR_F_COL_BASE, 32'(below(VM_SIZE)));
    cfg_write(CSR_F_VAL_BASE, 32'(below(VM_SIZE)));
    cfg_write(CSR_F_FIRST, 32'(below(100)));
    cfg_write(CSR_F_END, 32'(below(300)));
    cfg_write(CSR_F_MODE, chance(50) ? 32'(CSR_MODE_SPMV) : 32'(CSR_MODE_JACC));
    repeat (10 + below(200)) @(negedge clk);
    hold = 1'b1;
    wait_quiet("other walk");
    irq_count = saved_irq;
  endtask

  task automatic switch_walk(string name);
    ctx_row_t    image;
    ctx_row_t    other;
    walk_ctx_t   saved_walk;
    cursor_ctx_t saved_cursor [3];
    longint      reads_before;
    int unsigned expected_pos [3];
    int unsigned saved_resumes;
    bit          stop_seen;
    int unsigned saved_add_pace;

    saved_resumes = resumes_left;
    resumes_left  = 0;
    checking = 1'b0;
    repeat (2) @(negedge clk);
    hold = 1'b1;
    // JACC often holds its rows for a closed bank when the switch comes.
    saved_add_pace = add_pace;
    if (walk.jacc && chance(70)) begin
      add_pace = 0;
    end
    // The stop for the switch usually comes a few cycles after the request,
    // and drops the lines still waiting for banks.
    stop_seen = 1'b0;
    if (chance(80)) begin
      repeat (below(4)) @(negedge clk);
      stopped = 1'b1;
      @(negedge clk);
      stopped = 1'b0;
      stops_done++;
      stop_seen = 1'b1;
    end
    wait_quiet(name);

    // JACC drops its rows in flight after a stop, or else adds them
    if (stop_seen && in_flight.size() != 0 && (add_pace == 0 || chance(50))) begin
      drop_request = 1'b1;
      switch_drops++;
      repeat (2) @(negedge clk);
    end
    add_pace = saved_add_pace;
    while (in_flight.size() != 0) begin
      @(negedge clk);
    end

    // no read while held
    reads_before = reads;
    repeat (below(20)) @(negedge clk);
    if (reads != reads_before) begin
      errors++;
      $error("%s: %0d reads granted while held and quiet", name, reads - reads_before);
    end

    ctx_read(CTX_ROW_CSR, image);
    ctx_read(ctx_ridx_t'(chance(50) ? CTX_ROW_CSR - 1 : CTX_ROW_CSR + 1), other);
    if (other !== '0) begin
      errors++;
      $error("%s: the CSR walk answers a read of another row", name);
    end
    if (image[CTX_ROW_W-1:CTX_CURSOR_LSB + 3 * CTX_CURSOR_STEP] !== '0) begin
      errors++;
      $error("%s: bits above the cursors are not zero", name);
    end

    // positions and descriptor as the testbench has seen them
    saved_walk = walk_ctx_t'(image[CTX_WALK_LSB +: $bits(walk_ctx_t)]);
    for (int q = 0; q < 3; q++) begin
      saved_cursor[q] = cursor_ctx_t'(image[CTX_CURSOR_LSB + CTX_CURSOR_STEP * q +: $bits(cursor_ctx_t)]);
    end
    expected_pos[0] = walk.jacc ? 0 : exp_pos[0];
    expected_pos[1] = walk.jacc ? jrows_taken : exp_pos[1];
    expected_pos[2] = exp_pos[2];
    for (int q = 0; q < 3; q++) begin
      if (saved_cursor[q].pos !== POS_W'(expected_pos[q])) begin
        errors++;
        $error("%s: saved position %0d of queue %0d, taken %0d", name, saved_cursor[q].pos, q, expected_pos[q]);
      end
    end
    if (walk.jacc && saved_cursor[1].blocks !== POS_W'(jblocks_taken)) begin
      errors++;
      $error("%s: saved %0d block ends, taken %0d", name, saved_cursor[1].blocks, jblocks_taken);
    end
    if (saved_walk.mode !== (walk.jacc ? CSR_MODE_JACC : CSR_MODE_SPMV) || !saved_walk.active
        || saved_walk.jacc !== walk.jacc || saved_walk.rp_base !== vmaddr_t'(walk.rp_base)
        || saved_walk.first_row !== ROWN_W'(walk.first) || saved_walk.end_row !== ROWN_W'(walk.end_row)) begin
      errors++;
      $error("%s: saved walk state %p", name, saved_walk);
    end

    if (walk.jacc ? (jrows_taken != 0 && !last_jend)
                  : (exp_pos[1] != 0 && exp_pos[1] <= ref_val.size() && !ref_val[exp_pos[1] - 1].mask[LANES-1])) begin
      switch_mid_row++;
    end

    // the other kernel
    ctx_clear();
    if (chance(50)) begin
      check_idle_image(name);
      check_field(name, CSR_F_MODE, '0);
      check_field(name, CSR_F_RP_BASE, '0);
      check_field(name, CSR_F_END, '0);
      check_field(name, CSR_F_STATUS, '0);
      check_field(name, CSR_F_POS_VAL, '0);
      check_field(name, CSR_F_POS_ROW, '0);
      idle_pops("pops after a fresh start");
      switch_clears++;
    end else begin
      other_walk();
      if (chance(50)) begin
        ctx_clear();
      end
      switch_disturbs++;
    end

    ctx_write(CTX_ROW_CSR, image);
    repeat (4) @(negedge clk);
    check_field(name, CSR_F_MODE, walk.jacc ? 32'(CSR_MODE_JACC) : 32'(CSR_MODE_SPMV));
    check_field(name, CSR_F_RP_BASE, 32'(walk.rp_base));
    check_field(name, CSR_F_COL_BASE, 32'(walk.col_base));
    check_field(name, CSR_F_VAL_BASE, 32'(walk.val_base));
    check_field(name, CSR_F_FIRST, 32'(walk.first));
    check_field(name, CSR_F_END, 32'(walk.end_row));
    for (int q = 0; q < 3; q++) begin
      check_field(name, 5'(CSR_F_POS_IDX + q), 32'(expected_pos[q]));
    end
    repeat (below(30)) @(negedge clk);
    hold = 1'b0;
    resumes_left = saved_resumes;
    checking = 1'b1;
    switches_done++;
  endtask

  task automatic context_walk(bit jacc, int unsigned style);
    random_walk(jacc, 20 + below(200), style);
    if (chance(20)) begin
      inject_fault();
    end
    random_paces();
    start_walk();
    for (int i = 0; i < 1 + int'(below(3)); i++) begin
      repeat (below(i == 0 ? 40 : 400)) @(negedge clk);
      switch_walk(jacc ? "JACC walk with a switch" : "SpMV walk with a switch");
    end
    finish_walk(jacc ? "JACC walk with a switch" : "SpMV walk with a switch");
    walks_done++;
    jacc_walks += jacc;
    error_walks += ref_error;
  endtask

  // RATE FIGURES
  // Queues popped whenever they hold an entry, with every bank free, or with
  // a fixed-path access on nine banks every cycle as JACC readout stores do.
  real         spmv_rate;
  real         jacc_rate;
  real         jacc_store_rate;

  task automatic measure_spmv();
    longint start;
    random_walk(0, 600, 1);
    pace      = '{default: 100};
    resumes_left = 0;
    grant_pct = 100;
    store_pct = 0;
    start_walk();
    start = cycle;
    while (exp_pos[0] != ref_idx.size() || exp_pos[1] != ref_val.size() || exp_pos[2] != ref_row.size()) begin
      @(negedge clk);
    end
    spmv_rate = real'(ref_idx.size()) / real'(cycle - start);
    $display("tb_pds_csr: SpMV rate %0.3f chunks per cycle (%0.2f cycles a chunk, %0d chunks, %0d nonzeros)",
             spmv_rate, 1.0 / spmv_rate, ref_idx.size(), ref_nz);
    finish_walk("SpMV rate");
  endtask

  task automatic measure_jacc(bit stores, output real rate);
    longint start;
    random_walk(1, 150, 4);
    pace      = '{default: 100};
    resumes_left = 0;
    jrow_pace = 100;
    add_pace  = 100;
    grant_pct = 100;
    store_pct = stores ? 100 : 0;
    start_walk();
    start = cycle;
    while (jrows_taken != ref_jrow.size()) begin
      @(negedge clk);
    end
    rate = real'(ref_jrow.size()) / real'(cycle - start);
    $display("tb_pds_csr: JACC rate %0.3f rows per cycle (%0d rows, %0d blocks, %0d cycles, %s)",
             rate, ref_jrow.size(), ref_blocks.size(), cycle - start,
             stores ? "nine banks held every cycle" : "every bank free");
    finish_walk("JACC rate");
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    errors         = 0;
    reads          = 0;
    line_waits     = 0;
    read_q         = '0;
    data_q         = '0;
    line.sched_ops    = '0;
    line.sched_retire = 1'b0;
    resume         = 1'b0;
    ctx_req        = '0;
    hold           = 1'b0;
    stopped        = 1'b0;
    stops_done     = 0;
    walk_id        = 0;
    add_pace       = 100;
    jblocks_added  = 0;
    drop_request   = 1'b0;
    rows_dropped   = 0;
    switch_drops   = 0;
    switches_done  = 0;
    quiet_max      = 0;
    idle_checks    = 0;
    idle_images    = 0;
    fence_walks    = 0;
    scribbling     = 1'b0;
    scribbles      = 0;
    manual_pop     = '{default: 1'b0};
    switch_clears  = 0;
    switch_disturbs = 0;
    switch_mid_row  = 0;
    last_jend       = 1'b0;
    resumes_left   = 0;
    resumes_done   = 0;
    walks_done     = 0;
    error_walks    = 0;
    jacc_walks     = 0;
    ahead_runs     = 0;
    chunks_checked = 0;
    lanes_checked  = 0;
    checking       = 1'b0;
    pace           = '{default: 100};
    jrow_pace      = 100;
    grant_pct      = 100;
    store_pct      = 0;
    cfg.wr_en      = 1'b0;
    cfg.wr_group   = '0;
    cfg.wr_field   = '0;
    cfg.wr_data    = '0;
    cfg.wr_tag     = '0;
    cfg.rd_group   = '0;
    cfg.rd_field   = '0;
    fill_memory();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    check_idle_image("image after reset");
    idle_pops("pops after reset");
    measure_spmv();
    measure_jacc(1'b0, jacc_rate);
    measure_jacc(1'b1, jacc_store_rate);

    spmv_walk("one-nonzero rows", 200, 2);
    spmv_walk("long rows", 60, 3);
    spmv_walk("empty walk", 0, 0);
    end_of_memory(0, 0);
    end_of_memory(0, 1);
    end_of_memory(1, 1);
    for (int f = 0; f < 5; f++) begin
      error_walk(0, fault_e'(f));
      error_walk(1, fault_e'(f == 1 ? 0 : f));
    end
    for (int i = 0; i < int'(JACC_WALKS); i++) begin
      jacc_walk(i % 5);
    end
    for (int i = 0; i < 4; i++) begin
      restart_walk(i % 2 == 1);
      reset_in_walk();
    end
    for (int i = 0; i < 2 * int'(CONTEXT_WALKS); i++) begin
      context_walk(i % 2 == 1, below(5));
    end
    for (int i = 0; i < 8; i++) begin
      fence_walk();
      read_only_walk();
    end
    for (int i = 0; i < int'(RANDOM_WALKS); i++) begin
      spmv_walk("random walk", 1 + below(250), below(5));
      if (i % 10 == 0) begin
        fill_memory();
      end
    end

    $display("tb_pds_csr: %0d walks (%0d JACC, %0d with error, %0d run-ahead, %0d resumes), %0d chunks and %0d lanes checked, %0d reads",
             walks_done, jacc_walks, error_walks, ahead_runs, resumes_done, chunks_checked, lanes_checked, reads);
    $display("tb_pds_csr: %0d context switches (%0d onto a cleared walk, %0d after another walk, %0d inside a row), quiet at most %0d cycles after a hold",
             switches_done, switch_clears, switch_disturbs, switch_mid_row, quiet_max);
    $display("tb_pds_csr: %0d switches dropped %0d JACC rows in flight", switch_drops, rows_dropped);
    $display("tb_pds_csr: %0d bank words read, %0d bank refusals, %0d stops dropping lines, %0d fenced walks, %0d bytes written beside walks, %0d idle pop checks, %0d idle images",
             reads, line_waits, stops_done, fence_walks, scribbles, idle_checks, idle_images);
    if (walks_done < 100 || error_walks < 20 || jacc_walks < 20 || chunks_checked < 5000 || resumes_done < 20
        || switches_done < 2 * CONTEXT_WALKS || switch_clears < 4 || switch_disturbs < 4
        || switch_mid_row < 4 || switch_drops < 4 || fence_walks < 8 || stops_done < 4 || scribbles < 1000 || idle_checks < 3 || idle_images < 9 || line_waits < 1000) begin
      errors++;
      $error("traffic too thin to judge the CSR walk");
    end
    if (spmv_rate < 1.0 / 5.3) begin
      $display("tb_pds_csr: SpMV rate below one chunk per 5.3 cycles");
      errors++;
    end
    if (jacc_rate < 0.95 || jacc_store_rate < 0.95) begin
      $display("tb_pds_csr: JACC rate below 0.95 rows per cycle");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
    end
  end

endmodule
