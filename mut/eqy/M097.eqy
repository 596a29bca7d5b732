# Link parser keeping storing set in the branch of a rejected event, compared
# behind the expected-event rules of the MEC from a reset in the first cycle.
[gold]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GOLD_RTL@ @GOLD@/mut/eqy/tev_link_parse_mec.sv --top tev_link_parse_mec

[gate]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GATE_RTL@ @GATE@/mut/eqy/tev_link_parse_mec.sv --top tev_link_parse_mec

# Only the ports are matched, and all outputs go into one partition, so that no
# internal net or fed-back output becomes a cut point.
[script]
prep -flatten -top tev_link_parse_mec
rename -hide w:* i:* %d o:* %d

[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
