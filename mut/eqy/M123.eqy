# Trigger rows packed with ones above the record, compared where the builder
# takes the rows apart.
[gold]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GOLD_RTL@ @GOLD@/mut/eqy/tev_desc_store_reads.sv --top tev_desc_store_reads

[gate]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GATE_RTL@ @GATE@/mut/eqy/tev_desc_store_reads.sv --top tev_desc_store_reads

# Only the ports are matched, and all outputs go into one partition, so that no
# internal net or fed-back output becomes a cut point. Every flop and RAM bit
# starts at zero in both designs, because with unknown start values ABC scorr ran
# past twenty minutes.
[script]
prep -flatten -top tev_desc_store_reads
memory_map
opt_clean
setundef -zero -init
rename -hide w:* i:* %d o:* %d

[partition *]
merge *

[strategy pdr]
use sby
engine abc scorr; pdr
xprop off
