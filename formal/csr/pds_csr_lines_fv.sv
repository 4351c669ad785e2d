// Formal harness of the CSR line reads that follows one chosen line from its accept to its delivery.
module pds_csr_lines_fv
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned CLIENTS = 2
) (
  input  logic                            clk_i,
  input  logic                            cancel_i,
  input  logic                            hold_i,
  input  logic [CLIENTS-1:0]              req_i,
  input  logic [CLIENTS-1:0][WADDR_W-1:0] addr_i,
  input  logic [VM_BANKS-1:0]             bank_free_i,  // banks the higher clients leave free
  input  logic                            pick_i        // follow the line accepted in this cycle
);

  localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam int unsigned WORD_W   = MEM_W / VM_BANKS;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // DESIGN
  pds_csr_line_if line ();

  logic [CLIENTS-1:0]            accept;
  logic [CLIENTS-1:0]            resp_valid;
  logic [CLIENTS-1:0][MEM_W-1:0] resp_data;
  logic                          idle;
  logic [GEN_W-1:0]              gen;

  pds_csr_lines #(
    .CLIENTS (CLIENTS)
  ) u_lines (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .cancel_i     (cancel_i),
    .hold_i       (hold_i),
    .idle_o       (idle),
    .gen_o        (gen),
    .req_i        (req_i),
    .addr_i       (addr_i),
    .accept_o     (accept),
    .resp_valid_o (resp_valid),
    .resp_data_o  (resp_data),
    .line         (line)
  );

  // GENERATIONS
  // The harness counts the cancels on its own, wide enough not to wrap
  // within the depth.
  logic [3:0] gen_q = '0;

  always_ff @(posedge clk_i) begin
    if (rst_n && cancel_i) begin
      gen_q <= gen_q + 4'd1;
    end
  end

  // BANKS
  // A bank word holds its own bank row and bank number, and the generation
  // of the cycle of its grant, read two cycles after the grant (the first
  // of them in the bank request registers).
  logic [VM_BANKS-1:0][VM_ROW_W-1:0] req_row_q;
  logic [VM_BANKS-1:0][3:0]          req_gen_q;
  logic [VM_BANKS-1:0][VM_ROW_W-1:0] read_row_q;
  logic [VM_BANKS-1:0][3:0]          read_gen_q;

  assign line.grant        = line.want & bank_free_i;
  assign line.sched_ops    = '0;
  assign line.sched_retire = 1'b0;

  always_ff @(posedge clk_i) begin
    req_row_q  <= line.row;
    req_gen_q  <= {VM_BANKS{gen_q}};
    read_row_q <= req_row_q;
    read_gen_q <= req_gen_q;
  end

  always_comb begin
    for (int b = 0; b < VM_BANKS; b++) begin
      line.rdata[b] = WORD_W'({read_gen_q[b], read_row_q[b], 4'(b)});
    end
  end

  // LINES OF EACH READER
  // Lines accepted and not yet delivered, counted again from zero at a cancel.
  logic [CLIENTS-1:0][2:0] open_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (!rst_n || cancel_i) begin
        open_q[c] <= '0;
      end else begin
        open_q[c] <= open_q[c] + 3'(accept[c]) - 3'(resp_valid[c]);
      end
    end
  end

  // FOLLOWED LINE
  logic                tracked_q = 1'b0;
  logic [CLIENT_W-1:0] client_q;
  logic [WADDR_W-1:0]  addr_q;
  logic [2:0]          ahead_q;
  logic [CLIENT_W-1:0] picked;
  logic                any_accept;

  always_comb begin
    picked = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (accept[c]) begin
        picked = CLIENT_W'(c);
      end
    end
  end

  assign any_accept = accept != '0;

  always_ff @(posedge clk_i) begin
    if (!rst_n || cancel_i) begin
      tracked_q <= 1'b0;
    end else if (tracked_q) begin
      if (resp_valid[client_q]) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 3'd1;
        end
      end
    end else if (any_accept && pick_i) begin
      tracked_q <= 1'b1;
      client_q  <= picked;
      addr_q    <= addr_i[picked];
      ahead_q   <= open_q[picked] - 3'(resp_valid[picked]);
    end
  end

  logic delivered;
  logic data_ok;
  logic gen_ok;

  assign delivered = tracked_q && resp_valid[client_q] && ahead_q == '0;

  always_comb begin
    data_ok = 1'b1;
    for (int b = 0; b < VM_BANKS; b++) begin
      if (resp_data[client_q][b*WORD_W +: VM_ROW_W+4] != {addr_q, 4'(b)}) begin
        data_ok = 1'b0;
      end
    end
  end

  // Every bank word of a delivered line was read in the current generation.
  always_comb begin
    gen_ok = 1'b1;
    for (int c = 0; c < CLIENTS; c++) begin
      for (int b = 0; b < VM_BANKS; b++) begin
        if (resp_valid[c] && resp_data[c][b*WORD_W+VM_ROW_W+4 +: 4] != gen_q) begin
          gen_ok = 1'b0;
        end
      end
    end
  end

  a_accept_req:   assert property (@(posedge clk_i) !rst_n || (accept & ~req_i) == '0);
  a_no_accept:    assert property (@(posedge clk_i) !rst_n || !(hold_i || cancel_i) || accept == '0);
  a_slots:        assert property (@(posedge clk_i) !rst_n || (open_q[0] <= 3'(LINE_SLOTS) && open_q[CLIENTS-1] <= 3'(LINE_SLOTS)));
  a_no_stale:     assert property (@(posedge clk_i)
    !rst_n || cancel_i || ((!resp_valid[0] || open_q[0] != '0) && (!resp_valid[CLIENTS-1] || open_q[CLIENTS-1] != '0)));
  a_line_data:    assert property (@(posedge clk_i) !rst_n || cancel_i || !delivered || data_ok);
  a_gen:          assert property (@(posedge clk_i) !rst_n || gen_ok);
  a_idle:         assert property (@(posedge clk_i) !rst_n || !idle || line.want == '0);
  a_want_granted: assert property (@(posedge clk_i) !rst_n || (line.grant & ~line.want) == '0);

  c_delivered: cover property (@(posedge clk_i) rst_n && delivered && ahead_q == '0 && client_q == CLIENT_W'(CLIENTS - 1));

  logic unused;
  assign unused = ^{gen, line.aged, line.age_hold};

endmodule
