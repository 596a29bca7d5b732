+define+SYNTHESIS
+define+TEV_CLOCK_GATE_LATCH
-f dv/link_rx/clock_gate.f
dv/link_rx/tb_clock_gate_cell.sv
