// Cycle limit of a unit testbench, which +WATCHDOG overrides.
module tev_tb_watchdog #(
    parameter int unsigned Cycles = 2_000_000
) (
    input logic clk
);

  import tev_tb_report_pkg::*;

  int unsigned limit;

  initial begin
    limit = watchdog_cycles(Cycles);
    repeat (limit) @(posedge clk);
    fail($sformatf("watchdog expired after %0d cycles", limit));
  end

endmodule
