// One VRF write port with 16-bit lane enables and the bundle tag for the monitors.
interface pds_vrf_wr_if;
  import pds_pkg::*;

  logic    en;
  ridx_t   addr;
  vreg_t   data;
  pmask_t  lane_en;   // one bit per 16-bit lane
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
