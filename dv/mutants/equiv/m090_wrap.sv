// Decode on plain ports, with the step flag that matters while a kernel runs.
module m090_wrap
  import pds_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   bundle_valid_i,
  input  logic [MAX_BUNDLE_WORDS-1:0][SYL_W-1:0] bundle_words_i,
  input  logic [2:0]                             bundle_nwords_i,
  input  logic                                   bundle_too_long_i,
  input  pc_t                                    bundle_pc_i,
  input  logic                                   br_valid_i,
  input  pc_t                                    br_target_i,
  input  logic                                   loop_valid_i,
  input  logic [1:0]                             loop_level_i,
  input  word_t                                  loop_count_i,
  input  pc_t                                    loop_start_i,
  input  pc_t                                    loop_end_i,
  input  logic                                   done_i,
  input  logic                                   commit_i,
  input  logic [7:0]                             gather_busy_i,
  input  ridx_t [7:0]                            gather_vd_i,
  input  logic [2:0]                             sched_leave_i,
  input  logic                                   sched_window_full_i,
  input  logic                                   sched_queue_full_i,
  input  logic                                   sched_empty_i,
  input  logic                                   sched_retire_i,
  input  logic                                   age_hold_i,
  input  logic                                   start_i,
  input  logic                                   start_slot_i,
  input  pc_t                                    start_pc_i,
  input  logic                                   halt_req_i,
  input  logic                                   resume_i,
  input  logic                                   step_i,
  input  logic                                   abort_i,
  input  logic                                   preempt_req_i,
  input  logic                                   start_resume_i,
  input  logic [3:0]                             bp_en_i,
  input  pc_t [3:0]                              bp_pc_i,
  input  logic                                   ro_full_i,
  input  logic [1:0]                             blocks_i,
  input  logic [1:0]                             ro_last_i,
  input  logic                                   closing_i,
  input  logic [2:0]                             ahead_i,
  input  logic                                   open_walk_i,
  input  logic                                   row_hold_i,
  input  logic [3:0]                             dma_busy_i,
  input  logic [3:0]                             agu_busy_i,
  input  rmode_e                                 rmode_i,
  input  logic                                   commit_applied_i,
  input  logic [2:0]                             csr_ready_i,
  input  logic                                   walk_running_i,
  input  logic                                   jacc_rows_i,
  input  ctx_req_t                               ctx_req_i,
  output logic                                   bundle_ready_o,
  output logic                                   redirect_o,
  output pc_t                                    redirect_pc_o,
  output loop_state_t [NUM_LOOPS-1:0]            bundle_loop_state_o,
  output sop_t                                   s0_o,
  output sop_t                                   s1_o,
  output vop_t                                   ls_op_o,
  output rmode_e                                 ls_rmode_o,
  output vop_t                                   fma_op_o,
  output rmode_e                                 fma_rmode_o,
  output vop_t                                   alu_op_o,
  output rmode_e                                 alu_rmode_o,
  output logic [VRF_RD_PORTS-1:0]                vrf_en_o,
  output ridx_t [VRF_RD_PORTS-1:0]               vrf_addr_o,
  output logic                                   running_o,
  output logic                                   halted_o,
  output logic                                   active_slot_o,
  output pc_t                                    pc_o,
  output logic                                   done_o,
  output logic                                   fault_o,
  output fault_e                                 fault_cause_o,
  output pc_t                                    fault_pc_o,
  output logic                                   bp_hit_o,
  output logic                                   preempted_o,
  output loop_state_t [NUM_LOOPS-1:0]            run_loop_state_o,
  output logic                                   trace_issue_o,
  output tag_t                                   trace_issue_tag_o,
  output pc_t                                    trace_issue_pc_o,
  output logic [2:0]                             trace_issue_nwords_o,
  output logic [2:0]                             csr_pop_o,
  output logic                                   csr_pop_late_o,
  output logic                                   fetch_run_o,
  output logic                                   fetch_slot_o,
  output logic                                   loop_set_o,
  output logic [1:0]                             loop_set_level_o,
  output loop_state_t                            loop_set_state_o,
  output ctx_row_t                               ctx_rdata_o,
  output logic                                   step_live_o     // step flag while a kernel runs
);

  pds_bundle_if      bundle ();
  pds_sissue_if      sissue ();
  pds_vissue_if      vissue_ls ();
  pds_vissue_if      vissue_fma ();
  pds_vissue_if      vissue_alu ();
  pds_vrf_rd_if      vrf_rd ();
  pds_lsu_status_if  lsu_status ();
  pds_runctl_if      run ();
  pds_trace_if       trace ();
  pds_jacc_status_if jacc_status ();

  // INPUTS
  assign bundle.valid    = bundle_valid_i;
  assign bundle.words    = bundle_words_i;
  assign bundle.nwords   = bundle_nwords_i;
  assign bundle.too_long = bundle_too_long_i;
  assign bundle.pc       = bundle_pc_i;

  assign sissue.br_valid   = br_valid_i;
  assign sissue.br_target  = br_target_i;
  assign sissue.loop_valid = loop_valid_i;
  assign sissue.loop_level = loop_level_i;
  assign sissue.loop_count = loop_count_i;
  assign sissue.loop_start = loop_start_i;
  assign sissue.loop_end   = loop_end_i;
  assign sissue.done       = done_i;
  assign sissue.commit     = commit_i;

  assign lsu_status.gather_busy       = gather_busy_i;
  assign lsu_status.gather_vd         = gather_vd_i;
  assign lsu_status.sched_leave       = sched_leave_i;
  assign lsu_status.sched_window_full = sched_window_full_i;
  assign lsu_status.sched_queue_full  = sched_queue_full_i;
  assign lsu_status.sched_empty       = sched_empty_i;
  assign lsu_status.sched_retire      = sched_retire_i;
  assign lsu_status.age_hold          = age_hold_i;

  assign run.start        = start_i;
  assign run.start_slot   = start_slot_i;
  assign run.start_pc     = start_pc_i;
  assign run.halt_req     = halt_req_i;
  assign run.resume       = resume_i;
  assign run.step         = step_i;
  assign run.abort        = abort_i;
  assign run.preempt_req  = preempt_req_i;
  assign run.start_resume = start_resume_i;
  assign run.bp_en        = bp_en_i;
  assign run.bp_pc        = bp_pc_i;

  assign jacc_status.ro_full   = ro_full_i;
  assign jacc_status.blocks    = blocks_i;
  assign jacc_status.ro_last   = ro_last_i;
  assign jacc_status.closing   = closing_i;
  assign jacc_status.ahead     = ahead_i;
  assign jacc_status.open_walk = open_walk_i;
  assign jacc_status.row_hold  = row_hold_i;

  // DUT
  pds_decode u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .bundle           (bundle),
    .sissue           (sissue),
    .vissue_ls        (vissue_ls),
    .vissue_fma       (vissue_fma),
    .vissue_alu       (vissue_alu),
    .vrf_rd           (vrf_rd),
    .lsu_status       (lsu_status),
    .run              (run),
    .trace            (trace),
    .jacc_status      (jacc_status),
    .dma_busy_i       (dma_busy_i),
    .agu_busy_i       (agu_busy_i),
    .rmode_i          (rmode_i),
    .commit_applied_i (commit_applied_i),
    .csr_ready_i      (csr_ready_i),
    .walk_running_i   (walk_running_i),
    .jacc_rows_i      (jacc_rows_i),
    .csr_pop_o        (csr_pop_o),
    .csr_pop_late_o   (csr_pop_late_o),
    .fetch_run_o      (fetch_run_o),
    .fetch_slot_o     (fetch_slot_o),
    .loop_set_o       (loop_set_o),
    .loop_set_level_o (loop_set_level_o),
    .loop_set_state_o (loop_set_state_o),
    .ctx_req_i        (ctx_req_i),
    .ctx_rdata_o      (ctx_rdata_o)
  );

  // OUTPUTS
  assign bundle_ready_o       = bundle.ready;
  assign redirect_o           = bundle.redirect;
  assign redirect_pc_o        = bundle.redirect_pc;
  assign bundle_loop_state_o  = bundle.loop_state;
  assign s0_o                 = sissue.s0;
  assign s1_o                 = sissue.s1;
  assign ls_op_o              = vissue_ls.op;
  assign ls_rmode_o           = vissue_ls.rmode;
  assign fma_op_o             = vissue_fma.op;
  assign fma_rmode_o          = vissue_fma.rmode;
  assign alu_op_o             = vissue_alu.op;
  assign alu_rmode_o          = vissue_alu.rmode;
  assign vrf_en_o             = vrf_rd.en;
  assign vrf_addr_o           = vrf_rd.addr;
  assign running_o            = run.running;
  assign halted_o             = run.halted;
  assign active_slot_o        = run.active_slot;
  assign pc_o                 = run.pc;
  assign done_o               = run.done;
  assign fault_o              = run.fault;
  assign fault_cause_o        = run.fault_cause;
  assign fault_pc_o           = run.fault_pc;
  assign bp_hit_o             = run.bp_hit;
  assign preempted_o          = run.preempted;
  assign run_loop_state_o     = run.loop_state;
  assign trace_issue_o        = trace.issue;
  assign trace_issue_tag_o    = trace.issue_tag;
  assign trace_issue_pc_o     = trace.issue_pc;
  assign trace_issue_nwords_o = trace.issue_nwords;

  // The step flag is read only while a kernel runs, so only that part of it must match.
  assign step_live_o = u_dut.step_q && u_dut.running_q;

endmodule
