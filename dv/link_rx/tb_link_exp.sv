// Model of the controller's expected-event queue for one link.
module tb_link_exp (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               adv,
    output tev_pkg::link_exp_t exp,
    input  logic               close_taken  // a close was taken, its slot is free
);

  import tb_link_rx_pkg::*;
  import tev_tb_report_pkg::*;

  bit          slot_busy    [NumSlots];
  int unsigned closes_taken;

  // EXPECTED EVENT FROM REGISTERED STATE
  always_comb begin
    exp = '0;
    if (ev_advanced < ev_queued) begin
      exp.valid     = 1'b1;
      exp.slot      = tev_pkg::slot_t'(ev_slot[ev_advanced]);
      exp.evt       = ev_evt[ev_advanced];
      exp.bc        = ev_bc[ev_advanced];
      exp.enabled   = ev_enabled[ev_advanced];
      exp.timed_out = ev_timed_out[ev_advanced];
      exp.rejected  = ev_rejected[ev_advanced];
    end
    if (ev_advanced + 1 < ev_queued) begin
      exp.next_valid = 1'b1;
      exp.next_evt   = ev_evt[ev_advanced+1];
      exp.next_bc    = ev_bc[ev_advanced+1];
    end
  end

  // QUEUE
  // An event enters the queue when a slot is free. A slot is free again once the
  // close of its event has been taken, the earliest the controller could reuse it.
  // The slot freed is the one the model predicts for that close, not the one the
  // link reports.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_queued    <= 0;
      ev_advanced  <= 0;
      closes_taken <= 0;
      for (int slot = 0; slot < NumSlots; slot++) slot_busy[slot] <= 1'b0;
    end else begin
      int unsigned free_slot;
      bit          found;
      if (adv) begin
        if (ev_advanced >= ev_queued) error("adv without an expected event");
        ev_advanced <= ev_advanced + 1;
      end
      found = 1'b0;
      free_slot = 0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (!found && !slot_busy[(slot+ev_queued)%NumSlots]) begin
          found = 1'b1;
          free_slot = (slot + ev_queued) % NumSlots;
        end
      end
      if (close_taken) begin
        if (closes_taken < expected_close.size())
          slot_busy[expected_close[closes_taken].slot] <= 1'b0;
        closes_taken <= closes_taken + 1;
      end
      if (found && ev_queued < ev_total && ev_queued < ev_release) begin
        ev_slot[ev_queued] <= free_slot;
        slot_busy[free_slot] <= 1'b1;
        ev_queued <= ev_queued + 1;
      end
    end
  end

endmodule
