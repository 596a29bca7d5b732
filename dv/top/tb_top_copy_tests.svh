// Tests of short sections with links at different queue positions, included in the
// body of tb_top.

// PLAN OF EACH LINK
localparam int CopyLongMin = 1000;  // payload words of a long section
localparam int CopyLongMax = 1024;
localparam int CopyShortMax = 4;  // the check holds at most four payload words
localparam longint CopyLongBacklog = 2600;  // cycles of words queued on a long link

int copy_length_min[NumLinks];
int copy_length_max[NumLinks];
int copy_delay[NumLinks];  // cycles from the L1A to the earliest HEADER of its event
int copy_rank[NumLinks];  // 0 for a link on time, else its place among the late ones
int copy_skipped[NumLinks];  // events skipped by the front end
longint copy_ends[NumLinks][$];  // cycle after the last word of each queued section
longint copy_trig_free;  // first cycle without a message scheduled

task automatic copy_setup();
  for (int link = 0; link < int'(NumLinks); link++) begin
    copy_length_min[link] = 0;
    copy_length_max[link] = CopyShortMax;
    copy_delay[link] = 1;
    copy_rank[link] = 0;
    copy_skipped[link] = 0;
    copy_ends[link].delete();
  end
  copy_trig_free = 0;
  u_trig.reaction_cycles = 1;
endtask

// Six links chosen at random
function automatic link_mask_t copy_half();
  int order[NumLinks];
  int pick;
  int swap;
  link_mask_t mask;
  for (int link = 0; link < int'(NumLinks); link++) order[link] = link;
  for (int link = int'(NumLinks) - 1; link > 0; link--) begin
    pick = random_range(0, link);
    swap = order[link];
    order[link] = order[pick];
    order[pick] = swap;
  end
  mask = '0;
  for (int index = 0; index < int'(NumLinks) / 2; index++) mask[order[index]] = 1'b1;
  return mask;
endfunction

// An L0 goes out only with busy low and with room for it beside one L0 that the model
// may not have acted on yet, at the latest returns. The claim returns of many short
// sections are pending at once, so busy alone would send L0s that the model cannot
// decide.
function automatic bit copy_room();
  return !u_trig.sees_busy() && u_model.late_free_slots >= 2 &&
      u_model.late_available >= 2 * int'(DefaultClaim);
endfunction

// One message in the first free cycle from the next one on
task automatic copy_message(int kind, l0_fields_t fields, output longint at);
  at = now() + 1;
  if (copy_trig_free > at) at = copy_trig_free;
  trig_at(at, kind, fields);
  copy_trig_free = at + 1;
endtask

// Sections of an event L1-accepted in cycle l1a, queued behind the link's earlier ones
task automatic copy_sections(l0_fields_t fields, longint l1a, link_mask_t skip);
  link_in_t words[$];
  longint start;
  longint first;
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (skip[link]) begin
      copy_skipped[link]++;
      continue;
    end
    words = {};
    build_section(words, fields.evt, aligned(fields.bc, link),
                  random_range(copy_length_min[link], copy_length_max[link]), plain(0));
    start = l1a + copy_delay[link];
    first = start > link_busy_until[link] ? start : link_busy_until[link];
    link_add(link, start, words);
    link_busy_until[link] = first + words.size();
    copy_ends[link].push_back(link_busy_until[link]);
  end
endtask

// Links that end a section in two to five cycles with another section queued behind it
function automatic int copy_closing();
  int count;
  count = 0;
  for (int link = 0; link < int'(NumLinks); link++) begin
    while (copy_ends[link].size() > 0 && copy_ends[link][0] <= now())
      void'(copy_ends[link].pop_front());
    if (copy_ends[link].size() >= 2 && copy_ends[link][0] - now() inside {[2 : 5]}) count++;
  end
  return count;
endfunction

function automatic longint copy_backlog(link_mask_t links);
  longint most;
  most = 0;
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (links[link] && link_busy_until[link] - now() > most) most = link_busy_until[link] - now();
  end
  return most;
endfunction

// Every link closes every event once, the skipped ones MISSING, and counts no stray word
task automatic copy_expect_clean(int events);
  logic [31:0] value;
  string strays;
  strays = "";
  for (int link = 0; link < int'(NumLinks); link++) begin
    expect_model_link(link, LINK_EV_SECTION, events);
    expect_model_link(link, LINK_EV_MISSING, copy_skipped[link]);
    expect_model_link(link, LINK_EV_TIMEOUT, 0);
    expect_model_link(link, LINK_EV_STRAY, 0);
    apb_read(RegLinkErr + 16'(32 * link + 4 * LINK_EV_STRAY), value);
    if (value != 0) strays = {strays, $sformatf(" link %0d: %0d", link, value)};
  end
  check(strays == "", $sformatf("stray words counted where the model counts none:%s", strays));
  check(u_scoreboard.compared == events, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, events));
  check(u_model.l0_refused == 0, $sformatf("stimulus: %0d L0s refused", u_model.l0_refused));
endtask

// LONG AND SHORT SECTIONS SIDE BY SIDE
// Six links send sections near the cap and six the shortest sections, each HEADER
// in the cycle after the L1A or right after the END pair before it. An L0 goes out in
// every bunch in which copy_room allows it, its L1A in the next cycle and the L2As in
// the free cycles. An L0 also waits while a long link has more than two sections
// queued, so that no section meets its link deadline.
task automatic test_copy_short_skew();
  l0_fields_t fields;
  l0_fields_t waiting[$];  // L1-accepted, no L2 decision yet
  link_mask_t long_links;
  longint at;
  longint last_l0;
  int events;
  int sent;
  boot();
  start_run();
  copy_setup();
  if (!$value$plusargs("EVENTS=%d", events)) events = 200;
  long_links = copy_half();
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (!long_links[link]) continue;
    copy_length_min[link] = CopyLongMin;
    copy_length_max[link] = CopyLongMax;
  end
  $display("COPY: long sections on links %03h", long_links);
  sent = 0;
  last_l0 = -100;
  while (sent < events || waiting.size() > 0) begin
    @(posedge clk);
    if (copy_trig_free > now() + 1) continue;
    if (sent < events && copy_room() && now() + 1 - last_l0 >= 2 &&
        copy_backlog(long_links) < CopyLongBacklog) begin
      fields = new_l0();
      copy_message(TRIG_L0, fields, last_l0);
      copy_message(TRIG_L1A, fields, at);
      copy_sections(fields, at, '0);
      waiting.push_back(fields);
      sent++;
    end else if (waiting.size() > 0) begin
      copy_message(TRIG_L2A, waiting.pop_front(), at);
    end
  end
  drain();
  $display(
      "COPY: header checks right after the L1A %0d, after a close %0d, %0d with other links moving, %0d among L1As",
      u_cov.copy_after_l1a, u_cov.copy_after_close, u_cov.copy_moving, u_cov.copy_among_l1as);
  copy_expect_clean(events);
  check(u_cov.copy_after_l1a >= events, $sformatf(
        "stimulus: %0d header checks right after their L1A", u_cov.copy_after_l1a));
  check_counters();
endtask

// BURSTS OF L1AS WITH HALF OF THE LINKS BEHIND
// Taken L0s are held until two to five have gathered or the oldest has waited
// CopyHoldCycles, and their L1As then go out in consecutive cycles, followed by their
// L2As. Every link sends sections of 0 to 4 payload words back to back. Six links start
// in the cycle after the L1A, and the front ends of the other six lag by one to six
// steps. A step of 8 cycles puts the late links about one short section apart, so
// that they close at different queue positions in the same few cycles, and a step of
// 60 cycles puts them several events apart. The step is drawn for each burst. Each
// link of skip_links skips an event (not the last of its burst, and never two in a row)
// with a chance of skip_percent and sends the next event's section at once. Two or more
// held L0s also get their L1As at once when two links are about to close a section
// with another one queued, so that the L1As meet the header checks that follow.
localparam int CopyHoldCycles = 80;
localparam int CopyStepShort = 8;
localparam int CopyStepLong = 60;

task automatic copy_burst_traffic(int events, link_mask_t skip_links, int skip_percent);
  l0_fields_t held[$];  // taken, no L1A yet
  link_mask_t skip[$];
  l0_fields_t fields;
  longint held_since;
  longint at;
  longint last_l0;
  int sent;
  int burst;
  int step;
  sent = 0;
  last_l0 = -100;
  held_since = 0;
  burst = random_range(2, 5);
  while (sent < events || held.size() > 0) begin
    @(posedge clk);
    if (copy_trig_free > now() + 1) continue;
    if (held.size() > 0 && (held.size() >= burst || sent == events ||
                            now() - held_since >= CopyHoldCycles ||
                            (held.size() >= 2 && copy_closing() >= 2))) begin
      skip = {};
      foreach (held[index]) begin
        skip.push_back('0);
        if (index + 1 == held.size()) continue;
        for (int link = 0; link < int'(NumLinks); link++) begin
          if (skip_links[link] && !(index > 0 && skip[index-1][link]) &&
              random_range(0, 99) < skip_percent)
            skip[index][link] = 1'b1;
        end
      end
      step = random_range(0, 1) ? CopyStepShort : CopyStepLong;
      for (int link = 0; link < int'(NumLinks); link++)
        copy_delay[link] = 1 + copy_rank[link] * step;
      foreach (held[index]) begin
        copy_message(TRIG_L1A, held[index], at);
        copy_sections(held[index], at, skip[index]);
      end
      foreach (held[index]) copy_message(TRIG_L2A, held[index], at);
      held = {};
      burst = random_range(2, 5);
    end else if (sent < events && copy_room() && now() + 1 - last_l0 >= 2) begin
      fields = new_l0();
      copy_message(TRIG_L0, fields, last_l0);
      if (held.size() == 0) held_since = last_l0;
      held.push_back(fields);
      sent++;
    end
  end
  drain();
endtask

task automatic copy_lag_half();
  link_mask_t late;
  int rank;
  late = copy_half();
  rank = 0;
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (!late[link]) continue;
    rank++;
    copy_rank[link] = rank;
  end
  $display("COPY: front ends of links %03h lag", late);
endtask

task automatic test_copy_short_burst();
  int events;
  boot();
  start_run();
  copy_setup();
  if (!$value$plusargs("EVENTS=%d", events)) events = 1000;
  copy_lag_half();
  copy_burst_traffic(events, '0, 0);
  $display(
      "COPY: header checks right after a close %0d, %0d with other links moving, %0d crowded, %0d among L1As",
      u_cov.copy_after_close, u_cov.copy_moving, u_cov.copy_crowded, u_cov.copy_among_l1as);
  copy_expect_clean(events);
  check(u_cov.copy_moving >= events, $sformatf(
        "stimulus: %0d header checks right after a close with other links moving",
        u_cov.copy_moving));
  check(u_cov.copy_among_l1as > 0, "stimulus: no header check right after a close among L1As");
  check_counters();
endtask

// AHEAD-BY-ONE HEADERS
// As above, with four links, two prompt and two lagging, that skip events. The
// skipped event closes MISSING on that link and the next one opens with its header.
task automatic test_copy_ahead_by_one();
  link_mask_t skip_links;
  int events;
  int prompt;
  int late;
  boot();
  start_run();
  copy_setup();
  if (!$value$plusargs("EVENTS=%d", events)) events = 600;
  copy_lag_half();
  skip_links = '0;
  prompt = 0;
  late = 0;
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (copy_rank[link] == 0 && prompt < 2) begin
      skip_links[link] = 1'b1;
      prompt++;
    end
    if (copy_rank[link] > 0 && late < 2) begin
      skip_links[link] = 1'b1;
      late++;
    end
  end
  $display("COPY: links %03h skip events", skip_links);
  copy_burst_traffic(events, skip_links, 15);
  $display(
      "COPY: %0d ahead-by-one headers right after a close or an L1A, %0d of them in the window the specification leaves open, taken as matched",
      u_cov.copy_ahead, u_model.ahead_undecided);
  copy_expect_clean(events);
  for (int link = 0; link < int'(NumLinks); link++) begin
    check(skip_links[link] ? copy_skipped[link] > 0 : copy_skipped[link] == 0, $sformatf(
          "stimulus: link %0d skipped %0d events", link, copy_skipped[link]));
  end
  check(u_cov.copy_ahead > 0, "stimulus: no ahead-by-one header right after a close");
  check_counters();
endtask

// HEADERS AHEAD BY ONE AT THE EDGE OF THE COPY WINDOW
// Seven events are L1-accepted one after the other. Each link is given a queue position
// p from 0 to 4 and sends the sections of the first p + 1 events back to back, so that
// every link ends a section in the same cycle and then needs the copy of a different
// event, two after the one it closed. Nine links skip the next event and send the
// header of that one ahead by one, each in one of the cases below, and three send both
// sections. The cases put the HEADER k cycles after the close (the cycle after the
// second END word) and end the wait of the check with a fifth payload word or a HEADER:
// - open: HEADER by close + 3 and the wait ended by close + 8, which the link may give
//   up as stray;
// - late header: HEADER in close + 4, wait ended in close + 7;
// - late end: HEADER in close + 0 or + 1, fifth payload word in close + 9.
// The model takes an open header as matched. Once the link is quiet, the test reads its
// stray count, and the model keeps the match or switches to the stray outcome. The
// L2 accepts go out after that, so the fragments show the outcome. The events that a
// link does not send close at their link deadline, and the next round starts once
// every event has been read out.
typedef enum int {
  AheadOpenPayload0,
  AheadOpenPayload1,
  AheadOpenHeader0,
  AheadOpenHeader1,
  AheadOpenHeader2,
  AheadOpenHeader3,
  AheadLateHeader,
  AheadLateEnd0,
  AheadLateEnd1,
  AheadNone
} ahead_case_e;

localparam int AheadRounds = 4;
localparam int AheadEvents = 7;
localparam int AheadPositions = 5;
localparam int AheadCap = 100;  // one page a link, so that every round has room
localparam int AheadLinkTimeout = 150;  // bunches
localparam int AheadQuiet = 40;  // cycles after the last word before the stray count is read

// A HEADER that can match no event (bits 11:8 set), with its END pair
task automatic ahead_junk(ref link_in_t words[$]);
  words.push_back(control({4'h1, 4'h2, 8'h00}));
  words.push_back(data_word(16'h0000));
  words.push_back(data_word(16'h0000));
  words.push_back(control(EndWord));
  words.push_back(control(EndWord));
endtask

task automatic ahead_header(ref link_in_t words[$], input l0_fields_t fields, input int link);
  words.push_back(control({4'h1, 4'h0, fields.evt[23:16]}));
  words.push_back(data_word(fields.evt[15:0]));
  words.push_back(data_word({4'h0, aligned(fields.bc, link)}));
endtask

task automatic ahead_payload(ref link_in_t words[$], input int count);
  repeat (count) words.push_back(data_word(16'(random32())));
endtask

// Words of one link after the END pair of D
task automatic ahead_words(ref link_in_t words[$], input ahead_case_e what, input int link,
                           input l0_fields_t skipped, input l0_fields_t fields);
  case (what)
    AheadOpenPayload0, AheadOpenPayload1: begin
      repeat (int'(what == AheadOpenPayload1)) words.push_back('0);
      ahead_header(words, fields, link);
      ahead_payload(words, 6);
      words.push_back(control(EndWord));
      words.push_back(control(EndWord));
    end
    AheadOpenHeader0, AheadOpenHeader1, AheadOpenHeader2, AheadOpenHeader3: begin
      repeat (int'(what) - int'(AheadOpenHeader0)) words.push_back('0);
      ahead_header(words, fields, link);
      words.push_back(control(EndWord));
      words.push_back(control(EndWord));
      ahead_junk(words);
    end
    AheadLateHeader: begin
      repeat (4) words.push_back('0);
      ahead_header(words, fields, link);
      ahead_junk(words);
    end
    AheadLateEnd0, AheadLateEnd1: begin
      repeat (int'(what == AheadLateEnd1)) words.push_back('0);
      ahead_header(words, fields, link);
      ahead_payload(words, 4);
      repeat (int'(what == AheadLateEnd0) + 1) words.push_back('0);
      ahead_payload(words, 2);
      words.push_back(control(EndWord));
      words.push_back(control(EndWord));
    end
    default: begin
      build_section(words, skipped.evt, aligned(skipped.bc, link), 2, plain(0));
      build_section(words, fields.evt, aligned(fields.bc, link), 2, plain(0));
    end
  endcase
endtask

task automatic test_copy_ahead_window();
  ahead_case_e cases[NumLinks];
  ahead_case_e swap;
  int position[NumLinks];
  l0_fields_t events[AheadEvents];
  link_in_t words[$];
  logic [31:0] value;
  longint at;
  longint start;
  longint last;
  int pick;
  int outcome;
  int open_expected;
  int late_header_expected;
  int late_end_expected;
  int matched;
  int given_up;
  boot();
  set_all_caps(AheadCap);
  apb_write(RegLinkTimeout, AheadLinkTimeout);
  start_run();
  copy_setup();
  open_expected = 0;
  late_header_expected = 0;
  late_end_expected = 0;
  matched = 0;
  given_up = 0;
  for (int round = 0; round < AheadRounds; round++) begin
    for (int link = 0; link < int'(NumLinks); link++) begin
      cases[link] = link < int'(AheadNone) ? ahead_case_e'(link) : AheadNone;
      position[link] = random_range(0, AheadPositions - 1);
    end
    for (int link = int'(NumLinks) - 1; link > 0; link--) begin
      pick = random_range(0, link);
      swap = cases[link];
      cases[link] = cases[pick];
      cases[pick] = swap;
    end

    // the events accepted, then the sections up to each link's position, all ending in
    // one cycle
    for (int index = 0; index < AheadEvents; index++) begin
      events[index] = new_l0();
      copy_message(TRIG_L0, events[index], at);
    end
    for (int index = 0; index < AheadEvents; index++) copy_message(TRIG_L1A, events[index], at);
    start = at + 20;
    last = start;
    for (int link = 0; link < int'(NumLinks); link++) begin
      words = {};
      repeat (7 * (AheadPositions - 1 - position[link])) words.push_back('0);
      for (int index = 0; index <= position[link]; index++)
        build_section(words, events[index].evt, aligned(events[index].bc, link), 2, plain(0));
      ahead_words(words, cases[link], link, events[position[link]+1], events[position[link]+2]);
      link_add(link, start, words);
      if (start + words.size() > last) last = start + words.size();
      case (cases[link])
        AheadLateHeader: late_header_expected++;
        AheadLateEnd0, AheadLateEnd1: late_end_expected++;
        AheadNone: ;
        default: open_expected++;
      endcase
    end

    // each open header decided by the design's stray count
    while (now() < last + AheadQuiet) @(posedge clk);
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (!u_model.ahead[link].pending) continue;
      apb_read(RegLinkErr + 16'(32 * link + 4 * LINK_EV_STRAY), value);
      u_model.ahead_resolve(link, longint'(value), outcome);
      check(outcome inside {0, 1}, $sformatf(
            "link %0d: stray count %0d after a header ahead by one fits neither outcome, model %0d",
            link, value, u_model.stray_total(link)));
      if (outcome == 0) matched++;
      if (outcome == 1) given_up++;
      $display("AHEAD: round %0d, link %0d at position %0d, %s: %s", round, link, position[link],
               cases[link].name(), outcome == 1 ? "given up" : "matched");
    end
    for (int index = 0; index < AheadEvents; index++) copy_message(TRIG_L2A, events[index], at);
    drain();
  end
  $display(
      "AHEAD: %0d open headers (%0d matched, %0d given up), %0d decided with a late HEADER, %0d with a late end",
      u_model.ahead_undecided, matched, given_up, u_model.ahead_late_header,
      u_model.ahead_late_end);
  check(u_model.ahead_undecided == open_expected, $sformatf(
        "stimulus: %0d open headers ahead by one, planned %0d", u_model.ahead_undecided,
        open_expected));
  check(u_model.ahead_resolved == u_model.ahead_undecided, $sformatf(
        "%0d open headers ahead by one left unresolved",
        u_model.ahead_undecided - u_model.ahead_resolved));
  check(u_model.ahead_late_header == late_header_expected, $sformatf(
        "stimulus: %0d headers ahead by one with a late HEADER, planned %0d",
        u_model.ahead_late_header, late_header_expected));
  check(u_model.ahead_late_end == late_end_expected, $sformatf(
        "stimulus: %0d headers ahead by one with a late end, planned %0d",
        u_model.ahead_late_end, late_end_expected));
  check(u_scoreboard.compared == AheadEvents * AheadRounds, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, AheadEvents * AheadRounds));
  check_counters();
endtask

// WORDS THAT END A WAITING CHECK
// Links 0 to 2 leave the section of the first event open, and the HEADER of the fifth
// event closes it with NO_END. The second and third events are outside the mask of
// these links, so they close in the two cycles after, and the fifth event becomes the
// event after the expected fourth by a close two cycles after its own HEADER. The
// words after its header then end the wait by the eighth counted word: on link 0 a
// second END in close + 7, on link 1 an END in close + 10 behind five dropped control
// words, and on link 2 a HEADER in close + 5 behind the END pair. The other links send
// every section of their mask.
localparam int AheadCountEvents = 5;
localparam logic [31:0] AheadCountInner = 32'hFC0;  // mask of the second and third events

task automatic ahead_count_tail(ref link_in_t words[$], input int link);
  case (link)
    0: begin
      ahead_payload(words, 3);
      words.push_back(control(EndWord));
      ahead_payload(words, 3);
      words.push_back(control(EndWord));
    end
    1: begin
      repeat (5) words.push_back(control(16'h3000));
      repeat (3) words.push_back('0);
      words.push_back(control(EndWord));
      ahead_payload(words, 1);
      words.push_back(control(EndWord));
    end
    default: begin
      words.push_back(control(EndWord));
      words.push_back(control(EndWord));
      ahead_junk(words);
    end
  endcase
endtask

task automatic test_copy_ahead_count();
  l0_fields_t events[AheadCountEvents];
  link_in_t words[$];
  logic [31:0] value;
  longint at;
  longint start;
  longint last;
  int outcome;
  boot();
  set_all_caps(AheadCap);
  apb_write(RegLinkTimeout, AheadLinkTimeout);
  start_run();
  copy_setup();
  for (int index = 0; index < AheadCountEvents; index++) begin
    if (index == 1 || index == 3) begin
      apb_write(RegLinkEn, index == 1 ? AheadCountInner : 32'hFFF);
      repeat (4) @(posedge clk);
    end
    events[index] = new_l0();
    copy_message(TRIG_L0, events[index], at);
    while (now() <= at + 2) @(posedge clk);
  end
  for (int index = 0; index < AheadCountEvents; index++) copy_message(TRIG_L1A, events[index], at);
  start = at + 20;
  last = start;
  for (int link = 0; link < int'(NumLinks); link++) begin
    words = {};
    if (link < 3) begin
      ahead_header(words, events[0], link);
      ahead_payload(words, 2);
      ahead_header(words, events[4], link);
      ahead_count_tail(words, link);
    end else begin
      for (int index = 0; index < AheadCountEvents; index++) begin
        if (link < 6 && index inside {1, 2}) continue;
        build_section(words, events[index].evt, aligned(events[index].bc, link), 2, plain(0));
      end
    end
    link_add(link, start, words);
    if (start + words.size() > last) last = start + words.size();
  end

  while (now() < last + AheadQuiet) @(posedge clk);
  for (int link = 0; link < 3; link++) begin
    if (!u_model.ahead[link].pending) continue;
    apb_read(RegLinkErr + 16'(32 * link + 4 * LINK_EV_STRAY), value);
    u_model.ahead_resolve(link, longint'(value), outcome);
    check(outcome inside {0, 1}, $sformatf(
          "link %0d: stray count %0d after a header ahead by one fits neither outcome, model %0d",
          link, value, u_model.stray_total(link)));
    $display("AHEAD: link %0d: %s", link, outcome == 1 ? "given up" : "matched");
  end
  check(u_model.ahead_undecided == 2 && u_model.ahead_late_end == 1 &&
            u_model.ahead_late_header == 0, $sformatf(
        "stimulus: %0d open headers ahead by one, %0d with a late end, %0d with a late HEADER, planned 2, 1 and 0",
        u_model.ahead_undecided, u_model.ahead_late_end, u_model.ahead_late_header));
  check(!u_model.ahead[0].pending && !u_model.ahead[2].pending && !u_model.ahead[1].pending,
        "open headers ahead by one left unresolved");
  for (int index = 0; index < AheadCountEvents; index++) copy_message(TRIG_L2A, events[index], at);
  drain();
  check(u_scoreboard.compared == AheadCountEvents, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, AheadCountEvents));
  check_counters();
endtask

// RUNS OF EVENTS OUTSIDE THE MASK
// Events are L0-accepted MaskedGap cycles apart, each L1A three cycles after its L0,
// and the first and last of a round have every link in their mask. Every link sends
// the sections of its mask back to back from its own start cycle, so a link outside
// the events between them closes that run one a cycle right after its first section,
// while its next HEADER is under way. The links of masked_stray also send sections for
// the events outside their mask, which are stray. The model keeps every section of the
// mask, because the check waits for at most five cycles behind such a run. A link that
// sends nothing outside its mask needs the copies of the events behind the run, so in
// the random rounds the section in front of a run has twelve payload words, which
// gives the copies time to arrive before the wait can end.
localparam int MaskedMost = 8;
localparam int MaskedGap = 9;
localparam int MaskedL1Delay = 3;
localparam int MaskedCap = 60;

int masked_events;
link_mask_t masked_mask[MaskedMost];  // LINK_EN at each L0
link_mask_t masked_stray;
int masked_start[NumLinks];  // cycles from the last L1A to the first HEADER
int masked_length[NumLinks][MaskedMost];
int masked_l2a_gap = 20;  // cycles from the last link word to the first L2A

task automatic masked_setup();
  boot();
  set_all_caps(MaskedCap);
  set_reserve(0, 0);
  start_run();
  daq_always_ready();
endtask

function automatic int masked_random_length();
  return random_range(0, 3) == 0 ? 0 : random_range(5, 12);
endfunction

task automatic masked_round(string name);
  l0_fields_t fields[MaskedMost];
  int ids[MaskedMost];
  link_in_t words[$];
  longint offset;
  longint base;
  longint last_l1a;
  longint last;
  int key;
  int sent;
  string plan;
  if (u_model.link_en != masked_mask[0]) apb_write(RegLinkEn, masked_mask[0]);
  repeat (20) @(posedge clk);
  probe_align(offset);
  base = u_model.cycle + 20;
  for (int index = 0; index < masked_events; index++) begin
    fields[index] = new_l0();
    trig_at(base + MaskedGap * index - offset, TRIG_L0, fields[index]);
    trig_at(base + MaskedGap * index + MaskedL1Delay - offset, TRIG_L1A, fields[index]);
  end
  last_l1a = base + MaskedGap * (masked_events - 1) + MaskedL1Delay;
  last = last_l1a;
  sent = 0;
  for (int link = 0; link < int'(NumLinks); link++) begin
    words = {};
    plan = "";
    for (int index = 0; index < masked_events; index++)
      plan = $sformatf("%s %0d", plan, masked_mask[index][link] || masked_stray[link] ?
                       masked_length[link][index] : -1);
    $display("MASKED: %s, link %0d from L1A + %0d, lengths%s", name, link, masked_start[link], plan);
    for (int index = 0; index < masked_events; index++) begin
      if (!masked_mask[index][link] && !masked_stray[link]) continue;
      build_section(words, fields[index].evt, aligned(fields[index].bc, link),
                    masked_length[link][index], plain(0));
      if (masked_mask[index][link]) sent++;
    end
    link_add(link, last_l1a + masked_start[link] - offset, words);
    if (last_l1a + masked_start[link] + words.size() > last)
      last = last_l1a + masked_start[link] + words.size();
  end
  for (int index = 0; index < masked_events; index++)
    trig_at(last + masked_l2a_gap + index - offset, TRIG_L2A, fields[index]);

  // the mask changes five cycles before the L0 that takes it
  for (int index = 1; index < masked_events; index++) begin
    if (masked_mask[index] != masked_mask[index-1])
      probe_write_at(base + MaskedGap * index - 5, RegLinkEn, masked_mask[index], offset);
  end
  probe_until(last_l1a + 1, name);
  for (int index = 0; index < masked_events; index++) begin
    ids[index] = probe_event_id(fields[index].evt);
    check(ids[index] >= 0 && u_model.events[ids[index]].mask == masked_mask[index], $sformatf(
          "stimulus: %s, event %0d is not taken with mask %03h", name, index, masked_mask[index]));
  end
  probe_until(last + 10, name);

  // the model keeps every section of the mask
  for (int index = 0; index < masked_events; index++) begin
    if (ids[index] < 0) continue;
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (!masked_mask[index][link]) continue;
      key = ids[index] * NumLinks + link;
      check(u_model.close_flags_of.exists(key) && u_model.close_flags_of[key] == 0 &&
                u_model.close_length_of[key] == masked_length[link][index], $sformatf(
            "model check: %s, link %0d does not keep its section of event %0d", name, link, index
            ));
    end
  end
  drain();
  $display("MASKED: %s, %0d sections of the mask, %0d checks waited so far", name, sent,
           u_model.holds_opened);
endtask

// The case of seven events: links 4 to 8 in the mask of every event, links 9 and 11
// with the HEADER of their last section right behind the END pair of the first, and
// links 0, 1 and 3 doing the same with empty sections. Links 2, 5, 8 and 10 send a
// section for every event.
localparam int MaskedRunLengths[NumLinks][7] = '{
    '{0, 0, 0, 0, 0, 0, 0},
    '{0, 0, 0, 0, 0, 0, 0},
    '{5, 6, 7, 10, 8, 0, 6},
    '{0, 0, 0, 0, 0, 0, 0},
    '{9, 9, 0, 0, 9, 0, 7},
    '{6, 6, 0, 5, 10, 12, 0},
    '{7, 8, 5, 9, 0, 0, 11},
    '{12, 0, 12, 7, 5, 11, 9},
    '{11, 0, 0, 0, 12, 5, 0},
    '{7, 0, 0, 0, 0, 0, 6},
    '{10, 12, 0, 7, 6, 7, 8},
    '{7, 0, 0, 0, 0, 0, 10}
};

task automatic test_copy_masked_run();
  masked_setup();
  masked_events = 7;
  foreach (masked_mask[index]) masked_mask[index] = 12'h1F0;
  masked_mask[0] = 12'hFFF;
  masked_mask[6] = 12'hFFF;
  masked_stray = 12'h524;
  for (int link = 0; link < int'(NumLinks); link++) begin
    masked_start[link] = 2;
    for (int index = 0; index < masked_events; index++)
      masked_length[link][index] = MaskedRunLengths[link][index];
  end
  masked_round("seven events");
  check(u_scoreboard.compared == 7, $sformatf("%0d fragments, expected 7", u_scoreboard.compared));
  check_counters();
endtask

// Rounds of five to eight events, each with a run of up to six events between the
// first and the last that leaves out a random half of the links, and each link
// starting at its own phase
localparam int MaskedRounds = 12;

task automatic test_copy_masked_random();
  link_mask_t outside;
  int events;
  masked_setup();
  events = 0;
  for (int round = 0; round < MaskedRounds; round++) begin
    masked_events = random_range(5, MaskedMost);
    outside = copy_half();
    masked_mask[0] = '1;
    for (int index = 1; index < masked_events - 1; index++)
      masked_mask[index] = ~outside | 12'(random32() & random32());
    masked_mask[masked_events-1] = '1;
    masked_stray = 12'(random32() & random32());
    for (int link = 0; link < int'(NumLinks); link++) begin
      masked_start[link] = random_range(0, 14);
      for (int index = 0; index < masked_events; index++)
        masked_length[link][index] = masked_random_length();
      if (masked_stray[link]) continue;
      for (int index = 0; index < masked_events - 1; index++) begin
        if (masked_mask[index][link] && !masked_mask[index+1][link])
          masked_length[link][index] = 12;
      end
    end
    masked_round($sformatf("round %0d", round));
    events += masked_events;
  end
  check(u_scoreboard.compared == events, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, events));
  check_counters();
endtask

function automatic bit copy_test(string name);
  return name inside {"top_copy_short_skew", "top_copy_short_burst", "top_copy_ahead_by_one",
                      "top_copy_ahead_window", "top_copy_ahead_count", "top_copy_masked_run",
                      "top_copy_masked_random"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_copy_short_skew": test_copy_short_skew();
    "top_copy_short_burst": test_copy_short_burst();
    "top_copy_ahead_by_one": test_copy_ahead_by_one();
    "top_copy_ahead_window": test_copy_ahead_window();
    "top_copy_ahead_count": test_copy_ahead_count();
    "top_copy_masked_run": test_copy_masked_run();
    "top_copy_masked_random": test_copy_masked_random();
    default: ;
  endcase
  if (copy_test(test_name)) finish_test();
end
