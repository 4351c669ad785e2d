// Checker for pds_fifo, bound into every instance.
module pds_fifo_chk #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 4
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       flush_i,
  input logic                       in_valid_i,
  input logic                       in_ready_o,
  input logic [WIDTH-1:0]           in_data_i,
  input logic                       out_valid_o,
  input logic                       out_ready_i,
  input logic [WIDTH-1:0]           out_data_o,
  input logic [$clog2(DEPTH+1)-1:0] count_o
);

  // PARAMETERS
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("pds_fifo DEPTH must be a power of two, 2 or more");
  end

  // SCOREBOARD
  // The expected contents are kept in a queue of their own, so order and
  // count are judged without reference to the FIFO's pointers.
  logic [WIDTH-1:0] expected_q [$];
  logic [WIDTH-1:0] expected_head;
  int unsigned      model_count;
  logic             push;
  logic             pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      expected_q.delete();
    end else begin
      if (pop && expected_q.size() > 0) begin
        void'(expected_q.pop_front());
      end

      if (push) begin
        expected_q.push_back(in_data_i);
      end
    end
  end

  always_comb begin
    model_count   = expected_q.size();
    expected_head = (model_count > 0) ? expected_q[0] : '0;
  end

  // FULL AND EMPTY
  a_no_push_full: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    in_ready_o |-> model_count < DEPTH
  ) else $error("ready while full (%0d entries)", model_count);

  a_no_pop_empty: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> model_count > 0
  ) else $error("valid while empty");

  a_ready_with_space: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    model_count < DEPTH |-> in_ready_o
  ) else $error("not ready with %0d of %0d entries", model_count, DEPTH);

  a_valid_with_data: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    model_count > 0 |-> out_valid_o
  ) else $error("not valid with %0d entries", model_count);

  // COUNT AND ORDER
  a_count: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    32'(count_o) == model_count
  ) else $error("count_o %0d, expected %0d", count_o, model_count);

  a_order: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> out_data_o == expected_head
  ) else $error("out_data_o %h, expected %h", out_data_o, expected_head);

  // OUTPUT HANDSHAKE
  // A flush empties the FIFO without a handshake, so it counts as ready here.
  pds_hs_chk #(
    .WIDTH (WIDTH)
  ) u_out_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (out_valid_o),
    .ready_i (out_ready_i || flush_i),
    .data_i  (out_data_o)
  );

  a_in_ready_known: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(in_ready_o)
  ) else $error("in_ready_o is X after reset");

endmodule
