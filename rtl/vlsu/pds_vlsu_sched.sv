// Element scheduler for strided, indexed and circular accesses, four ops in flight, completing in issue order.
module pds_vlsu_sched
  import pds_pkg::*;
#(
  parameter int unsigned SCHED_OPS = 4,
  parameter int unsigned AGE_LIMIT = 16,
  parameter int unsigned AGE_RETRY = 8,
  parameter int unsigned WAIT_W    = 7,
  parameter int unsigned NCOLS     = VM_BANKS * VM_COLS,
  parameter int unsigned COL_IDX   = $clog2(NCOLS)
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
  output logic [SCHED_OPS-1:0]            gather_busy_o,
  output ridx_t [SCHED_OPS-1:0]           gather_vd_o,
  output logic                            full_o,
  output logic                            empty_o,
  output logic                            retire_o,
  output logic [$clog2(SCHED_OPS+1)-1:0]  count_o       // ops accepted and not retired
);

  localparam int unsigned PTR_W   = $clog2(SCHED_OPS);
  localparam int unsigned CNT_W   = $clog2(SCHED_OPS + 1);
  localparam int unsigned HADDR_W = VM_ADDR_W - 1;   // halfword address
  localparam int unsigned GROUP   = 8;               // lanes of one stride group
  localparam int unsigned GROUPS  = LANES16 / GROUP;

  // OP QUEUE
  logic    [SCHED_OPS-1:0] ent_valid_q;
  logic    [SCHED_OPS-1:0] ent_load_q;
  logic    [SCHED_OPS-1:0] ent_strided_q;
  ridx_t   [SCHED_OPS-1:0] ent_vd_q;
  tag_t    [SCHED_OPS-1:0] ent_tag_q;
  pmask_t  [SCHED_OPS-1:0] ent_mask_q;
  pmask_t  [SCHED_OPS-1:0] ent_access_q;
  vmaddr_t [SCHED_OPS-1:0] ent_base_q;
  vmaddr_t [SCHED_OPS-1:0] ent_stride_q;
  vreg_t   [SCHED_OPS-1:0] ent_index_q;
  vreg_t   [SCHED_OPS-1:0] ent_data_q;

  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [CNT_W-1:0] count_q;
  logic             push;
  logic             retire;

  assign push = accept_i && count_q != CNT_W'(SCHED_OPS);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        ent_valid_q[tail_q] <= 1'b1;
        tail_q              <= tail_q + PTR_W'(1);
      end

      if (retire) begin
        ent_valid_q[head_q] <= 1'b0;
        head_q              <= head_q + PTR_W'(1);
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
      ent_load_q[tail_q]    <= load_i;
      ent_strided_q[tail_q] <= strided_i;
      ent_vd_q[tail_q]      <= vd_i;
      ent_tag_q[tail_q]     <= tag_i;
      ent_mask_q[tail_q]    <= mask_i | zero_i;
      ent_access_q[tail_q]  <= mask_i & ~zero_i;
      ent_base_q[tail_q]    <= base_i;
      ent_stride_q[tail_q]  <= stride_i;
      ent_index_q[tail_q]   <= index_i;
      ent_data_q[tail_q]    <= data_i;
    end
  end

  always_comb begin
    for (int e = 0; e < SCHED_OPS; e++) begin
      gather_busy_o[e] = ent_valid_q[e] && ent_load_q[e];
      gather_vd_o[e]   = ent_vd_q[e];
    end
    full_o   = count_q == CNT_W'(SCHED_OPS);
    empty_o  = count_q == '0;
    count_o  = count_q;
    retire_o = retire;
  end

  // ADDRESS PREPARATION
  // Ops are prepared in issue order, one at a time, while older ops use the
  // banks. An indexed op takes one cycle. A strided op takes three, building
  // base + (8g + j) * stride from tables of j * stride and 8g * stride, so
  // every cycle holds one add per address and no multiplier.
  typedef enum logic [1:0] {
    PREP_FIRST,
    PREP_GROUPS,
    PREP_LANES
  } prep_e;

  logic [PTR_W-1:0]                   prep_ptr_q;
  prep_e                              prep_step_q;
  vmaddr_t [GROUP-1:0]                lane_step_q;     // j * stride
  vmaddr_t [GROUPS-1:0]               group_step_q;    // 8g * stride
  vmaddr_t [GROUPS-1:0]               group_base_q;
  logic    [SCHED_OPS-1:0]            ready_q;         // lane addresses known
  logic [SCHED_OPS-1:0][LANES16-1:0][HADDR_W-1:0] lane_half_q;
  logic                               prep_go;
  logic                               prep_done;
  vmaddr_t                            prep_base;
  vmaddr_t                            prep_stride;
  vreg_t                              prep_index;
  logic                               prep_strided;

  assign prep_base    = ent_base_q[prep_ptr_q];
  assign prep_stride  = ent_stride_q[prep_ptr_q];
  assign prep_index   = ent_index_q[prep_ptr_q];
  assign prep_strided = ent_strided_q[prep_ptr_q];
  assign prep_go      = ent_valid_q[prep_ptr_q] && !ready_q[prep_ptr_q];
  assign prep_done    = prep_go && (!prep_strided || prep_step_q == PREP_LANES);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prep_ptr_q  <= '0;
      prep_step_q <= PREP_FIRST;
    end else if (prep_done) begin
      prep_ptr_q  <= prep_ptr_q + PTR_W'(1);
      prep_step_q <= PREP_FIRST;
    end else if (prep_go) begin
      prep_step_q <= (prep_step_q == PREP_FIRST) ? PREP_GROUPS : PREP_LANES;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_go && prep_step_q == PREP_FIRST) begin
      lane_step_q[0]  <= '0;
      lane_step_q[1]  <= prep_stride;
      lane_step_q[2]  <= prep_stride << 1;
      lane_step_q[3]  <= prep_stride + (prep_stride << 1);
      lane_step_q[4]  <= prep_stride << 2;
      lane_step_q[5]  <= prep_stride + (prep_stride << 2);
      lane_step_q[6]  <= (prep_stride << 1) + (prep_stride << 2);
      lane_step_q[7]  <= (prep_stride << 3) - prep_stride;
      group_step_q[0] <= '0;
      group_step_q[1] <= prep_stride << 3;
      group_step_q[2] <= prep_stride << 4;
      group_step_q[3] <= (prep_stride << 3) + (prep_stride << 4);
    end
    if (prep_go && prep_step_q == PREP_GROUPS) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_base_q[g] <= prep_base + group_step_q[g];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_go && !prep_strided) begin
      for (int i = 0; i < LANES16; i++) begin
        lane_half_q[prep_ptr_q][i] <= prep_base[VM_ADDR_W-1:1] + HADDR_W'(prep_index[i*VM_COL_W +: VM_COL_W]);
      end
    end else if (prep_go && prep_step_q == PREP_LANES) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int j = 0; j < GROUP; j++) begin
          /* verilator lint_off UNUSEDSIGNAL */ // element accesses ignore bit 0
          vmaddr_t lane_addr;
          /* verilator lint_on UNUSEDSIGNAL */
          lane_addr = group_base_q[g] + lane_step_q[j];
          lane_half_q[prep_ptr_q][g*GROUP + j] <= lane_addr[VM_ADDR_W-1:1];
        end
      end
    end
  end

  // LANE STATE
  // A lane waits until it is picked into its column's request register, is
  // in flight until that request is granted, and a gather lane then reads
  // its data from the bank in the next cycle.
  pmask_t [SCHED_OPS-1:0]             wait_q;
  pmask_t [SCHED_OPS-1:0]             flight_q;
  pmask_t [SCHED_OPS-1:0]             reading_q;
  pmask_t [SCHED_OPS-1:0]             served_q;   // at the columns, read data next cycle
  vreg_t  [SCHED_OPS-1:0]             gdata_q;
  logic [NCOLS-1:0]                   req_q;
  logic [NCOLS-1:0]                   req_we_q;
  logic [NCOLS-1:0][PTR_W-1:0]        req_op_q;
  logic [NCOLS-1:0][VM_ROW_W-1:0]     req_row_q;
  logic [NCOLS-1:0][VM_COL_W-1:0]     req_wdata_q;
  logic [NCOLS-1:0]                   granted;
  logic [NCOLS-1:0]                   col_load;
  pmask_t [SCHED_OPS-1:0]             taken;
  pmask_t [SCHED_OPS-1:0]             served;

  logic [NCOLS-1:0]                   pick_valid;
  logic [NCOLS-1:0][PTR_W-1:0]        pick_op;
  logic [NCOLS-1:0]                   pick_we;
  logic [NCOLS-1:0][VM_ROW_W-1:0]     pick_row;
  logic [NCOLS-1:0][VM_COL_W-1:0]     pick_wdata;
  pmask_t [SCHED_OPS-1:0]             pick_lanes;

  pds_vlsu_pick #(
    .SCHED_OPS (SCHED_OPS),
    .NCOLS     (NCOLS)
  ) u_pick (
    .head_i      (head_q),
    .load_i      (ent_load_q),
    .wait_i      (wait_q),
    .lane_half_i (lane_half_q),
    .data_i      (ent_data_q),
    .valid_o     (pick_valid),
    .op_o        (pick_op),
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
    for (int e = 0; e < SCHED_OPS; e++) begin
      for (int i = 0; i < LANES16; i++) begin
        logic [COL_IDX-1:0] k;
        k = lane_half_q[e][i][COL_IDX-1:0];
        taken[e][i]  = pick_lanes[e][i] && col_load[k];
        served[e][i] = flight_q[e][i] && granted[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q   <= '0;
      wait_q    <= '0;
      flight_q  <= '0;
      reading_q <= '0;
      served_q  <= '0;
      req_q     <= '0;
    end else begin
      for (int e = 0; e < SCHED_OPS; e++) begin
        wait_q[e]    <= wait_q[e] & ~taken[e];
        flight_q[e]  <= (flight_q[e] & ~served[e]) | taken[e];
        served_q[e]  <= ent_load_q[e] ? served[e] : '0;
        reading_q[e] <= served_q[e];
      end

      if (prep_done) begin
        ready_q[prep_ptr_q] <= 1'b1;
        wait_q[prep_ptr_q]  <= ent_access_q[prep_ptr_q];
      end

      if (retire) begin
        ready_q[head_q] <= 1'b0;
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
        req_op_q[k]    <= pick_op[k];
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
      tag_o[k] = ent_tag_q[req_op_q[k]];
    end
  end

  // GATHER DATA
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < SCHED_OPS; e++) begin
      for (int i = 0; i < LANES16; i++) begin
        if (push && tail_q == PTR_W'(e) && zero_i[i]) begin
          gdata_q[e][i*VM_COL_W +: VM_COL_W] <= '0;
        end else if (reading_q[e][i]) begin
          gdata_q[e][i*VM_COL_W +: VM_COL_W] <= col_rdata_i[lane_half_q[e][i][COL_IDX-1:0]];
        end
      end
    end
  end

  // RETIRE IN ISSUE ORDER
  // The head retires once all its lanes are done. A gather writes its whole
  // destination at that point, in a cycle without a fixed-path load result.
  logic head_done;

  assign head_done = ent_valid_q[head_q] && ready_q[head_q] && wait_q[head_q] == '0
                     && flight_q[head_q] == '0 && reading_q[head_q] == '0 && served_q[head_q] == '0;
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
    vrf_data_o    = gdata_q[head_q];
    vrf_lane_en_o = ent_mask_q[head_q];
    vrf_tag_o     = ent_tag_q[head_q];
  end

endmodule
