// Segmented sum, minimum and maximum with the carry register.
module pds_valu_seg
  import pds_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  input  logic                  start_i,      // first execute cycle of a segmented op
  input  logic                  clear_i,      // vsegclr in its write cycle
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
  output fflags_t               flags_o
);

  // Lane i of a scan holds the reduction of a window ending at i. blk marks a
  // segment start inside the window, after which the lane stops combining.
  typedef struct packed {
    vreg_t                 val;
    logic    [LANES16-1:0] has;
    logic    [LANES16-1:0] blk;
    fflags_t [LANES16-1:0] flg;
  } scan_t;

  // OP STATE
  logic         busy_q;
  logic [3:0]   count_q;
  opcode_t      op_q;
  logic [1:0]   type_q;
  rmode_e       rmode_q;
  pmask_t       ends_q;
  pmask_t       enable_q;
  pmask_t       first_q;
  ridx_t        vd_q;
  tag_t         tag_q;
  scan_t        scan_q;
  logic [31:0]  carry_val_q;
  logic         carry_has_q;

  logic         active;
  logic [3:0]   count;
  opcode_t      op;
  logic         wide;
  logic         float;
  rmode_e       rmode;
  pmask_t       ends;
  pmask_t       enable;
  pmask_t       first;
  scan_t        cur;

  // INITIAL SCAN
  pmask_t init_ends;
  pmask_t init_enable;
  pmask_t init_first;
  scan_t  init;

  assign init_ends   = type_i[0] ? {16'b0, ends_i[15:0]} : ends_i;
  assign init_enable = type_i[0] ? {16'b0, enable_i[15:0]} : enable_i;

  always_comb begin
    logic open;
    open = 1'b1;
    for (int i = 0; i < LANES16; i++) begin
      init_first[i] = open;
      open          = open && !init_ends[i];
    end
  end

  always_comb begin
    init.val = data_i;
    init.has = init_enable;
    init.blk = {init_ends[LANES16-2:0], 1'b1};
    init.flg = '0;
  end

  assign active = start_i || busy_q;
  assign count  = start_i ? '0 : count_q;
  assign op     = start_i ? op_i : op_q;
  assign wide   = start_i ? type_i[0] : type_q[0];
  assign float  = start_i ? type_i[1] : type_q[1];
  assign rmode  = start_i ? rmode_i : rmode_q;
  assign ends   = start_i ? init_ends : ends_q;
  assign enable = start_i ? init_enable : enable_q;
  assign first  = start_i ? init_first : first_q;
  assign cur    = start_i ? init : scan_q;

  // SCHEDULE
  // Integer ops take two scan steps a cycle and finish with the carry in the write cycle.
  // fp16 takes one step a cycle and fp32 one step every two cycles, then the carry.
  logic [4:0] int_dist_first;
  logic [4:0] int_dist_second;
  logic       int_carry;
  logic [4:0] fp_dist;
  logic       fp_carry;
  logic       latch;
  logic [3:0] last;

  always_comb begin
    int_dist_first  = '0;
    int_dist_second = '0;
    int_carry       = 1'b0;
    fp_dist         = '0;
    fp_carry        = 1'b0;
    latch           = 1'b1;

    case (count)
      4'd0: begin
        int_dist_first  = 5'd1;
        int_dist_second = 5'd2;
      end
      4'd1: begin
        int_dist_first  = 5'd4;
        int_dist_second = 5'd8;
      end
      default: begin
        int_dist_first = wide ? 5'd0 : 5'd16;
        int_carry      = 1'b1;
      end
    endcase

    if (!wide) begin
      last = 4'(LAT_SEG_F16 - 2);
      if (count < 4'd5) begin
        fp_dist = 5'd1 << count;
      end else if (count == 4'd5) begin
        fp_carry = 1'b1;
      end
    end else begin
      last  = 4'(LAT_SEG_F32 - 2);
      latch = count[0];
      if (count < 4'd8) begin
        fp_dist = 5'd1 << count[3:1];
      end else if (count < 4'd10) begin
        fp_carry = 1'b1;
      end
    end

    if (!float) begin
      last  = 4'(LAT_VALU_C - 2);
      latch = 1'b1;
    end
  end

  // PARTNER LANES
  function automatic scan_t shift_up(
    input scan_t      s,
    input logic [4:0] distance,
    input logic       is_wide
  );
    scan_t r;
    r = s;
    case (distance)
      5'd1, 5'd2, 5'd4, 5'd8, 5'd16: begin
        r.val = is_wide ? (s.val << (32 * distance)) : (s.val << (16 * distance));
        r.has = s.has << distance;
        r.blk = s.blk << distance;
        r.flg = s.flg << (4 * distance);
      end
      default: ;
    endcase
    return r;
  endfunction

  // INTEGER STEP
  function automatic logic [31:0] int_combine(
    input opcode_t     kind,
    input logic        is_wide,
    input logic [31:0] x,
    input logic [31:0] y
  );
    logic x_lt;
    if (is_wide) begin
      x_lt = $signed(x) < $signed(y);
      case (kind)
        A_SEGMIN: return x_lt ? x : y;
        A_SEGMAX: return x_lt ? y : x;
        default:  return x + y;
      endcase
    end else begin
      x_lt = $signed(x[15:0]) < $signed(y[15:0]);
      case (kind)
        A_SEGMIN: return {16'b0, x_lt ? x[15:0] : y[15:0]};
        A_SEGMAX: return {16'b0, x_lt ? y[15:0] : x[15:0]};
        default:  return {16'b0, x[15:0] + y[15:0]};
      endcase
    end
  endfunction

  function automatic scan_t int_step(
    input scan_t       s,
    input logic [4:0]  distance,
    input logic        use_carry,
    input logic [31:0] carry_val,
    input logic        carry_has,
    input pmask_t      first_seg,
    input logic        is_wide,
    input opcode_t     kind
  );
    /* verilator lint_off UNUSEDSIGNAL */
    scan_t       p;              // integer scans raise no flags
    /* verilator lint_on UNUSEDSIGNAL */
    scan_t       r;
    logic        take;
    logic [31:0] partner;
    logic [31:0] own;
    p = shift_up(s, distance, is_wide);
    r = s;
    for (int i = 0; i < LANES16; i++) begin
      if (use_carry) begin
        take    = carry_has && first_seg[i];
        partner = carry_val;
      end else begin
        take    = (distance != '0) && p.has[i] && !s.blk[i];
        partner = is_wide ? p.val[32*(i%16) +: 32] : {16'b0, p.val[16*i +: 16]};
        r.blk[i] = s.blk[i] || p.blk[i];
      end
      own = is_wide ? s.val[32*(i%16) +: 32] : {16'b0, s.val[16*i +: 16]};
      if (take && (!is_wide || i < LANES32)) begin
        r.has[i] = 1'b1;
        if (s.has[i]) begin
          partner = int_combine(kind, is_wide, partner, own);
        end
        if (is_wide) begin
          r.val[32*(i%16) +: 32] = partner;
        end else begin
          r.val[16*i +: 16] = partner[15:0];
        end
      end
    end
    return r;
  endfunction

  scan_t int_mid;
  scan_t int_next;

  assign int_mid  = int_step(cur, int_dist_first, 1'b0, carry_val_q, carry_has_q,
                             first, wide, op);
  assign int_next = int_step(int_mid, int_dist_second, int_carry, carry_val_q, carry_has_q,
                             first, wide, op);

  // FLOATING-POINT STEP
  scan_t                    fp_partner;
  logic [LANES16-1:0]       fp_take;
  logic [LANES16-1:0][15:0] half_partner;
  logic [LANES16-1:0][15:0] half_sum;
  logic [LANES16-1:0][15:0] half_min;
  logic [LANES16-1:0][15:0] half_max;
  logic [LANES16-1:0]       half_snan;
  fflags_t [LANES16-1:0]    half_flags;
  logic [LANES32-1:0][31:0] single_partner;
  logic [LANES32-1:0][31:0] single_sum;
  logic [LANES32-1:0][31:0] single_min;
  logic [LANES32-1:0][31:0] single_max;
  logic [LANES32-1:0]       single_snan;
  fflags_t [LANES32-1:0]    single_flags;
  scan_t                    fp_next;

  assign fp_partner = shift_up(cur, fp_dist, wide);

  always_comb begin
    for (int i = 0; i < LANES16; i++) begin
      if (fp_carry) begin
        fp_take[i] = carry_has_q && first[i];
      end else begin
        fp_take[i] = (fp_dist != '0) && fp_partner.has[i] && !cur.blk[i];
      end
      half_partner[i] = fp_carry ? carry_val_q[15:0] : fp_partner.val[16*i +: 16];
    end
    for (int j = 0; j < LANES32; j++) begin
      single_partner[j] = fp_carry ? carry_val_q : fp_partner.val[32*j +: 32];
    end
  end

  for (genvar i = 0; i < LANES16; i++) begin : g_half
    logic unused_eq;
    logic unused_lt;
    logic unused_unord;

    pds_valu_fadd #(
      .EXP_W  (5),
      .MAN_W  (10),
      .STAGES (1)
    ) u_add (
      .clk_i   (clk_i),
      .a_i     (half_partner[i]),
      .b_i     (cur.val[16*i +: 16]),
      .rmode_i (rmode),
      .sum_o   (half_sum[i]),
      .flags_o (half_flags[i])
    );

    pds_valu_fcmp #(
      .EXP_W (5),
      .MAN_W (10)
    ) u_cmp (
      .a_i     (half_partner[i]),
      .b_i     (cur.val[16*i +: 16]),
      .eq_o    (unused_eq),
      .lt_o    (unused_lt),
      .unord_o (unused_unord),
      .snan_o  (half_snan[i]),
      .min_o   (half_min[i]),
      .max_o   (half_max[i])
    );
  end

  for (genvar j = 0; j < LANES32; j++) begin : g_single
    logic unused_eq;
    logic unused_lt;
    logic unused_unord;

    pds_valu_fadd #(
      .EXP_W  (8),
      .MAN_W  (23),
      .STAGES (2)
    ) u_add (
      .clk_i   (clk_i),
      .a_i     (single_partner[j]),
      .b_i     (cur.val[32*j +: 32]),
      .rmode_i (rmode),
      .sum_o   (single_sum[j]),
      .flags_o (single_flags[j])
    );

    pds_valu_fcmp #(
      .EXP_W (8),
      .MAN_W (23)
    ) u_cmp (
      .a_i     (single_partner[j]),
      .b_i     (cur.val[32*j +: 32]),
      .eq_o    (unused_eq),
      .lt_o    (unused_lt),
      .unord_o (unused_unord),
      .snan_o  (single_snan[j]),
      .min_o   (single_min[j]),
      .max_o   (single_max[j])
    );
  end

  always_comb begin
    fp_next = cur;
    for (int i = 0; i < LANES16; i++) begin
      logic [31:0] value;
      fflags_t     flags;

      if (wide) begin
        case (op)
          A_SEGMIN: value = single_min[i%16];
          A_SEGMAX: value = single_max[i%16];
          default:  value = single_sum[i%16];
        endcase
        flags = (op == A_SEGSUM) ? single_flags[i%16]
                                 : '{nv: single_snan[i%16], of: 1'b0, uf: 1'b0, nx: 1'b0};
        if (!cur.has[i]) begin
          value = single_partner[i%16];
          flags = '0;
        end
      end else begin
        case (op)
          A_SEGMIN: value = {16'b0, half_min[i]};
          A_SEGMAX: value = {16'b0, half_max[i]};
          default:  value = {16'b0, half_sum[i]};
        endcase
        flags = (op == A_SEGSUM) ? half_flags[i]
                                 : '{nv: half_snan[i], of: 1'b0, uf: 1'b0, nx: 1'b0};
        if (!cur.has[i]) begin
          value = {16'b0, half_partner[i]};
          flags = '0;
        end
      end

      if (!fp_carry && fp_dist != '0) begin
        fp_next.blk[i] = cur.blk[i] || fp_partner.blk[i];
      end

      if (fp_take[i] && (!wide || i < LANES32)) begin
        fp_next.has[i] = 1'b1;
        fp_next.flg[i] = cur.flg[i] | flags | (fp_carry ? fflags_t'('0) : fp_partner.flg[i]);
        if (wide) begin
          fp_next.val[32*i +: 32] = value;
        end else begin
          fp_next.val[16*i +: 16] = value[15:0];
        end
      end
    end
  end

  // RESULT
  // A float op takes no step in its write cycle, so the write port, the flags and the carry
  // read the scan register there. This keeps the floating-point adders off the write paths.
  scan_t       next;
  /* verilator lint_off UNUSEDSIGNAL */
  scan_t       last_scan;    // segment marks are not needed after the last step
  /* verilator lint_on UNUSEDSIGNAL */
  logic        write;
  logic        carry_out_has;
  logic [31:0] carry_out_val;
  pmask_t      written;
  fflags_t     flags;

  assign next      = float ? fp_next : int_next;
  assign last_scan = float ? cur : int_next;
  assign write     = active && (count == last);

  always_comb begin
    written = ends & enable;
    if (wide) begin
      carry_out_has = !ends[LANES32-1] && last_scan.has[LANES32-1];
      carry_out_val = last_scan.val[VLEN-1 -: 32];
    end else begin
      carry_out_has = !ends[LANES16-1] && last_scan.has[LANES16-1];
      carry_out_val = {16'b0, last_scan.val[VLEN-1 -: 16]};
    end
  end

  always_comb begin
    flags = '0;
    for (int i = 0; i < LANES16; i++) begin
      if (written[i]) begin
        flags = flags | last_scan.flg[i];
      end
    end
    if (carry_out_has) begin
      flags = flags | last_scan.flg[wide ? LANES32-1 : LANES16-1];
    end
  end

  always_comb begin
    wr_lane_en_o = written;
    if (wide) begin
      for (int j = 0; j < LANES32; j++) begin
        wr_lane_en_o[2*j]   = written[j];
        wr_lane_en_o[2*j+1] = written[j];
      end
    end
  end

  assign wr_en_o    = write;
  assign wr_addr_o  = vd_q;
  assign wr_data_o  = last_scan.val;
  assign wr_tag_o   = tag_q;
  assign flags_en_o = write && float;
  assign flags_o    = flags;

  // SEQUENCE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      count_q <= '0;
    end else if (active) begin
      busy_q  <= !write;
      count_q <= count + 4'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      op_q     <= op_i;
      type_q   <= type_i;
      rmode_q  <= rmode_i;
      ends_q   <= init_ends;
      enable_q <= init_enable;
      first_q  <= init_first;
      vd_q     <= vd_i;
      tag_q    <= tag_i;
    end
    if (active) begin
      scan_q <= latch ? next : cur;
    end
  end

  // CARRY
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      carry_has_q <= 1'b0;
    end else if (clear_i) begin
      carry_has_q <= 1'b0;
    end else if (write) begin
      carry_has_q <= carry_out_has;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      carry_val_q <= carry_out_val;
    end
  end

endmodule
