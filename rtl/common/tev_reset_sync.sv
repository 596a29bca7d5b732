// Reset synchronizer with asynchronous assertion and two-flop synchronous release.
module tev_reset_sync (
    input  logic clk,
    input  logic async_rst_n,
    input  logic clear,        // synchronous request, from a flop
    output logic sync_rst_n,
    output logic released      // flop copy of the release, for logic that reads it
);

  logic [1:0] stages;

  always_ff @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      stages <= '0;
    end else if (clear) begin
      stages <= '0;
    end else begin
      stages <= {stages[0], 1'b1};
    end
  end

  // The input is ANDed in so that the output is low from time zero when the reset
  // starts low, as in silicon, and not only from the first clock edge.
  assign sync_rst_n = stages[1] && async_rst_n;

  // Logic that reads the reset state takes this flop rather than the reset net, which
  // is a long buffer tree after placement.
  assign released   = stages[1];

  // ASSERTIONS
  assert property (@(posedge clk) !async_rst_n |-> !sync_rst_n)
  else $error("tev_reset_sync: reset output released during reset");

  assert property (@(posedge clk) disable iff (!async_rst_n) clear |=> !sync_rst_n)
  else $error("tev_reset_sync: clear did not reset the output");

  assert property (@(posedge clk) !sync_rst_n ##1 sync_rst_n |-> $past(
      async_rst_n, 2
  ) && !$past(
      clear, 2
  ))
  else $error("tev_reset_sync: release not delayed by two cycles");

endmodule
