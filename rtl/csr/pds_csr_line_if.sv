// Line read port of the CSR engine into the bank arbiter, one request per bank.
interface pds_csr_line_if;
  import pds_pkg::*;

  localparam int unsigned WORD_W = VM_COLS * VM_COL_W;

  // REQUESTS (from engine registers)
  logic [VM_BANKS-1:0]               want;
  logic [VM_BANKS-1:0]               aged;       // the line asking for this bank has waited the age limit
  logic [VM_BANKS-1:0][VM_ROW_W-1:0] row;
  logic                              age_hold;   // issue hole for an aged line

  // GRANTS AND DATA
  logic [VM_BANKS-1:0]               grant;
  logic [VM_BANKS-1:0][WORD_W-1:0]   rdata;      // bank words, two cycles after their grant

  // SCHEDULER ORDER (walk start fence)
  logic [3:0]                        sched_ops;  // ops accepted and not yet retired
  logic                              sched_retire;

  modport engine (
    output want,
    output aged,
    output row,
    output age_hold,
    input  grant,
    input  rdata,
    input  sched_ops,
    input  sched_retire
  );

  modport lsu (
    input  want,
    input  aged,
    input  row,
    input  age_hold,
    output grant,
    output rdata,
    output sched_ops,
    output sched_retire
  );

endinterface
