// Latch-based clock gate, the PDK's integrated clock gate cell in synthesis.
module tev_clock_gate (
    input  logic clk,
    input  logic enable,    // sampled while clk is low
    output logic gated_clk
);

`ifdef SYNTHESIS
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

endmodule

`ifdef SYNTHESIS
// The cell is declared as a blackbox so that elaboration runs without the standard
// cell library. Synthesis ignores this declaration in favour of the Liberty cell.
(* blackbox *)
module sg13g2_lgcp_1 (
    output logic GCLK,
    input  logic CLK,
    input  logic GATE
);
endmodule
`endif
