// Per-column bank arbiter: context rows, fixed path, aged clients, CSR lines, scheduler, then DMA and host.
module pds_vlsu_arb
  import pds_pkg::*;
#(
  parameter int unsigned NCLIENTS = 2,          // 0 DMA, 1 host window
  parameter int unsigned WAIT_W   = 7,
  parameter int unsigned NCOLS    = VM_BANKS * VM_COLS,
  parameter int unsigned NHOLDS   = NCLIENTS + 1     // one a client, then the fixed path's sb
) (
  input  logic                                          clk_i,

  // context rows, every column at one bank row
  input  logic                                          ctx_use_i,
  input  logic                                          ctx_we_i,
  input  logic [VM_ROW_W-1:0]                           ctx_row_i,
  input  logic [NCOLS-1:0][VM_COL_W-1:0]                ctx_wdata_i,

  // fixed path
  input  logic [NCOLS-1:0]                              fixed_use_i,
  input  logic [NCOLS-1:0]                              fixed_we_i,
  input  logic [NCOLS-1:0][VM_ROW_W-1:0]                fixed_row_i,
  input  logic [NCOLS-1:0][VM_COL_W-1:0]                fixed_wdata_i,

  // clients
  input  logic [NCLIENTS-1:0]                           want_i,
  input  logic [NCLIENTS-1:0]                           aged_i,
  input  logic [NCLIENTS-1:0]                           wb_i,           // the request is a byte write-back
  input  logic [NCLIENTS-1:0][WAIT_W-1:0]               wait_i,
  input  logic [NCLIENTS-1:0][NCOLS-1:0]                need_i,
  input  logic [NCLIENTS-1:0][NCOLS-1:0]                we_i,
  input  logic [NCLIENTS-1:0][VM_ROW_W-1:0]             row_i,
  input  logic [NCLIENTS-1:0][NCOLS-1:0][VM_COL_W-1:0]  wdata_i,
  input  logic [NCLIENTS-1:0][NCOLS-1:0][1:0]           merge_i,
  output logic [NCLIENTS-1:0]                           grant_o,

  // held elements, waited on by DMA, host and scheduler writes
  input  logic [NHOLDS-1:0]                             hold_i,
  input  logic [NHOLDS-1:0][NCOLS-1:0]                  hold_cols_i,
  input  logic [NHOLDS-1:0][VM_ROW_W-1:0]               hold_row_i,

  // scheduler
  output logic [NCOLS-1:0]                              sched_block_o,
  input  logic [NCOLS-1:0]                              sched_use_i,
  input  logic [NCOLS-1:0]                              sched_we_i,
  input  logic [NCOLS-1:0][VM_ROW_W-1:0]                sched_row_i,
  input  logic [NCOLS-1:0][VM_COL_W-1:0]                sched_wdata_i,

  // CSR line reads, one request per bank
  input  logic [VM_BANKS-1:0]                           csr_want_i,
  input  logic [VM_BANKS-1:0][VM_ROW_W-1:0]             csr_row_i,
  output logic [VM_BANKS-1:0]                           csr_grant_o,

  // bank request registers
  output logic [NCOLS-1:0]                              ram_ce_o,
  output logic [NCOLS-1:0]                              ram_we_o,
  output logic [NCOLS-1:0][VM_ROW_W-1:0]                ram_addr_o,
  output logic [NCOLS-1:0][VM_COL_W-1:0]                ram_wdata_o,
  output logic [NCOLS-1:0][1:0]                         ram_merge_o
);

  // Client x goes before client y on a shared column when it has waited longer,
  // with ties to the lower index (DMA).
  function automatic logic first(input int unsigned x, input int unsigned y,
                                 input logic [NCLIENTS-1:0][WAIT_W-1:0] waits);
    return (waits[x] > waits[y]) || (waits[x] == waits[y] && x < y);
  endfunction

  // HELD ELEMENTS
  // A client write to a held element waits, except the write-back of the
  // client's own hold. A scheduler store to one is blocked on its column.
  // The scheduler's row comes from its request registers, so the block
  // does not loop back into its pick.
  logic [NCLIENTS-1:0] held_write;
  logic [NCOLS-1:0]    sched_held;

  always_comb begin
    for (int x = 0; x < NCLIENTS; x++) begin
      held_write[x] = 1'b0;
      for (int y = 0; y < NHOLDS; y++) begin
        if (hold_i[y] && !(y == x && wb_i[x]) && (need_i[x] & we_i[x] & hold_cols_i[y]) != '0
            && row_i[x] == hold_row_i[y]) begin
          held_write[x] = 1'b1;
        end
      end
    end

    for (int k = 0; k < NCOLS; k++) begin
      sched_held[k] = 1'b0;
      for (int y = 0; y < NHOLDS; y++) begin
        if (hold_i[y] && hold_cols_i[y][k] && hold_row_i[y] == sched_row_i[k]) begin
          sched_held[k] = sched_we_i[k];
        end
      end
    end
  end

  // FIXED PATH
  logic [NCOLS-1:0] taken_fixed;
  logic [NCLIENTS-1:0] ready;

  assign taken_fixed = fixed_use_i;

  always_comb begin
    for (int x = 0; x < NCLIENTS; x++) begin
      ready[x] = want_i[x] && !ctx_use_i && (need_i[x] & taken_fixed) == '0 && !held_write[x];
    end
  end

  // AGED CLIENTS
  logic [NCLIENTS-1:0] grant_aged;
  logic [NCOLS-1:0]    taken_aged;

  always_comb begin
    grant_aged = '0;
    taken_aged = taken_fixed;
    for (int x = 0; x < NCLIENTS; x++) begin
      logic win;
      win = ready[x] && aged_i[x];
      for (int y = 0; y < NCLIENTS; y++) begin
        if (y != x && ready[y] && aged_i[y] && (need_i[x] & need_i[y]) != '0
            && first(y, x, wait_i)) begin
          win = 1'b0;
        end
      end
      grant_aged[x] = win;
    end

    for (int x = 0; x < NCLIENTS; x++) begin
      if (grant_aged[x]) begin
        taken_aged |= need_i[x];
      end
    end
  end

  // An aged client keeps the CSR lines and the scheduler off the columns it
  // needs, granted this cycle or not. Its request has not changed while it
  // aged, so the registered column decode is used, which keeps the late
  // decode of the DMA and host window off the scheduler's path.
  logic [NCLIENTS-1:0][NCOLS-1:0] need_q;
  logic [NCOLS-1:0]               aged_cols;

  always_ff @(posedge clk_i) begin
    need_q <= need_i;
  end

  always_comb begin
    aged_cols = '0;
    for (int x = 0; x < NCLIENTS; x++) begin
      if (aged_i[x]) begin
        aged_cols |= need_q[x];
      end
    end
  end

  // CSR LINES
  // A bank goes to the CSR line asking for it when the context engine, the
  // fixed path and the aged clients leave all four of its columns free.
  logic [NCOLS-1:0] csr_cols;
  logic [NCOLS-1:0] taken_csr_lines;

  always_comb begin
    csr_cols = '0;
    for (int b = 0; b < VM_BANKS; b++) begin
      csr_grant_o[b] = csr_want_i[b] && !ctx_use_i
                       && ((taken_fixed | aged_cols) & (NCOLS'({VM_COLS{1'b1}}) << (b * VM_COLS))) == '0;
      if (csr_grant_o[b]) begin
        csr_cols[b*VM_COLS +: VM_COLS] = '1;
      end
    end
  end

  assign taken_csr_lines = taken_aged | csr_cols;
  assign sched_block_o   = taken_fixed | aged_cols | csr_cols | sched_held | {NCOLS{ctx_use_i}};

  // SCHEDULER
  logic [NCOLS-1:0] taken_csr;

  assign taken_csr = taken_csr_lines | sched_use_i;

  // CLIENTS IN ARRIVAL ORDER

  always_comb begin
    for (int x = 0; x < NCLIENTS; x++) begin
      logic win;
      win = ready[x] && !aged_i[x] && (need_i[x] & taken_csr) == '0;
      for (int y = 0; y < NCLIENTS; y++) begin
        if (y != x && ready[y] && !aged_i[y] && (need_i[x] & need_i[y]) != '0
            && (need_i[y] & taken_csr) == '0 && first(y, x, wait_i)) begin
          win = 1'b0;
        end
      end
      grant_o[x] = win || grant_aged[x];
    end
  end

  // COLUMN MUXES
  // The arbiter keeps the owners of a column apart, so a granted client is
  // selected last, after the sources that are known early.
  always_comb begin
    for (int k = 0; k < NCOLS; k++) begin
      logic                client_hit;
      logic                client_we;
      logic [VM_ROW_W-1:0] client_row;
      logic [VM_COL_W-1:0] client_wdata;
      logic [1:0]          client_merge;

      ram_ce_o[k]    = 1'b0;
      ram_we_o[k]    = 1'b0;
      ram_addr_o[k]  = '0;
      ram_wdata_o[k] = '0;
      ram_merge_o[k] = '0;

      if (csr_grant_o[k / VM_COLS]) begin
        ram_ce_o[k]    = 1'b1;
        ram_addr_o[k]  = csr_row_i[k / VM_COLS];
      end

      if (sched_use_i[k]) begin
        ram_ce_o[k]    = 1'b1;
        ram_we_o[k]    = sched_we_i[k];
        ram_addr_o[k]  = sched_row_i[k];
        ram_wdata_o[k] = sched_wdata_i[k];
      end

      if (fixed_use_i[k]) begin
        ram_ce_o[k]    = 1'b1;
        ram_we_o[k]    = fixed_we_i[k];
        ram_addr_o[k]  = fixed_row_i[k];
        ram_wdata_o[k] = fixed_wdata_i[k];
      end

      // client access
      client_hit   = 1'b0;
      client_we    = 1'b0;
      client_row   = '0;
      client_wdata = '0;
      client_merge = '0;
      for (int x = NCLIENTS - 1; x >= 0; x--) begin
        if (grant_o[x] && need_i[x][k]) begin
          client_hit   = 1'b1;
          client_we    = we_i[x][k];
          client_row   = row_i[x];
          client_wdata = wdata_i[x][k];
          client_merge = merge_i[x][k];
        end
      end

      if (client_hit) begin
        ram_ce_o[k]    = 1'b1;
        ram_we_o[k]    = client_we;
        ram_addr_o[k]  = client_row;
        ram_wdata_o[k] = client_wdata;
        ram_merge_o[k] = client_merge;
      end

      // The context engine runs only while the core is drained, so the fixed
      // path is idle then and nothing else is granted.
      if (ctx_use_i) begin
        ram_ce_o[k]    = 1'b1;
        ram_we_o[k]    = ctx_we_i;
        ram_addr_o[k]  = ctx_row_i;
        ram_wdata_o[k] = ctx_wdata_i[k];
        ram_merge_o[k] = '0;
      end
    end
  end

endmodule
