// DMA channel: two-entry descriptor queue and the burst generator of its head.
module pds_dma_channel
  import pds_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // PUSH (push a is the earlier of two in one cycle)
  input  logic                         push_a_i,
  input  dma_desc_t                    push_a_desc_i,
  input  logic [VM_ADDR_W:0]           push_a_end_i,
  input  logic [2*DMA_CHANNELS-1:0]    push_a_fence_mask_i,
  input  logic                         push_b_i,
  input  dma_desc_t                    push_b_desc_i,
  input  logic [VM_ADDR_W:0]           push_b_end_i,
  input  logic [2*DMA_CHANNELS-1:0]    push_b_fence_mask_i,
  output logic                         tail_slot_o,

  // QUEUE VIEW
  output logic [DMA_QUEUE-1:0]         slot_valid_o,
  output vmaddr_t [DMA_QUEUE-1:0]      slot_lo_o,
  output logic [DMA_QUEUE-1:0][VM_ADDR_W:0] slot_end_o,
  output logic [DMA_QUEUE-1:0]         finish_o,          // slot finished this cycle
  input  logic [2*DMA_CHANNELS-1:0]    finish_all_i,      // every slot of every channel

  // BURST REQUEST
  output logic                         burst_valid_o,
  input  logic                         burst_ready_i,
  output logic                         burst_write_o,     // 1: vector memory to AXI
  output logic [AXI_ADDR_W-1:0]        burst_axi_addr_o,
  output vmaddr_t                      burst_vm_addr_o,
  output logic [7:0]                   burst_len_o,

  // COMPLETION
  input  logic                         burst_done_i,
  input  logic                         fail_i,
  input  logic [AXI_ADDR_W-1:0]        fail_addr_i,
  input  logic                         clear_error_i,

  // STATUS
  output logic [1:0]                   count_o,
  output logic                         running_o,
  output logic                         stopped_o,         // pushes refused with DMA_CHAN_ERR
  output logic                         error_o,
  output logic [AXI_ADDR_W-1:0]        err_addr_o,
  output logic [2:0]                   outstanding_o,
  output logic                         done_o,
  output logic                         error_event_o,
  output logic [7:0]                   finished_o
);

  localparam int unsigned MAX_OUTSTANDING = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ISSUE,
    ST_DRAIN,
    ST_STOP,
    ST_FLUSH
  } state_e;

  state_e                      state_q;
  logic [DMA_QUEUE-1:0]        valid_q;
  dma_desc_t [DMA_QUEUE-1:0]   desc_q;
  logic [DMA_QUEUE-1:0][VM_ADDR_W:0] end_q;
  logic [DMA_QUEUE-1:0][2*DMA_CHANNELS-1:0] fence_mask_q;
  logic                        head_q;
  logic                        error_q;
  logic                        err_seen_q;
  logic [AXI_ADDR_W-1:0]       err_addr_q;
  logic [2:0]                  outstanding_q;
  logic [7:0]                  finished_q;

  // progress of the running descriptor
  logic [AXI_ADDR_W-1:0]       axi_row_q;
  logic [AXI_ADDR_W-1:0]       axi_cur_q;
  vmaddr_t                     vm_row_q;
  vmaddr_t                     vm_cur_q;
  logic [15:0]                 remain_q;          // bytes left in the row
  logic [15:0]                 rows_left_q;

  dma_desc_t                   head_desc;
  logic                        head_ready;
  logic                        finish;
  logic                        burst_fire;
  logic [12:0]                 to_boundary;
  logic [12:0]                 burst_bytes;
  logic                        row_end;
  logic                        last_burst;
  logic                        slot_a;
  logic                        slot_b;

  // QUEUE SLOTS
  assign head_desc  = desc_q[head_q];
  assign tail_slot_o = valid_q[head_q] ? ~head_q : head_q;
  assign slot_a      = tail_slot_o;
  assign slot_b      = push_a_i ? ~tail_slot_o : tail_slot_o;

  assign head_ready = valid_q[head_q] && !error_q
                      && (!head_desc.fence || fence_mask_q[head_q] == '0);

  assign finish = ((state_q == ST_DRAIN) && !fail_i && outstanding_q == '0)
                  || ((state_q == ST_FLUSH) && valid_q[head_q]);

  always_comb begin
    finish_o = '0;
    finish_o[head_q] = finish;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= 1'b0;
    end else begin
      for (int s = 0; s < DMA_QUEUE; s++) begin
        if ((push_a_i && slot_a == 1'(s)) || (push_b_i && slot_b == 1'(s))) begin
          valid_q[s] <= 1'b1;
        end else if (finish && head_q == 1'(s)) begin
          valid_q[s] <= 1'b0;
        end
      end

      if (finish) begin
        head_q <= ~head_q;
      end
    end
  end

  // Fence masks lose the bit of every slot that finishes, so a slot that is
  // reused later never holds the fence back.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fence_mask_q <= '0;
    end else begin
      for (int s = 0; s < DMA_QUEUE; s++) begin
        if (push_a_i && slot_a == 1'(s)) begin
          fence_mask_q[s] <= push_a_fence_mask_i;
        end else if (push_b_i && slot_b == 1'(s)) begin
          fence_mask_q[s] <= push_b_fence_mask_i;
        end else begin
          fence_mask_q[s] <= fence_mask_q[s] & ~finish_all_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < DMA_QUEUE; s++) begin
      if (push_a_i && slot_a == 1'(s)) begin
        desc_q[s] <= push_a_desc_i;
        end_q[s]  <= push_a_end_i;
      end else if (push_b_i && slot_b == 1'(s)) begin
        desc_q[s] <= push_b_desc_i;
        end_q[s]  <= push_b_end_i;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < DMA_QUEUE; s++) begin
      slot_lo_o[s]  = desc_q[s].vm_addr;
      slot_end_o[s] = end_q[s];
    end
  end

  assign slot_valid_o = valid_q;
  assign count_o      = 2'(valid_q[0]) + 2'(valid_q[1]);

  // BURST SIZE
  // A burst ends at 256 bytes, at the end of the row or at the next 4 KiB line.
  assign to_boundary = 13'h1000 - {1'b0, axi_cur_q[11:0]};

  always_comb begin
    burst_bytes = 13'd256;
    if (to_boundary < burst_bytes) begin
      burst_bytes = to_boundary;
    end
    if (remain_q < {3'b000, burst_bytes}) begin
      burst_bytes = remain_q[12:0];
    end
  end

  assign row_end    = (remain_q == {3'b000, burst_bytes});
  assign last_burst = row_end && (rows_left_q == 16'd1);

  assign burst_valid_o    = (state_q == ST_ISSUE) && !fail_i && (outstanding_q < 3'(MAX_OUTSTANDING));
  assign burst_write_o    = head_desc.to_axi;
  assign burst_axi_addr_o = axi_cur_q;
  assign burst_vm_addr_o  = vm_cur_q;
  assign burst_len_o      = 8'(burst_bytes[12:4] - 9'd1);
  assign burst_fire       = burst_valid_o && burst_ready_i;

  // PROGRESS
  always_ff @(posedge clk_i) begin
    if (state_q == ST_IDLE && head_ready) begin
      axi_row_q   <= head_desc.axi_addr;
      axi_cur_q   <= head_desc.axi_addr;
      vm_row_q    <= head_desc.vm_addr;
      vm_cur_q    <= head_desc.vm_addr;
      remain_q    <= head_desc.row_len;
      rows_left_q <= head_desc.rows;
    end else if (burst_fire) begin
      if (row_end) begin
        rows_left_q <= rows_left_q - 16'd1;
        axi_row_q   <= axi_row_q + AXI_ADDR_W'(head_desc.axi_pitch);
        axi_cur_q   <= axi_row_q + AXI_ADDR_W'(head_desc.axi_pitch);
        vm_row_q    <= vm_row_q + VM_ADDR_W'(head_desc.vm_pitch);
        vm_cur_q    <= vm_row_q + VM_ADDR_W'(head_desc.vm_pitch);
        remain_q    <= head_desc.row_len;
      end else begin
        axi_cur_q   <= axi_cur_q + AXI_ADDR_W'(burst_bytes);
        vm_cur_q    <= vm_cur_q + VM_ADDR_W'(burst_bytes);
        remain_q    <= remain_q - {3'b000, burst_bytes};
      end
    end
  end

  // OUTSTANDING BURSTS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (burst_fire && !burst_done_i) begin
      outstanding_q <= outstanding_q + 3'd1;
    end else if (!burst_fire && burst_done_i) begin
      outstanding_q <= outstanding_q - 3'd1;
    end
  end

  // CONTROL
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (head_ready) begin
            state_q <= ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          if (fail_i) begin
            state_q <= ST_STOP;
          end else if (burst_fire && last_burst) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (fail_i) begin
            state_q <= ST_STOP;
          end else if (outstanding_q == '0) begin
            state_q <= ST_IDLE;
          end
        end
        ST_STOP: begin
          if (outstanding_q == '0) begin
            state_q <= ST_FLUSH;
          end
        end
        ST_FLUSH: begin
          if (!valid_q[head_q]) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ERROR
  // The first failing burst of a stop is the one reported in ERR_ADDR.
  assign error_event_o = (state_q == ST_STOP) && (outstanding_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      error_q    <= 1'b0;
      err_seen_q <= 1'b0;
      err_addr_q <= '0;
    end else begin
      if (error_event_o) begin
        error_q <= 1'b1;
      end else if (clear_error_i) begin
        error_q <= 1'b0;
      end

      if (fail_i && !err_seen_q) begin
        err_seen_q <= 1'b1;
        err_addr_q <= fail_addr_i;
      end else if (error_event_o) begin
        err_seen_q <= 1'b0;
      end
    end
  end

  // FINISHED COUNT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      finished_q <= '0;
    end else if (finish) begin
      finished_q <= finished_q + 8'd1;
    end
  end

  assign running_o     = (state_q == ST_ISSUE) || (state_q == ST_DRAIN) || (state_q == ST_STOP);
  assign stopped_o     = error_q || (state_q == ST_STOP) || (state_q == ST_FLUSH);
  assign error_o       = error_q;
  assign err_addr_o    = err_addr_q;
  assign outstanding_o = outstanding_q;
  assign done_o        = finish;
  assign finished_o    = finished_q;

endmodule
