// Register loaded through a clock gate, with no write-enable multiplexer.
module tev_gated_reg #(
    parameter type data_t = logic
) (
    input  logic  clk,
    input  logic  enable,  // from logic on clk
    input  data_t d,
    output data_t q
);

  // Both forms load d at a rising edge of clk exactly when enable was high before
  // it. Simulation uses an enable flop on clk because hundreds of gated clocks slow
  // the simulator down, and the netlist keeps the gate cell for the gate-level run.
`ifdef SYNTHESIS
  logic gated_clk;

  tev_clock_gate u_gate (
      .clk      (clk),
      .enable   (enable),
      .gated_clk(gated_clk)
  );

  always_ff @(posedge gated_clk) begin
    q <= d;
  end
`else
  always_ff @(posedge clk) begin
    if (enable) begin
      q <= d;
    end
  end
`endif

endmodule
