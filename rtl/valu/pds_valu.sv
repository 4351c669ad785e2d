// ALU slot: integer, logic, predicate, compare, shuffle, conversion and segmented ops.
module pds_valu
  import pds_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  pds_vissue_if.slot   issue,
  pds_vrf_rd_if.slot   vrf_rd,
  pds_preg_rd_if.user  mask,
  pds_preg_rd_if.user  pred_a,
  pds_preg_rd_if.user  pred_b,
  pds_sreg_rd_if.user  sreg,
  pds_vrf_wr_if.slot   vrf_wr,
  pds_preg_wr_if.slot  preg_wr,
  pds_sreg_wr_if.slot  sreg_wr,
  pds_fflags_if.slot   fflags,
  pds_jacc_op_if.alu   jacc,

  // CSR VALUE QUEUE HEAD (popped at issue, held from the register-read cycle)
  input  vreg_t        csr_value_i,
  input  pmask_t       csr_row_end_i,
  input  ctx_req_t     ctx_req_i,
  output ctx_row_t     ctx_rdata_o
);

  // OP CLASSES
  function automatic logic is_class_a(input opcode_t code);
    return code inside {[A_AND:A_BCAST], [A_PAND:A_PTOS], A_SEGCLR, A_CSRVAL};
  endfunction

  function automatic logic is_class_b(input opcode_t code);
    return code inside {A_EXTRACT, [A_FCMP_H:A_FNEG], [A_PERM:A_UNZIPO]};
  endfunction

  function automatic logic is_seg(input opcode_t code);
    return code inside {[A_SEGSUM:A_SEGMAX]};
  endfunction

  function automatic logic writes_vrf(input opcode_t code);
    return code inside {[A_AND:A_BCAST], [A_FMIN:A_CVT], [A_PERM:A_SEGMAX], A_CSRVAL};
  endfunction

  function automatic logic writes_preg(input opcode_t code);
    return code inside {[A_PAND:A_PFROMS], [A_FCMP_H:A_ICMP_S], A_CSRVAL};
  endfunction

  function automatic logic writes_sreg(input opcode_t code);
    return code inside {A_EXTRACT, A_PTOS};
  endfunction

  function automatic logic raises_flags(input opcode_t code);
    return code inside {A_FCMP_H, A_FCMP_S, A_FMIN, A_FMAX, A_CVT};
  endfunction

  // Lane enables of 32-bit elements repeat pred bit j on lanes 2j and 2j+1.
  function automatic pmask_t element_lanes(input pmask_t bits);
    pmask_t lanes;
    for (int j = 0; j < LANES32; j++) begin
      lanes[2*j]   = bits[j];
      lanes[2*j+1] = bits[j];
    end
    return lanes;
  endfunction

  function automatic vreg_t read_port(input vport_t port, input vreg_t [VRF_RD_PORTS-1:0] data);
    if (port < vport_t'(VRF_RD_PORTS)) begin
      return data[port];
    end
    return '0;
  endfunction

  // REGISTER READ
  /* verilator lint_off UNUSEDSIGNAL */
  vop_t op;       // ALU immediates come from the vb field, so imm and has_ext are never read
  /* verilator lint_on UNUSEDSIGNAL */

  assign op          = issue.op;
  assign mask.addr   = op.pred;
  assign pred_a.addr = op.va[4:2];
  assign pred_b.addr = is_seg(op.op) ? op.vb[2:0] : op.vb[4:2];
  assign sreg.addr   = (op.op inside {A_SLL, A_SRL, A_SRA}) ? op.vb : op.va;

  logic   rd_valid_q;
  logic   rd_seg_q;       // segmented op, decoded a cycle early for the reduction pipeline
  opcode_t rd_code_q;
  ridx_t  rd_vd_q;
  ridx_t  rd_vb_q;
  logic [2:0] rd_sub_q;
  tag_t   rd_tag_q;
  rmode_e rd_rmode_q;
  vreg_t  rd_a_q;
  vreg_t  rd_b_q;
  vreg_t  rd_c_q;
  pmask_t rd_mask_q;
  pmask_t rd_pa_q;
  pmask_t rd_pb_q;
  word_t  rd_scalar_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_seg_q   <= 1'b0;
    end else begin
      rd_valid_q <= op.valid;
      rd_seg_q   <= op.valid && is_seg(op.op);
    end
  end

  always_ff @(posedge clk_i) begin
    if (op.valid) begin
      rd_code_q   <= op.op;
      rd_vd_q     <= op.vd;
      rd_vb_q     <= op.vb;
      rd_sub_q    <= op.sub;
      rd_tag_q    <= op.tag;
      rd_rmode_q  <= issue.rmode;
      rd_a_q      <= (op.op == A_CSRVAL) ? csr_value_i : read_port(op.port_a, vrf_rd.data);
      rd_b_q      <= read_port(op.port_b, vrf_rd.data);
      rd_c_q      <= read_port(op.port_c, vrf_rd.data);
      rd_mask_q   <= mask.data;
      rd_pa_q     <= (op.op == A_CSRVAL) ? csr_row_end_i : pred_a.data;
      rd_pb_q     <= pred_b.data;
      rd_scalar_q <= sreg.data;
    end
  end

  // JACC REQUESTS
  // JACC takes its ops in the register-read cycle and returns jacc.rd five
  // cycles later, which lands it on this slot's port at latency 6.
  localparam int unsigned JACC_ROW_W = 160;

  /* verilator lint_off UNUSEDSIGNAL */ // a row is lanes 0 to 9
  vreg_t jacc_row_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign jacc_row_data   = read_port(op.port_a, vrf_rd.data);
  assign jacc.row_valid  = op.valid && op.op == A_JACCROW;
  assign jacc.swap_valid = op.valid && op.op == A_JACCSWAP;
  assign jacc.rd_valid   = op.valid && op.op == A_JACCRD;
  assign jacc.row        = jacc_row_data[JACC_ROW_W-1:0];
  assign jacc.part       = op.sub[1:0];
  assign jacc.rmode      = issue.rmode;
  assign jacc.elem_en    = mask.data[LANES32-1:0];
  assign jacc.vd         = op.vd;
  assign jacc.tag        = op.tag;

  // LANE ENABLES
  opcode_t code;
  logic    wide;
  pmask_t  vrf_lanes;
  pmask_t  preg_lanes;
  pmask_t  flag_lanes;

  assign code = rd_code_q;
  assign wide = rd_sub_q[0];

  always_comb begin
    vrf_lanes = rd_mask_q;
    if (code == A_CVT) begin
      case (rd_sub_q)
        CVT_S2H:                         vrf_lanes = {16'b0, rd_mask_q[15:0]};
        CVT_H2I, CVT_I2H:                vrf_lanes = rd_mask_q;
        CVT_H2S_LO, CVT_H2S_HI,
        CVT_S2I, CVT_I2S:                vrf_lanes = element_lanes(rd_mask_q);
        default:                         vrf_lanes = '0;
      endcase
    end else if (wide && !(code inside {[A_PERM:A_UNZIPO]})) begin
      vrf_lanes = element_lanes(rd_mask_q);
    end
  end

  always_comb begin
    preg_lanes = rd_mask_q;
    flag_lanes = rd_mask_q;
    if (code inside {A_FCMP_S, A_ICMP_S}) begin
      preg_lanes = {16'b0, rd_mask_q[15:0]};
    end
    if (code == A_FCMP_S || (code inside {A_FMIN, A_FMAX} && wide)
        || (code == A_CVT && rd_sub_q != CVT_H2I && rd_sub_q != CVT_I2H)) begin
      flag_lanes = {16'b0, rd_mask_q[15:0]};
    end
  end

  // CLASS A
  vreg_t  a_vec;
  pmask_t a_pred;
  word_t  a_scalar;
  logic   a_valid;

  pds_valu_int u_int (
    .op_i     (code),
    .wide_i   (wide),
    .imm_i    (rd_vb_q),
    .a_i      (rd_a_q),
    .b_i      (rd_b_q),
    .scalar_i (rd_scalar_q),
    .pa_i     (rd_pa_q),
    .pb_i     (rd_pb_q),
    .vec_o    (a_vec),
    .pred_o   (a_pred),
    .scalar_o (a_scalar)
  );

  assign a_valid = rd_valid_q && is_class_a(code);

  // CLASS B
  vreg_t  cmp_vec;
  pmask_t cmp_pred;
  word_t  cmp_scalar;
  pmask_t cmp_invalid;
  vreg_t  shuf_vec;

  pds_valu_cmp u_cmp (
    .op_i      (code),
    .sub_i     (rd_sub_q),
    .imm_i     (rd_vb_q),
    .a_i       (rd_a_q),
    .b_i       (rd_b_q),
    .vec_o     (cmp_vec),
    .pred_o    (cmp_pred),
    .scalar_o  (cmp_scalar),
    .invalid_o (cmp_invalid)
  );

  pds_valu_shuf u_shuf (
    .op_i  (code),
    .imm_i (rd_vb_q),
    .a_i   (rd_a_q),
    .b_i   (rd_b_q),
    .c_i   (rd_c_q),
    .vec_o (shuf_vec)
  );

  logic   b_valid_q;
  opcode_t b_code_q;
  ridx_t  b_vd_q;
  tag_t   b_tag_q;
  vreg_t  b_vec_q;
  pmask_t b_pred_q;
  word_t  b_scalar_q;
  pmask_t b_vrf_lanes_q;
  pmask_t b_preg_lanes_q;
  logic   b_scalar_en_q;
  logic   b_invalid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= rd_valid_q && is_class_b(code);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q && is_class_b(code)) begin
      b_code_q       <= code;
      b_vd_q         <= rd_vd_q;
      b_tag_q        <= rd_tag_q;
      b_vec_q        <= (code inside {[A_PERM:A_UNZIPO]}) ? shuf_vec : cmp_vec;
      b_pred_q       <= cmp_pred;
      b_scalar_q     <= cmp_scalar;
      b_vrf_lanes_q  <= vrf_lanes;
      b_preg_lanes_q <= preg_lanes;
      b_scalar_en_q  <= rd_mask_q[0];
      b_invalid_q    <= |(cmp_invalid & flag_lanes);
    end
  end

  // CLASS C CONVERSIONS
  vreg_t                 cvt_vec;
  fflags_t [LANES16-1:0] cvt_lane_flags;

  pds_valu_cvt u_cvt (
    .clk_i   (clk_i),
    .sub_i   (rd_sub_q),
    .rmode_i (rd_rmode_q),
    .a_i     (rd_a_q),
    .vec_o   (cvt_vec),
    .flags_o (cvt_lane_flags)
  );

  logic   [1:0] c_valid_q;
  ridx_t  [1:0] c_vd_q;
  tag_t   [1:0] c_tag_q;
  pmask_t [1:0] c_lanes_q;
  pmask_t [1:0] c_flag_lanes_q;
  fflags_t      cvt_flags;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_valid_q <= '0;
    end else begin
      c_valid_q <= {c_valid_q[0], rd_valid_q && code == A_CVT};
    end
  end

  always_ff @(posedge clk_i) begin
    c_vd_q[0]         <= rd_vd_q;
    c_tag_q[0]        <= rd_tag_q;
    c_lanes_q[0]      <= vrf_lanes;
    c_flag_lanes_q[0] <= flag_lanes;
    c_vd_q[1]         <= c_vd_q[0];
    c_tag_q[1]        <= c_tag_q[0];
    c_lanes_q[1]      <= c_lanes_q[0];
    c_flag_lanes_q[1] <= c_flag_lanes_q[0];
  end

  always_comb begin
    cvt_flags = '0;
    for (int i = 0; i < LANES16; i++) begin
      if (c_flag_lanes_q[1][i]) begin
        cvt_flags = cvt_flags | cvt_lane_flags[i];
      end
    end
  end

  // SEGMENTED
  logic    seg_wr_en;
  ridx_t   seg_wr_addr;
  vreg_t   seg_wr_data;
  pmask_t  seg_wr_lanes;
  tag_t    seg_wr_tag;
  logic    seg_flags_en;
  fflags_t seg_flags;

  // SEGMENTED CARRY CONTEXT
  // Row 38 holds the carry in bits 1023:512. From bit 512 on, the 16-bit
  // width's first and second values and the 32-bit width's first and second
  // values take a 32-bit slot each (a 16-bit value in the low half), and bits
  // 643:640 are the valid flags in the same order.
  localparam int unsigned CARRY_HALF_FIRST    = CTX_MISC_CARRY_LSB;
  localparam int unsigned CARRY_HALF_SECOND   = CTX_MISC_CARRY_LSB + 32;
  localparam int unsigned CARRY_SINGLE_FIRST  = CTX_MISC_CARRY_LSB + 64;
  localparam int unsigned CARRY_SINGLE_SECOND = CTX_MISC_CARRY_LSB + 96;
  localparam int unsigned CARRY_VALID         = CTX_MISC_CARRY_LSB + 128;

  logic        ctx_carry_wr;
  logic [33:0] ctx_half_carry;
  logic [65:0] ctx_single_carry;
  logic [33:0] half_carry;
  logic [65:0] single_carry;

  assign ctx_carry_wr     = ctx_req_i.wr && ctx_req_i.row == CTX_ROW_MISC;
  assign ctx_half_carry   = {ctx_req_i.data[CARRY_VALID + 1],
                             ctx_req_i.data[CARRY_VALID],
                             ctx_req_i.data[CARRY_HALF_SECOND +: 16],
                             ctx_req_i.data[CARRY_HALF_FIRST +: 16]};
  assign ctx_single_carry = {ctx_req_i.data[CARRY_VALID + 3],
                             ctx_req_i.data[CARRY_VALID + 2],
                             ctx_req_i.data[CARRY_SINGLE_SECOND +: 32],
                             ctx_req_i.data[CARRY_SINGLE_FIRST +: 32]};

  pds_valu_seg u_seg (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (rd_seg_q),
    .clear_i      (rd_valid_q && code == A_SEGCLR),
    .op_i         (code),
    .type_i       (rd_sub_q[1:0]),
    .rmode_i      (rd_rmode_q),
    .data_i       (rd_a_q),
    .enable_i     (rd_mask_q),
    .ends_i       (rd_pb_q),
    .vd_i         (rd_vd_q),
    .tag_i        (rd_tag_q),
    .wr_en_o      (seg_wr_en),
    .wr_addr_o    (seg_wr_addr),
    .wr_data_o    (seg_wr_data),
    .wr_lane_en_o (seg_wr_lanes),
    .wr_tag_o     (seg_wr_tag),
    .flags_en_o   (seg_flags_en),
    .flags_o      (seg_flags),
    .ctx_clear_i    (ctx_req_i.clear),
    .ctx_we_i       (ctx_carry_wr),
    .ctx_half_i     (ctx_half_carry),
    .ctx_single_i   (ctx_single_carry),
    .half_carry_o   (half_carry),
    .single_carry_o (single_carry)
  );

  // VRF WRITE PORT
  // Decode never lands two ALU ops on one port in a cycle, so the first source that is active wins.
  always_comb begin
    vrf_wr.en      = 1'b0;
    vrf_wr.addr    = rd_vd_q;
    vrf_wr.data    = a_vec;
    vrf_wr.lane_en = vrf_lanes;
    vrf_wr.tag     = rd_tag_q;
    if (a_valid && writes_vrf(code)) begin
      vrf_wr.en = 1'b1;
      if (code == A_CSRVAL) begin
        vrf_wr.data = rd_a_q;
      end
    end else if (jacc.res_valid) begin
      vrf_wr.en      = 1'b1;
      vrf_wr.addr    = jacc.res_vd;
      vrf_wr.data    = jacc.res_data;
      vrf_wr.lane_en = jacc.res_lane_en;
      vrf_wr.tag     = jacc.res_tag;
    end else if (b_valid_q && writes_vrf(b_code_q)) begin
      vrf_wr.en      = 1'b1;
      vrf_wr.addr    = b_vd_q;
      vrf_wr.data    = b_vec_q;
      vrf_wr.lane_en = b_vrf_lanes_q;
      vrf_wr.tag     = b_tag_q;
    end else if (c_valid_q[1]) begin
      vrf_wr.en      = 1'b1;
      vrf_wr.addr    = c_vd_q[1];
      vrf_wr.data    = cvt_vec;
      vrf_wr.lane_en = c_lanes_q[1];
      vrf_wr.tag     = c_tag_q[1];
    end else if (seg_wr_en) begin
      vrf_wr.en      = 1'b1;
      vrf_wr.addr    = seg_wr_addr;
      vrf_wr.data    = seg_wr_data;
      vrf_wr.lane_en = seg_wr_lanes;
      vrf_wr.tag     = seg_wr_tag;
    end
  end

  // PREDICATE WRITE PORT
  always_comb begin
    preg_wr.en      = 1'b0;
    preg_wr.addr    = rd_vd_q[4:2];
    preg_wr.data    = a_pred;
    preg_wr.lane_en = preg_lanes;
    preg_wr.tag     = rd_tag_q;
    if (a_valid && writes_preg(code)) begin
      preg_wr.en = 1'b1;
      if (code == A_CSRVAL) begin
        preg_wr.addr = rd_vb_q[4:2];
        preg_wr.data = rd_pa_q;
      end
    end else if (b_valid_q && writes_preg(b_code_q)) begin
      preg_wr.en      = 1'b1;
      preg_wr.addr    = b_vd_q[4:2];
      preg_wr.data    = b_pred_q;
      preg_wr.lane_en = b_preg_lanes_q;
      preg_wr.tag     = b_tag_q;
    end
  end

  // SCALAR WRITE PORT
  always_comb begin
    sreg_wr.en   = 1'b0;
    sreg_wr.addr = rd_vd_q;
    sreg_wr.data = a_scalar;
    sreg_wr.tag  = rd_tag_q;
    if (a_valid && writes_sreg(code)) begin
      sreg_wr.en = rd_mask_q[0];
    end else if (b_valid_q && writes_sreg(b_code_q)) begin
      sreg_wr.en   = b_scalar_en_q;
      sreg_wr.addr = b_vd_q;
      sreg_wr.data = b_scalar_q;
      sreg_wr.tag  = b_tag_q;
    end
  end

  // FLAGS
  // Ops that report in one cycle can have different write points after a
  // hold, so each source reports on its own with the op's tag.
  localparam int unsigned SRC_SEG  = 0;
  localparam int unsigned SRC_JACC = 1;
  localparam int unsigned SRC_CVT  = 2;
  localparam int unsigned SRC_B    = 3;

  fflags_t b_flags;

  always_comb begin
    b_flags    = '0;
    b_flags.nv = b_invalid_q;
  end

  assign fflags.tag[SRC_SEG]    = seg_wr_tag;
  assign fflags.tag[SRC_JACC]   = jacc.res_tag;
  assign fflags.tag[SRC_CVT]    = c_tag_q[1];
  assign fflags.tag[SRC_B]      = b_tag_q;
  assign fflags.point[SRC_SEG]  = seg_wr_tag + tag_t'(LAT_SEG - 1);
  assign fflags.point[SRC_JACC] = jacc.res_tag + tag_t'(LAT_JACCRD - 1);
  assign fflags.point[SRC_CVT]  = c_tag_q[1] + tag_t'(LAT_VALU_C - 1);
  assign fflags.point[SRC_B]    = b_tag_q + tag_t'(LAT_VALU_B - 1);

  always_comb begin
    fflags.en    = '0;
    fflags.flags = '0;
    if (seg_flags_en) begin
      fflags.en[SRC_SEG]    = 1'b1;
      fflags.flags[SRC_SEG] = seg_flags;
    end
    if (jacc.res_valid) begin
      fflags.en[SRC_JACC]    = 1'b1;
      fflags.flags[SRC_JACC] = jacc.res_flags;
    end
    if (c_valid_q[1]) begin
      fflags.en[SRC_CVT]    = 1'b1;
      fflags.flags[SRC_CVT] = cvt_flags;
    end
    if (b_valid_q && raises_flags(b_code_q)) begin
      fflags.en[SRC_B]    = 1'b1;
      fflags.flags[SRC_B] = b_flags;
    end
  end

  // CONTEXT PORT
  logic     ctx_carry_rd_q;
  ctx_row_t ctx_row;
  ctx_row_t ctx_rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_carry_rd_q <= 1'b0;
    end else begin
      ctx_carry_rd_q <= ctx_req_i.rd && ctx_req_i.row == CTX_ROW_MISC;
    end
  end

  always_comb begin
    ctx_row = '0;
    if (ctx_carry_rd_q) begin
      ctx_row[CARRY_HALF_FIRST +: 16]    = half_carry[15:0];
      ctx_row[CARRY_HALF_SECOND +: 16]   = half_carry[31:16];
      ctx_row[CARRY_SINGLE_FIRST +: 32]  = single_carry[31:0];
      ctx_row[CARRY_SINGLE_SECOND +: 32] = single_carry[63:32];
      ctx_row[CARRY_VALID +: 4]          = {single_carry[65:64], half_carry[33:32]};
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
