// Builder testbench with both FIFOs at the smallest depths the parameters allow.
module tb_builder_min;

  tb_builder #(
      .OutFifoDepth  (1),
      .ReadDataDepth (tev_pkg::TevCfgDefault.ReadBurst),
      .WatchdogCycles(2_000_000)
  ) u_bench ();

endmodule
