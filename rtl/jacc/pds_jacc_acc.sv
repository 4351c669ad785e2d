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
  input  logic             clear_i,     // fresh start, banks and readout slot to zero
  input  logic [2:0][ACC_W-1:0] wr_en_i,   // restored bits of bank 0, bank 1 and the readout slot
  input  logic [2:0][ACC_W-1:0] wr_data_i,
  output acc_t [1:0]       bank_o,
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

  // A restore writes plain sums, a row at a time, so a slot that straddles two
  // rows is written over two cycles. Its carries are zero then because the unit
  // is drained or cleared before a restore.
  function automatic acc_t restore(input acc_t value, input logic [ACC_W-1:0] en, input logic [ACC_W-1:0] data);
    acc_t next;
    next = value;
    if (en != '0) begin
      next.sum   = (value.sum & ~en) | (data & en);
      next.carry = '0;
    end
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
      if (!rst_ni || clear_i || (copy_i && copy_bank_i == 1'(bank))) begin
        bank_q[bank] <= '0;
      end else begin
        bank_q[bank] <= restore(step(bank_q[bank], addend, take && negate_i), wr_en_i[bank], wr_data_i[bank]);
      end
    end

    assign bank_o[bank] = bank_q[bank];
  end

  // READOUT SLOT
  acc_t readout_q;

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      readout_q <= '0;
    end else if (copy_i) begin
      readout_q <= bank_q[copy_bank_i];
    end else begin
      readout_q <= restore(step(readout_q, '0, 1'b0), wr_en_i[2], wr_data_i[2]);
    end
  end

  assign readout_o = readout_q;

endmodule
