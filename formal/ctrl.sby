[tasks]
order
reserve
cover

[options]
order: mode prove
reserve: mode bmc
reserve: depth 10
cover: mode cover
cover: depth 24

[engines]
order: abc pdr
reserve: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions --ignore-timing tev_pkg.sv tev_trig_rx.sv tev_mec.sv tev_busy.sv tev_ctrl.sv fv_pkg.sv fv_ctrl_wrap.sv --top fv_ctrl_wrap
order: read_slang tev_pkg.sv fv_pkg.sv fv_ctrl.sv --top fv_ctrl -G CheckReserve=0
reserve: read_slang tev_pkg.sv fv_pkg.sv fv_ctrl.sv --top fv_ctrl -G CheckOrder=0
cover: read_slang tev_pkg.sv fv_pkg.sv fv_ctrl.sv --top fv_ctrl
hierarchy -top fv_ctrl
proc
flatten
setundef -anyseq
prep -top fv_ctrl
memory_map
opt -fast

[files]
rtl/tev_pkg.sv
rtl/tev_trig_rx.sv
rtl/tev_mec.sv
rtl/tev_busy.sv
rtl/tev_ctrl.sv
formal/fv_pkg.sv
formal/fv_ctrl_wrap.sv
formal/fv_ctrl.sv
