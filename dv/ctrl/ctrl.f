rtl/tev_pkg.sv
rtl/common/tev_gated_reg.sv
rtl/common/tev_rr_arb.sv
rtl/tev_trig_rx.sv
rtl/tev_mec.sv
rtl/tev_busy.sv
rtl/tev_ctrl.sv
dv/common/tev_tb_clock.sv
dv/common/tev_tb_report_pkg.sv
dv/common/tev_tb_watchdog.sv
dv/ctrl/tb_ctrl_model.sv
dv/ctrl/tb_ctrl.sv
formal/tev_busy_sva.sv
formal/tev_ctrl_sva.sv
