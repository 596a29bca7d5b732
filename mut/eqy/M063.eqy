# Reset value of the arbiter priority mask, at every width the block uses.
[gold]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GOLD_RTL@ @GOLD@/mut/eqy/tev_rr_arb_uses.sv --top tev_rr_arb_uses

[gate]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GATE_RTL@ @GATE@/mut/eqy/tev_rr_arb_uses.sv --top tev_rr_arb_uses

# Only the ports are matched, and all outputs go into one partition, so that the
# priority masks of both designs stay inside one sequential proof.
[script]
prep -flatten -top tev_rr_arb_uses
rename -hide w:* i:* %d o:* %d

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
