// Host AXI4-Lite slave with the control registers, run control and host windows.
module pds_ctrl
  import pds_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  /* verilator lint_off UNUSEDSIGNAL */ // the slave ignores prot
  input  logic [2:0]             s_axil_awprot,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                   s_axil_wvalid,
  output logic                   s_axil_wready,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic [3:0]             s_axil_wstrb,
  output logic                   s_axil_bvalid,
  input  logic                   s_axil_bready,
  output logic [1:0]             s_axil_bresp,
  input  logic                   s_axil_arvalid,
  output logic                   s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  /* verilator lint_off UNUSEDSIGNAL */ // the slave ignores prot
  input  logic [2:0]             s_axil_arprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [1:0]             s_axil_rresp,
  pds_runctl_if.ctrl             run,
  pds_progwr_if.ctrl             progwr,
  pds_vmport_if.client           vm,
  pds_regbus_if.master           dma_regs,
  pds_dbg_if.ctrl                dbg,
  pds_irq_if.ctrl                dma_irq,
  pds_cfg_load_if.ctrl           load_fp,
  pds_cfg_load_if.ctrl           load_stream,
  pds_cfg_load_if.ctrl           load_csr,
  pds_cfg_load_if.ctrl           load_jacc,
  input  logic                   commit_i,          // commit bundle executed with a true guard
  output logic                   commit_applied_o,  // pulse: the page of that commit is applied
  input  logic [NUM_STREAMS-1:0] stream_live_i,
  input  logic                   walk_live_i,
  input  logic                   walk_error_i,
  input  logic                   issue_i,           // a bundle issues
  input  logic                   csr_quiet_i,
  input  logic                   jacc_idle_i,
  output logic                   switch_hold_o,

  // CONTEXT ENGINE
  output logic                   ctx_save_o,
  output logic                   ctx_restore_o,
  output logic                   ctx_clear_o,
  output logic                   ctx_slot_o,
  output pc_t                    ctx_save_pc_o,
  input  logic                   ctx_done_i,
  input  pc_t                    ctx_pc_i,

  output logic                   irq_o
);

  localparam int unsigned ADDR_W    = AXIL_ADDR_W;
  localparam int unsigned DATA_W    = AXIL_DATA_W;
  localparam int unsigned IRQ_W     = 9;
  localparam int unsigned ERR_W     = 12;
  localparam int unsigned NUM_BP    = 4;
  localparam int unsigned BP_EN_BIT = 31;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [DATA_W-1:0] ID_VALUE      = 32'h5044_5350;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // WINDOW SIZES
  localparam logic [ADDR_W-1:0] REGS_SIZE   = 20'h00100;
  localparam logic [ADDR_W-1:0] DMA_SIZE    = 20'h00200;
  localparam logic [ADDR_W-1:0] DBG_SIZE    = 20'h01000;
  localparam logic [ADDR_W-1:0] SHADOW_SIZE = 20'h08000;
  localparam logic [ADDR_W-1:0] BANKS_SIZE  = 20'h10000;
  localparam logic [ADDR_W-1:0] VMEM_SIZE   = 20'h40000;
  localparam int unsigned       BANK_BIT    = 15;

  // CONTROL REGISTER OFFSETS
  localparam logic [7:0] REG_ID           = 8'h00;
  localparam logic [7:0] REG_VERSION      = 8'h04;
  localparam logic [7:0] REG_START        = 8'h08;
  localparam logic [7:0] REG_STATUS       = 8'h0C;
  localparam logic [7:0] REG_ENTRY0       = 8'h10;
  localparam logic [7:0] REG_ENTRY1       = 8'h14;
  localparam logic [7:0] REG_NEXT         = 8'h18;
  localparam logic [7:0] REG_PREEMPT      = 8'h1C;
  localparam logic [7:0] REG_IRQ_STATUS   = 8'h20;
  localparam logic [7:0] REG_IRQ_ENABLE   = 8'h24;
  localparam logic [7:0] REG_ERR_STATUS   = 8'h28;
  localparam logic [7:0] REG_FAULT_PC     = 8'h2C;
  localparam logic [7:0] REG_REFUSED_ADDR = 8'h30;
  localparam logic [7:0] REG_CTX_STATUS   = 8'h34;
  localparam logic [7:0] REG_DBG_CTRL     = 8'h40;
  localparam logic [7:0] REG_BP0          = 8'h50;
  localparam logic [7:0] REG_BP3          = 8'h5C;

  // IRQ_STATUS BITS
  localparam int unsigned IRQ_DONE        = 0;
  localparam int unsigned IRQ_FAULT       = 1;
  localparam int unsigned IRQ_HALTED      = 2;
  localparam int unsigned IRQ_REFUSED     = 3;
  localparam int unsigned IRQ_DMA_DONE    = 4;
  localparam int unsigned IRQ_DMA_ERROR   = 5;
  localparam int unsigned IRQ_DMA_REFUSED = 6;
  localparam int unsigned IRQ_WALK_ERROR  = 7;
  localparam int unsigned IRQ_SWITCH_DONE = 8;

  // ERR_STATUS FIELDS
  localparam int unsigned ERR_BANK        = 0;
  localparam int unsigned ERR_START_BUSY  = 1;
  localparam int unsigned ERR_UNMAPPED    = 2;
  localparam int unsigned ERR_PAGE_ARMED  = 3;
  localparam int unsigned ERR_LIVE        = 4;
  localparam int unsigned ERR_CAUSE_LSB   = 8;
  localparam logic [ERR_W-1:0] ERR_MASK   = 12'hF1F;

  // START AND NEXT BITS
  localparam int unsigned START_SLOT  = 0;
  localparam int unsigned START_FRESH = 1;
  localparam int unsigned NEXT_SLOT   = 0;
  localparam int unsigned NEXT_QUEUED = 1;

  // DBG_CTRL BITS
  localparam int unsigned DBG_HALT   = 0;
  localparam int unsigned DBG_RESUME = 1;
  localparam int unsigned DBG_STEP   = 2;
  localparam int unsigned DBG_ABORT  = 3;

  // DEBUG WINDOW OFFSETS
  localparam logic [11:0] DBG_PREG_BASE = 12'h080;
  localparam logic [11:0] DBG_LOOP_BASE = 12'h0C0;
  localparam logic [11:0] DBG_LOOP_END  = 12'h0F0;
  localparam logic [11:0] DBG_VREG_BASE = 12'h800;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_TAKE_WRITE,
    ST_TAKE_READ,
    ST_EXEC,
    ST_WRITE_RESP,
    ST_READ_RESP
  } state_e;

  typedef enum logic [3:0] {
    STEP_DECIDE,
    STEP_PROG_READ,
    STEP_PROG_WRITE,
    STEP_REG_READ,
    STEP_REG_READ_WAIT,
    STEP_REG_WRITE,
    STEP_REG_WRITE_WAIT,
    STEP_VM_REQ,
    STEP_VM_WAIT,
    STEP_WAIT_RUN,
    STEP_WAIT_IDLE,
    STEP_WAIT_STOP
  } step_e;

  // TRANSACTION STATE
  state_e              state_q;
  step_e               step_q;
  step_e               step_next;
  logic                is_write_q;
  logic [ADDR_W-1:0]   addr_q;
  logic [DATA_W-1:0]   wdata_q;
  logic [3:0]          wstrb_q;
  logic [DATA_W-1:0]   bus_wdata_q;     // data of the bus write phase, merged for partial strobes
  logic                merge_q;         // partial write served as read, merge, write
  logic [1:0]          resp_q;
  logic [DATA_W-1:0]   rdata_q;

  logic                finish;
  logic                finish_error;
  logic [DATA_W-1:0]   finish_data;
  logic                set_merge;
  logic [DATA_W-1:0]   load_bus_wdata;
  logic                load_bus_wdata_en;

  logic [DATA_W-1:0]   wmask;
  logic                exec_first;

  assign wmask      = {{8{wstrb_q[3]}}, {8{wstrb_q[2]}}, {8{wstrb_q[1]}}, {8{wstrb_q[0]}}};
  assign exec_first = (state_q == ST_EXEC) && (step_q == STEP_DECIDE);

  // WINDOW DECODE
  logic in_regs;
  logic in_dma;
  logic in_dbg;
  logic in_shadow;
  logic in_banks;
  logic in_vmem;

  assign in_regs   = (addr_q < HOST_REGS_BASE + REGS_SIZE);
  assign in_dma    = (addr_q >= HOST_DMA_BASE)    && (addr_q < HOST_DMA_BASE + DMA_SIZE);
  assign in_dbg    = (addr_q >= HOST_DBG_BASE)    && (addr_q < HOST_DBG_BASE + DBG_SIZE);
  assign in_shadow = (addr_q >= HOST_SHADOW_BASE) && (addr_q < HOST_SHADOW_BASE + SHADOW_SIZE);
  assign in_banks  = (addr_q >= HOST_BANK0_BASE)  && (addr_q < HOST_BANK0_BASE + BANKS_SIZE);
  assign in_vmem   = (addr_q >= HOST_VMEM_BASE)   && (addr_q < HOST_VMEM_BASE + VMEM_SIZE);

  // CORE STATE
  // A kernel start that is being launched counts as running, so START and
  // NEXT see a busy core. A NEXT in the cycle of a done that starts the
  // queued slot must not name that slot again. The switch sequencer decides
  // which banks are refused.
  logic    core_active;
  logic    core_busy;
  logic    busy_slot;
  logic    bank_busy;
  logic    faulted_q;
  logic    halted_prev_q;
  logic    next_queued;
  logic    next_slot;
  logic    switch_busy;
  logic    switch_stopping;
  logic    switch_slot;
  logic    switching;
  logic    switch_applying;
  logic    switch_done;
  logic    preempt_ok;
  logic [NUM_KSLOTS-1:0] image_valid;
  logic [NUM_KSLOTS-1:0] bank_refused;

  assign core_active = run.running || run.halted;
  assign core_busy   = core_active || switch_busy || (run.done && next_queued);
  assign busy_slot   = switch_busy ? switch_slot : (run.done && next_queued) ? next_slot : run.active_slot;
  assign bank_busy   = bank_refused[addr_q[BANK_BIT]];

  // CONTROL REGISTERS
  pc_t  [NUM_KSLOTS-1:0]  entry_q;
  logic [IRQ_W-1:0]       irq_status_q;
  logic [IRQ_W-1:0]       irq_enable_q;
  logic [ERR_W-1:0]       err_status_q;
  pc_t                    fault_pc_q;
  logic [ADDR_W-1:0]      refused_addr_q;
  logic [NUM_BP-1:0]      bp_en_q;
  pc_t  [NUM_BP-1:0]      bp_pc_q;

  logic [7:0]             reg_offset;
  logic                   reg_mapped;
  logic [DATA_W-1:0]      reg_rdata;
  logic [DATA_W-1:0]      reg_wvalue;

  assign reg_offset = addr_q[7:0] & 8'hFC;

  always_comb begin
    reg_mapped = 1'b1;
    reg_rdata  = '0;
    unique case (reg_offset)
      REG_ID:           reg_rdata = ID_VALUE;
      REG_VERSION:      reg_rdata = VERSION_VALUE;
      REG_START:        reg_rdata = '0;
      REG_STATUS:       reg_rdata = {3'b000, run.pc, 12'h000, faulted_q, run.active_slot,
                                     run.halted, run.running};
      REG_ENTRY0:       reg_rdata = DATA_W'(entry_q[0]);
      REG_ENTRY1:       reg_rdata = DATA_W'(entry_q[1]);
      REG_NEXT:         reg_rdata = DATA_W'({next_queued, next_slot});
      REG_PREEMPT:      reg_rdata = '0;
      REG_CTX_STATUS:   reg_rdata = DATA_W'({switching, image_valid});
      REG_IRQ_STATUS:   reg_rdata = DATA_W'(irq_status_q);
      REG_IRQ_ENABLE:   reg_rdata = DATA_W'(irq_enable_q);
      REG_ERR_STATUS:   reg_rdata = DATA_W'(err_status_q);
      REG_FAULT_PC:     reg_rdata = DATA_W'(fault_pc_q);
      REG_REFUSED_ADDR: reg_rdata = DATA_W'(refused_addr_q);
      REG_DBG_CTRL:     reg_rdata = '0;
      default: begin
        if (reg_offset >= REG_BP0 && reg_offset <= REG_BP3) begin
          reg_rdata[BP_EN_BIT]  = bp_en_q[reg_offset[3:2]];
          reg_rdata[PC_W-1:0]   = bp_pc_q[reg_offset[3:2]];
        end else begin
          reg_mapped = 1'b0;
        end
      end
    endcase
  end

  // Byte-merged value of a write to a read-write control register
  assign reg_wvalue = (reg_rdata & ~wmask) | (wdata_q & wmask);

  // DEBUG WINDOW DECODE
  logic [11:0]      dbg_offset;
  logic [3:0]       dbg_loop_word;     // level in 3:2, field in 1:0
  logic             dbg_mapped;
  logic [DATA_W-1:0] dbg_rdata;
  loop_state_t      dbg_loop;

  assign dbg_offset      = addr_q[11:0] & 12'hFFC;
  assign dbg_loop_word   = 4'((dbg_offset - DBG_LOOP_BASE) >> 2);
  assign dbg_loop        = run.loop_state[dbg_loop_word[3:2]];

  assign dbg.sreg_req  = exec_first && in_dbg && !is_write_q && (dbg_offset < DBG_PREG_BASE);
  assign dbg.sreg_addr = dbg_offset[6:2];
  assign dbg.preg_addr = dbg_offset[4:2];
  assign dbg.vreg_req  = exec_first && in_dbg && !is_write_q && (dbg_offset >= DBG_VREG_BASE);
  assign dbg.vreg_addr = dbg_offset[10:6];
  assign dbg.vreg_word = dbg_offset[5:2];

  always_comb begin
    dbg_mapped = 1'b1;
    dbg_rdata  = '0;
    if (dbg_offset < DBG_PREG_BASE) begin
      dbg_rdata = dbg.sreg_data;
    end else if (dbg_offset < DBG_PREG_BASE + 12'(4 * NUM_PREGS)) begin
      dbg_rdata = dbg.preg_data;
    end else if (dbg_offset >= DBG_LOOP_BASE && dbg_offset < DBG_LOOP_END) begin
      unique case (dbg_loop_word[1:0])
        2'd0:    dbg_rdata = DATA_W'(dbg_loop.start);
        2'd1:    dbg_rdata = DATA_W'(dbg_loop.last);
        2'd2:    dbg_rdata = dbg_loop.count;
        default: dbg_rdata = DATA_W'(dbg_loop.active);
      endcase
    end else if (dbg_offset >= DBG_VREG_BASE) begin
      dbg_rdata = dbg.vreg_data;
    end else begin
      dbg_mapped = 1'b0;
    end
  end

  // DMA WINDOW
  // Channel registers 0x00 to 0x18 and DMA_CTRL are read-write, so a partial
  // strobe on them is served as read, merge and write. Everywhere else the
  // disabled bytes are written as zero, which leaves W1C bits alone.
  logic [9:0] dma_offset;
  logic       dma_read_write;

  assign dma_offset     = 10'(addr_q - HOST_DMA_BASE);
  assign dma_read_write = (!dma_offset[8] && dma_offset[5:0] <= 6'h18) || (dma_offset == 10'h100);

  // SHADOW PAGES
  logic  page_req;
  logic  page_unmapped;
  logic  page_refused_armed;
  logic  page_refused_live;
  word_t page_rdata;
  logic  apply_req;
  logic  apply_slot;
  logic  apply_done;
  logic  apply_refused;

  assign page_req = exec_first && in_shadow;

  // EVENTS FROM THE TRANSACTION
  logic             host_refused;
  logic             start_refused;
  logic             unmapped;
  logic [IRQ_W-1:0] irq_clear;
  logic [ERR_W-1:0] err_clear;
  logic             reg_write;
  logic             start_launch;
  logic             preempt_write;
  logic             next_write;
  logic             resume_pulse;
  logic             step_pulse;
  logic             abort_pulse;
  logic             halt_write;

  always_comb begin
    step_next         = step_q;
    finish            = 1'b0;
    finish_error      = 1'b0;
    finish_data       = '0;
    set_merge         = 1'b0;
    load_bus_wdata    = wdata_q & wmask;
    load_bus_wdata_en = 1'b0;
    host_refused      = 1'b0;
    start_refused     = 1'b0;
    unmapped          = 1'b0;
    irq_clear         = '0;
    err_clear         = '0;
    reg_write         = 1'b0;
    start_launch      = 1'b0;
    preempt_write     = 1'b0;
    next_write        = 1'b0;
    resume_pulse      = 1'b0;
    step_pulse        = 1'b0;
    abort_pulse       = 1'b0;
    halt_write        = 1'b0;

    if (state_q == ST_EXEC) begin
      unique case (step_q)
        STEP_DECIDE: begin
          if (in_regs) begin
            if (!reg_mapped) begin
              unmapped     = 1'b1;
              finish       = 1'b1;
              finish_error = 1'b1;
            end else if (!is_write_q) begin
              finish      = 1'b1;
              finish_data = reg_rdata;
            end else if (reg_offset == REG_START && wstrb_q[0]) begin
              if (core_busy) begin
                start_refused = 1'b1;
                finish        = 1'b1;
                finish_error  = 1'b1;
              end else begin
                start_launch = 1'b1;
                step_next    = STEP_WAIT_RUN;
              end
            end else if (reg_offset == REG_NEXT && wstrb_q[0]) begin
              if (!core_busy || (wdata_q[NEXT_QUEUED] && wdata_q[NEXT_SLOT] == busy_slot)) begin
                start_refused = 1'b1;
                finish_error  = 1'b1;
              end else begin
                next_write = 1'b1;
              end
              finish = 1'b1;
            // An accepted PREEMPT is answered once the kernel has stopped, so no
            // bundle of it issues after the response.
            end else if (reg_offset == REG_PREEMPT && wstrb_q[0] && wdata_q[0]) begin
              preempt_write = 1'b1;
              start_refused = !preempt_ok;
              finish        = !preempt_ok;
              finish_error  = !preempt_ok;
              step_next     = preempt_ok ? STEP_WAIT_STOP : STEP_DECIDE;
            end else if (reg_offset == REG_DBG_CTRL && wstrb_q[0]) begin
              if (wdata_q[DBG_ABORT] && run.halted) begin
                abort_pulse = 1'b1;
                step_next   = STEP_WAIT_IDLE;
              end else begin
                halt_write   = wdata_q[DBG_HALT];
                step_pulse   = wdata_q[DBG_STEP] && run.halted && !faulted_q;
                resume_pulse = wdata_q[DBG_RESUME] && !wdata_q[DBG_STEP] && run.halted && !faulted_q;
                finish       = 1'b1;
              end
            end else begin
              irq_clear = (reg_offset == REG_IRQ_STATUS) ? IRQ_W'(wdata_q & wmask) : '0;
              err_clear = (reg_offset == REG_ERR_STATUS) ? ERR_W'(wdata_q & wmask) & ERR_MASK : '0;
              reg_write = 1'b1;
              finish    = 1'b1;
            end
          end else if (in_dma) begin
            load_bus_wdata_en = 1'b1;
            if (!is_write_q) begin
              step_next = STEP_REG_READ;
            end else if (wstrb_q == '0) begin
              finish = 1'b1;
            end else if (wstrb_q != '1 && dma_read_write) begin
              set_merge = 1'b1;
              step_next = STEP_REG_READ;
            end else begin
              step_next = STEP_REG_WRITE;
            end
          end else if (in_dbg) begin
            if (is_write_q || (run.halted && !dbg_mapped)) begin
              unmapped     = 1'b1;
              finish       = 1'b1;
              finish_error = 1'b1;
            end else begin
              finish       = 1'b1;
              finish_error = !run.halted;
              finish_data  = run.halted ? dbg_rdata : '0;
            end
          end else if (in_shadow) begin
            unmapped     = page_unmapped;
            finish       = 1'b1;
            finish_error = page_unmapped || page_refused_armed || page_refused_live;
            finish_data  = page_rdata;
          end else if (in_banks) begin
            load_bus_wdata_en = 1'b1;
            if (bank_busy) begin
              host_refused = is_write_q;
              finish       = 1'b1;
              finish_error = 1'b1;
            end else if (!is_write_q) begin
              step_next = STEP_PROG_READ;
            end else if (wstrb_q == '0) begin
              finish = 1'b1;
            end else if (wstrb_q != '1) begin
              set_merge = 1'b1;
              step_next = STEP_PROG_READ;
            end else begin
              step_next = STEP_PROG_WRITE;
            end
          end else if (in_vmem) begin
            step_next = STEP_VM_REQ;
          end else begin
            unmapped     = 1'b1;
            finish       = 1'b1;
            finish_error = 1'b1;
          end
        end

        STEP_PROG_READ: begin
          if (progwr.ack) begin
            if (merge_q) begin
              load_bus_wdata    = (progwr.rdata & ~wmask) | (wdata_q & wmask);
              load_bus_wdata_en = 1'b1;
              step_next         = STEP_PROG_WRITE;
            end else begin
              finish      = 1'b1;
              finish_data = progwr.rdata;
            end
          end
        end

        STEP_PROG_WRITE: begin
          finish = progwr.ack;
        end

        STEP_REG_READ: begin
          step_next = STEP_REG_READ_WAIT;
        end

        STEP_REG_READ_WAIT: begin
          if (dma_regs.ack) begin
            if (merge_q && !dma_regs.err) begin
              load_bus_wdata    = (dma_regs.rdata & ~wmask) | (wdata_q & wmask);
              load_bus_wdata_en = 1'b1;
              step_next         = STEP_REG_WRITE;
            end else begin
              finish       = 1'b1;
              finish_error = dma_regs.err;
              finish_data  = merge_q ? '0 : dma_regs.rdata;
            end
          end
        end

        STEP_REG_WRITE: begin
          step_next = STEP_REG_WRITE_WAIT;
        end

        STEP_REG_WRITE_WAIT: begin
          finish       = dma_regs.ack;
          finish_error = dma_regs.err;
        end

        // A write also waits a cycle after its grant. The grant comes late from the
        // bank arbiter and must not reach the response registers.
        STEP_VM_REQ: begin
          if (vm.gnt) begin
            step_next = STEP_VM_WAIT;
          end
        end

        STEP_VM_WAIT: begin
          if (is_write_q) begin
            finish = 1'b1;
          end else begin
            finish      = vm.rvalid;
            finish_data = vm.rdata;
          end
        end

        STEP_WAIT_RUN: begin
          finish = core_active;
        end

        STEP_WAIT_IDLE: begin
          finish = !core_busy;
        end

        STEP_WAIT_STOP: begin
          finish = !switch_stopping;
        end

        default: begin
          finish       = 1'b1;
          finish_error = 1'b1;
        end
      endcase
    end
  end

  // TRANSACTION FSM
  // Ready outputs are decoded from the state, one cycle after the valids are
  // seen, so no input reaches an output through logic. Both valids are held
  // by the master until the handshake, so the handshake lands in that cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      step_q  <= STEP_DECIDE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (s_axil_awvalid && s_axil_wvalid) begin
            state_q <= ST_TAKE_WRITE;
          end else if (s_axil_arvalid && !s_axil_awvalid) begin
            state_q <= ST_TAKE_READ;
          end
        end

        ST_TAKE_WRITE: begin
          state_q <= (s_axil_awvalid && s_axil_wvalid) ? ST_EXEC : ST_IDLE;
          step_q  <= STEP_DECIDE;
        end

        ST_TAKE_READ: begin
          state_q <= s_axil_arvalid ? ST_EXEC : ST_IDLE;
          step_q  <= STEP_DECIDE;
        end

        ST_EXEC: begin
          if (finish) begin
            state_q <= is_write_q ? ST_WRITE_RESP : ST_READ_RESP;
          end
          step_q <= step_next;
        end

        ST_WRITE_RESP: begin
          if (s_axil_bready) begin
            state_q <= ST_IDLE;
          end
        end

        ST_READ_RESP: begin
          if (s_axil_rready) begin
            state_q <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_TAKE_WRITE) begin
      is_write_q <= 1'b1;
      addr_q     <= s_axil_awaddr;
      wdata_q    <= s_axil_wdata;
      wstrb_q    <= s_axil_wstrb;
    end else if (state_q == ST_TAKE_READ) begin
      is_write_q <= 1'b0;
      addr_q     <= s_axil_araddr;
      wstrb_q    <= '0;
    end

    if (exec_first) begin
      merge_q <= set_merge;
    end

    if (load_bus_wdata_en) begin
      bus_wdata_q <= load_bus_wdata;
    end

    if (finish) begin
      resp_q  <= finish_error ? RESP_SLVERR : RESP_OKAY;
      rdata_q <= finish_data;
    end
  end

  assign s_axil_awready = rst_ni && (state_q == ST_TAKE_WRITE);
  assign s_axil_wready  = rst_ni && (state_q == ST_TAKE_WRITE);
  assign s_axil_arready = rst_ni && (state_q == ST_TAKE_READ);
  assign s_axil_bvalid  = rst_ni && (state_q == ST_WRITE_RESP);
  assign s_axil_bresp   = resp_q;
  assign s_axil_rvalid  = rst_ni && (state_q == ST_READ_RESP);
  assign s_axil_rresp   = resp_q;
  // An error answers zero data. The zero is applied here from the response
  // register because the DMA's error comes late from its push check.
  assign s_axil_rdata   = (resp_q == RESP_OKAY) ? rdata_q : '0;

  // PROGRAM BANK PORT
  assign progwr.req   = rst_ni && (state_q == ST_EXEC) && ((step_q == STEP_PROG_READ) || (step_q == STEP_PROG_WRITE));
  assign progwr.we    = (step_q == STEP_PROG_WRITE);
  assign progwr.bank  = addr_q[BANK_BIT];
  assign progwr.addr  = addr_q[PC_W+1:2];
  assign progwr.wdata = bus_wdata_q;

  // DMA REGISTER PORT
  assign dma_regs.req   = rst_ni && (state_q == ST_EXEC) && ((step_q == STEP_REG_READ) || (step_q == STEP_REG_WRITE));
  assign dma_regs.we    = (step_q == STEP_REG_WRITE);
  assign dma_regs.addr  = dma_offset;
  assign dma_regs.wdata = bus_wdata_q;

  // VECTOR MEMORY PORT
  assign vm.req   = rst_ni && (state_q == ST_EXEC) && (step_q == STEP_VM_REQ);
  assign vm.we    = is_write_q;
  assign vm.addr  = {addr_q[VM_ADDR_W-1:2], 2'b00};
  assign vm.wdata = wdata_q;
  assign vm.wstrb = wstrb_q;

  // RUN CONTROL
  logic halted_rise;

  assign halted_rise = run.halted && !halted_prev_q && !faulted_q && !run.fault;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      faulted_q     <= 1'b0;
      halted_prev_q <= 1'b0;
    end else begin
      halted_prev_q <= run.halted;

      if (run.fault) begin
        faulted_q <= 1'b1;
      end else if (run.start || abort_pulse) begin
        faulted_q <= 1'b0;
      end
    end
  end

  // KERNEL LAUNCH AND SWITCH
  logic prog_busy;

  assign prog_busy = (state_q == ST_EXEC) && ((step_q == STEP_PROG_READ) || (step_q == STEP_PROG_WRITE));

  logic switch_apply_req;
  logic switch_apply_slot;

  pds_ctrl_switch u_switch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_launch),
    .start_slot_i   (wdata_q[START_SLOT]),
    .start_fresh_i  (wdata_q[START_FRESH]),
    .preempt_i      (preempt_write),
    .preempt_ok_o   (preempt_ok),
    .next_write_i   (next_write),
    .next_queued_i  (wdata_q[NEXT_QUEUED]),
    .next_slot_i    (wdata_q[NEXT_SLOT]),
    .abort_i        (abort_pulse),
    .halt_write_i   (halt_write),
    .entry_i        (entry_q),
    .prog_busy_i    (prog_busy),
    .prog_bank_i    (addr_q[BANK_BIT]),
    .running_i      (run.running),
    .halted_i       (run.halted),
    .active_slot_i  (run.active_slot),
    .pc_i           (run.pc),
    .done_i         (run.done),
    .fault_i        (run.fault),
    .preempted_i    (run.preempted),
    .issue_i        (issue_i),
    .preempt_req_o  (run.preempt_req),
    .halt_req_o     (run.halt_req),
    .start_o        (run.start),
    .start_slot_o   (run.start_slot),
    .start_pc_o     (run.start_pc),
    .start_resume_o (run.start_resume),
    .csr_quiet_i    (csr_quiet_i),
    .jacc_idle_i    (jacc_idle_i),
    .switch_hold_o  (switch_hold_o),
    .ctx_save_o     (ctx_save_o),
    .ctx_restore_o  (ctx_restore_o),
    .ctx_clear_o    (ctx_clear_o),
    .ctx_slot_o     (ctx_slot_o),
    .ctx_save_pc_o  (ctx_save_pc_o),
    .ctx_done_i     (ctx_done_i),
    .ctx_pc_i       (ctx_pc_i),
    .apply_req_o    (switch_apply_req),
    .apply_slot_o   (switch_apply_slot),
    .apply_done_i   (apply_done),
    .busy_o         (switch_busy),
    .stopping_o     (switch_stopping),
    .busy_slot_o    (switch_slot),
    .applying_o     (switch_applying),
    .switching_o    (switching),
    .image_valid_o  (image_valid),
    .next_queued_o  (next_queued),
    .next_slot_o    (next_slot),
    .switch_done_o  (switch_done),
    .bank_busy_o    (bank_refused)
  );

  assign run.resume     = resume_pulse;
  assign run.step       = step_pulse;
  assign run.abort      = abort_pulse;
  assign run.bp_en      = bp_en_q;
  assign run.bp_pc      = bp_pc_q;

  // PAGE STORAGE AND APPLY
  // The kernel's commit and a launch never overlap: issue is held after a
  // commit until its page is applied, and a launch needs the kernel stopped.
  assign apply_req        = commit_i || switch_apply_req;
  assign apply_slot       = commit_i ? run.active_slot : switch_apply_slot;
  assign commit_applied_o = apply_done && !switch_applying;

  pds_ctrl_page u_page (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .host_req_i           (page_req),
    .host_write_i         (is_write_q),
    .host_offset_i        (addr_q[14:2]),
    .host_wdata_i         (wdata_q),
    .host_wstrb_i         (wstrb_q),
    .host_unmapped_o      (page_unmapped),
    .host_refused_armed_o (page_refused_armed),
    .host_refused_live_o  (page_refused_live),
    .host_rdata_o         (page_rdata),
    .core_active_i        (core_active),
    .active_slot_i        (run.active_slot),
    .stream_live_i        (stream_live_i),
    .walk_live_i          (walk_live_i),
    .apply_req_i          (apply_req),
    .apply_slot_i         (apply_slot),
    .apply_done_o         (apply_done),
    .apply_refused_o      (apply_refused),
    .load_fp              (load_fp),
    .load_stream          (load_stream),
    .load_csr             (load_csr),
    .load_jacc            (load_jacc)
  );

  // READ-WRITE REGISTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_q      <= '0;
      irq_enable_q <= '0;
      bp_en_q      <= '0;
      bp_pc_q      <= '0;
    end else if (reg_write) begin
      unique case (reg_offset)
        REG_ENTRY0:     entry_q[0]   <= reg_wvalue[PC_W-1:0];
        REG_ENTRY1:     entry_q[1]   <= reg_wvalue[PC_W-1:0];
        REG_IRQ_ENABLE: irq_enable_q <= reg_wvalue[IRQ_W-1:0];
        default: begin
          if (reg_offset >= REG_BP0 && reg_offset <= REG_BP3) begin
            bp_en_q[reg_offset[3:2]] <= reg_wvalue[BP_EN_BIT];
            bp_pc_q[reg_offset[3:2]] <= reg_wvalue[PC_W-1:0];
          end
        end
      endcase
    end
  end

  // STATUS REGISTERS
  // A status event in the cycle of a W1C clear is kept.
  logic [IRQ_W-1:0] irq_event;
  logic [ERR_W-1:0] err_event;
  logic [IRQ_W-1:0] irq_status_next;
  logic [IRQ_W-1:0] irq_enable_next;

  assign irq_event[IRQ_DONE]        = run.done;
  assign irq_event[IRQ_FAULT]       = run.fault;
  assign irq_event[IRQ_HALTED]      = halted_rise;
  assign irq_event[IRQ_REFUSED]     = host_refused || page_refused_armed || page_refused_live || apply_refused;
  assign irq_event[IRQ_DMA_DONE]    = |dma_irq.done;
  assign irq_event[IRQ_DMA_ERROR]   = |dma_irq.error;
  assign irq_event[IRQ_DMA_REFUSED] = |dma_irq.refused;
  assign irq_event[IRQ_WALK_ERROR]  = walk_error_i;
  assign irq_event[IRQ_SWITCH_DONE] = switch_done;

  always_comb begin
    err_event                 = '0;
    err_event[ERR_BANK]       = host_refused;
    err_event[ERR_START_BUSY] = start_refused;
    err_event[ERR_UNMAPPED]   = unmapped;
    err_event[ERR_PAGE_ARMED] = page_refused_armed;
    err_event[ERR_LIVE]       = page_refused_live || apply_refused;
  end

  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_next = (reg_write && reg_offset == REG_IRQ_ENABLE) ? reg_wvalue[IRQ_W-1:0] : irq_enable_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q   <= '0;
      err_status_q   <= '0;
      fault_pc_q     <= '0;
      refused_addr_q <= '0;
      irq_o          <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_o        <= |(irq_status_next & irq_enable_next);

      err_status_q <= ((err_status_q & ~err_clear) | err_event) & ERR_MASK;
      if (run.fault) begin
        err_status_q[ERR_CAUSE_LSB +: 4] <= run.fault_cause;
        fault_pc_q                       <= run.fault_pc;
      end

      if (host_refused || page_refused_armed || page_refused_live) begin
        refused_addr_q <= addr_q;
      end
    end
  end

endmodule
