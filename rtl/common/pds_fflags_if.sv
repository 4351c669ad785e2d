// Sticky floating-point flags raised by a vector slot at its write point.
interface pds_fflags_if;
  import pds_pkg::*;

  logic     en;
  fflags_t  flags;
  tag_t     tag;

  modport slot (
    output en,
    output flags,
    output tag
  );

  modport scalar (
    input  en,
    input  flags,
    input  tag
  );
endinterface
