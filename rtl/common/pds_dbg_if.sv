// Debug reads of the register files while the core is halted.
interface pds_dbg_if;
  import pds_pkg::*;

  logic        sreg_req;
  ridx_t       sreg_addr;
  word_t       sreg_data;      // same cycle

  logic        vreg_req;
  ridx_t       vreg_addr;
  logic [3:0]  vreg_word;      // 32-bit word of the 512-bit register
  word_t       vreg_data;      // same cycle

  pidx_t       preg_addr;
  pmask_t      preg_data;      // same cycle

  modport ctrl (
    output sreg_req,
    output sreg_addr,
    input  sreg_data,
    output vreg_req,
    output vreg_addr,
    output vreg_word,
    input  vreg_data,
    output preg_addr,
    input  preg_data
  );

  modport scalar (
    input  sreg_req,
    input  sreg_addr,
    output sreg_data
  );

  modport vrf (
    input  vreg_req,
    input  vreg_addr,
    input  vreg_word,
    output vreg_data,
    input  preg_addr,
    output preg_data
  );
endinterface
