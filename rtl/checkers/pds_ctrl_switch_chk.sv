// Checker for pds_ctrl_switch, bound into every instance.
module pds_ctrl_switch_chk
  import pds_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  running,
  input logic                  halted,
  input logic                  active_slot,
  input logic                  done,
  input logic                  preempted,
  input logic                  issue,
  input logic                  halt_write,
  input logic                  halt_req,
  input logic                  preempt_ok,
  input logic                  start,
  input logic                  csr_quiet,
  input logic                  jacc_idle,
  input logic                  switch_hold,
  input logic                  draining,
  input logic                  ctx_save,
  input logic                  busy,
  input logic                  busy_slot,
  input logic                  next_queued,
  input logic                  switch_done,
  input logic [NUM_KSLOTS-1:0] bank_busy
);

  // REFERENCE STATE
  // The stop of a switch up to the start of the other kernel, the unit
  // signals seen high together since that stop, the halt request as the
  // specification keeps it, and the slots of the switch.
  logic after_stop;
  logic quiet_seen;
  logic halt_kept;
  logic halt_start;
  logic from_slot;
  logic core_busy;

  assign core_busy = running || busy || (done && next_queued);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      after_stop <= 1'b0;
      quiet_seen <= 1'b0;
      halt_kept  <= 1'b0;
      halt_start <= 1'b0;
      from_slot  <= 1'b0;
    end else begin
      if (preempted) begin
        after_stop <= 1'b1;
        quiet_seen <= 1'b0;
        from_slot  <= active_slot;
      end else if (start) begin
        after_stop <= 1'b0;
      end else if (after_stop && csr_quiet && jacc_idle) begin
        quiet_seen <= 1'b1;
      end

      if (halt_write && !halted && core_busy) begin
        halt_kept <= 1'b1;
      end else if (halted || !core_busy) begin
        halt_kept <= 1'b0;
      end

      if (start) begin
        halt_start <= halt_kept;
      end else if (halted || !running) begin
        halt_start <= 1'b0;
      end
    end
  end

  // DRAIN AND HOLD
  // The 256-cycle switch limit less the fixed steps of the worst case (2 to stop
  // issue, 1 for the bank request register, 45 each for the save and the
  // restore, 6 to the first bundle) leaves 157 cycles from the stop to the end
  // of the drain. A launch that is not a switch is held to the same bound.
  localparam int unsigned DRAIN_LIMIT = 157;
  localparam int unsigned DRAIN_W     = $clog2(DRAIN_LIMIT + 2);

  logic [DRAIN_W-1:0] drain_cycles;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !draining) begin
      drain_cycles <= '0;
    end else if (drain_cycles <= DRAIN_W'(DRAIN_LIMIT)) begin
      drain_cycles <= drain_cycles + DRAIN_W'(1);
    end
  end

  a_drain_bounded: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    draining |-> drain_cycles < DRAIN_W'(DRAIN_LIMIT)
  ) else $error("launch drain longer than %0d cycles", DRAIN_LIMIT);

  a_save_after_quiet: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_save |-> after_stop && quiet_seen && csr_quiet && jacc_idle
  ) else $error("save begun before the CSR walk was quiet and JACC idle after the stop");

  a_hold_until_start: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    after_stop |-> switch_hold
  ) else $error("switch hold dropped before the other kernel started");

  // HALT REQUEST
  a_halt_req_exact: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    halt_req == (halt_kept && !switch_hold)
  ) else $error("halt request to the core %b, kept %b, hold %b", halt_req, halt_kept, switch_hold);

  a_halt_first_bundle: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    halt_start && running && !halted |-> halt_req
  ) else $error("kernel started with a halt request kept runs without it");

  a_preempt_halt_refused: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    preempt_ok |-> !halt_kept
  ) else $error("PREEMPT accepted while a halt request is kept");

  a_switch_done_issue: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    switch_done |-> issue
  ) else $error("switch done without a bundle");

  // PROGRAM BANKS
  a_bank_active: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (running || halted) |-> bank_busy[active_slot]
  ) else $error("bank %0d of the active kernel not refused", active_slot);

  a_bank_incoming: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    busy |-> bank_busy[busy_slot]
  ) else $error("bank %0d of the slot being launched not refused", busy_slot);

  a_bank_outgoing_free: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    after_stop && !running && !halted |-> !bank_busy[from_slot]
  ) else $error("bank %0d of the stopped kernel still refused", from_slot);

  a_bank_idle_free: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !core_busy |-> bank_busy == '0
  ) else $error("bank refused on an idle core");

endmodule

bind pds_ctrl_switch pds_ctrl_switch_chk u_pds_ctrl_switch_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .running     (running_i),
  .halted      (halted_i),
  .active_slot (active_slot_i),
  .done        (done_i),
  .preempted   (preempted_i),
  .issue       (issue_i),
  .halt_write  (halt_write_i),
  .halt_req    (halt_req_o),
  .preempt_ok  (preempt_ok_o),
  .start       (start_o),
  .csr_quiet   (csr_quiet_i),
  .jacc_idle   (jacc_idle_i),
  .switch_hold (switch_hold_o),
  .draining    (state_q == SW_DRAIN),
  .ctx_save    (ctx_save_o),
  .busy        (busy_o),
  .busy_slot   (busy_slot_o),
  .next_queued (next_queued_o),
  .switch_done (switch_done_o),
  .bank_busy   (bank_busy_o)
);
