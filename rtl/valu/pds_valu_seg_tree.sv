// Segmented reduction tree of one element width, two stages a level.
module pds_valu_seg_tree
  import pds_pkg::*;
#(
  parameter int unsigned EXP_W = 5,
  parameter int unsigned MAN_W = 10,
  parameter int unsigned COUNT = 32
) (
  input  logic                             clk_i,

  input  opcode_t                          op_i,
  input  logic                             float_i,
  input  rmode_e                           rmode_i,
  input  logic [COUNT-1:0][EXP_W+MAN_W:0]  data_i,
  input  logic [COUNT-1:0]                 enable_i,
  input  logic [COUNT-1:0]                 ends_i,

  output logic                             root_end_o,     // two cycles a level after the inputs, not registered
  output logic [EXP_W+MAN_W:0]             root_head_o,
  output logic                             root_head_has_o,
  output fflags_t                          root_head_flags_o,
  output logic [EXP_W+MAN_W:0]             root_tail_o,
  output logic                             root_tail_has_o,
  output fflags_t                          root_tail_flags_o,
  output logic [COUNT-1:0][EXP_W+MAN_W:0]  closed_o,       // closed segments at their end lanes
  output fflags_t [COUNT-1:0]              closed_flags_o
);

  localparam int unsigned W      = EXP_W + MAN_W + 1;
  localparam int unsigned LEVELS = $clog2(COUNT);

  // Level 0 holds the leaves, level l the nodes of 2^l elements.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int unsigned NODES = COUNT >> l;

    /* verilator lint_off UNUSEDSIGNAL */
    opcode_t                 op;        // the root's copies have no level above them
    logic                    fp;
    rmode_e                  rmode;
    logic [COUNT-1:0]        ends;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NODES-1:0]        has_end;
    logic [W-1:0]            head       [NODES];
    logic                    head_has   [NODES];
    fflags_t                 head_flags [NODES];
    logic [W-1:0]            tail       [NODES];
    logic                    tail_has   [NODES];
    fflags_t                 tail_flags [NODES];
    logic [COUNT-1:0][W-1:0] closed;
    fflags_t [COUNT-1:0]     closed_flags;

    if (l == 0) begin : g_leaf
      assign op           = op_i;
      assign fp           = float_i;
      assign rmode        = rmode_i;
      assign ends         = ends_i;
      assign has_end      = ends_i;
      assign closed       = data_i;
      assign closed_flags = '0;

      for (genvar n = 0; n < COUNT; n++) begin : g_lane
        assign head[n]       = data_i[n];
        assign head_has[n]   = enable_i[n] && ends_i[n];
        assign head_flags[n] = '0;
        assign tail[n]       = data_i[n];
        assign tail_has[n]   = enable_i[n] && !ends_i[n];
        assign tail_flags[n] = '0;
      end
    end else begin : g_node
      localparam int unsigned HALF = 1 << (l - 1);

      // CONTROL
      opcode_t          op_mid_q;
      logic             float_mid_q;
      rmode_e           rmode_mid_q;
      logic [COUNT-1:0] ends_mid_q;
      logic [COUNT-1:0] closes_mid_q;      // lanes whose segment closes at this level

      always_ff @(posedge clk_i) begin
        op_mid_q    <= g_level[l-1].op;
        float_mid_q <= g_level[l-1].fp;
        rmode_mid_q <= g_level[l-1].rmode;
        ends_mid_q  <= g_level[l-1].ends;
        op          <= op_mid_q;
        fp          <= float_mid_q;
        rmode       <= rmode_mid_q;
        ends        <= ends_mid_q;
      end

      // The first end of an upper half closes a segment when the lower half has an end.
      logic [COUNT-1:0] closes;

      always_comb begin
        for (int n = 0; n < NODES; n++) begin
          logic open;
          open = g_level[l-1].has_end[2*n];
          for (int e = 0; e < HALF; e++) begin
            closes[n*2*HALF + e]        = 1'b0;
            closes[n*2*HALF + HALF + e] = open && g_level[l-1].ends[n*2*HALF + HALF + e];
            open = open && !g_level[l-1].ends[n*2*HALF + HALF + e];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        closes_mid_q <= closes;
      end

      // CLOSED SEGMENTS
      logic [COUNT-1:0][W-1:0] closed_mid_q;
      fflags_t [COUNT-1:0]     closed_flags_mid_q;
      logic [COUNT-1:0][W-1:0] closed_late_q;
      fflags_t [COUNT-1:0]     closed_flags_late_q;
      logic [COUNT-1:0]        closes_late_q;

      always_ff @(posedge clk_i) begin
        closed_mid_q        <= g_level[l-1].closed;
        closed_flags_mid_q  <= g_level[l-1].closed_flags;
        closed_late_q       <= closed_mid_q;
        closed_flags_late_q <= closed_flags_mid_q;
        closes_late_q       <= closes_mid_q;
      end

      // NODES
      // A node's head, tail and closed lanes are chosen in the cycle its sum
      // leaves the select phase, and the level above aligns them in that cycle.
      for (genvar n = 0; n < NODES; n++) begin : g_pair
        logic         lo_end_q;
        logic         hi_end_q;
        logic [W-1:0] lo_head_q;
        logic         lo_head_has_q;
        fflags_t      lo_head_flags_q;
        logic [W-1:0] hi_tail_q;
        logic         hi_tail_has_q;
        fflags_t      hi_tail_flags_q;
        logic         lo_end_q2;
        logic         hi_end_q2;
        logic [W-1:0] lo_head_q2;
        logic         lo_head_has_q2;
        fflags_t      lo_head_flags_q2;
        logic [W-1:0] hi_tail_q2;
        logic         hi_tail_has_q2;
        fflags_t      hi_tail_flags_q2;
        logic         hi_end;
        logic [W-1:0] sum;
        logic         sum_has;
        fflags_t      sum_flags;

        assign hi_end = g_level[l-1].has_end[2*n+1];

        pds_valu_seg_combine #(
          .EXP_W (EXP_W),
          .MAN_W (MAN_W)
        ) u_combine (
          .clk_i      (clk_i),
          .op_i       (g_level[l-1].op),
          .float_i    (g_level[l-1].fp),
          .rmode_i    (g_level[l-1].rmode),
          .lo_i       (g_level[l-1].tail[2*n]),
          .lo_has_i   (g_level[l-1].tail_has[2*n]),
          .lo_flags_i (g_level[l-1].tail_flags[2*n]),
          .hi_i       (hi_end ? g_level[l-1].head[2*n+1] : g_level[l-1].tail[2*n+1]),
          .hi_has_i   (hi_end ? g_level[l-1].head_has[2*n+1] : g_level[l-1].tail_has[2*n+1]),
          .hi_flags_i (hi_end ? g_level[l-1].head_flags[2*n+1] : g_level[l-1].tail_flags[2*n+1]),
          .value_o    (sum),
          .has_o      (sum_has),
          .flags_o    (sum_flags)
        );

        always_ff @(posedge clk_i) begin
          lo_end_q         <= g_level[l-1].has_end[2*n];
          hi_end_q         <= hi_end;
          lo_head_q        <= g_level[l-1].head[2*n];
          lo_head_has_q    <= g_level[l-1].head_has[2*n];
          lo_head_flags_q  <= g_level[l-1].head_flags[2*n];
          hi_tail_q        <= g_level[l-1].tail[2*n+1];
          hi_tail_has_q    <= g_level[l-1].tail_has[2*n+1];
          hi_tail_flags_q  <= g_level[l-1].tail_flags[2*n+1];
          lo_end_q2        <= lo_end_q;
          hi_end_q2        <= hi_end_q;
          lo_head_q2       <= lo_head_q;
          lo_head_has_q2   <= lo_head_has_q;
          lo_head_flags_q2 <= lo_head_flags_q;
          hi_tail_q2       <= hi_tail_q;
          hi_tail_has_q2   <= hi_tail_has_q;
          hi_tail_flags_q2 <= hi_tail_flags_q;
        end

        always_comb begin
          has_end[n] = lo_end_q2 || hi_end_q2;
          if (lo_end_q2) begin
            head[n]       = lo_head_q2;
            head_has[n]   = lo_head_has_q2;
            head_flags[n] = lo_head_flags_q2;
          end else begin
            head[n]       = sum;
            head_has[n]   = hi_end_q2 && sum_has;
            head_flags[n] = sum_flags;
          end
          if (hi_end_q2) begin
            tail[n]       = hi_tail_q2;
            tail_has[n]   = hi_tail_has_q2;
            tail_flags[n] = hi_tail_flags_q2;
          end else begin
            tail[n]       = sum;
            tail_has[n]   = sum_has;
            tail_flags[n] = sum_flags;
          end
        end

        // Exactly one lane of the upper half can close here, so the sum goes to all
        // of them and the lane mask picks.
        for (genvar e = 0; e < HALF; e++) begin : g_lane
          localparam int unsigned LANE = 2 * n * HALF + HALF + e;

          assign closed[LANE]       = closes_late_q[LANE] ? sum : closed_late_q[LANE];
          assign closed_flags[LANE] = closes_late_q[LANE] ? sum_flags : closed_flags_late_q[LANE];
        end

        for (genvar e = 0; e < HALF; e++) begin : g_low_lane
          localparam int unsigned LANE = 2 * n * HALF + e;

          assign closed[LANE]       = closed_late_q[LANE];
          assign closed_flags[LANE] = closed_flags_late_q[LANE];
        end
      end
    end
  end

  // ROOT
  assign root_end_o        = g_level[LEVELS].has_end[0];
  assign root_head_o       = g_level[LEVELS].head[0];
  assign root_head_has_o   = g_level[LEVELS].head_has[0];
  assign root_head_flags_o = g_level[LEVELS].head_flags[0];
  assign root_tail_o       = g_level[LEVELS].tail[0];
  assign root_tail_has_o   = g_level[LEVELS].tail_has[0];
  assign root_tail_flags_o = g_level[LEVELS].tail_flags[0];
  assign closed_o          = g_level[LEVELS].closed;
  assign closed_flags_o    = g_level[LEVELS].closed_flags;

endmodule
