// Cover points of one DMA channel queue.
module pds_dma_channel_cov (
  input logic       clk_i,
  input logic       rst_ni,
  input logic [1:0] valid,
  input logic       head_fence,
  input logic       fence_open,
  input logic       error,
  input logic       stop
);

  c_fence_wait: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    valid != '0 && head_fence && !fence_open && !error
  );

  c_error_queued: cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    stop && valid == '1
  );

endmodule

bind pds_dma_channel pds_dma_channel_cov u_pds_dma_channel_cov (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .valid      (valid_q),
  .head_fence (valid_q[head_q] && head_desc.fence),
  .fence_open (fence_mask_q[head_q] == '0),
  .error      (error_q),
  .stop       (state_q == ST_STOP)
);
