// One accumulator in both banks, with its slot of the readout register.
module pds_jacc_acc
  import pds_jacc_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             add_i,       // add the addend into bank add_bank_i
  input  logic             add_bank_i,
  input  logic [ACC_W-1:0] addend_i,
  input  logic             negate_i,
  input  logic             copy_i,      // move bank copy_bank_i to the readout slot and clear it
  input  logic             copy_bank_i,
  output acc_t             readout_o
);

  // SEGMENTED ADD
  // Each segment adds its slice of the addend and the carry that the segment below saved
  // in the previous cycle, so no add is wider than a segment. A bank or readout slot that
  // receives no addend folds its carries up, and every carry is zero three cycles later.
  function automatic acc_t step(input acc_t value, input logic [ACC_W-1:0] addend, input logic carry_in);
    acc_t               next;
    logic [SEG_W:0]     low_sum;
    logic [TOP_W-1:0]   top_sum;
    logic               cin;
    next = '0;
    for (int unsigned seg = 0; seg < SEGS - 1; seg++) begin
      cin     = (seg == 0) ? carry_in : value.carry[seg-1];
      low_sum = {1'b0, value.sum[seg*SEG_W +: SEG_W]} + {1'b0, addend[seg*SEG_W +: SEG_W]} + (SEG_W+1)'(cin);
      next.sum[seg*SEG_W +: SEG_W] = low_sum[SEG_W-1:0];
      next.carry[seg]              = low_sum[SEG_W];
    end
    top_sum = value.sum[ACC_W-1 -: TOP_W] + addend[ACC_W-1 -: TOP_W] + TOP_W'(value.carry[SEGS-2]);
    next.sum[ACC_W-1 -: TOP_W] = top_sum;
    return next;
  endfunction

  // BANKS
  acc_t bank_q [2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic             take;
    logic [ACC_W-1:0] addend;

    assign take   = add_i && (add_bank_i == 1'(bank));
    assign addend = take ? addend_i : '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || (copy_i && copy_bank_i == 1'(bank))) begin
        bank_q[bank] <= '0;
      end else begin
        bank_q[bank] <= step(bank_q[bank], addend, take && negate_i);
      end
    end
  end

  // READOUT SLOT
  acc_t readout_q;

  always_ff @(posedge clk_i) begin
    if (copy_i) begin
      readout_q <= bank_q[copy_bank_i];
    end else begin
      readout_q <= step(readout_q, '0, 1'b0);
    end
  end

  assign readout_o = readout_q;

endmodule
