// Tests of the close line, the claim with its close line and the expected-event
// advance, included in the body of tb_top.

// R18: EIGHT ONE-WORD SECTIONS BACK TO BACK ON ALL TWELVE LINKS IN PHASE
// A section of one payload word needs a fresh page and a close line. With a cap of 124
// words the claim is one page a link, so all eight events are admitted. Every link
// sends the same words in the same cycles. With no_end, every section but the last is
// closed by the HEADER of the next one.
task automatic r18_round(bit no_end, int reject_index);
  l0_fields_t fields[8];
  link_in_t words[$];
  section_opt_t opt;
  longint start;
  start = now() + 2;
  for (int index = 0; index < 8; index++) begin
    fields[index] = new_l0();
    trig_at(start + 4 * index, TRIG_L0, fields[index]);
    trig_at(start + 100 + 4 * index, TRIG_L1A, fields[index]);
    trig_at(start + 1000 + 4 * index, index == reject_index ? TRIG_L2R : TRIG_L2A, fields[index]);
  end
  for (int link = 0; link < int'(NumLinks); link++) begin
    words = {};
    for (int index = 0; index < 8; index++) begin
      opt = plain(0);
      if (no_end && index < 7) opt.end_words = 0;
      build_section(words, fields[index].evt, aligned(fields[index].bc, link), 1, opt);
    end
    link_add(link, start + 200, words);
  end
  drain();
endtask

task automatic r18_test(bit no_end);
  int compared;
  boot();
  set_all_caps(FirstPageWords);
  start_run();
  r18_round(no_end, -1);
  r18_round(no_end, 4);
  r18_round(no_end, -1);
  compared = u_scoreboard.compared;
  check(compared == 23, $sformatf("%0d fragments, expected 23", compared));
  for (int link = 0; link < int'(NumLinks); link++) begin
    expect_model_link(link, LINK_EV_SECTION, 24);
    expect_model_link(link, LINK_EV_NO_END, no_end ? 21 : 0);
    expect_model_link(link, LINK_EV_STRAY, 0);
  end
  expect_model_viol(VIOL_L0_NO_RES, 0);
  check_counters();
endtask

// R19: AN L0 INSIDE THE REACTION TIME AROUND THE PAGE THRESHOLD
// At the default configuration the page threshold is the claim (108) plus the reserve
// (108). Three held events leave from 204 to 227 available pages, with
// sections that end at page ends. Then three L0s come one after the other, ten
// bunches apart. From 216 on, busy is low before the first one, the first raises it,
// the second is inside the reaction time and is taken from the reserve, and the third
// is refused. Below 216, busy has been high for longer than the reaction time, so the
// first is taken as an L0_BUSY violation and the other two are refused.
task automatic r19_round(int level);
  l0_fields_t held[3];
  l0_fields_t probe[3];
  int used[3];
  int pages;
  int free;
  int available;
  int taken_before;
  int no_res_before;
  int busy_viol_before;
  int while_busy_before;
  bit above;
  longint start;
  u_sink.set_pause(1);
  used[0] = DefaultClaim;
  used[1] = DefaultClaim;
  used[2] = u_model.idle_free_pages - level - 2 * DefaultClaim;
  start = now() + 2;
  for (int index = 0; index < 3; index++) begin
    held[index] = new_l0();
    plan_all(0, 0);
    for (int link = 0; link < int'(NumLinks); link++) begin
      pages = used[index] / int'(NumLinks) + (link < used[index] % int'(NumLinks) ? 1 : 0);
      plan_length[link] = pages > 0 ? PageWords * pages - CloseLineWords : 0;
      if (plan_length[link] > int'(tb_cap[link])) plan_length[link] = tb_cap[link];
    end
    send_event(held[index], start + 4 * index, 100, TRIG_L1A, 2000, TRIG_L2A, 100);
  end
  wait_events_complete();
  repeat (300) @(posedge clk);
  read_pages(free, available);
  check(available == level && free == level, $sformatf(
        "R19: PAGES free %0d available %0d with the held events, expected %0d for both",
        free,
        available,
        level
        ));
  above = level >= int'(2 * DefaultClaim);
  check(busy == !above, $sformatf("R19: busy %b at %0d available pages", busy, level));

  taken_before = u_model.l0_taken;
  no_res_before = u_model.viol_count[VIOL_L0_NO_RES];
  busy_viol_before = u_model.viol_count[VIOL_L0_BUSY];
  while_busy_before = u_model.l0_while_busy;
  start = now() + 2;
  for (int index = 0; index < 3; index++) begin
    probe[index] = new_l0();
    trig_at(start + 20 * index, TRIG_L0, probe[index]);
  end
  repeat (100) @(posedge clk);
  check(u_model.l0_taken - taken_before == (above ? 2 : 1), $sformatf(
        "R19 model check at %0d pages: %0d L0s taken, hand-computed %0d",
        level,
        u_model.l0_taken - taken_before,
        above ? 2 : 1
        ));
  check(u_model.viol_count[VIOL_L0_NO_RES] - no_res_before == (above ? 1 : 2), $sformatf(
        "R19 model check at %0d pages: %0d L0_NO_RES, hand-computed %0d",
        level,
        u_model.viol_count[VIOL_L0_NO_RES] - no_res_before,
        above ? 1 : 2
        ));
  check(u_model.viol_count[VIOL_L0_BUSY] - busy_viol_before == (above ? 0 : 1), $sformatf(
        "R19 model check at %0d pages: %0d L0_BUSY, hand-computed %0d",
        level,
        u_model.viol_count[VIOL_L0_BUSY] - busy_viol_before,
        above ? 0 : 1
        ));
  check(u_model.l0_while_busy - while_busy_before == (above ? 2 : 3), $sformatf(
        "R19 model check at %0d pages: %0d L0s while busy, hand-computed %0d",
        level,
        u_model.l0_while_busy - while_busy_before,
        above ? 2 : 3
        ));

  // the taken ones are read out with the held events
  plan_all(20, 0);
  start = now() + 2;
  for (int index = 0; index < (above ? 2 : 1); index++) begin
    trig_at(start + 4 * index, TRIG_L1A, probe[index]);
    trig_at(start + 1000 + 4 * index, TRIG_L2A, probe[index]);
    send_sections(probe[index], start + 100);
  end
  repeat (1200) @(posedge clk);
  u_sink.set_pause(0);
  drain();
endtask

task automatic test_r19_reserve_edge();
  int step;
  int fragments;
  boot();
  start_run();
  if (!$value$plusargs("LEVEL_STEP=%d", step)) step = 1;
  fragments = 0;
  for (int level = int'(2 * DefaultClaim) - 12; level < int'(2 * DefaultClaim) + 12; level += step) begin
    r19_round(level);
    fragments += level >= int'(2 * DefaultClaim) ? 5 : 4;
  end
  check(u_scoreboard.compared == fragments, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, fragments));
  check(u_model.reserve_l0s >= 12 / step, $sformatf(
        "stimulus: %0d L0s taken from the reserve inside the reaction time", u_model.reserve_l0s));
  check_counters();
endtask

// R21: LONG SECTIONS ON EVERY LINK NEAR THE PAGE THRESHOLD
// Sections of 1010 to 1024 words (8 or 9 pages, the change at 1021 words) arrive
// faster than the DAQ reads them, so the page cause rises and falls with the page
// returns of the readout. The busy check holds every cycle to the return bounds.
int r21_page_rises;
bit r21_watching;

task automatic r21_watch();
  bit page_before;
  page_before = 0;
  while (r21_watching) begin
    @(negedge clk);
    if (u_model.model_causes[BUSY_PAGE] && !page_before) r21_page_rises++;
    page_before = u_model.model_causes[BUSY_PAGE];
  end
endtask

task automatic test_r21_long_sections();
  traffic_t traffic;
  boot();
  start_run();
  daq_backpressure(85, 2, 40);
  r21_page_rises = 0;
  traffic = traffic_default();
  traffic.events = 30;
  traffic.l0_per_bunch = 0.002;
  traffic.size_min = 1010;
  traffic.size_max = 1024;
  traffic.idle_percent = 2;
  traffic.data_delay = 60;
  r21_watching = 1;
  fork
    r21_watch();
  join_none
  run_traffic(traffic);
  drain(4_000_000);
  r21_watching = 0;
  $display("R21: page cause rose %0d times, %0d fragments, %0d L0 offered, %0d held back by busy",
           r21_page_rises, u_scoreboard.compared, traffic_offered, traffic_lost);
  check(r21_page_rises >= 5, $sformatf(
        "stimulus: the page cause rose only %0d times", r21_page_rises));
  check(u_model.busy_errors == 0, "busy outside its bounds");
  check_counters();
endtask

// R22: EVERY FIELD OF EVERY FRAGMENT IS COMPARED
// Events with every link in the mask, links outside it, empty, odd, even and page-end
// lengths. Each fragment the model publishes is first changed word by word in the
// scoreboard's self test, and every change must be caught. At the end every length,
// END word and CRC word of the fragments sent must have been checked.
task automatic test_r22_scoreboard();
  int lengths[12] = '{0, 1, 2, 3, 123, 124, 125, 251, 252, 253, 0, 1};
  link_mask_t masks[4] = '{12'hFFF, 12'h5A5, 12'h001, 12'hC00};
  l0_fields_t fields;
  int missed;
  int tried;
  int total_missed;
  int total_tried;
  int links_sent;
  int id;
  int tested;
  boot();
  start_run();
  u_sink.set_pause(1);
  total_missed = 0;
  total_tried = 0;
  links_sent = 0;
  tested = 0;
  for (int index = 0; index < 6; index++) begin
    apb_write(RegLinkEn, masks[index%4]);
    repeat (12) @(posedge clk);
    fields = new_l0();
    plan_all(0, 0);
    plan_mask = masks[index%4];
    for (int link = 0; link < int'(NumLinks); link++)
      plan_length[link] = index < 4 ? lengths[(link+index)%12] : random_range(0, 300);
    send_event(fields, now() + 2, 100, TRIG_L1A, 1000, TRIG_L2A, 100);
    repeat (900) @(posedge clk);
  end
  wait_events_complete();
  wait_until_published(6);
  for (int number = 0; number < u_model.exp_ids.size(); number++) begin
    id = u_model.exp_ids[number];
    u_scoreboard.self_test(id, missed, tried);
    total_missed += missed;
    total_tried += tried;
    links_sent += $countones(u_model.exp_words[id][2][27:16]);
    tested++;
  end
  u_sink.set_pause(0);
  drain();
  $display("R22: %0d changes of %0d fragments tried, %0d unseen", total_tried, tested, total_missed);
  check(tested == 6 && total_tried > 0 && total_missed == 0, $sformatf(
        "R22: self test of %0d fragments missed %0d of %0d changes", tested, total_missed,
        total_tried));
  check(u_scoreboard.compared == 6 && u_scoreboard.header_checked == 6, $sformatf(
        "R22: %0d fragments compared, %0d layouts checked, expected 6",
        u_scoreboard.compared,
        u_scoreboard.header_checked
        ));
  check(
      u_scoreboard.length_checked == links_sent && u_scoreboard.end_checked == links_sent &&
      u_scoreboard.crc_checked == links_sent, $sformatf(
      "R22: %0d lengths, %0d END words and %0d CRC words checked, %0d sections sent",
      u_scoreboard.length_checked,
      u_scoreboard.end_checked,
      u_scoreboard.crc_checked,
      links_sent
      ));
  apb_write(RegLinkEn, 32'hFFF);
  check_counters();
endtask

// LINK_TIMEOUT AT 0
// The first deadline cycle of an event is the cycle in which its L1A is acted on, so
// every link closes it MISSING without a section. A header checked before that cycle
// finds no expected event and one checked in it or later finds its event closed, so
// every header is stray, and its section counts LENGTH + 3 stray words like a
// BAD_HEADER section. Every link sends its bunch word in the L1A cycle in one round and
// in the cycle after it in another.
task automatic test_link_timeout_zero();
  l0_fields_t fields;
  link_in_t words[$];
  longint start;
  longint l1a;
  int bunch_offsets[6] = '{-20, -2, -1, 0, 1, 40};  // bunch word after the L1A, plus link % 3
  int offset;
  longint measured;
  int stray[NumLinks];
  int windows[3];  // bunch words before, in and right after the L1A cycle
  int length;
  boot();
  apb_write(RegLinkTimeout, 0);
  start_run();
  for (int link = 0; link < int'(NumLinks); link++) stray[link] = 0;
  windows = '{0, 0, 0};
  for (int round = 0; round < 6; round++) begin
    fields = new_l0();
    start = now() + 2;
    l1a = start + 100;
    trig_at(start, TRIG_L0, fields);
    trig_at(l1a, TRIG_L1A, fields);
    trig_at(start + 1000, TRIG_L2A, fields);
    for (int link = 0; link < int'(NumLinks); link++) begin
      length = (round + link) % 5;
      words  = {};
      build_section(words, fields.evt, aligned(fields.bc, link), length, plain(0));
      stray[link] += length + 3;
      // the bunch word is the third word of the section
      link_add(link, l1a + bunch_offsets[round] + link % 3 - 2, words);
    end
    drain();

    // bunch word timing at the ports, then the counts
    for (int link = 0; link < int'(NumLinks); link++) begin
      offset   = bunch_offsets[round] + link % 3;
      measured = u_cov.zero_check_offset(link, fields.evt);
      check(measured == longint'(offset), $sformatf(
            "stimulus: link %0d checked the header of evt %06h %0d cycles after its L1A, planned %0d",
            link,
            fields.evt,
            measured,
            offset
            ));
      if (measured < 0) windows[0]++;
      else if (measured == 0) windows[1]++;
      else if (measured == 1) windows[2]++;
      expect_model_link(link, LINK_EV_MISSING, round + 1);
      expect_model_link(link, LINK_EV_SECTION, round + 1);
      expect_model_link(link, LINK_EV_TIMEOUT, 0);
      expect_model_link(link, LINK_EV_STRAY, stray[link]);
    end
    check(u_scoreboard.compared == round + 1, $sformatf(
          "%0d fragments, expected %0d", u_scoreboard.compared, round + 1));
    check_counters();
  end
  $display("LINK_TIMEOUT 0: %0d bunch words before the L1A cycle, %0d in it, %0d right after it",
           windows[0], windows[1], windows[2]);
  check(windows[1] == int'(NumLinks) && windows[2] == int'(NumLinks), $sformatf(
        "stimulus: %0d bunch words in the L1A cycle and %0d after it, expected %0d each",
        windows[1],
        windows[2],
        NumLinks
        ));
  check(u_cov.zero_after_l1a == int'(NumLinks), $sformatf(
        "%0d headers checked in the cycle after their L1A closed MISSING, expected %0d",
        u_cov.zero_after_l1a,
        NumLinks
        ));
endtask

// A LINK THAT ADVANCES TWICE IN A ROW
// Six events. Link 1 sends the header of event 1 while event 0 is expected (event 0
// closes MISSING), then at once the rest; link 2 closes event 1 with the HEADER of
// event 2, and event 3 with the header of event 5, which also closes event 4 MISSING.
// Link 3 skips events 0 and 3 like link 1. The other links send every section.
task automatic advance_round(int gap);
  l0_fields_t fields[6];
  link_in_t words[$];
  section_opt_t opt;
  longint start;
  start = now() + 2;
  for (int index = 0; index < 6; index++) begin
    fields[index] = new_l0();
    trig_at(start + 2 * index, TRIG_L0, fields[index]);
    trig_at(start + 100 + 2 * index, TRIG_L1A, fields[index]);
    trig_at(start + 1200 + 2 * index, TRIG_L2A, fields[index]);
  end
  for (int link = 0; link < int'(NumLinks); link++) begin
    words = {};
    case (link)
      1, 3: begin
        build_section(words, fields[1].evt, aligned(fields[1].bc, link), 0, plain(0));
        repeat (gap) words.push_back('0);
        build_section(words, fields[2].evt, aligned(fields[2].bc, link), 1, plain(0));
        repeat (gap) words.push_back('0);
        build_section(words, fields[4].evt, aligned(fields[4].bc, link), 0, plain(0));
        repeat (gap) words.push_back('0);
        build_section(words, fields[5].evt, aligned(fields[5].bc, link), 2 + link, plain(0));
      end
      2: begin
        opt = plain(0);
        opt.end_words = 0;
        build_section(words, fields[1].evt, aligned(fields[1].bc, link), 0, opt);
        build_section(words, fields[2].evt, aligned(fields[2].bc, link), 3, plain(0));
        repeat (gap) words.push_back('0);
        build_section(words, fields[3].evt, aligned(fields[3].bc, link), gap, opt);
        build_section(words, fields[5].evt, aligned(fields[5].bc, link), 5, plain(0));
      end
      default: begin
        for (int index = 0; index < 6; index++)
          build_section(words, fields[index].evt, aligned(fields[index].bc, link), 2 + index + link,
                        plain(0));
      end
    endcase
    link_add(link, start + 200, words);
  end
  drain();
endtask

task automatic test_link_double_advance();
  boot();
  set_all_caps(FirstPageWords);  // one page of claim a link, so all six events fit
  start_run();
  for (int gap = 0; gap < 4; gap++) advance_round(gap);
  for (int link = 1; link <= 3; link++) begin
    expect_model_link(link, LINK_EV_MISSING, 4 * 2);
    expect_model_link(link, LINK_EV_NO_END, link == 2 ? 4 * 2 : 0);
    expect_model_link(link, LINK_EV_SECTION, 4 * 6);
    expect_model_link(link, LINK_EV_STRAY, 0);
  end
  expect_model_link(0, LINK_EV_MISSING, 0);
  check(u_model.double_advances >= 4 * 3, $sformatf(
        "stimulus: %0d closes within 8 cycles of an ahead-by-one header", u_model.double_advances));
  check(u_scoreboard.compared == 24, $sformatf("%0d fragments, expected 24", u_scoreboard.compared
        ));
  check_counters();
endtask

// DEAD LINKS CLOSING OVERDUE EVENTS BACK TO BACK BESIDE HEALTHY LINKS
// Eight events with their L1As one bunch apart, so that their link deadlines pass one
// bunch apart. Links 3 and 9 are dead and close all eight back to back, while the
// other links close short sections with data in the same cycles.
localparam int unsigned OverdueSettle = 48 + 64 + 20 * NumLinks + 32;

task automatic overdue_round(int last_margin);
  l0_fields_t fields[8];
  link_in_t words[$];
  longint start;
  longint l1a;
  int length;
  // The last slot of the round before can come back 64 + 20 P cycles after its
  // discard is taken (P is 12 pages here), so wait that out before the eight L0s.
  repeat (OverdueSettle) @(posedge clk);
  start = now() + 2;
  l1a = start + 100;
  for (int index = 0; index < 8; index++) begin
    fields[index] = new_l0();
    trig_at(start + 2 * index, TRIG_L0, fields[index]);
    trig_at(l1a + 2 * index, TRIG_L1A, fields[index]);
    trig_at(l1a + 600 + 2 * index, random_range(0, 3) == 0 ? TRIG_L2R : TRIG_L2A, fields[index]);
  end
  // the last healthy section ends last_margin cycles before the last deadline
  for (int link = 0; link < int'(NumLinks); link++) begin
    words = {};
    for (int index = 0; index < 8; index++) begin
      length = random_range(1, 14);
      build_section(words, fields[index].evt, aligned(fields[index].bc, link), length, plain(0));
    end
    link_add(link, l1a + 14 + 2 * tb_link_timeout - last_margin - words.size(), words);
  end
  drain();
endtask

task automatic test_link_dead_overdue();
  logic [31:0] value;
  boot();
  set_all_caps(FirstPageWords);  // one page of claim a link, so all eight events fit
  apb_write(RegLinkTimeout, 100);
  start_run();
  link_set_dead(3, 1);
  link_set_dead(9, 1);
  for (int round = 0; round < 4; round++) overdue_round(6 + 10 * round);
  expect_model_link(3, LINK_EV_MISSING, 32);
  expect_model_link(9, LINK_EV_MISSING, 32);
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (link == 3 || link == 9) continue;
    expect_model_link(link, LINK_EV_MISSING, 0);
    expect_model_link(link, LINK_EV_TIMEOUT, 0);
  end
  check(u_model.overdue_streaks > 0, "stimulus: no back-to-back deadline closes beside data");
  apb_read(RegAcqMax, value);
  check(value <= 2 * 100 + 40, $sformatf(
        "ACQ_MAX %0d cycles, more than one link timeout (200 cycles)", value));
  check(u_scoreboard.compared + u_model.events_discarded == 32, $sformatf(
        "%0d fragments and %0d discards for 32 events",
        u_scoreboard.compared,
        u_model.events_discarded
        ));
  check_counters();
endtask

function automatic bit close_test(string name);
  return name inside {"top_r18_one_word_end", "top_r18_one_word_no_end", "top_r19_reserve_edge",
                      "top_r21_long_sections", "top_r22_scoreboard", "top_link_timeout_zero",
                      "top_link_double_advance", "top_link_dead_overdue"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_r18_one_word_end": r18_test(0);
    "top_r18_one_word_no_end": r18_test(1);
    "top_r19_reserve_edge": test_r19_reserve_edge();
    "top_r21_long_sections": test_r21_long_sections();
    "top_r22_scoreboard": test_r22_scoreboard();
    "top_link_timeout_zero": test_link_timeout_zero();
    "top_link_double_advance": test_link_double_advance();
    "top_link_dead_overdue": test_link_dead_overdue();
    default: ;
  endcase
  if (close_test(test_name)) finish_test();
end
