// Plain-port shell of pds_csr, the unit's own top for lint, elaboration and unit synthesis.
module pds_csr_wrap
  import pds_pkg::*;
  import pds_csr_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // CONFIGURATION
  input  logic                   cfg_wr_en_i,
  input  logic [4:0]             cfg_wr_group_i,
  input  logic [4:0]             cfg_wr_field_i,
  input  word_t                  cfg_wr_data_i,
  input  tag_t                   cfg_wr_tag_i,
  input  logic [4:0]             cfg_rd_group_i,
  input  logic [4:0]             cfg_rd_field_i,
  output word_t                  cfg_rd_data_o,

  input  logic                   resume_i,

  // MEMORY
  output logic                   mem_req_o,
  input  logic                   mem_gnt_i,
  output vmaddr_t                mem_addr_o,
  input  logic                   mem_rvalid_i,
  input  logic [MEM_W-1:0]       mem_rdata_i,

  // JACC ROWS
  output logic                   jrow_valid_o,
  input  logic                   jrow_ready_i,
  output logic [JROW_W-1:0]      jrow_row_o,
  output logic                   jrow_block_end_o,

  // QUEUES
  input  logic                   idx_pop_i,
  output logic                   idx_ready_o,
  output logic [QCOUNT_W-1:0]    idx_count_o,
  output logic [LANES-1:0][15:0] idx_lanes_o,
  output logic [CNT_W-1:0]       idx_lane_count_o,
  input  logic                   val_pop_i,
  output logic                   val_ready_o,
  output logic [QCOUNT_W-1:0]    val_count_o,
  output logic [LANES-1:0][15:0] val_lanes_o,
  output logic [LANES-1:0]       val_mask_o,
  output logic [CNT_W-1:0]       val_lane_count_o,
  input  logic                   row_pop_i,
  output logic                   row_ready_o,
  output logic [QCOUNT_W-1:0]    row_count_o,
  output logic [LANES-1:0][15:0] row_lanes_o,
  output logic [LANES-1:0]       row_mask_o,
  output word_t                  row_result_o,

  // STATUS
  output logic                   running_o,
  output logic                   irq_error_o
);

  pds_cfg_if                         cfg ();
  pds_vmport_if #(.DATA_W(MEM_W))    mem ();
  pds_jrow_if                        jrow ();

  assign cfg.wr_en    = cfg_wr_en_i;
  assign cfg.wr_group = cfg_wr_group_i;
  assign cfg.wr_field = cfg_wr_field_i;
  assign cfg.wr_data  = cfg_wr_data_i;
  assign cfg.wr_tag   = cfg_wr_tag_i;
  assign cfg.rd_group = cfg_rd_group_i;
  assign cfg.rd_field = cfg_rd_field_i;
  assign cfg_rd_data_o = cfg.rd_data;

  assign mem_req_o  = mem.req;
  assign mem.gnt    = mem_gnt_i;
  assign mem_addr_o = mem.addr;
  assign mem.rvalid = mem_rvalid_i;
  assign mem.rdata  = mem_rdata_i;

  assign jrow_valid_o     = jrow.valid;
  assign jrow.ready       = jrow_ready_i;
  assign jrow_row_o       = jrow.row;
  assign jrow_block_end_o = jrow.block_end;

  pds_csr u_csr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg              (cfg),
    .mem              (mem),
    .jrow             (jrow),
    .resume_i         (resume_i),
    .idx_pop_i        (idx_pop_i),
    .idx_ready_o      (idx_ready_o),
    .idx_count_o      (idx_count_o),
    .idx_lanes_o      (idx_lanes_o),
    .idx_lane_count_o (idx_lane_count_o),
    .val_pop_i        (val_pop_i),
    .val_ready_o      (val_ready_o),
    .val_count_o      (val_count_o),
    .val_lanes_o      (val_lanes_o),
    .val_mask_o       (val_mask_o),
    .val_lane_count_o (val_lane_count_o),
    .row_pop_i        (row_pop_i),
    .row_ready_o      (row_ready_o),
    .row_count_o      (row_count_o),
    .row_lanes_o      (row_lanes_o),
    .row_mask_o       (row_mask_o),
    .row_result_o     (row_result_o),
    .running_o        (running_o),
    .irq_error_o      (irq_error_o)
  );

  // A read port never writes.
  logic unused;
  assign unused = ^{mem.we, mem.wdata, mem.wstrb};

endmodule
