// Register access from pds_ctrl to a unit's register block.
interface pds_regbus_if;
  import pds_pkg::*;

  logic        req;
  logic        we;
  logic [9:0]  addr;       // byte offset inside the block
  word_t       wdata;
  logic        ack;        // one cycle after req
  logic        err;        // with ack: refused write or unmapped offset
  word_t       rdata;

  modport master (
    output req,
    output we,
    output addr,
    output wdata,
    input  ack,
    input  err,
    input  rdata
  );

  modport target (
    input  req,
    input  we,
    input  addr,
    input  wdata,
    output ack,
    output err,
    output rdata
  );
endinterface
