// A vector-memory client port into the VLSU arbiter (DMA 128 bits, host window 32 bits).
interface pds_vmport_if #(
  parameter int unsigned DATA_W = 128
);
  import pds_pkg::*;

  // REQUEST
  logic                  req;
  logic                  gnt;
  logic                  we;
  vmaddr_t               addr;      // aligned to DATA_W/8 bytes
  logic [DATA_W-1:0]     wdata;
  logic [DATA_W/8-1:0]   wstrb;

  // READ RESPONSE (in grant order)
  logic                  rvalid;
  logic [DATA_W-1:0]     rdata;

  modport client (
    output req,
    output we,
    output addr,
    output wdata,
    output wstrb,
    input  gnt,
    input  rvalid,
    input  rdata
  );

  modport lsu (
    input  req,
    input  we,
    input  addr,
    input  wdata,
    input  wstrb,
    output gnt,
    output rvalid,
    output rdata
  );
endinterface
