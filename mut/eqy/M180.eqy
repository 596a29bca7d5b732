# The default of older only where no decision is applied, compared at the ports of
# the trigger receiver.
[gold]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GOLD_RTL@ --top tev_trig_rx

[gate]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GATE_RTL@ --top tev_trig_rx

# Only the ports are matched, and all outputs go into one partition, so that no
# internal net becomes a cut point. Every flop starts at zero in both designs.
[script]
prep -flatten -top tev_trig_rx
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
