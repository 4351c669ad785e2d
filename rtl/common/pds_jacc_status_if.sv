// JACC state that decode needs for the readout interlock and the row-op hold.
interface pds_jacc_status_if;

  // Every field is a function of JACC's registers, so it describes the ops that reached JACC
  // up to the cycle before. Decode counts the one op on its way (issued the cycle before):
  // a jacc.rd may issue when blocks minus that op's release (a jacc.rd whose part equals
  // ro_last while ro_full) is at least one, and completes at once as a no-block read when
  // that is zero and no block can close (closing, that op being a jacc.swap, and the CSR
  // walk's rows left or open_walk with a walk that has not ended are all false).
  // A jacc.row or jacc.swap may issue when ahead, plus that op if it is a jacc.swap and
  // less its release if it is a jacc.rd, is at most two, so its block finds a bank.
  logic        ro_full;     // the readout register holds a block
  logic [1:0]  blocks;      // ro_full plus closed banks that have taken all their rows
  logic [1:0]  ro_last;     // last part of the block in the readout register
  logic        closing;     // a block end is queued or in the row pipeline
  logic [2:0]  ahead;       // blocks closed or closing and not released, 4 for four or more
  logic        open_walk;   // the open bank has taken rows from the CSR walk
  logic        row_hold;    // the ALU-slot row queue has no room for one more op

  modport jacc (
    output ro_full,
    output blocks,
    output ro_last,
    output closing,
    output ahead,
    output open_walk,
    output row_hold
  );

  modport decode (
    input  ro_full,
    input  blocks,
    input  ro_last,
    input  closing,
    input  ahead,
    input  open_walk,
    input  row_hold
  );
endinterface
