rtl/tev_pkg.sv
rtl/common/tev_ram_sp.sv
rtl/tev_counters.sv
rtl/tev_regs_pkg.sv
rtl/tev_regs_access.sv
rtl/tev_regs_config.sv
rtl/tev_regs_command.sv
rtl/tev_regs.sv
dv/common/tev_tb_clock.sv
dv/common/tev_tb_report_pkg.sv
dv/common/tev_tb_watchdog.sv
dv/common/tev_tb_apb.sv
dv/regs/tb_regs.sv
