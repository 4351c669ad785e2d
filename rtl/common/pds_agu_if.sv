// Address requests from the LS slot to the stream generators.
interface pds_agu_if;
  import pds_pkg::*;

  // REQUEST (register-read cycle of the LS op; the stream steps at the end of the cycle)
  logic        req;
  logic [1:0]  stream;
  logic        per_lane;     // circular per-lane access (vldc)

  // RESPONSE (same cycle)
  vmaddr_t     addr;         // byte address of the access, or of buffer element 0 for per_lane
  logic [LANES16-1:0][15:0] lane_elem;  // per_lane: element index of each lane in the buffer

  // STATUS
  logic [NUM_STREAMS-1:0] busy;      // per-lane offsets being computed after a cfg write
  logic [NUM_STREAMS-1:0] running;   // stream configured and not exhausted

  modport lsu (
    output req,
    output stream,
    output per_lane,
    input  addr,
    input  lane_elem,
    input  busy,
    input  running
  );

  modport agu (
    input  req,
    input  stream,
    input  per_lane,
    output addr,
    output lane_elem,
    output busy,
    output running
  );
endinterface
