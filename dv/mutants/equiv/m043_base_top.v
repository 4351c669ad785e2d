// Base case of the m043 equivalence script: both copies from one start, compared for the first cycles.
module m043_base_top (
  input clk_i,
  input rst_ni
);

  reg         init_q = 1'b1;
  wire        trigger;
  wire [31:0] gold_dma_rdata;
  wire [31:0] gate_dma_rdata;
  wire [31:0] gold_host_rdata;
  wire [31:0] gate_host_rdata;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The other inputs are left open here and made free after flattening, so both sides see the same ones.
  miter u_miter (
    .in_clk_i        (clk_i),
    .in_rst_ni       (rst_ni),
    .trigger         (trigger),
    .gold_dma_rdata  (gold_dma_rdata),
    .gate_dma_rdata  (gate_dma_rdata),
    .gold_host_rdata (gold_host_rdata),
    .gate_host_rdata (gate_host_rdata)
  );

  // Both sides start in one arbitrary state, and reset is free from the first cycle on.
  always @* begin
    if (init_q) begin
      assume (!trigger);
      assume (gold_dma_rdata == gate_dma_rdata);
      assume (gold_host_rdata == gate_host_rdata);
    end else begin
      assert (!trigger);
    end
  end

endmodule
