// Formal harness of pds_fifo that follows one chosen entry from push to pop.
module pds_fifo_fv #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4
) (
  input  logic             clk_i,
  input  logic             flush_i,
  input  logic             in_valid_i,
  input  logic [WIDTH-1:0] in_data_i,
  input  logic             out_ready_i,
  input  logic             pick_i        // follow the entry pushed in this cycle
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic             init_q = 1'b1;
  logic             rst_n;
  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  pds_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .flush_i     (flush_i),
    .in_valid_i  (in_valid_i),
    .in_ready_o  (in_ready),
    .in_data_i   (in_data_i),
    .out_valid_o (out_valid),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_data),
    .count_o     (count)
  );

  // OCCUPANCY MODEL
  logic       push;
  logic       pop;
  logic [7:0] held_q = '0;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n || flush_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 8'(push) - 8'(pop);
    end
  end

  // FOLLOWED ENTRY
  // The entry keeps its value and leaves after exactly the entries ahead of it.
  logic             tracked_q = 1'b0;
  logic [7:0]       ahead_q = '0;
  logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || flush_i) begin
      tracked_q <= 1'b0;
    end else if (tracked_q) begin
      if (pop) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 8'd1;
        end
      end
    end else if (push && pick_i) begin
      tracked_q <= 1'b1;
      ahead_q   <= held_q - 8'(pop);
      value_q   <= in_data_i;
    end
  end

  a_count:     assert property (@(posedge clk_i) !rst_n || 8'(count) == held_q);
  a_bound:     assert property (@(posedge clk_i) !rst_n || held_q <= 8'(DEPTH));
  a_in_ready:  assert property (@(posedge clk_i) !rst_n || in_ready == (held_q != 8'(DEPTH)));
  a_out_valid: assert property (@(posedge clk_i) !rst_n || out_valid == (held_q != '0));
  a_inside:    assert property (@(posedge clk_i) !rst_n || !tracked_q || ahead_q < held_q);
  a_in_order:  assert property (@(posedge clk_i)
    !rst_n || !(tracked_q && ahead_q == '0) || out_data == value_q);

  c_full_then_out: cover property (@(posedge clk_i) tracked_q && ahead_q == 8'(DEPTH - 1) && pop);

endmodule
