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
  $display("COPY: %0d ahead-by-one headers right after a close or an L1A", u_cov.copy_ahead);
  copy_expect_clean(events);
  for (int link = 0; link < int'(NumLinks); link++) begin
    check(skip_links[link] ? copy_skipped[link] > 0 : copy_skipped[link] == 0, $sformatf(
          "stimulus: link %0d skipped %0d events", link, copy_skipped[link]));
  end
  check(u_cov.copy_ahead > 0, "stimulus: no ahead-by-one header right after a close");
  check_counters();
endtask

function automatic bit copy_test(string name);
  return name inside {"top_copy_short_skew", "top_copy_short_burst", "top_copy_ahead_by_one"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_copy_short_skew": test_copy_short_skew();
    "top_copy_short_burst": test_copy_short_burst();
    "top_copy_ahead_by_one": test_copy_ahead_by_one();
    default: ;
  endcase
  if (copy_test(test_name)) finish_test();
end
