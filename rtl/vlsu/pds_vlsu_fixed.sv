// Fixed-latency path of the LS slot: vld, vst, vld.s, vst.s and scalar loads and stores.
module pds_vlsu_fixed
  import pds_pkg::*;
#(
  parameter int unsigned NCOLS   = VM_BANKS * VM_COLS,
  parameter int unsigned COL_IDX = $clog2(NCOLS)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // register-read cycle (c+1)
  /* verilator lint_off UNUSEDSIGNAL */ // the op carries fields this path has no use for
  input  vop_t                            op_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  word_t                           rs_i,
  input  word_t                           rt_i,
  input  vreg_t                           store_vec_i,
  input  pmask_t                          mask_i,
  input  vmaddr_t                         agu_addr_i,

  // bank columns
  output logic [NCOLS-1:0]                col_use_o,
  output logic [NCOLS-1:0]                col_we_o,
  output logic [NCOLS-1:0][VM_ROW_W-1:0]  col_row_o,
  output logic [NCOLS-1:0][VM_COL_W-1:0]  col_wdata_o,
  input  logic [NCOLS-1:0][VM_COL_W-1:0]  col_rdata_i,

  // sb in flight: issue hole and the element held from its read to its write-back
  output logic                            issue_hold_o,
  output logic                            hold_o,
  output logic [NCOLS-1:0]                hold_cols_o,
  output logic [VM_ROW_W-1:0]             hold_row_o,

  // store trace (c+2)
  output logic                            trace_store_o,
  output tag_t                            trace_tag_o,
  output vmaddr_t                         trace_addr_o,
  output logic [VBYTES-1:0][7:0]          trace_data_o,
  output logic [VBYTES-1:0]               trace_be_o,

  // load results (c+5)
  output logic                            vrf_we_o,
  output ridx_t                           vrf_addr_o,
  output vreg_t                           vrf_data_o,
  output pmask_t                          vrf_lane_en_o,
  output tag_t                            vrf_tag_o,
  output logic                            sreg_we_o,
  output ridx_t                           sreg_addr_o,
  output word_t                           sreg_data_o,
  output tag_t                            sreg_tag_o
);

  localparam int unsigned VBYTES_IDX = $clog2(VBYTES);

  typedef enum logic [2:0] {
    SIZE_VEC  = 3'd0,
    SIZE_BYTE = 3'd1,
    SIZE_HALF = 3'd2,
    SIZE_WORD = 3'd3
  } size_e;

  typedef struct packed {
    logic                  valid;
    logic                  store;
    logic                  merge;     // sb
    logic                  signext;
    size_e                 size;
    vmaddr_t               addr;
    pmask_t                lanes;
    ridx_t                 vd;
    tag_t                  tag;
  } stage_t;

  // DECODE (c+1)
  logic   is_vload;
  logic   is_vstore;
  logic   is_sload;
  logic   is_sstore;
  logic   use_agu;
  size_e  size_rr;
  logic   signext_rr;

  always_comb begin
    is_vload   = op_i.valid && (op_i.op == LS_VLD || op_i.op == LS_VLDS);
    is_vstore  = op_i.valid && (op_i.op == LS_VST || op_i.op == LS_VSTS);
    is_sload   = op_i.valid && (op_i.op >= LS_LB && op_i.op <= LS_LW);
    is_sstore  = op_i.valid && (op_i.op >= LS_SB && op_i.op <= LS_SW);
    use_agu    = (op_i.op == LS_VLDS || op_i.op == LS_VSTS);
    signext_rr = (op_i.op == LS_LB || op_i.op == LS_LH);

    unique case (op_i.op)
      LS_LB, LS_LBU, LS_SB: size_rr = SIZE_BYTE;
      LS_LH, LS_LHU, LS_SH: size_rr = SIZE_HALF;
      LS_LW, LS_SW:         size_rr = SIZE_WORD;
      default:              size_rr = SIZE_VEC;
    endcase
  end

  // ADDRESS AND STORE DATA (c+1)
  vmaddr_t            addr_sum;
  stage_t             rr;
  vreg_t              data_rr;

  assign addr_sum = use_agu ? agu_addr_i : vmaddr_t'(rs_i + op_i.imm);

  always_comb begin
    rr         = '0;
    rr.valid   = is_vload || is_vstore || is_sload || is_sstore;
    rr.store   = is_vstore || is_sstore;
    rr.merge   = is_sstore && size_rr == SIZE_BYTE;
    rr.signext = signext_rr;
    rr.size    = size_rr;
    rr.vd      = op_i.vd;
    rr.tag     = op_i.tag;
    rr.addr    = addr_sum;
    data_rr    = store_vec_i;

    // Element addresses ignore the bits below their size. A byte keeps bit 0
    // as its byte select and uses the column of its halfword.
    unique case (size_rr)
      SIZE_WORD: rr.addr[1:0] = 2'b00;
      SIZE_VEC, SIZE_HALF: rr.addr[0] = 1'b0;
      default: ;
    endcase

    if (size_rr == SIZE_VEC) begin
      rr.lanes = mask_i;
    end else begin
      rr.lanes[0] = mask_i[0];
      rr.lanes[1] = mask_i[0] && size_rr == SIZE_WORD;
      data_rr     = '0;
      data_rr[XLEN-1:0] = (size_rr == SIZE_BYTE) ? {16'b0, rt_i[7:0], rt_i[7:0]} : rt_i;
    end
  end


  // COLUMNS OF THE ACCESS (c+1)
  // The column map is worked out a cycle ahead and registered, because the
  // arbiter hangs every other client's grant on the fixed path's columns.
  localparam int unsigned LANE_IDX = COL_IDX - 1;

  logic [COL_IDX-1:0]                  rr_start;
  logic [VM_ROW_W-1:0]                 rr_row;
  logic [NCOLS-1:0]                    rr_use;
  logic [NCOLS-1:0][VM_ROW_W-1:0]      rr_col_row;
  logic [NCOLS-1:0][LANE_IDX-1:0]      rr_col_lane;

  assign rr_start = rr.addr[COL_IDX:1];
  assign rr_row   = rr.addr[VM_ADDR_W-1:COL_IDX+1];

  // Column k holds lane (k - start) mod 64 of the window. Columns below the
  // start belong to the next row, because the window wrapped past bank 15.
  always_comb begin
    for (int k = 0; k < NCOLS; k++) begin
      logic [COL_IDX-1:0] offset;
      offset         = COL_IDX'(k) - rr_start;
      rr_use[k]      = rr.valid && !offset[COL_IDX-1] && rr.lanes[offset[LANE_IDX-1:0]];
      rr_col_row[k]  = (COL_IDX'(k) < rr_start) ? rr_row + VM_ROW_W'(1) : rr_row;
      rr_col_lane[k] = offset[LANE_IDX-1:0];
    end
  end

  // ACCESS STAGE (c+2)
  stage_t                          acc_q;
  vreg_t                           acc_data_q;
  logic [NCOLS-1:0]                acc_use_q;
  logic [NCOLS-1:0][VM_ROW_W-1:0]  acc_col_row_q;
  logic [NCOLS-1:0][LANE_IDX-1:0]  acc_col_lane_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_q     <= '0;
      acc_use_q <= '0;
    end else begin
      acc_q     <= rr;
      acc_use_q <= rr_use;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rr.valid) begin
      acc_col_row_q  <= rr_col_row;
      acc_col_lane_q <= rr_col_lane;
    end
    if (rr.valid && rr.store) begin
      acc_data_q <= data_rr;
    end
  end

  logic [NCOLS-1:0][VM_COL_W-1:0]  acc_col_wdata;

  always_comb begin
    for (int k = 0; k < NCOLS; k++) begin
      acc_col_wdata[k] = acc_data_q[acc_col_lane_q[k]*VM_COL_W +: VM_COL_W];
    end
  end

  // STORE TRACE
  always_comb begin
    trace_store_o = rst_ni && acc_q.valid && acc_q.store;
    trace_tag_o   = acc_q.tag;
    trace_addr_o  = acc_q.addr;
    trace_data_o  = acc_data_q;
    for (int i = 0; i < LANES16; i++) begin
      trace_be_o[2*i]   = acc_q.lanes[i];
      trace_be_o[2*i+1] = acc_q.lanes[i];
    end

    if (acc_q.merge) begin
      trace_addr_o[0] = 1'b0;
      trace_be_o      = '0;
      trace_be_o[VBYTES_IDX'(acc_q.addr[0])] = acc_q.lanes[0];
    end
  end

  // MACRO STAGE (c+3)
  // The bank request registers present the access to the columns.
  stage_t     mac_q;
  logic [7:0] mac_byte_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mac_q <= '0;
    end else begin
      mac_q <= acc_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mac_byte_q <= acc_data_q[7:0];
  end

  // READ STAGE (c+4)
  stage_t              rd_q;
  logic [7:0]          rd_byte_q;
  vreg_t               rd_data;
  logic [VM_COL_W-1:0] merge_col;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_q <= '0;
    end else begin
      rd_q <= mac_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_byte_q <= mac_byte_q;
  end

  always_comb begin
    for (int i = 0; i < LANES16; i++) begin
      rd_data[i*VM_COL_W +: VM_COL_W] = col_rdata_i[COL_IDX'(i) + rd_q.addr[COL_IDX:1]];
    end

    merge_col = rd_data[VM_COL_W-1:0];
    if (rd_q.addr[0]) begin
      merge_col[15:8] = rd_byte_q;
    end else begin
      merge_col[7:0]  = rd_byte_q;
    end
  end

  // WRITE-BACK STAGE (c+5)
  // Load results leave here, and an sb writes its merged element back.
  /* verilator lint_off UNUSEDSIGNAL */ // the store flags are always clear here
  stage_t              wb_q;
  /* verilator lint_on UNUSEDSIGNAL */
  vreg_t               wb_data_q;
  logic                sb_wb_q;
  logic [VM_COL_W-1:0] sb_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_q    <= '0;
      sb_wb_q <= 1'b0;
    end else begin
      wb_q <= rd_q;
      wb_q.valid <= rd_q.valid && !rd_q.store;
      sb_wb_q    <= rd_q.valid && rd_q.merge && rd_q.lanes[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_q.valid && !rd_q.store) begin
      wb_data_q <= rd_data;
    end
    if (rd_q.valid && rd_q.merge) begin
      sb_data_q <= merge_col;
    end
  end

  // SB HOLD
  // The write-back in c+5 never meets an access of a later bundle, because
  // decode holds issue in c+1 for the sb and in c+2 and c+3 for this path.
  // Between the read and the write-back the element is held against client
  // and scheduler writes, which would otherwise be lost under the merge.
  logic [COL_IDX-1:0] hold_col;

  always_comb begin
    issue_hold_o = (acc_q.valid && acc_q.merge) || (mac_q.valid && mac_q.merge);

    hold_o      = (mac_q.valid && mac_q.merge && mac_q.lanes[0]) || (rd_q.valid && rd_q.merge && rd_q.lanes[0]);
    hold_col    = (mac_q.valid && mac_q.merge) ? mac_q.addr[COL_IDX:1] : rd_q.addr[COL_IDX:1];
    hold_row_o  = (mac_q.valid && mac_q.merge) ? mac_q.addr[VM_ADDR_W-1:COL_IDX+1] : rd_q.addr[VM_ADDR_W-1:COL_IDX+1];
    hold_cols_o = '0;
    hold_cols_o[hold_col] = 1'b1;
  end

  // BANK REQUESTS
  // The access stage still holds its op in the reset cycle, so the column
  // requests are gated by the reset, and the store is never written.
  logic [NCOLS-1:0] sb_cols;

  always_comb begin
    sb_cols = '0;
    sb_cols[wb_q.addr[COL_IDX:1]] = sb_wb_q;

    for (int k = 0; k < NCOLS; k++) begin
      col_use_o[k]   = rst_ni && (acc_use_q[k] || sb_cols[k]);
      col_we_o[k]    = sb_cols[k] || (acc_q.store && !acc_q.merge);
      col_row_o[k]   = sb_cols[k] ? wb_q.addr[VM_ADDR_W-1:COL_IDX+1] : acc_col_row_q[k];
      col_wdata_o[k] = sb_cols[k] ? sb_data_q : acc_col_wdata[k];
    end
  end

  logic [VM_COL_W-1:0] wb_half;
  logic [7:0]          wb_byte;

  assign wb_half = wb_data_q[VM_COL_W-1:0];
  assign wb_byte = wb_q.addr[0] ? wb_half[15:8] : wb_half[7:0];

  always_comb begin
    vrf_we_o      = wb_q.valid && wb_q.size == SIZE_VEC;
    vrf_addr_o    = wb_q.vd;
    vrf_data_o    = wb_data_q;
    vrf_lane_en_o = wb_q.lanes;
    vrf_tag_o     = wb_q.tag;

    sreg_we_o   = wb_q.valid && wb_q.size != SIZE_VEC && wb_q.lanes[0];
    sreg_addr_o = wb_q.vd;
    sreg_tag_o  = wb_q.tag;
    unique case (wb_q.size)
      SIZE_BYTE: sreg_data_o = wb_q.signext ? {{24{wb_byte[7]}}, wb_byte} : {24'b0, wb_byte};
      SIZE_HALF: sreg_data_o = wb_q.signext ? {{16{wb_half[15]}}, wb_half} : {16'b0, wb_half};
      default:   sreg_data_o = wb_data_q[XLEN-1:0];
    endcase
  end

endmodule
