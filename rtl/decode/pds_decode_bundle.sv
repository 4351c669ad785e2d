// Combinational decode of one bundle: slot ops, legality, VRF ports and hazard summary.
module pds_decode_bundle
  import pds_pkg::*;
  import pds_decode_pkg::*;
(
  input  logic [MAX_BUNDLE_WORDS-1:0][SYL_W-1:0] words_i,
  input  logic [2:0]            nwords_i,
  input  logic                  too_long_i,
  input  pc_t                   pc_i,

  output sop_t                  s0_o,              // tag left zero
  output sop_t                  s1_o,
  output vop_t                  ls_o,
  output vop_t                  fma_o,
  output vop_t                  alu_o,
  output logic [VRF_RD_PORTS-1:0] vrd_en_o,
  output ridx_t [VRF_RD_PORTS-1:0] vrd_addr_o,

  output logic                  illegal_o,
  output fault_e                cause_o,

  output logic [NUM_VREGS-1:0]  vreg_use_o,        // vector registers read or written
  output logic                  hold_next_o,       // control op or sb
  output logic                  control_o,         // branch, jump, loop or done in S0
  output logic                  commit_o,
  output logic                  dma_wait_o,
  output logic                  dma_go_o,
  output logic [1:0]            dma_chan_o,
  output logic                  sched_op_o,
  output logic                  gather_o,          // scheduler load that writes vd
  output logic                  vsync_o,
  output logic                  stream_use_o,
  output logic [1:0]            stream_o,
  output logic                  cfg_stream_o,      // cfg or cfgi to a stream group
  output logic                  rdcfg_stream_o,    // rdcfg of a stream group
  output logic [1:0]            cfg_stream_idx_o,
  output logic [2:0]            csr_pop_o,         // CSR queues the bundle pops: index, value, row number
  output logic                  csr_pop_late_o,    // csr.pop whose guard decides its pop after issue
  output logic                  jacc_rd_o,
  output logic [1:0]            jacc_part_o,
  output logic                  jacc_feed_o,       // jacc.row or jacc.swap
  output logic                  jacc_swap_o,
  output logic                  csr_cfg_o,         // cfg or cfgi to the CSR walk
  output logic [NUM_WPORTS-1:0] wport_en_o,
  output lat_t [NUM_WPORTS-1:0] wport_lat_o,
  output lat_t                  drain_lat_o
);

  localparam int unsigned WORD_IDX_W  = $clog2(MAX_BUNDLE_WORDS);
  localparam int unsigned FIRST_VSLOT = 2;

  // ---------------------------------------------------------------------------
  // WORD STRUCTURE
  // ---------------------------------------------------------------------------
  logic [MAX_BUNDLE_WORDS-1:0] in_bundle;
  logic [MAX_BUNDLE_WORDS-1:0] is_ext;
  logic [MAX_BUNDLE_WORDS-1:0] is_syl;
  logic [3:0]                  ext_count;
  logic                        order_bad;
  logic                        slot_bad;
  logic [NUM_SLOTS-1:0]        present;
  word_t [NUM_SLOTS-1:0]       syl;
  logic [NUM_SLOTS-1:0]        has_ext;
  word_t [NUM_SLOTS-1:0]       ext;

  assign is_ext[0] = 1'b0;
  for (genvar i = 1; i < MAX_BUNDLE_WORDS; i++) begin : g_is_ext
    assign is_ext[i] = !is_ext[i-1] && words_i[i-1][SYL_EXT_BIT];
  end

  always_comb begin
    ext_count = '0;
    order_bad = 1'b0;
    slot_bad  = 1'b0;
    present   = '0;
    syl       = '0;
    has_ext   = '0;
    ext       = '0;
    for (int i = 0; i < MAX_BUNDLE_WORDS; i++) begin
      in_bundle[i] = 32'(i) < 32'(nwords_i);
      is_syl[i]    = in_bundle[i] && !is_ext[i];
      if (in_bundle[i] && is_ext[i]) begin
        ext_count = ext_count + 1'b1;
      end
    end

    // The end syllable of a too-long bundle can want an eighth word.
    if (too_long_i && !is_ext[MAX_BUNDLE_WORDS-1]
        && words_i[MAX_BUNDLE_WORDS-1][SYL_EXT_BIT]) begin
      ext_count = ext_count + 1'b1;
    end

    // Keep the word index unsigned. A size cast keeps the sign of i + 1, and
    // from word 4 up a signed 3-bit index is negative and reads out of range.
    for (int unsigned i = 0; i < MAX_BUNDLE_WORDS; i++) begin
      if (is_syl[i]) begin
        if (words_i[i][SYL_SLOT_LSB +: SYL_SLOT_W] >= 3'(NUM_SLOTS)) begin
          slot_bad = 1'b1;
        end
        for (int unsigned j = 0; j < i; j++) begin
          if (is_syl[j] && words_i[j][SYL_SLOT_LSB +: SYL_SLOT_W]
                           >= words_i[i][SYL_SLOT_LSB +: SYL_SLOT_W]) begin
            order_bad = 1'b1;
          end
        end
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (words_i[i][SYL_SLOT_LSB +: SYL_SLOT_W] == 3'(s)) begin
            present[s] = 1'b1;
            syl[s]     = words_i[i];
            has_ext[s] = words_i[i][SYL_EXT_BIT];
            if (i + 1 < MAX_BUNDLE_WORDS) begin
              ext[s] = words_i[WORD_IDX_W'(i + 1)];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SCALAR SLOTS
  // ---------------------------------------------------------------------------
  sop_info_t [1:0] sinfo;
  sop_t      [1:0] sop;
  pc_t             next_pc;

  assign next_pc = pc_i + PC_W'(nwords_i);

  for (genvar s = 0; s < 2; s++) begin : g_sop
    assign sinfo[s] = sop_info(syl[s][SYL_OP_LSB +: SYL_OP_W]);

    always_comb begin
      sop[s]         = '0;
      sop[s].valid   = present[s];
      sop[s].op      = syl[s][SYL_OP_LSB +: SYL_OP_W];
      sop[s].guard   = syl[s][20:17];
      sop[s].rd      = syl[s][16:12];
      sop[s].rs1     = syl[s][11:7];
      sop[s].rs2     = syl[s][6:2];
      sop[s].aux     = syl[s][1:0];
      sop[s].has_ext = has_ext[s];
      sop[s].pc      = pc_i;
      sop[s].next_pc = next_pc;
      unique case (sinfo[s].form)
        FORM_I, FORM_B: sop[s].imm = {{(XLEN-7){syl[s][6]}}, syl[s][6:0]};
        FORM_J:         sop[s].imm = {{(XLEN-12){syl[s][11]}}, syl[s][11:0]};
        FORM_COUNT:     sop[s].imm = XLEN'(syl[s][14:10]);
        default:        sop[s].imm = '0;
      endcase
      if (has_ext[s]) begin
        sop[s].imm = ext[s];
      end
    end
  end

  assign s0_o = sop[0];
  assign s1_o = sop[1];

  // ---------------------------------------------------------------------------
  // VECTOR SLOTS
  // ---------------------------------------------------------------------------
  vop_info_t       ls_info;
  vop_info_t       fma_info;
  vop_info_t       alu_info;
  vop_info_t [2:0] vinfo;
  vop_t      [2:0] vop;
  logic [3:0]      read_count;
  opcode_t         ls_op;
  logic [7:0]      imm8;

  assign ls_info  = ls_op_info(syl[SLOT_LS][SYL_OP_LSB +: SYL_OP_W]);
  assign fma_info = fma_op_info(syl[SLOT_FMA][SYL_OP_LSB +: SYL_OP_W]);
  assign alu_info = alu_op_info(syl[SLOT_ALU][SYL_OP_LSB +: SYL_OP_W]);
  assign vinfo    = {alu_info, fma_info, ls_info};
  assign ls_op    = syl[SLOT_LS][SYL_OP_LSB +: SYL_OP_W];
  assign imm8      = syl[SLOT_LS][7:0];

  // PORT ALLOCATION
  // Ports are handed out in slot order LS, FMA, ALU and, inside a slot, in
  // the order va, vb, vd.
  always_comb begin
    read_count = '0;
    vrd_en_o   = '0;
    vrd_addr_o = '0;
    for (int v = 0; v < 3; v++) begin
      vop[v]         = '0;
      vop[v].valid   = present[FIRST_VSLOT + v];
      vop[v].op      = syl[FIRST_VSLOT + v][SYL_OP_LSB +: SYL_OP_W];
      vop[v].pred    = syl[FIRST_VSLOT + v][20:18];
      vop[v].vd      = syl[FIRST_VSLOT + v][17:13];
      vop[v].va      = syl[FIRST_VSLOT + v][12:8];
      vop[v].vb      = syl[FIRST_VSLOT + v][7:3];
      vop[v].sub     = syl[FIRST_VSLOT + v][2:0];
      vop[v].has_ext = has_ext[FIRST_VSLOT + v];
      vop[v].imm     = has_ext[FIRST_VSLOT + v] ? ext[FIRST_VSLOT + v]
                                            : {{(XLEN-8){syl[FIRST_VSLOT + v][7]}}, syl[FIRST_VSLOT + v][7:0]};
      vop[v].port_a  = VPORT_NONE;
      vop[v].port_b  = VPORT_NONE;
      vop[v].port_c  = VPORT_NONE;

      if (present[FIRST_VSLOT + v]) begin
        if (vinfo[v].read_a) begin
          if (read_count < 4'(VRF_RD_PORTS)) begin
            vop[v].port_a                   = vport_t'(read_count);
            vrd_en_o[read_count[2:0]]       = 1'b1;
            vrd_addr_o[read_count[2:0]]     = vop[v].va;
          end
          read_count = read_count + 1'b1;
        end
        if (vinfo[v].read_b) begin
          if (read_count < 4'(VRF_RD_PORTS)) begin
            vop[v].port_b                   = vport_t'(read_count);
            vrd_en_o[read_count[2:0]]       = 1'b1;
            vrd_addr_o[read_count[2:0]]     = vop[v].vb;
          end
          read_count = read_count + 1'b1;
        end
        if (vinfo[v].read_c) begin
          if (read_count < 4'(VRF_RD_PORTS)) begin
            vop[v].port_c                   = vport_t'(read_count);
            vrd_en_o[read_count[2:0]]       = 1'b1;
            vrd_addr_o[read_count[2:0]]     = vop[v].vd;
          end
          read_count = read_count + 1'b1;
        end
      end
    end

    // LS immediates are byte offsets; vld and vst count imm8 in 16-bit units.
    if (!has_ext[SLOT_LS] && (ls_op == LS_VLD || ls_op == LS_VST)) begin
      vop[0].imm = {{(XLEN-9){imm8[7]}}, imm8, 1'b0};
    end
  end

  assign ls_o  = vop[0];
  assign fma_o = vop[1];
  assign alu_o = vop[2];

  // ---------------------------------------------------------------------------
  // LEGALITY
  // ---------------------------------------------------------------------------
  logic  undefined_op;
  logic  reserved_op;
  logic  s1_control;
  logic  dup_dest;
  logic  ext_missing;
  ridx_t s0_dest;

  assign s0_dest = sinfo[0].rd_in_rs1 ? syl[SLOT_S0][11:7] : syl[SLOT_S0][16:12];

  always_comb begin
    undefined_op = 1'b0;
    reserved_op  = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (present[s] && sinfo[s].undefined) undefined_op = 1'b1;
      if (present[s] && sinfo[s].reserved)  reserved_op  = 1'b1;
    end
    for (int v = 0; v < 3; v++) begin
      if (present[FIRST_VSLOT + v] && vinfo[v].undefined) undefined_op = 1'b1;
      if (present[FIRST_VSLOT + v] && vinfo[v].reserved)  reserved_op  = 1'b1;
    end

    s1_control  = present[SLOT_S1] && sinfo[1].s0_only;
    ext_missing = (present[SLOT_S0] && sinfo[0].needs_ext && !has_ext[SLOT_S0])
               || (present[SLOT_S1] && sinfo[1].needs_ext && !has_ext[SLOT_S1]);

    // Destinations of different slots in one class; r0 is exempt.
    dup_dest = 1'b0;
    if (present[SLOT_S0] && sinfo[0].writes_rd && s0_dest != '0) begin
      if (present[SLOT_S1] && sinfo[1].writes_rd && syl[SLOT_S1][16:12] == s0_dest) dup_dest = 1'b1;
      if (present[SLOT_LS] && ls_info.writes_s && syl[SLOT_LS][17:13] == s0_dest)    dup_dest = 1'b1;
      if (present[SLOT_ALU] && alu_info.writes_s && syl[SLOT_ALU][17:13] == s0_dest) dup_dest = 1'b1;
    end
    if (present[SLOT_S1] && sinfo[1].writes_rd && syl[SLOT_S1][16:12] != '0) begin
      if (present[SLOT_LS] && ls_info.writes_s && syl[SLOT_LS][17:13] == syl[SLOT_S1][16:12]) dup_dest = 1'b1;
      if (present[SLOT_ALU] && alu_info.writes_s && syl[SLOT_ALU][17:13] == syl[SLOT_S1][16:12]) dup_dest = 1'b1;
    end
    if (present[SLOT_LS] && ls_info.writes_s && syl[SLOT_LS][17:13] != '0
        && present[SLOT_ALU] && alu_info.writes_s && syl[SLOT_ALU][17:13] == syl[SLOT_LS][17:13]) begin
      dup_dest = 1'b1;
    end
    for (int v = 0; v < 3; v++) begin
      for (int w = v + 1; w < 3; w++) begin
        if (present[FIRST_VSLOT + v] && vinfo[v].writes_v && present[FIRST_VSLOT + w] && vinfo[w].writes_v
            && syl[FIRST_VSLOT + v][17:13] == syl[FIRST_VSLOT + w][17:13]) begin
          dup_dest = 1'b1;
        end
      end
    end

    // Priority: a bundle that cannot be delimited first, then the lowest code.
    illegal_o = 1'b1;
    if (too_long_i)                             cause_o = FAULT_TOO_LONG;
    else if (ext_count > 4'(MAX_EXT) || ext_missing) cause_o = FAULT_EXT;
    else if (order_bad)                         cause_o = FAULT_SLOT_ORDER;
    else if (slot_bad)                          cause_o = FAULT_BAD_SLOT;
    else if (undefined_op)                      cause_o = FAULT_BAD_OP;
    else if (reserved_op)                       cause_o = FAULT_RESERVED;
    else if (s1_control)                        cause_o = FAULT_S1_BRANCH;
    else if (read_count > 4'(VRF_RD_PORTS))     cause_o = FAULT_VRF_PORTS;
    else if (dup_dest)                          cause_o = FAULT_DUP_DEST;
    else begin
      cause_o   = FAULT_NONE;
      illegal_o = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // HAZARD SUMMARY
  // ---------------------------------------------------------------------------
  opcode_t s0_op;
  opcode_t alu_op;
  logic    csr_gather;
  logic    csr_scatter;
  logic    csr_pop;

  assign s0_op       = syl[SLOT_S0][SYL_OP_LSB +: SYL_OP_W];
  assign alu_op      = syl[SLOT_ALU][SYL_OP_LSB +: SYL_OP_W];
  assign csr_gather  = present[SLOT_LS] && ls_op == LS_VGATHER_CSR;
  assign csr_scatter = present[SLOT_LS] && ls_op == LS_VSCATTER_CSR;
  assign csr_pop     = present[SLOT_S0] && s0_op == S_CSRPOP;

  // A csr.pop guarded by p0 pops at issue like the CSR scatter, with which it
  // shares one row-number chunk. Any other guard is read after issue.
  assign csr_pop_late_o = csr_pop && !csr_scatter && syl[SLOT_S0][20:17] != '0;
  assign csr_pop_o      = {csr_scatter || csr_pop,
                           present[SLOT_ALU] && alu_op == A_CSRVAL,
                           csr_gather};
  assign jacc_rd_o      = present[SLOT_ALU] && alu_op == A_JACCRD;
  assign jacc_part_o    = syl[SLOT_ALU][1:0];
  assign jacc_feed_o    = present[SLOT_ALU] && (alu_op == A_JACCROW || alu_op == A_JACCSWAP);
  assign jacc_swap_o    = present[SLOT_ALU] && alu_op == A_JACCSWAP;
  assign csr_cfg_o      = present[SLOT_S0] && (s0_op == S_CFG || s0_op == S_CFGI)
                       && syl[SLOT_S0][16:12] == CFG_GRP_CSR;

  always_comb begin
    vreg_use_o = '0;
    for (int v = 0; v < 3; v++) begin
      if (present[FIRST_VSLOT + v]) begin
        if (vinfo[v].read_a)   vreg_use_o[syl[FIRST_VSLOT + v][12:8]]  = 1'b1;
        if (vinfo[v].read_b)   vreg_use_o[syl[FIRST_VSLOT + v][7:3]]   = 1'b1;
        if (vinfo[v].read_c || vinfo[v].writes_v) begin
          vreg_use_o[syl[FIRST_VSLOT + v][17:13]] = 1'b1;
        end
      end
    end

    control_o    = present[SLOT_S0] && sinfo[0].hold_next;
    hold_next_o  = control_o || (present[SLOT_LS] && ls_op == LS_SB) || csr_pop_late_o;
    commit_o     = present[SLOT_S0] && s0_op == S_COMMIT;
    dma_wait_o   = present[SLOT_S0] && s0_op == S_DMAWAIT;
    dma_go_o     = present[SLOT_S0] && s0_op == S_DMAGO;
    dma_chan_o   = syl[SLOT_S0][1:0];
    cfg_stream_o = present[SLOT_S0] && (s0_op == S_CFG || s0_op == S_CFGI)
                && syl[SLOT_S0][16:12] >= CFG_GRP_AGU0
                && syl[SLOT_S0][16:12] <  CFG_GRP_AGU0 + 5'(NUM_STREAMS);
    rdcfg_stream_o = present[SLOT_S0] && s0_op == S_RDCFG
                  && syl[SLOT_S0][16:12] >= CFG_GRP_AGU0
                  && syl[SLOT_S0][16:12] <  CFG_GRP_AGU0 + 5'(NUM_STREAMS);
    cfg_stream_idx_o = 2'(syl[SLOT_S0][16:12] - CFG_GRP_AGU0);

    sched_op_o   = present[SLOT_LS] && ls_info.sched;
    gather_o     = present[SLOT_LS] && ls_info.sched && ls_info.writes_v;
    vsync_o      = present[SLOT_LS] && ls_op == LS_VSYNC;
    stream_use_o = present[SLOT_LS] && ls_info.stream;
    stream_o     = syl[SLOT_LS][12:11];

    // WRITE PORT RESERVATIONS
    wport_en_o  = '0;
    wport_lat_o = '0;
    wport_en_o[WPORT_S0]    = present[SLOT_S0]  && sinfo[0].writes_rd;
    wport_lat_o[WPORT_S0]   = csr_pop_late_o ? lat_t'(LAT_CSRPOP + 1) : sinfo[0].lat;
    wport_en_o[WPORT_S1]    = present[SLOT_S1]  && sinfo[1].writes_rd;
    wport_lat_o[WPORT_S1]   = sinfo[1].lat;
    wport_en_o[WPORT_LS_S]  = present[SLOT_LS]  && ls_info.writes_s;
    wport_lat_o[WPORT_LS_S] = ls_info.lat;
    wport_en_o[WPORT_LS_V]  = present[SLOT_LS]  && ls_info.writes_v && !ls_info.sched;
    wport_lat_o[WPORT_LS_V] = ls_info.lat;
    wport_en_o[WPORT_FMA_V] = present[SLOT_FMA] && fma_info.writes_v;
    wport_lat_o[WPORT_FMA_V] = fma_info.lat;
    wport_en_o[WPORT_ALU_V] = present[SLOT_ALU] && alu_info.writes_v;
    wport_lat_o[WPORT_ALU_V] = alu_info.lat;
    wport_en_o[WPORT_ALU_S] = present[SLOT_ALU] && alu_info.writes_s;
    wport_lat_o[WPORT_ALU_S] = alu_info.lat;
    wport_en_o[WPORT_ALU_P] = present[SLOT_ALU] && alu_info.writes_p;
    wport_lat_o[WPORT_ALU_P] = alu_info.lat;

    // DRAIN
    drain_lat_o = csr_pop_late_o ? lat_t'(LAT_CSRPOP + 1) : lat_t'(1);
    for (int s = 0; s < 2; s++) begin
      if (present[s] && sinfo[s].lat > drain_lat_o) drain_lat_o = sinfo[s].lat;
    end
    for (int v = 0; v < 3; v++) begin
      if (present[FIRST_VSLOT + v] && vinfo[v].lat > drain_lat_o) drain_lat_o = vinfo[v].lat;
    end
  end

endmodule
