// Vector and predicate register files with their read, write and debug ports.
module pds_vrf
  import pds_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,     // resets the context read-out only, register contents stay undefined
  pds_vrf_rd_if.vrf   rd,
  pds_vrf_wr_if.vrf   wr_ls,
  pds_vrf_wr_if.vrf   wr_fma,
  pds_vrf_wr_if.vrf   wr_alu,
  pds_preg_rd_if.vrf  pr_s0g,
  pds_preg_rd_if.vrf  pr_s0sel,
  pds_preg_rd_if.vrf  pr_s1g,
  pds_preg_rd_if.vrf  pr_s1sel,
  pds_preg_rd_if.vrf  pr_ls,
  pds_preg_rd_if.vrf  pr_fma,
  pds_preg_rd_if.vrf  pr_alu,
  pds_preg_rd_if.vrf  pr_alu_a,
  pds_preg_rd_if.vrf  pr_alu_b,
  pds_preg_wr_if.vrf  pw_alu,
  pds_dbg_if.vrf      dbg,
  input  ctx_req_t     ctx_req_i,
  output ctx_row_t     ctx_rdata_o
);

  localparam int unsigned SLICE_LANES = SLICE_W / 16;
  localparam int unsigned PAIR_ROWS   = NUM_VREGS / 2;

  // Context rows 0 to 15 hold v(2i) in the low half of row i and v(2i+1) in
  // the high half. Row 40 holds p(i) in bits 32i+31:32i, p0 reads zero.
  typedef logic [$clog2(PAIR_ROWS)-1:0] pair_t;

  logic  ctx_vreg_row;
  logic  ctx_preg_row;
  pair_t ctx_pair;

  assign ctx_vreg_row = ctx_ridx_t'(ctx_req_i.row - CTX_ROW_VREG) < ctx_ridx_t'(CTX_ROWS_VREG);
  assign ctx_preg_row = ctx_req_i.row == CTX_ROW_CORE;
  assign ctx_pair     = pair_t'(ctx_req_i.row - CTX_ROW_VREG);

  // VECTOR REGISTERS
  // Each 64-bit slice holds four lanes of every register. Where two ports write
  // one lane (never in a legal program) ALU wins over FMA, and FMA over LS.
  logic [SLICE_W-1:0] slice_q [SLICES][NUM_VREGS];

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    always_ff @(posedge clk_i) begin
      for (int r = 0; r < NUM_VREGS; r++) begin
        for (int l = 0; l < SLICE_LANES; l++) begin
          int unsigned lane;
          lane = s * SLICE_LANES + l;
          if (ctx_req_i.wr && ctx_vreg_row && ctx_pair == pair_t'(r / 2)) begin
            slice_q[s][r][16*l +: 16] <= ctx_req_i.data[VLEN*(r%2) + 16*lane +: 16];
          end else if (wr_alu.en && wr_alu.addr == ridx_t'(r) && wr_alu.lane_en[lane]) begin
            slice_q[s][r][16*l +: 16] <= wr_alu.data[16*lane +: 16];
          end else if (wr_fma.en && wr_fma.addr == ridx_t'(r) && wr_fma.lane_en[lane]) begin
            slice_q[s][r][16*l +: 16] <= wr_fma.data[16*lane +: 16];
          end else if (wr_ls.en && wr_ls.addr == ridx_t'(r) && wr_ls.lane_en[lane]) begin
            slice_q[s][r][16*l +: 16] <= wr_ls.data[16*lane +: 16];
          end
        end
      end
    end

    for (genvar p = 0; p < VRF_RD_PORTS; p++) begin : g_port
      assign rd.data[p][SLICE_W*s +: SLICE_W] = rd.en[p] ? slice_q[s][rd.addr[p]] : '0;
    end
  end

  // PREDICATE REGISTERS
  // p0 has no storage; it reads all ones and drops writes.
  pmask_t preg_q [1:NUM_PREGS-1];

  always_ff @(posedge clk_i) begin
    for (int r = 1; r < NUM_PREGS; r++) begin
      for (int i = 0; i < LANES16; i++) begin
        if (ctx_req_i.wr && ctx_preg_row) begin
          preg_q[r][i] <= ctx_req_i.data[CTX_CORE_PREG_LSB + XLEN*r + i];
        end else if (pw_alu.en && pw_alu.addr == pidx_t'(r) && pw_alu.lane_en[i]) begin
          preg_q[r][i] <= pw_alu.data[i];
        end
      end
    end
  end

  function automatic pmask_t preg_read(input pmask_t regs [1:NUM_PREGS-1], input pidx_t addr);
    preg_read = (addr == '0) ? '1 : '0;
    for (int r = 1; r < NUM_PREGS; r++) begin
      preg_read |= (addr == pidx_t'(r)) ? regs[r] : '0;
    end
  endfunction

  assign pr_s0g.data    = preg_read(preg_q, pr_s0g.addr);
  assign pr_s0sel.data  = preg_read(preg_q, pr_s0sel.addr);
  assign pr_s1g.data    = preg_read(preg_q, pr_s1g.addr);
  assign pr_s1sel.data  = preg_read(preg_q, pr_s1sel.addr);
  assign pr_ls.data     = preg_read(preg_q, pr_ls.addr);
  assign pr_fma.data    = preg_read(preg_q, pr_fma.addr);
  assign pr_alu.data    = preg_read(preg_q, pr_alu.addr);
  assign pr_alu_a.data  = preg_read(preg_q, pr_alu_a.addr);
  assign pr_alu_b.data  = preg_read(preg_q, pr_alu_b.addr);

  // DEBUG READS
  logic [SLICE_W-1:0] dbg_slice;

  assign dbg_slice      = slice_q[dbg.vreg_word[3:1]][dbg.vreg_addr];
  assign dbg.vreg_data  = dbg.vreg_req ? dbg_slice[32*dbg.vreg_word[0] +: 32] : '0;
  assign dbg.preg_data  = preg_read(preg_q, dbg.preg_addr);

  // CONTEXT PORT
  // A read picks the register pair in the cycle after rd and is driven from
  // ctx_rdata_q in the next one.
  logic     ctx_vreg_rd_q;
  logic     ctx_preg_rd_q;
  pair_t    ctx_pair_q;
  ctx_row_t ctx_row;
  ctx_row_t ctx_rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_vreg_rd_q <= 1'b0;
      ctx_preg_rd_q <= 1'b0;
    end else begin
      ctx_vreg_rd_q <= ctx_req_i.rd && ctx_vreg_row;
      ctx_preg_rd_q <= ctx_req_i.rd && ctx_preg_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_req_i.rd) begin
      ctx_pair_q <= ctx_pair;
    end
  end

  always_comb begin
    ctx_row = '0;
    if (ctx_vreg_rd_q) begin
      for (int s = 0; s < SLICES; s++) begin
        ctx_row[SLICE_W*s +: SLICE_W]        = slice_q[s][{ctx_pair_q, 1'b0}];
        ctx_row[VLEN + SLICE_W*s +: SLICE_W] = slice_q[s][{ctx_pair_q, 1'b1}];
      end
    end
    if (ctx_preg_rd_q) begin
      for (int r = 1; r < NUM_PREGS; r++) begin
        ctx_row[CTX_CORE_PREG_LSB + XLEN*r +: LANES16] = preg_q[r];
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

  // Registers are undefined at a fresh start, so clear has nothing to do here.
  logic unused_ctx_clear;

  assign unused_ctx_clear = ctx_req_i.clear;

endmodule
