// Kernel launch and switch sequencing: START, NEXT at done and PREEMPT.
module pds_ctrl_switch
  import pds_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // HOST REQUESTS (pulses from the transaction FSM)
  input  logic                   start_i,          // START accepted
  input  logic                   start_slot_i,
  input  logic                   start_fresh_i,
  input  logic                   preempt_i,        // PREEMPT write with bit 0 set
  output logic                   preempt_ok_o,     // the PREEMPT of this cycle is accepted
  input  logic                   next_write_i,     // NEXT write accepted
  input  logic                   next_queued_i,
  input  logic                   next_slot_i,
  input  logic                   abort_i,
  input  logic                   halt_write_i,     // DBG_CTRL write with the halt bit set
  input  pc_t [NUM_KSLOTS-1:0]   entry_i,
  input  logic                   prog_busy_i,      // a program access is in progress
  input  logic                   prog_bank_i,

  // CORE
  input  logic                   running_i,
  input  logic                   halted_i,
  input  logic                   active_slot_i,
  input  pc_t                    pc_i,
  input  logic                   done_i,
  input  logic                   fault_i,
  input  logic                   preempted_i,
  input  logic                   issue_i,          // a bundle issues
  output logic                   preempt_req_o,
  output logic                   halt_req_o,
  output logic                   start_o,
  output logic                   start_slot_o,
  output pc_t                    start_pc_o,
  output logic                   start_resume_o,

  // UNITS
  input  logic                   csr_quiet_i,
  input  logic                   jacc_idle_i,
  output logic                   switch_hold_o,
  output logic                   jacc_flush_o,     // drop the rows that have not reached a bank
  output logic                   jacc_rewind_o,    // drop held walk rows, to be refetched on resume

  // CONTEXT ENGINE
  output logic                   ctx_save_o,
  output logic                   ctx_restore_o,
  output logic                   ctx_clear_o,
  output logic                   ctx_slot_o,
  output pc_t                    ctx_save_pc_o,
  input  logic                   ctx_done_i,
  input  pc_t                    ctx_pc_i,

  // PAGE APPLY
  output logic                   apply_req_o,
  output logic                   apply_slot_o,
  input  logic                   apply_done_i,

  // STATUS
  output logic                   busy_o,           // a launch or switch is in progress
  output logic                   stopping_o,       // a preempted kernel has not stopped yet
  output logic                   busy_slot_o,      // the slot being launched
  output logic                   applying_o,       // the page apply under way is the launch's
  output logic                   switching_o,      // CTX_STATUS bit 2
  output logic [NUM_KSLOTS-1:0]  image_valid_o,
  output logic                   next_queued_o,
  output logic                   next_slot_o,
  output logic                   switch_done_o,    // pulse: first bundle after a switch
  output logic [NUM_KSLOTS-1:0]  bank_busy_o       // host access to the bank is refused
);

  typedef enum logic [2:0] {
    SW_IDLE,
    SW_STOP,      // preempt_req up until the core has stopped and drained
    SW_DRAIN,     // CSR walk quiet and JACC idle
    SW_SAVE,      // running slot's image to its area
    SW_LOAD,      // other slot's image to the units, or a fresh start
    SW_APPLY,     // the slot's armed page
    SW_START,
    SW_WAIT       // until the core shows the kernel running
  } switch_e;

  switch_e                state_q;
  logic                   issued_q;       // the command of this state has gone out
  logic                   switch_q;       // the launch is a preemption
  logic                   slot_q;         // slot being launched
  logic                   save_slot_q;
  logic                   resume_q;       // launch from a saved image
  pc_t                    pc_q;
  logic [NUM_KSLOTS-1:0]  image_valid_q;
  logic                   next_queued_q;
  logic                   next_slot_q;
  logic                   irq_armed_q;
  logic                   halt_q;

  // REQUESTS
  // A preemption needs a running kernel that is not halted or about to halt,
  // and no launch in progress. A kernel that reaches done first wins the race.
  logic next_due;
  logic preempt_take;
  logic start_take;

  assign preempt_ok_o = running_i && !halted_i && !halt_q && !done_i && state_q == SW_IDLE;
  assign preempt_take = preempt_i && preempt_ok_o;
  assign next_due     = done_i && next_queued_q && (state_q == SW_IDLE || state_q == SW_STOP);
  assign start_take   = start_i && state_q == SW_IDLE && !next_due;

  // SEQUENCE
  logic stop_abandon;

  // The core can end or halt at the boundary instead of stopping for the switch.
  assign stop_abandon = !preempted_i && (done_i || fault_i || halted_i || !running_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= SW_IDLE;
      issued_q      <= 1'b0;
      switch_q      <= 1'b0;
      slot_q        <= 1'b0;
      save_slot_q   <= 1'b0;
      resume_q      <= 1'b0;
      pc_q          <= '0;
      image_valid_q <= '0;
    end else begin
      issued_q <= 1'b0;

      unique case (state_q)
        SW_IDLE: begin
          switch_q <= 1'b0;
          if (next_due) begin
            state_q  <= SW_DRAIN;
            slot_q   <= next_slot_q;
            resume_q <= image_valid_q[next_slot_q];
          end else if (start_take) begin
            state_q  <= SW_DRAIN;
            slot_q   <= start_slot_i;
            resume_q <= image_valid_q[start_slot_i] && !start_fresh_i;
            if (start_fresh_i) begin
              image_valid_q[start_slot_i] <= 1'b0;
            end
          end else if (preempt_take) begin
            state_q     <= SW_STOP;
            switch_q    <= 1'b1;
            save_slot_q <= active_slot_i;
            slot_q      <= !active_slot_i;
            resume_q    <= image_valid_q[!active_slot_i];
          end
        end

        SW_STOP: begin
          if (preempted_i) begin
            state_q <= SW_DRAIN;
          end else if (next_due) begin
            state_q  <= SW_DRAIN;
            switch_q <= 1'b0;
            slot_q   <= next_slot_q;
            resume_q <= image_valid_q[next_slot_q];
          end else if (stop_abandon) begin
            state_q <= SW_IDLE;
          end
        end

        SW_DRAIN: begin
          if (csr_quiet_i && jacc_idle_i) begin
            state_q <= switch_q ? SW_SAVE : SW_LOAD;
          end
        end

        SW_SAVE: begin
          issued_q <= 1'b1;
          if (ctx_done_i) begin
            state_q                    <= SW_LOAD;
            issued_q                   <= 1'b0;
            image_valid_q[save_slot_q] <= 1'b1;
          end
        end

        SW_LOAD: begin
          issued_q <= 1'b1;
          if (!issued_q) begin
            if (resume_q) begin
              image_valid_q[slot_q] <= 1'b0;
            end else begin
              pc_q <= entry_i[slot_q];
            end
          end
          if (ctx_done_i) begin
            state_q  <= SW_APPLY;
            issued_q <= 1'b0;
            if (resume_q) begin
              pc_q <= ctx_pc_i;
            end
          end
        end

        SW_APPLY: begin
          issued_q <= 1'b1;
          if (apply_done_i) begin
            state_q  <= SW_START;
            issued_q <= 1'b0;
          end
        end

        SW_START: begin
          if (start_o) begin
            state_q <= SW_WAIT;
          end
        end

        SW_WAIT: begin
          if (running_i || halted_i) begin
            state_q <= SW_IDLE;
          end
        end

        default: begin
          state_q <= SW_IDLE;
        end
      endcase
    end
  end

  // COMMANDS
  assign preempt_req_o  = state_q == SW_STOP;
  assign switch_hold_o  = state_q != SW_IDLE && state_q != SW_WAIT;

  // A launch that is not a switch clears or restores JACC next, so the rows of
  // the ended kernel are dropped. They may wait on a readout that never comes.
  assign jacc_flush_o   = state_q == SW_DRAIN && !switch_q;
  assign jacc_rewind_o  = state_q == SW_DRAIN && switch_q;

  assign ctx_save_o     = state_q == SW_SAVE && !issued_q;
  assign ctx_restore_o  = state_q == SW_LOAD && !issued_q && resume_q;
  assign ctx_clear_o    = state_q == SW_LOAD && !issued_q && !resume_q;
  assign ctx_slot_o     = (state_q == SW_SAVE) ? save_slot_q : slot_q;
  assign ctx_save_pc_o  = pc_i;

  assign apply_req_o    = state_q == SW_APPLY && !issued_q;
  assign apply_slot_o   = slot_q;

  // A program access to the slot's bank that began before the launch ends first.
  assign start_o        = state_q == SW_START && !(prog_busy_i && prog_bank_i == slot_q);
  assign start_slot_o   = slot_q;
  assign start_pc_o     = pc_q;
  assign start_resume_o = resume_q;

  // NEXT
  // A switch to the queued slot, or its start at done, clears the queue.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_queued_q <= 1'b0;
      next_slot_q   <= 1'b0;
    end else if (next_write_i) begin
      next_queued_q <= next_queued_i;
      next_slot_q   <= next_slot_i;
    end else if (next_due || abort_i || (state_q == SW_STOP && preempted_i && next_slot_q == slot_q)) begin
      next_queued_q <= 1'b0;
      next_slot_q   <= 1'b0;
    end
  end

  // SWITCH INTERRUPT
  // Armed at the start of the switched-in kernel and raised with its first
  // bundle. A fault in that bundle leaves it unissued, so the arm is dropped.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_armed_q <= 1'b0;
    end else if (start_o && switch_q) begin
      irq_armed_q <= 1'b1;
    end else if (issue_i || fault_i || abort_i) begin
      irq_armed_q <= 1'b0;
    end
  end

  assign switch_done_o = irq_armed_q && issue_i;

  // A switch stays in progress after the start until the incoming kernel's
  // first bundle, which may wait on a refetching queue. A halt before that
  // bundle ends it as seen by the debugger, though the interrupt stays armed.
  logic first_pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_pending_q <= 1'b0;
    end else if (start_o && switch_q) begin
      first_pending_q <= 1'b1;
    end else if (issue_i || fault_i || abort_i || halted_i) begin
      first_pending_q <= 1'b0;
    end
  end

  // STATUS
  assign busy_o        = state_q != SW_IDLE;
  assign stopping_o    = state_q == SW_STOP;
  assign busy_slot_o   = slot_q;
  assign applying_o    = state_q == SW_APPLY;
  assign switching_o   = switch_q || first_pending_q;
  assign image_valid_o = image_valid_q;
  assign next_queued_o = next_queued_q;
  assign next_slot_o   = next_slot_q;

  // HALT REQUEST
  // A halt written during a launch or switch is kept and reaches the core
  // only once the hold drops, so the sequence is never cut short and the
  // incoming kernel halts before its first bundle. A kernel that ends
  // before it halts, with nothing launched after it, drops the request.
  logic halt_set;
  logic halt_drop;

  assign halt_set  = halt_write_i && !halted_i && (running_i || state_q != SW_IDLE || next_due);
  assign halt_drop = halted_i || (!running_i && state_q == SW_IDLE && !next_due);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
    end else if (halt_set) begin
      halt_q <= 1'b1;
    end else if (halt_drop) begin
      halt_q <= 1'b0;
    end
  end

  assign halt_req_o = halt_q && !switch_hold_o;

  // PROGRAM BANKS
  // Refused for the kernel that runs, is halted or is stopping for a switch,
  // for the slot being launched from the accepted PREEMPT or START on, and
  // for the queued slot in the cycle its kernel is due at done.
  always_comb begin
    for (int k = 0; k < NUM_KSLOTS; k++) begin
      bank_busy_o[k] = ((running_i || halted_i) && active_slot_i == 1'(k))
                    || (state_q != SW_IDLE && slot_q == 1'(k))
                    || (next_due && next_slot_q == 1'(k));
    end
  end

endmodule
