// Flop-based FIFO with valid/ready on both sides and a synchronous flush.
module pds_fifo #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 4    // power of two, 2 or more
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       flush_i,

  input  logic                       in_valid_i,
  output logic                       in_ready_o,
  input  logic [WIDTH-1:0]           in_data_i,

  output logic                       out_valid_o,
  input  logic                       out_ready_i,
  output logic [WIDTH-1:0]           out_data_o,

  output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] storage [DEPTH];
  logic [IDX_W-1:0] wr_idx_q;
  logic [IDX_W-1:0] rd_idx_q;
  logic [CNT_W-1:0] count_q;
  logic             push;
  logic             pop;

  // HANDSHAKE
  assign in_ready_o  = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  assign out_data_o = storage[rd_idx_q];
  assign count_o    = count_q;

  // POINTERS AND COUNT
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      wr_idx_q <= '0;
      rd_idx_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_idx_q <= wr_idx_q + IDX_W'(1);
      end

      if (pop) begin
        rd_idx_q <= rd_idx_q + IDX_W'(1);
      end

      if (push && !pop) begin
        count_q <= count_q + CNT_W'(1);
      end else if (pop && !push) begin
        count_q <= count_q - CNT_W'(1);
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage[wr_idx_q] <= in_data_i;
    end
  end

endmodule
