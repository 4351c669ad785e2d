// Register access from pds_ctrl to a unit's register block.
interface pds_regbus_if;
  import pds_pkg::*;

  logic        req;
  logic        we;
  logic [9:0]  addr;       // byte offset inside the block, held from req to ack
  word_t       wdata;
  logic        ack;        // one cycle after req
  logic        err;        // with ack: unmapped offset if mapped is low, else a refused write
  word_t       rdata;

  // The target decodes addr alone, with or without req, so the master can
  // answer a write with no strobes and choose a merge before it asks.
  logic        mapped;     // addr holds a register
  logic        read_write; // addr holds a read-write register

  modport master (
    output req,
    output we,
    output addr,
    output wdata,
    input  ack,
    input  err,
    input  rdata,
    input  mapped,
    input  read_write
  );

  modport target (
    input  req,
    input  we,
    input  addr,
    input  wdata,
    output ack,
    output err,
    output rdata,
    output mapped,
    output read_write
  );
endinterface
