-f rtl/tev.f
dv/top/tev_tb_pkg.sv
dv/top/tev_link_bfm.sv
dv/top/tev_trig_bfm.sv
dv/top/tev_daq_sink.sv
dv/top/tev_apb_master.sv
dv/top/tev_ref_model.sv
dv/top/tev_ref_inject.sv
dv/top/tev_ref_log.sv
dv/top/tev_scoreboard.sv
dv/top/tev_cov.sv
+incdir+dv/top
dv/top/tb_top.sv
