// A scalar register write port driven by a vector slot (scalar loads, lane extract).
interface pds_sreg_wr_if;
  import pds_pkg::*;

  logic    en;
  ridx_t   addr;
  word_t   data;
  tag_t    tag;

  modport slot (
    output en,
    output addr,
    output data,
    output tag
  );

  modport scalar (
    input  en,
    input  addr,
    input  data,
    input  tag
  );
endinterface
