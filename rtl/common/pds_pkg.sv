// Shared types, widths, encodings and latencies of the Pipestone-DSP core.
package pds_pkg;

  // ---------------------------------------------------------------------------
  // GLOBAL WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned XLEN          = 32;
  localparam int unsigned NUM_SREGS     = 32;
  localparam int unsigned NUM_VREGS     = 32;
  localparam int unsigned NUM_PREGS     = 8;
  localparam int unsigned REG_IDX_W     = 5;
  localparam int unsigned PREG_IDX_W    = 3;
  localparam int unsigned VLEN          = 512;
  localparam int unsigned VBYTES        = VLEN / 8;
  localparam int unsigned LANES16       = 32;
  localparam int unsigned LANES32       = 16;
  localparam int unsigned SLICES        = 8;         // 64-bit lane slices of the VRF
  localparam int unsigned SLICE_W       = 64;

  // Bundles
  localparam int unsigned SYL_W         = 32;
  localparam int unsigned MAX_BUNDLE_WORDS = 7;
  localparam int unsigned MAX_EXT       = 2;
  localparam int unsigned NUM_SLOTS     = 5;
  localparam int unsigned BUNDLE_W      = MAX_BUNDLE_WORDS * SYL_W;

  // Program banks: word address of one 32 KiB bank
  localparam int unsigned PC_W          = 13;
  localparam int unsigned PROG_LINE_W   = 256;
  localparam int unsigned PROG_LINES    = 1024;
  localparam int unsigned PROG_LINE_IDX_W = 10;
  localparam int unsigned PROG_MACRO_DEPTH = 256;
  localparam int unsigned NUM_KSLOTS    = 2;

  // Vector memory
  localparam int unsigned VM_ADDR_W     = 18;        // byte address, 256 KiB
  localparam int unsigned VM_BANKS      = 16;
  localparam int unsigned VM_BANK_IDX_W = 4;
  localparam int unsigned VM_ROWS       = 2048;
  localparam int unsigned VM_ROW_W      = 11;
  localparam int unsigned VM_COLS       = 4;         // 16-bit columns of a bank
  localparam int unsigned VM_WORD_W     = 64;
  localparam int unsigned VM_COL_W      = 16;
  localparam int unsigned CTX_AREA_BYTES = 8192;
  localparam logic [VM_ADDR_W-1:0] CTX_AREA0_BASE = 18'h3C000;
  localparam logic [VM_ADDR_W-1:0] CTX_AREA1_BASE = 18'h3E000;

  // Context image rows (128 bytes, moved one a cycle over the context bus)
  localparam int unsigned CTX_ROW_BYTES = 128;
  localparam int unsigned CTX_ROW_W     = 8 * CTX_ROW_BYTES;
  localparam int unsigned CTX_ROW_IDX_W = 6;
  localparam int unsigned CTX_RD_LAT    = 2;         // rd to the unit's row data
  typedef logic [CTX_ROW_W-1:0]     ctx_row_t;
  typedef logic [CTX_ROW_IDX_W-1:0] ctx_ridx_t;

  localparam ctx_ridx_t CTX_ROW_VREG   = 6'd0;      // 16 rows, v(2i) in the low half
  localparam ctx_ridx_t CTX_ROW_JACC   = 6'd16;     // 16 rows
  localparam ctx_ridx_t CTX_ROW_ACC    = 6'd32;     // 3 rows
  localparam ctx_ridx_t CTX_ROW_STREAM = 6'd35;     // 2 rows
  localparam ctx_ridx_t CTX_ROW_CSR    = 6'd37;
  localparam ctx_ridx_t CTX_ROW_MISC   = 6'd38;     // DMA staging, ALU carry
  localparam ctx_ridx_t CTX_ROW_SREG   = 6'd39;
  localparam ctx_ridx_t CTX_ROW_CORE   = 6'd40;     // predicates, PC, loops, FP control
  localparam int unsigned CTX_IMAGE_ROWS = 41;

  localparam int unsigned CTX_ROWS_VREG   = 16;
  localparam int unsigned CTX_ROWS_JACC   = 16;
  localparam int unsigned CTX_ROWS_ACC    = 3;
  localparam int unsigned CTX_ROWS_STREAM = 2;

  // fields of the shared rows
  localparam int unsigned CTX_MISC_DMA_LSB   = 0;    // 512 bits
  localparam int unsigned CTX_MISC_CARRY_LSB = 512;  // 512 bits
  localparam int unsigned CTX_CORE_PREG_LSB  = 0;    // 32 bits a register, p0 left zero
  localparam int unsigned CTX_CORE_PC_LSB    = 256;  // 32 bits
  localparam int unsigned CTX_CORE_LOOP_LSB  = 288;  // 128 bits a level
  localparam int unsigned CTX_CORE_LOOP_W    = 128;
  localparam int unsigned CTX_CORE_FP_LSB    = 672;  // 64 bits
  localparam int unsigned CTX_CORE_FP_W      = 64;

  // Requests of the context engine, the same to every unit. A unit answers rd
  // with its part of the row on its own row data exactly CTX_RD_LAT cycles
  // later and drives zeros in every other cycle and bit, so the top ORs them.
  typedef struct packed {
    logic      rd;
    logic      wr;        // load the unit's part of row from data
    logic      clear;     // fresh start: context state to its reset value
    ctx_ridx_t row;
    ctx_row_t  data;
  } ctx_req_t;

  // Issue tags travel with every op to its write point
  localparam int unsigned TAG_W         = 8;
  typedef logic [TAG_W-1:0] tag_t;

  typedef logic [XLEN-1:0]       word_t;
  typedef logic [VLEN-1:0]       vreg_t;
  typedef logic [LANES16-1:0]    pmask_t;
  typedef logic [REG_IDX_W-1:0]  ridx_t;
  typedef logic [PREG_IDX_W-1:0] pidx_t;
  typedef logic [PC_W-1:0]       pc_t;
  typedef logic [VM_ADDR_W-1:0]  vmaddr_t;

  // ---------------------------------------------------------------------------
  // SYLLABLE FORMAT
  // ---------------------------------------------------------------------------
  localparam int unsigned SYL_END_BIT   = 31;
  localparam int unsigned SYL_EXT_BIT   = 30;
  localparam int unsigned SYL_SLOT_LSB  = 27;
  localparam int unsigned SYL_SLOT_W    = 3;
  localparam int unsigned SYL_OP_LSB    = 21;
  localparam int unsigned SYL_OP_W      = 6;
  localparam int unsigned SYL_ARG_W     = 21;

  typedef enum logic [SYL_SLOT_W-1:0] {
    SLOT_S0  = 3'd0,
    SLOT_S1  = 3'd1,
    SLOT_LS  = 3'd2,
    SLOT_FMA = 3'd3,
    SLOT_ALU = 3'd4
  } slot_e;

  typedef logic [SYL_OP_W-1:0] opcode_t;

  // Scalar argument fields
  typedef struct packed {
    logic       neg;
    pidx_t      preg;
  } guard_t;

  typedef struct packed {
    guard_t      guard;     // [20:17]
    ridx_t       rd;        // [16:12]
    ridx_t       rs1;       // [11:7]
    ridx_t       rs2;       // [6:2]
    logic [1:0]  aux;       // [1:0]
  } sarg_r_t;

  typedef struct packed {
    guard_t      guard;
    ridx_t       rd;
    ridx_t       rs1;
    logic [6:0]  imm;
  } sarg_i_t;

  // Vector argument fields
  typedef struct packed {
    pidx_t       pred;      // [20:18]
    ridx_t       vd;        // [17:13]
    ridx_t       va;        // [12:8]
    ridx_t       vb;        // [7:3]
    logic [2:0]  sub;       // [2:0]
  } varg_t;

  // ---------------------------------------------------------------------------
  // S0 / S1 OPCODES
  // ---------------------------------------------------------------------------
  localparam opcode_t S_NOP    = 6'h00;
  // register-register ALU (R form)
  localparam opcode_t S_ADD    = 6'h01;
  localparam opcode_t S_SUB    = 6'h02;
  localparam opcode_t S_AND    = 6'h03;
  localparam opcode_t S_OR     = 6'h04;
  localparam opcode_t S_XOR    = 6'h05;
  localparam opcode_t S_SLL    = 6'h06;
  localparam opcode_t S_SRL    = 6'h07;
  localparam opcode_t S_SRA    = 6'h08;
  localparam opcode_t S_SLT    = 6'h09;
  localparam opcode_t S_SLTU   = 6'h0A;
  localparam opcode_t S_SEQ    = 6'h0B;
  localparam opcode_t S_SNE    = 6'h0C;
  localparam opcode_t S_SEL    = 6'h0D;   // rd = p(aux)[0] ? rs1 : rs2
  localparam opcode_t S_MIN    = 6'h0E;
  localparam opcode_t S_MAX    = 6'h0F;
  // immediate ALU (I form, imm7 or extension word)
  localparam opcode_t S_ADDI   = 6'h11;
  localparam opcode_t S_ANDI   = 6'h13;
  localparam opcode_t S_ORI    = 6'h14;
  localparam opcode_t S_XORI   = 6'h15;
  localparam opcode_t S_SLLI   = 6'h16;
  localparam opcode_t S_SRLI   = 6'h17;
  localparam opcode_t S_SRAI   = 6'h18;
  localparam opcode_t S_SLTI   = 6'h19;
  localparam opcode_t S_SLTIU  = 6'h1A;
  localparam opcode_t S_LUI    = 6'h1B;   // rd = ext (needs extension word)
  // multiply (R form), latency LAT_SMUL
  localparam opcode_t S_MUL    = 6'h20;
  localparam opcode_t S_MULH   = 6'h21;
  localparam opcode_t S_MULHU  = 6'h22;
  localparam opcode_t S_MULHSU = 6'h23;
  // branches and loops (S0 only)
  localparam opcode_t S_BEQ    = 6'h28;
  localparam opcode_t S_BNE    = 6'h29;
  localparam opcode_t S_BLT    = 6'h2A;
  localparam opcode_t S_BGE    = 6'h2B;
  localparam opcode_t S_BLTU   = 6'h2C;
  localparam opcode_t S_BGEU   = 6'h2D;
  localparam opcode_t S_JAL    = 6'h2E;
  localparam opcode_t S_JR     = 6'h2F;
  localparam opcode_t S_LOOP   = 6'h30;
  localparam opcode_t S_LOOPI  = 6'h31;
  // configuration, DMA and kernel control (S0 only)
  localparam opcode_t S_CFG    = 6'h34;
  localparam opcode_t S_CFGI   = 6'h35;
  localparam opcode_t S_RDCFG  = 6'h36;
  localparam opcode_t S_DMAGO  = 6'h38;
  localparam opcode_t S_DMAWAIT = 6'h39;
  localparam opcode_t S_DONE   = 6'h3C;
  localparam opcode_t S_CSRPOP = 6'h3D;   // rd = next row number (JACC) or row-end count (SpMV)
  localparam opcode_t S_COMMIT  = 6'h3E;   // apply the armed shadow page
  localparam opcode_t S_RSVD    = 6'h3F;

  // ---------------------------------------------------------------------------
  // LS OPCODES
  // ---------------------------------------------------------------------------
  localparam opcode_t LS_NOP      = 6'h00;
  localparam opcode_t LS_VLD      = 6'h01;  // unit stride, rs + imm
  localparam opcode_t LS_VST      = 6'h02;
  localparam opcode_t LS_VLDS     = 6'h03;  // unit stride, address from AGU stream
  localparam opcode_t LS_VSTS     = 6'h04;
  localparam opcode_t LS_VLDST    = 6'h05;  // strided gather, rs base, rt stride
  localparam opcode_t LS_VSTST    = 6'h06;  // strided scatter
  localparam opcode_t LS_VGATHER  = 6'h07;  // indexed, rs base, vb index lanes
  localparam opcode_t LS_VSCATTER = 6'h08;
  localparam opcode_t LS_VLDC     = 6'h09;  // circular per-lane gather from a stream
  localparam opcode_t LS_VSYNC    = 6'h0A;
  localparam opcode_t LS_LB       = 6'h10;
  localparam opcode_t LS_LBU      = 6'h11;
  localparam opcode_t LS_LH       = 6'h12;
  localparam opcode_t LS_LHU      = 6'h13;
  localparam opcode_t LS_LW       = 6'h14;
  localparam opcode_t LS_SB       = 6'h18;
  localparam opcode_t LS_SH       = 6'h19;
  localparam opcode_t LS_SW       = 6'h1A;
  localparam opcode_t LS_VGATHER_CSR  = 6'h30;  // index chunk from the CSR walk
  localparam opcode_t LS_VSCATTER_CSR = 6'h31;  // row-number chunk from the CSR walk
  localparam opcode_t LS_RSVD_LO      = 6'h32;
  localparam opcode_t LS_RSVD_HI      = 6'h33;

  // ---------------------------------------------------------------------------
  // FMA OPCODES (sub field: bit 0 accumulator or half select)
  // ---------------------------------------------------------------------------
  localparam opcode_t F_NOP       = 6'h00;
  localparam opcode_t F_FMA_H     = 6'h01;  // vd =  va*vb + vd
  localparam opcode_t F_FMS_H     = 6'h02;  // vd =  va*vb - vd
  localparam opcode_t F_FNMA_H    = 6'h03;  // vd = -va*vb + vd
  localparam opcode_t F_FNMS_H    = 6'h04;  // vd = -va*vb - vd
  localparam opcode_t F_MUL_H     = 6'h05;
  localparam opcode_t F_ADD_H     = 6'h06;
  localparam opcode_t F_SUB_H     = 6'h07;
  localparam opcode_t F_FMA_S     = 6'h09;
  localparam opcode_t F_FMS_S     = 6'h0A;
  localparam opcode_t F_FNMA_S    = 6'h0B;
  localparam opcode_t F_FNMS_S    = 6'h0C;
  localparam opcode_t F_MUL_S     = 6'h0D;
  localparam opcode_t F_ADD_S     = 6'h0E;
  localparam opcode_t F_SUB_S     = 6'h0F;
  localparam opcode_t F_WIDEN     = 6'h10;  // vd(fp32) = va fp16 lanes 0..15 or 16..31
  localparam opcode_t F_IMUL      = 6'h18;  // acc  = va*vb
  localparam opcode_t F_IMAC      = 6'h19;  // acc += va*vb
  localparam opcode_t F_IMSU      = 6'h1A;  // acc -= va*vb
  localparam opcode_t F_FIR       = 6'h1B;  // acc += (va+vb)*coef
  localparam opcode_t F_FIRSEED   = 6'h1C;  // acc  = va*coef
  localparam opcode_t F_ACCRD16   = 6'h1D;  // vd = sat16(round(acc >> sh))
  localparam opcode_t F_ACCRD32   = 6'h1E;  // vd = sat32(round(acc >> sh)), low or high lanes
  localparam opcode_t F_ACCCLR    = 6'h1F;

  // ---------------------------------------------------------------------------
  // ALU OPCODES
  // ---------------------------------------------------------------------------
  localparam opcode_t A_NOP       = 6'h00;
  // logic and integer (sub[0]: 0 int16 lanes, 1 int32 lanes)
  localparam opcode_t A_AND       = 6'h01;
  localparam opcode_t A_OR        = 6'h02;
  localparam opcode_t A_XOR       = 6'h03;
  localparam opcode_t A_ANDN      = 6'h04;
  localparam opcode_t A_ADD       = 6'h05;
  localparam opcode_t A_SUB       = 6'h06;
  localparam opcode_t A_SLL       = 6'h07;  // shift by scalar register vb
  localparam opcode_t A_SRL       = 6'h08;
  localparam opcode_t A_SRA       = 6'h09;
  localparam opcode_t A_SLLI      = 6'h0A;  // shift by immediate vb field
  localparam opcode_t A_SRLI      = 6'h0B;
  localparam opcode_t A_SRAI      = 6'h0C;
  localparam opcode_t A_MOV       = 6'h0D;
  localparam opcode_t A_BCAST     = 6'h0E;  // vd = broadcast rs (va field)
  localparam opcode_t A_EXTRACT   = 6'h0F;  // rd = va lane imm (vb field)
  // predicates (sub[0] selects 16 or 32-bit lanes where it applies)
  localparam opcode_t A_PAND      = 6'h10;
  localparam opcode_t A_POR       = 6'h11;
  localparam opcode_t A_PXOR      = 6'h12;
  localparam opcode_t A_PANDN     = 6'h13;
  localparam opcode_t A_PFROMS    = 6'h14;  // pd = rs
  localparam opcode_t A_PTOS      = 6'h15;  // rd = pa
  // compares into predicates
  localparam opcode_t A_FCMP_H    = 6'h18;  // sub: CMP_*
  localparam opcode_t A_FCMP_S    = 6'h19;
  localparam opcode_t A_ICMP_H    = 6'h1A;
  localparam opcode_t A_ICMP_S    = 6'h1B;
  // min, max, abs, neg
  localparam opcode_t A_FMIN      = 6'h1C;  // sub[0]: fp32
  localparam opcode_t A_FMAX      = 6'h1D;
  localparam opcode_t A_IMIN      = 6'h1E;
  localparam opcode_t A_IMAX      = 6'h1F;
  localparam opcode_t A_FABS      = 6'h20;
  localparam opcode_t A_FNEG      = 6'h21;
  // conversions (sub: CVT_*; sub[0] of half forms picks lanes 16..31)
  localparam opcode_t A_CVT       = 6'h22;
  // shuffles
  localparam opcode_t A_PERM      = 6'h28;  // vd[i] = va[vb[i] mod 32]
  localparam opcode_t A_BLANE     = 6'h29;  // vd[i] = va[imm]
  localparam opcode_t A_ROT       = 6'h2A;  // vd[i] = va[(i+imm) mod 32]
  localparam opcode_t A_SLIDE     = 6'h2B;  // vd[i] = i+imm<32 ? va[i+imm] : vb[i+imm-32]
  localparam opcode_t A_ZIPLO     = 6'h2C;
  localparam opcode_t A_ZIPHI     = 6'h2D;
  localparam opcode_t A_UNZIPE    = 6'h2E;
  localparam opcode_t A_UNZIPO    = 6'h2F;
  // segmented reductions (sub: SEG_*)
  localparam opcode_t A_SEGSUM    = 6'h30;
  localparam opcode_t A_SEGMIN    = 6'h31;
  localparam opcode_t A_SEGMAX    = 6'h32;
  localparam opcode_t A_SEGCLR    = 6'h33;
  // reserved for JACC and the CSR value queue; illegal in this release
  // CSR values and JACC
  localparam opcode_t A_CSRVAL    = 6'h38;  // vd = value chunk, pd (7:5) = row ends
  localparam opcode_t A_JACCROW   = 6'h39;  // va lanes 0..9 as one row
  localparam opcode_t A_JACCSWAP  = 6'h3A;
  localparam opcode_t A_JACCRD    = 6'h3B;  // vd = fp32 part sub[1:0] of the readout register
  localparam opcode_t A_RSVD_LO   = 6'h3C;
  localparam opcode_t A_RSVD_HI   = 6'h3F;

  // Compare conditions (sub field)
  localparam logic [2:0] CMP_EQ    = 3'd0;
  localparam logic [2:0] CMP_NE    = 3'd1;
  localparam logic [2:0] CMP_LT    = 3'd2;
  localparam logic [2:0] CMP_LE    = 3'd3;
  localparam logic [2:0] CMP_UN    = 3'd4;  // unordered, fp only

  // Conversions (sub field)
  localparam logic [2:0] CVT_H2S_LO = 3'd0;  // fp16 lanes 0..15 to fp32
  localparam logic [2:0] CVT_H2S_HI = 3'd1;  // fp16 lanes 16..31 to fp32
  localparam logic [2:0] CVT_S2H    = 3'd2;  // fp32 to fp16 lanes 0..15, upper lanes kept
  localparam logic [2:0] CVT_H2I    = 3'd3;  // fp16 to int16
  localparam logic [2:0] CVT_I2H    = 3'd4;  // int16 to fp16
  localparam logic [2:0] CVT_S2I    = 3'd5;  // fp32 to int32
  localparam logic [2:0] CVT_I2S    = 3'd6;  // int32 to fp32

  // Segmented reduction element types (sub field)
  localparam logic [1:0] SEG_I16   = 2'd0;
  localparam logic [1:0] SEG_I32   = 2'd1;
  localparam logic [1:0] SEG_F16   = 2'd2;
  localparam logic [1:0] SEG_F32   = 2'd3;

  // ---------------------------------------------------------------------------
  // LATENCIES IN BUNDLES
  // ---------------------------------------------------------------------------
  localparam int unsigned LAT_SALU    = 1;
  localparam int unsigned LAT_SMUL    = 3;
  localparam int unsigned LAT_LOAD    = 5;
  localparam int unsigned LAT_DMAGO   = 4;
  localparam int unsigned LAT_VFMA    = 6;
  localparam int unsigned LAT_VALU_A  = 2;   // logic, add, sub, shifts, moves, predicates
  localparam int unsigned LAT_VALU_B  = 3;   // compares, min, max, abs, neg, shuffles, extract
  localparam int unsigned LAT_VALU_C  = 4;   // conversions
  localparam int unsigned LAT_SEG     = 16;  // segmented ops, every element type
  localparam int unsigned LAT_CARRY   = 3;   // segmented op to the next that continues its segment
  localparam int unsigned LAT_CSRPOP  = 1;
  localparam int unsigned LAT_JACCRD  = 6;
  localparam int unsigned MAX_LAT     = 16;

  // ALU flag sources, each reported on its own: segmented, jacc.rd, conversions, class B
  localparam int unsigned ALU_FLAG_SOURCES = 4;
  localparam int unsigned BRANCH_PENALTY = 4;  // cycles of a taken branch

  // ---------------------------------------------------------------------------
  // FLOATING POINT CONTROL AND STATUS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RM_RNE = 3'd0,   // ties to even
    RM_RTZ = 3'd1,   // toward zero
    RM_RDN = 3'd2,   // toward minus infinity
    RM_RUP = 3'd3,   // toward plus infinity
    RM_RMM = 3'd4    // ties away from zero
  } rmode_e;

  typedef struct packed {
    logic nv;        // invalid
    logic of;        // overflow
    logic uf;        // underflow
    logic nx;        // inexact
  } fflags_t;

  // ---------------------------------------------------------------------------
  // CONFIGURATION GROUPS (cfg op: group in rd field, field in rs2 field)
  // ---------------------------------------------------------------------------
  localparam logic [4:0] CFG_GRP_FP   = 5'd0;
  localparam logic [4:0] CFG_GRP_AGU0 = 5'd1;   // streams 0..3 are groups 1..4
  localparam logic [4:0] CFG_GRP_DMA  = 5'd5;   // kernel DMA staging descriptor
  localparam logic [4:0] CFG_GRP_KERN = 5'd6;   // read only: kernel slot, cycle count
  localparam logic [4:0] CFG_GRP_CSR  = 5'd7;   // CSR walk descriptor
  localparam logic [4:0] CFG_GRP_JACC = 5'd8;   // JACC block shape and status

  localparam logic [4:0] CFG_FP_RMODE  = 5'd0;
  localparam logic [4:0] CFG_FP_FLAGS  = 5'd1;

  localparam logic [4:0] CFG_AGU_MODE    = 5'd0;  // 0 affine, 1 circular
  localparam logic [4:0] CFG_AGU_BASE    = 5'd1;
  localparam logic [4:0] CFG_AGU_COUNT0  = 5'd2;
  localparam logic [4:0] CFG_AGU_STRIDE0 = 5'd3;
  localparam logic [4:0] CFG_AGU_COUNT1  = 5'd4;
  localparam logic [4:0] CFG_AGU_STRIDE1 = 5'd5;
  localparam logic [4:0] CFG_AGU_COUNT2  = 5'd6;
  localparam logic [4:0] CFG_AGU_STRIDE2 = 5'd7;
  localparam logic [4:0] CFG_AGU_CLEN    = 5'd8;  // circular length B in elements
  localparam logic [4:0] CFG_AGU_CSTEP   = 5'd9;  // circular step L in elements
  localparam logic [4:0] CFG_AGU_CPTR    = 5'd10; // circular pointer in elements
  localparam logic [4:0] CFG_AGU_ADDR    = 5'd11; // read only: next address

  localparam logic [4:0] CFG_DMA_AXI_ADDR = 5'd0;
  localparam logic [4:0] CFG_DMA_VM_ADDR  = 5'd1;
  localparam logic [4:0] CFG_DMA_ROW_LEN  = 5'd2;
  localparam logic [4:0] CFG_DMA_ROWS     = 5'd3;
  localparam logic [4:0] CFG_DMA_AXI_PITCH = 5'd4;
  localparam logic [4:0] CFG_DMA_VM_PITCH = 5'd5;
  localparam logic [4:0] CFG_DMA_FLAGS    = 5'd6;  // bit 0 write to AXI, bit 1 fence

  localparam int unsigned NUM_STREAMS = 4;

  // ---------------------------------------------------------------------------
  // DMA
  // ---------------------------------------------------------------------------
  localparam int unsigned DMA_CHANNELS  = 4;
  localparam int unsigned DMA_QUEUE     = 2;
  localparam int unsigned AXI_ADDR_W    = 32;
  localparam int unsigned AXI_DATA_W    = 128;
  localparam int unsigned AXI_ID_W      = 4;
  localparam int unsigned AXIL_ADDR_W   = 20;
  localparam int unsigned AXIL_DATA_W   = 32;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] axi_addr;
    vmaddr_t               vm_addr;
    logic [15:0]           row_len;     // bytes, multiple of 16
    logic [15:0]           rows;
    logic [15:0]           axi_pitch;   // bytes, multiple of 16
    logic [15:0]           vm_pitch;    // bytes, multiple of 16
    logic                  to_axi;      // 1: vector memory to AXI
    logic                  fence;
  } dma_desc_t;

  // dma.go and host push result codes
  typedef enum logic [2:0] {
    DMA_OK        = 3'd0,
    DMA_QFULL     = 3'd1,
    DMA_OVERLAP   = 3'd2,
    DMA_ALIGN     = 3'd3,
    DMA_CHAN_ERR  = 3'd4    // channel stopped on an error and not yet cleared
  } dma_result_e;

  // ---------------------------------------------------------------------------
  // FAULT CAUSES
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    FAULT_NONE       = 4'd0,
    FAULT_SLOT_ORDER = 4'd1,   // slot out of ascending order or duplicated
    FAULT_BAD_SLOT   = 4'd2,   // slot field 5..7
    FAULT_BAD_OP     = 4'd3,   // undefined opcode for its slot
    FAULT_RESERVED   = 4'd4,   // JACC or CSR opcode
    FAULT_S1_BRANCH  = 4'd5,   // branch, loop, cfg, DMA or done in S1
    FAULT_VRF_PORTS  = 4'd6,   // more than five vector register reads
    FAULT_DUP_DEST   = 4'd7,   // two slots write one register
    FAULT_EXT        = 4'd8,   // extension word missing, or more than two
    FAULT_TOO_LONG   = 4'd9    // bundle longer than seven words
  } fault_e;

  // ---------------------------------------------------------------------------
  // ZERO-OVERHEAD LOOPS
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_LOOPS = 3;

  typedef struct packed {
    logic   active;
    pc_t    start;      // first bundle of the body
    pc_t    last;       // last bundle of the body
    word_t  count;      // iterations left, including the current one
  } loop_state_t;

  // ---------------------------------------------------------------------------
  // DECODED OPERATIONS
  // ---------------------------------------------------------------------------
  // scalar slot op, handed to pds_scalar at issue
  typedef struct packed {
    logic      valid;
    opcode_t   op;
    guard_t    guard;
    ridx_t     rd;
    ridx_t     rs1;
    ridx_t     rs2;
    logic [1:0] aux;
    word_t     imm;       // sign-extended imm7, or extension word
    logic      has_ext;
    pc_t       pc;        // bundle address
    pc_t       next_pc;   // fall-through address
    tag_t      tag;
  } sop_t;

  // VRF read port selector
  localparam int unsigned VRF_RD_PORTS = 5;
  localparam int unsigned VRF_WR_PORTS = 3;
  typedef logic [2:0] vport_t;
  localparam vport_t VPORT_NONE = 3'd7;

  // VRF write ports
  localparam int unsigned WP_LS  = 0;
  localparam int unsigned WP_FMA = 1;
  localparam int unsigned WP_ALU = 2;

  // vector slot op, handed to the LS, FMA or ALU slot at issue
  typedef struct packed {
    logic      valid;
    opcode_t   op;
    pidx_t     pred;
    ridx_t     vd;
    ridx_t     va;
    ridx_t     vb;
    logic [2:0] sub;
    word_t     imm;       // LS: sign-extended imm8 scaled as the op says, or extension word
    logic      has_ext;
    vport_t    port_a;    // VRF read port carrying va, or VPORT_NONE
    vport_t    port_b;    // VRF read port carrying vb
    vport_t    port_c;    // VRF read port carrying vd as a source (FMA addend, store data)
    tag_t      tag;
  } vop_t;

  // ---------------------------------------------------------------------------
  // HOST ADDRESS MAP (byte addresses on the 20-bit AXI4-Lite port)
  // ---------------------------------------------------------------------------
  localparam logic [19:0] HOST_REGS_BASE   = 20'h00000;
  localparam logic [19:0] HOST_DMA_BASE    = 20'h00100;
  localparam logic [19:0] HOST_DBG_BASE    = 20'h01000;
  localparam logic [19:0] HOST_SHADOW_BASE = 20'h08000;
  localparam logic [19:0] HOST_BANK0_BASE  = 20'h10000;
  localparam logic [19:0] HOST_BANK1_BASE  = 20'h18000;
  localparam logic [19:0] HOST_VMEM_BASE   = 20'h40000;

endpackage
