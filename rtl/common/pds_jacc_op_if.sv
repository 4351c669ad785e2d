// JACC ops from the ALU slot and the jacc.rd result returned to its write port.
interface pds_jacc_op_if;
  import pds_pkg::*;

  localparam int unsigned ROW_W = 160;

  // REQUEST (register-read cycle of the op)
  logic              row_valid;   // jacc.row
  logic              swap_valid;  // jacc.swap
  logic              rd_valid;    // jacc.rd
  logic [ROW_W-1:0]  row;         // lanes 0..9 of va
  logic [1:0]        part;        // sub[1:0] of jacc.rd
  rmode_e            rmode;
  logic [LANES32-1:0] elem_en;    // predicate bits 0..15
  ridx_t             vd;
  tag_t              tag;

  // RESULT (five cycles after the request)
  logic              res_valid;
  ridx_t             res_vd;
  vreg_t             res_data;
  pmask_t            res_lane_en;
  fflags_t           res_flags;
  tag_t              res_tag;

  modport alu (
    output row_valid,
    output swap_valid,
    output rd_valid,
    output row,
    output part,
    output rmode,
    output elem_en,
    output vd,
    output tag,
    input  res_valid,
    input  res_vd,
    input  res_data,
    input  res_lane_en,
    input  res_flags,
    input  res_tag
  );

  modport jacc (
    input  row_valid,
    input  swap_valid,
    input  rd_valid,
    input  row,
    input  part,
    input  rmode,
    input  elem_en,
    input  vd,
    input  tag,
    output res_valid,
    output res_vd,
    output res_data,
    output res_lane_en,
    output res_flags,
    output res_tag
  );
endinterface
