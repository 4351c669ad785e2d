// Floating-point compare, minimumNumber and maximumNumber of one lane.
module pds_valu_fcmp #(
  parameter int unsigned EXP_W = 5,
  parameter int unsigned MAN_W = 10
) (
  input  logic [EXP_W+MAN_W:0] a_i,
  input  logic [EXP_W+MAN_W:0] b_i,
  output logic                 eq_o,       // quiet equal, false when unordered
  output logic                 lt_o,
  output logic                 unord_o,
  output logic                 snan_o,
  output logic [EXP_W+MAN_W:0] min_o,
  output logic [EXP_W+MAN_W:0] max_o
);

  localparam int unsigned W = EXP_W + MAN_W + 1;
  localparam logic [W-1:0] QNAN = {1'b0, {EXP_W{1'b1}}, 1'b1, {(MAN_W-1){1'b0}}};

  logic a_nan;
  logic b_nan;
  logic both_zero;
  logic mag_lt;
  logic mag_gt;
  logic order_lt;     // total order of non-NaN values, -0 below +0

  assign a_nan     = (&a_i[W-2:MAN_W]) && (|a_i[MAN_W-1:0]);
  assign b_nan     = (&b_i[W-2:MAN_W]) && (|b_i[MAN_W-1:0]);
  assign both_zero = (a_i[W-2:0] == '0) && (b_i[W-2:0] == '0);
  assign mag_lt    = a_i[W-2:0] < b_i[W-2:0];
  assign mag_gt    = a_i[W-2:0] > b_i[W-2:0];

  always_comb begin
    case ({a_i[W-1], b_i[W-1]})
      2'b10:   order_lt = 1'b1;
      2'b01:   order_lt = 1'b0;
      2'b00:   order_lt = mag_lt;
      default: order_lt = mag_gt;
    endcase
  end

  // COMPARES
  assign unord_o = a_nan || b_nan;
  assign snan_o  = (a_nan && !a_i[MAN_W-1]) || (b_nan && !b_i[MAN_W-1]);
  assign eq_o    = !unord_o && (both_zero || a_i == b_i);
  assign lt_o    = !unord_o && !both_zero && order_lt;

  // MINIMUM AND MAXIMUM NUMBER
  always_comb begin
    if (a_nan && b_nan) begin
      min_o = QNAN;
      max_o = QNAN;
    end else if (a_nan) begin
      min_o = b_i;
      max_o = b_i;
    end else if (b_nan) begin
      min_o = a_i;
      max_o = a_i;
    end else begin
      min_o = order_lt ? a_i : b_i;
      max_o = order_lt ? b_i : a_i;
    end
  end

endmodule
