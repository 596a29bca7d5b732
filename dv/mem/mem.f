rtl/tev_pkg.sv
rtl/common/tev_fifo.sv
rtl/common/tev_rr_arb.sv
rtl/common/tev_ram_sp.sv
rtl/common/tev_ram_1r1w.sv
rtl/common/tev_clock_gate.sv
rtl/common/tev_gated_reg.sv
rtl/tev_page_alloc.sv
rtl/tev_mem_arb.sv
rtl/tev_desc_store.sv
dv/common/tev_tb_clock.sv
dv/common/tev_tb_report_pkg.sv
dv/common/tev_tb_watchdog.sv
dv/mem/tb_mem_pkg.sv
dv/mem/tb_mem_link.sv
dv/mem/tb_mem.sv
dv/mem/tb_desc_store.sv
dv/mem/tb_desc_store_odd.sv
formal/tev_page_alloc_sva.sv
