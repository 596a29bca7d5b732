rtl/tev_pkg.sv
rtl/common/tev_reset_sync.sv
rtl/common/tev_ram_sp.sv
rtl/tev_counters.sv
rtl/tev_regs.sv
rtl/tev_recovery.sv
dv/recovery/tb_recovery.sv
