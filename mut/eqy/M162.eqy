# Reset value of the refusal flag of the register block, compared behind an APB4
# master from a reset in the first cycle.
[gold]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GOLD_RTL@ @GOLD@/mut/eqy/tev_regs_apb.sv --top tev_regs_apb

[gate]
read_slang --ignore-assertions --ignore-timing --no-synthesis-define @GATE_RTL@ @GATE@/mut/eqy/tev_regs_apb.sv --top tev_regs_apb

# Every register is matched by name and cut, except the flag and the flops that
# decide whether an access can read it: the setup flag of the master, the reset
# flop, PREADY, and the ready, forward and write flags of the decode. These stay
# inside every partition they feed, where the proof from reset shows that no
# register read is answered before the first decode loads the flag.
[script]
prep -flatten -top tev_regs_apb
select -set keep i:* o:* t:*dff* %co:+[Q] w:* %i
rename -hide w:* @keep %d

[match *]
gold-nomatch reset_seen
gold-nomatch in_transfer
gold-nomatch u_regs.u_access.error_q
gold-nomatch u_regs.u_access.ready
gold-nomatch u_regs.u_access.forward
gold-nomatch u_regs.u_access.write_q
gold-nomatch u_regs.u_access.respond
gate-nomatch reset_seen
gate-nomatch in_transfer
gate-nomatch u_regs.u_access.error_q
gate-nomatch u_regs.u_access.ready
gate-nomatch u_regs.u_access.forward
gate-nomatch u_regs.u_access.write_q
gate-nomatch u_regs.u_access.respond

[strategy pdr]
use sby
engine abc pdr
