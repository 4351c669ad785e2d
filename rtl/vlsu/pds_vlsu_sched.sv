// Element scheduler for strided, indexed and circular accesses, with a pick window and an in-order retire queue.
module pds_vlsu_sched
  import pds_pkg::*;
#(
  parameter int unsigned WINDOW_OPS = 4,
  parameter int unsigned QUEUE_OPS  = 8,
  parameter int unsigned RDATA_LAT  = 1,    // cycles from use_o to col_rdata_i
  parameter int unsigned AGE_LIMIT  = 16,
  parameter int unsigned AGE_RETRY  = 8,
  parameter int unsigned WAIT_W     = 7,
  parameter int unsigned NCOLS      = VM_BANKS * VM_COLS,
  parameter int unsigned COL_IDX    = $clog2(NCOLS),
  localparam int unsigned SLOT_W    = $clog2(WINDOW_OPS),
  localparam int unsigned LEAVE_W   = $clog2(WINDOW_OPS + 1),
  localparam int unsigned CNT_W     = $clog2(QUEUE_OPS + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // op from the register-read cycle
  input  logic                            accept_i,
  input  logic                            load_i,
  input  logic                            strided_i,
  input  ridx_t                           vd_i,
  input  tag_t                            tag_i,
  input  pmask_t                          mask_i,
  input  pmask_t                          zero_i,       // written as zero, not accessed
  input  vmaddr_t                         base_i,
  input  vmaddr_t                         stride_i,
  input  vreg_t                           index_i,      // 16-bit element index of each lane
  input  vreg_t                           data_i,

  // bank columns, one registered request each
  input  logic [NCOLS-1:0]                block_i,
  output logic [NCOLS-1:0]                use_o,
  output logic [NCOLS-1:0]                we_o,
  output logic [NCOLS-1:0][VM_ROW_W-1:0]  row_o,
  output logic [NCOLS-1:0][VM_COL_W-1:0]  wdata_o,
  output tag_t [NCOLS-1:0]                tag_o,        // op of each column access, for the store trace
  input  logic [NCOLS-1:0][VM_COL_W-1:0]  col_rdata_i,

  // gather result
  input  logic                            vrf_busy_i,   // fixed-path load writes the port this cycle
  output logic                            vrf_we_o,
  output ridx_t                           vrf_addr_o,
  output vreg_t                           vrf_data_o,
  output pmask_t                          vrf_lane_en_o,
  output tag_t                            vrf_tag_o,
  output logic                            age_hold_o,   // write-back kept off the port too long

  // status
  output logic [QUEUE_OPS-1:0]            gather_busy_o,
  output ridx_t [QUEUE_OPS-1:0]           gather_vd_o,
  output logic [LEAVE_W-1:0]              leave_o,      // window places freed this cycle
  output logic                            retire_o,
  output logic                            window_full_o,
  output logic                            queue_full_o,
  output logic                            empty_o,
  output logic [CNT_W-1:0]                count_o       // ops accepted and not retired
);

  localparam int unsigned QPTR_W  = $clog2(QUEUE_OPS);
  localparam int unsigned HADDR_W = VM_ADDR_W - 1;   // halfword address
  localparam int unsigned GROUP   = 8;               // lanes of one stride group
  localparam int unsigned GROUPS  = LANES16 / GROUP;

  // RETIRE QUEUE
  logic  [QUEUE_OPS-1:0]  ent_valid_q;
  logic  [QUEUE_OPS-1:0]  ent_done_q;                 // left the window
  logic  [QUEUE_OPS-1:0]  ent_load_q;
  ridx_t [QUEUE_OPS-1:0]  ent_vd_q;
  tag_t  [QUEUE_OPS-1:0]  ent_tag_q;
  pmask_t [QUEUE_OPS-1:0] ent_mask_q;
  vreg_t [QUEUE_OPS-1:0]  ent_data_q;                 // gathered data

  logic [QPTR_W-1:0] head_q;
  logic [QPTR_W-1:0] tail_q;
  logic [CNT_W-1:0]  count_q;
  logic              push;
  logic              retire;

  // PICK WINDOW
  logic   [WINDOW_OPS-1:0]                 slot_valid_q;
  logic   [WINDOW_OPS-1:0]                 slot_ready_q;    // lane addresses known
  logic   [WINDOW_OPS-1:0]                 slot_load_q;
  logic   [WINDOW_OPS-1:0][QPTR_W-1:0]     slot_entry_q;
  tag_t   [WINDOW_OPS-1:0]                 slot_tag_q;
  vreg_t  [WINDOW_OPS-1:0]                 slot_data_q;     // store data
  logic   [WINDOW_OPS-1:0][WINDOW_OPS-1:0] older_q;         // [a][b]: slot a is older than slot b
  logic [WINDOW_OPS-1:0][LANES16-1:0][HADDR_W-1:0] lane_half_q;

  logic [WINDOW_OPS-1:0] slot_leave;
  logic [WINDOW_OPS-1:0] slot_free;
  logic [SLOT_W-1:0]     new_slot;
  logic                  window_full;

  always_comb begin
    slot_free   = ~slot_valid_q;
    window_full = slot_valid_q == '1;
    new_slot    = '0;
    for (int s = WINDOW_OPS - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        new_slot = SLOT_W'(s);
      end
    end
  end

  // Decode counts both limits, so a push past either one is a fault that
  // the checker reports. It is dropped to keep the queue consistent.
  assign push = accept_i && !window_full && count_q != CNT_W'(QUEUE_OPS);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      ent_done_q  <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
    end else begin
      for (int s = 0; s < WINDOW_OPS; s++) begin
        if (slot_leave[s]) begin
          ent_done_q[slot_entry_q[s]] <= 1'b1;
        end
      end

      if (push) begin
        ent_valid_q[tail_q] <= 1'b1;
        ent_done_q[tail_q]  <= 1'b0;
        tail_q              <= tail_q + QPTR_W'(1);
      end

      if (retire) begin
        ent_valid_q[head_q] <= 1'b0;
        ent_done_q[head_q]  <= 1'b0;
        head_q              <= head_q + QPTR_W'(1);
      end

      if (push && !retire) begin
        count_q <= count_q + CNT_W'(1);
      end else if (retire && !push) begin
        count_q <= count_q - CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      ent_load_q[tail_q] <= load_i;
      ent_vd_q[tail_q]   <= vd_i;
      ent_tag_q[tail_q]  <= tag_i;
      ent_mask_q[tail_q] <= mask_i | zero_i;
    end
  end

  // WINDOW PLACES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      older_q      <= '0;
    end else begin
      slot_valid_q <= slot_valid_q & ~slot_leave;
      for (int s = 0; s < WINDOW_OPS; s++) begin
        if (slot_leave[s]) begin
          older_q[s] <= '0;
        end
      end
      if (push) begin
        slot_valid_q[new_slot] <= 1'b1;
        for (int s = 0; s < WINDOW_OPS; s++) begin
          older_q[s][new_slot] <= slot_valid_q[s] && !slot_leave[s];
          older_q[new_slot][s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_load_q[new_slot]  <= load_i;
      slot_entry_q[new_slot] <= tail_q;
      slot_tag_q[new_slot]   <= tag_i;
      slot_data_q[new_slot]  <= data_i;
    end
  end

  always_comb begin
    for (int e = 0; e < QUEUE_OPS; e++) begin
      gather_busy_o[e] = ent_valid_q[e] && ent_load_q[e];
      gather_vd_o[e]   = ent_vd_q[e];
    end
    leave_o = '0;
    for (int s = 0; s < WINDOW_OPS; s++) begin
      leave_o += LEAVE_W'(slot_leave[s]);
    end
    retire_o      = retire;
    window_full_o = window_full;
    queue_full_o  = count_q == CNT_W'(QUEUE_OPS);
    empty_o       = count_q == '0;
    count_o       = count_q;
  end

  // ADDRESS PREPARATION
  // A pipeline that takes an op every cycle. An indexed op has its lane
  // addresses at the first stage. A strided op builds base + (8g + j) * stride
  // from tables of j * stride and 8g * stride over three stages, so every
  // stage holds one add per address and no multiplier.
  logic                          first_valid_q;
  logic                          first_strided_q;
  logic [SLOT_W-1:0]             first_slot_q;
  pmask_t                        first_access_q;
  vmaddr_t                       first_base_q;
  vmaddr_t                       first_stride_q;
  vreg_t                         first_index_q;

  logic                          group_valid_q;
  logic [SLOT_W-1:0]             group_slot_q;
  pmask_t                        group_access_q;
  vmaddr_t                       group_base_q;
  vmaddr_t [GROUP-1:0]           group_lane_step_q;     // j * stride
  vmaddr_t [GROUPS-1:0]          group_step_q;          // 8g * stride

  logic                          lane_valid_q;
  logic [SLOT_W-1:0]             lane_slot_q;
  pmask_t                        lane_access_q;
  vmaddr_t [GROUPS-1:0]          lane_group_base_q;
  vmaddr_t [GROUP-1:0]           lane_step_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      group_valid_q <= 1'b0;
      lane_valid_q  <= 1'b0;
    end else begin
      first_valid_q <= push;
      group_valid_q <= first_valid_q && first_strided_q;
      lane_valid_q  <= group_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      first_strided_q <= strided_i;
      first_slot_q    <= new_slot;
      first_access_q  <= mask_i & ~zero_i;
      first_base_q    <= base_i;
      first_stride_q  <= stride_i;
      first_index_q   <= index_i;
    end

    if (first_valid_q && first_strided_q) begin
      group_slot_q         <= first_slot_q;
      group_access_q       <= first_access_q;
      group_base_q         <= first_base_q;
      group_lane_step_q[0] <= '0;
      group_lane_step_q[1] <= first_stride_q;
      group_lane_step_q[2] <= first_stride_q << 1;
      group_lane_step_q[3] <= first_stride_q + (first_stride_q << 1);
      group_lane_step_q[4] <= first_stride_q << 2;
      group_lane_step_q[5] <= first_stride_q + (first_stride_q << 2);
      group_lane_step_q[6] <= (first_stride_q << 1) + (first_stride_q << 2);
      group_lane_step_q[7] <= (first_stride_q << 3) - first_stride_q;
      group_step_q[0]      <= '0;
      group_step_q[1]      <= first_stride_q << 3;
      group_step_q[2]      <= first_stride_q << 4;
      group_step_q[3]      <= (first_stride_q << 3) + (first_stride_q << 4);
    end

    if (group_valid_q) begin
      lane_slot_q   <= group_slot_q;
      lane_access_q <= group_access_q;
      lane_step_q   <= group_lane_step_q;
      for (int g = 0; g < GROUPS; g++) begin
        lane_group_base_q[g] <= group_base_q + group_step_q[g];
      end
    end
  end

  logic first_done;

  assign first_done = first_valid_q && !first_strided_q;

  always_ff @(posedge clk_i) begin
    if (first_done) begin
      for (int i = 0; i < LANES16; i++) begin
        lane_half_q[first_slot_q][i] <= first_base_q[VM_ADDR_W-1:1]
                                        + HADDR_W'(first_index_q[i*VM_COL_W +: VM_COL_W]);
      end
    end
    if (lane_valid_q) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int j = 0; j < GROUP; j++) begin
          /* verilator lint_off UNUSEDSIGNAL */ // element accesses ignore bit 0
          vmaddr_t lane_addr;
          /* verilator lint_on UNUSEDSIGNAL */
          lane_addr = lane_group_base_q[g] + lane_step_q[j];
          lane_half_q[lane_slot_q][g*GROUP + j] <= lane_addr[VM_ADDR_W-1:1];
        end
      end
    end
  end

  // LANE STATE
  // A lane waits until it is picked into its column's request register, is
  // in flight until that request is granted, and a gather lane then reads
  // its data from the bank RDATA_LAT cycles later. An op's lanes join the
  // pick only once every older window op has its addresses, so a younger
  // indexed op never passes an older strided one on a column.
  pmask_t [WINDOW_OPS-1:0]                 wait_q;
  pmask_t [WINDOW_OPS-1:0]                 flight_q;
  pmask_t [RDATA_LAT-1:0][WINDOW_OPS-1:0]  reading_q;
  logic [NCOLS-1:0]                        req_q;
  logic [NCOLS-1:0]                        req_we_q;
  logic [NCOLS-1:0][SLOT_W-1:0]            req_slot_q;
  logic [NCOLS-1:0][VM_ROW_W-1:0]          req_row_q;
  logic [NCOLS-1:0][VM_COL_W-1:0]          req_wdata_q;
  logic [NCOLS-1:0]                        granted;
  logic [NCOLS-1:0]                        col_load;
  logic [WINDOW_OPS-1:0]                   live;
  pmask_t [WINDOW_OPS-1:0]                 pick_wait;
  pmask_t [WINDOW_OPS-1:0]                 taken;
  pmask_t [WINDOW_OPS-1:0]                 served;

  logic [NCOLS-1:0]                        pick_valid;
  logic [NCOLS-1:0][SLOT_W-1:0]            pick_slot;
  logic [NCOLS-1:0]                        pick_we;
  logic [NCOLS-1:0][VM_ROW_W-1:0]          pick_row;
  logic [NCOLS-1:0][VM_COL_W-1:0]          pick_wdata;
  pmask_t [WINDOW_OPS-1:0]                 pick_lanes;

  always_comb begin
    for (int s = 0; s < WINDOW_OPS; s++) begin
      live[s] = slot_ready_q[s];
      for (int o = 0; o < WINDOW_OPS; o++) begin
        if (older_q[o][s] && !slot_ready_q[o]) begin
          live[s] = 1'b0;
        end
      end
      pick_wait[s] = live[s] ? wait_q[s] : '0;
    end
  end

  pds_vlsu_pick #(
    .WINDOW_OPS (WINDOW_OPS),
    .NCOLS      (NCOLS)
  ) u_pick (
    .older_i     (older_q),
    .load_i      (slot_load_q),
    .wait_i      (pick_wait),
    .lane_half_i (lane_half_q),
    .data_i      (slot_data_q),
    .valid_o     (pick_valid),
    .slot_o      (pick_slot),
    .we_o        (pick_we),
    .row_o       (pick_row),
    .wdata_o     (pick_wdata),
    .lanes_o     (pick_lanes)
  );

  // A refused request holds its register, and the pick for that column is
  // dropped, so a column never lets a younger op pass an older one.
  always_comb begin
    granted  = req_q & ~block_i;
    col_load = ~req_q | ~block_i;
    for (int s = 0; s < WINDOW_OPS; s++) begin
      for (int i = 0; i < LANES16; i++) begin
        logic [COL_IDX-1:0] k;
        k = lane_half_q[s][i][COL_IDX-1:0];
        taken[s][i]  = pick_lanes[s][i] && col_load[k];
        served[s][i] = flight_q[s][i] && granted[k];
      end
    end
  end

  // An op leaves the window once no lane waits or is in flight and no read
  // is still on its way, bar the one captured in this cycle.
  always_comb begin
    for (int s = 0; s < WINDOW_OPS; s++) begin
      slot_leave[s] = slot_valid_q[s] && slot_ready_q[s] && wait_q[s] == '0 && flight_q[s] == '0;
      for (int d = 0; d + 1 < RDATA_LAT; d++) begin
        if (reading_q[d][s] != '0) begin
          slot_leave[s] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_ready_q <= '0;
      wait_q       <= '0;
      flight_q     <= '0;
      reading_q    <= '0;
      req_q        <= '0;
    end else begin
      for (int s = 0; s < WINDOW_OPS; s++) begin
        wait_q[s]       <= wait_q[s] & ~taken[s];
        flight_q[s]     <= (flight_q[s] & ~served[s]) | taken[s];
        reading_q[0][s] <= slot_load_q[s] ? served[s] : '0;
      end
      for (int d = 1; d < RDATA_LAT; d++) begin
        reading_q[d] <= reading_q[d-1];
      end

      slot_ready_q <= slot_ready_q & ~slot_leave;
      if (first_done) begin
        slot_ready_q[first_slot_q] <= 1'b1;
        wait_q[first_slot_q]       <= first_access_q;
      end
      if (lane_valid_q) begin
        slot_ready_q[lane_slot_q] <= 1'b1;
        wait_q[lane_slot_q]       <= lane_access_q;
      end

      for (int k = 0; k < NCOLS; k++) begin
        if (col_load[k]) begin
          req_q[k] <= pick_valid[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NCOLS; k++) begin
      if (col_load[k] && pick_valid[k]) begin
        req_we_q[k]    <= pick_we[k];
        req_slot_q[k]  <= pick_slot[k];
        req_row_q[k]   <= pick_row[k];
        req_wdata_q[k] <= pick_wdata[k];
      end
    end
  end

  // The request registers still hold their columns in the reset cycle, so
  // the bank requests are gated by the reset.
  always_comb begin
    use_o   = rst_ni ? granted : '0;
    we_o    = req_we_q;
    row_o   = req_row_q;
    wdata_o = req_wdata_q;
    for (int k = 0; k < NCOLS; k++) begin
      tag_o[k] = slot_tag_q[req_slot_q[k]];
    end
  end

  // GATHER DATA
  // Lanes are captured into the op's queue entry, so the data stays put
  // when the op leaves the window.
  pmask_t [WINDOW_OPS-1:0] capture;

  assign capture = reading_q[RDATA_LAT-1];

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < QUEUE_OPS; e++) begin
      for (int i = 0; i < LANES16; i++) begin
        if (push && tail_q == QPTR_W'(e) && zero_i[i]) begin
          ent_data_q[e][i*VM_COL_W +: VM_COL_W] <= '0;
        end else begin
          for (int s = 0; s < WINDOW_OPS; s++) begin
            if (capture[s][i] && slot_entry_q[s] == QPTR_W'(e)) begin
              ent_data_q[e][i*VM_COL_W +: VM_COL_W] <= col_rdata_i[lane_half_q[s][i][COL_IDX-1:0]];
            end
          end
        end
      end
    end
  end

  // RETIRE IN ISSUE ORDER
  // The head retires once it has left the window. A gather writes its whole
  // destination at that point, in a cycle without a fixed-path load result.
  logic head_done;

  assign head_done = ent_valid_q[head_q] && ent_done_q[head_q];
  assign retire    = head_done && !(ent_load_q[head_q] && vrf_busy_i);

  // A gather kept off the port by fixed-path loads asks decode for a hole
  // after AGE_LIMIT cycles and again every AGE_RETRY, like an aged client.
  logic [WAIT_W-1:0] wb_wait_q;
  logic              wb_stalled;

  assign wb_stalled = head_done && ent_load_q[head_q] && vrf_busy_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !wb_stalled) begin
      wb_wait_q <= '0;
    end else if (wb_wait_q != '1) begin
      wb_wait_q <= wb_wait_q + WAIT_W'(1);
    end
  end

  assign age_hold_o = wb_stalled && wb_wait_q >= WAIT_W'(AGE_LIMIT)
                      && ((wb_wait_q - WAIT_W'(AGE_LIMIT)) & WAIT_W'(AGE_RETRY - 1)) == '0;

  always_comb begin
    vrf_we_o      = head_done && ent_load_q[head_q] && !vrf_busy_i;
    vrf_addr_o    = ent_vd_q[head_q];
    vrf_data_o    = ent_data_q[head_q];
    vrf_lane_en_o = ent_mask_q[head_q];
    vrf_tag_o     = ent_tag_q[head_q];
  end

endmodule
