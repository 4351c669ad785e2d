// Checker for pds_decode, bound into its instance.
module pds_decode_chk
  import pds_pkg::*;
(
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic                      issue,
  input tag_t                      issue_tag,
  input pc_t                       issue_pc,
  input pc_t                       expected_pc,
  input logic                      hold,
  input logic                      stopped,
  input logic                      redirect,
  input logic                      running,
  input logic                      halted,
  input logic                      fault,
  input logic                      done,
  input logic [$clog2(MAX_LAT+1)-1:0] drain,
  input logic [2:0]                op_valid,         // LS, FMA, ALU
  input vport_t [8:0]              op_ports,         // port_a, port_b, port_c of each
  input logic [VRF_RD_PORTS-1:0]   vrd_en,
  input logic [2:0]                window_free,
  input logic [3:0]                sched_free,
  input logic                      sched_rr,         // scheduler op in RR this cycle
  input logic                      sched_retire,
  input logic                      window_full,
  input logic                      queue_full,
  input logic                      sched_empty,
  input logic [2:0]                issue_nwords,
  input fault_e                    fault_cause,
  input logic                      consider,
  input logic                      on_path,
  input logic                      interlock,
  input logic                      gather_hit,
  input logic                      sched_hold,
  input logic                      vsync_hold,
  input logic                      port_hold,
  input logic                      resolve,
  input logic                      br_valid,
  input pc_t                       br_target,
  input logic                      loop_valid,
  input word_t                     loop_count,
  input pc_t                       loop_start,
  input pc_t                       next_pc,
  input loop_state_t [2:0]         loops,
  input logic                      loop_back,
  input pc_t                       de_pc,
  input logic                      bp_stop,
  input logic [3:0]                bp_en,
  input pc_t [3:0]                 bp_pc,
  input logic                      resume,
  input logic                      step,
  input logic                      preempt_req,
  input logic                      preempted,
  input logic                      ctx_core_rd,
  input logic                      ctx_answer
);

  localparam int unsigned WINDOW_OPS = 4;
  localparam int unsigned QUEUE_OPS  = 8;

  logic [2:0] window_open;
  logic [3:0] queue_open;

  assign window_open = window_free + 3'(sched_rr);
  assign queue_open  = sched_free + 4'(sched_rr);

  // ISSUE ORDER
  a_no_issue_in_hold: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    hold |-> !issue
  ) else $error("bundle issued in the cycle after a control op or sb");

  a_no_issue_stopped: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (stopped || redirect || !running) |-> !issue
  ) else $error("bundle issued while stopped, redirecting or idle");

  a_issue_on_path: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    issue |-> issue_pc == expected_pc
  ) else $error("bundle issued off the architectural path");

  a_tag_steps: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    issue |=> issue_tag == $past(issue_tag) + 1'b1
  ) else $error("issue tag did not step by one");

  // RUN CONTROL
  a_halted_drained: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    halted |-> drain == '0 && !issue
  ) else $error("halted with ops outstanding");

  a_fault_pulse: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    fault |=> !fault
  ) else $error("fault held longer than one cycle");

  a_done_idle: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    done |-> !running
  ) else $error("done pulsed while the kernel still runs");

  // SWITCH
  a_no_issue_preempt: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    preempt_req |-> !issue
  ) else $error("bundle issued while a switch is requested");

  a_preempted_pulse: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    preempted |=> !preempted
  ) else $error("preempted held longer than one cycle");

  a_preempted_idle: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    preempted |-> !running && !halted && !done && !fault && drain == '0
  ) else $error("preempted while the kernel runs or ops are outstanding");

  a_ctx_answer_timed: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_answer |-> $past(ctx_core_rd, 2)
  ) else $error("context row data driven outside a read of the core row");

  // SCHEDULER CREDITS
  // The scheduler has not yet received the op in RR, so its own free
  // places are decode's credits plus that op.
  a_credit_range: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    window_open <= 3'(WINDOW_OPS) && queue_open <= 4'(QUEUE_OPS)
    && sched_free <= 4'(window_free) + 4'(QUEUE_OPS - WINDOW_OPS)
  ) else $error("more scheduler credits than places");

  a_credit_window_full: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    window_full == (window_open == '0)
  ) else $error("scheduler window full flag disagrees with decode's credits");

  a_credit_queue_full: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    queue_full == (queue_open == '0)
  ) else $error("scheduler queue full flag disagrees with decode's credits");

  a_credit_empty: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_empty == (queue_open == 4'(QUEUE_OPS))
  ) else $error("scheduler empty flag disagrees with decode's credits");

  a_retire_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_retire |-> !sched_empty
  ) else $error("scheduler retired an entry while empty");

  a_credit_no_issue: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (sched_free == '0 || window_free == '0) |=> !sched_rr
  ) else $error("scheduler op issued with no free window or queue place");

  // VRF READ PORTS
  // Every port named by an op must be enabled, and no two operands share one.
  logic ports_ok;

  always_comb begin
    logic [VRF_RD_PORTS-1:0] used;
    used     = '0;
    ports_ok = 1'b1;
    for (int i = 0; i < 9; i++) begin
      if (op_valid[i / 3] && op_ports[i] != VPORT_NONE) begin
        if (op_ports[i] >= vport_t'(VRF_RD_PORTS)) begin
          ports_ok = 1'b0;
        end else begin
          if (used[op_ports[i]] || !vrd_en[op_ports[i]]) begin
            ports_ok = 1'b0;
          end
          used[op_ports[i]] = 1'b1;
        end
      end
    end
    if (used != vrd_en) begin
      ports_ok = 1'b0;
    end
  end

  a_vrf_ports: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ports_ok
  ) else $error("VRF read ports disagree with the issued ops");

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  localparam int unsigned LINE_WORDS = PROG_LINE_W / SYL_W;

  // BUNDLE LENGTHS
  // Coverage in Verilator merges the cover points of a generate loop into one, so
  // every value has a line of its own here.
`define PDS_COVER_LEN(words) \
  c_len_``words: cover property (@(posedge clk_i) disable iff (!rst_ni) issue && issue_nwords == 3'(words));
  `PDS_COVER_LEN(1)
  `PDS_COVER_LEN(2)
  `PDS_COVER_LEN(3)
  `PDS_COVER_LEN(4)
  `PDS_COVER_LEN(5)
  `PDS_COVER_LEN(6)
  `PDS_COVER_LEN(7)
`undef PDS_COVER_LEN

  c_straddle: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    issue && 32'(issue_pc % LINE_WORDS) + 32'(issue_nwords) > LINE_WORDS
  );

  // ILLEGAL BUNDLES
`define PDS_COVER_CAUSE(cause) \
  c_``cause: cover property (@(posedge clk_i) disable iff (!rst_ni) fault && fault_cause == cause);
  `PDS_COVER_CAUSE(FAULT_SLOT_ORDER)
  `PDS_COVER_CAUSE(FAULT_BAD_SLOT)
  `PDS_COVER_CAUSE(FAULT_BAD_OP)
  `PDS_COVER_CAUSE(FAULT_RESERVED)
  `PDS_COVER_CAUSE(FAULT_S1_BRANCH)
  `PDS_COVER_CAUSE(FAULT_VRF_PORTS)
  `PDS_COVER_CAUSE(FAULT_DUP_DEST)
  `PDS_COVER_CAUSE(FAULT_EXT)
  `PDS_COVER_CAUSE(FAULT_TOO_LONG)
`undef PDS_COVER_CAUSE

  // LOOPS
  logic [2:0] ends_here;
  logic       exits_body;

  always_comb begin
    exits_body = 1'b0;
    for (int level = 0; level < 3; level++) begin
      ends_here[level] = loops[level].active && loops[level].last == de_pc;
      if (loops[level].active && (br_target < loops[level].start || br_target > loops[level].last)) begin
        exits_body = 1'b1;
      end
    end
  end

  c_loop_count_zero: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve && loop_valid && loop_count == '0
  );

  c_loop_count_one: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve && loop_valid && loop_count == 32'd1
  );

  c_loop_nested_end: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    issue && loop_back && !$onehot0(ends_here)
  );

  c_loop_branch_out: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve && br_valid && exits_body
  );

  c_loop_body_next: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve && loop_valid && loop_count != '0 && loop_start == next_pc
  );

  // INTERLOCKS
  logic waits;

  assign waits = consider && on_path && interlock;

  c_port_hold: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    waits && port_hold
  );

  c_gather_hold: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    waits && gather_hit
  );

  c_sched_window_wait: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    waits && sched_hold && window_full && !queue_full
  );

  c_sched_queue_wait: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    waits && sched_hold && queue_full
  );

  c_vsync_hold: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    waits && vsync_hold
  );

  // RUN CONTROL
  logic from_bp_q;      // halted at a breakpoint, not yet resumed
  logic resumed_q;      // resumed from a breakpoint, next bundle not yet issued

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      from_bp_q <= 1'b0;
      resumed_q <= 1'b0;
    end else begin
      if (bp_stop) begin
        from_bp_q <= 1'b1;
      end else if (resume || step) begin
        from_bp_q <= 1'b0;
      end
      if (resume && from_bp_q) begin
        resumed_q <= 1'b1;
      end else if (issue || !running) begin
        resumed_q <= 1'b0;
      end
    end
  end

  c_halted: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    halted && !from_bp_q
  );

  c_step: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    step
  );

`define PDS_COVER_BP(bp) \
  c_bp_``bp: cover property (@(posedge clk_i) disable iff (!rst_ni) bp_stop && bp_en[bp] && bp_pc[bp] == de_pc);
  `PDS_COVER_BP(0)
  `PDS_COVER_BP(1)
  `PDS_COVER_BP(2)
  `PDS_COVER_BP(3)
`undef PDS_COVER_BP

  c_resume_in_loop: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    resume && from_bp_q && (loops[0].active || loops[1].active || loops[2].active)
  );

  c_resume_interlock: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    resumed_q && waits
  );

endmodule

bind pds_decode pds_decode_chk u_pds_decode_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .issue        (trace.issue),
  .issue_tag    (trace.issue_tag),
  .issue_pc     (trace.issue_pc),
  .expected_pc  (expected_pc_q),
  .hold         (hold_q),
  .stopped      (stopped_q),
  .redirect     (redirect_q),
  .running      (running_q),
  .halted       (run.halted),
  .fault        (run.fault),
  .done         (run.done),
  .drain        (drain_q),
  .op_valid     ({vissue_alu.op.valid, vissue_fma.op.valid, vissue_ls.op.valid}),
  .op_ports     ({vissue_alu.op.port_c, vissue_alu.op.port_b, vissue_alu.op.port_a,
                  vissue_fma.op.port_c, vissue_fma.op.port_b, vissue_fma.op.port_a,
                  vissue_ls.op.port_c, vissue_ls.op.port_b, vissue_ls.op.port_a}),
  .vrd_en       (vrf_rd.en),
  .window_free  (u_hold.window_free_q),
  .sched_free   (sched_free),
  .sched_rr     (vissue_ls.op.valid && ((vissue_ls.op.op >= LS_VLDST && vissue_ls.op.op <= LS_VLDC)
                                     || vissue_ls.op.op == LS_VGATHER_CSR
                                     || vissue_ls.op.op == LS_VSCATTER_CSR)),
  .sched_retire (lsu_status.sched_retire),
  .window_full  (lsu_status.sched_window_full),
  .queue_full   (lsu_status.sched_queue_full),
  .sched_empty  (lsu_status.sched_empty),
  .issue_nwords (trace.issue_nwords),
  .fault_cause (run.fault_cause),
  .consider    (consider),
  .on_path     (on_path),
  .interlock   (interlock),
  .gather_hit  (gather_hit),
  .sched_hold  (sched_hold),
  .vsync_hold  (vsync_hold),
  .port_hold   (port_hold),
  .resolve     (resolve_q),
  .br_valid    (sissue.br_valid),
  .br_target   (sissue.br_target),
  .loop_valid  (sissue.loop_valid),
  .loop_count  (sissue.loop_count),
  .loop_start  (sissue.loop_start),
  .next_pc     (pending_next_pc_q),
  .loops       (loop_q),
  .loop_back   (loop_back),
  .de_pc       (de_pc_q),
  .bp_stop     (bp_stop),
  .bp_en       (run.bp_en),
  .bp_pc       (run.bp_pc),
  .resume      (resume),
  .step        (step),
  .preempt_req (run.preempt_req),
  .preempted   (run.preempted),
  .ctx_core_rd (ctx_req_i.rd && ctx_req_i.row == CTX_ROW_CORE),
  .ctx_answer  (ctx_rdata_o != '0)
);
