[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --ignore-assertions --ignore-timing tev_pkg.sv tev_busy.sv fv_pkg.sv fv_busy_wrap.sv --top fv_busy_wrap
read_slang tev_pkg.sv fv_pkg.sv fv_env.sv tev_busy_sva.sv fv_busy.sv --top fv_busy
hierarchy -top fv_busy
proc
flatten
setundef -anyseq
prep -top fv_busy
memory_map
opt -fast

[files]
rtl/tev_pkg.sv
rtl/tev_busy.sv
formal/fv_pkg.sv
formal/fv_busy_wrap.sv
formal/fv_env.sv
formal/tev_busy_sva.sv
formal/fv_busy.sv
