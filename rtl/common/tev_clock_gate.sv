// Latch-based clock gate, the PDK's integrated clock gate cell in synthesis.
// RTL simulation uses no gate, so lint would report this module as unused. The
// formatter would drop the arguments of the pragmas.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-def"
// verilog_format: on
module tev_clock_gate (
    input  logic clk,
    input  logic enable,    // sampled while clk is low
    output logic gated_clk
);

  // The testbench of the gated register defines TEV_CLOCK_GATE_LATCH to run the
  // synthesis form of its users on the latch model.
`ifdef SYNTHESIS
`ifndef TEV_CLOCK_GATE_LATCH
  `define TEV_CLOCK_GATE_CELL
`endif
`endif

`ifdef TEV_CLOCK_GATE_CELL
  sg13g2_lgcp_1 u_cell (
      .CLK (clk),
      .GATE(enable),
      .GCLK(gated_clk)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable;
    end
  end

  assign gated_clk = clk && enable_latched;
`endif
  `undef TEV_CLOCK_GATE_CELL

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
