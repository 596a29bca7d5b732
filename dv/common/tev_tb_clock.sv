// Free-running clock of the unit testbenches.
module tev_tb_clock #(
    parameter int unsigned HalfPeriod = 5
) (
    output logic clk
);

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

endmodule
