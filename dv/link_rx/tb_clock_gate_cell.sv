// Top of the clock gate testbench built with the synthesis form of the gated register.
module tb_clock_gate_cell;

  tb_clock_gate u_tb ();

endmodule
