// Round-robin read arbiter of the CSR walk readers onto one 256-bit vector-memory port.
module pds_csr_mem
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned CLIENTS     = 5,
  parameter int unsigned OUTSTANDING = 8    // power of two
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              flush_i,   // responses to earlier requests are dropped
  input  logic                              hold_i,    // accept no new request
  output logic                              idle_o,    // no request waiting and no read in flight

  // READERS
  input  logic [CLIENTS-1:0]                req_i,
  input  logic [CLIENTS-1:0][WADDR_W-1:0]   addr_i,
  output logic [CLIENTS-1:0]                accept_o,
  output logic [CLIENTS-1:0]                resp_valid_o,
  output logic [MEM_W-1:0]                  resp_data_o,

  pds_vmport_if.client                      mem
);

  localparam int unsigned ID_W  = $clog2(CLIENTS);
  localparam int unsigned IDX_W = $clog2(OUTSTANDING);
  localparam int unsigned FILL_W = $clog2(OUTSTANDING + 1);

  // REQUEST REGISTER
  logic                 out_valid_q;
  logic [WADDR_W-1:0]   out_addr_q;

  // ROUTE QUEUE (one entry per request in grant order, kept until its response)
  logic [ID_W-1:0]      route_id_q   [OUTSTANDING];
  logic [OUTSTANDING-1:0] route_drop_q;
  logic [IDX_W-1:0]     route_wr_q;
  logic [IDX_W-1:0]     route_rd_q;
  logic [FILL_W-1:0]     route_count_q;

  logic [ID_W-1:0]      last_q;     // client served last, for the rotation
  logic                 load;
  logic                 pick_valid;
  logic [ID_W-1:0]      pick;
  logic                 response;

  // The client arrays are padded to a power of two, so that no index passes their end.
  localparam int unsigned SLOTS = 1 << ID_W;

  logic [SLOTS-1:0]              req_pad;
  logic [SLOTS-1:0][WADDR_W-1:0] addr_pad;

  always_comb begin
    req_pad  = '0;
    addr_pad = '0;
    req_pad[CLIENTS-1:0]  = req_i;
    addr_pad[CLIENTS-1:0] = addr_i;
  end

  // ARBITRATION
  // The search starts after the client served last, so every waiting reader
  // is served within CLIENTS loads.
  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int step = CLIENTS; step >= 1; step--) begin
      int unsigned client;
      client = int'(last_q) + step;
      if (client >= CLIENTS) begin
        client = client - CLIENTS;
      end
      if (req_pad[ID_W'(client)]) begin
        pick_valid = 1'b1;
        pick       = ID_W'(client);
      end
    end
  end

  assign load = pick_valid && !flush_i && !hold_i && (!out_valid_q || mem.gnt)
                && (route_count_q != FILL_W'(OUTSTANDING));

  always_comb begin
    accept_o = '0;
    if (load) begin
      accept_o[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      last_q      <= '0;
    end else if (load) begin
      out_valid_q <= 1'b1;
      last_q      <= pick;
    end else if (mem.gnt) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_addr_q <= addr_pad[pick];
    end
  end

  assign mem.req   = out_valid_q;
  assign mem.we    = 1'b0;
  assign mem.addr  = {out_addr_q, 5'b0};
  assign mem.wdata = '0;
  assign mem.wstrb = '0;

  // ROUTE QUEUE
  assign response = mem.rvalid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      route_wr_q    <= '0;
      route_rd_q    <= '0;
      route_count_q <= '0;
      route_drop_q  <= '0;
    end else begin
      if (load) begin
        route_wr_q <= route_wr_q + IDX_W'(1);
      end

      if (response) begin
        route_rd_q <= route_rd_q + IDX_W'(1);
      end

      if (load && !response) begin
        route_count_q <= route_count_q + FILL_W'(1);
      end else if (response && !load) begin
        route_count_q <= route_count_q - FILL_W'(1);
      end

      // A flush marks every request still waiting for its response.
      for (int entry = 0; entry < OUTSTANDING; entry++) begin
        if (load && IDX_W'(entry) == route_wr_q) begin
          route_drop_q[entry] <= 1'b0;
        end else if (flush_i) begin
          route_drop_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      route_id_q[route_wr_q] <= pick;
    end
  end

  // RESPONSES
  always_comb begin
    resp_valid_o = '0;
    if (response && !route_drop_q[route_rd_q]) begin
      resp_valid_o[route_id_q[route_rd_q]] = 1'b1;
    end
  end

  assign resp_data_o = mem.rdata;

  assign idle_o = !out_valid_q && (route_count_q == '0);

endmodule
