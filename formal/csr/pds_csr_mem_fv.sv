// Formal harness of the CSR read arbiter that follows one chosen request to its response.
module pds_csr_mem_fv
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned CLIENTS     = 5,
  parameter int unsigned OUTSTANDING = 4
) (
  input  logic                            clk_i,
  input  logic                            flush_i,
  input  logic                            hold_i,
  input  logic [CLIENTS-1:0]              req_i,
  input  logic [CLIENTS-1:0][WADDR_W-1:0] addr_i,
  input  logic                            gnt_i,
  input  logic                            rvalid_i,
  input  logic                            pick_i      // follow the request accepted in this cycle
);

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  pds_vmport_if #(.DATA_W(MEM_W)) mem ();

  logic [CLIENTS-1:0] accept;
  logic [CLIENTS-1:0] resp_valid;
  logic [MEM_W-1:0]   resp_data;
  logic               idle;

  assign mem.gnt    = gnt_i;
  assign mem.rvalid = rvalid_i;
  assign mem.rdata  = '0;

  pds_csr_mem #(
    .CLIENTS     (CLIENTS),
    .OUTSTANDING (OUTSTANDING)
  ) u_mem (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .flush_i      (flush_i),
    .hold_i       (hold_i),
    .idle_o       (idle),
    .req_i        (req_i),
    .addr_i       (addr_i),
    .accept_o     (accept),
    .resp_valid_o (resp_valid),
    .resp_data_o  (resp_data),
    .mem          (mem)
  );

  // MEMORY SIDE
  // Reads granted and not yet answered, and requests accepted and not yet granted
  logic [7:0] granted_q = '0;
  logic [7:0] waiting_q = '0;
  logic       load;
  logic       issue;

  assign load  = accept != '0;
  assign issue = mem.req && gnt_i;

  always_comb begin
    assume (!rvalid_i || granted_q != '0);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      granted_q <= '0;
      waiting_q <= '0;
    end else begin
      granted_q <= granted_q + 8'(issue) - 8'(rvalid_i);
      waiting_q <= waiting_q + 8'(load) - 8'(issue);
    end
  end

  // FOLLOWED REQUEST
  // Its response goes to its own client alone, unless a flush came after it.
  logic                     tracked_q = 1'b0;
  logic                     sent_q;
  logic                     dropped_q;
  logic [7:0]               ahead_q;
  logic [$clog2(CLIENTS)-1:0] client_q;
  logic [WADDR_W-1:0]       addr_q;
  logic [$clog2(CLIENTS)-1:0] picked;

  always_comb begin
    picked = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (accept[c]) begin
        picked = $bits(picked)'(c);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else if (tracked_q) begin
      if (flush_i) begin
        dropped_q <= 1'b1;
      end
      if (issue && !sent_q) begin
        sent_q <= 1'b1;
      end
      if (rvalid_i) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 8'd1;
        end
      end
    end else if (load && pick_i) begin
      tracked_q <= 1'b1;
      sent_q    <= 1'b0;
      dropped_q <= 1'b0;
      ahead_q   <= granted_q + waiting_q - 8'(rvalid_i);
      client_q  <= picked;
      addr_q    <= addr_i[picked];
    end
  end

  logic issuing_tracked;
  logic answered;

  assign issuing_tracked = tracked_q && !sent_q && mem.req && ahead_q == granted_q;
  assign answered        = tracked_q && rvalid_i && ahead_q == '0;

  a_accept_one:   assert property (@(posedge clk_i) !rst_n || (accept & (accept - 1'b1)) == '0);
  a_accept_req:   assert property (@(posedge clk_i) !rst_n || (accept & ~req_i) == '0);
  a_no_accept_fl: assert property (@(posedge clk_i) !rst_n || !flush_i || accept == '0);
  a_no_accept_hd: assert property (@(posedge clk_i) !rst_n || !hold_i || accept == '0);
  a_idle_empty:   assert property (@(posedge clk_i)
    !rst_n || !idle || (!mem.req && granted_q == '0 && waiting_q == '0));
  a_read_only:    assert property (@(posedge clk_i) !rst_n || !mem.req || !mem.we);
  a_outstanding:  assert property (@(posedge clk_i) granted_q <= 8'(OUTSTANDING));
  a_in_flight:    assert property (@(posedge clk_i) granted_q + waiting_q <= 8'(OUTSTANDING));
  a_addr:         assert property (@(posedge clk_i)
    !rst_n || !issuing_tracked || mem.addr == {addr_q, 5'b0});
  a_route:        assert property (@(posedge clk_i)
    !rst_n || !answered || resp_valid == (dropped_q ? '0 : (CLIENTS'(1) << client_q)));
  a_no_stray:     assert property (@(posedge clk_i) !rst_n || rvalid_i || resp_valid == '0);

  c_route: cover property (@(posedge clk_i) answered && !dropped_q && ahead_q == '0 && client_q == 3'd4);

  logic unused;
  assign unused = ^{resp_data, mem.wdata, mem.wstrb};

endmodule
