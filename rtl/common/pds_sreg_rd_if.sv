// A scalar register read port for a vector slot's scalar operand (r0 reads zero), combinational.
interface pds_sreg_rd_if;
  import pds_pkg::*;

  ridx_t   addr;
  word_t   data;

  modport user (
    output addr,
    input  data
  );

  modport scalar (
    input  addr,
    output data
  );
endinterface
