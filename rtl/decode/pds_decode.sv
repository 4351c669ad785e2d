// Bundle decode and issue: interlocks, loop and PC authority, run control.
module pds_decode
  import pds_pkg::*;
  import pds_decode_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  pds_bundle_if.decode         bundle,
  pds_sissue_if.decode         sissue,
  pds_vissue_if.decode         vissue_ls,
  pds_vissue_if.decode         vissue_fma,
  pds_vissue_if.decode         vissue_alu,
  pds_vrf_rd_if.decode         vrf_rd,
  pds_lsu_status_if.decode     lsu_status,
  pds_runctl_if.core           run,
  pds_trace_if.decode          trace,
  pds_jacc_status_if.decode    jacc_status,
  input  logic [3:0]           dma_busy_i,
  input  logic [3:0]           agu_busy_i,
  input  rmode_e               rmode_i,
  input  logic                 commit_applied_i,
  input  logic [2:0]           csr_ready_i,      // index, value, row number: entry ready or queue ended
  input  logic                 walk_running_i,
  input  logic                 jacc_rows_i,      // a JACC-mode walk has rows left to send
  output logic [2:0]           csr_pop_o,
  output logic                 csr_pop_late_o,
  output logic                 fetch_run_o,
  output logic                 fetch_slot_o,
  output logic                 loop_set_o,
  output logic [1:0]           loop_set_level_o,
  output loop_state_t          loop_set_state_o,
  input  ctx_req_t     ctx_req_i,
  output ctx_row_t     ctx_rdata_o
);

  localparam int unsigned NUM_BP    = 4;
  localparam int unsigned WINDOW_OPS = 4;
  localparam int unsigned QUEUE_OPS  = 8;
  localparam int unsigned CREDIT_W   = $clog2(QUEUE_OPS + 1);

  // ---------------------------------------------------------------------------
  // DE REGISTER
  // ---------------------------------------------------------------------------
  logic                                   de_valid_q;
  logic [MAX_BUNDLE_WORDS-1:0][SYL_W-1:0] de_words_q;
  logic [2:0]                             de_nwords_q;
  logic                                   de_too_long_q;
  pc_t                                    de_pc_q;
  logic                                   de_leave;
  logic                                   hold_issue;
  logic                                   issue;
  logic                                   redirect_q;
  logic                                   running_q;

  // The bundle after a control op or sb is taken in the hold cycle rather
  // than with the op, so that fetch predicts its loop end with the loop
  // state the op has just set up. It issues after the hold cycle either way.
  assign bundle.ready = running_q && !redirect_q && (!de_valid_q || de_leave) && !hold_issue;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      de_valid_q <= 1'b0;
    end else if (redirect_q || !running_q) begin
      de_valid_q <= 1'b0;
    end else if (bundle.ready) begin
      de_valid_q <= bundle.valid;
    end else if (de_leave) begin
      de_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bundle.ready && bundle.valid) begin
      de_words_q    <= bundle.words;
      de_nwords_q   <= bundle.nwords;
      de_too_long_q <= bundle.too_long;
      de_pc_q       <= bundle.pc;
    end
  end

  // ---------------------------------------------------------------------------
  // BUNDLE DECODE
  // ---------------------------------------------------------------------------
  sop_t                          dec_s0;
  sop_t                          dec_s1;
  vop_t                          dec_ls;
  vop_t                          dec_fma;
  vop_t                          dec_alu;
  logic  [VRF_RD_PORTS-1:0]      dec_vrd_en;
  ridx_t [VRF_RD_PORTS-1:0]      dec_vrd_addr;
  logic                          dec_illegal;
  fault_e                        dec_cause;
  logic  [NUM_VREGS-1:0]         dec_vreg_use;
  logic                          dec_hold_next;
  logic                          dec_control;
  logic                          dec_commit;
  logic                          dec_dma_wait;
  logic                          dec_dma_go;
  logic  [1:0]                   dec_dma_chan;
  logic                          dec_sched_op;
  logic                          dec_gather;
  logic                          dec_vsync;
  logic                          dec_stream_use;
  logic  [1:0]                   dec_stream;
  logic                          dec_cfg_stream;
  logic                          dec_rdcfg_stream;
  logic  [1:0]                   dec_cfg_stream_idx;
  logic  [2:0]                   dec_csr_pop;
  logic                          dec_csr_pop_late;
  logic                          dec_jacc_rd;
  logic  [1:0]                   dec_jacc_part;
  logic                          dec_jacc_feed;
  logic                          dec_jacc_swap;
  logic                          dec_csr_cfg;
  logic  [NUM_WPORTS-1:0]        dec_wport_en;
  lat_t  [NUM_WPORTS-1:0]        dec_wport_lat;
  lat_t                          dec_drain_lat;

  pds_decode_bundle u_bundle (
    .words_i          (de_words_q),
    .nwords_i         (de_nwords_q),
    .too_long_i       (de_too_long_q),
    .pc_i             (de_pc_q),
    .s0_o             (dec_s0),
    .s1_o             (dec_s1),
    .ls_o             (dec_ls),
    .fma_o            (dec_fma),
    .alu_o            (dec_alu),
    .vrd_en_o         (dec_vrd_en),
    .vrd_addr_o       (dec_vrd_addr),
    .illegal_o        (dec_illegal),
    .cause_o          (dec_cause),
    .vreg_use_o       (dec_vreg_use),
    .hold_next_o      (dec_hold_next),
    .control_o        (dec_control),
    .commit_o         (dec_commit),
    .dma_wait_o       (dec_dma_wait),
    .dma_go_o         (dec_dma_go),
    .dma_chan_o       (dec_dma_chan),
    .sched_op_o       (dec_sched_op),
    .gather_o         (dec_gather),
    .vsync_o          (dec_vsync),
    .stream_use_o     (dec_stream_use),
    .stream_o         (dec_stream),
    .cfg_stream_o     (dec_cfg_stream),
    .rdcfg_stream_o   (dec_rdcfg_stream),
    .cfg_stream_idx_o (dec_cfg_stream_idx),
    .csr_pop_o        (dec_csr_pop),
    .csr_pop_late_o   (dec_csr_pop_late),
    .jacc_rd_o        (dec_jacc_rd),
    .jacc_part_o      (dec_jacc_part),
    .jacc_feed_o      (dec_jacc_feed),
    .jacc_swap_o      (dec_jacc_swap),
    .csr_cfg_o        (dec_csr_cfg),
    .wport_en_o       (dec_wport_en),
    .wport_lat_o      (dec_wport_lat),
    .drain_lat_o      (dec_drain_lat)
  );

  // ---------------------------------------------------------------------------
  // INTERLOCKS
  // ---------------------------------------------------------------------------
  logic [CREDIT_W-1:0] sched_free;
  logic                gather_hit;
  logic                sched_hold;
  logic                vsync_hold;
  logic                port_hold;
  logic                interlock;

  pds_decode_hold #(
    .WINDOW_OPS (WINDOW_OPS),
    .QUEUE_OPS  (QUEUE_OPS)
  ) u_hold (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .issue_i          (issue),
    .vreg_use_i       (dec_vreg_use),
    .sched_op_i       (dec_sched_op),
    .gather_i         (dec_gather),
    .gather_vd_i      (dec_ls.vd),
    .vsync_i          (dec_vsync),
    .dma_wait_i       (dec_dma_wait),
    .dma_go_i         (dec_dma_go),
    .dma_chan_i       (dec_dma_chan),
    .stream_use_i     (dec_stream_use),
    .stream_i         (dec_stream),
    .cfg_stream_i     (dec_cfg_stream),
    .rdcfg_stream_i   (dec_rdcfg_stream),
    .cfg_stream_idx_i (dec_cfg_stream_idx),
    .csr_pop_i        (dec_csr_pop),
    .csr_cfg_i        (dec_csr_cfg),
    .jacc_rd_i        (dec_jacc_rd),
    .jacc_part_i      (dec_jacc_part),
    .jacc_feed_i      (dec_jacc_feed),
    .jacc_swap_i      (dec_jacc_swap),
    .wport_en_i       (dec_wport_en),
    .wport_lat_i      (dec_wport_lat),
    .lsu_status       (lsu_status),
    .jacc_status      (jacc_status),
    .dma_busy_i       (dma_busy_i),
    .agu_busy_i       (agu_busy_i),
    .csr_ready_i      (csr_ready_i),
    .walk_running_i   (walk_running_i),
    .jacc_rows_i      (jacc_rows_i),
    .sched_free_o     (sched_free),
    .gather_hit_o     (gather_hit),
    .sched_hold_o     (sched_hold),
    .vsync_hold_o     (vsync_hold),
    .port_hold_o      (port_hold),
    .interlock_o      (interlock)
  );

  // ---------------------------------------------------------------------------
  // LOOP STATE
  // ---------------------------------------------------------------------------
  loop_state_t [NUM_LOOPS-1:0] loop_q;
  loop_state_t [NUM_LOOPS-1:0] loop_end_state;
  logic                        loop_back;
  pc_t                         loop_target;
  pc_t                         issue_next_pc;

  pds_loop_end u_loop_end (
    .loops_i  (loop_q),
    .pc_i     (de_pc_q),
    .loops_o  (loop_end_state),
    .back_o   (loop_back),
    .target_o (loop_target)
  );

  assign issue_next_pc = loop_back ? loop_target : de_pc_q + PC_W'(de_nwords_q);

  // ---------------------------------------------------------------------------
  // ISSUE DECISION
  // ---------------------------------------------------------------------------
  pc_t  expected_pc_q;
  logic skip_q;            // count-zero loop: drop the bundle at last, go past it
  logic hold_q;            // cycle after a branch, jump, loop, done or sb
  logic resolve_q;         // S0 control op issued last cycle, results arrive now
  logic stopped_q;
  logic faulted_q;
  logic done_q;
  logic step_q;
  logic bp_skip_q;
  logic halted;
  logic preempt_q;         // issue stopped for a switch, draining
  logic switching;

  logic consider;
  logic on_path;
  logic mismatch;
  logic skip;
  logic bp_match;
  logic bp_stop;
  logic fault;

  always_comb begin
    bp_match = 1'b0;
    for (int i = 0; i < NUM_BP; i++) begin
      if (run.bp_en[i] && run.bp_pc[i] == de_pc_q) begin
        bp_match = 1'b1;
      end
    end
  end

  // COMMIT HOLD
  // Nothing issues in the cycle after a commit bundle, while its guard is
  // read. A commit that goes ahead holds issue until control has applied
  // the page, so the next bundle sees all of it.
  logic commit_sent_q;
  logic commit_wait_q;
  logic commit_hold;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      commit_sent_q <= 1'b0;
      commit_wait_q <= 1'b0;
    end else begin
      commit_sent_q <= issue && dec_commit;
      if (commit_sent_q && sissue.commit) begin
        commit_wait_q <= 1'b1;
      end else if (commit_applied_i) begin
        commit_wait_q <= 1'b0;
      end
    end
  end

  assign commit_hold = commit_sent_q || (commit_wait_q && !commit_applied_i);

  // A switch stops issue like a halt request and wins over a breakpoint or
  // fault found in the same cycle. Path corrections and the skip of a
  // count-zero loop still go ahead while it drains, so the PC it leaves is
  // the next bundle the kernel really issues.
  assign switching = run.preempt_req || preempt_q;
  assign consider  = running_q && de_valid_q && !redirect_q && !hold_q && (!stopped_q || preempt_q)
                  && !done_q && !commit_hold;
  assign on_path   = de_pc_q == expected_pc_q;
  assign mismatch  = consider && !on_path;
  assign skip      = consider && on_path && skip_q;
  assign bp_stop   = consider && on_path && !skip_q && bp_match && !bp_skip_q && !switching;
  assign fault     = consider && on_path && !skip_q && !bp_stop && !run.halt_req && !switching
                  && dec_illegal;
  assign issue     = consider && on_path && !skip_q && !bp_stop && !run.halt_req && !switching
                  && !dec_illegal && !interlock;
  assign de_leave   = issue || mismatch || skip;
  assign hold_issue = issue && dec_hold_next;

  // ---------------------------------------------------------------------------
  // RESOLUTION OF S0 CONTROL OPS
  // ---------------------------------------------------------------------------
  loop_state_t [NUM_LOOPS-1:0] pending_loop_q;
  pc_t                         pending_next_pc_q;
  loop_state_t [NUM_LOOPS-1:0] resolved_loop;
  pc_t                         resolved_next_pc;
  logic                        resolved_skip;
  logic                        resolve_redirect;
  loop_state_t                 setup_state;

  always_comb begin
    setup_state.active = sissue.loop_count != '0;
    setup_state.start  = sissue.loop_start;
    setup_state.last   = sissue.loop_end;
    setup_state.count  = sissue.loop_count;

    // A taken branch wins over the loop end and leaves the levels as they are.
    resolved_loop    = pending_loop_q;
    resolved_next_pc = pending_next_pc_q;
    resolved_skip    = 1'b0;
    resolve_redirect = 1'b0;
    if (sissue.br_valid) begin
      resolved_loop    = loop_q;
      resolved_next_pc = sissue.br_target;
      resolve_redirect = 1'b1;
    end
    if (sissue.loop_valid) begin
      resolved_loop[sissue.loop_level] = setup_state;
      if (!setup_state.active) begin
        resolved_next_pc = sissue.loop_end;
        resolved_skip    = 1'b1;
        resolve_redirect = 1'b1;
      end
    end
  end

  assign loop_set_o       = resolve_q && sissue.loop_valid;
  assign loop_set_level_o = sissue.loop_level;
  assign loop_set_state_o = setup_state;

  // ---------------------------------------------------------------------------
  // PC, LOOPS AND REDIRECT
  // ---------------------------------------------------------------------------
  pc_t redirect_pc_q;
  logic start;
  logic ctx_loop_wr;
  loop_state_t [NUM_LOOPS-1:0] ctx_loop_data;

  assign start = !running_q && run.start;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected_pc_q     <= '0;
      skip_q            <= 1'b0;
      loop_q            <= '0;
      pending_loop_q    <= '0;
      pending_next_pc_q <= '0;
      redirect_q        <= 1'b0;
      redirect_pc_q     <= '0;
    end else begin
      redirect_q <= 1'b0;

      if (start) begin
        expected_pc_q <= run.start_pc;
        skip_q        <= 1'b0;
        if (!run.start_resume) begin
          loop_q <= '0;
        end
        redirect_q    <= 1'b1;
        redirect_pc_q <= run.start_pc;
      end else if (ctx_loop_wr) begin
        loop_q <= ctx_loop_data;
      end else if (ctx_req_i.clear) begin
        loop_q <= '0;
      end else if (resolve_q) begin
        expected_pc_q <= resolved_next_pc;
        skip_q        <= resolved_skip;
        loop_q        <= resolved_loop;
        redirect_q    <= resolve_redirect;
        redirect_pc_q <= resolved_next_pc;
      end else if (mismatch) begin
        redirect_q    <= 1'b1;
        redirect_pc_q <= expected_pc_q;
      end else if (skip) begin
        expected_pc_q <= de_pc_q + PC_W'(de_nwords_q);
        skip_q        <= 1'b0;
      end else if (issue) begin
        if (dec_control) begin
          pending_loop_q    <= loop_end_state;
          pending_next_pc_q <= issue_next_pc;
        end else begin
          loop_q        <= loop_end_state;
          expected_pc_q <= issue_next_pc;
        end
      end
    end
  end

  assign bundle.redirect    = redirect_q;
  assign bundle.redirect_pc = redirect_pc_q;
  assign bundle.loop_state  = loop_q;

  // CSR POPS
  logic csr_pop_late_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      csr_pop_late_q <= 1'b0;
    end else begin
      csr_pop_late_q <= issue && dec_csr_pop_late;
    end
  end

  assign csr_pop_o      = issue ? {dec_csr_pop[2] && !dec_csr_pop_late, dec_csr_pop[1:0]} : '0;
  assign csr_pop_late_o = csr_pop_late_q;

  // ---------------------------------------------------------------------------
  // ISSUE REGISTERS
  // ---------------------------------------------------------------------------
  tag_t                     tag_q;
  logic                     issue_q;
  sop_t                     s0_q;
  sop_t                     s1_q;
  vop_t                     ls_q;
  vop_t                     fma_q;
  vop_t                     alu_q;
  logic  [VRF_RD_PORTS-1:0] vrd_en_q;
  ridx_t [VRF_RD_PORTS-1:0] vrd_addr_q;
  sop_t                     s0_issue;
  sop_t                     s1_issue;
  vop_t                     ls_issue;
  vop_t                     fma_issue;
  vop_t                     alu_issue;

  always_comb begin
    s0_issue        = dec_s0;
    s1_issue        = dec_s1;
    ls_issue        = dec_ls;
    fma_issue       = dec_fma;
    alu_issue       = dec_alu;
    s0_issue.tag    = tag_q;
    s1_issue.tag    = tag_q;
    ls_issue.tag    = tag_q;
    fma_issue.tag   = tag_q;
    alu_issue.tag   = tag_q;
    s0_issue.valid  = issue && dec_s0.valid;
    s1_issue.valid  = issue && dec_s1.valid;
    ls_issue.valid  = issue && dec_ls.valid;
    fma_issue.valid = issue && dec_fma.valid;
    alu_issue.valid = issue && dec_alu.valid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q     <= '0;
      issue_q   <= 1'b0;
      s0_q      <= '0;
      s1_q      <= '0;
      ls_q      <= '0;
      fma_q     <= '0;
      alu_q     <= '0;
      vrd_en_q  <= '0;
      hold_q    <= 1'b0;
      resolve_q <= 1'b0;
    end else begin
      hold_q    <= hold_issue;
      resolve_q <= issue && dec_control;
      issue_q   <= issue;
      s0_q      <= s0_issue;
      s1_q      <= s1_issue;
      ls_q      <= ls_issue;
      fma_q     <= fma_issue;
      alu_q     <= alu_issue;
      vrd_en_q  <= issue ? dec_vrd_en : '0;
      if (issue) begin
        tag_q <= tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    vrd_addr_q <= dec_vrd_addr;
  end

  assign sissue.s0        = s0_q;
  assign sissue.s1        = s1_q;
  assign sissue.bundle    = issue_q;
  assign vissue_ls.op     = ls_q;
  assign vissue_fma.op    = fma_q;
  assign vissue_alu.op    = alu_q;
  assign vissue_ls.rmode  = rmode_i;
  assign vissue_fma.rmode = rmode_i;
  assign vissue_alu.rmode = rmode_i;
  assign vrf_rd.en        = vrd_en_q;
  assign vrf_rd.addr      = vrd_addr_q;

  assign trace.issue        = issue;
  assign trace.issue_tag    = tag_q;
  assign trace.issue_pc     = de_pc_q;
  assign trace.issue_nwords = de_nwords_q;

  // ---------------------------------------------------------------------------
  // RUN CONTROL
  // ---------------------------------------------------------------------------
  lat_t   drain_q;
  logic   drained;
  logic   resume;
  logic   step;
  logic   done_pulse_q;
  logic   fault_pulse_q;
  logic   bp_hit_q;
  fault_e fault_cause_q;
  pc_t    fault_pc_q;
  logic   slot_q;
  logic   stop_kept_q;     // stopped by a breakpoint or a step, which a switch leaves alone
  logic   preempt_take;
  logic   preempt_end;
  logic   preempted_q;

  assign drained = drain_q == '0 && !resolve_q && sched_free == CREDIT_W'(QUEUE_OPS);
  assign halted  = running_q && stopped_q && !done_q && !preempt_q && drained;

  // A kernel whose done has issued ends as done, so a request seen in or
  // after the cycle that resolves the done is not taken. A host halt that
  // has not yet been reported gives way to the switch.
  assign preempt_take = running_q && run.preempt_req && !preempt_q && !done_q
                     && !(resolve_q && sissue.done) && !faulted_q && !stop_kept_q && !halted;
  assign preempt_end  = preempt_q && drained && !skip_q && !commit_hold;
  assign resume  = halted && !faulted_q && run.resume;
  assign step    = halted && !faulted_q && run.step && !run.resume;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      slot_q        <= 1'b0;
      stopped_q     <= 1'b0;
      stop_kept_q   <= 1'b0;
      preempt_q     <= 1'b0;
      preempted_q   <= 1'b0;
      faulted_q     <= 1'b0;
      done_q        <= 1'b0;
      step_q        <= 1'b0;
      bp_skip_q     <= 1'b0;
      drain_q       <= '0;
      done_pulse_q  <= 1'b0;
      fault_pulse_q <= 1'b0;
      bp_hit_q      <= 1'b0;
      fault_cause_q <= FAULT_NONE;
      fault_pc_q    <= '0;
    end else begin
      done_pulse_q  <= 1'b0;
      fault_pulse_q <= 1'b0;
      bp_hit_q      <= 1'b0;
      preempted_q   <= 1'b0;

      // DRAIN
      if (issue && dec_drain_lat > drain_q) begin
        drain_q <= dec_drain_lat;
      end else if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end

      if (start) begin
        running_q   <= 1'b1;
        slot_q      <= run.start_slot;
        stopped_q   <= 1'b0;
        stop_kept_q <= 1'b0;
        preempt_q   <= 1'b0;
        faulted_q   <= 1'b0;
        done_q    <= 1'b0;
        step_q    <= 1'b0;
        bp_skip_q <= 1'b0;
      end else if (running_q) begin
        // KERNEL END
        if (resolve_q && sissue.done) begin
          done_q <= 1'b1;
        end
        if (done_q && drained) begin
          running_q    <= 1'b0;
          done_q       <= 1'b0;
          stopped_q    <= 1'b0;
          done_pulse_q <= 1'b1;
        end

        // STOPS BEFORE ISSUE
        if (bp_stop) begin
          stopped_q   <= 1'b1;
          stop_kept_q <= 1'b1;
          bp_hit_q    <= 1'b1;
        end
        if (fault) begin
          stopped_q     <= 1'b1;
          faulted_q     <= 1'b1;
          fault_pulse_q <= 1'b1;
          fault_cause_q <= dec_cause;
          fault_pc_q    <= de_pc_q;
        end

        // Issue is gated by the request, so any cycle with it is a boundary.
        if (run.halt_req && !done_q) begin
          stopped_q <= 1'b1;
        end

        if (issue) begin
          bp_skip_q <= 1'b0;
          if (step_q) begin
            stopped_q   <= 1'b1;
            stop_kept_q <= 1'b1;
            step_q      <= 1'b0;
          end
        end

        // HOST CONTROL WHILE HALTED
        if (resume) begin
          stopped_q   <= 1'b0;
          stop_kept_q <= 1'b0;
          bp_skip_q   <= 1'b1;
        end
        if (step) begin
          stopped_q   <= 1'b0;
          stop_kept_q <= 1'b0;
          step_q      <= 1'b1;
          bp_skip_q   <= 1'b1;
        end
        if (halted && run.abort) begin
          running_q   <= 1'b0;
          stopped_q   <= 1'b0;
          stop_kept_q <= 1'b0;
          faulted_q   <= 1'b0;
          step_q      <= 1'b0;
        end

        // SWITCH
        if (preempt_take) begin
          preempt_q <= 1'b1;
        end
        if (preempt_end) begin
          running_q   <= 1'b0;
          stopped_q   <= 1'b0;
          preempt_q   <= 1'b0;
          step_q      <= 1'b0;
          preempted_q <= 1'b1;
        end
      end
    end
  end

  assign fetch_run_o  = running_q;
  assign fetch_slot_o = slot_q;

  assign run.running     = running_q;
  assign run.halted      = halted;
  assign run.active_slot = slot_q;
  assign run.pc          = expected_pc_q;
  assign run.done        = done_pulse_q;
  assign run.fault       = fault_pulse_q;
  assign run.fault_cause = fault_cause_q;
  assign run.fault_pc    = fault_pc_q;
  assign run.bp_hit      = bp_hit_q;
  assign run.preempted   = preempted_q;
  assign run.loop_state  = loop_q;

  // ---------------------------------------------------------------------------
  // CONTEXT PORT
  // ---------------------------------------------------------------------------
  // Each loop level takes 128 bits of the core row, from bit 128l+288:
  //   31:0   count
  //   44:32  start
  //   60:48  last
  //   64     active
  // Other bits of the level read as zero.
  localparam int unsigned LOOP_COUNT_LSB  = 0;
  localparam int unsigned LOOP_START_LSB  = 32;
  localparam int unsigned LOOP_LAST_LSB   = 48;
  localparam int unsigned LOOP_ACTIVE_BIT = 64;

  logic     ctx_rd_q;
  ctx_row_t ctx_rdata_q;
  ctx_row_t ctx_loop_row;

  assign ctx_loop_wr = ctx_req_i.wr && ctx_req_i.row == CTX_ROW_CORE;

  always_comb begin
    ctx_loop_row = '0;
    for (int l = 0; l < NUM_LOOPS; l++) begin
      ctx_loop_row[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_COUNT_LSB +: XLEN] = loop_q[l].count;
      ctx_loop_row[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_START_LSB +: PC_W] = loop_q[l].start;
      ctx_loop_row[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_LAST_LSB +: PC_W]  = loop_q[l].last;
      ctx_loop_row[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_ACTIVE_BIT]        = loop_q[l].active;

      ctx_loop_data[l].count  = ctx_req_i.data[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_COUNT_LSB +: XLEN];
      ctx_loop_data[l].start  = ctx_req_i.data[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_START_LSB +: PC_W];
      ctx_loop_data[l].last   = ctx_req_i.data[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_LAST_LSB +: PC_W];
      ctx_loop_data[l].active = ctx_req_i.data[CTX_CORE_LOOP_LSB + CTX_CORE_LOOP_W*l + LOOP_ACTIVE_BIT];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_rd_q    <= 1'b0;
      ctx_rdata_q <= '0;
    end else begin
      ctx_rd_q    <= ctx_req_i.rd && ctx_req_i.row == CTX_ROW_CORE;
      ctx_rdata_q <= ctx_rd_q ? ctx_loop_row : '0;
    end
  end

  assign ctx_rdata_o = ctx_rdata_q;

endmodule
