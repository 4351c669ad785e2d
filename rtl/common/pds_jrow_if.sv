// JACC row stream from the CSR walk to the Jacobian accumulator.
interface pds_jrow_if;
  localparam int unsigned ROW_W = 160;   // J0..J8 then r, fp16 each

  // ROW
  // Valid is held until ready, with row and block_end stable meanwhile. A mode
  // write or a restart of the walk may withdraw a row that was not taken.
  logic             valid;
  logic             ready;
  logic [ROW_W-1:0] row;        // bits 16i+15:16i hold Ji, bits 159:144 hold r
  logic             block_end;  // last row of a non-empty CSR row
  logic             stop;       // mode write, the rows in flight belong to a stopped walk

  // BANK ADDS
  // JACC answers every row of the running walk it took with an add into a
  // bank, in order, unless a switch or a launch drops it first. A drop takes
  // every walk row not yet added. Rows of a stopped walk are never answered.
  logic             added;
  logic             dropped;

  modport csr (
    output valid,
    output row,
    output block_end,
    output stop,
    input  ready,
    input  added,
    input  dropped
  );

  modport jacc (
    input  valid,
    input  row,
    input  block_end,
    input  stop,
    output ready,
    output added,
    output dropped
  );
endinterface
