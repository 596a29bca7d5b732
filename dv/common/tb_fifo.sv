module tb_fifo;

  import tev_tb_report_pkg::*;

  logic       clk;
  logic       rst_n;
  logic [5:0] done;

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_watchdog #(.Cycles(100_000)) u_watchdog (.clk(clk));

  // LANES
  tb_fifo_lane #(
      .Depth(1),
      .GatedEntries(1'b0)
  ) u_plain_depth1 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_fifo_lane #(
      .Depth(3),
      .GatedEntries(1'b0)
  ) u_plain_depth3 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_fifo_lane #(
      .Depth(4),
      .GatedEntries(1'b0)
  ) u_plain_depth4 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  tb_fifo_lane #(
      .Depth(1),
      .GatedEntries(1'b1)
  ) u_gated_depth1 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  tb_fifo_lane #(
      .Depth(3),
      .GatedEntries(1'b1)
  ) u_gated_depth3 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[4])
  );

  tb_fifo_lane #(
      .Depth(4),
      .GatedEntries(1'b1)
  ) u_gated_depth4 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[5])
  );

  // SEQUENCE
  // One reset is applied in mid-traffic. Traffic starts in the first cycle after
  // each reset ends.
  initial begin
    start("", "fifo");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    repeat (300 + $urandom_range(200)) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    wait (&done);
    @(negedge clk);
    finish_test();
  end

endmodule
