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
  // The link keeps two entries in order, each a queue position with a copy of its
  // event: the window, which is the first event from the expected one that the link
  // does not close without a section, and the next such event after it. The window
  // stays on the expected event until that event closes, so its copy is there for the
  // whole of its section. A scout walks ahead over the events that close without a
  // section, one a cycle, and stops at the next event that the link will compare a
  // header with. It hands that event to the first free entry, also in the cycle in
  // which the window's event closes and the entries shift, so the copy of the next
  // section's event is asked for while the section before it is still arriving.
  // A header that is not of the window event is compared with the event after the
  // expected one. When the link closes that event without a section, the second entry
  // fetches it instead, for as long as the check waits for it, and fetches its own
  // event again afterwards.
  // One copy loads a cycle, from the asked-for event if this link can use it and else
  // from the accepted one, so one aligner serves both. Loads do not depend on a close
  // in the same cycle: an entry that the scout fills in the cycle of a shift loads
  // from the next cycle on.
  localparam int unsigned IndexWidth = (Cfg.NumSlots > 1) ? $clog2(Cfg.NumSlots) : 1;
  localparam int unsigned PtrWidth = IndexWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  typedef struct packed {
    tev_pkg::evt_cnt_t evt;
    tev_pkg::bc_cnt_t  bc;
  } copy_t;

  ptr_t                                at;  // queue position of the expected event
  logic                                sel;  // entry of the window
  logic             [             1:0] held;  // entry holds a queue position
  ptr_t                                entry_pos                                               [2];
  logic             [             1:0] loaded;  // copy of the entry's target
  ptr_t                                scout;
  logic                                ahead_q;  // second entry fetches the event after
  logic                                next_wait;  // from the parser
  ptr_t                                win;
  ptr_t                                next_at;
  logic                                at_window;  // the window is the expected event
  logic                                shift;  // the window's event closes
  logic             [             1:0] in_use;  // entry has a target
  ptr_t                                target                                                  [2];
  logic                                scout_queued;
  tev_pkg::slot_t                      scout_slot;
  logic                                scout_found;  // the scout stands on an event to hand on
  logic                                reserved;  // second entry held for the event after
  logic                                fill;  // the scout hands its event on without a shift
  logic                                fill_entry;
  logic             [             1:0] want;  // entry still needs its copy
  ptr_t                                want_pos                                                [2];
  ptr_t                                bus_at;
  ptr_t                                accept_at;
  logic             [             1:0] bus_hit;
  logic             [             1:0] accept_hit;
  logic                                bus_use;
  logic                                load_near;
  logic                                load_entry;
  logic             [             1:0] load;
  copy_t                               copy                                                    [2];
  logic                                sel_next;
  logic             [             1:0] held_next;
  ptr_t                                entry_pos_next                                          [2];
  ptr_t                                scout_next;
  logic             [             1:0] in_use_next;
  ptr_t                                target_next                                             [2];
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
  assign win       = entry_pos[sel];
  assign next_at   = at + 1'b1;
  assign at_window = held[sel] && win == at;
  assign shift     = adv && at_window;

  for (genvar j = 0; j < 2; j++) begin : g_target
    assign in_use[j] = held[j] || (sel != (j == 1) && ahead_q);
    assign target[j] = (sel != (j == 1) && ahead_q) ? win + 1'b1 : entry_pos[j];
  end

  // SCOUT
  assign scout_queued = scout - at < ptr_t'(exp.tail) - at;
  assign scout_slot   = tev_pkg::slot_t'(exp.slots[scout[IndexWidth-1:0]]);
  assign scout_found  = scout_queued && !slot_skip[scout_slot];

  // The second entry held for the event after the expected one takes the scout's
  // event only if that is the same event.
  assign reserved     = ahead_q && scout != win + 1'b1;
  assign fill         = scout_found && (!held[sel] || (!held[!sel] && !reserved));
  assign fill_entry   = held[sel] ? !sel : sel;

  always_comb begin
    logic push;
    sel_next       = sel;
    held_next      = held;
    entry_pos_next = entry_pos;
    scout_next     = scout;
    if (shift) begin
      held_next[sel] = 1'b0;
      sel_next       = !sel;
    end
    push = scout_found && (!held_next[sel_next] ||
                           (!held_next[!sel_next] && !(reserved && !shift)));
    if (push) begin
      if (!held_next[sel_next]) begin
        held_next[sel_next]      = 1'b1;
        entry_pos_next[sel_next] = scout;
      end else begin
        held_next[!sel_next]      = 1'b1;
        entry_pos_next[!sel_next] = scout;
      end
      scout_next = scout + 1'b1;
    end else if (scout_queued && !scout_found) begin
      scout_next = scout + 1'b1;
    end
    for (int unsigned j = 0; j < 2; j++) begin
      logic second;
      second         = sel_next != (j == 1);
      in_use_next[j] = held_next[j] || (second && next_wait);
      target_next[j] = (second && next_wait) ? entry_pos_next[sel_next] + 1'b1 : entry_pos_next[j];
    end
  end

  // SOURCE
  // An entry wants the copy of its target, and a free entry that the scout fills
  // wants the scout's event.
  for (genvar j = 0; j < 2; j++) begin : g_want
    assign want[j]     = !loaded[j] && (in_use[j] || (fill && fill_entry == (j == 1)));
    assign want_pos[j] = in_use[j] ? target[j] : scout;
  end

  assign bus_at    = ptr_t'(exp.load_pos);
  assign accept_at = ptr_t'(exp.tail) - 1'b1;

  for (genvar j = 0; j < 2; j++) begin : g_hit
    assign bus_hit[j]    = exp.load_valid && want[j] && bus_at == want_pos[j];
    assign accept_hit[j] = exp.accept_valid && want[j] && accept_at == want_pos[j];
  end

  assign bus_use    = bus_hit != '0;
  assign load_near  = bus_use || accept_hit != '0;
  assign load_entry = bus_use ? !bus_hit[0] : !accept_hit[0];

  // The bunch counter is aligned once, as it is copied.
  assign bc_sum = {1'b0, bus_use ? exp.load_bc : exp.accept_bc} + {1'b0, bc_offset};
  assign load_copy.evt = bus_use ? exp.load_evt : exp.accept_evt;
  assign bc_wrap = bc_sum[11:0] - orbit_len;
  assign load_copy.bc = (bc_sum >= {1'b0, orbit_len}) ? bc_wrap : bc_sum[11:0];

  for (genvar j = 0; j < 2; j++) begin : g_copy
    assign load[j] = load_near && load_entry == (j == 1);

    tev_gated_reg #(
        .data_t(copy_t)
    ) u_copy (
        .clk   (clk),
        .enable(load[j]),
        .d     (load_copy),
        .q     (copy[j])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at        <= '0;
      sel       <= 1'b0;
      held      <= '0;
      entry_pos <= '{default: '0};
      loaded    <= '0;
      scout     <= '0;
      ahead_q   <= 1'b0;
    end else begin
      // A copy stays only while its entry keeps the target that it was loaded for.
      for (int unsigned j = 0; j < 2; j++) begin
        loaded[j] <= (loaded[j] || load[j]) && in_use_next[j] && target_next[j] == want_pos[j];
      end
      if (adv) begin
        at <= next_at;
      end
      sel       <= sel_next;
      held      <= held_next;
      entry_pos <= entry_pos_next;
      scout     <= scout_next;
      ahead_q   <= next_wait;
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
    cur.ready         = at_window && (loaded[sel] || load[sel]);
    cur.loaded[sel]   = at_window && loaded[sel];
    cur.loaded[!sel]  = at_window && in_use[!sel] && target[!sel] == next_at && loaded[!sel];
    for (int unsigned j = 0; j < 2; j++) begin
      cur.evt[j] = copy[j].evt;
      cur.bc[j]  = copy[j].bc;
    end
  end

  // Requests on the copy bus: the window's event first, and the second entry's event
  // with it when that is the event after the window.
  always_comb begin
    logic need_win;
    logic need_second;
    need_win    = held[sel] && !loaded[sel];
    need_second = in_use[!sel] && !loaded[!sel];
    pos         = '0;
    pos.pos     = tev_pkg::queue_pos_t'(held[sel] ? win : scout);
    if (need_second && target[!sel] == win + 1'b1) begin
      pos.need_exp  = need_win;
      pos.need_next = 1'b1;
    end else if (need_win || !need_second) begin
      pos.need_exp = need_win;
    end else begin
      pos.pos      = tev_pkg::queue_pos_t'(target[!sel]);
      pos.need_exp = 1'b1;
    end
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
  function automatic ptr_t from_at(ptr_t p);
    return p - at;
  endfunction

  assert property (from_at(scout) <= from_at(ptr_t'(exp.tail)))
  else $error("tev_link_rx: scout outside the queue");

  assert property (held[!sel] |-> held[sel])
  else $error("tev_link_rx: second entry held without a window");

  for (genvar j = 0; j < 2; j++) begin : g_entry_checks
    assert property (held[j] |-> from_at(
        entry_pos[j]
    ) < from_at(
        ptr_t'(exp.tail)
    ) && from_at(
        entry_pos[j]
    ) < from_at(
        scout
    ))
    else $error("tev_link_rx: entry %0d outside the queue or past the scout", j);

    assert property (loaded[j] |-> in_use[j])
    else $error("tev_link_rx: copy %0d kept for an entry without a target", j);
  end

  assert property (held[!sel] |-> from_at(win) < from_at(entry_pos[!sel]))
  else $error("tev_link_rx: second entry in front of the window");

  // An expected event that the link compares a header with is the window, except in
  // the cycle in which the scout hands it on.
  assert property (cur.valid && cur.enabled && !cur.timed_out |-> at_window ||
                   (!held[sel] && scout == at))
  else $error("tev_link_rx: expected event with a section is not the window");

  // The window stays on the expected event while its section is open.
  assert property (!fsm[3] && fsm[2:0] inside {3'd3, 3'd4} && cur.valid && !cur.timed_out |->
                   at_window)
  else $error("tev_link_rx: window left the expected event of an open section");

  assert property (ahead_q |-> at_window)
  else $error("tev_link_rx: second entry fetches the event after while the window is not expected");

endmodule
