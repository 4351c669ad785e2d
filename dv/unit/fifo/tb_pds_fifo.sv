// Random-traffic testbench for pds_fifo, checked against a queue model.
module tb_pds_fifo #(
  parameter int unsigned WIDTH  = 8,
  parameter int unsigned DEPTH  = 4,
  parameter int unsigned CYCLES = 20000
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // DUT
  logic             clk;
  logic             rst_n;
  logic             flush;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  pds_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .flush_i     (flush),
    .in_valid_i  (in_valid),
    .in_ready_o  (in_ready),
    .in_data_i   (in_data),
    .out_valid_o (out_valid),
    .out_ready_i (out_ready),
    .out_data_o  (out_data),
    .count_o     (count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RANDOM SOURCE
  // A private xorshift generator gives the same traffic in every simulator.
  logic [31:0] rng_state;

  function automatic logic [31:0] draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return (draw() % 100) < percent;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    bits = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      bits = (bits << 32) | (WIDTH + 32)'(draw());
    end
    return bits[WIDTH-1:0];
  endfunction

  // REFERENCE MODEL AND CHECKS
  logic [WIDTH-1:0] model [$];
  logic [WIDTH-1:0] expected;
  int unsigned      errors;
  int unsigned      pushes;
  int unsigned      pops;
  int unsigned      full_cycles;
  int unsigned      push_pop_cycles;
  int unsigned      flushes;
  int unsigned      resets;

  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (32'(count) != model.size()) begin
        errors++;
        $error("count %0d, model holds %0d", count, model.size());
      end

      if (in_ready != (model.size() < DEPTH)) begin
        errors++;
        $error("in_ready %b with %0d entries", in_ready, model.size());
      end

      if (out_valid != (model.size() > 0)) begin
        errors++;
        $error("out_valid %b with %0d entries", out_valid, model.size());
      end

      if (model.size() == DEPTH) begin
        full_cycles++;
      end

      if (flush) begin
        model.delete();
        flushes++;
      end else begin
        if (out_valid && out_ready && model.size() > 0) begin
          expected = model.pop_front();
          pops++;
          if (out_data !== expected) begin
            errors++;
            $error("read %h, expected %h", out_data, expected);
          end
        end

        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes++;
          if (out_valid && out_ready) begin
            push_pop_cycles++;
          end
        end
      end
    end
  end

  // TRAFFIC
  // Each phase of 500 cycles draws its own push and pop rates, so the FIFO
  // spends time full, empty and in between.
  int unsigned push_rate;
  int unsigned pop_rate;
  int unsigned reset_cycle;
  int unsigned seed;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h9E37_79B9 ^ seed;
    if (rng_state == '0) begin
      rng_state = 32'h1;
    end

    errors          = 0;
    pushes          = 0;
    pops            = 0;
    full_cycles     = 0;
    push_pop_cycles = 0;
    flushes         = 0;
    resets          = 0;
    reset_cycle     = CYCLES / 4 + draw() % (CYCLES / 2);

    rst_n     = 1'b0;
    flush     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % 500 == 0) begin
        push_rate = 10 + draw() % 90;
        pop_rate  = 10 + draw() % 90;
      end

      // reset in mid-traffic, with the inputs still moving
      if (cycle == reset_cycle) begin
        rst_n <= 1'b0;
        resets++;
      end else if (cycle == reset_cycle + 3) begin
        rst_n <= 1'b1;
      end

      flush <= chance(1);

      // the producer holds a word until it is taken
      if (!in_valid || in_ready || !rst_n) begin
        in_valid <= chance(push_rate);
        in_data  <= random_word();
      end

      out_ready <= chance(pop_rate);
    end

    @(posedge clk);
    $display("tb_pds_fifo WIDTH=%0d DEPTH=%0d seed=%0d: %0d pushes, %0d pops, %0d full cycles, %0d push+pop, %0d flushes, %0d resets",
             WIDTH, DEPTH, seed, pushes, pops, full_cycles, push_pop_cycles, flushes, resets);

    // the run must have reached every corner that the checks rely on
    if (pushes < CYCLES / 10 || pops < CYCLES / 10 || full_cycles == 0 || push_pop_cycles == 0
        || flushes == 0 || resets == 0) begin
      errors++;
      $error("traffic too thin to judge the FIFO");
    end

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
