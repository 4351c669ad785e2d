// Pipelined segmented sum, minimum and maximum with the carry joined after the tree.
module pds_valu_seg
  import pds_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  input  logic                  start_i,      // first execute cycle of a segmented op
  input  logic                  clear_i,      // vsegclr in its first execute cycle
  input  opcode_t               op_i,
  input  logic [1:0]            type_i,       // SEG_*
  input  rmode_e                rmode_i,
  input  vreg_t                 data_i,
  input  pmask_t                enable_i,
  input  pmask_t                ends_i,
  input  ridx_t                 vd_i,
  input  tag_t                  tag_i,

  output logic                  wr_en_o,
  output ridx_t                 wr_addr_o,
  output vreg_t                 wr_data_o,
  output pmask_t                wr_lane_en_o,
  output tag_t                  wr_tag_o,
  output logic                  flags_en_o,
  output fflags_t               flags_o,

  // carry save and restore, {second has, first has, second, first} of each width
  input  logic                  ctx_clear_i,
  input  logic                  ctx_we_i,
  input  logic [33:0]           ctx_half_i,
  input  logic [65:0]           ctx_single_i,
  output logic [33:0]           half_carry_o,
  output logic [65:0]           single_carry_o
);

  // Stage s of the pipeline is the op's execute cycle s (1 is the first).
  // The trees deliver their roots to the join in JOIN, and the write is in LAST.
  localparam int unsigned LAST     = LAT_SEG - 1;
  localparam int unsigned JOIN     = LAST - 4;
  localparam int unsigned WIDE_LAG = 2;          // the 32-bit tree has one level fewer

  if (JOIN != 1 + 2 * $clog2(LANES16)) begin : g_depth_check
    $error("LAT_SEG does not match the depth of the segmented pipeline");
  end

  typedef struct packed {
    logic    valid;
    logic    clear;
    logic    wide;
    logic    fp;
    opcode_t op;
    rmode_e  rmode;
    ridx_t   vd;
    tag_t    tag;
    pmask_t  written;     // enabled end lanes, by element
    pmask_t  first;       // first end lane, by element
  } ctrl_t;

  // CONTROL
  ctrl_t  ctrl_in;
  ctrl_t  ctrl_q [1:LAST];
  pmask_t ends;
  pmask_t enable;

  assign ends   = type_i[0] ? {16'b0, ends_i[LANES32-1:0]} : ends_i;
  assign enable = type_i[0] ? {16'b0, enable_i[LANES32-1:0]} : enable_i;

  always_comb begin
    logic open;
    ctrl_in         = '0;
    ctrl_in.valid   = start_i;
    ctrl_in.clear   = clear_i;
    ctrl_in.wide    = type_i[0];
    ctrl_in.fp      = type_i[1];
    ctrl_in.op      = op_i;
    ctrl_in.rmode   = rmode_i;
    ctrl_in.vd      = vd_i;
    ctrl_in.tag     = tag_i;
    ctrl_in.written = ends & enable;
    open = 1'b1;
    for (int i = 0; i < LANES16; i++) begin
      ctrl_in.first[i] = open && ends[i];
      open             = open && !ends[i];
    end
  end

  assign ctrl_q[1] = ctrl_in;

  for (genvar s = 2; s <= LAST; s++) begin : g_ctrl
    always_ff @(posedge clk_i) begin
      ctrl_q[s] <= ctrl_q[s-1];
      if (!rst_ni) begin
        ctrl_q[s].valid <= 1'b0;
        ctrl_q[s].clear <= 1'b0;
      end
    end
  end

  // 16-BIT TREE
  logic                         half_end;
  logic [15:0]                  half_head;
  logic                         half_head_has;
  fflags_t                      half_head_flags;
  logic [15:0]                  half_tail;
  logic                         half_tail_has;
  fflags_t                      half_tail_flags;
  logic [LANES16-1:0][15:0]     half_closed;
  fflags_t [LANES16-1:0]        half_closed_flags;

  pds_valu_seg_tree #(
    .EXP_W (5),
    .MAN_W (10),
    .COUNT (LANES16)
  ) u_half_tree (
    .clk_i             (clk_i),
    .op_i              (op_i),
    .float_i           (type_i[1]),
    .rmode_i           (rmode_i),
    .data_i            (data_i),
    .enable_i          (enable),
    .ends_i            (ends),
    .root_end_o        (half_end),
    .root_head_o       (half_head),
    .root_head_has_o   (half_head_has),
    .root_head_flags_o (half_head_flags),
    .root_tail_o       (half_tail),
    .root_tail_has_o   (half_tail_has),
    .root_tail_flags_o (half_tail_flags),
    .closed_o          (half_closed),
    .closed_flags_o    (half_closed_flags)
  );

  // 32-BIT TREE
  // Its inputs wait two cycles, so that both widths reach the carry in program order.
  opcode_t                      wide_op_q    [WIDE_LAG];
  logic                         wide_float_q [WIDE_LAG];
  rmode_e                       wide_rmode_q [WIDE_LAG];
  vreg_t                        wide_data_q  [WIDE_LAG];
  logic [LANES32-1:0]           wide_enable_q [WIDE_LAG];
  logic [LANES32-1:0]           wide_ends_q  [WIDE_LAG];

  always_ff @(posedge clk_i) begin
    wide_op_q[0]     <= op_i;
    wide_float_q[0]  <= type_i[1];
    wide_rmode_q[0]  <= rmode_i;
    wide_data_q[0]   <= data_i;
    wide_enable_q[0] <= enable[LANES32-1:0];
    wide_ends_q[0]   <= ends[LANES32-1:0];
    for (int k = 1; k < WIDE_LAG; k++) begin
      wide_op_q[k]     <= wide_op_q[k-1];
      wide_float_q[k]  <= wide_float_q[k-1];
      wide_rmode_q[k]  <= wide_rmode_q[k-1];
      wide_data_q[k]   <= wide_data_q[k-1];
      wide_enable_q[k] <= wide_enable_q[k-1];
      wide_ends_q[k]   <= wide_ends_q[k-1];
    end
  end

  logic                         single_end;
  logic [31:0]                  single_head;
  logic                         single_head_has;
  fflags_t                      single_head_flags;
  logic [31:0]                  single_tail;
  logic                         single_tail_has;
  fflags_t                      single_tail_flags;
  logic [LANES32-1:0][31:0]     single_closed;
  fflags_t [LANES32-1:0]        single_closed_flags;

  pds_valu_seg_tree #(
    .EXP_W (8),
    .MAN_W (23),
    .COUNT (LANES32)
  ) u_single_tree (
    .clk_i             (clk_i),
    .op_i              (wide_op_q[WIDE_LAG-1]),
    .float_i           (wide_float_q[WIDE_LAG-1]),
    .rmode_i           (wide_rmode_q[WIDE_LAG-1]),
    .data_i            (wide_data_q[WIDE_LAG-1]),
    .enable_i          (wide_enable_q[WIDE_LAG-1]),
    .ends_i            (wide_ends_q[WIDE_LAG-1]),
    .root_end_o        (single_end),
    .root_head_o       (single_head),
    .root_head_has_o   (single_head_has),
    .root_head_flags_o (single_head_flags),
    .root_tail_o       (single_tail),
    .root_tail_has_o   (single_tail_has),
    .root_tail_flags_o (single_tail_flags),
    .closed_o          (single_closed),
    .closed_flags_o    (single_closed_flags)
  );

  // CARRY JOIN
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_t       join_ctrl;    // the join needs neither the destination nor the lane masks
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] half_first;
  fflags_t     half_first_flags;
  fflags_t     half_carry_flags;
  logic [31:0] single_first;
  fflags_t     single_first_flags;
  fflags_t     single_carry_flags;

  assign join_ctrl = ctrl_q[JOIN];

  pds_valu_seg_join #(
    .EXP_W (5),
    .MAN_W (10)
  ) u_half_join (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .step_i            (join_ctrl.valid && !join_ctrl.wide),
    .clear_i           (join_ctrl.clear),
    .op_i              (join_ctrl.op),
    .float_i           (join_ctrl.fp),
    .rmode_i           (join_ctrl.rmode),
    .root_end_i        (half_end),
    .root_head_i       (half_head),
    .root_head_has_i   (half_head_has),
    .root_head_flags_i (half_head_flags),
    .root_tail_i       (half_tail),
    .root_tail_has_i   (half_tail_has),
    .root_tail_flags_i (half_tail_flags),
    .first_o           (half_first),
    .first_flags_o     (half_first_flags),
    .carry_flags_o     (half_carry_flags),
    .ctx_clear_i       (ctx_clear_i),
    .ctx_we_i          (ctx_we_i),
    .ctx_carry_i       (ctx_half_i),
    .carry_o           (half_carry_o)
  );

  pds_valu_seg_join #(
    .EXP_W (8),
    .MAN_W (23)
  ) u_single_join (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .step_i            (join_ctrl.valid && join_ctrl.wide),
    .clear_i           (join_ctrl.clear),
    .op_i              (join_ctrl.op),
    .float_i           (join_ctrl.fp),
    .rmode_i           (join_ctrl.rmode),
    .root_end_i        (single_end),
    .root_head_i       (single_head),
    .root_head_has_i   (single_head_has),
    .root_head_flags_i (single_head_flags),
    .root_tail_i       (single_tail),
    .root_tail_has_i   (single_tail_has),
    .root_tail_flags_i (single_tail_flags),
    .first_o           (single_first),
    .first_flags_o     (single_first_flags),
    .carry_flags_o     (single_carry_flags),
    .ctx_clear_i       (ctx_clear_i),
    .ctx_we_i          (ctx_we_i),
    .ctx_carry_i       (ctx_single_i),
    .carry_o           (single_carry_o)
  );

  // CLOSED SEGMENTS
  // The first end lane is taken from the join in the write cycle.
  vreg_t   closed;
  fflags_t closed_flags;
  vreg_t   closed_q [JOIN+1:LAST];
  fflags_t closed_flags_q [JOIN+1:LAST];

  always_comb begin
    closed       = join_ctrl.wide ? single_closed : half_closed;
    closed_flags = '0;
    for (int i = 0; i < LANES16; i++) begin
      if (join_ctrl.written[i] && !join_ctrl.first[i]) begin
        closed_flags = closed_flags
                     | (join_ctrl.wide ? single_closed_flags[i%LANES32] : half_closed_flags[i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    closed_q[JOIN+1]       <= closed;
    closed_flags_q[JOIN+1] <= closed_flags;
    for (int s = JOIN + 2; s <= LAST; s++) begin
      closed_q[s]       <= closed_q[s-1];
      closed_flags_q[s] <= closed_flags_q[s-1];
    end
  end

  // WRITE
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_t   last_ctrl;        // the write needs neither the op nor its rounding mode
  /* verilator lint_on UNUSEDSIGNAL */
  logic    first_written;
  fflags_t first_flags;

  assign last_ctrl     = ctrl_q[LAST];
  assign first_written = |(last_ctrl.first & last_ctrl.written);
  assign first_flags   = last_ctrl.wide ? single_first_flags : half_first_flags;

  always_comb begin
    wr_data_o = closed_q[LAST];
    if (last_ctrl.wide) begin
      for (int j = 0; j < LANES32; j++) begin
        if (last_ctrl.first[j]) begin
          wr_data_o[32*j +: 32] = single_first;
        end
      end
    end else begin
      for (int i = 0; i < LANES16; i++) begin
        if (last_ctrl.first[i]) begin
          wr_data_o[16*i +: 16] = half_first;
        end
      end
    end
  end

  always_comb begin
    wr_lane_en_o = last_ctrl.written;
    if (last_ctrl.wide) begin
      for (int j = 0; j < LANES32; j++) begin
        wr_lane_en_o[2*j]   = last_ctrl.written[j];
        wr_lane_en_o[2*j+1] = last_ctrl.written[j];
      end
    end
  end

  always_comb begin
    flags_o = closed_flags_q[LAST] | (last_ctrl.wide ? single_carry_flags : half_carry_flags);
    if (first_written) begin
      flags_o = flags_o | first_flags;
    end
  end

  assign wr_en_o    = last_ctrl.valid;
  assign wr_addr_o  = last_ctrl.vd;
  assign wr_tag_o   = last_ctrl.tag;
  assign flags_en_o = last_ctrl.valid && last_ctrl.fp;

endmodule
