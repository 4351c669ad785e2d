// Push check of one descriptor: format, queue space, stopped channel and window ownership.
module pds_dma_own
  import pds_pkg::*;
(
  // CANDIDATE
  input  logic [1:0]                        channel_i,
  input  word_t                             axi_addr_i,
  input  word_t                             vm_addr_i,
  input  word_t                             row_len_i,
  input  word_t                             rows_i,
  input  word_t                             axi_pitch_i,
  input  word_t                             vm_pitch_i,
  input  logic [VM_ADDR_W:0]                base_end_i,      // vm_addr + row_len
  input  word_t                             span_i,          // (rows - 1) * vm_pitch

  // ACCEPTED WINDOWS
  input  logic [2*DMA_CHANNELS-1:0]         slot_valid_i,
  input  vmaddr_t [2*DMA_CHANNELS-1:0]      slot_lo_i,
  input  logic [2*DMA_CHANNELS-1:0][VM_ADDR_W:0] slot_end_i,
  input  logic [DMA_CHANNELS-1:0][1:0]      count_i,
  input  logic [DMA_CHANNELS-1:0]           stopped_i,

  // A descriptor accepted earlier in the same cycle
  input  logic                              extra_valid_i,
  input  logic [1:0]                        extra_channel_i,
  input  vmaddr_t                           extra_lo_i,
  input  logic [VM_ADDR_W:0]                extra_end_i,

  output dma_result_e                       result_o,
  output logic [VM_ADDR_W:0]                end_o
);

  localparam logic [33:0] VM_END  = 34'h4_0000;
  localparam logic [33:0] CTX_LO  = {16'd0, CTX_AREA0_BASE};

  logic [33:0]      window_end;
  logic             misaligned;
  logic             out_of_range;
  logic             empty;
  logic             full;
  logic             overlap;
  logic [2:0]       queued;
  vmaddr_t          lo;

  assign lo         = vm_addr_i[VM_ADDR_W-1:0];
  assign window_end = 34'(base_end_i) + 34'(span_i);
  assign end_o      = window_end[VM_ADDR_W:0];

  // FORMAT
  assign misaligned = (axi_addr_i[3:0] != '0) || (vm_addr_i[3:0] != '0) || (row_len_i[3:0] != '0)
                      || (axi_pitch_i[3:0] != '0) || (vm_pitch_i[3:0] != '0);
  assign empty      = (row_len_i[15:0] == '0) || (rows_i[15:0] == '0);
  assign out_of_range = (vm_addr_i[31:VM_ADDR_W] != '0) || (row_len_i[31:16] != '0)
                        || (rows_i[31:16] != '0) || (axi_pitch_i[31:16] != '0)
                        || (vm_pitch_i[31:16] != '0) || (window_end > VM_END);

  // QUEUE SPACE
  assign queued = 3'(count_i[channel_i]) + 3'(extra_valid_i && extra_channel_i == channel_i);
  assign full   = (queued >= 3'(DMA_QUEUE));

  // OWNERSHIP
  // Windows are half open, [lo, end). The context areas sit at the top of memory.
  always_comb begin
    overlap = (window_end > CTX_LO);
    for (int s = 0; s < 2 * DMA_CHANNELS; s++) begin
      if (slot_valid_i[s] && 2'(s >> 1) != channel_i
          && 34'(lo) < 34'(slot_end_i[s]) && 34'(slot_lo_i[s]) < window_end) begin
        overlap = 1'b1;
      end
    end
    if (extra_valid_i && extra_channel_i != channel_i
        && 34'(lo) < 34'(extra_end_i) && 34'(extra_lo_i) < window_end) begin
      overlap = 1'b1;
    end
  end

  // RESULT
  always_comb begin
    if (stopped_i[channel_i]) begin
      result_o = DMA_CHAN_ERR;
    end else if (misaligned || empty || out_of_range) begin
      result_o = DMA_ALIGN;
    end else if (full) begin
      result_o = DMA_QFULL;
    end else if (overlap) begin
      result_o = DMA_OVERLAP;
    end else begin
      result_o = DMA_OK;
    end
  end

  logic unused;
  assign unused = ^{axi_addr_i[31:4], axi_pitch_i[15:4], vm_pitch_i[15:4]};

endmodule
