// Checker for pds_fetch, bound into its instance.
module pds_fetch_chk
  import pds_pkg::*;
(
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input logic                                   run_i,
  input logic                                   loop_set_i,
  input logic                                   valid,
  input logic                                   ready,
  input logic [MAX_BUNDLE_WORDS-1:0][SYL_W-1:0] words,
  input logic [2:0]                             nwords,
  input logic                                   too_long,
  input pc_t                                    pc,
  input logic                                   redirect,
  input logic                                   ack,
  input logic                                   read_en,
  input logic [2:0]                             read_macro,
  input logic                                   pair_en,
  input logic [2:0]                             pair_macro,
  input logic                                   host_access,
  input logic [2:0]                             host_macro,
  input logic [2:0]                             abuf_count,
  input logic [8:0]                             lbuf_valid       // three lines of each loop level
);

  // BUNDLE HANDSHAKE
  // Words past nwords are not part of the bundle and may change while it waits.
  logic [MAX_BUNDLE_WORDS-1:0][SYL_W-1:0] bundle_words;

  always_comb begin
    for (int i = 0; i < MAX_BUNDLE_WORDS; i++) begin
      bundle_words[i] = (i < int'(nwords)) ? words[i] : '0;
    end
  end

  a_bundle_held: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    valid && !ready && !redirect && !loop_set_i && run_i
    |=> redirect || !run_i || (valid && $stable(pc) && $stable(nwords) && $stable(bundle_words)
                               && $stable(too_long))
  ) else $error("bundle changed or dropped while decode was not ready");

  a_nwords_range: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    valid |-> nwords != 3'd0
  ) else $error("bundle of zero words");

  a_too_long_length: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    valid && too_long |-> nwords == 3'(MAX_BUNDLE_WORDS)
  ) else $error("too_long bundle shorter than seven words");

  a_idle_quiet: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !run_i |-> !valid && !read_en
  ) else $error("fetch active while the kernel is not running");

  a_no_valid_on_redirect: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    redirect |-> !valid
  ) else $error("bundle offered in a redirect cycle");

  // MACROS AND BUFFERS
  a_macro_one_user: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    host_access |-> !(read_en && read_macro == host_macro) && !(pair_en && pair_macro == host_macro)
  ) else $error("fetch and host on one program macro in one cycle");

  a_pair_other_macro: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    pair_en |-> read_en && pair_macro != read_macro
  ) else $error("both lines of a redirect read from one macro");

  a_abuf_bound: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    abuf_count <= 3'd4
  ) else $error("align buffer over its depth");

  // A full align buffer that cannot form a bundle only clears by dropping a
  // stale head line, so it must not stay that way for two cycles.
  a_abuf_no_deadlock: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    run_i && !redirect && !valid && abuf_count == 3'd4
    |=> !run_i || redirect || valid || abuf_count != 3'd4
  ) else $error("align buffer full and no bundle can be formed");

  // A kernel start, fresh or resumed from a saved image, finds no line of
  // an earlier kernel in a loop buffer.
  a_lbuf_empty_at_start: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    $rose(run_i) |-> lbuf_valid == '0
  ) else $error("loop buffer holds lines at a kernel start");

  // HOST PORT
  a_ack_pulse: assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ack |=> !ack
  ) else $error("progwr ack longer than one cycle");

endmodule

bind pds_fetch pds_fetch_chk u_pds_fetch_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .run_i       (run_i),
  .loop_set_i  (loop_set_i),
  .valid       (bundle.valid),
  .ready       (bundle.ready),
  .words       (bundle.words),
  .nwords      (bundle.nwords),
  .too_long    (bundle.too_long),
  .pc          (bundle.pc),
  .redirect    (bundle.redirect),
  .ack         (progwr.ack),
  .read_en     (read_en),
  .read_macro  (read_macro),
  .pair_en     (pair_en),
  .pair_macro  (pair_macro),
  .host_access (host_access),
  .host_macro  (host_macro_q),
  .abuf_count  (abuf_count_q),
  .lbuf_valid  (lbuf_valid_q)
);
