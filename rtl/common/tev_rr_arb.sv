// Round-robin arbiter with a combinational one-hot grant.
module tev_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,  // grant accepted, move priority past it
    output logic [N-1:0] grant
);

  // Requesters at and above the first set bit of priority_mask go first. After an
  // accepted grant the mask holds every requester above the granted one, so the
  // granted requester becomes the last in line.

  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // GRANT
  assign masked_req   = req & priority_mask;
  assign masked_grant = masked_req & ~(masked_req - 1'b1);
  assign plain_grant  = req & ~(req - 1'b1);
  assign grant        = (masked_req != '0) ? masked_grant : plain_grant;

  // PRIORITY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance) begin
      priority_mask <= ~(grant | (grant - 1'b1));
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property ($onehot0(grant))
  else $error("tev_rr_arb: grant not one-hot");

  assert property ((grant & ~req) == '0)
  else $error("tev_rr_arb: grant without request");

  assert property (req != '0 |-> grant != '0)
  else $error("tev_rr_arb: request not granted");

  assert property (advance |-> grant != '0)
  else $error("tev_rr_arb: advance without grant");

endmodule
