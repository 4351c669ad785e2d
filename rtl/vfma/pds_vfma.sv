// FMA slot: fp16 and fp32 fused multiply-add lanes and the INT16 multiply-accumulate lanes.
module pds_vfma
  import pds_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  pds_vissue_if.slot     issue,
  pds_vrf_rd_if.slot     vrf_rd,
  pds_preg_rd_if.user    mask,
  pds_sreg_rd_if.user    coef,
  pds_vrf_wr_if.slot     vrf_wr,
  pds_fflags_if.slot     fflags,
  pds_trace_if.vfma      trace,
  input  ctx_req_t     ctx_req_i,
  output ctx_row_t     ctx_rdata_o
);

  localparam int unsigned ACC_W = 40;

  // Context rows 32 to 34 hold the 64 accumulator lanes, lane l of
  // accumulator a as entry j = 32a + l. Row 32 + j / 25 holds entry j in bits
  // 40k+39:40k with k = j % 25, so no lane spans two rows.
  localparam int unsigned ROW_ENTRIES   = CTX_ROW_W / ACC_W;
  localparam int unsigned ACC_ROW_IDX_W = $clog2(CTX_ROWS_ACC);

  typedef struct packed {
    logic fp16;        // fp16 arithmetic
    logic fp32;        // fp32 arithmetic and fwiden
    logic widen;
    logic mul_only;
    logic add_only;
    logic neg_prod;
    logic neg_add;
    logic acc_write;   // imul, imac, imsu, fir, firseed, accclr
    logic acc_set;
    logic acc_clear;
    logic pre_add;
    logic use_coef;
    logic negate;
    logic read16;
    logic read32;
  } ctrl_t;

  typedef struct packed {
    logic       valid;
    ctrl_t      ctrl;
    ridx_t      vd;
    logic [2:0] sub;
    pmask_t     mask;
    tag_t       tag;
  } stage_t;

  // ---------------------------------------------------------------------------
  // DECODE (register-read cycle)
  // ---------------------------------------------------------------------------
  vop_t  op;
  ctrl_t ctrl;
  logic  known_op;

  assign op = issue.op;

  always_comb begin
    ctrl     = '0;
    known_op = 1'b1;
    case (op.op)
      F_FMA_H, F_FMS_H, F_FNMA_H, F_FNMS_H, F_MUL_H, F_ADD_H, F_SUB_H: ctrl.fp16 = 1'b1;
      F_FMA_S, F_FMS_S, F_FNMA_S, F_FNMS_S, F_MUL_S, F_ADD_S, F_SUB_S: ctrl.fp32 = 1'b1;
      F_WIDEN: begin
        ctrl.fp32     = 1'b1;
        ctrl.widen    = 1'b1;
        ctrl.mul_only = 1'b1;
      end
      F_IMUL:    ctrl.acc_set = 1'b1;
      F_IMAC:    ;
      F_IMSU:    ctrl.negate = 1'b1;
      F_FIR: begin
        ctrl.pre_add  = 1'b1;
        ctrl.use_coef = 1'b1;
      end
      F_FIRSEED: begin
        ctrl.use_coef = 1'b1;
        ctrl.acc_set  = 1'b1;
      end
      F_ACCRD16: ctrl.read16 = 1'b1;
      F_ACCRD32: ctrl.read32 = 1'b1;
      F_ACCCLR:  ctrl.acc_clear = 1'b1;
      default:   known_op = 1'b0;
    endcase

    case (op.op)
      F_MUL_H, F_MUL_S:                 ctrl.mul_only = 1'b1;
      F_ADD_H, F_ADD_S:                 ctrl.add_only = 1'b1;
      F_SUB_H, F_SUB_S: begin
        ctrl.add_only = 1'b1;
        ctrl.neg_add  = 1'b1;
      end
      F_FMS_H, F_FMS_S:                 ctrl.neg_add = 1'b1;
      F_FNMA_H, F_FNMA_S:               ctrl.neg_prod = 1'b1;
      F_FNMS_H, F_FNMS_S: begin
        ctrl.neg_prod = 1'b1;
        ctrl.neg_add  = 1'b1;
      end
      default: ;
    endcase

    ctrl.acc_write = (op.op inside {F_IMUL, F_IMAC, F_IMSU, F_FIR, F_FIRSEED, F_ACCCLR});
  end

  // OPERAND SELECT
  assign mask.addr = op.pred;
  assign coef.addr = op.vd;

  // Only the low half of the coefficient register is a FIR coefficient.
  logic unused_coef_high;
  assign unused_coef_high = ^coef.data[31:16];

  logic unused_op_fields;
  assign unused_op_fields = ^{op.va, op.imm, op.has_ext};

  function automatic vreg_t read_port(vport_t port, vreg_t [VRF_RD_PORTS-1:0] data);
    read_port = (port < vport_t'(VRF_RD_PORTS)) ? data[port] : '0;
  endfunction

  // FADD, FSUB AND FWIDEN OPERANDS
  // An add takes b * 1 + c with b moved to c, and fwiden multiplies by one.
  // The choice is made here rather than in the lanes, because the control bits
  // of the op fan out to every lane and would start the E1 paths late.
  localparam vreg_t ONES_H = {LANES16{16'h3C00}};
  localparam vreg_t ONES_S = {LANES32{32'h3F80_0000}};

  vreg_t read_b;
  vreg_t operand_b;
  vreg_t operand_c;

  assign read_b = read_port(op.port_b, vrf_rd.data);

  always_comb begin
    operand_b = read_b;
    operand_c = read_port(op.port_c, vrf_rd.data);
    if (ctrl.add_only) begin
      operand_c = read_b;
    end
    if (ctrl.add_only || ctrl.widen) begin
      operand_b = ctrl.fp32 ? ONES_S : ONES_H;
    end
  end

  // ---------------------------------------------------------------------------
  // OPERAND REGISTERS
  // ---------------------------------------------------------------------------
  stage_t      r_stage;
  vreg_t       r_va;
  vreg_t       r_vb;
  vreg_t       r_vc;
  logic [15:0] r_coef;
  logic [4:0]  r_shift;     // accumulator readout shift, vb field
  rmode_e      r_rmode;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_stage.valid <= 1'b0;
    end else begin
      r_stage.valid <= op.valid && known_op;
    end
  end

  always_ff @(posedge clk_i) begin
    r_stage.ctrl <= ctrl;
    r_stage.vd   <= op.vd;
    r_stage.sub  <= op.sub;
    r_stage.mask <= mask.data;
    r_stage.tag  <= op.tag;
    r_va         <= read_port(op.port_a, vrf_rd.data);
    r_vb         <= operand_b;
    r_vc         <= operand_c;
    r_coef       <= coef.data[15:0];
    r_shift      <= op.vb;
    r_rmode      <= issue.rmode;
  end

  // ---------------------------------------------------------------------------
  // CONTROL PIPELINE E1 TO E4
  // ---------------------------------------------------------------------------
  stage_t s1_stage;
  stage_t s2_stage;
  stage_t s3_stage;
  stage_t s4_stage;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_stage.valid <= 1'b0;
      s2_stage.valid <= 1'b0;
      s3_stage.valid <= 1'b0;
      s4_stage.valid <= 1'b0;
    end else begin
      s1_stage.valid <= r_stage.valid;
      s2_stage.valid <= s1_stage.valid;
      s3_stage.valid <= s2_stage.valid;
      s4_stage.valid <= s3_stage.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_stage.ctrl <= r_stage.ctrl;
    s1_stage.vd   <= r_stage.vd;
    s1_stage.sub  <= r_stage.sub;
    s1_stage.mask <= r_stage.mask;
    s1_stage.tag  <= r_stage.tag;
    s2_stage.ctrl <= s1_stage.ctrl;
    s2_stage.vd   <= s1_stage.vd;
    s2_stage.sub  <= s1_stage.sub;
    s2_stage.mask <= s1_stage.mask;
    s2_stage.tag  <= s1_stage.tag;
    s3_stage.ctrl <= s2_stage.ctrl;
    s3_stage.vd   <= s2_stage.vd;
    s3_stage.sub  <= s2_stage.sub;
    s3_stage.mask <= s2_stage.mask;
    s3_stage.tag  <= s2_stage.tag;
    s4_stage.ctrl <= s3_stage.ctrl;
    s4_stage.vd   <= s3_stage.vd;
    s4_stage.sub  <= s3_stage.sub;
    s4_stage.mask <= s3_stage.mask;
    s4_stage.tag  <= s3_stage.tag;
  end

  // ---------------------------------------------------------------------------
  // FP16 LANES
  // ---------------------------------------------------------------------------
  logic    [LANES16-1:0][15:0] fp16_result;
  fflags_t [LANES16-1:0]       fp16_flags;

  for (genvar lane = 0; lane < LANES16; lane++) begin : g_fp16
    pds_vfma_fp_lane #(
      .EXP_W  (5),
      .FRAC_W (10),
      .WIDEN  (1'b0)
    ) u_lane (
      .clk_i      (clk_i),
      .a_i        (r_va[16*lane +: 16]),
      .b_i        (r_vb[16*lane +: 16]),
      .c_i        (r_vc[16*lane +: 16]),
      .rmode_i    (r_rmode),
      .mul_only_i (r_stage.ctrl.mul_only),
      .widen_i    (1'b0),
      .neg_prod_i (r_stage.ctrl.neg_prod),
      .neg_add_i  (r_stage.ctrl.neg_add),
      .result_o   (fp16_result[lane]),
      .flags_o    (fp16_flags[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // FP32 LANES
  // ---------------------------------------------------------------------------
  logic    [LANES32-1:0][31:0] fp32_result;
  fflags_t [LANES32-1:0]       fp32_flags;

  for (genvar elem = 0; elem < LANES32; elem++) begin : g_fp32
    logic [31:0] operand_a;

    // fwiden takes fp16 lane elem or elem + 16, selected by sub[0]
    assign operand_a = r_stage.ctrl.widen
                     ? {16'h0000, (r_stage.sub[0] ? r_va[16*(elem + LANES32) +: 16] : r_va[16*elem +: 16])}
                     : r_va[32*elem +: 32];

    pds_vfma_fp_lane #(
      .EXP_W  (8),
      .FRAC_W (23),
      .WIDEN  (1'b1)
    ) u_lane (
      .clk_i      (clk_i),
      .a_i        (operand_a),
      .b_i        (r_vb[32*elem +: 32]),
      .c_i        (r_vc[32*elem +: 32]),
      .rmode_i    (r_rmode),
      .mul_only_i (r_stage.ctrl.mul_only),
      .widen_i    (r_stage.ctrl.widen),
      .neg_prod_i (r_stage.ctrl.neg_prod),
      .neg_add_i  (r_stage.ctrl.neg_add),
      .result_o   (fp32_result[elem]),
      .flags_o    (fp32_flags[elem])
    );
  end

  // ---------------------------------------------------------------------------
  // INT16 LANES AND ACCUMULATORS
  // ---------------------------------------------------------------------------
  logic                           e5_acc_write;
  logic [LANES16-1:0][ACC_W-1:0]  acc_next;
  logic [LANES16-1:0][15:0]       read16;
  logic [LANES16-1:0][31:0]       read32;

  assign e5_acc_write = s4_stage.valid && s4_stage.ctrl.acc_write;

  // CONTEXT ROW DECODE
  logic                     ctx_acc_row;
  logic [ACC_ROW_IDX_W-1:0] ctx_acc_index;
  logic [LANES16-1:0][1:0]  ctx_acc_we;
  logic [LANES16-1:0][ACC_W-1:0] ctx_acc_data;
  logic [LANES16-1:0][1:0][ACC_W-1:0] acc_state;

  assign ctx_acc_row   = ctx_ridx_t'(ctx_req_i.row - CTX_ROW_ACC) < ctx_ridx_t'(CTX_ROWS_ACC);
  assign ctx_acc_index = ACC_ROW_IDX_W'(ctx_req_i.row - CTX_ROW_ACC);

  always_comb begin
    for (int lane = 0; lane < LANES16; lane++) begin
      ctx_acc_data[lane] = '0;
      for (int a = 0; a < 2; a++) begin
        int unsigned entry;
        entry = LANES16 * a + lane;
        ctx_acc_we[lane][a] = ctx_req_i.wr && ctx_acc_row
                           && ctx_acc_index == ACC_ROW_IDX_W'(entry / ROW_ENTRIES);
        if (ctx_acc_index == ACC_ROW_IDX_W'(entry / ROW_ENTRIES)) begin
          ctx_acc_data[lane] = ctx_req_i.data[ACC_W * (entry % ROW_ENTRIES) +: ACC_W];
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES16; lane++) begin : g_int
    pds_vfma_int_lane #(
      .ACC_W (ACC_W)
    ) u_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .a_i         (r_va[16*lane +: 16]),
      .b_i         (r_vb[16*lane +: 16]),
      .coef_i      (r_coef),
      .pre_add_i   (r_stage.ctrl.pre_add),
      .use_coef_i  (r_stage.ctrl.use_coef),
      .negate_i    (r_stage.ctrl.negate),
      .read_idx_i  (r_stage.sub[0]),
      .shift_i     (r_shift),
      .acc_we_i    (e5_acc_write && s4_stage.mask[lane]),
      .acc_idx_i   (s4_stage.sub[0]),
      .next_idx_i  (s3_stage.sub[0]),
      .acc_set_i   (s4_stage.ctrl.acc_set),
      .acc_clear_i (s4_stage.ctrl.acc_clear),
      .acc_next_o  (acc_next[lane]),
      .read16_o    (read16[lane]),
      .read32_o    (read32[lane]),
      .ctx_clear_i (ctx_req_i.clear),
      .ctx_we_i    (ctx_acc_we[lane]),
      .ctx_data_i  (ctx_acc_data[lane]),
      .acc_o       (acc_state[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // E5 WRITE PORT
  // ---------------------------------------------------------------------------
  logic    wide_op;
  pmask_t  lane_en;
  vreg_t   wr_data;
  fflags_t flags_or;

  assign wide_op = s4_stage.ctrl.fp32 || s4_stage.ctrl.read32;

  always_comb begin
    lane_en = s4_stage.mask;
    if (wide_op) begin
      for (int elem = 0; elem < LANES32; elem++) begin
        lane_en[2*elem]     = s4_stage.mask[elem];
        lane_en[2*elem + 1] = s4_stage.mask[elem];
      end
    end
  end

  always_comb begin
    wr_data = fp16_result;
    if (s4_stage.ctrl.fp32) begin
      wr_data = fp32_result;
    end else if (s4_stage.ctrl.read16) begin
      wr_data = read16;
    end else if (s4_stage.ctrl.read32) begin
      for (int elem = 0; elem < LANES32; elem++) begin
        wr_data[32*elem +: 32] = s4_stage.sub[1] ? read32[elem + LANES32] : read32[elem];
      end
    end
  end

  always_comb begin
    flags_or = '0;
    if (s4_stage.ctrl.fp32) begin
      for (int elem = 0; elem < LANES32; elem++) begin
        if (s4_stage.mask[elem]) begin
          flags_or = flags_or | fp32_flags[elem];
        end
      end
    end else begin
      for (int lane = 0; lane < LANES16; lane++) begin
        if (s4_stage.mask[lane]) begin
          flags_or = flags_or | fp16_flags[lane];
        end
      end
    end
  end

  assign vrf_wr.en      = s4_stage.valid && (s4_stage.ctrl.fp16 || s4_stage.ctrl.fp32
                                             || s4_stage.ctrl.read16 || s4_stage.ctrl.read32);
  assign vrf_wr.addr    = s4_stage.vd;
  assign vrf_wr.data    = wr_data;
  assign vrf_wr.lane_en = lane_en;
  assign vrf_wr.tag     = s4_stage.tag;

  assign fflags.en    = s4_stage.valid && (s4_stage.ctrl.fp16 || s4_stage.ctrl.fp32);
  assign fflags.flags = flags_or;
  assign fflags.tag   = s4_stage.tag;
  assign fflags.point = s4_stage.tag + tag_t'(LAT_VFMA - 1);

  // ACCUMULATOR TRACE
  assign trace.acc_we      = e5_acc_write;
  assign trace.acc_idx     = s4_stage.sub[0];
  assign trace.acc_data    = acc_next;
  assign trace.acc_lane_en = s4_stage.mask;
  assign trace.acc_tag     = s4_stage.tag;

  // CONTEXT PORT
  logic                     ctx_acc_rd_q;
  logic [ACC_ROW_IDX_W-1:0] ctx_acc_index_q;
  ctx_row_t                 ctx_row;
  ctx_row_t                 ctx_rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_acc_rd_q <= 1'b0;
    end else begin
      ctx_acc_rd_q <= ctx_req_i.rd && ctx_acc_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_req_i.rd) begin
      ctx_acc_index_q <= ctx_acc_index;
    end
  end

  always_comb begin
    ctx_row = '0;
    for (int lane = 0; lane < LANES16; lane++) begin
      for (int a = 0; a < 2; a++) begin
        int unsigned entry;
        entry = LANES16 * a + lane;
        if (ctx_acc_rd_q && ctx_acc_index_q == ACC_ROW_IDX_W'(entry / ROW_ENTRIES)) begin
          ctx_row[ACC_W * (entry % ROW_ENTRIES) +: ACC_W] = acc_state[lane][a];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_rdata_q <= '0;
    end else begin
      ctx_rdata_q <= ctx_row;
    end
  end

  assign ctx_rdata_o = ctx_rdata_q;

endmodule
