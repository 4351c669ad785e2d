// Interrupt events from the DMA to pds_ctrl.
interface pds_irq_if;
  import pds_pkg::*;

  logic [DMA_CHANNELS-1:0] done;      // pulse: a descriptor finished
  logic [DMA_CHANNELS-1:0] error;     // pulse: the channel stopped on an error response
  logic [DMA_CHANNELS-1:0] refused;   // pulse: a descriptor was refused

  modport src (
    output done,
    output error,
    output refused
  );

  modport ctrl (
    input  done,
    input  error,
    input  refused
  );
endinterface
