// Binds the checkers of the common blocks.
bind pds_fifo pds_fifo_chk #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH)
) u_pds_fifo_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .flush_i     (flush_i),
  .in_valid_i  (in_valid_i),
  .in_ready_o  (in_ready_o),
  .in_data_i   (in_data_i),
  .out_valid_o (out_valid_o),
  .out_ready_i (out_ready_i),
  .out_data_o  (out_data_o),
  .count_o     (count_o)
);
