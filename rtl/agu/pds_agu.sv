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

  vmaddr_t [NUM_STREAMS-1:0]                  stream_addr;
  logic [NUM_STREAMS-1:0][LANES16-1:0][15:0]  stream_lane_elem;
  word_t [NUM_STREAMS-1:0]                    stream_rd_data;

  // STREAMS
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    pds_agu_stream #(
      .LOAD_FIELDS (LOAD_FIELDS)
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
      .running_o   (agu.running[k])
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
  logic unused_ctx;

  assign unused_ctx   = ^ctx_req_i;
  assign ctx_rdata_o = '0;

endmodule
