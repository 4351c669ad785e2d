// Rounding and classification helpers shared by the ALU floating-point blocks.
package pds_valu_pkg;
  import pds_pkg::*;

  localparam logic [15:0] QNAN16 = 16'h7E00;
  localparam logic [31:0] QNAN32 = 32'h7FC0_0000;

  // Modes 5 to 7 act as ties-to-even, so anything not listed falls to the default.
  function automatic logic round_up(
    input rmode_e rmode,
    input logic   sign,
    input logic   lsb,
    input logic   guard,
    input logic   sticky
  );
    case (rmode)
      RM_RTZ:  return 1'b0;
      RM_RDN:  return sign && (guard || sticky);
      RM_RUP:  return !sign && (guard || sticky);
      RM_RMM:  return guard;
      default: return guard && (sticky || lsb);
    endcase
  endfunction

  // Overflow goes to infinity unless the mode rounds toward zero for this sign.
  function automatic logic overflow_to_inf(
    input rmode_e rmode,
    input logic   sign
  );
    case (rmode)
      RM_RTZ:  return 1'b0;
      RM_RDN:  return sign;
      RM_RUP:  return !sign;
      default: return 1'b1;
    endcase
  endfunction

endpackage
