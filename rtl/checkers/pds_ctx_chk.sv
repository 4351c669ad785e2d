// Checker for pds_ctx, bound into every instance.
module pds_ctx_chk
  import pds_pkg::*;
#(
  parameter int unsigned DONE_BOUND = CTX_IMAGE_ROWS + 8   // cycles from a command to its done
) (
  input logic      clk_i,
  input logic      rst_ni,
  input logic      save_i,
  input logic      restore_i,
  input logic      clear_i,
  input logic      slot_i,
  input logic      busy_o,
  input logic      done_o,
  input logic      ctx_rd,
  input logic      ctx_wr,
  input logic      ctx_clear,
  input ctx_ridx_t ctx_row,
  input logic      vm_req,
  input logic      vm_gnt,
  input logic      vm_we,
  input vmaddr_t   vm_addr,
  input logic [CTX_ROW_BYTES-1:0] vm_wstrb,
  input logic      vm_rvalid
);

  localparam int unsigned COUNT_W  = $clog2(CTX_IMAGE_ROWS + 2);
  localparam int unsigned AREA_BIT = $clog2(CTX_AREA_BYTES);
  localparam int unsigned ROW_BIT  = $clog2(CTX_ROW_BYTES);

  logic command;

  assign command = save_i || restore_i || clear_i;

  // COMMANDS
  a_command_alone: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $onehot0({save_i, restore_i, clear_i}) && !(command && busy_o)
  ) else $error("context command while the engine is busy, or two at once");

  a_command_done: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    command |=> ##[0:DONE_BOUND] done_o
  ) else $error("context command not done within %0d cycles", DONE_BOUND);

  a_done_ends_busy: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    done_o |-> busy_o ##1 !busy_o
  ) else $error("done pulse out of a busy spell");

  // CONTEXT BUS
  a_bus_one_kind: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $onehot0({ctx_rd, ctx_wr, ctx_clear})
  ) else $error("rd, wr and clear together on the context bus");

  a_bus_row_in_image: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (ctx_rd || ctx_wr) |-> ctx_row < ctx_ridx_t'(CTX_IMAGE_ROWS)
  ) else $error("context row %0d past the image", ctx_row);

  a_clear_pulse: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ctx_clear |=> !ctx_clear
  ) else $error("clear longer than one cycle");

  // ARBITER PORT
  // The port grants at once, so the engine keeps no request waiting. Every
  // access stays inside the context area of the slot being moved.
  logic     slot_q;
  logic [VM_ADDR_W-1:AREA_BIT] area_top;

  always_ff @(posedge clk_i) begin
    if (command) begin
      slot_q <= slot_i;
    end
  end

  assign area_top = slot_q ? CTX_AREA1_BASE[VM_ADDR_W-1:AREA_BIT] : CTX_AREA0_BASE[VM_ADDR_W-1:AREA_BIT];

  a_port_low_in_reset: assert property (
    @(posedge clk_i)
    !rst_ni |-> !vm_req
  ) else $error("context port request during reset");

  a_port_granted: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    vm_req |-> vm_gnt
  ) else $error("context port request not granted at once");

  a_port_in_area: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    vm_req |-> busy_o && vm_addr[VM_ADDR_W-1:AREA_BIT] == area_top
               && vm_addr[AREA_BIT-1:ROW_BIT] < (AREA_BIT - ROW_BIT)'(CTX_IMAGE_ROWS)
               && vm_addr[ROW_BIT-1:0] == '0
  ) else $error("context port access at %h outside slot %0d's area", vm_addr, slot_q);

  a_port_whole_rows: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (vm_req && vm_we) |-> vm_wstrb == '1
  ) else $error("context row written with a partial strobe");

  // ROW COUNTS
  // A save reads every row from the units and writes every row to memory,
  // a restore reads every row from memory and writes every row to the units.
  logic [COUNT_W-1:0] unit_rows;
  logic [COUNT_W-1:0] port_rows;
  logic [COUNT_W-1:0] back_rows;
  logic [COUNT_W-1:0] unit_rows_now;    // with this cycle's requests
  logic [COUNT_W-1:0] port_rows_now;
  logic [COUNT_W-1:0] back_rows_now;
  logic               kind_save_q;
  logic               kind_clear_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || command) begin
      unit_rows <= '0;
      port_rows <= '0;
      back_rows <= '0;
    end else begin
      unit_rows <= unit_rows + COUNT_W'(ctx_rd || ctx_wr);
      port_rows <= port_rows + COUNT_W'(vm_req);
      back_rows <= back_rows + COUNT_W'(vm_rvalid);
    end
    if (command) begin
      kind_save_q  <= save_i;
      kind_clear_q <= clear_i;
    end
  end

  assign unit_rows_now = unit_rows + COUNT_W'(ctx_rd || ctx_wr);
  assign port_rows_now = port_rows + COUNT_W'(vm_req);
  assign back_rows_now = back_rows + COUNT_W'(vm_rvalid);

  a_rows_moved: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    done_o |-> kind_clear_q ? (unit_rows_now == '0 && port_rows_now == '0)
                            : (unit_rows_now == COUNT_W'(CTX_IMAGE_ROWS) && port_rows_now == COUNT_W'(CTX_IMAGE_ROWS)
                               && back_rows_now == (kind_save_q ? '0 : COUNT_W'(CTX_IMAGE_ROWS)))
  ) else $error("context command done after %0d unit rows, %0d port rows, %0d read back", unit_rows_now,
                port_rows_now, back_rows_now);

  a_save_writes_only: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    busy_o && kind_save_q |-> !(vm_req && !vm_we) && !ctx_wr && !ctx_clear
  ) else $error("a save read memory or wrote the units");

  a_restore_reads_only: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    busy_o && !kind_save_q && !kind_clear_q |-> !(vm_req && vm_we) && !ctx_rd && !ctx_clear
  ) else $error("a restore wrote memory or read the units");

  // COVER POINTS
  c_save: cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && kind_save_q);
  c_restore: cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && !kind_save_q && !kind_clear_q);

endmodule

bind pds_ctx pds_ctx_chk u_pds_ctx_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .save_i     (save_i),
  .restore_i  (restore_i),
  .clear_i    (clear_i),
  .slot_i     (slot_i),
  .busy_o     (busy_o),
  .done_o     (done_o),
  .ctx_rd     (ctx_req_o.rd),
  .ctx_wr     (ctx_req_o.wr),
  .ctx_clear  (ctx_req_o.clear),
  .ctx_row    (ctx_req_o.row),
  .vm_req     (vm.req),
  .vm_gnt     (vm.gnt),
  .vm_we      (vm.we),
  .vm_addr    (vm.addr),
  .vm_wstrb   (vm.wstrb),
  .vm_rvalid  (vm.rvalid)
);
