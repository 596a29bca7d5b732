rtl/tev_pkg.sv
rtl/common/tev_ram_sp.sv
rtl/tev_pattern_lane.sv
rtl/tev_pattern_inj.sv
dv/common/tev_tb_clock.sv
dv/common/tev_tb_report_pkg.sv
dv/common/tev_tb_watchdog.sv
dv/inject/tb_inject.sv
