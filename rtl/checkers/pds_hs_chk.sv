// Protocol checker for one valid/ready handshake, seen from the sender.
module pds_hs_chk #(
  parameter int unsigned WIDTH = 32
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             valid_i,
  input logic             ready_i,
  input logic [WIDTH-1:0] data_i
);

  // VALID HELD UNTIL TAKEN
  a_valid_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    valid_i && !ready_i |=> valid_i
  ) else $error("valid dropped before ready");

  // DATA STABLE WHILE WAITING
  a_data_stable: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    valid_i && !ready_i |=> $stable(data_i)
  ) else $error("data changed while valid and not ready");

  // NO X ON VALID
  a_valid_known: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(valid_i)
  ) else $error("valid is X after reset");

endmodule
