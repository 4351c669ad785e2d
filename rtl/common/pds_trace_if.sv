// Issue and store trace for the testbench monitors; not connected at the top ports.
interface pds_trace_if;
  import pds_pkg::*;

  // ISSUE (decode, the cycle a bundle issues)
  logic                issue;
  tag_t                issue_tag;
  pc_t                 issue_pc;
  logic [2:0]          issue_nwords;

  // FIXED-PATH STORE (VLSU, the cycle it writes the banks)
  logic                store;
  tag_t                store_tag;
  vmaddr_t             store_addr;      // address of byte 0 of the 64-byte window
  logic [VBYTES-1:0][7:0] store_data;
  logic [VBYTES-1:0]   store_be;        // byte i is at store_addr + i, wrapping

  // SCHEDULER STORES (VLSU, one event for every bank column written in the cycle)
  logic [VM_BANKS*VM_COLS-1:0]                sched_store;
  tag_t [VM_BANKS*VM_COLS-1:0]                sched_store_tag;
  logic [VM_BANKS*VM_COLS-1:0][VM_ROW_W-1:0]  sched_store_row;   // column k is bytes 2k, 2k+1 of the row
  logic [VM_BANKS*VM_COLS-1:0][VM_COL_W-1:0]  sched_store_data;

  // SCHEDULER OCCUPANCY (VLSU, every cycle)
  logic                sched_window_full;
  logic                sched_queue_full;

  // SCALAR REGISTER WRITES (pds_scalar, every write port: S0, S1, LS, ALU)
  logic  [3:0]         sreg_we;
  ridx_t [3:0]         sreg_addr;
  word_t [3:0]         sreg_data;
  tag_t  [3:0]         sreg_tag;

  // FP STATUS (pds_scalar, the cycle the sticky flags change or a cfg writes them)
  logic                fpstat_we;
  fflags_t             fpstat;
  tag_t                fpstat_tag;

  // INT16 ACCUMULATOR WRITES (pds_vfma)
  logic                acc_we;
  logic                acc_idx;
  logic [LANES16-1:0][39:0] acc_data;
  pmask_t              acc_lane_en;
  tag_t                acc_tag;

  modport decode (
    output issue,
    output issue_tag,
    output issue_pc,
    output issue_nwords
  );

  modport lsu (
    output store,
    output store_tag,
    output store_addr,
    output store_data,
    output store_be,
    output sched_store,
    output sched_store_tag,
    output sched_store_row,
    output sched_store_data,
    output sched_window_full,
    output sched_queue_full
  );

  modport scalar (
    output sreg_we,
    output sreg_addr,
    output sreg_data,
    output sreg_tag,
    output fpstat_we,
    output fpstat,
    output fpstat_tag
  );

  modport vfma (
    output acc_we,
    output acc_idx,
    output acc_data,
    output acc_lane_en,
    output acc_tag
  );

  modport monitor (
    input  issue,
    input  issue_tag,
    input  issue_pc,
    input  issue_nwords,
    input  store,
    input  store_tag,
    input  store_addr,
    input  store_data,
    input  store_be,
    input  sched_store,
    input  sched_store_tag,
    input  sched_store_row,
    input  sched_store_data,
    input  sched_window_full,
    input  sched_queue_full,
    input  sreg_we,
    input  sreg_addr,
    input  sreg_data,
    input  sreg_tag,
    input  fpstat_we,
    input  fpstat,
    input  fpstat_tag,
    input  acc_we,
    input  acc_idx,
    input  acc_data,
    input  acc_lane_en,
    input  acc_tag
  );
endinterface
