module tb_inject;

  import tev_pkg::*;
  import tev_tb_report_pkg::*;

  localparam tev_cfg_t Cfg = TevCfgDefault;
  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned PatternWords = 256;
  localparam int unsigned QueueMax = 6;
  localparam int SlotReuseCycles = 16;
  localparam link_word_t EndData = 16'h2000;

  // DUT
  logic                            clk;
  logic                            rst_n;
  inj_ctl_t   [MaxLinks-1:0]       ctl;
  logic       [MaxLinks-1:0][11:0] bc_offset;
  bc_cnt_t                         orbit_len;
  link_cur_t                       exp           [NumLinks];
  link_in_t                        ext_in        [NumLinks];
  link_in_t                        link_out      [NumLinks];
  logic                            win_valid;
  win_req_t                        win_req;
  logic                            win_ready;
  logic                            win_rsp_valid;
  win_rsp_t                        win_rsp;
  fsm_state_t [MaxLinks-1:0]       fsm;

  tev_pattern_inj #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl          (ctl),
      .exp          (exp),
      .ext_in       (ext_in),
      .link_out     (link_out),
      .win_valid    (win_valid),
      .win_req      (win_req),
      .win_ready    (win_ready),
      .win_rsp_valid(win_rsp_valid),
      .win_rsp      (win_rsp),
      .fsm          (fsm)
  );

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_watchdog u_watchdog (.clk(clk));

  int unsigned cycle;

  // KNOBS
  bit          knob_faults;  // random DROP_END, BAD_HEADER, CODE_ERR
  int unsigned knob_idle_max;
  int unsigned knob_length_max;
  bit          knob_follow;  // disabled, timed-out and rejected events
  bit          knob_deadline;  // deadlines that pass while a header is sent
  bit          knob_slot_reuse;  // one slot for every event
  bit          knob_mode;  // SELF_TEST toggles
  bit          knob_apb;  // pattern window traffic while lanes play
  int unsigned knob_copy_delay;  // cycles the receiver may wait for a copy
  bit          knob_back_to_back;  // events waiting, each closed at the earliest
  int unsigned knob_push_percent;
  bit          traffic;  // event generation and control changes enabled

  // EVENT QUEUES
  // The queue of a lane stands for the link's expected events. Its head drives exp,
  // and it is popped where the link receiver would close the event.
  typedef struct {
    slot_t    slot;
    evt_cnt_t evt;
    bc_cnt_t  bc;
    bit       enabled;
    bit       rejected;
    bit       timed_out;
    bit       expect_play;
    bit       played;
  } event_t;

  event_t queue[NumLinks][$];
  evt_cnt_t next_evt[NumLinks];
  int pop_at[NumLinks];  // cycle of the scheduled pop, -1 none
  int unsigned head_pos[NumLinks];  // queue position of the head
  int head_loaded_at[NumLinks];  // cycle from which the head's copy is loaded
  int unsigned early_starts;  // starts the copy would not have allowed
  bit ready_before[NumLinks];  // the head's copy was ready in the cycle before
  int end_cycle[NumLinks];  // cycle of the last END pair, -1 none
  bit waiting_at_end[NumLinks];  // the next event was queued and playable then
  int unsigned prompt_starts;  // HEADERs in the third cycle after the END pair
  int timeout_at[NumLinks];  // cycle in which the head times out
  int slot_free_at[NumLinks][MaxSlots];
  int unsigned events_played[NumLinks];
  int unsigned events_skipped[NumLinks];

  // PATTERN MODEL
  link_word_t pattern[NumLinks][PatternWords];

  // CHECKER STATE
  typedef enum int unsigned {
    CkOut,
    CkEvent,
    CkBunch,
    CkBody,
    CkEnd2
  } ck_state_e;

  ck_state_e   ck_state         [NumLinks];
  inj_ctl_t    ctl_before       [NumLinks];  // INJ_CTRL in the previous cycle
  inj_ctl_t    sec_ctl          [NumLinks];
  event_t      sec_event        [NumLinks];
  int unsigned sec_words        [NumLinks];
  int unsigned sec_idles        [NumLinks];
  int unsigned sec_extra        [NumLinks];
  int unsigned sec_accesses     [NumLinks];
  bit          must_start       [NumLinks];  // a HEADER is due in this cycle
  bit          start_next       [NumLinks];
  int unsigned since_reset;
  int unsigned sections         [NumLinks];
  int unsigned total_extra;
  int unsigned total_accesses;
  int unsigned total_payload;
  int unsigned total_pass_words;
  int unsigned total_bad_bunch;

  // bunch words marked by a close in the cycle of the event word
  int unsigned late_bad_bunch;
  bit          event_exp_same   [NumLinks];

  function automatic bc_cnt_t aligned_bc(bc_cnt_t bc, bc_cnt_t offset, bc_cnt_t length);
    int unsigned sum;
    sum = int'(bc) + int'(offset);
    if (sum >= int'(length)) sum -= int'(length);
    return bc_cnt_t'(sum);
  endfunction

  function automatic bit is_idle(link_in_t word);
    return word.valid && word.ctrl && word.data == 16'h0000 && !word.code_err;
  endfunction

  function automatic bit is_end(link_in_t word);
    return word.valid && word.ctrl && word.data == EndData && !word.code_err;
  endfunction

  function automatic string word_text(link_in_t word);
    return $sformatf(
        "{valid %0b ctrl %0b code_err %0b data %04h}",
        word.valid,
        word.ctrl,
        word.code_err,
        word.data
    );
  endfunction

  // Section end: the lane is silent from here stop_cycle the event is popped.
  function automatic void section_done(int unsigned link);
    if (sec_extra[link] > sec_accesses[link]) begin
      fail($sformatf(
           "link %0d: %0d extra IDLE words with %0d window accesses",
           link,
           sec_extra[link],
           sec_accesses[link]
           ));
    end
    total_extra += sec_extra[link];
    sections[link]++;
    ck_state[link] = CkOut;
    if (queue[link].size() != 0 && queue[link][0].slot == sec_event[link].slot &&
        queue[link][0].evt == sec_event[link].evt && pop_at[link] < 0 && timeout_at[link] < 0) begin
      if (sec_ctl[link].drop_end || sec_ctl[link].bad_header) begin
        // the receiver waits for the deadline
        timeout_at[link] = int'(cycle) + int'(pick(3, 40));
      end else begin
        pop_at[link] = int'(cycle) + (knob_back_to_back ? 1 : int'(pick(1, 3)));
      end
    end
  endfunction

  // One cycle of one lane: the word on link_out against the model.
  function automatic void check_lane(int unsigned link);
    link_in_t word;
    bit       head_shown;
    bit       exp_same;
    word = link_out[link];
    head_shown = queue[link].size() != 0;
    exp_same = exp[link].valid && exp[link].slot == sec_event[link].slot;

    case (ck_state[link])
      CkOut: begin
        if (must_start[link]) begin
          if (!(word.valid && word.ctrl && word.data[15:12] == 4'h1)) begin
            fail($sformatf(
                 "link %0d: expected event %0h not started, word %s",
                 link,
                 queue[link][0].evt,
                 word_text(
                     word
                 )
                 ));
          end
        end
        if (!ctl[link].self_test && !must_start[link]) begin
          if (word !== ext_in[link]) begin
            fail($sformatf(
                 "link %0d: pass-through word %s, link input %s",
                 link,
                 word_text(
                     word
                 ),
                 word_text(
                     ext_in[link]
                 )
                 ));
          end
          total_pass_words++;
        end else if (word.valid) begin
          if (!(word.ctrl && word.data[15:12] == 4'h1)) begin
            fail($sformatf("link %0d: word %s between sections", link, word_text(word)));
          end
          if (!head_shown) fail($sformatf("link %0d: section without an expected event", link));
          if (!ready_before[link]) begin
            early_starts++;
            fail($sformatf("link %0d: section started before the copy of its event", link));
          end
          if (end_cycle[link] >= 0 && waiting_at_end[link]) begin
            // an event that was waiting at the END pair starts three cycles after it
            if (int'(cycle) == end_cycle[link] + 3) prompt_starts++;
            else if (knob_back_to_back) begin
              fail($sformatf(
                   "link %0d: HEADER %0d cycles after the END pair",
                   link,
                   int'(cycle) - end_cycle[link]
                   ));
            end
          end
          end_cycle[link] = -1;
          if (queue[link][0].played) begin
            fail($sformatf("link %0d: event %0h played twice", link, queue[link][0].evt));
          end
          if (!queue[link][0].expect_play || queue[link][0].timed_out) begin
            fail($sformatf("link %0d: event %0h played against its state", link, queue[link][0].evt
                 ));
          end
          queue[link][0].played = 1'b1;
          sec_event[link] = queue[link][0];
          sec_ctl[link] = ctl_before[link];
          sec_words[link] = 0;
          sec_idles[link] = 0;
          sec_extra[link] = 0;
          sec_accesses[link] = 0;
          events_played[link]++;
          if (word.data[11:8] != (sec_ctl[link].bad_header ? 4'hF : 4'h0) ||
              word.data[7:0] != sec_event[link].evt[23:16] || word.code_err) begin
            fail($sformatf(
                 "link %0d: HEADER %s for event %0h", link, word_text(word), sec_event[link].evt));
          end
          ck_state[link] = CkEvent;
          if (knob_deadline && chance(30) && timeout_at[link] < 0 && pop_at[link] < 0) begin
            pop_at[link] = int'(cycle) + int'(pick(0, 2));
          end
        end
      end

      CkEvent: begin
        if (!word.valid || word.ctrl || word.code_err) begin
          fail($sformatf("link %0d: event word %s", link, word_text(word)));
        end
        if (exp_same && word.data != sec_event[link].evt[15:0]) begin
          fail($sformatf(
               "link %0d: event word %s for event %0h", link, word_text(word), sec_event[link].evt
               ));
        end
        event_exp_same[link] = exp_same;
        ck_state[link] = CkBunch;
      end

      CkBunch: begin
        bit      corrupt;
        bc_cnt_t bunch;
        corrupt = sec_ctl[link].bad_header || !exp_same;
        bunch   = aligned_bc(sec_event[link].bc, bc_offset[link], orbit_len);
        if (!word.valid || word.ctrl || word.code_err ||
            word.data[15:12] != (corrupt ? 4'hF : 4'h0) ||
            (exp_same && word.data[11:0] != bunch)) begin
          fail($sformatf(
               "link %0d: bunch word %s, expected bunch %03h%s",
               link,
               word_text(
                   word
               ),
               bunch,
               corrupt ? " marked bad" : ""
               ));
        end
        if (!exp_same) total_bad_bunch++;
        if (!exp_same && event_exp_same[link]) late_bad_bunch++;
        if (sec_ctl[link].length == 0) begin
          if (sec_ctl[link].drop_end) section_done(link);
          else ck_state[link] = CkBody;
        end else begin
          ck_state[link] = CkBody;
        end
      end

      CkBody: begin
        int unsigned required;
        required = (sec_words[link] == 0) ? 0 : int'(sec_ctl[link].idle);
        if (is_idle(word)) begin
          sec_idles[link]++;
          if (sec_words[link] == int'(sec_ctl[link].length) && sec_idles[link] > required) begin
            fail($sformatf(
                 "link %0d: %0d IDLE words after the last payload word", link, sec_idles[link]));
          end
        end else if (word.valid && !word.ctrl) begin
          link_word_t expected;
          if (sec_words[link] == int'(sec_ctl[link].length)) begin
            fail($sformatf("link %0d: payload word beyond LENGTH %0d", link, sec_ctl[link].length));
          end
          if (sec_idles[link] < required) begin
            fail($sformatf(
                 "link %0d: %0d IDLE words before payload word %0d, IDLE is %0d",
                 link,
                 sec_idles[link],
                 sec_words[link],
                 sec_ctl[link].idle
                 ));
          end
          sec_extra[link] += sec_idles[link] - required;
          expected = pattern[link][sec_words[link]%PatternWords];
          if (word.data != expected) begin
            fail($sformatf(
                 "link %0d: payload word %0d is %04h, pattern %04h",
                 link,
                 sec_words[link],
                 word.data,
                 expected
                 ));
          end
          if (word.code_err != (sec_ctl[link].code_err && sec_words[link] == 0)) begin
            fail($sformatf(
                 "link %0d: code_err %0b on payload word %0d", link, word.code_err, sec_words[link]
                 ));
          end
          sec_words[link]++;
          sec_idles[link] = 0;
          total_payload++;
        end else if (is_end(word)) begin
          if (sec_ctl[link].drop_end) fail($sformatf("link %0d: END word with DROP_END", link));
          if (sec_words[link] != int'(sec_ctl[link].length) ||
              sec_idles[link] != ((sec_words[link] == 0) ? 0 : int'(sec_ctl[link].idle))) begin
            fail($sformatf(
                 "link %0d: END after %0d words and %0d IDLE words",
                 link,
                 sec_words[link],
                 sec_idles[link]
                 ));
          end
          ck_state[link] = CkEnd2;
        end else begin
          fail($sformatf("link %0d: word %s in a section", link, word_text(word)));
        end
        if (ck_state[link] == CkBody && sec_ctl[link].drop_end &&
            sec_words[link] == int'(sec_ctl[link].length) &&
            sec_idles[link] == ((sec_words[link] == 0) ? 0 : int'(sec_ctl[link].idle))) begin
          section_done(link);
        end
      end

      CkEnd2: begin
        if (!is_end(word)) fail($sformatf("link %0d: second END is %s", link, word_text(word)));
        end_cycle[link] = int'(cycle);
        waiting_at_end[link] = queue[link].size() > 1 && queue[link][1].expect_play &&
            !queue[link][1].timed_out && ctl[link].self_test;
        section_done(link);
      end

      default: fail("checker state");
    endcase
  endfunction

  // The lane must start in the next cycle when it is between sections in self-test
  // and the head is an event it has to play.
  function automatic bit lane_must_start(int unsigned link);
    if (ck_state[link] != CkOut || !ctl[link].self_test) return 1'b0;
    if (queue[link].size() == 0) return 1'b0;
    if (!exp[link].valid || !exp[link].ready) return 1'b0;
    return !queue[link][0].played && queue[link][0].expect_play && !queue[link][0].timed_out;
  endfunction

  // EXPECTED-EVENT SOURCE
  function automatic void pop_head(int unsigned link);
    event_t head;
    head = queue[link].pop_front();
    slot_free_at[link][head.slot] = int'(cycle) + SlotReuseCycles;
    if (head.played != head.expect_play) begin
      fail($sformatf(
           "link %0d: event %0h left %0s",
           link,
           head.evt,
           head.played ? "played against its state" : "without being played"
           ));
    end
    if (!head.played) events_skipped[link]++;
    pop_at[link] = -1;
    timeout_at[link] = -1;
    head_pos[link]++;
    head_loaded_at[link] = int'(cycle) + int'(pick(0, knob_copy_delay));
  endfunction

  function automatic void step_events(int unsigned link);
    bit popped;
    popped = 1'b0;
    // deadlines and closes
    if (timeout_at[link] >= 0 && int'(cycle) >= timeout_at[link] && queue[link].size() != 0) begin
      if (!queue[link][0].timed_out) begin
        queue[link][0].timed_out = 1'b1;
        pop_at[link] = int'(cycle) + 1;
      end
    end
    if (pop_at[link] >= 0 && int'(cycle) >= pop_at[link] && queue[link].size() != 0) begin
      pop_head(link);
      popped = 1'b1;
    end else if (queue[link].size() != 0 && !ctl[link].self_test && ck_state[link] == CkOut &&
                 !queue[link][0].played && pop_at[link] < 0 && chance(
            2
        )) begin
      // out of self-test the link input closes the event
      queue[link][0].expect_play = 1'b0;
      pop_head(link);
      popped = 1'b1;
    end else if (queue[link].size() != 0 && pop_at[link] < 0 &&
                 (!queue[link][0].enabled || queue[link][0].timed_out)) begin
      // a receiver closes such an event at once
      pop_at[link] = int'(cycle) + 1;
    end

    // new events
    if (traffic && queue[link].size() < QueueMax && chance(knob_push_percent)) begin
      event_t fresh;
      // A slot comes back only after the link has moved past it, so exp is invalid
      // for at least one cycle in between.
      if (knob_slot_reuse && (queue[link].size() != 0 || popped)) return;
      fresh.evt  = next_evt[link];
      fresh.slot = knob_slot_reuse ? slot_t'(3) : slot_t'(next_evt[link]);
      if (knob_follow || knob_mode) begin
        // Any free slot. A closed event's slot is taken again only some cycles later,
        // because the event must first be read out or discarded.
        bit used[MaxSlots];
        int unsigned free_count;
        foreach (used[slot]) used[slot] = int'(cycle) < slot_free_at[link][slot];
        foreach (queue[link][position]) used[queue[link][position].slot] = 1'b1;
        free_count = 0;
        foreach (used[slot]) if (!used[slot]) free_count++;
        if (free_count == 0) return;
        free_count = pick(1, free_count);
        foreach (used[slot]) begin
          if (!used[slot]) begin
            free_count--;
            if (free_count == 0) fresh.slot = slot_t'(slot);
          end
        end
      end
      fresh.bc = bc_cnt_t'(pick(0, int'(orbit_len) - 1));
      fresh.enabled = knob_follow ? chance(85) : 1'b1;
      fresh.rejected = knob_follow ? chance(20) : 1'b0;
      fresh.timed_out = knob_follow ? chance(8) : 1'b0;
      fresh.expect_play = fresh.enabled && !fresh.timed_out;
      fresh.played = 1'b0;
      next_evt[link]++;
      if (queue[link].size() == 0) begin
        head_loaded_at[link] = int'(cycle) + int'(pick(0, knob_copy_delay));
      end
      queue[link].push_back(fresh);
    end
  endfunction

  // The receiver's view of the head: the copy of parity head_pos holds the head and
  // the other copy the event after it, with the bunch counter aligned. The head's
  // copy is ready in the cycle before it is loaded.
  function automatic link_cur_t exp_of(int unsigned link);
    link_cur_t   value;
    int unsigned copy;
    value = '0;
    copy = head_pos[link] % 2;
    value.copy = copy[0];
    if (queue[link].size() != 0) begin
      value.valid        = 1'b1;
      value.slot         = queue[link][0].slot;
      value.enabled      = queue[link][0].enabled;
      value.timed_out    = queue[link][0].timed_out;
      value.rejected     = queue[link][0].rejected;
      value.ready        = int'(cycle) + 1 >= head_loaded_at[link];
      value.loaded[copy] = int'(cycle) >= head_loaded_at[link];
      value.evt[copy]    = queue[link][0].evt;
      value.bc[copy]     = aligned_bc(queue[link][0].bc, bc_offset[link], orbit_len);
      if (queue[link].size() > 1) begin
        value.next_valid     = 1'b1;
        value.loaded[1-copy] = 1'b1;
        value.evt[1-copy]    = queue[link][1].evt;
        value.bc[1-copy]     = aligned_bc(queue[link][1].bc, bc_offset[link], orbit_len);
      end
    end
    return value;
  endfunction

  function automatic inj_ctl_t random_ctl(bit self_test);
    inj_ctl_t value;
    value = '0;
    value.self_test = self_test;
    value.length = InjLengthWidth'(chance(10) ? 0 : pick(1, knob_length_max));
    value.idle = InjIdleWidth'(pick(0, knob_idle_max));
    if (knob_faults) begin
      value.drop_end   = chance(25);
      value.bad_header = chance(25);
      value.code_err   = chance(30);
    end
    return value;
  endfunction

  // WINDOW MODEL
  typedef struct {
    bit          write;
    int unsigned link;
    int unsigned index;
    link_word_t  data;
  } access_t;

  bit      access_pending;
  access_t access_taken;
  int      window_wait;

  // CLOCKED MODEL
  // Everything is sampled at the rising edge before the DUT's flops update, and the
  // inputs for the next cycle are driven with nonblocking assignments.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      since_reset++;

      // window response and bound
      if (access_pending) begin
        if (!win_rsp_valid) fail("window access not answered in the next cycle");
        if (access_taken.link >= NumLinks) begin
          if (!win_rsp.err) fail("access outside the lanes answered without error");
        end else begin
          if (win_rsp.err) fail("pattern access answered with an error");
          if (!access_taken.write &&
              win_rsp.rdata != 32'(pattern[access_taken.link][access_taken.index])) begin
            fail($sformatf(
                 "PATTERN[%0d][%0d] read %08h, model %04h",
                 access_taken.link,
                 access_taken.index,
                 win_rsp.rdata,
                 pattern[access_taken.link][access_taken.index]
                 ));
          end
        end
        access_pending = 1'b0;
      end else if (win_rsp_valid) begin
        fail("window response without an access");
      end

      for (int unsigned link = 0; link < NumLinks; link++) begin
        bit out_before;
        out_before = ck_state[link] == CkOut;
        check_lane(link);
        start_next[link] = out_before && lane_must_start(link);
      end

      // window access of this cycle
      if (win_valid) begin
        if (!win_ready) begin
          if (since_reset > 1) fail("window access not taken in the cycle it is presented");
        end else begin
          access_taken.write = win_req.write;
          access_taken.link  = int'(win_req.addr[11:8]);
          access_taken.index = int'(win_req.addr[7:0]);
          access_taken.data  = win_req.wdata[15:0];
          access_pending     = 1'b1;
          if (access_taken.link < NumLinks) begin
            if (ck_state[access_taken.link] != CkOut) sec_accesses[access_taken.link]++;
            total_accesses++;
            if (access_taken.write)
              pattern[access_taken.link][access_taken.index] = access_taken.data;
          end
        end
      end

      for (int unsigned link = 0; link < NumLinks; link++) begin
        ctl_before[link]   = ctl[link];
        must_start[link]   = start_next[link];
        ready_before[link] = exp[link].ready;
        step_events(link);
      end
    end
  end

  // exp and the start rule follow the queues after every step
  always @(negedge clk) begin
    for (int unsigned link = 0; link < NumLinks; link++) begin
      exp[link] <= exp_of(link);
    end
  end


  // STIMULUS
  task automatic reset_dut(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      queue[link].delete();
      pop_at[link] = -1;
      timeout_at[link] = -1;
      ck_state[link] = CkOut;
      must_start[link] = 1'b0;
      start_next[link] = 1'b0;
    end
    access_pending = 1'b0;
    since_reset = 0;
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic window_access(bit write, int unsigned link, int unsigned index, link_word_t data);
    win_valid <= 1'b1;
    win_req.write <= write;
    win_req.addr <= WinAddrWidth'((link << 8) | index);
    win_req.wdata <= {16'($urandom), data};
    forever begin
      @(posedge clk);
      #1;
      if (access_pending) break;
    end
    win_valid <= 1'b0;
    win_req   <= '0;
    @(posedge clk);
    #1;
  endtask

  task automatic load_patterns();
    for (int unsigned link = 0; link < NumLinks; link++) begin
      for (int unsigned index = 0; index < PatternWords; index++) begin
        window_access(1'b1, link, index, link_word_t'($urandom));
      end
    end
    // read back a sample of every RAM
    for (int unsigned count = 0; count < 200; count++) begin
      window_access(1'b0, pick(0, NumLinks - 1), pick(0, PatternWords - 1), '0);
    end
  endtask

  task automatic set_ctl(int unsigned link, inj_ctl_t value);
    ctl[link] <= value;
  endtask

  // Runs traffic for a number of cycles, changing INJ_CTRL of lanes at random.
  task automatic run_traffic(int unsigned cycles, int unsigned ctl_percent);
    traffic = 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      for (int unsigned link = 0; link < NumLinks; link++) begin
        ext_in[link] <= link_in_t'($urandom);
        if (chance(ctl_percent)) begin
          set_ctl(link, random_ctl(knob_mode ? chance(70) : ctl[link].self_test));
        end
      end
    end
    traffic = 1'b0;
  endtask

  task automatic window_traffic(int unsigned cycles);
    int unsigned stop_cycle;
    stop_cycle = cycle + cycles;
    while (cycle < stop_cycle) begin
      if (chance(15)) begin
        int unsigned link;
        link = chance(3) ? pick(NumLinks, 15) : pick(0, NumLinks - 1);
        window_access(chance(50), link, pick(0, PatternWords - 1), link_word_t'($urandom));
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic drain();
    // let every queued event be played and closed
    int unsigned waited;
    waited = 0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      while ((queue[link].size() != 0 || ck_state[link] != CkOut) && waited < 200_000) begin
        @(posedge clk);
        waited++;
      end
    end
    if (waited >= 200_000) fail("queues did not drain");
  endtask

  task automatic all_self_test();
    for (int unsigned link = 0; link < NumLinks; link++) set_ctl(link, random_ctl(1'b1));
  endtask

  task automatic run_test(int unsigned cycles, int unsigned ctl_percent);
    fork
      run_traffic(cycles, ctl_percent);
      if (knob_apb) window_traffic(cycles);
    join
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (knob_mode) set_ctl(link, random_ctl(1'b1));
    end
    drain();
  endtask

  task automatic test_reset();
    // core reset in mid-traffic, an access in the first cycle after it
    for (int unsigned round = 0; round < 6; round++) begin
      all_self_test();
      fork
        run_traffic(pick(200, 800), 2);
      join
      rst_n <= 1'b0;
      @(posedge clk);
      #1;
      if (win_ready) fail("window ready during reset");
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (link_out[link].valid && ctl[link].self_test) fail("lane plays during reset");
      end
      reset_dut(pick(1, 4));
      window_access(1'b0, pick(0, NumLinks - 1), pick(0, PatternWords - 1), '0);
      window_access(1'b1, pick(0, NumLinks - 1), pick(0, PatternWords - 1), link_word_t'($urandom));
    end
    all_self_test();
    run_traffic(2000, 2);
    drain();
  endtask

  // Every lane holds an expected event on slot 0 through the end of a core reset,
  // so the event is valid and enabled in the first cycle after rst_n rises. Slot 0 is
  // also the reset value of the lane's played slot, so a lane that came out of reset
  // marked as played would skip it.
  task automatic test_first_cycle();
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned link = 0; link < NumLinks; link++) begin
        inj_ctl_t value;
        value = random_ctl(1'b1);
        value.length = InjLengthWidth'(pick(1, knob_length_max));
        set_ctl(link, value);
      end
      rst_n <= 1'b0;
      repeat (pick(1, 4)) @(posedge clk);
      #1;

      // model reset
      for (int unsigned link = 0; link < NumLinks; link++) begin
        event_t fresh;
        queue[link].delete();
        pop_at[link] = -1;
        timeout_at[link] = -1;
        ck_state[link] = CkOut;
        must_start[link] = 1'b0;
        start_next[link] = 1'b0;
        foreach (slot_free_at[link][slot]) slot_free_at[link][slot] = 0;
        fresh.slot = slot_t'(0);
        fresh.evt = next_evt[link];
        fresh.bc = bc_cnt_t'(pick(0, int'(orbit_len) - 1));
        fresh.enabled = 1'b1;
        fresh.rejected = 1'b0;
        fresh.timed_out = 1'b0;
        fresh.expect_play = 1'b1;
        fresh.played = 1'b0;
        next_evt[link]++;
        queue[link].push_back(fresh);
        events_played[link] = 0;
      end
      access_pending = 1'b0;
      since_reset = 0;

      // exp settles while the core is still in reset
      @(negedge clk);
      @(negedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      #1;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (!exp[link].valid || exp[link].slot != slot_t'(0) || !exp[link].enabled) begin
          fail($sformatf("link %0d: no slot 0 event in the first cycle after reset", link));
        end
      end

      drain();
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (events_played[link] != 1) begin
          fail($sformatf(
               "link %0d: %0d sections for the slot 0 event after reset", link, events_played[link]
               ));
        end
      end
    end
  endtask

  // SEQUENCE
  initial begin
    start("random", "inject_");
    cycle = 0;
    traffic = 1'b0;
    knob_faults = 1'b0;
    knob_idle_max = 0;
    knob_length_max = 40;
    knob_follow = 1'b0;
    knob_deadline = 1'b0;
    knob_slot_reuse = 1'b0;
    knob_mode = 1'b0;
    knob_apb = 1'b0;
    knob_push_percent = 5;
    knob_copy_delay = 0;
    knob_back_to_back = 1'b0;
    early_starts = 0;
    prompt_starts = 0;
    access_pending = 1'b0;
    since_reset = 0;
    total_extra = 0;
    total_accesses = 0;
    total_payload = 0;
    total_pass_words = 0;
    total_bad_bunch = 0;
    late_bad_bunch = 0;
    win_valid = 1'b0;
    win_req = '0;
    orbit_len = bc_cnt_t'(chance(50) ? 3564 : pick(20, 200));
    for (int unsigned link = 0; link < MaxLinks; link++) begin
      ctl[link] = '0;
      bc_offset[link] = (link < NumLinks) ? 12'(pick(0, int'(orbit_len) - 1)) : '0;
    end
    for (int unsigned link = 0; link < NumLinks; link++) begin
      exp[link] = '0;
      ext_in[link] = '0;
      next_evt[link] = evt_cnt_t'($urandom);
      pop_at[link] = -1;
      timeout_at[link] = -1;
      head_pos[link] = 0;
      head_loaded_at[link] = 0;
      ready_before[link] = 1'b0;
      end_cycle[link] = -1;
      waiting_at_end[link] = 1'b0;
      foreach (slot_free_at[link][slot]) slot_free_at[link][slot] = 0;
      ck_state[link] = CkOut;
      must_start[link] = 1'b0;
      start_next[link] = 1'b0;
      ctl_before[link] = '0;
      events_played[link] = 0;
      events_skipped[link] = 0;
      sections[link] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    load_patterns();

    case (test)
      "basic": begin
        all_self_test();
        run_test(20_000, 1);
      end
      "idle": begin
        knob_idle_max = 15;
        all_self_test();
        run_test(30_000, 1);
      end
      "long": begin
        knob_length_max = 1200;
        knob_idle_max = 2;
        knob_push_percent = 1;
        all_self_test();
        run_test(60_000, 0);
      end
      "faults": begin
        knob_faults   = 1'b1;
        knob_idle_max = 3;
        all_self_test();
        run_test(40_000, 2);
      end
      "apb": begin
        knob_apb = 1'b1;
        knob_idle_max = 2;
        knob_length_max = 300;
        all_self_test();
        run_test(40_000, 1);
        if (total_extra == 0) fail("no window access met a payload read");
      end
      "follow": begin
        knob_follow = 1'b1;
        knob_push_percent = 20;
        all_self_test();
        run_test(30_000, 1);
      end
      "slot_reuse": begin
        knob_slot_reuse = 1'b1;
        knob_push_percent = 30;
        knob_faults = 1'b1;
        all_self_test();
        run_test(30_000, 1);
      end
      "deadline": begin
        knob_deadline = 1'b1;
        knob_push_percent = 20;
        all_self_test();
        run_test(30_000, 1);
        if (total_bad_bunch == 0) fail("no deadline met a header");
        if (late_bad_bunch == 0) fail("no deadline met an event word");
      end
      "pass": begin
        knob_mode   = 1'b1;
        knob_faults = 1'b1;
        run_test(30_000, 3);
        if (total_pass_words == 0) fail("no word passed through");
      end
      "reset": begin
        knob_idle_max = 2;
        test_reset();
      end
      "first_cycle": begin
        knob_idle_max = 2;
        test_first_cycle();
      end
      "back_to_back": begin
        // every event waits behind the one being played and is closed at the
        // earliest, so each HEADER follows the END pair in the third cycle
        knob_back_to_back = 1'b1;
        knob_push_percent = 60;
        knob_length_max   = 6;
        all_self_test();
        run_test(30_000, 0);
        if (prompt_starts < 1000) fail($sformatf("%0d sections back to back", prompt_starts));
      end
      "copy_wait": begin
        // the receiver's copy of an event arrives up to a few cycles after it
        // becomes expected, and the lane waits for it
        knob_copy_delay = 4;
        knob_follow = 1'b1;
        knob_push_percent = 20;
        all_self_test();
        run_test(30_000, 1);
      end
      "random": begin
        knob_faults = 1'b1;
        knob_idle_max = 4;
        knob_length_max = 300;
        knob_follow = 1'b1;
        knob_deadline = 1'b1;
        knob_mode = 1'b1;
        knob_apb = 1'b1;
        knob_push_percent = 10;
        run_test(60_000, 2);
      end
      default: fail({"unknown test ", test});
    endcase

    begin
      int unsigned played;
      int unsigned skipped;
      played  = 0;
      skipped = 0;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        played += events_played[link];
        skipped += events_skipped[link];
      end
      if (played == 0) fail("no section played");
      $display(
          "%s: %0d sections, %0d events not played, %0d payload words, %0d window accesses, %0d extra IDLE words, %0d pass-through words, %0d marked bunch words (%0d by a close at the event word), %0d HEADERs three cycles after an END pair",
          test_name, played, skipped, total_payload, total_accesses, total_extra, total_pass_words,
          total_bad_bunch, late_bad_bunch, prompt_starts);
    end
    finish_test();
  end

endmodule
