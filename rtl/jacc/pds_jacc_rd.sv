// Readout of one jacc.rd: sixteen values of the block layout converted to fp32 in five cycles.
module pds_jacc_rd
  import pds_pkg::*;
  import pds_jacc_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // REQUEST (register-read cycle)
  input  logic                  req_i,
  input  logic [PART_W-1:0]     part_i,
  input  rmode_e                rmode_i,
  input  logic [OUT_VALUES-1:0] elem_en_i,
  input  ridx_t                 vd_i,
  input  tag_t                  tag_i,

  // READOUT REGISTER
  input  logic                  ro_full_i,
  input  logic [SHAPE_W-1:0]    ro_shape_i,
  input  logic                  ro_nan_i,
  input  acc_t [ACCS-1:0]       readout_i,

  // RESULT (five cycles after the request)
  output logic                  res_valid_o,
  output ridx_t                 res_vd_o,
  output vreg_t                 res_data_o,
  output pmask_t                res_lane_en_o,
  output fflags_t               res_flags_o,
  output tag_t                  res_tag_o,
  output logic                  res_no_block_o,
  output logic                  busy_o           // a readout in the pipeline
);

  localparam int unsigned SHAPES  = 3;
  localparam int unsigned PARTS   = 4;
  localparam int unsigned DEPTH   = 4;   // select register to round stage
  localparam logic [31:0] QNAN32  = 32'h7FC0_0000;

  typedef struct packed {
    logic                  valid;
    logic                  no_block;
    logic                  nan;
    logic [OUT_VALUES-1:0] present;
    logic [OUT_VALUES-1:0] enable;
    rmode_e                rmode;
    ridx_t                 vd;
    tag_t                  tag;
  } ctl_t;

  // ---------------------------------------------------------------------------
  // SELECT
  // ---------------------------------------------------------------------------
  // Every (shape, part) pair names a fixed accumulator for each of the sixteen values, so
  // each value is a mux of at most seven registers.
  acc_t [SHAPES-1:0][PARTS-1:0][OUT_VALUES-1:0] candidate;
  logic [SHAPES-1:0][PARTS-1:0][OUT_VALUES-1:0] candidate_present;

  for (genvar shape = 0; shape < SHAPES; shape++) begin : g_shape
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      for (genvar value = 0; value < OUT_VALUES; value++) begin : g_value
        localparam logic [ACC_IDX_W:0] SLOT = layout(SHAPE_W'(shape), OUT_VALUES * part + value);

        if (SLOT[ACC_IDX_W]) begin : g_present
          assign candidate[shape][part][value]         = readout_i[SLOT[ACC_IDX_W-1:0]];
          assign candidate_present[shape][part][value] = 1'b1;
        end else begin : g_pad
          assign candidate[shape][part][value]         = '0;
          assign candidate_present[shape][part][value] = 1'b0;
        end
      end
    end
  end

  acc_t [OUT_VALUES-1:0]  selected;
  logic [OUT_VALUES-1:0]  present;
  logic [SHAPE_W-1:0]     shape;

  assign shape = shape_of(ro_shape_i);

  always_comb begin
    selected = '0;
    present  = '0;
    if (ro_full_i) begin
      case (shape)
        SHAPE_SIX: begin
          selected = candidate[1][part_i];
          present  = candidate_present[1][part_i];
        end
        SHAPE_THREE: begin
          selected = candidate[2][part_i];
          present  = candidate_present[2][part_i];
        end
        default: begin
          selected = candidate[0][part_i];
          present  = candidate_present[0][part_i];
        end
      endcase
    end
  end

  acc_t [OUT_VALUES-1:0] selected_q;
  ctl_t                  ctl_q [DEPTH];

  always_ff @(posedge clk_i) begin
    selected_q <= selected;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < DEPTH; stage++) begin
        ctl_q[stage] <= '0;
      end
    end else begin
      ctl_q[0].valid    <= req_i;
      ctl_q[0].no_block <= req_i && !ro_full_i;
      ctl_q[0].nan      <= ro_full_i && ro_nan_i;
      ctl_q[0].present  <= present;
      ctl_q[0].enable   <= elem_en_i;
      ctl_q[0].rmode    <= rmode_i;
      ctl_q[0].vd       <= vd_i;
      ctl_q[0].tag      <= tag_i;
      for (int stage = 1; stage < DEPTH; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  always_comb begin
    busy_o = res_valid_o;
    for (int stage = 0; stage < DEPTH; stage++) begin
      busy_o = busy_o || ctl_q[stage].valid;
    end
  end

  // ---------------------------------------------------------------------------
  // CONVERT
  // ---------------------------------------------------------------------------
  ctl_t                        last;
  logic [OUT_VALUES-1:0][31:0] converted;
  logic [OUT_VALUES-1:0]       inexact;

  assign last = ctl_q[DEPTH-1];

  for (genvar value = 0; value < OUT_VALUES; value++) begin : g_cvt
    pds_jacc_cvt u_cvt (
      .clk_i     (clk_i),
      .value_i   (selected_q[value]),
      .rmode_i   (last.rmode),
      .result_o  (converted[value]),
      .inexact_o (inexact[value])
    );
  end

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  vreg_t                 data;
  pmask_t                lane_en;
  fflags_t               flags;
  logic [OUT_VALUES-1:0] counted;

  assign counted = last.present & last.enable;

  always_comb begin
    data    = '0;
    lane_en = '0;
    flags   = '0;
    for (int value = 0; value < OUT_VALUES; value++) begin
      if (last.present[value]) begin
        data[32*value +: 32] = last.nan ? QNAN32 : converted[value];
      end
      lane_en[2*value]     = last.enable[value];
      lane_en[2*value + 1] = last.enable[value];
    end
    flags.nv = last.nan && (counted != '0);
    flags.nx = !last.nan && ((counted & inexact) != '0);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      res_valid_o    <= 1'b0;
      res_no_block_o <= 1'b0;
    end else begin
      res_valid_o    <= last.valid;
      res_no_block_o <= last.no_block;
    end
  end

  always_ff @(posedge clk_i) begin
    res_vd_o      <= last.vd;
    res_tag_o     <= last.tag;
    res_data_o    <= data;
    res_lane_en_o <= lane_en;
    res_flags_o   <= flags;
  end

endmodule
