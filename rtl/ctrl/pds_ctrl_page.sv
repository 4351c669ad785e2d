// Shadow configuration pages of both kernel slots and their apply to the active configuration.
module pds_ctrl_page
  import pds_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // HOST ACCESS (one cycle, from the transaction FSM)
  input  logic                 host_req_i,
  input  logic                 host_write_i,
  input  logic [14:2]          host_offset_i,    // word offset in the shadow window
  input  word_t                host_wdata_i,
  input  logic [3:0]           host_wstrb_i,
  output logic                 host_unmapped_o,
  output logic                 host_refused_armed_o,
  output logic                 host_refused_live_o,
  output word_t                host_rdata_o,

  // RUNNING SLOT AND LIVE GROUPS
  input  logic                 core_active_i,    // a kernel runs or is halted
  input  logic                 active_slot_i,
  input  logic [NUM_STREAMS-1:0] stream_live_i,
  input  logic                 walk_live_i,

  // APPLY
  input  logic                 apply_req_i,      // pulse
  input  logic                 apply_slot_i,
  output logic                 apply_done_o,     // pulse, the cycle after the apply
  output logic                 apply_refused_o,  // pulse, a written group was live

  pds_cfg_load_if.ctrl         load_fp,
  pds_cfg_load_if.ctrl         load_stream,
  pds_cfg_load_if.ctrl         load_csr,
  pds_cfg_load_if.ctrl         load_jacc
);

  // PAGE LAYOUT
  localparam int unsigned PAGE_GROUPS   = 9;
  localparam int unsigned FIELDS_FP     = 2;
  localparam int unsigned FIELDS_STREAM = 11;
  localparam int unsigned FIELDS_CSR    = 6;
  localparam int unsigned FIELDS_JACC   = 2;
  localparam int unsigned BASE_FP       = 0;
  localparam int unsigned BASE_STREAM   = BASE_FP + FIELDS_FP;
  localparam int unsigned BASE_CSR      = BASE_STREAM + NUM_STREAMS * FIELDS_STREAM;
  localparam int unsigned BASE_JACC     = BASE_CSR + FIELDS_CSR;
  localparam int unsigned NUM_FIELDS    = BASE_JACC + FIELDS_JACC;
  localparam int unsigned INDEX_W       = $clog2(NUM_FIELDS);

  localparam logic [11:0] OFFSET_CTRL   = 12'hF00;
  localparam logic [11:0] OFFSET_STATUS = 12'hF04;

  localparam int unsigned CTRL_ARM      = 0;
  localparam int unsigned CTRL_WITHDRAW = 1;

  localparam logic [1:0] OUTCOME_NONE      = 2'd0;
  localparam logic [1:0] OUTCOME_APPLIED   = 2'd1;
  localparam logic [1:0] OUTCOME_WITHDRAWN = 2'd2;

  localparam int unsigned STATUS_OUTCOME_LSB = 16;
  localparam int unsigned STATUS_REFUSED_LSB = 20;

  localparam word_t STREAM_LENGTH_RESET = 32'd1;

  // GROUP NUMBERS, as indices of the group vectors
  localparam int unsigned G_FP     = int'(CFG_GRP_FP);
  localparam int unsigned G_STREAM = int'(CFG_GRP_AGU0);
  localparam int unsigned G_CSR    = int'(CFG_GRP_CSR);
  localparam int unsigned G_JACC   = int'(CFG_GRP_JACC);

  // PAGE STORAGE
  word_t                                 page_q [NUM_KSLOTS][NUM_FIELDS];
  logic [NUM_KSLOTS-1:0][NUM_FIELDS-1:0] mark_q;
  logic [NUM_KSLOTS-1:0]                 armed_q;
  logic [NUM_KSLOTS-1:0][1:0]            outcome_q;
  logic [NUM_KSLOTS-1:0][PAGE_GROUPS-1:0] refused_q;

  function automatic word_t field_reset(input int unsigned index);
    if (index >= BASE_STREAM && index < BASE_CSR
        && (index - BASE_STREAM) % FIELDS_STREAM == int'(CFG_AGU_CLEN)) begin
      return STREAM_LENGTH_RESET;
    end
    return '0;
  endfunction

  // Field of a page by a host index, which may point past the last field
  function automatic word_t page_field(input word_t page [NUM_FIELDS], input logic [INDEX_W-1:0] index);
    page_field = '0;
    for (int i = 0; i < NUM_FIELDS; i++) begin
      page_field |= (index == INDEX_W'(i)) ? page[i] : '0;
    end
  endfunction

  // Written mark of each page group, as PAGE_STATUS shows it
  function automatic logic [PAGE_GROUPS-1:0] group_marks(input logic [NUM_FIELDS-1:0] marks);
    logic [PAGE_GROUPS-1:0] groups;
    groups = '0;
    groups[G_FP] = |marks[BASE_FP +: FIELDS_FP];
    for (int k = 0; k < NUM_STREAMS; k++) begin
      groups[G_STREAM + k] = |marks[BASE_STREAM + k * FIELDS_STREAM +: FIELDS_STREAM];
    end
    groups[G_CSR] = |marks[BASE_CSR +: FIELDS_CSR];
    groups[G_JACC] = |marks[BASE_JACC +: FIELDS_JACC];
    return groups;
  endfunction

  logic [PAGE_GROUPS-1:0] group_live;
  logic [15:0]            group_live_wide;   // indexed by any 4-bit group number

  assign group_live_wide = 16'(group_live);

  always_comb begin
    group_live = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      group_live[G_STREAM + k] = stream_live_i[k];
    end
    group_live[G_CSR] = walk_live_i;
  end

  // HOST DECODE
  logic                   host_slot;
  logic                   host_slot_ok;
  logic [11:0]            page_offset;
  logic [4:0]             host_group;
  logic [4:0]             host_field;
  logic                   is_field;
  logic                   is_ctrl;
  logic                   is_status;
  logic [INDEX_W-1:0]     host_index;
  logic [INDEX_W-1:0]     stream_index;
  logic [1:0]             stream_number;

  assign host_slot     = host_offset_i[12];
  assign host_slot_ok  = host_offset_i[14:13] == '0;
  assign page_offset   = {host_offset_i[11:2], 2'b00};
  assign host_group    = page_offset[11:7];
  assign host_field    = page_offset[6:2];
  assign is_ctrl       = page_offset == OFFSET_CTRL;
  assign is_status     = page_offset == OFFSET_STATUS;
  assign stream_number = 2'(host_group - CFG_GRP_AGU0);
  assign stream_index  = INDEX_W'(BASE_STREAM) + INDEX_W'(stream_number) * INDEX_W'(FIELDS_STREAM)
                       + INDEX_W'(host_field);

  always_comb begin
    is_field   = 1'b0;
    host_index = '0;
    if (host_group == CFG_GRP_FP && host_field < 5'(FIELDS_FP)) begin
      is_field   = 1'b1;
      host_index = INDEX_W'(BASE_FP) + INDEX_W'(host_field);
    end else if (host_group >= CFG_GRP_AGU0 && host_group < CFG_GRP_AGU0 + 5'(NUM_STREAMS)
                 && host_field < 5'(FIELDS_STREAM)) begin
      is_field   = 1'b1;
      host_index = stream_index;
    end else if (host_group == CFG_GRP_CSR && host_field < 5'(FIELDS_CSR)) begin
      is_field   = 1'b1;
      host_index = INDEX_W'(BASE_CSR) + INDEX_W'(host_field);
    end else if (host_group == CFG_GRP_JACC && host_field < 5'(FIELDS_JACC)) begin
      is_field   = 1'b1;
      host_index = INDEX_W'(BASE_JACC) + INDEX_W'(host_field);
    end
  end

  // HOST CHECKS
  logic  host_mapped;
  logic  field_write;
  logic  ctrl_write;
  logic  refused_armed;
  logic  refused_live;
  word_t write_mask;
  word_t field_value;

  assign host_mapped   = host_slot_ok && (is_field || is_ctrl || is_status);
  assign refused_armed = host_write_i && is_field && armed_q[host_slot];
  assign refused_live  = host_write_i && is_field && !armed_q[host_slot]
                      && core_active_i && host_slot == active_slot_i && group_live_wide[host_group[3:0]];
  assign field_write   = host_req_i && host_mapped && is_field && host_write_i && (|host_wstrb_i)
                      && !refused_armed && !refused_live;
  assign ctrl_write    = host_req_i && host_mapped && is_ctrl && host_write_i && host_wstrb_i[0];

  assign write_mask  = {{8{host_wstrb_i[3]}}, {8{host_wstrb_i[2]}}, {8{host_wstrb_i[1]}}, {8{host_wstrb_i[0]}}};
  assign field_value = (page_field(page_q[host_slot], host_index) & ~write_mask) | (host_wdata_i & write_mask);

  assign host_unmapped_o      = host_req_i && !host_mapped;
  assign host_refused_armed_o = host_req_i && host_mapped && refused_armed;
  assign host_refused_live_o  = host_req_i && host_mapped && refused_live;

  always_comb begin
    host_rdata_o = '0;
    if (is_field) begin
      host_rdata_o = page_field(page_q[host_slot], host_index);
    end else if (is_ctrl) begin
      host_rdata_o[CTRL_ARM] = armed_q[host_slot];
    end else if (is_status) begin
      host_rdata_o[PAGE_GROUPS-1:0] = group_marks(mark_q[host_slot]);
      host_rdata_o[STATUS_OUTCOME_LSB +: 2] = outcome_q[host_slot];
      host_rdata_o[STATUS_REFUSED_LSB +: PAGE_GROUPS] = refused_q[host_slot];
    end
  end

  // APPLY REQUEST
  // An apply waits while a host write to the shadow window is served in the
  // same cycle, so that write lands first: it is refused on an armed page, and
  // otherwise it is part of the page when the page is applied.
  logic apply_pending_q;
  logic apply_slot_q;
  logic apply_fire;

  assign apply_fire = apply_pending_q && !(host_req_i && host_write_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      apply_pending_q <= 1'b0;
      apply_slot_q    <= 1'b0;
      apply_done_o    <= 1'b0;
    end else begin
      apply_done_o <= apply_fire;
      if (apply_req_i) begin
        apply_pending_q <= 1'b1;
        apply_slot_q    <= apply_slot_i;
      end else if (apply_fire) begin
        apply_pending_q <= 1'b0;
      end
    end
  end

  // APPLY
  // The live check is made at every apply, not only at a commit, because a
  // slot that resumes from its image can have live streams or a live walk.
  logic [PAGE_GROUPS-1:0] apply_written;
  logic [PAGE_GROUPS-1:0] apply_refused;
  logic [PAGE_GROUPS-1:0] apply_load;
  logic                   apply_now;

  assign apply_now       = apply_fire && armed_q[apply_slot_q];
  assign apply_written   = group_marks(mark_q[apply_slot_q]);
  assign apply_refused   = apply_written & group_live;
  assign apply_load      = apply_now ? (apply_written & ~apply_refused) : '0;
  assign apply_refused_o = apply_now && (apply_refused != '0);

  // GROUP LOADS
  always_comb begin
    load_fp.load[0] = apply_load[G_FP];
    for (int f = 0; f < FIELDS_FP; f++) begin
      load_fp.field_en[0][f] = mark_q[apply_slot_q][BASE_FP + f];
      load_fp.data[0][f]     = page_q[apply_slot_q][BASE_FP + f];
    end

    for (int k = 0; k < NUM_STREAMS; k++) begin
      load_stream.load[k] = apply_load[G_STREAM + k];
      for (int f = 0; f < FIELDS_STREAM; f++) begin
        load_stream.field_en[k][f] = mark_q[apply_slot_q][BASE_STREAM + k * FIELDS_STREAM + f];
        load_stream.data[k][f]     = page_q[apply_slot_q][BASE_STREAM + k * FIELDS_STREAM + f];
      end
    end

    load_csr.load[0] = apply_load[G_CSR];
    for (int f = 0; f < FIELDS_CSR; f++) begin
      load_csr.field_en[0][f] = mark_q[apply_slot_q][BASE_CSR + f];
      load_csr.data[0][f]     = page_q[apply_slot_q][BASE_CSR + f];
    end

    load_jacc.load[0] = apply_load[G_JACC];
    for (int f = 0; f < FIELDS_JACC; f++) begin
      load_jacc.field_en[0][f] = mark_q[apply_slot_q][BASE_JACC + f];
      load_jacc.data[0][f]     = page_q[apply_slot_q][BASE_JACC + f];
    end
  end

  // FIELD STORAGE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_KSLOTS; s++) begin
        for (int i = 0; i < NUM_FIELDS; i++) begin
          page_q[s][i] <= field_reset(i);
        end
      end
    end else if (field_write) begin
      page_q[host_slot][host_index] <= field_value;
    end
  end

  // MARKS, ARM AND OUTCOME
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mark_q    <= '0;
      armed_q   <= '0;
      outcome_q <= '0;
      refused_q <= '0;
    end else begin
      if (field_write) begin
        mark_q[host_slot][host_index] <= 1'b1;
      end

      if (ctrl_write) begin
        if (host_wdata_i[CTRL_WITHDRAW]) begin
          if (armed_q[host_slot]) begin
            armed_q[host_slot]   <= 1'b0;
            mark_q[host_slot]    <= '0;
            outcome_q[host_slot] <= OUTCOME_WITHDRAWN;
            refused_q[host_slot] <= '0;
          end
        end else if (host_wdata_i[CTRL_ARM] && !armed_q[host_slot]) begin
          armed_q[host_slot]   <= 1'b1;
          outcome_q[host_slot] <= OUTCOME_NONE;
          refused_q[host_slot] <= '0;
        end
      end

      if (apply_now) begin
        armed_q[apply_slot_q]   <= 1'b0;
        mark_q[apply_slot_q]    <= '0;
        outcome_q[apply_slot_q] <= OUTCOME_APPLIED;
        refused_q[apply_slot_q] <= apply_refused;
      end
    end
  end

endmodule
