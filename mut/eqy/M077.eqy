# Reset value of upper_q in the builder packer, compared from a reset in the first
# cycle.
[gold]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GOLD_RTL@ @GOLD@/mut/eqy/tev_bld_pack_first_reset.sv --top tev_bld_pack_first_reset

[gate]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GATE_RTL@ @GATE@/mut/eqy/tev_bld_pack_first_reset.sv --top tev_bld_pack_first_reset

# eqy proves that every output and every cut point agree in all cycles. Every
# register but state_q and upper_q is matched by name and cut, and so is the next
# value of crc_q, which gets a name here. The packer state and upper_q stay inside
# every partition they feed, so each partition proves from reset that the two
# upper_q agree in the section state. The cut on the next CRC value keeps the CRC
# register out of the sequential proof. With crc_q cut but its feedback kept, ABC
# pdr had not converged after two minutes. The name of the next-value net is
# Yosys's own, and a Yosys that numbers it otherwise stops the run at the rename.
[script]
prep -flatten -top tev_bld_pack_first_reset
cd tev_bld_pack_first_reset
rename $procmux$125_Y u_pack.crc_next
cd ..
select -set keep i:* o:* t:*dff* %co:+[Q] w:* %i w:u_pack.crc_next %u w:reset_seen %d
rename -hide w:* @keep %d

[match *]
gold-nomatch u_pack.state_q
gate-nomatch u_pack.state_q
gold-nomatch u_pack.upper_q
gate-nomatch u_pack.upper_q

# The partition of the next CRC value holds only reset flops and the flop of the
# first-cycle reset, so it needs no X modelling.
[strategy crc]
use sby
pin tev_bld_pack_first_reset.u_pack.crc_next
noapply *
xprop off
engine abc pdr

# The line_pop partition fails with X modelling, on an X in the mutated copy where
# the original is known, and it is proved without. The partitions of the unreset
# CRC flops fail without X modelling, so the others keep it.
[strategy line_pop]
use sby
pin tev_bld_pack_first_reset.line_pop
noapply *
xprop off
engine abc pdr

[strategy pdr]
use sby
engine abc pdr
