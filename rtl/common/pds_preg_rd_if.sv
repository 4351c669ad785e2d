// A predicate register read port (p0 reads all ones), combinational.
interface pds_preg_rd_if;
  import pds_pkg::*;

  pidx_t   addr;
  pmask_t  data;

  modport user (
    output addr,
    input  data
  );

  modport vrf (
    input  addr,
    output data
  );
endinterface
