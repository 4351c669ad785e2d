// Context rows of the vector, predicate and scalar registers and of the FP control group.
module tb_pds_regs;
  import pds_pkg::*;

  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned RMODE_LSB   = CTX_CORE_FP_LSB;        // rounding mode field, 3 bits
  localparam int unsigned FLAGS_LSB   = CTX_CORE_FP_LSB + 32;   // FP status, 4 bits
  localparam int unsigned PENDING_LSB = CTX_CORE_FP_LSB + 96;   // pending flags, 15 entries of 4 bits
  localparam int unsigned PENDING_W   = 4 * (MAX_LAT - 1);
  localparam int unsigned ROW_SREG    = int'(CTX_ROW_SREG);
  localparam int unsigned ROW_CORE    = int'(CTX_ROW_CORE);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // VECTOR AND PREDICATE REGISTERS
  pds_vrf_rd_if  vrf_rd ();
  pds_vrf_wr_if  wr_ls ();
  pds_vrf_wr_if  wr_fma ();
  pds_vrf_wr_if  wr_alu ();
  pds_preg_rd_if pr_s0g ();
  pds_preg_rd_if pr_s0sel ();
  pds_preg_rd_if pr_s1g ();
  pds_preg_rd_if pr_s1sel ();
  pds_preg_rd_if pr_ls ();
  pds_preg_rd_if pr_fma ();
  pds_preg_rd_if pr_alu ();
  pds_preg_rd_if pr_alu_a ();
  pds_preg_rd_if pr_alu_b ();
  pds_preg_wr_if pw_alu ();
  pds_dbg_if     dbg ();
  ctx_req_t      ctx_req;
  ctx_row_t      vrf_rdata;
  ctx_row_t      scalar_rdata;

  pds_vrf u_vrf (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .rd          (vrf_rd.vrf),
    .wr_ls       (wr_ls.vrf),
    .wr_fma      (wr_fma.vrf),
    .wr_alu      (wr_alu.vrf),
    .pr_s0g      (pr_s0g.vrf),
    .pr_s0sel    (pr_s0sel.vrf),
    .pr_s1g      (pr_s1g.vrf),
    .pr_s1sel    (pr_s1sel.vrf),
    .pr_ls       (pr_ls.vrf),
    .pr_fma      (pr_fma.vrf),
    .pr_alu      (pr_alu.vrf),
    .pr_alu_a    (pr_alu_a.vrf),
    .pr_alu_b    (pr_alu_b.vrf),
    .pw_alu      (pw_alu.vrf),
    .dbg         (dbg.vrf),
    .ctx_req_i   (ctx_req),
    .ctx_rdata_o (vrf_rdata)
  );

  // SCALAR REGISTERS AND FP CONTROL
  pds_sissue_if  sissue ();
  pds_preg_rd_if guard_s0 ();
  pds_preg_rd_if sel_s0 ();
  pds_preg_rd_if guard_s1 ();
  pds_preg_rd_if sel_s1 ();
  pds_sreg_rd_if rd_ls_rs ();
  pds_sreg_rd_if rd_ls_rt ();
  pds_sreg_rd_if rd_fma ();
  pds_sreg_rd_if rd_alu ();
  pds_sreg_wr_if swr_ls ();
  pds_sreg_wr_if swr_alu ();
  pds_fflags_if  fflags_fma ();
  pds_fflags_if #(.SOURCES(ALU_FLAG_SOURCES)) fflags_alu ();
  pds_cfg_if     cfg_agu ();
  pds_cfg_if     cfg_dma ();
  pds_cfg_if     cfg_csr ();
  pds_cfg_if     cfg_jacc ();
  pds_cfg_load_if #(
    .GROUPS (1),
    .FIELDS (2)
  ) load_fp ();
  pds_dmactl_if  dmactl ();
  pds_trace_if   trace ();
  rmode_e        rmode;
  logic          csr_pop;

  pds_scalar u_scalar (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .sissue           (sissue.scalar),
    .guard_s0         (guard_s0.user),
    .sel_s0           (sel_s0.user),
    .guard_s1         (guard_s1.user),
    .sel_s1           (sel_s1.user),
    .rd_ls_rs         (rd_ls_rs.scalar),
    .rd_ls_rt         (rd_ls_rt.scalar),
    .rd_fma           (rd_fma.scalar),
    .rd_alu           (rd_alu.scalar),
    .wr_ls            (swr_ls.scalar),
    .wr_alu           (swr_alu.scalar),
    .fflags_fma       (fflags_fma.scalar),
    .fflags_alu       (fflags_alu.scalar),
    .cfg_agu          (cfg_agu.master),
    .cfg_dma          (cfg_dma.master),
    .cfg_csr          (cfg_csr.master),
    .cfg_jacc         (cfg_jacc.master),
    .load_fp          (load_fp.target),
    .dma              (dmactl.core),
    .dbg              (dbg.scalar),
    .trace            (trace.scalar),
    .active_slot_i    (1'b0),
    .rmode_o          (rmode),
    .csr_pop_late_i   (1'b0),
    .csr_pop_o        (csr_pop),
    .csr_pop_result_i ('0),
    .ctx_req_i        (ctx_req),
    .ctx_rdata_o      (scalar_rdata)
  );

  assign guard_s0.data     = '1;
  assign sel_s0.data       = '1;
  assign guard_s1.data     = '1;
  assign sel_s1.data       = '1;
  assign cfg_agu.rd_data   = '0;
  assign cfg_dma.rd_data   = '0;
  assign cfg_csr.rd_data   = '0;
  assign cfg_jacc.rd_data  = '0;
  assign dmactl.result_valid = 1'b0;
  assign dmactl.result     = DMA_OK;
  assign dmactl.busy       = '0;
  assign dmactl.error      = '0;

  // REFERENCE STATE
  vreg_t       vshadow [NUM_VREGS];
  pmask_t      pshadow [NUM_PREGS];
  word_t       sshadow [NUM_SREGS];
  logic [2:0]  rm_shadow;
  fflags_t     fs_shadow;
  logic [PENDING_W-1:0] pending_shadow;   // no bundle issues here, so restored entries stay

  int unsigned errors;
  int unsigned checks;
  logic [31:0] rng_state;

  function automatic logic [31:0] draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic vreg_t draw_vreg();
    vreg_t value;
    for (int w = 0; w < VLEN / 32; w++) value[32*w +: 32] = draw();
    return value;
  endfunction

  function automatic ctx_row_t draw_row();
    ctx_row_t value;
    for (int w = 0; w < CTX_ROW_W / 32; w++) value[32*w +: 32] = draw();
    return value;
  endfunction

  function automatic void mismatch(string what, logic [CTX_ROW_W-1:0] seen, logic [CTX_ROW_W-1:0] want);
    errors++;
    if (errors <= MAX_REPORTS) $display("MISMATCH %s: seen %h want %h", what, seen, want);
  endfunction

  // EXPECTED ROWS
  // Each unit's part of a row, zero in every bit it does not own.
  function automatic ctx_row_t vrf_row(int unsigned row);
    ctx_row_t value;
    value = '0;
    if (row < CTX_ROWS_VREG) begin
      value = {vshadow[2*row + 1], vshadow[2*row]};
    end else if (row == ROW_CORE) begin
      for (int i = 1; i < NUM_PREGS; i++) value[32*i +: 32] = pshadow[i];
    end
    return value;
  endfunction

  function automatic ctx_row_t scalar_row(int unsigned row);
    ctx_row_t value;
    value = '0;
    if (row == ROW_SREG) begin
      for (int i = 1; i < NUM_SREGS; i++) value[32*i +: 32] = sshadow[i];
    end else if (row == ROW_CORE) begin
      value[RMODE_LSB +: 3] = rm_shadow;
      value[FLAGS_LSB +: 4] = fs_shadow;
      value[PENDING_LSB +: PENDING_W] = pending_shadow;
    end
    return value;
  endfunction

  // The state a restored row leaves, as the row table gives it.
  function automatic void take_row(int unsigned row, ctx_row_t value);
    if (row < CTX_ROWS_VREG) begin
      vshadow[2*row]     = value[VLEN-1:0];
      vshadow[2*row + 1] = value[CTX_ROW_W-1:VLEN];
    end else if (row == ROW_SREG) begin
      for (int i = 1; i < NUM_SREGS; i++) sshadow[i] = value[32*i +: 32];
    end else if (row == ROW_CORE) begin
      for (int i = 1; i < NUM_PREGS; i++) pshadow[i] = value[32*i +: 32];
      rm_shadow = value[RMODE_LSB +: 3];
      fs_shadow = value[FLAGS_LSB +: 4];
      pending_shadow = value[PENDING_LSB +: PENDING_W];
    end
  endfunction

  // ROW DATA OUTSIDE READS
  logic [CTX_RD_LAT-1:0] rd_history;

  always @(posedge clk) begin
    rd_history <= {rd_history[CTX_RD_LAT-2:0], ctx_req.rd};
  end

  always @(negedge clk) begin
    if (rst_n && !rd_history[CTX_RD_LAT-1]) begin
      if (vrf_rdata !== '0) mismatch("VRF row data outside a read", vrf_rdata, '0);
      if (scalar_rdata !== '0) mismatch("scalar row data outside a read", scalar_rdata, '0);
    end
  end

  // DRIVERS
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic idle_ports();
    wr_ls.en       = 1'b0;
    wr_fma.en      = 1'b0;
    wr_alu.en      = 1'b0;
    pw_alu.en      = 1'b0;
    swr_ls.en      = 1'b0;
    swr_alu.en     = 1'b0;
    fflags_fma.en  = 1'b0;
    fflags_alu.en  = '0;
    load_fp.load   = '0;
    sissue.bundle  = 1'b0;
    sissue.s0      = '0;
    sissue.s1      = '0;
    ctx_req        = '0;
  endtask

  task automatic vrf_write(int unsigned r, vreg_t data, pmask_t lanes);
    int unsigned port;
    port = draw() % 3;
    case (port)
      0: begin
        wr_ls.en      = 1'b1;
        wr_ls.addr    = ridx_t'(r);
        wr_ls.data    = data;
        wr_ls.lane_en = lanes;
      end
      1: begin
        wr_fma.en      = 1'b1;
        wr_fma.addr    = ridx_t'(r);
        wr_fma.data    = data;
        wr_fma.lane_en = lanes;
      end
      default: begin
        wr_alu.en      = 1'b1;
        wr_alu.addr    = ridx_t'(r);
        wr_alu.data    = data;
        wr_alu.lane_en = lanes;
      end
    endcase
    for (int lane = 0; lane < LANES16; lane++) begin
      if (lanes[lane]) vshadow[r][16*lane +: 16] = data[16*lane +: 16];
    end
    next_cycle();
    idle_ports();
  endtask

  task automatic preg_write(int unsigned r, pmask_t data, pmask_t lanes);
    pw_alu.en      = 1'b1;
    pw_alu.addr    = pidx_t'(r);
    pw_alu.data    = data;
    pw_alu.lane_en = lanes;
    if (r != 0) pshadow[r] = (pshadow[r] & ~lanes) | (data & lanes);
    next_cycle();
    idle_ports();
  endtask

  task automatic sreg_write(int unsigned r, word_t data);
    if (draw() % 2 == 0) begin
      swr_ls.en   = 1'b1;
      swr_ls.addr = ridx_t'(r);
      swr_ls.data = data;
    end else begin
      swr_alu.en   = 1'b1;
      swr_alu.addr = ridx_t'(r);
      swr_alu.data = data;
    end
    if (r != 0) sshadow[r] = data;
    next_cycle();
    idle_ports();
  endtask

  // Rounding mode from a page load, FP status from sticky flag reports.
  task automatic fp_write(logic [2:0] rm, fflags_t flags);
    load_fp.load        = 1'b1;
    load_fp.field_en[0] = 2'b01;
    load_fp.data[0][0]  = word_t'(rm);
    rm_shadow           = rm;
    next_cycle();
    idle_ports();
    // No bundle issues here, so a report whose write point is tag 0 lands at once.
    fflags_fma.en    = 1'b1;
    fflags_fma.flags = flags;
    fflags_fma.tag   = '0;
    fflags_fma.point = '0;
    fs_shadow        = fs_shadow | flags;
    next_cycle();
    idle_ports();
  endtask

  task automatic fill(pmask_t lanes);
    for (int r = 0; r < NUM_VREGS; r++) vrf_write(r, draw_vreg(), lanes);
    for (int r = 1; r < NUM_PREGS; r++) preg_write(r, draw(), lanes);
    for (int r = 1; r < NUM_SREGS; r++) sreg_write(r, draw());
    fp_write(3'(draw()), fflags_t'(draw()));
  endtask

  // CONTEXT REQUESTS
  task automatic ctx_read(int unsigned row, output ctx_row_t vrf_part, output ctx_row_t scalar_part);
    ctx_req     = '0;
    ctx_req.rd  = 1'b1;
    ctx_req.row = ctx_ridx_t'(row);
    next_cycle();
    ctx_req = '0;
    next_cycle();
    vrf_part    = vrf_rdata;
    scalar_part = scalar_rdata;
  endtask

  task automatic ctx_write(int unsigned row, ctx_row_t data);
    ctx_req      = '0;
    ctx_req.wr   = 1'b1;
    ctx_req.row  = ctx_ridx_t'(row);
    ctx_req.data = data;
    #1;
    if (trace.fpstat_we !== 1'b0) mismatch("FP status trace write at a restore", 1024'(trace.fpstat_we), '0);
    next_cycle();
    ctx_req = '0;
    if (trace.fpstat_we !== 1'b0) mismatch("FP status trace write after a restore", 1024'(trace.fpstat_we), '0);
  endtask

  task automatic ctx_clear();
    ctx_req       = '0;
    ctx_req.clear = 1'b1;
    next_cycle();
    ctx_req = '0;
    if (trace.fpstat_we !== 1'b0) mismatch("FP status trace write after a clear", 1024'(trace.fpstat_we), '0);
    rm_shadow = RM_RNE;
    fs_shadow = '0;
    pending_shadow = '0;
  endtask

  // SAVE AND CHECK EVERY ROW
  ctx_row_t saved [CTX_IMAGE_ROWS];

  task automatic save_all(string phase);
    ctx_row_t vrf_part;
    ctx_row_t scalar_part;
    for (int unsigned row = 0; row < CTX_IMAGE_ROWS; row++) begin
      ctx_read(row, vrf_part, scalar_part);
      checks++;
      if (vrf_part !== vrf_row(row)) begin
        mismatch($sformatf("%s: VRF part of row %0d", phase, row), vrf_part, vrf_row(row));
      end
      if (scalar_part !== scalar_row(row)) begin
        mismatch($sformatf("%s: scalar part of row %0d", phase, row), scalar_part, scalar_row(row));
      end
      saved[row] = vrf_part | scalar_part;
    end
  endtask

  // Rows go back in an order other than the save order.
  task automatic restore_all(ctx_row_t image [CTX_IMAGE_ROWS]);
    for (int unsigned k = 0; k < CTX_IMAGE_ROWS; k++) begin
      int unsigned row;
      row = CTX_IMAGE_ROWS - 1 - k;
      ctx_write(row, image[row]);
      take_row(row, image[row]);
    end
    repeat (4) next_cycle();
  endtask

  // READ BACK THROUGH THE REGISTER PORTS
  task automatic cfg_read(logic [4:0] field, output word_t value);
    // rdcfg into r0, so no register changes
    sissue.s0       = '0;
    sissue.s0.valid = 1'b1;
    sissue.s0.op    = S_RDCFG;
    sissue.s0.rd    = CFG_GRP_FP;
    sissue.s0.rs2   = field;
    sissue.s0.rs1   = '0;
    #1;
    value = trace.sreg_data[0];
    if (trace.sreg_we[0] !== 1'b1) mismatch("rdcfg write", 1024'(trace.sreg_we), 1024'(1));
    next_cycle();
    idle_ports();
  endtask

  task automatic check_state(string phase);
    word_t value;
    for (int r = 0; r < NUM_VREGS; r++) begin
      int unsigned port;
      int unsigned word;
      port = r % VRF_RD_PORTS;
      word = draw() % (VLEN / 32);
      vrf_rd.en         = '0;
      vrf_rd.en[port]   = 1'b1;
      vrf_rd.addr[port] = ridx_t'(r);
      dbg.vreg_req      = 1'b1;
      dbg.vreg_addr     = ridx_t'(r);
      dbg.vreg_word     = 4'(word);
      #1;
      checks++;
      if (vrf_rd.data[port] !== vshadow[r]) begin
        mismatch($sformatf("%s: v%0d", phase, r), 1024'(vrf_rd.data[port]), 1024'(vshadow[r]));
      end
      if (dbg.vreg_data !== vshadow[r][32*word +: 32]) begin
        mismatch($sformatf("%s: debug read of v%0d word %0d", phase, r, word), 1024'(dbg.vreg_data),
                 1024'(vshadow[r][32*word +: 32]));
      end
    end
    vrf_rd.en    = '0;
    dbg.vreg_req = 1'b0;
    for (int r = 1; r < NUM_PREGS; r++) begin
      pr_ls.addr    = pidx_t'(r);
      pr_alu_b.addr = pidx_t'(r);
      dbg.preg_addr = pidx_t'(r);
      #1;
      checks++;
      if (pr_ls.data !== pshadow[r] || pr_alu_b.data !== pshadow[r] || dbg.preg_data !== pshadow[r]) begin
        mismatch($sformatf("%s: p%0d", phase, r), 1024'({pr_ls.data, pr_alu_b.data, dbg.preg_data}),
                 1024'({3{pshadow[r]}}));
      end
    end
    for (int r = 0; r < NUM_SREGS; r++) begin
      word_t want;
      want = (r == 0) ? '0 : sshadow[r];
      rd_ls_rs.addr = ridx_t'(r);
      dbg.sreg_req  = 1'b1;
      dbg.sreg_addr = ridx_t'(r);
      #1;
      checks++;
      if (rd_ls_rs.data !== want || dbg.sreg_data !== want) begin
        mismatch($sformatf("%s: r%0d", phase, r), 1024'({rd_ls_rs.data, dbg.sreg_data}), 1024'({2{want}}));
      end
    end
    dbg.sreg_req = 1'b0;
    next_cycle();
    cfg_read(CFG_FP_RMODE, value);
    checks++;
    if (value !== word_t'(rm_shadow)) begin
      mismatch($sformatf("%s: rounding mode field", phase), 1024'(value), 1024'(rm_shadow));
    end
    if (rmode !== ((rm_shadow > 3'(RM_RMM)) ? RM_RNE : rmode_e'(rm_shadow))) begin
      mismatch($sformatf("%s: rounding mode in use", phase), 1024'(rmode), 1024'(rm_shadow));
    end
    cfg_read(CFG_FP_FLAGS, value);
    checks++;
    if (value !== word_t'(fs_shadow)) mismatch($sformatf("%s: FP status", phase), 1024'(value), 1024'(fs_shadow));
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    ctx_row_t    image [CTX_IMAGE_ROWS];
    vreg_t       keep_v [NUM_VREGS];
    pmask_t      keep_p [NUM_PREGS];
    word_t       keep_s [NUM_SREGS];

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state  = 32'h5EED_0000 ^ (seed * 32'h9E37_79B1);
    errors     = 0;
    checks     = 0;
    rd_history = '0;
    vrf_rd.en  = '0;
    vrf_rd.addr = '0;
    dbg.sreg_req  = 1'b0;
    dbg.sreg_addr = '0;
    dbg.vreg_req  = 1'b0;
    dbg.vreg_addr = '0;
    dbg.vreg_word = '0;
    dbg.preg_addr = '0;
    pr_s0g.addr = '0;
    pr_s0sel.addr = '0;
    pr_s1g.addr = '0;
    pr_s1sel.addr = '0;
    pr_ls.addr = '0;
    pr_fma.addr = '0;
    pr_alu.addr = '0;
    pr_alu_a.addr = '0;
    pr_alu_b.addr = '0;
    rd_ls_rs.addr = '0;
    rd_ls_rt.addr = '0;
    rd_fma.addr = '0;
    rd_alu.addr = '0;
    load_fp.field_en = '0;
    load_fp.data = '0;
    wr_ls.tag = '0;
    wr_fma.tag = '0;
    wr_alu.tag = '0;
    pw_alu.tag = '0;
    swr_ls.tag = '0;
    swr_alu.tag = '0;
    fflags_fma.tag = '0;
    fflags_alu.tag = '0;
    fflags_alu.flags = '0;
    idle_ports();
    rst_n = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    rm_shadow = RM_RNE;
    fs_shadow = '0;
    pending_shadow = '0;
    next_cycle();

    // save a full state, disturb it, restore it
    fill('1);
    check_state("filled");
    save_all("save");
    image = saved;
    keep_v = vshadow;
    keep_p = pshadow;
    keep_s = sshadow;
    fill(pmask_t'(draw()));
    fill('1);
    restore_all(image);
    if (vshadow != keep_v || pshadow != keep_p || sshadow != keep_s) begin
      mismatch("reference state after the restore", '0, '0);
    end
    check_state("restored");
    save_all("saved again");

    // an image that was never saved, with every unowned bit set at random
    for (int k = 0; k < 4; k++) begin
      for (int unsigned row = 0; row < CTX_IMAGE_ROWS; row++) image[row] = draw_row();
      restore_all(image);
      check_state($sformatf("written image %0d", k));
      save_all($sformatf("written image %0d saved", k));
      fill(pmask_t'(draw()));
    end

    // a fresh start resets the FP control group, the register files keep no reset value
    fp_write(3'(draw() | 1), fflags_t'(draw() | 1));
    ctx_clear();
    next_cycle();
    check_state("cleared");

    $display("tb_pds_regs checks %0d errors %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
