// Write and read-back testbench for the vector-memory and program RAM wrappers.
module tb_pds_ram
  import pds_pkg::*;
#(
  parameter int unsigned PASSES = 3
);

  localparam int unsigned PROG_ADDR_W = $clog2(PROG_MACRO_DEPTH);

  // DUTS
  logic                   clk;
  logic                   vm_ce;
  logic                   vm_we;
  logic [VM_ROW_W-1:0]    vm_addr;
  logic [VM_COL_W-1:0]    vm_wdata;
  logic [VM_COL_W-1:0]    vm_rdata;
  logic                   prog_ce;
  logic                   prog_we;
  logic [PROG_ADDR_W-1:0] prog_addr;
  logic [PROG_LINE_W-1:0] prog_wdata;
  logic [PROG_LINE_W-1:0] prog_rdata;

  pds_ram_vmcol u_vmcol (
    .clk_i   (clk),
    .ce_i    (vm_ce),
    .we_i    (vm_we),
    .addr_i  (vm_addr),
    .wdata_i (vm_wdata),
    .rdata_o (vm_rdata)
  );

  pds_ram_prog u_prog (
    .clk_i   (clk),
    .ce_i    (prog_ce),
    .we_i    (prog_we),
    .addr_i  (prog_addr),
    .wdata_i (prog_wdata),
    .rdata_o (prog_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RANDOM SOURCE
  logic [31:0] rng_state;

  function automatic logic [31:0] draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // EXPECTED CONTENTS
  logic [VM_COL_W-1:0]    vm_expected   [VM_ROWS];
  logic [PROG_LINE_W-1:0] prog_expected [PROG_MACRO_DEPTH];
  int unsigned            errors;
  int unsigned            reads;

  // Write tasks leave the enables set, so that back-to-back writes never meet a
  // deassertion scheduled in the same time step. Callers drop them when idle.
  task automatic vm_write(input logic [VM_ROW_W-1:0] addr, input logic [VM_COL_W-1:0] data);
    vm_ce    <= 1'b1;
    vm_we    <= 1'b1;
    vm_addr  <= addr;
    vm_wdata <= data;
    @(posedge clk);
    vm_expected[addr] = data;
  endtask

  // Reads one row, then checks that the data holds over idle cycles and a write elsewhere.
  task automatic vm_read_check(input logic [VM_ROW_W-1:0] addr);
    logic [VM_ROW_W-1:0] other;
    vm_ce   <= 1'b1;
    vm_we   <= 1'b0;
    vm_addr <= addr;
    @(posedge clk);
    vm_ce   <= 1'b0;
    @(negedge clk);
    reads++;
    if (vm_rdata !== vm_expected[addr]) begin
      errors++;
      $error("vmcol row %0d read %h, expected %h", addr, vm_rdata, vm_expected[addr]);
    end

    other = addr ^ VM_ROW_W'(1);
    vm_write(other, vm_expected[other]);
    vm_ce <= 1'b0;
    @(negedge clk);
    if (vm_rdata !== vm_expected[addr]) begin
      errors++;
      $error("vmcol read data of row %0d did not hold", addr);
    end
  endtask

  task automatic prog_write(input logic [PROG_ADDR_W-1:0] addr, input logic [PROG_LINE_W-1:0] data);
    prog_ce    <= 1'b1;
    prog_we    <= 1'b1;
    prog_addr  <= addr;
    prog_wdata <= data;
    @(posedge clk);
    prog_expected[addr] = data;
  endtask

  task automatic prog_read_check(input logic [PROG_ADDR_W-1:0] addr);
    prog_ce   <= 1'b1;
    prog_we   <= 1'b0;
    prog_addr <= addr;
    @(posedge clk);
    prog_ce   <= 1'b0;
    @(negedge clk);
    reads++;
    if (prog_rdata !== prog_expected[addr]) begin
      errors++;
      $error("prog line %0d read %h, expected %h", addr, prog_rdata, prog_expected[addr]);
    end

    @(negedge clk);
    if (prog_rdata !== prog_expected[addr]) begin
      errors++;
      $error("prog read data of line %0d did not hold", addr);
    end
  endtask

  // SEQUENCE
  int unsigned seed;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h85EB_CA6B ^ seed;
    errors    = 0;
    reads     = 0;

    vm_ce      = 1'b0;
    vm_we      = 1'b0;
    vm_addr    = '0;
    vm_wdata   = '0;
    prog_ce    = 1'b0;
    prog_we    = 1'b0;
    prog_addr  = '0;
    prog_wdata = '0;
    repeat (2) @(posedge clk);

    for (int unsigned pass = 0; pass < PASSES; pass++) begin
      // fill every row, then read back in a scrambled order
      for (int unsigned row = 0; row < VM_ROWS; row++) begin
        vm_write(VM_ROW_W'(row), VM_COL_W'(draw()));
      end
      vm_ce <= 1'b0;
      vm_we <= 1'b0;

      for (int unsigned line = 0; line < PROG_MACRO_DEPTH; line++) begin
        logic [PROG_LINE_W-1:0] word;
        for (int unsigned part = 0; part < PROG_LINE_W / 32; part++) begin
          word[part*32 +: 32] = draw();
        end
        prog_write(PROG_ADDR_W'(line), word);
      end
      prog_ce <= 1'b0;
      prog_we <= 1'b0;

      for (int unsigned i = 0; i < VM_ROWS; i++) begin
        vm_read_check(VM_ROW_W'(draw()));
      end

      for (int unsigned i = 0; i < PROG_MACRO_DEPTH; i++) begin
        prog_read_check(PROG_ADDR_W'(draw()));
      end
    end

    // the spare macro bits of every vector-memory row must be written as zero
    for (int unsigned row = 0; row < VM_ROWS; row++) begin
      if (u_vmcol.u_macro.mem[row][38:VM_COL_W] !== '0) begin
        errors++;
        $error("vmcol row %0d holds %h in its spare bits", row, u_vmcol.u_macro.mem[row][38:VM_COL_W]);
      end
    end

    $display("tb_pds_ram seed=%0d: %0d reads checked", seed, reads);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
