// Replays a generated op stream into pds_valu and checks every port write against the model.
module tb_pds_valu;
  import pds_pkg::*;

  localparam int unsigned MAX_OPS    = 16384;
  localparam int unsigned MAX_EVENTS = 32768;
  localparam int unsigned WATCHDOG   = 200000;
  localparam int unsigned MAX_CTX    = 1024;
  localparam int unsigned CTX_RD     = 0;
  localparam int unsigned CTX_WR     = 1;
  localparam int unsigned CTX_CLEAR  = 2;

  logic clk;
  logic rst_n;

  // INTERFACES
  pds_vissue_if   issue ();
  pds_vrf_rd_if   vrf_rd ();
  pds_preg_rd_if  mask ();
  pds_preg_rd_if  pred_a ();
  pds_preg_rd_if  pred_b ();
  pds_sreg_rd_if  sreg ();
  pds_vrf_wr_if   vrf_wr ();
  pds_preg_wr_if  preg_wr ();
  pds_sreg_wr_if  sreg_wr ();
  pds_fflags_if #(.SOURCES(ALU_FLAG_SOURCES)) fflags ();
  pds_jacc_op_if  jacc ();
  ctx_req_t       ctx_req;
  ctx_row_t       ctx_rdata;

  pds_valu u_dut (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .issue   (issue.slot),
    .vrf_rd  (vrf_rd.slot),
    .mask    (mask.user),
    .pred_a  (pred_a.user),
    .pred_b  (pred_b.user),
    .sreg    (sreg.user),
    .vrf_wr  (vrf_wr.slot),
    .preg_wr (preg_wr.slot),
    .sreg_wr (sreg_wr.slot),
    .fflags  (fflags.slot),
    .jacc    (jacc.alu),
    .csr_value_i   ('0),
    .csr_row_end_i ('0),
    .ctx_req_i   (ctx_req),
    .ctx_rdata_o (ctx_rdata)
  );

  assign jacc.res_valid   = 1'b0;
  assign jacc.res_vd      = '0;
  assign jacc.res_data    = '0;
  assign jacc.res_lane_en = '0;
  assign jacc.res_flags   = '0;
  assign jacc.res_tag     = '0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS AND EXPECTED WRITES
  int unsigned  op_cycle  [MAX_OPS];
  logic [5:0]   op_code   [MAX_OPS];
  logic [2:0]   op_sub    [MAX_OPS];
  logic [2:0]   op_pred   [MAX_OPS];
  logic [4:0]   op_vd     [MAX_OPS];
  logic [4:0]   op_va     [MAX_OPS];
  logic [4:0]   op_vb     [MAX_OPS];
  logic [2:0]   op_rmode  [MAX_OPS];
  logic [31:0]  op_mask   [MAX_OPS];
  logic [31:0]  op_pa     [MAX_OPS];
  logic [31:0]  op_pb     [MAX_OPS];
  logic [31:0]  op_scalar [MAX_OPS];
  logic [7:0]   op_tag    [MAX_OPS];
  logic [7:0]   op_pa_addr   [MAX_OPS];
  logic [7:0]   op_pb_addr   [MAX_OPS];
  logic [7:0]   op_sreg_addr [MAX_OPS];
  logic [511:0] op_a [MAX_OPS];
  logic [511:0] op_b [MAX_OPS];
  logic [511:0] op_c [MAX_OPS];
  int unsigned  num_ops;

  int unsigned  ev_cycle [MAX_EVENTS];
  int unsigned  ev_kind  [MAX_EVENTS];
  logic [7:0]   ev_tag   [MAX_EVENTS];
  logic [4:0]   ev_addr  [MAX_EVENTS];
  logic [31:0]  ev_lanes [MAX_EVENTS];
  logic [511:0] ev_data  [MAX_EVENTS];
  int unsigned  num_events;

  // Context requests: a read carries the row the model expects and the mask
  // of the bits it defines, a write its row or the number of the read whose
  // row it writes back, plus one.
  int unsigned  ctx_cycle  [MAX_CTX];
  int unsigned  ctx_kind   [MAX_CTX];
  int unsigned  ctx_source [MAX_CTX];
  ctx_row_t     ctx_seen   [MAX_CTX];
  logic [5:0]   ctx_row   [MAX_CTX];
  ctx_row_t     ctx_data  [MAX_CTX];
  ctx_row_t     ctx_mask  [MAX_CTX];
  int unsigned  num_ctx;

  string stim_file;
  string expect_file;
  string ctx_file;

  initial begin
    int fd;
    int count;
    if (!$value$plusargs("stim=%s", stim_file)) stim_file = "stim.hex";
    if (!$value$plusargs("expect=%s", expect_file)) expect_file = "expect.hex";

    fd = $fopen(stim_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_file);
    num_ops = 0;
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
                      op_cycle[num_ops], op_code[num_ops], op_sub[num_ops], op_pred[num_ops],
                      op_vd[num_ops], op_va[num_ops], op_vb[num_ops], op_rmode[num_ops],
                      op_mask[num_ops], op_pa[num_ops], op_pb[num_ops], op_scalar[num_ops],
                      op_tag[num_ops], op_pa_addr[num_ops], op_pb_addr[num_ops],
                      op_sreg_addr[num_ops], op_a[num_ops], op_b[num_ops], op_c[num_ops]);
      if (count == 19) begin
        num_ops++;
      end else if (count > 0) begin
        $fatal(1, "unparsed line %0d of %s", num_ops + 1, stim_file);
      end
    end
    $fclose(fd);

    fd = $fopen(expect_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", expect_file);
    num_events = 0;
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%h %h %h %h %h %h\n", ev_cycle[num_events], ev_kind[num_events],
                      ev_tag[num_events], ev_addr[num_events], ev_lanes[num_events],
                      ev_data[num_events]);
      if (count == 6) begin
        num_events++;
      end else if (count > 0) begin
        $fatal(1, "unparsed line %0d of %s", num_events + 1, expect_file);
      end
    end
    $fclose(fd);
    if (!$value$plusargs("ctx=%s", ctx_file)) ctx_file = "ctx.hex";
    fd = $fopen(ctx_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", ctx_file);
    num_ctx = 0;
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%h %h %h %h %h %h\n", ctx_cycle[num_ctx], ctx_kind[num_ctx],
                      ctx_source[num_ctx], ctx_row[num_ctx], ctx_data[num_ctx], ctx_mask[num_ctx]);
      if (count == 6) begin
        num_ctx++;
      end else if (count > 0) begin
        $fatal(1, "unparsed line %0d of %s", num_ctx + 1, ctx_file);
      end
    end
    $fclose(fd);
    if (num_ops == 0 || num_events == 0 || num_ctx == 0) $fatal(1, "empty stimulus or expectation");
  end

  // DRIVE
  int unsigned cycle;
  int unsigned next_op;
  int          current;
  logic [2:0]  port_a;
  logic [2:0]  port_b;
  logic [2:0]  port_c;

  always_comb begin
    vrf_rd.data = '0;
    issue.op    = '0;
    issue.rmode = RM_RNE;
    mask.data   = '0;
    pred_a.data = '0;
    pred_b.data = '0;
    sreg.data   = '0;
    if (current >= 0) begin
      issue.op.valid  = 1'b1;
      issue.op.op     = op_code[current];
      issue.op.pred   = op_pred[current];
      issue.op.vd     = op_vd[current];
      issue.op.va     = op_va[current];
      issue.op.vb     = op_vb[current];
      issue.op.sub    = op_sub[current];
      issue.op.port_a = port_a;
      issue.op.port_b = port_b;
      issue.op.port_c = port_c;
      issue.op.tag    = op_tag[current];
      issue.rmode     = rmode_e'(op_rmode[current]);
      for (int p = 0; p < VRF_RD_PORTS; p++) begin
        vrf_rd.data[p] = {16{32'hDEAD_0000 | 32'(p)}};
      end
      vrf_rd.data[port_a] = op_a[current];
      vrf_rd.data[port_b] = op_b[current];
      vrf_rd.data[port_c] = op_c[current];
      mask.data   = op_mask[current];
      pred_a.data = op_pa[current];
      pred_b.data = op_pb[current];
      sreg.data   = op_scalar[current];
    end
  end

  // CONTEXT REQUESTS
  int          ctx_current;
  int unsigned next_ctx;

  always_comb begin
    ctx_req = '0;
    if (ctx_current >= 0) begin
      ctx_req.rd    = ctx_kind[ctx_current] == CTX_RD;
      ctx_req.wr    = ctx_kind[ctx_current] == CTX_WR;
      ctx_req.clear = ctx_kind[ctx_current] == CTX_CLEAR;
      ctx_req.row   = ctx_ridx_t'(ctx_row[ctx_current]);
      ctx_req.data  = ctx_source[ctx_current] != 0 ? ctx_seen[ctx_source[ctx_current] - 1]
                                                    : ctx_data[ctx_current];
    end
  end

  // CHECK
  int unsigned errors;
  int unsigned checked;
  int unsigned next_event;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  int unsigned checked_rows;
  int          ctx_read_q [CTX_RD_LAT];

  always @(negedge clk) begin
    logic        want [4];
    int          which [4];

    if (rst_n) begin
      // context row two cycles after its read, zeros otherwise
      if (ctx_read_q[CTX_RD_LAT-1] >= 0) begin
        int r;
        r = ctx_read_q[CTX_RD_LAT-1];
        checked_rows++;
        ctx_seen[r] = ctx_rdata;
        if ((ctx_rdata & ctx_mask[r]) != (ctx_data[r] & ctx_mask[r]))
          fail($sformatf("context row %0d read %h, expected %h under mask %h", ctx_row[r],
                         ctx_rdata[1023:512], ctx_data[r][1023:512], ctx_mask[r][1023:512]));
        if (ctx_rdata[511:0] != '0 || ctx_rdata[1023:644] != '0)
          fail("context row read outside the ALU carry bits");
      end else if (ctx_rdata != '0) begin
        fail("context row data outside a read");
      end
      // register-read addresses of the op in this cycle
      if (current >= 0) begin
        if (mask.addr != op_pred[current]) fail($sformatf("mask addr %0d", mask.addr));
        if (op_pa_addr[current] != 8'hFF && pred_a.addr != op_pa_addr[current][2:0])
          fail($sformatf("pa addr %0d tag %0d", pred_a.addr, op_tag[current]));
        if (op_pb_addr[current] != 8'hFF && pred_b.addr != op_pb_addr[current][2:0])
          fail($sformatf("pb addr %0d tag %0d", pred_b.addr, op_tag[current]));
        if (op_sreg_addr[current] != 8'hFF && sreg.addr != op_sreg_addr[current][4:0])
          fail($sformatf("sreg addr %0d tag %0d", sreg.addr, op_tag[current]));
      end

      for (int k = 0; k < 4; k++) want[k] = 1'b0;
      while (next_event < num_events && ev_cycle[next_event] == cycle) begin
        want[ev_kind[next_event]]  = 1'b1;
        which[ev_kind[next_event]] = next_event;
        next_event++;
      end

      // vector register write
      if (want[0]) begin
        int e;
        e = which[0];
        checked++;
        if (!vrf_wr.en) fail($sformatf("vrf write missing, tag %0d", ev_tag[e]));
        else begin
          if (vrf_wr.tag != ev_tag[e]) fail($sformatf("vrf tag %0d, expected %0d", vrf_wr.tag, ev_tag[e]));
          if (vrf_wr.addr != ev_addr[e]) fail($sformatf("vrf addr, tag %0d", ev_tag[e]));
          if (vrf_wr.lane_en != ev_lanes[e])
            fail($sformatf("vrf lanes %h, expected %h, tag %0d", vrf_wr.lane_en, ev_lanes[e], ev_tag[e]));
          for (int i = 0; i < LANES16; i++) begin
            if (ev_lanes[e][i] && vrf_wr.data[16*i +: 16] != ev_data[e][16*i +: 16])
              fail($sformatf("vrf lane %0d = %h, expected %h, tag %0d", i,
                             vrf_wr.data[16*i +: 16], ev_data[e][16*i +: 16], ev_tag[e]));
          end
        end
      end else if (vrf_wr.en) begin
        fail($sformatf("unexpected vrf write, tag %0d", vrf_wr.tag));
      end

      // predicate write
      if (want[1]) begin
        int e;
        e = which[1];
        checked++;
        if (!preg_wr.en) fail($sformatf("preg write missing, tag %0d", ev_tag[e]));
        else begin
          if (preg_wr.tag != ev_tag[e]) fail($sformatf("preg tag, tag %0d", ev_tag[e]));
          if (preg_wr.addr != ev_addr[e][2:0]) fail($sformatf("preg addr, tag %0d", ev_tag[e]));
          if (preg_wr.lane_en != ev_lanes[e]) fail($sformatf("preg lanes, tag %0d", ev_tag[e]));
          if ((preg_wr.data & ev_lanes[e]) != (ev_data[e][31:0] & ev_lanes[e]))
            fail($sformatf("preg data %h, expected %h, tag %0d", preg_wr.data, ev_data[e][31:0], ev_tag[e]));
        end
      end else if (preg_wr.en) begin
        fail($sformatf("unexpected preg write, tag %0d", preg_wr.tag));
      end

      // scalar write
      if (want[2]) begin
        int e;
        e = which[2];
        checked++;
        if (!sreg_wr.en) fail($sformatf("sreg write missing, tag %0d", ev_tag[e]));
        else if (sreg_wr.tag != ev_tag[e] || sreg_wr.addr != ev_addr[e] || sreg_wr.data != ev_data[e][31:0])
          fail($sformatf("sreg %h, expected %h, tag %0d", sreg_wr.data, ev_data[e][31:0], ev_tag[e]));
      end else if (sreg_wr.en) begin
        fail($sformatf("unexpected sreg write, tag %0d", sreg_wr.tag));
      end

      // flags
      if (want[3]) begin
        int e;
        e = which[3];
        checked++;
        if (fflags.en == '0) begin
          fail($sformatf("flags missing, tag %0d", ev_tag[e]));
        end else begin
          fflags_t merged;
          bit      tag_seen;
          merged   = '0;
          tag_seen = 1'b0;
          for (int unsigned source = 0; source < ALU_FLAG_SOURCES; source++) begin
            if (fflags.en[source]) begin
              merged = merged | fflags.flags[source];
              if (fflags.tag[source] == ev_tag[e]) tag_seen = 1'b1;
              if (fflags.point[source] - fflags.tag[source] != tag_t'(source_latency(source) - 1))
                fail($sformatf("flag source %0d write point %0d for tag %0d", source, fflags.point[source],
                               fflags.tag[source]));
            end
          end
          if (!tag_seen || merged != ev_data[e][3:0])
            fail($sformatf("flags %b, expected %b, tag %0d", merged, ev_data[e][3:0], ev_tag[e]));
        end
      end else if (fflags.en != '0) begin
        fail($sformatf("unexpected flags, tag %0d", fflags.tag[0]));
      end
    end
  end

  // segmented, jacc.rd, conversions, class B, in the slot's source order
  function automatic int unsigned source_latency(int unsigned source);
    case (source)
      0:       return LAT_SEG;
      1:       return LAT_JACCRD;
      2:       return LAT_VALU_C;
      default: return LAT_VALU_B;
    endcase
  endfunction

  always @(posedge clk) begin
    ctx_read_q[0] <= (ctx_current >= 0 && ctx_kind[ctx_current] == CTX_RD) ? ctx_current : -1;
    for (int k = 1; k < CTX_RD_LAT; k++) begin
      ctx_read_q[k] <= ctx_read_q[k-1];
    end
  end

  function automatic int unsigned count_reads();
    int unsigned n;
    n = 0;
    for (int unsigned k = 0; k < num_ctx; k++) begin
      if (ctx_kind[k] == CTX_RD) n++;
    end
    return n;
  endfunction

  // SEQUENCE
  initial begin
    current = -1;
    ctx_current   = -1;
    next_ctx      = 0;
    checked_rows  = 0;
    for (int k = 0; k < CTX_RD_LAT; k++) ctx_read_q[k] = -1;
    cycle   = 0;
    next_op = 0;
    next_event = 0;
    errors  = 0;
    checked = 0;
    port_a  = 3'd0;
    port_b  = 3'd1;
    port_c  = 3'd2;
    rst_n   = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    while (next_event < num_events || next_ctx < num_ctx) begin
      if (next_op < num_ops && op_cycle[next_op] == cycle) begin
        current = next_op;
        next_op++;
        // rotate the read ports so every port index is exercised
        port_a = 3'((current * 3) % VRF_RD_PORTS);
        port_b = 3'((current * 3 + 1) % VRF_RD_PORTS);
        port_c = 3'((current * 3 + 2) % VRF_RD_PORTS);
      end else begin
        current = -1;
      end
      if (next_ctx < num_ctx && ctx_cycle[next_ctx] == cycle) begin
        ctx_current = next_ctx;
        next_ctx++;
      end else begin
        ctx_current = -1;
      end
      @(posedge clk);
      #1;
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "watchdog: cycle %0d, event %0d of %0d", cycle, next_event, num_events);
    end

    repeat (16) @(posedge clk);
    $display("%0d ops, %0d port writes checked, %0d context rows checked, %0d errors", num_ops, checked,
             checked_rows, errors);
    if (errors == 0 && checked == num_events && checked_rows == count_reads()) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
