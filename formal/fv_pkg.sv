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
  // Caps of 1, 128, 129 and 256 words give claims of one or two pages on both sides
  // of a page boundary.
  function automatic sec_len_t fv_cap(logic [1:0] pick);
    case (pick)
      2'd0: return sec_len_t'(1);
      2'd1: return sec_len_t'(128);
      2'd2: return sec_len_t'(129);
      default: return sec_len_t'(256);
    endcase
  endfunction

  function automatic claim_t fv_claim(sec_len_t cap);
    localparam int unsigned ClaimShift = $clog2(WordsPerPage);
    return claim_t'(cap >> ClaimShift) + claim_t'(cap[ClaimShift-1:0] != '0);
  endfunction

endpackage
