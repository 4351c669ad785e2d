// Miter of host control against the faulted copy, with a core that runs no kernel in the cycle after reset.
module m114_top (
  input clk_i,
  input rst_ni,
  input running_i
);

  reg  init_q = 1'b1;
  wire trigger;
  wire post_reset;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The other inputs are left open here and made free after flattening, so both sides see the same ones.
  miter u_miter (
    .in_clk_i          (clk_i),
    .in_rst_ni         (rst_ni),
    .in_running_i      (running_i),
    .trigger           (trigger),
    .gold_post_reset_o (post_reset)
  );

  // Decode clears its running flag in reset, so it is low in the cycle after reset.
  always @* begin
    assume (!post_reset || !running_i);
    if (init_q) begin
      assume (!rst_ni);
      assume (!trigger);
    end else begin
      assert (!trigger);
    end
  end

endmodule
