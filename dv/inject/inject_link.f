rtl/tev_pkg.sv
rtl/common/tev_crc_pkg.sv
rtl/common/tev_clock_gate.sv
rtl/common/tev_gated_reg.sv
rtl/common/tev_fifo.sv
rtl/common/tev_ram_sp.sv
rtl/tev_pattern_lane.sv
rtl/tev_link_parse.sv
rtl/tev_link_store.sv
rtl/tev_link_rx.sv
dv/common/tev_tb_clock.sv
dv/common/tev_tb_report_pkg.sv
dv/common/tev_tb_watchdog.sv
dv/link_rx/tb_link_rx_pkg.sv
dv/link_rx/tb_link_exp.sv
dv/inject/tb_inject_link.sv
