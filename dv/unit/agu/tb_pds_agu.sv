// Unit testbench for pds_agu, checked against a stream model of its own.
module tb_pds_agu;
  import pds_pkg::*;

  localparam int unsigned BUSY_LIMIT = 100;
  localparam int unsigned RANDOM_CONFIGS = 200;

  // A stream restored with its set-up complete must be usable this many cycles
  // after its row is written, so the first bundles of a resumed kernel meet
  // the kernel-switch limit.
  localparam int unsigned RESTORE_BUSY_LIMIT = 4;

  logic clk;
  logic rst_n;

  pds_cfg_if cfg ();
  pds_agu_if agu ();
  pds_cfg_load_if #(
    .GROUPS (NUM_STREAMS),
    .FIELDS (11)
  ) load ();

  ctx_req_t ctx_req;
  ctx_row_t ctx_rdata;

  pds_agu u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cfg         (cfg),
    .load        (load),
    .agu         (agu),
    .ctx_req_i   (ctx_req),
    .ctx_rdata_o (ctx_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RANDOM SOURCE
  logic [31:0] rng_state;

  function automatic logic [31:0] draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // STREAM MODEL
  typedef struct {
    bit          circular;
    int unsigned base;
    int unsigned count [3];
    int          stride [3];
    int unsigned length;
    int unsigned step;
    int unsigned ptr;
    int unsigned ptr_cfg;
    int unsigned index [3];
    bit          exhausted;
    bit          configured;
  } stream_t;

  stream_t     model [NUM_STREAMS];
  int unsigned errors;
  int unsigned uses;
  int unsigned lane_uses;
  int unsigned wraps;
  int unsigned loads;

  function automatic int unsigned dim_count(int unsigned count);
    return (count == 0) ? 1 : count;
  endfunction

  function automatic logic [VM_ADDR_W-1:0] model_addr(int k);
    longint sum;
    if (model[k].circular) begin
      return VM_ADDR_W'(model[k].base + 2 * model[k].ptr);
    end
    sum = longint'(model[k].base);
    for (int d = 0; d < 3; d++) begin
      sum += longint'(model[k].index[d]) * longint'(model[k].stride[d]);
    end
    return VM_ADDR_W'(sum);
  endfunction

  function automatic void model_step(int k);
    if (model[k].circular) begin
      model[k].ptr = (model[k].ptr + model[k].step % model[k].length) % model[k].length;
      return;
    end
    for (int d = 0; d < 3; d++) begin
      if (model[k].index[d] + 1 < dim_count(model[k].count[d])) begin
        model[k].index[d]++;
        return;
      end
      model[k].index[d] = 0;
    end
    model[k].exhausted = 1'b1;
    wraps++;
  endfunction

  // DRIVERS
  task automatic cfg_write(int k, logic [4:0] field, logic [31:0] value);
    cfg.wr_en    = 1'b1;
    cfg.wr_group = CFG_GRP_AGU0 + 5'(k);
    cfg.wr_field = field;
    cfg.wr_data  = value;
    @(posedge clk);
    #1;
    cfg.wr_en    = 1'b0;
    model_field(k, field, value);
  endtask

  function automatic void model_field(int k, logic [4:0] field, logic [31:0] value);
    model[k].configured = 1'b1;
    model[k].exhausted  = 1'b0;
    model[k].index      = '{0, 0, 0};
    unique case (field)
      CFG_AGU_MODE:    model[k].circular = value[0];
      CFG_AGU_BASE:    model[k].base = value;
      CFG_AGU_COUNT0:  model[k].count[0] = value;
      CFG_AGU_COUNT1:  model[k].count[1] = value;
      CFG_AGU_COUNT2:  model[k].count[2] = value;
      CFG_AGU_STRIDE0: model[k].stride[0] = value;
      CFG_AGU_STRIDE1: model[k].stride[1] = value;
      CFG_AGU_STRIDE2: model[k].stride[2] = value;
      CFG_AGU_CLEN:    model[k].length = value[15:0];
      CFG_AGU_CSTEP:   model[k].step = value;
      CFG_AGU_CPTR:    model[k].ptr_cfg = value;
      default: ;
    endcase
    // Any write restarts the pointer from its written value, which a circular
    // stream reduces below B and an affine one keeps as written.
    if (!model[k].circular) begin
      model[k].ptr = model[k].ptr_cfg;
    end else if (model[k].length != 0) begin
      model[k].ptr = model[k].ptr_cfg % model[k].length;
    end
  endfunction

  // A shadow page group load, taken by the model as cfg writes of the marked
  // fields in field order.
  task automatic group_load(int k, logic [10:0] marked, logic [31:0] values [11]);
    load.load[k]     = 1'b1;
    load.field_en[k] = marked;
    for (int f = 0; f < 11; f++) load.data[k][f] = values[f];
    @(posedge clk);
    #1;
    load.load = '0;
    for (int f = 0; f < 11; f++) begin
      if (marked[f]) model_field(k, 5'(f), values[f]);
    end
    loads++;
  endtask

  task automatic affine_load(int k, int unsigned base, int unsigned counts [3], int strides [3]);
    logic [31:0] values [11];
    logic [10:0] marked;
    values = '{default: 0};
    values[CFG_AGU_BASE] = base;
    for (int d = 0; d < 3; d++) begin
      values[CFG_AGU_COUNT0 + 5'(2 * d)]  = counts[d];
      values[CFG_AGU_STRIDE0 + 5'(2 * d)] = strides[d];
    end
    // An unmarked field keeps the value it had, which the model knows.
    marked = 11'h0FF & 11'(draw() | 32'h1);
    group_load(k, marked, values);
    wait_ready(k);
  endtask

  task automatic circular_load(int k, int unsigned base, int unsigned length, int unsigned step,
                               int unsigned ptr);
    logic [31:0] values [11];
    values = '{default: 0};
    values[CFG_AGU_MODE]  = 32'd1;
    values[CFG_AGU_BASE]  = base;
    values[CFG_AGU_CLEN]  = length;
    values[CFG_AGU_CSTEP] = step;
    values[CFG_AGU_CPTR]  = ptr;
    group_load(k, 11'h703, values);
    restart_pointer(k, ptr);
    wait_ready(k);
  endtask

  // A write restarts the pointer from the written value, reduced below B.
  task automatic restart_pointer(int k, int unsigned written_ptr);
    model[k].ptr = written_ptr % model[k].length;
  endtask

  task automatic wait_ready(int k);
    int unsigned cycles;
    wait_ready_count(k, cycles);
  endtask

  task automatic wait_ready_count(int k, output int unsigned cycles);
    cycles = 0;
    while (agu.busy[k]) begin
      @(posedge clk);
      #1;
      cycles++;
      if (cycles > BUSY_LIMIT) begin
        errors++;
        $error("stream %0d busy for more than %0d cycles", k, BUSY_LIMIT);
        return;
      end
    end
  endtask

  task automatic check_readback(int k);
    cfg.rd_group = CFG_GRP_AGU0 + 5'(k);
    cfg.rd_field = CFG_AGU_ADDR;
    #1;
    if (cfg.rd_data !== 32'(model_addr(k))) begin
      errors++;
      $error("stream %0d next address reads %h, model %h", k, cfg.rd_data, model_addr(k));
    end
  endtask

  task automatic use_stream(int k, bit per_lane);
    logic [VM_ADDR_W-1:0] expected;
    int unsigned          elem;
    agu.req      = 1'b1;
    agu.stream   = 2'(k);
    agu.per_lane = per_lane;
    #1;
    if (per_lane) begin
      expected = VM_ADDR_W'(model[k].base);
      for (int i = 0; i < LANES16; i++) begin
        elem = (model[k].ptr + (i * (model[k].step % model[k].length)) % model[k].length)
               % model[k].length;
        if (agu.lane_elem[i] !== 16'(elem)) begin
          errors++;
          $error("stream %0d lane %0d element %0d, model %0d", k, i, agu.lane_elem[i], elem);
        end
      end
      lane_uses++;
    end else begin
      expected = model_addr(k);
    end
    if (agu.addr !== expected) begin
      errors++;
      $error("stream %0d address %h, model %h", k, agu.addr, expected);
    end
    if (agu.running[k] !== (model[k].configured && (model[k].circular || !model[k].exhausted))) begin
      errors++;
      $error("stream %0d running %b", k, agu.running[k]);
    end
    @(posedge clk);
    #1;
    agu.req = 1'b0;
    model_step(k);
    uses++;
  endtask

  task automatic affine(int k, int unsigned base, int unsigned counts [3], int strides [3]);
    cfg_write(k, CFG_AGU_MODE, 32'd0);
    cfg_write(k, CFG_AGU_BASE, base);
    for (int d = 0; d < 3; d++) begin
      cfg_write(k, CFG_AGU_COUNT0 + 5'(2 * d), counts[d]);
      cfg_write(k, CFG_AGU_STRIDE0 + 5'(2 * d), strides[d]);
    end
    wait_ready(k);
  endtask

  task automatic circular(int k, int unsigned base, int unsigned length, int unsigned step,
                          int unsigned ptr);
    int unsigned cycles;
    cfg_write(k, CFG_AGU_MODE, 32'd1);
    cfg_write(k, CFG_AGU_BASE, base);
    cfg_write(k, CFG_AGU_CLEN, length);
    cfg_write(k, CFG_AGU_CSTEP, step);
    cfg_write(k, CFG_AGU_CPTR, ptr);
    restart_pointer(k, ptr);
    if (!agu.busy[k]) begin
      errors++;
      $error("stream %0d not busy after a circular configuration", k);
    end
    wait_ready_count(k, cycles);
    write_busy = cycles + 1;
  endtask

  task automatic run_uses(int k, int unsigned count, bit per_lane);
    for (int unsigned n = 0; n < count; n++) begin
      check_readback(k);
      use_stream(k, per_lane);
    end
  endtask

  // CONTEXT BUS
  int unsigned ctx_rows;
  int unsigned restores;
  int unsigned restore_uses;
  int unsigned write_busy;           // cycles from a circular write to its first ready cycle
  int unsigned ready_restores;       // circular streams restored with a complete set-up
  int unsigned ready_busy_max;
  int unsigned early_restores;       // circular streams saved during their set-up
  int unsigned early_busy_max;
  bit [63:0]   early_busy_seen;      // busy lengths seen after such restores

  // RESTORE MONITOR
  // Counts the busy cycles of every stream after its row is written, and keeps
  // the last cycle each stream was busy.
  int unsigned cycle = 0;
  int unsigned last_busy [NUM_STREAMS] = '{default: 0};
  int unsigned restore_busy [NUM_STREAMS] = '{default: 0};
  bit          restore_open [NUM_STREAMS] = '{default: 0};

  always @(posedge clk) begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (agu.busy[k]) begin
        last_busy[k] = cycle;
      end
      if (ctx_req.wr && ctx_req.row == CTX_ROW_STREAM + ctx_ridx_t'(k / 2)) begin
        restore_busy[k] = 0;
        restore_open[k] = 1'b1;
      end else if (restore_open[k]) begin
        if (agu.busy[k]) begin
          restore_busy[k]++;
        end else begin
          restore_open[k] = 1'b0;
        end
      end
    end
    cycle = cycle + 1;
  end
  int unsigned cleared_setups;

  // Row data must come exactly two cycles after the read and be zero in the
  // cycles either side. It holds the state of the cycle after the read.
  task automatic ctx_read(ctx_ridx_t row, output ctx_row_t data, output int unsigned captured);
    captured    = cycle + 1;
    ctx_req.rd  = 1'b1;
    ctx_req.row = row;
    @(posedge clk);
    #1;
    ctx_req.rd  = 1'b0;
    ctx_req.row = '0;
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

  task automatic ctx_write(ctx_ridx_t row, ctx_row_t data);
    ctx_req.wr   = 1'b1;
    ctx_req.row  = row;
    ctx_req.data = data;
    @(posedge clk);
    #1;
    ctx_req.wr   = 1'b0;
    ctx_req.row  = '0;
    ctx_req.data = '0;
  endtask

  task automatic ctx_clear();
    ctx_req.clear = 1'b1;
    @(posedge clk);
    #1;
    ctx_req.clear = 1'b0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      model[k] = '{default: 0};
      model[k].length = 1;
    end
  endtask

  // Every field a kernel can read back, against the model
  task automatic check_fields(int k, string when);
    logic [31:0] expected [12];
    expected = '{default: 0};
    expected[CFG_AGU_MODE]    = 32'(model[k].circular);
    expected[CFG_AGU_BASE]    = model[k].base;
    expected[CFG_AGU_COUNT0]  = model[k].count[0];
    expected[CFG_AGU_STRIDE0] = model[k].stride[0];
    expected[CFG_AGU_COUNT1]  = model[k].count[1];
    expected[CFG_AGU_STRIDE1] = model[k].stride[1];
    expected[CFG_AGU_COUNT2]  = model[k].count[2];
    expected[CFG_AGU_STRIDE2] = model[k].stride[2];
    expected[CFG_AGU_CLEN]    = model[k].length;
    expected[CFG_AGU_CSTEP]   = model[k].step;
    expected[CFG_AGU_CPTR]    = model[k].ptr;
    expected[CFG_AGU_ADDR]    = 32'(model_addr(k));
    for (int f = 0; f < 12; f++) begin
      logic [31:0] value;
      cfg.rd_group = CFG_GRP_AGU0 + 5'(k);
      cfg.rd_field = 5'(f);
      #1;
      value = cfg.rd_data;
      if (value !== expected[f]) begin
        errors++;
        $error("%s: stream %0d field %0d reads %h, model %h", when, k, f, value, expected[f]);
      end
    end
    if (agu.running[k] !== (model[k].configured && (model[k].circular || !model[k].exhausted))) begin
      errors++;
      $error("%s: stream %0d running %b", when, k, agu.running[k]);
    end
  endtask

  // A random set-up of one stream, by cfg writes, then some uses
  task automatic random_stream(int k);
    if (draw() % 2 == 0) begin
      for (int d = 0; d < 3; d++) begin
        counts[d]  = draw() % 6;
        strides[d] = int'(draw() % 2048) - 1024;
      end
      affine(k, draw(), counts, strides);
      run_uses(k, draw() % 40, 1'b0);
    end else begin
      circular(k, draw(), 1 + draw() % ((draw() % 2 == 0) ? 64 : 65535),
               (draw() % 2 == 0) ? draw() % 200 : draw(), (draw() % 2 == 0) ? draw() % 200 : draw());
      for (int u = draw() % 12; u > 0; u--) begin
        run_uses(k, 1, draw() % 3 == 0);
      end
    end
  endtask

  // Both stream rows, with the set-up cycles each stream still had at the save.
  // Every stream is left to finish its set-up, so the count is exact.
  task automatic save_image(output ctx_row_t image [2], output int unsigned left [NUM_STREAMS]);
    int unsigned captured [2];
    ctx_read(CTX_ROW_STREAM, image[0], captured[0]);
    ctx_read(CTX_ROW_STREAM + 1'b1, image[1], captured[1]);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      wait_ready(k);
    end
    @(posedge clk);
    #1;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      left[k] = (last_busy[k] >= captured[k / 2]) ? last_busy[k] - captured[k / 2] + 1 : 0;
    end
  endtask

  // the restore order of the engine is not fixed, so the rows go in either order
  task automatic restore_image(ctx_row_t image [2]);
    if (draw() % 2 == 0) begin
      ctx_write(CTX_ROW_STREAM, image[0]);
      ctx_write(CTX_ROW_STREAM + 1'b1, image[1]);
    end else begin
      ctx_write(CTX_ROW_STREAM + 1'b1, image[1]);
      ctx_write(CTX_ROW_STREAM, image[0]);
    end
    restores++;
  endtask

  // A restored circular stream is busy for at most RESTORE_BUSY_LIMIT cycles,
  // or for no longer than the set-up it still had at the save. An affine one is
  // never busy. Called once every stream is ready again.
  task automatic check_restore_busy(int unsigned left [NUM_STREAMS], string when);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      int unsigned limit;
      limit = (left[k] > RESTORE_BUSY_LIMIT) ? left[k] : RESTORE_BUSY_LIMIT;
      if (restore_open[k]) begin
        errors++;
        $error("%s: stream %0d busy count still open", when, k);
      end
      if (!model[k].circular) begin
        if (restore_busy[k] != 0) begin
          errors++;
          $error("%s: affine stream %0d busy for %0d cycles", when, k, restore_busy[k]);
        end
      end else if (restore_busy[k] > limit) begin
        errors++;
        $error("%s: stream %0d busy for %0d cycles after its row, limit %0d (%0d set-up cycles left at the save)",
               when, k, restore_busy[k], limit, left[k]);
      end else if (left[k] == 0) begin
        ready_restores++;
        if (restore_busy[k] > ready_busy_max) ready_busy_max = restore_busy[k];
      end else begin
        early_restores++;
        if (restore_busy[k] > early_busy_max) early_busy_max = restore_busy[k];
        early_busy_seen[restore_busy[k] % 64] = 1'b1;
      end
    end
  endtask

  // Save every stream mid-run, disturb them, restore, and check that each
  // continues as the uninterrupted model does. The disturbance is a clear,
  // new configurations, or uses, chosen by mode.
  task automatic save_restore(int unsigned mode, bit busy_at_save);
    stream_t     kept [NUM_STREAMS];
    ctx_row_t    image [2];
    int unsigned left [NUM_STREAMS];
    int          first;

    for (int k = 0; k < NUM_STREAMS; k++) begin
      random_stream(k);
    end

    // a circular stream saved while its set-up engine still runs, at any
    // point of the reduction or of the lane offsets
    if (busy_at_save) begin
      int k;
      k = int'(draw() % NUM_STREAMS);
      cfg_write(k, CFG_AGU_MODE, 32'd1);
      cfg_write(k, CFG_AGU_CLEN, 1 + draw() % 1000);
      cfg_write(k, CFG_AGU_CSTEP, draw() % 3000);
      cfg_write(k, CFG_AGU_CPTR, draw());
      repeat (draw() % (write_busy - 2)) @(posedge clk);
      #1;
      if (!agu.busy[k]) begin
        errors++;
        $error("stream %0d set-up not running at the save", k);
      end
    end

    kept = model;
    save_image(image, left);

    unique case (mode)
      0: begin
        // the clear lands on a running set-up
        cfg_write(int'(draw() % NUM_STREAMS), CFG_AGU_MODE, 32'd1);
        ctx_clear();
        #1;
        if (agu.running !== '0 || agu.busy !== '0) begin
          errors++;
          $error("streams not idle after a clear");
        end
        for (int k = 0; k < NUM_STREAMS; k++) begin
          check_fields(k, "after clear");
        end

        // Set up a circular stream without writing its pointer, so the set-up
        // starts from the cleared pointer. The length is a power of two, which
        // no nonzero pointer value wraps to zero.
        begin
          int k;
          k = int'(draw() % NUM_STREAMS);
          cfg_write(k, CFG_AGU_MODE, 32'd1);
          cfg_write(k, CFG_AGU_CLEN, 32'd2 << (draw() % 10));
          cfg_write(k, CFG_AGU_CSTEP, 1 + draw() % 3000);
          wait_ready(k);
          check_fields(k, "circular set-up after clear");
          run_uses(k, 4, 1'b0);
          cleared_setups++;
        end
      end
      1: begin
        for (int k = 0; k < NUM_STREAMS; k++) begin
          random_stream(k);
        end
      end
      default: begin
        for (int k = 0; k < NUM_STREAMS; k++) begin
          wait_ready(k);
          if (!model[k].circular) run_uses(k, 1 + draw() % 20, 1'b0);
          else run_uses(k, 1 + draw() % 20, draw() % 2 == 0);
        end
      end
    endcase

    // the restore overrides a set-up that a write has just started
    if (mode != 0 && draw() % 2 == 0) begin
      cfg_write(int'(draw() % NUM_STREAMS), CFG_AGU_CLEN, 1 + draw() % 65535);
    end

    restore_image(image);
    model = kept;

    // saved again during the rebuild, then restored from that image
    if (draw() % 4 == 0) begin
      int unsigned left_again [NUM_STREAMS];
      save_image(image, left_again);
      check_restore_busy(left, "restore before a second save");
      restore_image(image);
      left = left_again;
    end

    // Every stream is used in the first cycle it is ready, a circular one per
    // lane, starting from a random stream.
    first = int'(draw() % NUM_STREAMS);
    for (int n = 0; n < NUM_STREAMS; n++) begin
      int k;
      k = (first + n) % NUM_STREAMS;
      wait_ready(k);
      use_stream(k, model[k].circular);
      restore_uses++;
    end
    check_restore_busy(left, "after restore");

    for (int k = 0; k < NUM_STREAMS; k++) begin
      check_fields(k, "after restore");
      for (int u = 0; u < 12; u++) begin
        check_readback(k);
        use_stream(k, model[k].circular && draw() % 3 == 0);
        restore_uses++;
      end
    end

    // A write after the restore restarts from the pointer as written.
    begin
      int k;
      k = int'(draw() % NUM_STREAMS);
      cfg_write(k, CFG_AGU_BASE, draw());
      wait_ready(k);
      check_fields(k, "write after restore");
      run_uses(k, 6, 1'b0);
    end
  endtask

  // AFFINE POINTER WINDOW
  // An affine stream is rewritten long after its last write, and its pointer
  // is read in every cycle up to WINDOW cycles later. Its row is also saved at
  // each gap up to WINDOW, restored over a disturbed stream and read at once.
  localparam int unsigned WINDOW = 40;

  int unsigned window_reads;
  int unsigned window_saves;

  task automatic pointer_sweep(int k, string when);
    for (int n = 0; n <= WINDOW; n++) begin
      cfg.rd_group = CFG_GRP_AGU0 + 5'(k);
      cfg.rd_field = CFG_AGU_CPTR;
      #1;
      if (cfg.rd_data !== 32'(model[k].ptr)) begin
        errors++;
        $error("%s: stream %0d pointer reads %0d %0d cycles later, model %0d", when, k, cfg.rd_data, n,
               model[k].ptr);
      end
      window_reads++;
      @(posedge clk);
      #1;
    end
    check_fields(k, when);
  endtask

  task automatic affine_settled(int k, int unsigned length, int unsigned ptr);
    int unsigned dim_counts [3];
    int          dim_strides [3];
    for (int d = 0; d < 3; d++) begin
      dim_counts[d]  = draw() % 6;
      dim_strides[d] = int'(draw() % 2048) - 1024;
    end
    affine(k, draw(), dim_counts, dim_strides);
    cfg_write(k, CFG_AGU_CLEN, length);
    cfg_write(k, CFG_AGU_CPTR, ptr);
    repeat (2 * WINDOW) @(posedge clk);
    #1;
  endtask

  // The write is a pointer write, a group load holding the pointer, a write
  // of another field, or a load that turns a circular stream affine.
  task automatic affine_write(int k, int unsigned kind);
    int unsigned length;
    int unsigned old_ptr;
    int unsigned new_ptr;
    logic [31:0] values [11];
    length  = 2 + draw() % 63;
    old_ptr = draw() % length;
    new_ptr = (draw() % 8 == 0) ? draw() : (old_ptr + 1 + draw() % (length - 1)) % length;
    affine_settled(k, length, old_ptr);
    values = '{default: 0};
    values[CFG_AGU_BASE]    = draw();
    values[CFG_AGU_COUNT0]  = draw() % 6;
    values[CFG_AGU_STRIDE0] = 2 * (draw() % 64);
    values[CFG_AGU_CLEN]    = 1 + draw() % 64;
    values[CFG_AGU_CSTEP]   = draw() % 100;
    values[CFG_AGU_CPTR]    = new_ptr;
    unique case (kind)
      0: cfg_write(k, CFG_AGU_CPTR, new_ptr);
      1: group_load(k, 11'h400 | 11'(draw() & 32'h3FF), values);
      2: cfg_write(k, CFG_AGU_BASE, draw());
      default: begin
        circular(k, draw(), length, draw() % 100, old_ptr);
        group_load(k, 11'h401 | 11'(draw() & 32'h3FE), values);
      end
    endcase
  endtask

  task automatic affine_read_window(int unsigned kind);
    int k;
    k = int'(draw() % NUM_STREAMS);
    affine_write(k, kind);
    pointer_sweep(k, $sformatf("affine write of kind %0d", kind));
  endtask

  // The saved row is restored over a clear, a rewritten pointer and length,
  // or a circular set-up, and then saved again after a random gap.
  task automatic affine_save_window(int unsigned gap);
    ctx_row_t    image [2];
    int unsigned left [NUM_STREAMS];
    stream_t     kept [NUM_STREAMS];
    int          k;
    int unsigned saves;
    k = int'(draw() % NUM_STREAMS);
    affine_write(k, draw() % 4);
    repeat (gap) @(posedge clk);
    #1;
    saves = 1 + draw() % 2;
    for (int n = 0; n < saves; n++) begin
      kept = model;
      save_image(image, left);
      window_saves++;
      unique case (draw() % 3)
        0: ctx_clear();
        1: begin
          cfg_write(k, CFG_AGU_CLEN, 1 + draw() % 64);
          cfg_write(k, CFG_AGU_CPTR, draw() % 64);
          repeat (2 * WINDOW) @(posedge clk);
          #1;
        end
        default: circular(k, draw(), 1 + draw() % 64, draw() % 100, draw() % 64);
      endcase
      restore_image(image);
      model = kept;
      if (n + 1 < saves) begin
        repeat (draw() % (WINDOW + 1)) @(posedge clk);
        #1;
      end
    end
    pointer_sweep(k, $sformatf("restore of a row saved %0d cycles after an affine write", gap));
    for (int j = 0; j < NUM_STREAMS; j++) begin
      wait_ready(j);
      check_fields(j, "other streams after an affine save");
    end
  endtask

  // SEQUENCE
  int unsigned counts [3];
  int          strides [3];
  int unsigned total;

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state    = 32'h1234_5678 ^ seed;
    errors       = 0;
    uses         = 0;
    lane_uses    = 0;
    wraps        = 0;
    cfg.wr_en    = 1'b0;
    cfg.wr_group = '0;
    cfg.wr_field = '0;
    cfg.wr_data  = '0;
    cfg.wr_tag   = '0;
    cfg.rd_group = '0;
    cfg.rd_field = '0;
    agu.req      = 1'b0;
    agu.stream   = '0;
    agu.per_lane = 1'b0;
    loads        = 0;
    load.load    = '0;
    load.field_en = '0;
    load.data    = '0;
    ctx_req      = '0;
    ctx_rows     = 0;
    restores     = 0;
    restore_uses = 0;
    write_busy   = 0;
    ready_restores = 0;
    ready_busy_max = 0;
    early_restores = 0;
    early_busy_max = 0;
    early_busy_seen = '0;
    cleared_setups = 0;
    window_reads = 0;
    window_saves = 0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      model[k] = '{default: 0};
      model[k].length = 1;
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    if (agu.running !== '0 || agu.busy !== '0) begin
      errors++;
      $error("streams not idle after reset");
    end

    // affine 1D, then past its end
    counts = '{5, 1, 1};
    strides = '{2, 0, 0};
    affine(0, 32'h100, counts, strides);
    run_uses(0, 12, 1'b0);

    // affine 2D
    counts = '{4, 3, 0};
    strides = '{16, 256, 0};
    affine(1, 32'h2000, counts, strides);
    run_uses(1, 30, 1'b0);

    // affine 3D with a negative stride, wrapping below 0
    counts = '{3, 2, 4};
    strides = '{-6, 100, 1000};
    affine(2, 32'h8, counts, strides);
    run_uses(2, 60, 1'b0);

    // circular, L divides B
    circular(3, 32'h3000, 12, 3, 5);
    run_uses(3, 10, 1'b0);
    run_uses(3, 3, 1'b1);

    // circular, L does not divide B
    circular(0, 32'h400, 10, 3, 0);
    run_uses(0, 25, 1'b0);
    run_uses(0, 4, 1'b1);

    // circular, L larger than B, pointer past B
    circular(1, 32'h1000, 7, 25, 9);
    run_uses(1, 15, 1'b0);
    run_uses(1, 4, 1'b1);

    // circular, largest B and L
    circular(2, 32'h0, 65535, 32'hFFFF_FFFF, 65534);
    run_uses(2, 6, 1'b0);
    run_uses(2, 3, 1'b1);

    // circular, B of 1
    circular(3, 32'h50, 1, 7, 0);
    run_uses(3, 3, 1'b1);

    // affine pointer read back and saved after a write
    for (int n = 0; n < 24; n++) begin
      affine_read_window(n % 4);
    end
    for (int gap = 0; gap <= WINDOW; gap++) begin
      affine_save_window(gap);
    end

    // random configurations, interleaved between streams
    for (int n = 0; n < RANDOM_CONFIGS; n++) begin
      int k;
      k = int'(draw() % NUM_STREAMS);
      if (draw() % 2 == 0) begin
        for (int d = 0; d < 3; d++) begin
          counts[d]  = draw() % 6;
          strides[d] = int'(draw() % 2048) - 1024;
        end
        if (draw() % 2 == 0) begin
          affine(k, draw(), counts, strides);
        end else begin
          affine_load(k, draw(), counts, strides);
        end
        total = dim_count(model[k].count[0]) * dim_count(model[k].count[1]) * dim_count(model[k].count[2]);
        run_uses(k, total + draw() % 4, 1'b0);
      end else begin
        int unsigned length;
        length = 1 + draw() % ((draw() % 2 == 0) ? 64 : 65535);
        if (draw() % 2 == 0) begin
          circular(k, draw(), length, (draw() % 2 == 0) ? draw() % 200 : draw(), draw() % 70000);
        end else begin
          circular_load(k, draw(), length, (draw() % 2 == 0) ? draw() % 200 : draw(), draw() % 70000);
        end
        for (int u = 0; u < 8; u++) begin
          run_uses(k, 1, draw() % 3 == 0);
        end
      end
    end

    // SAVE AND RESTORE
    for (int n = 0; n < 60; n++) begin
      save_restore(n % 3, n % 4 == 3);
    end

    // a row outside the streams' rows reads as zero
    begin
      ctx_row_t    other;
      int unsigned captured;
      ctx_read(CTX_ROW_CORE, other, captured);
      if (other !== '0) begin
        errors++;
        $error("row %0d answered by the streams", CTX_ROW_CORE);
      end
    end

    $display("tb_pds_agu: %0d uses, %0d per-lane uses, %0d affine wraps, %0d group loads", uses, lane_uses,
             wraps, loads);
    $display("tb_pds_agu: %0d restores, %0d uses checked after them, %0d context rows read, %0d set-ups after a clear",
             restores, restore_uses, ctx_rows, cleared_setups);
    $display("tb_pds_agu: circular streams busy after a restore, set-up complete at the save: %0d restores, at most %0d cycles",
             ready_restores, ready_busy_max);
    $display("tb_pds_agu: circular streams busy after a restore, saved during the set-up: %0d restores, at most %0d cycles",
             early_restores, early_busy_max);
    $display("tb_pds_agu: affine pointer %0d reads up to %0d cycles after a write or restore, %0d saves in that window",
             window_reads, WINDOW, window_saves);
    $write("tb_pds_agu: busy lengths seen after those restores:");
    for (int n = 0; n < 64; n++) begin
      if (early_busy_seen[n]) $write(" %0d", n);
    end
    $write("\n");
    if (uses < 1000 || lane_uses < 50 || wraps < 20 || loads < 50 || restores < 60 || restore_uses < 2000
        || ready_restores < 40 || early_restores < 10 || cleared_setups < 20 || window_reads < 2000
        || window_saves < 41) begin
      errors++;
      $error("too few uses to judge the streams");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

  // WATCHDOG
  initial begin
    #20ms;
    $fatal(1, "FAIL: watchdog");
  end

endmodule

