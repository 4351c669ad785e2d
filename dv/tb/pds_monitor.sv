// Forwards every architectural event of pds_top to the C++ lock-step harness.
module pds_monitor
  import pds_pkg::*;
(
  input logic            clk_i,
  input logic            rst_ni,
  pds_trace_if.monitor   trace,
  pds_vrf_wr_if.vrf      vrf_wr_ls,
  pds_vrf_wr_if.vrf      vrf_wr_fma,
  pds_vrf_wr_if.vrf      vrf_wr_alu,
  pds_preg_wr_if.vrf     preg_wr_alu,
  pds_runctl_if          runctl_if
);

  // DPI-C
  import "DPI-C" function void pds_mon_issue(input int unsigned tag, input int unsigned pc,
                                             input int unsigned nwords);
  import "DPI-C" function void pds_mon_sreg(input int unsigned port, input int unsigned tag,
                                            input int unsigned index, input int unsigned data);
  import "DPI-C" function void pds_mon_vreg(input int unsigned port, input int unsigned tag,
                                            input int unsigned index, input bit [VLEN-1:0] data,
                                            input int unsigned lane_en);
  import "DPI-C" function void pds_mon_preg(input int unsigned tag, input int unsigned index,
                                            input int unsigned data, input int unsigned lane_en);
  import "DPI-C" function void pds_mon_acc(input int unsigned tag, input int unsigned index,
                                           input bit [LANES16*40-1:0] data,
                                           input int unsigned lane_en);
  import "DPI-C" function void pds_mon_fpstat(input int unsigned tag, input int unsigned value);
  import "DPI-C" function void pds_mon_store(input int unsigned tag, input int unsigned address,
                                             input bit [VLEN-1:0] data,
                                             input longint unsigned byte_en);
  import "DPI-C" function void pds_mon_fault(input int unsigned cause, input int unsigned pc);
  import "DPI-C" function void pds_mon_done();
  import "DPI-C" function void pds_mon_switch();
  import "DPI-C" function void pds_mon_reset_store(input int unsigned address, input longint unsigned byte_en);
  import "DPI-C" function void pds_mon_sched_full(input int unsigned window_full,
                                                 input int unsigned queue_full);

  vreg_t                   store_data_flat;
  logic [LANES16*40-1:0]   acc_data_flat;

  assign store_data_flat = trace.store_data;
  assign acc_data_flat   = trace.acc_data;

  // Writes go before the issue of the same cycle, because a bundle issued in
  // this cycle can reuse the tag of one whose last write lands now.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin

      // SCALAR WRITES
      for (int port = 0; port < 4; port++) begin
        if (trace.sreg_we[port]) begin
          pds_mon_sreg(port, 32'(trace.sreg_tag[port]), 32'(trace.sreg_addr[port]),
                       trace.sreg_data[port]);
        end
      end

      // VECTOR WRITES
      if (vrf_wr_ls.en) begin
        pds_mon_vreg(0, 32'(vrf_wr_ls.tag), 32'(vrf_wr_ls.addr), vrf_wr_ls.data,
                     vrf_wr_ls.lane_en);
      end
      if (vrf_wr_fma.en) begin
        pds_mon_vreg(1, 32'(vrf_wr_fma.tag), 32'(vrf_wr_fma.addr), vrf_wr_fma.data,
                     vrf_wr_fma.lane_en);
      end
      if (vrf_wr_alu.en) begin
        pds_mon_vreg(2, 32'(vrf_wr_alu.tag), 32'(vrf_wr_alu.addr), vrf_wr_alu.data,
                     vrf_wr_alu.lane_en);
      end

      // PREDICATE AND ACCUMULATOR WRITES
      if (preg_wr_alu.en) begin
        pds_mon_preg(32'(preg_wr_alu.tag), 32'(preg_wr_alu.addr), preg_wr_alu.data,
                     preg_wr_alu.lane_en);
      end
      if (trace.acc_we) begin
        pds_mon_acc(32'(trace.acc_tag), 32'(trace.acc_idx), acc_data_flat, trace.acc_lane_en);
      end

      // FP STATUS AND STORES
      if (trace.fpstat_we) begin
        pds_mon_fpstat(32'(trace.fpstat_tag), 32'(trace.fpstat));
      end
      if (trace.store) begin
        pds_mon_store(32'(trace.store_tag), 32'(trace.store_addr), store_data_flat,
                      trace.store_be);
      end
      for (int k = 0; k < VM_BANKS * VM_COLS; k++) begin
        if (trace.sched_store[k]) begin
          pds_mon_store(32'(trace.sched_store_tag[k]), 32'({trace.sched_store_row[k], 6'(k), 1'b0}),
                        VLEN'(trace.sched_store_data[k]), 64'h3);
        end
      end

      // SCHEDULER OCCUPANCY
      if (trace.sched_window_full || trace.sched_queue_full) begin
        pds_mon_sched_full(32'(trace.sched_window_full), 32'(trace.sched_queue_full));
      end

      // KERNEL SWITCH
      // The pulse comes after the stopped kernel's last write, so it goes
      // before any issue of the same cycle and the issue count is the stop point.
      if (runctl_if.preempted) begin
        pds_mon_switch();
      end

      // ISSUE
      if (trace.issue) begin
        pds_mon_issue(32'(trace.issue_tag), 32'(trace.issue_pc), 32'(trace.issue_nwords));
      end

      // END OF KERNEL
      if (runctl_if.fault) begin
        pds_mon_fault(32'(runctl_if.fault_cause), 32'(runctl_if.fault_pc));
      end
      if (runctl_if.done) begin
        pds_mon_done();
      end
    end else begin

      // STORES IN RESET
      // A store the trace shows while rst_ni is low is a memory write from
      // a transfer started before the reset.
      if (trace.store) begin
        pds_mon_reset_store(32'(trace.store_addr), trace.store_be);
      end
      for (int k = 0; k < VM_BANKS * VM_COLS; k++) begin
        if (trace.sched_store[k]) begin
          pds_mon_reset_store(32'({trace.sched_store_row[k], 6'(k), 1'b0}), 64'h3);
        end
      end
    end
  end

endmodule

bind pds_top pds_monitor u_monitor (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .trace       (trace),
  .vrf_wr_ls   (vrf_wr_ls),
  .vrf_wr_fma  (vrf_wr_fma),
  .vrf_wr_alu  (vrf_wr_alu),
  .preg_wr_alu (preg_wr_alu),
  .runctl_if   (runctl_if)
);
