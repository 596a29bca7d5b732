// Model of the controller's event queue and copy bus for one link.
module tb_link_exp (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               adv,
    input  tev_pkg::link_pos_t pos,
    output tev_pkg::link_exp_t exp,
    input  logic               close_taken,      // a close was taken, its slot is free
    input  int unsigned        bus_busy_percent  // cycles in which the bus serves others
);

  import tb_link_rx_pkg::*;
  import tev_tb_report_pkg::*;

  localparam int unsigned PosCount = 2 * NumSlots;

  bit          slot_busy    [NumSlots];
  int unsigned closes_taken;

  // QUEUE AND SLOT STATE FROM THE EVENT TABLE
  // Event k sits at queue position k modulo 16, as in the controller after reset.
  always_comb begin
    exp      = '0;
    exp.tail = tev_pkg::queue_pos_t'(ev_queued % PosCount);
    for (int unsigned index = ev_advanced; index < ev_queued; index++) begin
      exp.slots[index%NumSlots]     = tev_pkg::slot_t'(ev_slot[index]);
      exp.enabled[ev_slot[index]]   = ev_enabled[index];
      exp.timed_out[ev_slot[index]] = ev_timed_out[index];
      exp.rejected[ev_slot[index]]  = ev_rejected[index];
    end
    exp.load_valid = bus_valid;
    exp.load_pos   = tev_pkg::queue_pos_t'(bus_event % PosCount);
    exp.load_evt   = ev_evt[bus_event];
    exp.load_bc    = ev_bc[bus_event];
  end

  // COPY BUS
  // The event that enters the queue goes out in the next cycle if the link is at the
  // tail or one event behind it. Otherwise an event
  // the link asks for goes out, the expected one first, unless the bus serves other
  // links in that cycle. An event on the bus is not sent again in the next cycle.
  // While the expected event closes without a section, the event two ahead is sent
  // instead of it, and the next one only if that does not close the same way.
  bit          bus_valid;
  int unsigned bus_event;
  bit          bus_served;  // the event on the bus was asked for by this link
  int unsigned busy_run;  // cycles in a row given to other links, two at most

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
      bus_valid    <= 0;
      bus_event    <= 0;
      bus_served   <= 0;
      busy_run     <= 0;
      for (int slot = 0; slot < NumSlots; slot++) slot_busy[slot] <= 1'b0;
    end else begin
      int unsigned free_slot;
      bit          found;
      int unsigned want;
      bit          wanted;
      bit          skip_now;
      bit          skip_next;
      if (adv) begin
        if (ev_advanced >= ev_queued) error("adv without an expected event");
        ev_advanced <= ev_advanced + 1;
      end
      if (int'(pos.pos) != int'(ev_advanced % PosCount)) error("link position off the model");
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

      // the same rules as the controller's, with the expected event first
      skip_now = ev_advanced < ev_queued && (!ev_enabled[ev_advanced] || ev_timed_out[ev_advanced]);
      skip_next = ev_advanced + 1 < ev_queued &&
          (!ev_enabled[ev_advanced+1] || ev_timed_out[ev_advanced+1]);
      wanted = 1'b0;
      want = 0;
      if (pos.need_exp && ev_advanced < ev_queued && !skip_now &&
          !(bus_valid && bus_event == ev_advanced)) begin
        wanted = 1'b1;
        want   = ev_advanced;
      end else if (pos.need_next && ev_advanced + 1 < ev_queued && !(skip_now && skip_next) &&
                   !(bus_valid && bus_event == ev_advanced + 1)) begin
        wanted = 1'b1;
        want   = ev_advanced + 1;
      end else if (skip_now && ev_advanced + 2 < ev_queued &&
                   !(bus_valid && bus_event == ev_advanced + 2)) begin
        wanted = 1'b1;
        want   = ev_advanced + 2;
      end

      bus_served <= 1'b0;
      busy_run   <= 0;
      if (found && ev_queued < ev_total && ev_queued < ev_release) begin
        ev_slot[ev_queued] <= free_slot;
        slot_busy[free_slot] <= 1'b1;
        ev_queued <= ev_queued + 1;
      end
      if (found && ev_queued < ev_total && ev_queued < ev_release &&
          (ev_advanced == ev_queued || (pos.need_next && ev_advanced + 1 == ev_queued))) begin
        bus_valid <= 1'b1;
        bus_event <= ev_queued;
      end else if (bus_busy_percent != 0 && busy_run < 2 && rng(
              StreamExp
          ) % 100 < bus_busy_percent) begin
        // another link's event, or none
        bus_valid <= ev_queued > ev_advanced + 2 && rng(StreamExp) % 2 == 0;
        bus_event <= ev_advanced + 2;
        busy_run  <= busy_run + 1;
      end else if (wanted) begin
        bus_valid  <= 1'b1;
        bus_event  <= want;
        bus_served <= 1'b1;
      end else begin
        bus_valid <= 1'b0;
      end
    end
  end

endmodule
