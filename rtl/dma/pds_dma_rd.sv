// DMA read engine: AR issue, read data buffering and the vector-memory writes it feeds.
module pds_dma_rd
  import pds_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // BURST FROM THE ARBITER
  output logic                         load_ready_o,
  input  logic                         load_i,
  input  logic [1:0]                   load_channel_i,
  input  logic [AXI_ADDR_W-1:0]        load_axi_addr_i,
  input  vmaddr_t                      load_vm_addr_i,
  input  logic [7:0]                   load_len_i,

  // AXI READ
  output logic                         m_axi_arvalid,
  input  logic                         m_axi_arready,
  output logic [AXI_ID_W-1:0]          m_axi_arid,
  output logic [AXI_ADDR_W-1:0]        m_axi_araddr,
  output logic [7:0]                   m_axi_arlen,
  input  logic                         m_axi_rvalid,
  output logic                         m_axi_rready,
  input  logic [AXI_ID_W-1:0]          m_axi_rid,
  input  logic [AXI_DATA_W-1:0]        m_axi_rdata,
  input  logic [1:0]                   m_axi_rresp,
  input  logic                         m_axi_rlast,

  // VECTOR-MEMORY WRITES
  output logic                         vm_valid_o,
  input  logic                         vm_ready_i,
  output vmaddr_t                      vm_addr_o,
  output logic [AXI_DATA_W-1:0]        vm_data_o,

  // COMPLETION
  output logic [DMA_CHANNELS-1:0]      done_o,
  output logic [DMA_CHANNELS-1:0]      fail_o,
  output logic [AXI_ADDR_W-1:0]        fail_addr_o,
  output logic                         idle_o
);

  localparam int unsigned INFO_W   = AXI_ADDR_W + VM_ADDR_W + 8;
  localparam int unsigned BUF_W    = 2 + VM_ADDR_W + AXI_DATA_W + 2;
  localparam int unsigned BUF_DEPTH = 16;

  // AR REGISTER
  logic                  ar_valid_q;
  logic [1:0]            ar_channel_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [7:0]            ar_len_q;

  assign load_ready_o = !ar_valid_q || m_axi_arready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (load_ready_o) begin
      ar_valid_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_ready_o && load_i) begin
      ar_channel_q <= load_channel_i;
      ar_addr_q    <= load_axi_addr_i;
      ar_len_q     <= load_len_i;
    end
  end

  assign m_axi_arvalid = ar_valid_q && rst_ni;
  assign m_axi_arid    = AXI_ID_W'(ar_channel_q);
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = ar_len_q;

  // BURST INFORMATION PER CHANNEL
  // Read data of one ID returns in order, so each channel keeps its bursts in a FIFO.
  logic [DMA_CHANNELS-1:0]             info_push;
  logic [DMA_CHANNELS-1:0]             info_pop;
  logic [DMA_CHANNELS-1:0]             info_valid;
  logic [DMA_CHANNELS-1:0][INFO_W-1:0] info_data;
  logic [DMA_CHANNELS-1:0][3:0]        beat_q;

  logic [1:0]            r_channel;
  logic [AXI_ADDR_W-1:0] r_axi_addr;
  vmaddr_t               r_vm_addr;
  logic [7:0]            r_len;
  logic                  r_fire;
  logic                  r_last;
  logic                  r_error;

  for (genvar c = 0; c < DMA_CHANNELS; c++) begin : g_info
    logic in_ready;
    logic [2:0] count;

    pds_fifo #(
      .WIDTH (INFO_W),
      .DEPTH (4)
    ) u_info (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .in_valid_i  (info_push[c]),
      .in_ready_o  (in_ready),
      .in_data_i   ({load_axi_addr_i, load_vm_addr_i, load_len_i}),
      .out_valid_o (info_valid[c]),
      .out_ready_i (info_pop[c]),
      .out_data_o  (info_data[c]),
      .count_o     (count)
    );

    assign info_push[c] = load_ready_o && load_i && load_channel_i == 2'(c);
    assign info_pop[c]  = r_fire && r_last && r_channel == 2'(c);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        beat_q[c] <= '0;
      end else if (info_pop[c]) begin
        beat_q[c] <= '0;
      end else if (r_fire && r_channel == 2'(c)) begin
        beat_q[c] <= beat_q[c] + 4'd1;
      end
    end

    logic unused_info;
    assign unused_info = ^{in_ready, count};
  end

  // READ DATA
  logic                 buf_ready;
  logic                 buf_valid;
  logic [BUF_W-1:0]     buf_out;
  logic                 buf_pop;
  logic [4:0]           buf_count;
  logic [1:0]           head_channel;
  logic                 head_drop;
  logic                 head_last;

  assign r_channel  = m_axi_rid[1:0];
  assign {r_axi_addr, r_vm_addr, r_len} = info_data[r_channel];
  assign r_last     = (beat_q[r_channel] == r_len[3:0]);
  assign r_error    = m_axi_rresp[1];
  assign r_fire     = m_axi_rvalid && buf_ready;

  // The reset only gates the port. Inside, every register that a beat moves
  // is reset anyway, and the reset input arrives late.
  assign m_axi_rready = buf_ready && rst_ni;

  pds_fifo #(
    .WIDTH (BUF_W),
    .DEPTH (BUF_DEPTH)
  ) u_buffer (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (r_fire),
    .in_ready_o  (buf_ready),
    .in_data_i   ({r_channel,
                   r_vm_addr + {10'd0, beat_q[r_channel], 4'd0},
                   m_axi_rdata,
                   r_error,
                   r_last}),
    .out_valid_o (buf_valid),
    .out_ready_i (buf_pop),
    .out_data_o  (buf_out),
    .count_o     (buf_count)
  );

  // HEAD REGISTERS
  // The vector-memory request is driven from two registers behind the buffer.
  // A beat leaves the buffer by their registered fill alone, so the grant of
  // the bank arbiter, which comes late, moves only the read side and the fill
  // count. A burst completes when its last beat is granted here, so completion
  // still means that the data is in vector memory.
  logic [1:0][BUF_W-1:0] head_q;
  logic                  head_wr_q;
  logic                  head_rd_q;
  logic [1:0]            head_fill_q;
  logic                  head_valid;
  logic                  head_pop;

  assign head_valid = (head_fill_q != '0);
  assign head_pop   = head_valid && (head_drop || vm_ready_i);
  assign buf_pop    = buf_valid && (head_fill_q != 2'd2);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_wr_q   <= 1'b0;
      head_rd_q   <= 1'b0;
      head_fill_q <= '0;
    end else begin
      if (buf_pop) begin
        head_wr_q <= !head_wr_q;
      end
      if (head_pop) begin
        head_rd_q <= !head_rd_q;
      end
      head_fill_q <= head_fill_q + 2'(buf_pop) - 2'(head_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_pop) begin
      head_q[head_wr_q] <= buf_out;
    end
  end

  // Beats with an error response are not written, but still pass the buffer
  // so that the burst completes in order.
  assign {head_channel, vm_addr_o, vm_data_o, head_drop, head_last} = head_q[head_rd_q];
  assign vm_valid_o = head_valid && !head_drop;

  always_comb begin
    done_o = '0;
    fail_o = '0;
    done_o[head_channel] = head_pop && head_last;
    fail_o[r_channel]    = r_fire && r_error;
  end

  assign fail_addr_o = r_axi_addr;
  assign idle_o      = info_valid == '0 && !buf_valid && !head_valid;

  logic unused;
  assign unused = ^{buf_count, m_axi_rlast, m_axi_rresp[0], m_axi_rid[AXI_ID_W-1:2], r_len[7:4]};

endmodule
