// Constants shared by the ALU floating-point blocks.
package pds_valu_pkg;

  localparam logic [15:0] QNAN16 = 16'h7E00;
  localparam logic [31:0] QNAN32 = 32'h7FC0_0000;

endpackage
