// Reset synchronizer with asynchronous assertion and two-flop synchronous release.
module tev_reset_sync (
    input  logic clk,
    input  logic async_rst_n,
    output logic sync_rst_n
);

  logic [1:0] stages;

  always_ff @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      stages <= '0;
    end else begin
      stages <= {stages[0], 1'b1};
    end
  end

  assign sync_rst_n = stages[1];

  // ASSERTIONS
  // Both checks start at a sampled clock edge. A reset that is already low at time
  // zero has no falling edge in simulation, so the flops take it at the first clock.
  assert property (@(posedge clk) !async_rst_n |=> !sync_rst_n)
  else $error("tev_reset_sync: reset output released during reset");

  assert property (@(posedge clk) !sync_rst_n ##1 sync_rst_n |-> $past(async_rst_n, 2))
  else $error("tev_reset_sync: release not delayed by two cycles");

endmodule
