// Unit testbench of pds_vlsu_sched alone against an in-order model of its ops.
module tb_pds_vlsu_sched;
  import pds_pkg::*;

  parameter int unsigned RDATA_LAT = 1;

  localparam int unsigned WINDOW_OPS = 4;
  localparam int unsigned QUEUE_OPS  = 8;
  localparam int unsigned NCOLS      = VM_BANKS * VM_COLS;
  localparam int unsigned HADDR_W    = VM_ADDR_W - 1;
  localparam int unsigned HALVES     = 1 << HADDR_W;
  localparam int unsigned LEAVE_W    = $clog2(WINDOW_OPS + 1);
  localparam int unsigned CNT_W      = $clog2(QUEUE_OPS + 1);
  localparam int unsigned WATCHDOG   = 400000;    // about ten times a passing run

  typedef logic [HADDR_W-1:0] haddr_t;

  // DUT
  logic clk;
  logic rst_n;

  logic                            accept;
  logic                            load;
  logic                            strided;
  ridx_t                           vd;
  tag_t                            tag;
  pmask_t                          mask;
  pmask_t                          zero;
  vmaddr_t                         base;
  vmaddr_t                         stride;
  vreg_t                           index;
  vreg_t                           data;
  logic [NCOLS-1:0]                block;
  logic [NCOLS-1:0]                use_col;
  logic [NCOLS-1:0]                we_col;
  logic [NCOLS-1:0][VM_ROW_W-1:0]  row_col;
  logic [NCOLS-1:0][VM_COL_W-1:0]  wdata_col;
  tag_t [NCOLS-1:0]                tag_col;
  logic [NCOLS-1:0][VM_COL_W-1:0]  rdata_col;
  logic                            vrf_busy;
  logic                            vrf_we;
  ridx_t                           vrf_addr;
  vreg_t                           vrf_data;
  pmask_t                          vrf_lane_en;
  tag_t                            vrf_tag;
  logic                            age_hold;
  logic [QUEUE_OPS-1:0]            gather_busy;
  ridx_t [QUEUE_OPS-1:0]           gather_vd;
  logic [LEAVE_W-1:0]              leave;
  logic                            retire;
  logic                            window_full;
  logic                            queue_full;
  logic                            empty;
  logic [CNT_W-1:0]                count;

  pds_vlsu_sched #(
    .WINDOW_OPS (WINDOW_OPS),
    .QUEUE_OPS  (QUEUE_OPS),
    .RDATA_LAT  (RDATA_LAT)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .accept_i      (accept),
    .load_i        (load),
    .strided_i     (strided),
    .vd_i          (vd),
    .tag_i         (tag),
    .mask_i        (mask),
    .zero_i        (zero),
    .base_i        (base),
    .stride_i      (stride),
    .index_i       (index),
    .data_i        (data),
    .block_i       (block),
    .use_o         (use_col),
    .we_o          (we_col),
    .row_o         (row_col),
    .wdata_o       (wdata_col),
    .tag_o         (tag_col),
    .col_rdata_i   (rdata_col),
    .vrf_busy_i    (vrf_busy),
    .vrf_we_o      (vrf_we),
    .vrf_addr_o    (vrf_addr),
    .vrf_data_o    (vrf_data),
    .vrf_lane_en_o (vrf_lane_en),
    .vrf_tag_o     (vrf_tag),
    .age_hold_o    (age_hold),
    .gather_busy_o (gather_busy),
    .gather_vd_o   (gather_vd),
    .leave_o       (leave),
    .retire_o      (retire),
    .window_full_o (window_full),
    .queue_full_o  (queue_full),
    .empty_o       (empty),
    .count_o       (count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RESULTS
  int unsigned passed;
  int unsigned failed;

  function automatic void check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // RANDOM SOURCE
  logic [63:0] rng;

  function automatic logic [31:0] draw();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  function automatic logic chance(input int unsigned percent);
    return (draw() % 100) < percent;
  endfunction

  function automatic vreg_t random_vec();
    vreg_t v;
    for (int w = 0; w < VLEN / 32; w++) v[w*32 +: 32] = draw();
    return v;
  endfunction

  // MEMORY
  // The columns behind the DUT, read RDATA_LAT cycles before their data
  // arrives. A column not read carries random data, so a capture in the
  // wrong cycle shows.
  logic [VM_COL_W-1:0] mem [HALVES];
  logic [VM_COL_W-1:0] ref_mem [HALVES];

  logic [NCOLS-1:0]                read_pipe_valid [RDATA_LAT];
  logic [NCOLS-1:0][VM_COL_W-1:0]  read_pipe_data [RDATA_LAT];

  function automatic haddr_t col_half(input int unsigned k, input logic [VM_ROW_W-1:0] row);
    return haddr_t'({row, 6'(k)});
  endfunction

  always_comb begin
    for (int k = 0; k < NCOLS; k++) begin
      rdata_col[k] = read_pipe_data[RDATA_LAT-1][k];
    end
  end

  // EXPECTED EVENTS
  // Every op is applied to ref_mem when it is accepted, in issue order. A
  // gather's result is the reference memory at that point, and each store
  // and read on a column is checked against the set that its op expects.
  typedef struct {
    tag_t   tag;
    logic   load;
    ridx_t  vd;
    vreg_t  data;
    pmask_t lane_en;
  } op_t;

  op_t                  ops_open [$];       // accepted and not retired, in issue order
  op_t                  op_presented;       // joins ops_open when the DUT accepts it
  logic [VM_COL_W-1:0]  exp_store [logic [TAG_W+HADDR_W-1:0]];
  bit                   exp_read [logic [TAG_W+HADDR_W-1:0]];

  int unsigned window_free;
  int unsigned queue_free;
  int unsigned accepted_ops;
  int unsigned retired_ops;
  int unsigned cycle;
  int unsigned window_full_seen;
  int unsigned window_only_seen;
  int unsigned queue_full_seen;
  int unsigned gathers_written;
  int unsigned column_reads;
  int unsigned column_writes;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  // COLUMN ACCESSES AND READ DATA
  always @(posedge clk) begin
    logic [NCOLS-1:0]               now_valid;
    logic [NCOLS-1:0][VM_COL_W-1:0] now_data;
    now_valid = '0;
    for (int k = 0; k < NCOLS; k++) begin
      now_data[k] = VM_COL_W'(draw());
      if (rst_n && use_col[k]) begin
        haddr_t h;
        logic [TAG_W+HADDR_W-1:0] key;
        h   = col_half(k, row_col[k]);
        key = {tag_col[k], h};
        check(!block[k], $sformatf("column %0d used while blocked", k));
        if (we_col[k]) begin
          column_writes++;
          check(exp_store.exists(key) && exp_store[key] == wdata_col[k],
                $sformatf("store of tag %0d at halfword %h, data %h", tag_col[k], h, wdata_col[k]));
          exp_store.delete(key);
          mem[h] = wdata_col[k];
        end else begin
          column_reads++;
          check(exp_read.exists(key), $sformatf("read of tag %0d at halfword %h not expected", tag_col[k], h));
          exp_read.delete(key);
          now_valid[k] = 1'b1;
          now_data[k]  = mem[h];
        end
      end
    end
    for (int d = RDATA_LAT - 1; d > 0; d--) begin
      read_pipe_valid[d] <= read_pipe_valid[d-1];
      read_pipe_data[d]  <= read_pipe_data[d-1];
    end
    read_pipe_valid[0] <= now_valid;
    read_pipe_data[0]  <= now_data;
  end

  // RETIREMENT, CREDITS AND STATUS
  // The credits are kept here the way decode keeps them, from accept, leave
  // and retire, and the DUT's flags must agree with them in every cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      check(!(vrf_we && vrf_busy), "gather written in a busy port cycle");
      check(vrf_we == (retire && ops_open.size() > 0 && ops_open[0].load),
            "gather write without its retire, or a gather retire without its write");
      if (retire) begin
        if (ops_open.size() == 0) begin
          check(1'b0, "retire with no op open");
        end else begin
          op_t op;
          op = ops_open.pop_front();
          retired_ops++;
          if (vrf_we) begin
            gathers_written++;
            check(vrf_tag == op.tag && vrf_addr == op.vd && vrf_lane_en == op.lane_en,
                  $sformatf("gather tag %0d written, tag %0d expected", vrf_tag, op.tag));
            for (int i = 0; i < LANES16; i++) begin
              if (op.lane_en[i]) begin
                check(vrf_data[i*VM_COL_W +: VM_COL_W] == op.data[i*VM_COL_W +: VM_COL_W],
                      $sformatf("gather tag %0d lane %0d: %h, expected %h", op.tag, i,
                                vrf_data[i*VM_COL_W +: VM_COL_W], op.data[i*VM_COL_W +: VM_COL_W]));
              end
            end
          end
        end
      end
      window_free = window_free + int'(leave) - int'(accept);
      queue_free  = queue_free + int'(retire) - int'(accept);
      if (accept) begin
        ops_open.push_back(op_presented);
        accepted_ops++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      int unsigned busy_seen;
      int unsigned busy_open;
      check(window_full == (window_free == 0) && queue_full == (queue_free == 0)
            && empty == (queue_free == QUEUE_OPS) && int'(count) == QUEUE_OPS - queue_free,
            $sformatf("flags disagree with %0d window and %0d queue credits", window_free, queue_free));
      check(window_free <= WINDOW_OPS && queue_free <= QUEUE_OPS && QUEUE_OPS - queue_free >= WINDOW_OPS - window_free,
            "credits past the limits");
      if (window_full) window_full_seen++;
      if (window_full && !queue_full) window_only_seen++;
      if (queue_full) queue_full_seen++;

      // Gather interlock status: one busy entry for every open gather, with its destination
      busy_seen = $countones(gather_busy);
      busy_open = 0;
      foreach (ops_open[n]) begin
        if (ops_open[n].load) begin
          logic hit;
          busy_open++;
          hit = 1'b0;
          for (int e = 0; e < QUEUE_OPS; e++) begin
            if (gather_busy[e] && gather_vd[e] == ops_open[n].vd) hit = 1'b1;
          end
          check(hit, $sformatf("open gather to v%0d not busy in the status", ops_open[n].vd));
        end
      end
      check(busy_seen == busy_open, $sformatf("%0d busy entries for %0d open gathers", busy_seen, busy_open));
    end
  end

  // DRIVERS
  // Inputs change at the falling edge. Column blocks and port-busy cycles
  // are drawn at the rates below.
  int unsigned block_pct;
  int unsigned busy_pct;
  bit          busy_force;
  logic [NCOLS-1:0] block_force;

  always @(negedge clk) begin
    for (int k = 0; k < NCOLS; k++) begin
      block[k] = block_force[k] || chance(block_pct);
    end
    vrf_busy = busy_force || chance(busy_pct);
  end

  tag_t next_tag;

  task automatic present(input logic is_load, input logic is_strided, input vmaddr_t op_base,
                         input vmaddr_t op_stride, input vreg_t op_index, input vreg_t op_data,
                         input pmask_t op_mask, input pmask_t op_zero, input ridx_t op_vd);
    op_t    op;
    pmask_t access;
    haddr_t half [LANES16];

    while (window_free == 0 || queue_free == 0) @(negedge clk);

    accept  = 1'b1;
    load    = is_load;
    strided = is_strided;
    vd      = op_vd;
    tag     = next_tag;
    mask    = op_mask;
    zero    = op_zero;
    base    = op_base;
    stride  = op_stride;
    index   = op_index;
    data    = op_data;
    next_tag++;

    // model of the op, applied in issue order
    access = op_mask & ~op_zero;
    for (int i = 0; i < LANES16; i++) begin
      if (is_strided) begin
        vmaddr_t a;
        a       = op_base + vmaddr_t'(i) * op_stride;
        half[i] = a[VM_ADDR_W-1:1];
      end else begin
        half[i] = op_base[VM_ADDR_W-1:1] + haddr_t'(op_index[i*VM_COL_W +: VM_COL_W]);
      end
    end
    op.tag     = tag;
    op.load    = is_load;
    op.vd      = op_vd;
    op.data    = '0;
    op.lane_en = op_mask | op_zero;
    for (int i = 0; i < LANES16; i++) begin
      if (!access[i]) continue;
      if (is_load) begin
        op.data[i*VM_COL_W +: VM_COL_W] = ref_mem[half[i]];
        exp_read[{tag, half[i]}]        = 1'b1;
      end else begin
        ref_mem[half[i]]          = op_data[i*VM_COL_W +: VM_COL_W];
        exp_store[{tag, half[i]}] = op_data[i*VM_COL_W +: VM_COL_W];
      end
    end
    op_presented = op;

    @(negedge clk);
    accept = 1'b0;
  endtask

  task automatic drain();
    while (queue_free != QUEUE_OPS) @(negedge clk);
    @(negedge clk);
  endtask

  // Indexed op with every lane on one column, rows first + step * lane
  function automatic vreg_t column_index(input int unsigned first, input int unsigned step);
    vreg_t v;
    for (int i = 0; i < LANES16; i++) v[i*VM_COL_W +: VM_COL_W] = VM_COL_W'((first + step * i) * NCOLS);
    return v;
  endfunction

  function automatic vreg_t random_index(input int unsigned span);
    vreg_t v;
    for (int i = 0; i < LANES16; i++) v[i*VM_COL_W +: VM_COL_W] = VM_COL_W'(draw() % span);
    return v;
  endfunction

  task automatic random_op(input int unsigned span);
    logic    is_load;
    logic    is_strided;
    pmask_t  op_mask;
    pmask_t  op_zero;
    vmaddr_t op_stride;
    is_load    = chance(55);
    is_strided = chance(25);
    op_mask    = chance(20) ? pmask_t'(draw()) : '1;
    op_zero    = (is_load && chance(20)) ? (pmask_t'(draw()) & pmask_t'(draw())) : '0;
    op_stride  = chance(30) ? vmaddr_t'(128 * (1 + draw() % 3)) : vmaddr_t'(draw());
    present(is_load, is_strided, vmaddr_t'(draw() % (2 * span)), op_stride, random_index(span), random_vec(),
            op_mask, op_zero, ridx_t'(draw()));
    repeat (draw() % 3) @(negedge clk);
  endtask

  // TESTS
  // Four gathers of 32 rows on one column each fill the window, and a fifth
  // op waits while the queue still has room.
  task automatic test_window_full();
    int unsigned earlier;
    earlier = window_only_seen;
    for (int n = 0; n < WINDOW_OPS; n++) begin
      present(1'b1, 1'b0, '0, '0, column_index(100 * n, 1), '0, '1, '0, ridx_t'(n));
    end
    present(1'b0, 1'b0, '0, '0, column_index(900, 1), random_vec(), 32'h1, '0, '0);
    drain();
    check(window_only_seen > earlier + 20, "window full with room in the queue not seen");
  endtask

  // Gathers held off the port while short scatters behind them finish fill
  // the queue. The ops behind the first gather leave the window before it
  // retires.
  task automatic test_queue_full();
    int unsigned earlier;
    int unsigned writes_earlier;
    earlier    = queue_full_seen;
    busy_force = 1'b1;
    present(1'b1, 1'b0, vmaddr_t'(2 * 5), '0, column_index(0, 1), '0, '1, '0, 5'd1);
    for (int n = 1; n < QUEUE_OPS; n++) begin
      present(1'b0, 1'b0, vmaddr_t'(2 * (8 + n)), '0, column_index(n, 7), random_vec(), 32'h3, '0, '0);
    end
    repeat (40) @(negedge clk);
    check(queue_free == 0 && window_free == WINDOW_OPS, "queue full of finished ops behind a held gather");
    writes_earlier = gathers_written;
    busy_force    = 1'b0;
    drain();
    check(queue_full_seen > earlier + 10, "queue full not seen");
    check(gathers_written == writes_earlier + 1, "held gather not written after the port freed");
  endtask

  // A scatter and a gather on one address, with the first op in the window
  // and with it finished and waiting to retire behind a held gather.
  task automatic test_same_address();
    vreg_t idx;
    idx = column_index(40, 0);
    for (int phase = 0; phase < 2; phase++) begin
      busy_force = phase == 1;
      if (phase == 1) begin
        present(1'b1, 1'b0, '0, '0, column_index(300, 1), '0, '1, '0, 5'd2);
      end
      present(1'b0, 1'b0, vmaddr_t'(2 * 3), '0, idx, random_vec(), '1, '0, '0);
      if (phase == 1) repeat (12) @(negedge clk);
      present(1'b1, 1'b0, vmaddr_t'(2 * 3), '0, idx, '0, '1, '0, 5'd3);
      present(1'b0, 1'b0, vmaddr_t'(2 * 3), '0, idx, random_vec(), 32'h8000_0001, '0, '0);
      present(1'b1, 1'b0, vmaddr_t'(2 * 3), '0, idx, '0, 32'h0000_ffff, '0, 5'd4);
      busy_force = 1'b0;
      drain();
    end
  endtask

  // Reset with ops in both phases, then an access on every input in the
  // first cycle after it.
  task automatic test_reset();
    busy_force = 1'b1;
    present(1'b1, 1'b0, '0, '0, column_index(500, 1), '0, '1, '0, 5'd6);
    present(1'b0, 1'b0, '0, '0, random_index(4096), random_vec(), 32'h1, '0, '0);
    present(1'b0, 1'b0, '0, '0, random_index(4096), random_vec(), 32'h2, '0, '0);
    repeat (10) @(negedge clk);
    for (int n = 0; n < WINDOW_OPS; n++) begin
      present(1'b1, 1'b0, '0, '0, column_index(600 + 40 * n, 1), '0, '1, '0, ridx_t'(10 + n));
    end
    repeat (3) @(negedge clk);
    check(window_full && u_dut.ent_done_q != '0, "reset without ops in both phases");

    rst_n       = 1'b0;
    block_force = '1;
    repeat (2) @(negedge clk);
    ops_open.delete();
    exp_store.delete();
    exp_read.delete();
    for (int h = 0; h < HALVES; h++) ref_mem[h] = mem[h];
    window_free = WINDOW_OPS;
    queue_free  = QUEUE_OPS;

    // first cycle after reset: an op, blocked columns and a busy port
    rst_n = 1'b1;
    present(1'b1, 1'b0, '0, '0, random_index(1 << 16), '0, '1, '0, 5'd7);
    block_force = '0;
    busy_force  = 1'b0;
    check(!retire && !vrf_we && use_col == '0, "retire or column use in the cycle after reset");
    present(1'b0, 1'b0, '0, '0, random_index(1 << 16), random_vec(), '1, '0, '0);
    drain();
  endtask

  // A gather whose write-back is held while younger ops finish their
  // accesses: the younger ops leave the window first.
  task automatic test_held_writeback();
    int unsigned leaves;
    busy_force = 1'b1;
    present(1'b1, 1'b0, '0, '0, random_index(256), '0, '1, '0, 5'd9);
    repeat (20) @(negedge clk);
    leaves = 0;
    for (int n = 0; n < 3; n++) begin
      present(n == 1, n == 2, vmaddr_t'(draw()), vmaddr_t'(130), random_index(4096), random_vec(), '1, '0,
              5'd10);
    end
    repeat (60) @(negedge clk);
    check(window_free == WINDOW_OPS && queue_free == QUEUE_OPS - 4, "younger ops left the window behind a held gather");
    busy_force = 1'b0;
    drain();
  endtask

  task automatic test_random(input int unsigned ops, input int unsigned span);
    for (int n = 0; n < ops; n++) random_op(span);
    drain();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d, read latency %0d", seed, RDATA_LAT);
    rng         = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 20);
    rst_n       = 1'b0;
    accept      = 1'b0;
    block_pct   = 0;
    busy_pct    = 0;
    busy_force  = 1'b0;
    block_force = '0;
    next_tag    = '0;
    window_free = WINDOW_OPS;
    queue_free  = QUEUE_OPS;
    for (int r = 0; r < RDATA_LAT; r++) begin
      read_pipe_valid[r] = '0;
      read_pipe_data[r]  = '0;
    end
    for (int h = 0; h < HALVES; h++) begin
      mem[h]     = VM_COL_W'(draw());
      ref_mem[h] = mem[h];
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("window full, queue open");
    test_window_full();
    $display("queue full behind a held gather");
    test_queue_full();
    $display("held write-back");
    test_held_writeback();
    $display("scatter and gather on one address");
    test_same_address();
    $display("random ops, no backpressure");
    test_random(400, 4096);
    $display("random ops with column blocks and a busy port");
    block_pct = 20;
    busy_pct  = 30;
    test_random(400, 512);
    test_random(300, 64);
    $display("reset with ops in both phases");
    block_pct = 10;
    test_reset();
    test_random(200, 1024);
    block_pct = 0;
    busy_pct  = 0;

    check(ops_open.size() == 0, $sformatf("%0d ops never retired", ops_open.size()));
    check(exp_store.size() == 0, $sformatf("%0d column stores missing", exp_store.size()));
    check(exp_read.size() == 0, $sformatf("%0d column reads missing", exp_read.size()));
    check(queue_full_seen > 0 && window_only_seen > 0, "limits not reached");
    for (int h = 0; h < HALVES; h++) begin
      if (mem[h] != ref_mem[h]) begin
        check(1'b0, $sformatf("memory halfword %h is %h, expected %h", h, mem[h], ref_mem[h]));
        break;
      end
    end
    $display("  %0d ops, %0d gathers written, %0d column reads, %0d column writes", accepted_ops, gathers_written,
             column_reads, column_writes);
    $display("  window full %0d cycles (%0d with room in the queue), queue full %0d cycles", window_full_seen,
             window_only_seen, queue_full_seen);
    $display("vlsu_sched: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "vlsu_sched unit test failed");
    end
    $finish;
  end

endmodule
