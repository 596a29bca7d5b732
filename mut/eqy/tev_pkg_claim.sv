// Pages claimed for a cap, as every user of the package computes them.
module tev_pkg_claim
  import tev_pkg::*;
(
    input  sec_len_t cap,
    output claim_t   claim
);

  assign claim = claim_of_cap(cap);

endmodule
