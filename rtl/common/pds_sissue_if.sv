// Scalar slot issue from decode to pds_scalar, and branch and loop results back.
interface pds_sissue_if;
  import pds_pkg::*;

  // ISSUE (registered at the end of DE, valid in the execute cycle)
  sop_t        s0;
  sop_t        s1;
  logic        bundle;       // a bundle is in its execute cycle, with its tag on s0.tag

  // BRANCH RESOLUTION (same execute cycle)
  logic        br_valid;     // S0 held a branch or jump whose guard was true and which is taken
  pc_t         br_target;

  // LOOP SET-UP (same execute cycle)
  logic        loop_valid;   // S0 held a loop op whose guard was true
  logic [1:0]  loop_level;
  word_t       loop_count;
  pc_t         loop_start;   // first bundle of the body
  pc_t         loop_end;     // last bundle of the body

  // KERNEL END AND COMMIT
  logic        done;         // S0 held done with a true guard
  logic        commit;       // S0 held commit with a true guard

  modport decode (
    output s0,
    output s1,
    output bundle,
    input  br_valid,
    input  br_target,
    input  loop_valid,
    input  loop_level,
    input  loop_count,
    input  loop_start,
    input  loop_end,
    input  done,
    input  commit
  );

  modport scalar (
    input  s0,
    input  s1,
    input  bundle,
    output br_valid,
    output br_target,
    output loop_valid,
    output loop_level,
    output loop_count,
    output loop_start,
    output loop_end,
    output done,
    output commit
  );
endinterface
