// Interlocks and holds of the bundle in DE, and the state of recently issued ops they need.
module pds_decode_hold
  import pds_pkg::*;
  import pds_decode_pkg::*;
#(
  parameter int unsigned WINDOW_OPS = 4,
  parameter int unsigned QUEUE_OPS  = 8,
  localparam int unsigned WINDOW_W  = $clog2(WINDOW_OPS + 1),
  localparam int unsigned CREDIT_W  = $clog2(QUEUE_OPS + 1)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    issue_i,

  // BUNDLE IN DE
  input  logic [NUM_VREGS-1:0]    vreg_use_i,
  input  logic                    sched_op_i,
  input  logic                    gather_i,
  input  ridx_t                   gather_vd_i,
  input  logic                    vsync_i,
  input  logic                    dma_wait_i,
  input  logic                    dma_go_i,
  input  logic [1:0]              dma_chan_i,
  input  logic                    stream_use_i,
  input  logic [1:0]              stream_i,
  input  logic                    cfg_stream_i,
  input  logic                    rdcfg_stream_i,
  input  logic [1:0]              cfg_stream_idx_i,
  input  logic [2:0]              csr_pop_i,
  input  logic                    csr_cfg_i,
  input  logic                    jacc_rd_i,
  input  logic [1:0]              jacc_part_i,
  input  logic                    jacc_feed_i,
  input  logic                    jacc_swap_i,
  input  logic [NUM_WPORTS-1:0]   wport_en_i,
  input  lat_t [NUM_WPORTS-1:0]   wport_lat_i,

  // UNIT STATUS
  pds_lsu_status_if.decode        lsu_status,
  pds_jacc_status_if.decode       jacc_status,
  input  logic [3:0]              dma_busy_i,
  input  logic [3:0]              agu_busy_i,
  input  logic [2:0]              csr_ready_i,
  input  logic                    walk_running_i,
  input  logic                    jacc_rows_i,

  output logic [CREDIT_W-1:0]     sched_free_o,     // queue places not claimed by an issued op
  output logic                    gather_hit_o,
  output logic                    sched_hold_o,
  output logic                    vsync_hold_o,
  output logic                    port_hold_o,
  output logic                    interlock_o
);

  // One entry for every value of a latency field, so no read can pass the end
  localparam int unsigned RESV_W = 1 << LAT_W;

  // Unit status only covers ops received up to the previous cycle, so ops
  // issued in the last two cycles are tracked here as well.
  logic [1:0]          recent_gather_q;
  ridx_t [1:0]         recent_gather_vd_q;
  logic [1:0]          recent_dma_go_q;
  logic [1:0][1:0]     recent_dma_chan_q;
  logic [1:0]          recent_cfg_stream_q;
  logic [1:0][1:0]     recent_stream_q;
  logic [RESV_W-1:0]   resv_q [NUM_WPORTS];
  logic [WINDOW_W-1:0] window_free_q;
  logic [CREDIT_W-1:0] sched_free_q;

  logic gather_hit;
  logic sched_hold;
  logic vsync_hold;
  logic dma_hold;
  logic stream_hold;
  logic port_hold;
  logic csr_hold;
  logic jacc_hold;
  logic interlock;

  // CSR AND JACC STATE OF THE LAST ISSUE
  // Queue status is registered, and pops are made at issue, so it already
  // counts every pop but a late csr.pop, after which nothing issues for a
  // cycle. A walk mode write lands in the cycle after its issue, so pops and
  // readouts wait out that cycle. JACC status lags one op, the one issued
  // last cycle, which is counted here.
  logic       recent_csr_cfg_q;
  logic       recent_jacc_rd_q;
  logic [1:0] recent_jacc_part_q;
  logic       recent_jacc_swap_q;
  logic       jacc_release;
  logic [1:0] jacc_blocks;
  logic       jacc_can_close;
  logic [2:0] jacc_ahead;

  always_comb begin
    gather_hit = 1'b0;
    for (int i = 0; i < QUEUE_OPS; i++) begin
      if (lsu_status.gather_busy[i] && vreg_use_i[lsu_status.gather_vd[i]]) begin
        gather_hit = 1'b1;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (recent_gather_q[i] && vreg_use_i[recent_gather_vd_q[i]]) begin
        gather_hit = 1'b1;
      end
    end

    sched_hold = sched_op_i && (window_free_q == '0 || sched_free_q == '0);
    vsync_hold = vsync_i && sched_free_q != CREDIT_W'(QUEUE_OPS);

    dma_hold = dma_wait_i && dma_busy_i[dma_chan_i];

    // An rdcfg of a circular stream also waits for the set-up engine, which
    // reduces a written pointer below B only when it finishes.
    stream_hold = (stream_use_i && agu_busy_i[stream_i])
               || (rdcfg_stream_i && agu_busy_i[cfg_stream_idx_i]);
    for (int i = 0; i < 2; i++) begin
      if (dma_wait_i && recent_dma_go_q[i] && recent_dma_chan_q[i] == dma_chan_i) begin
        dma_hold = 1'b1;
      end
      if (stream_use_i && recent_cfg_stream_q[i] && recent_stream_q[i] == stream_i) begin
        stream_hold = 1'b1;
      end
      if (rdcfg_stream_i && recent_cfg_stream_q[i] && recent_stream_q[i] == cfg_stream_idx_i) begin
        stream_hold = 1'b1;
      end
    end

    // A write that would land on a port-cycle already taken after a stall
    port_hold = 1'b0;
    for (int p = 0; p < NUM_WPORTS; p++) begin
      if (wport_en_i[p] && resv_q[p][wport_lat_i[p]]) begin
        port_hold = 1'b1;
      end
    end

    csr_hold = ((csr_pop_i & ~csr_ready_i) != '0)
            || ((csr_pop_i != '0 || jacc_rd_i) && recent_csr_cfg_q);

    // A jacc.rd waits for a block while one can still close, and otherwise
    // goes at once and reads out as no block.
    jacc_release   = recent_jacc_rd_q && jacc_status.ro_full && recent_jacc_part_q == jacc_status.ro_last;
    jacc_blocks    = jacc_status.blocks - 2'(jacc_release);
    jacc_can_close = jacc_status.closing || recent_jacc_swap_q || jacc_rows_i
                  || (jacc_status.open_walk && walk_running_i);

    // A jacc.row or jacc.swap waits until its block will find a bank without
    // a later bundle, which a drain could not wait for. Three blocks ahead of
    // it fill the readout register and both banks.
    jacc_ahead     = jacc_status.ahead + 3'(recent_jacc_swap_q) - 3'(jacc_release);
    jacc_hold      = (jacc_rd_i && jacc_blocks == '0 && jacc_can_close)
                  || (jacc_feed_i && (jacc_status.row_hold || jacc_ahead >= 3'd3));

    interlock = gather_hit || sched_hold || vsync_hold || dma_hold || stream_hold
             || port_hold || csr_hold || jacc_hold || lsu_status.age_hold;
  end

  // WRITE-PORT RESERVATIONS, SCHEDULER CREDITS AND RECENT OPS
  // A scheduler op takes a window place and a queue place when it issues.
  // It gives back the window place when its last element is accessed and
  // the queue place when it retires, so both counts cover ops still in RR.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_WPORTS; p++) begin
        resv_q[p] <= '0;
      end
      recent_gather_q     <= '0;
      window_free_q       <= WINDOW_W'(WINDOW_OPS);
      sched_free_q        <= CREDIT_W'(QUEUE_OPS);
      recent_dma_go_q     <= '0;
      recent_cfg_stream_q <= '0;
      recent_csr_cfg_q    <= 1'b0;
      recent_jacc_rd_q    <= 1'b0;
      recent_jacc_swap_q  <= 1'b0;
    end else begin
      recent_csr_cfg_q    <= issue_i && csr_cfg_i;
      recent_jacc_rd_q    <= issue_i && jacc_rd_i;
      recent_jacc_swap_q  <= issue_i && jacc_swap_i;
      for (int p = 0; p < NUM_WPORTS; p++) begin
        resv_q[p] <= resv_q[p] >> 1;
        if (issue_i && wport_en_i[p]) begin
          resv_q[p][wport_lat_i[p] - 1'b1] <= 1'b1;
        end
      end
      recent_gather_q     <= {recent_gather_q[0], issue_i && gather_i};
      window_free_q       <= window_free_q + WINDOW_W'(lsu_status.sched_leave)
                                           - WINDOW_W'(issue_i && sched_op_i);
      sched_free_q        <= sched_free_q + CREDIT_W'(lsu_status.sched_retire)
                                          - CREDIT_W'(issue_i && sched_op_i);
      recent_dma_go_q     <= {recent_dma_go_q[0], issue_i && dma_go_i};
      recent_cfg_stream_q <= {recent_cfg_stream_q[0], issue_i && cfg_stream_i};
    end
  end

  always_ff @(posedge clk_i) begin
    recent_gather_vd_q <= {recent_gather_vd_q[0], gather_vd_i};
    recent_dma_chan_q  <= {recent_dma_chan_q[0], dma_chan_i};
    recent_stream_q    <= {recent_stream_q[0], cfg_stream_idx_i};
    recent_jacc_part_q <= jacc_part_i;
  end

  assign sched_free_o = sched_free_q;
  assign gather_hit_o = gather_hit;
  assign sched_hold_o = sched_hold;
  assign vsync_hold_o = vsync_hold;
  assign port_hold_o  = port_hold;
  assign interlock_o  = interlock;

endmodule
