// Unit testbench for fetch and decode together: preemption, loop state over the context bus and resume.
module tb_pds_front;
  import pds_pkg::*;

  localparam int unsigned BANK_WORDS = 8192;
  localparam int unsigned WATCHDOG   = 2000000;
  localparam int unsigned MAX_PATH   = 3000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  logic        fetch_run;
  logic        fetch_slot;
  logic        loop_set;
  logic [1:0]  loop_set_level;
  loop_state_t loop_set_state;
  logic [3:0]  dma_busy;
  ctx_req_t    ctx_req;
  ctx_row_t    ctx_rdata;
  logic [2:0]  csr_pop;
  logic        csr_pop_late;

  pds_bundle_if      bundle ();
  pds_progwr_if      progwr ();
  pds_sissue_if      sissue ();
  pds_vissue_if      vissue_ls ();
  pds_vissue_if      vissue_fma ();
  pds_vissue_if      vissue_alu ();
  pds_vrf_rd_if      vrf_rd ();
  pds_lsu_status_if  lsu_status ();
  pds_runctl_if      run ();
  pds_trace_if       trace ();
  pds_jacc_status_if jacc_status ();

  pds_fetch u_fetch (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .bundle           (bundle.fetch),
    .progwr           (progwr.fetch),
    .run_i            (fetch_run),
    .slot_i           (fetch_slot),
    .loop_set_i       (loop_set),
    .loop_set_level_i (loop_set_level),
    .loop_set_state_i (loop_set_state)
  );

  pds_decode u_decode (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .bundle           (bundle.decode),
    .sissue           (sissue.decode),
    .vissue_ls        (vissue_ls.decode),
    .vissue_fma       (vissue_fma.decode),
    .vissue_alu       (vissue_alu.decode),
    .vrf_rd           (vrf_rd.decode),
    .lsu_status       (lsu_status.decode),
    .run              (run.core),
    .trace            (trace.decode),
    .jacc_status      (jacc_status.decode),
    .dma_busy_i       (dma_busy),
    .agu_busy_i       (4'd0),
    .rmode_i          (RM_RNE),
    .commit_applied_i (1'b0),
    .csr_ready_i      (3'b111),
    .walk_running_i   (1'b0),
    .jacc_rows_i      (1'b0),
    .csr_pop_o        (csr_pop),
    .csr_pop_late_o   (csr_pop_late),
    .fetch_run_o      (fetch_run),
    .fetch_slot_o     (fetch_slot),
    .loop_set_o       (loop_set),
    .loop_set_level_o (loop_set_level),
    .loop_set_state_o (loop_set_state),
    .ctx_req_i        (ctx_req),
    .ctx_rdata_o      (ctx_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // QUIET UNITS
  assign lsu_status.gather_busy  = '0;
  assign lsu_status.gather_vd    = '0;
  assign lsu_status.sched_leave       = '0;
  assign lsu_status.sched_window_full = 1'b0;
  assign lsu_status.sched_queue_full  = 1'b0;
  assign lsu_status.sched_empty       = 1'b1;
  assign lsu_status.sched_retire      = 1'b0;
  assign lsu_status.age_hold     = 1'b0;
  assign jacc_status.closing     = 1'b0;
  assign jacc_status.open_walk   = 1'b0;
  assign jacc_status.row_hold    = 1'b0;

  // JACC STATUS
  // Blocks closed by jacc.swap and not yet released by a jacc.rd of part 3,
  // taken in the register-read cycle as JACC takes them, with no row pipeline.
  int unsigned jacc_blocks_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      jacc_blocks_q <= 0;
    end else if (vissue_alu.op.valid && vissue_alu.op.op == A_JACCSWAP) begin
      jacc_blocks_q <= jacc_blocks_q + 1;
    end else if (vissue_alu.op.valid && vissue_alu.op.op == A_JACCRD && vissue_alu.op.sub[1:0] == 2'd3
                 && jacc_blocks_q != 0) begin
      jacc_blocks_q <= jacc_blocks_q - 1;
    end
  end

  assign jacc_status.ro_full = jacc_blocks_q != 0;
  assign jacc_status.blocks  = 2'((jacc_blocks_q > 3) ? 3 : jacc_blocks_q);
  assign jacc_status.ro_last = 2'd3;
  assign jacc_status.ahead   = 3'((jacc_blocks_q > 4) ? 4 : jacc_blocks_q);

  // S0 RESOLUTION
  // Every guard in these programs is p0, so each S0 op goes ahead. Loop
  // fields are taken from the syllable as the scalar slot does.
  sop_t s0;

  assign s0 = sissue.s0;
  assign sissue.br_valid   = 1'b0;
  assign sissue.br_target  = '0;
  assign sissue.loop_valid = s0.valid && s0.op == S_LOOPI;
  assign sissue.loop_level = s0.rd[4:3];
  assign sissue.loop_count = s0.has_ext ? s0.imm : XLEN'({s0.rd[2:0], s0.rs1[4:3]});
  assign sissue.loop_start = s0.next_pc;
  assign sissue.loop_end   = s0.pc + pc_t'({s0.rs1[2:0], s0.rs2, s0.aux});
  assign sissue.done       = s0.valid && s0.op == S_DONE;
  assign sissue.commit     = 1'b0;

  // ---------------------------------------------------------------------------
  // RANDOM SOURCE
  // ---------------------------------------------------------------------------
  logic [31:0] rng_state;

  function automatic logic [31:0] draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned pick(input int unsigned lo, input int unsigned hi);
    return lo + draw() % (hi - lo + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // PROGRAMS
  // ---------------------------------------------------------------------------
  typedef enum {
    B_PLAIN,
    B_LOOP,
    B_DONE
  } kind_e;

  typedef struct {
    int unsigned pc;
    int unsigned nwords;
    kind_e       kind;
    int unsigned level;
    int unsigned count;
    int unsigned last_pc;
    logic [31:0] words [MAX_BUNDLE_WORDS];
  } bundle_t;

  typedef struct {
    bundle_t     bundles [$];
    int unsigned by_pc [int unsigned];
    int unsigned entry;
    logic        bank;
  } program_t;

  function automatic logic [31:0] syllable(input logic last, input slot_e slot, input opcode_t op,
                                           input logic [20:0] args);
    return {last, 1'b0, slot, op, args};
  endfunction

  // A plain bundle of S0, S1 and FMA ops, with a dma.wait in S0 now and then
  function automatic bundle_t plain_bundle(input int unsigned pc);
    bundle_t     b;
    logic [31:0] syl [$];
    b.pc    = pc;
    b.kind  = B_PLAIN;
    b.level = 0;
    b.count = 0;
    b.last_pc = 0;
    if (pick(0, 5) == 0) begin
      syl.push_back(syllable(1'b0, SLOT_S0, S_DMAWAIT, {4'd0, 5'(pick(1, 15)), 10'd0, 2'(pick(0, 3))}));
    end else if (pick(0, 1) == 0) begin
      syl.push_back(syllable(1'b0, SLOT_S0, S_ADDI, {4'd0, 5'(pick(1, 15)), 5'(pick(0, 31)), 7'(draw())}));
    end
    if (pick(0, 2) == 0) begin
      syl.push_back(syllable(1'b0, SLOT_S1, S_ADDI, {4'd0, 5'(pick(16, 31)), 5'(pick(0, 31)), 7'(draw())}));
    end
    if (pick(0, 1) == 0 || syl.size() == 0) begin
      syl.push_back(syllable(1'b0, SLOT_FMA, F_FMA_H, {3'd0, 5'(draw()), 5'(draw()), 5'(draw()), 3'd0}));
    end
    syl[syl.size() - 1][SYL_END_BIT] = 1'b1;
    b.nwords = syl.size();
    foreach (syl[i]) b.words[i] = syl[i];
    return b;
  endfunction

  int unsigned gen_pc;

  task automatic push(inout program_t p, input bundle_t b);
    p.bundles.push_back(b);
    p.by_pc[b.pc] = p.bundles.size() - 1;
    gen_pc += b.nwords;
  endtask

  // A block of plain bundles and loops. Each loop body ends with a plain
  // bundle or with an inner loop, so nested levels may share their last
  // bundle. used holds the levels of the loops around the block.
  task automatic gen_block(inout program_t p, input int unsigned depth, input logic [2:0] used,
                           input int unsigned items);
    for (int unsigned n = 0; n < items; n++) begin
      logic body_last;
      body_last = (n == items - 1);
      if (depth < 3 && used != 3'b111 && pick(0, 3) == 0 && !(body_last && depth == 0)) begin
        bundle_t     loop;
        int unsigned index;
        int unsigned level;
        do begin
          level = pick(0, 2);
        end while (used[level]);
        loop.pc      = gen_pc;
        loop.kind    = B_LOOP;
        loop.level   = level;
        loop.count   = (pick(0, 5) == 0) ? 0 : pick(1, depth == 0 ? 4 : 3);
        loop.nwords  = 1;
        push(p, loop);
        index = p.bundles.size() - 1;
        gen_block(p, depth + 1, used | (3'b001 << level), pick(1, 5));
        p.bundles[index].last_pc = p.bundles[p.bundles.size() - 1].pc;
        p.bundles[index].words[0] = syllable(1'b1, SLOT_S0, S_LOOPI,
                                             {4'd0, 2'(level), 5'(p.bundles[index].count),
                                              10'(p.bundles[index].last_pc - loop.pc)});
      end else begin
        push(p, plain_bundle(gen_pc));
      end
    end
  endtask

  task automatic gen_program(output program_t p, input logic bank, input int unsigned entry);
    bundle_t b;
    p.bundles.delete();
    p.by_pc.delete();
    p.entry = entry;
    p.bank  = bank;
    gen_pc  = entry;
    gen_block(p, 0, 3'b000, pick(8, 20));
    b = plain_bundle(gen_pc);
    b.kind = B_DONE;
    b.nwords = 1;
    b.words[0] = syllable(1'b1, SLOT_S0, S_DONE, '0);
    push(p, b);
    for (int i = 0; i < 12; i++) begin
      push(p, plain_bundle(gen_pc));
    end
  endtask

  // HOST PORT
  task automatic host_write(input logic bank, input int unsigned addr, input logic [31:0] data);
    progwr.req   <= 1'b1;
    progwr.we    <= 1'b1;
    progwr.bank  <= bank;
    progwr.addr  <= pc_t'(addr);
    progwr.wdata <= data;
    do begin
      @(posedge clk);
    end while (!progwr.ack);
    progwr.req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic load_program(input program_t p);
    foreach (p.bundles[i]) begin
      for (int unsigned w = 0; w < p.bundles[i].nwords; w++) begin
        host_write(p.bank, (p.bundles[i].pc + w) % BANK_WORDS, p.bundles[i].words[w]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // ARCHITECTURAL PATH
  // ---------------------------------------------------------------------------
  // The bundles a kernel issues from its entry, by the loop rules of the
  // specification, each with the loop state in force before it. The done
  // bundle is the last step.
  typedef struct {
    int unsigned                 pc;
    loop_state_t [NUM_LOOPS-1:0] loops;
  } step_t;

  task automatic walk(input program_t p, output step_t path [$]);
    loop_state_t [NUM_LOOPS-1:0] loops;
    int unsigned pc;
    path.delete();
    loops = '0;
    pc = p.entry;
    while (path.size() < MAX_PATH) begin
      bundle_t     b;
      int unsigned next;
      logic        back;
      b = p.bundles[p.by_pc[pc]];
      path.push_back('{pc, loops});
      if (b.kind == B_DONE) break;
      next = pc + b.nwords;
      if (b.kind == B_LOOP) begin
        loops[b.level].active = b.count != 0;
        loops[b.level].start  = pc_t'(next);
        loops[b.level].last   = pc_t'(b.last_pc);
        loops[b.level].count  = b.count;
        if (b.count == 0) begin
          next = b.last_pc + p.bundles[p.by_pc[b.last_pc]].nwords;
        end
      end else begin
        back = 1'b0;
        for (int k = 0; k < NUM_LOOPS; k++) begin
          if (!back && loops[k].active && 32'(loops[k].last) == pc) begin
            if (loops[k].count > 1) begin
              back = 1'b1;
              next = 32'(loops[k].start);
              loops[k].count--;
            end else begin
              loops[k].active = 1'b0;
            end
          end
        end
      end
      pc = next;
    end
  endtask

  // ---------------------------------------------------------------------------
  // ISSUE CHECK
  // ---------------------------------------------------------------------------
  step_t       path [$];
  int unsigned position;
  logic        checking;
  int unsigned errors;
  int unsigned issued;
  int unsigned done_seen;
  int unsigned preempted_seen;
  int unsigned halted_seen;
  int unsigned bp_seen;
  int unsigned fault_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (trace.issue) begin
        issued++;
        if (!checking) begin
          errors++;
          $error("bundle at pc %0d issued outside a checked run", trace.issue_pc);
        end else if (position >= path.size()) begin
          errors++;
          $error("bundle at pc %0d issued past the end of the path", trace.issue_pc);
        end else begin
          if (32'(trace.issue_pc) != path[position].pc) begin
            errors++;
            $error("issue %0d: pc %0d, expected %0d", position, trace.issue_pc, path[position].pc);
          end
          position++;
        end
      end
      if (run.done)      done_seen++;
      if (run.preempted) preempted_seen++;
      if (run.halted)    halted_seen++;
      if (run.bp_hit)    bp_seen++;
      if (run.fault) begin
        fault_seen++;
        errors++;
        $error("fault %0d at pc %0d", run.fault_cause, run.fault_pc);
      end
    end
  end

  // INTERLOCK SOURCE
  // Each channel is busy in bursts, so dma.wait bundles wait now and then.
  int unsigned busy_percent;

  always @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      if (dma_busy[c]) begin
        dma_busy[c] <= pick(1, 100) > 8;
      end else begin
        dma_busy[c] <= pick(1, 100) <= busy_percent;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONTEXT BUS
  // ---------------------------------------------------------------------------
  localparam int unsigned LOOP_COUNT_LSB  = 0;
  localparam int unsigned LOOP_START_LSB  = 32;
  localparam int unsigned LOOP_LAST_LSB   = 48;
  localparam int unsigned LOOP_ACTIVE_BIT = 64;

  function automatic ctx_row_t pack_loops(input loop_state_t [NUM_LOOPS-1:0] loops);
    ctx_row_t row;
    row = '0;
    for (int l = 0; l < NUM_LOOPS; l++) begin
      row[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_COUNT_LSB +: XLEN] = loops[l].count;
      row[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_START_LSB +: PC_W] = loops[l].start;
      row[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_LAST_LSB +: PC_W]  = loops[l].last;
      row[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_ACTIVE_BIT]        = loops[l].active;
    end
    return row;
  endfunction

  // Only the fields of an active level are architectural.
  function automatic ctx_row_t loop_mask(input loop_state_t [NUM_LOOPS-1:0] loops);
    loop_state_t [NUM_LOOPS-1:0] ones;
    for (int l = 0; l < NUM_LOOPS; l++) begin
      ones[l] = '1;
      if (!loops[l].active) begin
        ones[l] = '0;
        ones[l].active = 1'b1;
      end
    end
    return pack_loops(ones);
  endfunction

  int unsigned ctx_rows;

  task automatic ctx_read(input ctx_ridx_t row, output ctx_row_t data);
    ctx_req.rd  <= 1'b1;
    ctx_req.row <= row;
    @(posedge clk);
    ctx_req.rd  <= 1'b0;
    ctx_req.row <= '0;
    #1;
    if (ctx_rdata !== '0) begin
      errors++;
      $error("row %0d: data one cycle after the read", row);
    end
    @(posedge clk);
    #1;
    data = ctx_rdata;
    @(posedge clk);
    #1;
    if (ctx_rdata !== '0) begin
      errors++;
      $error("row %0d: data held past its cycle", row);
    end
    ctx_rows++;
  endtask

  task automatic ctx_write(input ctx_ridx_t row, input ctx_row_t data);
    ctx_req.wr   <= 1'b1;
    ctx_req.row  <= row;
    ctx_req.data <= data;
    @(posedge clk);
    ctx_req.wr   <= 1'b0;
    ctx_req.row  <= '0;
    ctx_req.data <= '0;
  endtask

  task automatic ctx_clear();
    ctx_req.clear <= 1'b1;
    @(posedge clk);
    ctx_req.clear <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // KERNEL CONTROL
  // ---------------------------------------------------------------------------
  task automatic start_kernel(input logic slot, input int unsigned pc, input logic resume);
    run.start        <= 1'b1;
    run.start_slot   <= slot;
    run.start_pc     <= pc_t'(pc);
    run.start_resume <= resume;
    @(posedge clk);
    run.start        <= 1'b0;
    run.start_resume <= 1'b0;
  endtask

  // Waits for the kernel to end. Returns 1 on done and 0 on preempted.
  task automatic wait_end(input string what, output logic finished);
    int unsigned cycles;
    int unsigned done_before;
    int unsigned preempted_before;
    done_before      = done_seen;
    preempted_before = preempted_seen;
    cycles = 0;
    finished = 1'b0;
    while (done_seen == done_before && preempted_seen == preempted_before) begin
      @(posedge clk);
      #1;
      cycles++;
      if (cycles > 50000) begin
        errors++;
        $error("%s: kernel never ended", what);
        return;
      end
    end
    finished = done_seen != done_before;
    if (done_seen != done_before && preempted_seen != preempted_before) begin
      errors++;
      $error("%s: done and preempted both reported", what);
    end
  endtask

  // STOP CHECK
  // After preempted the core is idle, PC is the next bundle of the path and
  // the loop state read over the bus is the state in force before it.
  task automatic check_stop(input string what, output ctx_row_t image, output int unsigned pc);
    ctx_row_t row;
    if (run.running || run.halted) begin
      errors++;
      $error("%s: running %b halted %b after preempted", what, run.running, run.halted);
    end
    if (position >= path.size()) begin
      errors++;
      $error("%s: preempted after the whole path issued", what);
      image = '0;
      pc = 0;
      return;
    end
    if (32'(run.pc) != path[position].pc) begin
      errors++;
      $error("%s: stopped with pc %0d, next bundle of the path is %0d", what, run.pc, path[position].pc);
    end
    ctx_read(CTX_ROW_CORE, row);
    if ((row & loop_mask(path[position].loops))
        !== (pack_loops(path[position].loops) & loop_mask(path[position].loops))) begin
      errors++;
      $error("%s: loop bits of the core row %h, expected %h", what,
             row[CTX_CORE_LOOP_LSB +: NUM_LOOPS*CTX_CORE_LOOP_W],
             pack_loops(path[position].loops)[CTX_CORE_LOOP_LSB +: NUM_LOOPS*CTX_CORE_LOOP_W]);
    end
    if ((row & ~pack_loops('1)) !== '0) begin
      errors++;
      $error("%s: decode drives core row bits outside the loop fields", what);
    end
    image = row;
    pc = 32'(run.pc);
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------------
  int unsigned stops;
  int unsigned stops_in_loop;
  int unsigned stops_waiting;
  int unsigned halt_collisions;
  int unsigned bp_collisions;
  int unsigned done_races;
  int unsigned clears;
  int unsigned other_kernels;
  int unsigned kernels;

  program_t programs [2];

  // Runs program slot from its entry with preemptions at random times. In
  // between, the other program runs fresh to its end or the bus clears the
  // loop state, and then the preempted kernel resumes from its image.
  task automatic run_with_preemptions(input logic slot, input int unsigned switches);
    ctx_row_t    image;
    int unsigned resume_pc;
    logic        finished;
    logic        fresh;
    step_t       kept_path [$];
    int unsigned kept_position;
    int unsigned done_mark;

    walk(programs[slot], path);
    position = 0;
    checking = 1'b1;
    fresh    = 1'b1;
    resume_pc = programs[slot].entry;
    for (int unsigned n = 0; n <= switches; n++) begin
      int unsigned mode;
      int unsigned wait_cycles;
      logic        waiting;

      if (fresh) begin
        start_kernel(slot, programs[slot].entry, 1'b0);
        fresh = 1'b0;
      end else begin
        start_kernel(slot, resume_pc, 1'b1);
      end

      if (n == switches) begin
        wait_end("last run", finished);
        if (!finished) begin
          errors++;
          $error("kernel preempted with no request");
        end
        break;
      end

      // REQUEST
      mode = pick(0, 9);
      wait_cycles = pick(1, 60);
      done_mark = done_seen;
      repeat (wait_cycles) @(posedge clk);
      if (position >= path.size()) begin
        if (done_seen == done_mark) begin
          wait_end("ran out", finished);
        end
        break;
      end
      #1;
      waiting = u_decode.consider && u_decode.on_path && u_decode.interlock;
      run.preempt_req <= 1'b1;
      if (mode == 0) begin
        run.halt_req <= 1'b1;
        halt_collisions++;
      end
      if (mode == 1) begin
        run.bp_en[0] <= 1'b1;
        run.bp_pc[0] <= pc_t'(path[position].pc);
        bp_collisions++;
      end
      wait_end("preemption", finished);
      run.preempt_req <= 1'b0;
      run.halt_req    <= 1'b0;
      run.bp_en       <= '0;
      if (finished) begin
        break;
      end
      stops++;
      stops_waiting += waiting;
      if (path[position].loops[0].active || path[position].loops[1].active
          || path[position].loops[2].active) begin
        stops_in_loop++;
      end
      check_stop("preemption", image, resume_pc);
      repeat (pick(1, 5)) @(posedge clk);

      // SWITCH
      kept_path     = path;
      kept_position = position;
      if (pick(0, 1) == 0) begin
        ctx_clear();
        clears++;
        begin
          ctx_row_t row;
          ctx_read(CTX_ROW_CORE, row);
          if (row !== '0) begin
            errors++;
            $error("loop state not cleared by the bus clear");
          end
        end
      end else begin
        walk(programs[!slot], path);
        position = 0;
        start_kernel(!slot, programs[!slot].entry, 1'b0);
        wait_end("other kernel", finished);
        if (!finished || position != path.size()) begin
          errors++;
          $error("other kernel ended after %0d of %0d bundles", position, path.size());
        end
        other_kernels++;
      end
      path     = kept_path;
      position = kept_position;
      ctx_write(CTX_ROW_CORE, image);
      repeat (4) @(posedge clk);
    end
    if (position != path.size()) begin
      errors++;
      $error("kernel ended after %0d of %0d bundles", position, path.size());
    end
    checking = 1'b0;
    kernels++;
  endtask

  // A request raised in the cycle after done issues must leave the kernel to
  // end as done.
  task automatic done_race(input logic slot);
    logic finished;
    walk(programs[slot], path);
    position = 0;
    checking = 1'b1;
    start_kernel(slot, programs[slot].entry, 1'b0);
    // The monitor counts the done bundle at the edge that ends its issue
    // cycle, so the request comes in the cycle that resolves the done.
    do begin
      @(posedge clk);
      #1;
    end while (position != path.size());
    run.preempt_req <= 1'b1;
    wait_end("done race", finished);
    run.preempt_req <= 1'b0;
    if (!finished) begin
      errors++;
      $error("kernel whose done had issued was preempted");
    end
    if (position != path.size()) begin
      errors++;
      $error("done race: %0d of %0d bundles", position, path.size());
    end
    checking = 1'b0;
    done_races++;
    repeat (3) @(posedge clk);
  endtask

  // JACC ROW-OP HOLD
  // A kernel feeds three blocks with jacc.row and jacc.swap and then a row of a
  // fourth. That row must wait in decode, with the third swap still on its way
  // to JACC when it comes, and a preemption must stop the kernel before it.
  // A second kernel then reads out the last part of a block ahead of each
  // row, and every bundle must issue in the cycle after the one before.
  int unsigned jacc_issue_cycle [$];
  int unsigned cycle_count;
  logic        jacc_timing;

  always @(posedge clk) begin
    cycle_count++;
    if (rst_n && trace.issue && jacc_timing) begin
      jacc_issue_cycle.push_back(cycle_count);
    end
  end

  function automatic bundle_t jacc_bundle(input int unsigned pc, input opcode_t op, input logic [2:0] sub);
    bundle_t b;
    b.pc       = pc;
    b.kind     = B_PLAIN;
    b.level    = 0;
    b.count    = 0;
    b.last_pc  = 0;
    b.nwords   = 1;
    b.words[0] = syllable(1'b1, SLOT_ALU, op, {3'd0, 5'd1, 5'd2, 5'd0, sub});
    return b;
  endfunction

  task automatic jacc_program(output program_t p, input logic bank, input int unsigned entry,
                              input opcode_t ops [$], input logic [2:0] subs [$]);
    bundle_t b;
    p.bundles.delete();
    p.by_pc.delete();
    p.entry = entry;
    p.bank  = bank;
    gen_pc  = entry;
    foreach (ops[i]) push(p, jacc_bundle(gen_pc, ops[i], subs[i]));
    b = plain_bundle(gen_pc);
    b.kind = B_DONE;
    b.nwords = 1;
    b.words[0] = syllable(1'b1, SLOT_S0, S_DONE, '0);
    push(p, b);
    for (int i = 0; i < 12; i++) begin
      push(p, plain_bundle(gen_pc));
    end
  endtask

  task automatic jacc_hold_case();
    program_t    feed;
    program_t    read;
    ctx_row_t    image;
    int unsigned stop_pc;
    logic        finished;
    opcode_t     ops [$];
    logic [2:0]  subs [$];

    for (int block = 0; block < 3; block++) begin
      ops.push_back(A_JACCROW);
      ops.push_back(A_JACCSWAP);
    end
    ops.push_back(A_JACCROW);
    foreach (ops[i]) subs.push_back(3'd0);
    jacc_program(feed, 1'b0, 100, ops, subs);
    ops.delete();
    subs.delete();
    for (int block = 0; block < 2; block++) begin
      ops.push_back(A_JACCRD);
      subs.push_back(3'd3);
      ops.push_back(A_JACCROW);
      subs.push_back(3'd0);
      if (block == 0) begin
        ops.push_back(A_JACCSWAP);
        subs.push_back(3'd0);
      end
    end
    jacc_program(read, 1'b1, 300, ops, subs);
    load_program(feed);
    load_program(read);
    busy_percent = 0;

    walk(feed, path);
    position = 0;
    checking = 1'b1;
    start_kernel(1'b0, feed.entry, 1'b0);
    repeat (40) @(posedge clk);
    #1;
    if (position != 6) begin
      errors++;
      $error("jacc hold: %0d bundles issued, expected the 6 before the row of the fourth block", position);
    end
    run.preempt_req <= 1'b1;
    wait_end("jacc hold", finished);
    run.preempt_req <= 1'b0;
    if (finished) begin
      errors++;
      $error("jacc hold: kernel ended instead of stopping before the held jacc.row");
    end else begin
      check_stop("jacc hold", image, stop_pc);
    end
    checking = 1'b0;
    repeat (4) @(posedge clk);

    walk(read, path);
    position = 0;
    checking = 1'b1;
    jacc_issue_cycle.delete();
    jacc_timing = 1'b1;
    start_kernel(1'b1, read.entry, 1'b0);
    wait_end("jacc release", finished);
    jacc_timing = 1'b0;
    checking = 1'b0;
    if (!finished || position != path.size()) begin
      errors++;
      $error("jacc release: kernel ended after %0d of %0d bundles", position, path.size());
    end else if (jacc_issue_cycle[path.size() - 1] - jacc_issue_cycle[0] != path.size() - 1) begin
      errors++;
      $error("jacc release: %0d bundles took %0d cycles from the first issue", path.size(),
             jacc_issue_cycle[path.size() - 1] - jacc_issue_cycle[0] + 1);
    end
    jacc_cases++;
    repeat (3) @(posedge clk);
  endtask

  int unsigned jacc_cases;

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h6C8E_9CF5 ^ seed;
    if (rng_state == '0) rng_state = 32'h1;

    errors = 0;
    issued = 0;
    done_seen = 0;
    preempted_seen = 0;
    halted_seen = 0;
    bp_seen = 0;
    fault_seen = 0;
    stops = 0;
    stops_in_loop = 0;
    stops_waiting = 0;
    halt_collisions = 0;
    bp_collisions = 0;
    done_races = 0;
    clears = 0;
    other_kernels = 0;
    kernels = 0;
    jacc_cases = 0;
    jacc_timing = 1'b0;
    cycle_count = 0;
    ctx_rows = 0;
    checking = 1'b0;
    position = 0;
    busy_percent = 3;

    rst_n            = 1'b0;
    dma_busy         = '0;
    ctx_req          = '0;
    run.start        = 1'b0;
    run.start_slot   = 1'b0;
    run.start_pc     = '0;
    run.halt_req     = 1'b0;
    run.resume       = 1'b0;
    run.step         = 1'b0;
    run.abort        = 1'b0;
    run.preempt_req  = 1'b0;
    run.start_resume = 1'b0;
    run.bp_en        = '0;
    run.bp_pc        = '0;
    progwr.req       = 1'b0;
    progwr.we        = 1'b0;
    progwr.bank      = 1'b0;
    progwr.addr      = '0;
    progwr.wdata     = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int round = 0; round < 16; round++) begin
      gen_program(programs[0], 1'b0, pick(0, 6000));
      gen_program(programs[1], 1'b1, pick(0, 6000));
      load_program(programs[0]);
      load_program(programs[1]);
      busy_percent = (round % 2 == 0) ? 3 : 15;
      run_with_preemptions(round[0], pick(3, 8));
      done_race(!round[0]);
    end
    jacc_hold_case();

    $display("tb_pds_front seed=%0d: %0d kernels, %0d bundles issued, %0d stops (%0d in a loop, %0d on a waiting bundle)",
             seed, kernels, issued, stops, stops_in_loop, stops_waiting);
    $display("tb_pds_front seed=%0d: %0d with a halt request, %0d with a breakpoint, %0d done races, %0d clears, %0d other kernels between",
             seed, halt_collisions, bp_collisions, done_races, clears, other_kernels);
    $display("tb_pds_front seed=%0d: %0d JACC row-op hold cases", seed, jacc_cases);

    if (halted_seen != 0 || bp_seen != 0) begin
      errors++;
      $error("halt or breakpoint reported beside a preemption (%0d halted cycles, %0d hits)",
             halted_seen, bp_seen);
    end
    if (stops < 40 || stops_in_loop < 10 || stops_waiting < 3 || clears == 0 || other_kernels == 0) begin
      errors++;
      $error("too few stops to judge preemption");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "FAIL: watchdog after %0d cycles", WATCHDOG);
  end

endmodule
