module tb_fifo;

  localparam int unsigned WatchdogCycles = 100_000;

  logic              clk;
  logic              rst_n;
  logic        [2:0] done;
  string             test_name;
  int unsigned       seed;

  tev_tb_clock u_clock (.clk(clk));

  // LANES
  tb_fifo_lane #(
      .Depth(1)
  ) u_depth1 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_fifo_lane #(
      .Depth(3)
  ) u_depth3 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_fifo_lane #(
      .Depth(4)
  ) u_depth4 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  // SEQUENCE
  // One reset is applied in mid-traffic. Traffic starts in the first cycle after
  // each reset ends.
  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "fifo";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    repeat (300 + $urandom_range(200)) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    wait (&done);
    @(negedge clk);
    $display("PASS %s", test_name);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s: watchdog expired, done %b", test_name, done);
    $fatal(1);
  end

endmodule
