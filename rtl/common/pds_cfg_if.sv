// Kernel configuration writes and reads from the S0 slot (cfg, cfgi, rdcfg).
interface pds_cfg_if;
  import pds_pkg::*;

  // WRITE (execute cycle of the cfg op, in program order)
  logic        wr_en;
  logic [4:0]  wr_group;
  logic [4:0]  wr_field;
  word_t       wr_data;
  tag_t        wr_tag;
  logic        bundle;       // a bundle is in its execute cycle, with its tag on wr_tag

  // READ (combinational, execute cycle of rdcfg)
  logic [4:0]  rd_group;
  logic [4:0]  rd_field;
  word_t       rd_data;

  modport master (
    output wr_en,
    output wr_group,
    output wr_field,
    output wr_data,
    output wr_tag,
    output bundle,
    output rd_group,
    output rd_field,
    input  rd_data
  );

  // each target decodes its own groups; rd_data is ORed across targets at the top
  modport target (
    input  wr_en,
    input  wr_group,
    input  wr_field,
    input  wr_data,
    input  wr_tag,
    input  bundle,
    input  rd_group,
    input  rd_field,
    output rd_data
  );
endinterface
