// Front-end link word driver with idle gaps, link reset and event flag actions.
module tb_link_driver (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_enable,
    input  logic              reset_active,
    output tev_pkg::link_in_t link_in,
    output logic              reset_req,
    output logic              done           // every item sent
);

  import tb_link_rx_pkg::*;

  int unsigned item_index;
  bit          at_edge;  // already at a falling edge, drive without waiting
  int unsigned queue_waits;  // ItemWaitQueued items that had to wait

  assign done = item_index == items.size();

  // IDLE CYCLES
  // An idle cycle is a cycle without valid or one with an IDLE control word.
  task automatic drive_idle();
    link_in = '0;
    if (rng_percent(StreamDriver, cfg_idle_word_percent)) begin
      link_in.valid = 1'b1;
      link_in.ctrl = 1'b1;
      link_in.code_err = rng_percent(StreamDriver, 10);
      link_in.data = {4'h0, 12'(rng(StreamDriver))};
    end
  endtask

  // Events that close without a section are closed by the model as soon as they
  // reach the head of its queue, also while no word is sent.
  task automatic next_cycle();
    if (at_edge) begin
      at_edge = 1'b0;
    end else begin
      @(negedge clk);
      m_cycle++;
    end
    if (timeout_next != 0) begin
      for (int unsigned index = 0; index < timeout_next; index++) ev_timed_out[index] = 1'b1;
      timeout_next = 0;
    end
    model_settle();
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) begin
      next_cycle();
      drive_idle();
    end
  endtask

  // ITEMS
  initial begin
    item_t item;
    link_in    = '0;
    reset_req  = 1'b0;
    item_index = 0;
    at_edge    = 1'b0;
    queue_waits = 0;
    ev_release = MaxEvents;
    release_armed = 1'b0;
    release_fired = 0;
    marks = 0;
    timeout_next = 0;
    @(posedge rst_n);
    ev_release = cfg_initial_release;
    // words before the input is enabled must be ignored
    while (!in_enable) begin
      @(negedge clk);
      link_in.valid = 1'b1;
      link_in.ctrl = rng_percent(StreamDriver, 30);
      link_in.code_err = 1'b0;
      link_in.data = {4'(rng_range(StreamDriver, 0, 2)), 12'(rng(StreamDriver))};
    end
    link_in = '0;
    forever begin
      if (item_index >= items.size()) begin
        next_cycle();
        link_in = '0;
      end else begin
        item = items[item_index];
        case (item.kind)
          ItemWord: begin
            if (!item.no_gap && rng_percent(StreamDriver, cfg_gap_percent)) begin
              idle_cycles(rng_range(StreamDriver, 1, cfg_gap_max));
            end
            next_cycle();
            link_in.valid = 1'b1;
            link_in.ctrl = item.ctrl;
            link_in.code_err = item.code_err;
            link_in.data = item.data;
            model_word(item.ctrl, item.code_err, item.data);
          end
          ItemQuiet: begin
            next_cycle();
            link_in = '0;
            if (item.arg > 1) idle_cycles(item.arg - 1);
          end
          ItemTimeout, ItemReject, ItemTimeoutBelow: begin
            // no_gap leaves out the idle cycles after the flags are set
            idle_cycles(4);
            next_cycle();
            drive_idle();
            if (item.kind == ItemTimeout) ev_timed_out[item.arg] = 1'b1;
            else if (item.kind == ItemReject) ev_rejected[item.arg] = 1'b1;
            else for (int unsigned index = 0; index < item.arg; index++) ev_timed_out[index] = 1'b1;
            model_settle();
            if (!item.no_gap) idle_cycles(4);
          end
          ItemResetWords: begin
            // The word driven before the request is parsed in the request cycle. Each
            // word is modelled one cycle after it is driven, in the cycle it is parsed,
            // and is a reset word if reset_active was high when it was driven.
            bit          pending;
            bit          pending_reset;
            logic [15:0] pending_data;
            bit          pending_ctrl;
            if (!item.no_gap) idle_cycles(4);
            pending = 1'b0;
            for (int unsigned word = 0; word < item.arg; word++) begin
              next_cycle();
              if (word == 1) begin
                reset_req = 1'b1;
                model_link_reset();
              end else begin
                reset_req = 1'b0;
              end
              if (pending) begin
                if (reset_req || pending_reset) model_reset_word(pending_ctrl, pending_data);
                else model_word(pending_ctrl, 1'b0, pending_data);
              end
              pending_ctrl = rng_percent(StreamDriver, 40);
              pending_data = pending_ctrl ? {4'(rng_range(StreamDriver, 0, 4)), 12'h000} :
                  16'(rng(StreamDriver));
              link_in = '0;
              link_in.valid = 1'b1;
              link_in.ctrl = pending_ctrl;
              link_in.data = pending_data;
              pending = 1'b1;
              pending_reset = reset_req || reset_active;
            end
            next_cycle();
            link_in   = '0;
            reset_req = 1'b0;
            if (pending) begin
              if (pending_reset) model_reset_word(pending_ctrl, pending_data);
              else model_word(pending_ctrl, 1'b0, pending_data);
            end
          end
          ItemResetHeader: begin
            // The word is sent from the request cycle on in every cycle with reset_active
            // high, so its last copy is in the last cycle of the reset. Each copy is a
            // reset word, modelled in the cycle after it is sent. The next item starts in
            // the cycle in which reset_active falls.
            idle_cycles(4);
            next_cycle();
            reset_req = 1'b1;
            model_link_reset();
            do begin
              link_in = '0;
              link_in.valid = 1'b1;
              link_in.ctrl = item.ctrl;
              link_in.data = item.data;
              next_cycle();
              reset_req = 1'b0;
              model_reset_word(item.ctrl, item.data);
            end while (reset_active);
            link_in = '0;
            at_edge = 1'b1;
          end
          ItemWordDeadline: begin
            next_cycle();
            link_in.valid = 1'b1;
            link_in.ctrl = 1'b0;
            link_in.code_err = 1'b0;
            link_in.data = item.data;
            next_cycle();
            link_in = '0;
            ev_timed_out[item.arg] = 1'b1;
            model_settle();
            model_word(1'b0, 1'b0, item.data);
          end
          ItemReset: begin
            idle_cycles(4);
            next_cycle();
            link_in   = '0;
            reset_req = 1'b1;
            model_link_reset();
            next_cycle();
            reset_req = 1'b0;
          end
          ItemWaitQueued: begin
            if (ev_queued <= item.arg) queue_waits++;
            while (ev_queued <= item.arg) idle_cycles(1);
          end
          ItemWaitResetDone: begin
            // Stop at the first falling edge with reset_active low and send the next
            // word in that same cycle.
            do begin
              next_cycle();
              link_in = '0;
            end while (reset_active);
            at_edge = 1'b1;
          end
          ItemRelease: begin
            ev_release = item.arg;
          end
          ItemFetchFrom: begin
            m_fetch_from = item.arg;
          end
          ItemReleaseOnCopy: begin
            release_copy  = item.arg;
            release_burst = 32'(item.data);
            release_armed = 1'b1;
          end
          ItemTimeoutNext: begin
            timeout_next = item.arg;
          end
          ItemMark: begin
            marks++;
          end
          default: ;
        endcase
        item_index++;
      end
    end
  end

endmodule
