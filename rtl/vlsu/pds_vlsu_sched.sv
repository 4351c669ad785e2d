// Element scheduler for strided, indexed and circular accesses, completing ops in issue order.
module pds_vlsu_sched
  import pds_pkg::*;
#(
  parameter int unsigned SCHED_OPS = 4,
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
  input  vmaddr_t                         base_i,
  input  vmaddr_t                         stride_i,
  input  vreg_t                           index_i,      // 16-bit element index of each lane
  input  vreg_t                           data_i,

  // bank columns
  input  logic [NCOLS-1:0]                block_i,
  output logic [NCOLS-1:0]                use_o,
  output logic                            we_o,
  output logic [NCOLS-1:0][VM_ROW_W-1:0]  row_o,
  output logic [NCOLS-1:0][VM_COL_W-1:0]  wdata_o,
  input  logic [NCOLS-1:0][VM_COL_W-1:0]  col_rdata_i,
  input  logic                            trace_busy_i, // fixed-path store trace this cycle

  // store trace
  output logic                            trace_store_o,
  output tag_t                            trace_tag_o,
  output vmaddr_t                         trace_addr_o,
  output logic [VBYTES-1:0][7:0]          trace_data_o,
  output logic [VBYTES-1:0]               trace_be_o,

  // gather result
  input  logic                            vrf_busy_i,   // fixed-path load writes the port this cycle
  output logic                            vrf_we_o,
  output ridx_t                           vrf_addr_o,
  output vreg_t                           vrf_data_o,
  output pmask_t                          vrf_lane_en_o,
  output tag_t                            vrf_tag_o,

  // status
  output logic [SCHED_OPS-1:0]            gather_busy_o,
  output ridx_t [SCHED_OPS-1:0]           gather_vd_o,
  output logic                            full_o,
  output logic                            empty_o,
  output logic                            retire_o
);

  localparam int unsigned PTR_W    = $clog2(SCHED_OPS);
  localparam int unsigned CNT_W    = $clog2(SCHED_OPS + 1);
  localparam int unsigned HADDR_W  = VM_ADDR_W - 1;   // halfword address
  localparam int unsigned GROUP    = 8;               // strided lanes per prep cycle
  localparam int unsigned GROUPS   = LANES16 / GROUP;
  localparam int unsigned STEP_W   = $clog2(GROUPS + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PREP,
    ST_RUN,
    ST_WRITE
  } state_e;

  // OP QUEUE
  logic    [SCHED_OPS-1:0] ent_valid_q;
  logic    [SCHED_OPS-1:0] ent_load_q;
  logic    [SCHED_OPS-1:0] ent_strided_q;
  ridx_t   [SCHED_OPS-1:0] ent_vd_q;
  tag_t    [SCHED_OPS-1:0] ent_tag_q;
  pmask_t  [SCHED_OPS-1:0] ent_mask_q;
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
      ent_mask_q[tail_q]    <= mask_i;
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
    full_o  = count_q == CNT_W'(SCHED_OPS);
    empty_o = count_q == '0;
    retire_o = retire;
  end

  // HEAD OP
  logic    head_load;
  logic    head_strided;
  pmask_t  head_mask;
  vmaddr_t head_base;
  vmaddr_t head_stride;
  vreg_t   head_index;
  vreg_t   head_data;

  assign head_load    = ent_load_q[head_q];
  assign head_strided = ent_strided_q[head_q];
  assign head_mask    = ent_mask_q[head_q];
  assign head_base    = ent_base_q[head_q];
  assign head_stride  = ent_stride_q[head_q];
  assign head_index   = ent_index_q[head_q];
  assign head_data    = ent_data_q[head_q];

  // LANE ADDRESSES
  // Strided addresses are built eight lanes a cycle from a table of j*stride,
  // so every prep cycle holds one add per lane and no multiplier.
  state_e                            state_q;
  logic [STEP_W-1:0]                 step_q;
  vmaddr_t [GROUP-1:0]               table_q;
  vmaddr_t                           group_base_q;
  logic [LANES16-1:0][HADDR_W-1:0]   lane_half_q;
  pmask_t                            pending_q;
  pmask_t                            reading_q;
  vreg_t                             gdata_q;
  logic                              prep_done;
  pmask_t                            grant_lanes;

  assign prep_done = !head_strided || step_q == STEP_W'(GROUPS);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      step_q    <= '0;
      pending_q <= '0;
      reading_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (ent_valid_q[head_q]) begin
            state_q <= ST_PREP;
            step_q  <= '0;
          end
        end

        ST_PREP: begin
          step_q <= step_q + STEP_W'(1);
          if (prep_done) begin
            state_q   <= ST_RUN;
            pending_q <= head_mask;
          end
        end

        ST_RUN: begin
          pending_q <= pending_q & ~grant_lanes;
          reading_q <= head_load ? grant_lanes : '0;
          if (pending_q == '0 && reading_q == '0) begin
            state_q <= head_load ? ST_WRITE : ST_IDLE;
          end
        end

        ST_WRITE: begin
          if (!vrf_busy_i) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign retire = (state_q == ST_RUN && !head_load && pending_q == '0)
               || (state_q == ST_WRITE && !vrf_busy_i);

  always_ff @(posedge clk_i) begin
    if (state_q == ST_PREP) begin
      if (!head_strided) begin
        for (int i = 0; i < LANES16; i++) begin
          lane_half_q[i] <= head_base[VM_ADDR_W-1:1] + HADDR_W'(head_index[i*VM_COL_W +: VM_COL_W]);
        end
      end else if (step_q == '0) begin
        table_q[0]   <= '0;
        table_q[1]   <= head_stride;
        table_q[2]   <= head_stride << 1;
        table_q[3]   <= head_stride + (head_stride << 1);
        table_q[4]   <= head_stride << 2;
        table_q[5]   <= head_stride + (head_stride << 2);
        table_q[6]   <= (head_stride << 1) + (head_stride << 2);
        table_q[7]   <= (head_stride << 3) - head_stride;
        group_base_q <= head_base;
      end else begin
        for (int j = 0; j < GROUP; j++) begin
          /* verilator lint_off UNUSEDSIGNAL */ // element accesses ignore bit 0
          vmaddr_t lane_addr;
          /* verilator lint_on UNUSEDSIGNAL */
          lane_addr = group_base_q + table_q[j];
          lane_half_q[(32'(step_q) - 1) * GROUP + j] <= lane_addr[VM_ADDR_W-1:1];
        end
        group_base_q <= group_base_q + (head_stride << 3);
      end
    end
  end

  // LANE FIELDS
  logic [LANES16-1:0][COL_IDX-1:0]       lane_col;
  logic [LANES16-1:0][VM_BANK_IDX_W-1:0] lane_bank;
  logic [LANES16-1:0][VM_ROW_W-1:0]      lane_row;
  pmask_t                                avail;

  always_comb begin
    for (int i = 0; i < LANES16; i++) begin
      lane_col[i]  = lane_half_q[i][COL_IDX-1:0];
      lane_bank[i] = lane_half_q[i][COL_IDX-1:2];
      lane_row[i]  = lane_half_q[i][HADDR_W-1:COL_IDX];
      avail[i]     = state_q == ST_RUN && pending_q[i] && !block_i[lane_col[i]];
    end
  end

  // ROW OF EACH BANK
  // Every bank serves the row of its lowest waiting lane, and every waiting
  // lane on that row is served with it, which merges equal addresses.
  logic [VM_BANKS-1:0]                bank_any;
  logic [VM_BANKS-1:0][VM_ROW_W-1:0]  bank_row;
  pmask_t                             served;

  always_comb begin
    bank_any = '0;
    bank_row = '0;
    for (int i = LANES16 - 1; i >= 0; i--) begin
      if (avail[i]) begin
        bank_any[lane_bank[i]] = 1'b1;
        bank_row[lane_bank[i]] = lane_row[i];
      end
    end

    for (int i = 0; i < LANES16; i++) begin
      served[i] = avail[i] && lane_row[i] == bank_row[lane_bank[i]];
    end
  end

  // STORE BANK
  // Stores write one bank a cycle, so that each write fits one store trace
  // event, and never in a cycle with a fixed-path store trace.
  logic [VM_BANK_IDX_W-1:0] store_bank;
  logic                     store_go;

  always_comb begin
    store_bank = '0;
    for (int b = VM_BANKS - 1; b >= 0; b--) begin
      if (bank_any[b]) begin
        store_bank = VM_BANK_IDX_W'(b);
      end
    end
    store_go = !head_load && bank_any != '0 && !trace_busy_i;

    for (int i = 0; i < LANES16; i++) begin
      grant_lanes[i] = served[i] && (head_load || (store_go && lane_bank[i] == store_bank));
    end
  end

  // BANK REQUESTS
  // With equal addresses in one store, the highest lane is written last and wins.
  always_comb begin
    use_o   = '0;
    wdata_o = '0;
    we_o    = !head_load;
    for (int k = 0; k < NCOLS; k++) begin
      row_o[k] = bank_row[k >> 2];
    end

    for (int i = 0; i < LANES16; i++) begin
      if (grant_lanes[i]) begin
        use_o[lane_col[i]]   = 1'b1;
        wdata_o[lane_col[i]] = head_data[i*VM_COL_W +: VM_COL_W];
      end
    end
  end

  // STORE TRACE
  always_comb begin
    trace_store_o = store_go;
    trace_tag_o   = ent_tag_q[head_q];
    trace_addr_o  = {bank_row[store_bank], store_bank, 3'b000};
    trace_data_o  = '0;
    trace_be_o    = '0;
    for (int c = 0; c < VM_COLS; c++) begin
      trace_data_o[2*c]   = wdata_o[{store_bank, 2'(c)}][7:0];
      trace_data_o[2*c+1] = wdata_o[{store_bank, 2'(c)}][15:8];
      trace_be_o[2*c]     = use_o[{store_bank, 2'(c)}];
      trace_be_o[2*c+1]   = use_o[{store_bank, 2'(c)}];
    end
  end

  // GATHER DATA
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < LANES16; i++) begin
      if (reading_q[i]) begin
        gdata_q[i*VM_COL_W +: VM_COL_W] <= col_rdata_i[lane_col[i]];
      end
    end
  end

  always_comb begin
    vrf_we_o      = state_q == ST_WRITE && !vrf_busy_i;
    vrf_addr_o    = ent_vd_q[head_q];
    vrf_data_o    = gdata_q;
    vrf_lane_en_o = head_mask;
    vrf_tag_o     = ent_tag_q[head_q];
  end

endmodule
