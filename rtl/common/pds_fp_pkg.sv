// Rounding decisions shared by the floating-point units.
package pds_fp_pkg;
  import pds_pkg::*;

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

  // Rounding injection below a kept LSB: half a unit for the nearest modes, a
  // unit less one for rounding away from zero, nothing toward zero. The caller
  // places the result, shifted left by its LSB position less BELOW_W.
  function automatic logic [3:0] round_inject(
    input rmode_e      rmode,
    input logic        sign,
    input int unsigned below_w    // bits below the kept LSB, 1 to 4
  );
    logic [3:0] ones;
    ones = 4'((1 << below_w) - 1);
    case (rmode)
      RM_RTZ:  return '0;
      RM_RDN:  return sign ? ones : '0;
      RM_RUP:  return sign ? '0 : ones;
      default: return 4'(1 << (below_w - 1));
    endcase
  endfunction

  // Ties-to-even rounds half up and then clears the LSB of an exact tie.
  function automatic logic tie_to_even(input rmode_e rmode);
    return !(rmode inside {RM_RTZ, RM_RDN, RM_RUP, RM_RMM});
  endfunction

endpackage
