// Unit testbench for pds_fetch: random bundle programs checked against the test's own bundle list.
module tb_pds_fetch;
  import pds_pkg::*;

  localparam int unsigned BANK_WORDS = 8192;
  localparam int unsigned WATCHDOG   = 400000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  logic        run;
  logic        slot;
  logic        loop_set;
  logic [1:0]  loop_set_level;
  loop_state_t loop_set_state;

  pds_bundle_if bundle ();
  pds_progwr_if progwr ();

  pds_fetch u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .bundle           (bundle.fetch),
    .progwr           (progwr.fetch),
    .run_i            (run),
    .slot_i           (slot),
    .loop_set_i       (loop_set),
    .loop_set_level_i (loop_set_level),
    .loop_set_state_i (loop_set_state)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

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
  // PROGRAM MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned pc;
    int unsigned nwords;
    logic        too_long;
    logic [31:0] words [MAX_BUNDLE_WORDS];
  } bundle_t;

  logic [31:0] memory [NUM_KSLOTS][BANK_WORDS];
  bundle_t     listing [$];
  bundle_t     expected [$];

  // One bundle of the requested length: syllables with the end bit on the
  // last one, each optionally followed by an extension word of random bits.
  function automatic bundle_t make_bundle(input int unsigned nwords);
    bundle_t     b;
    int unsigned syllables;
    int unsigned extensions;
    int unsigned w;
    logic [6:0]  ext_after;

    // at most two extension words, none without its own syllable, five syllables at most
    extensions = pick(0, (nwords / 2 < MAX_EXT) ? nwords / 2 : MAX_EXT);
    if (nwords - extensions > NUM_SLOTS) begin
      extensions = nwords - NUM_SLOTS;
    end
    syllables = nwords - extensions;

    // which syllables carry an extension word
    ext_after = '0;
    for (int unsigned placed = 0; placed < extensions; ) begin
      int unsigned s;
      s = pick(0, syllables - 1);
      if (!ext_after[s]) begin
        ext_after[s] = 1'b1;
        placed++;
      end
    end

    b.nwords   = nwords;
    b.too_long = 1'b0;
    w = 0;
    for (int unsigned s = 0; s < syllables; s++) begin
      b.words[w] = draw();
      b.words[w][SYL_END_BIT] = (s == syllables - 1);
      b.words[w][SYL_EXT_BIT] = ext_after[s];
      w++;
      if (ext_after[s]) begin
        b.words[w] = draw();
        w++;
      end
    end
    for (int unsigned i = nwords; i < MAX_BUNDLE_WORDS; i++) begin
      b.words[i] = '0;
    end
    return b;
  endfunction

  // Builds the list from a start PC with lengths from the given mode:
  // 0 random 1..7, 7 all seven words, 8 mostly short.
  task automatic build_program(input int unsigned base, input int unsigned count,
                               input int unsigned mode);
    int unsigned pc;
    bundle_t     b;
    listing.delete();
    pc = base;
    for (int unsigned i = 0; i < count; i++) begin
      unique case (mode)
        7:       b = make_bundle(7);
        8:       b = make_bundle(pick(0, 3) == 0 ? pick(4, 7) : pick(1, 2));
        default: b = make_bundle(pick(1, 7));
      endcase
      b.pc = pc % BANK_WORDS;
      listing.push_back(b);
      pc += b.nwords;
    end
  endtask

  // ---------------------------------------------------------------------------
  // HOST PORT
  // ---------------------------------------------------------------------------
  int unsigned host_errors;

  task automatic host_access(input logic bank, input int unsigned addr, input logic we,
                             input logic [31:0] wdata, output logic [31:0] rdata);
    progwr.req   <= 1'b1;
    progwr.we    <= we;
    progwr.bank  <= bank;
    progwr.addr  <= pc_t'(addr);
    progwr.wdata <= wdata;
    do begin
      @(posedge clk);
    end while (!progwr.ack);
    rdata = progwr.rdata;
    progwr.req <= 1'b0;
    @(posedge clk);
    if (we) begin
      memory[bank][addr] = wdata;
    end
  endtask

  task automatic host_write(input logic bank, input int unsigned addr, input logic [31:0] data);
    logic [31:0] unused;
    host_access(bank, addr, 1'b1, data, unused);
  endtask

  task automatic host_read_check(input logic bank, input int unsigned addr);
    logic [31:0] data;
    host_access(bank, addr, 1'b0, '0, data);
    if (data !== memory[bank][addr]) begin
      host_errors++;
      $error("host read bank %0d word %0d: %h, expected %h", bank, addr, data, memory[bank][addr]);
    end
  endtask

  task automatic load_program(input logic bank);
    foreach (listing[i]) begin
      for (int unsigned w = 0; w < listing[i].nwords; w++) begin
        host_write(bank, (listing[i].pc + w) % BANK_WORDS, listing[i].words[w]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // DECODE SIDE AND CHECKS
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned delivered;
  int unsigned ready_percent;
  logic        checking;
  int unsigned stall_cycles;      // valid low while ready high, counted after the first bundle
  logic        seen_first;

  always @(posedge clk) begin
    if (rst_n && checking) begin
      if (seen_first && bundle.ready && !bundle.valid && expected.size() > 0) begin
        stall_cycles++;
      end
      // Bundles past the end of the list are not checked.
      if (bundle.valid && bundle.ready && !bundle.redirect) begin
        seen_first = 1'b1;
        if (expected.size() != 0) begin
          bundle_t e;
          e = expected.pop_front();
          delivered++;
          if (32'(bundle.pc) != e.pc || 32'(bundle.nwords) != e.nwords
              || bundle.too_long !== e.too_long) begin
            errors++;
            $error("bundle %0d: pc %0d nwords %0d too_long %b, expected pc %0d nwords %0d too_long %b",
                   delivered, bundle.pc, bundle.nwords, bundle.too_long, e.pc, e.nwords, e.too_long);
          end else begin
            for (int unsigned w = 0; w < e.nwords; w++) begin
              if (bundle.words[w] !== e.words[w]) begin
                errors++;
                $error("bundle %0d at pc %0d word %0d: %h, expected %h",
                       delivered, e.pc, w, bundle.words[w], e.words[w]);
              end
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    bundle.ready <= (pick(1, 100) <= ready_percent);
  end

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  task automatic redirect_to(input int unsigned pc, input loop_state_t [NUM_LOOPS-1:0] loops);
    bundle.redirect    <= 1'b1;
    bundle.redirect_pc <= pc_t'(pc);
    bundle.loop_state  <= loops;
    @(posedge clk);
    bundle.redirect    <= 1'b0;
  endtask

  task automatic wait_for_list(input string name);
    int unsigned cycles;
    $display("%t phase %s: %0d bundles to check", $time, name, expected.size());
    cycles = 0;
    while (expected.size() > 0) begin
      @(posedge clk);
      cycles++;
      if (cycles > 20000) begin
        errors++;
        $error("%s: %0d bundles never delivered", name, expected.size());
        expected.delete();
      end
    end
  endtask

  task automatic stop_fetch();
    checking <= 1'b0;
    run      <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // Runs the whole listing list from its first bundle and returns the stall count.
  task automatic run_program(input string name, input logic bank, input int unsigned ready,
                             output int unsigned stalls);
    loop_state_t [NUM_LOOPS-1:0] no_loops;
    no_loops = '0;
    expected.delete();
    foreach (listing[i]) expected.push_back(listing[i]);
    ready_percent = ready;
    stall_cycles  = 0;
    seen_first    = 1'b0;
    slot     <= bank;
    run      <= 1'b1;
    checking <= 1'b1;
    redirect_to(listing[0].pc, no_loops);
    wait_for_list(name);
    stalls = stall_cycles;
    stop_fetch();
  endtask

  // Redirects to the bundle at index target and checks that it is offered
  // in the second cycle after the redirect, whether its lines come from the
  // macros or from a loop buffer.
  task automatic check_redirect_latency(input int unsigned target, input loop_state_t [NUM_LOOPS-1:0] loops,
                                        input string what);
    int unsigned latency;
    ready_percent = 0;
    repeat (2) @(posedge clk);
    redirect_to(listing[target].pc, loops);
    #1;
    latency = 1;
    while (!bundle.valid && latency < 10) begin
      @(posedge clk);
      #1;
      latency++;
    end
    redirect_checks++;
    if (latency != 2 || 32'(bundle.pc) != listing[target].pc || 32'(bundle.nwords) != listing[target].nwords) begin
      errors++;
      $error("redirect to pc %0d (%s): bundle pc %0d nwords %0d in cycle %0d after the redirect, expected pc %0d nwords %0d in cycle 2",
             listing[target].pc, what, bundle.pc, bundle.nwords, latency, listing[target].pc, listing[target].nwords);
    end
  endtask

  // Expected sequence of a loop on level 0 from bundle first to bundle last,
  // run count times, then the bundles after it up to the end of the list.
  task automatic expect_loop(input int unsigned first, input int unsigned last,
                             input int unsigned count);
    expected.delete();
    for (int unsigned iteration = 0; iteration < count; iteration++) begin
      for (int unsigned i = first; i <= last; i++) expected.push_back(listing[i]);
    end
    for (int unsigned i = last + 1; i < listing.size(); i++) expected.push_back(listing[i]);
  endtask

  task automatic run_loop(input string name, input logic bank, input int unsigned first,
                          input int unsigned last, input int unsigned count,
                          output int unsigned stalls);
    loop_state_t [NUM_LOOPS-1:0] loops;
    loops = '0;
    loops[0].active = 1'b1;
    loops[0].start  = pc_t'(listing[first].pc);
    loops[0].last   = pc_t'(listing[last].pc);
    loops[0].count  = count;
    expect_loop(first, last, count);
    ready_percent = 100;
    stall_cycles  = 0;
    seen_first    = 1'b0;
    slot     <= bank;
    run      <= 1'b1;
    checking <= 1'b1;
    redirect_to(listing[first].pc, loops);
    wait_for_list(name);
    stalls = stall_cycles;
    stop_fetch();
  endtask

  // PATH THROUGH NESTED LOOPS
  // Bundle indices in the order the loop-end rule visits them from a start
  // bundle, each with the loop state in force before it.
  typedef struct {
    int unsigned                 index;
    loop_state_t [NUM_LOOPS-1:0] loops;
  } step_t;

  step_t path [$];

  function automatic int unsigned index_of(input int unsigned pc);
    foreach (listing[i]) begin
      if (listing[i].pc == pc) return i;
    end
    return listing.size();
  endfunction

  task automatic walk(input int unsigned first, input loop_state_t [NUM_LOOPS-1:0] start_loops);
    loop_state_t [NUM_LOOPS-1:0] loops;
    int unsigned i;
    logic        back;
    int unsigned target;
    path.delete();
    loops = start_loops;
    i = first;
    while (i < listing.size() && path.size() < 4000) begin
      path.push_back('{i, loops});
      back = 1'b0;
      target = 0;
      for (int k = 0; k < NUM_LOOPS; k++) begin
        if (!back && loops[k].active && 32'(loops[k].last) == listing[i].pc) begin
          if (loops[k].count > 1) begin
            back = 1'b1;
            target = 32'(loops[k].start);
            loops[k].count--;
          end else begin
            loops[k].active = 1'b0;
          end
        end
      end
      i = back ? index_of(target) : i + 1;
    end
  endtask

  // Runs a nested loop, both levels set up at its start, and stops fetch
  // after a random number of bundles as a switch would. Half of the time a
  // loop of another program in the other bank then runs over the same lines.
  // Fetch resumes at the next bundle with the loop state the rule gives
  // there. foreign tells whether the other program ran.
  task automatic resume_in_loop(input logic bank, output logic foreign);
    loop_state_t [NUM_LOOPS-1:0] loops;
    bundle_t     saved_listing [$];
    int unsigned first [2];
    int unsigned last [2];
    int unsigned level [2];
    int unsigned stop_at;
    int unsigned taken;
    step_t       resume;
    step_t       saved_path [$];

    build_program(pick(0, 6000), 60, pick(0, 1) == 0 ? 8 : 0);
    load_program(bank);

    // outer body, inner body inside it, on two different levels
    first[1] = pick(2, 10);
    last[1]  = first[1] + pick(3, 25);
    first[0] = pick(first[1], last[1]);
    last[0]  = pick(first[0], last[1]);
    level[0] = pick(0, 2);
    level[1] = (level[0] + pick(1, 2)) % 3;
    loops = '0;
    for (int n = 0; n < 2; n++) begin
      loops[level[n]].active = 1'b1;
      loops[level[n]].start  = pc_t'(listing[first[n]].pc);
      loops[level[n]].last   = pc_t'(listing[last[n]].pc);
      loops[level[n]].count  = 32'(pick(2, n == 0 ? 5 : 4));
    end
    walk(first[1], loops);

    // RUN AND STOP
    expected.delete();
    foreach (path[i]) expected.push_back(listing[path[i].index]);
    stop_at       = pick(1, path.size() - 2);
    ready_percent = pick(40, 100);
    seen_first    = 1'b0;
    slot     <= bank;
    run      <= 1'b1;
    checking <= 1'b1;
    redirect_to(listing[first[1]].pc, loops);
    while (path.size() - expected.size() < stop_at) @(posedge clk);
    ready_percent = 0;
    repeat (2) @(posedge clk);
    taken = path.size() - expected.size();
    stop_fetch();
    resume = path[taken];
    saved_path = path;
    saved_listing = listing;

    // FOREIGN LINES
    // A loop of another program in the other bank starting in the same line
    // as the level being resumed, so its loop buffer points at that line.
    foreign = 1'b0;
    begin
      int unsigned start_line;
      int unsigned other_first;
      int unsigned resume_level;
      resume_level = resume.loops[level[0]].active ? level[0] : level[1];
      start_line   = 32'(resume.loops[resume_level].start) / 8;
      build_program(listing[0].pc, 60, 0);
      other_first = listing.size();
      foreach (listing[i]) begin
        if (listing[i].pc / 8 == start_line && other_first == listing.size() && i + 3 < listing.size()) begin
          other_first = i;
        end
      end
      if (other_first < listing.size() && pick(0, 1) == 0) begin
        loop_state_t [NUM_LOOPS-1:0] other;
        load_program(!bank);
        other = '0;
        other[resume_level].active = 1'b1;
        other[resume_level].start  = pc_t'(listing[other_first].pc);
        other[resume_level].last   = pc_t'(listing[other_first + 3].pc);
        other[resume_level].count  = 32'd3;
        walk(other_first, other);
        expected.delete();
        for (int i = 0; i < 12; i++) expected.push_back(listing[path[i].index]);
        ready_percent = 100;
        slot     <= !bank;
        run      <= 1'b1;
        checking <= 1'b1;
        redirect_to(listing[other_first].pc, other);
        wait_for_list("foreign loop");
        stop_fetch();
        foreign = 1'b1;
      end
    end

    // RESUME
    listing = saved_listing;
    path = saved_path;
    expected.delete();
    for (int i = taken; i < path.size(); i++) expected.push_back(listing[path[i].index]);
    ready_percent = pick(40, 100);
    slot     <= bank;
    run      <= 1'b1;
    checking <= 1'b1;
    redirect_to(listing[resume.index].pc, resume.loops);
    wait_for_list("resume in a loop");
    stop_fetch();
  endtask

  int unsigned seed;
  int unsigned stalls;
  int unsigned loop_stalls_small;
  int unsigned loop_stalls_large;
  int unsigned straddles;
  int unsigned phases;
  int unsigned redirect_checks;
  int unsigned resumes;
  int unsigned foreign_resumes;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h2545_F491 ^ seed;
    if (rng_state == '0) rng_state = 32'h1;

    errors      = 0;
    host_errors = 0;
    delivered   = 0;
    phases      = 0;
    checking    = 1'b0;
    ready_percent = 0;

    rst_n           = 1'b0;
    run             = 1'b0;
    slot            = 1'b0;
    loop_set        = 1'b0;
    loop_set_level  = '0;
    loop_set_state  = '0;
    bundle.redirect    = 1'b0;
    bundle.redirect_pc = '0;
    bundle.loop_state  = '0;
    progwr.req   = 1'b0;
    progwr.we    = 1'b0;
    progwr.bank  = 1'b0;
    progwr.addr  = '0;
    progwr.wdata = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Both banks start as one-word bundles, so fetch past a list reads known words.
    for (int b = 0; b < NUM_KSLOTS; b++) begin
      for (int unsigned w = 0; w < BANK_WORDS; w++) begin
        host_write(b[0], w, 32'h8000_0000 | (draw() & 32'h3FFF_FFFF));
      end
    end

    // SEVEN-WORD BUNDLES, DECODE ALWAYS READY
    build_program(pick(0, 7) + 8 * pick(0, 100), 300, 7);
    load_program(1'b0);
    run_program("seven-word", 1'b0, 100, stalls);
    phases++;
    if (stalls != 0) begin
      errors++;
      $error("seven-word bundles: %0d cycles without a bundle while decode was ready", stalls);
    end

    // RANDOM LENGTHS, DECODE ALWAYS READY, BANK 1 NEAR THE END OF THE BANK
    build_program(BANK_WORDS - 900 + pick(0, 7), 200, 0);
    load_program(1'b1);
    straddles = 0;
    foreach (listing[i]) begin
      if ((listing[i].pc % 8) + listing[i].nwords > 8) straddles++;
    end
    run_program("random lengths", 1'b1, 100, stalls);
    phases++;
    if (stalls != 0) begin
      errors++;
      $error("random lengths: %0d cycles without a bundle while decode was ready", stalls);
    end
    if (straddles == 0) begin
      errors++;
      $error("no bundle straddled a line");
    end

    // RANDOM READY
    for (int r = 0; r < 4; r++) begin
      build_program(pick(0, 6000), 250, (r == 3) ? 8 : 0);
      load_program(r[0]);
      run_program("random ready", r[0], pick(20, 90), stalls);
      phases++;
    end

    // REDIRECT TO A BUNDLE IN THE MIDDLE
    begin
      loop_state_t [NUM_LOOPS-1:0] no_loops;
      int unsigned target;
      no_loops = '0;
      build_program(pick(0, 6000), 120, 0);
      load_program(1'b0);
      expected.delete();
      foreach (listing[i]) expected.push_back(listing[i]);
      ready_percent = 70;
      stall_cycles  = 0;
      seen_first    = 1'b0;
      slot     <= 1'b0;
      run      <= 1'b1;
      checking <= 1'b1;
      redirect_to(listing[0].pc, no_loops);
      while (expected.size() > 80) @(posedge clk);
      target = pick(10, 100);

      // decode stops taking bundles before the list is swapped
      ready_percent = 0;
      repeat (2) @(posedge clk);
      expected.delete();
      for (int unsigned i = target; i < listing.size(); i++) expected.push_back(listing[i]);
      redirect_to(listing[target].pc, no_loops);
      ready_percent = 70;
      wait_for_list("redirect");
      stop_fetch();
      phases++;
    end

    // REDIRECT LATENCY
    // Half of the targets run into the next line. Each target is then made
    // the start of a level-1 loop, run through and redirected to again, so
    // that its lines come from that level's loop buffer the second time.
    redirect_checks = 0;
    build_program(pick(0, 6000), 200, 0);
    load_program(1'b0);
    slot     <= 1'b0;
    run      <= 1'b1;
    checking <= 1'b0;
    for (int trial = 0; trial < 40; trial++) begin
      loop_state_t [NUM_LOOPS-1:0] loops;
      int unsigned target;
      do begin
        target = pick(0, 150);
      end while (trial % 2 == 0 && (listing[target].pc % 8) + listing[target].nwords <= 8);
      loops = '0;
      loops[1].active = 1'b1;
      loops[1].start  = pc_t'(listing[target].pc);
      loops[1].last   = pc_t'(listing[target + 40].pc);
      loops[1].count  = 32'd5;
      check_redirect_latency(target, loops, "from the macros");
      ready_percent = 100;
      repeat (12) @(posedge clk);
      check_redirect_latency(target, loops, "from a loop buffer");
    end
    stop_fetch();
    phases++;

    // LOOP INSIDE THE LOOP BUFFER
    build_program(pick(0, 6000), 40, 8);
    load_program(1'b1);
    run_loop("short loop", 1'b1, 5, 8, 20, loop_stalls_small);
    phases++;

    // LOOP LARGER THAN THE LOOP BUFFER
    build_program(pick(0, 6000), 60, 0);
    load_program(1'b0);
    run_loop("long loop", 1'b0, 3, 30, 6, loop_stalls_large);
    phases++;

    // LOOP SET-UPS OF ANOTHER LEVEL DURING A LOOP
    // Each set-up moves the loop buffer away from the running body. Only the
    // sequence is checked, because the loop ends that follow miss the buffer.
    build_program(pick(0, 6000), 50, 8);
    load_program(1'b0);
    fork
      run_loop("loop set-ups", 1'b0, 2, 9, 25, stalls);
      begin
        repeat (12) @(posedge clk);
        for (int i = 0; i < 30; i++) begin
          repeat (pick(1, 12)) @(posedge clk);
          loop_set_level       <= 2'd2;
          loop_set_state.active <= 1'b1;
          loop_set_state.start <= pc_t'(pick(0, BANK_WORDS - 1));
          loop_set_state.last  <= pc_t'(listing[listing.size() - 1].pc + 1);
          loop_set_state.count <= 32'(pick(2, 9));
          loop_set             <= 1'b1;
          @(posedge clk);
          loop_set             <= 1'b0;
        end
      end
    join
    phases++;

    // RESUME INSIDE A LOOP BODY
    resumes         = 0;
    foreign_resumes = 0;
    for (int trial = 0; trial < 30; trial++) begin
      logic foreign;
      resume_in_loop(trial[0], foreign);
      resumes++;
      foreign_resumes += foreign;
    end
    phases++;

    // HOST TRAFFIC ON THE OTHER BANK WHILE FETCHING
    build_program(pick(0, 6000), 300, 0);
    load_program(1'b1);
    fork
      run_program("host traffic", 1'b1, 60, stalls);
      begin
        repeat (10) @(posedge clk);
        for (int i = 0; i < 150; i++) begin
          int unsigned addr;
          addr = pick(0, BANK_WORDS - 1);
          // Reads of the running bank are allowed here to make the macro
          // arbitration work; writes only go to the idle bank.
          unique case (pick(0, 2))
            0:       host_write(1'b0, addr, draw());
            1:       host_read_check(1'b0, addr);
            default: host_read_check(1'b1, listing[pick(0, listing.size() - 1)].pc);
          endcase
        end
      end
    join
    phases++;

    // NO END BIT WITHIN SEVEN WORDS
    begin
      bundle_t b;
      build_program(pick(0, 6000), 6, 0);
      b.pc       = (listing[5].pc + listing[5].nwords) % BANK_WORDS;
      b.nwords   = MAX_BUNDLE_WORDS;
      b.too_long = 1'b1;
      for (int unsigned w = 0; w < MAX_BUNDLE_WORDS; w++) begin
        b.words[w] = draw();
        b.words[w][SYL_END_BIT] = 1'b0;
        b.words[w][SYL_EXT_BIT] = 1'b0;
      end
      listing.push_back(b);
      load_program(1'b0);
      host_write(1'b0, (b.pc + MAX_BUNDLE_WORDS) % BANK_WORDS, 32'h8000_0000);
      run_program("too long", 1'b0, 100, stalls);
      phases++;
    end

    $display("tb_pds_fetch seed=%0d: %0d phases, %0d bundles checked, %0d redirect latencies, loop stalls %0d (inside buffer) %0d (larger body)",
             seed, phases, delivered, redirect_checks, loop_stalls_small, loop_stalls_large);
    $display("tb_pds_fetch seed=%0d: %0d resumes inside a loop body, %0d after a foreign loop over the same lines",
             seed, resumes, foreign_resumes);
    if (foreign_resumes < 5) begin
      errors++;
      $error("only %0d resumes after a foreign loop", foreign_resumes);
    end

    if (delivered < 1500) begin
      errors++;
      $error("only %0d bundles checked", delivered);
    end
    if (loop_stalls_small != 0) begin
      errors++;
      $error("loop inside the loop buffer: %0d stall cycles", loop_stalls_small);
    end
    if (loop_stalls_large != 0) begin
      errors++;
      $error("loop larger than the loop buffer: %0d stall cycles", loop_stalls_large);
    end
    if (errors + host_errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors + host_errors);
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
