// Sequential line reader of one CSR array, with a line buffer that shows its first two lines.
module pds_csr_words
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned DEPTH = 4     // power of two, 2 or more
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        flush_i,

  // CONTROL
  input  logic                        start_i,
  input  logic [WADDR_W-1:0]          start_addr_i,
  input  logic                        stop_i,        // read no further

  // MEMORY
  output logic                        req_o,
  output logic [WADDR_W-1:0]          addr_o,
  input  logic                        accept_i,
  input  logic                        resp_valid_i,
  input  logic [MEM_W-1:0]            resp_data_i,

  // BUFFER HEAD
  output logic [$clog2(DEPTH+1)-1:0]  count_o,
  output logic [1:0][MEM_W-1:0]       word_o,
  input  logic                        pop_i
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  logic [MEM_W-1:0]   storage [DEPTH];
  logic [IDX_W-1:0]   wr_idx_q;
  logic [IDX_W-1:0]   rd_idx_q;
  logic [FILL_W-1:0]   count_q;
  logic [FILL_W-1:0]   inflight_q;
  logic               active_q;
  logic [WADDR_W-1:0] addr_q;
  logic [FILL_W:0]     reserved;

  // REQUESTS
  // Every read in flight holds a buffer place, because responses cannot be refused.
  assign reserved = (FILL_W + 1)'(count_q) + (FILL_W + 1)'(inflight_q);
  assign req_o    = active_q && !stop_i && (reserved < (FILL_W + 1)'(DEPTH));
  assign addr_o   = addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      active_q   <= 1'b0;
      inflight_q <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
      end

      inflight_q <= inflight_q + FILL_W'(accept_i) - FILL_W'(resp_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      addr_q <= start_addr_i;
    end else if (accept_i) begin
      addr_q <= addr_q + WADDR_W'(1);
    end
  end

  // BUFFER
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      wr_idx_q <= '0;
      rd_idx_q <= '0;
      count_q  <= '0;
    end else begin
      if (resp_valid_i) begin
        wr_idx_q <= wr_idx_q + IDX_W'(1);
      end
      rd_idx_q <= rd_idx_q + IDX_W'(pop_i);
      count_q  <= count_q + FILL_W'(resp_valid_i) - FILL_W'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_valid_i) begin
      storage[wr_idx_q] <= resp_data_i;
    end
  end

  assign count_o = count_q;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      word_o[slot] = storage[rd_idx_q + IDX_W'(slot)];
    end
  end

endmodule
