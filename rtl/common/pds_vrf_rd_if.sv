// The five shared VRF read ports, addressed by decode in the register-read cycle.
interface pds_vrf_rd_if;
  import pds_pkg::*;

  logic  [VRF_RD_PORTS-1:0] en;
  ridx_t [VRF_RD_PORTS-1:0] addr;
  vreg_t [VRF_RD_PORTS-1:0] data;    // same cycle

  modport decode (
    output en,
    output addr
  );

  modport vrf (
    input  en,
    input  addr,
    output data
  );

  modport slot (
    input  data
  );
endinterface
