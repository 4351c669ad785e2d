// Kernel DMA control: dma.go from S0, and channel status for dma.wait.
interface pds_dmactl_if;
  import pds_pkg::*;

  // DMA.GO (execute cycle); the staged descriptor is the one written by cfg ops
  logic        go;
  logic [1:0]  go_channel;

  // RESULT (exactly two cycles after go)
  logic        result_valid;
  dma_result_e result;

  // STATUS (for dma.wait)
  logic [DMA_CHANNELS-1:0] busy;       // a descriptor is queued or running
  logic [DMA_CHANNELS-1:0] error;      // the channel stopped on an error

  modport core (
    output go,
    output go_channel,
    input  result_valid,
    input  result,
    input  busy,
    input  error
  );

  modport dma (
    input  go,
    input  go_channel,
    output result_valid,
    output result,
    output busy,
    output error
  );
endinterface
