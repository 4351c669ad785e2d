// Leading-zero counter for the FMA normalizers.
module pds_vfma_lzc #(
  parameter int unsigned WIDTH = 24,
  parameter int unsigned CNT_W = $clog2(WIDTH + 1)
) (
  input  logic [WIDTH-1:0] value_i,
  output logic [CNT_W-1:0] count_o    // WIDTH when value_i is zero
);

  localparam int unsigned GROUP   = 8;
  localparam int unsigned GROUPS  = WIDTH / GROUP + 1;
  localparam int unsigned PADDED  = GROUPS * GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP);

  // The value is counted in groups of eight bits, so the count is a short
  // priority over the groups and not one chain over the whole width. A one
  // just below the value ends the count at WIDTH when the value is zero.
  logic [PADDED-1:0] padded;

  assign padded = PADDED'({value_i, 1'b1}) << (PADDED - WIDTH - 1);

  logic [GROUPS-1:0]              group_zero;
  logic [GROUPS-1:0][GROUP_W-1:0] group_count;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP-1:0] bits;
      bits           = padded[PADDED - 1 - g*GROUP -: GROUP];
      group_zero[g]  = (bits == '0);
      group_count[g] = '0;
      for (int bit_idx = 0; bit_idx < GROUP; bit_idx++) begin
        if (bits[bit_idx]) begin
          group_count[g] = GROUP_W'(GROUP - 1 - bit_idx);
        end
      end
    end
  end

  always_comb begin
    count_o = CNT_W'(WIDTH);
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (!group_zero[g]) begin
        count_o = CNT_W'(g * GROUP) | CNT_W'(group_count[g]);
      end
    end
  end

endmodule
