// Leading-zero counter for the FMA normalizers.
module pds_vfma_lzc #(
  parameter int unsigned WIDTH = 24,
  parameter int unsigned CNT_W = $clog2(WIDTH + 1)
) (
  input  logic [WIDTH-1:0] value_i,
  output logic [CNT_W-1:0] count_o    // WIDTH when value_i is zero
);

  always_comb begin
    count_o = CNT_W'(WIDTH);
    for (int bit_idx = 0; bit_idx < WIDTH; bit_idx++) begin
      if (value_i[bit_idx]) begin
        count_o = CNT_W'(WIDTH - 1 - bit_idx);
      end
    end
  end

endmodule
