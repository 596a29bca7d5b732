+define+SYNTHESIS
+define+TEV_CLOCK_GATE_LATCH
rtl/common/tev_clock_gate.sv
rtl/common/tev_gated_reg.sv
rtl/common/tev_gated_fifo.sv
dv/link_rx/tb_clock_gate.sv
dv/link_rx/tb_clock_gate_cell.sv
