rtl/common/tev_crc_pkg.sv
rtl/common/tev_clock_gate.sv
rtl/common/tev_gated_reg.sv
rtl/common/tev_fifo.sv
rtl/common/tev_rr_arb.sv
rtl/common/tev_ram_sp.sv
rtl/common/tev_ram_1r1w.sv
rtl/common/tev_reset_sync.sv
dv/common/tev_tb_clock.sv
dv/common/tev_tb_report_pkg.sv
dv/common/tev_tb_watchdog.sv
dv/common/tb_crc.sv
dv/common/tb_fifo_lane.sv
dv/common/tb_fifo.sv
dv/common/tb_rr_arb.sv
dv/common/tb_ram.sv
