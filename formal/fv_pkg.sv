// Small configuration and register values of the formal proofs.
package fv_pkg;

  import tev_pkg::*;

  // CONFIGURATION
  // Eight pages are the smallest list that still wraps while four are spares. Two
  // banks give two free-list regions of four pages each. The control path does not
  // read the bank count.
  function automatic tev_cfg_t fv_small_cfg();
    tev_cfg_t cfg;
    cfg              = TevCfgDefault;
    cfg.NumLinks     = 2;
    cfg.NumBanks     = 2;
    cfg.PageLines    = 4;
    cfg.NumPages     = 8;
    cfg.NumSlots     = 2;
    cfg.OutFifoDepth = 8;
    return cfg;
  endfunction

  localparam tev_cfg_t FvCfg = fv_small_cfg();

  // REGISTERS
  // A claim covers the cap and a close line of four words. Caps of 1, 124, 125 and
  // 252 words give claims of one or two pages on both sides of a page boundary.
  function automatic sec_len_t fv_cap(logic [1:0] pick);
    case (pick)
      2'd0: return sec_len_t'(1);
      2'd1: return sec_len_t'(124);
      2'd2: return sec_len_t'(125);
      default: return sec_len_t'(252);
    endcase
  endfunction

  function automatic claim_t fv_claim(sec_len_t cap);
    return claim_t'((32'(cap) + 32'd4 + 32'(WordsPerPage) - 1) / 32'(WordsPerPage));
  endfunction

endpackage
