// Unit testbench of tev_link_rx with a reference model of the link rules.
module tb_link_rx;

  import tev_pkg::*;
  import tb_link_rx_pkg::*;
  import tev_tb_report_pkg::*;

  localparam int unsigned LevelWidth = $clog2(TevCfgDefault.LineFifoDepth + 1);

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic in_enable;

  tev_tb_clock u_clock (.clk(clk));

  // DEVICE UNDER TEST
  sec_len_t                      cap;
  bc_cnt_t                       bc_offset;
  bc_cnt_t                       orbit_len;
  logic                          reset_req;
  logic                          reset_active;
  link_in_t                      link_in;
  link_exp_t                     exp;
  link_pos_t                     pos;
  link_cur_t                     cur;
  logic                          adv;
  logic                          page_req;
  logic                          page_grant;
  page_t                         grant_page;
  logic                          next_wr_valid;
  next_wr_t                      next_wr;
  logic                          next_wr_ready;
  logic                          mem_wr_valid;
  mem_wr_req_t                   mem_wr;
  mem_wr_line_t                  mem_wr_line;
  logic                          mem_wr_ready;
  logic         [LevelWidth-1:0] fifo_level;
  logic                          close_valid;
  sec_close_t                    close;
  logic                          close_ready;
  link_ev_t                      events;
  fsm_state_t                    fsm;

  tev_link_rx u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_enable    (in_enable),
      .cap          (cap),
      .bc_offset    (bc_offset),
      .orbit_len    (orbit_len),
      .reset_req    (reset_req),
      .reset_active (reset_active),
      .link_in      (link_in),
      .exp          (exp),
      .pos          (pos),
      .cur          (cur),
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
      .mem_line     (mem_wr_line),
      .close_valid  (close_valid),
      .close        (close),
      .close_ready  (close_ready),
      .events       (events),
      .fsm          (fsm)
  );

  // BUS-FUNCTIONAL MODELS
  logic        driver_done;
  int unsigned spare_pages;
  int unsigned used_pages;
  int unsigned closes_checked;

  tb_link_driver u_driver (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_enable   (in_enable),
      .reset_active(reset_active),
      .link_in     (link_in),
      .reset_req   (reset_req),
      .done        (driver_done)
  );

  // closes of the expected event, from inside the receiver
  assign adv = u_dut.adv;

  tb_link_exp u_exp (
      .clk             (clk),
      .rst_n           (rst_n),
      .adv             (adv),
      .pos             (pos),
      .exp             (exp),
      .close_taken     (close_valid && close_ready),
      .bus_busy_percent(cfg_bus_busy_percent),
      .bus_busy_run    (cfg_bus_busy_run)
  );

  // The copies of the expected and next events are those of the event table.
  int unsigned copy_waits;  // cycles in which a header check waits for a copy
  bit          check_open_copy;  // every cycle of an open section
  int unsigned open_copy_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned copy = 0; copy < 2; copy++) begin
        int unsigned index;
        index = ev_advanced + ((copy == int'(cur.copy)) ? 0 : 1);
        if (cur.loaded[copy] && (index >= ev_queued || cur.evt[copy] != ev_evt[index] ||
                                 cur.bc[copy] != aligned_bc(
                ev_bc[index]
            ))) begin
          error($sformatf("copy %0d differs from event %0d", copy, index));
        end
      end
      // While the section of the expected event is open (check made, not closed), the
      // copy that the pattern lane plays from stays that of the expected event.
      if (check_open_copy && !fsm[3] && fsm[2:0] inside {3'd3, 3'd4} && cur.valid &&
          !cur.timed_out) begin
        open_copy_cycles++;
        if (!cur.ready || !cur.loaded[cur.copy] || ev_advanced >= ev_queued ||
            cur.evt[cur.copy] != ev_evt[ev_advanced] ||
            cur.bc[cur.copy] != aligned_bc(
                ev_bc[ev_advanced]
            ))
          error($sformatf(
                "open section of event %0d: ready %0d, loaded %0d, copy %0d holds event counter %06h bunch %03h",
                ev_advanced,
                cur.ready,
                cur.loaded[cur.copy],
                cur.copy,
                cur.evt[cur.copy],
                cur.bc[cur.copy]
                ));
      end
      if (u_dut.u_parse.checking && u_dut.u_parse.header_ok && cur.valid && !u_dut.u_parse.skip &&
          (!u_dut.u_parse.exp_known ||
          (cur.next_valid && !u_dut.u_parse.next_known && !u_dut.u_parse.evt_is_expected))) begin
        copy_waits++;
      end
    end
  end

  tb_link_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .page_req     (page_req),
      .page_grant   (page_grant),
      .grant_page   (grant_page),
      .next_wr_valid(next_wr_valid),
      .next_wr      (next_wr),
      .next_wr_ready(next_wr_ready),
      .mem_wr_valid (mem_wr_valid),
      .mem_wr       (mem_wr),
      .mem_wr_ready (mem_wr_ready),
      .mem_wr_line  (mem_wr_line),
      .spare_pages  (spare_pages),
      .used_pages   (used_pages)
  );

  tb_link_desc u_desc (
      .clk           (clk),
      .rst_n         (rst_n),
      .close_valid   (close_valid),
      .close         (close),
      .close_ready   (close_ready),
      .closes_checked(closes_checked)
  );

  // QUEUE POSITIONS
  // Queue index of a position, counted from the link's expected event.
  function automatic int unsigned queue_index(queue_pos_t position);
    return ev_advanced + (int'(position) - ev_advanced % (2 * NumSlots) + 2 * NumSlots) %
        (2 * NumSlots);
  endfunction

  function automatic bit asks_for(int unsigned index);
    return (pos.need_exp && queue_index(pos.pos) == index) ||
        (pos.need_next && queue_index(pos.next_pos) == index);
  endfunction

  // Queue index of the place-th queued event from the expected one that the link does
  // not close without a section, or MaxEvents.
  function automatic int unsigned place_event(int unsigned place);
    int unsigned skip;
    skip = place;
    for (int unsigned index = ev_advanced; index < ev_queued; index++) begin
      if (ev_enabled[index] && !ev_timed_out[index]) begin
        if (skip == 0) return index;
        skip--;
      end
    end
    return MaxEvents;
  endfunction

  // Rounds that end on a mark item: whether a section is sent for every event, and
  // the stray count of the stray sections.
  bit round_complete[$];
  int unsigned round_stray_words[$];

  // MONITORS
  int unsigned dut_events[8];
  int unsigned cycle;
  int unsigned adv_count;
  int unsigned adv_cycle[MaxEvents];
  int unsigned outstanding;  // closes decided and not yet taken
  int unsigned max_outstanding;
  int unsigned max_fifo_level;
  int unsigned wait_cycles;  // cycles with a waiting header check (snapshot bit 3)
  int unsigned ahead_skips;  // headers ahead by one whose event then closed at once
  int unsigned skips_held;  // of them, with words held
  int unsigned late_closes[3];  // held-back closes with data: HEADER, END pair, after it
  int unsigned fetch_decided_seen;
  int unsigned next_bus_waits;  // a check waits for the next copy while it is on the bus
  bit missing_due;  // the model decided a header ahead by one in the cycle before
  bit check_stray_timing;  // stray counts as the model adds them, one a cycle
  int unsigned stray_modelled;  // model stray count at the last clock edge
  int unsigned stray_held;  // counts of a header that waits for a fetched copy
  int unsigned stray_owed;  // counts added and not yet pulsed
  int unsigned stray_pulsed[2];  // modelled pulses at the last two clock edges
  int unsigned live_before;  // queue index of the first event before its deadline
  int unsigned dead_front_cycles;  // cycles with events past their deadline in front of live
  bit bus_brought[int unsigned];  // events whose copy the link took from the copy bus
  bit shift_valid;  // a shift took the new accept while the bus brought the new window
  int unsigned shift_event;
  int unsigned shift_events[$];
  int unsigned shift_asked;  // of them, asked for in the cycle after
  int unsigned marks_seen;
  int unsigned mark_dut[8];  // event counters at the last mark
  int unsigned mark_model[8];
  int unsigned rounds_checked;
  int unsigned load_index;
  int unsigned second_place;
  int unsigned third_place;
  bit load_asked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
      copy_waits = 0;
      open_copy_cycles = 0;
      adv_count = 0;
      outstanding = 0;
      max_outstanding = 0;
      max_fifo_level = 0;
      wait_cycles = 0;
      ahead_skips = 0;
      skips_held = 0;
      fetch_decided_seen = 0;
      next_bus_waits = 0;
      missing_due = 1'b0;
      stray_modelled = 0;
      stray_held = 0;
      stray_owed = 0;
      stray_pulsed = '{0, 0};
      live_before = 0;
      dead_front_cycles = 0;
      bus_brought.delete();
      shift_valid = 1'b0;
      shift_event = 0;
      shift_events.delete();
      shift_asked = 0;
      marks_seen = 0;
      rounds_checked = 0;
      for (int index = 0; index < 3; index++) late_closes[index] = 0;
      for (int index = 0; index < 8; index++) begin
        dut_events[index] = 0;
        mark_dut[index]   = 0;
        mark_model[index] = 0;
      end
    end else begin
      cycle++;
      for (int index = 0; index < 8; index++) if (events[index]) dut_events[index]++;
      if (adv) begin
        adv_cycle[adv_count] = cycle;
        adv_count++;
      end
      outstanding = outstanding + 32'(adv) - 32'(close_valid && close_ready);
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (32'(fifo_level) > max_fifo_level) max_fifo_level = 32'(fifo_level);
      if (fsm[3]) wait_cycles++;
      if (u_dut.u_parse.ahead && ev_timed_out[ev_advanced+1])
        error("test sets a deadline out of queue order");
      if (u_dut.u_parse.wait_next && exp.load_valid &&
          32'(exp.load_pos) == (ev_advanced + 1) % (2 * NumSlots))
        next_bus_waits++;
      if (u_dut.u_parse.ahead && !cur.next_enabled) begin
        ahead_skips++;
        if (u_dut.u_parse.check && u_dut.u_parse.sec_len != '0) skips_held++;
      end
      if ((expect_no_loss && (events[LINK_EV_STRAY] || events[LINK_EV_MISSING])) ||
          (expect_no_stray && events[LINK_EV_STRAY]))
        error($sformatf(
              "section lost: stray %0d, MISSING %0d, expected event %0d",
              events[LINK_EV_STRAY],
              events[LINK_EV_MISSING],
              ev_advanced
              ));
      // The expected event closes MISSING in the cycle of the check that has the copy.
      if (missing_due && !(adv && u_dut.u_parse.missing_close))
        error("no MISSING close in the cycle in which the fetched copy decides a header");
      missing_due = fetch_decided != fetch_decided_seen;
      fetch_decided_seen = fetch_decided;
      if (u_dut.u_parse.close_later && u_dut.u_parse.finish_next != '0) begin
        if (u_dut.u_parse.word_header) late_closes[0]++;
        else if (u_dut.u_parse.word_end) late_closes[1]++;
        else late_closes[2]++;
      end
      // A stray word sent before the edge of cycle n is added in cycle n and pulsed at
      // the edge of n + 2, one pulse a cycle. The header that waits for a fetched copy
      // and the words that arrive meanwhile are added in the cycle in which the check
      // is decided or given up, the cycle in which the model learns the outcome.
      begin
        int unsigned added;
        added = model_events[LINK_EV_STRAY] - stray_modelled;
        stray_modelled = model_events[LINK_EV_STRAY];
        if (m_fetch) begin
          stray_held += added;
        end else begin
          stray_owed += added + stray_held;
          stray_held = 0;
        end
        if (check_stray_timing && dut_events[LINK_EV_STRAY] != stray_pulsed[1])
          error($sformatf(
                "stray count %0d, expected %0d", dut_events[LINK_EV_STRAY], stray_pulsed[1]));
        stray_pulsed[1] = stray_pulsed[0];
        if (stray_owed != 0) begin
          stray_pulsed[0]++;
          stray_owed--;
        end
      end

      // EVENTS PAST THEIR DEADLINE
      // A link may still ask for such an event from its flops, and the controller
      // drops the request (the bus model does the same).
      live_before = u_exp.live_index();
      if (live_before > ev_advanced) dead_front_cycles++;
      if (exp.load_valid && asks_for(queue_index(exp.load_pos)))
        bus_brought[queue_index(exp.load_pos)] = 1'b1;

      // SHIFT THAT TAKES A NEW ACCEPT
      // The window's event closes, the bus brings the copy of the second place's event,
      // which becomes the window, and the event that the freed place takes is the one
      // accepted in the cycle before, on the accept bus for the first time.
      if (shift_valid && asks_for(shift_event)) shift_asked++;
      shift_valid  = 1'b0;
      load_index   = queue_index(exp.load_pos);
      second_place = place_event(1);
      third_place  = place_event(2);
      load_asked   = asks_for(load_index);
      if (adv && u_exp.accept_new && exp.load_valid && load_asked && load_index == second_place &&
          u_exp.accept_event == third_place) begin
        shift_valid = 1'b1;
        shift_event = u_exp.accept_event;
        shift_events.push_back(shift_event);
      end

      // ROUNDS WITH A SECTION FOR EVERY EVENT
      // No MISSING close, and no stray count but those of the stray sections.
      if (marks != marks_seen) begin
        if (marks_seen < round_complete.size() && round_complete[marks_seen]) begin
          rounds_checked++;
          if (dut_events[LINK_EV_MISSING] != mark_dut[LINK_EV_MISSING] ||
              model_events[LINK_EV_MISSING] != mark_model[LINK_EV_MISSING])
            error($sformatf(
                  "round %0d: %0d MISSING closes, model %0d, with a section for every event",
                  marks_seen,
                  dut_events[LINK_EV_MISSING] - mark_dut[LINK_EV_MISSING],
                  model_events[LINK_EV_MISSING] - mark_model[LINK_EV_MISSING]
                  ));
          if (dut_events[LINK_EV_STRAY] - mark_dut[LINK_EV_STRAY] != round_stray_words[marks_seen] ||
              model_events[LINK_EV_STRAY] - mark_model[LINK_EV_STRAY] !=
              round_stray_words[marks_seen])
            error($sformatf(
                  "round %0d: stray count %0d, model %0d, stray sections %0d",
                  marks_seen,
                  dut_events[LINK_EV_STRAY] - mark_dut[LINK_EV_STRAY],
                  model_events[LINK_EV_STRAY] - mark_model[LINK_EV_STRAY],
                  round_stray_words[marks_seen]
                  ));
        end
        marks_seen++;
        for (int index = 0; index < 8; index++) begin
          mark_dut[index]   = dut_events[index];
          mark_model[index] = model_events[index];
        end
      end
    end
  end

  // TEST ITEMS
  function automatic void push_item(item_kind_e kind, int unsigned arg);
    item_t item;
    item = '{kind: kind, ctrl: 1'b0, code_err: 1'b0, data: '0, arg: arg, no_gap: 1'b0};
    items.push_back(item);
  endfunction

  function automatic void push_word(bit ctrl, bit code_err, logic [15:0] data, bit no_gap);
    item_t item;
    item = '{
        kind: ItemWord,
        ctrl: ctrl,
        code_err: code_err,
        data: data,
        arg: 0,
        no_gap: no_gap
    };
    items.push_back(item);
  endfunction

  function automatic void push_item_tight(item_kind_e kind, int unsigned arg);
    item_t item;
    item = '{kind: kind, ctrl: 1'b0, code_err: 1'b0, data: '0, arg: arg, no_gap: 1'b1};
    items.push_back(item);
  endfunction

  // Header, payload and END pair of an event, every word in the cycle after the last.
  function automatic void push_section_tight(int unsigned index, int unsigned count, bit with_end);
    push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[index][23:16]}, 1'b1);
    push_word(1'b0, 1'b0, ev_evt[index][15:0], 1'b1);
    push_word(1'b0, 1'b0, {4'h0, aligned_bc(ev_bc[index])}, 1'b1);
    for (int unsigned word = 0; word < count; word++) begin
      push_word(1'b0, 1'b0, 16'(rng(StreamTest)), 1'b1);
    end
    if (with_end) begin
      push_word(1'b1, 1'b0, EndWord, 1'b1);
      push_word(1'b1, 1'b0, EndWord, 1'b1);
    end
  endfunction

  function automatic void push_release_on_copy(int unsigned index, int unsigned burst);
    item_t item;
    item = '{
        kind: ItemReleaseOnCopy,
        ctrl: 1'b0,
        code_err: 1'b0,
        data: 16'(burst),
        arg: index,
        no_gap: 1'b0
    };
    items.push_back(item);
  endfunction

  function automatic void push_payload_tight(int unsigned count);
    for (int unsigned word = 0; word < count; word++) begin
      push_word(1'b0, 1'b0, 16'(rng(StreamTest)), 1'b1);
    end
  endfunction

  function automatic void push_data(logic [15:0] data);
    push_word(1'b0, 1'b0, data, 1'b0);
  endfunction

  function automatic void push_control(logic [3:0] kind, logic [11:0] low);
    push_word(1'b1, 1'b0, {kind, low}, 1'b0);
  endfunction

  function automatic void push_header_words(logic [23:0] evt, logic [15:0] bc_word);
    push_control(CTRL_HEADER, {4'h0, evt[23:16]});
    push_data(evt[15:0]);
    push_data(bc_word);
  endfunction

  function automatic void push_header(int unsigned index);
    push_header_words(ev_evt[index], {4'h0, aligned_bc(ev_bc[index])});
  endfunction

  function automatic void push_payload(int unsigned count, int unsigned error_percent);
    for (int unsigned word = 0; word < count; word++) begin
      push_word(1'b0, rng_percent(StreamTest, error_percent), 16'(rng(StreamTest)), 1'b0);
    end
  endfunction

  // Any control word of kind END is an end marker.
  function automatic void push_end_word();
    push_control(CTRL_END, rng_percent(StreamTest, 70) ? 12'h000 : 12'(rng(StreamTest)));
  endfunction

  function automatic void push_end();
    push_end_word();
    push_end_word();
  endfunction

  function automatic void push_section(int unsigned index, int unsigned count);
    push_item(ItemWaitQueued, index);
    push_header(index);
    push_payload(count, 0);
    push_end();
  endfunction

  // Unused event counter, well away from every defined event.
  function automatic logic [23:0] stray_evt();
    return ev_evt[0] + 24'h40_0000 + 24'(rng(StreamTest) % 1000);
  endfunction

  function automatic void define_events(int unsigned count, int unsigned disabled_percent);
    logic [23:0] evt;
    evt = 24'(rng(StreamTest));
    for (int unsigned index = 0; index < count; index++) begin
      void'(define_event(
          evt + 24'(ev_total),
          12'(rng(
              StreamTest
          ) % cfg_orbit_len),
          !rng_percent(
              StreamTest, disabled_percent)
      ));
    end
  endfunction

  // Sections of random length, one for each event, from the first event on
  function automatic void push_random_sections(int unsigned count, int unsigned shortest,
                                               int unsigned longest);
    define_events(count, 0);
    for (int unsigned index = 0; index < count; index++) begin
      push_section(index, rng_range(StreamTest, shortest, longest));
    end
  endfunction

  // Whether a header ahead by one into an event closed at once is given up, from the
  // cycle after its bunch word in which the first check finds it not of the expected
  // event, and the cycle after its bunch word in which the word that ends the wait
  // arrives (0 for none). The copy is there for the check fetch_cycles() after the
  // first one.
  function automatic bit header_given_up(int unsigned first_check, int unsigned ending);
    return ending != 0 && ending < first_check + fetch_cycles();
  endfunction

  // TESTS
  int unsigned watchdog_limit;  // from the start of the traffic
  bit check_back_to_back;  // dead link: overdue events close in consecutive cycles
  int unsigned min_ahead_skips;  // coverage the test must reach
  int unsigned min_skips_held;
  int unsigned min_late_closes;  // of each kind
  int unsigned back_to_back_first;
  int unsigned back_to_back_count;
  int unsigned min_fetch_decided;  // headers ahead by one into an event closed at once
  int unsigned min_fetch_given_up;
  int unsigned min_open_copy_cycles;
  int unsigned min_next_bus_waits;
  bit expect_no_loss;  // every section opens: no MISSING close, no stray word
  bit expect_no_stray;  // no stray word, MISSING closes only where the model has them
  int unsigned expected_missing;  // MISSING closes the model must have with expect_no_stray
  int unsigned clash_first[$];  // first accept of each burst, and its length
  int unsigned clash_burst[$];
  int unsigned min_clash_resends;
  int unsigned shift_first[$];
  int unsigned shift_burst[$];
  int unsigned live_shift_first[$];  // the same behind events past their deadlines
  int unsigned live_shift_burst[$];
  int unsigned live_shift_seen[int unsigned];
  int unsigned min_dead_front_cycles;
  int unsigned min_rounds_checked;
  int unsigned min_opened_from_bus;
  int unsigned opened_from_bus;
  int unsigned must_open[$];  // events whose section the model must open and close on its END pair
  int unsigned clash_seen[int unsigned];  // rounds with the case, by burst length
  int unsigned shift_seen[int unsigned];

  task automatic build_basic();
    push_random_sections(24, 0, 300);
  endtask

  task automatic build_odd();
    int unsigned lengths[] = '{
        1,
        2,
        3,
        5,
        6,
        7,
        9,
        10,
        11,
        13,
        15,
        17,
        127,
        129,
        130,
        131,
        255,
        257
    };
    define_events(lengths.size(), 0);
    foreach (lengths[index]) push_section(index, lengths[index]);
  endtask

  task automatic build_zero();
    define_events(20, 0);
    for (int unsigned index = 0; index < 20; index++) begin
      push_section(index, (index % 5 == 4) ? 1 : 0);
    end
  endtask

  task automatic build_idle();
    cfg_gap_percent = 90;
    cfg_gap_max = 5;
    cfg_idle_word_percent = 100;
    push_random_sections(20, 0, 40);
  endtask

  task automatic build_lost_end();
    cfg_cap = 40;
    define_events(12, 0);
    // open section, END pair lost
    push_item(ItemWaitQueued, 1);
    push_header(0);
    push_payload(20, 0);
    push_section(1, 7);
    // single END lost
    push_item(ItemWaitQueued, 3);
    push_header(2);
    push_payload(9, 0);
    push_end_word();
    push_section(3, 3);
    // while truncating
    push_item(ItemWaitQueued, 5);
    push_header(4);
    push_payload(50, 0);
    push_section(5, 40);
    // while rejected
    push_item(ItemWaitQueued, 7);
    push_header(6);
    push_payload(10, 0);
    push_item(ItemReject, 6);
    push_payload(10, 0);
    push_section(7, 12);
    // while stray, with and without one END
    push_header_words(stray_evt(), 16'h0123);
    push_payload(15, 0);
    push_section(8, 5);
    push_header_words(stray_evt(), 16'h0456);
    push_payload(4, 0);
    push_end_word();
    push_section(9, 6);
    // between the END words of a truncated section
    push_item(ItemWaitQueued, 11);
    push_header(10);
    push_payload(45, 0);
    push_end_word();
    push_section(11, 0);
  endtask

  task automatic build_bc_wrap(bit short_orbit);
    logic [11:0] bunches[$];
    if (short_orbit) begin
      cfg_orbit_len = 100;
      cfg_bc_offset = 99;
      bunches = '{0, 1, 2, 50, 98, 99};
    end else begin
      cfg_orbit_len = 3564;
      cfg_bc_offset = 3000;
      bunches = '{563, 564, 565, 1000, 3563, 0, 12};
    end
    foreach (bunches[index]) void'(define_event(24'hFF_FFF0 + 24'(index), bunches[index], 1'b1));
    foreach (bunches[index]) begin
      if (index % 3 == 2) begin
        // unreduced sum: a bunch mismatch with data stored, or a stray header if the
        // sum is ORBIT_LEN or more
        push_item(ItemWaitQueued, index);
        push_header_words(ev_evt[index], 16'(bunches[index] + cfg_bc_offset));
        push_payload(9, 0);
        push_end();
        if (32'(bunches[index]) + cfg_bc_offset >= cfg_orbit_len) push_section(index, 9);
      end else begin
        push_section(index, 9);
      end
    end
  endtask

  task automatic build_ahead();
    define_events(10, 0);
    push_section(0, 10);
    // header of event 1 lost: event 2 is one ahead
    push_item(ItemWaitQueued, 2);
    push_section(2, 12);
    // corrupted header: event counter of 4 with the bunch counter of 3 is stray
    push_item(ItemWaitQueued, 4);
    push_header_words(ev_evt[4], {4'h0, aligned_bc(ev_bc[3])});
    push_payload(8, 0);
    push_end();
    push_section(3, 5);
    push_section(4, 6);
    // two ahead is stray; the skipped events end by their deadline
    push_item(ItemWaitQueued, 7);
    push_section(7, 4);
    push_item(ItemTimeout, 5);
    push_item(ItemTimeout, 6);
    push_item(ItemTimeout, 7);
    push_section(8, 3);
    push_section(9, 0);
  endtask

  task automatic build_stray();
    cfg_initial_release = 0;
    define_events(8, 0);
    // no expected event at all
    push_header_words(ev_evt[0], {4'h0, aligned_bc(ev_bc[0])});
    push_payload(5, 0);
    push_end();
    push_payload(3, 0);
    push_item(ItemRelease, MaxEvents);
    push_section(0, 4);
    // unknown event counter, with and without the END pair
    push_header_words(stray_evt(), 16'h0001);
    push_payload(7, 0);
    push_end();
    push_header_words(stray_evt(), 16'h0002);
    push_payload(7, 0);
    push_section(1, 9);
    // data and END words between sections
    push_payload(6, 0);
    push_end();
    push_section(2, 2);
    // reserved header bits set
    push_item(ItemWaitQueued, 3);
    push_control(CTRL_HEADER, {4'h5, ev_evt[3][23:16]});
    push_data(ev_evt[3][15:0]);
    push_data({4'h0, aligned_bc(ev_bc[3])});
    push_payload(3, 0);
    push_end();
    // header interrupted by END, by an unexpected control word and by a HEADER
    push_control(CTRL_HEADER, {4'h0, ev_evt[3][23:16]});
    push_end_word();
    push_control(CTRL_HEADER, {4'h0, ev_evt[3][23:16]});
    push_data(ev_evt[3][15:0]);
    push_control(4'h7, 12'h123);
    push_control(CTRL_HEADER, {4'h0, ev_evt[3][23:16]});
    push_data(ev_evt[3][15:0]);
    push_section(3, 11);
    // a late header of an event already closed
    push_header(2);
    push_payload(4, 0);
    push_end();
    for (int unsigned index = 4; index < 8; index++) push_section(index, index);
  endtask

  task automatic build_code_err();
    define_events(8, 0);
    for (int unsigned index = 0; index < 6; index++) begin
      push_item(ItemWaitQueued, index);
      push_header(index);
      push_payload(rng_range(StreamTest, 1, 30), 25);
      push_end();
    end
    // code errors on header, END and stray words are not counted
    push_item(ItemWaitQueued, 6);
    push_word(1'b1, 1'b1, {CTRL_HEADER, 4'h0, ev_evt[6][23:16]}, 1'b0);
    push_word(1'b0, 1'b1, ev_evt[6][15:0], 1'b0);
    push_word(1'b0, 1'b1, {4'h0, aligned_bc(ev_bc[6])}, 1'b0);
    push_payload(5, 0);
    push_word(1'b1, 1'b1, EndWord, 1'b0);
    push_word(1'b1, 1'b1, EndWord, 1'b0);
    push_word(1'b0, 1'b1, 16'hBAD0, 1'b0);
    push_section(7, 3);
  endtask

  task automatic build_unexp_ctrl();
    define_events(8, 0);
    // inside the payload
    push_item(ItemWaitQueued, 0);
    push_header(0);
    push_payload(5, 0);
    push_control(4'h3, 12'h000);
    push_payload(5, 0);
    push_control(4'hF, 12'hFFF);
    push_end();
    // between the END words
    push_item(ItemWaitQueued, 1);
    push_header(1);
    push_payload(6, 0);
    push_end_word();
    push_data(16'h1234);
    push_control(4'h9, 12'h001);
    push_end_word();
    // a data word between the END words
    push_item(ItemWaitQueued, 2);
    push_header(2);
    push_payload(3, 0);
    push_end_word();
    push_data(16'h5678);
    push_end_word();
    // unexpected words between sections
    push_control(4'h4, 12'h000);
    push_section(3, 8);
    for (int unsigned index = 4; index < 8; index++) begin
      push_item(ItemWaitQueued, index);
      push_header(index);
      for (int unsigned word = 0; word < 12; word++) begin
        if (rng_percent(StreamTest, 20)) push_control(4'(rng_range(StreamTest, 3, 15)), 12'h0);
        else push_data(16'(rng(StreamTest)));
      end
      push_end();
    end
  endtask

  // Words between the END words of a section: whatever is not END, HEADER or IDLE is
  // dropped and sets flag UNEXP_CTRL, data words included.
  task automatic build_end_data();
    cfg_cap = 40;
    define_events(12, 0);
    // one data word
    push_item(ItemWaitQueued, 0);
    push_header(0);
    push_payload(5, 0);
    push_end_word();
    push_data(16'h1357);
    push_end_word();
    // several data words, one with a code error that is not counted
    push_item(ItemWaitQueued, 1);
    push_header(1);
    push_payload(4, 0);
    push_end_word();
    push_data(16'h0000);
    push_word(1'b0, 1'b1, 16'hBEEF, 1'b0);
    push_data(16'h2000);
    push_end_word();
    // back to back, no gap on either side of the data word
    push_item(ItemWaitQueued, 2);
    push_header(2);
    push_payload(3, 0);
    push_word(1'b1, 1'b0, EndWord, 1'b1);
    push_word(1'b0, 1'b0, 16'hFFFF, 1'b1);
    push_word(1'b1, 1'b0, EndWord, 1'b1);
    // empty section
    push_item(ItemWaitQueued, 3);
    push_header(3);
    push_end_word();
    push_data(16'h0001);
    push_end_word();
    // IDLE words alone set no flag
    push_item(ItemWaitQueued, 4);
    push_header(4);
    push_payload(2, 0);
    push_end_word();
    push_control(CTRL_IDLE, 12'h000);
    push_control(CTRL_IDLE, 12'hABC);
    push_end_word();
    // IDLE words around a data word
    push_item(ItemWaitQueued, 5);
    push_header(5);
    push_payload(2, 0);
    push_end_word();
    push_control(CTRL_IDLE, 12'h000);
    push_data(16'h4242);
    push_control(CTRL_IDLE, 12'h000);
    push_end_word();
    // truncated section
    push_item(ItemWaitQueued, 6);
    push_header(6);
    push_payload(45, 0);
    push_end_word();
    push_data(16'h9999);
    push_end_word();
    // rejected section
    push_item(ItemWaitQueued, 7);
    push_header(7);
    push_payload(6, 0);
    push_item(ItemReject, 7);
    push_payload(3, 0);
    push_end_word();
    push_data(16'h7777);
    push_end_word();
    // data word, then the HEADER of the next event
    push_item(ItemWaitQueued, 9);
    push_header(8);
    push_payload(7, 0);
    push_end_word();
    push_data(16'h0F0F);
    push_section(9, 4);
    // data word, then the deadline
    push_item(ItemWaitQueued, 10);
    push_header(10);
    push_payload(8, 0);
    push_end_word();
    push_data(16'h3C3C);
    push_item(ItemTimeout, 10);
    push_end_word();
    push_section(11, 3);
  endtask

  task automatic build_cap();
    int unsigned lengths[] = '{129, 130, 131, 256, 128, 0, 1, 129, 130, 140};
    cfg_cap = 130;
    define_events(lengths.size(), 0);
    foreach (lengths[index]) push_section(index, lengths[index]);
  endtask

  task automatic build_timeout();
    cfg_cap = 100;
    define_events(10, 0);
    // deadline inside a section, late data after it
    push_item(ItemWaitQueued, 0);
    push_header(0);
    push_payload(30, 0);
    push_item(ItemTimeout, 0);
    push_payload(20, 0);
    push_end();
    // deadline before the header, its late section is stray
    push_item(ItemWaitQueued, 1);
    push_item(ItemTimeout, 1);
    push_section(1, 10);
    push_section(2, 10);
    // deadline while truncating
    push_item(ItemWaitQueued, 3);
    push_header(3);
    push_payload(120, 0);
    push_item(ItemTimeout, 3);
    push_payload(5, 0);
    push_end();
    // deadline while rejected
    push_item(ItemWaitQueued, 4);
    push_header(4);
    push_payload(10, 0);
    push_item(ItemReject, 4);
    push_payload(5, 0);
    push_item(ItemTimeout, 4);
    push_end();
    // deadline between the END words
    push_item(ItemWaitQueued, 5);
    push_header(5);
    push_payload(7, 0);
    push_end_word();
    push_item(ItemTimeout, 5);
    push_end_word();
    push_section(6, 12);
    push_section(7, 0);
    // ahead by one, with the deadline of the header's event in the cycle after the
    // check: the section opens and closes with TIMEOUT, and the word right after the
    // header is already discarded
    push_item(ItemWaitQueued, 9);
    push_header(9);
    push_item(ItemWordDeadline, 9);
    push_payload(2, 0);
    push_end();
  endtask

  task automatic build_dead_link();
    define_events(16, 0);
    push_item(ItemWaitQueued, 7);
    push_item(ItemQuiet, 20);
    push_item(ItemTimeoutBelow, 8);
    push_item(ItemQuiet, 20);
    for (int unsigned index = 8; index < 16; index++) push_section(index, index * 3);
    check_back_to_back = 1'b1;
    back_to_back_first = 0;
    back_to_back_count = 8;
  endtask

  task automatic build_reject();
    define_events(8, 0);
    // while open, what is stored stays
    push_item(ItemWaitQueued, 0);
    push_header(0);
    push_payload(20, 0);
    push_item(ItemReject, 0);
    push_payload(20, 0);
    push_end();
    // before the header: header still recognised, nothing stored, no stray words
    push_item(ItemWaitQueued, 1);
    push_item(ItemReject, 1);
    push_section(1, 30);
    // between the END words
    push_item(ItemWaitQueued, 2);
    push_header(2);
    push_payload(9, 0);
    push_end_word();
    push_item(ItemReject, 2);
    push_end_word();
    // with a bunch mismatch
    push_item(ItemWaitQueued, 3);
    push_item(ItemReject, 3);
    push_header_words(ev_evt[3], {4'h0, aligned_bc(ev_bc[3]) ^ 12'h001});
    push_payload(4, 0);
    push_end();
    for (int unsigned index = 4; index < 8; index++) push_section(index, 5);
  endtask

  task automatic build_disabled();
    bit pattern[] = '{1, 0, 1, 0, 0, 0, 1, 1, 0, 1, 1, 0, 1, 1, 1, 0, 0, 0, 1};
    logic [23:0] evt;
    evt = 24'h12_3400;
    foreach (pattern[index]) begin
      void'(define_event(evt + 24'(index), 12'(rng(StreamTest) % cfg_orbit_len), pattern[index]));
    end
    push_section(0, 5);
    // three events outside the mask, next section back to back
    push_item(ItemWaitQueued, 6);
    push_header(2);
    push_payload(6, 0);
    push_end_word();
    push_word(1'b1, 1'b0, EndWord, 1'b1);
    push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[6][23:16]}, 1'b1);
    push_word(1'b0, 1'b0, ev_evt[6][15:0], 1'b1);
    push_word(1'b0, 1'b0, {4'h0, aligned_bc(ev_bc[6])}, 1'b1);
    push_payload(7, 0);
    push_end();
    push_item(ItemQuiet, 30);
    push_item(ItemWaitQueued, 9);
    push_header(7);
    push_payload(3, 0);
    push_end_word();
    push_word(1'b1, 1'b0, EndWord, 1'b1);
    push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[9][23:16]}, 1'b1);
    push_word(1'b0, 1'b0, ev_evt[9][15:0], 1'b1);
    push_word(1'b0, 1'b0, {4'h0, aligned_bc(ev_bc[9])}, 1'b1);
    push_payload(4, 0);
    push_end();
    // header of an event outside the mask is stray
    push_header(8);
    push_payload(4, 0);
    push_end();
    // ahead by one into an event outside the mask; the gap after the header keeps the
    // stray count of its header apart from that of its first word
    push_item(ItemWaitQueued, 11);
    push_header(11);
    push_item(ItemQuiet, 2);
    push_payload(4, 0);
    push_end();
    push_section(12, 3);
    push_section(13, 2);
    // header of the third of three events outside the mask, back to back: it is
    // checked in the cycle that event closes, and is stray
    push_item(ItemWaitQueued, 18);
    push_header(14);
    push_payload(2, 0);
    push_end_word();
    push_word(1'b1, 1'b0, EndWord, 1'b1);
    push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[17][23:16]}, 1'b1);
    push_word(1'b0, 1'b0, ev_evt[17][15:0], 1'b1);
    push_word(1'b0, 1'b0, {4'h0, aligned_bc(ev_bc[17])}, 1'b1);
    push_item(ItemQuiet, 2);
    push_payload(3, 0);
    push_end();
    push_section(18, 4);
  endtask

  // Headers ahead by one into an event outside the link mask. The link fetches the copy
  // of that event for the check, which is decided three cycles after the bunch word on
  // this idle bus. Where no HEADER comes before then, the expected event closes
  // MISSING, the masked event closes with no section and the header is stray, with a
  // gap after the header or with two payload words, an END word or an unexpected
  // control word in the two cycles after it. The HEADER of the event after the masked
  // one right after the bunch word gives the header up: it is stray, the expected
  // event stays expected, and the next header is compared with it and is stray too.
  // The expected event then closes by its deadline, or by its own section in the tight
  // variant, and the next section is sent again.
  task automatic build_ahead_masked(bit tight);
    bit pattern[] = '{1, 1, 0, 1, 1, 0, 1, 1, 0, 0, 1, 1, 0, 1};
    logic [23:0] evt;
    evt = 24'(rng(StreamTest));
    foreach (pattern[index]) begin
      void'(define_event(evt + 24'(index), 12'(rng(StreamTest) % cfg_orbit_len), pattern[index]));
    end
    push_section(0, 6);
    // payload and END pair after the header
    push_item(ItemWaitQueued, 2);
    push_header(2);
    if (tight) begin
      push_word(1'b0, 1'b0, 16'h1111, 1'b1);
      push_word(1'b0, 1'b0, 16'h2222, 1'b1);
    end else begin
      push_item(ItemQuiet, 2);
    end
    push_payload(5, 0);
    push_end();
    push_section(3, 4);
    // HEADER of the following event right after the header
    push_item(ItemWaitQueued, 6);
    push_header(5);
    push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[6][23:16]}, 1'b1);
    push_data(ev_evt[6][15:0]);
    push_data({4'h0, aligned_bc(ev_bc[6])});
    push_payload(3, 0);
    push_end();
    if (tight) push_section(4, 3);
    else push_item(ItemTimeout, 4);
    push_section(6, 3);
    // the event after it is outside the mask too and closes at once
    push_item(ItemWaitQueued, 9);
    push_header(8);
    if (tight) push_word(1'b1, 1'b0, EndWord, 1'b1);
    else push_item(ItemQuiet, 2);
    push_payload(2, 0);
    push_end();
    push_section(10, 5);
    // END pair only
    push_item(ItemWaitQueued, 12);
    push_header(12);
    if (tight) push_word(1'b1, 1'b0, {4'h7, 12'h000}, 1'b1);
    else push_item(ItemQuiet, 2);
    push_end();
    push_section(13, 2);
    min_fetch_decided  = 3;
    min_fetch_given_up = 1;
  endtask

  // Events that close without a section (outside the mask, or overdue) at once in
  // front of the next header: the header must still find its event. Masked events
  // follow an open section, so they wait behind it; overdue events all pass their
  // deadline in one cycle. The header comes 0 to 8 cycles later.
  task automatic build_skip_closes(bit overdue);
    cfg_cap = 64;
    for (int unsigned count = 4; count <= 8; count++) begin
      for (int unsigned gap = 0; gap <= 8; gap++) begin
        int unsigned base;
        int unsigned following;
        int unsigned length;
        bit          cut;
        base   = ev_total;
        length = (count + gap) % 6;
        cut    = gap % 3 == 2;
        if (!overdue) begin
          // open section, then count masked events; eight slots hold six of them
          if (count > 6) continue;
          void'(define_event(24'h30_0000 + 24'(base), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1));
          for (int unsigned index = 0; index < count; index++) begin
            void'(define_event(24'h30_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len),
                               1'b0));
          end
          following =
              define_event(24'h30_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
          push_item(ItemWaitQueued, following);
          push_header(base);
          push_payload(3, 0);
          if (!cut) begin
            push_end_word();
            push_word(1'b1, 1'b0, EndWord, 1'b1);
          end
        end else begin
          for (int unsigned index = 0; index < count; index++) begin
            void'(define_event(24'h30_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len),
                               1'b1));
          end
          following =
              define_event(24'h30_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
          if (count < 8) push_item(ItemWaitQueued, following);
          else push_item(ItemWaitQueued, following - 1);
          push_item_tight(ItemTimeoutBelow, following);
          if (count == 8) push_item(ItemWaitQueued, following);
        end
        if (gap > 0) push_item(ItemQuiet, gap);
        push_section_tight(following, length, 1'b1);
      end
    end
    push_item(ItemQuiet, 10);
  endtask

  // A bunch word with bits 15:12 set or a counter of ORBIT_LEN or more never matches.
  task automatic build_bad_bunch();
    cfg_orbit_len = 3000;
    cfg_bc_offset = 100;
    define_events(10, 0);
    for (int unsigned index = 0; index < 10; index++) begin
      logic [15:0] bunch;
      push_item(ItemWaitQueued, index);
      case (index % 4)
        0: bunch = {4'h8, aligned_bc(ev_bc[index])};
        1: bunch = {4'h1, aligned_bc(ev_bc[index])};
        2: bunch = 16'(3000 + index);
        default: bunch = 16'hFFF;
      endcase
      push_header_words(ev_evt[index], bunch);
      push_payload(4, 0);
      push_end();
      push_section(index, 5);
    end
  endtask

  // Words during a link reset and after it count as stray; the word in the cycle of
  // the request is discarded too. A data word in the cycle in which the deadline is
  // seen is not stored.
  task automatic build_reset_words();
    cfg_cap = 60;
    define_events(12, 0);
    // inside a section
    push_item(ItemWaitQueued, 1);
    push_header(0);
    push_payload(10, 0);
    push_item(ItemResetWords, 6);
    push_item(ItemWaitResetDone, 0);
    push_payload(3, 0);
    push_end();
    push_section(1, 4);
    // inside a header
    push_item(ItemWaitQueued, 2);
    push_control(CTRL_HEADER, {4'h0, ev_evt[2][23:16]});
    push_item(ItemResetWords, 3);
    push_item(ItemWaitResetDone, 0);
    push_section(2, 7);
    // between sections, long burst that outlasts the reset
    push_item(ItemResetWords, 20);
    push_item(ItemQuiet, 4);
    push_end();
    push_section(3, 2);
    // deadline with a data word in its cycle
    for (int unsigned index = 4; index < 8; index++) begin
      push_item(ItemWaitQueued, index);
      push_header(index);
      push_payload(index, 0);
      push_item(ItemWordDeadline, index);
      push_payload(2, 0);
      push_end();
    end
    for (int unsigned index = 8; index < 12; index++) push_section(index, 3);
  endtask

  // Empty sections of eight events back to back, against a slow descriptor store,
  // with events outside the mask among them.
  task automatic build_empty_burst();
    bit pattern[] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 1, 0, 0, 1, 1, 1};
    cfg_gap_percent = 0;
    cfg_desc_ready_percent = 5;
    cfg_desc_wait_max = 30;
    for (int unsigned group = 0; group < 8; group++) begin
      foreach (pattern[index]) begin
        void'(define_event(
            24'h50_0000 + 24'(ev_total),
            12'(rng(
                StreamTest
            ) % cfg_orbit_len),
            group % 2 == 0 ? 1'b1 : pattern[index]
        ));
      end
    end
    for (int unsigned group = 0; group < 16; group++) begin
      push_item(ItemWaitQueued, group * 8 + 7);
      for (int unsigned index = group * 8; index < group * 8 + 8; index++) begin
        if (ev_enabled[index]) push_section_tight(index, 0, 1'b1);
      end
    end
  endtask

  // Sections back to back with many events outside the mask between them, so that
  // header checks wait while masked events close.
  task automatic build_random_tight();
    cfg_cap = 40;
    cfg_gap_percent = 0;
    cfg_mem_ready_percent = 80;
    define_events(300, 45);
    for (int unsigned index = 0; index < 300; index++) begin
      int unsigned next_enabled;
      if (!ev_enabled[index]) continue;
      next_enabled = index + 1;
      while (next_enabled < 300 && !ev_enabled[next_enabled]) next_enabled++;
      push_item(ItemWaitQueued, index);
      // A section cut by the next HEADER needs that event in the queue with it.
      push_section_tight(index, rng_range(StreamTest, 0, 9),
                         next_enabled >= index + 8 || !rng_percent(StreamTest, 15));
    end
    push_item(ItemQuiet, 10);
    push_item(ItemTimeoutBelow, 300);
  endtask

  task automatic build_link_reset();
    cfg_cap = 60;
    cfg_mem_ready_percent = 30;
    define_events(10, 0);
    // reset inside a section, a HEADER in the first cycle after
    push_item(ItemWaitQueued, 1);
    push_header(0);
    push_payload(50, 0);
    push_item(ItemReset, 0);
    push_item(ItemWaitResetDone, 0);
    push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[1][23:16]}, 1'b1);
    push_data(ev_evt[1][15:0]);
    push_data({4'h0, aligned_bc(ev_bc[1])});
    push_payload(6, 0);
    push_end();
    // reset inside a header
    push_item(ItemWaitQueued, 2);
    push_control(CTRL_HEADER, {4'h0, ev_evt[2][23:16]});
    push_data(ev_evt[2][15:0]);
    push_item(ItemReset, 0);
    push_item(ItemWaitResetDone, 0);
    push_section(2, 9);
    // reset between sections
    push_item(ItemReset, 0);
    push_item(ItemWaitResetDone, 0);
    push_section(3, 4);
    // reset while truncating and between the END words
    push_item(ItemWaitQueued, 4);
    push_header(4);
    push_payload(70, 0);
    push_item(ItemReset, 0);
    push_item(ItemWaitResetDone, 0);
    push_item(ItemWaitQueued, 5);
    push_header(5);
    push_payload(13, 0);
    push_end_word();
    push_item(ItemReset, 0);
    push_item(ItemWaitResetDone, 0);
    push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[6][23:16]}, 1'b1);
    push_data(ev_evt[6][15:0]);
    push_data({4'h0, aligned_bc(ev_bc[6])});
    push_payload(2, 0);
    push_end();
    for (int unsigned index = 7; index < 10; index++) push_section(index, 33);
  endtask

  // A link reset with a HEADER of the expected event in every reset cycle, the rest of
  // that section from the cycle in which reset_active falls, then the section again.
  // The HEADER of the last reset cycle is discarded, so the first copy is stray and
  // the second one is stored. The reset comes between sections, inside a section
  // and inside a header.
  function automatic void push_reset_header(int unsigned index, int unsigned count);
    item_t item;
    item = '{
        kind: ItemResetHeader,
        ctrl: 1'b1,
        code_err: 1'b0,
        data: {CTRL_HEADER, 4'h0, ev_evt[index][23:16]},
        arg: 0,
        no_gap: 1'b0
    };
    items.push_back(item);
    push_word(1'b0, 1'b0, ev_evt[index][15:0], 1'b1);
    push_data({4'h0, aligned_bc(ev_bc[index])});
    push_payload(count, 0);
    push_end();
  endfunction

  task automatic build_reset_edge();
    cfg_cap = 60;
    cfg_mem_ready_percent = 30;
    define_events(12, 0);
    for (int unsigned round = 0; round < 3; round++) begin
      int unsigned first;
      int unsigned count;
      first = round * 4;
      count = 1 + round * 7;
      // between sections
      push_item(ItemWaitQueued, first + 1);
      push_reset_header(first, count);
      push_section(first, count);
      // inside a section, the open one closes with flag RESET
      push_item(ItemWaitQueued, first + 2);
      push_header(first + 1);
      push_payload(30 + count, 0);
      push_reset_header(first + 2, count);
      push_section(first + 2, count);
      // inside a header
      push_item(ItemWaitQueued, first + 3);
      push_control(CTRL_HEADER, {4'h0, ev_evt[first+3][23:16]});
      push_data(ev_evt[first+3][15:0]);
      push_reset_header(first + 3, count);
      push_section(first + 3, count);
    end
  endtask

  task automatic build_back_to_back();
    cfg_gap_percent = 0;
    cfg_mem_ready_percent = 60;
    cfg_mem_stall_max = 12;
    cfg_desc_ready_percent = 8;
    cfg_desc_wait_max = 6;
    cfg_grant_delay_max = 11;
    cfg_next_ready_percent = 50;
    push_random_sections(400, 0, 4);
  endtask

  // The link advances twice in a row: the header of the event after the expected
  // one closes the expected event MISSING, and the next HEADER follows at once and
  // closes that section NO_END. The section after it is checked against a copy
  // loaded in the two cycles since. In every other round that section is itself
  // ahead by one, so its check reads the copy of the event after the expected one
  // in the first cycle it can be loaded. With contention the bus serves other links
  // in up to two cycles in a row, and the sections are long enough for the wait.
  task automatic build_advance_twice(bit contention);
    cfg_gap_percent = 0;
    if (contention) cfg_bus_busy_percent = 30;
    for (int unsigned round = 0; round < 60; round++) begin
      int unsigned base;
      bit          again;
      base  = ev_total;
      again = round % 2 == 1;
      for (int unsigned index = 0; index < 5; index++) begin
        void'(
            define_event(24'h50_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1));
      end
      push_item(ItemWaitQueued, base + 4);
      push_section_tight(base, round % 4, 1'b1);
      // base + 1 is lost, and the section of base + 2 has no word
      push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[base+2][23:16]}, 1'b1);
      push_word(1'b0, 1'b0, ev_evt[base+2][15:0], 1'b1);
      push_word(1'b0, 1'b0, {4'h0, aligned_bc(ev_bc[base+2])}, 1'b1);
      // Under contention the copy of base + 2 can come late, and a HEADER at once
      // would give up the waiting check, so the section gets four words.
      if (contention) push_payload_tight(4);
      if (again) begin
        // base + 3 is lost too
        push_section_tight(base + 4, contention ? 8 : 1 + round % 3, 1'b1);
      end else begin
        push_section_tight(base + 3, contention ? 8 : round % 3, 1'b1);
        push_section_tight(base + 4, 2, 1'b1);
      end
    end
    push_item(ItemQuiet, 10);
  endtask

  // The shortest sections back to back while the bus serves other links in up to
  // NumSlots - 1 cycles in a row, the most the controller's rotation allows. In the
  // first half the queue is full and every copy comes on the bus. In the second half
  // each event enters the queue just before its HEADER is sent, so its copy comes
  // with the accept, and a section ends in the cycle before the next one starts.
  // No header may be given up.
  task automatic build_copy_late();
    cfg_gap_percent = 0;
    cfg_bus_busy_percent = 90;
    cfg_bus_busy_run = NumSlots - 1;
    cfg_initial_release = 200;
    define_events(400, 0);
    for (int unsigned index = 0; index < 400; index++) begin
      if (index >= 200) push_item(ItemRelease, index + 1);
      push_item(ItemWaitQueued, index);
      push_section_tight(index, rng(StreamTest) % 3, 1'b1);
    end
    push_item(ItemQuiet, 10);
  endtask

  // Sections of events in the link's mask, each right behind the END pair of the one
  // before, with runs of up to six events outside the mask in between, for which the
  // front end sends nothing. The bus serves other links in up to NumSlots - 1 cycles
  // in a row, as while other links close runs of events outside their own masks at
  // other phases. The copy of a section's event is asked for while the section
  // before is still open. The first round has seven and six payload words around
  // five events. The others keep to the copy bounds of the specification (Header
  // check), followed in parser cycles from each HEADER: with k events in between,
  // the copy is there k + 9 cycles, and at least eleven, after the check that opened
  // the section before, or seven cycles after it with none, and a waiting check
  // opens when the copy is there. No header may be given up.
  task automatic build_behind_masked();
    int unsigned index;
    int unsigned words;  // payload words of the section
    int          opened;  // cycle of the check that opened the section before
    int          header;  // cycle of the HEADER
    cfg_gap_percent = 0;
    cfg_desc_wait_max = 4;
    cfg_bus_busy_percent = 90;
    cfg_bus_busy_run = NumSlots - 1;
    index = define_event(24'h70_0000, 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
    words = 7;
    push_item(ItemWaitQueued, index + 6);
    push_section_tight(index, words, 1'b1);
    header = 0;
    opened = 2;
    for (int unsigned round = 0; round < 200; round++) begin
      int unsigned run;
      int          copy;
      int unsigned allowed[$];
      header = header + 5 + int'(words);
      do begin
        words = (round == 0) ? 6 : rng_range(StreamTest, 0, 10);
        allowed.delete();
        for (int unsigned count = 0; count <= 6; count++) begin
          int given_up;  // cycle in which the check gives the header up
          given_up = header + 5 + ((words < 2) ? int'(words) : 2);
          copy = opened + ((count == 0) ? 7 : ((count < 2) ? 11 : int'(count) + 9));
          if (copy <= given_up && header + int'(count) <= given_up) allowed.push_back(count);
        end
      end while (allowed.size() == 0);
      // the longest run allowed in every other round
      if (round == 0) run = 5;
      else if (round % 2 == 1) run = allowed[allowed.size()-1];
      else run = allowed[rng_range(StreamTest, 0, allowed.size()-1)];
      copy   = opened + ((run == 0) ? 7 : ((run < 2) ? 11 : int'(run) + 9));
      opened = header + 2;
      if (copy > opened) opened = copy;
      if (header + int'(run) > opened) opened = header + int'(run);
      for (int unsigned masked = 0; masked < run; masked++) begin
        void'(
            define_event(24'h70_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b0));
      end
      index = define_event(24'h70_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
      push_item(ItemWaitQueued, index);
      push_section_tight(index, words, 1'b1);
    end
    push_item(ItemQuiet, 10);
  endtask

  // Eight one-word sections at a time, each closed by the next HEADER, so closes with
  // data come every four cycles, against a store that takes a close only after it has
  // waited eight cycles. All eight closes with data of a group wait at once.
  task automatic build_close_burst();
    cfg_gap_percent = 0;
    cfg_desc_ready_percent = 0;
    cfg_desc_wait_max = 8;
    define_events(32, 0);
    for (int unsigned group = 0; group < 4; group++) begin
      push_item(ItemWaitQueued, group * 8 + 7);
      for (int unsigned index = group * 8; index < group * 8 + 8; index++) begin
        push_header(index);
        push_payload(1, 0);
      end
      push_end();
    end
  endtask

  // Full-rate sections against write stalls of up to 16 cycles, about what the line
  // FIFO and the assembly register cover.
  task automatic build_mem_stall();
    cfg_cap = 2048;
    cfg_gap_percent = 0;
    cfg_mem_ready_percent = 50;
    cfg_mem_stall_max = 16;
    push_random_sections(12, 100, 900);
  endtask

  task automatic build_page_cross();
    int unsigned lengths[$];
    cfg_cap = 2048;
    cfg_gap_percent = 0;
    cfg_next_ready_percent = 40;
    for (int unsigned pages = 0; pages < 16; pages++) begin
      for (int unsigned extra = 1; extra <= 4; extra++) lengths.push_back(pages * 128 + extra);
    end
    lengths.push_back(128);
    lengths.push_back(256);
    lengths.push_back(2048);
    lengths.push_back(2049);
    define_events(lengths.size(), 0);
    foreach (lengths[index]) push_section(index, lengths[index]);
  endtask

  // Random mix of every error the model covers, on events of random size.
  task automatic build_random();
    cfg_cap = 200;
    define_events(120, 10);
    for (int unsigned index = 0; index < 120; index++) begin
      int unsigned choice;
      choice = rng_range(StreamTest, 0, 99);
      if (!ev_enabled[index]) begin
        if (choice < 50) continue;
        push_item(ItemWaitQueued, index);
        push_header(index);
        push_payload(rng_range(StreamTest, 0, 20), 0);
        push_end();
        continue;
      end
      push_item(ItemWaitQueued, index);
      if (choice < 5) begin
        push_item(ItemTimeout, index);
        continue;
      end
      if (choice < 10) push_item(ItemReject, index);
      if (choice < 15) begin
        push_header_words(stray_evt(), 16'(rng(StreamTest)));
        push_payload(rng_range(StreamTest, 0, 10), 0);
        if (rng_percent(StreamTest, 50)) push_end();
      end
      push_header(index);
      for (int unsigned word = rng_range(StreamTest, 0, 260); word > 0; word--) begin
        if (rng_percent(StreamTest, 2)) push_control(4'(rng_range(StreamTest, 3, 15)), 12'h0);
        else push_word(1'b0, rng_percent(StreamTest, 3), 16'(rng(StreamTest)), 1'b0);
        if (word == 5 && choice >= 15 && choice < 20) push_item(ItemReject, index);
      end
      if (choice >= 20 && choice < 30) begin
        if (rng_percent(StreamTest, 50)) push_end_word();
      end else if (choice >= 30 && choice < 35) begin
        push_item(ItemTimeout, index);
        push_payload(3, 0);
        push_end();
      end else begin
        push_end();
      end
    end
    // the last event closes by its deadline if its END pair was dropped
    push_item(ItemQuiet, 10);
    push_item(ItemTimeoutBelow, 120);
  endtask

  // A header whose check waits while masked events close one per cycle, with the
  // held words past a small cap. The first pair of events crosses a change of event
  // counter bits 23:16 at a header that closes the open section without an END pair.
  // The variant with a header of the last masked event must end stray.
  task automatic build_wait_hold();
    int unsigned first;
    cfg_cap = 2;
    first   = define_event(24'h12_FFFF, 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
    void'(define_event(24'h13_0000, 12'(rng(StreamTest) % cfg_orbit_len), 1'b1));
    push_item(ItemWaitQueued, first + 1);
    push_header(first);
    push_payload(2, 0);
    push_section(first + 1, 3);
    for (int unsigned count = 3; count <= 6; count++) begin
      for (int unsigned gap = 0; gap <= 3; gap++) begin
        for (int unsigned variant = 0; variant < 3; variant++) begin
          int unsigned base;
          int unsigned following;
          base =
              define_event(24'h13_0100 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
          for (int unsigned index = 0; index < count; index++) begin
            void'(define_event(24'h13_0100 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len),
                               1'b0));
          end
          following =
              define_event(24'h13_0100 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
          push_item(ItemWaitQueued, following);
          push_header(base);
          push_payload(1, 0);
          push_end_word();
          push_word(1'b1, 1'b0, EndWord, 1'b1);
          if (gap > 0) push_item(ItemQuiet, gap);
          if (variant == 2) begin
            // header of the last masked event, then the following event's section
            push_section_tight(following - 1, 3, 1'b1);
            push_section(following, 1);
          end else begin
            push_section_tight(following, 3 + variant, 1'b1);
          end
        end
      end
    end
    push_item(ItemQuiet, 10);
  endtask

  // Ahead by one into an event outside the mask. The header follows an END pair at
  // once, behind up to five masked events, which close one a cycle behind the section
  // before, so the first check that finds the header not of the expected event comes
  // max(front - 2, 0) cycles after its bunch word. The copy of the header's event is
  // fetched from then on and is there three cycles later on this idle bus. Five masked
  // events fill the eight slots up to the header's event, so that case waits for the
  // header's event to be queued, not the following one. Then come payload and an END
  // pair, the next HEADER (after two payload words and a gap behind masked events), an
  // END pair alone, or payload after a gap. Where the copy comes first, the expected
  // event closes MISSING, the header's event closes without a section, and the header
  // is stray with every word after it up to the next HEADER. Deadlines come in queue
  // order, so the event after an expected one that is not past its deadline is not
  // past it either. The next HEADER right after the bunch word gives the header up
  // instead: the expected event stays expected, the next header is stray as well, and
  // both sections are sent again.
  task automatic build_ahead_skip();
    int unsigned fronts[] = '{0, 1, 3, 4, 5};
    cfg_cap = 64;
    foreach (fronts[front_index]) begin
      for (int unsigned variant = 0; variant < 4; variant++) begin
        int unsigned front;
        int unsigned base;
        int unsigned expected;
        int unsigned ahead;
        int unsigned following;
        int unsigned first_check;  // cycles after the bunch word
        int unsigned ending;  // cycle after the bunch word of the word that ends the wait
        int unsigned first_payload;
        bit          given_up;
        front = fronts[front_index];
        first_check = (front > 2) ? front - 2 : 0;
        ending = (variant == 1 && front == 0) ? 1 : 0;
        first_payload = (variant == 0 || (variant == 1 && front > 0)) ? 1 : 0;
        given_up = header_given_up(first_check, ending);
        base =
            define_event(24'h60_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
        // masked events, then the expected one
        for (int unsigned index = 0; index <= front; index++) begin
          expected = define_event(24'h60_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len),
                                  index == front);
        end
        ahead =
            define_event(24'h60_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b0);
        following =
            define_event(24'h60_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
        if (given_up) begin
          min_fetch_given_up++;
        end else begin
          min_fetch_decided++;
          if (first_payload != 0 && first_payload < first_check + fetch_cycles()) min_skips_held++;
        end
        push_item(ItemWaitQueued, (front < 5) ? following : ahead);
        push_item(ItemFetchFrom, first_check);
        push_header(base);
        push_payload(2, 0);
        push_end_word();
        push_word(1'b1, 1'b0, EndWord, 1'b1);
        push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[ahead][23:16]}, 1'b1);
        push_word(1'b0, 1'b0, ev_evt[ahead][15:0], 1'b1);
        push_word(1'b0, 1'b0, {4'h0, aligned_bc(ev_bc[ahead])}, 1'b1);
        case (variant)
          0: begin
            push_payload_tight(3);
            push_word(1'b1, 1'b0, EndWord, 1'b1);
            push_word(1'b1, 1'b0, EndWord, 1'b1);
          end
          1: begin
            if (front > 0) begin
              push_payload_tight(2);
              push_item(ItemQuiet, 12);
            end
            push_section_tight(following, 3, 1'b1);
          end
          2: begin
            push_word(1'b1, 1'b0, EndWord, 1'b1);
            push_word(1'b1, 1'b0, EndWord, 1'b1);
          end
          default: begin
            push_item(ItemQuiet, 3);
            push_payload(2, 0);
            push_end();
          end
        endcase
        push_item(ItemQuiet, 12);
        if (given_up) push_section(expected, 2);
        if (variant != 1 || given_up) push_section(following, 3);
      end
    end
    min_ahead_skips = min_fetch_decided;
    push_item(ItemQuiet, 10);
  endtask

  // Headers ahead by one into a masked event after the expected one, each after a quiet
  // gap so that both copies are loaded and the copy of the masked event is the only one
  // asked for. The check finds the header not of the expected event at its bunch word,
  // and the fetched copy is there fetch_cycles() later: three cycles on an idle bus, ten
  // on a bus that is busy whenever the rotation allows it. After the header come an END
  // pair, payload and an END pair, a HEADER after some payload words and a gap, five
  // payload words, or eight counted words (four payload words, an END word and three
  // data words between the END words). A HEADER, the fifth payload word and the eighth
  // counted word end the wait. Where the copy comes first, the expected event closes
  // MISSING in the cycle of that check, the masked event closes without a section,
  // the header is stray, and a HEADER is that of the event after the masked one, whose
  // section opens. Otherwise the header is given up as stray, the expected event stays
  // expected, and its section, whose HEADER is the one that ended the wait or comes
  // after a gap, opens normally.
  task automatic build_ahead_skip_fetch(bit busy);
    int unsigned header_at[];
    cfg_cap = 64;
    cfg_gap_percent = 0;
    cfg_desc_ready_percent = 100;
    if (busy) begin
      cfg_bus_busy_percent = 100;
      cfg_bus_busy_run = NumSlots - 1;
      header_at = '{1, 2, 9, 10, 11};
    end else begin
      header_at = '{1, 2, 3, 4};
    end
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned kind = 0; kind < 4 + header_at.size(); kind++) begin
        int unsigned expected;
        int unsigned ahead;
        int unsigned following;
        int unsigned ending;  // cycle after the bunch word of the word that ends the wait
        int unsigned words;
        bit          given_up;
        expected =
            define_event(24'h73_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
        ahead =
            define_event(24'h73_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b0);
        following =
            define_event(24'h73_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
        case (kind)
          0, 1: ending = 0;
          2: ending = 5;
          3: ending = 8;
          default: ending = header_at[kind-4];
        endcase
        given_up = header_given_up(0, ending);
        if (given_up) min_fetch_given_up++;
        else min_fetch_decided++;
        push_item(ItemWaitQueued, following);
        push_item(ItemQuiet, 24);
        push_header(ahead);
        case (kind)
          0: push_end();
          1: begin
            push_payload(2, 0);
            push_end();
          end
          2: begin
            push_payload(5, 0);
            push_end();
          end
          3: begin
            push_payload(4, 0);
            push_end_word();
            push_payload(3, 0);
            push_end_word();
          end
          default: begin
            // payload words, then no word up to the HEADER
            words = (ending > 3) ? 2 : ending - 1;
            push_payload(words, 0);
            if (ending - 1 > words) push_item(ItemQuiet, ending - 1 - words);
          end
        endcase
        // A HEADER after the other tails comes after the check is decided.
        if (kind < 4) push_item(ItemQuiet, 16);
        if (given_up) begin
          push_section_tight(expected, 3, 1'b1);
          push_item(ItemQuiet, 4);
        end
        push_section_tight(following, 3, 1'b1);
        push_item(ItemQuiet, 8);
      end
    end
    min_ahead_skips = min_fetch_decided;
    push_item(ItemQuiet, 10);
  endtask

  // Sections as short as five words (HEADER, two header words, END pair), or with one
  // payload word, each right behind the END pair of the one before, with runs of one to
  // five events outside the mask in between, for which the front end sends nothing. The
  // bus serves other links whenever the controller's rotation allows it, so every copy
  // the link asks for waits its full bound, and the descriptor store takes every close
  // at once, so that the queue refills as early as it can. Every section must open
  // with its data: no MISSING close and no stray word.
  task automatic build_behind_masked_short();
    int unsigned index;
    cfg_gap_percent = 0;
    cfg_desc_ready_percent = 100;
    cfg_bus_busy_percent = 100;
    cfg_bus_busy_run = NumSlots - 1;
    expect_no_loss = 1'b1;
    index = define_event(24'h74_0000, 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
    push_item(ItemWaitQueued, index);
    push_section_tight(index, 1, 1'b1);
    for (int unsigned round = 0; round < 400; round++) begin
      int unsigned run;
      run = (round % 3 == 0) ? 5 : rng_range(StreamTest, 1, 5);
      for (int unsigned masked = 0; masked < run; masked++) begin
        void'(
            define_event(24'h74_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b0));
      end
      index = define_event(24'h74_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
      push_item(ItemWaitQueued, index);
      push_section_tight(index, rng(StreamTest) % 2, 1'b1);
    end
    push_item(ItemQuiet, 10);
  endtask

  // Five-word sections (HEADER, two header words, END pair) right behind each other,
  // with runs of one to five events outside the mask in between, for which the front
  // end sends nothing. Every HEADER waits until its event is queued, and the bus sends
  // each event the link asks for in the last cycle that the controller's rotation
  // allows. The runs come in blocks of 40 of one length, each length twice, in an
  // order drawn from the seed. Every section must open with its data.
  task automatic build_behind_masked_late();
    int unsigned index;
    int unsigned runs  [$];
    cfg_gap_percent = 0;
    cfg_desc_wait_max = 4;
    cfg_bus_busy_percent = 100;
    cfg_bus_busy_run = NumSlots - 1;
    expect_no_loss = 1'b1;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      int unsigned lengths[$] = '{1, 2, 3, 4, 5};
      while (lengths.size() != 0) begin
        int unsigned pick;
        pick = rng(StreamTest) % lengths.size();
        runs.push_back(lengths[pick]);
        lengths.delete(pick);
      end
    end
    index = define_event(24'h76_0000, 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
    push_item(ItemWaitQueued, index + 6);
    push_section_tight(index, 0, 1'b1);
    foreach (runs[block]) begin
      for (int unsigned round = 0; round < 40; round++) begin
        for (int unsigned masked = 0; masked < runs[block]; masked++) begin
          void'(define_event(24'h76_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len),
                             1'b0));
        end
        index =
            define_event(24'h76_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
        push_item(ItemWaitQueued, index);
        push_section_tight(index, 0, 1'b1);
      end
    end
    push_item(ItemQuiet, 10);
  endtask

  // Sections of 0 to 130 payload words, each followed by a run of up to five events
  // outside the mask, while the bus serves other links in about half the cycles. In
  // every fifth round the header of the first of two events is lost, so the section
  // opens with a header ahead by one. In every cycle of an open section the copy that
  // the pattern lane plays from is that of the expected event.
  task automatic build_copy_kept_open();
    int unsigned lengths[] = '{0, 1, 2, 3, 4, 5, 7, 8, 13, 31, 64, 130};
    cfg_cap = 200;
    cfg_bus_busy_percent = 50;
    cfg_bus_busy_run = NumSlots - 1;
    check_open_copy = 1'b1;
    for (int unsigned round = 0; round < 80; round++) begin
      int unsigned index;
      int unsigned length;
      bit          lost;
      lost = round % 5 == 3;
      if (lost)
        void'(define_event(
            24'h75_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1
        ));
      index = define_event(24'h75_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
      for (int unsigned masked = rng_range(StreamTest, 0, 5); masked > 0; masked--) begin
        void'(
            define_event(24'h75_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b0));
      end
      length = lengths[rng_range(StreamTest, 0, lengths.size()-1)];
      min_open_copy_cycles += length + 1;
      push_item(ItemWaitQueued, ev_total - 1);
      if (lost) push_item(ItemQuiet, 12);
      push_section(index, length);
    end
    push_item(ItemQuiet, 10);
  endtask

  // A link reset whose access phase is the cycle of the check of a header ahead by
  // one: the check closes the expected event with MISSING and opens the next one, and
  // the reset closes that section with flag RESET in the cycle after, while the
  // payload words keep coming.
  task automatic build_ahead_reset();
    cfg_cap = 300;
    cfg_mem_ready_percent = 50;
    define_events(12, 0);
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned lost;
      lost = round * 3;
      push_item(ItemWaitQueued, lost + 2);
      push_item(ItemQuiet, 4);
      if (round % 2 == 1) push_section_tight(lost + 1, 0, 1'b0);
      else push_header(lost + 1);
      push_item_tight(ItemResetWords, 20);
      push_item(ItemWaitResetDone, 0);
      push_section(lost + 2, 5 + round);
    end
  endtask

  // A header ahead by one checked in the cycle before the first deadline cycle of its
  // event as the link sees it: the check sees no deadline, closes the expected event
  // with MISSING and opens the next one, which the deadline closes with TIMEOUT and no
  // word in the cycle after. The word after the header meets the deadline and is
  // stray, as are the words after it.
  task automatic build_ahead_deadline();
    define_events(12, 0);
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned lost;
      lost = round * 3;
      push_item(ItemWaitQueued, lost + 2);
      push_item(ItemQuiet, 4);
      push_header(lost + 1);
      push_item(ItemWordDeadline, lost + 1);
      push_payload(round * 2, 0);
      push_end();
      push_section(lost + 2, 3 + round);
    end
  endtask

  // A header ahead by one into an event outside the mask, with its words back to back,
  // and the stray count compared in every cycle. The check finds the header not of the
  // expected event at its bunch word and is decided three cycles later with the fetched
  // copy, so the header and the words of the two cycles in between reach the stray count
  // together, paid out one a cycle from then on, and every later word two cycles after
  // it is sent. The header's section has 60, 0, 7 or 1 payload words and an END pair.
  // Then the wait ends on a HEADER after 0, 1 or 2 payload words. Before the copy the
  // header is given up: it reaches the count with its words in the cycle of the HEADER,
  // which is that of the expected event, whose section then opens. With the copy the
  // expected event closes MISSING and the HEADER is that of the event after the
  // masked one.
  task automatic build_ahead_stray_count();
    int unsigned lengths[] = '{60, 0, 7, 1, 0, 1, 2};
    check_stray_timing = 1'b1;
    cfg_gap_percent = 0;
    void'(define_event(24'h70_0000, 12'(rng(StreamTest) % cfg_orbit_len), 1'b1));
    foreach (lengths[round]) begin
      for (int unsigned index = 0; index < 3; index++) begin
        void'(define_event(24'h70_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len),
                           index != 1));
      end
    end
    push_section(0, 5);
    foreach (lengths[round]) begin
      int unsigned expected;
      bit          cut;  // the section is ended by the next HEADER
      bit          given_up;
      expected = round * 3 + 1;
      cut = round >= 4;
      given_up = cut && header_given_up(0, lengths[round] + 1);
      if (given_up) min_fetch_given_up++;
      else min_fetch_decided++;
      push_item(ItemWaitQueued, expected + 2);
      push_item(ItemQuiet, 4);
      push_section_tight(expected + 1, lengths[round], !cut);
      if (given_up) begin
        push_section_tight(expected, 3, 1'b1);
      end else if (cut) begin
        push_section_tight(expected + 2, 3, 1'b1);
        continue;
      end
      push_item(ItemQuiet, 4);
      push_section(expected + 2, 4);
    end
  endtask

  // A header ahead by one whose check waits while events outside the mask close in
  // front of the expected event, and whose section ends in the cycle of that check:
  // on its END pair, by the next HEADER or after its END pair. The section opens with
  // the held words and closes in the cycle after the MISSING close. The header's
  // HEADER closes the section before it, and the masked events close one a cycle
  // after it. The header's event takes the second place in the cycle of that close,
  // so on the idle bus its copy is there for the check three cycles later. The check
  // is decided on word front - 1 after the bunch word, and behind a single masked
  // event on the word after the bunch word, after one cycle of waiting for that copy.
  // A HEADER before the deciding word gives the header up, which the model does not
  // follow, so those cases are left out.
  task automatic build_ahead_close();
    cfg_gap_percent = 0;
    cfg_cap = 64;
    for (int unsigned front = 1; front <= 5; front++) begin
      for (int unsigned payload = 0; payload <= 3; payload++) begin
        for (int unsigned kind = 0; kind < 3; kind++) begin
          int unsigned base;
          int unsigned ahead;
          int unsigned following;
          int unsigned next_header;  // word of the following HEADER after the bunch word
          int unsigned decided;  // word in the cycle of the check that decides
          next_header = (kind == 1) ? payload + 3 : (kind == 2) ? payload + 1 : 0;
          decided = (front > 1) ? front - 1 : 1;
          if (kind != 0 && (front > 4 || next_header < decided)) continue;
          base =
              define_event(24'h71_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
          for (int unsigned index = 0; index < front; index++) begin
            void'(define_event(24'h71_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len),
                               1'b0));
          end
          void'(define_event(
              24'h71_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1
          ));
          ahead =
              define_event(24'h71_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
          following =
              define_event(24'h71_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
          push_item(ItemWaitQueued, (kind == 0) ? ahead : following);
          push_item(ItemQuiet, 4);
          push_section_tight(base, 2, 1'b0);
          push_section_tight(ahead, payload, kind != 2);
          if (kind == 0) begin
            push_item(ItemQuiet, 6);
            push_section(following, 2);
          end else begin
            push_section_tight(following, 2, 1'b1);
          end
          push_item(ItemQuiet, 12);
        end
      end
    end
    min_late_closes = 1;
  endtask

  // A header ahead by one into an event in the mask, while the bus sends every copy
  // in the last cycle that the controller's rotation allows. The section before
  // closes on its END pair, and in that cycle the header's event takes the second
  // place, behind the expected event, whose header is lost. The header follows 6 to 9
  // idle cycles after the END pair, and the next HEADER comes right behind its bunch
  // word, 9 to 12 cycles after the close, when the copy must be there. The waiting
  // check then closes the expected event with MISSING and opens the header's section,
  // which the next HEADER closes with NO_END. With 6 idle cycles the check starts to
  // wait in the cycle in which the copy is on the bus, unless the bus brought the copy
  // earlier as the event of another link, as it can in the cycle after the close.
  task automatic build_ahead_next_busy();
    cfg_gap_percent = 0;
    cfg_bus_busy_percent = 100;
    cfg_bus_busy_run = NumSlots - 1;
    for (int unsigned round = 0; round < 40; round++) begin
      int unsigned base;
      int unsigned ahead;
      int unsigned following;
      base = define_event(24'h77_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
      void'(define_event(24'h77_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1));
      ahead = define_event(24'h77_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
      following =
          define_event(24'h77_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1);
      push_item(ItemWaitQueued, following);
      push_item(ItemQuiet, 24);
      push_section_tight(base, 2, 1'b1);
      push_item(ItemQuiet, 6 + round % 4);
      push_section_tight(ahead, 0, 1'b0);
      push_section_tight(following, 2, 1'b1);
    end
    min_next_bus_waits = 3;
    push_item(ItemQuiet, 10);
  endtask

  // ACCEPTS AGAINST COPIES AT THE BUS LIMIT
  // Rounds of five-word sections, each HEADER as soon as its event is queued, while
  // the bus sends every copy in the last cycle that the controller's rotation allows
  // and nothing else. Three events of the mask are accepted back to back and then one
  // or two outside it, for which the front end sends nothing. The third is taken at
  // the close of the first, off both buses, and becomes the window at the close of the
  // second, with its copy still on the way and the second place free. The event after
  // the masked ones is accepted in the cycle in which the bus brings that copy,
  // followed by one to three more one a cycle. The link takes it and loads the window
  // instead, and the next accept replaces it on the accept bus in the cycle after, so
  // only the resend can bring it before the HEADER after its own section.
  task automatic build_accept_conflict_burst();
    cfg_gap_percent = 0;
    cfg_desc_ready_percent = 100;
    cfg_bus_busy_percent = 100;
    cfg_bus_busy_run = NumSlots - 1;
    cfg_bus_busy_blank = 1'b1;
    cfg_initial_release = 0;
    expect_no_loss = 1'b1;
    min_clash_resends = 1;
    for (int unsigned round = 0; round < 60; round++) begin
      int unsigned first;
      int unsigned window;
      int unsigned burst;
      int unsigned masked;
      burst  = 2 + round % 3;
      masked = 1 + (round / 3) % 2;
      first  = ev_total;
      for (int unsigned index = 0; index < 3 + masked + burst; index++) begin
        bit enabled;
        enabled = index < 3 || index >= 3 + masked;
        void'(define_event(
            24'h78_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), enabled
        ));
      end
      window = first + 2;
      clash_first.push_back(window + masked + 1);
      clash_burst.push_back(burst);
      push_item(ItemRelease, window + masked + 1);
      push_release_on_copy(window, burst);
      for (int unsigned index = first; index < ev_total; index++) begin
        if (!ev_enabled[index]) continue;
        push_item(ItemWaitQueued, index);
        push_section_tight(index, 0, 1'b1);
      end
      push_item(ItemQuiet, 24);
    end
    push_item(ItemQuiet, 10);
  endtask

  // As above, with one event outside the mask, and the section of the second event
  // two to six payload words long, so that in one of the lengths the second event
  // closes in the cycle in which the bus brings the copy of the third and the next
  // event is accepted. The link then takes the new accept into the place that the
  // close frees, and the new window loads its own copy in that cycle. One to three
  // events are accepted back to back. No section may be lost.
  task automatic build_shift_take();
    cfg_gap_percent = 0;
    cfg_desc_ready_percent = 100;
    cfg_bus_busy_percent = 100;
    cfg_bus_busy_run = NumSlots - 1;
    cfg_bus_busy_blank = 1'b1;
    cfg_initial_release = 0;
    expect_no_stray = 1'b1;
    for (int unsigned round = 0; round < 60; round++) begin
      int unsigned first;
      int unsigned window;
      int unsigned burst;
      int unsigned length;
      burst  = 1 + round % 3;
      length = 2 + (round / 3) % 5;
      first  = ev_total;
      for (int unsigned index = 0; index < 4 + burst; index++) begin
        void'(define_event(24'h79_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len),
                           index != 3));
      end
      window = first + 2;
      shift_first.push_back(window + 2);
      shift_burst.push_back(burst);
      push_item(ItemRelease, window + 2);
      push_release_on_copy(window, burst);
      for (int unsigned index = first; index < ev_total; index++) begin
        if (!ev_enabled[index]) continue;
        must_open.push_back(index);
        push_item(ItemWaitQueued, index);
        push_section_tight(index, (index == first + 1) ? length : 0, 1'b1);
      end
      push_item(ItemQuiet, 24);
    end
    // Two to five events in front pass their deadlines in one cycle d, so that the link
    // takes the next two events at once, both off the buses, and asks for their copies
    // together. The first one's HEADER comes in cycle d and its END pair 7 to 11 cycles
    // later, so that in one of these the section closes in the cycle in which the bus
    // brings the copy of the second. The next accept comes in that cycle, behind an
    // event outside the mask. The next HEADER waits until the copy of the first is
    // there by the bound of the specification, nine cycles after the last close in
    // front, when the first becomes the expected event at the latest.
    for (int unsigned round = 0; round < 60; round++) begin
      int unsigned first;
      int unsigned window;
      int unsigned front;
      int unsigned burst;
      int unsigned end_at;  // cycle of the first END word after d
      front  = 2 + round % 4;
      burst  = 1 + (round / 4) % 3;
      end_at = 7 + (round / 12) % 5;
      first  = ev_total;
      for (int unsigned index = 0; index < front + 3 + burst; index++) begin
        void'(define_event(24'h79_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len),
                           index != front + 2));
      end
      window = first + front + 1;
      expected_missing += front;
      live_shift_first.push_back(window + 2);
      live_shift_burst.push_back(burst);
      push_item(ItemRelease, window + 2);
      push_item(ItemWaitQueued, window + 1);
      push_item(ItemQuiet, 16);
      push_release_on_copy(window, burst);
      push_item(ItemTimeoutNext, first + front);
      must_open.push_back(window - 1);
      push_section_tight(window - 1, 0, 1'b0);
      push_item(ItemQuiet, end_at - 3);
      push_word(1'b1, 1'b0, EndWord, 1'b1);
      push_word(1'b1, 1'b0, EndWord, 1'b1);
      if (front + 9 > end_at + 2) push_item(ItemQuiet, front + 9 - end_at - 2);
      for (int unsigned index = window; index < ev_total; index++) begin
        if (!ev_enabled[index]) continue;
        must_open.push_back(index);
        push_item(ItemWaitQueued, index);
        push_section_tight(index, 0, 1'b1);
      end
      push_item(ItemQuiet, 24);
    end
    push_item(ItemQuiet, 10);
  endtask

  // Eight events fill the queue, and the seven in front of the last, which get no
  // section, pass their deadlines one or two a cycle from cycle d on, as they do when
  // their L1As are a cycle apart. They close one a cycle from d + 1, so the last event
  // becomes the window by d + 7 at the latest, and its copy is there for every word
  // from d + 16 on, also while the bus sends every copy at its limit. Its HEADER comes
  // so that the bunch word is in the cycle of the last deadline or up to three cycles
  // later, and its section of five words is followed by the next HEADER from d + 16
  // on. Two more events of the mask, accepted as slots free, then get their sections.
  // The section of the last of the eight must open, as the model has it.
  task automatic build_staggered_deadlines();
    cfg_gap_percent = 0;
    cfg_desc_ready_percent = 100;
    cfg_bus_busy_percent = 100;
    cfg_bus_busy_run = NumSlots - 1;
    cfg_bus_busy_blank = 1'b1;
    cfg_initial_release = 0;
    min_dead_front_cycles = 100;
    min_opened_from_bus = 24;
    for (int unsigned round = 0; round < 48; round++) begin
      int unsigned first;
      int unsigned header;  // the event whose section must open
      int unsigned below[$];  // deadline flags below each index, one entry a cycle
      int unsigned bunch;  // cycle of its bunch word
      int unsigned next_header;
      first = ev_total;
      for (int unsigned index = 0; index < NumSlots + 2; index++) begin
        void'(
            define_event(24'h7A_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), 1'b1));
      end
      header = first + NumSlots - 1;
      must_open.push_back(header);
      below.delete();
      while (below.size() == 0 || below[below.size()-1] < header) begin
        int unsigned next;
        next = ((below.size() == 0) ? first : below[below.size()-1]) + rng_range(StreamTest, 1, 2);
        below.push_back((next > header) ? header : next);
      end
      bunch = below.size() - 1 + round % 4;
      next_header = 2 * NumSlots + (round / 4) % 3;
      push_item(ItemRelease, ev_total);
      push_item(ItemWaitQueued, header);
      push_item(ItemQuiet, 16);
      for (int unsigned step = 0; step < next_header; step++) begin
        if (step < below.size()) push_item(ItemTimeoutNext, below[step]);
        if (step + 2 == bunch) begin
          push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[header][23:16]}, 1'b1);
        end else if (step + 1 == bunch) begin
          push_word(1'b0, 1'b0, ev_evt[header][15:0], 1'b1);
        end else if (step == bunch) begin
          push_word(1'b0, 1'b0, {4'h0, aligned_bc(ev_bc[header])}, 1'b1);
        end else if (step == bunch + 1 || step == bunch + 2) begin
          push_word(1'b1, 1'b0, EndWord, 1'b1);
        end else begin
          push_item(ItemQuiet, 1);
        end
      end
      push_item(ItemWaitQueued, header + 1);
      push_section_tight(header + 1, 0, 1'b1);
      push_item(ItemWaitQueued, header + 2);
      push_section_tight(header + 2, 0, 1'b1);
      push_item(ItemQuiet, 24);
    end
    push_item(ItemQuiet, 10);
  endtask

  // Rounds of 3 to 12 events with random masks and five- or six-word sections back to
  // back, each event let into the queue just before its HEADER or up to seven events
  // ahead of it, while the bus sends every copy at its limit. In about half the rounds
  // the front end sends a section for every event, a stray one for each event outside
  // the mask. In the others it sends nothing for those, and fewer of them lie between
  // two sections than the section before has words, so they close before the next
  // HEADER. Every round ends with a gap. Everything is compared with the model, and a
  // round with a section for every event must have no MISSING close and no stray count
  // but those of its stray sections.
  task automatic build_random_stress();
    int unsigned released;
    int unsigned payload[$];  // of each event of the round
    int unsigned sent[$];  // events with a section
    int unsigned aheads[] = '{0, 0, 0, 0, 1, 1, 2, 4, 7};
    cfg_cap = 40;
    cfg_gap_percent = 0;
    cfg_mem_ready_percent = 80;
    cfg_desc_ready_percent = 50;
    cfg_desc_wait_max = 4;
    cfg_bus_busy_percent = 100;
    cfg_bus_busy_run = NumSlots - 1;
    cfg_bus_busy_blank = 1'b1;
    cfg_initial_release = 0;
    released = 0;
    for (int unsigned round = 0; round < 500; round++) begin
      int unsigned first;
      int unsigned count;
      int unsigned run;  // events outside the mask since the last section
      int unsigned limit;
      int unsigned stray_words;
      bit          complete;
      first = ev_total;
      count = rng_range(StreamTest, 3, 12);
      complete = rng_percent(StreamTest, 50);
      run = 0;
      limit = 5;
      payload.delete();
      for (int unsigned index = 0; index < count; index++) begin
        bit enabled;
        enabled = rng_percent(StreamTest, 55);
        if (!complete && !enabled && run + 1 > limit) enabled = 1'b1;
        void'(define_event(
            24'h7B_0000 + 24'(ev_total), 12'(rng(StreamTest) % cfg_orbit_len), enabled
        ));
        payload.push_back(rng(StreamTest) % 2);
        if (enabled || complete) begin
          run   = 0;
          limit = 4 + payload[index];
        end else begin
          run++;
        end
      end
      // Each release lets the events up to a section's event, and up to seven more,
      // into the queue, before that section's HEADER or at any word of the section
      // before it.
      sent.delete();
      for (int unsigned index = first; index < ev_total; index++) begin
        if (complete || ev_enabled[index]) sent.push_back(index);
      end
      stray_words = 0;
      foreach (sent[order]) begin
        int unsigned index;
        int unsigned words;
        int unsigned at;
        int unsigned upto;
        index = sent[order];
        words = 5 + payload[index-first];
        if (order + 1 < sent.size()) begin
          upto = sent[order+1] + 1 + aheads[rng_range(StreamTest, 0, aheads.size()-1)];
          if (upto > ev_total) upto = ev_total;
        end else begin
          upto = ev_total;
        end
        at = rng_range(StreamTest, 0, words);
        if (order == 0) begin
          released = index + 1 + aheads[rng_range(StreamTest, 0, aheads.size()-1)];
          if (released > ev_total) released = ev_total;
          push_item(ItemRelease, released);
        end
        if (upto < released) upto = released;
        push_item(ItemWaitQueued, index);
        for (int unsigned word = 0; word < words; word++) begin
          if (word == at && upto > released) begin
            released = upto;
            push_item(ItemRelease, released);
          end
          if (word == 0) push_word(1'b1, 1'b0, {CTRL_HEADER, 4'h0, ev_evt[index][23:16]}, 1'b1);
          else if (word == 1) push_word(1'b0, 1'b0, ev_evt[index][15:0], 1'b1);
          else if (word == 2) push_word(1'b0, 1'b0, {4'h0, aligned_bc(ev_bc[index])}, 1'b1);
          else if (word + 2 < words) push_word(1'b0, 1'b0, 16'(rng(StreamTest)), 1'b1);
          else push_word(1'b1, 1'b0, EndWord, 1'b1);
        end
        if (upto > released) begin
          released = upto;
          push_item(ItemRelease, released);
        end
        // the stray header counts once, then each word after it
        if (!ev_enabled[index]) stray_words += words - 2;
      end
      if (released < ev_total) begin
        released = ev_total;
        push_item(ItemRelease, released);
      end
      push_item(ItemQuiet, 40);
      push_item(ItemMark, round);
      round_complete.push_back(complete);
      round_stray_words.push_back(stray_words);
      if (complete) min_rounds_checked++;
    end
    push_item(ItemQuiet, 10);
  endtask

  // RUN
  initial begin
    start("basic", "link_rx_");
    rng_seed(seed);
    cfg_cap                = 1024;
    cfg_orbit_len          = 3564;
    cfg_bc_offset          = rng(StreamTest) % 3564;
    cfg_gap_percent        = 30;
    cfg_gap_max            = 3;
    cfg_idle_word_percent  = 50;
    cfg_mem_ready_percent  = 70;
    cfg_mem_stall_max      = 8;
    cfg_next_ready_percent = 60;
    cfg_desc_ready_percent = 50;
    cfg_desc_wait_max      = 1000;
    cfg_grant_delay_max    = 6;
    cfg_initial_release    = MaxEvents;
    cfg_bus_busy_percent   = 0;
    cfg_bus_busy_run       = 2;
    cfg_bus_busy_blank     = 1'b0;
    ev_total               = 0;
    watchdog_limit         = watchdog_cycles(200_000);
    check_back_to_back     = 1'b0;
    min_ahead_skips        = 0;
    min_skips_held         = 0;
    min_late_closes        = 0;
    min_fetch_decided      = 0;
    min_fetch_given_up     = 0;
    min_open_copy_cycles   = 0;
    min_next_bus_waits     = 0;
    expect_no_loss         = 1'b0;
    expect_no_stray        = 1'b0;
    expected_missing       = 0;
    min_clash_resends      = 0;
    min_dead_front_cycles  = 0;
    min_rounds_checked     = 0;
    min_opened_from_bus    = 0;
    opened_from_bus        = 0;
    check_open_copy        = 1'b0;
    check_stray_timing     = 1'b0;
    model_reset_state();
    items.delete();

    case (test)
      "basic": build_basic();
      "odd": build_odd();
      "zero": build_zero();
      "idle": build_idle();
      "lost_end": build_lost_end();
      "bc_wrap": build_bc_wrap(1'b0);
      "bc_wrap_short": build_bc_wrap(1'b1);
      "ahead": build_ahead();
      "stray": build_stray();
      "code_err": build_code_err();
      "unexp_ctrl": build_unexp_ctrl();
      "end_data": build_end_data();
      "cap": build_cap();
      "timeout": build_timeout();
      "dead_link": build_dead_link();
      "reject": build_reject();
      "disabled": build_disabled();
      "ahead_masked": build_ahead_masked(1'b0);
      "ahead_masked_tight": build_ahead_masked(1'b1);
      "skip_masked": build_skip_closes(1'b0);
      "skip_overdue": build_skip_closes(1'b1);
      "wait_hold": build_wait_hold();
      "ahead_skip": build_ahead_skip();
      "ahead_reset": build_ahead_reset();
      "ahead_deadline": build_ahead_deadline();
      "ahead_stray_count": build_ahead_stray_count();
      "ahead_close": build_ahead_close();
      "ahead_next_busy": build_ahead_next_busy();
      "bad_bunch": build_bad_bunch();
      "reset_words": build_reset_words();
      "empty_burst": build_empty_burst();
      "random_tight": build_random_tight();
      "link_reset": build_link_reset();
      "reset_edge": build_reset_edge();
      "back_to_back": build_back_to_back();
      "advance_twice": build_advance_twice(1'b0);
      "advance_twice_busy": build_advance_twice(1'b1);
      "copy_late": build_copy_late();
      "behind_masked": build_behind_masked();
      "behind_masked_short": build_behind_masked_short();
      "behind_masked_late": build_behind_masked_late();
      "copy_kept_open": build_copy_kept_open();
      "ahead_skip_fetch": build_ahead_skip_fetch(1'b0);
      "ahead_skip_fetch_busy": build_ahead_skip_fetch(1'b1);
      "close_burst": build_close_burst();
      "mem_stall": build_mem_stall();
      "page_cross": build_page_cross();
      "random": build_random();
      "accept_conflict_burst": build_accept_conflict_burst();
      "shift_take": build_shift_take();
      "staggered_deadlines": build_staggered_deadlines();
      "random_stress": build_random_stress();
      default: fail($sformatf("unknown test %s", test));
    endcase

    cap       = sec_len_t'(cfg_cap);
    bc_offset = bc_cnt_t'(cfg_bc_offset);
    orbit_len = bc_cnt_t'(cfg_orbit_len);
    in_enable = 1'b0;
    rst_n     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (30) @(negedge clk);
    in_enable = 1'b1;

    fork
      begin
        wait (driver_done && closes_checked >= ev_total && adv_count >= ev_total);
      end
      begin
        repeat (watchdog_limit) @(posedge clk);
        error($sformatf(
              "watchdog: %0d of %0d items, %0d advances, %0d closes checked of %0d, %0d events queued, link state %0d",
              u_driver.item_index,
              items.size(),
              adv_count,
              closes_checked,
              expected_close.size(),
              ev_queued,
              fsm
              ));
      end
    join_any
    disable fork;
    repeat (60) @(negedge clk);

    // final checks
    if (closes_checked != ev_total || expected_close.size() != ev_total)
      error($sformatf(
            "%0d closes taken, %0d predicted, %0d events",
            closes_checked,
            expected_close.size(),
            ev_total
            ));
    if (adv_count != ev_total) error($sformatf("%0d advances for %0d events", adv_count, ev_total));
    for (int index = 0; index < 8; index++) begin
      if (dut_events[index] != model_events[index])
        error($sformatf(
              "event counter %0d: %0d pulses, expected %0d",
              index,
              dut_events[index],
              model_events[index]
              ));
    end
    if (spare_pages != TevCfgDefault.SparePages || page_req)
      error($sformatf("link holds %0d spare pages at the end", spare_pages));
    if (used_pages != 0) error($sformatf("%0d pages written and not closed", used_pages));
    if (close_valid || mem_wr_valid || next_wr_valid || fifo_level != 0 || reset_active)
      error("link not idle at the end");
    if (check_back_to_back) begin
      for (
          int unsigned index = back_to_back_first + 1;
          index < back_to_back_first + back_to_back_count;
          index++
      ) begin
        if (adv_cycle[index] != adv_cycle[index-1] + 1)
          error($sformatf(
                "overdue event %0d closed %0d cycles after the previous one",
                index,
                adv_cycle[index] - adv_cycle[index-1]
                ));
      end
    end
    if (ahead_skips < min_ahead_skips || skips_held < min_skips_held)
      error($sformatf(
            "%0d headers ahead by one into an event that closes at once, %0d with words held",
            ahead_skips,
            skips_held
            ));
    // The link decides a header ahead by one into an event closed at once exactly when
    // the model does.
    if (ahead_skips != fetch_decided)
      error($sformatf(
            "%0d headers ahead by one into an event that closes at once, the model decided %0d",
            ahead_skips,
            fetch_decided
            ));
    if (fetch_decided < min_fetch_decided || fetch_given_up < min_fetch_given_up)
      error($sformatf(
            "%0d such headers decided, %0d given up, expected at least %0d and %0d",
            fetch_decided,
            fetch_given_up,
            min_fetch_decided,
            min_fetch_given_up
            ));
    if (next_bus_waits < min_next_bus_waits)
      error($sformatf(
            "%0d cycles in which a check waited for the copy of the event after the expected one while it was on the bus",
            next_bus_waits
            ));
    if (open_copy_cycles < min_open_copy_cycles)
      error($sformatf("copy checked in %0d cycles of open sections", open_copy_cycles));
    if (expect_no_loss && (model_events[LINK_EV_MISSING] != 0 || model_events[LINK_EV_STRAY] != 0 ||
                           dut_events[LINK_EV_MISSING] != 0 || dut_events[LINK_EV_STRAY] != 0))
      error($sformatf(
            "sections lost: %0d MISSING closes and %0d stray words, model %0d and %0d",
            dut_events[LINK_EV_MISSING],
            dut_events[LINK_EV_STRAY],
            model_events[LINK_EV_MISSING],
            model_events[LINK_EV_STRAY]
            ));
    if (expect_no_stray && (model_events[LINK_EV_MISSING] != expected_missing ||
                            model_events[LINK_EV_STRAY] != 0 || dut_events[LINK_EV_STRAY] != 0))
      error($sformatf(
            "%0d stray words, model %0d and %0d MISSING closes, expected %0d",
            dut_events[LINK_EV_STRAY],
            model_events[LINK_EV_STRAY],
            model_events[LINK_EV_MISSING],
            expected_missing
            ));
    // Every burst length produced the case, with the copy bus at its limit.
    foreach (clash_first[round]) begin
      if (!clash_seen.exists(clash_burst[round])) clash_seen[clash_burst[round]] = 0;
      if (clash_first[round] inside {u_exp.clash_events}) clash_seen[clash_burst[round]]++;
    end
    foreach (clash_burst[round]) begin
      if (clash_seen[clash_burst[round]] == 0)
        error($sformatf(
              "no burst of %0d accepts whose first the link took while the bus brought its window",
              clash_burst[round]
              ));
    end
    if (u_exp.clash_resends < min_clash_resends)
      error($sformatf("%0d such accepts brought by the resend", u_exp.clash_resends));
    foreach (shift_first[round]) begin
      if (!shift_seen.exists(shift_burst[round])) shift_seen[shift_burst[round]] = 0;
      if (shift_first[round] inside {shift_events}) shift_seen[shift_burst[round]]++;
    end
    foreach (shift_burst[round]) begin
      if (shift_seen[shift_burst[round]] == 0)
        error($sformatf(
              "no burst of %0d accepts whose first a shift took while the bus brought the new window",
              shift_burst[round]
              ));
    end
    foreach (live_shift_first[round]) begin
      if (!live_shift_seen.exists(live_shift_burst[round]))
        live_shift_seen[live_shift_burst[round]] = 0;
      if (live_shift_first[round] inside {shift_events}) live_shift_seen[live_shift_burst[round]]++;
    end
    foreach (live_shift_burst[round]) begin
      if (live_shift_seen[live_shift_burst[round]] == 0)
        error($sformatf(
              "no burst of %0d accepts behind events past their deadlines whose first a shift took while the bus brought the new window",
              live_shift_burst[round]
              ));
    end
    if (dead_front_cycles < min_dead_front_cycles)
      error($sformatf(
            "%0d cycles with events past their deadline in front of live", dead_front_cycles));
    foreach (must_open[round]) begin
      int unsigned index;
      index = must_open[round];
      if (bus_brought.exists(index)) opened_from_bus++;
      if (index >= expected_close.size() || expected_close[index].event_index != index ||
          expected_close[index].flags != '0)
        error($sformatf("model does not open the section of event %0d", index));
    end
    if (opened_from_bus < min_opened_from_bus)
      error($sformatf(
            "%0d of the sections that must open had their copy from the copy bus", opened_from_bus
            ));
    if (rounds_checked < min_rounds_checked)
      error($sformatf(
            "%0d rounds with a section for every event checked, %0d built",
            rounds_checked,
            min_rounds_checked
            ));
    foreach (late_closes[index]) begin
      if (late_closes[index] < min_late_closes)
        error(
            $sformatf(
            "%0d closes with data held back by a MISSING close, kind %0d", late_closes[index], index
            ));
    end
    $display(
        "%s: %0d events, %0d cycles, at most %0d closes waiting, line FIFO level at most %0d, %0d cycles of waiting header checks, %0d of them for a copy, %0d headers ahead by one into an event that closes at once, %0d of them with words held, %0d such headers given up, held-back closes with data %0d/%0d/%0d (HEADER/END pair/after it), %0d cycles of open sections with the copy checked, %0d sections that waited for their event to be queued",
        test, ev_total, cycle, max_outstanding, max_fifo_level, wait_cycles, copy_waits,
        ahead_skips, skips_held, fetch_given_up, late_closes[0], late_closes[1], late_closes[2],
        open_copy_cycles, u_driver.queue_waits);
    $display(
        "%s: %0d resends, %0d accepts taken while the bus brought the window and followed by the next at once, %0d of them brought by the resend, %0d shifts that took a new accept while the bus brought the new window, %0d of them asked for after, %0d accepts released on a copy, %0d cycles with events past their deadline in front of live, %0d complete rounds checked, %0d sections that must open with their copy from the copy bus",
        test, u_exp.resends, u_exp.clash_events.size(), u_exp.clash_resends, shift_events.size(),
        shift_asked, release_fired, dead_front_cycles, rounds_checked, opened_from_bus);
    foreach (clash_seen[burst]) begin
      $display("%s: bursts of %0d with the case: %0d", test, burst, clash_seen[burst]);
    end
    foreach (shift_seen[burst]) begin
      $display("%s: bursts of %0d with the shift case: %0d", test, burst, shift_seen[burst]);
    end
    foreach (live_shift_seen[burst]) begin
      $display("%s: bursts of %0d with the shift case behind deadlines: %0d", test, burst,
               live_shift_seen[burst]);
    end
    finish_test();
  end

endmodule
