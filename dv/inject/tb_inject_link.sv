module tb_inject_link;

  import tev_pkg::*;
  import tev_tb_report_pkg::*;
  import tb_link_rx_pkg::define_event;
  import tb_link_rx_pkg::ev_total;
  import tb_link_rx_pkg::ev_release;
  import tb_link_rx_pkg::ev_rejected;
  import tb_link_rx_pkg::ev_timed_out;
  import tb_link_rx_pkg::ev_slot;

  localparam tev_cfg_t Cfg = TevCfgDefault;
  localparam int unsigned PatternWords = 256;
  localparam int unsigned DeadlineCycles = 3000;
  localparam int unsigned EndToHeader = 3;  // two cycles without a word in between

  // DUT: one injector lane in front of a link receiver
  logic                                           clk;
  logic                                           rst_n;
  inj_ctl_t                                       ctl;
  bc_cnt_t                                        bc_offset;
  bc_cnt_t                                        orbit_len;
  sec_len_t                                       cap;
  link_exp_t                                      exp;
  link_pos_t                                      pos;
  link_cur_t                                      cur;
  link_in_t                                       ext_in;
  link_in_t                                       rx_in;
  logic                                           host_en;
  logic                                           host_write;
  logic         [                            7:0] host_addr;
  link_word_t                                     host_wdata;
  link_word_t                                     host_rdata;
  fsm_state_t                                     lane_fsm;
  fsm_state_t                                     link_fsm;
  logic                                           reset_active;
  logic                                           adv;
  logic                                           page_req;
  logic                                           page_grant;
  page_t                                          grant_page;
  logic                                           next_wr_valid;
  next_wr_t                                       next_wr;
  logic                                           mem_wr_valid;
  mem_wr_req_t                                    mem_wr;
  mem_wr_line_t                                   mem_line;
  logic                                           line_taken;  // request of the last cycle
  logic         [$clog2(Cfg.LineFifoDepth+1)-1:0] fifo_level;
  logic                                           close_valid;
  sec_close_t                                     close;
  link_ev_t                                       events;

  tev_pattern_lane u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (ctl),
      .exp       (cur),
      .ext_in    (ext_in),
      .link_out  (rx_in),
      .host_en   (host_en),
      .host_write(host_write),
      .host_addr (host_addr),
      .host_wdata(host_wdata),
      .host_rdata(host_rdata),
      .fsm       (lane_fsm)
  );

  tev_link_rx #(
      .Cfg(Cfg)
  ) u_link_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_enable    (1'b1),
      .cap          (cap),
      .bc_offset    (bc_offset),
      .orbit_len    (orbit_len),
      .reset_req    (1'b0),
      .reset_active (reset_active),
      .link_in      (rx_in),
      .exp          (exp),
      .pos          (pos),
      .cur          (cur),
      .page_req     (page_req),
      .page_grant   (page_grant),
      .grant_page   (grant_page),
      .next_wr_valid(next_wr_valid),
      .next_wr      (next_wr),
      .next_wr_ready(1'b1),
      .mem_wr_valid (mem_wr_valid),
      .mem_wr       (mem_wr),
      .mem_wr_ready (1'b1),
      .fifo_level   (fifo_level),
      .mem_line     (mem_line),
      .close_valid  (close_valid),
      .close        (close),
      .close_ready  (1'b1),
      .events       (events),
      .fsm          (link_fsm)
  );

  assign adv = u_link_rx.adv;

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_watchdog #(.Cycles(3_000_000)) u_watchdog (.clk(clk));

  // CONTROLLER SIDE
  // The event queue and copy bus of the controller, fed from the event table.
  tb_link_exp u_exp (
      .clk             (clk),
      .rst_n           (rst_n),
      .adv             (adv),
      .pos             (pos),
      .exp             (exp),
      .close_taken     (close_valid),
      .bus_busy_percent(0)
  );

  int unsigned cycle;

  // SPARE PAGES
  // Pages are granted one cycle after they are asked for, numbered in turn.
  logic grant_armed;

  assign page_grant = page_req && grant_armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_armed <= 1'b0;
      grant_page  <= '0;
    end else begin
      grant_armed <= page_req && !page_grant;
      if (page_grant) grant_page <= grant_page + 1'b1;
    end
  end

  // EXPECTED RESULTS
  // The outcome of every played section at the receiver, from the fault table of the
  // specification.
  typedef struct {
    evt_cnt_t    evt;
    bc_cnt_t     bc;
    bit          rejected;
    inj_ctl_t    control;
    int unsigned since;     // cycle in which it became the expected event
  } event_t;

  typedef struct {
    sec_len_t   len;
    sec_flags_t flags;
  } close_t;

  event_t queue[$];
  close_t closes_expected[$];
  int unsigned counts_expected[8];
  int unsigned counts_seen[8];
  int unsigned closes_seen;
  evt_cnt_t next_evt;
  int unsigned head_at;  // event table index of queue[0]
  int unsigned end_cycle;
  bit next_waiting;
  int unsigned gaps_checked;
  line_data_t line_zero[page_t];  // last line 0 written to each page

  function automatic close_t expected_close(event_t event_item);
    close_t   result;
    inj_ctl_t control;
    control = event_item.control;
    result.len = '0;
    result.flags = '0;
    if (control.bad_header) begin
      result.flags[FLAG_MISSING] = 1'b1;
      counts_expected[LINK_EV_MISSING]++;
      counts_expected[LINK_EV_STRAY] += int'(control.length) + (control.drop_end ? 1 : 3);
    end else begin
      if (control.drop_end) begin
        result.flags[FLAG_TIMEOUT] = 1'b1;
        counts_expected[LINK_EV_TIMEOUT]++;
      end
      if (!event_item.rejected) begin
        result.len = (int'(control.length) > int'(cap)) ? cap : sec_len_t'(control.length);
        if (int'(control.length) > int'(cap)) begin
          result.flags[FLAG_TRUNCATED] = 1'b1;
          counts_expected[LINK_EV_TRUNCATED]++;
        end
        if (control.code_err && control.length != 0) begin
          result.flags[FLAG_CODE_ERR] = 1'b1;
          counts_expected[LINK_EV_CODE_ERR]++;
        end
      end
    end
    counts_expected[LINK_EV_SECTION]++;
    return result;
  endfunction

  function automatic inj_ctl_t random_ctl();
    inj_ctl_t value;
    value            = '0;
    value.self_test  = 1'b1;
    value.length     = InjLengthWidth'(chance(10) ? 0 : pick(1, 200));
    value.idle       = InjIdleWidth'(pick(0, 3));
    value.drop_end   = chance(20);
    value.bad_header = chance(20);
    value.code_err   = chance(30);
    return value;
  endfunction

  // SELF-TEST OVER AN OPEN SECTION
  bit          open_section_test;
  int unsigned self_test_cycle;  // first cycle in which the lane sees SELF_TEST
  int unsigned played_header_cycle;  // first HEADER at the link after it
  bit          word_at_cut;  // a word reached the link in the cycle of SELF_TEST

  // CLOCKED MODEL
  always @(posedge clk) begin
    if (!rst_n) line_taken = 1'b0;
    if (rst_n) begin
      cycle++;

      foreach (counts_seen[index]) if (events[index]) counts_seen[index]++;

      if (open_section_test && ctl.self_test && self_test_cycle == 0) begin
        self_test_cycle = cycle;
        word_at_cut = rx_in.valid;
      end
      if (open_section_test && self_test_cycle != 0 && played_header_cycle == 0 && rx_in.valid &&
          rx_in.ctrl && rx_in.data[15:12] == CTRL_HEADER)
        played_header_cycle = cycle;

      // gap from a second END word to the next HEADER, when the next event waits
      if (rx_in.valid && rx_in.ctrl && rx_in.data == 16'h2000 && lane_fsm == 4'd7) begin
        end_cycle = cycle;
        next_waiting = queue.size() > 1 && !queue[0].control.bad_header;
      end
      if (rx_in.valid && rx_in.ctrl && rx_in.data[15:12] == 4'h1) begin
        if (next_waiting && cycle - end_cycle != EndToHeader) begin
          fail($sformatf("HEADER %0d cycles after the second END word", cycle - end_cycle));
        end
        if (next_waiting) gaps_checked++;
        next_waiting = 1'b0;
      end

      // line 0 of a page, the close line if the page is the first of a section, one
      // cycle after its request
      if (line_taken && mem_line.line == '0) line_zero[mem_line.page] = mem_line.data;
      line_taken = mem_wr_valid;

      if (close_valid) begin
        close_t      expected;
        close_line_t close_line;
        sec_len_t    length;
        sec_flags_t  flags;
        slot_t       expected_slot;
        if (closes_expected.size() == 0) fail("close without an expected section");
        expected = closes_expected.pop_front();
        // a section with data keeps its length and flags in its close line
        close_line = close_line_t'(line_zero[close.rec.first_page]);
        length = close.rec.has_data ? close_line.len : '0;
        flags = close.rec.has_data ? close_line.flags : close.rec.flags;
        // closes come in queue order, each with the slot its event got at queue entry
        expected_slot = slot_t'(ev_slot[closes_seen]);
        if (close.slot != expected_slot || length != expected.len || flags != expected.flags) begin
          fail($sformatf(
               "close of slot %0d length %0d flags %02h, expected slot %0d length %0d flags %02h",
               close.slot,
               length,
               flags,
               expected_slot,
               expected.len,
               expected.flags
               ));
        end
        closes_seen++;
      end

      // the receiver closes the expected event; the next one shows from the next cycle
      if (adv) begin
        if (queue.size() == 0) fail("close without an expected event");
        void'(queue.pop_front());
        head_at++;
        if (queue.size() != 0) queue[0].since = cycle;
      end else if (queue.size() != 0 && cycle - queue[0].since >= DeadlineCycles) begin
        ev_timed_out[head_at] = 1'b1;
      end
      ctl <= (queue.size() != 0) ? queue[0].control : '0;
    end
  end

  task automatic push_event();
    event_t      fresh;
    int unsigned index;
    fresh.evt      = next_evt;
    fresh.bc       = bc_cnt_t'(pick(0, int'(orbit_len) - 1));
    fresh.rejected = chance(15);
    fresh.control  = random_ctl();
    fresh.since    = cycle;
    next_evt++;
    closes_expected.push_back(expected_close(fresh));
    queue.push_back(fresh);
    index = define_event(fresh.evt, fresh.bc, 1'b1);
    ev_rejected[index] = fresh.rejected;
    ev_release = ev_total;
  endtask

  // A front-end section of the expected event streams on the link input, and SELF_TEST
  // is set after some of its payload words. The lane must start the expected event at
  // once: no word reaches the link in the cycle in which the lane sees SELF_TEST, and
  // the lane's HEADER comes in the next one. That HEADER closes the open section with
  // flag NO_END and the payload words received before the cut. No other event is
  // expected, so the played header is stray with every word after it: its payload
  // words and, unless the section drops it, its END pair.
  task automatic run_open_section();
    int unsigned befores[] = '{3, 1, 2, 6, 17, 40};
    open_section_test = 1'b1;
    foreach (befores[round]) begin
      event_t      fresh;
      close_t      expected;
      int unsigned words;
      fresh.evt = next_evt;
      fresh.bc = bc_cnt_t'(pick(0, int'(orbit_len) - 1));
      fresh.rejected = 1'b0;
      fresh.control = '0;
      fresh.control.length = InjLengthWidth'(pick(0, 12));
      fresh.control.drop_end = round % 3 == 2;
      fresh.since = cycle;
      next_evt++;
      expected.len = sec_len_t'(befores[round]);
      expected.flags = '0;
      expected.flags[FLAG_NO_END] = 1'b1;
      closes_expected.push_back(expected);
      counts_expected[LINK_EV_SECTION]++;
      counts_expected[LINK_EV_NO_END]++;
      counts_expected[LINK_EV_STRAY] +=
          1 + int'(fresh.control.length) + (fresh.control.drop_end ? 0 : 2);
      queue.push_back(fresh);
      void'(define_event(fresh.evt, fresh.bc, 1'b1));
      ev_release = ev_total;
      repeat (20) @(posedge clk);

      // front-end section, cut after befores[round] payload words
      self_test_cycle = 0;
      played_header_cycle = 0;
      words = 3 + befores[round] + 4;
      for (int unsigned word = 0; word < words; word++) begin
        logic [11:0] bunch;
        bunch = 12'((32'(fresh.bc) + 32'(bc_offset)) % 32'(orbit_len));
        @(negedge clk);
        ext_in = '0;
        ext_in.valid = 1'b1;
        case (word)
          0: begin
            ext_in.ctrl = 1'b1;
            ext_in.data = {CTRL_HEADER, 4'h0, fresh.evt[23:16]};
          end
          1: ext_in.data = fresh.evt[15:0];
          2: ext_in.data = {4'h0, bunch};
          default: ext_in.data = link_word_t'($urandom);
        endcase
        if (word == 2 + befores[round]) queue[0].control.self_test = 1'b1;
      end
      @(negedge clk);
      ext_in = '0;
      if (self_test_cycle == 0 || played_header_cycle != self_test_cycle + 1 || word_at_cut)
        fail($sformatf(
             "SELF_TEST seen in cycle %0d with a word %0d, lane HEADER in cycle %0d, round %0d",
             self_test_cycle,
             word_at_cut,
             played_header_cycle,
             round
             ));
      while (queue.size() != 0 || lane_fsm != 4'd0) @(posedge clk);
      repeat (20) @(posedge clk);
    end
  endtask

  // SEQUENCE
  initial begin
    start("", "inject_link");
    cycle = 0;
    open_section_test = 1'b0;
    self_test_cycle = 0;
    played_header_cycle = 0;
    word_at_cut = 1'b0;
    closes_seen = 0;
    gaps_checked = 0;
    next_waiting = 1'b0;
    end_cycle = 0;
    foreach (counts_expected[index]) begin
      counts_expected[index] = 0;
      counts_seen[index] = 0;
    end
    head_at = 0;
    ev_total = 0;
    ev_release = 0;
    next_evt = evt_cnt_t'($urandom);
    orbit_len = bc_cnt_t'(pick(100, 3564));
    bc_offset = bc_cnt_t'(pick(0, int'(orbit_len) - 1));
    cap = sec_len_t'(pick(60, 250));
    ctl = '0;
    ext_in = '0;
    host_en = 1'b0;
    host_write = 1'b0;
    host_addr = '0;
    host_wdata = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // pattern through the RAM port of the lane
    for (int unsigned index = 0; index < PatternWords; index++) begin
      @(negedge clk);
      host_en    = 1'b1;
      host_write = 1'b1;
      host_addr  = 8'(index);
      host_wdata = link_word_t'($urandom);
    end
    @(negedge clk);
    host_en = 1'b0;

    if (test == "self_test_open_section") begin
      run_open_section();
    end else begin
      repeat (300) begin
        while (queue.size() >= 4) @(posedge clk);
        @(posedge clk);
        push_event();
        repeat (pick(0, 200)) @(posedge clk);
      end
    end
    while (queue.size() != 0 || closes_expected.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);

    foreach (counts_seen[index]) begin
      if (counts_seen[index] != counts_expected[index]) begin
        fail($sformatf(
             "link counter %0d is %0d, expected %0d",
             index,
             counts_seen[index],
             counts_expected[index]
             ));
      end
    end
    if (!open_section_test && gaps_checked == 0) fail("no section followed a waiting event");
    $display("%s: %0d closes, %0d gaps checked, counters %p", test_name, closes_seen, gaps_checked,
             counts_seen);
    finish_test();
  end

endmodule
