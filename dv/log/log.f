rtl/tev_pkg.sv
rtl/common/tev_ram_sp.sv
rtl/tev_trig_log.sv
dv/log/tb_log.sv
