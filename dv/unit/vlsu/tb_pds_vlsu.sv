// Unit testbench of pds_vlsu against a byte-array model of the vector memory.
module tb_pds_vlsu;
  import pds_pkg::*;

  localparam int unsigned MEM_BYTES  = 1 << VM_ADDR_W;
  localparam int unsigned WAIT_BOUND = 48;
  localparam int unsigned AGE_LIMIT  = 16;
  localparam int unsigned WATCHDOG   = 500000;     // about ten times a passing run

  // Latencies of the specification, counted from the cycle an op is on the
  // issue bus or a client is granted
  localparam int unsigned LOAD_BUNDLES  = 5;         // fixed-path loads
  localparam int unsigned SB_QUIET      = 3;         // cycles with no issue after sb
  localparam int unsigned READ_CYCLES   = 2;         // DMA or host read, grant to rvalid
  localparam int unsigned CTX_CYCLES    = 3;         // context row read, request to rvalid
  localparam int unsigned MERGE_CYCLES  = 3;         // byte write, read grant to write-back request

  // Test regions: fixed path, scheduler, DMA and host window
  localparam int unsigned REGION_FIXED = 32'h00000;
  localparam int unsigned REGION_SCHED = 32'h10000;
  localparam int unsigned REGION_DMA   = 32'h20000;
  localparam int unsigned REGION_HOST  = 32'h30000;
  localparam int unsigned REGION_SPAN  = 32'h10000;

  // DUT
  logic clk;
  logic rst_n;

  pds_vissue_if                   issue ();
  pds_vrf_rd_if                   vrf_rd ();
  pds_preg_rd_if                  mask ();
  pds_sreg_rd_if                  sreg_rs ();
  pds_sreg_rd_if                  sreg_rt ();
  pds_vrf_wr_if                   vrf_wr ();
  pds_sreg_wr_if                  sreg_wr ();
  pds_agu_if                      agu ();
  pds_lsu_status_if               status ();
  pds_vmport_if #(.DATA_W (128))  vm_dma ();
  pds_vmport_if #(.DATA_W (32))   vm_host ();
  pds_csr_line_if                 csr_line ();
  pds_trace_if                    trace ();

  pds_vmport_if #(
    .DATA_W (pds_pkg::CTX_ROW_W)
  ) ctx_port ();

  pds_vlsu u_dut (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .issue     (issue),
    .vrf_rd    (vrf_rd),
    .mask      (mask),
    .sreg_rs   (sreg_rs),
    .sreg_rt   (sreg_rt),
    .vrf_wr    (vrf_wr),
    .sreg_wr   (sreg_wr),
    .agu       (agu),
    .status    (status),
    .dma_port  (vm_dma),
    .host_port (vm_host),
    .csr_line  (csr_line),
    .trace     (trace),
    .csr_index_i   ('0),
    .csr_count_i   ('0),
    .csr_row_i     ('0),
    .csr_row_end_i ('0),
    .ctx_port      (ctx_port.lsu)
  );

  // CSR LINE TRAFFIC
  // Each bank is asked for at a random row with csr_pct percent and held
  // until granted, as the engine holds a line's missing banks. The checker
  // judges the order and the wait bound; the other clients' data checks
  // show that the line reads disturb nothing. The traffic draws from a
  // random source of its own, so the other tests see the same draws with
  // it or without it.
  logic [31:0]          csr_rng = 32'h2545_F491;
  int unsigned          csr_pct;
  int unsigned          csr_grants;
  int unsigned          csr_max_wait;
  int unsigned          csr_wait [VM_BANKS];
  logic [VM_BANKS-1:0]  csr_granted;

  assign csr_line.aged = '0;

  always @(posedge clk) begin
    csr_granted = csr_line.want & csr_line.grant;
    for (int b = 0; b < VM_BANKS; b++) begin
      if (!rst_n || !csr_line.want[b] || csr_granted[b]) begin
        csr_wait[b] = 0;
      end else begin
        csr_wait[b]++;
        if (csr_wait[b] > csr_max_wait) begin
          csr_max_wait = csr_wait[b];
        end
      end
    end
    csr_grants += $countones(csr_granted);
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      csr_line.want     = '0;
      csr_line.row      = '0;
      csr_line.age_hold = 1'b0;
    end else begin
      // An aged line asks for an issue hole every 8 cycles, as the engine does.
      csr_line.age_hold = 1'b0;
      for (int b = 0; b < VM_BANKS; b++) begin
        if (csr_line.want[b] && !csr_granted[b] && csr_wait[b] >= AGE_LIMIT && (csr_wait[b] - AGE_LIMIT) % 8 == 0) begin
          csr_line.age_hold = 1'b1;
        end
        if (!csr_line.want[b] || csr_granted[b]) begin
          csr_rng = csr_rng ^ (csr_rng << 13);
          csr_rng = csr_rng ^ (csr_rng >> 17);
          csr_rng = csr_rng ^ (csr_rng << 5);
          csr_line.want[b] = (csr_rng % 100) < 32'(csr_pct);
          csr_line.row[b]  = csr_rng[VM_ROW_W-1:0];
        end
      end
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cyc;
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cyc);
    end
  end

  // RANDOM SOURCE
  logic [31:0] rng_state = 32'h1234_5678;

  function automatic logic [31:0] draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned below(input int unsigned n);
    return draw() % n;
  endfunction

  function automatic vreg_t random_vec();
    vreg_t v;
    for (int w = 0; w < VLEN / 32; w++) begin
      v[w*32 +: 32] = draw();
    end
    return v;
  endfunction

  // CHECK COUNTS
  int unsigned passed;
  int unsigned failed;

  function automatic void check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR [%0d] %s", cyc, what);
    end
  endfunction

  // MEMORY MODEL
  logic [7:0] model [MEM_BYTES];

  function automatic logic [15:0] model_half(input int unsigned addr);
    int unsigned a;
    a = addr & (MEM_BYTES - 2);
    return {model[a + 1], model[a]};
  endfunction

  function automatic void model_write_half(input int unsigned addr, input logic [15:0] value);
    int unsigned a;
    a = addr & (MEM_BYTES - 2);
    model[a]     = value[7:0];
    model[a + 1] = value[15:8];
  endfunction

  // REGISTER STAND-INS
  word_t                          sregs [NUM_SREGS];
  pmask_t                         pregs [NUM_PREGS];
  vreg_t  [VRF_RD_PORTS-1:0]      port_data;
  vmaddr_t                        agu_addr;
  logic   [LANES16-1:0][15:0]     agu_elems;

  assign mask.data         = (mask.addr == '0) ? '1 : pregs[mask.addr];
  assign sreg_rs.data      = (sreg_rs.addr == '0) ? '0 : sregs[sreg_rs.addr];
  assign sreg_rt.data      = (sreg_rt.addr == '0) ? '0 : sregs[sreg_rt.addr];
  assign vrf_rd.data       = port_data;
  assign vrf_rd.en         = '0;
  assign vrf_rd.addr       = '0;
  assign agu.addr          = agu_addr;
  assign agu.lane_elem     = agu_elems;
  assign agu.busy          = '0;
  assign agu.running       = '1;
  assign issue.rmode       = RM_RNE;

  // EXPECTED RESULTS
  typedef struct {
    ridx_t       addr;
    vreg_t       data;
    pmask_t      lane_en;
    int unsigned due;       // 0 for a gather
  } vexp_t;

  typedef struct {
    ridx_t       addr;
    word_t       data;
    int unsigned due;
  } sexp_t;

  typedef struct {
    vmaddr_t                addr;
    logic [VBYTES-1:0][7:0] data;
    logic [VBYTES-1:0]      be;
    int unsigned            due;
  } texp_t;

  vexp_t       exp_vrf   [tag_t];
  sexp_t       exp_sreg  [tag_t];
  texp_t       exp_trace [tag_t];
  logic [7:0]  exp_sched_bytes [logic [TAG_W+VM_ADDR_W-1:0]];
  tag_t        gather_order [$];
  tag_t        next_tag;

  // A tag is not given out again while an op holding it is awaited. Under a
  // hammered bank a gather can stay in flight while more than 256 fixed-path
  // ops issue, and a reused tag would pair its write with the wrong op.
  tag_t        sched_tags [$];     // scheduler ops not yet retired, in issue order
  int unsigned tags_skipped;

  function automatic logic tag_live(input tag_t tag);
    if (exp_vrf.exists(tag) || exp_sreg.exists(tag) || exp_trace.exists(tag)) return 1'b1;
    foreach (sched_tags[n]) begin
      if (sched_tags[n] == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic tag_t new_tag();
    next_tag++;
    while (tag_live(next_tag)) begin
      tags_skipped++;
      next_tag++;
    end
    return next_tag;
  endfunction

  // DECODE STAND-IN
  // Holes asked for by age_hold are left two cycles later, the latest a
  // decode reacting to its registered status would leave them.
  bit          holes [int unsigned];
  int unsigned next_free;
  int unsigned sched_in_flight_hint;

  int unsigned age_hold_cycles;
  int unsigned partial_writes;

  always @(posedge clk) begin
    if (rst_n && status.age_hold) begin
      holes[cyc + 2] = 1'b1;
      age_hold_cycles++;
    end
  end

  function automatic logic is_sched(input opcode_t code);
    return code >= LS_VLDST && code <= LS_VLDC;
  endfunction

  task automatic present(input vop_t op);
    @(negedge clk);
    while (cyc < next_free || holes.exists(cyc) || (is_sched(op.op) && (status.sched_window_full || status.sched_queue_full))) begin
      @(negedge clk);
    end
    issue.op  = op;
    next_free = (op.op == LS_SB) ? cyc + 1 + SB_QUIET : cyc + 1;
  endtask

  always @(posedge clk) begin
    issue.op <= '0;
  end

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic vsync();
    @(negedge clk);
    while (!status.sched_empty || cyc < next_free) begin
      @(negedge clk);
    end
  endtask

  function automatic vop_t base_op(input opcode_t code, input pidx_t pred, input ridx_t vd);
    vop_t op;
    op        = '0;
    op.valid  = 1'b1;
    op.op     = code;
    op.pred   = pred;
    op.vd     = vd;
    op.port_a = VPORT_NONE;
    op.port_b = VPORT_NONE;
    op.port_c = VPORT_NONE;
    return op;
  endfunction

  // Each op takes its lane mask from a predicate register written only once
  // the op is on the bus, so a mask never changes under an op in flight.
  function automatic pidx_t pick_pred(input pmask_t lanes);
    return (lanes == '1 && below(2) == 0) ? 3'd0 : 3'(1 + below(NUM_PREGS - 1));
  endfunction

  // FIXED-PATH OPS
  // The address sits in r1 (or in the AGU stand-in for the stream forms).
  task automatic fixed_vload(input int unsigned addr, input pmask_t lanes, input ridx_t vd,
                             input logic use_stream);
    vop_t  op;
    vexp_t e;
    tag_t  tag;
    pidx_t pred;
    pred    = pick_pred(lanes);
    op      = base_op(use_stream ? LS_VLDS : LS_VLD, pred, vd);
    tag     = new_tag();
    op.tag  = tag;
    op.va   = use_stream ? 5'b01000 : 5'd1;
    op.imm  = '0;
    present(op);
    pregs[pred] = lanes;
    if (use_stream) begin
      agu_addr = vmaddr_t'(addr);
    end else begin
      sregs[1] = addr;
    end
    e.addr    = vd;
    e.lane_en = lanes;
    e.due     = cyc + LOAD_BUNDLES - 1;
    for (int i = 0; i < LANES16; i++) begin
      e.data[i*16 +: 16] = model_half(addr + 2 * i);
    end
    exp_vrf[tag] = e;
  endtask

  task automatic fixed_vstore(input int unsigned addr, input pmask_t lanes, input vreg_t data,
                              input logic use_stream);
    vop_t   op;
    texp_t  t;
    tag_t   tag;
    pidx_t  pred;
    pred      = pick_pred(lanes);
    op        = base_op(use_stream ? LS_VSTS : LS_VST, pred, 5'd3);
    tag       = new_tag();
    op.tag    = tag;
    op.va     = use_stream ? 5'b10000 : 5'd1;
    op.port_c = 3'd2;
    present(op);
    if (use_stream) begin
      agu_addr = vmaddr_t'(addr);
    end else begin
      sregs[1] = addr;
    end
    port_data[2] = data;
    pregs[pred]  = lanes;
    t.addr = vmaddr_t'(addr & ~1);
    t.data = data;
    t.due  = cyc + 1;
    for (int i = 0; i < LANES16; i++) begin
      t.be[2*i]   = lanes[i];
      t.be[2*i+1] = lanes[i];
      if (lanes[i]) begin
        model_write_half(addr + 2 * i, data[i*16 +: 16]);
      end
    end
    exp_trace[tag] = t;
  endtask

  // Scalar loads and stores use rs = r1 with an immediate byte offset.
  task automatic scalar_op(input opcode_t code, input int unsigned base, input int signed offset,
                           input pmask_t lanes, input word_t value);
    vop_t        op;
    tag_t        tag;
    int unsigned a;
    logic        enabled;
    pidx_t       pred;
    pred    = pick_pred(lanes);
    op      = base_op(code, pred, 5'd4);
    tag     = new_tag();
    op.tag  = tag;
    op.va   = 5'd1;
    op.imm  = word_t'(offset);
    present(op);
    sregs[1] = base;
    sregs[4] = value;
    pregs[pred] = lanes;
    a        = (base + offset) & (MEM_BYTES - 1);
    enabled  = lanes[0];

    if (code >= LS_LB && code <= LS_LW) begin
      sexp_t e;
      logic [15:0] half;
      logic [7:0]  byte_value;
      half       = model_half(a);
      byte_value = model[a];
      e.addr = 5'd4;
      e.due  = cyc + LOAD_BUNDLES - 1;
      unique case (code)
        LS_LB:   e.data = {{24{byte_value[7]}}, byte_value};
        LS_LBU:  e.data = {24'b0, byte_value};
        LS_LH:   e.data = {{16{half[15]}}, half};
        LS_LHU:  e.data = {16'b0, half};
        default: e.data = {model_half((a & ~3) + 2), model_half(a & ~3)};
      endcase
      if (enabled) begin
        exp_sreg[tag] = e;
      end
    end else begin
      texp_t t;
      t.due  = cyc + 1;
      t.data = '0;
      t.be   = '0;
      unique case (code)
        LS_SB: begin
          t.addr = vmaddr_t'(a & ~1);
          t.data[0] = value[7:0];
          t.data[1] = value[7:0];
          t.be[a & 1] = enabled;
          if (enabled) model[a] = value[7:0];
        end
        LS_SH: begin
          t.addr = vmaddr_t'(a & ~1);
          t.data[1:0] = value[15:0];
          t.be[1:0] = {2{enabled}};
          if (enabled) model_write_half(a, value[15:0]);
        end
        default: begin
          t.addr = vmaddr_t'(a & ~3);
          t.data[3:0] = value;
          t.be[3:0] = {4{enabled}};
          if (enabled) begin
            model_write_half(a & ~3, value[15:0]);
            model_write_half((a & ~3) + 2, value[31:16]);
          end
        end
      endcase
      exp_trace[tag] = t;
    end
  endtask

  // SCHEDULER OPS
  // Lane addresses are worked out here by the same rules, and the model takes
  // a scatter whole at issue, lane by lane, so the higher lane wins.
  typedef enum int {
    K_STRIDED,
    K_INDEXED,
    K_CIRCULAR
  } sched_kind_e;

  task automatic sched_op(input sched_kind_e kind, input logic is_load, input int unsigned base,
                          input int unsigned stride, input vreg_t index, input vreg_t data,
                          input pmask_t lanes, input ridx_t vd);
    vop_t        op;
    tag_t        tag;
    int unsigned addr [LANES16];
    opcode_t     code;
    pidx_t       pred;

    unique case (kind)
      K_STRIDED: code = is_load ? LS_VLDST : LS_VSTST;
      K_INDEXED: code = is_load ? LS_VGATHER : LS_VSCATTER;
      default:   code = LS_VLDC;
    endcase

    pred      = pick_pred(lanes);
    op        = base_op(code, pred, vd);
    tag       = new_tag();
    op.tag    = tag;
    op.va     = (kind == K_CIRCULAR) ? 5'b11000 : 5'd1;
    op.vb     = 5'd2;
    op.port_b = (kind == K_INDEXED) ? 3'd0 : VPORT_NONE;
    op.port_c = is_load ? VPORT_NONE : 3'd4;
    present(op);
    sched_tags.push_back(tag);
    sregs[1]     = base;
    sregs[2]     = stride;
    port_data[0] = index;
    port_data[4] = data;
    agu_addr     = vmaddr_t'(base);
    agu_elems    = index;
    pregs[pred]  = lanes;

    for (int i = 0; i < LANES16; i++) begin
      if (kind == K_STRIDED) begin
        addr[i] = (base + i * stride) & (MEM_BYTES - 2);
      end else begin
        addr[i] = (base + 2 * index[i*16 +: 16]) & (MEM_BYTES - 2);
      end
    end

    if (is_load) begin
      vexp_t e;
      e.addr    = vd;
      e.lane_en = lanes;
      e.due     = 0;
      for (int i = 0; i < LANES16; i++) begin
        e.data[i*16 +: 16] = model_half(addr[i]);
      end
      exp_vrf[tag] = e;
      gather_order.push_back(tag);
    end else begin
      for (int i = 0; i < LANES16; i++) begin
        if (lanes[i]) begin
          model_write_half(addr[i], data[i*16 +: 16]);
          exp_sched_bytes[{tag, vmaddr_t'(addr[i])}]     = data[i*16 +: 8];
          exp_sched_bytes[{tag, vmaddr_t'(addr[i] + 1)}] = data[i*16 + 8 +: 8];
        end
      end
    end
  endtask

  // RESULT MONITORS
  always @(posedge clk) begin
    if (rst_n && vrf_wr.en) begin
      if (!exp_vrf.exists(vrf_wr.tag)) begin
        check(1'b0, $sformatf("unexpected VRF write, tag %0d", vrf_wr.tag));
      end else begin
        vexp_t e;
        logic  ok;
        e  = exp_vrf[vrf_wr.tag];
        ok = vrf_wr.addr == e.addr && vrf_wr.lane_en == e.lane_en;
        for (int i = 0; i < LANES16; i++) begin
          if (e.lane_en[i] && vrf_wr.data[i*16 +: 16] != e.data[i*16 +: 16]) begin
            if (ok) begin
              $display("  lane %0d: %h, expected %h", i, vrf_wr.data[i*16 +: 16], e.data[i*16 +: 16]);
            end
            ok = 1'b0;
          end
        end
        check(ok, $sformatf("VRF write, tag %0d: v%0d lanes %h, expected v%0d lanes %h", vrf_wr.tag,
                            vrf_wr.addr, vrf_wr.lane_en, e.addr, e.lane_en));
        if (e.due != 0) begin
          check(cyc == e.due, $sformatf("load tag %0d written in %0d, due %0d", vrf_wr.tag, cyc, e.due));
        end else begin
          check(gather_order.size() > 0 && gather_order[0] == vrf_wr.tag,
                $sformatf("gather tag %0d out of issue order", vrf_wr.tag));
          if (gather_order.size() > 0) begin
            void'(gather_order.pop_front());
          end
        end
        exp_vrf.delete(vrf_wr.tag);
      end
    end

    if (rst_n && sreg_wr.en) begin
      if (!exp_sreg.exists(sreg_wr.tag)) begin
        check(1'b0, $sformatf("unexpected scalar write, tag %0d", sreg_wr.tag));
      end else begin
        sexp_t e;
        e = exp_sreg[sreg_wr.tag];
        check(sreg_wr.addr == e.addr && sreg_wr.data == e.data && cyc == e.due,
              $sformatf("scalar load tag %0d: %h, expected %h", sreg_wr.tag, sreg_wr.data, e.data));
        exp_sreg.delete(sreg_wr.tag);
      end
    end

    if (rst_n && trace.store) begin
      if (exp_trace.exists(trace.store_tag)) begin
        texp_t t;
        logic  ok;
        t  = exp_trace[trace.store_tag];
        ok = trace.store_addr == t.addr && trace.store_be == t.be && cyc == t.due;
        for (int i = 0; i < VBYTES; i++) begin
          if (t.be[i] && trace.store_data[i] != t.data[i]) begin
            ok = 1'b0;
          end
        end
        check(ok, $sformatf("fixed store trace, tag %0d", trace.store_tag));
        exp_trace.delete(trace.store_tag);
      end else begin
        check(1'b0, $sformatf("unexpected fixed store trace, tag %0d", trace.store_tag));
      end
    end

    // Each scheduler byte is expected exactly once, so a lost or repeated
    // column write shows up here or at the end.
    if (rst_n) begin
      for (int k = 0; k < VM_BANKS * VM_COLS; k++) begin
        if (trace.sched_store[k]) begin
          vmaddr_t a;
          a = {trace.sched_store_row[k], 6'(k), 1'b0};
          for (int b = 0; b < 2; b++) begin
            logic [TAG_W+VM_ADDR_W-1:0] key;
            key = {trace.sched_store_tag[k], a + vmaddr_t'(b)};
            check(exp_sched_bytes.exists(key) && exp_sched_bytes[key] == trace.sched_store_data[k][8*b +: 8],
                  $sformatf("scheduler store byte %h, tag %0d", a + vmaddr_t'(b), trace.sched_store_tag[k]));
            exp_sched_bytes.delete(key);
          end
        end
      end
    end
  end

  // SCHEDULER OCCUPANCY
  // Ops are counted from the bus and from sched_retire. Two further counts
  // come from inside the scheduler: cycles in which lanes of two or more ops
  // used the banks, and cycles in which an op was being prepared while
  // another used the banks.
  int unsigned sched_accepted;
  int unsigned sched_retired;
  int unsigned in_flight;
  int unsigned max_in_flight;
  int unsigned shared_cycles;
  int unsigned prep_overlap_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight     <= 0;
      sched_accepted = sched_retired;
      sched_tags.delete();
    end else begin
      logic [3:0] ops_on_banks;
      int unsigned next;
      next = in_flight + ((issue.op.valid && is_sched(issue.op.op)) ? 1 : 0) - (status.sched_retire ? 1 : 0);
      in_flight <= next;
      if (next > max_in_flight) max_in_flight = next;
      if (issue.op.valid && is_sched(issue.op.op)) sched_accepted++;
      if (status.sched_retire) begin
        sched_retired++;
        if (sched_tags.size() > 0) void'(sched_tags.pop_front());
      end

      ops_on_banks = '0;
      for (int k = 0; k < VM_BANKS * VM_COLS; k++) begin
        if (u_dut.sched_use[k]) ops_on_banks[u_dut.u_sched.req_slot_q[k]] = 1'b1;
      end
      if ($countones(ops_on_banks) > 1) shared_cycles++;
      if (ops_on_banks != '0 && (u_dut.u_sched.first_valid_q || u_dut.u_sched.group_valid_q)) prep_overlap_cycles++;
    end
  end

  a_in_flight: assert property (
    @(posedge clk) disable iff (!rst_n)
    in_flight <= 8 && status.sched_empty == (in_flight == 0) && status.sched_queue_full == (in_flight == 8)
  ) else $error("scheduler status does not match %0d ops in flight", in_flight);

  // AGING BOUND
  // A DMA or host request is granted within WAIT_BOUND cycles, and a client
  // that has waited AGE_LIMIT cycles within AGED_BOUND more, given the holes
  // asked for.
  localparam int unsigned AGED_BOUND = WAIT_BOUND - AGE_LIMIT;

  // The bounds leave out context-engine cycles, so the aged bounds are not
  // judged within two bursts of context rows; the VLSU checker's wait
  // bound, which leaves those cycles out, still covers them.
  int unsigned ctx_recent;

  always @(posedge clk) begin
    ctx_recent <= (ctx_port.req || u_dut.ctx_use_q) ? 2 * 41 + 2 * WAIT_BOUND : (ctx_recent > 0 ? ctx_recent - 1 : 0);
  end

  int unsigned dma_waited;
  int unsigned host_waited;

  always @(posedge clk) begin
    dma_waited  <= (!rst_n || !vm_dma.req || vm_dma.gnt) ? 0 : dma_waited + 1;
    host_waited <= (!rst_n || !vm_host.req || vm_host.gnt) ? 0 : host_waited + 1;
  end

  a_dma_bound: assert property (
    @(posedge clk) disable iff (!rst_n || ctx_recent != 0)
    vm_dma.req |-> ##[0:WAIT_BOUND] vm_dma.gnt
  ) else begin
    failed++;
    $error("DMA request not granted within %0d cycles", WAIT_BOUND);
  end

  a_host_bound: assert property (
    @(posedge clk) disable iff (!rst_n || ctx_recent != 0)
    vm_host.req |-> ##[0:WAIT_BOUND] vm_host.gnt
  ) else begin
    failed++;
    $error("host request not granted within %0d cycles", WAIT_BOUND);
  end

  a_dma_aged_bound: assert property (
    @(posedge clk) disable iff (!rst_n || ctx_recent != 0)
    (vm_dma.req && !vm_dma.gnt && dma_waited == AGE_LIMIT) |-> ##[1:AGED_BOUND] vm_dma.gnt
  ) else begin
    failed++;
    $error("aged DMA request not granted within %0d cycles", AGED_BOUND);
  end

  a_host_aged_bound: assert property (
    @(posedge clk) disable iff (!rst_n || ctx_recent != 0)
    (vm_host.req && !vm_host.gnt && host_waited == AGE_LIMIT) |-> ##[1:AGED_BOUND] vm_host.gnt
  ) else begin
    failed++;
    $error("aged host request not granted within %0d cycles", AGED_BOUND);
  end

  // STREAM USES
  // vld.s, vst.s and vldc each use the stream in the top two bits of va once,
  // in their register-read cycle, and no other op uses a stream.
  int unsigned stream_uses [NUM_STREAMS];

  always @(posedge clk) begin
    if (rst_n) begin
      logic       uses_stream;
      logic [1:0] stream;
      uses_stream = issue.op.valid && (issue.op.op == LS_VLDS || issue.op.op == LS_VSTS
                                       || issue.op.op == LS_VLDC);
      stream      = issue.op.va[4:3];
      if (uses_stream || agu.req) begin
        check(agu.req == uses_stream && (!uses_stream || (agu.stream == stream
                                                          && agu.per_lane == (issue.op.op == LS_VLDC))),
              $sformatf("stream request %b, stream %0d, per-lane %b for op %h with va %h", agu.req,
                        agu.stream, agu.per_lane, issue.op.op, issue.op.va));
      end
      if (uses_stream) stream_uses[stream]++;
    end
  end

  // DMA AND HOST DRIVERS
  // A write takes effect in the model at its grant, and read data is
  // expected from the model at the grant. A byte write is granted to the
  // client at its write-back.
  int unsigned max_wait [2];

  // Writes the model's bytes of a range into memory through the DMA port, 16 a grant.
  task automatic write_model_range(input int unsigned first, input int unsigned bytes);
    for (int unsigned a = first; a < first + bytes; a += 16) begin
      logic [127:0] line;
      for (int i = 0; i < 16; i++) line[8*i +: 8] = model[a + i];
      @(negedge clk);
      vm_dma.req   = 1'b1;
      vm_dma.we    = 1'b1;
      vm_dma.addr  = vmaddr_t'(a);
      vm_dma.wdata = line;
      vm_dma.wstrb = '1;
      #1;
      while (!vm_dma.gnt) begin
        @(negedge clk);
        #1;
      end
    end
    @(negedge clk);
    vm_dma.req = 1'b0;
  endtask

  task automatic dma_access(input int unsigned addr, input logic we);
    logic [127:0] wdata;
    logic [127:0] expected;
    int unsigned  start;
    int unsigned  a;
    a     = addr & (MEM_BYTES - 16);
    wdata = {draw(), draw(), draw(), draw()};
    @(negedge clk);
    vm_dma.req   = 1'b1;
    vm_dma.we    = we;
    vm_dma.addr  = vmaddr_t'(a);
    vm_dma.wdata = wdata;
    vm_dma.wstrb = '1;
    start = cyc;
    #1;
    while (!vm_dma.gnt) begin
      @(negedge clk);
      #1;
    end
    if (cyc - start > max_wait[0]) max_wait[0] = cyc - start;
    for (int i = 0; i < 16; i++) begin
      expected[8*i +: 8] = model[a + i];
      if (we) model[a + i] = wdata[8*i +: 8];
    end
    @(negedge clk);
    vm_dma.req = 1'b0;
    repeat (READ_CYCLES - 1) @(negedge clk);
    #1;
    if (!we) begin
      check(vm_dma.rvalid && vm_dma.rdata == expected,
            $sformatf("DMA read %h: %h, expected %h", a, vm_dma.rdata, expected));
    end else begin
      check(!vm_dma.rvalid, "rvalid after a DMA write");
    end
  endtask

  task automatic host_access(input int unsigned addr, input logic we);
    logic [31:0] wdata;
    logic [31:0] expected;
    logic [3:0]  strb;
    int unsigned start;
    int unsigned a;
    a     = addr & (MEM_BYTES - 4);
    wdata = draw();
    strb  = (below(3) == 0) ? 4'(draw()) : 4'hF;
    @(negedge clk);
    vm_host.req   = 1'b1;
    vm_host.we    = we;
    vm_host.addr  = vmaddr_t'(a);
    vm_host.wdata = wdata;
    vm_host.wstrb = strb;
    start = cyc;
    #1;
    while (!vm_host.gnt) begin
      @(negedge clk);
      #1;
    end
    if (cyc - start > max_wait[1]) max_wait[1] = cyc - start;
    if (we && strb != 4'hF) partial_writes++;
    for (int i = 0; i < 4; i++) begin
      expected[8*i +: 8] = model[a + i];
      if (we && strb[i]) model[a + i] = wdata[8*i +: 8];
    end
    @(negedge clk);
    vm_host.req = 1'b0;
    repeat (READ_CYCLES - 1) @(negedge clk);
    #1;
    if (!we) begin
      check(vm_host.rvalid && vm_host.rdata == expected,
            $sformatf("host read %h: %h, expected %h", a, vm_host.rdata, expected));
    end
  endtask

  // WRITE TIMING
  // With the banks otherwise idle, a DMA or host write is granted at once.
  // The arbiter's result of each cycle is compared with the columns expected
  // of it, and so are the column pins a cycle later. A write of whole
  // columns reaches them in the cycle after its grant, and the same port's
  // read of those bytes is granted in that cycle. A byte write reads its
  // columns, asks for the write-back three cycles after the grant and is
  // granted to the client there, on idle banks at once. The read follows in
  // the next cycle and returns the merged bytes.
  int unsigned timed_writes [2];

  function automatic logic [63:0] arb_written();
    return u_dut.ram_ce & u_dut.ram_we;
  endfunction

  function automatic logic [63:0] arb_read();
    return u_dut.ram_ce & ~u_dut.ram_we;
  endfunction

  function automatic logic [63:0] pins_written();
    return u_dut.col_ce & u_dut.col_we;
  endfunction

  function automatic logic [63:0] pins_read();
    return u_dut.col_ce & ~u_dut.col_we;
  endfunction

  task automatic write_then_read(input int unsigned port, input logic partial);
    int unsigned         bytes;
    int unsigned         a;
    logic [127:0]        wdata;
    logic [15:0]         strb;
    logic [63:0]         cols;
    logic [127:0]        expected;
    logic                granted;
    logic                is_partial;
    string               form;
    bytes = (port == 0) ? 16 : 4;
    if (partial) begin
      form = "partial";
    end else begin
      form = "full";
    end
    a     = (port == 0) ? client_addr(REGION_DMA, 16) & (MEM_BYTES - 16) : client_addr(REGION_HOST, 16) & (MEM_BYTES - 4);
    wdata = {draw(), draw(), draw(), draw()};
    strb  = '1;
    if (partial) begin
      int unsigned column;
      int unsigned half;
      column = below(bytes / 2);
      half   = below(2);
      strb   = 16'(draw());
      strb[2*column + half]     = 1'b1;
      strb[2*column + 1 - half] = 1'b0;
    end
    strb  = (port == 0) ? strb : {12'b0, strb[3:0]};

    // columns of the write, and whether any of them is partial
    cols       = '0;
    is_partial = 1'b0;
    for (int j = 0; j < bytes / 2; j++) begin
      if (strb[2*j] || strb[2*j+1]) cols[((a % 128) / 2 + j) % 64] = 1'b1;
      if (strb[2*j] != strb[2*j+1]) is_partial = 1'b1;
    end
    check(is_partial == partial, "write timing: strobe drawn wrong");

    // write, presented on idle banks
    @(negedge clk);
    if (port == 0) begin
      vm_dma.req   = 1'b1;
      vm_dma.we    = 1'b1;
      vm_dma.addr  = vmaddr_t'(a);
      vm_dma.wdata = wdata;
      vm_dma.wstrb = strb;
    end else begin
      vm_host.req   = 1'b1;
      vm_host.we    = 1'b1;
      vm_host.addr  = vmaddr_t'(a);
      vm_host.wdata = wdata[31:0];
      vm_host.wstrb = strb[3:0];
    end
    #1;
    granted = (port == 0) ? vm_dma.gnt : vm_host.gnt;
    check(granted == !partial, $sformatf("port %0d %s write to %h: gnt %0d in its first cycle", port, form, a,
                                         granted));
    check(arb_written() == (partial ? '0 : cols) && arb_read() == (partial ? cols : '0),
          $sformatf("port %0d %s write to %h: arbiter writes %h, reads %h in the grant cycle", port, form, a,
                    arb_written(), arb_read()));

    // a byte write reads, then asks for its write-back
    if (partial) begin
      for (int n = 1; n <= MERGE_CYCLES; n++) begin
        @(negedge clk);
        #1;
        granted = (port == 0) ? vm_dma.gnt : vm_host.gnt;
        if (n == 1) begin
          check(pins_read() == cols && pins_written() == '0,
                $sformatf("port %0d byte write to %h: pins read %h, write %h after the grant", port, a,
                          pins_read(), pins_written()));
        end
        if (n < MERGE_CYCLES) begin
          check(!granted && arb_written() == '0,
                $sformatf("port %0d byte write to %h: gnt %0d, arbiter writes %h %0d cycles after the read",
                          port, a, granted, arb_written(), n));
        end else begin
          check(granted && arb_written() == cols,
                $sformatf("port %0d byte write to %h: write-back gnt %0d, arbiter writes %h, expected %h",
                          port, a, granted, arb_written(), cols));
        end
      end
    end
    for (int i = 0; i < bytes; i++) begin
      if (strb[i]) model[a + i] = wdata[8*i +: 8];
      expected[8*i +: 8] = model[a + i];
    end

    // read of the same bytes, presented in the next cycle
    @(negedge clk);
    if (port == 0) begin
      vm_dma.we = 1'b0;
    end else begin
      vm_host.we = 1'b0;
    end
    #1;
    granted = (port == 0) ? vm_dma.gnt : vm_host.gnt;
    check(pins_written() == cols,
          $sformatf("port %0d %s write to %h: pins write %h, expected %h", port, form, a, pins_written(), cols));
    check(granted, $sformatf("port %0d read after a %s write not granted at once", port, form));

    @(negedge clk);
    vm_dma.req  = 1'b0;
    vm_host.req = 1'b0;
    repeat (READ_CYCLES - 1) @(negedge clk);
    #1;
    if (port == 0) begin
      check(vm_dma.rvalid && vm_dma.rdata == expected,
            $sformatf("DMA read right after a write to %h: %h, expected %h", a, vm_dma.rdata, expected));
    end else begin
      check(vm_host.rvalid && vm_host.rdata == expected[31:0],
            $sformatf("host read right after a write to %h: %h, expected %h", a, vm_host.rdata, expected[31:0]));
    end
    timed_writes[port]++;
  endtask

  task automatic test_write_timing(input int unsigned count);
    vsync();
    idle(4);
    repeat (count) begin
      write_then_read(below(2), below(2) == 0);
    end
    check(timed_writes[0] > 0 && timed_writes[1] > 0, "write timing: a port was never drawn");
    $display("  %0d DMA and %0d host writes timed, each followed by a read", timed_writes[0], timed_writes[1]);
  endtask

  // BYTE WRITE MEETING OTHER WRITES
  // A host byte write is presented on idle banks in cycle t, and a
  // fixed-path store, a context row, a DMA beat or a scheduler store reaches
  // the arbiter for the same element in cycle t+d. From d = 1 the element is
  // held, and d = 3 is the write-back's own request. A fixed-path store or a
  // context row (d = 0 to 3) ends under the host's byte. A DMA beat or a
  // scheduler store (d = 1 to 3) waits and ends over it. The element is read
  // back through the fixed path. The monitors show that each kind met the
  // hold in its own way, so the cases are not vacuous.
  typedef enum int {
    MEET_FIXED,
    MEET_CTX,
    MEET_DMA,
    MEET_SCHED
  } meet_e;

  int unsigned meet_merged;       // fixed or context writes at the pins of the held element
  int unsigned meet_dma_waits;    // DMA writes kept off the held element
  int unsigned meet_sched_waits;  // scheduler stores kept off the held element
  int unsigned free_dma_grants;   // DMA writes granted on other rows of a held column
  int unsigned free_sched_grants; // scheduler stores granted on other rows of a held column
  int unsigned sched_lead;        // cycles from a lone scatter on the issue bus to its grant

  always @(posedge clk) begin
    if (rst_n && u_dut.hold[1]) begin
      for (int k = 0; k < VM_BANKS * VM_COLS; k++) begin
        if (u_dut.hold_cols[1][k]) begin
          if (u_dut.col_write[k] && u_dut.col_row[k] == u_dut.hold_row[1]) meet_merged++;
          if (u_dut.sched_use[k] && u_dut.sched_we[k] && u_dut.sched_row[k] != u_dut.hold_row[1]) free_sched_grants++;
          if (u_dut.u_sched.req_q[k] && u_dut.sched_we[k] && u_dut.sched_row[k] == u_dut.hold_row[1]) meet_sched_waits++;
        end
      end
      if (u_dut.client_want[0] && u_dut.client_we[0] != '0 && (u_dut.client_need[0] & u_dut.hold_cols[1]) != '0) begin
        if (u_dut.client_row[0] == u_dut.hold_row[1]) begin
          if (!u_dut.client_grant[0]) meet_dma_waits++;
        end else if (u_dut.client_grant[0]) begin
          free_dma_grants++;
        end
      end
    end
  end

  // Host byte write of one byte, held until the client's gnt.
  task automatic host_byte_write(input int unsigned a, input logic [3:0] strobe, input logic [31:0] value);
    vm_host.req   = 1'b1;
    vm_host.we    = 1'b1;
    vm_host.addr  = vmaddr_t'(a);
    vm_host.wdata = value;
    vm_host.wstrb = strobe;
    #1;
    while (!vm_host.gnt) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    vm_host.req = 1'b0;
  endtask

  task automatic dma_beat(input int unsigned a, input logic [127:0] value);
    vm_dma.req   = 1'b1;
    vm_dma.we    = 1'b1;
    vm_dma.addr  = vmaddr_t'(a);
    vm_dma.wdata = value;
    vm_dma.wstrb = '1;
    #1;
    while (!vm_dma.gnt) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    vm_dma.req = 1'b0;
  endtask

  // One-lane strided store of value at a.
  task automatic sched_store(input int unsigned a, input logic [15:0] value);
    vreg_t data;
    data = random_vec();
    data[15:0] = value;
    sched_op(K_STRIDED, 1'b0, a, 2, '0, data, pmask_t'(1), 5'd20);
  endtask

  // The scheduler's lead is found once on idle banks, so its store can be
  // aimed at a cycle of the merge.
  task automatic measure_sched_lead();
    int unsigned start;
    vsync();
    idle(4);
    fork
      sched_store(REGION_SCHED + 2 * below(4096), 16'(draw()));
      begin
        @(negedge clk);
        #1;
        start = cyc;
        while (u_dut.sched_use == '0) begin
          @(negedge clk);
          #1;
        end
        sched_lead = cyc - start;
      end
    join
    vsync();
    idle(4);
  endtask

  task automatic byte_write_meets(input meet_e kind, input int unsigned d);
    int unsigned  e;
    int unsigned  hb;
    logic [3:0]   strobe;
    logic [7:0]   host_byte;
    logic [15:0]  other;
    logic [15:0]  outcome;
    int unsigned  lead;
    ctx_row_t     row_value;
    logic [127:0] beat;

    // element in the host region, away from the fixed-path region's use here
    e         = (REGION_HOST + 2 * below(REGION_SPAN / 2)) & (MEM_BYTES - 2);
    hb        = below(2);
    strobe    = 4'b0001 << ((e & 2) + hb);
    host_byte = 8'(draw());
    other     = 16'(draw());
    for (int w = 0; w < CTX_ROW_W / 32; w++) row_value[32*w +: 32] = draw();
    beat      = {draw(), draw(), draw(), draw()};
    if (kind == MEET_CTX) other = row_value[8*(e % CTX_ROW_BYTES) +: 16];
    if (kind == MEET_DMA) other = beat[8*(e % 16) +: 16];

    // leads in negedges from the common start: the host goes in cycle t
    lead = (kind == MEET_SCHED) ? sched_lead : 1;
    vsync();
    idle(4);
    fork
      begin
        repeat (lead + 1) @(negedge clk);
        host_byte_write(e & ~3, strobe, {4{host_byte}});
      end
      begin
        unique case (kind)
          MEET_FIXED: begin
            repeat (d) @(negedge clk);
            scalar_op(LS_SH, e, 0, '1, word_t'(other));
          end
          MEET_CTX: begin
            repeat (d + 1) @(negedge clk);
            ctx_port.req   = 1'b1;
            ctx_port.we    = 1'b1;
            ctx_port.addr  = vmaddr_t'(e & ~(CTX_ROW_BYTES - 1));
            ctx_port.wdata = row_value;
            ctx_port.wstrb = '1;
            @(negedge clk);
            ctx_port.req = 1'b0;
          end
          MEET_DMA: begin
            repeat (d + 2) @(negedge clk);
            dma_beat(e & ~15, beat);
          end
          default: begin
            repeat (d) @(negedge clk);
            sched_store(e, other);
          end
        endcase
      end
    join
    vsync();
    idle(8);

    // the stated outcome, and the rest of the other write in the model
    if (kind == MEET_CTX) begin
      for (int i = 0; i < CTX_ROW_BYTES; i++) model[(e & ~(CTX_ROW_BYTES - 1)) + i] = row_value[8*i +: 8];
    end
    if (kind == MEET_DMA) begin
      for (int i = 0; i < 16; i++) model[(e & ~15) + i] = beat[8*i +: 8];
    end
    outcome = other;
    if (kind == MEET_FIXED || kind == MEET_CTX) begin
      outcome[8*hb +: 8] = host_byte;
    end
    model_write_half(e, outcome);
    scalar_op(LS_LHU, e, 0, '1, '0);
    vsync();
    idle(8);
  endtask

  // A byte write held on one element while a DMA beat, a scheduler store and
  // the host's next byte write go to other rows of the same column. The DMA
  // beat and the scheduler store are granted during the hold, and the next
  // byte write in the cycle after the first one's gnt.
  task automatic byte_write_other_rows();
    int unsigned e;
    int unsigned other_row_dma;
    int unsigned other_row_sched;
    int unsigned other_row_host;
    int unsigned first_gnt;
    int unsigned second_read;
    logic [7:0]  first_byte;
    logic [7:0]  second_byte;
    logic [127:0] beat;
    logic [15:0]  sched_value;
    int unsigned  hb;

    e               = (REGION_HOST + 2 * below(REGION_SPAN / 8)) & (MEM_BYTES - 2);
    other_row_dma   = e + 128 * (1 + below(8));
    other_row_host  = e + 128 * (9 + below(8));
    other_row_sched = e + 128 * (17 + below(8));
    hb              = below(2);
    first_byte      = 8'(draw());
    second_byte     = 8'(draw());
    beat            = {draw(), draw(), draw(), draw()};
    sched_value     = 16'(draw());
    first_gnt       = 0;
    second_read     = 0;
    vsync();
    idle(4);
    fork
      begin
        repeat (sched_lead + 1) @(negedge clk);
        host_byte_write(e & ~3, 4'b0001 << ((e & 2) + hb), {4{first_byte}});
        first_gnt = cyc - 1;
        host_byte_write(other_row_host & ~3, 4'b0001 << ((other_row_host & 2) + hb), {4{second_byte}});
      end
      begin
        repeat (sched_lead + 2) @(negedge clk);
        dma_beat(other_row_dma & ~15, beat);
      end
      begin
        repeat (2) @(negedge clk);
        sched_store(other_row_sched, sched_value);
      end
      begin
        // the second byte write's read is the first read grant after the first gnt
        @(negedge clk);
        #1;
        while (first_gnt == 0 || !(u_dut.client_grant[1] && !u_dut.u_host_port.wb_q && cyc > first_gnt)) begin
          @(negedge clk);
          #1;
        end
        second_read = cyc;
      end
    join
    vsync();
    idle(8);
    check(second_read == first_gnt + 1, $sformatf("next byte write read in cycle %0d after the gnt in %0d",
                                                  second_read, first_gnt));
    model[e + hb]              = first_byte;
    model[other_row_host + hb] = second_byte;
    for (int i = 0; i < 16; i++) model[(other_row_dma & ~15) + i] = beat[8*i +: 8];
    scalar_op(LS_LHU, e, 0, '1, '0);
    scalar_op(LS_LHU, other_row_host, 0, '1, '0);
    scalar_op(LS_LHU, other_row_dma, 0, '1, '0);
    scalar_op(LS_LHU, other_row_sched, 0, '1, '0);
    vsync();
    idle(8);
  endtask

  task automatic test_byte_write_meets();
    int unsigned merged_before;
    int unsigned dma_before;
    int unsigned sched_before;
    measure_sched_lead();
    $display("  scheduler store granted %0d cycles after it is on the issue bus", sched_lead);
    byte_write_meets(MEET_FIXED, 0);
    byte_write_meets(MEET_CTX, 0);
    for (int d = 1; d <= 3; d++) begin
      merged_before = meet_merged;
      byte_write_meets(MEET_FIXED, d);
      check(meet_merged > merged_before, $sformatf("fixed store %0d cycles into the merge never met the hold", d));
      merged_before = meet_merged;
      byte_write_meets(MEET_CTX, d);
      check(meet_merged > merged_before, $sformatf("context row %0d cycles into the merge never met the hold", d));
      dma_before = meet_dma_waits;
      byte_write_meets(MEET_DMA, d);
      check(meet_dma_waits > dma_before, $sformatf("DMA beat %0d cycles into the merge never waited", d));
      sched_before = meet_sched_waits;
      byte_write_meets(MEET_SCHED, d);
      check(meet_sched_waits > sched_before, $sformatf("scheduler store %0d cycles into the merge never waited", d));
    end
    repeat (8) byte_write_other_rows();
    check(free_dma_grants > 0, "no DMA beat granted on another row of a held column");
    check(free_sched_grants > 0, "no scheduler store granted on another row of a held column");
    $display("  %0d merged writes, %0d DMA and %0d scheduler cycles held off, %0d DMA and %0d scheduler grants on other rows",
             meet_merged, meet_dma_waits, meet_sched_waits, free_dma_grants, free_sched_grants);
  endtask

  // Client addresses are kept in one bank when bank < 16.
  function automatic int unsigned client_addr(input int unsigned region, input int unsigned bank);
    int unsigned a;
    a = region + below(REGION_SPAN);
    if (bank < VM_BANKS) begin
      a = (a & ~32'h78) | (bank << 3);
    end
    return a;
  endfunction

  // A rest above zero idles the client for rest to 2*rest-1 cycles after each access.
  task automatic dma_traffic(input int unsigned count, input int unsigned bank, input int unsigned rest);
    repeat (count) begin
      dma_access(client_addr(REGION_DMA, bank & ~1), below(2) == 0);
      repeat (below(3)) @(negedge clk);
      if (rest > 0) idle(rest + below(rest));
    end
  endtask

  task automatic host_traffic(input int unsigned count, input int unsigned bank, input int unsigned rest);
    repeat (count) begin
      host_access(client_addr(REGION_HOST, bank), below(2) == 0);
      repeat (below(3)) @(negedge clk);
      if (rest > 0) idle(rest + below(rest));
    end
  endtask

  // TESTS
  task automatic test_unit_stride();
    int unsigned bases [3];
    bases[0] = REGION_FIXED + 32'h0400;
    bases[1] = REGION_FIXED + 32'h1FC0;       // crosses rows
    bases[2] = MEM_BYTES - 64;                // wraps past the top of memory
    for (int b = 0; b < 3; b++) begin
      for (int offset = 0; offset < 64; offset += 2) begin
        int unsigned addr;
        addr = (bases[b] + offset) & (MEM_BYTES - 1);
        fixed_vstore(addr, (below(2) == 0) ? '1 : pmask_t'(draw()), random_vec(), below(2) == 0);
        fixed_vload(addr, '1, 5'(below(16)), below(2) == 0);
        fixed_vload(addr + 2 * below(8), pmask_t'(draw()), 5'(below(16)), 1'b0);
      end
    end
  endtask

  task automatic test_scalar(input int unsigned count);
    opcode_t codes [10];
    codes = '{LS_LB, LS_LBU, LS_LH, LS_LHU, LS_LW, LS_SB, LS_SH, LS_SW, LS_SB, LS_LBU};
    repeat (count) begin
      int unsigned base;
      base = REGION_FIXED + below(32'h800);
      scalar_op(codes[below(10)], base, int'(below(256)) - 128, (below(3) == 0) ? pmask_t'(draw()) : '1,
                draw());
      if (below(4) == 0) begin
        fixed_vload(base & ~1, '1, 5'(below(16)), 1'b0);
      end
    end
  endtask

  task automatic test_sched(input int unsigned count);
    logic store_since_sync;
    store_since_sync = 1'b0;
    repeat (count) begin
      sched_kind_e kind;
      logic        is_load;
      int unsigned base;
      int unsigned stride;
      vreg_t       index;
      int unsigned pick;

      pick    = below(6);
      kind    = (pick < 2) ? K_STRIDED : (pick < 5) ? K_INDEXED : K_CIRCULAR;
      is_load = (kind == K_CIRCULAR) || below(2) == 0;
      base    = REGION_SCHED + below(32'h8000);

      // Strides: unit, one bank, one address, random and negative
      unique case (below(5))
        0: stride = 2;
        1: stride = 128;
        2: stride = 0;
        3: stride = below(512);
        default: stride = -below(300);
      endcase

      // Indices: random, one bank, few distinct addresses
      index = random_vec();
      for (int i = 0; i < LANES16; i++) begin
        unique case (pick % 3)
          0: index[i*16 +: 16] = 16'(below(16384));
          1: index[i*16 +: 16] = 16'(64 * below(64) + 3);
          default: index[i*16 +: 16] = 16'(below(4));
        endcase
      end

      // A gather after a scatter waits for the scatter, as vsync asks
      if (is_load && store_since_sync) begin
        vsync();
        store_since_sync = 1'b0;
      end
      if (!is_load) begin
        store_since_sync = 1'b1;
      end

      sched_op(kind, is_load, base, stride, index, random_vec(), (below(3) == 0) ? pmask_t'(draw()) : '1,
               5'(16 + below(16)));

      // Fixed-path traffic between scheduler ops
      repeat (below(3)) begin
        if (below(2) == 0) begin
          fixed_vload(REGION_FIXED + 2 * below(4096), pmask_t'(draw()), 5'(below(16)), 1'b0);
        end else begin
          fixed_vstore(REGION_FIXED + 2 * below(4096), pmask_t'(draw()), random_vec(), 1'b0);
        end
      end
    end
    vsync();
  endtask

  // Combining: lanes on one word, or on one address, take one bank access,
  // so such an op finishes in far fewer than 32 cycles. Lanes on 32 rows of
  // one bank take one row a cycle.
  task automatic timed_op(input sched_kind_e kind, input logic is_load, input int unsigned stride,
                          input vreg_t index, output int unsigned cycles);
    int unsigned start;
    vsync();
    sched_op(kind, is_load, REGION_SCHED + 2 * below(16384), stride, index, random_vec(), '1, 5'd30);
    start = cyc;
    vsync();
    cycles = cyc - start;
  endtask

  task automatic test_combine();
    int unsigned cycles;
    vreg_t       same;
    for (int i = 0; i < LANES16; i++) same[i*16 +: 16] = 16'd77;

    timed_op(K_STRIDED, 1'b1, 0, '0, cycles);
    check(cycles < 16, $sformatf("gather of one address took %0d cycles", cycles));
    timed_op(K_INDEXED, 1'b1, 0, same, cycles);
    check(cycles < 16, $sformatf("indexed gather of one address took %0d cycles", cycles));
    timed_op(K_STRIDED, 1'b0, 0, '0, cycles);
    check(cycles < 16, $sformatf("scatter to one address took %0d cycles", cycles));
    timed_op(K_STRIDED, 1'b1, 2, '0, cycles);
    check(cycles < 16, $sformatf("unit-stride gather took %0d cycles", cycles));
    for (int i = 0; i < LANES16; i++) same[i*16 +: 16] = 16'(i % 4);
    timed_op(K_INDEXED, 1'b0, 0, same, cycles);
    check(cycles < 16, $sformatf("scatter to one 64-bit word took %0d cycles", cycles));
    timed_op(K_INDEXED, 1'b1, 0, same, cycles);
    check(cycles < 16, $sformatf("gather of one 64-bit word took %0d cycles", cycles));
    timed_op(K_STRIDED, 1'b1, 128, '0, cycles);
    check(cycles >= 32, $sformatf("gather of 32 rows in one bank took only %0d cycles", cycles));
    $display("  one-bank gather of 32 rows: %0d cycles", cycles);
  endtask

  // Strided loads hammer one bank while the fixed path, DMA and host use it
  // too. Two threads share the LS slot, and present() gives each cycle to one.
  task automatic test_hammer(input int unsigned bank, input int unsigned ops, input int unsigned rest);
    logic sched_done;
    sched_done = 1'b0;
    fork
      begin
        for (int n = 0; n < ops; n++) begin
          sched_op(K_STRIDED, 1'b1, REGION_SCHED + (bank << 3) + 256 * below(64), 128, '0, '0,
                   '1, 5'(16 + (n % 16)));
        end
        vsync();
        sched_done = 1'b1;
      end
      begin
        while (!sched_done) begin
          if (below(2) == 0) begin
            fixed_vload(REGION_FIXED + (bank << 3) + 128 * below(256), '1, 5'(below(16)), 1'b0);
          end else begin
            idle(1);
          end
        end
      end
      dma_traffic(ops * 2, bank, rest);
      host_traffic(ops * 2, bank, rest);
    join
  endtask

  // Reset with gathers, scatters and fixed loads still in flight. The
  // scatters write a scratch area, which is written again from the model
  // through the DMA port after the reset, since a reset may cut a scatter
  // short. The DMA is idle at the reset, as the specification requires for a
  // reset of the core alone.
  task automatic test_reset();
    int unsigned scratch;
    scratch = REGION_SCHED + 32'hC000;
    for (int n = 0; n < 4; n++) begin
      sched_op(K_STRIDED, n % 2 == 0, (n % 2 == 0) ? REGION_SCHED + 8 * n : scratch + 8 * n, 128, '0, random_vec(),
               '1, 5'(20 + n));
    end
    fixed_vload(REGION_FIXED + 64, '1, 5'd1, 1'b0);
    fixed_vload(REGION_FIXED + 128, '1, 5'd2, 1'b0);
    @(negedge clk);
    check(status.sched_window_full, "four scheduler ops in the window when reset is applied");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    exp_vrf.delete();
    exp_sreg.delete();
    exp_sched_bytes.delete();
    gather_order.delete();
    holes.delete();
    rst_n = 1'b1;
    #1;
    check(status.sched_empty && !status.sched_window_full && !status.sched_queue_full && status.gather_busy == '0 && !status.age_hold,
          "status after reset");
    repeat (40) begin
      @(negedge clk);
      #1;
      check(!vrf_wr.en && !sreg_wr.en && !trace.store && trace.sched_store == '0 && !vm_dma.rvalid,
            "quiet after reset");
    end
    write_model_range(scratch, 32'h1000);
  endtask

  // OVERLAP AND ORDER
  // Scheduler ops follow each other with no vsync on 1 KiB, so most pairs
  // share addresses: store after load, load after store and store after
  // store. The model takes every op whole at issue, so a later op passing an
  // earlier one on an address shows as a wrong gather lane, a wrong byte in
  // the read-back, or a scheduler byte written twice.
  task automatic test_overlap(input int unsigned count, input int unsigned span);
    int unsigned base;
    base = REGION_SCHED + 32'h8000;
    repeat (count) begin
      sched_kind_e kind;
      logic        is_load;
      vreg_t       index;
      int unsigned stride;
      int unsigned pick;
      pick    = below(8);
      kind    = (pick < 2) ? K_STRIDED : (pick < 7) ? K_INDEXED : K_CIRCULAR;
      is_load = (kind == K_CIRCULAR) || below(2) == 0;
      stride  = (below(2) == 0) ? 2 * below(4) : 128;
      for (int i = 0; i < LANES16; i++) begin
        index[i*16 +: 16] = 16'(below(span / 2));
      end
      sched_op(kind, is_load, base + 2 * below(16), stride, index, random_vec(),
               (below(4) == 0) ? pmask_t'(draw()) : '1, 5'(16 + below(16)));
    end
    vsync();
  endtask

  // Lanes of a later op use columns that earlier ops leave idle in the same
  // cycle. A stream of random gathers over all banks reports its rate.
  task automatic test_stream(input int unsigned ops, input logic conflict_free, input logic mixed);
    int unsigned start;
    int unsigned cycles;
    vsync();
    start = cyc;
    for (int n = 0; n < ops; n++) begin
      vreg_t       index;
      logic        is_load;
      int unsigned columns [64];
      for (int c = 0; c < 64; c++) columns[c] = c;
      for (int c = 63; c > 0; c--) begin
        int unsigned other;
        int unsigned held;
        other          = below(c + 1);
        held           = columns[c];
        columns[c]     = columns[other];
        columns[other] = held;
      end
      for (int i = 0; i < LANES16; i++) begin
        index[i*16 +: 16] = conflict_free ? 16'(64 * below(128) + columns[i]) : 16'(below(8192));
      end
      is_load = !mixed || n % 2 == 0;
      sched_op(K_INDEXED, is_load, is_load ? REGION_SCHED : REGION_SCHED + 32'h4000, 0, index, random_vec(), '1,
               5'(16 + n % 8));
    end
    vsync();
    cycles = cyc - start;
    $display("  %0d %s: %0d cycles, %0d.%02d elements per cycle", ops,
             mixed ? "mixed gathers and scatters" : conflict_free ? "conflict-free gathers" : "random gathers",
             cycles, 32 * ops / cycles, (3200 * ops / cycles) % 100);
  endtask

  // A finished gather behind a fixed-path load in every cycle asks for a
  // hole after AGE_LIMIT cycles, so it is written while the loads go on.
  task automatic test_port_starve();
    vsync();
    sched_op(K_STRIDED, 1'b1, REGION_SCHED + 2 * below(1024), 2, '0, '0, '1, 5'd31);
    repeat (80) begin
      fixed_vload(REGION_FIXED + 2 * below(4096), '1, 5'(below(16)), 1'b0);
    end
    check(gather_order.size() == 0, "gather kept off the LS port by a stream of fixed-path loads");
    vsync();
  endtask

  // Every byte of memory read back through the fixed path.
  // CONTEXT ROWS
  // The engine's rows go one a cycle with no gap, granted at once. Read data
  // is expected from the model at the grant and checked when it returns, in
  // grant order.
  localparam int unsigned CTX_ROWS = 41;

  ctx_row_t ctx_expected [$];
  int unsigned ctx_reads_back;
  int unsigned ctx_client_waits;     // cycles a DMA or host request waits beside a context row

  always @(posedge clk) begin
    if (rst_n && ctx_port.req && ((vm_dma.req && !vm_dma.gnt) || (vm_host.req && !vm_host.gnt))) begin
      ctx_client_waits++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && ctx_port.rvalid) begin
      if (ctx_expected.size() == 0) begin
        check(1'b0, "context read data with no read granted");
      end else begin
        ctx_row_t expected;
        expected = ctx_expected.pop_front();
        check(ctx_port.rdata == expected, $sformatf("context row read back wrong: %h", ctx_port.rdata ^ expected));
        ctx_reads_back++;
      end
    end
  end

  task automatic ctx_burst(input int unsigned base, input logic we);
    for (int unsigned r = 0; r < CTX_ROWS; r++) begin
      ctx_row_t value;
      int unsigned a;
      a = base + CTX_ROW_BYTES * r;
      for (int w = 0; w < CTX_ROW_W / 32; w++) value[32*w +: 32] = draw();
      @(negedge clk);
      ctx_port.req   = 1'b1;
      ctx_port.we    = we;
      ctx_port.addr  = vmaddr_t'(a);
      ctx_port.wdata = value;
      ctx_port.wstrb = '1;
      #1;
      check(ctx_port.gnt === 1'b1, "context row not granted in its cycle");
      if (we) begin
        for (int i = 0; i < CTX_ROW_BYTES; i++) model[a + i] = value[8*i +: 8];
      end else begin
        for (int i = 0; i < CTX_ROW_BYTES; i++) value[8*i +: 8] = model[a + i];
        ctx_expected.push_back(value);
      end
    end
    @(negedge clk);
    ctx_port.req = 1'b0;
  endtask

  // Save and restore bursts of both areas, with DMA and host traffic below
  // the areas waiting beside them.
  task automatic test_ctx(input int unsigned rounds);
    int unsigned reads;
    reads = 0;
    for (int unsigned n = 0; n < rounds; n++) begin
      fork
        begin
          ctx_burst(n[0] ? CTX_AREA1_BASE : CTX_AREA0_BASE, 1'b1);
          idle(below(3));
          ctx_burst(n[0] ? CTX_AREA0_BASE : CTX_AREA1_BASE, 1'b0);
          reads += CTX_ROWS;
        end
        dma_traffic(8, 16, 2);
        repeat (8) begin
          host_access(REGION_HOST + below(CTX_AREA0_BASE - REGION_HOST), below(2) == 0);
          idle(1 + below(4));
        end
      join
    end
    idle(4);
    check(ctx_expected.size() == 0 && ctx_reads_back == reads,
          $sformatf("%0d context reads returned of %0d", ctx_reads_back, reads));
    check(ctx_client_waits > 0, "no client waited beside a context row");
    $display("  %0d context rows read back, %0d client cycles waiting beside context rows", ctx_reads_back,
             ctx_client_waits);
  endtask

  // AIMED RESETS
  // Each client is caught with a bank write in the arbiter, or a cycle later
  // in the bank request registers, in the cycle in which rst_n falls. No
  // column may be written at a clock edge that samples rst_n low, and none
  // is enabled in the cycle after it. The aim is judged on the client's own
  // request, which the reset does not clear until that edge. The bytes the
  // write would have changed keep their old value in the model.
  logic        powered_up;
  int unsigned reset_edges;
  logic        reset_seen;

  always @(posedge clk) begin
    if (reset_seen) begin
      check(u_dut.col_ce == '0, $sformatf("bank columns %h enabled after a reset edge", u_dut.col_ce));
    end
    reset_seen = !rst_n && powered_up;
    if (!rst_n && powered_up) begin
      check(arb_written() == '0 && pins_written() == '0,
            $sformatf("bank columns %h, pins %h written in a reset cycle", arb_written(), pins_written()));
      reset_edges++;
    end
  end

  typedef enum int {
    AIM_FIXED_STORE,
    AIM_FIXED_BYTE,
    AIM_SCATTER,
    AIM_DMA_MERGE,
    AIM_HOST_MERGE,
    AIM_CONTEXT
  } aim_e;

  function automatic logic aim_due(input aim_e aim);
    unique case (aim)
      AIM_FIXED_STORE: return u_dut.u_fixed.acc_q.valid && u_dut.u_fixed.acc_q.store && !u_dut.u_fixed.acc_q.merge
                              && u_dut.u_fixed.acc_use_q != '0;
      AIM_FIXED_BYTE:  return u_dut.u_fixed.sb_wb_q;
      AIM_SCATTER:     return (u_dut.u_sched.req_q & u_dut.u_sched.req_we_q & ~u_dut.sched_block) != '0;
      AIM_DMA_MERGE:   return u_dut.u_dma_port.wb_q && u_dut.client_grant[0];
      AIM_HOST_MERGE:  return u_dut.u_host_port.wb_q && u_dut.client_grant[1];
      default:         return u_dut.ctx_use_q && u_dut.ctx_we_q;
    endcase
  endfunction

  // Waits at falling edges for the aimed write and drops rst_n there, or a
  // cycle later when the write stands in the bank request registers.
  task automatic reset_at(input aim_e aim, input logic late);
    int unsigned waited;
    waited = 0;
    #1;
    while (!aim_due(aim) && waited < 200) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(aim_due(aim), $sformatf("aimed reset %s: the write never came due", aim.name()));
    if (late) begin
      @(negedge clk);
      #1;
      check(pins_written() != '0, $sformatf("aimed reset %s: no write in the request registers", aim.name()));
    end
    rst_n          = 1'b0;
    vm_dma.req     = 1'b0;
    vm_host.req    = 1'b0;
    ctx_port.req   = 1'b0;
    repeat (2) @(negedge clk);
    exp_vrf.delete();
    exp_sreg.delete();
    exp_trace.delete();
    exp_sched_bytes.delete();
    gather_order.delete();
    holes.delete();
    rst_n = 1'b1;
    idle(2);
  endtask

  task automatic test_aimed_reset();
    int unsigned edges_before;
    edges_before = reset_edges;
    aimed_resets(1'b0);
    aimed_resets(1'b1);
    check(reset_edges - edges_before == 24, $sformatf("%0d reset edges checked in twelve aimed resets",
                                                      reset_edges - edges_before));
    $display("  twelve aimed resets, %0d reset edges checked in all", reset_edges);
  endtask

  task automatic aimed_resets(input logic late);
    int unsigned a;
    logic [7:0]  old_bytes [VBYTES];

    // fixed-path store in its access stage
    a = REGION_FIXED + 2 * below(4096);
    for (int i = 0; i < VBYTES; i++) old_bytes[i] = model[(a + i) % MEM_BYTES];
    fixed_vstore(a, '1, random_vec(), 1'b0);
    reset_at(AIM_FIXED_STORE, late);
    for (int i = 0; i < VBYTES; i++) model[(a + i) % MEM_BYTES] = old_bytes[i];

    // sb write-back
    a = REGION_FIXED + below(8192);
    old_bytes[0] = model[a];
    scalar_op(LS_SB, a, 0, '1, draw());
    reset_at(AIM_FIXED_BYTE, late);
    model[a] = old_bytes[0];

    // strided scatter on one bank, cut short, so its scratch area is
    // written again from the model afterwards
    vsync();
    sched_op(K_STRIDED, 1'b0, REGION_SCHED + 32'hC000 + 8 * below(16), 128, '0, random_vec(), '1, 5'd20);
    reset_at(AIM_SCATTER, late);
    write_model_range(REGION_SCHED + 32'hC000, 32'h1000);

    // partial-column DMA and host writes at their write-back
    for (int port = 0; port < 2; port++) begin
      logic [3:0] strobe;
      a      = (port == 0) ? client_addr(REGION_DMA, 16) & (MEM_BYTES - 16) : client_addr(REGION_HOST, 16) & (MEM_BYTES - 4);
      strobe = 4'b0001 << below(4);
      @(negedge clk);
      if (port == 0) begin
        vm_dma.req   = 1'b1;
        vm_dma.we    = 1'b1;
        vm_dma.addr  = vmaddr_t'(a);
        vm_dma.wdata = {draw(), draw(), draw(), draw()};
        vm_dma.wstrb = 16'(strobe);
      end else begin
        vm_host.req   = 1'b1;
        vm_host.we    = 1'b1;
        vm_host.addr  = vmaddr_t'(a);
        vm_host.wdata = draw();
        vm_host.wstrb = strobe;
      end
      reset_at((port == 0) ? AIM_DMA_MERGE : AIM_HOST_MERGE, late);
    end

    // context row write, one cycle after its request
    a = CTX_AREA0_BASE + CTX_ROW_BYTES * below(CTX_ROWS);
    @(negedge clk);
    ctx_port.req   = 1'b1;
    ctx_port.we    = 1'b1;
    ctx_port.addr  = vmaddr_t'(a);
    for (int w = 0; w < CTX_ROW_W / 32; w++) ctx_port.wdata[32*w +: 32] = draw();
    ctx_port.wstrb = '1;
    @(negedge clk);
    ctx_port.req = 1'b0;
    reset_at(AIM_CONTEXT, late);
  endtask

  task automatic sweep();
    for (int unsigned a = 0; a < MEM_BYTES; a += 64) begin
      fixed_vload(a, '1, 5'(a[9:6]), 1'b0);
    end
    idle(8);
  endtask

  // MAIN
  initial begin
    rst_n     = 1'b0;
    powered_up  = 1'b0;
    reset_edges = 0;
    reset_seen  = 1'b0;
    issue.op  = '0;
    port_data = '0;
    agu_addr  = '0;
    agu_elems = '0;
    next_tag  = '0;
    next_free = 0;
    cyc       = 0;
    vm_dma.req  = 1'b0;
    vm_dma.we   = 1'b0;
    vm_dma.addr = '0;
    vm_dma.wdata = '0;
    vm_dma.wstrb = '0;
    vm_host.req  = 1'b0;
    vm_host.we   = 1'b0;
    vm_host.addr = '0;
    vm_host.wdata = '0;
    vm_host.wstrb = '0;
    ctx_port.req   = 1'b0;
    ctx_port.we    = 1'b0;
    ctx_port.addr  = '0;
    ctx_port.wdata = '0;
    ctx_port.wstrb = '0;
    ctx_reads_back = 0;
    ctx_client_waits = 0;
    meet_merged       = 0;
    meet_dma_waits    = 0;
    meet_sched_waits  = 0;
    free_dma_grants   = 0;
    free_sched_grants = 0;
    csr_pct      = 0;
    tags_skipped = 0;
    csr_grants   = 0;
    csr_max_wait = 0;
    for (int r = 0; r < NUM_SREGS; r++) sregs[r] = '0;
    for (int p = 0; p < NUM_PREGS; p++) pregs[p] = '1;

    // The memory starts from a known image, written through the DMA port.
    for (int unsigned a = 0; a < MEM_BYTES; a++) model[a] = 8'(draw());
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    powered_up = 1'b1;
    write_model_range(0, MEM_BYTES);

    $display("unit-stride loads and stores");
    test_unit_stride();
    $display("scalar loads and stores");
    test_scalar(600);
    $display("gathers and scatters beside CSR line reads");
    csr_pct = 30;
    test_sched(400);
    test_combine();
    $display("back-to-back scheduler ops on overlapping addresses");
    test_overlap(300, 64);
    test_overlap(300, 1024);
    test_overlap(200, 16384);
    check(max_in_flight > 4 && max_in_flight <= 8, $sformatf("at most %0d scheduler ops in flight", max_in_flight));
    check(shared_cycles > 0, "no cycle with lanes of two ops on the banks");
    check(prep_overlap_cycles > 0, "no address preparation beside bank cycles of another op");
    $display("  %0d ops in flight at most, %0d cycles with two or more ops on the banks, %0d with preparation beside them",
             max_in_flight, shared_cycles, prep_overlap_cycles);
    $display("gather write-back behind fixed-path loads");
    test_port_starve();
    $display("streams");
    test_stream(256, 1'b0, 1'b0);
    test_stream(256, 1'b1, 1'b0);
    test_stream(256, 1'b0, 1'b1);
    $display("DMA, host and CSR lines under a one-bank strided loop");
    max_wait = '{0, 0};
    test_hammer(5, 60, 0);
    test_hammer(12, 60, 0);

    // Clients come back after idling past the age limit, so a wait count
    // left over from the last request would show as early aging.
    $display("DMA and host returning after idle spells");
    begin
      int unsigned holds_before;
      holds_before = age_hold_cycles;
      test_hammer(9, 40, AGE_LIMIT + 4);
      check(age_hold_cycles > holds_before, "no client was aged among the idle spells");
    end

    $display("  longest wait: DMA %0d, host %0d cycles (bound %0d), %0d age_hold cycles, %0d partial host writes",
             max_wait[0], max_wait[1], WAIT_BOUND, age_hold_cycles, partial_writes);
    check(age_hold_cycles > 0, "no client was aged under the strided loop");
    check(max_wait[0] <= WAIT_BOUND && max_wait[1] <= WAIT_BOUND, "client wait bound");
    csr_pct = 0;
    while (csr_line.want != '0) @(negedge clk);
    $display("  CSR lines: %0d bank grants, longest wait %0d cycles (bound %0d), %0d tags skipped while awaited",
             csr_grants, csr_max_wait, WAIT_BOUND, tags_skipped);
    check(csr_grants > 1000, "too few CSR line grants to judge the arbiter");
    check(csr_max_wait <= WAIT_BOUND, "CSR line wait bound");
    $display("DMA and host write timing");
    test_write_timing(64);
    $display("host byte writes meeting kernel, context, DMA and scheduler writes");
    test_byte_write_meets();
    $display("context rows beside DMA and host");
    test_ctx(6);
    $display("reset in mid-traffic");
    test_reset();
    test_sched(100);
    $display("resets aimed at a bank write of each client");
    test_aimed_reset();
    test_sched(50);
    $display("read-back sweep");
    vsync();
    sweep();

    $display("  stream uses: %0d, %0d, %0d, %0d", stream_uses[0], stream_uses[1], stream_uses[2],
             stream_uses[3]);
    check(stream_uses[1] > 0 && stream_uses[2] > 0 && stream_uses[3] > 0, "streams 1 to 3 not all used");
    check(exp_vrf.size() == 0, $sformatf("%0d VRF writes missing", exp_vrf.size()));
    check(exp_sreg.size() == 0, $sformatf("%0d scalar writes missing", exp_sreg.size()));
    check(exp_trace.size() == 0, $sformatf("%0d fixed store traces missing", exp_trace.size()));
    check(exp_sched_bytes.size() == 0, $sformatf("%0d scheduler store bytes missing", exp_sched_bytes.size()));
    check(gather_order.size() == 0, $sformatf("%0d gathers never written", gather_order.size()));
    check(sched_accepted == sched_retired, $sformatf("%0d scheduler ops accepted, %0d retired", sched_accepted,
                                                     sched_retired));
    $display("vlsu: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "vlsu unit test failed");
    end
    $finish;
  end

endmodule
