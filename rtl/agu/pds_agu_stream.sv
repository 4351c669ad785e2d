// One address stream: affine of up to three dimensions, or circular with per-lane offsets.
module pds_agu_stream
  import pds_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // CONFIGURATION
  input  logic                       cfg_write_i,
  input  logic [4:0]                 cfg_field_i,
  input  word_t                      cfg_data_i,
  input  logic [4:0]                 rd_field_i,
  output word_t                      rd_data_o,

  // USE
  input  logic                       use_i,
  input  logic                       per_lane_i,
  output vmaddr_t                    addr_o,
  output logic [LANES16-1:0][15:0]   lane_elem_o,

  // STATUS
  output logic                       busy_o,
  output logic                       running_o
);

  localparam int unsigned DIMS = 3;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_REDUCE,
    ENG_OFFSETS
  } engine_e;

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
  word_t                  count_last;

  assign count_last = (cfg_data_i == '0) ? '0 : cfg_data_i - 32'd1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      circular_q   <= 1'b0;
      base_q       <= '0;
      count_q      <= '0;
      stride_q     <= '0;
      length_q     <= 16'd1;
      step_cfg_q   <= '0;
      ptr_cfg_q    <= '0;
      configured_q <= 1'b0;
    end else if (cfg_write_i) begin
      configured_q <= 1'b1;
      unique case (cfg_field_i)
        CFG_AGU_MODE:    circular_q <= cfg_data_i[0];
        CFG_AGU_BASE:    base_q     <= cfg_data_i;
        CFG_AGU_CLEN:    length_q   <= cfg_data_i[15:0];
        CFG_AGU_CSTEP:   step_cfg_q <= cfg_data_i;
        CFG_AGU_CPTR:    ptr_cfg_q  <= cfg_data_i;
        CFG_AGU_COUNT0:  count_q[0] <= cfg_data_i;
        CFG_AGU_COUNT1:  count_q[1] <= cfg_data_i;
        CFG_AGU_COUNT2:  count_q[2] <= cfg_data_i;
        CFG_AGU_STRIDE0: stride_q[0] <= cfg_data_i;
        CFG_AGU_STRIDE1: stride_q[1] <= cfg_data_i;
        CFG_AGU_STRIDE2: stride_q[2] <= cfg_data_i;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (cfg_write_i) begin
      if (cfg_field_i == CFG_AGU_COUNT0) begin
        last_q[0] <= count_last;
      end
      if (cfg_field_i == CFG_AGU_COUNT1) begin
        last_q[1] <= count_last;
      end
      if (cfg_field_i == CFG_AGU_COUNT2) begin
        last_q[2] <= count_last;
      end
    end
  end

  // CIRCULAR SET-UP ENGINE
  // L and the pointer are reduced below B by compare-and-subtract of B shifted
  // left by 31 down to 0, one shift a cycle. The lane offsets i*L mod B then
  // follow, one lane a cycle.
  engine_e                 engine_q;
  logic [4:0]              shift_q;
  word_t                   step_rem_q;
  word_t                   ptr_rem_q;
  logic [47:0]             divisor_q;    // B << shift_q
  logic [32:0]             step_diff;
  logic [32:0]             ptr_diff;
  logic                    step_below;   // step_rem_q < divisor_q
  logic                    ptr_below;
  logic [15:0]             step_q;       // L mod B
  logic [LANES16-1:0][15:0] offset_q;
  logic [4:0]              lane_q;
  logic [16:0]             offset_sum;
  logic [16:0]             offset_wrap;

  // The divisor is shifted one place a cycle in a register of its own, and its
  // bits above the remainder only decide the compare, so each step is one 32-bit subtraction.
  always_ff @(posedge clk_i) begin
    if (cfg_write_i) begin
      divisor_q <= {1'b0, (cfg_field_i == CFG_AGU_CLEN) ? cfg_data_i[15:0] : length_q, 31'd0};
    end else if (engine_q == ENG_REDUCE) begin
      divisor_q <= divisor_q >> 1;
    end
  end

  assign step_diff  = {1'b0, step_rem_q} - {1'b0, divisor_q[31:0]};
  assign ptr_diff   = {1'b0, ptr_rem_q} - {1'b0, divisor_q[31:0]};
  assign step_below = (divisor_q[47:32] != '0) || step_diff[32];
  assign ptr_below  = (divisor_q[47:32] != '0) || ptr_diff[32];

  assign offset_sum  = {1'b0, offset_q[lane_q - 5'd1]} + {1'b0, step_q};
  assign offset_wrap = offset_sum - {1'b0, length_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      engine_q <= ENG_IDLE;
      shift_q  <= '0;
      lane_q   <= '0;
    end else if (cfg_write_i) begin
      engine_q <= ENG_REDUCE;
      shift_q  <= 5'd31;
    end else begin
      unique case (engine_q)
        ENG_REDUCE: begin
          shift_q <= shift_q - 5'd1;
          if (shift_q == '0) begin
            engine_q <= ENG_OFFSETS;
            lane_q   <= 5'd1;
          end
        end
        ENG_OFFSETS: begin
          lane_q <= lane_q + 5'd1;
          if (lane_q == 5'(LANES16 - 1)) begin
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
    if (cfg_write_i) begin
      step_rem_q <= (cfg_field_i == CFG_AGU_CSTEP) ? cfg_data_i : step_cfg_q;
      ptr_rem_q  <= (cfg_field_i == CFG_AGU_CPTR) ? cfg_data_i : ptr_cfg_q;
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
    if (engine_q == ENG_REDUCE && shift_q == '0) begin
      step_q      <= step_below ? step_rem_q[15:0] : step_diff[15:0];
      offset_q[0] <= '0;
    end else if (engine_q == ENG_OFFSETS) begin
      offset_q[lane_q] <= offset_wrap[16] ? offset_sum[15:0] : offset_wrap[15:0];
    end
  end

  assign busy_o = circular_q && (engine_q != ENG_IDLE);

  // CIRCULAR POINTER
  logic [15:0] ptr_q;
  logic [16:0] ptr_sum;
  logic [16:0] ptr_wrap;
  logic        circular_use;

  assign circular_use = use_i && circular_q && !cfg_write_i;
  assign ptr_sum      = {1'b0, ptr_q} + {1'b0, step_q};
  assign ptr_wrap     = ptr_sum - {1'b0, length_q};

  always_ff @(posedge clk_i) begin
    if (engine_q == ENG_REDUCE && shift_q == '0) begin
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

  assign affine_use = use_i && !circular_q && !cfg_write_i;
  assign base_next  = (cfg_field_i == CFG_AGU_BASE) ? cfg_data_i[VM_ADDR_W-1:0] : base_q[VM_ADDR_W-1:0];
  assign run_next   = start1_q + stride_q[1][VM_ADDR_W-1:0];
  assign plane_next = start2_q + stride_q[2][VM_ADDR_W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      index_q     <= '0;
      exhausted_q <= 1'b0;
    end else if (cfg_write_i) begin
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
    if (cfg_write_i) begin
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
      CFG_AGU_CPTR:    rd_data_o[15:0]   = ptr_q;
      CFG_AGU_ADDR:    rd_data_o[VM_ADDR_W-1:0] = circular_q ? circular_addr : addr_q;
      default:         rd_data_o         = '0;
    endcase
  end

endmodule
