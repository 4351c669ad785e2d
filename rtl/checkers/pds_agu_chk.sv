// Checker for pds_agu_stream, bound into every stream.
module pds_agu_chk
  import pds_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       cfg_write_i,
  input logic                       use_i,
  input logic                       busy_o,
  input logic                       running_o,
  input logic                       circular_q,
  input logic                       engine_idle,
  input logic [15:0]                length_q,
  input logic [15:0]                step_q,
  input logic [15:0]                ptr_q,
  input logic [LANES16-1:0][15:0]   offset_q,
  input logic [LANES16-1:0][15:0]   lane_elem_o
);

  // The set-up engine takes 32 reduction and 31 offset cycles after a write
  // or a restore.
  localparam int unsigned SETUP_CYCLES = 64;

  int unsigned since_write;

  always @(posedge clk_i) begin
    if (!rst_ni || cfg_write_i) begin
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

  a_busy_only_circular: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    busy_o |-> circular_q && !engine_idle
  ) else $error("busy outside a circular set-up");

  // CIRCULAR STATE BELOW B
  a_step_reduced: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    circular_q && engine_idle && since_write > SETUP_CYCLES |-> step_q < length_q
  ) else $error("step %0d not below length %0d", step_q, length_q);

  a_ptr_reduced: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    circular_q && engine_idle && since_write > SETUP_CYCLES |-> ptr_q < length_q
  ) else $error("pointer %0d not below length %0d", ptr_q, length_q);

  for (genvar i = 0; i < LANES16; i++) begin : g_lane
    a_offset_reduced: assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      circular_q && engine_idle && since_write > SETUP_CYCLES
      |-> offset_q[i] < length_q && lane_elem_o[i] < length_q
    ) else $error("lane %0d offset %0d or element %0d not below %0d", i, offset_q[i],
                  lane_elem_o[i], length_q);
  end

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
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .cfg_write_i (setup),
  .use_i       (use_i),
  .busy_o      (busy_o),
  .running_o   (running_o),
  .circular_q  (circular_q),
  .engine_idle (engine_q == ENG_IDLE),
  .length_q    (length_q),
  .step_q      (step_q),
  .ptr_q       (ptr_q),
  .offset_q    (offset_q),
  .lane_elem_o (lane_elem_o)
);
