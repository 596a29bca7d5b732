rtl/tev_pkg.sv
rtl/common/tev_gated_reg.sv
rtl/common/tev_ram_sp.sv
rtl/tev_trig_log.sv
dv/common/tev_tb_clock.sv
dv/common/tev_tb_report_pkg.sv
dv/common/tev_tb_watchdog.sv
dv/log/tb_log.sv
