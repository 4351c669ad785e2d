// Line reads of the CSR readers, granted bank by bank and assembled in slots of their own.
module pds_csr_lines
  import pds_pkg::*;
  import pds_csr_pkg::*;
#(
  parameter int unsigned CLIENTS   = 5,
  parameter int unsigned SLOTS     = LINE_SLOTS,   // lines in flight per reader, power of two
  parameter int unsigned AGE_LIMIT = 16,
  parameter int unsigned AGE_RETRY = 8
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              cancel_i,  // new generation, every line of the old one dropped
  input  logic                              hold_i,    // accept no new line
  output logic                              idle_o,    // no line waiting and no bank read in flight
  output logic [GEN_W-1:0]                  gen_o,

  // READERS
  input  logic [CLIENTS-1:0]                req_i,
  input  logic [CLIENTS-1:0][WADDR_W-1:0]   addr_i,
  output logic [CLIENTS-1:0]                accept_o,
  output logic [CLIENTS-1:0]                resp_valid_o,
  output logic [CLIENTS-1:0][MEM_W-1:0]     resp_data_o,

  pds_csr_line_if.engine                    line
);

  localparam int unsigned NSLOTS   = CLIENTS * SLOTS;
  localparam int unsigned SLOT_W   = $clog2(NSLOTS);
  localparam int unsigned PTR_W    = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned WAIT_W   = $clog2(AGE_LIMIT) + 2;
  localparam int unsigned WORD_W   = MEM_W / VM_BANKS;

  if (NSLOTS > LINE_MAX) begin : g_slot_limit
    $error("more line slots than lines allowed outstanding");
  end

  // SLOTS
  logic [NSLOTS-1:0]                     valid_q;
  logic [NSLOTS-1:0][WADDR_W-1:0]        row_q;
  logic [NSLOTS-1:0][VM_BANKS-1:0]       missing_q;   // banks not yet granted
  logic [NSLOTS-1:0][WAIT_W-1:0]         wait_q;
  logic [NSLOTS-1:0][MEM_W-1:0]          data_q;
  logic [CLIENTS-1:0][PTR_W-1:0]         wr_ptr_q;
  logic [CLIENTS-1:0][PTR_W-1:0]         rd_ptr_q;
  logic [GEN_W-1:0]                      gen_q;

  // BANK READS IN FLIGHT (grant, then the bank request register, then data)
  logic [VM_BANKS-1:0]                   req_valid_q;
  logic [VM_BANKS-1:0][SLOT_W-1:0]       req_slot_q;
  logic [VM_BANKS-1:0][GEN_W-1:0]        req_gen_q;
  logic [VM_BANKS-1:0]                   rd_valid_q;
  logic [VM_BANKS-1:0][SLOT_W-1:0]       rd_slot_q;
  logic [VM_BANKS-1:0][GEN_W-1:0]        rd_gen_q;

  logic [NSLOTS-1:0]                     ahead_q;     // slots from the first in the rotation on
  logic [NSLOTS-1:0]                     aged;
  logic [NSLOTS-1:0]                     reading;
  logic [NSLOTS-1:0]                     complete;
  logic [VM_BANKS-1:0][NSLOTS-1:0]       pick;        // one-hot, zero when the bank is not wanted
  logic [VM_BANKS-1:0][SLOT_W-1:0]       pick_slot;
  logic [CLIENTS-1:0]                    deliver;

  function automatic logic [SLOT_W-1:0] slot_of(input int unsigned client, input logic [PTR_W-1:0] ptr);
    return SLOT_W'(client * SLOTS + ((SLOTS > 1) ? int'(ptr) : 0));
  endfunction

  function automatic logic [NSLOTS-1:0] first_set(input logic [NSLOTS-1:0] slots);
    logic [NSLOTS-1:0] below;
    below = '0;
    for (int s = 1; s < NSLOTS; s++) begin
      below[s] = below[s-1] | slots[s-1];
    end
    return slots & ~below;
  endfunction

  always_comb begin
    for (int s = 0; s < NSLOTS; s++) begin
      aged[s]    = wait_q[s] >= WAIT_W'(AGE_LIMIT);
      reading[s] = 1'b0;
      for (int b = 0; b < VM_BANKS; b++) begin
        if ((rd_valid_q[b] && rd_slot_q[b] == SLOT_W'(s)) || (req_valid_q[b] && req_slot_q[b] == SLOT_W'(s))) begin
          reading[s] = 1'b1;
        end
      end
      complete[s] = valid_q[s] && missing_q[s] == '0 && !reading[s];
    end
  end

  // BANK REQUESTS
  // Each bank serves the lines that miss it in a rotation, aged lines first,
  // so every line is served on a bank within NSLOTS of its free cycles. The
  // first wanting slot at or after the rotation start is taken, and the first
  // of all wanting slots when none lies after it.
  always_comb begin
    for (int b = 0; b < VM_BANKS; b++) begin
      logic [NSLOTS-1:0] wanting;
      logic [NSLOTS-1:0] wanting_aged;
      logic [NSLOTS-1:0] pick_any;
      logic [NSLOTS-1:0] pick_aged;

      for (int s = 0; s < NSLOTS; s++) begin
        wanting[s]      = valid_q[s] && missing_q[s][b];
        wanting_aged[s] = wanting[s] && aged[s];
      end

      pick_any  = ((wanting & ahead_q) != '0) ? first_set(wanting & ahead_q) : first_set(wanting);
      pick_aged = ((wanting_aged & ahead_q) != '0) ? first_set(wanting_aged & ahead_q)
                                                   : first_set(wanting_aged);

      pick[b]      = (wanting_aged != '0) ? pick_aged : pick_any;
      line.want[b] = wanting != '0;
      line.aged[b] = wanting_aged != '0;

      // row mux and slot number from the one-hot pick
      line.row[b]  = '0;
      pick_slot[b] = '0;
      for (int s = 0; s < NSLOTS; s++) begin
        line.row[b]  = line.row[b] | (row_q[s] & {WADDR_W{pick[b][s]}});
        pick_slot[b] = pick_slot[b] | (SLOT_W'(s) & {SLOT_W{pick[b][s]}});
      end
    end
  end

  // ACCEPT AND DELIVER
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      accept_o[c]     = req_i[c] && !hold_i && !cancel_i && !valid_q[slot_of(c, wr_ptr_q[c])];
      deliver[c]      = complete[slot_of(c, rd_ptr_q[c])] && !cancel_i;
      resp_valid_o[c] = deliver[c];
      resp_data_o[c]  = data_q[slot_of(c, rd_ptr_q[c])];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cancel_i) begin
      valid_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (accept_o[c]) begin
          valid_q[slot_of(c, wr_ptr_q[c])] <= 1'b1;
          wr_ptr_q[c]                      <= wr_ptr_q[c] + PTR_W'(1);
        end
        if (deliver[c]) begin
          valid_q[slot_of(c, rd_ptr_q[c])] <= 1'b0;
          rd_ptr_q[c]                      <= rd_ptr_q[c] + PTR_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (accept_o[c]) begin
        row_q[slot_of(c, wr_ptr_q[c])] <= addr_i[c];
      end
    end
  end

  // GRANTS
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NSLOTS; s++) begin
      for (int b = 0; b < VM_BANKS; b++) begin
        if (line.grant[b] && pick[b][s]) begin
          missing_q[s][b] <= 1'b0;
        end
      end
    end
    for (int c = 0; c < CLIENTS; c++) begin
      if (accept_o[c]) begin
        missing_q[slot_of(c, wr_ptr_q[c])] <= '1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_valid_q <= '0;
      rd_valid_q  <= '0;
    end else begin
      req_valid_q <= line.grant & line.want;
      rd_valid_q  <= req_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    req_slot_q <= pick_slot;
    rd_slot_q  <= req_slot_q;
    rd_gen_q   <= req_gen_q;
    for (int b = 0; b < VM_BANKS; b++) begin
      req_gen_q[b] <= gen_q;
    end
  end

  // ASSEMBLY
  // A bank word of an older generation belongs to a cancelled line and is dropped.
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < VM_BANKS; b++) begin
      if (rd_valid_q[b] && rd_gen_q[b] == gen_q) begin
        data_q[rd_slot_q[b]][b*WORD_W +: WORD_W] <= line.rdata[b];
      end
    end
  end

  // GENERATION AND ROTATION
  // The rotation starts again with every generation, so a walk's grants do
  // not depend on what ran before it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_q   <= '0;
      ahead_q <= '1;
    end else if (cancel_i) begin
      gen_q   <= gen_q + GEN_W'(1);
      ahead_q <= '1;
    end else begin
      ahead_q <= ((ahead_q << 1) == '0) ? '1 : ahead_q << 1;
    end
  end

  assign gen_o = gen_q;

  // AGING
  // A line counts the cycles from its accept while it misses a bank, and
  // only its missing banks are aged. An aged line asks for an issue hole
  // every AGE_RETRY cycles, so the fixed path leaves it a cycle. The count
  // wraps back to the age limit, which keeps the retries going.
  logic age_hold_q;
  logic retry;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NSLOTS; s++) begin
      if (!rst_ni || !valid_q[s] || missing_q[s] == '0) begin
        wait_q[s] <= '0;
      end else if (wait_q[s] == '1) begin
        wait_q[s] <= WAIT_W'(AGE_LIMIT);
      end else begin
        wait_q[s] <= wait_q[s] + WAIT_W'(1);
      end
    end
    for (int c = 0; c < CLIENTS; c++) begin
      if (accept_o[c]) begin
        wait_q[slot_of(c, wr_ptr_q[c])] <= '0;
      end
    end
  end

  always_comb begin
    retry = 1'b0;
    for (int s = 0; s < NSLOTS; s++) begin
      logic [VM_BANKS-1:0] left;
      for (int b = 0; b < VM_BANKS; b++) begin
        left[b] = missing_q[s][b] && !(line.grant[b] && pick[b][s]);
      end
      if (valid_q[s] && left != '0 && aged[s]
          && ((wait_q[s] - WAIT_W'(AGE_LIMIT)) & WAIT_W'(AGE_RETRY - 1)) == '0) begin
        retry = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cancel_i) begin
      age_hold_q <= 1'b0;
    end else begin
      age_hold_q <= retry;
    end
  end

  assign line.age_hold = age_hold_q;

  assign idle_o = valid_q == '0 && rd_valid_q == '0 && req_valid_q == '0;

  logic unused;
  assign unused = ^{line.sched_ops, line.sched_retire};

endmodule
