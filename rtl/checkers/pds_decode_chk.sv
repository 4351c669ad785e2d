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
  input logic [3:0]                drain,
  input logic [2:0]                op_valid,         // LS, FMA, ALU
  input vport_t [8:0]              op_ports,         // port_a, port_b, port_c of each
  input logic [VRF_RD_PORTS-1:0]   vrd_en,
  input logic [2:0]                sched_free,
  input logic                      sched_rr,         // scheduler op in RR this cycle
  input logic                      sched_retire,
  input logic                      sched_full,
  input logic                      sched_empty
);

  localparam int unsigned SCHED_OPS = 4;

  logic [2:0] sched_open;

  assign sched_open = sched_free + 3'(sched_rr);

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

  // SCHEDULER CREDITS
  // The scheduler has not yet received the op in RR, so its own free
  // entries are decode's credits plus that op.
  a_credit_range: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_open <= 3'(SCHED_OPS)
  ) else $error("more scheduler credits than entries");

  a_credit_full: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_full == (sched_open == '0)
  ) else $error("scheduler full flag disagrees with decode's credits");

  a_credit_empty: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_empty == (sched_open == 3'(SCHED_OPS))
  ) else $error("scheduler empty flag disagrees with decode's credits");

  a_retire_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_retire |-> !sched_empty
  ) else $error("scheduler retired an entry while empty");

  a_credit_no_issue: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sched_free == '0 |=> !sched_rr
  ) else $error("scheduler op issued with no free entry");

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
  .sched_free   (sched_free_q),
  .sched_rr     (vissue_ls.op.valid && ((vissue_ls.op.op >= LS_VLDST && vissue_ls.op.op <= LS_VLDC)
                                     || vissue_ls.op.op == LS_VGATHER_CSR
                                     || vissue_ls.op.op == LS_VSCATTER_CSR)),
  .sched_retire (lsu_status.sched_retire),
  .sched_full   (lsu_status.sched_full),
  .sched_empty  (lsu_status.sched_empty)
);
