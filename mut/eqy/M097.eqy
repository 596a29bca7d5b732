# Link parser keeping storing set in the branch of a rejected event, compared
# behind the expected-event rules of the MEC from a reset in the first cycle.
[gold]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GOLD_RTL@ @GOLD@/mut/eqy/tev_link_parse_mec.sv --top tev_link_parse_mec

[gate]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GATE_RTL@ @GATE@/mut/eqy/tev_link_parse_mec.sv --top tev_link_parse_mec

# Every register is matched by name and cut, except storing and the flops that
# decide whether it is read: the parser state, the check and found flags, the two
# flops of the MEC rules and the first-cycle reset flop. These stay inside every
# partition they feed, where the proof from reset shows that storing is read only
# where both designs hold the same value. A proof of all outputs in one partition
# ran past fifteen minutes.
[script]
prep -flatten -top tev_link_parse_mec
select -set keep i:* o:* t:*dff* %co:+[Q] w:* %i
rename -hide w:* @keep %d

[match *]
gold-nomatch reset_seen
gold-nomatch mec_valid_held
gold-nomatch mec_rejected_held
gold-nomatch u_parse.storing
gold-nomatch u_parse.state
gold-nomatch u_parse.check
gold-nomatch u_parse.found
gate-nomatch reset_seen
gate-nomatch mec_valid_held
gate-nomatch mec_rejected_held
gate-nomatch u_parse.storing
gate-nomatch u_parse.state
gate-nomatch u_parse.check
gate-nomatch u_parse.found

[strategy pdr]
use sby
engine abc pdr
