// Sticky floating-point flags raised by a vector slot, one report per source.
interface pds_fflags_if #(
  parameter int unsigned SOURCES = 1
);
  import pds_pkg::*;

  logic    [SOURCES-1:0] en;
  fflags_t [SOURCES-1:0] flags;
  tag_t    [SOURCES-1:0] tag;      // the op's bundle
  tag_t    [SOURCES-1:0] point;    // the bundle at whose issue the flags land

  modport slot (
    output en,
    output flags,
    output tag,
    output point
  );

  modport scalar (
    input  en,
    input  flags,
    input  tag,
    input  point
  );
endinterface
