// Widths, entry formats and limits of the CSR walk engine.

// Builds of the top read the package before the top instantiates the engine.
// verilator lint_off UNUSEDPARAM
package pds_csr_pkg;
  import pds_pkg::*;

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned MEM_W     = VM_BANKS * 64;       // one line, a row of every bank
  localparam int unsigned WADDR_W   = VM_ROW_W;            // line address, the bank row
  localparam int unsigned LINE_BYTES = MEM_W / 8;
  localparam int unsigned LINE_OFF_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_SLOTS = 2;                  // lines in flight per reader
  localparam int unsigned LINE_MAX   = 16;                 // lines outstanding in all
  localparam int unsigned GEN_W      = 3;                  // walk generation
  localparam int unsigned SCHED_CNT_W = 4;                 // scheduler ops not retired, 0 to 8
  localparam int unsigned ROWN_W    = 16;                  // row numbers, FIRST and END
  localparam int unsigned ENT_W     = ROWN_W + 1;          // row_ptr entry index, up to 65536
  localparam int unsigned NZ_W      = VM_ADDR_W - 1;       // nonzero index inside a valid walk
  localparam int unsigned CHUNK_W   = NZ_W - 5;            // chunk index of a nonzero
  localparam int unsigned POS_W     = 16;                  // queue positions
  localparam int unsigned LANES     = LANES16;
  localparam int unsigned LANE_W    = 5;
  localparam int unsigned CNT_W     = 6;                   // lane count 0 to 32
  localparam int unsigned QUEUE_DEPTH = 4;                 // chunks queued per queue
  localparam int unsigned QCOUNT_W    = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned JROW_BYTES  = 20;
  localparam int unsigned JROW_W      = JROW_BYTES * 8;
  localparam int unsigned JOFF_W      = LINE_OFF_W - 2;    // JACC row offset in 4-byte steps

  // Byte limit of vector memory, one past the last byte
  localparam logic [VM_ADDR_W:0] VM_END = (VM_ADDR_W + 1)'(1) << VM_ADDR_W;

  // ---------------------------------------------------------------------------
  // CONFIGURATION GROUP 7
  // ---------------------------------------------------------------------------
  localparam logic [4:0] CSR_F_MODE     = 5'd0;
  localparam logic [4:0] CSR_F_RP_BASE  = 5'd1;
  localparam logic [4:0] CSR_F_COL_BASE = 5'd2;
  localparam logic [4:0] CSR_F_VAL_BASE = 5'd3;
  localparam logic [4:0] CSR_F_FIRST    = 5'd4;
  localparam logic [4:0] CSR_F_END      = 5'd5;
  localparam logic [4:0] CSR_F_STATUS   = 5'd6;
  localparam logic [4:0] CSR_F_POS_IDX  = 5'd7;
  localparam logic [4:0] CSR_F_POS_VAL  = 5'd8;
  localparam logic [4:0] CSR_F_POS_ROW  = 5'd9;

  localparam logic [1:0] CSR_MODE_OFF  = 2'd0;
  localparam logic [1:0] CSR_MODE_SPMV = 2'd1;
  localparam logic [1:0] CSR_MODE_JACC = 2'd2;

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    QUEUE_INDEX = 2'd0,
    QUEUE_VALUE = 2'd1,
    QUEUE_ROW   = 2'd2
  } queue_e;

  // Walk limits, derived from the descriptor when the walk starts
  typedef struct packed {
    logic [ENT_W-1:0]     entries;   // row_ptr entries that fit before the end of memory
    logic [VM_ADDR_W-1:0] col_nz;    // largest row_ptr value that keeps col_idx inside memory
    logic [VM_ADDR_W-1:0] val_nz;    // the same for fp16 values
    logic [VM_ADDR_W:0]   jacc_bytes;// bytes of JACC rows that fit after VAL_BASE
  } walk_limits_t;

  // One row end, or the end of the walk, from a row walker
  typedef struct packed {
    logic              has_row;      // a non-empty row ends here
    logic              walk_end;     // nothing follows
    logic [ROWN_W-1:0] row;
    logic [NZ_W-1:0]   last;         // walk-relative index of the row's last nonzero
  } row_end_t;

  // One queue entry (lane data, row-end mask, count, restart row of the next entry)
  typedef struct packed {
    logic [LANES-1:0][15:0] lanes;
    logic [LANES-1:0]       mask;
    logic [CNT_W-1:0]       count;
    logic [ROWN_W-1:0]      next_row;
  } chunk_t;

  // ---------------------------------------------------------------------------
  // CONTEXT IMAGE (row CTX_ROW_CSR)
  // Descriptor and walk state in bits 176:0, the index, value and row-number
  // cursors at bits 256, 384 and 512 (67 bits each). Bit ranges below are
  // those of the row, or of the cursor's field.
  typedef struct packed {
    logic              error;          // 176, sticky walk error
    logic              jacc;           // 175
    logic              active;         // 174, started and not stopped
    logic [ROWN_W-1:0] walk_end;       // 173:158, the running walk's copy
    logic [ROWN_W-1:0] walk_first;     // 157:142
    vmaddr_t           walk_val_base;  // 141:124
    vmaddr_t           walk_col_base;  // 123:106
    vmaddr_t           walk_rp_base;   // 105:88
    logic [ROWN_W-1:0] end_row;        // 87:72, fields 0 to 5 as written
    logic [ROWN_W-1:0] first_row;      // 71:56
    vmaddr_t           val_base;       // 55:38
    vmaddr_t           col_base;       // 37:20
    vmaddr_t           rp_base;        // 19:2
    logic [1:0]        mode;           // 1:0
  } walk_ctx_t;

  typedef struct packed {
    logic              fresh;          // 66, no walk has run since the mode write
    logic              base_known;     // 65
    logic [NZ_W-1:0]   base;           // 64:48, row_ptr[FIRST]
    logic [POS_W-1:0]  blocks;         // 47:32, JACC block ends added into a bank (value cursor)
    logic [ROWN_W-1:0] row;            // 31:16, row where the next entry starts
    logic [POS_W-1:0]  pos;            // 15:0
  } cursor_ctx_t;

  localparam int unsigned CTX_WALK_LSB    = 0;
  localparam int unsigned CTX_CURSOR_LSB  = 256;
  localparam int unsigned CTX_CURSOR_STEP = 128;

endpackage
// verilator lint_on UNUSEDPARAM
