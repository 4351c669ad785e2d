// Address generators: four configurable streams answering the LS slot.
module pds_agu
  import pds_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,

  pds_cfg_if.target  cfg,
  pds_cfg_load_if.target load,
  pds_agu_if.agu     agu,
  input  ctx_req_t     ctx_req_i,
  output ctx_row_t     ctx_rdata_o
);

  localparam int unsigned LOAD_FIELDS = 11;
  localparam int unsigned STREAM_CTX_W = CTX_ROW_W / 2;   // two streams a row

  vmaddr_t [NUM_STREAMS-1:0]                  stream_addr;
  logic [NUM_STREAMS-1:0][LANES16-1:0][15:0]  stream_lane_elem;
  word_t [NUM_STREAMS-1:0]                    stream_rd_data;
  logic [NUM_STREAMS-1:0][STREAM_CTX_W-1:0]   stream_ctx;

  // STREAMS
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    pds_agu_stream #(
      .LOAD_FIELDS (LOAD_FIELDS),
      .CTX_W       (STREAM_CTX_W)
    ) u_stream (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_write_i (cfg.wr_en && cfg.wr_group == CFG_GRP_AGU0 + 5'(k)),
      .cfg_field_i (cfg.wr_field),
      .cfg_data_i  (cfg.wr_data),
      .rd_field_i  (cfg.rd_field),
      .rd_data_o   (stream_rd_data[k]),
      .load_i      (load.load[k]),
      .load_en_i   (load.field_en[k]),
      .load_data_i (load.data[k]),
      .use_i       (agu.req && agu.stream == 2'(k)),
      .per_lane_i  (agu.per_lane),
      .addr_o      (stream_addr[k]),
      .lane_elem_o (stream_lane_elem[k]),
      .busy_o      (agu.busy[k]),
      .running_o   (agu.running[k]),
      .ctx_clear_i (ctx_req_i.clear),
      .ctx_wr_i    (ctx_req_i.wr && ctx_req_i.row == CTX_ROW_STREAM + ctx_ridx_t'(k / 2)),
      .ctx_data_i  (ctx_req_i.data[STREAM_CTX_W * (k % 2) +: STREAM_CTX_W]),
      .ctx_state_o (stream_ctx[k])
    );
  end

  // RESPONSE
  assign agu.addr      = stream_addr[agu.stream];
  assign agu.lane_elem = stream_lane_elem[agu.stream];

  // READ BACK
  always_comb begin
    cfg.rd_data = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (cfg.rd_group == CFG_GRP_AGU0 + 5'(k)) begin
        cfg.rd_data = stream_rd_data[k];
      end
    end
  end

  logic unused;
  assign unused = ^cfg.wr_tag;

  // CONTEXT PORT
  // Streams 0 and 1 are in row 35 and streams 2 and 3 in row 36, the even
  // stream in bits 511:0. A restored circular stream is busy for 3 cycles while
  // its lane offsets are rebuilt, or longer if it was saved during its set-up.
  logic [1:0] ctx_rd_q;
  ctx_row_t   ctx_rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_rd_q    <= '0;
      ctx_rdata_q <= '0;
    end else begin
      ctx_rd_q[0] <= ctx_req_i.rd && ctx_req_i.row == CTX_ROW_STREAM;
      ctx_rd_q[1] <= ctx_req_i.rd && ctx_req_i.row == CTX_ROW_STREAM + 1'b1;
      if (ctx_rd_q[0]) begin
        ctx_rdata_q <= {stream_ctx[1], stream_ctx[0]};
      end else if (ctx_rd_q[1]) begin
        ctx_rdata_q <= {stream_ctx[3], stream_ctx[2]};
      end else begin
        ctx_rdata_q <= '0;
      end
    end
  end

  assign ctx_rdata_o = ctx_rdata_q;

endmodule
