// Conversions among fp16, fp32, int16 and int32 (class C), result two cycles after the operands.
module pds_valu_cvt
  import pds_pkg::*;
  import pds_valu_pkg::*, pds_fp_pkg::*;
(
  input  logic                  clk_i,
  input  logic [2:0]            sub_i,
  input  rmode_e                rmode_i,
  input  vreg_t                 a_i,
  output vreg_t                 vec_o,
  output fflags_t [LANES16-1:0] flags_o    // per result lane, or per element in 15:0
);

  logic [2:0] sub_s1;
  logic [2:0] sub_s2;

  always_ff @(posedge clk_i) begin
    sub_s1 <= sub_i;
    sub_s2 <= sub_s1;
  end

  // 16-BIT LANES
  logic [LANES16-1:0][15:0] h2i_value;
  logic [LANES16-1:0][15:0] i2h_value;
  fflags_t [LANES16-1:0]    h2i_flags;
  fflags_t [LANES16-1:0]    i2h_flags;

  for (genvar i = 0; i < LANES16; i++) begin : g_lane
    pds_valu_f2i #(
      .EXP_W (5),
      .MAN_W (10),
      .INT_W (16)
    ) u_h2i (
      .clk_i    (clk_i),
      .a_i      (a_i[16*i +: 16]),
      .rmode_i  (rmode_i),
      .result_o (h2i_value[i]),
      .flags_o  (h2i_flags[i])
    );

    pds_valu_i2f #(
      .EXP_W (5),
      .MAN_W (10),
      .INT_W (16)
    ) u_i2h (
      .clk_i    (clk_i),
      .a_i      (a_i[16*i +: 16]),
      .rmode_i  (rmode_i),
      .result_o (i2h_value[i]),
      .flags_o  (i2h_flags[i])
    );
  end

  // 32-BIT ELEMENTS
  logic [LANES32-1:0][31:0] s2i_value;
  logic [LANES32-1:0][31:0] i2s_value;
  logic [LANES32-1:0][31:0] h2s_value;
  logic [LANES32-1:0][15:0] s2h_value;
  fflags_t [LANES32-1:0]    s2i_flags;
  fflags_t [LANES32-1:0]    i2s_flags;
  fflags_t [LANES32-1:0]    h2s_flags;
  fflags_t [LANES32-1:0]    s2h_flags;

  for (genvar j = 0; j < LANES32; j++) begin : g_element
    pds_valu_f2i #(
      .EXP_W (8),
      .MAN_W (23),
      .INT_W (32)
    ) u_s2i (
      .clk_i    (clk_i),
      .a_i      (a_i[32*j +: 32]),
      .rmode_i  (rmode_i),
      .result_o (s2i_value[j]),
      .flags_o  (s2i_flags[j])
    );

    pds_valu_i2f #(
      .EXP_W (8),
      .MAN_W (23),
      .INT_W (32)
    ) u_i2s (
      .clk_i    (clk_i),
      .a_i      (a_i[32*j +: 32]),
      .rmode_i  (rmode_i),
      .result_o (i2s_value[j]),
      .flags_o  (i2s_flags[j])
    );

    // fp16 to fp32 is exact and finishes in the first stage.
    logic [15:0] half;
    logic [31:0] widened;
    logic        widen_nv;
    logic [3:0]  lead;

    assign half = sub_i[0] ? a_i[16*(j+16) +: 16] : a_i[16*j +: 16];

    always_comb begin
      lead = '0;
      for (int k = 0; k < 10; k++) begin
        if (half[k]) begin
          lead = 4'(k);
        end
      end
    end

    always_comb begin
      widen_nv = 1'b0;
      if (half[14:10] == 5'h1F) begin
        if (half[9:0] != '0) begin
          widened  = QNAN32;
          widen_nv = !half[9];
        end else begin
          widened = {half[15], 8'hFF, 23'b0};
        end
      end else if (half[14:10] == '0) begin
        if (half[9:0] == '0) begin
          widened = {half[15], 31'b0};
        end else begin
          widened = {half[15], 8'(lead) + 8'd103, 23'({half[9:0], 13'b0} << (4'd10 - lead))};
        end
      end else begin
        widened = {half[15], 8'(half[14:10]) + 8'd112, half[9:0], 13'b0};
      end
    end

    logic [31:0] widened_s1;
    logic        widen_nv_s1;

    always_ff @(posedge clk_i) begin
      widened_s1   <= widened;
      widen_nv_s1  <= widen_nv;
      h2s_value[j] <= widened_s1;
      h2s_flags[j] <= '{nv: widen_nv_s1, of: 1'b0, uf: 1'b0, nx: 1'b0};
    end

    // fp32 to fp16 aligns a subnormal result and decides the rounding in the
    // first stage, and increments in the second.
    logic [31:0]       single;
    logic              s1_special;
    logic [15:0]       s1_special_value;
    logic              s1_snan;
    logic [15:0]       narrowed;
    logic              narrow_of;
    logic              narrow_uf;
    logic              narrow_nx;

    assign single = a_i[32*j +: 32];

    always_ff @(posedge clk_i) begin
      s1_special       <= &single[30:23];
      s1_special_value <= (single[22:0] != '0) ? QNAN16 : {single[31], 5'h1F, 10'b0};
      s1_snan          <= (&single[30:23]) && (single[22:0] != '0) && !single[22];
    end

    pds_valu_fround #(
      .EXP_W  (5),
      .MAN_W  (10),
      .SIG_W  (24),
      .EXPI_W (10)
    ) u_narrow (
      .clk_i       (clk_i),
      .sign_i      (single[31]),
      .exp_i       ($signed({2'b00, (single[30:23] == '0) ? 8'd1 : single[30:23]}) - 10'sd112),
      .sig_i       ({single[30:23] != '0, single[22:0]}),
      .sticky_i    (1'b0),
      .rmode_i     (rmode_i),
      .result_o    (narrowed),
      .overflow_o  (narrow_of),
      .underflow_o (narrow_uf),
      .inexact_o   (narrow_nx)
    );

    always_ff @(posedge clk_i) begin
      if (s1_special) begin
        s2h_value[j] <= s1_special_value;
        s2h_flags[j] <= '{nv: s1_snan, of: 1'b0, uf: 1'b0, nx: 1'b0};
      end else begin
        s2h_value[j] <= narrowed;
        s2h_flags[j] <= '{nv: 1'b0, of: narrow_of, uf: narrow_uf, nx: narrow_nx};
      end
    end
  end

  // RESULT (third stage)
  always_comb begin
    vec_o   = '0;
    flags_o = '0;
    case (sub_s2)
      CVT_H2S_LO, CVT_H2S_HI: begin
        vec_o   = h2s_value;
        flags_o = {64'b0, h2s_flags};
      end
      CVT_S2H: begin
        vec_o[VLEN/2-1:0] = s2h_value;
        flags_o           = {64'b0, s2h_flags};
      end
      CVT_H2I: begin
        vec_o   = h2i_value;
        flags_o = h2i_flags;
      end
      CVT_I2H: begin
        vec_o   = i2h_value;
        flags_o = i2h_flags;
      end
      CVT_S2I: begin
        vec_o   = s2i_value;
        flags_o = {64'b0, s2i_flags};
      end
      CVT_I2S: begin
        vec_o   = i2s_value;
        flags_o = {64'b0, i2s_flags};
      end
      default: ;
    endcase
  end

endmodule
