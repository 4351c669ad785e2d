// Host AXI4-Lite slave: decodes each transaction and serves it from the windows.
module pds_ctrl_host
  import pds_pkg::*;
  import pds_ctrl_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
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
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [1:0]             s_axil_rresp,
  pds_progwr_if.ctrl             progwr,
  pds_vmport_if.client           vm,
  pds_regbus_if.master           dma_regs,
  pds_dbg_if.ctrl                dbg,

  // CORE AND SWITCH STATE
  input  logic                   core_active_i,
  input  logic                   core_busy_i,
  input  logic                   busy_slot_i,
  input  logic [NUM_KSLOTS-1:0]  bank_refused_i,
  input  logic                   preempt_ok_i,
  input  logic                   switch_stopping_i,
  input  logic                   halted_i,
  input  logic                   faulted_i,
  input  loop_state_t [NUM_LOOPS-1:0] loop_state_i,

  // CONTROL REGISTERS AND SHADOW PAGES
  input  logic                   reg_mapped_i,
  input  logic [AXIL_DATA_W-1:0] reg_rdata_i,
  output logic                   page_req_o,
  input  logic                   page_unmapped_i,
  input  logic                   page_refused_armed_i,
  input  logic                   page_refused_live_i,
  input  word_t                  page_rdata_i,

  // TRANSACTION FIELDS AND EVENTS
  output logic [AXIL_ADDR_W-1:0] addr_o,
  output logic                   is_write_o,
  output logic [AXIL_DATA_W-1:0] wdata_o,
  output logic [3:0]             wstrb_o,
  output logic                   reg_write_o,
  output logic [IRQ_W-1:0]       irq_clear_o,
  output logic [ERR_W-1:0]       err_clear_o,
  output logic                   host_refused_o,
  output logic                   start_refused_o,
  output logic                   unmapped_o,
  output logic                   error_o,           // pulse: the transaction ends with SLVERR
  output logic                   start_launch_o,
  output logic                   preempt_write_o,
  output logic                   next_write_o,
  output logic                   resume_pulse_o,
  output logic                   step_pulse_o,
  output logic                   abort_pulse_o,
  output logic                   halt_write_o,
  output logic                   prog_busy_o
);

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

  // CONTROL REGISTER DECODE
  logic [7:0] reg_offset;
  logic       bank_busy;

  assign reg_offset = addr_q[7:0] & 8'hFC;
  assign bank_busy  = bank_refused_i[addr_q[BANK_BIT]];

  // DEBUG WINDOW DECODE
  logic [11:0]      dbg_offset;
  logic [3:0]       dbg_loop_word;     // level in 3:2, field in 1:0
  logic             dbg_mapped;
  logic [DATA_W-1:0] dbg_rdata;
  loop_state_t      dbg_loop;

  assign dbg_offset      = addr_q[11:0] & 12'hFFC;
  assign dbg_loop_word   = 4'((dbg_offset - DBG_LOOP_BASE) >> 2);

  assign dbg.sreg_req  = exec_first && in_dbg && !is_write_q && (dbg_offset < DBG_PREG_BASE);
  assign dbg.sreg_addr = dbg_offset[6:2];
  assign dbg.preg_addr = dbg_offset[4:2];
  assign dbg.vreg_req  = exec_first && in_dbg && !is_write_q && (dbg_offset >= DBG_VREG_BASE);
  assign dbg.vreg_addr = dbg_offset[10:6];
  assign dbg.vreg_word = dbg_offset[5:2];

  always_comb begin
    dbg_loop = '0;
    for (int l = 0; l < NUM_LOOPS; l++) begin
      if (dbg_loop_word[3:2] == 2'(l)) begin
        dbg_loop = loop_state_i[l];
      end
    end
  end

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
  // The DMA decodes its own map on the register bus. A partial strobe on a
  // read-write register is served as read, merge and write. Everywhere else
  // the disabled bytes are written as zero, which leaves W1C bits alone.
  logic [9:0] dma_offset;

  assign dma_offset = 10'(addr_q - HOST_DMA_BASE) & 10'h3FC;

  // SHADOW PAGES
  assign page_req_o = exec_first && in_shadow;

  always_comb begin
    step_next         = step_q;
    finish            = 1'b0;
    finish_error      = 1'b0;
    finish_data       = '0;
    set_merge         = 1'b0;
    load_bus_wdata    = wdata_q & wmask;
    load_bus_wdata_en = 1'b0;
    host_refused_o    = 1'b0;
    start_refused_o   = 1'b0;
    unmapped_o        = 1'b0;
    irq_clear_o       = '0;
    err_clear_o       = '0;
    reg_write_o       = 1'b0;
    start_launch_o    = 1'b0;
    preempt_write_o   = 1'b0;
    next_write_o      = 1'b0;
    resume_pulse_o    = 1'b0;
    step_pulse_o      = 1'b0;
    abort_pulse_o     = 1'b0;
    halt_write_o      = 1'b0;

    if (state_q == ST_EXEC) begin
      unique case (step_q)
        STEP_DECIDE: begin
          if (in_regs) begin
            if (!reg_mapped_i) begin
              unmapped_o   = 1'b1;
              finish       = 1'b1;
              finish_error = 1'b1;
            end else if (!is_write_q) begin
              finish      = 1'b1;
              finish_data = reg_rdata_i;
            end else if (reg_offset == REG_START && wstrb_q[0]) begin
              if (core_busy_i) begin
                start_refused_o = 1'b1;
                finish        = 1'b1;
                finish_error  = 1'b1;
              end else begin
                start_launch_o = 1'b1;
                step_next    = STEP_WAIT_RUN;
              end
            end else if (reg_offset == REG_NEXT && wstrb_q[0]) begin
              if (!core_busy_i || (wdata_q[NEXT_QUEUED] && wdata_q[NEXT_SLOT] == busy_slot_i)) begin
                start_refused_o = 1'b1;
                finish_error  = 1'b1;
              end else begin
                next_write_o = 1'b1;
              end
              finish = 1'b1;
            // An accepted PREEMPT is answered once the kernel has stopped, so no
            // bundle of it issues after the response.
            end else if (reg_offset == REG_PREEMPT && wstrb_q[0] && wdata_q[0]) begin
              preempt_write_o = 1'b1;
              start_refused_o = !preempt_ok_i;
              finish        = !preempt_ok_i;
              finish_error  = !preempt_ok_i;
              step_next     = preempt_ok_i ? STEP_WAIT_STOP : STEP_DECIDE;
            end else if (reg_offset == REG_DBG_CTRL && wstrb_q[0]) begin
              if (wdata_q[DBG_ABORT] && halted_i) begin
                abort_pulse_o = 1'b1;
                step_next   = STEP_WAIT_IDLE;
              end else begin
                halt_write_o = wdata_q[DBG_HALT];
                step_pulse_o = wdata_q[DBG_STEP] && halted_i && !faulted_i;
                resume_pulse_o = wdata_q[DBG_RESUME] && !wdata_q[DBG_STEP] && halted_i && !faulted_i;
                finish       = 1'b1;
              end
            end else begin
              irq_clear_o = (reg_offset == REG_IRQ_STATUS) ? IRQ_W'(wdata_q & wmask) : '0;
              err_clear_o = (reg_offset == REG_ERR_STATUS) ? ERR_W'(wdata_q & wmask) & ERR_MASK : '0;
              reg_write_o = 1'b1;
              finish    = 1'b1;
            end
          end else if (in_dma) begin
            load_bus_wdata_en = 1'b1;
            if (!is_write_q) begin
              step_next = STEP_REG_READ;
            end else if (wstrb_q == '0) begin
              unmapped_o   = !dma_regs.mapped;
              finish       = 1'b1;
              finish_error = !dma_regs.mapped;
            end else if (wstrb_q != '1 && dma_regs.read_write) begin
              set_merge = 1'b1;
              step_next = STEP_REG_READ;
            end else begin
              step_next = STEP_REG_WRITE;
            end
          end else if (in_dbg) begin
            if (is_write_q || (halted_i && !dbg_mapped)) begin
              unmapped_o   = 1'b1;
              finish       = 1'b1;
              finish_error = 1'b1;
            end else begin
              finish       = 1'b1;
              finish_error = !halted_i;
              finish_data  = halted_i ? dbg_rdata : '0;
            end
          end else if (in_shadow) begin
            unmapped_o   = page_unmapped_i;
            finish       = 1'b1;
            finish_error = page_unmapped_i || page_refused_armed_i || page_refused_live_i;
            finish_data  = page_rdata_i;
          end else if (in_banks) begin
            load_bus_wdata_en = 1'b1;
            if (bank_busy) begin
              host_refused_o = is_write_q;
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
            unmapped_o   = 1'b1;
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
              unmapped_o   = dma_regs.err && !dma_regs.mapped;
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
          unmapped_o   = dma_regs.ack && dma_regs.err && !dma_regs.mapped;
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
          finish = core_active_i;
        end

        STEP_WAIT_IDLE: begin
          finish = !core_busy_i;
        end

        // A kernel whose done had already issued ends without the switch, and
        // the request is then refused as one that found the core idle.
        STEP_WAIT_STOP: begin
          finish          = !switch_stopping_i;
          finish_error    = !switch_stopping_i && !core_busy_i;
          start_refused_o = finish_error;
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

  // PROGRAM BANK STATE
  assign prog_busy_o = (state_q == ST_EXEC) && ((step_q == STEP_PROG_READ) || (step_q == STEP_PROG_WRITE));

  // TRANSACTION FIELDS
  assign addr_o     = addr_q;
  assign is_write_o = is_write_q;
  assign wdata_o    = wdata_q;
  assign wstrb_o    = wstrb_q;
  assign error_o    = finish && finish_error;

endmodule
