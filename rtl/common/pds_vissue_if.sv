// Vector slot issue from decode to one of the LS, FMA and ALU slots.
interface pds_vissue_if;
  import pds_pkg::*;

  vop_t    op;        // valid in the register-read cycle, one cycle after issue
  rmode_e  rmode;     // active rounding mode in program order at this op

  modport decode (
    output op,
    output rmode
  );

  modport slot (
    input  op,
    input  rmode
  );
endinterface
