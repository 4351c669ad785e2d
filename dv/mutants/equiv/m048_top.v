// Miter of host control against the faulted copy, with write data and strobes compared on writes only.
module m048_top (
  input clk_i,
  input rst_ni
);

  reg  init_q = 1'b1;
  wire trigger;
  wire merge_write;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The other inputs are left open here and made free after flattening, so both sides see the same ones.
  miter u_miter (
    .in_clk_i            (clk_i),
    .in_rst_ni           (rst_ni),
    .trigger             (trigger),
    .gold_merge_write_o  (merge_write)
  );

  // Both sides start in one arbitrary state, held in reset in the first cycle. A merge step
  // loads write data under the strobes, so it must belong to a write, where both copies hold
  // the same strobes.
  always @* begin
    if (init_q) begin
      assume (!rst_ni);
      assume (!trigger);
    end else begin
      assert (!trigger);
      assert (merge_write);
    end
  end

endmodule
