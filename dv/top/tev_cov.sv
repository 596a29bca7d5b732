`timescale 1ns / 1ps

// Cover points of the top-level test plan, sampled from the ports and the reference models.
module tev_cov
  import tev_pkg::*;
  import tev_tb_pkg::*;
#(
    parameter int unsigned NumLinks = 12,
    parameter int unsigned NumSlots = 8
) (
    input logic     clk,
    input logic     rst_n,
    input logic     busy,
    input apb_req_t apb_req,
    input apb_rsp_t apb_rsp,
    input logic     rdo_valid,
    input logic     pause,
    input link_in_t link_in  [NumLinks]
);

  localparam logic [15:0] RegSnapStatus = 16'h00B4;
  localparam int unsigned StatusBitRunClearActive = 11;
  localparam int unsigned StatusBitRecoveryBusy = 12;
  localparam int unsigned CmdBitRunClear = 3;
  localparam longint LongPause = 10000;  // cycles, ten L0 intervals of the pause test

  // Requests and resets, in the order of the bins below
  localparam int unsigned ResetLink = 0;
  localparam int unsigned ResetBuilder = 1;
  localparam int unsigned ResetRunClear = 2;
  localparam int unsigned ResetPower = 3;
  localparam int unsigned NoReset = 4;

  // Header checks soon after the expected event changed, in the order of the bins below
  localparam int unsigned CopyAfterL1a = 0;
  localparam int unsigned CopyAfterClose = 1;
  localparam int unsigned CopyMoving = 2;
  localparam int unsigned CopyCrowded = 3;
  localparam int unsigned CopyAhead = 4;
  localparam int unsigned CopyAmongL1as = 5;
  localparam int unsigned CopyAheadOpen = 6;  // inside the window the specification leaves open
  localparam int unsigned CopyAheadLateHeader = 7;  // HEADER one or two cycles after it
  localparam int unsigned CopyAheadLateEnd = 8;  // wait ended one or two cycles after it
  localparam int unsigned CopyAheadGivenUp = 9;  // an open header that the design gave up
  localparam longint CopySoon = 4;  // cycles from the change of the expected event
  localparam longint CopyRecent = 8;  // cycles in which another link counts as moving
  localparam int CopyCrowd = 4;  // links moving at once
  localparam int CopyL1aStream = 2;  // L1As presented since the close

  localparam int unsigned WhenIdle = 0;
  localparam int unsigned WhenTraffic = 1;
  localparam int unsigned WhenAfterReset = 2;
  localparam int unsigned WhenOther = 3;

  // COVER GROUPS
  covergroup cg_violation with function sample (int unsigned code);
    cp_code: coverpoint code {
      bins l1_window = {VIOL_L1_WINDOW};
      bins l2_window = {VIOL_L2_WINDOW};
      bins l1_timeout = {VIOL_L1_TIMEOUT};
      bins l2_timeout = {VIOL_L2_TIMEOUT};
      bins duplicate = {VIOL_DUPLICATE};
      bins orphan = {VIOL_ORPHAN};
      bins l2_not_l1a = {VIOL_L2_NOT_L1A};
      bins mismatch = {VIOL_MISMATCH};
      bins cluster = {VIOL_CLUSTER};
      bins evt_sequence = {VIOL_EVT_SEQUENCE};
      bins l0_busy = {VIOL_L0_BUSY};
      bins l0_no_res = {VIOL_L0_NO_RES};
      bins bad_type = {VIOL_BAD_TYPE};
    }
  endgroup

  covergroup cg_link_event with function sample (int unsigned link, int unsigned kind);
    cp_link: coverpoint link {bins link[] = {[0 : 11]};}
    cp_kind: coverpoint kind {
      bins section = {LINK_EV_SECTION};
      bins truncated = {LINK_EV_TRUNCATED};
      bins timeout = {LINK_EV_TIMEOUT};
      bins missing = {LINK_EV_MISSING};
      bins no_end = {LINK_EV_NO_END};
      bins bc_mismatch = {LINK_EV_HDR_BC};
      bins stray = {LINK_EV_STRAY};
      bins code_error = {LINK_EV_CODE_ERR};
    }
    link_by_kind: cross cp_link, cp_kind;
  endgroup

  covergroup cg_busy_cause with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins slot = {BUSY_SLOT};
      bins page = {BUSY_PAGE};
      bins halt = {BUSY_HALT};
      bins forced = {BUSY_FORCED};
      bins recovery = {BUSY_RECOVERY};
    }
  endgroup

  covergroup cg_section with function sample (int unsigned flag);
    cp_flag: coverpoint flag {
      bins truncated = {FLAG_TRUNCATED};
      bins timeout = {FLAG_TIMEOUT};
      bins missing = {FLAG_MISSING};
      bins no_end = {FLAG_NO_END};
      bins bc_mismatch = {FLAG_BC_MISMATCH};
      bins code_error = {FLAG_CODE_ERR};
      bins unexpected_control = {FLAG_UNEXP_CTRL};
      bins reset = {FLAG_RESET};
    }
  endgroup

  covergroup cg_chain with function sample (int unsigned pages);
    cp_pages: coverpoint pages {bins pages[] = {[1 : 17]};}
  endgroup

  covergroup cg_truncation with function sample (int unsigned cap);
    cp_cap: coverpoint cap {bins cap_2kib = {1024}; bins cap_4kib = {2048};}
  endgroup

  covergroup cg_corner with function sample (int unsigned corner);
    cp_corner: coverpoint corner {
      bins l2_reject_streaming = {0};
      bins end_never_comes = {1};
      bins reserve_at_l0 = {2};
      bins l2_accept_not_l1_accepted = {3};
      bins long_pause = {4};
    }
  endgroup

  covergroup cg_slots with function sample (int unsigned state);
    cp_state: coverpoint state {
      bins free = {0};
      bins wait_l1 = {1};
      bins acquire = {2};
      bins stored = {3};
      bins readout = {4};
      bins discard = {5};
      bins all_slots_full = {6};
      bins eight_in_queue = {7};
    }
  endgroup

  covergroup cg_pages with function sample (int unsigned level);
    cp_level: coverpoint level {bins free_zero = {0}; bins at_reserve = {1};}
  endgroup

  covergroup cg_recovery with function sample (int unsigned request, int unsigned condition);
    cp_request: coverpoint request {
      bins link_reset = {ResetLink};
      bins builder_reset = {ResetBuilder};
      bins run_clear = {ResetRunClear};
    }
    cp_condition: coverpoint condition {
      bins idle = {WhenIdle}; bins traffic = {WhenTraffic}; bins after_reset = {WhenAfterReset};
    }
    request_by_condition: cross cp_request, cp_condition;
  endgroup

  covergroup cg_first_access with function sample (int unsigned reset);
    cp_reset: coverpoint reset {
      bins after_link_reset = {ResetLink};
      bins after_builder_reset = {ResetBuilder};
      bins after_run_clear = {ResetRunClear};
      bins power = {ResetPower};
    }
  endgroup

  covergroup cg_inject with function sample (int unsigned fault);
    cp_fault: coverpoint fault {
      bins drop_end = {0};
      bins bad_header = {1};
      bins code_error = {2};
      bins idle_gaps = {3};
      bins beyond_cap = {4};
    }
  endgroup

  covergroup cg_log with function sample (int unsigned what);
    cp_what: coverpoint what {
      bins dropped_full = {0};
      bins frozen_out = {1};
      bins snapshot_frozen = {2};
      bins abort_builder_reset = {3};
      bins abort_run_clear = {4};
    }
  endgroup

  covergroup cg_closes with function sample (int unsigned what);
    cp_what: coverpoint what {
      bins twelve_in_one_cycle = {0};
      bins data_and_empty_in_one_cycle = {1};
      bins twelve_at_once_eight_events_in_a_row = {2};
    }
  endgroup

  covergroup cg_close_line with function sample (int unsigned what);
    cp_what: coverpoint what {
      bins one_word_twelve_end = {0};
      bins one_word_twelve_no_end = {1};
      bins ends_at_page_end = {2};
      bins one_word_past_page = {3};
      bins link_timeout_zero = {4};
      bins double_advance = {5};
      bins overdue_beside_data = {6};
      bins page_cause_falls_long_readout = {7};
      bins l0_from_page_reserve = {8};
    }
  endgroup

  covergroup cg_copy with function sample (int unsigned what);
    cp_what: coverpoint what {
      bins check_after_l1a = {CopyAfterL1a};
      bins check_after_close = {CopyAfterClose};
      bins check_after_close_others_moving = {CopyMoving};
      bins check_after_close_crowded = {CopyCrowded};
      bins ahead_by_one_soon = {CopyAhead};
      bins check_after_close_among_l1as = {CopyAmongL1as};
      bins ahead_by_one_open = {CopyAheadOpen};
      bins ahead_by_one_header_after_window = {CopyAheadLateHeader};
      bins ahead_by_one_end_after_window = {CopyAheadLateEnd};
      bins ahead_by_one_given_up = {CopyAheadGivenUp};
    }
  endgroup

  cg_violation u_violation = new;
  cg_link_event u_link_event = new;
  cg_busy_cause u_busy_cause = new;
  cg_section u_section = new;
  cg_chain u_chain = new;
  cg_truncation u_truncation = new;
  cg_corner u_corner = new;
  cg_slots u_slots = new;
  cg_pages u_pages = new;
  cg_recovery u_recovery = new;
  cg_first_access u_first_access = new;
  cg_inject u_inject = new;
  cg_log u_log = new;
  cg_closes u_closes = new;
  cg_close_line u_close_line = new;
  cg_copy u_copy = new;

  // MODEL STATE, SAMPLED ON THE FALLING EDGE AFTER THE MODEL STEP
  longint edges;  // falling edges since time zero, stable at a rising edge
  int seen_entries;
  int seen_link_count[NumLinks][8];
  int seen_viol_count[16];
  link_mask_t seen_closed[int];
  int seen_played[NumLinks];
  int seen_dropped_full;
  int seen_frozen_out;
  int seen_aborted;
  int seen_l0_taken;
  int closing_streak;  // events in a row closed by every link in one cycle
  int previous_available;
  int previous_threshold;
  longint pause_start;
  bit model_idle;
  bit model_traffic;
  int last_request;  // kind of the last accepted recovery request
  int seen_double_advances;
  int seen_overdue_streaks;
  int seen_reserve_l0s;
  int seen_ahead_open;
  int seen_ahead_late_header;
  int seen_ahead_late_end;
  int seen_ahead_given_up;
  bit page_cause_before;

  // A readout in progress with a section near the default cap
  function automatic bit long_readout();
    int id;
    if (!tb_top.u_model.read_active) return 0;
    id = tb_top.u_model.read_id;
    if (!tb_top.u_model.events.exists(id)) return 0;
    for (int link = 0; link < int'(NumLinks); link++)
    if (tb_top.u_model.events[id].mask[link] && tb_top.u_model.events[id].length[link] >= 1000)
      return 1;
    return 0;
  endfunction

  task automatic sample_closes();
    int closes;
    int with_data;
    int empty;
    int events_closing;
    link_mask_t fresh;
    int length;
    int id_list[$];
    int one_word;
    int one_word_no_end;
    closes = 0;
    one_word = 0;
    one_word_no_end = 0;
    with_data = 0;
    empty = 0;
    events_closing = 0;
    foreach (tb_top.u_model.events[id]) begin
      if (!seen_closed.exists(id)) seen_closed[id] = '0;
      fresh = tb_top.u_model.events[id].closed & ~seen_closed[id] & tb_top.u_model.events[id].mask;
      seen_closed[id] |= tb_top.u_model.events[id].closed;
      if (fresh == 0) continue;
      events_closing++;
      for (int link = 0; link < int'(NumLinks); link++) begin
        if (!fresh[link]) continue;
        closes++;
        length = int'(tb_top.u_model.events[id].length[link]);
        if (length > 0) with_data++;
        else empty++;
        for (int flag = 0; flag < 8; flag++) begin
          if (tb_top.u_model.events[id].flags[link][flag]) u_section.sample(flag);
        end
        if (tb_top.u_model.events[id].flags[link][FLAG_TRUNCATED])
          u_truncation.sample(int'(tb_top.u_model.events[id].cap[link]));
        if (tb_top.u_model.events[id].flags[link][FLAG_TIMEOUT]) u_corner.sample(1);
        if (length > 0) u_chain.sample(section_pages(length));
        if (length == 1) begin
          one_word++;
          if (tb_top.u_model.events[id].flags[link][FLAG_NO_END]) one_word_no_end++;
        end
        if (tb_top.u_model.link_timeout == 0) zero_window_closed(id, link);
        if (length >= int'(FirstPageWords) && (length - FirstPageWords) % PageWords == 0)
          u_close_line.sample(2);
        if (length > int'(FirstPageWords) && (length - FirstPageWords) % PageWords == 1)
          u_close_line.sample(3);
      end
    end
    if (closes >= 12) u_closes.sample(0);
    if (one_word >= 12 && one_word_no_end == 0) u_close_line.sample(0);
    if (one_word_no_end >= 12) u_close_line.sample(1);
    if (with_data > 0 && empty > 0) u_closes.sample(1);

    // events closed by every link in one cycle, one after the other
    if (closes > 0) begin
      if (closes == int'(NumLinks) && events_closing == 1) closing_streak++;
      else closing_streak = 0;
      if (closing_streak == 8) u_closes.sample(2);
    end
    foreach (seen_closed[id]) if (!tb_top.u_model.events.exists(id)) id_list.push_back(id);
    foreach (id_list[index]) seen_closed.delete(id_list[index]);
  endtask

  task automatic sample_slots();
    bit all_closed;
    if (tb_top.u_model.in_flight < int'(NumSlots)) u_slots.sample(0);
    else u_slots.sample(6);
    if (tb_top.u_model.builder_queue.size() >= int'(NumSlots)) u_slots.sample(7);
    foreach (tb_top.u_model.events[id]) begin
      all_closed = tb_top.u_model.events[id].closed == {NumLinks{1'b1}};
      if (tb_top.u_model.events[id].level == 0) u_slots.sample(1);
      else if (!all_closed) u_slots.sample(2);
      else if (!(tb_top.u_model.read_active && tb_top.u_model.read_id == id) &&
               !(tb_top.u_model.discard_active && tb_top.u_model.discard_id == id))
        u_slots.sample(3);
    end
    if (tb_top.u_model.read_active) u_slots.sample(4);
    if (tb_top.u_model.discard_active) u_slots.sample(5);
  endtask

  always @(negedge clk) begin
    int count;
    int entry_count;
    int threshold;
    edges++;
    if (rst_n && tb_top.u_model.filled) begin
      // trigger log entries and violation counts
      entry_count = tb_top.u_ref_log.entries.size();
      if (entry_count < seen_entries) seen_entries = 0;
      for (int index = seen_entries; index < entry_count; index++) begin
        if (tb_top.u_ref_log.entries[index].kind == TRIG_L2A &&
            tb_top.u_ref_log.entries[index].code == VIOL_L2_NOT_L1A)
          u_corner.sample(3);
      end
      seen_entries = entry_count;
      for (int code = 1; code < 14; code++) begin
        if (tb_top.u_model.viol_count[code] > seen_viol_count[code]) u_violation.sample(code);
        seen_viol_count[code] = tb_top.u_model.viol_count[code];
      end

      // link events
      for (int link = 0; link < int'(NumLinks); link++) begin
        for (int kind = 0; kind < 8; kind++) begin
          count = tb_top.u_model.link_count[link][kind];
          if (count > seen_link_count[link][kind]) u_link_event.sample(link, kind);
          seen_link_count[link][kind] = count;
        end
        if (tb_top.u_model.lk_open[link] >= 0 && tb_top.u_model.lk_rejected[link] &&
            tb_top.u_model.lk_stored[link] > 0)
          u_corner.sample(0);
      end
      sample_closes();
      sample_copies();

      // close sequences and the page reserve
      if (tb_top.u_model.double_advances > seen_double_advances) u_close_line.sample(5);
      if (tb_top.u_model.overdue_streaks > seen_overdue_streaks) u_close_line.sample(6);
      if (tb_top.u_model.reserve_l0s > seen_reserve_l0s) u_close_line.sample(8);
      seen_double_advances = tb_top.u_model.double_advances;
      seen_overdue_streaks = tb_top.u_model.overdue_streaks;
      seen_reserve_l0s = tb_top.u_model.reserve_l0s;

      // headers ahead by one at the edges of the copy window
      if (tb_top.u_model.ahead_undecided > seen_ahead_open) u_copy.sample(CopyAheadOpen);
      if (tb_top.u_model.ahead_late_header > seen_ahead_late_header)
        u_copy.sample(CopyAheadLateHeader);
      if (tb_top.u_model.ahead_late_end > seen_ahead_late_end) u_copy.sample(CopyAheadLateEnd);
      seen_ahead_open = tb_top.u_model.ahead_undecided;
      seen_ahead_late_header = tb_top.u_model.ahead_late_header;
      if (tb_top.u_model.ahead_given_up > seen_ahead_given_up) u_copy.sample(CopyAheadGivenUp);
      seen_ahead_late_end = tb_top.u_model.ahead_late_end;
      seen_ahead_given_up = tb_top.u_model.ahead_given_up;
      if (page_cause_before && !tb_top.u_model.model_causes[BUSY_PAGE] && long_readout())
        u_close_line.sample(7);
      page_cause_before = tb_top.u_model.model_causes[BUSY_PAGE];

      // busy causes at the port
      if (busy) begin
        for (int cause = 0; cause < int'(NumBusyCauses); cause++) begin
          if (tb_top.u_model.model_causes[cause]) u_busy_cause.sample(cause);
        end
      end

      // an L0 taken with the available pages at claim plus reserve
      if (tb_top.u_model.l0_taken > seen_l0_taken && previous_available == previous_threshold)
        u_corner.sample(2);
      seen_l0_taken = tb_top.u_model.l0_taken;
      threshold =
          int'(tb_top.u_model.claim_of_mask(tb_top.u_model.link_en) + tb_top.u_model.page_reserve);
      previous_available = tb_top.u_model.busy_available;
      previous_threshold = threshold;

      // slots and pages
      sample_slots();
      if (tb_top.u_model.free_pages == 0) u_pages.sample(0);
      if (tb_top.u_model.page_reserve > 0 &&
          tb_top.u_model.available_pages() == int'(tb_top.u_model.page_reserve))
        u_pages.sample(1);

      // a pause of several event times with a fragment waiting
      if (!pause) pause_start = edges;
      else if (edges - pause_start == LongPause && tb_top.u_model.exp_ids.size() > 0)
        u_corner.sample(4);

      // injector sections, from the settings the lane took at the start
      for (int link = 0; link < int'(NumLinks); link++) begin
        if (tb_top.u_ref_inject.sections_played[link] > seen_played[link]) begin
          if (tb_top.u_ref_inject.section_control[link].drop_end) u_inject.sample(0);
          if (tb_top.u_ref_inject.section_control[link].bad_header) u_inject.sample(1);
          if (tb_top.u_ref_inject.section_control[link].code_err &&
              tb_top.u_ref_inject.section_control[link].length > 0)
            u_inject.sample(2);
          if (tb_top.u_ref_inject.section_control[link].idle > 0) u_inject.sample(3);
          if (int'(tb_top.u_ref_inject.section_control[link].length) > int'(tb_top.u_model.cap[link]))
            u_inject.sample(4);
        end
        seen_played[link] = tb_top.u_ref_inject.sections_played[link];
      end

      // trigger log and aborted fragments
      if (tb_top.u_ref_log.dropped_full > seen_dropped_full) u_log.sample(0);
      if (tb_top.u_ref_log.frozen_out > seen_frozen_out) u_log.sample(1);
      seen_dropped_full = tb_top.u_ref_log.dropped_full;
      seen_frozen_out   = tb_top.u_ref_log.frozen_out;
      if (tb_top.u_scoreboard.aborted > seen_aborted) begin
        if (last_request == ResetRunClear) u_log.sample(4);
        if (last_request == ResetBuilder) u_log.sample(3);
      end
      seen_aborted = tb_top.u_scoreboard.aborted;
    end
    model_idle = tb_top.u_model.in_flight == 0 && !rdo_valid && !tb_top.u_sink.in_fragment;
    model_traffic = tb_top.u_model.in_flight > 0 && (tb_top.u_model.read_active ||
                                                     any_section_open());
  end

  // HEADER CHECKS AND QUEUE POSITIONS
  // A header is checked when its second header word arrives. The copy bus cannot be
  // seen at the ports, so these points take the timing that the specification leaves
  // open instead: a check a few cycles after the link's expected event changed, while
  // other links move to other events and need copies of their own.
  link_in_t copy_word[NumLinks];  // word of this cycle, sampled with the model
  int copy_header[NumLinks];  // 1 after a HEADER, 2 after its first header word
  int copy_expected[NumLinks];  // the model's expected event, -1 for none
  longint copy_changed[NumLinks];  // model cycle in which it last changed
  bit copy_from_idle[NumLinks];  // the link had no expected event before
  int copy_after_l1a;
  int copy_after_close;
  int copy_moving;
  int copy_crowded;
  int copy_ahead;
  int copy_among_l1as;
  longint copy_l1a_at[$];  // model cycles of the L1As presented lately
  evt_cnt_t copy_evt[NumLinks];  // event counter of the header under way

  // Model cycles of the L1As and header checks while LINK_TIMEOUT is 0, by event counter
  localparam longint NoCheck = -(longint'(1) << 40);
  longint zero_l1a_at[int];
  longint zero_check_at[longint];  // key: event counter times NumLinks plus link
  bit zero_window[longint];  // headers checked in the cycle after their L1A, event open
  int zero_after_l1a;  // headers checked in the cycle after their L1A, event closed MISSING

  always @(posedge clk) begin
    for (int link = 0; link < int'(NumLinks); link++) copy_word[link] <= link_in[link];
  end

  function automatic int l1as_since(longint from);
    int count;
    count = 0;
    foreach (copy_l1a_at[index]) if (copy_l1a_at[index] >= from) count++;
    return count;
  endfunction

  // LINK_TIMEOUT AT 0
  // A header of an event checked in the cycle after its L1A meets the first deadline
  // cycle, so the point needs the model to close that event MISSING on the link.
  task automatic sample_zero_timeout(int link, evt_cnt_t evt, longint now_cycle);
    longint key;
    if (tb_top.u_model.link_timeout != 0) return;
    key = longint'(evt) * NumLinks + link;
    zero_check_at[key] = now_cycle;
    if (!zero_l1a_at.exists(int'(evt)) || zero_l1a_at[int'(evt)] != now_cycle - 1) return;
    zero_window[key] = 1'b1;
    foreach (tb_top.u_model.events[id]) begin
      if (tb_top.u_model.events[id].evt == evt && tb_top.u_model.events[id].closed[link])
        zero_window_closed(id, link);
    end
  endtask

  // The model may close the event in the check cycle or in a later one
  task automatic zero_window_closed(int id, int link);
    longint key;
    key = longint'(tb_top.u_model.events[id].evt) * NumLinks + link;
    if (!zero_window.exists(key)) return;
    zero_window.delete(key);
    if (tb_top.u_model.events[id].flags[link] == 8'(1 << FLAG_MISSING) &&
        tb_top.u_model.events[id].length[link] == 0) begin
      zero_after_l1a++;
      u_close_line.sample(4);
    end
  endtask

  // Cycles from the L1A of an event to a link's check of its header, NoCheck if unseen
  function automatic longint zero_check_offset(int link, evt_cnt_t evt);
    longint key;
    key = longint'(evt) * NumLinks + link;
    if (!zero_l1a_at.exists(int'(evt)) || !zero_check_at.exists(key)) return NoCheck;
    return zero_check_at[key] - zero_l1a_at[int'(evt)];
  endfunction

  task automatic sample_copies();
    longint now_cycle;
    int expected;
    int moving;
    bit checked;
    link_in_t word;
    now_cycle = tb_top.u_model.cycle;
    if (tb_top.u_model.held_valid && tb_top.u_model.held_msg.kind == TRIG_L1A) begin
      copy_l1a_at.push_back(now_cycle);
      if (tb_top.u_model.link_timeout == 0)
        zero_l1a_at[int'(tb_top.u_model.held_msg.evt)] = now_cycle;
    end
    while (copy_l1a_at.size() > 0 && now_cycle - copy_l1a_at[0] > CopySoon)
      void'(copy_l1a_at.pop_front());
    for (int link = 0; link < int'(NumLinks); link++) begin
      word = copy_word[link];
      checked = 0;
      if (word.valid && !(word.ctrl && word.data[15:12] == CTRL_IDLE)) begin
        if (word.ctrl && word.data[15:12] == CTRL_HEADER) begin
          copy_header[link] = 1;
          copy_evt[link][23:16] = word.data[7:0];
        end else if (word.ctrl) copy_header[link] = 0;
        else if (copy_header[link] == 1) begin
          copy_header[link] = 2;
          copy_evt[link][15:0] = word.data;
        end else if (copy_header[link] == 2) begin
          copy_header[link] = 0;
          checked = 1;
        end
      end
      if (checked) sample_zero_timeout(link, copy_evt[link], now_cycle);
      if (!checked || copy_expected[link] < 0 || now_cycle - copy_changed[link] > CopySoon)
        continue;
      moving = 0;
      for (int other = 0; other < int'(NumLinks); other++) begin
        if (other != link && copy_expected[other] >= 0 &&
            copy_expected[other] != copy_expected[link] &&
            now_cycle - copy_changed[other] <= CopyRecent)
          moving++;
      end
      if (copy_from_idle[link]) begin
        copy_after_l1a++;
        u_copy.sample(CopyAfterL1a);
      end else begin
        copy_after_close++;
        u_copy.sample(CopyAfterClose);
        if (moving > 0) begin
          copy_moving++;
          u_copy.sample(CopyMoving);
        end
        if (moving >= CopyCrowd) begin
          copy_crowded++;
          u_copy.sample(CopyCrowded);
        end
        if (l1as_since(copy_changed[link]) >= CopyL1aStream) begin
          copy_among_l1as++;
          u_copy.sample(CopyAmongL1as);
        end
      end
      if (tb_top.u_model.lk_ahead_close[link] == now_cycle && moving > 0) begin
        copy_ahead++;
        u_copy.sample(CopyAhead);
      end
    end

    // expected events after this cycle
    for (int link = 0; link < int'(NumLinks); link++) begin
      expected = tb_top.u_model.lk_queue[link].size() > 0 ? tb_top.u_model.lk_queue[link][0] : -1;
      if (expected != copy_expected[link]) begin
        copy_from_idle[link] = copy_expected[link] < 0;
        copy_expected[link]  = expected;
        copy_changed[link]   = now_cycle;
      end
    end
  endtask

  function automatic bit any_section_open();
    for (int link = 0; link < int'(NumLinks); link++)
    if (tb_top.u_model.lk_open[link] >= 0) return 1;
    return 0;
  endfunction

  // RECOVERY EDGES, FROM THE APB PORT
  // A request is done in cycle D and the next one is taken from D + 1. D is seen
  // exactly by a STATUS read in D: the reset's own active bit is low while
  // RECOVERY_BUSY is still high. The length D - A of a request started in idle is
  // kept per kind, and a later request of that kind started in idle is taken to end
  // after the same length, which tests confirm with a refused request in D.
  longint request_at;  // access phase of the running request, in falling edges
  int request_kind;
  bit request_idle;
  longint request_done;  // D of the running request once known, else -1
  longint idle_length[3];  // D - A measured for a request from idle, -1 until seen
  longint reset_done_at;  // D of the last request, for the access in D + 1
  int reset_done_kind;
  longint power_edges;  // rising edges since rst_n rose
  longint last_access_at;  // A1 of the last completed transfer
  longint access_first;  // A1 of the transfer in progress
  bit in_access;

  function automatic bit reset_finished(int kind, logic [31:0] status);
    case (kind)
      ResetLink: return status[27:16] == 12'h0;
      ResetBuilder: return !status[StatusBuilderResetActive];
      default: return status[StatusFillDone] && status[StatusBitRunClearActive];
    endcase
  endfunction

  function automatic int request_of(logic [15:0] addr, logic [31:0] data);
    if (addr == RegLinkReset && data[NumLinks-1:0] != '0) return ResetLink;
    if (addr == RegCmd && data[CmdBuilderReset]) return ResetBuilder;
    if (addr == RegCmd && data[CmdBitRunClear]) return ResetRunClear;
    return NoReset;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int kind;
    int condition;
    if (!rst_n) begin
      power_edges   = 0;
      in_access     = 0;
      request_kind  = NoReset;
      request_done  = -1;
      reset_done_at = -1;
    end else begin
      power_edges++;
      // the block leaves reset on the second edge, so the third closes its first cycle
      if (apb_req.psel && apb_req.penable && power_edges == 3) u_first_access.sample(ResetPower);

      // A1, the first access cycle, is the cycle of the access: a read returns the
      // value of A1 and a write acts from A1 + 1
      if (apb_req.psel && apb_req.penable && !in_access) begin
        in_access = 1;
        access_first = edges;
        if (edges == reset_done_at + 1) u_first_access.sample(reset_done_kind);
      end
      if (apb_req.psel && apb_req.penable && apb_rsp.pready) begin
        in_access = 0;
        last_access_at = access_first;

        // status reads that show the end of the running request
        if (!apb_req.pwrite && apb_req.paddr == RegStatus && !apb_rsp.pslverr &&
            request_kind != NoReset) begin
          if (reset_finished(
                  request_kind, apb_rsp.prdata
              ) && apb_rsp.prdata[StatusBitRecoveryBusy] && request_done < 0) begin
            request_done = access_first;
            reset_done_at = access_first;
            reset_done_kind = request_kind;
            if (request_idle) idle_length[request_kind] = access_first - request_at;
          end
          if (!apb_rsp.prdata[StatusBitRecoveryBusy]) request_kind = NoReset;
        end

        // accepted recovery requests
        if (apb_req.pwrite && !apb_rsp.pslverr) begin
          kind = request_of(apb_req.paddr, apb_req.pwdata);
          if (kind != NoReset) begin
            if (model_idle) condition = WhenIdle;
            else if (model_traffic) condition = WhenTraffic;
            else condition = WhenOther;
            u_recovery.sample(kind, condition);
            if (access_first == reset_done_at + 1 || power_edges == 3)
              u_recovery.sample(kind, WhenAfterReset);
            request_kind = kind;
            request_at   = access_first;
            request_idle = model_idle;
            request_done = -1;
            if (model_idle && idle_length[kind] >= 0) begin
              request_done = access_first + idle_length[kind];
              reset_done_at = request_done;
              reset_done_kind = kind;
            end
            last_request = kind;
          end
        end
      end
      // the snapshot frozen by a halt, as software reads it
      if (apb_req.psel && apb_req.penable && apb_rsp.pready && !apb_req.pwrite &&
          apb_req.paddr == RegSnapStatus && apb_rsp.prdata[1] && tb_top.u_model.halted)
        u_log.sample(2);
    end
  end

  initial begin
    edges = 0;
    seen_entries = 0;
    seen_dropped_full = 0;
    seen_frozen_out = 0;
    seen_aborted = 0;
    seen_l0_taken = 0;
    closing_streak = 0;
    seen_double_advances = 0;
    seen_overdue_streaks = 0;
    seen_reserve_l0s = 0;
    seen_ahead_open = 0;
    seen_ahead_late_header = 0;
    seen_ahead_late_end = 0;
    seen_ahead_given_up = 0;
    page_cause_before = 0;
    previous_available = -1;
    previous_threshold = -2;
    pause_start = 0;
    last_request = NoReset;
    request_kind = NoReset;
    request_done = -1;
    reset_done_at = -1;
    reset_done_kind = NoReset;
    power_edges = 0;
    last_access_at = -1;
    access_first = -1;
    in_access = 0;
    for (int kind = 0; kind < 3; kind++) idle_length[kind] = -1;
    copy_after_l1a = 0;
    copy_after_close = 0;
    copy_moving = 0;
    copy_crowded = 0;
    copy_ahead = 0;
    copy_among_l1as = 0;
    copy_l1a_at.delete();
    zero_after_l1a = 0;
    for (int code = 0; code < 16; code++) seen_viol_count[code] = 0;
    for (int link = 0; link < int'(NumLinks); link++) begin
      seen_played[link] = 0;
      copy_header[link] = 0;
      copy_evt[link] = '0;
      copy_expected[link] = -1;
      copy_changed[link] = -1;
      copy_from_idle[link] = 0;
      for (int kind = 0; kind < 8; kind++) seen_link_count[link][kind] = 0;
    end
  end

endmodule
