// DMA write engine: vector-memory reads, AW and W issue, and write responses.
module pds_dma_wr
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
  input  logic                         hold_i,          // QUIESCE

  // VECTOR-MEMORY READS
  output logic                         vm_valid_o,
  input  logic                         vm_ready_i,
  output vmaddr_t                      vm_addr_o,
  input  logic                         vm_rvalid_i,
  input  logic [AXI_DATA_W-1:0]        vm_rdata_i,

  // AXI WRITE
  output logic                         m_axi_awvalid,
  input  logic                         m_axi_awready,
  output logic [AXI_ID_W-1:0]          m_axi_awid,
  output logic [AXI_ADDR_W-1:0]        m_axi_awaddr,
  output logic [7:0]                   m_axi_awlen,
  output logic                         m_axi_wvalid,
  input  logic                         m_axi_wready,
  output logic [AXI_DATA_W-1:0]        m_axi_wdata,
  output logic                         m_axi_wlast,
  input  logic                         m_axi_bvalid,
  output logic                         m_axi_bready,
  input  logic [AXI_ID_W-1:0]          m_axi_bid,
  input  logic [1:0]                   m_axi_bresp,

  // COMPLETION
  output logic [DMA_CHANNELS-1:0]      done_o,
  output logic [DMA_CHANNELS-1:0]      fail_o,
  output logic [AXI_ADDR_W-1:0]        fail_addr_o,
  output logic                         idle_o,
  output logic                         quiet_o
);

  localparam int unsigned CMD_W      = 2 + AXI_ADDR_W + VM_ADDR_W + 8;
  localparam int unsigned AW_W       = 2 + AXI_ADDR_W + 8;
  localparam int unsigned DATA_DEPTH = 32;
  localparam int unsigned CREDIT_W   = 6;
  localparam int unsigned OPEN_W     = 5;

  // COMMANDS
  logic                  cmd_valid;
  logic                  cmd_take;
  logic [CMD_W-1:0]      cmd_data;
  logic [1:0]            cmd_count;
  logic [1:0]            cmd_channel;
  logic [AXI_ADDR_W-1:0] cmd_axi_addr;
  vmaddr_t               cmd_vm_addr;
  logic [7:0]            cmd_len;

  pds_fifo #(
    .WIDTH (CMD_W),
    .DEPTH (2)
  ) u_cmd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (load_i),
    .in_ready_o  (load_ready_o),
    .in_data_i   ({load_channel_i, load_axi_addr_i, load_vm_addr_i, load_len_i}),
    .out_valid_o (cmd_valid),
    .out_ready_i (cmd_take),
    .out_data_o  (cmd_data),
    .count_o     (cmd_count)
  );

  assign {cmd_channel, cmd_axi_addr, cmd_vm_addr, cmd_len} = cmd_data;

  // DATA CREDIT
  // A burst's vector-memory reads start only when the data FIFO can hold the
  // whole burst, so W never waits on a read that waits on W.
  logic [CREDIT_W-1:0]   reserved_q;
  logic [CREDIT_W-1:0]   burst_beats;
  logic                  reader_busy;
  logic                  aw_ready;
  logic                  order_ready;
  logic                  w_fire;

  assign burst_beats = CREDIT_W'(cmd_len[3:0]) + CREDIT_W'(1);
  // Hold also stops new reads, so that once quiet the engine stays quiet.
  assign cmd_take    = cmd_valid && !hold_i && !reader_busy && aw_ready && order_ready
                       && (reserved_q + burst_beats <= CREDIT_W'(DATA_DEPTH));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (cmd_take ? burst_beats : '0) - CREDIT_W'(w_fire);
    end
  end

  // VECTOR-MEMORY READER
  logic [4:0] beats_left_q;
  vmaddr_t    read_addr_q;

  assign reader_busy = (beats_left_q != '0);
  assign vm_valid_o  = reader_busy;
  assign vm_addr_o   = read_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beats_left_q <= '0;
    end else if (cmd_take) begin
      beats_left_q <= 5'(burst_beats);
    end else if (vm_valid_o && vm_ready_i) begin
      beats_left_q <= beats_left_q - 5'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      read_addr_q <= cmd_vm_addr;
    end else if (vm_valid_o && vm_ready_i) begin
      read_addr_q <= read_addr_q + VM_ADDR_W'(16);
    end
  end

  // AW QUEUE
  logic            aw_valid;
  logic [AW_W-1:0] aw_data;
  logic [2:0]      aw_count;
  logic [1:0]      aw_channel;
  logic            aw_fire;
  logic            aw_waiting_q;

  pds_fifo #(
    .WIDTH (AW_W),
    .DEPTH (4)
  ) u_aw (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (cmd_take),
    .in_ready_o  (aw_ready),
    .in_data_i   ({cmd_channel, cmd_axi_addr, cmd_len}),
    .out_valid_o (aw_valid),
    .out_ready_i (aw_fire),
    .out_data_o  (aw_data),
    .count_o     (aw_count)
  );

  // Hold keeps back every AW that is not already on the port. A granted
  // burst can wait here with its data read, and one presented before the
  // hold stays valid until it is taken.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_waiting_q <= 1'b0;
    end else begin
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
    end
  end

  assign m_axi_awvalid = aw_valid && (!hold_i || aw_waiting_q) && rst_ni;
  assign aw_fire       = m_axi_awvalid && m_axi_awready;
  assign {aw_channel, m_axi_awaddr, m_axi_awlen} = aw_data;
  assign m_axi_awid    = AXI_ID_W'(aw_channel);

  // W ORDER AND DATA
  logic       order_valid;
  logic [7:0] order_len;
  logic [4:0] order_count;
  logic       data_valid;
  logic       data_ready;
  logic [5:0] data_count;
  logic [3:0] w_beat_q;

  pds_fifo #(
    .WIDTH (8),
    .DEPTH (16)
  ) u_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (cmd_take),
    .in_ready_o  (order_ready),
    .in_data_i   (cmd_len),
    .out_valid_o (order_valid),
    .out_ready_i (w_fire && m_axi_wlast),
    .out_data_o  (order_len),
    .count_o     (order_count)
  );

  pds_fifo #(
    .WIDTH (AXI_DATA_W),
    .DEPTH (DATA_DEPTH)
  ) u_data (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (vm_rvalid_i),
    .in_ready_o  (data_ready),
    .in_data_i   (vm_rdata_i),
    .out_valid_o (data_valid),
    .out_ready_i (w_fire),
    .out_data_o  (m_axi_wdata),
    .count_o     (data_count)
  );

  // W of a burst waits until its AW has been taken, so a slave that orders
  // W behind AW never sees data it cannot place.
  logic [4:0] aw_ahead_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_ahead_q <= '0;
    end else begin
      aw_ahead_q <= aw_ahead_q + 5'(aw_fire) - 5'(w_fire && m_axi_wlast);
    end
  end

  assign m_axi_wvalid = data_valid && order_valid && (aw_ahead_q != '0) && rst_ni;
  assign m_axi_wlast  = (w_beat_q == order_len[3:0]);
  assign w_fire       = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= m_axi_wlast ? 4'd0 : w_beat_q + 4'd1;
    end
  end

  // WRITE RESPONSES
  logic [1:0]                              b_channel;
  logic                                    b_fire;
  logic [DMA_CHANNELS-1:0][AXI_ADDR_W-1:0] b_addr;
  logic [DMA_CHANNELS-1:0]                 b_info_valid;
  logic [DMA_CHANNELS-1:0]                 b_info_ready;

  // The reset only gates the port. Inside, every register that a response
  // moves is reset anyway, and the reset input arrives late.
  assign m_axi_bready = rst_ni;
  assign b_channel    = m_axi_bid[1:0];
  assign b_fire       = m_axi_bvalid;

  for (genvar c = 0; c < DMA_CHANNELS; c++) begin : g_resp
    logic [2:0] count;

    pds_fifo #(
      .WIDTH (AXI_ADDR_W),
      .DEPTH (4)
    ) u_resp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .in_valid_i  (cmd_take && cmd_channel == 2'(c)),
      .in_ready_o  (b_info_ready[c]),
      .in_data_i   (cmd_axi_addr),
      .out_valid_o (b_info_valid[c]),
      .out_ready_i (b_fire && b_channel == 2'(c)),
      .out_data_o  (b_addr[c]),
      .count_o     (count)
    );

    logic unused_count;
    assign unused_count = ^count;
  end

  always_comb begin
    done_o = '0;
    fail_o = '0;
    done_o[b_channel] = b_fire;
    fail_o[b_channel] = b_fire && m_axi_bresp[1];
  end

  // OPEN BURSTS
  // Bursts with AW taken and no B yet, at most four a channel.
  logic [OPEN_W-1:0] open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + OPEN_W'(aw_fire) - OPEN_W'(b_fire);
    end
  end

  // STATUS
  // Quiet allows for held bursts, whose data may wait in the data FIFO, but
  // not for a vector-memory read still on its way.
  assign fail_addr_o = b_addr[b_channel];
  assign idle_o      = !cmd_valid && !reader_busy && !aw_valid && !order_valid && reserved_q == '0;
  assign quiet_o     = !m_axi_awvalid && open_q == '0 && !reader_busy
                       && reserved_q == CREDIT_W'(data_count);

  logic unused;
  assign unused = ^{cmd_count, aw_count, order_count, order_len[7:4], data_ready,
                    m_axi_bresp[0], m_axi_bid[AXI_ID_W-1:2], b_info_valid, b_info_ready};

endmodule
