// Formal harness of the switch sequencer with abstract models of the core, the context engine and the page apply.
module pds_ctrl_switch_fv
  import pds_pkg::*;
#(
  parameter int unsigned STOP_MAX   = 3,    // cycles the core takes to stop for a switch
  parameter int unsigned WAIT_MAX   = 3,    // cycles of any other wait: engine, apply, drain, program access
  parameter int unsigned BUSY_BOUND = 40    // cycles a launch or switch may take
) (
  input  logic                   clk_i,

  // FREE STIMULUS
  input  logic                   start_i,
  input  logic                   start_slot_i,
  input  logic                   start_fresh_i,
  input  logic                   preempt_i,
  input  logic                   next_write_i,
  input  logic                   next_queued_i,
  input  logic                   next_slot_i,
  input  logic                   abort_i,
  input  logic                   halt_write_i,   // DBG_CTRL write with the halt bit
  input  pc_t [NUM_KSLOTS-1:0]   entry_i,
  input  logic                   prog_busy_i,
  input  logic                   prog_bank_i,
  input  logic                   issue_i,
  input  logic                   csr_quiet_i,
  input  logic                   jacc_idle_i,
  input  pc_t                    ctx_pc_i,
  input  pc_t                    pc_i,
  input  logic                   ev_done_i,      // the core ends its kernel
  input  logic                   ev_stop_i,      // the core has stopped for the switch
  input  logic                   ev_halt_i,      // breakpoint or halt
  input  logic                   ev_fault_i,
  input  logic                   ev_ctx_i,       // the engine finishes its command
  input  logic                   ev_apply_i      // the page apply finishes
);

  localparam int unsigned CNT_W = 8;

  logic init_q = 1'b1;
  logic rst_n;

  assign rst_n = !init_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // CORE MODEL
  // Idle, running or halted. A start runs the kernel from the next cycle.
  // The kernel may end, halt or fault at any time, halts in the cycle after
  // a halt request, and stops for a switch within STOP_MAX cycles of the
  // request unless one of those comes first. It never ends in the cycle
  // after its start, because fetch alone takes longer.
  logic             run_q;
  logic             halt_q;
  logic             slot_q;
  logic [CNT_W-1:0] stop_count_q;
  logic             done;
  logic             fault;
  logic             preempted;
  logic             preempt_req;
  logic             halt_req;
  logic             busy;
  logic             start;
  logic             start_slot;
  logic             start_resume;
  pc_t              start_pc;

  assign done      = rst_n && run_q && !halt_q && ev_done_i && !(busy && !preempt_req);
  assign fault     = rst_n && run_q && !halt_q && !done && ev_fault_i;
  assign preempted = rst_n && run_q && !halt_q && !done && !fault && preempt_req
                     && (ev_stop_i || stop_count_q == CNT_W'(STOP_MAX));

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      run_q        <= 1'b0;
      halt_q       <= 1'b0;
      slot_q       <= 1'b0;
      stop_count_q <= '0;
    end else begin
      stop_count_q <= (preempt_req && run_q && !halt_q) ? stop_count_q + CNT_W'(1) : '0;
      if (start) begin
        run_q  <= 1'b1;
        halt_q <= 1'b0;
        slot_q <= start_slot;
      end else if (done || preempted || (abort_i && halt_q)) begin
        run_q  <= 1'b0;
        halt_q <= 1'b0;
      end else if (fault || ((ev_halt_i || halt_req) && run_q)) begin
        halt_q <= 1'b1;
      end
    end
  end

  // CONTEXT ENGINE MODEL
  logic             ctx_save;
  logic             ctx_restore;
  logic             ctx_clear;
  logic             ctx_slot;
  logic             ctx_done;
  logic             eng_busy_q;
  logic [CNT_W-1:0] eng_count_q;
  logic             cmd;

  assign cmd      = ctx_save || ctx_restore || ctx_clear;
  assign ctx_done = rst_n && eng_busy_q && (ev_ctx_i || eng_count_q == CNT_W'(WAIT_MAX));

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      eng_busy_q  <= 1'b0;
      eng_count_q <= '0;
    end else begin
      if (cmd) begin
        eng_busy_q  <= 1'b1;
        eng_count_q <= '0;
      end else if (ctx_done) begin
        eng_busy_q <= 1'b0;
      end else if (eng_busy_q) begin
        eng_count_q <= eng_count_q + CNT_W'(1);
      end
    end
  end

  // PAGE APPLY MODEL
  logic             apply_req;
  logic             apply_slot;
  logic             apply_done;
  logic             apply_busy_q;
  logic [CNT_W-1:0] apply_count_q;

  assign apply_done = rst_n && apply_busy_q && (ev_apply_i || apply_count_q == CNT_W'(WAIT_MAX));

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      apply_busy_q  <= 1'b0;
      apply_count_q <= '0;
    end else begin
      if (apply_req) begin
        apply_busy_q  <= 1'b1;
        apply_count_q <= '0;
      end else if (apply_done) begin
        apply_busy_q <= 1'b0;
      end else if (apply_busy_q) begin
        apply_count_q <= apply_count_q + CNT_W'(1);
      end
    end
  end

  // HOST AND UNIT ASSUMPTIONS
  // The transaction FSM serves one register write at a time and refuses a
  // START on a busy core, an abort unless halted, and a NEXT on an idle
  // core or naming the running or launched slot. The core shows no kernel
  // running in the cycle of its done. No NEXT arrives during the stop,
  // because the PREEMPT write is answered only after it. Waits on the units and
  // on a program access end within WAIT_MAX cycles.
  logic             busy_slot;
  logic             next_slot;
  logic             core_busy;
  logic             next_queued;
  logic [CNT_W-1:0] unit_wait_q;
  logic [CNT_W-1:0] prog_wait_q;
  logic             hold;
  logic             after_stop_q;   // the core has stopped for the switch, which has not started the other kernel
  logic             csr_quiet_q;
  logic             jacc_idle_q;

  always_ff @(posedge clk_i) begin
    unit_wait_q <= (hold && !(csr_quiet_i && jacc_idle_i)) ? unit_wait_q + CNT_W'(1) : '0;
    prog_wait_q <= prog_busy_i ? prog_wait_q + CNT_W'(1) : '0;
    csr_quiet_q <= csr_quiet_i;
    jacc_idle_q <= jacc_idle_i;
  end

  // Once the core has stopped, the walk is held and JACC gets no rows, so
  // either signal stays high from the cycle it rises until the start.
  always_comb begin
    assume (32'(start_i) + 32'(preempt_i) + 32'(next_write_i) + 32'(abort_i) + 32'(halt_write_i) <= 32'd1);
    assume (!start_i || !(run_q || busy || (done && next_queued)));
    assume (!abort_i || halt_q);
    assume (!next_write_i || (run_q && !done) || busy || (done && next_queued));
    assume (!(next_write_i && preempt_req));
    assume (!(next_write_i && next_queued_i
              && next_slot_i == (busy ? busy_slot : (done && next_queued) ? next_slot : slot_q)));
    assume (unit_wait_q < CNT_W'(WAIT_MAX));
    assume (prog_wait_q < CNT_W'(WAIT_MAX));
    assume (!(after_stop_q && csr_quiet_q && !start) || csr_quiet_i || !rst_n);
    assume (!(after_stop_q && jacc_idle_q && !start) || jacc_idle_i || !rst_n);
  end

  // DUT
  logic                  preempt_ok;
  logic                  applying;
  logic                  switching;
  logic [NUM_KSLOTS-1:0] image_valid;
  logic                  switch_done;
  pc_t                   save_pc;
  logic [NUM_KSLOTS-1:0] bank_busy;

  pds_ctrl_switch u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .start_i        (start_i),
    .start_slot_i   (start_slot_i),
    .start_fresh_i  (start_fresh_i),
    .preempt_i      (preempt_i),
    .preempt_ok_o   (preempt_ok),
    .next_write_i   (next_write_i),
    .next_queued_i  (next_queued_i),
    .next_slot_i    (next_slot_i),
    .abort_i        (abort_i),
    .halt_write_i   (halt_write_i),
    .entry_i        (entry_i),
    .prog_busy_i    (prog_busy_i),
    .prog_bank_i    (prog_bank_i),
    .running_i      (run_q),
    .halted_i       (halt_q),
    .active_slot_i  (slot_q),
    .pc_i           (pc_i),
    .done_i         (done),
    .fault_i        (fault),
    .preempted_i    (preempted),
    .issue_i        (issue_i),
    .preempt_req_o  (preempt_req),
    .halt_req_o     (halt_req),
    .start_o        (start),
    .start_slot_o   (start_slot),
    .start_pc_o     (start_pc),
    .start_resume_o (start_resume),
    .csr_quiet_i    (csr_quiet_i),
    .jacc_idle_i    (jacc_idle_i),
    .switch_hold_o  (hold),
    .ctx_save_o     (ctx_save),
    .ctx_restore_o  (ctx_restore),
    .ctx_clear_o    (ctx_clear),
    .ctx_slot_o     (ctx_slot),
    .ctx_save_pc_o  (save_pc),
    .ctx_done_i     (ctx_done),
    .ctx_pc_i       (ctx_pc_i),
    .apply_req_o    (apply_req),
    .apply_slot_o   (apply_slot),
    .apply_done_i   (apply_done),
    .busy_o         (busy),
    .busy_slot_o    (busy_slot),
    .applying_o     (applying),
    .switching_o    (switching),
    .image_valid_o  (image_valid),
    .next_queued_o  (next_queued),
    .next_slot_o    (next_slot),
    .switch_done_o  (switch_done),
    .bank_busy_o    (bank_busy)
  );

  // REFERENCE STATE
  // The last load command (restore or clear) and whether it has finished,
  // the slot saved by the switch in progress, and the images the host can see.
  logic                  loaded_q;
  logic                  load_restore_q;
  logic                  load_slot_q;
  logic                  load_open_q;
  logic                  saved_q;
  logic                  saved_slot_q;
  logic [NUM_KSLOTS-1:0] image_q;
  logic [CNT_W-1:0]      busy_count_q;
  logic                  quiet_seen_q;    // both unit signals high together since the stop
  logic                  halt_ref_q;      // a halt request the specification keeps
  logic                  halt_start_q;    // the kernel started with a halt request kept
  logic                  open_q;          // an accepted PREEMPT has not started the other kernel
  logic                  to_slot_q;
  logic                  from_slot_q;

  // A halt request is kept when written while a kernel runs, or a launch or
  // switch is under way, until the core halts or goes idle.
  assign core_busy = run_q || busy || (done && next_queued);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      loaded_q       <= 1'b0;
      load_restore_q <= 1'b0;
      load_slot_q    <= 1'b0;
      load_open_q    <= 1'b0;
      saved_q        <= 1'b0;
      saved_slot_q   <= 1'b0;
      image_q        <= '0;
      busy_count_q   <= '0;
      quiet_seen_q   <= 1'b0;
      halt_ref_q     <= 1'b0;
      halt_start_q   <= 1'b0;
      open_q         <= 1'b0;
      after_stop_q   <= 1'b0;
      to_slot_q      <= 1'b0;
      from_slot_q    <= 1'b0;
    end else begin
      if (preempted) begin
        after_stop_q <= 1'b1;
        from_slot_q  <= slot_q;
        quiet_seen_q <= 1'b0;
      end else if (start) begin
        after_stop_q <= 1'b0;
      end else if (after_stop_q && csr_quiet_i && jacc_idle_i) begin
        quiet_seen_q <= 1'b1;
      end
      if (halt_write_i && !halt_q && core_busy) begin
        halt_ref_q <= 1'b1;
      end else if (halt_q || !core_busy) begin
        halt_ref_q <= 1'b0;
      end
      if (start) begin
        halt_start_q <= halt_ref_q;
      end else if (halt_q || !run_q) begin
        halt_start_q <= 1'b0;
      end
      if (preempt_i && preempt_ok) begin
        open_q    <= 1'b1;
        to_slot_q <= !slot_q;
      end else if (start || !busy) begin
        open_q <= 1'b0;
      end
      busy_count_q <= busy ? busy_count_q + CNT_W'(1) : '0;
      if (ctx_restore || ctx_clear) begin
        loaded_q       <= 1'b0;
        load_open_q    <= 1'b1;
        load_restore_q <= ctx_restore;
        load_slot_q    <= ctx_slot;
      end else if (ctx_done && load_open_q) begin
        loaded_q    <= 1'b1;
        load_open_q <= 1'b0;
      end
      if (start) begin
        loaded_q <= 1'b0;
        saved_q  <= 1'b0;
      end
      if (ctx_save) begin
        saved_q      <= 1'b1;
        saved_slot_q <= ctx_slot;
      end
      if (ctx_done && !load_open_q) begin
        image_q[saved_slot_q] <= 1'b1;
      end
      if (ctx_restore) begin
        image_q[ctx_slot] <= 1'b0;
      end
      if (start_i && start_fresh_i && !busy) begin
        image_q[start_slot_i] <= 1'b0;
      end
    end
  end

  // PROPERTIES
  // Start only after the restore or clear of the same slot has finished, with
  // a resume exactly after a restore.
  a_start_after_load: assert property (@(posedge clk_i) disable iff (!rst_n)
    !start || (loaded_q && !eng_busy_q && start_slot == load_slot_q && start_resume == load_restore_q));

  // The page is applied after the load, to the slot that starts.
  a_apply_after_load: assert property (@(posedge clk_i) disable iff (!rst_n)
    !apply_req || (loaded_q && apply_slot == load_slot_q));

  // A save is of the stopped kernel's slot, and the restore of a switch is of the other slot.
  a_save_own_slot: assert property (@(posedge clk_i) disable iff (!rst_n)
    !ctx_save || (ctx_slot == slot_q && !run_q && switching));

  a_restore_other_slot: assert property (@(posedge clk_i) disable iff (!rst_n)
    !(ctx_restore && saved_q) || ctx_slot != saved_slot_q);

  // A restore needs a saved image, and the image shown follows saves, restores and fresh starts.
  a_restore_valid_image: assert property (@(posedge clk_i) disable iff (!rst_n)
    !ctx_restore || image_valid[ctx_slot]);

  a_image_status: assert property (@(posedge clk_i) disable iff (!rst_n)
    image_valid == image_q);

  // The engine gets one command at a time, always under the switch hold.
  a_one_command: assert property (@(posedge clk_i) disable iff (!rst_n)
    !cmd || (!eng_busy_q && 32'(ctx_save) + 32'(ctx_restore) + 32'(ctx_clear) == 32'd1 && hold));

  a_preempt_req_held: assert property (@(posedge clk_i) disable iff (!rst_n)
    !preempt_req || (hold && switching));

  // PREEMPT is accepted only while a kernel runs, is not halted and no launch
  // or switch is in progress, and always then, but for a pending halt or the
  // kernel's done in the same cycle.
  a_preempt_refused: assert property (@(posedge clk_i) disable iff (!rst_n)
    !preempt_ok || (run_q && !halt_q && !busy));

  a_preempt_accepted: assert property (@(posedge clk_i) disable iff (!rst_n)
    !(run_q && !halt_q && !busy && !halt_ref_q && !done) || preempt_ok);

  // No save begins before the CSR walk is quiet and JACC idle after the stop,
  // and the hold stays up from the stop until the other kernel starts.
  a_save_after_quiet: assert property (@(posedge clk_i) disable iff (!rst_n)
    !ctx_save || (after_stop_q && quiet_seen_q && csr_quiet_i && jacc_idle_i));

  a_hold_until_start: assert property (@(posedge clk_i) disable iff (!rst_n)
    !after_stop_q || hold);

  // A halt request reaches the core exactly when it is kept and no launch or
  // switch holds the core, so a kernel started with one halts before its
  // first bundle. PREEMPT is refused while one is kept.
  a_halt_req_exact: assert property (@(posedge clk_i) disable iff (!rst_n)
    halt_req == (halt_ref_q && !hold));

  a_halt_first_bundle: assert property (@(posedge clk_i) disable iff (!rst_n)
    !(halt_start_q && run_q && !halt_q) || halt_req);

  a_preempt_halt_refused: assert property (@(posedge clk_i) disable iff (!rst_n)
    !preempt_ok || !halt_ref_q);

  // The switch interrupt comes only with a bundle.
  a_switch_done_issue: assert property (@(posedge clk_i) disable iff (!rst_n)
    !switch_done || issue_i);

  // Program banks: the kernel's own bank while it runs, is halted or stops,
  // the incoming slot's bank from the accepted PREEMPT on, and the outgoing
  // slot's bank free once the kernel has stopped. An idle core refuses none.
  a_bank_active: assert property (@(posedge clk_i) disable iff (!rst_n)
    !(run_q || halt_q) || bank_busy[slot_q]);

  a_bank_incoming: assert property (@(posedge clk_i) disable iff (!rst_n)
    !(open_q && busy) || bank_busy[to_slot_q]);

  a_bank_outgoing_free: assert property (@(posedge clk_i) disable iff (!rst_n)
    !(after_stop_q && !run_q && !halt_q) || !bank_busy[from_slot_q]);

  a_bank_idle_free: assert property (@(posedge clk_i) disable iff (!rst_n)
    core_busy || bank_busy == '0);

  // Every launch and switch ends within the bound.
  a_busy_bound: assert property (@(posedge clk_i) disable iff (!rst_n)
    busy_count_q < CNT_W'(BUSY_BOUND));

  // COVER POINTS
  // A switch to a fresh slot, then a switch back that resumes the first
  // slot, and a START that resumes an image.
  c_switch_fresh:  cover property (@(posedge clk_i) rst_n && start && switching && !start_resume);
  c_switch_resume: cover property (@(posedge clk_i) rst_n && start && switching && start_resume);
  c_start_resume:  cover property (@(posedge clk_i) rst_n && start && !switching && start_resume);
  c_switch_halted: cover property (@(posedge clk_i) rst_n && start && switching && halt_ref_q);

  logic unused;

  assign unused = ^{start_pc, save_pc, applying};

endmodule
