// Model of the controller's event queue and copy bus for links with the same mask.
module tb_link_exp #(
    parameter int unsigned NumLinks = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NumLinks-1:0] adv,
    input tev_pkg::link_pos_t [NumLinks-1:0] pos,
    output tev_pkg::link_exp_t exp,
    input logic close_taken,  // a close was taken, its slot is free
    input int unsigned bus_busy_percent,  // cycles in which the bus serves others
    input int unsigned bus_busy_run  // longest run of such cycles
);

  import tb_link_rx_pkg::*;
  import tev_tb_report_pkg::*;

  localparam int unsigned PosCount = 2 * NumSlots;

  bit slot_busy[NumSlots];
  int unsigned closes_taken;
  int unsigned advanced[NumLinks];  // queue index of each link's expected event
  bit bus_valid;
  int unsigned bus_event;
  bit accept_valid;
  bit accept_new;  // the event on the accept bus entered the queue in the cycle before
  int unsigned accept_event;
  int unsigned asked_age[int unsigned];  // cycles each asked-for event has waited
  int unsigned resends;
  bit clash_valid;  // the link took the new accept while the bus brought its window
  int unsigned clash_event;
  int unsigned clash_events[$];  // such accepts that the next one followed at once
  int unsigned clash_resends;  // of them, still asked for in that next cycle

  // QUEUE AND SLOT STATE FROM THE EVENT TABLE
  // Event k sits at queue position k modulo 16, as in the controller after reset.
  // ev_advanced is the expected event of the link furthest behind.
  always_comb begin
    exp      = '0;
    exp.tail = tev_pkg::queue_pos_t'(ev_queued % PosCount);
    for (int unsigned index = ev_advanced; index < ev_queued; index++) begin
      exp.slots[index%NumSlots]     = tev_pkg::slot_t'(ev_slot[index]);
      exp.enabled[ev_slot[index]]   = ev_enabled[index];
      exp.timed_out[ev_slot[index]] = ev_timed_out[index];
      exp.rejected[ev_slot[index]]  = ev_rejected[index];
    end
    exp.load_valid   = bus_valid;
    exp.load_pos     = tev_pkg::queue_pos_t'(bus_event % PosCount);
    exp.load_evt     = ev_evt[bus_event];
    exp.load_bc      = ev_bc[bus_event];
    exp.accept_valid = accept_valid;
    exp.accept_evt   = ev_evt[accept_event];
    exp.accept_bc    = ev_bc[accept_event];
  end

  // COPY BUS
  // The event that enters the queue goes out in the next cycle beside the bus and
  // stays there until the next event enters. On
  // the bus an event a link asks for goes out, unless the bus serves other links in
  // that cycle. Every asked-for event goes out within bus_busy_run + 1 cycles of
  // being asked for, as the controller's rotation sends every index within
  // NumSlots cycles, so the bus serves others only while each asked-for event has
  // that much slack after the ones asked for before it. The oldest is sent first.
  // The bus also serves the link at once after the bus and the accepted event
  // brought it two events, as the rotation then stands at the second one, and when a
  // new accept replaces an event that the link still asks for. An event on the bus
  // is not asked for in that cycle.
  function automatic bit closes_at_once(int unsigned index);
    return index < ev_queued && (!ev_enabled[index] || ev_timed_out[index]);
  endfunction

  // queue index of a position that a link reports
  function automatic int unsigned reported(int unsigned link, tev_pkg::queue_pos_t position);
    return advanced[link] + (int'(position) - advanced[link] % PosCount + PosCount) % PosCount;
  endfunction

  function automatic bit asks(int unsigned link, int unsigned index);
    return (pos[link].need_exp && reported(link, pos[link].pos) == index) ||
        (pos[link].need_next && reported(link, pos[link].next_pos) == index);
  endfunction

  // Queue index of the event in the link's window (place 0) or its second place
  // (place 1), as the copy rules define them, or MaxEvents if there is none.
  function automatic int unsigned places(int unsigned link, int unsigned place);
    int unsigned skip;
    skip = place;
    for (int unsigned index = advanced[link]; index < ev_queued; index++) begin
      if (!closes_at_once(index)) begin
        if (skip == 0) return index;
        skip--;
      end
    end
    return MaxEvents;
  endfunction

  // Events that the link asks for: its window and its second entry.
  // queue index of live, the first event before its deadline
  function automatic int unsigned live_index();
    for (int unsigned index = ev_advanced; index < ev_queued; index++) begin
      if (!ev_timed_out[index]) return index;
    end
    return ev_queued;
  endfunction

  // The controller drops the requests for events in front of live.
  function automatic void add_wants(int unsigned link, ref int unsigned wants[$]);
    int unsigned asked[$];
    if (pos[link].need_exp) asked.push_back(reported(link, pos[link].pos));
    if (pos[link].need_next) asked.push_back(reported(link, pos[link].next_pos));
    foreach (asked[index]) begin
      if (!(bus_valid && bus_event == asked[index]) && !(asked[index] inside {wants}) &&
          asked[index] >= live_index())
        wants.push_back(asked[index]);
    end
  endfunction

  // QUEUE
  // An event enters the queue when a slot is free. A slot is free again once the
  // close of its event has been taken, the earliest the controller could reuse it.
  // Closes come in queue order, so the slot freed is that of the model's next event
  // to close, not the one the link reports.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_queued    <= 0;
      ev_advanced  <= 0;
      closes_taken <= 0;
      bus_valid    <= 0;
      bus_event    <= 0;
      accept_valid <= 0;
      accept_new   <= 0;
      accept_event <= 0;
      asked_age.delete();
      clash_valid <= 1'b0;
      clash_event <= 0;
      resends = 0;
      clash_resends = 0;
      clash_events.delete();
      for (int unsigned link = 0; link < NumLinks; link++) begin
        advanced[link] <= 0;
      end
      for (int slot = 0; slot < NumSlots; slot++) slot_busy[slot] <= 1'b0;
    end else begin
      int unsigned free_slot;
      bit          found;
      int unsigned wants        [$];
      int unsigned ages         [int unsigned];
      int unsigned oldest;
      int unsigned lowest;
      bit          next_valid;
      int unsigned next_event;
      bit          released;
      int unsigned window_event;
      int unsigned second_event;
      bit          window_asked;
      lowest = ev_queued;
      // A link asks for its window event, the first event from its expected one on
      // that it compares a header with, and for the event after it or the next event
      // that it compares a header with. Every position it asks for is a queued event
      // at or after its expected one.
      for (int unsigned link = 0; link < NumLinks; link++) begin
        int unsigned at;
        at = advanced[link];
        if (adv[link]) begin
          if (at >= ev_queued) error($sformatf("link %0d: adv without an expected event", link));
          at++;
          advanced[link] <= at;
        end
        if (at < lowest) lowest = at;
        if (pos[link].need_exp && reported(link, pos[link].pos) >= ev_queued)
          error($sformatf(
                "link %0d: asks for window position %0d outside the queue", link, pos[link].pos));
        if (pos[link].need_next && reported(link, pos[link].next_pos) >= ev_queued)
          error($sformatf(
                "link %0d: asks for second position %0d outside the queue", link, pos[link].next_pos
                ));
      end
      ev_advanced <= lowest;
      found = 1'b0;
      free_slot = 0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (!found && !slot_busy[(slot+ev_queued)%NumSlots]) begin
          found = 1'b1;
          free_slot = (slot + ev_queued) % NumSlots;
        end
      end
      if (close_taken) begin
        if (closes_taken < ev_queued) slot_busy[ev_slot[closes_taken]] <= 1'b0;
        closes_taken <= closes_taken + 1;
      end

      // ages of the events asked for now, and the oldest of them
      wants.delete();
      for (int unsigned link = 0; link < NumLinks; link++) add_wants(link, wants);
      ages.delete();
      oldest = 0;
      foreach (wants[index]) begin
        ages[wants[index]] = asked_age.exists(wants[index]) ? asked_age[wants[index]] + 1 : 0;
        if (index == 0 || ages[wants[index]] > ages[wants[oldest]] ||
            (ages[wants[index]] == ages[wants[oldest]] && wants[index] < wants[oldest]))
          oldest = index;
      end

      if (accept_new && accept_event > 0 && (accept_event - 1) inside {wants}) begin
        // the event that the new accept replaced, still asked for, goes out first
        next_valid = 1'b1;
        next_event = accept_event - 1;
        ages.delete(accept_event - 1);
        resends++;
      end else if (bus_busy_percent != 0 &&
          (wants.size() == 0 || ages[wants[oldest]] + wants.size() <= bus_busy_run) &&
          !(bus_valid && accept_new && accept_event == bus_event + 1) && rng(
              StreamExp
          ) % 100 < bus_busy_percent) begin
        // another link's event, or none
        next_valid = !cfg_bus_busy_blank && ev_queued > ev_advanced + 2 && rng(StreamExp) % 2 == 0;
        next_event = ev_advanced + 2;
      end else if (wants.size() != 0) begin
        next_valid = 1'b1;
        next_event = wants[oldest];
        ages.delete(wants[oldest]);
      end else begin
        next_valid = 1'b0;
        next_event = bus_event;
      end
      bus_valid <= next_valid;
      bus_event <= next_event;

      // ACCEPT ON A COPY
      released = 1'b0;
      if (release_armed) begin
        if (next_valid && next_event == release_copy && asks(0, release_copy)) begin
          released = 1'b1;
          release_fired++;
        end else if (advanced[0] > release_copy) begin
          released = 1'b1;
        end
        if (released) begin
          release_armed = 1'b0;
          if (ev_release < ev_queued + release_burst) ev_release = ev_queued + release_burst;
        end
      end

      // A COPY ON THE BUS IN THE FIRST CYCLE OF AN ACCEPT
      // The link loads one copy a cycle, so a new accept that it takes in a cycle in
      // which the copy bus brings it another copy is not loaded then. When the next
      // accept follows at once, only the resend can bring it in time.
      if (clash_valid && accept_new && accept_event == clash_event + 1) begin
        clash_events.push_back(clash_event);
        if (clash_event inside {wants}) clash_resends++;
      end
      window_event = places(0, 0);
      second_event = places(0, 1);
      window_asked = asks(0, window_event);
      clash_valid <= accept_new && bus_valid && !adv[0] && window_asked &&
          bus_event == window_event && accept_event == second_event;
      clash_event <= accept_event;

      accept_new <= 1'b0;
      if (found && ev_queued < ev_total && ev_queued < ev_release) begin
        ev_slot[ev_queued] <= free_slot;
        slot_busy[free_slot] <= 1'b1;
        ev_queued <= ev_queued + 1;
        accept_valid <= 1'b1;
        accept_new <= 1'b1;
        accept_event <= ev_queued;
      end
      asked_age = ages;
    end
  end

endmodule
