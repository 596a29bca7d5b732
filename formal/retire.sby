[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
# The gated registers are read in their simulation form, an enable flop on clk.
read_slang -U SYNTHESIS --ignore-assertions --ignore-timing tev_pkg.sv tev_gated_reg.sv tev_rr_arb.sv tev_trig_rx.sv tev_mec.sv tev_busy.sv tev_ctrl.sv fv_pkg.sv fv_ctrl_wrap.sv --top fv_ctrl_wrap
read_slang tev_pkg.sv fv_pkg.sv fv_env.sv tev_ctrl_sva.sv tev_busy_sva.sv fv_ctrl.sv --top fv_ctrl -G BuilderBound=4
hierarchy -top fv_ctrl
proc
flatten
chformal -assert -remove fv_ctrl/u_busy_check.* fv_ctrl/u_ctrl_check.* fv_ctrl/*retire* %d
setundef -anyseq
prep -top fv_ctrl
memory_map
opt -fast

[files]
rtl/tev_pkg.sv
rtl/common/tev_gated_reg.sv
rtl/common/tev_rr_arb.sv
rtl/tev_trig_rx.sv
rtl/tev_mec.sv
rtl/tev_busy.sv
rtl/tev_ctrl.sv
formal/fv_pkg.sv
formal/fv_ctrl_wrap.sv
formal/fv_env.sv
formal/tev_ctrl_sva.sv
formal/tev_busy_sva.sv
formal/fv_ctrl.sv
