rtl/tev_pkg.sv
rtl/tev_counters.sv
rtl/tev_regs.sv
dv/regs/tb_regs.sv
