// Checker for pds_agu_stream, bound into every stream.
module pds_agu_chk
  import pds_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       setup_i,
  input logic                       ctx_wr_i,
  input logic                       ctx_circular,
  input logic                       ctx_reducing,
  input logic [1:0]                 ctx_resume,
  input logic                       use_i,
  input logic                       busy_o,
  input logic                       running_o,
  input logic                       circular_q,
  input logic                       engine_idle,
  input logic [15:0]                length_q,
  input logic [15:0]                step_q,
  input logic [15:0]                ptr_q,
  input logic [15:0]                ptr_cfg_q,      // pointer as written, low half
  input logic [LANES16-1:0][15:0]   offset_q,
  input logic [LANES16-1:0][15:0]   lane_elem_o,
  input vmaddr_t                    base_q,
  input word_t [2:0]                index_q,
  input logic                       exhausted_q,
  input vmaddr_t                    addr_q,
  input vmaddr_t                    start1_q,
  input vmaddr_t                    start2_q
);

  // The set-up engine takes 32 reduction and 31 offset cycles after a write.
  // After a restore it needs 3 tree cycles when the saved set-up was complete,
  // and at most 32 reduction and 5 tree cycles otherwise. Lane offsets 1 to 4
  // are saved, so the tree resumes at stage 2 at the latest.
  localparam int unsigned SETUP_CYCLES    = 64;
  localparam int unsigned RESTORE_READY   = 3;
  localparam int unsigned RESTORE_LONGEST = 37;
  localparam int unsigned RESUME_STAGE    = 2;

  int unsigned since_write;

  always @(posedge clk_i) begin
    if (!rst_ni || setup_i) begin
      since_write <= 0;
    end else if (since_write < SETUP_CYCLES + 1) begin
      since_write <= since_write + 1;
    end
  end

  // SET-UP ENDS
  a_setup_ends: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    since_write > SETUP_CYCLES |-> engine_idle
  ) else $error("stream set-up still running %0d cycles after the write", since_write);

  a_restore_ready: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_wr_i && ctx_circular && !ctx_reducing && ctx_resume == 2'(RESUME_STAGE)
    ##1 !setup_i [*RESTORE_READY]
    |=> engine_idle
  ) else $error("restored stream still busy %0d cycles after its row", RESTORE_READY);

  a_restore_ends: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_wr_i ##1 !setup_i [*RESTORE_LONGEST] |=> engine_idle
  ) else $error("restored stream still busy %0d cycles after its row", RESTORE_LONGEST);

  a_restore_stage: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_wr_i |-> ctx_resume <= 2'(RESUME_STAGE)
  ) else $error("restored tree stage %0d past the saved lanes", ctx_resume);

  a_restore_affine: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_wr_i && !ctx_circular && !ctx_reducing |=> engine_idle
  ) else $error("restored affine stream runs its set-up engine");

  // AFFINE STREAMS
  // Nothing runs behind an affine stream, so its reads and its saved row hold
  // every write at once.
  a_affine_no_setup: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !circular_q |-> engine_idle
  ) else $error("affine stream runs the set-up engine");

  a_affine_pointer: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !circular_q |-> ptr_q == ptr_cfg_q
  ) else $error("affine stream pointer %0d differs from the written %0d", ptr_q, ptr_cfg_q);

  a_busy_only_circular: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    busy_o |-> circular_q && !engine_idle
  ) else $error("busy outside a circular set-up");

  // CIRCULAR STATE BELOW B
  // A written B of 0 leaves the addresses undefined.
  a_step_reduced: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    circular_q && engine_idle && length_q != '0 |-> step_q < length_q
  ) else $error("step %0d not below length %0d", step_q, length_q);

  a_ptr_reduced: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    circular_q && engine_idle && length_q != '0 |-> ptr_q < length_q
  ) else $error("pointer %0d not below length %0d", ptr_q, length_q);

  a_lane_one_is_step: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    circular_q && engine_idle |-> offset_q[0] == '0 && offset_q[1] == step_q
  ) else $error("lane offsets 0 and 1 are %0d and %0d with a step of %0d", offset_q[0], offset_q[1],
                step_q);

  for (genvar i = 0; i < LANES16; i++) begin : g_lane
    a_offset_reduced: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      circular_q && engine_idle && length_q != '0
      |-> offset_q[i] < length_q && lane_elem_o[i] < length_q
    ) else $error("lane %0d offset %0d or element %0d not below %0d", i, offset_q[i],
                  lane_elem_o[i], length_q);
  end

  // AFFINE WALK OF A CIRCULAR STREAM
  // The context image leaves it out, so it must stay at the base.
  a_circular_walk_at_base: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    circular_q
    |-> index_q == '0 && !exhausted_q && addr_q == base_q
        && start1_q == base_q && start2_q == base_q
  ) else $error("circular stream with an affine walk away from its base");

  // STATUS
  a_status_known: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({busy_o, running_o})
  ) else $error("busy or running is X");

  a_use_configured: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    use_i && circular_q |-> !busy_o
  ) else $error("circular stream used during its set-up");

endmodule

bind pds_agu_stream pds_agu_chk u_pds_agu_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .setup_i        (setup),
  .ctx_wr_i       (ctx_wr_i),
  .ctx_circular   (ctx_circular),
  .ctx_reducing   (ctx_reducing),
  .ctx_resume     (ctx_resume),
  .use_i          (use_i),
  .busy_o         (busy_o),
  .running_o      (running_o),
  .circular_q     (circular_q),
  .engine_idle    (engine_q == ENG_IDLE),
  .length_q       (length_q),
  .step_q         (step_q),
  .ptr_q          (ptr_q),
  .ptr_cfg_q      (ptr_cfg_q[15:0]),
  .offset_q       (offset_q),
  .lane_elem_o    (lane_elem_o),
  .base_q         (base_q[VM_ADDR_W-1:0]),
  .index_q        (index_q),
  .exhausted_q    (exhausted_q),
  .addr_q         (addr_q),
  .start1_q       (start1_q),
  .start2_q       (start2_q)
);
