// Front-end link receiver: checks sections and writes them into paged event memory.
module tev_link_rx #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type link_in_t = tev_pkg::link_in_t,
    parameter type link_exp_t = tev_pkg::link_exp_t,
    parameter type link_pos_t = tev_pkg::link_pos_t,
    parameter type link_cur_t = tev_pkg::link_cur_t,
    parameter type mem_wr_req_t = tev_pkg::mem_wr_req_t,
    parameter type mem_wr_line_t = tev_pkg::mem_wr_line_t,
    parameter type next_wr_t = tev_pkg::next_wr_t,
    parameter type sec_close_t = tev_pkg::sec_close_t
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // configuration, stable while any event is in flight
    input  logic                                                  in_enable,
    input  tev_pkg::sec_len_t                                     cap,
    input  tev_pkg::bc_cnt_t                                      bc_offset,
    input  tev_pkg::bc_cnt_t                                      orbit_len,
    input  logic                                                  reset_req,
    output logic                                                  reset_active,
    // front-end link
    input  link_in_t                                              link_in,
    // expected events
    input  link_exp_t                                             exp,
    output link_pos_t                                             pos,
    output link_cur_t                                             cur,
    // spare refills
    output logic                                                  page_req,
    input  logic                                                  page_grant,
    input  tev_pkg::page_t                                        grant_page,
    // chain writes
    output logic                                                  next_wr_valid,
    output next_wr_t                                              next_wr,
    input  logic                                                  next_wr_ready,
    // line writes
    output logic                                                  mem_wr_valid,
    output mem_wr_req_t                                           mem_wr,
    input  logic                                                  mem_wr_ready,
    output logic                [$clog2(Cfg.LineFifoDepth+1)-1:0] fifo_level,
    output mem_wr_line_t                                          mem_line,
    // section close
    output logic                                                  close_valid,
    output sec_close_t                                            close,
    input  logic                                                  close_ready,
    // counter pulses
    output tev_pkg::link_ev_t                                     events,
    // state of the section FSM
    output tev_pkg::fsm_state_t                                   fsm
);

  logic                word_valid;
  tev_pkg::link_word_t word_data;
  logic                word_first;
  logic                word_hold;
  logic                word_drop;
  tev_pkg::slot_t      close_slot;
  tev_pkg::sec_flags_t close_flags;
  logic                close_enabled;
  logic                close_data;
  logic                data_valid;
  tev_pkg::sec_len_t   data_len;
  tev_pkg::crc_t       data_crc;
  tev_pkg::sec_flags_t data_flags;
  logic                store_idle;
  logic                adv;  // closes the expected event

  // EXPECTED EVENT COPIES
  // The link keeps two entries in queue order, each a queue position with a copy of
  // its event: the window, which is the first event from the expected one that the
  // link does not close without a section, and the next such event after it. The
  // window stays on the expected event until that event closes, so its copy is there
  // for the whole of its section. A scout walks ahead over the events that close
  // without a section, one a cycle, and stops at the next event that the link will
  // compare a header with. It hands that event to the first free entry, also in the
  // cycle in which the window's event closes and the second entry becomes the window,
  // so the copy of the next section's event is asked for while the section before it
  // is still arriving.
  // A header that is not of the window event is compared with the event after the
  // expected one. When the link closes that event without a section, the second entry
  // fetches it instead, for as long as the check waits for it, and fetches its own
  // event again afterwards.
  // One copy loads a cycle, from the asked-for event if this link can use it and else
  // from the last accepted one, so one aligner serves both. The last accepted event
  // stays on its bus until the next accept, and the controller resends it if an
  // accept replaces it while it is asked for, so a copy that the asked-for one
  // displaces loads in a later cycle. Loads do not depend on a close in the same
  // cycle, so an entry that the scout fills in the cycle of a shift loads from the
  // next cycle on, from either bus.
  // The controller sends no copy of an event past its link deadline, so the copies of
  // overdue entries, which close one a cycle, do not take the aligner.
  localparam int unsigned IndexWidth = (Cfg.NumSlots > 1) ? $clog2(Cfg.NumSlots) : 1;
  localparam int unsigned PtrWidth = IndexWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  typedef struct packed {
    tev_pkg::evt_cnt_t evt;
    tev_pkg::bc_cnt_t  bc;
  } copy_t;

  ptr_t                                at;  // queue position of the expected event
  ptr_t                                next_at;
  logic                                sel;  // copy of the window
  ptr_t                                win_pos;
  logic                                win_held;
  logic                                win_loaded;
  ptr_t                                second_pos;
  logic                                second_held;
  logic                                second_loaded;
  logic                                ahead_q;  // second entry fetches the event after
  logic                                next_wait;  // from the parser
  ptr_t                                scout;
  logic                                scout_queued;
  tev_pkg::slot_t                      scout_slot;
  logic                                scout_found;  // the scout stands on an event to hand on
  logic                                at_window;  // the window is the expected event
  logic                                shift;  // the window's event closes
  logic                                second_used;  // the second entry has a target
  ptr_t                                second_target;
  logic                                fill_window;
  logic                                fill_second;
  logic                                want_window;
  logic                                want_second;
  ptr_t                                window_match;
  ptr_t                                second_match;
  ptr_t                                bus_at;
  ptr_t                                accept_at;
  logic                                bus_window;
  logic                                bus_second;
  logic                                accept_window;
  logic                                accept_second;
  logic                                bus_use;
  logic                                load_window;
  logic                                load_second;
  logic             [             1:0] load;
  copy_t                               copy                                                    [2];
  tev_pkg::slot_t                      exp_slot;
  tev_pkg::slot_t                      next_slot;
  logic             [Cfg.NumSlots-1:0] slot_skip;
  logic             [            12:0] bc_sum;
  tev_pkg::bc_cnt_t                    bc_wrap;
  copy_t                               load_copy;

  for (genvar s = 0; s < Cfg.NumSlots; s++) begin : g_slot_skip
    assign slot_skip[s] = !exp.enabled[s] || exp.timed_out[s];
  end

  // ENTRIES
  // The event after the expected one is fetched only while the window is the
  // expected event, so it is next_at.
  assign next_at       = at + 1'b1;
  assign at_window     = win_held && win_pos == at;
  assign shift         = adv && at_window;
  assign second_used   = second_held || ahead_q;
  assign second_target = ahead_q ? next_at : second_pos;

  // SCOUT
  assign scout_queued  = scout - at < ptr_t'(exp.tail) - at;
  assign scout_slot    = tev_pkg::slot_t'(exp.slots[scout[IndexWidth-1:0]]);
  assign scout_found   = scout_queued && !slot_skip[scout_slot];

  // A second entry that fetches the event after the expected one takes the scout's
  // event only if that is the same event.
  assign fill_window   = scout_found && !win_held;
  assign fill_second   = scout_found && win_held && !second_held && !(ahead_q && scout != next_at);

  // SOURCE
  assign want_window   = !win_loaded && (win_held || fill_window);
  assign want_second   = !second_loaded && (second_used || fill_second);
  assign window_match  = win_held ? win_pos : scout;
  assign second_match  = second_used ? second_target : scout;
  assign bus_at        = ptr_t'(exp.load_pos);
  assign accept_at     = ptr_t'(exp.tail) - 1'b1;
  assign bus_window    = exp.load_valid && want_window && bus_at == window_match;
  assign bus_second    = exp.load_valid && want_second && bus_at == second_match;
  assign accept_window = exp.accept_valid && want_window && accept_at == window_match;
  assign accept_second = exp.accept_valid && want_second && accept_at == second_match;
  assign bus_use       = bus_window || bus_second;
  assign load_window   = bus_window || (!bus_use && accept_window);
  assign load_second   = bus_second || (!bus_use && !accept_window && accept_second);
  assign load[0]       = sel ? load_second : load_window;
  assign load[1]       = sel ? load_window : load_second;

  // The bunch counter is aligned once, as it is copied.
  assign bc_sum        = {1'b0, bus_use ? exp.load_bc : exp.accept_bc} + {1'b0, bc_offset};
  assign load_copy.evt = bus_use ? exp.load_evt : exp.accept_evt;
  assign bc_wrap       = bc_sum[11:0] - orbit_len;
  assign load_copy.bc  = (bc_sum >= {1'b0, orbit_len}) ? bc_wrap : bc_sum[11:0];

  for (genvar j = 0; j < 2; j++) begin : g_copy
    tev_gated_reg #(
        .data_t(copy_t)
    ) u_copy (
        .clk   (clk),
        .enable(load[j]),
        .d     (load_copy),
        .q     (copy[j])
    );
  end

  // In a shift the second entry becomes the window and the scout's event the second
  // entry. The second copy stays only while its target does not change, which it does
  // not when a fetch of the event after the expected one starts or ends on a second
  // entry that holds that event already.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at            <= '0;
      sel           <= 1'b0;
      win_pos       <= '0;
      win_held      <= 1'b0;
      win_loaded    <= 1'b0;
      second_pos    <= '0;
      second_held   <= 1'b0;
      second_loaded <= 1'b0;
      ahead_q       <= 1'b0;
      scout         <= '0;
    end else begin
      if (adv) begin
        at <= next_at;
      end
      ahead_q <= next_wait;
      if (shift) begin
        sel           <= !sel;
        second_loaded <= 1'b0;
        if (second_held) begin
          win_pos     <= second_pos;
          win_loaded  <= (second_loaded || load_second) && !ahead_q;
          second_pos  <= scout;
          second_held <= scout_found;
        end else begin
          win_pos    <= scout;
          win_held   <= scout_found;
          win_loaded <= load_second && !ahead_q;
        end
      end else begin
        win_loaded <= win_loaded || load_window;
        second_loaded <= (second_loaded || load_second) &&
            (ahead_q == next_wait || (second_held && second_pos == next_at));
        if (fill_window) begin
          win_pos  <= scout;
          win_held <= 1'b1;
        end else if (fill_second) begin
          second_pos  <= scout;
          second_held <= 1'b1;
        end
      end
      if (scout_queued && (scout_found ? shift || fill_window || fill_second : 1'b1)) begin
        scout <= scout + 1'b1;
      end
    end
  end

  assign exp_slot  = tev_pkg::slot_t'(exp.slots[at[IndexWidth-1:0]]);
  assign next_slot = tev_pkg::slot_t'(exp.slots[next_at[IndexWidth-1:0]]);

  // The parser sees the window's copy only while the window is the expected event,
  // and the second copy only while it is that of the event after it.
  always_comb begin
    cur               = '0;
    cur.valid         = at != ptr_t'(exp.tail);
    cur.slot          = exp_slot;
    cur.enabled       = exp.enabled[exp_slot];
    cur.timed_out     = exp.timed_out[exp_slot];
    cur.rejected      = exp.rejected[exp_slot];
    cur.next_valid    = cur.valid && next_at != ptr_t'(exp.tail);
    cur.next_enabled  = exp.enabled[next_slot];
    cur.next_rejected = exp.rejected[next_slot];
    cur.copy          = sel;
    cur.ready         = at_window && (win_loaded || load_window);
    cur.loaded[sel]   = at_window && win_loaded;
    cur.loaded[!sel]  = at_window && second_loaded && (ahead_q || second_pos == next_at);
    for (int unsigned j = 0; j < 2; j++) begin
      cur.evt[j] = copy[j].evt;
      cur.bc[j]  = copy[j].bc;
    end
  end

  // requests on the copy bus
  always_comb begin
    pos           = '0;
    pos.pos       = tev_pkg::queue_pos_t'(win_pos);
    pos.need_exp  = win_held && !win_loaded;
    pos.next_pos  = tev_pkg::queue_pos_t'(second_target);
    pos.need_next = second_used && !second_loaded;
  end

  // PARSER
  tev_link_parse #(
      .Cfg       (Cfg),
      .link_in_t (link_in_t),
      .link_cur_t(link_cur_t)
  ) u_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_enable    (in_enable),
      .cap          (cap),
      .orbit_len    (orbit_len),
      .reset_req    (reset_req),
      .reset_active (reset_active),
      .store_idle   (store_idle),
      .link_in      (link_in),
      .exp          (cur),
      .adv          (adv),
      .next_wait    (next_wait),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .word_first   (word_first),
      .word_hold    (word_hold),
      .word_drop    (word_drop),
      .close_slot   (close_slot),
      .close_flags  (close_flags),
      .close_enabled(close_enabled),
      .close_data   (close_data),
      .data_valid   (data_valid),
      .data_len     (data_len),
      .data_crc     (data_crc),
      .data_flags   (data_flags),
      .events       (events),
      .fsm          (fsm)
  );

  // STORE
  tev_link_store #(
      .Cfg          (Cfg),
      .mem_wr_req_t (mem_wr_req_t),
      .mem_wr_line_t(mem_wr_line_t),
      .next_wr_t    (next_wr_t),
      .sec_close_t  (sec_close_t)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .cap          (cap),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .word_first   (word_first),
      .word_hold    (word_hold),
      .word_drop    (word_drop),
      .close_push   (adv),
      .close_slot   (close_slot),
      .close_flags  (close_flags),
      .close_enabled(close_enabled),
      .close_data   (close_data),
      .data_valid   (data_valid),
      .data_len     (data_len),
      .data_crc     (data_crc),
      .data_flags   (data_flags),
      .idle         (store_idle),
      .page_req     (page_req),
      .page_grant   (page_grant),
      .grant_page   (grant_page),
      .next_wr_valid(next_wr_valid),
      .next_wr      (next_wr),
      .next_wr_ready(next_wr_ready),
      .mem_wr_valid (mem_wr_valid),
      .mem_wr       (mem_wr),
      .mem_wr_ready (mem_wr_ready),
      .fifo_level   (fifo_level),
      .mem_line     (mem_line),
      .close_valid  (close_valid),
      .close        (close),
      .close_ready  (close_ready)
  );

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property ($fell(reset_active) |-> $past(store_idle))
  else $error("tev_link_rx: link reset ended with lines or closes left");

  assert property (reset_active |-> !adv)
  else $error("tev_link_rx: close during a link reset");

  assert property (adv |-> cur.valid)
  else $error("tev_link_rx: close without an expected event");

  // The entries stand in queue order from the expected event on: the window is the
  // expected event or an event behind it, the second entry is behind the window, and
  // the scout is behind both. Every held entry is a queued event.
  function automatic ptr_t from_at(ptr_t position);
    return position - at;
  endfunction

  assert property (from_at(scout) <= from_at(ptr_t'(exp.tail)))
  else $error("tev_link_rx: scout outside the queue");

  assert property (win_held |-> from_at(
      win_pos
  ) < from_at(
      ptr_t'(exp.tail)
  ) && from_at(
      win_pos
  ) < from_at(
      scout
  ))
  else $error("tev_link_rx: window outside the queue or past the scout");

  assert property (second_held |-> win_held && from_at(
      win_pos
  ) < from_at(
      second_pos
  ) && from_at(
      second_pos
  ) < from_at(
      scout
  ))
  else $error("tev_link_rx: second entry out of order");

  assert property (!win_held |-> !win_loaded && !second_held)
  else $error("tev_link_rx: copy or second entry without a window");

  assert property (second_loaded |-> second_used)
  else $error("tev_link_rx: second copy kept without a target");

  // An expected event that the link compares a header with is the window, except in
  // the cycle in which the scout hands it on.
  assert property (cur.valid && cur.enabled && !cur.timed_out |-> at_window ||
                   (!win_held && scout == at))
  else $error("tev_link_rx: expected event with a section is not the window");

  // The window stays on the expected event while its section is open.
  assert property (!fsm[3] && fsm[2:0] inside {3'd3, 3'd4} && cur.valid && !cur.timed_out |->
                   at_window)
  else $error("tev_link_rx: window left the expected event of an open section");

  assert property (ahead_q |-> at_window)
  else $error("tev_link_rx: second entry fetches the event after while the window is not expected");

endmodule
