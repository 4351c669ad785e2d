// Vector-file testbench for pds_vfma, one stimulus and one expected record per cycle.
module tb_pds_vfma;
  import pds_pkg::*;

  localparam int unsigned MAX_RECORDS = 65536;
  localparam int unsigned STIM_W      = 1660;
  localparam int unsigned EXPECT_W    = 1876;
  localparam int unsigned MAX_REPORTS = 20;

  typedef struct packed {
    logic [3:0]   kind;
    logic [7:0]   op;
    logic [3:0]   pred;
    logic [7:0]   vd;
    logic [7:0]   vb;
    logic [3:0]   sub;
    logic [3:0]   rmode;
    logic [3:0]   port_a;
    logic [3:0]   port_b;
    logic [3:0]   port_c;
    logic [7:0]   tag;
    logic [31:0]  mask;
    logic [31:0]  coef;
    logic [511:0] va;
    logic [511:0] vb_data;
    logic [511:0] vc_data;
  } stim_t;

  typedef struct packed {
    logic [3:0]    wr_en;
    logic [31:0]   lane_en;
    logic [511:0]  data;
    logic [3:0]    ff_en;
    logic [3:0]    flags;
    logic [3:0]    acc_we;
    logic [3:0]    acc_idx;
    logic [31:0]   acc_lane_en;
    logic [1279:0] acc_data;
  } expect_t;

  localparam logic [3:0] KIND_OP        = 4'h1;
  localparam logic [3:0] KIND_CTX_RD    = 4'h2;
  localparam logic [3:0] KIND_CTX_WR    = 4'h3;
  localparam logic [3:0] KIND_CTX_CLEAR = 4'h4;
  localparam logic [3:0] KIND_END       = 4'hF;

  logic [STIM_W-1:0]   stim_mem   [MAX_RECORDS];
  logic [EXPECT_W-1:0] expect_mem [MAX_RECORDS];

  // DUT
  logic clk;
  logic rst_n;

  pds_vissue_if  issue ();
  pds_vrf_rd_if  vrf_rd ();
  pds_preg_rd_if mask ();
  pds_sreg_rd_if coef ();
  pds_vrf_wr_if  vrf_wr ();
  pds_fflags_if  fflags ();
  pds_trace_if   trace ();
  ctx_req_t      ctx_req;
  ctx_row_t      ctx_rdata;

  pds_vfma u_dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .issue  (issue),
    .vrf_rd (vrf_rd),
    .mask   (mask),
    .coef   (coef),
    .vrf_wr (vrf_wr),
    .fflags (fflags),
    .trace  (trace),
    .ctx_req_i   (ctx_req),
    .ctx_rdata_o (ctx_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REGISTER-READ RESPONSES
  // A wrong predicate or scalar address returns the complement, so it cannot go unnoticed.
  stim_t current;

  assign mask.data = (mask.addr == pidx_t'(current.pred)) ? current.mask : ~current.mask;
  assign coef.data = (coef.addr == ridx_t'(current.vd)) ? current.coef : ~current.coef;

  // CHECKS
  int unsigned errors;
  int unsigned checked_writes;
  int unsigned checked_flags;
  int unsigned checked_acc;

  function automatic stim_t stim_at(int unsigned index);
    return stim_t'(stim_mem[index]);
  endfunction

  function automatic void report(string what, int unsigned index, logic [1279:0] got, logic [1279:0] want);
    stim_t stim;
    stim = stim_at(index);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("MISMATCH %s record %0d op 0x%02h: got %0h want %0h", what, index,
               stim.op, got, want);
    end
  endfunction

  task automatic check_record(int unsigned index, logic live);
    stim_t   stim;
    expect_t want;
    pmask_t  lane_en;
    stim = live ? stim_t'(stim_mem[index]) : '0;
    want = live && stim.kind == KIND_OP ? expect_t'(expect_mem[index]) : '0;

    if (vrf_wr.en !== want.wr_en[0]) begin
      report("vrf_wr.en", index, 1280'(vrf_wr.en), 1280'(want.wr_en[0]));
    end else if (vrf_wr.en) begin
      checked_writes++;
      lane_en = want.lane_en;
      if (vrf_wr.addr !== ridx_t'(stim.vd) || vrf_wr.tag !== stim.tag) begin
        report("vrf_wr.addr/tag", index, 1280'({vrf_wr.addr, vrf_wr.tag}), 1280'({stim.vd[4:0], stim.tag}));
      end
      if (vrf_wr.lane_en !== lane_en) begin
        report("vrf_wr.lane_en", index, 1280'(vrf_wr.lane_en), 1280'(lane_en));
      end
      for (int lane = 0; lane < LANES16; lane++) begin
        if (lane_en[lane] && vrf_wr.data[16*lane +: 16] !== want.data[16*lane +: 16]) begin
          report($sformatf("vrf_wr.data lane %0d", lane), index,
                 1280'(vrf_wr.data[16*lane +: 16]), 1280'(want.data[16*lane +: 16]));
        end
      end
    end

    if (fflags.en !== want.ff_en[0]) begin
      report("fflags.en", index, 1280'(fflags.en), 1280'(want.ff_en[0]));
    end else if (fflags.en) begin
      checked_flags++;
      if (fflags.flags !== want.flags || fflags.tag !== stim.tag) begin
        report("fflags", index, 1280'({fflags.flags, fflags.tag}), 1280'({want.flags, stim.tag}));
      end
    end

    if (trace.acc_we !== want.acc_we[0]) begin
      report("trace.acc_we", index, 1280'(trace.acc_we), 1280'(want.acc_we[0]));
    end else if (trace.acc_we) begin
      checked_acc++;
      if (trace.acc_idx !== want.acc_idx[0] || trace.acc_lane_en !== want.acc_lane_en
          || trace.acc_tag !== stim.tag) begin
        report("trace.acc idx/lanes/tag", index, 1280'({trace.acc_idx, trace.acc_lane_en, trace.acc_tag}),
               1280'({want.acc_idx[0], want.acc_lane_en, stim.tag}));
      end
      if (trace.acc_data !== want.acc_data) begin
        report("trace.acc_data", index, trace.acc_data, want.acc_data);
      end
    end
  endtask

  // CONTEXT ROW READS
  // A row read in cycle k is on ctx_rdata in cycle k + 2, and the port drives
  // zeros in every other cycle.
  int unsigned checked_rows;
  logic        row_due   [CTX_RD_LAT];
  ctx_row_t    row_want  [CTX_RD_LAT];
  int unsigned row_index [CTX_RD_LAT];

  task automatic check_ctx_row();
    expect_t want;
    if (row_due[CTX_RD_LAT-1]) begin
      checked_rows++;
      if (ctx_rdata !== row_want[CTX_RD_LAT-1]) begin
        report("ctx_rdata", row_index[CTX_RD_LAT-1], 1280'(ctx_rdata), 1280'(row_want[CTX_RD_LAT-1]));
      end
    end else if (ctx_rdata !== '0) begin
      report("ctx_rdata outside a read", cycle, 1280'(ctx_rdata), '0);
    end
    for (int k = CTX_RD_LAT - 1; k > 0; k--) begin
      row_due[k]   = row_due[k-1];
      row_want[k]  = row_want[k-1];
      row_index[k] = row_index[k-1];
    end
    row_due[0] = 1'b0;
    if (cycle < records && stim_at(cycle).kind == KIND_CTX_RD) begin
      want         = expect_t'(expect_mem[cycle]);
      row_due[0]   = 1'b1;
      row_want[0]  = want.acc_data[CTX_ROW_W-1:0];
      row_index[0] = cycle;
    end
  endtask

  // DRIVER
  task automatic drive(stim_t stim);
    vop_t op;
    op         = '0;
    op.valid   = (stim.kind == KIND_OP);
    op.op      = opcode_t'(stim.op);
    op.pred    = pidx_t'(stim.pred);
    op.vd      = ridx_t'(stim.vd);
    op.va      = ridx_t'($urandom);
    op.vb      = ridx_t'(stim.vb);
    op.sub     = stim.sub[2:0];
    op.imm     = $urandom;
    op.port_a  = vport_t'(stim.port_a);
    op.port_b  = vport_t'(stim.port_b);
    op.port_c  = vport_t'(stim.port_c);
    op.tag     = stim.tag;
    current    = stim;
    ctx_req       <= '0;
    ctx_req.rd    <= (stim.kind == KIND_CTX_RD);
    ctx_req.wr    <= (stim.kind == KIND_CTX_WR);
    ctx_req.clear <= (stim.kind == KIND_CTX_CLEAR);
    ctx_req.row   <= ctx_ridx_t'(stim.vd);
    ctx_req.data  <= {stim.vb_data, stim.va};
    issue.op    <= op;
    issue.rmode <= rmode_e'(stim.rmode[2:0]);
    for (int port = 0; port < VRF_RD_PORTS; port++) begin
      vrf_rd.data[port] <= {16{$urandom}};
    end
    if (stim.port_a < 4'(VRF_RD_PORTS)) vrf_rd.data[stim.port_a] <= stim.va;
    if (stim.port_b < 4'(VRF_RD_PORTS)) vrf_rd.data[stim.port_b] <= stim.vb_data;
    if (stim.port_c < 4'(VRF_RD_PORTS)) vrf_rd.data[stim.port_c] <= stim.vc_data;
  endtask

  string       vector_dir;
  int unsigned records;
  int unsigned cycle;
  stim_t       idle;

  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $display("FAIL no +vectors=DIR given");
      $finish;
    end
    $readmemh({vector_dir, "/stim.hex"}, stim_mem);
    $readmemh({vector_dir, "/expect.hex"}, expect_mem);

    records = 0;
    while (records < MAX_RECORDS && stim_at(records).kind !== KIND_END) begin
      records++;
    end
    if (records == MAX_RECORDS || records == 0) begin
      $display("FAIL stimulus has no end record or no records");
      $finish;
    end

    errors         = 0;
    checked_writes = 0;
    checked_flags  = 0;
    checked_acc    = 0;
    checked_rows   = 0;
    row_due        = '{default: 1'b0};
    idle           = '0;
    rst_n          = 1'b0;
    drive(idle);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // The op driven in cycle k writes in cycle k + 5, where it is checked before the next drive.
    for (cycle = 0; cycle < records + LAT_VFMA; cycle++) begin
      @(negedge clk);
      if (cycle >= LAT_VFMA - 1) begin
        check_record(cycle - (LAT_VFMA - 1), cycle - (LAT_VFMA - 1) < records);
      end else begin
        check_record(0, 1'b0);
      end
      check_ctx_row();
      drive(cycle < records ? stim_t'(stim_mem[cycle]) : idle);
    end

    $display("tb_pds_vfma records %0d writes %0d flag reports %0d accumulator writes %0d context rows %0d errors %0d",
             records, checked_writes, checked_flags, checked_acc, checked_rows, errors);
    if (errors == 0 && checked_writes > 0 && checked_flags > 0 && checked_acc > 0 && checked_rows > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
