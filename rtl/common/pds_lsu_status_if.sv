// Interlock and hold requests from the VLSU and the AGU to decode.
interface pds_lsu_status_if;
  import pds_pkg::*;

  localparam int unsigned WINDOW_OPS = 4;
  localparam int unsigned QUEUE_OPS  = 8;
  localparam int unsigned LEAVE_W    = $clog2(WINDOW_OPS + 1);

  logic  [QUEUE_OPS-1:0]  gather_busy;          // queue entry holds a gather not yet retired
  ridx_t [QUEUE_OPS-1:0]  gather_vd;
  logic  [LEAVE_W-1:0]    sched_leave;          // window places freed this cycle
  logic                   sched_retire;         // one queue place freed this cycle
  logic                   sched_window_full;
  logic                   sched_queue_full;
  logic                   sched_empty;
  logic                   age_hold;             // an issue hole for an aged client or an sb write-back

  modport lsu (
    output gather_busy,
    output gather_vd,
    output sched_leave,
    output sched_retire,
    output sched_window_full,
    output sched_queue_full,
    output sched_empty,
    output age_hold
  );

  modport decode (
    input  gather_busy,
    input  gather_vd,
    input  sched_leave,
    input  sched_retire,
    input  sched_window_full,
    input  sched_queue_full,
    input  sched_empty,
    input  age_hold
  );
endinterface
