// AXI4-Lite testbench for pds_ctrl and the context engine with stand-ins for the core, units, fetch, vector memory, DMA and debug ports.
module tb_pds_ctrl #(
  parameter int unsigned RANDOM_OPS = 600,
  parameter int unsigned WATCHDOG   = 1000000
);
  import pds_pkg::*;

  // SPECIFICATION VALUES
  localparam logic [19:0] A_ID           = 20'h00000;
  localparam logic [19:0] A_VERSION      = 20'h00004;
  localparam logic [19:0] A_START        = 20'h00008;
  localparam logic [19:0] A_STATUS       = 20'h0000C;
  localparam logic [19:0] A_ENTRY0       = 20'h00010;
  localparam logic [19:0] A_ENTRY1       = 20'h00014;
  localparam logic [19:0] A_IRQ_STATUS   = 20'h00020;
  localparam logic [19:0] A_IRQ_ENABLE   = 20'h00024;
  localparam logic [19:0] A_ERR_STATUS   = 20'h00028;
  localparam logic [19:0] A_FAULT_PC     = 20'h0002C;
  localparam logic [19:0] A_REFUSED_ADDR = 20'h00030;
  localparam logic [19:0] A_DBG_CTRL     = 20'h00040;
  localparam logic [19:0] A_BP0          = 20'h00050;
  localparam logic [19:0] A_DMA          = 20'h00100;
  localparam logic [19:0] A_DBG          = 20'h01000;
  localparam logic [19:0] A_SHADOW       = 20'h08000;
  localparam logic [19:0] A_BANK0        = 20'h10000;
  localparam logic [19:0] A_BANK1        = 20'h18000;
  localparam logic [19:0] A_VMEM         = 20'h40000;

  localparam logic [31:0] ID_VALUE      = 32'h5044_5350;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] ENTRY_MASK    = 32'h0000_1FFF;
  localparam logic [31:0] BP_MASK       = 32'h8000_1FFF;
  localparam logic [31:0] IRQ_MASK      = 32'h0000_01FF;

  localparam logic [1:0] OKAY   = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  localparam int IRQ_DONE = 0, IRQ_FAULT = 1, IRQ_HALTED = 2, IRQ_REFUSED = 3;
  localparam int IRQ_DMA_DONE = 4, IRQ_DMA_ERROR = 5, IRQ_DMA_REFUSED = 6;
  localparam int ERR_BANK = 0, ERR_START_BUSY = 1, ERR_UNMAPPED = 2, ERR_PAGE_ARMED = 3, ERR_LIVE = 4;
  localparam int IRQ_WALK_ERROR = 7;

  localparam logic [19:0] A_NEXT       = 20'h00018;
  localparam logic [19:0] A_PREEMPT    = 20'h0001C;
  localparam logic [19:0] A_CTX_STATUS = 20'h00034;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic        awvalid;
  logic        awready;
  logic [19:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [19:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
  logic        irq;

  pds_runctl_if                run ();
  pds_progwr_if                progwr ();
  pds_vmport_if #(.DATA_W(32)) vm ();
  pds_regbus_if                dma_regs ();
  pds_dbg_if                   dbg ();
  pds_irq_if                   dma_irq ();
  pds_cfg_load_if #(.GROUPS(1), .FIELDS(2))  load_fp ();
  pds_cfg_load_if #(.GROUPS(4), .FIELDS(11)) load_stream ();
  pds_cfg_load_if #(.GROUPS(1), .FIELDS(6))  load_csr ();
  pds_cfg_load_if #(.GROUPS(1), .FIELDS(2))  load_jacc ();

  logic       commit;
  logic       commit_applied;
  logic [3:0] stream_live;
  logic       walk_live;
  logic       walk_error;

  // CONTEXT ENGINE SIDE
  logic       core_issue;
  logic       csr_quiet;
  logic       jacc_idle;
  logic       switch_hold;
  logic       jacc_flush;
  logic       jacc_rewind;
  logic       ctx_save;
  logic       ctx_restore;
  logic       ctx_clear;
  logic       ctx_slot;
  pc_t        ctx_save_pc;
  logic       ctx_busy;
  logic       ctx_done;
  pc_t        ctx_restore_pc;
  ctx_req_t   ctx_req;
  ctx_row_t   ctx_rdata;
  pds_vmport_if #(.DATA_W(CTX_ROW_W)) vm_ctx ();

  pds_ctrl u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .s_axil_awvalid (awvalid),
    .s_axil_awready (awready),
    .s_axil_awaddr  (awaddr),
    .s_axil_awprot  (3'b000),
    .s_axil_wvalid  (wvalid),
    .s_axil_wready  (wready),
    .s_axil_wdata   (wdata),
    .s_axil_wstrb   (wstrb),
    .s_axil_bvalid  (bvalid),
    .s_axil_bready  (bready),
    .s_axil_bresp   (bresp),
    .s_axil_arvalid (arvalid),
    .s_axil_arready (arready),
    .s_axil_araddr  (araddr),
    .s_axil_arprot  (3'b000),
    .s_axil_rvalid  (rvalid),
    .s_axil_rready  (rready),
    .s_axil_rdata   (rdata),
    .s_axil_rresp   (rresp),
    .run            (run),
    .progwr         (progwr),
    .vm             (vm),
    .dma_regs       (dma_regs),
    .dbg            (dbg),
    .dma_irq        (dma_irq),
    .load_fp        (load_fp),
    .load_stream    (load_stream),
    .load_csr       (load_csr),
    .load_jacc      (load_jacc),
    .commit_i       (commit),
    .commit_applied_o (commit_applied),
    .stream_live_i  (stream_live),
    .walk_live_i    (walk_live),
    .walk_error_i   (walk_error),
    .issue_i        (core_issue),
    .csr_quiet_i    (csr_quiet),
    .jacc_idle_i    (jacc_idle),
    .switch_hold_o  (switch_hold),
    .jacc_flush_o   (jacc_flush),
    .jacc_rewind_o  (jacc_rewind),
    .ctx_save_o     (ctx_save),
    .ctx_restore_o  (ctx_restore),
    .ctx_clear_o    (ctx_clear),
    .ctx_slot_o     (ctx_slot),
    .ctx_save_pc_o  (ctx_save_pc),
    .ctx_done_i     (ctx_done),
    .ctx_pc_i       (ctx_restore_pc),
    .irq_o          (irq)
  );

  pds_ctx u_ctx (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .save_i       (ctx_save),
    .restore_i    (ctx_restore),
    .clear_i      (ctx_clear),
    .slot_i       (ctx_slot),
    .save_pc_i    (ctx_save_pc),
    .busy_o       (ctx_busy),
    .done_o       (ctx_done),
    .restore_pc_o (ctx_restore_pc),
    .ctx_req_o    (ctx_req),
    .ctx_rdata_i  (ctx_rdata),
    .vm           (vm_ctx)
  );

  // RANDOM SOURCE
  logic [31:0] rng_state;

  function automatic logic [31:0] draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned pick(input int unsigned range);
    return draw() % range;
  endfunction

  // CYCLE STAMPS
  longint load_cycle;
  longint start_cycle;
  longint cycle_count;

  // RESULTS
  int unsigned passed;
  int unsigned failed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] value,
                                        input logic [3:0] strb);
    return (old_value & ~strobe_mask(strb)) | (value & strobe_mask(strb));
  endfunction

  // CORE STAND-IN
  // Starts a kernel a cycle after run.start, halts two cycles after a halt
  // request and leaves the halted state a cycle after resume, step or abort.
  // The test raises done and fault through the tasks below.
  int unsigned start_count;
  int unsigned resume_count;
  int unsigned step_count;
  int unsigned abort_count;
  logic        last_start_slot;
  pc_t         last_start_pc;
  int          halt_delay;
  int          step_delay;
  int          stop_delay;
  int          issue_wait;
  int          stop_cycles;       // preempt_req to preempted
  logic        pc_advance;        // the PC moves on with every bundle
  logic        last_start_resume;
  int unsigned preempted_count;

  logic  done_request;
  logic  fault_request;
  fault_e fault_request_cause;
  pc_t   fault_request_pc;

  always @(posedge clk) begin
    run.done      <= 1'b0;
    run.fault     <= 1'b0;
    run.preempted <= 1'b0;
    core_issue    <= 1'b0;
    if (!rst_n) begin
      stop_delay      <= -1;
      issue_wait      <= -1;
      preempted_count <= 0;
      run.running     <= 1'b0;
      run.halted      <= 1'b0;
      run.active_slot <= 1'b0;
      run.pc          <= '0;
      start_count     <= 0;
      resume_count    <= 0;
      step_count      <= 0;
      abort_count     <= 0;
      halt_delay      <= -1;
      step_delay      <= -1;
    end else begin
      if (done_request) begin
        run.done    <= 1'b1;
        run.running <= 1'b0;
      end

      if (fault_request) begin
        run.fault       <= 1'b1;
        run.fault_cause <= fault_request_cause;
        run.fault_pc    <= fault_request_pc;
        halt_delay      <= 2;
      end

      if (run.start) begin
        if (run.running || run.halted) begin
          $error("start pulse while the core stand-in is busy");
        end
        run.running       <= 1'b1;
        run.active_slot   <= run.start_slot;
        run.pc            <= run.start_pc;
        last_start_slot   <= run.start_slot;
        last_start_pc     <= run.start_pc;
        last_start_resume <= run.start_resume;
        start_count       <= start_count + 1;
        issue_wait        <= 5;
      end

      // A bundle a cycle from the sixth cycle after the start, until a stop.
      // A halt request holds issue at once, as decode does.
      if (issue_wait > 0) begin
        issue_wait <= issue_wait - 1;
      end else if (issue_wait == 0 && run.running && !run.halted && !done_request && stop_delay < 0
                   && !run.preempt_req && !run.halt_req && (step_delay < 0 || step_delay == 2)) begin
        core_issue <= 1'b1;
        if (pc_advance) run.pc <= run.pc + 1;
      end

      if (run.preempt_req && run.running && !run.halted && stop_delay < 0 && !done_request) begin
        stop_delay <= stop_cycles - 1;
      end else if (stop_delay > 0) begin
        stop_delay <= stop_delay - 1;
      end else if (stop_delay == 0) begin
        run.preempted   <= 1'b1;
        run.running     <= 1'b0;
        stop_delay      <= -1;
        issue_wait      <= -1;
        preempted_count <= preempted_count + 1;
      end
      if (done_request) begin
        stop_delay <= -1;
      end

      if (run.halt_req && run.running && !run.halted && halt_delay < 0) begin
        halt_delay <= 2;
      end else if (halt_delay > 0) begin
        halt_delay <= halt_delay - 1;
      end else if (halt_delay == 0) begin
        run.halted <= 1'b1;
        halt_delay <= -1;
      end

      if (step_delay > 0) begin
        step_delay <= step_delay - 1;
      end else if (step_delay == 0) begin
        run.halted <= 1'b1;
        run.pc     <= run.pc + 1;
        step_delay <= -1;
      end

      if (run.resume) begin
        if (!run.halted) $error("resume pulse while not halted");
        run.halted   <= 1'b0;
        resume_count <= resume_count + 1;
      end
      if (run.step) begin
        if (!run.halted) $error("step pulse while not halted");
        run.halted <= 1'b0;
        step_delay <= 3;
        step_count <= step_count + 1;
      end
      if (run.abort) begin
        if (!run.halted) $error("abort pulse while not halted");
        run.halted  <= 1'b0;
        run.running <= 1'b0;
        abort_count <= abort_count + 1;
      end
    end
  end

  initial begin
    run.bp_hit          = 1'b0;
    stop_cycles         = 2;
    pc_advance          = 1'b0;
    csr_quiet           = 1'b1;
    jacc_idle           = 1'b1;
    commit              = 1'b0;
    stream_live         = '0;
    walk_live           = 1'b0;
    walk_error          = 1'b0;
    done_request        = 1'b0;
    fault_request       = 1'b0;
    fault_request_cause = FAULT_NONE;
    fault_request_pc    = '0;
  end

  function automatic loop_state_t loop_pattern(input int level);
    loop_state_t value;
    value.active = level[0];
    value.start  = pc_t'(32'h0100 + level);
    value.last   = pc_t'(32'h0200 + level);
    value.count  = 32'h0001_0000 + level;
    return value;
  endfunction

  for (genvar level = 0; level < NUM_LOOPS; level++) begin : g_loop
    assign run.loop_state[level] = loop_pattern(level);
  end

  task automatic core_done();
    @(negedge clk);
    done_request = 1'b1;
    @(negedge clk);
    done_request = 1'b0;
    @(negedge clk);
  endtask

  task automatic core_fault(input fault_e cause, input pc_t pc);
    @(negedge clk);
    fault_request       = 1'b1;
    fault_request_cause = cause;
    fault_request_pc    = pc;
    @(negedge clk);
    fault_request = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // PROGRAM BANK STAND-IN
  logic [31:0] prog_mem [logic [13:0]];
  int unsigned prog_access [2];
  int          prog_wait;
  int          prog_fixed_wait;    // cycles before the ack, or -1 for a random wait

  function automatic logic [31:0] prog_default(input logic [13:0] index);
    return {2'b10, index, ~index[7:0], 8'h5A};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      progwr.ack  <= 1'b0;
      prog_wait   <= -1;
    end else begin
      progwr.ack <= 1'b0;
      if (progwr.req && !progwr.ack) begin
        if (prog_wait < 0) begin
          prog_wait <= (prog_fixed_wait >= 0) ? prog_fixed_wait : pick(4);
        end else if (prog_wait > 0) begin
          prog_wait <= prog_wait - 1;
        end else begin
          progwr.ack <= 1'b1;
          prog_wait  <= -1;
          prog_access[progwr.bank] <= prog_access[progwr.bank] + 1;
          if (progwr.we) begin
            prog_mem[{progwr.bank, progwr.addr}] = progwr.wdata;
          end else begin
            progwr.rdata <= prog_mem.exists({progwr.bank, progwr.addr})
                          ? prog_mem[{progwr.bank, progwr.addr}]
                          : prog_default({progwr.bank, progwr.addr});
          end
        end
      end
    end
  end

  // VECTOR MEMORY STAND-IN
  // Grants after zero to three cycles, which covers a byte write's gnt at its
  // write-back three cycles after the read, and returns read data two to four
  // cycles after the grant.
  logic [31:0] vm_mem [logic [15:0]];
  int          vm_wait;
  int          vm_read_wait;
  logic [31:0] vm_read_data;
  logic        vm_gnt_now;

  function automatic logic [31:0] vm_default(input logic [15:0] index);
    return {index, ~index};
  endfunction

  assign vm_gnt_now = vm.req && (vm_wait == 0);
  assign vm.gnt     = vm_gnt_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      vm_wait      <= 0;
      vm_read_wait <= -1;
      vm.rvalid    <= 1'b0;
    end else begin
      vm.rvalid <= 1'b0;
      if (vm.req && vm_wait > 0) begin
        vm_wait <= vm_wait - 1;
      end else if (vm_gnt_now) begin
        vm_wait <= pick(4);
        if (vm.addr[1:0] != 2'b00) $error("vector-memory address %h not word aligned", vm.addr);
        if (vm.we) begin
          vm_mem[vm.addr[17:2]] = merge(vm_mem.exists(vm.addr[17:2]) ? vm_mem[vm.addr[17:2]]
                                                                      : vm_default(vm.addr[17:2]),
                                         vm.wdata, vm.wstrb);
        end else begin
          vm_read_wait <= pick(3);
          vm_read_data <= vm_mem.exists(vm.addr[17:2]) ? vm_mem[vm.addr[17:2]] : vm_default(vm.addr[17:2]);
        end
      end
      if (vm_read_wait > 0) begin
        vm_read_wait <= vm_read_wait - 1;
      end else if (vm_read_wait == 0) begin
        vm.rvalid    <= 1'b1;
        vm.rdata     <= vm_read_data;
        vm_read_wait <= -1;
      end
    end
  end

  // DMA REGISTER STAND-IN
  // Offsets above 0x24 of a channel and above 0x104 of the common block are
  // unmapped and answer err. Offsets 0x00 to 0x18 of a channel and 0x100 are
  // read-write. While dma_refuse_push is set, a PUSH answers err as well.
  logic [31:0] dma_mem [logic [9:0]];
  logic [9:0]  dma_last_write_addr;
  logic [31:0] dma_last_write_data;
  int unsigned dma_write_count;
  logic        dma_refuse_push;

  function automatic logic dma_offset_error(input logic [9:0] offset);
    return offset[8] ? (offset > 10'h104) : (offset[5:0] > 6'h24);
  endfunction

  function automatic logic dma_offset_read_write(input logic [9:0] offset);
    return offset[8] ? (offset == 10'h100) : (offset[5:0] <= 6'h18);
  endfunction

  function automatic logic dma_push_refused(input logic [9:0] offset, input logic write);
    return dma_refuse_push && write && !offset[8] && offset[5:0] == 6'h1C;
  endfunction

  assign dma_regs.mapped     = !dma_offset_error(dma_regs.addr);
  assign dma_regs.read_write = dma_offset_read_write(dma_regs.addr);

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_regs.ack    <= 1'b0;
      dma_regs.err    <= 1'b0;
      dma_write_count <= 0;
    end else begin
      dma_regs.ack <= dma_regs.req;
      dma_regs.err <= dma_regs.req && (dma_offset_error(dma_regs.addr)
                                       || dma_push_refused(dma_regs.addr, dma_regs.we));
      if (dma_regs.req) begin
        dma_regs.rdata <= dma_mem.exists(dma_regs.addr) ? dma_mem[dma_regs.addr] : {22'h0, dma_regs.addr};
        if (dma_regs.we && !dma_offset_error(dma_regs.addr)) begin
          dma_mem[dma_regs.addr] = dma_regs.wdata;
          dma_last_write_addr    <= dma_regs.addr;
          dma_last_write_data    <= dma_regs.wdata;
          dma_write_count        <= dma_write_count + 1;
        end
      end
    end
  end

  // UNIT STAND-IN
  // One store holds every row of the image, read back two cycles after rd.
  // Bus requests are only allowed while the core stand-in is stopped.
  ctx_row_t    unit_rows [CTX_IMAGE_ROWS];
  ctx_row_t    unit_stage1;
  ctx_row_t    unit_stage2;
  int unsigned clear_count;
  longint      clear_cycle;
  longint      unit_wr_cycle;
  int unsigned unit_rd_count;
  int unsigned unit_wr_count;

  assign ctx_rdata = unit_stage2;

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_stage1   <= '0;
      unit_stage2   <= '0;
      clear_count   <= 0;
      unit_rd_count <= 0;
      unit_wr_count <= 0;
    end else begin
      unit_stage1 <= (ctx_req.rd && int'(ctx_req.row) < CTX_IMAGE_ROWS) ? unit_rows[ctx_req.row] : '0;
      unit_stage2 <= unit_stage1;
      if (ctx_req.rd || ctx_req.wr || ctx_req.clear) begin
        check(!run.running && !run.halted, "context bus request while the core stand-in runs");
      end
      if (ctx_req.rd) unit_rd_count <= unit_rd_count + 1;
      if (ctx_req.wr) begin
        unit_rows[ctx_req.row] <= ctx_req.data;
        unit_wr_count          <= unit_wr_count + 1;
        unit_wr_cycle          = cycle_count;
      end
      if (ctx_req.clear) begin
        clear_count <= clear_count + 1;
        clear_cycle = cycle_count;
      end
    end
  end

  function automatic ctx_row_t random_row();
    ctx_row_t value;
    for (int w = 0; w < CTX_ROW_W / 32; w++) value[32*w +: 32] = draw();
    return value;
  endfunction

  task automatic fill_unit_rows();
    for (int r = 0; r < CTX_IMAGE_ROWS; r++) unit_rows[r] = random_row();
  endtask

  // CONTEXT AREA STAND-IN
  // The arbiter's context port: granted at once, read data three cycles later.
  ctx_row_t ctx_mem [NUM_KSLOTS][CTX_IMAGE_ROWS];
  logic     ctx_mem_read_q;
  logic     ctx_mem_read2_q;
  ctx_row_t ctx_mem_data_q;
  ctx_row_t ctx_mem_data2_q;

  assign vm_ctx.gnt = vm_ctx.req;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_mem_read_q  <= 1'b0;
      ctx_mem_read2_q <= 1'b0;
      vm_ctx.rvalid   <= 1'b0;
    end else begin
      ctx_mem_read_q  <= vm_ctx.req && !vm_ctx.we;
      ctx_mem_read2_q <= ctx_mem_read_q;
      ctx_mem_data2_q <= ctx_mem_data_q;
      vm_ctx.rvalid   <= ctx_mem_read2_q;
      vm_ctx.rdata    <= ctx_mem_data2_q;
      if (vm_ctx.req) begin
        int unsigned slot;
        int unsigned row;
        slot = (vm_ctx.addr >= CTX_AREA1_BASE) ? 1 : 0;
        row  = (int'(vm_ctx.addr) - (slot == 1 ? int'(CTX_AREA1_BASE) : int'(CTX_AREA0_BASE))) / CTX_ROW_BYTES;
        check(vm_ctx.addr >= CTX_AREA0_BASE && vm_ctx.addr[6:0] == '0 && row < CTX_IMAGE_ROWS,
              $sformatf("context port address %h", vm_ctx.addr));
        if (vm_ctx.we) begin
          ctx_mem[slot][row] = vm_ctx.wdata;
        end else begin
          ctx_mem_data_q <= ctx_mem[slot][row];
        end
      end
    end
  end

  // ISSUE CAPTURE
  longint first_issue_cycle;
  logic   first_issue_pending;

  always @(posedge clk) begin
    if (rst_n) begin
      if (run.start) begin
        first_issue_pending = 1'b1;
      end else if (core_issue && first_issue_pending) begin
        first_issue_cycle   = cycle_count;
        first_issue_pending = 1'b0;
      end
    end
  end

  // DEBUG AND DMA INTERRUPT STAND-INS
  function automatic logic [31:0] sreg_pattern(input logic [4:0] index);
    return 32'h5000_0000 | (32'(index) * 32'h0001_0101);
  endfunction

  function automatic logic [31:0] preg_pattern(input logic [2:0] index);
    return 32'hC0DE_0000 | 32'(index);
  endfunction

  function automatic logic [31:0] vreg_pattern(input logic [4:0] index, input logic [3:0] word);
    return 32'hE000_0000 | (32'(index) << 8) | 32'(word);
  endfunction

  assign dbg.sreg_data = dbg.sreg_req ? sreg_pattern(dbg.sreg_addr) : 32'hDEAD_DEAD;
  assign dbg.preg_data = preg_pattern(dbg.preg_addr);
  assign dbg.vreg_data = dbg.vreg_req ? vreg_pattern(dbg.vreg_addr, dbg.vreg_word) : 32'hDEAD_DEAD;

  initial begin
    dma_irq.done    = '0;
    dma_irq.error   = '0;
    dma_irq.refused = '0;
    dma_refuse_push = 1'b0;
    prog_fixed_wait = -1;
  end

  // AXI4-LITE MASTER
  // Signals change at the falling edge, and a handshake seen there takes
  // place at the next rising edge.
  task automatic master_idle();
    awvalid = 1'b0;
    awaddr  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    rready  = 1'b0;
  endtask

  task automatic send_aw(input logic [19:0] addr, input int delay);
    repeat (delay) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    while (!awready) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = 20'hXXXXX;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int delay);
    repeat (delay) @(negedge clk);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strb;
    while (!wready) @(negedge clk);
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = 'x;
  endtask

  task automatic take_b(output logic [1:0] resp, input int delay);
    repeat (delay) @(negedge clk);
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic send_ar(input logic [19:0] addr, input int delay);
    repeat (delay) @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 20'hXXXXX;
  endtask

  task automatic take_r(output logic [31:0] data, output logic [1:0] resp, input int delay);
    repeat (delay) @(negedge clk);
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic axi_write(input logic [19:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    int b_delay;
    aw_delay = pick(3);
    w_delay  = pick(3);
    b_delay  = pick(4);
    fork
      send_aw(addr, aw_delay);
      send_w(data, strb, w_delay);
      take_b(resp, b_delay);
    join
  endtask

  task automatic axi_read(input logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int ar_delay;
    int r_delay;
    ar_delay = pick(3);
    r_delay  = pick(4);
    fork
      send_ar(addr, ar_delay);
      take_r(data, resp, r_delay);
    join
  endtask

  task automatic write_expect(input logic [19:0] addr, input logic [31:0] data, input logic [3:0] strb,
                              input logic [1:0] expected, input string what);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    check(resp === expected, $sformatf("%s: write %h resp %b, expected %b", what, addr, resp, expected));
  endtask

  task automatic read_expect(input logic [19:0] addr, input logic [31:0] expected_data,
                             input logic [1:0] expected, input string what);
    logic [31:0] data;
    logic [1:0]  resp;
    axi_read(addr, data, resp);
    check(resp === expected, $sformatf("%s: read %h resp %b, expected %b", what, addr, resp, expected));
    if (expected == OKAY) begin
      check(data === expected_data,
            $sformatf("%s: read %h data %h, expected %h", what, addr, data, expected_data));
    end
  endtask

  task automatic write_ok(input logic [19:0] addr, input logic [31:0] data);
    write_expect(addr, data, 4'hF, OKAY, "setup");
  endtask

  task automatic wait_halted(input int limit, input string what);
    int count;
    count = 0;
    while (run.halted !== 1'b1 && count < limit) begin
      @(negedge clk);
      count++;
    end
    check(run.halted === 1'b1, $sformatf("%s: not halted within %0d cycles", what, limit));
  endtask

  // RESET
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    master_idle();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      check(!awready && !wready && !arready && !bvalid && !rvalid,
            "ready or valid output during reset");
    end
  end

  // IRQ MODEL
  // The expected IRQ_STATUS is kept by the test from the events it raises
  // and the clears it writes.
  logic [8:0] expected_irq;
  logic [8:0] expected_enable;

  task automatic check_irq_state(input string what);
    read_expect(A_IRQ_STATUS, 32'(expected_irq), OKAY, what);
    @(negedge clk);
    check(irq === |(expected_irq & expected_enable),
          $sformatf("%s: irq_o %b with status %b enable %b", what, irq, expected_irq, expected_enable));
  endtask

  task automatic pulse_dma_irq(input int bit_index, input int channel);
    @(negedge clk);
    unique case (bit_index)
      IRQ_DMA_DONE:  dma_irq.done[channel]    = 1'b1;
      IRQ_DMA_ERROR: dma_irq.error[channel]   = 1'b1;
      default:       dma_irq.refused[channel] = 1'b1;
    endcase
    @(negedge clk);
    dma_irq.done    = '0;
    dma_irq.error   = '0;
    dma_irq.refused = '0;
    expected_irq[bit_index] = 1'b1;
  endtask

  // The clear is applied in the cycle the DUT commits the register write, so
  // the event is raised in exactly that cycle.
  logic clear_race_armed;

  always @(negedge clk) begin
    if (clear_race_armed && u_dut.reg_write && u_dut.reg_offset == A_IRQ_STATUS[7:0]) begin
      dma_irq.done[2] = 1'b1;
      @(negedge clk);
      dma_irq.done[2]  = 1'b0;
      clear_race_armed = 1'b0;
    end
  end

  // TESTS
  task automatic test_first_cycle();
    logic [31:0] data;
    logic [1:0]  resp;
    @(negedge clk);
    rst_n = 1'b0;
    master_idle();
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    arvalid = 1'b1;
    araddr  = A_ID;
    fork
      begin
        while (!arready) @(negedge clk);
        @(negedge clk);
        arvalid = 1'b0;
      end
      take_r(data, resp, 0);
    join
    check(resp === OKAY && data === ID_VALUE,
          $sformatf("read in the first cycle after reset: %h resp %b", data, resp));
  endtask

  task automatic test_reset_values();
    read_expect(A_ID, ID_VALUE, OKAY, "ID");
    read_expect(A_VERSION, VERSION_VALUE, OKAY, "VERSION");
    read_expect(A_STATUS, 32'h0, OKAY, "STATUS after reset");
    read_expect(A_ENTRY0, 32'h0, OKAY, "ENTRY0 after reset");
    read_expect(A_ENTRY1, 32'h0, OKAY, "ENTRY1 after reset");
    read_expect(A_IRQ_STATUS, 32'h0, OKAY, "IRQ_STATUS after reset");
    read_expect(A_IRQ_ENABLE, 32'h0, OKAY, "IRQ_ENABLE after reset");
    read_expect(A_ERR_STATUS, 32'h0, OKAY, "ERR_STATUS after reset");
    read_expect(A_FAULT_PC, 32'h0, OKAY, "FAULT_PC after reset");
    read_expect(A_REFUSED_ADDR, 32'h0, OKAY, "REFUSED_ADDR after reset");
    for (int i = 0; i < 4; i++) begin
      read_expect(A_BP0 + 20'(4 * i), 32'h0, OKAY, "BP after reset");
    end
    check(irq === 1'b0, "irq_o after reset");
  endtask

  task automatic test_rw_registers();
    logic [31:0] bp_value;
    write_expect(A_ENTRY0, 32'hFFFF_FFFF, 4'hF, OKAY, "ENTRY0");
    read_expect(A_ENTRY0, ENTRY_MASK, OKAY, "ENTRY0 width");
    write_expect(A_ENTRY0, 32'h0000_00AB, 4'h1, OKAY, "ENTRY0 byte 0");
    read_expect(A_ENTRY0, 32'h0000_1FAB, OKAY, "ENTRY0 partial strobe");
    write_expect(A_ENTRY1, 32'h0000_0C35, 4'hF, OKAY, "ENTRY1");
    read_expect(A_ENTRY1, 32'h0000_0C35, OKAY, "ENTRY1 value");
    for (int i = 0; i < 4; i++) begin
      bp_value = draw();
      write_ok(A_BP0 + 20'(4 * i), bp_value);
      read_expect(A_BP0 + 20'(4 * i), bp_value & BP_MASK, OKAY, "BP value");
      check(run.bp_en[i] === bp_value[31] && run.bp_pc[i] === bp_value[12:0],
            $sformatf("BP%0d outputs %b %h", i, run.bp_en[i], run.bp_pc[i]));
    end
    write_expect(A_ID, 32'h1234_5678, 4'hF, OKAY, "write to ID");
    read_expect(A_ID, ID_VALUE, OKAY, "ID unchanged by a write");
  endtask

  task automatic test_irq();
    expected_irq    = '0;
    expected_enable = '0;

    pulse_dma_irq(IRQ_DMA_DONE, 1);
    check_irq_state("DMA done event, disabled");

    write_ok(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    expected_enable = 9'h1FF;
    read_expect(A_IRQ_ENABLE, IRQ_MASK, OKAY, "IRQ_ENABLE width");
    check_irq_state("DMA done event, enabled");

    pulse_dma_irq(IRQ_DMA_ERROR, 3);
    pulse_dma_irq(IRQ_DMA_REFUSED, 0);
    check_irq_state("three DMA events");

    write_ok(A_IRQ_ENABLE, 32'(1 << IRQ_DMA_DONE));
    expected_enable = 9'(1 << IRQ_DMA_DONE);
    write_ok(A_IRQ_STATUS, 32'(1 << IRQ_DMA_DONE));
    expected_irq[IRQ_DMA_DONE] = 1'b0;
    check_irq_state("W1C of one bit");

    write_expect(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'hE, OKAY, "W1C without byte 0");
    check_irq_state("W1C with byte 0 disabled");

    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;
    check_irq_state("W1C of all bits");

    // event in the cycle of the clear
    pulse_dma_irq(IRQ_DMA_DONE, 0);
    check_irq_state("event before the race");
    clear_race_armed = 1'b1;
    write_ok(A_IRQ_STATUS, 32'(1 << IRQ_DMA_DONE));
    check(!clear_race_armed, "clear race: the event was not raised in the clear cycle");
    check_irq_state("event in the cycle of its clear wins");

    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;
    write_ok(A_IRQ_ENABLE, 32'h0);
    expected_enable = '0;
    check_irq_state("interrupts off");
  endtask

  task automatic test_unmapped();
    logic [19:0] addresses [8] = '{20'h00038, 20'h0003C, 20'h00060, 20'h00300,
                                   20'h02000, 20'h20000, 20'h80000, 20'hFFFFC};
    foreach (addresses[i]) begin
      write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
      read_expect(addresses[i], 32'h0, SLVERR, "unmapped read");
      read_expect(A_ERR_STATUS, 32'(1 << ERR_UNMAPPED), OKAY, "ERR_STATUS after unmapped read");
      write_expect(addresses[i], 32'hFFFF_FFFF, 4'hF, SLVERR, "unmapped write");
    end
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    read_expect(A_DBG, 32'h0, SLVERR, "debug read while not halted");
    read_expect(A_DBG + 20'h800, 32'h0, SLVERR, "vector debug read while not halted");
    read_expect(A_ERR_STATUS, 32'h0, OKAY, "debug refusals set no status bit");
  endtask

  task automatic test_dma_window();
    logic [9:0]  offset;
    logic [31:0] value;
    int unsigned writes_before;
    for (int channel = 0; channel < 4; channel++) begin
      for (int register = 0; register <= 6; register++) begin
        offset = 10'(64 * channel + 4 * register);
        value  = draw();
        write_ok(A_DMA + 20'(offset), value);
        check(dma_last_write_addr === offset && dma_last_write_data === value,
              $sformatf("DMA write forwarded to %h %h", dma_last_write_addr, dma_last_write_data));
        read_expect(A_DMA + 20'(offset), value, OKAY, "DMA register read back");
        write_expect(A_DMA + 20'(offset), 32'hA5A5_A5A5, 4'h4, OKAY, "DMA partial write");
        read_expect(A_DMA + 20'(offset), merge(value, 32'hA5A5_A5A5, 4'h4), OKAY, "DMA partial merge");
      end
    end

    // PUSH and STATUS take the disabled bytes as zero
    write_expect(A_DMA + 20'h1C, 32'hFFFF_FFFF, 4'h3, OKAY, "PUSH with a partial strobe");
    check(dma_last_write_addr === 10'h01C && dma_last_write_data === 32'h0000_FFFF,
          $sformatf("PUSH partial data %h", dma_last_write_data));

    // offsets without a register are unmapped addresses, with or without strobes
    writes_before = dma_write_count;
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    write_expect(A_DMA + 20'h28, 32'h1, 4'hF, SLVERR, "DMA unmapped offset write");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_UNMAPPED), OKAY, "ERR_STATUS after DMA unmapped write");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    read_expect(A_DMA + 20'h3C, 32'h0, SLVERR, "DMA unmapped offset read");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_UNMAPPED), OKAY, "ERR_STATUS after DMA unmapped read");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    write_expect(A_DMA + 20'h34, 32'h1, 4'h0, SLVERR, "DMA unmapped offset write without strobes");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_UNMAPPED), OKAY, "ERR_STATUS after DMA strobeless write");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    write_expect(A_DMA + 20'h24, 32'h1, 4'h0, OKAY, "DMA mapped offset write without strobes");
    read_expect(A_ERR_STATUS, 32'h0, OKAY, "ERR_STATUS after DMA mapped strobeless write");
    check(dma_write_count == writes_before, "DMA refused write changed nothing");

    // a refused push is an error at a mapped offset, so no unmapped bit
    dma_refuse_push = 1'b1;
    write_expect(A_DMA + 20'h5C, 32'h1, 4'hF, SLVERR, "refused PUSH");
    read_expect(A_ERR_STATUS, 32'h0, OKAY, "ERR_STATUS after a refused PUSH");
    write_expect(A_DMA + 20'hDC, 32'hFFFF_FFFF, 4'h2, SLVERR, "refused PUSH with a partial strobe");
    read_expect(A_ERR_STATUS, 32'h0, OKAY, "ERR_STATUS after a refused partial PUSH");
    write_expect(A_DMA + 20'h5C, 32'h1, 4'h0, OKAY, "PUSH without strobes while pushes are refused");
    write_expect(A_DMA + 20'h68, 32'h1, 4'hF, SLVERR, "DMA unmapped offset write while pushes are refused");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_UNMAPPED), OKAY, "ERR_STATUS after an unmapped write beside a refusal");
    dma_refuse_push = 1'b0;
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);

    value = draw();
    write_ok(A_DMA + 20'h100, value);
    read_expect(A_DMA + 20'h100, value, OKAY, "DMA_CTRL at offset 0x100 of the block");
    read_expect(A_DMA + 20'h1FC, 32'h0, SLVERR, "DMA common unmapped");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_UNMAPPED), OKAY, "ERR_STATUS after DMA common unmapped");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
  endtask

  // Expected program bank contents, kept by the test
  logic [31:0] prog_model [logic [13:0]];

  function automatic logic [31:0] prog_expected(input logic bank, input logic [12:0] word);
    return prog_model.exists({bank, word}) ? prog_model[{bank, word}] : prog_default({bank, word});
  endfunction

  task automatic prog_write(input logic bank, input logic [12:0] word, input logic [31:0] value,
                            input logic [3:0] strb);
    write_expect((bank ? A_BANK1 : A_BANK0) + 20'(4 * word), value, strb, OKAY, "program write");
    prog_model[{bank, word}] = merge(prog_expected(bank, word), value, strb);
  endtask

  task automatic test_banks_idle();
    logic [12:0] word;
    for (int i = 0; i < 24; i++) begin
      word = 13'(pick(8192));
      prog_write(i[0], word, draw(), (i % 3 == 0) ? 4'(pick(16)) : 4'hF);
      read_expect((i[0] ? A_BANK1 : A_BANK0) + 20'(4 * word), prog_expected(i[0], word), OKAY,
                  "program read back");
    end
    read_expect(A_BANK1 + 20'h7FFC, prog_expected(1'b1, 13'h1FFF), OKAY, "last word of bank 1");
  endtask

  task automatic test_run_control();
    int unsigned bank1_accesses;
    logic [31:0] refused_value;

    write_ok(A_ENTRY0, 32'h0000_0123);
    write_ok(A_ENTRY1, 32'h0000_1456);

    // start slot 1
    write_expect(A_START, 32'h1, 4'hF, OKAY, "START slot 1");
    check(start_count == 1 && last_start_slot === 1'b1 && last_start_pc === 13'h1456,
          $sformatf("start pulse slot %b pc %h count %0d", last_start_slot, last_start_pc, start_count));
    read_expect(A_STATUS, {16'h1456, 12'h0, 4'b0101}, OKAY, "STATUS running slot 1");

    // second START is refused
    write_expect(A_START, 32'h0, 4'hF, SLVERR, "START while running");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_START_BUSY), OKAY, "ERR_STATUS.START_BUSY");
    check(start_count == 1, "refused START pulsed run.start");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);

    // the running bank is refused, the other one served
    bank1_accesses = prog_access[1];
    refused_value  = draw();
    write_expect(A_BANK1 + 20'h0040, refused_value, 4'hF, SLVERR, "write to the running bank");
    read_expect(A_BANK1 + 20'h0040, 32'h0, SLVERR, "read of the running bank");
    check(prog_access[1] == bank1_accesses, "running bank reached fetch");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_BANK), OKAY, "ERR_STATUS bank bit");
    read_expect(A_REFUSED_ADDR, 32'(A_BANK1 + 20'h0040), OKAY, "REFUSED_ADDR");
    expected_irq[IRQ_REFUSED] = 1'b1;
    check_irq_state("refused host write raises bit 3");
    prog_write(1'b0, 13'h0033, draw(), 4'hF);
    read_expect(A_BANK0 + 20'(4 * 13'h0033), prog_expected(1'b0, 13'h0033), OKAY, "idle bank while running");

    // resume and step are ignored unless halted, abort too
    write_ok(A_DBG_CTRL, 32'hE);
    check(resume_count == 0 && step_count == 0 && abort_count == 0, "debug pulses while running");
    read_expect(A_DBG, 32'h0, SLVERR, "debug read while running");

    // halt request
    write_ok(A_DBG_CTRL, 32'h1);
    check(run.halt_req === 1'b1, "halt_req after DBG_CTRL.halt");
    wait_halted(20, "halt");
    repeat (2) @(negedge clk);
    check(run.halt_req === 1'b0, "halt_req dropped once halted");
    expected_irq[IRQ_HALTED] = 1'b1;
    check_irq_state("halt raises bit 2");

    // bit 2 marks the halt, not the halted state, so a clear holds while halted
    write_ok(A_IRQ_STATUS, 32'(1 << IRQ_HALTED));
    expected_irq[IRQ_HALTED] = 1'b0;
    repeat (8) @(negedge clk);
    check(run.halted === 1'b1, "still halted after the clear of bit 2");
    check_irq_state("bit 2 stays clear while halted");
    read_expect(A_STATUS, {16'h1456, 12'h0, 4'b0111}, OKAY, "STATUS halted");
    write_expect(A_BANK1, 32'h0, 4'hF, SLVERR, "write to the halted kernel's bank");

    // debug window while halted
    for (int i = 0; i < 32; i++) begin
      read_expect(A_DBG + 20'(4 * i), sreg_pattern(5'(i)), OKAY, "debug scalar register");
    end
    for (int i = 0; i < 8; i++) begin
      read_expect(A_DBG + 20'h080 + 20'(4 * i), preg_pattern(3'(i)), OKAY, "debug predicate register");
    end
    for (int level = 0; level < 3; level++) begin
      read_expect(A_DBG + 20'h0C0 + 20'(16 * level), 32'(loop_pattern(level).start), OKAY, "loop start");
      read_expect(A_DBG + 20'h0C4 + 20'(16 * level), 32'(loop_pattern(level).last), OKAY, "loop last");
      read_expect(A_DBG + 20'h0C8 + 20'(16 * level), loop_pattern(level).count, OKAY, "loop count");
      read_expect(A_DBG + 20'h0CC + 20'(16 * level), 32'(loop_pattern(level).active), OKAY, "loop active");
    end
    for (int i = 0; i < 16; i++) begin
      logic [4:0] v;
      logic [3:0] w;
      v = 5'(pick(32));
      w = 4'(pick(16));
      read_expect(A_DBG + 20'h800 + 20'(64 * v) + 20'(4 * w), vreg_pattern(v, w), OKAY, "debug vector word");
    end
    read_expect(A_DBG + 20'h0A0, 32'h0, SLVERR, "debug hole");
    write_expect(A_DBG, 32'h0, 4'hF, SLVERR, "debug write");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);

    // step, then resume
    write_ok(A_DBG_CTRL, 32'h4);
    check(step_count == 1, "step pulse");
    wait_halted(20, "halt after step");
    expected_irq[IRQ_HALTED] = 1'b1;
    check_irq_state("step raises bit 2 again");
    write_ok(A_IRQ_STATUS, 32'(1 << IRQ_HALTED));
    expected_irq[IRQ_HALTED] = 1'b0;
    repeat (8) @(negedge clk);
    check_irq_state("bit 2 stays clear after the step");
    write_ok(A_DBG_CTRL, 32'h2);
    check(resume_count == 1, "resume pulse");
    check(run.halted === 1'b0, "running after resume");

    // done
    core_done();
    expected_irq[IRQ_DONE] = 1'b1;
    check_irq_state("done raises bit 0");
    prog_write(1'b1, 13'h0010, refused_value, 4'hF);
    read_expect(A_BANK1 + 20'h0040, refused_value, OKAY, "bank 1 after the kernel ended");

    // fault, then abort
    write_expect(A_START, 32'h0, 4'hF, OKAY, "START slot 0");
    check(last_start_pc === 13'h0123 && last_start_slot === 1'b0, "start pc of slot 0");
    core_fault(FAULT_DUP_DEST, 13'h0777);
    expected_irq[IRQ_FAULT] = 1'b1;
    check_irq_state("fault raises bit 1 only");
    read_expect(A_STATUS, {16'h0123, 12'h0, 4'b1011}, OKAY, "STATUS faulted");
    read_expect(A_ERR_STATUS, 32'(FAULT_DUP_DEST) << 8, OKAY, "ERR_STATUS cause");
    read_expect(A_FAULT_PC, 32'h0777, OKAY, "FAULT_PC");
    write_ok(A_DBG_CTRL, 32'h2);
    check(resume_count == 1, "resume of a faulted core");
    write_expect(A_DBG_CTRL, 32'h8, 4'hF, OKAY, "abort");
    check(abort_count == 1, "abort pulse");
    read_expect(A_STATUS, {16'h0123, 12'h0, 4'b0000}, OKAY, "STATUS idle after abort");
    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;
    read_expect(A_ERR_STATUS, 32'h0, OKAY, "ERR_STATUS cleared");
  endtask

  // Expected vector memory, kept by the test
  logic [31:0] vm_model [logic [15:0]];

  function automatic logic [31:0] vm_expected(input logic [15:0] index);
    return vm_model.exists(index) ? vm_model[index] : vm_default(index);
  endfunction

  task automatic test_random_traffic();
    logic [15:0] index;
    logic [31:0] value;
    logic [3:0]  strb;
    logic [19:0] addr;
    logic [31:0] reg_model [6];
    logic [19:0] reg_addr [6] = '{A_ENTRY0, A_ENTRY1, A_BP0, A_BP0 + 20'h4, A_BP0 + 20'h8, A_BP0 + 20'hC};
    logic [31:0] reg_mask [6] = '{ENTRY_MASK, ENTRY_MASK, BP_MASK, BP_MASK, BP_MASK, BP_MASK};
    int          which;

    foreach (reg_addr[i]) begin
      write_ok(reg_addr[i], 32'h0);
      reg_model[i] = '0;
    end

    for (int op = 0; op < RANDOM_OPS; op++) begin
      index = 16'(pick(64)) | (pick(2) != 0 ? 16'hFFC0 : 16'h0000);
      value = draw();
      strb  = pick(2) != 0 ? 4'hF : 4'(pick(16));
      unique case (pick(4))
        0: begin
          write_expect(A_VMEM + 20'({index, 2'b00}), value, strb, OKAY, "vector-memory write");
          vm_model[index] = merge(vm_expected(index), value, strb);
        end
        1: begin
          read_expect(A_VMEM + 20'({index, 2'b00}), vm_expected(index), OKAY, "vector-memory read");
        end
        2: begin
          which = pick(6);
          write_expect(reg_addr[which], value, strb, OKAY, "register write");
          reg_model[which] = merge(reg_model[which], value, strb) & reg_mask[which];
        end
        default: begin
          which = pick(6);
          addr  = reg_addr[which];
          read_expect(addr, reg_model[which], OKAY, "register read");
        end
      endcase
    end
  endtask

  task automatic test_write_before_read();
    logic [1:0]  wresp;
    logic [31:0] data;
    logic [1:0]  rresp_seen;
    write_ok(A_ENTRY0, 32'h0000_0001);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = A_ENTRY0;
    wvalid  = 1'b1;
    wdata   = 32'h0000_0BCD;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = A_ENTRY0;
    fork
      begin
        while (!awready) @(negedge clk);
        check(!arready, "read accepted with the write");
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
      begin
        while (!arready) @(negedge clk);
        @(negedge clk);
        arvalid = 1'b0;
      end
      take_b(wresp, 1);
      take_r(data, rresp_seen, 2);
    join
    check(wresp === OKAY && rresp_seen === OKAY && data === 32'h0000_0BCD,
          $sformatf("write served before a read of the same cycle: read %h", data));
  endtask

  task automatic test_reset_mid_transfer();
    logic [1:0] resp;
    // reset while the write waits for its response
    write_ok(A_ENTRY1, 32'h0000_0777);
    fork
      begin
        @(negedge clk);
        awvalid = 1'b1;
        awaddr  = A_VMEM;
        wvalid  = 1'b1;
        wdata   = 32'h1;
        wstrb   = 4'hF;
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
    join
    for (int count = 0; count < 20 && !bvalid; count++) @(negedge clk);
    check(bvalid === 1'b1, "response before the mid-transfer reset");
    apply_reset(2);
    check(!bvalid, "bvalid after reset");
    read_expect(A_ENTRY1, 32'h0, OKAY, "ENTRY1 reset by the mid-transfer reset");

    // reset while a read waits for the vector memory
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = A_VMEM + 20'h100;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    apply_reset(1);
    repeat (4) @(negedge clk);
    check(!rvalid, "rvalid after reset");
    write_expect(A_ENTRY1, 32'h0000_0042, 4'hF, OKAY, "write after reset");
    read_expect(A_ENTRY1, 32'h0000_0042, OKAY, "read after reset");
    axi_write(A_IRQ_STATUS, 32'h0, 4'hF, resp);
    check(resp === OKAY, "W1C after reset");
  endtask

  // SHADOW PAGE MODEL
  // Kept by the test from the rules of the shadow pages: field values,
  // written marks, arm bit, outcome and refused groups of each slot.
  localparam int PAGE_GROUPS = 9;
  localparam int MAX_FIELDS  = 11;
  localparam logic [1:0] OUTCOME_NONE = 2'd0, OUTCOME_APPLIED = 2'd1, OUTCOME_WITHDRAWN = 2'd2;

  logic [31:0] page_model [2][PAGE_GROUPS][MAX_FIELDS];
  logic        mark_model [2][PAGE_GROUPS][MAX_FIELDS];
  logic [1:0]  armed_model;
  logic [1:0]  outcome_model [2];
  logic [8:0]  refused_model [2];

  function automatic int group_fields(input int group);
    if (group == 0 || group == 8) return 2;
    if (group >= 1 && group <= 4) return 11;
    if (group == 7) return 6;
    return 0;
  endfunction

  function automatic logic [19:0] field_addr(input int slot, input int group, input int field);
    return A_SHADOW + 20'(32'h1000 * slot + 32'h80 * group + 4 * field);
  endfunction

  function automatic logic [8:0] group_marks(input int slot);
    logic [8:0] marks;
    marks = '0;
    for (int g = 0; g < PAGE_GROUPS; g++) begin
      for (int f = 0; f < group_fields(g); f++) begin
        if (mark_model[slot][g][f]) marks[g] = 1'b1;
      end
    end
    return marks;
  endfunction

  function automatic logic [31:0] page_status(input int slot);
    return 32'(group_marks(slot)) | (32'(outcome_model[slot]) << 16) | (32'(refused_model[slot]) << 20);
  endfunction

  task automatic page_model_reset();
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < PAGE_GROUPS; g++) begin
        for (int f = 0; f < MAX_FIELDS; f++) begin
          page_model[s][g][f] = (g >= 1 && g <= 4 && f == 8) ? 32'h1 : 32'h0;
          mark_model[s][g][f] = 1'b0;
        end
      end
      outcome_model[s] = OUTCOME_NONE;
      refused_model[s] = '0;
    end
    armed_model = '0;
  endtask

  function automatic logic [8:0] live_groups();
    logic [8:0] live;
    live = '0;
    for (int k = 0; k < 4; k++) live[1 + k] = stream_live[k];
    live[7] = walk_live;
    return live;
  endfunction

  // GROUP LOAD CAPTURE
  int unsigned  load_count [PAGE_GROUPS];
  logic [10:0]  load_en    [PAGE_GROUPS];
  logic [31:0]  load_data  [PAGE_GROUPS][MAX_FIELDS];
  int unsigned  applied_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_count   <= 0;
      applied_count <= 0;
    end else begin
      cycle_count <= cycle_count + 1;
      if (commit_applied) applied_count <= applied_count + 1;
      if (run.start) start_cycle = cycle_count;
      if (load_fp.load[0]) begin
        load_count[0]++;
        load_en[0] = 11'(load_fp.field_en[0]);
        for (int f = 0; f < 2; f++) load_data[0][f] = load_fp.data[0][f];
        load_cycle = cycle_count;
      end
      for (int k = 0; k < 4; k++) begin
        if (load_stream.load[k]) begin
          load_count[1 + k]++;
          load_en[1 + k] = load_stream.field_en[k];
          for (int f = 0; f < 11; f++) load_data[1 + k][f] = load_stream.data[k][f];
          load_cycle = cycle_count;
        end
      end
      if (load_csr.load[0]) begin
        load_count[7]++;
        load_en[7] = 11'(load_csr.field_en[0]);
        for (int f = 0; f < 6; f++) load_data[7][f] = load_csr.data[0][f];
        load_cycle = cycle_count;
      end
      if (load_jacc.load[0]) begin
        load_count[8]++;
        load_en[8] = 11'(load_jacc.field_en[0]);
        for (int f = 0; f < 2; f++) load_data[8][f] = load_jacc.data[0][f];
        load_cycle = cycle_count;
      end
    end
  end

  task automatic clear_load_capture();
    for (int g = 0; g < PAGE_GROUPS; g++) load_count[g] = 0;
  endtask

  // Expected result of an apply of the slot's page: every written group that
  // is not live is loaded once with its marked fields.
  task automatic expect_apply(input int slot, input bit check_live, input string what);
    logic [8:0] marks;
    logic [8:0] refused;
    logic [10:0] en;
    marks   = group_marks(slot);
    refused = check_live ? (marks & live_groups()) : '0;
    if (!armed_model[slot]) begin
      marks   = '0;
      refused = '0;
    end
    for (int g = 0; g < PAGE_GROUPS; g++) begin
      if (marks[g] && !refused[g]) begin
        check(load_count[g] == 1, $sformatf("%s: group %0d loaded %0d times", what, g, load_count[g]));
        en = '0;
        for (int f = 0; f < group_fields(g); f++) en[f] = mark_model[slot][g][f];
        check(load_en[g] === en, $sformatf("%s: group %0d fields %b, expected %b", what, g, load_en[g], en));
        for (int f = 0; f < group_fields(g); f++) begin
          if (en[f]) begin
            check(load_data[g][f] === page_model[slot][g][f],
                  $sformatf("%s: group %0d field %0d data %h, expected %h", what, g, f, load_data[g][f],
                            page_model[slot][g][f]));
          end
        end
      end else begin
        check(load_count[g] == 0, $sformatf("%s: group %0d loaded, written %b refused %b", what, g,
                                            marks[g], refused[g]));
      end
    end
    if (armed_model[slot]) begin
      armed_model[slot]   = 1'b0;
      outcome_model[slot] = OUTCOME_APPLIED;
      refused_model[slot] = refused;
      for (int g = 0; g < PAGE_GROUPS; g++) begin
        for (int f = 0; f < MAX_FIELDS; f++) mark_model[slot][g][f] = 1'b0;
      end
      if (refused != '0) begin
        expected_irq[IRQ_REFUSED] = 1'b1;
        read_expect(A_ERR_STATUS, 32'(1 << ERR_LIVE), OKAY, {what, ": ERR_STATUS after a refused group"});
        write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
      end
    end
    clear_load_capture();
  endtask

  // Host write to a page field, with the outcome the rules give
  task automatic page_field_write(input int slot, input int group, input int field, input logic [31:0] value,
                                  input logic [3:0] strb, input string what);
    logic [19:0] addr;
    bit          live;
    addr = field_addr(slot, group, field);
    live = (run.running || run.halted) && run.active_slot == slot[0] && live_groups()[group];
    if (armed_model[slot]) begin
      write_expect(addr, value, strb, SLVERR, {what, ": write to an armed page"});
      read_expect(A_ERR_STATUS, 32'(1 << ERR_PAGE_ARMED), OKAY, {what, ": ERR_STATUS armed bit"});
      read_expect(A_REFUSED_ADDR, 32'(addr), OKAY, {what, ": REFUSED_ADDR"});
      write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
      expected_irq[IRQ_REFUSED] = 1'b1;
    end else if (live) begin
      write_expect(addr, value, strb, SLVERR, {what, ": write to a live group"});
      read_expect(A_ERR_STATUS, 32'(1 << ERR_LIVE), OKAY, {what, ": ERR_STATUS live bit"});
      read_expect(A_REFUSED_ADDR, 32'(addr), OKAY, {what, ": REFUSED_ADDR"});
      write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
      expected_irq[IRQ_REFUSED] = 1'b1;
    end else begin
      write_expect(addr, value, strb, OKAY, what);
      page_model[slot][group][field] = merge(page_model[slot][group][field], value, strb);
      mark_model[slot][group][field] = 1'b1;
    end
  endtask

  task automatic page_ctrl_write(input int slot, input logic [31:0] value, input string what);
    write_expect(A_SHADOW + 20'(32'h1000 * slot + 32'hF00), value, 4'hF, OKAY, what);
    if (value[1]) begin
      if (armed_model[slot]) begin
        armed_model[slot]   = 1'b0;
        outcome_model[slot] = OUTCOME_WITHDRAWN;
        refused_model[slot] = '0;
        for (int g = 0; g < PAGE_GROUPS; g++) begin
          for (int f = 0; f < MAX_FIELDS; f++) mark_model[slot][g][f] = 1'b0;
        end
      end
    end else if (value[0] && !armed_model[slot]) begin
      armed_model[slot]   = 1'b1;
      outcome_model[slot] = OUTCOME_NONE;
      refused_model[slot] = '0;
    end
  endtask

  task automatic check_page(input int slot, input string what);
    read_expect(A_SHADOW + 20'(32'h1000 * slot + 32'hF00), 32'(armed_model[slot]), OKAY, {what, ": PAGE_CTRL"});
    read_expect(A_SHADOW + 20'(32'h1000 * slot + 32'hF04), page_status(slot), OKAY, {what, ": PAGE_STATUS"});
  endtask

  task automatic random_field(output int group, output int field);
    int groups [7] = '{0, 1, 2, 3, 4, 7, 8};
    group = groups[pick(7)];
    field = pick(group_fields(group));
  endtask

  task automatic pulse_commit();
    int unsigned applied_before;
    applied_before = applied_count;
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    for (int i = 0; i < 10 && applied_count == applied_before; i++) @(negedge clk);
    check(applied_count == applied_before + 1, "commit: no applied pulse within 10 cycles");
  endtask

  // TESTS OF THE SHADOW PAGES
  task automatic test_page_registers();
    int group;
    int field;
    page_model_reset();
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < PAGE_GROUPS; g++) begin
        for (int f = 0; f < group_fields(g); f++) begin
          read_expect(field_addr(s, g, f), page_model[s][g][f], OKAY, "page field after reset");
        end
      end
      check_page(s, "page after reset");
    end

    // offsets outside the fields
    begin
      logic [19:0] holes [9] = '{A_SHADOW + 20'h008, A_SHADOW + 20'h0AC, A_SHADOW + 20'h280,
                                 A_SHADOW + 20'h300, A_SHADOW + 20'h398, A_SHADOW + 20'h408,
                                 A_SHADOW + 20'hF08, A_SHADOW + 20'h2000, A_SHADOW + 20'h7F00};
      foreach (holes[i]) begin
        write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
        read_expect(holes[i], 32'h0, SLVERR, "page hole read");
        write_expect(holes[i], 32'hFFFF_FFFF, 4'hF, SLVERR, "page hole write");
        read_expect(A_ERR_STATUS, 32'(1 << ERR_UNMAPPED), OKAY, "ERR_STATUS after a page hole");
      end
      write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    end

    // writes with strobes, then the marks
    for (int i = 0; i < 60; i++) begin
      random_field(group, field);
      page_field_write(i % 2, group, field, draw(), pick(3) == 0 ? 4'(pick(15) + 1) : 4'hF, "page field write");
    end
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < PAGE_GROUPS; g++) begin
        for (int f = 0; f < group_fields(g); f++) begin
          read_expect(field_addr(s, g, f), page_model[s][g][f], OKAY, "page field read back");
        end
      end
      check_page(s, "marks after writes");
    end
    write_ok(A_SHADOW + 20'hF04, 32'hFFFF_FFFF);
    check_page(0, "PAGE_STATUS write has no effect");
  endtask

  task automatic test_page_arm_withdraw();
    int group;
    int field;
    clear_load_capture();

    // arm, refuse a write, withdraw
    page_ctrl_write(0, 32'h1, "arm page 0");
    check_page(0, "armed page");
    page_field_write(0, 2, 1, 32'h1234_5678, 4'hF, "write to armed page 0");
    check_irq_state("armed refusal raises bit 3");
    page_field_write(1, 2, 1, 32'h1234_5678, 4'hF, "write to unarmed page 1");
    page_ctrl_write(0, 32'h2, "withdraw page 0");
    check_page(0, "withdrawn page");
    page_ctrl_write(0, 32'h2, "withdraw an unarmed page");
    check_page(0, "second withdraw changes nothing");
    page_ctrl_write(0, 32'h3, "arm and withdraw bits on an unarmed page");
    check_page(0, "both bits on an unarmed page");

    // an armed page applied at START, before the start pulse
    for (int i = 0; i < 12; i++) begin
      random_field(group, field);
      page_field_write(0, group, field, draw(), 4'hF, "page 0 before START");
    end
    page_ctrl_write(0, 32'h1, "arm page 0 for START");
    page_ctrl_write(0, 32'h1, "arm an armed page");
    write_ok(A_ENTRY0, 32'h0000_0040);
    start_cycle = -1;
    write_expect(A_START, 32'h0, 4'hF, OKAY, "START slot 0 with an armed page");
    check(start_cycle > load_cycle, $sformatf("START: page loaded in cycle %0d, start in %0d", load_cycle, start_cycle));
    expect_apply(0, 1'b0, "apply at START");
    check_page(0, "page 0 after START");

    // live refusal of the running slot's page only
    stream_live = 4'b0010;
    walk_live   = 1'b1;
    page_field_write(0, 2, 3, 32'h0000_0040, 4'hF, "live stream 1 of the running slot");
    page_field_write(0, 7, 0, 32'h1, 4'hF, "live walk of the running slot");
    page_field_write(0, 3, 3, 32'h0000_0080, 4'hF, "idle stream 2 of the running slot");
    page_field_write(1, 2, 3, 32'h0000_0040, 4'hF, "stream 1 of the other slot");
    check_irq_state("live refusals raise bit 3");
    walk_live = 1'b0;

    // commit: a live group is refused, the other written groups applied
    page_field_write(0, 0, 0, 32'h3, 4'hF, "rounding mode for the commit");
    page_ctrl_write(0, 32'h1, "arm page 0 for the commit");
    stream_live = 4'b0110;
    pulse_commit();
    expect_apply(0, 1'b1, "commit with stream 2 live");
    check_page(0, "page 0 after the commit");
    check_irq_state("apply refusal raises bit 3");

    // commit with no armed page
    pulse_commit();
    expect_apply(0, 1'b1, "commit with no armed page");

    // withdraw after the commit: the outcome stays applied
    page_ctrl_write(0, 32'h2, "withdraw after the commit");
    check_page(0, "withdraw after the commit");

    // a commit of a page of the other slot applies nothing
    page_field_write(1, 0, 1, 32'hF, 4'hF, "flags in page 1");
    page_ctrl_write(1, 32'h1, "arm page 1");
    pulse_commit();
    expect_apply(0, 1'b1, "commit with only the other page armed");
    check(load_count[0] == 0, "commit applied the other slot's page");
    stream_live = '0;
    core_done();
    expected_irq[IRQ_DONE] = 1'b1;
    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;
    check_irq_state("after the page tests");
  endtask

  task automatic test_next();
    int unsigned starts;
    write_ok(A_ENTRY0, 32'h0000_0100);
    write_ok(A_ENTRY1, 32'h0000_0200);

    // refused while idle
    write_expect(A_NEXT, 32'h3, 4'hF, SLVERR, "NEXT while idle");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_START_BUSY), OKAY, "ERR_STATUS after NEXT while idle");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    read_expect(A_NEXT, 32'h0, OKAY, "NEXT after the refusal");

    // PREEMPT is refused, CTX_STATUS reads zero
    write_expect(A_PREEMPT, 32'h1, 4'hF, SLVERR, "PREEMPT");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_START_BUSY), OKAY, "ERR_STATUS after PREEMPT");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    read_expect(A_CTX_STATUS, 32'h0, OKAY, "CTX_STATUS");

    // START with the fresh bit starts as START does
    starts = start_count;
    write_expect(A_START, 32'h2, 4'hF, OKAY, "START slot 0 fresh");
    check(start_count == starts + 1 && last_start_slot === 1'b0 && last_start_pc === 13'h0100, "fresh START");
    write_expect(A_NEXT, 32'h2, 4'hF, SLVERR, "NEXT naming the running slot");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_START_BUSY), OKAY, "ERR_STATUS after NEXT of the running slot");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);

    // queue slot 1 with an armed page
    page_field_write(1, 0, 0, 32'h1, 4'hF, "rounding mode of slot 1");
    page_field_write(1, 4, 1, 32'h0000_2000, 4'hF, "stream 3 base of slot 1");
    page_ctrl_write(1, 32'h1, "arm page 1");
    clear_load_capture();
    write_expect(A_NEXT, 32'h3, 4'hF, OKAY, "NEXT slot 1");
    read_expect(A_NEXT, 32'h3, OKAY, "NEXT read back");
    write_expect(A_NEXT, 32'h1, 4'hF, OKAY, "NEXT cleared");
    read_expect(A_NEXT, 32'h1, OKAY, "NEXT after the clear");
    write_expect(A_NEXT, 32'h3, 4'hF, OKAY, "NEXT slot 1 again");
    write_expect(A_BANK1 + 20'h10, 32'h0, 4'hF, OKAY, "bank 1 written before the swap");
    start_cycle = -1;
    core_done();
    for (int i = 0; i < 20 && start_count == starts + 1; i++) @(negedge clk);
    check(start_count == starts + 2 && last_start_slot === 1'b1 && last_start_pc === 13'h0200,
          $sformatf("NEXT start at done: count %0d slot %b pc %h", start_count, last_start_slot, last_start_pc));
    check(start_cycle > load_cycle, "NEXT: page 1 loaded after the start");
    expect_apply(1, 1'b0, "apply at the NEXT start");
    read_expect(A_NEXT, 32'h0, OKAY, "NEXT clears at the swap");
    write_expect(A_BANK1 + 20'h10, 32'h0, 4'hF, SLVERR, "bank 1 after the swap");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_BANK), OKAY, "ERR_STATUS after the bank refusal");
    write_ok(A_BANK0 + 20'h10, 32'h0);
    read_expect(A_STATUS, {16'h0200, 12'h0, 4'b0101}, OKAY, "STATUS running slot 1");

    // done with nothing queued ends the run
    core_done();
    repeat (10) @(negedge clk);
    check(start_count == starts + 2, "done without NEXT started a kernel");
    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;
  endtask

  // A START after done and a NEXT start at done must not wait for the ended
  // kernel's JACC rows.
  task automatic test_launch_stuck_jacc();
    int unsigned starts;
    write_ok(A_ENTRY0, 32'h0000_0100);
    write_ok(A_ENTRY1, 32'h0000_0200);
    starts = start_count;
    write_expect(A_START, 32'h2, 4'hF, OKAY, "START slot 0 fresh");
    jacc_stuck = 1'b1;
    core_done();
    write_expect(A_START, 32'h3, 4'hF, OKAY, "START slot 1 after done with JACC rows held");
    check(start_count == starts + 2 && last_start_slot === 1'b1 && last_start_pc === 13'h0200,
          $sformatf("START after done: count %0d slot %b pc %h", start_count - starts, last_start_slot,
                    last_start_pc));
    check(!jacc_stuck, "START after done did not flush JACC");

    jacc_stuck = 1'b1;
    write_expect(A_NEXT, 32'h2, 4'hF, OKAY, "NEXT slot 0");
    core_done();
    for (int i = 0; i < 40 && start_count == starts + 2; i++) @(negedge clk);
    check(start_count == starts + 3 && last_start_slot === 1'b0 && last_start_pc === 13'h0100,
          $sformatf("NEXT start at done with JACC rows held: count %0d slot %b", start_count - starts,
                    last_start_slot));
    check(!jacc_stuck, "NEXT start at done did not flush JACC");
    read_expect(A_STATUS, {16'h0100, 12'h0, 4'b0001}, OKAY, "STATUS running slot 0 after the NEXT start");

    core_done();
    repeat (10) @(negedge clk);
    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;
  endtask

  // Random page traffic against the model, with live flags changing and
  // commits of the running slot.
  task automatic test_page_random();
    int group;
    int field;
    clear_load_capture();
    write_expect(A_START, 32'h1, 4'hF, OKAY, "START slot 1 for random page traffic");
    expect_apply(1, 1'b0, "apply at the random-traffic START");
    for (int op = 0; op < RANDOM_OPS / 2; op++) begin
      stream_live = 4'(draw());
      walk_live   = pick(4) == 0;
      unique case (pick(8))
        0, 1, 2: begin
          random_field(group, field);
          page_field_write(pick(2), group, field, draw(), pick(4) == 0 ? 4'(pick(15) + 1) : 4'hF, "random field");
        end
        3: begin
          page_ctrl_write(pick(2), pick(3) == 0 ? 32'h2 : 32'h1, "random arm or withdraw");
        end
        4: begin
          random_field(group, field);
          group = pick(2);
          read_expect(field_addr(group, 0, 0), page_model[group][0][0], OKAY, "random field read");
        end
        5: begin
          check_page(pick(2), "random status read");
        end
        default: begin
          pulse_commit();
          expect_apply(1, 1'b1, "random commit");
        end
      endcase
    end
    stream_live = '0;
    walk_live   = 1'b0;
    core_done();
    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;
  endtask

  // KERNEL SWITCH
  // The core stand-in stops two cycles after preempt_req and issues its
  // first bundle six cycles after a start, and the CSR walk and JACC are
  // idle at once, so the switch time below is the sequencing alone.
  localparam longint SWITCH_LIMIT = 256;

  longint preempt_cycle;
  pc_t    stopped_pc;

  always @(posedge clk) begin
    if (rst_n && awvalid && awready && awaddr == A_PREEMPT) preempt_cycle = cycle_count;
    if (rst_n && run.preempted) stopped_pc = run.pc;
  end

  function automatic ctx_row_t with_pc(input ctx_row_t row, input int index, input pc_t pc);
    ctx_row_t value;
    value = row;
    if (index == int'(CTX_ROW_CORE)) value[CTX_CORE_PC_LSB +: 32] = 32'(pc);
    return value;
  endfunction

  task automatic wait_switch(input string what);
    int count;
    count = 0;
    while (!(first_issue_pending === 1'b0 && first_issue_cycle > preempt_cycle) && count < 2000) begin
      @(negedge clk);
      count++;
    end
    check(count < 2000, $sformatf("%s: no bundle of the other kernel", what));
  endtask

  task automatic check_image(input int slot, input ctx_row_t image [CTX_IMAGE_ROWS], input pc_t pc,
                             input string what);
    int bad;
    bad = 0;
    for (int r = 0; r < CTX_IMAGE_ROWS; r++) begin
      if (ctx_mem[slot][r] !== with_pc(image[r], r, pc)) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d rows of the area of slot %0d differ from the saved state", what, bad, slot));
  endtask

  task automatic check_restored(input ctx_row_t image [CTX_IMAGE_ROWS], input pc_t pc, input string what);
    int bad;
    bad = 0;
    for (int r = 0; r < CTX_IMAGE_ROWS; r++) begin
      if (unit_rows[r] !== with_pc(image[r], r, pc)) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d unit rows differ from the image", what, bad));
  endtask

  task automatic preempt_and_wait(input string what, output longint cycles);
    write_expect(A_PREEMPT, 32'h1, 4'hF, OKAY, what);
    wait_switch(what);
    cycles = first_issue_cycle - preempt_cycle;
    check(cycles <= SWITCH_LIMIT, $sformatf("%s: %0d cycles from PREEMPT to the first bundle", what, cycles));
    expected_irq[8] = 1'b1;
  endtask

  task automatic test_switch();
    ctx_row_t    image0 [CTX_IMAGE_ROWS];
    ctx_row_t    image1 [CTX_IMAGE_ROWS];
    pc_t         pc0;
    pc_t         pc1;
    int unsigned clears;
    int unsigned starts;
    int unsigned unit_reads;
    int unsigned stops;
    longint      cycles;

    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;
    write_ok(A_ENTRY0, 32'h0000_0300);
    write_ok(A_ENTRY1, 32'h0000_0400);
    pc_advance = 1'b1;

    // A fresh START clears the units before the page and the start.
    page_ctrl_write(0, 32'h2, "withdraw page 0");
    page_ctrl_write(1, 32'h2, "withdraw page 1");
    page_field_write(0, 0, 0, 32'h2, 4'hF, "rounding mode of slot 0");
    page_ctrl_write(0, 32'h1, "arm page 0");
    clear_load_capture();
    clears = clear_count;
    starts = start_count;
    write_expect(A_START, 32'h2, 4'hF, OKAY, "START slot 0 fresh");
    check(clear_count == clears + 1 && start_count == starts + 1 && last_start_pc === 13'h0300
          && last_start_resume === 1'b0, "fresh START: one clear, a start at the entry PC, no resume");
    check(clear_cycle < load_cycle && load_cycle < start_cycle, "fresh START: clear, page, start in that order");
    expect_apply(0, 1'b0, "apply at the fresh START");
    read_expect(A_CTX_STATUS, 32'h0, OKAY, "CTX_STATUS after a fresh START");

    // First switch: slot 0 saved, slot 1 starts fresh with its page, NEXT
    // naming slot 1 clears.
    fill_unit_rows();
    for (int r = 0; r < CTX_IMAGE_ROWS; r++) image0[r] = unit_rows[r];
    page_field_write(1, 4, 1, 32'h0000_2400, 4'hF, "stream 3 base of slot 1");
    page_ctrl_write(1, 32'h1, "arm page 1");
    write_expect(A_NEXT, 32'h3, 4'hF, OKAY, "NEXT slot 1 before the switch");
    repeat (pick(20)) @(negedge clk);
    clears     = clear_count;
    starts     = start_count;
    stops      = preempted_count;
    unit_reads = unit_rd_count;
    clear_load_capture();
    fork
      preempt_and_wait("PREEMPT of slot 0", cycles);
      begin
        wait (preempt_cycle > start_cycle);
        repeat (12) @(negedge clk);
        read_expect(A_CTX_STATUS, 32'h4, OKAY, "CTX_STATUS while switching");
        write_expect(A_START, 32'h0, 4'hF, SLVERR, "START during a switch");
        write_expect(A_NEXT, 32'h3, 4'hF, SLVERR, "NEXT naming the incoming slot during a switch");
        write_expect(A_BANK1 + 20'h20, 32'h1234, 4'hF, SLVERR, "bank 1 during a switch");
        read_expect(A_ERR_STATUS, 32'((1 << ERR_START_BUSY) | (1 << ERR_BANK)), OKAY,
                    "ERR_STATUS after the refusals during a switch");
        write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
        expected_irq[IRQ_REFUSED] = 1'b1;
      end
    join
    pc0 = stopped_pc;
    $display("  switch with no drain, fresh start: %0d cycles from the PREEMPT write to the first bundle", cycles);
    check(preempted_count == stops + 1 && unit_rd_count == unit_reads + CTX_IMAGE_ROWS,
          "first switch: one stop and one save of every row");
    check(clear_count == clears + 1 && start_count == starts + 1 && last_start_slot === 1'b1
          && last_start_pc === 13'h0400 && last_start_resume === 1'b0,
          $sformatf("first switch: fresh start of slot 1, pc %h resume %b", last_start_pc, last_start_resume));
    check(clear_cycle < load_cycle && load_cycle < start_cycle, $sformatf("first switch: clear %0d, page %0d, start %0d in that order", clear_cycle, load_cycle, start_cycle));
    expect_apply(1, 1'b0, "apply at the first switch");
    check_image(0, image0, pc0, "first switch");
    read_expect(A_CTX_STATUS, 32'h1, OKAY, "CTX_STATUS after the first switch");
    read_expect(A_NEXT, 32'h0, OKAY, "NEXT after the switch to the queued slot");
    check_irq_state("switch done raises bit 8");
    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;

    // Second switch: slot 1 saved, slot 0 resumes its image and PC.
    fill_unit_rows();
    for (int r = 0; r < CTX_IMAGE_ROWS; r++) image1[r] = unit_rows[r];
    repeat (pick(20)) @(negedge clk);
    clears = clear_count;
    starts = start_count;
    preempt_and_wait("PREEMPT of slot 1", cycles);
    pc1 = stopped_pc;
    $display("  switch with no drain, resume: %0d cycles from the PREEMPT write to the first bundle", cycles);
    check(clear_count == clears && start_count == starts + 1 && last_start_slot === 1'b0
          && last_start_pc === pc0 && last_start_resume === 1'b1,
          $sformatf("second switch: resume of slot 0 at %h (pc %h, resume %b)", pc0, last_start_pc,
                    last_start_resume));
    check(unit_wr_cycle < start_cycle - 3, "second switch: last restored row at least four cycles before the start");
    check_image(1, image1, pc1, "second switch");
    check_restored(image0, pc0, "second switch");
    read_expect(A_CTX_STATUS, 32'h2, OKAY, "CTX_STATUS after the second switch");
    check_irq_state("second switch raises bit 8");
    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;

    // Refused while halted and while idle
    write_ok(A_DBG_CTRL, 32'h1);
    wait_halted(20, "halt before PREEMPT");
    expected_irq[IRQ_HALTED] = 1'b1;
    write_expect(A_PREEMPT, 32'h1, 4'hF, SLVERR, "PREEMPT while halted");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_START_BUSY), OKAY, "ERR_STATUS after PREEMPT while halted");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    write_ok(A_DBG_CTRL, 32'h2);
    core_done();
    expected_irq[IRQ_DONE] = 1'b1;
    write_expect(A_PREEMPT, 32'h1, 4'hF, SLVERR, "PREEMPT while idle");
    write_expect(A_PREEMPT, 32'h0, 4'hF, OKAY, "PREEMPT with bit 0 clear");
    read_expect(A_ERR_STATUS, 32'(1 << ERR_START_BUSY), OKAY, "ERR_STATUS after PREEMPT while idle");
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);

    // START of a slot with an image resumes it without a save.
    unit_reads = unit_rd_count;
    clears     = clear_count;
    write_expect(A_START, 32'h1, 4'hF, OKAY, "START slot 1 with its image");
    check(unit_rd_count == unit_reads && clear_count == clears && last_start_slot === 1'b1
          && last_start_pc === pc1 && last_start_resume === 1'b1, "START of a saved slot resumes it");
    check_restored(image1, pc1, "START of a saved slot");
    read_expect(A_CTX_STATUS, 32'h0, OKAY, "CTX_STATUS after the resume");

    // A switch to a fresh slot 0, then NEXT at done resumes slot 1.
    fill_unit_rows();
    for (int r = 0; r < CTX_IMAGE_ROWS; r++) image1[r] = unit_rows[r];
    preempt_and_wait("PREEMPT of slot 1 again", cycles);
    pc1 = stopped_pc;
    check(last_start_slot === 1'b0 && last_start_pc === 13'h0300 && last_start_resume === 1'b0,
          "third switch: slot 0 starts fresh");
    write_expect(A_NEXT, 32'h3, 4'hF, OKAY, "NEXT slot 1 with its image");
    starts = start_count;
    core_done();
    expected_irq[IRQ_DONE] = 1'b1;
    for (int i = 0; i < 200 && start_count == starts; i++) @(negedge clk);
    check(last_start_slot === 1'b1 && last_start_pc === pc1 && last_start_resume === 1'b1,
          "NEXT at done resumes the saved slot");
    check_restored(image1, pc1, "NEXT at done");
    read_expect(A_CTX_STATUS, 32'h0, OKAY, "CTX_STATUS after the NEXT resume");
    check_irq_state("switch bit after the NEXT resume");
    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;

    // START with the fresh bit drops a saved image.
    preempt_and_wait("PREEMPT of slot 1, a fourth time", cycles);
    core_done();
    expected_irq[IRQ_DONE] = 1'b1;
    read_expect(A_CTX_STATUS, 32'h2, OKAY, "CTX_STATUS with slot 1 saved");
    clears = clear_count;
    write_expect(A_START, 32'h3, 4'hF, OKAY, "START slot 1 fresh over its image");
    check(clear_count == clears + 1 && last_start_pc === 13'h0400 && last_start_resume === 1'b0,
          "fresh START over a saved image");
    read_expect(A_CTX_STATUS, 32'h0, OKAY, "CTX_STATUS after the fresh START");

    // The kernel reaches done before it stops for the switch: the queued
    // slot starts as at any done, nothing is saved and no switch is signalled.
    write_expect(A_NEXT, 32'h2, 4'hF, OKAY, "NEXT slot 0");
    stop_cycles = 8;
    unit_reads  = unit_rd_count;
    stops       = preempted_count;
    starts      = start_count;
    // The PREEMPT response waits for the stop, so done comes while it waits.
    fork
      write_expect(A_PREEMPT, 32'h1, 4'hF, OKAY, "PREEMPT racing done");
      begin
        repeat (4) @(negedge clk);
        core_done();
      end
    join
    expected_irq[IRQ_DONE] = 1'b1;
    repeat (20) @(negedge clk);
    stop_cycles = 2;
    check(preempted_count == stops && unit_rd_count == unit_reads, "done before the stop: nothing saved");
    check(start_count == starts + 1 && last_start_slot === 1'b0 && last_start_resume === 1'b0,
          "done before the stop: NEXT starts slot 0");
    read_expect(A_NEXT, 32'h0, OKAY, "NEXT after the race");
    read_expect(A_CTX_STATUS, 32'h0, OKAY, "CTX_STATUS after the race");
    core_done();
    expected_irq[IRQ_DONE] = 1'b1;

    // The same race with no slot queued: the PREEMPT is refused once the
    // kernel has ended, nothing is saved or started, and START is taken again.
    write_expect(A_START, 32'h1, 4'hF, OKAY, "START slot 1 before a lone race");
    stop_cycles = 8;
    unit_reads  = unit_rd_count;
    stops       = preempted_count;
    starts      = start_count;
    fork
      write_expect(A_PREEMPT, 32'h1, 4'hF, SLVERR, "PREEMPT racing done, nothing queued");
      begin
        repeat (4) @(negedge clk);
        core_done();
      end
    join
    repeat (20) @(negedge clk);
    stop_cycles = 2;
    check(preempted_count == stops && unit_rd_count == unit_reads && start_count == starts,
          "lone race: nothing saved or started");
    read_expect(A_CTX_STATUS, 32'h0, OKAY, "CTX_STATUS after the lone race");
    write_expect(A_START, 32'h0, 4'hF, OKAY, "START after the lone race");
    core_done();
    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;
    pc_advance   = 1'b0;
    check_irq_state("after the switch tests");
  endtask

  // HALT AND BANK WRITES DURING A SWITCH
  // A halt request and a write to each program bank are sent at every cycle
  // offset from the PREEMPT response to the other kernel's first bundle, so
  // they land in each phase of the switch. The phase is tracked here from
  // the stand-ins' own events. The host cannot reach the stop itself, because
  // the PREEMPT is answered only after it.
  typedef enum int {
    PH_NONE,
    PH_STOP,
    PH_DRAIN,
    PH_SAVE,
    PH_RESTORE,
    PH_CLEAR,
    PH_APPLY,
    PH_STARTED,
    PH_COUNT
  } phase_e;

  localparam int DIRECTED_DRAIN_QUIET = 12;
  localparam int DIRECTED_DRAIN_JACC  = 4;
  localparam int DIRECTED_PROG_WAIT   = 1;

  phase_e      phase;
  logic        load_open;
  logic        save_open;
  int unsigned halt_phase_hits [PH_COUNT];
  int unsigned bank_phase_hits [PH_COUNT];
  int          drain_quiet;        // cycles csr_quiet stays low after the stop
  int          drain_jacc;         // the same for jacc_idle
  int          quiet_left;
  int          jacc_left;
  logic        quiet_seen;         // both high in one cycle since the stop

  always @(posedge clk) begin
    if (!rst_n) begin
      phase     <= PH_NONE;
      load_open <= 1'b0;
      save_open <= 1'b0;
    end else begin
      if (awvalid && awready && awaddr == A_PREEMPT && wdata[0] && phase == PH_NONE && run.running && !run.halted) begin
        phase <= PH_STOP;
      end
      if (run.preempted) phase <= PH_DRAIN;
      if (ctx_save) begin
        phase     <= PH_SAVE;
        save_open <= 1'b1;
      end
      if (ctx_restore || ctx_clear) begin
        phase     <= ctx_restore ? PH_RESTORE : PH_CLEAR;
        load_open <= 1'b1;
      end
      if (ctx_done && load_open) begin
        phase     <= PH_APPLY;
        load_open <= 1'b0;
      end else if (ctx_done) begin
        save_open <= 1'b0;
      end
      if (run.start && phase != PH_NONE) phase <= PH_STARTED;

      // The stand-in takes its issue decision a cycle ahead of the bundle,
      // where decode gates issue in the same cycle, so a halt decided in
      // that cycle counts as after the first bundle.
      if (core_issue || run.done || (phase == PH_STARTED && issue_wait == 1)) phase <= PH_NONE;
    end
  end

  // DRAIN STRETCH
  // jacc_stuck stands for rows of an ended kernel that wait for a readout
  // that never comes, so JACC goes idle only when the launch flushes it.
  logic jacc_stuck = 1'b0;
  logic stop_seen  = 1'b0;

  // csr_quiet and jacc_idle drop at the stop and rise again after their own
  // delays, and stay high under the hold, as the units guarantee.
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_left = 0;
      jacc_left  = 0;
      quiet_seen = 1'b0;
    end else begin
      if (run.preempted) begin
        quiet_left = drain_quiet;
        jacc_left  = drain_jacc;
        quiet_seen = 1'b0;
      end else begin
        if (quiet_left > 0) quiet_left--;
        if (jacc_left > 0) jacc_left--;
      end
      if (run.preempted) begin
        stop_seen = 1'b1;
      end else if (run.start) begin
        stop_seen = 1'b0;
      end
      if (jacc_flush) begin
        check(!stop_seen, "JACC flushed during a switch, where its rows must be kept");
        jacc_stuck = 1'b0;
      end
      if (jacc_rewind) begin
        check(stop_seen && !jacc_flush, "JACC rewind outside the drain of a switch");
      end
      csr_quiet <= quiet_left == 0;
      jacc_idle <= jacc_left == 0 && !jacc_stuck;
      if (csr_quiet && jacc_idle) quiet_seen = 1'b1;
      if (ctx_save) begin
        check(quiet_seen && csr_quiet && jacc_idle,
              $sformatf("save begun with csr_quiet %b jacc_idle %b, both high since the stop %b", csr_quiet,
                        jacc_idle, quiet_seen));
      end
    end
  end

  // Expected refusal of a bank from the stand-ins' state: the bank of the
  // kernel that runs, is halted or is stopping, and the incoming slot's bank
  // from the accepted PREEMPT on.
  logic incoming_slot;

  function automatic logic bank_expected_refused(input logic bank, input phase_e at);
    return ((run.running || run.halted) && run.active_slot == bank) || (at != PH_NONE && bank == incoming_slot);
  endfunction

  // Phase and expected bank refusals in the decide cycle of the latest
  // write, the cycle after its handshake.
  phase_e                written_phase;
  logic [NUM_KSLOTS-1:0] written_refused;
  logic                  write_taken;

  always @(posedge clk) begin
    write_taken <= rst_n && awvalid && awready;
    if (write_taken) begin
      written_phase   <= phase;
      written_refused <= {bank_expected_refused(1'b1, phase), bank_expected_refused(1'b0, phase)};
    end
  end

  // A write with no random delays, so that the sweep moves a cycle at a time.
  task automatic write_now(input logic [19:0] addr, input logic [31:0] data, output logic [1:0] resp,
                           output phase_e landed);
    fork
      send_aw(addr, 0);
      send_w(data, 4'hF, 0);
      take_b(resp, 0);
    join
    landed = written_phase;
  endtask

  logic [NUM_KSLOTS-1:0] images_model;
  pc_t                   saved_pc [NUM_KSLOTS];

  // Brings the core to a kernel in some slot whose other slot has an image
  // (resume) or none (fresh), from any state the sweep leaves.
  task automatic setup_switch(input bit resume);
    if (run.halted) write_ok(A_DBG_CTRL, 32'h8);
    if (run.running) core_done();
    repeat (3) @(negedge clk);
    if (resume) begin
      if (images_model == '0) begin
        write_ok(A_START, 32'h2);
        write_expect(A_PREEMPT, 32'h1, 4'hF, OKAY, "set-up PREEMPT");
        wait_switch("set-up switch");
        images_model[0] = 1'b1;
        saved_pc[0]     = stopped_pc;
        core_done();
      end
      for (int k = 0; k < NUM_KSLOTS; k++) begin
        if (images_model[k]) begin
          write_ok(A_START, 32'(!k[0]) | 32'h2);
          break;
        end
      end
    end else if (images_model[0] || images_model[1]) begin
      int slot;
      slot = images_model[0] ? 0 : 1;
      write_ok(A_START, 32'(slot));
      images_model[slot] = 1'b0;
    end else begin
      write_ok(A_START, 32'h2);
    end
    repeat (8) @(negedge clk);
    check(run.running && !run.halted, "set-up: kernel running");
  endtask

  task automatic halt_in_switch(input bit resume, input bit directed, input int offset, input int ending,
                                output bit late);
    logic [1:0]  resp;
    phase_e      landed;
    logic        from;
    logic        to;
    pc_t         expected_pc;
    logic [8:0]  irq_model;
    logic [11:0] err_model;
    logic [19:0] refused_address;
    int unsigned starts;
    string       what;

    setup_switch(resume);
    from          = run.active_slot;
    to            = !from;
    incoming_slot = to;
    check(images_model[to] == resume, $sformatf("set-up: slot %0d image %b, wanted %b", to, images_model[to], resume));
    write_ok(A_IRQ_STATUS, 32'h1FF);
    write_ok(A_ERR_STATUS, 32'hFFF);
    irq_model     = '0;
    err_model     = '0;
    refused_address = '0;
    drain_quiet   = directed ? DIRECTED_DRAIN_QUIET : 8 + pick(8);
    drain_jacc    = directed ? DIRECTED_DRAIN_JACC : pick(16);
    starts        = start_count;
    what          = $sformatf("%s switch from slot %0d, halt %0d cycles after the PREEMPT response",
                              resume ? "resume" : "fresh", from, offset);

    write_now(A_PREEMPT, 32'h1, resp, landed);
    check(resp === OKAY, {what, ": PREEMPT refused"});
    images_model[from] = 1'b1;
    images_model[to]   = 1'b0;
    expected_pc        = resume ? saved_pc[to] : (to ? 13'h0400 : 13'h0300);
    saved_pc[from]     = stopped_pc;
    repeat (offset) @(negedge clk);
    write_now(A_DBG_CTRL, 32'h1, resp, landed);
    check(resp === OKAY, {what, ": halt refused"});
    halt_phase_hits[landed]++;
    late = landed == PH_NONE;

    // One write to each bank, checked against the refusal in its decide cycle
    for (int k = 0; k < 2; k++) begin
      logic        bank;
      logic [31:0] value;
      phase_e      bank_landed;
      bank  = k[0] ? to : from;
      value = draw();
      write_now((bank ? A_BANK1 : A_BANK0) + 20'h1F00, value, resp, bank_landed);
      bank_phase_hits[bank_landed]++;
      check(resp === (written_refused[bank] ? SLVERR : OKAY),
            $sformatf("%s: bank %0d write in phase %s, resp %b", what, bank, bank_landed.name(), resp));
      if (written_refused[bank]) begin
        irq_model[IRQ_REFUSED] = 1'b1;
        err_model[ERR_BANK]    = 1'b1;
        refused_address          = (bank ? A_BANK1 : A_BANK0) + 20'h1F00;
      end else begin
        prog_model[{bank, 13'h07C0}] = value;
      end
    end

    if (late) begin
      wait_halted(50, {what, ", late halt"});
    end else begin
      wait_halted(300, what);
      irq_model[IRQ_HALTED] = 1'b1;
      check(start_count == starts + 1 && last_start_slot === to && last_start_pc === expected_pc
            && last_start_resume === resume,
            $sformatf("%s (phase %s): start of slot %b at %h resume %b, expected slot %b at %h", what, landed.name(),
                      last_start_slot, last_start_pc, last_start_resume, to, expected_pc));
      check(first_issue_pending === 1'b1,
            $sformatf("%s (phase %s): a bundle issued before the halt", what, landed.name()));
      read_expect(A_STATUS, {3'b000, expected_pc, 12'h0, 1'b0, to, 2'b11}, OKAY, {what, ": STATUS halted"});
      read_expect(A_CTX_STATUS, 32'(images_model), OKAY, {what, ": CTX_STATUS"});
      read_expect(A_IRQ_STATUS, 32'(irq_model), OKAY, {what, ": IRQ_STATUS halted, no switch done yet"});
      read_expect(A_ERR_STATUS, 32'(err_model), OKAY, {what, ": ERR_STATUS"});
      if (err_model[ERR_BANK]) begin
        read_expect(A_REFUSED_ADDR, 32'(refused_address), OKAY, {what, ": REFUSED_ADDR"});
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      read_expect((bank[0] ? A_BANK1 : A_BANK0) + 20'h1F00, prog_expected(bank[0], 13'h07C0),
                  (bank[0] == to) ? SLVERR : OKAY, {what, ": bank read back while the incoming kernel is halted"});
    end
    write_ok(A_IRQ_STATUS, 32'h1FF);
    write_ok(A_ERR_STATUS, 32'hFFF);

    // Release: the first bundle raises the switch bit, an abort never does.
    unique case (ending)
      0: write_ok(A_DBG_CTRL, 32'h4);
      1: write_ok(A_DBG_CTRL, 32'h2);
      default: write_ok(A_DBG_CTRL, 32'h8);
    endcase
    repeat (12) @(negedge clk);
    if (!late) begin
      // a step halts again
      read_expect(A_IRQ_STATUS, (ending == 0) ? 32'h104 : (ending == 1) ? 32'h100 : 32'h0, OKAY,
                  $sformatf("%s: IRQ_STATUS after %s", what,
                            ending == 0 ? "a step" : ending == 1 ? "a resume" : "an abort"));
      write_ok(A_IRQ_STATUS, 32'h1FF);
    end
  endtask

  // Offsets run until the halt lands after the first bundle.
  task automatic sweep_switch_halts(input bit directed);
    int    last_offset [2];
    bit    late;
    string name;
    name = directed ? "directed" : "random";
    for (int p = 0; p < PH_COUNT; p++) begin
      halt_phase_hits[p] = 0;
      bank_phase_hits[p] = 0;
    end
    for (int kind = 0; kind < 2; kind++) begin
      for (int offset = 0; offset < 200; offset++) begin
        halt_in_switch(kind[0], directed, offset, offset % 3, late);
        last_offset[kind] = offset;
        if (late) break;
      end
    end
    $display("  %s halts during a switch: offsets 0 to %0d (fresh) and 0 to %0d (resume)", name, last_offset[0],
             last_offset[1]);
    for (int p = int'(PH_DRAIN); p <= int'(PH_STARTED); p++) begin
      phase_e named;
      named = phase_e'(p);
      $display("  %s phase %s: %0d halts, %0d bank writes", name, named.name(), halt_phase_hits[p], bank_phase_hits[p]);
      if (directed) begin
        check(halt_phase_hits[p] > 0 && bank_phase_hits[p] > 0,
              $sformatf("no halt or bank write of the directed sweep landed in phase %s", named.name()));
      end
    end
  endtask

  task automatic test_switch_halt_bank();
    // from reset, so that no slot has an image and no page is armed
    apply_reset(3);
    page_model_reset();
    expected_irq = '0;
    images_model = '0;
    pc_advance   = 1'b1;
    write_ok(A_ENTRY0, 32'h0000_0300);
    write_ok(A_ENTRY1, 32'h0000_0400);

    // The directed sweep fixes every delay after the PREEMPT, so its halts and
    // bank writes land in each phase whatever the random stream holds. The
    // random sweep only adds cases.
    prog_fixed_wait = DIRECTED_PROG_WAIT;
    sweep_switch_halts(1'b1);
    prog_fixed_wait = -1;
    sweep_switch_halts(1'b0);

    if (run.halted) write_ok(A_DBG_CTRL, 32'h8);
    if (run.running) core_done();
    drain_quiet = 0;
    drain_jacc  = 0;
    pc_advance  = 1'b0;
    write_ok(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_ok(A_ERR_STATUS, 32'hFFFF_FFFF);
    expected_irq = '0;
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", rng_state)) begin
      rng_state = 32'h1234_5678;
    end
    if (rng_state == 0) begin
      rng_state = 32'h1;
    end
    passed           = 0;
    failed           = 0;
    clear_race_armed = 1'b0;
    expected_irq     = '0;
    expected_enable  = '0;
    rst_n            = 1'b0;
    master_idle();

    test_first_cycle();
    apply_reset(3);
    test_reset_values();
    test_rw_registers();
    test_irq();
    test_unmapped();
    test_dma_window();
    test_banks_idle();
    test_run_control();
    test_write_before_read();
    test_random_traffic();
    test_page_registers();
    test_page_arm_withdraw();
    test_next();
    test_launch_stuck_jacc();
    test_page_random();
    test_switch();
    test_switch_halt_bank();
    test_reset_mid_transfer();

    $display("tb_pds_ctrl: %0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) begin
      $display("PASS");
    end else begin
      $error("tb_pds_ctrl failed");
    end
    $finish;
  end

endmodule
