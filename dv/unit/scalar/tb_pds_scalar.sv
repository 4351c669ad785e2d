// Random and directed S0 and S1 op streams checked against an independent model of the scalar slots.
module tb_pds_scalar;
  import pds_pkg::*;
  import scalar_model_pkg::*;

  localparam int unsigned MAX_REPORTS = 30;
  localparam int unsigned PORTS       = 4;       // trace order: S0, S1, LS, ALU
  localparam int unsigned PORT_S0     = 0;
  localparam int unsigned PORT_S1     = 1;
  localparam int unsigned PORT_LS     = 2;
  localparam int unsigned PORT_ALU    = 3;
  localparam int unsigned RMODE_LSB   = CTX_CORE_FP_LSB;
  localparam int unsigned FLAGS_LSB   = CTX_CORE_FP_LSB + 32;
  localparam int unsigned PENDING_LSB = CTX_CORE_FP_LSB + 96;
  localparam int unsigned PENDING     = MAX_LAT - 1;
  localparam int unsigned SOURCES     = 1 + ALU_FLAG_SOURCES;
  localparam int unsigned ROW_SREG    = int'(CTX_ROW_SREG);
  localparam int unsigned ROW_CORE    = int'(CTX_ROW_CORE);
  localparam int unsigned LS_LOAD_LAT = 5;

  // Writer classes for the bypass distance count
  localparam int unsigned CLASSES     = 5;       // S ALU, S multiply, dma.go, LS load, ALU extract
  localparam int unsigned DISTANCES   = 3;       // read at the landing bundle and the two after it
  localparam int unsigned CLASS_ALU   = 0;
  localparam int unsigned CLASS_MUL   = 1;
  localparam int unsigned CLASS_DMA   = 2;
  localparam int unsigned CLASS_LS    = 3;
  localparam int unsigned CLASS_VALU  = 4;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  pds_sissue_if  sissue ();
  pds_preg_rd_if guard_s0 ();
  pds_preg_rd_if sel_s0 ();
  pds_preg_rd_if guard_s1 ();
  pds_preg_rd_if sel_s1 ();
  pds_sreg_rd_if rd_ls_rs ();
  pds_sreg_rd_if rd_ls_rt ();
  pds_sreg_rd_if rd_fma ();
  pds_sreg_rd_if rd_alu ();
  pds_sreg_wr_if swr_ls ();
  pds_sreg_wr_if swr_alu ();
  pds_fflags_if  fflags_fma ();
  pds_fflags_if #(.SOURCES(ALU_FLAG_SOURCES)) fflags_alu ();
  pds_cfg_if     cfg_agu ();
  pds_cfg_if     cfg_dma ();
  pds_cfg_if     cfg_csr ();
  pds_cfg_if     cfg_jacc ();
  pds_cfg_load_if #(
    .GROUPS (1),
    .FIELDS (2)
  ) load_fp ();
  pds_dmactl_if  dmactl ();
  pds_dbg_if     dbg ();
  pds_trace_if   trace ();
  rmode_e        rmode;
  logic          active_slot;
  logic          csr_pop;
  word_t         csr_pop_result;
  ctx_req_t      ctx_req;
  ctx_row_t      ctx_rdata;

  pds_scalar u_scalar (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .sissue           (sissue.scalar),
    .guard_s0         (guard_s0.user),
    .sel_s0           (sel_s0.user),
    .guard_s1         (guard_s1.user),
    .sel_s1           (sel_s1.user),
    .rd_ls_rs         (rd_ls_rs.scalar),
    .rd_ls_rt         (rd_ls_rt.scalar),
    .rd_fma           (rd_fma.scalar),
    .rd_alu           (rd_alu.scalar),
    .wr_ls            (swr_ls.scalar),
    .wr_alu           (swr_alu.scalar),
    .fflags_fma       (fflags_fma.scalar),
    .fflags_alu       (fflags_alu.scalar),
    .cfg_agu          (cfg_agu.master),
    .cfg_dma          (cfg_dma.master),
    .cfg_csr          (cfg_csr.master),
    .cfg_jacc         (cfg_jacc.master),
    .load_fp          (load_fp.target),
    .dma              (dmactl.core),
    .dbg              (dbg.scalar),
    .trace            (trace.scalar),
    .rmode_o          (rmode),
    .active_slot_i    (active_slot),
    .csr_pop_late_i   (1'b0),
    .csr_pop_o        (csr_pop),
    .csr_pop_result_i (csr_pop_result),
    .ctx_req_i        (ctx_req),
    .ctx_rdata_o      (ctx_rdata)
  );

  // PREDICATE FILE AND CONFIGURATION TARGETS
  // p0 is never written, so it reads all ones.
  pmask_t preds [NUM_PREGS];
  word_t  target_salt;

  assign guard_s0.data = preds[guard_s0.addr];
  assign sel_s0.data   = preds[sel_s0.addr];
  assign guard_s1.data = preds[guard_s1.addr];
  assign sel_s1.data   = preds[sel_s1.addr];

  assign cfg_agu.rd_data  = (cfg_agu.rd_group >= 5'd1 && cfg_agu.rd_group <= 5'd4)
                            ? target_value(cfg_agu.rd_group, cfg_agu.rd_field, target_salt) : '0;
  assign cfg_dma.rd_data  = (cfg_dma.rd_group == CFG_GRP_DMA)
                            ? target_value(cfg_dma.rd_group, cfg_dma.rd_field, target_salt) : '0;
  assign cfg_csr.rd_data  = (cfg_csr.rd_group == CFG_GRP_CSR)
                            ? target_value(cfg_csr.rd_group, cfg_csr.rd_field, target_salt) : '0;
  assign cfg_jacc.rd_data = (cfg_jacc.rd_group == CFG_GRP_JACC)
                            ? target_value(cfg_jacc.rd_group, cfg_jacc.rd_field, target_salt) : '0;

  // MODEL STATE
  typedef struct packed {
    logic        valid;
    opcode_t     op;
    logic [20:0] args;
    logic        has_ext;
    word_t       ext;
  } syl_t;

  typedef struct packed {
    logic        valid;
    ridx_t       index;
    word_t       data;
    logic [1:0]  latency;     // 2 or 3 for the ALU slot, LS loads take 4
  } vslot_wr_t;

  typedef struct {
    tag_t         tag;
    ridx_t        index;
    word_t        data;
    longint       first;
    longint       last;
    string        what;
  } expect_t;

  typedef struct {
    int unsigned  index;
    word_t        data;
    longint       land;
    int unsigned  writer;
  } pending_t;

  typedef struct {
    longint       at;
    int unsigned  port;
    ridx_t        index;
    word_t        data;
    tag_t         tag;
  } drive_t;

  typedef struct {
    logic [3:0]   value;
    longint       first;
    longint       last;
  } fp_expect_t;

  word_t       regs [NUM_SREGS];
  bit          known [NUM_SREGS];
  longint      ready_bundle [NUM_SREGS];   // first bundle that sees the newest write
  longint      land_cycle [NUM_SREGS];     // cycle from which the newest write is visible
  int unsigned pending_n [NUM_SREGS];
  int unsigned writer [NUM_SREGS];
  logic [2:0]  rm;
  logic [3:0]  flags;
  logic [3:0]  flags_before;

  // flags waiting for their write point, by the bundle at whose issue they land
  logic [3:0]  flag_pending [longint];
  longint      report_point [$];
  logic [3:0]  report_value [$];
  bit          ended;            // done has issued and no bundle followed yet
  bit          issued;           // a bundle has issued since reset
  int unsigned flag_landings;
  typedef struct {
    longint      at;
    int unsigned source;
    longint      op_bundle;
    logic [3:0]  value;
  } report_t;
  report_t     report_q [$];

  bit          land_bundle_used [PORTS][longint];
  bit          land_cycle_used [PORTS][longint];

  expect_t     expect_q [PORTS][$];
  pending_t    pending_q [$];
  drive_t      drive_q [$];
  fp_expect_t  fp_q [$];
  longint      dma_at [$];
  logic [2:0]  dma_code [$];
  ridx_t       recent [$];

  longint      cycle;
  longint      bundle;
  pc_t         pc;
  int unsigned gap_after;
  bit          commit_pending;
  bit          rm_written;       // the rounding mode changed in this cycle
  longint      quiet_until;      // writes of ops cut off by a reset may still land until then

  int unsigned errors;
  int unsigned checks;
  int unsigned writes_seen;
  int unsigned ops_issued [64];
  int unsigned distance_n [CLASSES][DISTANCES];
  int unsigned saves;
  int unsigned restores;
  int unsigned clears;

  // expected control outputs of the cycle
  bit          e_br;
  pc_t         e_target;
  bit          e_loop;
  logic [1:0]  e_level;
  word_t       e_count;
  pc_t         e_start;
  pc_t         e_end;
  bit          e_done;
  bit          e_commit;
  bit          e_go;
  logic [1:0]  e_channel;
  bit          e_cfg;
  logic [4:0]  e_group;
  logic [4:0]  e_field;
  word_t       e_cfg_data;
  tag_t        e_cfg_tag;

  // context reads in flight, two cycles to the answer
  bit          ctx_rd_valid [CTX_RD_LAT + 1];
  ctx_row_t    ctx_rd_want [CTX_RD_LAT + 1];
  int unsigned ctx_rd_row [CTX_RD_LAT + 1];
  ctx_row_t    saved_rows [2];

  // RANDOM NUMBERS
  logic [31:0] rng_state;

  function automatic logic [31:0] draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (draw() % 100) < percent;
  endfunction

  function automatic word_t corner_word();
    case (draw() % 16)
      0:       return 32'h0000_0000;
      1:       return 32'h0000_0001;
      2:       return 32'hFFFF_FFFF;
      3:       return 32'h7FFF_FFFF;
      4:       return 32'h8000_0000;
      5:       return 32'h8000_0001;
      6:       return 32'd31;
      7:       return 32'd32;
      8:       return 32'd33;
      9:       return 32'h0000_FFFF;
      10:      return 32'hFFFF_0000;
      11:      return 32'hFFFF_FFFE;
      default: return draw();
    endcase
  endfunction

  function automatic ctx_row_t draw_row();
    ctx_row_t value;
    for (int w = 0; w < CTX_ROW_W / 32; w++) value[32*w +: 32] = draw();
    return value;
  endfunction

  function automatic void mismatch(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("MISMATCH cycle %0d bundle %0d: %s", cycle, bundle, what);
  endfunction

  // SYLLABLE FIELDS
  function automatic word_t sext7(logic [6:0] value);
    return {{25{value[6]}}, value};
  endfunction

  function automatic word_t sext12(logic [11:0] value);
    return {{20{value[11]}}, value};
  endfunction

  function automatic logic [20:0] args_r(guard_t guard, ridx_t rd, ridx_t rs1, ridx_t rs2, logic [1:0] aux);
    return {guard, rd, rs1, rs2, aux};
  endfunction

  function automatic logic [20:0] args_i(guard_t guard, ridx_t rd, ridx_t rs1, logic [6:0] imm);
    return {guard, rd, rs1, imm};
  endfunction

  function automatic syl_t make_syl(opcode_t op, logic [20:0] args, bit has_ext, word_t ext);
    syl_t syl;
    syl.valid   = 1'b1;
    syl.op      = op;
    syl.args    = args;
    syl.has_ext = has_ext;
    syl.ext     = ext;
    return syl;
  endfunction

  // Decode copies the argument fields as they lie and sign-extends imm7 unless an
  // extension word follows.
  function automatic sop_t to_sop(syl_t syl, tag_t tag, pc_t at, pc_t next);
    sop_t sop;
    sop         = '0;
    sop.valid   = syl.valid;
    sop.op      = syl.op;
    sop.guard   = syl.args[20:17];
    sop.rd      = syl.args[16:12];
    sop.rs1     = syl.args[11:7];
    sop.rs2     = syl.args[6:2];
    sop.aux     = syl.args[1:0];
    sop.imm     = syl.has_ext ? syl.ext : sext7(syl.args[6:0]);
    sop.has_ext = syl.has_ext;
    sop.pc      = at;
    sop.next_pc = next;
    sop.tag     = tag;
    return sop;
  endfunction

  function automatic bit guard_true(logic [3:0] guard);
    return preds[guard[2:0]][0] != guard[3];
  endfunction

  // Registers an op reads, as the forms give them (r0 where a field is no register).
  function automatic void sources(syl_t syl, output ridx_t first, output ridx_t second);
    first  = '0;
    second = '0;
    if (!syl.valid) return;
    if (is_alu_r(syl.op) || is_mul(syl.op)) begin
      first  = syl.args[11:7];
      second = syl.args[6:2];
    end else if (is_alu_i(syl.op) && syl.op != S_LUI) begin
      first = syl.args[11:7];
    end else if (is_branch(syl.op)) begin
      first  = syl.args[16:12];
      second = syl.args[11:7];
    end else if (syl.op == S_JR || syl.op == S_CFG) begin
      first = syl.args[11:7];
    end else if (syl.op == S_LOOP) begin
      first = syl.args[14:10];
    end
  endfunction

  function automatic ridx_t destination(syl_t syl);
    if (!syl.valid || !writes_rd(syl.op)) return '0;
    if (syl.op == S_RDCFG) return syl.args[11:7];
    return syl.args[16:12];
  endfunction

  // LEGALITY (the three latency rules and the decode hold on a write port)
  function automatic bit can_read(ridx_t r);
    return r == 0 || (known[r] && ready_bundle[r] <= bundle);
  endfunction

  // Stimulus is built in the cycle before the one it issues in.
  function automatic bit port_free(int unsigned port, int unsigned lat);
    return !land_bundle_used[port].exists(bundle + lat) && !land_cycle_used[port].exists(cycle + 1 + lat);
  endfunction

  function automatic bit can_write(ridx_t r, int unsigned lat);
    return r == 0 || bundle + lat > ready_bundle[r];
  endfunction

  function automatic void note_read(ridx_t r);
    longint distance;
    if (r == 0) return;
    distance = bundle - ready_bundle[r];
    if (distance >= 0 && distance < DISTANCES) distance_n[writer[r]][distance]++;
  endfunction

  function automatic void reserve(int unsigned port, ridx_t r, int unsigned lat, int unsigned cls);
    if (land_bundle_used[port].exists(bundle + lat) || land_cycle_used[port].exists(cycle + lat)) begin
      $fatal(1, "stimulus lands two writes of port %0d together", port);
    end
    if (!can_write(r, lat)) $fatal(1, "stimulus writes r%0d out of order", r);
    land_bundle_used[port][bundle + lat] = 1'b1;
    land_cycle_used[port][cycle + lat]   = 1'b1;
    if (r != 0) begin
      ready_bundle[r] = bundle + lat;
      land_cycle[r]   = cycle + lat;
      writer[r]       = cls;
      recent.push_back(r);
      if (recent.size() > 8) void'(recent.pop_front());
    end
  endfunction

  function automatic void expect_write(int unsigned port, ridx_t r, word_t data, int unsigned lat, int unsigned cls,
                                       string what);
    pending_t pend;
    expect_t  want;
    if (r == 0) return;
    pend.index  = r;
    pend.data   = data;
    pend.land   = cycle + lat;
    pend.writer = cls;
    pending_q.push_back(pend);
    pending_n[r]++;
    want.tag   = tag_t'(bundle);
    want.index = r;
    want.data  = data;
    want.first = cycle;
    want.last  = cycle + lat;
    want.what  = what;
    expect_q[port].push_back(want);
  endfunction

  function automatic void expect_fp(logic [3:0] value);
    fp_expect_t want;
    // a cfg write and flags landing in one cycle give one report
    if (fp_q.size() > 0 && fp_q[fp_q.size()-1].first == cycle) begin
      fp_q[fp_q.size()-1].value = value;
      return;
    end
    want.value = value;
    want.first = cycle;
    want.last  = cycle + 1;
    fp_q.push_back(want);
  endfunction

  // EXECUTION OF ONE SYLLABLE
  function automatic word_t rdcfg_value(logic [4:0] group, logic [4:0] field);
    case (group)
      CFG_GRP_FP:   return (field == CFG_FP_RMODE) ? word_t'(rm) : word_t'(flags);
      CFG_GRP_KERN: return word_t'(active_slot);
      default:      return target_value(group, field, target_salt);
    endcase
  endfunction

  function automatic void execute(syl_t syl, int unsigned port, pc_t at, pc_t next);
    word_t  a;
    word_t  b;
    word_t  imm;
    ridx_t  rd;
    string  name;
    bit     on;
    if (!syl.valid) return;
    ops_issued[syl.op]++;
    imm  = syl.has_ext ? syl.ext : sext7(syl.args[6:0]);
    rd   = destination(syl);
    on   = guard_true(syl.args[20:17]);
    name = $sformatf("op %02h args %06h ext %0d:%08h tag %02h", syl.op, syl.args, syl.has_ext, syl.ext, tag_t'(bundle));
    a    = regs[syl.args[11:7]];
    b    = regs[syl.args[6:2]];

    if (is_alu_r(syl.op)) begin
      reserve(port, rd, 1, CLASS_ALU);
      if (on) expect_write(port, rd, alu(syl.op, a, b, preds[syl.args[1:0]][0]), 1, CLASS_ALU, name);
    end else if (is_alu_i(syl.op)) begin
      reserve(port, rd, 1, CLASS_ALU);
      if (on) expect_write(port, rd, alu(syl.op, a, imm, 1'b0), 1, CLASS_ALU, name);
    end else if (is_mul(syl.op)) begin
      reserve(port, rd, 3, CLASS_MUL);
      if (on) expect_write(port, rd, mul(syl.op, a, b), 3, CLASS_MUL, name);
    end else begin
      case (syl.op)
        S_BEQ, S_BNE, S_BLT, S_BGE, S_BLTU, S_BGEU: begin
          if (on && branch_taken(syl.op, regs[syl.args[16:12]], regs[syl.args[11:7]])) begin
            e_br     = 1'b1;
            e_target = at + pc_t'(imm);
          end
        end
        S_JAL: begin
          reserve(port, rd, 1, CLASS_ALU);
          if (on) begin
            e_br     = 1'b1;
            e_target = at + pc_t'(syl.has_ext ? syl.ext : sext12(syl.args[11:0]));
            expect_write(port, rd, word_t'(next), 1, CLASS_ALU, name);
          end
        end
        S_JR: begin
          if (on) begin
            e_br     = 1'b1;
            e_target = a[PC_W-1:0];
          end
        end
        S_LOOP, S_LOOPI: begin
          if (on) begin
            e_loop  = 1'b1;
            e_level = syl.args[16:15];
            if (syl.op == S_LOOP) e_count = regs[syl.args[14:10]];
            else e_count = syl.has_ext ? syl.ext : word_t'(syl.args[14:10]);
            e_start = next;
            e_end   = at + pc_t'(syl.args[9:0]);
          end
        end
        S_CFG, S_CFGI: begin
          if (on) begin
            word_t data;
            data       = (syl.op == S_CFG) ? regs[syl.args[11:7]] : syl.ext;
            e_cfg      = 1'b1;
            e_group    = syl.args[16:12];
            e_field    = syl.args[6:2];
            e_cfg_data = data;
            e_cfg_tag  = tag_t'(bundle);
            if (e_group == CFG_GRP_FP && e_field == CFG_FP_RMODE) begin
              rm         = data[2:0];
              rm_written = 1'b1;
            end else if (e_group == CFG_GRP_FP && e_field == CFG_FP_FLAGS) begin
              flags = data[3:0];
              expect_fp(flags);
            end
          end
        end
        S_RDCFG: begin
          reserve(port, rd, 1, CLASS_ALU);
          if (on) expect_write(port, rd, rdcfg_value(syl.args[16:12], syl.args[6:2]), 1, CLASS_ALU, name);
        end
        S_DMAGO: begin
          reserve(port, rd, 4, CLASS_DMA);
          if (on) begin
            logic [2:0] code;
            code      = 3'(draw() % 5);
            e_go      = 1'b1;
            e_channel = syl.args[1:0];
            dma_at.push_back(cycle + 2);
            dma_code.push_back(code);
            expect_write(port, rd, word_t'(code), 4, CLASS_DMA, name);
          end
        end
        S_DMAWAIT: begin
          reserve(port, rd, 1, CLASS_ALU);
          if (on) expect_write(port, rd, word_t'(dmactl.error[syl.args[1:0]]), 1, CLASS_ALU, name);
        end
        S_CSRPOP: begin
          reserve(port, rd, 1, CLASS_ALU);
          if (on) expect_write(port, rd, csr_pop_result, 1, CLASS_ALU, name);
        end
        S_DONE:   e_done = on;
        S_COMMIT: begin
          e_commit       = on;
          commit_pending = on;
        end
        default: ;
      endcase
    end
  endfunction

  // CYCLE
  function automatic void idle_inputs();
    sissue.s0        = '0;
    sissue.s1        = '0;
    swr_ls.en        = 1'b0;
    swr_alu.en       = 1'b0;
    swr_ls.addr      = ridx_t'(draw());
    swr_alu.addr     = ridx_t'(draw());
    swr_ls.data      = draw();
    swr_alu.data     = draw();
    sissue.bundle    = 1'b0;
    fflags_fma.en    = '0;
    fflags_alu.en    = '0;
    fflags_fma.flags = fflags_t'(draw());
    fflags_alu.flags = 16'(draw());
    fflags_fma.point = tag_t'(draw());
    fflags_alu.point = {4{tag_t'(draw())}};
    report_point.delete();
    report_value.delete();
    load_fp.load     = '0;
    load_fp.field_en = '0;
    ctx_req          = '0;
    dbg.sreg_req     = 1'b0;
    dmactl.result_valid = 1'b0;
    dmactl.result    = dma_result_e'(draw() % 5);
  endfunction

  function automatic void start_cycle();
    cycle++;
    rst_n = 1'b1;
    idle_inputs();
    e_br       = 1'b0;
    e_loop     = 1'b0;
    e_done     = 1'b0;
    e_commit   = 1'b0;
    e_go       = 1'b0;
    e_cfg      = 1'b0;
    rm_written = 1'b0;
    flags_before = flags;

    // writes landing now
    for (int k = pending_q.size() - 1; k >= 0; k--) begin
      if (pending_q[k].land <= cycle) begin
        regs[pending_q[k].index]  = pending_q[k].data;
        known[pending_q[k].index] = 1'b1;
        pending_n[pending_q[k].index]--;
        pending_q.delete(k);
      end
    end

    // vector-slot scalar writes due now
    for (int k = drive_q.size() - 1; k >= 0; k--) begin
      if (drive_q[k].at == cycle) begin
        if (drive_q[k].port == PORT_LS) begin
          swr_ls.en   = 1'b1;
          swr_ls.addr = drive_q[k].index;
          swr_ls.data = drive_q[k].data;
          swr_ls.tag  = drive_q[k].tag;
        end else begin
          swr_alu.en   = 1'b1;
          swr_alu.addr = drive_q[k].index;
          swr_alu.data = drive_q[k].data;
          swr_alu.tag  = drive_q[k].tag;
        end
        drive_q.delete(k);
      end
    end

    // flag reports of directed ops due now
    for (int k = report_q.size() - 1; k >= 0; k--) begin
      if (report_q[k].at == cycle) begin
        drive_report(report_q[k].source, report_q[k].op_bundle, report_q[k].value);
        report_q.delete(k);
      end
    end

    // DMA result, on the fixed cycle after dma.go
    if (dma_at.size() > 0 && dma_at[0] == cycle) begin
      dmactl.result_valid = 1'b1;
      dmactl.result       = dma_result_e'(dma_code[0]);
      void'(dma_at.pop_front());
      void'(dma_code.pop_front());
    end

    // Inputs whose sampling cycle the specification does not fix change only at
    // multiples of four, and the ops that read them issue one cycle away from that.
    if (cycle % 4 == 0) begin
      if (chance(30)) target_salt = draw();
      if (chance(10)) active_slot = ~active_slot;
      if (chance(30)) csr_pop_result = corner_word();
      if (chance(30)) dmactl.error = 4'(draw());
      if (chance(30)) dmactl.busy = 4'(draw());
    end
    if (chance(25)) preds[1 + draw() % (NUM_PREGS - 1)] = pmask_t'(draw());

    // read ports for the vector slots and the host
    rd_ls_rs.addr = ridx_t'(draw());
    rd_ls_rt.addr = ridx_t'(draw());
    rd_fma.addr   = ridx_t'(draw());
    rd_alu.addr   = ridx_t'(draw());
    dbg.sreg_addr = ridx_t'(draw());
  endfunction

  // A vector slot reads its scalar operand in its execute cycle, so every write is
  // on the read ports from its landing cycle.
  function automatic bit settled(ridx_t r);
    return r == 0 || (known[r] && pending_n[r] == 0 && land_cycle[r] <= cycle);
  endfunction

  function automatic void check_read(string port, ridx_t r, word_t seen);
    word_t want;
    if (!settled(r)) return;
    want = (r == 0) ? '0 : regs[r];
    checks++;
    if (seen !== want) mismatch($sformatf("%s read of r%0d: seen %08h want %08h", port, r, seen, want));
  endfunction

  function automatic void check_trace();
    // Writes of one port land in landing order, which is not issue order.
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int k = expect_q[port].size() - 1; k >= 0; k--) begin
        if (expect_q[port][k].last < cycle) begin
          mismatch($sformatf("port %0d: no write of r%0d = %08h by %s", port, expect_q[port][k].index,
                             expect_q[port][k].data, expect_q[port][k].what));
          expect_q[port].delete(k);
        end
      end
      if (trace.sreg_we[port] === 1'b1 && trace.sreg_addr[port] != 0) begin
        int found;
        writes_seen++;
        checks++;
        found = -1;
        foreach (expect_q[port][k]) begin
          if (found < 0 && expect_q[port][k].tag == trace.sreg_tag[port]
              && expect_q[port][k].index == trace.sreg_addr[port]) begin
            found = k;
          end
        end
        if (found < 0 && cycle > quiet_until) begin
          mismatch($sformatf("port %0d: unexpected write r%0d = %08h tag %02h", port, trace.sreg_addr[port],
                             trace.sreg_data[port], trace.sreg_tag[port]));
        end else if (found >= 0) begin
          expect_t want;
          want = expect_q[port][found];
          expect_q[port].delete(found);
          if (want.first > cycle || trace.sreg_data[port] !== want.data) begin
            mismatch($sformatf("port %0d: write r%0d = %08h tag %02h, want %08h from cycle %0d to %0d, %s",
                               port, trace.sreg_addr[port], trace.sreg_data[port], trace.sreg_tag[port],
                               want.data, want.first, want.last, want.what));
          end
        end
      end else if (trace.sreg_we[port] !== 1'b1 && trace.sreg_we[port] !== 1'b0) begin
        mismatch($sformatf("port %0d: write enable %b", port, trace.sreg_we[port]));
      end
    end

    // FP status reports
    while (fp_q.size() > 0 && fp_q[0].last < cycle) begin
      mismatch($sformatf("no FP status report of %h", fp_q[0].value));
      void'(fp_q.pop_front());
    end
    if (trace.fpstat_we === 1'b1) begin
      checks++;
      if (fp_q.size() > 0 && fp_q[0].first <= cycle && 4'(trace.fpstat) == fp_q[0].value) begin
        void'(fp_q.pop_front());
      end else if (4'(trace.fpstat) != flags && 4'(trace.fpstat) != flags_before) begin
        mismatch($sformatf("FP status report %h, model %h", trace.fpstat, flags));
      end
    end
  endfunction

  function automatic void check_control();
    checks++;
    if (sissue.br_valid !== e_br || (e_br && sissue.br_target !== e_target)) begin
      mismatch($sformatf("branch %b to %04h, want %b to %04h", sissue.br_valid, sissue.br_target, e_br, e_target));
    end
    if (sissue.loop_valid !== e_loop || (e_loop && (sissue.loop_level !== e_level || sissue.loop_count !== e_count
        || sissue.loop_start !== e_start || sissue.loop_end !== e_end))) begin
      mismatch($sformatf("loop %b level %0d count %08h start %04h end %04h, want %b %0d %08h %04h %04h",
                         sissue.loop_valid, sissue.loop_level, sissue.loop_count, sissue.loop_start,
                         sissue.loop_end, e_loop, e_level, e_count, e_start, e_end));
    end
    if (sissue.done !== e_done) mismatch($sformatf("done %b, want %b", sissue.done, e_done));
    if (sissue.commit !== e_commit) mismatch($sformatf("commit %b, want %b", sissue.commit, e_commit));
    if (dmactl.go !== e_go || (e_go && dmactl.go_channel !== e_channel)) begin
      mismatch($sformatf("dma.go %b channel %0d, want %b channel %0d", dmactl.go, dmactl.go_channel, e_go,
                         e_channel));
    end
    check_cfg_target("stream", cfg_agu.wr_en, cfg_agu.wr_group, cfg_agu.wr_field, cfg_agu.wr_data, cfg_agu.wr_tag,
                     e_group >= 5'd1 && e_group <= 5'd4);
    check_cfg_target("DMA", cfg_dma.wr_en, cfg_dma.wr_group, cfg_dma.wr_field, cfg_dma.wr_data, cfg_dma.wr_tag,
                     e_group == CFG_GRP_DMA);
    check_cfg_target("CSR", cfg_csr.wr_en, cfg_csr.wr_group, cfg_csr.wr_field, cfg_csr.wr_data, cfg_csr.wr_tag,
                     e_group == CFG_GRP_CSR);
    check_cfg_target("JACC", cfg_jacc.wr_en, cfg_jacc.wr_group, cfg_jacc.wr_field, cfg_jacc.wr_data,
                     cfg_jacc.wr_tag, e_group == CFG_GRP_JACC);
    if (!rm_written) begin
      rmode_e want;
      want = (rm > 3'(RM_RMM)) ? RM_RNE : rmode_e'(rm);
      if (rmode !== want) mismatch($sformatf("rounding mode in use %0d, want %0d", rmode, want));
    end
  endfunction

  // A target must see the write of its own group, and may see another group's
  // write only where the master broadcasts it with that group.
  function automatic void check_cfg_target(string name, logic en, logic [4:0] group, logic [4:0] field, word_t data,
                                           tag_t tag, bit owner);
    if (e_cfg && owner) begin
      if (en !== 1'b1 || group !== e_group || field !== e_field || data !== e_cfg_data || tag !== e_cfg_tag) begin
        mismatch($sformatf("%s cfg write %b group %0d field %0d data %08h tag %02h, want group %0d field %0d %08h %02h",
                           name, en, group, field, data, tag, e_group, e_field, e_cfg_data, e_cfg_tag));
      end
    end else if (en !== 1'b0 && !(e_cfg && en === 1'b1 && group === e_group)) begin
      mismatch($sformatf("%s cfg write %b group %0d field %0d with no write of its group", name, en, group, field));
    end
  endfunction

  function automatic ctx_row_t scalar_row(int unsigned row);
    ctx_row_t value;
    value = '0;
    if (row == ROW_SREG) begin
      for (int i = 1; i < NUM_SREGS; i++) value[32*i +: 32] = regs[i];
    end else if (row == ROW_CORE) begin
      value[RMODE_LSB +: 3] = rm;
      value[FLAGS_LSB +: 4] = flags;
      for (int unsigned entry = 1; entry <= PENDING; entry++) begin
        if (flag_pending.exists(bundle - 1 + entry)) value[PENDING_LSB + 4*(entry-1) +: 4] = flag_pending[bundle - 1 + entry];
      end
    end
    return value;
  endfunction

  function automatic void finish_cycle();
    check_control();
    check_trace();
    check_read("LS rs", rd_ls_rs.addr, rd_ls_rs.data);
    check_read("LS rt", rd_ls_rt.addr, rd_ls_rt.data);
    check_read("FMA", rd_fma.addr, rd_fma.data);
    check_read("ALU", rd_alu.addr, rd_alu.data);
    if (dbg.sreg_req) check_read("debug", dbg.sreg_addr, dbg.sreg_data);

    // context row answers
    checks++;
    if (ctx_rd_valid[CTX_RD_LAT]) begin
      if (ctx_rdata !== ctx_rd_want[CTX_RD_LAT]) begin
        mismatch($sformatf("context row %0d: seen %h want %h", ctx_rd_row[CTX_RD_LAT], ctx_rdata,
                           ctx_rd_want[CTX_RD_LAT]));
      end
      if (ctx_rd_row[CTX_RD_LAT] == ROW_SREG) saved_rows[0] = ctx_rdata;
      if (ctx_rd_row[CTX_RD_LAT] == ROW_CORE) saved_rows[1] = ctx_rdata;
    end else if (ctx_rdata !== '0) begin
      mismatch($sformatf("context row data outside a read: %h", ctx_rdata));
    end
    for (int k = CTX_RD_LAT; k > 0; k--) begin
      ctx_rd_valid[k] = ctx_rd_valid[k-1];
      ctx_rd_want[k]  = ctx_rd_want[k-1];
      ctx_rd_row[k]   = ctx_rd_row[k-1];
    end
    ctx_rd_valid[0] = 1'b0;
  endfunction

  // ACTIONS OF ONE CYCLE
  // The sequence tasks name what the next cycle does, and a single clocked process
  // carries it out and runs the checks.
  typedef enum int unsigned {
    ACT_IDLE,
    ACT_ISSUE,
    ACT_STALL,
    ACT_PAGE,
    ACT_CTX_READ,
    ACT_CTX_WRITE,
    ACT_CLEAR,
    ACT_DEBUG,
    ACT_RESET
  } act_e;

  act_e        act_kind;
  syl_t        act_s0;
  syl_t        act_s1;
  vslot_wr_t   act_ls;
  vslot_wr_t   act_valu;
  int unsigned act_flags;
  int unsigned act_row;
  ctx_row_t    act_data;
  bit          started;
  event        cycle_done;

  task automatic tick(act_e kind);
    act_kind = kind;
    @(cycle_done);
  endtask

  function automatic void take_row(int unsigned row, ctx_row_t data);
    if (row == ROW_SREG) begin
      for (int i = 1; i < NUM_SREGS; i++) begin
        regs[i]       = data[32*i +: 32];
        known[i]      = 1'b1;
        land_cycle[i] = cycle + 1;
      end
    end else if (row == ROW_CORE) begin
      rm    = data[RMODE_LSB +: 3];
      flags = data[FLAGS_LSB +: 4];
      flag_pending.delete();
      for (int unsigned entry = 1; entry <= PENDING; entry++) begin
        if (data[PENDING_LSB + 4*(entry-1) +: 4] != '0) flag_pending[bundle - 1 + entry] = data[PENDING_LSB + 4*(entry-1) +: 4];
      end
      ended = 1'b0;
    end
  endfunction

  function automatic void perform(act_e kind);
    case (kind)
      ACT_ISSUE: issue_now(act_s0, act_s1, act_ls, act_valu, act_flags);
      ACT_STALL: sticky_flags(15, 1'b0);
      ACT_PAGE:  page_load();
      ACT_CTX_READ: begin
        ctx_req.rd      = 1'b1;
        ctx_req.row     = ctx_ridx_t'(act_row);
        ctx_rd_valid[0] = 1'b1;
        ctx_rd_want[0]  = scalar_row(act_row);
        ctx_rd_row[0]   = act_row;
      end
      ACT_CTX_WRITE: begin
        ctx_req.wr   = 1'b1;
        ctx_req.row  = ctx_ridx_t'(act_row);
        ctx_req.data = act_data;
        rm_written   = 1'b1;
        take_row(act_row, act_data);
      end
      ACT_CLEAR: begin
        ctx_req.clear = 1'b1;
        rm            = 3'(RM_RNE);
        flags         = '0;
        flag_pending.delete();
        ended         = 1'b0;
        rm_written    = 1'b1;
        for (int i = 1; i < NUM_SREGS; i++) known[i] = 1'b0;
      end
      ACT_RESET: begin
        rst_n       = 1'b0;
        rm          = 3'(RM_RNE);
        flags       = '0;
        flag_pending.delete();
        report_q.delete();
        ended       = 1'b0;
        issued      = 1'b0;
        rm_written  = 1'b1;
        quiet_until = cycle + MAX_LAT;
        pending_q.delete();
        drive_q.delete();
        fp_q.delete();
        dma_at.delete();
        dma_code.delete();
        foreach (expect_q[port]) expect_q[port].delete();
        for (int i = 1; i < NUM_SREGS; i++) begin
          known[i]     = 1'b0;
          pending_n[i] = 0;
        end
      end
      ACT_DEBUG: begin
        dbg.sreg_req  = 1'b1;
        dbg.sreg_addr = ridx_t'(act_row);
        rd_alu.addr   = ridx_t'(act_row);
        rd_fma.addr   = ridx_t'(NUM_SREGS - 1 - act_row);
      end
      default: ;
    endcase
    if (kind != ACT_ISSUE && kind != ACT_RESET) land_flags(1'b0, 1'b0);
  endfunction

  always begin
    @(posedge clk);
    #1;
    if (started) begin
      start_cycle();
      perform(act_kind);
      act_kind = ACT_IDLE;
      #4;
      finish_cycle();
    end
    ->cycle_done;
  end

  // BUNDLES
  // Decode issues nothing in the cycle after a control bundle, and three more after a
  // taken branch. A commit holds issue until the page load, which may come in its gap.
  function automatic void issue_now(syl_t s0, syl_t s1, vslot_wr_t ls, vslot_wr_t valu, int unsigned flag_percent);
    pc_t   next;
    ridx_t a;
    ridx_t b;
    next = pc + pc_t'(1 + draw() % MAX_BUNDLE_WORDS);
    sissue.bundle = 1'b1;
    if (flag_percent > 0) sticky_flags(flag_percent, 1'b1);

    // self-check of the stimulus against the latency rules
    sources(s0, a, b);
    if (!can_read(a) || !can_read(b)) $fatal(1, "stimulus reads a register in flight (S0 op %02h)", s0.op);
    note_read(a);
    note_read(b);
    sources(s1, a, b);
    if (!can_read(a) || !can_read(b)) $fatal(1, "stimulus reads a register in flight (S1 op %02h)", s1.op);
    note_read(a);
    note_read(b);

    sissue.s0 = to_sop(s0, tag_t'(bundle), pc, next);
    sissue.s1 = to_sop(s1, tag_t'(bundle), pc, next);
    execute(s0, PORT_S0, pc, next);
    execute(s1, PORT_S1, pc, next);

    if (ls.valid) vslot_write(PORT_LS, ls.index, ls.data, LS_LOAD_LAT);
    if (valu.valid) vslot_write(PORT_ALU, valu.index, valu.data, valu.latency);

    gap_after = 0;
    if (e_br) gap_after = 4;
    else if (s0.valid && (is_branch(s0.op) || s0.op inside {S_JAL, S_JR, S_LOOP, S_LOOPI, S_DONE})) gap_after = 1;
    else if (commit_pending) gap_after = 1 + draw() % 3;

    land_flags(1'b1, e_done);
    issued = 1'b1;
    bundle++;
    pc = e_br ? e_target : next;
  endfunction

  task automatic issue(syl_t s0, syl_t s1, vslot_wr_t ls, vslot_wr_t valu, int unsigned flag_percent = 0);
    act_s0    = s0;
    act_s1    = s1;
    act_ls    = ls;
    act_valu  = valu;
    act_flags = flag_percent;
    tick(ACT_ISSUE);
    hold();
  endtask

  // The vector slots drive their port in the cycle before the landing bundle.
  function automatic void vslot_write(int unsigned port, ridx_t r, word_t data, int unsigned lat);
    drive_t  drive;
    expect_t want;
    reserve(port, r, lat, (port == PORT_LS) ? CLASS_LS : CLASS_VALU);
    drive.at    = cycle + lat - 1;
    drive.port  = port;
    drive.index = r;
    drive.data  = data;
    drive.tag   = tag_t'(bundle);
    drive_q.push_back(drive);
    if (r != 0) begin
      pending_t pend;
      pend.index  = r;
      pend.data   = data;
      pend.land   = cycle + lat;
      pend.writer = (port == PORT_LS) ? CLASS_LS : CLASS_VALU;
      pending_q.push_back(pend);
      pending_n[r]++;
      want.tag   = drive.tag;
      want.index = r;
      want.data  = data;
      want.first = drive.at;
      want.last  = drive.at + 1;
      want.what  = (port == PORT_LS) ? "LS port write" : "ALU port write";
      expect_q[port].push_back(want);
    end
  endfunction

  task automatic hold();
    for (int unsigned k = 0; k < gap_after; k++) tick((commit_pending && k == 0 && chance(70)) ? ACT_PAGE : ACT_IDLE);
    gap_after      = 0;
    commit_pending = 1'b0;
  endtask

  function automatic void page_load();
    load_fp.load        = 1'b1;
    load_fp.field_en[0] = 2'(1 + draw() % 3);
    load_fp.data[0][0]  = draw();
    load_fp.data[0][1]  = draw();
    if (load_fp.field_en[0][0]) begin
      rm         = load_fp.data[0][0][2:0];
      rm_written = 1'b1;
    end
    if (load_fp.field_en[0][1] && flags != load_fp.data[0][1][3:0]) begin
      flags = load_fp.data[0][1][3:0];
      expect_fp(flags);
    end else if (load_fp.field_en[0][1]) begin
      flags = load_fp.data[0][1][3:0];
    end
  endfunction

  task automatic stall();
    tick(ACT_STALL);
  endtask

  function automatic int unsigned source_latency(int unsigned source);
    case (source)
      0:       return LAT_VFMA;
      1:       return LAT_SEG;
      2:       return LAT_JACCRD;
      3:       return LAT_VALU_C;
      default: return LAT_VALU_B;
    endcase
  endfunction

  // Drives one report of an op of the bundle given and notes its write point.
  function automatic void drive_report(int unsigned source, longint op_bundle, logic [3:0] value);
    longint point;
    point = op_bundle + source_latency(source) - 1;
    if (source == 0) begin
      fflags_fma.en[0]    = 1'b1;
      fflags_fma.flags[0] = value;
      fflags_fma.tag[0]   = tag_t'(op_bundle);
      fflags_fma.point[0] = tag_t'(point);
    end else begin
      fflags_alu.en[source-1]    = 1'b1;
      fflags_alu.flags[source-1] = value;
      fflags_alu.tag[source-1]   = tag_t'(op_bundle);
      fflags_alu.point[source-1] = tag_t'(point);
    end
    report_point.push_back(point);
    report_value.push_back(value);
  endfunction

  // Random reports of ops whose write point is at most their latency away. In a
  // cycle without issue the write point still lies ahead, as a slot never reports late.
  function automatic void sticky_flags(int unsigned percent, bit issuing);
    longint now;
    now = issuing ? bundle : bundle - 1;
    if (!issued) return;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (chance(percent)) begin
        int unsigned lat;
        int unsigned left;
        lat  = source_latency(source);
        left = issuing ? draw() % lat : 1 + draw() % (lat - 1);
        if (now + left - (lat - 1) >= 0) drive_report(source, now + left - (lat - 1), 4'(draw()));
      end
    end
  endfunction

  // Flags land when their bundle issues, after its own cfg write, and all at once after done.
  function automatic void land_flags(bit issuing, bit done_now);
    logic [3:0] landing;
    bit         flush;
    flush   = ended || done_now;
    landing = '0;
    if (issuing && flag_pending.exists(bundle)) begin
      landing |= flag_pending[bundle];
      flag_pending.delete(bundle);
    end
    foreach (report_point[k]) begin
      if (report_value[k] == '0) continue;
      if (flush || (issuing && report_point[k] == bundle)) begin
        landing |= report_value[k];
      end else begin
        if (!flag_pending.exists(report_point[k])) flag_pending[report_point[k]] = '0;
        flag_pending[report_point[k]] |= report_value[k];
      end
    end
    if (flush) begin
      foreach (flag_pending[b]) landing |= flag_pending[b];
      flag_pending.delete();
    end
    if (landing != '0) flag_landings++;
    if ((flags | landing) != flags) begin
      flags = flags | landing;
      expect_fp(flags);
    end
    if (done_now) ended = 1'b1;
    else if (issuing) ended = 1'b0;
  endfunction

  // Drains every op in flight and the flag reports.
  task automatic drain();
    while (pending_q.size() > 0 || drive_q.size() > 0 || dma_at.size() > 0) tick(ACT_IDLE);
    repeat (3) tick(ACT_IDLE);
  endtask

  // RANDOM OPS
  function automatic ridx_t pick_source();
    ridx_t r;
    ridx_t landing [$];
    for (int i = 1; i < NUM_SREGS; i++) if (known[i] && ready_bundle[i] == bundle) landing.push_back(ridx_t'(i));
    for (int attempt = 0; attempt < 6; attempt++) begin
      int unsigned pick;
      pick = draw() % 100;
      if (pick < 45 && landing.size() > 0) r = landing[draw() % landing.size()];
      else if (pick < 75 && recent.size() > 0) r = recent[draw() % recent.size()];
      else r = ridx_t'(draw());
      if (can_read(r)) return r;
    end
    return '0;
  endfunction

  function automatic bit pick_dest(int unsigned lat, ridx_t taken [$], output ridx_t r);
    for (int attempt = 0; attempt < 6; attempt++) begin
      bit clash;
      r = chance(4) ? ridx_t'(0) : ridx_t'(1 + draw() % (NUM_SREGS - 1));
      clash = 1'b0;
      foreach (taken[k]) if (taken[k] == r && r != 0) clash = 1'b1;
      if (!clash && can_write(r, lat)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic guard_t pick_guard();
    guard_t guard;
    if (chance(65)) return '0;
    guard.neg  = chance(50);
    guard.preg = pidx_t'(draw());
    return guard;
  endfunction

  function automatic opcode_t pick_alu_r();
    return opcode_t'(S_ADD + draw() % (S_MAX - S_ADD + 1));
  endfunction

  function automatic opcode_t pick_alu_i();
    opcode_t table_i [10] = '{S_ADDI, S_ANDI, S_ORI, S_XORI, S_SLLI, S_SRLI, S_SRAI, S_SLTI, S_SLTIU, S_LUI};
    return table_i[draw() % 10];
  endfunction

  // An op for one slot, or an absent syllable when no legal choice turned up.
  function automatic syl_t random_syl(bit slot0, ridx_t taken [$], bit fp_busy, bit slow_ok);
    syl_t    syl;
    opcode_t op;
    int unsigned kind;
    ridx_t   rd;
    ridx_t   rs1;
    ridx_t   rs2;
    bit      found;
    guard_t  guard;
    syl   = '0;
    guard = pick_guard();
    kind  = draw() % 100;
    if (!slot0) kind = kind % 60;
    rs1 = pick_source();
    rs2 = pick_source();

    if (kind < 28) begin
      op = pick_alu_r();
      found = pick_dest(1, taken, rd);
      if (!found || !port_free(slot0 ? PORT_S0 : PORT_S1, 1)) return syl;
      return make_syl(op, args_r(guard, rd, rs1, rs2, 2'(draw())), 1'b0, '0);
    end else if (kind < 46) begin
      bit has_ext;
      op = pick_alu_i();
      found = pick_dest(1, taken, rd);
      if (!found || !port_free(slot0 ? PORT_S0 : PORT_S1, 1)) return syl;
      has_ext = chance(30);
      return make_syl(op, args_i(guard, rd, rs1, 7'(corner_word() ^ (draw() & 32'h1)) ), has_ext, corner_word());
    end else if (kind < 60) begin
      op = opcode_t'(S_MUL + draw() % 4);
      found = pick_dest(3, taken, rd);
      if (!found || !port_free(slot0 ? PORT_S0 : PORT_S1, 3)) return syl;
      return make_syl(op, args_r(guard, rd, rs1, rs2, 2'(draw())), 1'b0, '0);
    end else if (kind < 66) begin
      op = opcode_t'(S_BEQ + draw() % 6);
      return make_syl(op, args_i(guard, rs1, rs2, 7'(draw())), chance(20), word_t'(draw() % 256) - 128);
    end else if (kind < 68) begin
      found = pick_dest(1, taken, rd);
      if (!found || !port_free(PORT_S0, 1)) return syl;
      return make_syl(S_JAL, {guard, rd, 12'(draw())}, chance(20), word_t'(draw() % 4096) - 2048);
    end else if (kind < 70) begin
      return make_syl(S_JR, args_r(guard, 5'(draw()), rs1, 5'(draw()), 2'(draw())), 1'b0, '0);
    end else if (kind < 73) begin
      logic [1:0] level;
      level = 2'(draw() % NUM_LOOPS);
      if (chance(50)) begin
        return make_syl(S_LOOP, {guard, level, rs1, 10'(draw())}, 1'b0, '0);
      end
      return make_syl(S_LOOPI, {guard, level, 5'(draw()), 10'(draw())}, chance(30), corner_word());
    end else if (kind < 79) begin
      logic [4:0] group;
      logic [4:0] field;
      group = 5'(draw() % 9);
      if (write_fields(group) == 0 || (fp_busy && group == CFG_GRP_FP)) group = CFG_GRP_AGU0;
      field = 5'(draw() % write_fields(group));
      if (chance(50)) return make_syl(S_CFG, {guard, group, rs1, field, 2'(draw())}, 1'b0, '0);
      return make_syl(S_CFGI, {guard, group, 5'(draw()), field, 2'(draw())}, 1'b1, corner_word());
    end else if (kind < 87) begin
      logic [4:0] group;
      logic [4:0] field;
      group = 5'(draw() % 9);
      if (group == CFG_GRP_KERN && !slow_ok) group = CFG_GRP_JACC;
      if (group == CFG_GRP_FP && fp_busy) group = CFG_GRP_CSR;
      field = 5'(draw() % read_fields(group));
      found = pick_dest(1, taken, rd);
      if (!found || !port_free(PORT_S0, 1)) return syl;
      return make_syl(S_RDCFG, {guard, group, rd, field, 2'(draw())}, 1'b0, '0);
    end else if (kind < 90) begin
      found = pick_dest(4, taken, rd);
      if (!found || !port_free(PORT_S0, 4)) return syl;
      return make_syl(S_DMAGO, args_r(guard, rd, 5'(draw()), 5'(draw()), 2'(draw())), 1'b0, '0);
    end else if (kind < 93) begin
      logic [1:0] channel;
      channel = 2'(draw());
      found = pick_dest(1, taken, rd);
      if (!found || !port_free(PORT_S0, 1) || !slow_ok || dmactl.busy[channel]) return syl;
      return make_syl(S_DMAWAIT, args_r(guard, rd, 5'(draw()), 5'(draw()), channel), 1'b0, '0);
    end else if (kind < 96) begin
      found = pick_dest(1, taken, rd);
      if (!found || !port_free(PORT_S0, 1) || !slow_ok) return syl;
      return make_syl(S_CSRPOP, args_r(guard, rd, 5'(draw()), 5'(draw()), 2'(draw())), 1'b0, '0);
    end else if (kind < 97) begin
      return make_syl(S_DONE, args_r(guard, 5'(draw()), 5'(draw()), 5'(draw()), 2'(draw())), 1'b0, '0);
    end else if (kind < 98) begin
      return make_syl(S_COMMIT, args_r(guard, 5'(draw()), 5'(draw()), 5'(draw()), 2'(draw())), 1'b0, '0);
    end
    return make_syl(S_NOP, args_r(guard, 5'(draw()), 5'(draw()), 5'(draw()), 2'(draw())), 1'b0, '0);
  endfunction

  task automatic random_bundle();
    syl_t      s0;
    syl_t      s1;
    vslot_wr_t ls;
    vslot_wr_t valu;
    ridx_t     taken [$];
    bit        slow_ok;
    bit        fp_busy;
    longint    next_cycle;

    // issue happens in the next cycle, which decides what may be sampled in it
    next_cycle = cycle + 1;
    slow_ok    = (next_cycle % 4 == 1) || (next_cycle % 4 == 2);
    fp_busy    = chance(12);

    s0 = '0;
    s1 = '0;
    ls = '0;
    valu = '0;
    if (chance(92)) begin
      s0 = random_syl(1'b1, taken, 1'b0, slow_ok);
      if (destination(s0) != 0) taken.push_back(destination(s0));
    end
    if (chance(85)) begin
      s1 = random_syl(1'b0, taken, 1'b0, slow_ok);
      if (destination(s1) != 0) taken.push_back(destination(s1));
    end
    if (chance(15)) begin
      ridx_t r;
      if (pick_dest(LS_LOAD_LAT, taken, r) && port_free(PORT_LS, LS_LOAD_LAT)) begin
        ls = '{valid: 1'b1, index: r, data: corner_word(), latency: 2'd0};
        if (r != 0) taken.push_back(r);
      end
    end
    if (chance(15)) begin
      ridx_t r;
      logic [1:0] lat;
      lat = chance(50) ? 2'd2 : 2'd3;
      if (pick_dest(lat, taken, r) && port_free(PORT_ALU, lat)) valu = '{valid: 1'b1, index: r, data: corner_word(), latency: lat};
    end
    issue(s0, s1, ls, valu, fp_busy ? 50 : 0);
  endtask

  // DIRECTED OPS
  task automatic empty_bundle();
    issue('0, '0, '0, '0);
  endtask

  // Places value in register r with lui and an extension word, from the slot given.
  function automatic syl_t lui(ridx_t r, word_t value);
    return make_syl(S_LUI, args_i('0, r, '0, '0), 1'b1, value);
  endfunction

  function automatic bit write_ready(ridx_t r, int unsigned lat, int unsigned port);
    return can_write(r, lat) && port_free(port, lat);
  endfunction

  // Empty bundles until the next bundle may write ra and rb on the ports given.
  task automatic settle(ridx_t ra, int unsigned lata, int unsigned porta, ridx_t rb = '0, int unsigned latb = 1,
                        int unsigned portb = PORT_S1);
    while (!write_ready(ra, lata, porta) || !write_ready(rb, latb, portb)) empty_bundle();
  endtask

  task automatic directed_alu();
    word_t corners [14] = '{32'h0, 32'h1, 32'h2, 32'h7FFF_FFFF, 32'h8000_0000, 32'hFFFF_FFFF, 32'hFFFF_FFFE,
                            32'd31, 32'd32, 32'd33, 32'h1234_5678, 32'h8000_0001, 32'h0000_FFFF, 32'hFFFF_0000};
    opcode_t r_ops [19] = '{S_ADD, S_SUB, S_AND, S_OR, S_XOR, S_SLL, S_SRL, S_SRA, S_SLT, S_SLTU, S_SEQ, S_SNE,
                            S_SEL, S_MIN, S_MAX, S_MUL, S_MULH, S_MULHU, S_MULHSU};
    opcode_t i_ops [10] = '{S_ADDI, S_ANDI, S_ORI, S_XORI, S_SLLI, S_SRLI, S_SRAI, S_SLTI, S_SLTIU, S_LUI};
    logic [6:0] imms [8] = '{7'h00, 7'h01, 7'h7F, 7'h1F, 7'h40, 7'h3F, 7'h20, 7'h21};

    // register-register ops on both slots, operands from the previous bundle
    foreach (r_ops[o]) begin
      int unsigned lat;
      lat = latency(r_ops[o]);
      foreach (corners[i]) begin
        foreach (corners[j]) begin
          settle(5'd1, 1, PORT_S0, 5'd2, 1, PORT_S1);
          issue(lui(5'd1, corners[i]), lui(5'd2, corners[j]), '0, '0);
          settle(5'd3, lat, PORT_S0, 5'd4, lat, PORT_S1);
          preds[1] = pmask_t'(j);
          preds[2] = pmask_t'(i);
          issue(make_syl(r_ops[o], args_r('0, 5'd3, 5'd1, 5'd2, 2'(i + j)), 1'b0, '0),
                make_syl(r_ops[o], args_r('0, 5'd4, 5'd2, 5'd1, 2'(i)), 1'b0, '0), '0, '0);
        end
      end
    end

    // immediate ops with imm7 in S0 and an extension word in S1
    foreach (i_ops[o]) begin
      foreach (corners[i]) begin
        foreach (imms[k]) begin
          settle(5'd5, 1, PORT_S0);
          issue(lui(5'd5, corners[i]), '0, '0, '0);
          settle(5'd6, 1, PORT_S0, 5'd7, 1, PORT_S1);
          issue(make_syl(i_ops[o], args_i('0, 5'd6, 5'd5, imms[k]), 1'b0, '0),
                make_syl(i_ops[o], args_i('0, 5'd7, 5'd5, imms[k]), 1'b1, corners[(i + k) % 14]), '0, '0);
        end
      end
    end
  endtask

  task automatic directed_control();
    word_t corners [8] = '{32'h0, 32'h1, 32'h7FFF_FFFF, 32'h8000_0000, 32'hFFFF_FFFF, 32'h8000_0001, 32'd5,
                           32'h0000_1FFF};
    // branches on signed and unsigned corners, with short and extension offsets
    for (int op = S_BEQ; op <= S_BGEU; op++) begin
      foreach (corners[i]) begin
        foreach (corners[j]) begin
          settle(5'd8, 1, PORT_S0, 5'd9, 1, PORT_S1);
          issue(lui(5'd8, corners[i]), lui(5'd9, corners[j]), '0, '0);
          pc = 13'h1000;
          issue(make_syl(opcode_t'(op), args_i('0, 5'd8, 5'd9, 7'(i * 8 + j)), (i + j) % 3 == 0,
                         word_t'((i - j) * 311)), '0, '0, '0);
        end
      end
    end

    // jal at both ends of off12, jr with upper bits set
    foreach (corners[i]) begin
      pc = 13'h1000;
      settle(5'd10, 1, PORT_S0);
      issue(make_syl(S_JAL, {4'h0, 5'd10, (i % 2 == 0) ? 12'h800 : 12'h7FF}, 1'b0, '0), '0, '0, '0);
      settle(5'd11, 1, PORT_S0);
      issue(lui(5'd11, corners[i] ^ 32'hFFFF_E000), '0, '0, '0);
      issue(make_syl(S_JR, args_r('0, 5'd0, 5'd11, 5'd0, 2'd0), 1'b0, '0), '0, '0, '0);
    end

    // loops from a register, from count5 and from an extension word
    foreach (corners[i]) begin
      settle(5'd12, 1, PORT_S0);
      issue(lui(5'd12, corners[i]), '0, '0, '0);
      issue(make_syl(S_LOOP, {4'h0, 2'(i % 3), 5'd12, 10'(1023 - i)}, 1'b0, '0), '0, '0, '0);
      issue(make_syl(S_LOOPI, {4'h0, 2'(i % 3), 5'(31 - i), 10'(i)}, 1'b0, '0), '0, '0, '0);
      issue(make_syl(S_LOOPI, {4'h0, 2'(i % 3), 5'(i), 10'(i * 97)}, 1'b1, corners[i]), '0, '0, '0);
    end

    // every guard form on an add in both slots
    for (int g = 0; g < 16; g++) begin
      for (int k = 1; k < NUM_PREGS; k++) preds[k] = pmask_t'(draw());
      settle(5'd13, 1, PORT_S0, 5'd14, 1, PORT_S1);
      issue(make_syl(S_ADDI, args_i(4'(g), 5'd13, 5'd0, 7'(g)), 1'b0, '0),
            make_syl(S_ADDI, args_i(4'(g ^ 8), 5'd14, 5'd0, 7'(g + 16)), 1'b0, '0), '0, '0);
      issue(make_syl(S_BEQ, args_i(4'(g), 5'd0, 5'd0, 7'h10), 1'b0, '0), '0, '0, '0);
      issue(make_syl(S_DONE, args_r(4'(g), 5'd0, 5'd0, 5'd0, 2'd0), 1'b0, '0), '0, '0, '0);
    end

    // FP group written with cfg and cfgi, read back with rdcfg
    for (int v = 0; v < 16; v++) begin
      settle(5'd15, 1, PORT_S0);
      issue(lui(5'd15, 32'hFFFF_FFF0 | v), '0, '0, '0);
      issue(make_syl(S_CFG, {4'h0, CFG_GRP_FP, 5'd15, CFG_FP_RMODE, 2'd0}, 1'b0, '0), '0, '0, '0);
      settle(5'd16, 1, PORT_S0);
      issue(make_syl(S_RDCFG, {4'h0, CFG_GRP_FP, 5'd16, CFG_FP_RMODE, 2'd0}, 1'b0, '0), '0, '0, '0);
      issue(make_syl(S_CFGI, {4'h0, CFG_GRP_FP, 5'd0, CFG_FP_FLAGS, 2'd0}, 1'b1, 32'hABCD_0000 | v * 5), '0, '0, '0);
      settle(5'd17, 1, PORT_S0);
      issue(make_syl(S_RDCFG, {4'h0, CFG_GRP_FP, 5'd17, CFG_FP_FLAGS, 2'd0}, 1'b0, '0), '0, '0, '0);
    end
  endtask

  // FLAGS ACROSS HOLDS
  // An op's flags against a write of the field and a read of it placed at each
  // bundle up to the write point and past it, with idle cycles at one point
  // between. The read value follows the write point in bundles, whatever the cycles.
  function automatic syl_t flags_write(word_t value);
    return make_syl(S_CFGI, {4'h0, CFG_GRP_FP, 5'd0, CFG_FP_FLAGS, 2'd0}, 1'b1, value);
  endfunction

  function automatic syl_t flags_read(ridx_t rd);
    return make_syl(S_RDCFG, {4'h0, CFG_GRP_FP, rd, CFG_FP_FLAGS, 2'd0}, 1'b0, '0);
  endfunction

  task automatic directed_flag_holds();
    int unsigned holds [2] = '{1, 4};
    for (int unsigned source = 0; source < SOURCES; source++) begin
      int unsigned lat;
      lat = source_latency(source);
      for (int unsigned write_at = 1; write_at <= lat; write_at++) begin
        for (int unsigned hold_at = 1; hold_at < lat; hold_at++) begin
          foreach (holds[h]) begin
            logic [3:0] raised;
            logic [3:0] want;
            raised = 4'(1 + draw() % 15);

            settle(5'd20, 1, PORT_S0);
            issue(flags_write(32'h0), '0, '0, '0);
            empty_bundle();

            // the op, reporting a fixed number of cycles after its issue
            empty_bundle();
            report_q.push_back('{at: cycle + lat - 1, source: source, op_bundle: bundle - 1, value: raised});

            for (int unsigned b = 1; b <= lat; b++) begin
              if (b == hold_at) repeat (holds[h]) tick(ACT_IDLE);
              if (b == write_at) issue(flags_write(32'h8), '0, '0, '0);
              else issue(flags_read(5'd20), '0, '0, '0);
            end
            issue(flags_read(5'd20), '0, '0, '0);

            // the write keeps the flags only when it comes before the write point
            want = (write_at < lat) ? (4'h8 | raised) : 4'h8;
            checks++;
            if (flags !== want) mismatch($sformatf("flags after a write at +%0d and a hold at +%0d: model %h, want %h",
                                                   write_at, hold_at, flags, want));
          end
        end
      end
    end
    drain();
  endtask

  // CONTEXT ROWS
  task automatic ctx_read_all();
    for (int unsigned row = 0; row < CTX_IMAGE_ROWS; row++) begin
      act_row = row;
      tick(ACT_CTX_READ);
    end
    repeat (CTX_RD_LAT + 1) tick(ACT_IDLE);
    saves++;
  endtask

  // Every row is written, in a shuffled order, with random bits outside the scalar fields.
  task automatic ctx_write_all(ctx_row_t sreg_row, ctx_row_t core_row);
    int unsigned order [CTX_IMAGE_ROWS];
    for (int unsigned k = 0; k < CTX_IMAGE_ROWS; k++) order[k] = k;
    for (int unsigned k = CTX_IMAGE_ROWS - 1; k > 0; k--) begin
      int unsigned j;
      int unsigned t;
      j = draw() % (k + 1);
      t = order[k];
      order[k] = order[j];
      order[j] = t;
    end
    foreach (order[k]) begin
      act_row  = order[k];
      act_data = draw_row();
      if (act_row == ROW_SREG) begin
        act_data[CTX_ROW_W-1:32] = sreg_row[CTX_ROW_W-1:32];
      end else if (act_row == ROW_CORE) begin
        act_data[RMODE_LSB +: 3] = core_row[RMODE_LSB +: 3];
        act_data[FLAGS_LSB +: 4] = core_row[FLAGS_LSB +: 4];
        act_data[PENDING_LSB +: 4*PENDING] = core_row[PENDING_LSB +: 4*PENDING];
      end
      tick(ACT_CTX_WRITE);
    end
    restores++;
  endtask

  task automatic ctx_clear();
    tick(ACT_CLEAR);
    clears++;
  endtask

  // Every register through the debug port and the FP group through rdcfg, once drained.
  task automatic check_drained();
    for (int r = 0; r < NUM_SREGS; r++) begin
      act_row = r;
      tick(ACT_DEBUG);
    end
    settle(5'd18, 1, PORT_S0);
    issue(make_syl(S_RDCFG, {4'h0, CFG_GRP_FP, 5'd18, CFG_FP_RMODE, 2'd0}, 1'b0, '0), '0, '0, '0);
    settle(5'd19, 1, PORT_S0);
    issue(make_syl(S_RDCFG, {4'h0, CFG_GRP_FP, 5'd19, CFG_FP_FLAGS, 2'd0}, 1'b0, '0), '0, '0, '0);
    drain();
  endtask

  task automatic run_random(int unsigned bundles);
    for (int unsigned k = 0; k < bundles; k++) begin
      if (chance(12)) stall();
      random_bundle();
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    int unsigned rounds;
    ctx_row_t    keep_sreg;
    ctx_row_t    keep_core;

    seed = 1;
    rounds = 12;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    rng_state = 32'hC0FF_EE00 ^ (seed * 32'h9E37_79B1);
    if (rng_state == 0) rng_state = 32'h1;
    errors = 0;
    checks = 0;
    writes_seen = 0;
    saves = 0;
    restores = 0;
    clears = 0;
    cycle = 0;
    bundle = 100;
    pc = '0;
    gap_after = 0;
    commit_pending = 1'b0;
    target_salt = draw();
    active_slot = 1'b0;
    csr_pop_result = '0;
    dmactl.busy = '0;
    dmactl.error = '0;
    swr_ls.tag = '0;
    swr_alu.tag = '0;
    fflags_fma.tag = '0;
    fflags_alu.tag = '0;
    load_fp.data = '0;
    dbg.vreg_req = 1'b0;
    dbg.vreg_addr = '0;
    dbg.vreg_word = '0;
    dbg.preg_addr = '0;
    foreach (preds[k]) preds[k] = (k == 0) ? '1 : pmask_t'(draw());
    foreach (ops_issued[k]) ops_issued[k] = 0;
    foreach (distance_n[c, d]) distance_n[c][d] = 0;
    foreach (ctx_rd_valid[k]) ctx_rd_valid[k] = 1'b0;
    for (int i = 0; i < NUM_SREGS; i++) begin
      regs[i] = '0;
      known[i] = (i == 0);
      ready_bundle[i] = 0;
      land_cycle[i] = 0;
      pending_n[i] = 0;
      writer[i] = CLASS_ALU;
    end
    rm = 3'(RM_RNE);
    flags = '0;
    quiet_until = 0;
    act_kind = ACT_IDLE;
    started = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    started = 1'b1;

    // reset values of the FP group
    check_drained();
    directed_alu();
    directed_control();
    drain();
    check_drained();
    directed_flag_holds();
    check_drained();

    for (int unsigned round = 0; round < rounds; round++) begin
      run_random(1500);
      drain();
      check_drained();

      // save the scalar rows, disturb them, restore and continue from them
      ctx_read_all();
      keep_sreg  = saved_rows[0];
      keep_core  = saved_rows[1];
      run_random(300);
      drain();
      if (round % 3 == 2) begin
        ctx_clear();
        check_drained();
        run_random(200);
        drain();
      end
      ctx_write_all(keep_sreg, keep_core);
      check_drained();

      // an image that was never saved
      if (round % 4 == 1) begin
        ctx_write_all(draw_row(), draw_row());
        check_drained();
      end
    end
    drain();

    // a reset with ops in flight returns the FP group to its reset value
    run_random(40);
    repeat (3) tick(ACT_RESET);
    run_random(300);
    drain();
    check_drained();

    // every op was issued, and every bypass distance of every writer class exercised
    for (int op = 0; op < 64; op++) begin
      if (writes_rd(opcode_t'(op)) || is_branch(opcode_t'(op))
          || opcode_t'(op) inside {S_NOP, S_JR, S_LOOP, S_LOOPI, S_CFG, S_CFGI, S_DONE, S_COMMIT}) begin
        checks++;
        if (ops_issued[op] == 0) mismatch($sformatf("op %02h never issued", op));
      end
    end
    foreach (distance_n[c, d]) begin
      checks++;
      if (distance_n[c][d] == 0) mismatch($sformatf("no read of writer class %0d at distance %0d", c, d));
    end

    $display("tb_pds_scalar seed %0d: %0d bundles, %0d cycles, %0d writes, %0d saves, %0d restores, %0d clears",
             seed, bundle - 100, cycle, writes_seen, saves, restores, clears);
    for (int c = 0; c < CLASSES; c++) begin
      $display("tb_pds_scalar bypass reads of class %0d at distance 0, 1, 2: %0d %0d %0d", c, distance_n[c][0],
               distance_n[c][1], distance_n[c][2]);
    end
    $display("tb_pds_scalar flag landings %0d", flag_landings);
    $display("tb_pds_scalar checks %0d errors %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
