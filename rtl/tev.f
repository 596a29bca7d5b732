rtl/tev_pkg.sv
rtl/common/tev_crc_pkg.sv
rtl/common/tev_reset_sync.sv
rtl/common/tev_clock_gate.sv
rtl/common/tev_gated_reg.sv
rtl/common/tev_fifo.sv
rtl/common/tev_rr_arb.sv
rtl/common/tev_ram_sp.sv
rtl/common/tev_ram_1r1w.sv
rtl/tev_page_alloc.sv
rtl/tev_mem_arb.sv
rtl/tev_desc_store.sv
rtl/tev_link_parse.sv
rtl/tev_link_store.sv
rtl/tev_link_rx.sv
rtl/tev_counters.sv
rtl/tev_regs_pkg.sv
rtl/tev_regs_access.sv
rtl/tev_regs_config.sv
rtl/tev_regs_command.sv
rtl/tev_regs.sv
rtl/tev_trig_rx.sv
rtl/tev_busy.sv
rtl/tev_mec.sv
rtl/tev_ctrl.sv
rtl/tev_bld_fetch.sv
rtl/tev_bld_lines.sv
rtl/tev_bld_pack.sv
rtl/tev_builder.sv
rtl/tev_rdo.sv
rtl/tev_pattern_lane.sv
rtl/tev_pattern_inj.sv
rtl/tev_trig_log.sv
rtl/tev_recovery.sv
rtl/tev_top.sv
