// Bundle hand-off from fetch to decode, with the redirect back to fetch.
interface pds_bundle_if;
  import pds_pkg::*;

  // BUNDLE
  logic                           valid;
  logic                           ready;      // decode consumes the bundle this cycle
  logic [MAX_BUNDLE_WORDS-1:0][SYL_W-1:0] words;  // word 0 is the first syllable
  logic [2:0]                     nwords;     // 1..7
  logic                           too_long;   // no end bit within seven words
  pc_t                            pc;

  // REDIRECT (decode to fetch, squashes everything fetch holds)
  logic                           redirect;
  pc_t                            redirect_pc;
  loop_state_t [NUM_LOOPS-1:0]    loop_state; // committed loop state fetch reloads

  modport fetch (
    output valid,
    output words,
    output nwords,
    output too_long,
    output pc,
    input  ready,
    input  redirect,
    input  redirect_pc,
    input  loop_state
  );

  modport decode (
    input  valid,
    input  words,
    input  nwords,
    input  too_long,
    input  pc,
    output ready,
    output redirect,
    output redirect_pc,
    output loop_state
  );
endinterface
