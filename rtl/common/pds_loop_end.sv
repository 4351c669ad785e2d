// Loop-end rule of the three zero-overhead loop levels at one bundle address.
module pds_loop_end
  import pds_pkg::*;
(
  input  loop_state_t [NUM_LOOPS-1:0] loops_i,
  input  pc_t                         pc_i,
  output loop_state_t [NUM_LOOPS-1:0] loops_o,
  output logic                        back_o,
  output pc_t                         target_o
);

  // The first matching level with a count above one loops back, and the
  // matching levels checked before it retire.
  always_comb begin
    loops_o  = loops_i;
    back_o   = 1'b0;
    target_o = '0;
    for (int k = 0; k < NUM_LOOPS; k++) begin
      if (!back_o && loops_i[k].active && loops_i[k].last == pc_i) begin
        if (|loops_i[k].count[XLEN-1:1]) begin
          back_o           = 1'b1;
          target_o         = loops_i[k].start;
          loops_o[k].count = loops_i[k].count - 1'b1;
        end else begin
          loops_o[k].active = 1'b0;
        end
      end
    end
  end

endmodule
