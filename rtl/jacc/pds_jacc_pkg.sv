// Widths, accumulator numbering and readout layouts of the Jacobian accumulator.
// Until the top instantiates JACC, a build of the top reads none of these constants.
/* verilator lint_off UNUSEDPARAM */
package pds_jacc_pkg;

  // ROWS
  localparam int unsigned COLS       = 9;      // J0..J8
  localparam int unsigned ENTRIES    = 10;     // J0..J8 and r
  localparam int unsigned ENTRY_R    = 9;
  localparam int unsigned ROW_W      = 16 * ENTRIES;
  localparam int unsigned ROWS_W     = 17;     // rows in the open block, 0 to 65536
  localparam int unsigned MAX_ROWS   = 65536;

  // ACCUMULATORS
  localparam int unsigned JTJ_ACCS   = COLS * (COLS + 1) / 2;
  localparam int unsigned ACCS       = JTJ_ACCS + COLS;
  localparam int unsigned ACC_IDX_W  = 6;
  localparam int unsigned ACC_W      = 97;     // two's complement, LSB 2^-48
  localparam int unsigned LSB_EXP    = 48;
  localparam int unsigned SEGS       = 4;
  localparam int unsigned SEG_W      = 24;     // segments 0 to 2; segment 3 takes the rest
  localparam int unsigned TOP_W      = ACC_W - (SEGS - 1) * SEG_W;
  localparam int unsigned PROD_W     = 22;     // 11 x 11 significand product
  localparam int unsigned SHIFT_W    = 6;      // product LSB position, 0 to 58

  // An accumulator keeps one deferred carry per segment boundary. Carry k belongs at
  // bit SEG_W*(k+1) of the sum.
  typedef struct packed {
    logic [SEGS-2:0]  carry;
    logic [ACC_W-1:0] sum;
  } acc_t;

  // READOUT
  localparam int unsigned OUT_VALUES = 16;
  localparam int unsigned PART_W     = 2;
  localparam int unsigned SHAPE_W    = 2;

  localparam logic [SHAPE_W-1:0] SHAPE_FULL  = 2'd0;   // 6+3
  localparam logic [SHAPE_W-1:0] SHAPE_SIX   = 2'd1;
  localparam logic [SHAPE_W-1:0] SHAPE_THREE = 2'd2;

  // Shape field value 3 acts as 0.
  function automatic logic [SHAPE_W-1:0] shape_of(input logic [SHAPE_W-1:0] field);
    return (field == 2'd3) ? SHAPE_FULL : field;
  endfunction

  function automatic logic [PART_W-1:0] last_part(input logic [SHAPE_W-1:0] shape);
    case (shape)
      SHAPE_SIX:   return 2'd1;
      SHAPE_THREE: return 2'd0;
      default:     return 2'd3;
    endcase
  endfunction

  // ACCUMULATOR NUMBERING
  // JtJ[i][j] for i <= j row by row, then Jtr[0..8].
  function automatic int unsigned jtj_index(input int unsigned i, input int unsigned j);
    return i * COLS - (i * (i - 1)) / 2 + (j - i);
  endfunction

  function automatic int unsigned jtr_index(input int unsigned i);
    return JTJ_ACCS + i;
  endfunction

  // Entry multiplied on the left (lhs) and on the right (rhs) for accumulator k.
  function automatic int unsigned lhs_entry(input int unsigned k);
    int unsigned result;
    result = k - JTJ_ACCS;
    for (int unsigned i = 0; i < COLS; i++) begin
      for (int unsigned j = i; j < COLS; j++) begin
        if (jtj_index(i, j) == k) result = i;
      end
    end
    return result;
  endfunction

  function automatic int unsigned rhs_entry(input int unsigned k);
    int unsigned result;
    result = ENTRY_R;
    for (int unsigned i = 0; i < COLS; i++) begin
      for (int unsigned j = i; j < COLS; j++) begin
        if (jtj_index(i, j) == k) result = j;
      end
    end
    return result;
  endfunction

  // LAYOUT
  // Value v of a block of the given shape, as {present, accumulator index}.
  function automatic logic [ACC_IDX_W:0] layout(input logic [SHAPE_W-1:0] shape, input int unsigned v);
    int unsigned first;
    int unsigned last;
    int unsigned count;
    logic [ACC_IDX_W:0] result;
    first  = (shape == SHAPE_THREE) ? 6 : 0;
    last   = (shape == SHAPE_SIX) ? 5 : COLS - 1;
    count  = 0;
    result = '0;
    for (int unsigned i = first; i <= last; i++) begin
      for (int unsigned j = i; j <= last; j++) begin
        if (count == v) result = {1'b1, ACC_IDX_W'(jtj_index(i, j))};
        count++;
      end
    end
    for (int unsigned i = first; i <= last; i++) begin
      if (count == v) result = {1'b1, ACC_IDX_W'(jtr_index(i))};
      count++;
    end
    return result;
  endfunction

  // Row entries a shape reads; an infinite or NaN entry outside them leaves the block alone.
  function automatic logic [ENTRIES-1:0] shape_entries(input logic [SHAPE_W-1:0] shape);
    case (shape)
      SHAPE_SIX:   return 10'b10_0011_1111;
      SHAPE_THREE: return 10'b11_1100_0000;
      default:     return '1;
    endcase
  endfunction

  // CONTEXT IMAGE (rows CTX_ROW_JACC to CTX_ROW_JACC + 15, as one 16384-bit image)
  // Slot n holds the 97-bit sum at image bits 97n + 96 to 97n: bank 0 in
  // slots 0 to 53, bank 1 in slots 54 to 107 and the readout register in slots
  // 108 to 161. The control state follows at CTX_CTL_LSB, bits 566:512 of the
  // last row, and every other bit is zero.
  localparam int unsigned CTX_ROWS    = 16;
  localparam int unsigned NB_PENDING  = 5;    // bundles from a jacc.rd report to its write point, at most
  localparam int unsigned CTX_IMAGE_W = CTX_ROWS * 1024;
  localparam int unsigned CTX_SLOTS   = 3 * ACCS;
  localparam int unsigned CTX_CTL_LSB = 15 * 1024 + 512;

  typedef struct packed {
    logic [NB_PENDING:1] no_block_pending;  // 566:562, bit j lands with the j-th bundle after the resume
    logic               overflow;     // 561, group 8 status
    logic               no_block;     // 560
    logic [SHAPE_W-1:0] shape;        // 559:558, group 8 shape field as written
    logic               ro_nan;       // 557
    logic [SHAPE_W-1:0] ro_shape;     // 556:555
    logic               ro_full;      // 554
    logic [ENTRIES-1:0] nonfinite1;   // 553:544, entries seen infinite or NaN, per bank
    logic [ENTRIES-1:0] nonfinite0;   // 543:534
    logic               copy_bank;    // 533, the bank that closed first
    logic [1:0]         closed;       // 532:531
    logic [ROWS_W-1:0]  open_rows;    // 530:514
    logic               open_walk;    // 513
    logic               open_bank;    // 512
  } jacc_ctx_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
