rtl/common/tev_clock_gate.sv
rtl/common/tev_gated_reg.sv
rtl/common/tev_fifo.sv
dv/common/tev_tb_clock.sv
dv/common/tev_tb_report_pkg.sv
dv/link_rx/tb_clock_gate.sv
