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
  // The copies are kept for the window, the first event from the expected one on
  // that the link will compare a header with, and for the event after it. Copy j
  // holds the queue position of parity j among these two. Events that close without
  // a section need no copy, so the window steps past them one a cycle, and it steps
  // past the expected event once that event's section is open, so the copies of the
  // next section's event come while the open section is still arriving. A step
  // leaves the copy of the next event in place and frees the other. Loads do not
  // depend on this cycle's step, so an event on the bus for two positions ahead is
  // missed in the cycle of a step and asked for again. One copy loads a cycle, from
  // the asked-for event if this link can use it and else from the accepted one, so
  // one aligner serves both. An accepted event missed that way is asked for on the
  // bus, where the rotation takes it in the next cycle, being the index after the
  // one just loaded.
  localparam int unsigned IndexWidth = (Cfg.NumSlots > 1) ? $clog2(Cfg.NumSlots) : 1;
  localparam int unsigned PtrWidth = IndexWidth + 1;

  // section states of tev_link_parse, as in its fsm output
  localparam logic [2:0] ParseBody = 3'd3;
  localparam logic [2:0] ParseEnd2 = 3'd4;

  typedef logic [PtrWidth-1:0] ptr_t;

  typedef struct packed {
    tev_pkg::evt_cnt_t evt;
    tev_pkg::bc_cnt_t  bc;
  } copy_t;

  ptr_t                                at;  // queue position of the expected event
  ptr_t                                win;  // queue position of the window
  logic                                section_open;  // header check done, not closed
  logic                                win_queued;
  tev_pkg::slot_t                      win_slot;
  logic                                win_skip;
  logic                                step;
  logic                                at_window;  // the window is the expected event
  logic                                next_window;  // the window is the event after it
  logic                                load_odd;  // parity of the loaded position
  ptr_t                                load_ahead;
  logic                                load_near;
  ptr_t                                bus_at;
  ptr_t                                bus_ahead;
  logic                                bus_use;
  ptr_t                                accept_at;
  ptr_t                                accept_ahead;
  logic                                accept_use;
  logic             [             1:0] loaded;
  logic             [             1:0] load;
  copy_t                               copy                                             [2];
  tev_pkg::slot_t                      exp_slot;
  ptr_t                                next_at;
  tev_pkg::slot_t                      next_slot;
  logic             [Cfg.NumSlots-1:0] slot_skip;
  logic             [            12:0] bc_sum;
  tev_pkg::bc_cnt_t                    bc_wrap;
  copy_t                               load_copy;

  // WINDOW
  // The parser's state flops tell an open section, so the window leaves the
  // expected event in the cycle after the check that opens its section.
  assign section_open = !fsm[3] && (fsm[2:0] == ParseBody || fsm[2:0] == ParseEnd2);

  for (genvar s = 0; s < Cfg.NumSlots; s++) begin : g_slot_skip
    assign slot_skip[s] = !exp.enabled[s] || exp.timed_out[s];
  end

  assign win_queued = win != ptr_t'(exp.tail);
  assign win_slot = tev_pkg::slot_t'(exp.slots[win[IndexWidth-1:0]]);
  assign win_skip = win_queued && slot_skip[win_slot];
  assign at_window = win == at;
  assign next_window = win == at + 1'b1;
  assign step = at_window ? (adv || section_open) : win_skip;

  // SOURCE
  assign bus_at = ptr_t'(exp.load_pos);
  assign bus_ahead = bus_at - win;
  assign bus_use = exp.load_valid && bus_ahead < ptr_t'(2) && !loaded[bus_at[0]];
  assign accept_at = ptr_t'(exp.tail) - 1'b1;
  assign accept_ahead = accept_at - win;
  assign accept_use = exp.accept_valid && accept_ahead < ptr_t'(2) && !loaded[accept_at[0]];

  assign load_odd = bus_use ? bus_at[0] : accept_at[0];
  assign load_ahead = bus_use ? bus_ahead : accept_ahead;
  assign load_near = bus_use || accept_use;

  // The bunch counter is aligned once, as it is copied.
  assign bc_sum = {1'b0, bus_use ? exp.load_bc : exp.accept_bc} + {1'b0, bc_offset};
  assign load_copy.evt = bus_use ? exp.load_evt : exp.accept_evt;
  assign bc_wrap = bc_sum[11:0] - orbit_len;
  assign load_copy.bc = (bc_sum >= {1'b0, orbit_len}) ? bc_wrap : bc_sum[11:0];

  for (genvar j = 0; j < 2; j++) begin : g_copy
    assign load[j] = load_near && load_odd == (j == 1) && !loaded[j];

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
      at     <= '0;
      win    <= '0;
      loaded <= '0;
    end else begin
      for (int unsigned j = 0; j < 2; j++) begin
        loaded[j] <= (loaded[j] || load[j]) && !(step && win[0] == (j == 1));
      end
      if (adv) begin
        at <= at + 1'b1;
      end
      if (step) begin
        win <= win + 1'b1;
      end
    end
  end

  assign exp_slot  = tev_pkg::slot_t'(exp.slots[at[IndexWidth-1:0]]);
  assign next_at   = at + 1'b1;
  assign next_slot = tev_pkg::slot_t'(exp.slots[next_at[IndexWidth-1:0]]);

  // The parser sees a copy only while it is that of the expected event or of the
  // event after it.
  always_comb begin
    cur                = '0;
    cur.valid          = at != ptr_t'(exp.tail);
    cur.slot           = exp_slot;
    cur.enabled        = exp.enabled[exp_slot];
    cur.timed_out      = exp.timed_out[exp_slot];
    cur.rejected       = exp.rejected[exp_slot];
    cur.next_valid     = cur.valid && next_at != ptr_t'(exp.tail);
    cur.next_enabled   = exp.enabled[next_slot];
    cur.next_rejected  = exp.rejected[next_slot];
    cur.copy           = at[0];
    cur.ready          = at_window && (loaded[at[0]] || (load_near && load_ahead == '0));
    cur.loaded[at[0]]  = at_window && loaded[at[0]];
    cur.loaded[!at[0]] = (at_window || next_window) && loaded[!at[0]];
    for (int unsigned j = 0; j < 2; j++) begin
      cur.evt[j] = copy[j].evt;
      cur.bc[j]  = copy[j].bc;
    end
  end

  always_comb begin
    pos           = '0;
    pos.pos       = tev_pkg::queue_pos_t'(win);
    pos.need_exp  = !loaded[win[0]];
    pos.need_next = !loaded[!win[0]];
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

  // The window never passes an event that the link will compare a header with, so
  // the copies are those of the expected event whenever a header is compared.
  assert property (win - at <= ptr_t'(exp.tail) - at)
  else $error("tev_link_rx: window outside the queue or behind the expected event");

  assert property (cur.valid && cur.enabled && !cur.timed_out && !section_open |-> at_window)
  else $error("tev_link_rx: window left an expected event whose section is not open");

  // A copy is loaded only with the position it stands for, and a loaded copy stays
  // that of a queued event.
  for (genvar j = 0; j < 2; j++) begin : g_copy_checks
    assert property (load[j] |-> load_ahead == ptr_t'(win[0] != (j == 1)))
    else $error("tev_link_rx: copy %0d loaded with another position", j);

    assert property (loaded[j] && win[0] != (j == 1) |-> win_queued &&
                     win + 1'b1 != ptr_t'(exp.tail))
    else $error("tev_link_rx: copy %0d of a next event that is not queued", j);

    assert property (loaded[j] && win[0] == (j == 1) |-> win_queued)
    else $error("tev_link_rx: copy %0d of a window event that is not queued", j);
  end

endmodule
