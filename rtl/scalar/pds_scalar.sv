// Scalar register file and the S0 and S1 execution slots.
module pds_scalar
  import pds_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  pds_sissue_if.scalar   sissue,
  pds_preg_rd_if.user    guard_s0,
  pds_preg_rd_if.user    sel_s0,
  pds_preg_rd_if.user    guard_s1,
  pds_preg_rd_if.user    sel_s1,
  pds_sreg_rd_if.scalar  rd_ls_rs,
  pds_sreg_rd_if.scalar  rd_ls_rt,
  pds_sreg_rd_if.scalar  rd_fma,
  pds_sreg_rd_if.scalar  rd_alu,
  pds_sreg_wr_if.scalar  wr_ls,
  pds_sreg_wr_if.scalar  wr_alu,
  pds_fflags_if.scalar   fflags_fma,
  pds_fflags_if.scalar   fflags_alu,
  pds_cfg_if.master      cfg_agu,
  pds_cfg_if.master      cfg_dma,
  pds_cfg_if.master      cfg_csr,
  pds_cfg_if.master      cfg_jacc,
  pds_cfg_load_if.target load_fp,
  pds_dmactl_if.core     dma,
  pds_dbg_if.scalar      dbg,
  pds_trace_if.scalar    trace,
  output rmode_e         rmode_o,
  input  logic           active_slot_i,

  // CSR.POP
  input  logic           csr_pop_late_i,     // the row queue was not popped at issue
  output logic           csr_pop_o,
  input  word_t          csr_pop_result_i,
  input  ctx_req_t     ctx_req_i,
  output ctx_row_t     ctx_rdata_o
);

  localparam int unsigned WR_PORTS = 4;
  localparam int unsigned WP_S0    = 0;
  localparam int unsigned WP_S1    = 1;
  localparam int unsigned WP_SLS   = 2;
  localparam int unsigned WP_SALU  = 3;
  localparam int unsigned RM_W     = 3;
  localparam int unsigned FLAGS_W  = $bits(fflags_t);
  localparam int unsigned LAST_W   = 10;
  localparam int unsigned FIELD_RMODE = int'(CFG_FP_RMODE);
  localparam int unsigned FIELD_FLAGS = int'(CFG_FP_FLAGS);

  // Context row 40 holds the FP control group in bits 735:672: the rounding
  // mode field as written in the low three bits, the FP status in bits 35:32.
  // The pending flags follow from bit 768, four bits an entry.
  localparam int unsigned CTX_RMODE_LSB   = CTX_CORE_FP_LSB;
  localparam int unsigned CTX_FLAGS_LSB   = CTX_CORE_FP_LSB + 32;
  localparam int unsigned CTX_PENDING_LSB = CTX_CORE_FP_LSB + 96;

  // CONTEXT REQUESTS
  logic ctx_sreg_wr;
  logic ctx_fp_wr;

  assign ctx_sreg_wr = ctx_req_i.wr && ctx_req_i.row == CTX_ROW_SREG;
  assign ctx_fp_wr   = ctx_req_i.wr && ctx_req_i.row == CTX_ROW_CORE;

  // REGISTER FILE
  // r0 has no storage. Contents are not reset, as the register file is
  // undefined after reset.
  word_t regs_q [1:NUM_SREGS-1];

  logic  [WR_PORTS-1:0] wr_en;
  ridx_t [WR_PORTS-1:0] wr_addr;
  word_t [WR_PORTS-1:0] wr_data;
  tag_t  [WR_PORTS-1:0] wr_tag;

  function automatic word_t read_reg(input word_t regs [1:NUM_SREGS-1], input ridx_t index);
    read_reg = '0;
    for (int unsigned i = 1; i < NUM_SREGS; i++) begin
      read_reg |= (index == ridx_t'(i)) ? regs[i] : '0;
    end
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 1; i < NUM_SREGS; i++) begin
      for (int unsigned port = 0; port < WR_PORTS; port++) begin
        if (wr_en[port] && wr_addr[port] == ridx_t'(i)) begin
          regs_q[i] <= wr_data[port];
        end
      end
      if (ctx_sreg_wr) begin
        regs_q[i] <= ctx_req_i.data[XLEN*i +: XLEN];
      end
    end
  end

  // VECTOR SLOT AND DEBUG READS
  assign rd_ls_rs.data = read_reg(regs_q, rd_ls_rs.addr);
  assign rd_ls_rt.data = read_reg(regs_q, rd_ls_rt.addr);
  assign rd_fma.data   = read_reg(regs_q, rd_fma.addr);
  assign rd_alu.data   = read_reg(regs_q, rd_alu.addr);
  assign dbg.sreg_data = dbg.sreg_req ? read_reg(regs_q, dbg.sreg_addr) : '0;

  // ISSUED OPS
  // Decode passes the syllable's fields by position: rd holds bits 16:12,
  // rs1 bits 11:7, rs2 bits 6:2 and aux bits 1:0, whatever the form. The
  // B, LOOP and CFG forms are taken apart here from those positions.
  sop_t s0;
  /* verilator lint_off UNUSEDSIGNAL */ // S1 never branches, so its PCs and extension flag are not needed
  sop_t s1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s0 = sissue.s0;
  assign s1 = sissue.s1;

  // GUARDS AND SEL PREDICATES
  logic s0_go;
  logic s1_go;

  assign guard_s0.addr = s0.guard.preg;
  assign guard_s1.addr = s1.guard.preg;
  assign sel_s0.addr   = pidx_t'(s0.aux);
  assign sel_s1.addr   = pidx_t'(s1.aux);

  assign s0_go = s0.valid && (guard_s0.data[0] != s0.guard.neg);
  assign s1_go = s1.valid && (guard_s1.data[0] != s1.guard.neg);

  // S0 OP CLASSES
  logic s0_is_alu;
  logic s0_is_mul;
  logic s0_is_branch;
  logic s0_is_loop;
  logic s0_is_cfg_write;

  assign s0_is_alu       = ((s0.op >= S_ADD) && (s0.op <= S_MAX))
                        || (s0.op == S_ADDI)
                        || ((s0.op >= S_ANDI) && (s0.op <= S_LUI));
  assign s0_is_mul       = (s0.op >= S_MUL) && (s0.op <= S_MULHSU);
  assign s0_is_branch    = (s0.op >= S_BEQ) && (s0.op <= S_BGEU);
  assign s0_is_loop      = (s0.op == S_LOOP) || (s0.op == S_LOOPI);
  assign s0_is_cfg_write = (s0.op == S_CFG) || (s0.op == S_CFGI);

  // S0 OPERANDS
  // A B-form syllable holds its two sources in the rd and rs1 positions, and
  // a loop holds its count register in bits 14:10.
  ridx_t s0_count_index;
  ridx_t s0_addr_a;
  ridx_t s0_addr_b;
  word_t s0_a;
  word_t s0_b;

  assign s0_count_index = {s0.rd[2:0], s0.rs1[4:3]};
  assign s0_addr_a      = s0_is_branch ? s0.rd  : (s0_is_loop ? s0_count_index : s0.rs1);
  assign s0_addr_b      = s0_is_branch ? s0.rs1 : s0.rs2;
  assign s0_a           = read_reg(regs_q, s0_addr_a);
  assign s0_b           = read_reg(regs_q, s0_addr_b);

  // S1 OPERANDS
  word_t s1_a;
  word_t s1_b;

  assign s1_a = read_reg(regs_q, s1.rs1);
  assign s1_b = read_reg(regs_q, s1.rs2);

  // ALUS
  word_t s0_alu_result;
  word_t s1_alu_result;

  pds_scalar_alu u_alu_s0 (
    .op_i     (s0.op),
    .a_i      (s0_a),
    .b_i      ((s0.op >= S_ADDI) ? s0.imm : s0_b),
    .pick_a_i (sel_s0.data[0]),
    .result_o (s0_alu_result)
  );

  pds_scalar_alu u_alu_s1 (
    .op_i     (s1.op),
    .a_i      (s1_a),
    .b_i      ((s1.op >= S_ADDI) ? s1.imm : s1_b),
    .pick_a_i (sel_s1.data[0]),
    .result_o (s1_alu_result)
  );

  // MULTIPLIERS
  logic  s0_mul_valid;
  ridx_t s0_mul_rd;
  tag_t  s0_mul_tag;
  word_t s0_mul_result;
  logic  s1_is_mul;
  logic  s1_mul_valid;
  ridx_t s1_mul_rd;
  tag_t  s1_mul_tag;
  word_t s1_mul_result;

  assign s1_is_mul = (s1.op >= S_MUL) && (s1.op <= S_MULHSU);

  pds_scalar_mul u_mul_s0 (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (s0_go && s0_is_mul),
    .kind_i   (s0.op[1:0]),
    .a_i      (s0_a),
    .b_i      (s0_b),
    .rd_i     (s0.rd),
    .tag_i    (s0.tag),
    .valid_o  (s0_mul_valid),
    .rd_o     (s0_mul_rd),
    .tag_o    (s0_mul_tag),
    .result_o (s0_mul_result)
  );

  pds_scalar_mul u_mul_s1 (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (s1_go && s1_is_mul),
    .kind_i   (s1.op[1:0]),
    .a_i      (s1_a),
    .b_i      (s1_b),
    .rd_i     (s1.rd),
    .tag_i    (s1.tag),
    .valid_o  (s1_mul_valid),
    .rd_o     (s1_mul_rd),
    .tag_o    (s1_mul_tag),
    .result_o (s1_mul_result)
  );

  // BRANCHES AND JUMPS
  logic  branch_taken;
  pc_t   branch_offset;
  pc_t   jal_offset;

  always_comb begin
    unique case (s0.op)
      S_BEQ:   branch_taken = (s0_a == s0_b);
      S_BNE:   branch_taken = (s0_a != s0_b);
      S_BLT:   branch_taken = ($signed(s0_a) < $signed(s0_b));
      S_BGE:   branch_taken = ($signed(s0_a) >= $signed(s0_b));
      S_BLTU:  branch_taken = (s0_a < s0_b);
      S_BGEU:  branch_taken = (s0_a >= s0_b);
      default: branch_taken = 1'b0;
    endcase
  end

  assign jal_offset    = s0.has_ext ? s0.imm[PC_W-1:0] : pc_t'($signed({s0.rs1, s0.rs2, s0.aux}));
  assign branch_offset = (s0.op == S_JAL) ? jal_offset : s0.imm[PC_W-1:0];

  assign sissue.br_valid  = s0_go && ((s0_is_branch && branch_taken) || (s0.op == S_JAL) || (s0.op == S_JR));
  assign sissue.br_target = (s0.op == S_JR) ? s0_a[PC_W-1:0] : (s0.pc + branch_offset);

  // LOOP SET-UP
  logic [LAST_W-1:0] loop_last;
  logic [4:0]        loop_count_imm;

  assign loop_last      = {s0.rs1[2:0], s0.rs2, s0.aux};
  assign loop_count_imm = s0_count_index;

  assign sissue.loop_valid = s0_go && s0_is_loop;
  assign sissue.loop_level = s0.rd[4:3];
  assign sissue.loop_start = s0.next_pc;
  assign sissue.loop_end   = s0.pc + pc_t'(loop_last);

  always_comb begin
    if (s0.has_ext) begin
      sissue.loop_count = s0.imm;
    end else if (s0.op == S_LOOPI) begin
      sissue.loop_count = word_t'(loop_count_imm);
    end else begin
      sissue.loop_count = s0_a;
    end
  end

  // KERNEL END AND COMMIT
  assign sissue.done   = s0_go && (s0.op == S_DONE);
  assign sissue.commit = s0_go && (s0.op == S_COMMIT);

  // CONFIGURATION WRITES
  logic       cfg_write;
  word_t      cfg_value;
  logic       fp_rmode_write;
  logic       fp_flags_write;

  assign cfg_write = s0_go && s0_is_cfg_write;
  assign cfg_value = (s0.op == S_CFGI) ? s0.imm : s0_a;

  assign cfg_agu.wr_en    = cfg_write && (s0.rd >= CFG_GRP_AGU0) && (s0.rd < CFG_GRP_DMA);
  assign cfg_agu.wr_group = s0.rd;
  assign cfg_agu.wr_field = s0.rs2;
  assign cfg_agu.wr_data  = cfg_value;
  assign cfg_agu.wr_tag   = s0.tag;
  assign cfg_agu.bundle   = sissue.bundle;

  assign cfg_dma.wr_en    = cfg_write && (s0.rd == CFG_GRP_DMA);
  assign cfg_dma.wr_group = s0.rd;
  assign cfg_dma.wr_field = s0.rs2;
  assign cfg_dma.wr_data  = cfg_value;
  assign cfg_dma.wr_tag   = s0.tag;
  assign cfg_dma.bundle   = sissue.bundle;

  assign cfg_csr.wr_en    = cfg_write && (s0.rd == CFG_GRP_CSR);
  assign cfg_csr.wr_group = s0.rd;
  assign cfg_csr.wr_field = s0.rs2;
  assign cfg_csr.wr_data  = cfg_value;
  assign cfg_csr.wr_tag   = s0.tag;
  assign cfg_csr.bundle   = sissue.bundle;

  assign cfg_jacc.wr_en    = cfg_write && (s0.rd == CFG_GRP_JACC);
  assign cfg_jacc.wr_group = s0.rd;
  assign cfg_jacc.wr_field = s0.rs2;
  assign cfg_jacc.wr_data  = cfg_value;
  assign cfg_jacc.wr_tag   = s0.tag;
  assign cfg_jacc.bundle   = sissue.bundle;

  // A shadow page load of group 0 writes its marked fields as these cfg writes do.
  logic  fp_rmode_load;
  logic  fp_flags_load;
  logic [RM_W-1:0]    fp_rmode_value;
  logic [FLAGS_W-1:0] fp_flags_value;

  assign fp_rmode_load  = load_fp.load[0] && load_fp.field_en[0][FIELD_RMODE];
  assign fp_flags_load  = load_fp.load[0] && load_fp.field_en[0][FIELD_FLAGS];
  assign fp_rmode_write = fp_rmode_load || (cfg_write && (s0.rd == CFG_GRP_FP) && (s0.rs2 == CFG_FP_RMODE));
  assign fp_flags_write = fp_flags_load || (cfg_write && (s0.rd == CFG_GRP_FP) && (s0.rs2 == CFG_FP_FLAGS));
  assign fp_rmode_value = fp_rmode_load ? load_fp.data[0][FIELD_RMODE][RM_W-1:0] : cfg_value[RM_W-1:0];
  assign fp_flags_value = fp_flags_load ? load_fp.data[0][FIELD_FLAGS][FLAGS_W-1:0] : cfg_value[FLAGS_W-1:0];

  // ROUNDING MODE
  // The field keeps the value written and reads it back; codes 5 to 7 act
  // as ties to even on rmode_o.
  logic [RM_W-1:0] rmode_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_req_i.clear) begin
      rmode_q <= RM_RNE;
    end else if (ctx_fp_wr) begin
      rmode_q <= ctx_req_i.data[CTX_RMODE_LSB +: RM_W];
    end else if (fp_rmode_write) begin
      rmode_q <= fp_rmode_value;
    end
  end

  assign rmode_o = (rmode_q > RM_RMM) ? RM_RNE : rmode_e'(rmode_q);

  // FP STATUS
  // Slots report flags a fixed number of cycles after issue, which is early
  // in bundles after a hold, a halt or a stop. Each report waits in the
  // pending entry of the bundles left to its write point and lands when that
  // bundle reaches execute, after the bundle's own cfg write of the field.
  localparam int unsigned FLAG_SOURCES = 1 + ALU_FLAG_SOURCES;
  localparam int unsigned PENDING      = MAX_LAT - 1;

  logic    [FLAG_SOURCES-1:0] report_en;
  fflags_t [FLAG_SOURCES-1:0] report_flags;
  tag_t    [FLAG_SOURCES-1:0] report_tag;
  tag_t    [FLAG_SOURCES-1:0] report_left;

  fflags_t             fpstat_q;
  fflags_t             fpstat_next;
  fflags_t             fpstat_base;
  fflags_t             landing;
  tag_t                landing_tag;
  tag_t                fpstat_tag;
  tag_t                last_tag_q;       // the last bundle that reached execute
  tag_t                now_tag;
  logic                ended_q;          // done has executed, no bundle follows
  logic                flush;
  fflags_t [PENDING:1] pending_q;
  tag_t    [PENDING:1] pending_tag_q;
  fflags_t [PENDING:1] pending_next;
  tag_t    [PENDING:1] pending_tag_next;

  assign now_tag = sissue.bundle ? s0.tag : last_tag_q;

  for (genvar source = 0; source < FLAG_SOURCES; source++) begin : g_report
    if (source == 0) begin : g_fma
      assign report_en[source]    = fflags_fma.en[0];
      assign report_flags[source] = fflags_fma.flags[0];
      assign report_tag[source]   = fflags_fma.tag[0];
      assign report_left[source]  = fflags_fma.point[0] - now_tag;
    end else begin : g_alu
      assign report_en[source]    = fflags_alu.en[source-1];
      assign report_flags[source] = fflags_alu.flags[source-1];
      assign report_tag[source]   = fflags_alu.tag[source-1];
      assign report_left[source]  = fflags_alu.point[source-1] - now_tag;
    end
  end

  // After done no bundle of the kernel follows, so every flag lands at once.
  assign flush = sissue.done || ended_q;

  always_comb begin
    landing          = '0;
    landing_tag      = s0.tag;
    pending_next     = pending_q;
    pending_tag_next = pending_tag_q;

    // shift at each bundle
    if (sissue.bundle) begin
      landing     = pending_q[1];
      landing_tag = pending_tag_q[1];
      for (int unsigned entry = 1; entry < PENDING; entry++) begin
        pending_next[entry]     = pending_q[entry+1];
        pending_tag_next[entry] = pending_tag_q[entry+1];
      end
      pending_next[PENDING] = '0;
    end

    if (flush) begin
      for (int unsigned entry = 1; entry <= PENDING; entry++) begin
        if (pending_next[entry] != '0) begin
          landing     = landing | pending_next[entry];
          landing_tag = pending_tag_next[entry];
        end
      end
      pending_next = '0;
    end

    // new reports
    for (int unsigned source = 0; source < FLAG_SOURCES; source++) begin
      if (report_en[source] && report_flags[source] != '0) begin
        if (flush || report_left[source] == '0) begin
          landing     = landing | report_flags[source];
          landing_tag = report_tag[source];
        end else begin
          for (int unsigned entry = 1; entry <= PENDING; entry++) begin
            if (report_left[source] == tag_t'(entry)) begin
              pending_next[entry]     = pending_next[entry] | report_flags[source];
              pending_tag_next[entry] = report_tag[source];
            end
          end
        end
      end
    end
  end

  assign fpstat_base = fp_flags_write ? fflags_t'(fp_flags_value) : fpstat_q;
  assign fpstat_next = fpstat_base | landing;
  assign fpstat_tag  = fp_flags_write ? s0.tag : landing_tag;

  // A restore or a clear sets the status without a trace write, because the
  // kernel that sees it starts with that status as its own.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_req_i.clear) begin
      fpstat_q  <= '0;
      pending_q <= '0;
      ended_q   <= 1'b0;
    end else if (ctx_fp_wr) begin
      fpstat_q <= fflags_t'(ctx_req_i.data[CTX_FLAGS_LSB +: FLAGS_W]);
      for (int unsigned entry = 1; entry <= PENDING; entry++) begin
        pending_q[entry] <= fflags_t'(ctx_req_i.data[CTX_PENDING_LSB + FLAGS_W*(entry-1) +: FLAGS_W]);
      end
      ended_q <= 1'b0;
    end else begin
      fpstat_q  <= fpstat_next;
      pending_q <= pending_next;
      if (sissue.done) begin
        ended_q <= 1'b1;
      end else if (sissue.bundle) begin
        ended_q <= 1'b0;
      end
    end
  end

  // Tags feed the trace only. The op of a restored entry has no tag in this
  // run, so the entry takes the tag of the bundle it lands with.
  always_ff @(posedge clk_i) begin
    if (ctx_fp_wr) begin
      for (int unsigned entry = 1; entry <= PENDING; entry++) begin
        pending_tag_q[entry] <= now_tag + tag_t'(entry);
      end
    end else begin
      pending_tag_q <= pending_tag_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_tag_q <= '0;
    end else if (sissue.bundle) begin
      last_tag_q <= s0.tag;
    end
  end

  assign trace.fpstat_we  = rst_ni && (fp_flags_write || (fpstat_next != fpstat_q));
  assign trace.fpstat     = fpstat_next;
  assign trace.fpstat_tag = fpstat_tag;

  // CONFIGURATION READS
  word_t cfg_read_value;

  assign cfg_agu.rd_group = s0.rd;
  assign cfg_agu.rd_field = s0.rs2;
  assign cfg_dma.rd_group = s0.rd;
  assign cfg_dma.rd_field = s0.rs2;
  assign cfg_csr.rd_group  = s0.rd;
  assign cfg_csr.rd_field  = s0.rs2;
  assign cfg_jacc.rd_group = s0.rd;
  assign cfg_jacc.rd_field = s0.rs2;

  always_comb begin
    cfg_read_value = '0;
    if (s0.rd == CFG_GRP_FP) begin
      if (s0.rs2 == CFG_FP_RMODE) begin
        cfg_read_value = word_t'(rmode_q);
      end else if (s0.rs2 == CFG_FP_FLAGS) begin
        cfg_read_value = word_t'(fpstat_q);
      end
    end else if (s0.rd == CFG_GRP_KERN) begin
      if (s0.rs2 == '0) begin
        cfg_read_value = word_t'(active_slot_i);
      end
    end else begin
      cfg_read_value = cfg_agu.rd_data | cfg_dma.rd_data | cfg_csr.rd_data | cfg_jacc.rd_data;
    end
  end

  // DMA.GO RESULT PIPELINE
  // The result comes back two cycles after go and is written one cycle
  // later, at the end of c+4.
  localparam int unsigned DMA_STAGES = 3;

  logic  [DMA_STAGES-1:0] dma_valid_q;
  ridx_t [DMA_STAGES-1:0] dma_rd_q;
  tag_t  [DMA_STAGES-1:0] dma_tag_q;
  dma_result_e            dma_result_q;

  assign dma.go         = s0_go && (s0.op == S_DMAGO);
  assign dma.go_channel = s0.aux;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_valid_q <= '0;
    end else begin
      dma_valid_q <= {dma_valid_q[DMA_STAGES-2:0], dma.go};
    end
  end

  always_ff @(posedge clk_i) begin
    dma_rd_q[0]  <= s0.rd;
    dma_tag_q[0] <= s0.tag;
    for (int unsigned stage = 1; stage < DMA_STAGES; stage++) begin
      dma_rd_q[stage]  <= dma_rd_q[stage-1];
      dma_tag_q[stage] <= dma_tag_q[stage-1];
    end
    if (dma_valid_q[DMA_STAGES-2]) begin
      dma_result_q <= dma.result;
    end
  end

  // CSR.POP
  // Decode pops the row queue at issue when the guard is p0 or a CSR scatter
  // of the bundle pops it, and the result is here now. Any other guard is
  // only known now, so the pop is made here and its result is written in
  // the next cycle, while decode holds the next bundle.
  logic  csr_pop_wait_q;
  ridx_t csr_pop_rd_q;
  tag_t  csr_pop_tag_q;

  assign csr_pop_o = s0_go && (s0.op == S_CSRPOP) && csr_pop_late_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      csr_pop_wait_q <= 1'b0;
    end else begin
      csr_pop_wait_q <= csr_pop_o;
    end
  end

  always_ff @(posedge clk_i) begin
    csr_pop_rd_q  <= s0.rd;
    csr_pop_tag_q <= s0.tag;
  end

  // S0 WRITE PORT
  // Decode reserves the port, so at most one of the single-cycle result,
  // the multiplier and the dma.go result writes in a cycle.
  logic  s0_direct_write;
  ridx_t s0_direct_rd;
  word_t s0_direct_data;

  always_comb begin
    s0_direct_write = 1'b0;
    s0_direct_rd    = s0.rd;
    s0_direct_data  = s0_alu_result;
    if (s0_go) begin
      unique case (s0.op)
        S_JAL: begin
          s0_direct_write = 1'b1;
          s0_direct_data  = word_t'(s0.next_pc);
        end
        S_RDCFG: begin
          s0_direct_write = 1'b1;
          s0_direct_rd    = s0.rs1;
          s0_direct_data  = cfg_read_value;
        end
        S_DMAWAIT: begin
          s0_direct_write = 1'b1;
          s0_direct_data  = word_t'(dma.error[s0.aux]);
        end
        S_CSRPOP: begin
          s0_direct_write = !csr_pop_late_i;
          s0_direct_data  = csr_pop_result_i;
        end
        default: begin
          s0_direct_write = s0_is_alu;
        end
      endcase
    end
  end

  always_comb begin
    wr_en[WP_S0]   = 1'b0;
    wr_addr[WP_S0] = s0_direct_rd;
    wr_data[WP_S0] = s0_direct_data;
    wr_tag[WP_S0]  = s0.tag;
    if (dma_valid_q[DMA_STAGES-1]) begin
      wr_en[WP_S0]   = 1'b1;
      wr_addr[WP_S0] = dma_rd_q[DMA_STAGES-1];
      wr_data[WP_S0] = word_t'(dma_result_q);
      wr_tag[WP_S0]  = dma_tag_q[DMA_STAGES-1];
    end else if (s0_mul_valid) begin
      wr_en[WP_S0]   = 1'b1;
      wr_addr[WP_S0] = s0_mul_rd;
      wr_data[WP_S0] = s0_mul_result;
      wr_tag[WP_S0]  = s0_mul_tag;
    end else if (csr_pop_wait_q) begin
      wr_en[WP_S0]   = 1'b1;
      wr_addr[WP_S0] = csr_pop_rd_q;
      wr_data[WP_S0] = csr_pop_result_i;
      wr_tag[WP_S0]  = csr_pop_tag_q;
    end else begin
      wr_en[WP_S0]   = s0_direct_write;
    end
  end

  // S1 WRITE PORT
  logic s1_is_alu;

  assign s1_is_alu = ((s1.op >= S_ADD) && (s1.op <= S_MAX))
                  || (s1.op == S_ADDI)
                  || ((s1.op >= S_ANDI) && (s1.op <= S_LUI));

  always_comb begin
    if (s1_mul_valid) begin
      wr_en[WP_S1]   = 1'b1;
      wr_addr[WP_S1] = s1_mul_rd;
      wr_data[WP_S1] = s1_mul_result;
      wr_tag[WP_S1]  = s1_mul_tag;
    end else begin
      wr_en[WP_S1]   = s1_go && s1_is_alu;
      wr_addr[WP_S1] = s1.rd;
      wr_data[WP_S1] = s1_alu_result;
      wr_tag[WP_S1]  = s1.tag;
    end
  end

  // VECTOR SLOT WRITE PORTS
  assign wr_en[WP_SLS]    = wr_ls.en;
  assign wr_addr[WP_SLS]  = wr_ls.addr;
  assign wr_data[WP_SLS]  = wr_ls.data;
  assign wr_tag[WP_SLS]   = wr_ls.tag;
  assign wr_en[WP_SALU]   = wr_alu.en;
  assign wr_addr[WP_SALU] = wr_alu.addr;
  assign wr_data[WP_SALU] = wr_alu.data;
  assign wr_tag[WP_SALU]  = wr_alu.tag;

  // WRITE TRACE
  assign trace.sreg_we   = rst_ni ? wr_en : '0;
  assign trace.sreg_addr = wr_addr;
  assign trace.sreg_data = wr_data;
  assign trace.sreg_tag  = wr_tag;

  // CONTEXT PORT
  logic     ctx_sreg_rd_q;
  logic     ctx_fp_rd_q;
  ctx_row_t ctx_row;
  ctx_row_t ctx_rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_sreg_rd_q <= 1'b0;
      ctx_fp_rd_q   <= 1'b0;
    end else begin
      ctx_sreg_rd_q <= ctx_req_i.rd && ctx_req_i.row == CTX_ROW_SREG;
      ctx_fp_rd_q   <= ctx_req_i.rd && ctx_req_i.row == CTX_ROW_CORE;
    end
  end

  always_comb begin
    ctx_row = '0;
    if (ctx_sreg_rd_q) begin
      for (int unsigned i = 1; i < NUM_SREGS; i++) begin
        ctx_row[XLEN*i +: XLEN] = regs_q[i];
      end
    end
    if (ctx_fp_rd_q) begin
      ctx_row[CTX_RMODE_LSB +: RM_W]    = rmode_q;
      ctx_row[CTX_FLAGS_LSB +: FLAGS_W] = fpstat_q;
      for (int unsigned entry = 1; entry <= PENDING; entry++) begin
        ctx_row[CTX_PENDING_LSB + FLAGS_W*(entry-1) +: FLAGS_W] = pending_q[entry];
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
