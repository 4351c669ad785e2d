// Checker for pds_vfma, bound into the FMA slot.
module pds_vfma_chk
  import pds_pkg::*;
(
  input logic    clk_i,
  input logic    rst_ni,
  input vop_t    op_i,
  input pidx_t   mask_addr_i,
  input ridx_t   coef_addr_i,
  input logic    vrf_wr_en_i,
  input ridx_t   vrf_wr_addr_i,
  input pmask_t  vrf_wr_lane_en_i,
  input tag_t    vrf_wr_tag_i,
  input logic    fflags_en_i,
  input tag_t    fflags_tag_i,
  input logic    acc_we_i,
  input logic    acc_idx_i,
  input pmask_t  acc_lane_en_i,
  input tag_t    acc_tag_i,
  input rmode_e  rmode_i,
  input fflags_t fflags_i,
  input logic    ctx_rd_i,
  input logic    ctx_wr_i,
  input logic    ctx_clear_i
);

  // Cycles from the register-read cycle to the write cycle.
  localparam int unsigned DEPTH = LAT_VFMA - 1;

  typedef struct packed {
    logic  valid;
    logic  writes_vrf;
    logic  wide;
    logic  fp;
    logic  acc;
    logic  acc_idx;
    ridx_t vd;
    tag_t  tag;
  } expect_t;

  expect_t issued;
  expect_t shadow [DEPTH];
  expect_t due;

  // OP CLASSES
  always_comb begin
    issued            = '0;
    issued.valid      = op_i.valid;
    issued.fp         = op_i.op inside {[F_FMA_H:F_SUB_H], [F_FMA_S:F_SUB_S], F_WIDEN};
    issued.acc        = op_i.op inside {[F_IMUL:F_FIRSEED], F_ACCCLR};
    issued.writes_vrf = issued.fp || (op_i.op inside {F_ACCRD16, F_ACCRD32});
    issued.wide       = op_i.op inside {[F_FMA_S:F_SUB_S], F_WIDEN, F_ACCRD32};
    issued.acc_idx    = op_i.sub[0];
    issued.vd         = op_i.vd;
    issued.tag        = op_i.tag;
  end

  // SHADOW PIPELINE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < DEPTH; stage++) begin
        shadow[stage] <= '0;
      end
    end else begin
      shadow[0] <= issued;
      for (int stage = 1; stage < DEPTH; stage++) begin
        shadow[stage] <= shadow[stage-1];
      end
    end
  end

  assign due = shadow[DEPTH-1];

  // ASSERTIONS
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (op_i.valid) begin
        assert (op_i.op inside {F_NOP, [F_FMA_H:F_SUB_H], [F_FMA_S:F_SUB_S], F_WIDEN, [F_IMUL:F_ACCCLR]})
          else $error("pds_vfma: opcode 0x%02h is not an FMA op", op_i.op);
        assert (mask_addr_i == op_i.pred)
          else $error("pds_vfma: mask read of p%0d for an op predicated on p%0d", mask_addr_i, op_i.pred);
      end

      if (op_i.valid && op_i.op inside {F_FIR, F_FIRSEED}) begin
        assert (coef_addr_i == op_i.vd)
          else $error("pds_vfma: coefficient read of r%0d instead of r%0d", coef_addr_i, op_i.vd);
      end

      assert (vrf_wr_en_i == (due.valid && due.writes_vrf))
        else $error("pds_vfma: VRF write enable %0b in the wrong cycle", vrf_wr_en_i);
      assert (fflags_en_i == (due.valid && due.fp))
        else $error("pds_vfma: flag report %0b in the wrong cycle", fflags_en_i);
      assert (acc_we_i == (due.valid && due.acc))
        else $error("pds_vfma: accumulator write %0b in the wrong cycle", acc_we_i);

      if (vrf_wr_en_i) begin
        assert (vrf_wr_addr_i == due.vd && vrf_wr_tag_i == due.tag)
          else $error("pds_vfma: VRF write to v%0d tag %0d, expected v%0d tag %0d",
                      vrf_wr_addr_i, vrf_wr_tag_i, due.vd, due.tag);
        if (due.wide) begin
          for (int elem = 0; elem < LANES32; elem++) begin
            assert (vrf_wr_lane_en_i[2*elem] == vrf_wr_lane_en_i[2*elem+1])
              else $error("pds_vfma: split lane enable on 32-bit element %0d", elem);
          end
        end
      end

      if (fflags_en_i) begin
        assert (fflags_tag_i == due.tag)
          else $error("pds_vfma: flag report tag %0d, expected %0d", fflags_tag_i, due.tag);
      end

      if (acc_we_i) begin
        assert (acc_idx_i == due.acc_idx && acc_tag_i == due.tag)
          else $error("pds_vfma: accumulator write to acc%0d tag %0d, expected acc%0d tag %0d",
                      acc_idx_i, acc_tag_i, due.acc_idx, due.tag);
      end
    end
  end

  // COVER POINTS
  // Each rounding mode with each fp op class, and each flag raised.
  logic is_fma_h;
  logic is_mul_h;
  logic is_add_h;
  logic is_fma_s;
  logic is_mul_s;
  logic is_add_s;

  assign is_fma_h = op_i.op inside {[F_FMA_H:F_FNMS_H]};
  assign is_mul_h = op_i.op == F_MUL_H;
  assign is_add_h = op_i.op inside {F_ADD_H, F_SUB_H};
  assign is_fma_s = op_i.op inside {[F_FMA_S:F_FNMS_S]};
  assign is_mul_s = op_i.op == F_MUL_S;
  assign is_add_s = op_i.op inside {F_ADD_S, F_SUB_S};

  // Coverage in Verilator merges the cover points of a generate loop into one, so
  // every value has a line of its own here.
`define PDS_COVER_ROUND(mode, class_name) \
  c_``mode``_``class_name: cover property (@(posedge clk_i) disable iff (!rst_ni) \
    op_i.valid && is_``class_name && rmode_i == mode);
  `PDS_COVER_ROUND(RM_RNE, fma_h) `PDS_COVER_ROUND(RM_RNE, mul_h) `PDS_COVER_ROUND(RM_RNE, add_h)
  `PDS_COVER_ROUND(RM_RNE, fma_s) `PDS_COVER_ROUND(RM_RNE, mul_s) `PDS_COVER_ROUND(RM_RNE, add_s)
  `PDS_COVER_ROUND(RM_RTZ, fma_h) `PDS_COVER_ROUND(RM_RTZ, mul_h) `PDS_COVER_ROUND(RM_RTZ, add_h)
  `PDS_COVER_ROUND(RM_RTZ, fma_s) `PDS_COVER_ROUND(RM_RTZ, mul_s) `PDS_COVER_ROUND(RM_RTZ, add_s)
  `PDS_COVER_ROUND(RM_RDN, fma_h) `PDS_COVER_ROUND(RM_RDN, mul_h) `PDS_COVER_ROUND(RM_RDN, add_h)
  `PDS_COVER_ROUND(RM_RDN, fma_s) `PDS_COVER_ROUND(RM_RDN, mul_s) `PDS_COVER_ROUND(RM_RDN, add_s)
  `PDS_COVER_ROUND(RM_RUP, fma_h) `PDS_COVER_ROUND(RM_RUP, mul_h) `PDS_COVER_ROUND(RM_RUP, add_h)
  `PDS_COVER_ROUND(RM_RUP, fma_s) `PDS_COVER_ROUND(RM_RUP, mul_s) `PDS_COVER_ROUND(RM_RUP, add_s)
  `PDS_COVER_ROUND(RM_RMM, fma_h) `PDS_COVER_ROUND(RM_RMM, mul_h) `PDS_COVER_ROUND(RM_RMM, add_h)
  `PDS_COVER_ROUND(RM_RMM, fma_s) `PDS_COVER_ROUND(RM_RMM, mul_s) `PDS_COVER_ROUND(RM_RMM, add_s)
`undef PDS_COVER_ROUND

  c_flag_nv: cover property (@(posedge clk_i) disable iff (!rst_ni) fflags_en_i && fflags_i.nv);
  c_flag_of: cover property (@(posedge clk_i) disable iff (!rst_ni) fflags_en_i && fflags_i.of);
  c_flag_uf: cover property (@(posedge clk_i) disable iff (!rst_ni) fflags_en_i && fflags_i.uf);
  c_flag_nx: cover property (@(posedge clk_i) disable iff (!rst_ni) fflags_en_i && fflags_i.nx);

  // CONTEXT PORT
  // The accumulators are saved, restored and cleared only while the slot is
  // drained, so no accumulator write may meet a request or the read after it.
  a_ctx_no_acc_write: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (ctx_wr_i || ctx_clear_i) |-> !acc_we_i
  ) else $error("accumulator write together with a context restore or clear");

  a_ctx_read_stable: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_rd_i |-> !acc_we_i ##1 !acc_we_i
  ) else $error("accumulator write while a context row is read");

  // Lane enables are checked against data by the unit testbench.
  logic unused_inputs;
  assign unused_inputs = ^{acc_lane_en_i, op_i.va, op_i.vb, op_i.imm, op_i.has_ext,
                           op_i.port_a, op_i.port_b, op_i.port_c};

endmodule

bind pds_vfma pds_vfma_chk u_pds_vfma_chk (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .op_i             (issue.op),
  .mask_addr_i      (mask.addr),
  .coef_addr_i      (coef.addr),
  .vrf_wr_en_i      (vrf_wr.en),
  .vrf_wr_addr_i    (vrf_wr.addr),
  .vrf_wr_lane_en_i (vrf_wr.lane_en),
  .vrf_wr_tag_i     (vrf_wr.tag),
  .fflags_en_i      (fflags.en),
  .fflags_tag_i     (fflags.tag),
  .acc_we_i         (trace.acc_we),
  .acc_idx_i        (trace.acc_idx),
  .acc_lane_en_i    (trace.acc_lane_en),
  .acc_tag_i        (trace.acc_tag),
  .rmode_i          (issue.rmode),
  .fflags_i         (fflags.flags),
  .ctx_rd_i         (ctx_req_i.rd),
  .ctx_wr_i         (ctx_req_i.wr),
  .ctx_clear_i      (ctx_req_i.clear)
);
