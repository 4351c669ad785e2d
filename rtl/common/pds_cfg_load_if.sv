// Group load from a shadow page into the active configuration, every written field in one cycle.
interface pds_cfg_load_if #(
  parameter int unsigned GROUPS = 1,
  parameter int unsigned FIELDS = 2
);
  import pds_pkg::*;

  // The target takes the marked fields of each loaded group as kernel cfg
  // writes of those fields in field order, so a load of any field restarts a
  // stream, and a marked mode field starts or stops the CSR walk.
  logic [GROUPS-1:0]              load;       // pulse, never with a cfg write to the group
  logic [GROUPS-1:0][FIELDS-1:0]  field_en;   // fields written in the page
  word_t [GROUPS-1:0][FIELDS-1:0] data;

  modport ctrl (
    output load,
    output field_en,
    output data
  );

  modport target (
    input  load,
    input  field_en,
    input  data
  );
endinterface
