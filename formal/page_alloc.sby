[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --ignore-assertions --ignore-timing tev_pkg.sv tev_fifo.sv tev_rr_arb.sv tev_ram_sp.sv tev_ram_1r1w.sv tev_page_alloc.sv fv_pkg.sv fv_page_alloc_wrap.sv --top fv_page_alloc_wrap
read_slang tev_pkg.sv fv_pkg.sv fv_env.sv tev_page_alloc_sva.sv fv_page_alloc.sv --top fv_page_alloc
hierarchy -top fv_page_alloc
proc
flatten
setundef -anyseq
prep -top fv_page_alloc
memory_map
opt -fast

[files]
rtl/tev_pkg.sv
rtl/common/tev_fifo.sv
rtl/common/tev_rr_arb.sv
rtl/common/tev_ram_sp.sv
rtl/common/tev_ram_1r1w.sv
rtl/tev_page_alloc.sv
formal/fv_pkg.sv
formal/fv_page_alloc_wrap.sv
formal/fv_env.sv
formal/tev_page_alloc_sva.sv
formal/fv_page_alloc.sv
