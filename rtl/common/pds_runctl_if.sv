// Run control between pds_ctrl and the front end (start, halt, step, breakpoints, faults).
interface pds_runctl_if;
  import pds_pkg::*;

  localparam int unsigned NUM_BP = 4;

  // CONTROL
  logic                start;        // pulse, accepted only when idle
  logic                start_slot;
  pc_t                 start_pc;
  logic                halt_req;     // level: stop at the next bundle boundary
  logic                resume;       // pulse
  logic                step;         // pulse: issue one bundle, then halt
  logic                abort;        // pulse, only while halted: back to idle
  logic                preempt_req;  // level: stop at the next bundle boundary for a switch
  logic                start_resume; // with start: keep the loop state loaded over the context bus
  logic [NUM_BP-1:0]   bp_en;
  pc_t  [NUM_BP-1:0]   bp_pc;

  // STATUS
  logic                running;      // a kernel is started and not done or faulted
  logic                halted;       // issue stopped and pipelines drained
  logic                active_slot;
  pc_t                 pc;           // next bundle to issue
  logic                done;         // pulse: done retired and pipelines drained
  logic                fault;        // pulse: illegal bundle found, core halted
  fault_e              fault_cause;
  pc_t                 fault_pc;
  logic                bp_hit;       // pulse: halted at a breakpoint
  logic                preempted;    // pulse: stopped for a switch, every issued op finished, now idle
  loop_state_t [NUM_LOOPS-1:0] loop_state;

  modport ctrl (
    output start,
    output start_slot,
    output start_pc,
    output halt_req,
    output resume,
    output step,
    output abort,
    output preempt_req,
    output start_resume,
    output bp_en,
    output bp_pc,
    input  running,
    input  halted,
    input  active_slot,
    input  pc,
    input  done,
    input  fault,
    input  fault_cause,
    input  fault_pc,
    input  bp_hit,
    input  preempted,
    input  loop_state
  );

  modport core (
    input  start,
    input  start_slot,
    input  start_pc,
    input  halt_req,
    input  resume,
    input  step,
    input  abort,
    input  preempt_req,
    input  start_resume,
    input  bp_en,
    input  bp_pc,
    output running,
    output halted,
    output active_slot,
    output pc,
    output done,
    output fault,
    output fault_cause,
    output fault_pc,
    output bp_hit,
    output preempted,
    output loop_state
  );
endinterface
