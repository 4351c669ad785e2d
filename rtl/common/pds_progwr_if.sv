// Host access to the idle program bank (read-merge-write of one 256-bit line).
interface pds_progwr_if;
  import pds_pkg::*;

  logic        req;
  logic        we;
  logic        bank;
  pc_t         addr;       // word address inside the bank
  word_t       wdata;
  logic        ack;        // write merged, or read data valid
  word_t       rdata;

  modport ctrl (
    output req,
    output we,
    output bank,
    output addr,
    output wdata,
    input  ack,
    input  rdata
  );

  modport fetch (
    input  req,
    input  we,
    input  bank,
    input  addr,
    input  wdata,
    output ack,
    output rdata
  );
endinterface
