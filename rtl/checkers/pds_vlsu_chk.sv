// Checker for pds_vlsu: bank ownership, client order, scheduler occupancy and order, context rows, and the bounded waits.
module pds_vlsu_chk
  import pds_pkg::*;
#(
  parameter int unsigned NCOLS      = VM_BANKS * VM_COLS,
  parameter int unsigned WAIT_BOUND = 48,   // cycles from request to grant, with decode leaving the holes asked for
  parameter int unsigned AGE_LIMIT  = 16    // cycles a client waits before it is aged
) (
  input logic                            clk_i,
  input logic                            rst_ni,

  input logic                            dma_req,
  input logic                            dma_gnt,
  input logic                            host_req,
  input logic                            host_gnt,
  input logic                            ctx_req,
  input logic                            ctx_gnt,
  input logic                            ctx_use,       // a context row on the banks
  input logic                            age_hold,
  input logic                            sched_hold,    // age_hold of a gather kept off the write port
  input logic                            fixed_hold,    // issue hole between an sb's read and write-back
  input logic [1:0]                      client_aged,
  input logic [1:0]                      client_hold,   // age_hold of each client

  input logic [NCOLS-1:0]                fixed_use,
  input logic [NCOLS-1:0][VM_ROW_W-1:0]  fixed_row,
  input logic [NCOLS-1:0]                sched_use,
  input logic [NCOLS-1:0]                sched_block,
  input logic [NCOLS-1:0]                ram_ce,        // arbiter result
  input logic [NCOLS-1:0][VM_ROW_W-1:0]  ram_addr,
  input logic [NCOLS-1:0]                ram_we,
  input logic [NCOLS-1:0]                col_ce,        // column pins
  input logic [NCOLS-1:0]                col_we,
  input logic [1:0][NCOLS-1:0]           client_need,
  input logic [1:0][NCOLS-1:0]           client_we,
  input logic [1:0][VM_ROW_W-1:0]        client_row,
  input logic [1:0]                      client_want,
  input logic [1:0]                      client_wb,
  input logic [1:0]                      client_grant,
  input logic [2:0]                      hold,          // DMA, host window, fixed-path sb
  input logic [2:0][NCOLS-1:0]           hold_cols,
  input logic [2:0][VM_ROW_W-1:0]        hold_row,
  input logic [NCOLS-1:0]                sched_we,
  input logic [NCOLS-1:0][VM_ROW_W-1:0]  sched_row,

  input logic                            sched_accept,
  input logic                            sched_load,
  input tag_t                            sched_tag,
  input logic                            window_full,
  input logic                            queue_full,
  input logic                            sched_empty,
  input logic [2:0]                      sched_leave,
  input logic                            sched_retire,
  input logic [3:0]                      window_ops,      // window places held
  input logic [3:0]                      finished_ops,    // queue entries that have left the window
  input tag_t                            sched_retire_tag,
  input logic                            fixed_vrf_we,
  input logic                            sched_vrf_we,
  input tag_t                            sched_vrf_tag,
  input logic                            sched_wb_stalled, // finished gather waiting for the port
  input logic [VM_BANKS-1:0]             csr_want,
  input logic [VM_BANKS-1:0]             csr_grant,
  input logic                            csr_hold       // age_hold of the CSR lines
);

  // BOUNDED WAIT
  // Cycles in which the context engine has the banks, or takes them next
  // cycle, are left out of the count: a kernel switch moves its rows
  // first, and the switch budget holds that wait.
  localparam int unsigned BOUND_W = $clog2(WAIT_BOUND + 2);

  logic                    ctx_busy;
  logic [1:0][BOUND_W-1:0] waited;

  assign ctx_busy = ctx_use || ctx_req;

  // A byte write takes two grants, and each is held to the bound.
  always_ff @(posedge clk_i) begin
    for (int x = 0; x < 2; x++) begin
      if (!rst_ni || !client_want[x] || client_grant[x]) begin
        waited[x] <= '0;
      end else if (!ctx_busy && waited[x] <= BOUND_W'(WAIT_BOUND)) begin
        waited[x] <= waited[x] + BOUND_W'(1);
      end
    end
  end

  a_dma_wait_bound: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    waited[0] <= BOUND_W'(WAIT_BOUND)
  ) else $error("DMA request waited more than %0d cycles", WAIT_BOUND);

  a_host_wait_bound: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    waited[1] <= BOUND_W'(WAIT_BOUND)
  ) else $error("host request waited more than %0d cycles", WAIT_BOUND);

  // CSR LINE BANKS
  // A bank that a CSR line asks for is granted within WAIT_BOUND cycles
  // outside context-engine cycles, the same bound as DMA and host.
  logic [VM_BANKS-1:0][BOUND_W-1:0] csr_waited;

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < VM_BANKS; b++) begin
      if (!rst_ni || !csr_want[b] || csr_grant[b]) begin
        csr_waited[b] <= '0;
      end else if (!ctx_busy && csr_waited[b] <= BOUND_W'(WAIT_BOUND)) begin
        csr_waited[b] <= csr_waited[b] + BOUND_W'(1);
      end
    end
  end

  for (genvar b = 0; b < VM_BANKS; b++) begin : g_csr_wait
    a_csr_wait_bound: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      csr_waited[b] <= BOUND_W'(WAIT_BOUND)
    ) else $error("CSR line waited more than %0d cycles for bank %0d", WAIT_BOUND, b);
  end

  // CLIENT ORDER
  // A CSR line is refused a bank only for the context engine, the fixed
  // path or an aged client on one of its columns. An aged client's columns
  // are kept from the scheduler.
  logic [NCOLS-1:0]    aged_cols;
  logic [NCOLS-1:0]    csr_cols;
  logic [VM_BANKS-1:0] bank_above;

  always_comb begin
    aged_cols = '0;
    for (int x = 0; x < 2; x++) begin
      if (client_aged[x]) begin
        aged_cols |= client_need[x];
      end
    end
    for (int b = 0; b < VM_BANKS; b++) begin
      csr_cols[b*VM_COLS +: VM_COLS] = {VM_COLS{csr_grant[b]}};
      bank_above[b] = ctx_use || ((fixed_use | aged_cols)
                                  & (NCOLS'({VM_COLS{1'b1}}) << (b * VM_COLS))) != '0;
    end
  end

  a_csr_above_sched: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (csr_want & ~csr_grant & ~bank_above) == '0
  ) else $error("CSR line refused a bank that no higher client holds");

  a_csr_under_fixed: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (csr_grant & bank_above) == '0
  ) else $error("CSR line granted a bank that a higher client holds");

  a_aged_cols_kept: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (sched_use & aged_cols) == '0
  ) else $error("scheduler on a column of an aged client");

  // CONTEXT ROWS
  a_ctx_granted: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_req |-> ctx_gnt
  ) else $error("context row request not granted at once");

  a_ctx_alone: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_use |-> fixed_use == '0 && sched_use == '0 && client_grant == '0
  ) else $error("another access on the banks beside a context row");

  a_gnt_with_req: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (dma_gnt |-> dma_req) and (host_gnt |-> host_req)
  ) else $error("grant without a request");

  // A client's hole request is registered, so it follows a cycle of waiting.
  a_age_hold_waiting: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    age_hold |-> sched_hold || fixed_hold
                 || (client_hold[0] && $past(dma_req && !dma_gnt))
                 || (client_hold[1] && $past(host_req && !host_gnt))
                 || (csr_hold && $past((csr_want & ~csr_grant) != '0))
  ) else $error("age_hold with no client waiting");

  // AGING
  // A client counts as waiting in every cycle it requests without a grant, and
  // a grant or a cycle without a request starts the count again.
  localparam int unsigned HELD_W = $clog2(AGE_LIMIT + 1);

  // The count runs to the client's gnt, so a write-back carries the age of
  // its read.
  logic [1:0]              client_req;
  logic [1:0]              client_gnt;
  logic [1:0][HELD_W-1:0]  held;

  assign client_req = {host_req, dma_req};
  assign client_gnt = {host_gnt, dma_gnt};

  always_ff @(posedge clk_i) begin
    for (int x = 0; x < 2; x++) begin
      if (!rst_ni || !client_req[x] || client_gnt[x]) begin
        held[x] <= '0;
      end else if (held[x] < HELD_W'(AGE_LIMIT)) begin
        held[x] <= held[x] + HELD_W'(1);
      end
    end
  end

  for (genvar x = 0; x < 2; x++) begin : g_aging
    a_aged_after_limit: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      (client_hold[x] |-> $past(held[x]) == HELD_W'(AGE_LIMIT))
      and ((client_grant[x] && client_aged[x]) |-> held[x] == HELD_W'(AGE_LIMIT))
    ) else $error("%s client aged after waiting %0d cycles", (x == 0) ? "DMA" : "host", held[x]);
  end

  // FIXED PATH NEVER REFUSED
  logic [NCOLS-1:0] client_cols;
  logic             row_ok;

  always_comb begin
    client_cols = '0;
    for (int x = 0; x < 2; x++) begin
      if (client_grant[x]) begin
        client_cols |= client_need[x];
      end
    end

    row_ok = 1'b1;
    for (int k = 0; k < NCOLS; k++) begin
      if (fixed_use[k] && ram_addr[k] != fixed_row[k]) begin
        row_ok = 1'b0;
      end
    end
  end

  a_fixed_served: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (fixed_use & ~ram_ce) == '0 && row_ok
  ) else $error("fixed-path column access not presented to the bank");

  a_one_owner: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (fixed_use & (sched_use | client_cols | csr_cols)) == '0
    && (sched_use & (client_cols | csr_cols)) == '0
    && (csr_cols & client_cols) == '0
    && (client_need[0] & client_need[1] & {NCOLS{&client_grant}}) == '0
  ) else $error("two clients on one bank column");

  a_sched_respects_block: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (sched_use & sched_block) == '0
  ) else $error("scheduler used a blocked column");

  // HELD ELEMENTS
  // No client or scheduler write is granted on an element held by another
  // hold, or by its own client unless it is that client's write-back.
  logic held_client_write;
  logic held_sched_write;

  always_comb begin
    held_client_write = 1'b0;
    held_sched_write  = 1'b0;
    for (int y = 0; y < 3; y++) begin
      for (int x = 0; x < 2; x++) begin
        if (hold[y] && client_grant[x] && !(x == y && client_wb[x])
            && (client_need[x] & client_we[x] & hold_cols[y]) != '0 && client_row[x] == hold_row[y]) begin
          held_client_write = 1'b1;
        end
      end
      for (int k = 0; k < NCOLS; k++) begin
        if (hold[y] && hold_cols[y][k] && sched_use[k] && sched_we[k] && sched_row[k] == hold_row[y]) begin
          held_sched_write = 1'b1;
        end
      end
    end
  end

  a_held_element: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !held_client_write && !held_sched_write
  ) else $error("write granted on a held element");

  // NO WRITE IN RESET
  // Judged at the reset edges themselves, so these have no disable. The
  // column pins and the arbiter's result are both checked.
  a_no_write_in_reset: assert property (
    @(posedge clk_i)
    !rst_ni |-> (col_ce & col_we) == '0 && (ram_ce & ram_we) == '0
  ) else $error("bank columns written at a clock edge with rst_ni low");

  a_no_access_after_reset: assert property (
    @(posedge clk_i)
    $past(!rst_ni) |-> col_ce == '0
  ) else $error("bank column enabled in the cycle after a reset edge");

  // SCHEDULER
  localparam int unsigned WINDOW_OPS = 4;
  localparam int unsigned QUEUE_OPS  = 8;
  localparam int unsigned CNT_W      = $clog2(QUEUE_OPS + 1);
  localparam int unsigned PTR_W      = $clog2(QUEUE_OPS);

  a_no_op_past_limits: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_accept |-> !window_full && !queue_full
  ) else $error("scheduler op with a full window or a full queue");

  a_vrf_port: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !(fixed_vrf_we && sched_vrf_we)
  ) else $error("gather write in a fixed-path load cycle");

  // OCCUPANCY AND ORDER
  // Ops are counted here from accept, leave and retire, and their tags kept
  // in issue order, so a retire is checked against the oldest op. An op in
  // the window has not left it, so the ops in the window plus those waiting
  // to retire are every op accepted and not retired.
  logic [CNT_W-1:0]               ops_q;
  logic [CNT_W-1:0]               window_q;
  logic [PTR_W-1:0]               oldest_q;
  logic [PTR_W-1:0]               newest_q;
  tag_t [QUEUE_OPS-1:0]           op_tag_q;
  logic [QUEUE_OPS-1:0]           op_load_q;
  logic                           accepted;

  assign accepted = sched_accept && !window_full && !queue_full;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ops_q    <= '0;
      window_q <= '0;
      oldest_q <= '0;
      newest_q <= '0;
    end else begin
      if (accepted) begin
        op_tag_q[newest_q]  <= sched_tag;
        op_load_q[newest_q] <= sched_load;
        newest_q            <= newest_q + PTR_W'(1);
      end
      if (sched_retire) begin
        oldest_q <= oldest_q + PTR_W'(1);
      end
      ops_q    <= ops_q + CNT_W'(accepted) - CNT_W'(sched_retire);
      window_q <= window_q + CNT_W'(accepted) - CNT_W'(sched_leave);
    end
  end

  a_sched_count: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ops_q <= CNT_W'(QUEUE_OPS) && sched_empty == (ops_q == '0)
    && queue_full == (ops_q == CNT_W'(QUEUE_OPS))
  ) else $error("scheduler queue status does not match %0d ops not retired", ops_q);

  a_window_count: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    window_q <= CNT_W'(WINDOW_OPS) && window_q <= ops_q && CNT_W'(window_ops) == window_q
    && window_full == (window_q == CNT_W'(WINDOW_OPS))
  ) else $error("scheduler window holds %0d places against %0d ops counted", window_ops, window_q);

  // Every op not retired is either in the window or has left it, never both
  // and never neither, so none is lost or counted twice.
  a_phases_cover_queue: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    CNT_W'(window_ops) + CNT_W'(finished_ops) == ops_q
  ) else $error("%0d window ops and %0d finished ops against %0d not retired", window_ops, finished_ops, ops_q);

  a_leave_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    CNT_W'(sched_leave) <= window_q
  ) else $error("scheduler window freed more places than it held");

  a_retire_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_retire |-> ops_q != '0 && finished_ops != '0
  ) else $error("scheduler retire with no finished op");

  a_retire_in_order: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_retire |-> sched_retire_tag == op_tag_q[oldest_q]
  ) else $error("scheduler op tag %0d retired out of issue order", sched_retire_tag);

  a_gather_retires: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_retire |-> (sched_vrf_we == op_load_q[oldest_q])
  ) else $error("scheduler retire without its gather write, or a gather write without a retire");

  a_gather_port_bound: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_wb_stalled |-> ##[0:WAIT_BOUND] sched_vrf_we
  ) else $error("finished gather kept off the LS port for %0d cycles", WAIT_BOUND);

  a_gather_in_order: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_vrf_we |-> sched_retire && sched_vrf_tag == op_tag_q[oldest_q]
  ) else $error("gather tag %0d written out of issue order", sched_vrf_tag);

  c_window_full_queue_open: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    window_full && !queue_full
  );

  c_queue_full: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    queue_full
  );

  // COVER POINTS
  // An aged client held out by a scheduler op, then granted. Client 0 is the DMA and 1 the host.
  c_dma_hold_on_sched: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    client_hold[0] && (client_need[0] & sched_use) != '0
  );

  c_host_hold_on_sched: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    client_hold[1] && (client_need[1] & sched_use) != '0
  );

  c_dma_aged_grant: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    client_grant[0] && client_aged[0]
  );

  c_host_aged_grant: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    client_grant[1] && client_aged[1]
  );

endmodule

bind pds_vlsu pds_vlsu_chk u_pds_vlsu_chk (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .dma_req          (dma_port.req),
  .dma_gnt          (dma_port.gnt),
  .host_req         (host_port.req),
  .host_gnt         (host_port.gnt),
  .ctx_req          (ctx_port.req),
  .ctx_gnt          (ctx_port.gnt),
  .ctx_use          (ctx_use),
  .age_hold         (status.age_hold),
  .sched_hold       (sched_age_hold),
  .fixed_hold       (fixed_issue_hold),
  .client_aged      (client_aged),
  .client_hold      (client_age_hold),
  .fixed_use        (fixed_use),
  .fixed_row        (fixed_row),
  .sched_use        (sched_use),
  .sched_block      (sched_block),
  .ram_ce           (ram_ce),
  .ram_addr         (ram_addr),
  .ram_we           (ram_we),
  .col_ce           (col_ce),
  .col_we           (col_we),
  .client_need      (client_need),
  .client_we        (client_we),
  .client_row       (client_row),
  .client_want      (client_want),
  .client_wb        (client_wb),
  .client_grant     (client_grant),
  .hold             (hold),
  .hold_cols        (hold_cols),
  .hold_row         (hold_row),
  .sched_we         (sched_we),
  .sched_row        (sched_row),
  .sched_accept     (sched_op),
  .sched_load       (sched_load),
  .sched_tag        (op.tag),
  .window_full      (status.sched_window_full),
  .queue_full       (status.sched_queue_full),
  .sched_empty      (status.sched_empty),
  .sched_leave      (status.sched_leave),
  .sched_retire     (status.sched_retire),
  .window_ops       (4'($countones(u_sched.slot_valid_q))),
  .finished_ops     (4'($countones(u_sched.ent_done_q))),
  .sched_retire_tag (u_sched.ent_tag_q[u_sched.head_q]),
  .fixed_vrf_we     (fixed_vrf_we),
  .sched_vrf_we     (sched_vrf_we),
  .sched_vrf_tag    (sched_vrf_tag),
  .sched_wb_stalled (u_sched.wb_stalled),
  .csr_want         (csr_line.want),
  .csr_grant        (csr_line.grant),
  .csr_hold         (csr_line.age_hold)
);
