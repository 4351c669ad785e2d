// Interlock and hold requests from the VLSU and the AGU to decode.
interface pds_lsu_status_if;
  import pds_pkg::*;

  localparam int unsigned SCHED_OPS = 4;

  logic  [SCHED_OPS-1:0]  gather_busy;   // entry holds an unfinished gather
  ridx_t [SCHED_OPS-1:0]  gather_vd;
  logic                   sched_full;    // four scheduler ops in flight
  logic                   sched_empty;   // vsync may pass
  logic                   sched_retire;  // one scheduler entry freed this cycle
  logic                   age_hold;      // an issue hole for an aged client or an sb write-back

  modport lsu (
    output gather_busy,
    output gather_vd,
    output sched_full,
    output sched_empty,
    output sched_retire,
    output age_hold
  );

  modport decode (
    input  gather_busy,
    input  gather_vd,
    input  sched_full,
    input  sched_empty,
    input  sched_retire,
    input  age_hold
  );
endinterface
