// Two copies of one compare function, one returning from its case arms and one assigning a result.
module return_probe;
  logic       clk = 1'b0;
  logic [1:0] cond;
  logic [7:0] a, b;
  logic       by_return, by_assign;

  function automatic logic pick_return(input logic [1:0] c, input logic [7:0] x, input logic [7:0] y);
    case (c)
      2'd0: return x == y;
      2'd1: return x != y;
      2'd2: return x < y;
      default: return x <= y;
    endcase
  endfunction

  function automatic logic pick_assign(input logic [1:0] c, input logic [7:0] x, input logic [7:0] y);
    logic result;
    case (c)
      2'd0: result = x == y;
      2'd1: result = x != y;
      2'd2: result = x < y;
      default: result = x <= y;
    endcase
    return result;
  endfunction

  always_ff @(posedge clk) begin
    by_return <= pick_return(cond, a, b);
    by_assign <= pick_assign(cond, a, b);
  end

  // STIMULUS
  initial begin
    for (int k = 0; k < 40; k++) begin
      cond = 2'(k % 4);
      a    = 8'(k);
      b    = 8'(3 * k);
      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end
    $finish;
  end
endmodule
