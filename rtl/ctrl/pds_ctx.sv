// Context engine: moves a slot's image rows between the units and its context area.
module pds_ctx
  import pds_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,

  // COMMANDS FROM THE SWITCH SEQUENCER (one at a time, while idle)
  input  logic             save_i,        // pulse: units to the area of slot_i
  input  logic             restore_i,     // pulse: area of slot_i to the units
  input  logic             clear_i,       // pulse: fresh start of the units
  input  logic             slot_i,
  input  pc_t              save_pc_i,     // next bundle of the stopped kernel, held through the save
  output logic             busy_o,
  output logic             done_o,        // pulse: rows moved and the units settled
  output pc_t              restore_pc_o,  // PC of the last restored image

  // CONTEXT BUS
  output ctx_req_t         ctx_req_o,
  input  ctx_row_t         ctx_rdata_i,   // OR of the units' row data

  // ARBITER CONTEXT PORT
  pds_vmport_if.client     vm
);

  localparam ctx_ridx_t LAST_ROW   = ctx_ridx_t'(CTX_IMAGE_ROWS - 1);
  localparam int unsigned SETTLE   = 2;            // cycles from the last restored row or clear to done
  localparam int unsigned SETTLE_W = 2;
  localparam int unsigned ROW_LSB  = $clog2(CTX_ROW_BYTES);
  localparam int unsigned SLOT_BIT = $clog2(CTX_AREA_BYTES);

  typedef enum logic [2:0] {
    CTX_IDLE,
    CTX_SAVE,       // row reads to the units, one a cycle
    CTX_RESTORE,    // row reads from the area, one a cycle
    CTX_DRAIN,      // rows still on their way
    CTX_SETTLE
  } ctx_state_e;

  ctx_state_e            state_q;
  logic                  save_q;         // the command is a save
  logic                  slot_q;
  ctx_ridx_t             issue_row_q;    // next row asked for
  ctx_ridx_t             back_row_q;     // next row to come back
  logic [SETTLE_W-1:0]   settle_q;
  logic [CTX_RD_LAT-1:0] unit_read_q;    // row reads on their way through the units
  logic                  row_back;
  logic                  last_back;

  // ROW RETURN
  // Save rows come back from the units CTX_RD_LAT cycles after the read was
  // on the bus, restore rows from the arbiter with rvalid. Both come back in
  // issue order, so one count names them.
  assign row_back  = unit_read_q[CTX_RD_LAT-1] || vm.rvalid;
  assign last_back = row_back && back_row_q == LAST_ROW;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unit_read_q <= '0;
    end else begin
      unit_read_q <= {unit_read_q[CTX_RD_LAT-2:0], ctx_req_o.rd};
    end
  end

  // SEQUENCE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= CTX_IDLE;
      save_q      <= 1'b0;
      slot_q      <= 1'b0;
      issue_row_q <= '0;
      back_row_q  <= '0;
      settle_q    <= '0;
    end else begin
      unique case (state_q)
        CTX_IDLE: begin
          issue_row_q <= '0;
          back_row_q  <= '0;
          settle_q    <= SETTLE_W'(SETTLE);
          save_q      <= save_i;
          if (save_i) begin
            state_q <= CTX_SAVE;
            slot_q  <= slot_i;
          end else if (restore_i) begin
            state_q <= CTX_RESTORE;
            slot_q  <= slot_i;
          end else if (clear_i) begin
            state_q <= CTX_SETTLE;
          end
        end
        CTX_SAVE, CTX_RESTORE: begin
          issue_row_q <= issue_row_q + ctx_ridx_t'(1);
          if (issue_row_q == LAST_ROW) begin
            state_q <= CTX_DRAIN;
          end
        end
        // The last saved row is on its way to the banks, and the arbiter keeps
        // it ahead of the restore reads, so a save needs no settling time.
        CTX_DRAIN: begin
          if (last_back) begin
            state_q <= save_q ? CTX_IDLE : CTX_SETTLE;
          end
        end
        CTX_SETTLE: begin
          settle_q <= settle_q - SETTLE_W'(1);
          if (settle_q == SETTLE_W'(1)) begin
            state_q <= CTX_IDLE;
          end
        end
        default: begin
          state_q <= CTX_IDLE;
        end
      endcase

      if (row_back) begin
        back_row_q <= back_row_q + ctx_ridx_t'(1);
      end
    end
  end

  assign busy_o = state_q != CTX_IDLE;
  assign done_o = (state_q == CTX_SETTLE && settle_q == SETTLE_W'(1))
                  || (state_q == CTX_DRAIN && save_q && last_back);

  // CONTEXT BUS
  // Requests leave from registers. A restored row is the arbiter's read
  // data, registered once on its way to the units.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_req_o.rd    <= 1'b0;
      ctx_req_o.wr    <= 1'b0;
      ctx_req_o.clear <= 1'b0;
      ctx_req_o.row   <= '0;
    end else begin
      ctx_req_o.rd    <= state_q == CTX_SAVE;
      ctx_req_o.wr    <= vm.rvalid;
      ctx_req_o.clear <= state_q == CTX_IDLE && clear_i && !save_i && !restore_i;
      if (state_q == CTX_SAVE) begin
        ctx_req_o.row <= issue_row_q;
      end else if (vm.rvalid) begin
        ctx_req_o.row <= back_row_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (vm.rvalid) begin
      ctx_req_o.data <= vm.rdata;
    end
  end

  // RESTORED PC
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      restore_pc_o <= '0;
    end else if (vm.rvalid && back_row_q == CTX_ROW_CORE) begin
      restore_pc_o <= vm.rdata[CTX_CORE_PC_LSB +: PC_W];
    end
  end

  // ARBITER PORT
  // A save writes each row in the cycle it comes back from the units, with
  // the PC field filled in here. The port grants every request at once.
  ctx_row_t  save_row;
  ctx_ridx_t port_row;

  always_comb begin
    save_row = ctx_rdata_i;
    if (back_row_q == CTX_ROW_CORE) begin
      save_row[CTX_CORE_PC_LSB +: 32] = 32'(save_pc_i);
    end
  end

  assign port_row = (state_q == CTX_RESTORE) ? issue_row_q : back_row_q;

  assign vm.req   = rst_ni && (state_q == CTX_RESTORE || unit_read_q[CTX_RD_LAT-1]);
  assign vm.we    = unit_read_q[CTX_RD_LAT-1];
  assign vm.addr  = CTX_AREA0_BASE | (vmaddr_t'(slot_q) << SLOT_BIT) | (vmaddr_t'(port_row) << ROW_LSB);
  assign vm.wdata = save_row;
  assign vm.wstrb = '1;

  logic unused_gnt;

  assign unused_gnt = vm.gnt;

endmodule
