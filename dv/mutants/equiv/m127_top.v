// Miter of host control against the faulted copy, from one reset and one starting state.
module m127_top (
  input clk_i,
  input rst_ni
);

  reg  init_q = 1'b1;
  wire trigger;
  wire step_known;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The other inputs are left open here and made free after flattening, so both sides see the same ones.
  miter u_miter (
    .in_clk_i          (clk_i),
    .in_rst_ni         (rst_ni),
    .trigger           (trigger),
    .gold_step_known_o (step_known)
  );

  // Both sides start in one arbitrary state, held in reset in the first cycle. The step
  // register must hold a named step, or the default branch of the step case would be taken.
  always @* begin
    if (init_q) begin
      assume (!rst_ni);
      assume (!trigger);
    end else begin
      assert (!trigger);
      assert (step_known);
    end
  end

endmodule
