rtl/tev_pkg.sv
rtl/tev_trig_rx.sv
rtl/tev_mec.sv
rtl/tev_busy.sv
rtl/tev_ctrl.sv
dv/common/tev_tb_clock.sv
dv/ctrl/tb_ctrl_model.sv
dv/ctrl/tb_ctrl.sv
formal/tev_ctrl_sva.sv
