// CSR walk read port: a two-entry request queue in front of the bank arbiter, with aging.
module pds_vlsu_csrport
  import pds_pkg::*;
#(
  parameter int unsigned DATA_W    = 256,
  parameter int unsigned DEPTH     = 2,
  parameter int unsigned AGE_LIMIT = 16,
  parameter int unsigned AGE_RETRY = 8,
  parameter int unsigned WAIT_W    = 7,
  parameter int unsigned NCOLS     = VM_BANKS * VM_COLS,
  parameter int unsigned COL_IDX   = $clog2(NCOLS)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // CSR ENGINE SIDE
  input  logic                            req_i,
  input  vmaddr_t                         addr_i,
  output logic                            gnt_o,
  output logic                            rvalid_o,
  output logic [DATA_W-1:0]               rdata_o,

  // ARBITER SIDE
  output logic [NCOLS-1:0]                need_o,
  output logic [NCOLS-1:0][VM_ROW_W-1:0]  row_o,
  output logic                            aged_o,
  input  logic                            grant_i,
  input  logic [NCOLS-1:0][VM_COL_W-1:0]  col_rdata_i,
  output logic                            age_hold_o
);

  localparam int unsigned PCOLS   = DATA_W / VM_COL_W;
  localparam int unsigned PIDX_W  = $clog2(PCOLS);
  localparam int unsigned GROUP_W = COL_IDX - PIDX_W;               // column group of a request
  localparam int unsigned ENTRY_W = VM_ROW_W + GROUP_W;

  // REQUEST QUEUE
  // The engine sees a grant as soon as the queue has room, which is known
  // from a register, so the bank arbiter stays in a stage of its own.
  logic               head_valid;
  logic [ENTRY_W-1:0] head;
  logic [VM_ROW_W-1:0] head_row;
  logic [GROUP_W-1:0] head_group;
  logic [$clog2(DEPTH+1)-1:0] queue_count;

  pds_fifo #(
    .WIDTH (ENTRY_W),
    .DEPTH (DEPTH)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (req_i),
    .in_ready_o  (gnt_o),
    .in_data_i   (addr_i[VM_ADDR_W-1:PIDX_W+1]),
    .out_valid_o (head_valid),
    .out_ready_i (grant_i),
    .out_data_o  (head),
    .count_o     (queue_count)
  );

  assign head_row   = head[ENTRY_W-1 -: VM_ROW_W];
  assign head_group = head[GROUP_W-1:0];

  always_comb begin
    need_o = '0;
    for (int j = 0; j < PCOLS; j++) begin
      need_o[{head_group, PIDX_W'(j)}] = head_valid;
    end
    for (int k = 0; k < NCOLS; k++) begin
      row_o[k] = head_row;
    end
  end

  // AGING
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !head_valid || grant_i) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  assign aged_o     = wait_q >= WAIT_W'(AGE_LIMIT);
  assign age_hold_o = head_valid && !grant_i && aged_o
                      && ((wait_q - WAIT_W'(AGE_LIMIT)) & WAIT_W'(AGE_RETRY - 1)) == '0;

  // READ DATA
  // The banks answer in the cycle after the grant, and the words are
  // registered once more before they leave for the engine.
  logic               read_q;
  logic [GROUP_W-1:0] read_group_q;
  logic               rvalid_q;
  logic [DATA_W-1:0]  rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      rvalid_q <= 1'b0;
    end else begin
      read_q   <= grant_i;
      rvalid_q <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_i) begin
      read_group_q <= head_group;
    end
    if (read_q) begin
      for (int j = 0; j < PCOLS; j++) begin
        rdata_q[j*VM_COL_W +: VM_COL_W] <= col_rdata_i[{read_group_q, PIDX_W'(j)}];
      end
    end
  end

  assign rvalid_o = rvalid_q;
  assign rdata_o  = rdata_q;

  logic unused_addr_bits;
  assign unused_addr_bits = ^{addr_i[PIDX_W:0], queue_count};

endmodule
