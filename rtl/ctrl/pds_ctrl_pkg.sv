// Register offsets and fields of the host control block.
package pds_ctrl_pkg;
  import pds_pkg::*;

  localparam int unsigned ADDR_W    = AXIL_ADDR_W;
  localparam int unsigned DATA_W    = AXIL_DATA_W;
  localparam int unsigned IRQ_W     = 9;
  localparam int unsigned ERR_W     = 12;
  localparam int unsigned NUM_BP    = 4;
  localparam int unsigned BP_EN_BIT = 31;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [DATA_W-1:0] ID_VALUE      = 32'h5044_5350;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // WINDOW SIZES
  localparam logic [ADDR_W-1:0] REGS_SIZE   = 20'h00100;
  localparam logic [ADDR_W-1:0] DMA_SIZE    = 20'h00200;
  localparam logic [ADDR_W-1:0] DBG_SIZE    = 20'h01000;
  localparam logic [ADDR_W-1:0] SHADOW_SIZE = 20'h08000;
  localparam logic [ADDR_W-1:0] BANKS_SIZE  = 20'h10000;
  localparam logic [ADDR_W-1:0] VMEM_SIZE   = 20'h40000;
  localparam int unsigned       BANK_BIT    = 15;

  // CONTROL REGISTER OFFSETS
  localparam logic [7:0] REG_ID           = 8'h00;
  localparam logic [7:0] REG_VERSION      = 8'h04;
  localparam logic [7:0] REG_START        = 8'h08;
  localparam logic [7:0] REG_STATUS       = 8'h0C;
  localparam logic [7:0] REG_ENTRY0       = 8'h10;
  localparam logic [7:0] REG_ENTRY1       = 8'h14;
  localparam logic [7:0] REG_NEXT         = 8'h18;
  localparam logic [7:0] REG_PREEMPT      = 8'h1C;
  localparam logic [7:0] REG_IRQ_STATUS   = 8'h20;
  localparam logic [7:0] REG_IRQ_ENABLE   = 8'h24;
  localparam logic [7:0] REG_ERR_STATUS   = 8'h28;
  localparam logic [7:0] REG_FAULT_PC     = 8'h2C;
  localparam logic [7:0] REG_REFUSED_ADDR = 8'h30;
  localparam logic [7:0] REG_CTX_STATUS   = 8'h34;
  localparam logic [7:0] REG_DBG_CTRL     = 8'h40;
  localparam logic [7:0] REG_BP0          = 8'h50;
  localparam logic [7:0] REG_BP3          = 8'h5C;

  // IRQ_STATUS BITS
  localparam int unsigned IRQ_DONE        = 0;
  localparam int unsigned IRQ_FAULT       = 1;
  localparam int unsigned IRQ_HALTED      = 2;
  localparam int unsigned IRQ_REFUSED     = 3;
  localparam int unsigned IRQ_DMA_DONE    = 4;
  localparam int unsigned IRQ_DMA_ERROR   = 5;
  localparam int unsigned IRQ_DMA_REFUSED = 6;
  localparam int unsigned IRQ_WALK_ERROR  = 7;
  localparam int unsigned IRQ_SWITCH_DONE = 8;

  // ERR_STATUS FIELDS
  localparam int unsigned ERR_BANK        = 0;
  localparam int unsigned ERR_START_BUSY  = 1;
  localparam int unsigned ERR_UNMAPPED    = 2;
  localparam int unsigned ERR_PAGE_ARMED  = 3;
  localparam int unsigned ERR_LIVE        = 4;
  localparam int unsigned ERR_CAUSE_LSB   = 8;
  localparam logic [ERR_W-1:0] ERR_MASK   = 12'hF1F;

  // START AND NEXT BITS
  localparam int unsigned START_SLOT  = 0;
  localparam int unsigned START_FRESH = 1;
  localparam int unsigned NEXT_SLOT   = 0;
  localparam int unsigned NEXT_QUEUED = 1;

  // DBG_CTRL BITS
  localparam int unsigned DBG_HALT   = 0;
  localparam int unsigned DBG_RESUME = 1;
  localparam int unsigned DBG_STEP   = 2;
  localparam int unsigned DBG_ABORT  = 3;

  // DEBUG WINDOW OFFSETS
  localparam logic [11:0] DBG_PREG_BASE = 12'h080;
  localparam logic [11:0] DBG_LOOP_BASE = 12'h0C0;
  localparam logic [11:0] DBG_LOOP_END  = 12'h0F0;
  localparam logic [11:0] DBG_VREG_BASE = 12'h800;

endpackage
