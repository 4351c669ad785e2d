// One address stream: affine of up to three dimensions, or circular with per-lane offsets.
module pds_agu_stream
  import pds_pkg::*;
#(
  parameter int unsigned LOAD_FIELDS = 11,
  parameter int unsigned CTX_W       = CTX_ROW_W / 2
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // CONFIGURATION
  input  logic                       cfg_write_i,
  input  logic [4:0]                 cfg_field_i,
  input  word_t                      cfg_data_i,
  input  logic [4:0]                 rd_field_i,
  output word_t                      rd_data_o,
  input  logic                       load_i,         // shadow page group load
  input  logic [LOAD_FIELDS-1:0]     load_en_i,
  input  word_t [LOAD_FIELDS-1:0]    load_data_i,

  // USE
  input  logic                       use_i,
  input  logic                       per_lane_i,
  output vmaddr_t                    addr_o,
  output logic [LANES16-1:0][15:0]   lane_elem_o,

  // STATUS
  output logic                       busy_o,
  output logic                       running_o,

  // CONTEXT
  input  logic                       ctx_clear_i,
  input  logic                       ctx_wr_i,
  input  logic [CTX_W-1:0]           ctx_data_i,
  output logic [CTX_W-1:0]           ctx_state_o
);

  localparam int unsigned DIMS = 3;

  // FIELD NUMBERS, as indices of the write vectors
  localparam int unsigned F_MODE    = int'(CFG_AGU_MODE);
  localparam int unsigned F_BASE    = int'(CFG_AGU_BASE);
  localparam int unsigned F_COUNT0  = int'(CFG_AGU_COUNT0);
  localparam int unsigned F_STRIDE0 = int'(CFG_AGU_STRIDE0);
  localparam int unsigned F_COUNT1  = int'(CFG_AGU_COUNT1);
  localparam int unsigned F_STRIDE1 = int'(CFG_AGU_STRIDE1);
  localparam int unsigned F_COUNT2  = int'(CFG_AGU_COUNT2);
  localparam int unsigned F_STRIDE2 = int'(CFG_AGU_STRIDE2);
  localparam int unsigned F_CLEN    = int'(CFG_AGU_CLEN);
  localparam int unsigned F_CSTEP   = int'(CFG_AGU_CSTEP);
  localparam int unsigned F_CPTR    = int'(CFG_AGU_CPTR);

  // CONTEXT IMAGE, 32-bit words of the stream's half row
  //   0       base                 8   pointer as written
  //   1, 2    count0, stride0      9   15:0 B, 31:16 circular pointer
  //   3, 4    count1, stride1      10  flags and set-up progress, below
  //   5, 6    count2, stride2      11 to 15 by mode, below
  //   7       step as written
  //
  //   word 10  17:0 affine plane address, or 15:0 divisor bits 47:32 if circular
  //            22:18 reduction shift, 27:26 tree stage to resume, 28 circular,
  //            29 configured, 30 exhausted, 31 reduction unfinished
  //   affine   11 to 13 index0 to index2, 14 next address, 15 run address
  //   circular 11 step remainder, 12 pointer remainder, 13 divisor bits 31:0,
  //            14 lane offsets 1 and 2, 15 lane offsets 3 and 4 (16 bits each)
  //
  // The affine walk of a circular stream always sits at its base, so its words
  // carry the circular set-up instead. Lane offset 1 is L mod B.
  localparam int unsigned CW_BASE     = 0;
  localparam int unsigned CW_COUNT0   = 1;
  localparam int unsigned CW_STEP     = 7;
  localparam int unsigned CW_PTR_CFG  = 8;
  localparam int unsigned CW_LENGTH   = 9;
  localparam int unsigned CW_FLAGS    = 10;
  localparam int unsigned CW_INDEX0   = 11;
  localparam int unsigned CW_ADDR     = 14;
  localparam int unsigned CW_RUN      = 15;
  localparam int unsigned CW_STEP_REM = 11;
  localparam int unsigned CW_PTR_REM  = 12;
  localparam int unsigned CW_DIVISOR  = 13;
  localparam int unsigned CW_OFFSETS  = 14;
  localparam int unsigned CB_PTR      = 32 * CW_LENGTH + 16;
  localparam int unsigned CB_PLANE    = 32 * CW_FLAGS;
  localparam int unsigned CB_DIV_HIGH = 32 * CW_FLAGS;
  localparam int unsigned CB_SHIFT    = 32 * CW_FLAGS + 18;
  localparam int unsigned CB_RESUME   = 32 * CW_FLAGS + 26;
  localparam int unsigned CB_CIRCULAR = 32 * CW_FLAGS + 28;
  localparam int unsigned CB_CONFIG   = 32 * CW_FLAGS + 29;
  localparam int unsigned CB_EXHAUST  = 32 * CW_FLAGS + 30;
  localparam int unsigned CB_REDUCE   = 32 * CW_FLAGS + 31;

  // Lane offsets 1 to SAVED_LANES are saved, so a restore rebuilds the rest
  // from the tree stage that doubles SAVED_LANES, or from an earlier stage if
  // the save found fewer of them computed.
  localparam int unsigned SAVED_LANES  = 4;
  localparam int unsigned TREE_STAGES  = $clog2(LANES16);
  localparam int unsigned RESUME_STAGE = $clog2(SAVED_LANES);

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_REDUCE,
    ENG_OFFSETS,
    ENG_TREE
  } engine_e;

  // FIELD WRITES
  // A group load writes every marked field in one cycle, with the same effect
  // as cfg writes of those fields in field order.
  logic                      write;
  logic [LOAD_FIELDS-1:0]    field_we;
  word_t [LOAD_FIELDS-1:0]   field_data;

  assign write = cfg_write_i || load_i;

  always_comb begin
    for (int f = 0; f < LOAD_FIELDS; f++) begin
      field_we[f]   = load_i ? load_en_i[f] : (cfg_write_i && cfg_field_i == 5'(f));
      field_data[f] = load_i ? load_data_i[f] : cfg_data_i;
    end
  end

  // CONFIGURATION REGISTERS
  logic                   circular_q;
  word_t                  base_q;
  word_t [DIMS-1:0]       count_q;
  word_t [DIMS-1:0]       last_q;        // count - 1, with a count of 0 taken as 1
  word_t [DIMS-1:0]       stride_q;
  logic [15:0]            length_q;      // B
  word_t                  step_cfg_q;    // L as written
  word_t                  ptr_cfg_q;     // pointer as written
  logic                   configured_q;
  logic [DIMS-1:0]        count_we;
  word_t [DIMS-1:0]       count_data;
  logic [DIMS-1:0]        stride_we;
  word_t [DIMS-1:0]       stride_data;

  assign count_we    = {field_we[F_COUNT2], field_we[F_COUNT1], field_we[F_COUNT0]};
  assign count_data  = {field_data[F_COUNT2], field_data[F_COUNT1], field_data[F_COUNT0]};
  assign stride_we   = {field_we[F_STRIDE2], field_we[F_STRIDE1], field_we[F_STRIDE0]};
  assign stride_data = {field_data[F_STRIDE2], field_data[F_STRIDE1], field_data[F_STRIDE0]};

  // RESTORE FIELDS
  word_t [DIMS-1:0] ctx_count;
  word_t [DIMS-1:0] ctx_stride;
  logic  [15:0]     ctx_length;
  logic             ctx_circular;
  logic             ctx_reducing;    // reduction unfinished at the save
  logic [1:0]       ctx_resume;      // tree stage to resume

  always_comb begin
    for (int d = 0; d < DIMS; d++) begin
      ctx_count[d]  = ctx_data_i[32 * (CW_COUNT0 + 2 * d) +: 32];
      ctx_stride[d] = ctx_data_i[32 * (CW_COUNT0 + 2 * d + 1) +: 32];
    end
    ctx_length     = ctx_data_i[32 * CW_LENGTH +: 16];
    ctx_circular   = ctx_data_i[CB_CIRCULAR];
    ctx_reducing   = ctx_data_i[CB_REDUCE];
    ctx_resume     = ctx_data_i[CB_RESUME +: 2];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear_i) begin
      circular_q   <= 1'b0;
      base_q       <= '0;
      count_q      <= '0;
      last_q       <= '0;
      stride_q     <= '0;
      length_q     <= 16'd1;
      step_cfg_q   <= '0;
      ptr_cfg_q    <= '0;
      configured_q <= 1'b0;
    end else if (ctx_wr_i) begin
      circular_q   <= ctx_circular;
      base_q       <= ctx_data_i[32 * CW_BASE +: 32];
      count_q      <= ctx_count;
      stride_q     <= ctx_stride;
      length_q     <= ctx_length;
      step_cfg_q   <= ctx_data_i[32 * CW_STEP +: 32];
      ptr_cfg_q    <= ctx_data_i[32 * CW_PTR_CFG +: 32];
      configured_q <= ctx_data_i[CB_CONFIG];
      for (int d = 0; d < DIMS; d++) begin
        last_q[d] <= (ctx_count[d] == '0) ? '0 : ctx_count[d] - 32'd1;
      end
    end else if (write) begin
      configured_q <= 1'b1;
      if (field_we[F_MODE]) begin
        circular_q <= field_data[F_MODE][0];
      end
      if (field_we[F_BASE]) begin
        base_q <= field_data[F_BASE];
      end
      if (field_we[F_CLEN]) begin
        length_q <= field_data[F_CLEN][15:0];
      end
      if (field_we[F_CSTEP]) begin
        step_cfg_q <= field_data[F_CSTEP];
      end
      if (field_we[F_CPTR]) begin
        ptr_cfg_q <= field_data[F_CPTR];
      end
      for (int d = 0; d < DIMS; d++) begin
        if (count_we[d]) begin
          count_q[d] <= count_data[d];
          last_q[d]  <= (count_data[d] == '0) ? '0 : count_data[d] - 32'd1;
        end
        if (stride_we[d]) begin
          stride_q[d] <= stride_data[d];
        end
      end
    end
  end

  // CIRCULAR SET-UP ENGINE
  // L and the pointer are reduced below B by compare-and-subtract of B shifted
  // left by 31 down to 0, one shift a cycle. After a write the lane offsets
  // i*L mod B then follow serially, one lane a cycle. After a restore they are
  // rebuilt by a doubling tree instead, where stage s adds offset 2^s to lanes
  // 1 to 2^s and so fills lanes 2^s + 1 to 2^(s+1).
  engine_e                 engine_q;
  logic                    tree_q;       // the reduction ends in the tree
  logic [4:0]              shift_q;
  logic [2:0]              stage_q;
  word_t                   step_rem_q;
  word_t                   ptr_rem_q;
  logic [47:0]             divisor_q;    // B << shift_q
  logic [32:0]             step_diff;
  logic [32:0]             ptr_diff;
  logic                    step_below;   // step_rem_q < divisor_q
  logic                    ptr_below;
  logic                    reduce_end;
  logic [15:0]             step_next;
  logic [15:0]             step_q;       // L mod B
  logic [LANES16-1:0][15:0] offset_q;
  logic [4:0]              lane_q;
  logic [16:0]             offset_sum;
  logic [16:0]             offset_wrap;

  // A circular stream saved in its reduction brings its remainders and divisor
  // along, and the restore resumes the reduction from them.
  logic        restore_reduce;
  logic [4:0]  restore_shift;
  logic [47:0] restore_divisor;
  word_t       restore_step_rem;
  word_t       restore_ptr_rem;

  assign restore_reduce   = ctx_wr_i && ctx_reducing;
  assign restore_shift    = ctx_data_i[CB_SHIFT +: 5];
  assign restore_divisor  = {ctx_data_i[CB_DIV_HIGH +: 16], ctx_data_i[32 * CW_DIVISOR +: 32]};
  assign restore_step_rem = ctx_data_i[32 * CW_STEP_REM +: 32];
  assign restore_ptr_rem  = ctx_data_i[32 * CW_PTR_REM +: 32];

  // A write starts the engine from the written fields. An affine stream needs
  // no set-up, so its write leaves the engine idle and its pointer is taken as
  // written at once.
  logic        setup;
  logic        setup_circular;
  logic [15:0] setup_length;
  word_t       setup_step;
  word_t       setup_ptr;

  assign setup          = write || ctx_wr_i;
  assign setup_circular = field_we[F_MODE] ? field_data[F_MODE][0] : circular_q;
  assign setup_length   = field_we[F_CLEN] ? field_data[F_CLEN][15:0] : length_q;
  assign setup_step     = field_we[F_CSTEP] ? field_data[F_CSTEP] : step_cfg_q;
  assign setup_ptr      = field_we[F_CPTR] ? field_data[F_CPTR] : ptr_cfg_q;

  // The divisor is shifted one place a cycle in a register of its own, and its
  // bits above the remainder only decide the compare, so each step is one 32-bit subtraction.
  always_ff @(posedge clk_i) begin
    if (restore_reduce) begin
      divisor_q <= restore_divisor;
    end else if (write) begin
      divisor_q <= {1'b0, setup_length, 31'd0};
    end else if (engine_q == ENG_REDUCE) begin
      divisor_q <= divisor_q >> 1;
    end
  end

  assign step_diff  = {1'b0, step_rem_q} - {1'b0, divisor_q[31:0]};
  assign ptr_diff   = {1'b0, ptr_rem_q} - {1'b0, divisor_q[31:0]};
  assign step_below = (divisor_q[47:32] != '0) || step_diff[32];
  assign ptr_below  = (divisor_q[47:32] != '0) || ptr_diff[32];
  assign reduce_end = engine_q == ENG_REDUCE && shift_q == '0;
  assign step_next  = step_below ? step_rem_q[15:0] : step_diff[15:0];

  assign offset_sum  = {1'b0, offset_q[lane_q - 5'd1]} + {1'b0, step_q};
  assign offset_wrap = offset_sum - {1'b0, length_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear_i) begin
      engine_q <= ENG_IDLE;
      tree_q   <= 1'b0;
      shift_q  <= '0;
      stage_q  <= '0;
      lane_q   <= '0;
    end else if (ctx_wr_i) begin
      tree_q <= 1'b1;
      if (ctx_reducing) begin
        engine_q <= ENG_REDUCE;
        shift_q  <= restore_shift;
      end else if (ctx_circular) begin
        engine_q <= ENG_TREE;
        stage_q  <= 3'(ctx_resume);
      end else begin
        engine_q <= ENG_IDLE;
      end
    end else if (write) begin
      engine_q <= setup_circular ? ENG_REDUCE : ENG_IDLE;
      tree_q   <= 1'b0;
      shift_q  <= 5'd31;
    end else begin
      unique case (engine_q)
        ENG_REDUCE: begin
          shift_q <= shift_q - 5'd1;
          if (shift_q == '0) begin
            engine_q <= tree_q ? ENG_TREE : ENG_OFFSETS;
            stage_q  <= '0;
            lane_q   <= 5'd1;
          end
        end
        ENG_OFFSETS: begin
          lane_q <= lane_q + 5'd1;
          if (lane_q == 5'(LANES16 - 1)) begin
            engine_q <= ENG_IDLE;
          end
        end
        ENG_TREE: begin
          stage_q <= stage_q + 3'd1;
          if (stage_q == 3'(TREE_STAGES - 1)) begin
            engine_q <= ENG_IDLE;
          end
        end
        default: begin
          engine_q <= ENG_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (restore_reduce) begin
      step_rem_q <= restore_step_rem;
      ptr_rem_q  <= restore_ptr_rem;
    end else if (write) begin
      step_rem_q <= setup_step;
      ptr_rem_q  <= setup_ptr;
    end else if (engine_q == ENG_REDUCE) begin
      if (!step_below) begin
        step_rem_q <= step_diff[31:0];
      end
      if (!ptr_below) begin
        ptr_rem_q <= ptr_diff[31:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear_i) begin
      step_q <= '0;
    end else if (ctx_wr_i) begin
      step_q <= ctx_data_i[32 * CW_OFFSETS +: 16];
    end else if (reduce_end) begin
      step_q <= step_next;
    end
  end

  // DOUBLING TREE
  // Adder j serves lane j + 2^s in stage s, so 15 adders cover every stage.
  logic [15:0]                tree_addend;
  logic [LANES16/2-1:1][15:0] tree_result;

  always_comb begin
    unique case (stage_q)
      3'd0:    tree_addend = offset_q[1];
      3'd1:    tree_addend = offset_q[2];
      3'd2:    tree_addend = offset_q[4];
      3'd3:    tree_addend = offset_q[8];
      default: tree_addend = offset_q[16];
    endcase
  end

  for (genvar j = 1; j < LANES16 / 2; j++) begin : g_tree
    logic [16:0] sum;
    logic [16:0] wrap;

    assign sum            = {1'b0, offset_q[j]} + {1'b0, tree_addend};
    assign wrap           = sum - {1'b0, length_q};
    assign tree_result[j] = wrap[16] ? sum[15:0] : wrap[15:0];
  end

  // LANE OFFSETS
  always_ff @(posedge clk_i) begin
    if (ctx_wr_i) begin
      offset_q[0] <= '0;
      for (int i = 1; i <= SAVED_LANES; i++) begin
        offset_q[i] <= ctx_data_i[32 * CW_OFFSETS + 16 * (i - 1) +: 16];
      end
    end else if (reduce_end) begin
      offset_q[0] <= '0;
      offset_q[1] <= step_next;
    end else if (engine_q == ENG_OFFSETS) begin
      offset_q[lane_q] <= offset_wrap[16] ? offset_sum[15:0] : offset_wrap[15:0];
    end else if (engine_q == ENG_TREE) begin
      for (int s = 0; s < TREE_STAGES; s++) begin
        for (int j = 1; j <= (1 << s) && j + (1 << s) < LANES16; j++) begin
          if (stage_q == 3'(s)) begin
            offset_q[j + (1 << s)] <= tree_result[j];
          end
        end
      end
    end
  end

  assign busy_o = circular_q && (engine_q != ENG_IDLE);

  // CIRCULAR POINTER
  logic [15:0] ptr_q;
  logic [16:0] ptr_sum;
  logic [16:0] ptr_wrap;
  logic        circular_use;

  assign circular_use = use_i && circular_q && !setup;
  assign ptr_sum      = {1'b0, ptr_q} + {1'b0, step_q};
  assign ptr_wrap     = ptr_sum - {1'b0, length_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear_i) begin
      ptr_q <= '0;
    end else if (ctx_wr_i) begin
      ptr_q <= ctx_data_i[CB_PTR +: 16];
    end else if (write) begin
      ptr_q <= setup_ptr[15:0];
    end else if (reduce_end) begin
      ptr_q <= ptr_below ? ptr_rem_q[15:0] : ptr_diff[15:0];
    end else if (circular_use) begin
      ptr_q <= ptr_wrap[16] ? ptr_sum[15:0] : ptr_wrap[15:0];
    end
  end

  // AFFINE WALK
  // start1 is the address of the current dimension-0 run and start2 that of
  // the current dimension-1 plane, so every step is a single add.
  word_t [DIMS-1:0] index_q;
  vmaddr_t          addr_q;
  vmaddr_t          start1_q;
  vmaddr_t          start2_q;
  logic             exhausted_q;
  logic             affine_use;
  vmaddr_t          base_next;
  vmaddr_t          run_next;
  vmaddr_t          plane_next;
  vmaddr_t          ctx_base;

  assign affine_use = use_i && !circular_q && !setup;
  assign ctx_base   = ctx_data_i[32 * CW_BASE +: VM_ADDR_W];
  assign base_next  = field_we[F_BASE] ? field_data[F_BASE][VM_ADDR_W-1:0] : base_q[VM_ADDR_W-1:0];
  assign run_next   = start1_q + stride_q[1][VM_ADDR_W-1:0];
  assign plane_next = start2_q + stride_q[2][VM_ADDR_W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear_i) begin
      index_q     <= '0;
      exhausted_q <= 1'b0;
    end else if (ctx_wr_i) begin
      for (int d = 0; d < DIMS; d++) begin
        index_q[d] <= ctx_circular ? '0 : ctx_data_i[32 * (CW_INDEX0 + d) +: 32];
      end
      exhausted_q <= !ctx_circular && ctx_data_i[CB_EXHAUST];
    end else if (write) begin
      index_q     <= '0;
      exhausted_q <= 1'b0;
    end else if (affine_use) begin
      if (index_q[0] != last_q[0]) begin
        index_q[0] <= index_q[0] + 32'd1;
      end else if (index_q[1] != last_q[1]) begin
        index_q[0] <= '0;
        index_q[1] <= index_q[1] + 32'd1;
      end else if (index_q[2] != last_q[2]) begin
        index_q[0] <= '0;
        index_q[1] <= '0;
        index_q[2] <= index_q[2] + 32'd1;
      end else begin
        index_q     <= '0;
        exhausted_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctx_clear_i) begin
      addr_q   <= '0;
      start1_q <= '0;
      start2_q <= '0;
    end else if (ctx_wr_i && ctx_circular) begin
      addr_q   <= ctx_base;
      start1_q <= ctx_base;
      start2_q <= ctx_base;
    end else if (ctx_wr_i) begin
      addr_q   <= ctx_data_i[32 * CW_ADDR +: VM_ADDR_W];
      start1_q <= ctx_data_i[32 * CW_RUN +: VM_ADDR_W];
      start2_q <= ctx_data_i[CB_PLANE +: VM_ADDR_W];
    end else if (write) begin
      addr_q   <= base_next;
      start1_q <= base_next;
      start2_q <= base_next;
    end else if (affine_use) begin
      if (index_q[0] != last_q[0]) begin
        addr_q <= addr_q + stride_q[0][VM_ADDR_W-1:0];
      end else if (index_q[1] != last_q[1]) begin
        addr_q   <= run_next;
        start1_q <= run_next;
      end else if (index_q[2] != last_q[2]) begin
        addr_q   <= plane_next;
        start1_q <= plane_next;
        start2_q <= plane_next;
      end else begin
        addr_q   <= base_q[VM_ADDR_W-1:0];
        start1_q <= base_q[VM_ADDR_W-1:0];
        start2_q <= base_q[VM_ADDR_W-1:0];
      end
    end
  end

  // RESPONSE
  vmaddr_t circular_addr;

  assign circular_addr = base_q[VM_ADDR_W-1:0] + {1'b0, ptr_q, 1'b0};

  always_comb begin
    if (!circular_q) begin
      addr_o = addr_q;
    end else if (per_lane_i) begin
      addr_o = base_q[VM_ADDR_W-1:0];
    end else begin
      addr_o = circular_addr;
    end
  end

  for (genvar i = 0; i < LANES16; i++) begin : g_lane
    logic [16:0] sum;
    logic [16:0] wrap;

    assign sum  = {1'b0, ptr_q} + {1'b0, offset_q[i]};
    assign wrap = sum - {1'b0, length_q};
    assign lane_elem_o[i] = wrap[16] ? sum[15:0] : wrap[15:0];
  end

  assign running_o = configured_q && (circular_q || !exhausted_q);

  // SAVE
  // The tree can resume at stage r once lane offsets 1 to 2^r are computed.
  logic       reducing;
  logic [1:0] resume_stage;

  assign reducing = engine_q == ENG_REDUCE;

  always_comb begin
    resume_stage = '0;
    for (int r = 1; r <= RESUME_STAGE; r++) begin
      if (engine_q == ENG_IDLE
          || (engine_q == ENG_OFFSETS && lane_q > 5'(1 << r))
          || (engine_q == ENG_TREE && stage_q >= 3'(r))) begin
        resume_stage = 2'(r);
      end
    end
  end

  always_comb begin
    ctx_state_o = '0;
    ctx_state_o[32 * CW_BASE +: 32] = base_q;
    for (int d = 0; d < DIMS; d++) begin
      ctx_state_o[32 * (CW_COUNT0 + 2 * d) +: 32]     = count_q[d];
      ctx_state_o[32 * (CW_COUNT0 + 2 * d + 1) +: 32] = stride_q[d];
    end
    ctx_state_o[32 * CW_STEP +: 32]    = step_cfg_q;
    ctx_state_o[32 * CW_PTR_CFG +: 32] = ptr_cfg_q;
    ctx_state_o[32 * CW_LENGTH +: 16]  = length_q;
    ctx_state_o[CB_PTR +: 16]          = ptr_q;
    ctx_state_o[CB_RESUME +: 2]        = resume_stage;
    ctx_state_o[CB_CIRCULAR]           = circular_q;
    ctx_state_o[CB_CONFIG]             = configured_q;
    ctx_state_o[CB_EXHAUST]            = exhausted_q;
    ctx_state_o[CB_REDUCE]             = reducing;
    ctx_state_o[CB_SHIFT +: 5]         = shift_q;
    if (circular_q) begin
      ctx_state_o[CB_DIV_HIGH +: 16]         = divisor_q[47:32];
      ctx_state_o[32 * CW_DIVISOR +: 32]     = divisor_q[31:0];
      ctx_state_o[32 * CW_STEP_REM +: 32]    = step_rem_q;
      ctx_state_o[32 * CW_PTR_REM +: 32]     = ptr_rem_q;
      ctx_state_o[32 * CW_OFFSETS +: 16]     = step_q;
      for (int i = 2; i <= SAVED_LANES; i++) begin
        ctx_state_o[32 * CW_OFFSETS + 16 * (i - 1) +: 16] = offset_q[i];
      end
    end else begin
      ctx_state_o[CB_PLANE +: VM_ADDR_W] = start2_q;
      for (int d = 0; d < DIMS; d++) begin
        ctx_state_o[32 * (CW_INDEX0 + d) +: 32] = index_q[d];
      end
      ctx_state_o[32 * CW_ADDR +: VM_ADDR_W] = addr_q;
      ctx_state_o[32 * CW_RUN +: VM_ADDR_W]  = start1_q;
    end
  end

  // READ BACK
  always_comb begin
    rd_data_o = '0;
    unique case (rd_field_i)
      CFG_AGU_MODE:    rd_data_o[0]      = circular_q;
      CFG_AGU_BASE:    rd_data_o         = base_q;
      CFG_AGU_COUNT0:  rd_data_o         = count_q[0];
      CFG_AGU_STRIDE0: rd_data_o         = stride_q[0];
      CFG_AGU_COUNT1:  rd_data_o         = count_q[1];
      CFG_AGU_STRIDE1: rd_data_o         = stride_q[1];
      CFG_AGU_COUNT2:  rd_data_o         = count_q[2];
      CFG_AGU_STRIDE2: rd_data_o         = stride_q[2];
      CFG_AGU_CLEN:    rd_data_o[15:0]   = length_q;
      CFG_AGU_CSTEP:   rd_data_o         = step_cfg_q;
      CFG_AGU_CPTR:    rd_data_o         = circular_q ? 32'(ptr_q) : ptr_cfg_q;
      CFG_AGU_ADDR:    rd_data_o[VM_ADDR_W-1:0] = circular_q ? circular_addr : addr_q;
      default:         rd_data_o         = '0;
    endcase
  end

endmodule
