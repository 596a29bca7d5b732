# Width of the cap in the claim of the package, compared on the function itself.
[gold]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GOLD_RTL@ @GOLD@/mut/eqy/tev_pkg_claim.sv --top tev_pkg_claim

[gate]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GATE_RTL@ @GATE@/mut/eqy/tev_pkg_claim.sv --top tev_pkg_claim

[script]
prep -flatten -top tev_pkg_claim

[strategy sat]
use sat
depth 1
