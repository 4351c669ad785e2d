// The predicate register write port of the ALU slot.
interface pds_preg_wr_if;
  import pds_pkg::*;

  logic    en;
  pidx_t   addr;
  pmask_t  data;
  pmask_t  lane_en;
  tag_t    tag;

  modport slot (
    output en,
    output addr,
    output data,
    output lane_en,
    output tag
  );

  modport vrf (
    input  en,
    input  addr,
    input  data,
    input  lane_en,
    input  tag
  );
endinterface
