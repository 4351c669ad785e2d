// Opcode tables and write-port numbering used inside decode.
package pds_decode_pkg;
  import pds_pkg::*;

  // ---------------------------------------------------------------------------
  // WRITE PORTS OF THE RESERVATION TABLE
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_WPORTS  = 8;
  localparam int unsigned WPORT_S0    = 0;
  localparam int unsigned WPORT_S1    = 1;
  localparam int unsigned WPORT_LS_S  = 2;
  localparam int unsigned WPORT_ALU_S = 3;
  localparam int unsigned WPORT_LS_V  = 4;
  localparam int unsigned WPORT_FMA_V = 5;
  localparam int unsigned WPORT_ALU_V = 6;
  localparam int unsigned WPORT_ALU_P = 7;

  localparam int unsigned LAT_W = $clog2(MAX_LAT + 1);
  typedef logic [LAT_W-1:0] lat_t;

  // Stores are done with the banks in c+2, and sb in c+3.
  localparam int unsigned LAT_STORE = 3;

  // ---------------------------------------------------------------------------
  // SCALAR OPS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FORM_R,
    FORM_I,
    FORM_B,
    FORM_J,
    FORM_COUNT,
    FORM_CFG
  } sform_e;

  typedef struct packed {
    logic   undefined;
    logic   reserved;
    logic   s0_only;
    logic   writes_rd;
    logic   rd_in_rs1;   // rdcfg names rd in bits 11:7
    logic   branch;
    logic   hold_next;
    logic   needs_ext;
    sform_e form;
    lat_t   lat;
  } sop_info_t;

  function automatic sop_info_t sop_info(input opcode_t op);
    sop_info_t info;
    info      = '0;
    info.form = FORM_R;
    info.lat  = lat_t'(LAT_SALU);
    unique case (op) inside
      S_NOP: ;
      [S_ADD:S_MAX]: begin
        info.writes_rd = 1'b1;
      end
      S_ADDI, [S_ANDI:S_LUI]: begin
        info.writes_rd = 1'b1;
        info.form      = FORM_I;
      end
      S_MUL, S_MULH, S_MULHU, S_MULHSU: begin
        info.writes_rd = 1'b1;
        info.lat       = lat_t'(LAT_SMUL);
      end
      S_BEQ, S_BNE, S_BLT, S_BGE, S_BLTU, S_BGEU: begin
        info.s0_only   = 1'b1;
        info.branch    = 1'b1;
        info.hold_next = 1'b1;
        info.form      = FORM_B;
      end
      S_JAL: begin
        info.s0_only   = 1'b1;
        info.branch    = 1'b1;
        info.hold_next = 1'b1;
        info.writes_rd = 1'b1;
        info.form      = FORM_J;
      end
      S_JR: begin
        info.s0_only   = 1'b1;
        info.branch    = 1'b1;
        info.hold_next = 1'b1;
      end
      S_LOOP: begin
        info.s0_only   = 1'b1;
        info.hold_next = 1'b1;
      end
      S_LOOPI: begin
        info.s0_only   = 1'b1;
        info.hold_next = 1'b1;
        info.form      = FORM_COUNT;
      end
      S_CFG: begin
        info.s0_only = 1'b1;
        info.form    = FORM_CFG;
      end
      S_CFGI: begin
        info.s0_only   = 1'b1;
        info.needs_ext = 1'b1;
        info.form      = FORM_CFG;
      end
      S_RDCFG: begin
        info.s0_only   = 1'b1;
        info.writes_rd = 1'b1;
        info.rd_in_rs1 = 1'b1;
        info.form      = FORM_CFG;
      end
      S_DMAGO: begin
        info.s0_only   = 1'b1;
        info.writes_rd = 1'b1;
        info.lat       = lat_t'(LAT_DMAGO);
      end
      S_DMAWAIT: begin
        info.s0_only   = 1'b1;
        info.writes_rd = 1'b1;
      end
      S_DONE: begin
        info.s0_only   = 1'b1;
        info.hold_next = 1'b1;
      end
      S_COMMIT: begin
        info.s0_only = 1'b1;
      end
      S_CSRPOP: begin
        info.s0_only   = 1'b1;
        info.writes_rd = 1'b1;
        info.lat       = lat_t'(LAT_CSRPOP);
      end
      S_RSVD: begin
        info.reserved = 1'b1;
      end
      default: begin
        info.undefined = 1'b1;
      end
    endcase
    return info;
  endfunction

  // ---------------------------------------------------------------------------
  // VECTOR OPS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic undefined;
    logic reserved;
    logic read_a;
    logic read_b;
    logic read_c;       // vd as a source
    logic writes_v;
    logic writes_s;
    logic writes_p;
    logic sched;        // goes through the VLSU scheduler
    logic stream;       // uses the AGU stream in bits 12:11
    lat_t lat;
  } vop_info_t;

  function automatic vop_info_t ls_op_info(input opcode_t op);
    vop_info_t info;
    info     = '0;
    info.lat = lat_t'(1);
    unique case (op) inside
      LS_NOP: ;
      LS_VLD: begin
        info.writes_v = 1'b1;
        info.lat      = lat_t'(LAT_LOAD);
      end
      LS_VST: begin
        info.read_c = 1'b1;
        info.lat    = lat_t'(LAT_STORE);
      end
      LS_VLDS: begin
        info.writes_v = 1'b1;
        info.stream   = 1'b1;
        info.lat      = lat_t'(LAT_LOAD);
      end
      LS_VSTS: begin
        info.read_c = 1'b1;
        info.stream = 1'b1;
        info.lat    = lat_t'(LAT_STORE);
      end
      LS_VLDST: begin
        info.writes_v = 1'b1;
        info.sched    = 1'b1;
      end
      LS_VSTST: begin
        info.read_c = 1'b1;
        info.sched  = 1'b1;
      end
      LS_VGATHER: begin
        info.read_b   = 1'b1;
        info.writes_v = 1'b1;
        info.sched    = 1'b1;
      end
      LS_VSCATTER: begin
        info.read_b = 1'b1;
        info.read_c = 1'b1;
        info.sched  = 1'b1;
      end
      LS_VLDC: begin
        info.writes_v = 1'b1;
        info.sched    = 1'b1;
        info.stream   = 1'b1;
      end
      LS_VSYNC: ;
      LS_LB, LS_LBU, LS_LH, LS_LHU, LS_LW: begin
        info.writes_s = 1'b1;
        info.lat      = lat_t'(LAT_LOAD);
      end
      LS_SB, LS_SH, LS_SW: begin
        info.lat = lat_t'(LAT_STORE);
      end
      LS_VGATHER_CSR: begin
        info.writes_v = 1'b1;
        info.sched    = 1'b1;
      end
      LS_VSCATTER_CSR: begin
        info.read_c = 1'b1;
        info.sched  = 1'b1;
      end
      [LS_RSVD_LO:LS_RSVD_HI]: begin
        info.reserved = 1'b1;
      end
      default: begin
        info.undefined = 1'b1;
      end
    endcase
    return info;
  endfunction

  function automatic vop_info_t fma_op_info(input opcode_t op);
    vop_info_t info;
    info     = '0;
    info.lat = lat_t'(LAT_VFMA);
    unique case (op)
      F_NOP: ;
      F_FMA_H, F_FMS_H, F_FNMA_H, F_FNMS_H, F_FMA_S, F_FMS_S, F_FNMA_S, F_FNMS_S: begin
        info.read_a   = 1'b1;
        info.read_b   = 1'b1;
        info.read_c   = 1'b1;
        info.writes_v = 1'b1;
      end
      F_MUL_H, F_ADD_H, F_SUB_H, F_MUL_S, F_ADD_S, F_SUB_S: begin
        info.read_a   = 1'b1;
        info.read_b   = 1'b1;
        info.writes_v = 1'b1;
      end
      F_WIDEN: begin
        info.read_a   = 1'b1;
        info.writes_v = 1'b1;
      end
      F_IMUL, F_IMAC, F_IMSU, F_FIR: begin
        info.read_a = 1'b1;
        info.read_b = 1'b1;
      end
      F_FIRSEED: begin
        info.read_a = 1'b1;
      end
      F_ACCRD16, F_ACCRD32: begin
        info.writes_v = 1'b1;
      end
      F_ACCCLR: ;
      default: begin
        info.undefined = 1'b1;
      end
    endcase
    return info;
  endfunction

  function automatic vop_info_t alu_op_info(input opcode_t op);
    vop_info_t info;
    info     = '0;
    info.lat = lat_t'(LAT_VALU_A);
    unique case (op) inside
      A_NOP: ;
      A_AND, A_OR, A_XOR, A_ANDN, A_ADD, A_SUB: begin
        info.read_a   = 1'b1;
        info.read_b   = 1'b1;
        info.writes_v = 1'b1;
      end
      A_SLL, A_SRL, A_SRA, A_SLLI, A_SRLI, A_SRAI, A_MOV: begin
        info.read_a   = 1'b1;
        info.writes_v = 1'b1;
      end
      A_BCAST: begin
        info.writes_v = 1'b1;
      end
      A_EXTRACT: begin
        info.read_a   = 1'b1;
        info.writes_s = 1'b1;
        info.lat      = lat_t'(LAT_VALU_B);
      end
      A_PAND, A_POR, A_PXOR, A_PANDN, A_PFROMS: begin
        info.writes_p = 1'b1;
      end
      A_PTOS: begin
        info.writes_s = 1'b1;
      end
      A_FCMP_H, A_FCMP_S, A_ICMP_H, A_ICMP_S: begin
        info.read_a   = 1'b1;
        info.read_b   = 1'b1;
        info.writes_p = 1'b1;
        info.lat      = lat_t'(LAT_VALU_B);
      end
      A_FMIN, A_FMAX, A_IMIN, A_IMAX, A_PERM, A_ZIPLO, A_ZIPHI, A_UNZIPE, A_UNZIPO: begin
        info.read_a   = 1'b1;
        info.read_b   = 1'b1;
        info.writes_v = 1'b1;
        info.lat      = lat_t'(LAT_VALU_B);
      end
      A_FABS, A_FNEG, A_BLANE, A_ROT: begin
        info.read_a   = 1'b1;
        info.writes_v = 1'b1;
        info.lat      = lat_t'(LAT_VALU_B);
      end
      A_SLIDE: begin
        info.read_a   = 1'b1;
        info.read_c   = 1'b1;
        info.writes_v = 1'b1;
        info.lat      = lat_t'(LAT_VALU_B);
      end
      A_CVT: begin
        info.read_a   = 1'b1;
        info.writes_v = 1'b1;
        info.lat      = lat_t'(LAT_VALU_C);
      end
      A_SEGSUM, A_SEGMIN, A_SEGMAX: begin
        info.read_a   = 1'b1;
        info.writes_v = 1'b1;
        info.lat      = lat_t'(LAT_SEG);
      end
      A_SEGCLR: ;
      A_CSRVAL: begin
        info.writes_v = 1'b1;
        info.writes_p = 1'b1;
      end
      A_JACCROW: begin
        info.read_a = 1'b1;
      end
      A_JACCSWAP: ;
      A_JACCRD: begin
        info.writes_v = 1'b1;
        info.lat      = lat_t'(LAT_JACCRD);
      end
      [A_RSVD_LO:A_RSVD_HI]: begin
        info.reserved = 1'b1;
      end
      default: begin
        info.undefined = 1'b1;
      end
    endcase
    return info;
  endfunction

endpackage
