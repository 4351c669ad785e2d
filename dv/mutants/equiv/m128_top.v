// Miter of host control against the faulted copy, with the core not halted in the first cycle after reset.
module m128_top (
  input clk_i,
  input rst_ni
);

  reg  init_q = 1'b1;
  wire trigger;
  wire post_reset;
  wire halted;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The other inputs are left open here and made free after flattening, so both sides see the same ones.
  miter u_miter (
    .in_clk_i          (clk_i),
    .in_rst_ni         (rst_ni),
    .in_halted_i       (halted),
    .trigger           (trigger),
    .gold_post_reset_o (post_reset)
  );

  // Both sides start in one arbitrary state, held in reset in the first cycle. Decode clears
  // its halted flag with the same reset, so the flag is low in the first cycle after reset.
  always @* begin
    if (init_q) begin
      assume (!rst_ni);
      assume (!trigger);
    end else begin
      if (post_reset) begin
        assume (!halted);
      end
      assert (!trigger);
    end
  end

endmodule
