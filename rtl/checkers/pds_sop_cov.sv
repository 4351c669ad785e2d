// Cover points of every release-1 scalar opcode with a true and a false guard.
module pds_sop_cov
  import pds_pkg::*;
#(
  parameter bit S1 = 1'b0
) (
  input logic    clk_i,
  input logic    rst_ni,
  input logic    valid,
  input opcode_t op,
  input logic    go
);

  function automatic logic [63:0] span(input opcode_t first, input opcode_t last);
    logic [63:0] bits;
    bits = '0;
    for (int code = 0; code < 64; code++) begin
      if (code >= int'(first) && code <= int'(last)) begin
        bits[code] = 1'b1;
      end
    end
    return bits;
  endfunction

  // OPCODE LISTS
  // S1 takes the ALU, immediate and multiply ops only.
  localparam logic [63:0] S1_OPS = span(S_ADD, S_MAX) | span(S_ADDI, S_ADDI) | span(S_ANDI, S_LUI)
                                 | span(S_MUL, S_MULHSU);
  localparam logic [63:0] S0_OPS = S1_OPS | span(S_BEQ, S_LOOPI) | span(S_CFG, S_RDCFG)
                                 | span(S_DMAGO, S_DMAWAIT) | span(S_DONE, S_DONE);
  localparam logic [63:0] OPS    = S1 ? S1_OPS : S0_OPS;

  for (genvar code = 0; code < 64; code++) begin : g_op
    if (OPS[code]) begin : g_legal
      c_guard_true: cover property (
        @(posedge clk_i) disable iff (!rst_ni)
        valid && op == opcode_t'(code) && go
      );

      c_guard_false: cover property (
        @(posedge clk_i) disable iff (!rst_ni)
        valid && op == opcode_t'(code) && !go
      );
    end
  end

endmodule

bind pds_scalar pds_sop_cov #(.S1(1'b0)) u_pds_s0_cov (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid  (s0.valid),
  .op     (s0.op),
  .go     (s0_go)
);

bind pds_scalar pds_sop_cov #(.S1(1'b1)) u_pds_s1_cov (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid  (s1.valid),
  .op     (s1.op),
  .go     (s1_go)
);
