// Unit testbench for pds_dma with an AXI4 memory model and a stand-in vector memory.
module tb_pds_dma;
  import pds_pkg::*;

  localparam int unsigned VM_LINES       = 1 << (VM_ADDR_W - 4);
  localparam int unsigned WATCHDOG       = 3_000_000;
  localparam int unsigned WAIT_LIMIT     = 200_000;
  localparam int unsigned RANDOM_PUSHES  = 500;
  localparam int unsigned ERROR_ROUNDS   = 12;

  logic clk;
  logic rst_n;
  logic mem_rst_n;    // reset of the AXI model and the vector-memory stand-in

  // DUT
  pds_regbus_if          regs ();
  pds_dmactl_if          ctl ();
  pds_cfg_if             cfg ();
  pds_vmport_if #(.DATA_W(128)) vm ();
  pds_irq_if             irq ();

  logic                  awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic                  arvalid, arready, rvalid, rready, rlast;
  logic [3:0]            awid, arid, bid, rid, awcache, arcache;
  logic [31:0]           awaddr, araddr;
  logic [7:0]            awlen, arlen;
  logic [2:0]            awsize, arsize, awprot, arprot;
  logic [1:0]            awburst, arburst, bresp, rresp;
  logic [127:0]          wdata, axi_rdata;
  logic [15:0]           wstrb;

  pds_dma u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .regs          (regs),
    .ctl           (ctl),
    .cfg           (cfg),
    .vm            (vm),
    .irq           (irq),
    .m_axi_awvalid (awvalid),
    .m_axi_awready (awready),
    .m_axi_awid    (awid),
    .m_axi_awaddr  (awaddr),
    .m_axi_awlen   (awlen),
    .m_axi_awsize  (awsize),
    .m_axi_awburst (awburst),
    .m_axi_awcache (awcache),
    .m_axi_awprot  (awprot),
    .m_axi_wvalid  (wvalid),
    .m_axi_wready  (wready),
    .m_axi_wdata   (wdata),
    .m_axi_wstrb   (wstrb),
    .m_axi_wlast   (wlast),
    .m_axi_bvalid  (bvalid),
    .m_axi_bready  (bready),
    .m_axi_bid     (bid),
    .m_axi_bresp   (bresp),
    .m_axi_arvalid (arvalid),
    .m_axi_arready (arready),
    .m_axi_arid    (arid),
    .m_axi_araddr  (araddr),
    .m_axi_arlen   (arlen),
    .m_axi_arsize  (arsize),
    .m_axi_arburst (arburst),
    .m_axi_arcache (arcache),
    .m_axi_arprot  (arprot),
    .m_axi_rvalid  (rvalid),
    .m_axi_rready  (rready),
    .m_axi_rid     (rid),
    .m_axi_rdata   (axi_rdata),
    .m_axi_rresp   (rresp),
    .m_axi_rlast   (rlast),
    .ctx_req_i   (ctx_req),
    .ctx_rdata_o (ctx_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  ctx_req_t ctx_req;
  ctx_row_t ctx_rdata;
  always @(posedge clk) cycle <= cycle + 1;

  // RANDOM SOURCE
  logic [31:0] rng_state;

  function automatic int unsigned draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (draw() % 100) < percent;
  endfunction

  int unsigned errors;

  // TRAFFIC SETTINGS
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct  = 100;
  int unsigned r_valid_pct  = 100;
  int unsigned b_valid_pct  = 100;
  int unsigned latency_min  = 1;
  int unsigned latency_max  = 4;
  int unsigned vm_gnt_pct   = 100;
  int unsigned vm_delay_max = 2;

  task automatic set_traffic(bit stress);
    if (stress) begin
      ar_ready_pct = 20 + draw() % 80;
      aw_ready_pct = 20 + draw() % 80;
      w_ready_pct  = 20 + draw() % 80;
      r_valid_pct  = 20 + draw() % 80;
      b_valid_pct  = 20 + draw() % 80;
      latency_min  = draw() % 10;
      latency_max  = latency_min + draw() % 60;
      vm_gnt_pct   = 10 + draw() % 90;
      vm_delay_max = draw() % 6;
    end else begin
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct  = 100;
      r_valid_pct  = 100;
      b_valid_pct  = 100;
      latency_min  = 1;
      latency_max  = 4;
      vm_gnt_pct   = 100;
      vm_delay_max = 1;
    end
  endtask

  // AXI MEMORY MODEL
  // Unwritten lines read a pattern of their address. Bursts whose start
  // address is in error_bursts answer SLVERR on every beat or on B.
  logic [127:0] axi_mem [bit [27:0]];
  bit           error_bursts [bit [31:0]];

  function automatic logic [127:0] axi_pattern(bit [27:0] line);
    return {line ^ 28'h5A5_A5A5, 4'h1, ~line, 4'h2, line * 28'd2654435, 4'h3, line + 28'd77, 4'h4};
  endfunction

  function automatic logic [127:0] axi_read_line(bit [27:0] line);
    return axi_mem.exists(line) ? axi_mem[line] : axi_pattern(line);
  endfunction

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    int unsigned len;
    int unsigned beat;
    longint      ready_at;
    bit          error;
  } burst_t;

  burst_t       read_q [4][$];
  burst_t       aw_q [$];
  burst_t       b_q [4][$];
  int unsigned  axi_outstanding;
  int unsigned  reads_out [4];
  int unsigned  writes_out [4];
  int unsigned  read_bursts;
  int unsigned  write_bursts;
  int unsigned  error_responses;
  int unsigned  r_stalls;
  bit           r_busy;
  int unsigned  r_id;
  int unsigned  bursts_after_quiesce;
  bit           quiesce_watch;
  bit           aw_quiesce_watch;
  int unsigned  aw_after_quiesce;
  logic         aw_waiting;

  function automatic void check_burst(string kind, logic [3:0] id, logic [31:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                      logic [2:0] prot);
    if (size != 3'd4 || burst != 2'b01 || cache != 4'b0011 || prot != 3'b000) begin
      errors++;
      $error("%s burst attributes size %0d burst %0d cache %0d prot %0d", kind, size, burst, cache, prot);
    end
    if (len > 8'd15 || addr[3:0] != 0 || (addr[11:0] + (32'(len) + 1) * 16) > 32'h1000 || id > 3) begin
      errors++;
      $error("%s burst id %0d addr %h len %0d breaks the burst rules", kind, id, addr, len);
    end
  endfunction

  always @(posedge clk) begin
    if (!mem_rst_n) begin
      for (int c = 0; c < 4; c++) begin
        read_q[c].delete();
        b_q[c].delete();
        reads_out[c]  = 0;
        writes_out[c] = 0;
      end
      aw_q.delete();
      axi_outstanding = 0;
      r_busy   = 1'b0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // address channels
      if (arvalid && arready) begin
        burst_t b;
        check_burst("read", arid, araddr, arlen, arsize, arburst, arcache, arprot);
        b.id       = arid;
        b.addr     = araddr;
        b.len      = arlen;
        b.beat     = 0;
        b.ready_at = cycle + latency_min + draw() % (latency_max - latency_min + 1);
        b.error    = error_bursts.exists(araddr);
        read_q[arid[1:0]].push_back(b);
        reads_out[arid[1:0]]++;
        axi_outstanding++;
        read_bursts++;
        if (reads_out[arid[1:0]] > 4) begin
          errors++;
          $error("channel %0d has %0d reads outstanding", arid, reads_out[arid[1:0]]);
        end
        if (quiesce_watch) begin
          bursts_after_quiesce++;
        end
      end
      if (awvalid && awready) begin
        burst_t b;
        check_burst("write", awid, awaddr, awlen, awsize, awburst, awcache, awprot);
        b.id    = awid;
        b.addr  = awaddr;
        b.len   = awlen;
        b.beat  = 0;
        b.error = error_bursts.exists(awaddr);
        aw_q.push_back(b);
        writes_out[awid[1:0]]++;
        axi_outstanding++;
        write_bursts++;
        if (writes_out[awid[1:0]] > 4) begin
          errors++;
          $error("channel %0d has %0d writes outstanding", awid, writes_out[awid[1:0]]);
        end
        if (quiesce_watch) begin
          bursts_after_quiesce++;
        end
      end

      // write data
      if (wvalid && wready) begin
        if (aw_q.size() == 0) begin
          errors++;
          $error("W beat before its AW");
        end else begin
          if (wstrb != '1) begin
            errors++;
            $error("partial write strobe %h", wstrb);
          end
          if (wlast != (aw_q[0].beat == aw_q[0].len)) begin
            errors++;
            $error("wlast %b on beat %0d of %0d", wlast, aw_q[0].beat, aw_q[0].len + 1);
          end
          axi_mem[28'((aw_q[0].addr >> 4) + aw_q[0].beat)] = wdata;
          aw_q[0].beat++;
          if (aw_q[0].beat > aw_q[0].len) begin
            burst_t b;
            b = aw_q.pop_front();
            b.ready_at = cycle + latency_min + draw() % (latency_max - latency_min + 1);
            b_q[b.id[1:0]].push_back(b);
          end
        end
      end

      // read data, interleaved between IDs beat by beat
      if (rvalid && rready) begin
        r_busy = 1'b0;
        read_q[r_id][0].beat++;
        if (read_q[r_id][0].beat > read_q[r_id][0].len) begin
          void'(read_q[r_id].pop_front());
          reads_out[r_id]--;
          axi_outstanding--;
        end
      end else if (rvalid) begin
        r_stalls++;
      end
      if (!r_busy) begin
        int unsigned start;
        rvalid <= 1'b0;
        start = draw() % 4;
        if (chance(r_valid_pct)) begin
          for (int n = 0; n < 4; n++) begin
            int unsigned c;
            c = (start + n) % 4;
            if (!r_busy && read_q[c].size() > 0 && read_q[c][0].ready_at <= cycle) begin
              r_busy = 1'b1;
              r_id   = c;
              rvalid <= 1'b1;
              rid    <= 4'(c);
              axi_rdata <= axi_read_line(28'((read_q[c][0].addr >> 4) + read_q[c][0].beat));
              rresp  <= read_q[c][0].error ? 2'b10 : 2'b00;
              rlast  <= (read_q[c][0].beat == read_q[c][0].len);
              if (read_q[c][0].error) begin
                error_responses++;
              end
            end
          end
        end
      end

      // write responses
      if (bvalid && bready) begin
        void'(b_q[bid[1:0]].pop_front());
        writes_out[bid[1:0]]--;
        axi_outstanding--;
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        bit sent;
        sent = 1'b0;
        bvalid <= 1'b0;
        if (chance(b_valid_pct)) begin
          for (int c = 0; c < 4; c++) begin
            if (!sent && b_q[c].size() > 0 && b_q[c][0].ready_at <= cycle) begin
              sent = 1'b1;
              bvalid <= 1'b1;
              bid    <= 4'(c);
              bresp  <= b_q[c][0].error ? 2'b10 : 2'b00;
              if (b_q[c][0].error) begin
                error_responses++;
              end
            end
          end
        end
      end

      arready <= chance(ar_ready_pct);
      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct);
    end
  end

  // AW PRESENTED UNDER QUIESCE
  // An AW that was already waiting in the cycle before is not a new burst.
  always @(posedge clk) begin
    if (rst_n && aw_quiesce_watch && awvalid && !aw_waiting) begin
      aw_after_quiesce++;
      errors++;
      $error("AW at %h presented while quiesced", awaddr);
    end
    aw_waiting <= rst_n && awvalid && !awready;
  end

  // VECTOR-MEMORY STAND-IN
  // Read data comes back with rvalid VM_READ_CYCLES or more after the grant.
  localparam int unsigned VM_READ_CYCLES = 2;

  logic [127:0] vm_mem [VM_LINES];
  logic         vm_gnt_en;
  typedef struct {
    logic [127:0] data;
    longint       ready_at;
  } vm_read_t;
  vm_read_t     vm_reads [$];
  longint       vm_last_ready;

  assign vm.gnt = vm.req && vm_gnt_en;

  // The stand-in is not reset with the DMA: a vector memory keeps taking
  // requests while the core is in reset, so a request granted in a reset
  // cycle is written and flagged.
  int unsigned  vm_reset_grants;

  always @(posedge clk) begin
    if (vm.req && vm.gnt) begin
      if (!rst_n) begin
        vm_reset_grants++;
        errors++;
        $error("vector-memory %s at %h granted in a reset cycle", vm.we ? "write" : "read", vm.addr);
      end
      if (vm.addr[3:0] != 0 || vm.wstrb != '1) begin
        errors++;
        $error("vector-memory access at %h strobe %h", vm.addr, vm.wstrb);
      end
      if (vm.we) begin
        vm_mem[vm.addr[VM_ADDR_W-1:4]] = vm.wdata;
      end else if (mem_rst_n) begin
        vm_read_t r;
        r.data = vm_mem[vm.addr[VM_ADDR_W-1:4]];
        r.ready_at = cycle + VM_READ_CYCLES - 1 + draw() % (vm_delay_max + 1);
        if (r.ready_at < vm_last_ready) begin
          r.ready_at = vm_last_ready;
        end
        vm_last_ready = r.ready_at;
        vm_reads.push_back(r);
      end
    end
    if (!mem_rst_n) begin
      vm_reads.delete();
      vm.rvalid     <= 1'b0;
      vm_last_ready = 0;
    end else begin
      vm.rvalid <= 1'b0;
      if (vm_reads.size() > 0 && vm_reads[0].ready_at <= cycle) begin
        vm.rvalid <= 1'b1;
        vm.rdata  <= vm_reads[0].data;
        void'(vm_reads.pop_front());
      end
    end
    vm_gnt_en <= chance(vm_gnt_pct);
  end

  // RESET VALUES OF THE MASTER
  always @(posedge clk) begin
    if (!rst_n && (arvalid || awvalid || wvalid)) begin
      errors++;
      $error("master valid while in reset");
    end
  end

  // DESCRIPTOR BOOKKEEPING
  typedef struct {
    int          channel;
    bit          kernel;
    logic [31:0] field [7];
    int unsigned order;
    bit          inject;       // carries an error burst
    bit          fails;        // finishes with error
    bit          started;
    bit          done;
    longint      done_cycle;
    int unsigned row;
    int unsigned offset;
  } desc_t;

  localparam int F_AXI = 0, F_VM = 1, F_LEN = 2, F_ROWS = 3, F_APITCH = 4, F_VPITCH = 5, F_FLAGS = 6;

  desc_t        descs [$];
  int           queue [4][$];
  bit           model_stopped [4];
  int unsigned  accept_order;
  logic [127:0] ref_vm [VM_LINES];
  logic [127:0] ref_axi [bit [27:0]];
  bit           vm_dont_care [bit [13:0]];
  bit           axi_dont_care [bit [27:0]];
  logic [127:0] vm_either [bit [13:0]];    // new value of a line that may hold either
  logic [127:0] axi_either [bit [27:0]];
  int unsigned  finished;
  int unsigned  failed;
  int unsigned  fences_checked;
  int unsigned  result_count [5];

  // Every refused push, by the host or by dma.go, pulses refused on its own channel.
  int unsigned  refused_expected [4];
  int unsigned  refused_seen [4];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < 4; c++) begin
        if (irq.refused[c]) refused_seen[c]++;
      end
    end
  end

  function automatic logic [127:0] ref_axi_line(bit [27:0] line);
    return ref_axi.exists(line) ? ref_axi[line] : axi_pattern(line);
  endfunction

  function automatic logic [VM_ADDR_W:0] window_end(desc_t d);
    return (VM_ADDR_W+1)'(d.field[F_VM][VM_ADDR_W-1:0]
                          + (d.field[F_ROWS][15:0] - 1) * d.field[F_VPITCH][15:0]
                          + d.field[F_LEN][15:0]);
  endfunction

  // Copy a finished descriptor in the reference memories, or mark what a
  // failed one may have written as unknown.
  function automatic void model_copy(desc_t d, bit unknown);
    for (int unsigned r = 0; r < d.field[F_ROWS]; r++) begin
      for (int unsigned b = 0; b < d.field[F_LEN] / 16; b++) begin
        bit [27:0] axi_line;
        bit [13:0] vm_line;
        axi_line = 28'(((d.field[F_AXI] + r * d.field[F_APITCH]) >> 4) + b);
        vm_line  = 14'(((d.field[F_VM] + r * d.field[F_VPITCH]) >> 4) + b);
        // unknown source data makes the destination unknown too
        if (d.field[F_FLAGS][0]) begin
          if (unknown || vm_dont_care.exists(vm_line)) begin
            axi_dont_care[axi_line] = 1'b1;
          end else begin
            ref_axi[axi_line] = ref_vm[vm_line];
            axi_dont_care.delete(axi_line);
          end
        end else begin
          if (unknown || axi_dont_care.exists(axi_line)) begin
            vm_dont_care[vm_line] = 1'b1;
          end else begin
            ref_vm[vm_line] = ref_axi_line(axi_line);
            vm_dont_care.delete(vm_line);
          end
        end
      end
    end
  endfunction

  // A descriptor cut off by a reset leaves every destination line either as
  // it was or copied, because each beat is written whole.
  function automatic void model_abort(desc_t d);
    for (int unsigned r = 0; r < d.field[F_ROWS]; r++) begin
      for (int unsigned b = 0; b < d.field[F_LEN] / 16; b++) begin
        bit [27:0] axi_line;
        bit [13:0] vm_line;
        axi_line = 28'(((d.field[F_AXI] + r * d.field[F_APITCH]) >> 4) + b);
        vm_line  = 14'(((d.field[F_VM] + r * d.field[F_VPITCH]) >> 4) + b);
        if (d.field[F_FLAGS][0]) begin
          if (vm_dont_care.exists(vm_line) || vm_either.exists(vm_line) || axi_either.exists(axi_line)) begin
            axi_dont_care[axi_line] = 1'b1;
            axi_either.delete(axi_line);
          end else if (!axi_dont_care.exists(axi_line)) begin
            axi_either[axi_line] = ref_vm[vm_line];
          end
        end else begin
          if (axi_dont_care.exists(axi_line) || axi_either.exists(axi_line) || vm_either.exists(vm_line)) begin
            vm_dont_care[vm_line] = 1'b1;
            vm_either.delete(vm_line);
          end else if (!vm_dont_care.exists(vm_line)) begin
            vm_either[vm_line] = ref_axi_line(axi_line);
          end
        end
      end
    end
  endfunction

  function automatic int predict(int channel, logic [31:0] field [7]);
    desc_t       d;
    logic [33:0] end_full;
    d.field = field;
    end_full = 34'(field[F_VM][VM_ADDR_W-1:0]) + 34'(field[F_LEN][15:0])
               + 34'((field[F_ROWS][15:0] - 16'd1)) * 34'(field[F_VPITCH][15:0]);
    if (model_stopped[channel]) return DMA_CHAN_ERR;
    if (field[F_AXI][3:0] != 0 || field[F_VM][3:0] != 0 || field[F_LEN][3:0] != 0
        || field[F_APITCH][3:0] != 0 || field[F_VPITCH][3:0] != 0
        || field[F_LEN][15:0] == 0 || field[F_ROWS][15:0] == 0
        || field[F_VM][31:VM_ADDR_W] != 0 || field[F_LEN][31:16] != 0 || field[F_ROWS][31:16] != 0
        || field[F_APITCH][31:16] != 0 || field[F_VPITCH][31:16] != 0
        || end_full > 34'h4_0000) return DMA_ALIGN;
    if (queue[channel].size() >= 2) return DMA_QFULL;
    if (end_full > 34'h3_C000) return DMA_OVERLAP;
    for (int c = 0; c < 4; c++) begin
      if (c != channel) begin
        for (int n = 0; n < queue[c].size(); n++) begin
          desc_t o;
          o = descs[queue[c][n]];
          if (34'(field[F_VM][VM_ADDR_W-1:0]) < 34'(window_end(o))
              && 34'(o.field[F_VM][VM_ADDR_W-1:0]) < end_full) return DMA_OVERLAP;
        end
      end
    end
    return DMA_OK;
  endfunction

  function automatic int accept(int channel, bit kernel, logic [31:0] field [7], bit inject);
    desc_t d;
    d.channel = channel;
    d.kernel  = kernel;
    d.field   = field;
    d.order   = accept_order++;
    d.inject  = inject;
    d.fails   = 1'b0;
    d.started = 1'b0;
    d.done    = 1'b0;
    d.row     = 0;
    d.offset  = 0;
    descs.push_back(d);
    queue[channel].push_back(descs.size() - 1);
    return descs.size() - 1;
  endfunction

  // Bursts of a descriptor must walk its rows in order, and a fence must see
  // every descriptor accepted before it finished.
  function automatic void burst_seen(logic [3:0] id, logic [31:0] addr, logic [7:0] len, bit write);
    int idx;
    logic [31:0] expected;
    if (queue[id[1:0]].size() == 0) begin
      errors++;
      $error("burst on channel %0d with no descriptor", id);
      return;
    end
    idx = queue[id[1:0]][0];
    if (!descs[idx].started) begin
      descs[idx].started = 1'b1;
      if (descs[idx].field[F_FLAGS][1]) begin
        fences_checked++;
        foreach (descs[j]) begin
          if (descs[j].order < descs[idx].order && !descs[j].done) begin
            errors++;
            $error("fence on channel %0d started before descriptor %0d finished", id, j);
          end
        end
      end
    end
    if (write != descs[idx].field[F_FLAGS][0]) begin
      errors++;
      $error("channel %0d burst direction wrong", id);
    end
    expected = descs[idx].field[F_AXI] + descs[idx].row * descs[idx].field[F_APITCH] + descs[idx].offset;
    if (addr != expected || descs[idx].row >= descs[idx].field[F_ROWS]) begin
      errors++;
      $error("channel %0d burst at %h, expected %h (row %0d)", id, addr, expected, descs[idx].row);
      return;
    end
    descs[idx].offset += (32'(len) + 1) * 16;
    if (descs[idx].offset > descs[idx].field[F_LEN]) begin
      errors++;
      $error("channel %0d burst runs past its row", id);
    end else if (descs[idx].offset == descs[idx].field[F_LEN]) begin
      descs[idx].offset = 0;
      descs[idx].row++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) burst_seen(arid, araddr, arlen, 1'b0);
      if (awvalid && awready) burst_seen(awid, awaddr, awlen, 1'b1);
      for (int c = 0; c < 4; c++) begin
        if (irq.done[c]) begin
          if (queue[c].size() == 0) begin
            errors++;
            $error("done on channel %0d with nothing queued", c);
          end else begin
            int idx;
            idx = queue[c].pop_front();
            descs[idx].done = 1'b1;
            descs[idx].done_cycle = cycle;
            finished++;
            if (descs[idx].inject) begin
              descs[idx].fails = 1'b1;
              for (int n = 0; n < queue[c].size(); n++) descs[queue[c][n]].fails = 1'b1;
            end
            if (descs[idx].fails) begin
              // a descriptor that never ran leaves its destination as it was
              failed++;
              if (descs[idx].started) begin
                model_copy(descs[idx], 1'b1);
              end
            end else begin
              if (descs[idx].row != descs[idx].field[F_ROWS]) begin
                errors++;
                $error("channel %0d finished after %0d of %0d rows", c, descs[idx].row,
                       descs[idx].field[F_ROWS]);
              end
              model_copy(descs[idx], 1'b0);
            end
          end
        end
      end
    end
  end

  // HOST AND KERNEL DRIVERS
  // Every driver starts one time unit after a rising edge.
  task automatic reg_access(bit write, logic [9:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    regs.req   = 1'b1;
    regs.we    = write;
    regs.addr  = addr;
    regs.wdata = wdata;
    @(posedge clk);
    #1;
    regs.req = 1'b0;
    if (regs.ack !== 1'b1) begin
      errors++;
      $error("no ack one cycle after the request to %h", addr);
    end
    rdata = regs.rdata;
    err   = regs.err;
    @(posedge clk);
    #1;
  endtask

  task automatic reg_write(logic [9:0] addr, logic [31:0] wdata, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    reg_access(1'b1, addr, wdata, rdata, err);
    if (err != expect_err) begin
      errors++;
      $error("write to %h: err %b, expected %b", addr, err, expect_err);
    end
  endtask

  task automatic reg_read(logic [9:0] addr, output logic [31:0] rdata);
    bit err;
    reg_access(1'b0, addr, '0, rdata, err);
    if (err) begin
      errors++;
      $error("read of %h answered err", addr);
    end
  endtask

  function automatic logic [9:0] chan_reg(int channel, int offset);
    return 10'(channel * 'h40 + offset);
  endfunction

  // Host push: stage, push, and check the result against the model.
  task automatic host_push(int channel, logic [31:0] field [7], bit inject = 1'b0,
                           output int code);
    logic [31:0] rdata;
    bit          err;
    int          expected;
    for (int f = 0; f < 7; f++) begin
      reg_write(chan_reg(channel, 4 * f), field[f]);
    end
    regs.req   = 1'b1;
    regs.we    = 1'b1;
    regs.addr  = chan_reg(channel, 'h1C);
    regs.wdata = '0;
    @(posedge clk);
    #1;
    regs.req = 1'b0;
    expected = predict(channel, field);
    err = regs.err;
    if (regs.ack !== 1'b1 || err != (expected != DMA_OK)) begin
      errors++;
      $error("host push on channel %0d: ack %b err %b, model result %0d", channel, regs.ack, err, expected);
    end
    if (regs.mapped !== 1'b1) begin
      errors++;
      $error("host push on channel %0d: err answered as an unmapped offset", channel);
    end
    if (expected == DMA_OK) begin
      void'(accept(channel, 1'b0, field, inject));
    end
    @(posedge clk);
    #1;
    reg_read(chan_reg(channel, 'h20), rdata);
    code = int'(rdata[6:4]);
    if (code != expected) begin
      errors++;
      $error("host push on channel %0d: STATUS result %0d, model %0d", channel, code, expected);
    end
    result_count[expected]++;
    if (expected != DMA_OK) refused_expected[channel]++;
  endtask

  task automatic kernel_stage(logic [31:0] field [7]);
    for (int f = 0; f < 7; f++) begin
      cfg.wr_en    = 1'b1;
      cfg.wr_group = CFG_GRP_DMA;
      cfg.wr_field = 5'(f);
      cfg.wr_data  = field[f];
      @(posedge clk);
      #1;
      cfg.wr_en = 1'b0;
    end
    for (int f = 0; f < 7; f++) begin
      cfg.rd_group = CFG_GRP_DMA;
      cfg.rd_field = 5'(f);
      #1;
      if (cfg.rd_data !== field[f]) begin
        errors++;
        $error("staged kernel field %0d reads %h, wrote %h", f, cfg.rd_data, field[f]);
      end
    end
  endtask

  // dma.go: the result must come exactly two cycles later.
  task automatic kernel_go(int channel, logic [31:0] field [7], output int code);
    int expected;
    ctl.go         = 1'b1;
    ctl.go_channel = 2'(channel);
    @(posedge clk);
    #1;
    ctl.go = 1'b0;
    if (ctl.result_valid !== 1'b0) begin
      errors++;
      $error("dma.go result one cycle early");
    end
    @(posedge clk);
    #1;
    expected = predict(channel, field);
    code = int'(ctl.result);
    if (ctl.result_valid !== 1'b1 || code != expected) begin
      errors++;
      $error("dma.go on channel %0d: valid %b result %0d, model %0d", channel, ctl.result_valid,
             code, expected);
    end
    if (expected == DMA_OK) begin
      void'(accept(channel, 1'b1, field, 1'b0));
    end
    result_count[expected]++;
    if (expected != DMA_OK) refused_expected[channel]++;
    @(posedge clk);
    #1;
    if (ctl.result_valid !== 1'b0) begin
      errors++;
      $error("dma.go result held past its cycle");
    end
  endtask

  task automatic kernel_push(int channel, logic [31:0] field [7], output int code);
    kernel_stage(field);
    kernel_go(channel, field, code);
  endtask

  function automatic void make_desc(output logic [31:0] field [7], input logic [31:0] axi_addr,
                                    input logic [31:0] vm_addr, input int unsigned row_len,
                                    input int unsigned rows, input int unsigned axi_pitch,
                                    input int unsigned vm_pitch, input bit to_axi, input bit fence);
    field[F_AXI]    = axi_addr;
    field[F_VM]     = vm_addr;
    field[F_LEN]    = row_len;
    field[F_ROWS]   = rows;
    field[F_APITCH] = axi_pitch;
    field[F_VPITCH] = vm_pitch;
    field[F_FLAGS]  = {30'd0, fence, to_axi};
  endfunction

  task automatic wait_channel(int channel);
    int unsigned n;
    n = 0;
    while (queue[channel].size() != 0 || ctl.busy[channel]) begin
      @(posedge clk);
      #1;
      if (++n > WAIT_LIMIT) begin
        errors++;
        $error("channel %0d never drained", channel);
        return;
      end
    end
  endtask

  task automatic wait_all();
    for (int c = 0; c < 4; c++) wait_channel(c);
    for (int unsigned n = 0; axi_outstanding != 0; n++) begin
      @(posedge clk);
      #1;
      if (n > WAIT_LIMIT) begin
        errors++;
        $error("AXI model never drained");
        return;
      end
    end
  endtask

  task automatic check_memories(string phase);
    int unsigned bad;
    int unsigned either;
    bad    = 0;
    either = 0;
    for (int unsigned line = 0; line < VM_LINES; line++) begin
      if (vm_either.exists(14'(line))) begin
        if (vm_mem[line] === vm_either[14'(line)]) begin
          ref_vm[line] = vm_mem[line];
          either++;
        end else if (vm_mem[line] !== ref_vm[line]) begin
          if (bad < 5) $error("%s: vector memory line %h is %h, model %h or %h", phase, line, vm_mem[line],
                              ref_vm[line], vm_either[14'(line)]);
          bad++;
        end
      end else if (!vm_dont_care.exists(14'(line)) && vm_mem[line] !== ref_vm[line]) begin
        if (bad < 5) $error("%s: vector memory line %h is %h, model %h", phase, line, vm_mem[line], ref_vm[line]);
        bad++;
      end
    end
    foreach (axi_either[line]) begin
      if (axi_read_line(line) === axi_either[line]) begin
        ref_axi[line] = axi_either[line];
        either++;
      end else if (axi_read_line(line) !== ref_axi_line(line)) begin
        if (bad < 10) $error("%s: AXI line %h is %h, model %h or %h", phase, line, axi_read_line(line),
                             ref_axi_line(line), axi_either[line]);
        bad++;
      end
    end
    foreach (axi_mem[line]) begin
      if (!axi_dont_care.exists(line) && !axi_either.exists(line) && axi_mem[line] !== ref_axi_line(line)) begin
        if (bad < 10) $error("%s: AXI line %h is %h, model %h", phase, line, axi_mem[line], ref_axi_line(line));
        bad++;
      end
    end
    foreach (ref_axi[line]) begin
      if (!axi_dont_care.exists(line) && !axi_either.exists(line) && axi_read_line(line) !== ref_axi[line]) begin
        if (bad < 15) $error("%s: AXI line %h not written", phase, line);
        bad++;
      end
    end
    vm_either.delete();
    axi_either.delete();
    errors += bad;
    $display("%s: memories compared, %0d mismatches, %0d cut-off lines copied", phase, bad, either);
  endtask

  task automatic do_reset(bit with_memory);
    rst_n = 1'b0;
    if (with_memory) mem_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n     = 1'b1;
    mem_rst_n = 1'b1;
    for (int c = 0; c < 4; c++) begin
      for (int n = 0; n < queue[c].size(); n++) begin
        descs[queue[c][n]].done = 1'b1;
        model_copy(descs[queue[c][n]], 1'b1);
      end
      queue[c].delete();
      model_stopped[c] = 1'b0;
    end
  endtask

  // SCENARIOS
  logic [31:0] d1 [7];
  logic [31:0] d2 [7];
  logic [31:0] d3 [7];
  logic [31:0] rdata;
  int          code;

  task automatic basic_transfers();
    // 1D both ways, 2D with pitches, 4 KiB crossings, long rows
    make_desc(d1, 32'h0001_0000, 32'h0000_1000, 64, 1, 0, 0, 1'b0, 1'b0);
    host_push(0, d1, 1'b0, code);
    make_desc(d1, 32'h0002_0000, 32'h0000_2000, 256, 1, 0, 0, 1'b1, 1'b0);
    host_push(1, d1, 1'b0, code);
    make_desc(d1, 32'h0003_0F80, 32'h0000_3000, 512, 4, 4096, 1024, 1'b0, 1'b0);
    host_push(2, d1, 1'b0, code);
    make_desc(d1, 32'h0004_0FF0, 32'h0000_8000, 4112, 2, 8192, 8192, 1'b1, 1'b0);
    host_push(3, d1, 1'b0, code);
    make_desc(d1, 32'h0005_0000, 32'h0000_C000, 48, 5, 16, 64, 1'b0, 1'b0);
    kernel_push(0, d1, code);
    wait_all();
    check_memories("basic transfers");
  endtask

  task automatic refusals();
    // format, context area, end of memory, then a full queue
    make_desc(d1, 32'h0006_0008, 32'h0000_4000, 64, 1, 0, 0, 1'b0, 1'b0);
    host_push(0, d1, 1'b0, code);
    make_desc(d1, 32'h0006_0000, 32'h0000_4004, 64, 1, 0, 0, 1'b0, 1'b0);
    kernel_push(1, d1, code);
    make_desc(d1, 32'h0006_0000, 32'h0000_4000, 0, 1, 0, 0, 1'b0, 1'b0);
    host_push(2, d1, 1'b0, code);
    make_desc(d1, 32'h0006_0000, 32'h0000_4000, 64, 0, 0, 0, 1'b0, 1'b0);
    kernel_push(3, d1, code);
    make_desc(d1, 32'h0006_0000, 32'h0000_4000, 64, 2, 0, 24, 1'b0, 1'b0);
    host_push(0, d1, 1'b0, code);
    make_desc(d1, 32'h0006_0000, 32'h0003_BFC0, 128, 1, 0, 0, 1'b0, 1'b0);
    host_push(1, d1, 1'b0, code);
    make_desc(d1, 32'h0006_0000, 32'h0003_F000, 64, 1, 0, 0, 1'b1, 1'b0);
    kernel_push(2, d1, code);
    make_desc(d1, 32'h0006_0000, 32'h0003_0000, 4096, 32, 4096, 4096, 1'b0, 1'b0);
    host_push(3, d1, 1'b0, code);
    make_desc(d1, 32'h0006_0000, 32'h0000_4000, 64, 1, 0, 0, 1'b0, 1'b0);
    d1[F_LEN] = d1[F_LEN] | 32'h0001_0000;
    host_push(0, d1, 1'b0, code);

    // queue full: slow the memory so the first one is still running
    latency_min = 200;
    latency_max = 200;
    make_desc(d1, 32'h0007_0000, 32'h0000_5000, 256, 4, 256, 256, 1'b0, 1'b0);
    host_push(0, d1, 1'b0, code);
    make_desc(d1, 32'h0007_1000, 32'h0000_6000, 256, 1, 0, 0, 1'b0, 1'b0);
    kernel_push(0, d1, code);
    make_desc(d1, 32'h0007_2000, 32'h0000_7000, 256, 1, 0, 0, 1'b0, 1'b0);
    host_push(0, d1, 1'b0, code);
    kernel_push(0, d1, code);
    set_traffic(1'b0);
    wait_all();
    check_memories("refusals");
  endtask

  // (a) D1 runs on W1 with D2 queued for W2, D3 for W2 on another channel is refused.
  task automatic case_overlap();
    int i2;
    latency_min = 100;
    latency_max = 150;
    make_desc(d1, 32'h0010_0000, 32'h0001_0000, 1024, 4, 1024, 1024, 1'b0, 1'b0);
    host_push(0, d1, 1'b0, code);
    make_desc(d2, 32'h0011_0000, 32'h0001_8000, 1024, 2, 1024, 1024, 1'b0, 1'b0);
    host_push(0, d2, 1'b0, code);
    i2 = queue[0][1];
    make_desc(d3, 32'h0012_0000, 32'h0001_8400, 256, 1, 0, 0, 1'b0, 1'b0);
    host_push(1, d3, 1'b0, code);
    if (code != DMA_OVERLAP) begin
      errors++;
      $error("(a) D3 result %0d, expected overlap", code);
    end
    kernel_push(1, d3, code);
    if (code != DMA_OVERLAP) begin
      errors++;
      $error("(a) kernel D3 result %0d, expected overlap", code);
    end
    set_traffic(1'b0);
    wait_all();
    if (!descs[i2].done || descs[i2].fails) begin
      errors++;
      $error("(a) D2 did not finish cleanly");
    end
    check_memories("(a) overlap");
  endtask

  // Kernel and host push to one channel in one cycle, kernel first.
  task automatic case_same_cycle();
    logic [31:0] kd [7];
    logic [31:0] hd [7];
    int          expected_kernel;
    int          expected_host;
    bit          err;
    latency_min = 100;
    latency_max = 100;
    make_desc(d1, 32'h0013_0000, 32'h0002_0000, 512, 2, 512, 512, 1'b0, 1'b0);
    host_push(2, d1, 1'b0, code);
    for (int round = 0; round < 2; round++) begin
      make_desc(kd, 32'h0014_0000, 32'h0002_4000, 256, 1, 0, 0, 1'b0, 1'b0);
      make_desc(hd, 32'h0015_0000, (round == 0) ? 32'h0002_8000 : 32'h0002_4080, 256, 1, 0, 0, 1'b0, 1'b0);
      kernel_stage(kd);
      for (int f = 0; f < 7; f++) reg_write(chan_reg(round == 0 ? 2 : 3, 4 * f), hd[f]);
      // go in cycle g, the host request in g + 1: both are decided in g + 2
      ctl.go         = 1'b1;
      ctl.go_channel = 2'd2;
      @(posedge clk);
      #1;
      ctl.go     = 1'b0;
      regs.req   = 1'b1;
      regs.we    = 1'b1;
      regs.addr  = chan_reg(round == 0 ? 2 : 3, 'h1C);
      regs.wdata = '0;
      @(posedge clk);
      #1;
      regs.req = 1'b0;
      expected_kernel = predict(2, kd);
      if (expected_kernel == DMA_OK) void'(accept(2, 1'b1, kd, 1'b0));
      expected_host = predict(round == 0 ? 2 : 3, hd);
      if (expected_host == DMA_OK) void'(accept(round == 0 ? 2 : 3, 1'b0, hd, 1'b0));
      err = regs.err;
      if (ctl.result_valid !== 1'b1 || int'(ctl.result) != expected_kernel || expected_kernel != DMA_OK
          || err != (expected_host != DMA_OK)
          || expected_host != ((round == 0) ? DMA_QFULL : DMA_OVERLAP)) begin
        errors++;
        $error("same-cycle push round %0d: kernel %0d (model %0d), host err %b (model %0d)", round,
               ctl.result, expected_kernel, err, expected_host);
      end
      result_count[expected_kernel]++;
      result_count[expected_host]++;
      if (expected_kernel != DMA_OK) refused_expected[2]++;
      if (expected_host != DMA_OK) refused_expected[round == 0 ? 2 : 3]++;
      @(posedge clk);
      #1;
      wait_channel(2);
      latency_min = 100;
      latency_max = 100;
      make_desc(d1, 32'h0013_0000, 32'h0002_0000, 512, 2, 512, 512, 1'b0, 1'b0);
      if (round == 0) host_push(2, d1, 1'b0, code);
    end
    set_traffic(1'b0);
    wait_all();
    check_memories("same-cycle pushes");
  endtask

  // A fence on one channel waits for a slow descriptor of another.
  task automatic case_fence();
    int f;
    latency_min = 60;
    latency_max = 90;
    make_desc(d1, 32'h0016_0000, 32'h0002_C000, 2048, 2, 2048, 2048, 1'b0, 1'b0);
    host_push(0, d1, 1'b0, code);
    make_desc(d2, 32'h0017_0000, 32'h0003_0000, 256, 1, 0, 0, 1'b1, 1'b1);
    kernel_push(1, d2, code);
    f = descs.size() - 1;
    make_desc(d3, 32'h0018_0000, 32'h0003_1000, 256, 1, 0, 0, 1'b0, 1'b0);
    host_push(2, d3, 1'b0, code);
    set_traffic(1'b0);
    wait_all();
    if (!descs[f].started || descs[f].done_cycle <= descs[queue_done_index(0)].done_cycle) begin
      errors++;
      $error("fence finished before the descriptor it waits for");
    end
    check_memories("fence");
  endtask

  function automatic int queue_done_index(int channel);
    for (int n = descs.size() - 1; n >= 0; n--) begin
      if (descs[n].channel == channel) return n;
    end
    return 0;
  endfunction

  // Error rounds. Round 0 is case (b): a read whose third burst fails.
  task automatic case_errors();
    for (int round = 0; round < ERROR_ROUNDS; round++) begin
      int          channel;
      int          fail_index;
      int          next_index;
      int          fence_index;
      int unsigned burst;
      bit          to_axi;
      logic [31:0] bad_addr;
      channel = (round == 0) ? 0 : int'(draw() % 4);
      to_axi  = (round == 0) ? 1'b0 : draw() % 2 == 1;
      set_traffic(round != 0);
      latency_min = 30;
      latency_max = 60;
      // eight bursts of 256 bytes, one of which fails
      burst    = (round == 0) ? 2 : draw() % 8;
      make_desc(d1, 32'h0020_0000 + round * 32'h1_0000, 32'h0000_0000 + channel * 32'h4000,
                1024, 2, 4096, 1024, to_axi, 1'b0);
      bad_addr = d1[F_AXI] + (burst / 4) * 4096 + (burst % 4) * 256;
      error_bursts[bad_addr] = 1'b1;
      host_push(channel, d1, 1'b1, code);
      fail_index = descs.size() - 1;
      make_desc(d2, 32'h0030_0000 + round * 32'h1_0000, 32'h0000_2000 + channel * 32'h4000,
                512, 1, 0, 0, !to_axi, 1'b0);
      kernel_push(channel, d2, code);
      next_index = descs.size() - 1;
      // a fence on another channel waits for both
      make_desc(d3, 32'h0040_0000 + round * 32'h1_0000, 32'h0002_0000 + ((channel + 1) % 4) * 32'h1000,
                256, 1, 0, 0, 1'b0, 1'b1);
      host_push((channel + 1) % 4, d3, 1'b0, code);
      fence_index = descs.size() - 1;

      wait_channel(channel);
      model_stopped[channel] = 1'b1;
      reg_read(chan_reg(channel, 'h20), rdata);
      if (rdata[3] !== 1'b1 || ctl.error[channel] !== 1'b1 || ctl.busy[channel] !== 1'b0) begin
        errors++;
        $error("error round %0d: STATUS %h, dmactl error %b busy %b", round, rdata,
               ctl.error[channel], ctl.busy[channel]);
      end
      reg_read(chan_reg(channel, 'h24), rdata);
      if (rdata !== bad_addr) begin
        errors++;
        $error("error round %0d: ERR_ADDR %h, failing burst at %h", round, rdata, bad_addr);
      end
      if (!descs[fail_index].fails || !descs[next_index].fails || descs[next_index].started) begin
        errors++;
        $error("error round %0d: failing descriptor and the one behind it did not both finish with error",
               round);
      end
      // refused while stopped, and the error stays until cleared
      make_desc(d1, 32'h0050_0000, 32'h0003_8000, 256, 1, 0, 0, 1'b0, 1'b0);
      host_push(channel, d1, 1'b0, code);
      kernel_push(channel, d1, code);
      repeat (20) @(posedge clk);
      #1;
      if (ctl.error[channel] !== 1'b1) begin
        errors++;
        $error("error round %0d: error dropped before the clear", round);
      end
      reg_write(chan_reg(channel, 'h20), 32'h8);
      model_stopped[channel] = 1'b0;
      #1;
      if (ctl.error[channel] !== 1'b0) begin
        errors++;
        $error("error round %0d: error still set after the clear", round);
      end
      error_bursts.delete(bad_addr);
      host_push(channel, d1, 1'b0, code);
      wait_all();
      if (!descs[fence_index].done || descs[fence_index].fails) begin
        errors++;
        $error("error round %0d: fence behind the failed descriptor did not finish", round);
      end
    end
    set_traffic(1'b0);
    check_memories("error responses");
  endtask

  // Random descriptors on all channels, some overlapping, some fenced.
  task automatic random_traffic();
    int unsigned pushed;
    pushed = 0;
    while (pushed < RANDOM_PUSHES) begin
      int          channel;
      logic [31:0] field [7];
      int unsigned row_len;
      int unsigned rows;
      int unsigned region;
      if (pushed % 40 == 0) set_traffic(1'b1);
      channel = int'(draw() % 4);
      // mostly wait for room rather than collect queue-full refusals
      if (queue[channel].size() >= 2 && chance(90)) begin
        repeat (1 + draw() % 20) @(posedge clk);
        #1;
        continue;
      end
      row_len = 16 * (1 + draw() % ((draw() % 4 == 0) ? 300 : 24));
      rows    = 1 + draw() % 4;
      region  = draw() % 12;
      // each push takes AXI memory of its own, so reads and writes never race
      make_desc(field, 32'h0100_0000 + pushed * 32'h8000 + 16 * (draw() % 300),
                region * 32'h4000 + 16 * (draw() % 64), row_len, rows,
                row_len + 16 * (draw() % 8), row_len + 16 * (draw() % 4),
                draw() % 2 == 1, draw() % 10 == 0);
      if (draw() % 20 == 0) field[F_VM] = field[F_VM] + 8;
      if (draw() % 2 == 0) begin
        host_push(channel, field, 1'b0, code);
      end else begin
        kernel_push(channel, field, code);
      end
      pushed++;
      repeat (draw() % 50) @(posedge clk);
      #1;
    end
    wait_all();
    set_traffic(1'b0);
    check_memories("random traffic");
  endtask

  // (c) quiesce a write to AXI 20 to 95 cycles after its push. The host
  // push returns four cycles after the push itself. No AW may be presented
  // from the cycle after the response of the QUIESCE write until it is
  // cleared, and IDLE must still come.
  localparam int unsigned QUIESCE_TRIALS = 16;

  task automatic case_quiesce_write();
    int unsigned n;
    int unsigned held;
    set_traffic(1'b0);
    held = 0;
    for (int trial = 0; trial < QUIESCE_TRIALS; trial++) begin
      for (int unsigned line = 'h2000; line < 'h2100; line++) begin
        vm_mem[line] = {32'(trial), 32'(line), draw(), draw()};
        ref_vm[line] = vm_mem[line];
        vm_dont_care.delete(14'(line));
        vm_either.delete(14'(line));
      end
      make_desc(d1, 32'h0062_0000 + 32'(trial) * 32'h1000, 32'h0002_0000, 4096, 1, 4096, 4096, 1'b1, 1'b0);
      host_push(0, d1, 1'b0, code);
      if (code != DMA_OK) begin
        errors++;
        $error("(c) trial %0d: push refused with %0d", trial, code);
      end
      repeat (16 + draw() % 76) @(posedge clk);
      #1;
      reg_write(10'h100, 32'h1);
      aw_quiesce_watch = 1'b1;

      n = 0;
      rdata = '0;
      while (rdata[0] !== 1'b1 && n < 2000) begin
        reg_read(10'h104, rdata);
        if (rdata[0] === 1'b1 && axi_outstanding != 0) begin
          errors++;
          $error("(c) trial %0d: IDLE read with %0d AXI transactions outstanding", trial, axi_outstanding);
        end
        n++;
      end
      if (rdata[0] !== 1'b1) begin
        errors++;
        $error("(c) trial %0d: IDLE never read 1 while quiesced", trial);
      end
      if (u_dut.u_wr.cmd_valid || u_dut.u_wr.aw_valid) begin
        held++;
      end

      repeat (200) @(posedge clk);
      #1;
      aw_quiesce_watch = 1'b0;
      reg_write(10'h100, 32'h0);
      wait_channel(0);
      wait_all();
      check_memories($sformatf("quiesced write %0d", trial));
    end
    $display("(c) %0d of %0d quiesced writes held a granted burst, %0d AW presented while quiesced",
             held, QUIESCE_TRIALS, aw_after_quiesce);
    if (held == 0) begin
      errors++;
      $error("(c) no trial held a granted write burst under quiesce");
    end
  endtask

  // (c) quiesce with four reads outstanding, wait for IDLE, then reset alone.
  task automatic case_quiesce();
    int unsigned n;
    int unsigned stale;
    latency_min = 150;
    latency_max = 150;
    make_desc(d1, 32'h0060_0000, 32'h0001_0000, 4096, 4, 4096, 4096, 1'b0, 1'b0);
    host_push(1, d1, 1'b0, code);
    n = 0;
    while (reads_out[1] < 4 && n < 1000) begin
      @(posedge clk);
      #1;
      n++;
    end
    if (reads_out[1] != 4) begin
      errors++;
      $error("(c) only %0d reads outstanding", reads_out[1]);
    end
    reg_write(10'h100, 32'h1);
    repeat (2) @(posedge clk);
    #1;
    quiesce_watch = 1'b1;
    n = 0;
    rdata = '0;
    while (rdata[0] !== 1'b1 && n < 2000) begin
      reg_read(10'h104, rdata);
      if (rdata[0] === 1'b1 && axi_outstanding != 0) begin
        errors++;
        $error("(c) IDLE read with %0d AXI transactions outstanding", axi_outstanding);
      end
      n++;
    end
    quiesce_watch = 1'b0;
    if (rdata[0] !== 1'b1 || bursts_after_quiesce != 0) begin
      errors++;
      $error("(c) IDLE %b after quiesce, %0d bursts started while quiesced", rdata[0], bursts_after_quiesce);
    end
    stale = axi_outstanding + vm_reads.size();
    // reset of the core alone: nothing may come back afterwards
    do_reset(1'b0);
    repeat (300) @(posedge clk);
    #1;
    if (stale != 0 || rvalid || bvalid) begin
      errors++;
      $error("(c) %0d responses still pending at reset", stale);
    end
    reg_read(10'h100, rdata);
    if (rdata[0] !== 1'b0) begin
      errors++;
      $error("(c) QUIESCE survived reset");
    end
    set_traffic(1'b0);
  endtask

  // Reset in mid-transfer, with the AXI path reset too, then a push in the
  // first cycle after reset.
  task automatic case_reset();
    set_traffic(1'b1);
    make_desc(d1, 32'h0070_0000, 32'h0000_4000, 2048, 4, 2048, 2048, 1'b0, 1'b0);
    host_push(0, d1, 1'b0, code);
    make_desc(d1, 32'h0071_0000, 32'h0000_8000, 2048, 4, 2048, 2048, 1'b1, 1'b0);
    host_push(1, d1, 1'b0, code);
    repeat (300) @(posedge clk);
    #1;
    rst_n     = 1'b0;
    mem_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < queue[c].size(); k++) begin
        descs[queue[c][k]].done = 1'b1;
        model_copy(descs[queue[c][k]], 1'b1);
      end
      queue[c].delete();
    end
    // staging writes land in the first cycles after reset
    make_desc(d1, 32'h0072_0000, 32'h0002_0000, 1024, 2, 1024, 1024, 1'b0, 1'b0);
    rst_n     = 1'b1;
    mem_rst_n = 1'b1;
    for (int f = 0; f < 7; f++) reg_write(chan_reg(3, 4 * f), d1[f]);
    reg_write(chan_reg(3, 'h1C), 32'h0);
    void'(accept(3, 1'b0, d1, 1'b0));
    set_traffic(1'b0);
    wait_all();
    reg_read(chan_reg(3, 'h20), rdata);
    if (rdata[15:8] != 8'd1) begin
      errors++;
      $error("first push after reset: STATUS %h", rdata);
    end
    check_memories("reset");
  endtask

  // Reset in mid-traffic in one direction, aimed at a cycle in which a beat
  // waits for vector memory and the stand-in would grant it. The AXI model
  // is reset too, the stand-in is not. The first access after each reset is
  // made in the first cycle after reset ends: a host push in even rounds,
  // a kernel push in odd ones.
  localparam int unsigned RESET_ROUNDS = 8;

  int unsigned resets_aimed [2];

  task automatic case_reset_traffic(bit to_axi);
    string phase;
    phase = to_axi ? "reset with vector memory to AXI" : "reset with AXI to vector memory";
    for (int unsigned round = 0; round < RESET_ROUNDS; round++) begin
      int unsigned n;
      int unsigned block;
      set_traffic(1'b1);
      if (vm_gnt_pct > 80) vm_gnt_pct = 80;
      for (int c = 0; c < 4; c++) begin
        for (int k = 0; k < 1 + int'(draw() % 2); k++) begin
          int unsigned row_len;
          row_len = 16 * (16 + draw() % 112);
          block   = (32 * int'(to_axi) + 8 * round + 2 * c + k);
          make_desc(d1, 32'h0300_0000 + block * 32'h1_0000, 32'h0002_0000 + c * 32'h4000 + k * 32'h2000,
                    row_len, 1 + draw() % 4, 2048, 2048, to_axi, 1'b0);
          if (draw() % 2 == 0) begin
            host_push(c, d1, 1'b0, code);
          end else begin
            kernel_push(c, d1, code);
          end
          if (code != DMA_OK) begin
            errors++;
            $error("%s: push on channel %0d refused with %0d", phase, c, code);
          end
        end
      end
      repeat (draw() % 200) @(posedge clk);
      #1;
      n = 0;
      while (!((to_axi ? u_dut.vm_rd_valid : u_dut.vm_wr_valid) && vm_gnt_en) && n < 5000) begin
        @(posedge clk);
        #1;
        n++;
      end
      if (n < 5000) resets_aimed[to_axi]++;

      rst_n     = 1'b0;
      mem_rst_n = 1'b0;
      repeat (1 + draw() % 3) @(posedge clk);
      #1;
      for (int c = 0; c < 4; c++) begin
        for (int k = 0; k < queue[c].size(); k++) begin
          descs[queue[c][k]].done = 1'b1;
          model_abort(descs[queue[c][k]]);
        end
        queue[c].delete();
        model_stopped[c] = 1'b0;
      end
      rst_n     = 1'b1;
      mem_rst_n = 1'b1;

      block = 64 + 8 * int'(to_axi) + round;
      make_desc(d2, 32'h0300_0000 + block * 32'h1_0000, 32'h0003_0000, 512, 2, 1024, 1024, to_axi, 1'b0);
      if (round % 2 == 0) begin
        host_push(int'(draw() % 4), d2, 1'b0, code);
      end else begin
        kernel_push(int'(draw() % 4), d2, code);
      end
      if (code != DMA_OK) begin
        errors++;
        $error("%s: first push after reset refused with %0d", phase, code);
      end
      set_traffic(1'b0);
      wait_all();
      check_memories($sformatf("%s, round %0d", phase, round));
    end
    if (resets_aimed[to_axi] < RESET_ROUNDS / 2) begin
      errors++;
      $error("%s: only %0d of %0d resets met a waiting beat", phase, resets_aimed[to_axi], RESET_ROUNDS);
    end
  endtask

  // CONTEXT ROW
  // The staging fields go to row 38 as field f in bits 32f+31:32f, and the
  // other bits of every row read as zero.
  function automatic ctx_row_t stage_row(logic [31:0] field [7]);
    ctx_row_t row;
    row = '0;
    for (int f = 0; f < 7; f++) row[32*f +: 32] = field[f];
    return row;
  endfunction

  // A row read in one cycle is on the port two cycles later and only then.
  task automatic ctx_read(ctx_ridx_t row, output ctx_row_t data);
    ctx_req     = '0;
    ctx_req.rd  = 1'b1;
    ctx_req.row = row;
    @(posedge clk);
    #1;
    ctx_req = '0;
    if (ctx_rdata !== '0) begin
      errors++;
      $error("context row data one cycle after the read");
    end
    @(posedge clk);
    #1;
    data = ctx_rdata;
    @(posedge clk);
    #1;
    if (ctx_rdata !== '0) begin
      errors++;
      $error("context row data held past its cycle");
    end
  endtask

  // The engine leaves four cycles after a restore before the kernel runs.
  task automatic ctx_write(ctx_ridx_t row, ctx_row_t data);
    ctx_req      = '0;
    ctx_req.wr   = 1'b1;
    ctx_req.row  = row;
    ctx_req.data = data;
    @(posedge clk);
    #1;
    ctx_req = '0;
    repeat (4) @(posedge clk);
    #1;
  endtask

  task automatic ctx_clear();
    ctx_req       = '0;
    ctx_req.clear = 1'b1;
    @(posedge clk);
    #1;
    ctx_req = '0;
    repeat (4) @(posedge clk);
    #1;
  endtask

  task automatic check_staged(logic [31:0] field [7], string phase);
    for (int f = 0; f < 7; f++) begin
      cfg.rd_group = CFG_GRP_DMA;
      cfg.rd_field = 5'(f);
      #1;
      if (cfg.rd_data !== field[f]) begin
        errors++;
        $error("%s: staged kernel field %0d reads %h, expected %h", phase, f, cfg.rd_data, field[f]);
      end
    end
  endtask

  // Save the staging, let another kernel stage and push, restore, then a
  // dma.go without staging pushes the saved descriptor. A fresh start
  // stages the reset value, which dma.go refuses.
  task automatic case_context();
    ctx_row_t    saved;
    ctx_row_t    other;
    logic [31:0] zero [7];
    logic [31:0] image [7];

    make_desc(d1, 32'h0008_0000, 32'h0000_5000, 256, 3, 512, 256, 1'b0, 1'b0);
    kernel_stage(d1);
    ctx_read(CTX_ROW_MISC, saved);
    if (saved !== stage_row(d1)) begin
      errors++;
      $error("saved staging row %h, expected %h", saved, stage_row(d1));
    end
    ctx_read(CTX_ROW_SREG, other);
    if (other !== '0) begin
      errors++;
      $error("row 39 read %h from the DMA", other);
    end

    make_desc(d2, 32'h0009_0000, 32'h0000_6000, 128, 2, 128, 128, 1'b1, 1'b0);
    kernel_push(1, d2, code);
    ctx_write(CTX_ROW_MISC, saved);
    check_staged(d1, "restored staging");
    kernel_go(2, d1, code);
    if (code != DMA_OK) begin
      errors++;
      $error("dma.go of the restored staging refused with %0d", code);
    end

    // a row that was never saved, then rows of other units, which the DMA ignores
    make_desc(image, 32'h000A_0000, 32'h0000_7000, 64, 1, 0, 0, 1'b1, 1'b1);
    ctx_write(CTX_ROW_MISC, stage_row(image) | {CTX_ROW_W/2{2'b10}} & ~stage_row('{default: '1}));
    check_staged(image, "written staging");
    ctx_write(CTX_ROW_SREG, stage_row(d2));
    ctx_write(CTX_ROW_CORE, stage_row(d2));
    check_staged(image, "staging after other rows");
    kernel_go(3, image, code);
    if (code != DMA_OK) begin
      errors++;
      $error("dma.go of the written staging refused with %0d", code);
    end

    ctx_clear();
    zero = '{default: '0};
    check_staged(zero, "cleared staging");
    ctx_read(CTX_ROW_MISC, saved);
    if (saved !== '0) begin
      errors++;
      $error("cleared staging row %h", saved);
    end
    kernel_go(0, zero, code);
    if (code != DMA_ALIGN) begin
      errors++;
      $error("dma.go of the cleared staging gave %0d, expected a format refusal", code);
    end
    wait_all();
    check_memories("context");
  endtask

  // UNMAPPED OFFSETS
  // The register map of the specification: channel offsets 0x00 to 0x24 with
  // the seven staging registers read-write, DMA_CTRL read-write and DMA_STATUS.
  function automatic bit spec_mapped(logic [9:0] offset);
    if (offset[1:0] != 2'b00) return 1'b0;
    if (offset[9:8] == 2'b00) return offset[5:0] <= 6'h24;
    return offset == 10'h100 || offset == 10'h104;
  endfunction

  function automatic bit spec_read_write(logic [9:0] offset);
    if (offset[1:0] != 2'b00) return 1'b0;
    if (offset[9:8] == 2'b00) return offset[5:0] <= 6'h18;
    return offset == 10'h100;
  endfunction

  // The decode is read with no request, as host control reads it.
  task automatic case_decode();
    for (int offset = 0; offset < 1024; offset++) begin
      regs.addr = 10'(offset);
      #1;
      if (regs.mapped !== spec_mapped(10'(offset)) || regs.read_write !== spec_read_write(10'(offset))) begin
        errors++;
        $error("offset %h decoded mapped %b read-write %b", offset, regs.mapped, regs.read_write);
      end
    end
    regs.addr = '0;
    @(posedge clk);
    #1;
  endtask

  task automatic case_unmapped();
    logic [31:0] value;
    bit          err;
    reg_access(1'b0, 10'h028, '0, value, err);
    if (!err) begin
      errors++;
      $error("unmapped channel offset answered without err");
    end
    reg_access(1'b1, 10'h108, 32'h1, value, err);
    if (!err) begin
      errors++;
      $error("unmapped common offset answered without err");
    end
    reg_access(1'b0, 10'h200, '0, value, err);
    if (!err) begin
      errors++;
      $error("offset 0x200 answered without err");
    end
    reg_write(chan_reg(2, 'h10), 32'h1230);
    reg_read(chan_reg(2, 'h10), value);
    if (value !== 32'h1230) begin
      errors++;
      $error("AXI_PITCH reads %h", value);
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'hC0FF_EE11 ^ seed;
    errors = 0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    ctl.go = 1'b0;
    ctl.go_channel = '0;
    cfg.wr_en = 1'b0;
    cfg.wr_group = '0;
    cfg.wr_field = '0;
    cfg.wr_data = '0;
    cfg.wr_tag = '0;
    cfg.rd_group = '0;
    cfg.rd_field = '0;
    ctx_req = '0;
    quiesce_watch = 1'b0;
    aw_quiesce_watch = 1'b0;
    for (int unsigned line = 0; line < VM_LINES; line++) begin
      vm_mem[line] = {4{32'(line) * 32'h9E37_79B1}};
      ref_vm[line] = vm_mem[line];
    end
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    mem_rst_n = 1'b1;

    case_decode();
    case_unmapped();
    basic_transfers();
    refusals();
    case_overlap();
    case_same_cycle();
    case_fence();
    case_errors();
    random_traffic();
    case_quiesce_write();
    case_quiesce();
    case_context();
    case_reset();
    case_reset_traffic(1'b0);
    case_reset_traffic(1'b1);

    $display("tb_pds_dma: resets aimed at a waiting beat %0d and %0d, vector-memory grants in reset %0d",
             resets_aimed[0], resets_aimed[1], vm_reset_grants);
    $display("tb_pds_dma: %0d finished (%0d with error), %0d read and %0d write bursts, %0d error responses, %0d fences checked, %0d R stalls",
             finished, failed, read_bursts, write_bursts, error_responses, fences_checked, r_stalls);
    $display("tb_pds_dma: results ok %0d, full %0d, overlap %0d, format %0d, stopped %0d",
             result_count[0], result_count[1], result_count[2], result_count[3], result_count[4]);
    $display("tb_pds_dma: refused pulses %0d %0d %0d %0d, model %0d %0d %0d %0d",
             refused_seen[0], refused_seen[1], refused_seen[2], refused_seen[3],
             refused_expected[0], refused_expected[1], refused_expected[2], refused_expected[3]);
    if (refused_seen != refused_expected) begin
      errors++;
      $error("refused pulses do not match the refused pushes of each channel");
    end
    if (finished < 200 || failed < ERROR_ROUNDS * 2 || error_responses < ERROR_ROUNDS
        || fences_checked < 10 || result_count[1] < 3 || result_count[2] < 5
        || result_count[3] < 8 || result_count[4] < ERROR_ROUNDS) begin
      errors++;
      $error("traffic too thin to judge the DMA");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
    end
  end

endmodule
