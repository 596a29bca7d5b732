rtl/tev_pkg.sv
rtl/common/tev_crc_pkg.sv
rtl/common/tev_clock_gate.sv
rtl/common/tev_gated_reg.sv
rtl/common/tev_fifo.sv
rtl/tev_bld_fetch.sv
rtl/tev_bld_lines.sv
rtl/tev_bld_pack.sv
rtl/tev_builder.sv
rtl/tev_rdo.sv
dv/common/tev_tb_clock.sv
dv/common/tev_tb_report_pkg.sv
dv/common/tev_tb_watchdog.sv
dv/builder/tb_bld_ref_pkg.sv
dv/builder/tb_builder.sv
dv/builder/tb_builder_min.sv
