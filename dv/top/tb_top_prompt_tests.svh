// Tests of sections sent right after the L1A of their event, among the L0s and L1As
// of later events, included in the body of tb_top.

// ROUNDS OF EIGHT EVENTS
// The events of a round fill the slots. Their L0s go out PromptL0Gap cycles apart and
// each L1A prompt_l1_delay cycles after its L0, an odd number, so that it falls
// between two L0s. Back-to-back APB writes set LINK_EN in the cycle before each L0.
// Every link sends its sections in queue order, each HEADER in the first cycle from
// L1A + 1 + gap that the link's section before leaves free. A link of prompt_stray
// also sends a stray section for every event outside its mask, and the other links
// send nothing for such events. Once the links have been quiet for PromptQuiet
// cycles their counters are read, and the L2As go out after that.
localparam int PromptEvents = 8;
localparam int PromptL0Gap = 2;
localparam int PromptLead = 20;  // cycles from the plan to the first L0
localparam int PromptQuiet = 40;
localparam int PromptRunMost = 6;  // events outside the mask between two sections
localparam int PromptKinds = 5;

// Link counters read after each round
localparam int PromptCounter[PromptKinds] = '{
    LINK_EV_SECTION,
    LINK_EV_TIMEOUT,
    LINK_EV_MISSING,
    LINK_EV_NO_END,
    LINK_EV_STRAY
};

logic [PromptEvents-1:0] prompt_member[NumLinks];  // bit i set: event i in the mask
link_mask_t prompt_stray;
int prompt_l1_delay;
int prompt_length[NumLinks][PromptEvents];  // payload words
int prompt_gap[NumLinks][PromptEvents];  // cycles from L1A + 1 to the earliest HEADER

// Sections of the mask behind a run of k events outside it, k = 0 to PromptRunMost,
// and PromptRunMost + 1 for the first section of its link in the round. Kind 0 is a
// link that sends nothing outside its mask, kind 1 one that sends stray sections.
int prompt_behind[2][PromptRunMost+2];
int prompt_lost[PromptRunMost+2];  // of kind 0, closed MISSING by the model

// On a link that sends nothing outside its mask, the wait of a header behind a run
// ends if the link's next HEADER comes before the last close in front. The margin is
// the smallest number of cycles from that close, made as early as the section in front
// allows, to the next HEADER.
localparam longint PromptNoMargin = 1_000_000;
longint prompt_margin[PromptRunMost+1];
int prompt_at_once;  // HEADERs of the mask in the first cycle after their L1A
int prompt_events;

// CYCLES AT THE PORTS
// Model cycles of the messages by kind and of every HEADER, since the round started
longint prompt_trig_at[int][$];
longint prompt_header_at[NumLinks][$];

initial begin
  while (!test_started) @(test_start);
  if (prompt_test(test_name)) begin
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n || u_model.first_cycle < 0) continue;
      if (trig_valid) prompt_trig_at[trig_msg.kind].push_back(u_model.cycle);
      for (int link = 0; link < int'(NumLinks); link++) begin
        if (link_in[link].valid && link_in[link].ctrl && link_in[link].data[15:12] == CTRL_HEADER)
          prompt_header_at[link].push_back(u_model.cycle);
      end
    end
  end
end

function automatic link_mask_t prompt_mask(int index);
  link_mask_t mask;
  for (int link = 0; link < int'(NumLinks); link++) mask[link] = prompt_member[link][index];
  return mask;
endfunction

// Events outside the mask since the link's section of the mask before event index, or
// PromptRunMost + 1 if it has none in the round
function automatic int prompt_run_before(int link, int index);
  for (int earlier = index - 1; earlier >= 0; earlier--) begin
    if (prompt_member[link][earlier]) return index - earlier - 1;
  end
  return PromptRunMost + 1;
endfunction

function automatic string prompt_list(longint cycles[$], longint from);
  string text;
  text = "";
  foreach (cycles[index]) text = $sformatf("%s %0d", text, cycles[index] - from);
  return text;
endfunction

// LINK_EN for each L0, with the access phase of each write in the cycle before its L0
task automatic prompt_masks(longint first_l0);
  logic [31:0] unused;
  logic [31:0] mask;
  bit refused;
  int ticket;
  probe_until(first_l0 - 3, "the link masks");
  check(u_apb.queue.size() == 0 && u_apb.completed == u_apb.issued,
        "stimulus: APB master busy before the link masks");
  for (int index = 0; index < PromptEvents; index++) begin
    mask = 32'(prompt_mask(index));
    refused = u_model.write_refused(RegLinkEn, mask, 4'hF, 2);
    ticket = u_apb.enqueue(1, RegLinkEn, mask, 4'hF, refused, 0, index > 0);
  end
  u_apb.wait_for(ticket, unused);
endtask

// Each open header ahead by one decided by the design's stray count
task automatic prompt_resolve(string name);
  logic [31:0] value;
  longint model;
  int outcome;
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (!u_model.ahead[link].pending) continue;
    apb_read(RegLinkErr + 16'(32 * link + 4 * LINK_EV_STRAY), value);
    u_model.ahead_resolve(link, longint'(value), outcome);
    model = u_model.stray_total(link);
    check(outcome inside {0, 1}, $sformatf(
          "%s, link %0d: stray count %0d fits neither outcome of its header ahead by one, model %0d",
          name,
          link,
          value,
          model
          ));
    $display("PROMPT: %s, link %0d: open header ahead by one %s", name, link,
             outcome == 1 ? "given up" : "matched");
  end
endtask

task automatic prompt_round(string name);
  l0_fields_t fields[PromptEvents];
  link_in_t words[$];
  longint planned[NumLinks][$];
  longint l0_at[$];
  longint l1a_at[$];
  longint offset;
  longint base;
  longint free;
  longint header;
  longint last;
  int start_count[NumLinks][PromptKinds];
  int expected[PromptKinds];
  int ids[PromptEvents];
  int stray_words[NumLinks];
  int sections[NumLinks];
  int kind;
  int run;
  int key;
  int counter;
  int model;
  bit closed;
  bit kept;
  logic [31:0] value;
  string seen;
  string plan;
  int mask_index[$];
  longint mask_header[$];
  longint mask_end[$];

  for (int link = 0; link < int'(NumLinks); link++) begin
    for (int index = 0; index < PromptKinds; index++) begin
      start_count[link][index] = u_model.link_count[link][PromptCounter[index]];
    end
    prompt_header_at[link].delete();
  end
  prompt_trig_at.delete();
  repeat (20) @(posedge clk);
  probe_align(offset);
  base = u_model.cycle + PromptLead;

  // messages
  for (int index = 0; index < PromptEvents; index++) begin
    fields[index] = new_l0();
    l0_at.push_back(base + PromptL0Gap * index);
    l1a_at.push_back(l0_at[index] + prompt_l1_delay);
    trig_at(l0_at[index] - offset, TRIG_L0, fields[index]);
    trig_at(l1a_at[index] - offset, TRIG_L1A, fields[index]);
  end

  // sections
  last = l1a_at[PromptEvents-1];
  for (int link = 0; link < int'(NumLinks); link++) begin
    free = 0;
    stray_words[link] = 0;
    sections[link] = 0;
    mask_index = {};
    mask_header = {};
    mask_end = {};
    for (int index = 0; index < PromptEvents; index++) begin
      if (!prompt_member[link][index] && !prompt_stray[link]) continue;
      header = l1a_at[index] + 1 + prompt_gap[link][index];
      if (free > header) header = free;
      words = {};
      build_section(words, fields[index].evt, aligned(fields[index].bc, link),
                    prompt_length[link][index], plain(0));
      link_add(link, header - offset, words);
      planned[link].push_back(header);
      free = header + words.size();
      // a stray header counts once, so its two header words add nothing
      if (!prompt_member[link][index]) begin
        stray_words[link] += words.size() - 2;
        continue;
      end
      sections[link]++;
      mask_index.push_back(index);
      mask_header.push_back(header);
      mask_end.push_back(free);
      kind = int'(prompt_stray[link]);
      prompt_behind[kind][prompt_run_before(link, index)]++;
      if (header == l1a_at[index] + 1) prompt_at_once++;
    end
    if (free > last) last = free;
    for (int place = 1; place + 1 < mask_index.size() && !prompt_stray[link]; place++) begin
      run = mask_index[place] - mask_index[place-1] - 1;
      if (run > 0 && mask_header[place+1] - mask_end[place-1] - run < prompt_margin[run])
        prompt_margin[run] = mask_header[place+1] - mask_end[place-1] - run;
    end
    plan = prompt_list(planned[link], base);
    $display("PROMPT: %s, link %0d, mask %02h, %s outside it, HEADERs at L0 +%s", name, link,
             prompt_member[link], prompt_stray[link] ? "stray sections" : "nothing", plan);
  end

  prompt_masks(base);
  probe_until(l1a_at[PromptEvents-1] + 1, name);
  for (int index = 0; index < PromptEvents; index++) begin
    ids[index] = probe_event_id(fields[index].evt);
    check(ids[index] >= 0 && u_model.events[ids[index]].mask == prompt_mask(index), $sformatf(
          "stimulus: %s, event %0d is not taken with mask %03h", name, index, prompt_mask(index)));
  end

  // the exact cycles of the messages and of every HEADER
  probe_until(last + PromptQuiet, name);
  seen = prompt_list(prompt_trig_at[TRIG_L0], base);
  plan = prompt_list(l0_at, base);
  check(seen == plan, $sformatf("stimulus: %s, L0s at L0 +%s, planned +%s", name, seen, plan));
  seen = prompt_list(prompt_trig_at[TRIG_L1A], base);
  plan = prompt_list(l1a_at, base);
  check(seen == plan, $sformatf("stimulus: %s, L1As at L0 +%s, planned +%s", name, seen, plan));
  for (int link = 0; link < int'(NumLinks); link++) begin
    seen = prompt_list(prompt_header_at[link], base);
    plan = prompt_list(planned[link], base);
    check(seen == plan, $sformatf(
          "stimulus: %s, HEADERs of link %0d at L0 +%s, planned +%s", name, link, seen, plan));
  end

  // counters against the model, and no loss on a link that sends stray sections
  prompt_resolve(name);
  for (int link = 0; link < int'(NumLinks); link++) begin
    expected = '{sections[link], 0, 0, 0, stray_words[link]};
    for (int index = 0; index < PromptKinds; index++) begin
      counter = PromptCounter[index];
      apb_read(RegLinkErr + 16'(32 * link + 4 * counter), value);
      model = u_model.read_link_count[link][counter];
      check(int'(value) == model, $sformatf(
            "%s: LINK_ERR[%0d][%0d] = %0d, model %0d", name, link, counter, value, model));
      if (!prompt_stray[link]) continue;
      check(model - start_count[link][index] == expected[index], $sformatf(
            "model check: %s, link %0d counts %0d in counter %0d, expected %0d",
            name,
            link,
            model - start_count[link][index],
            counter,
            expected[index]
            ));
    end
  end
  for (int index = 0; index < PromptEvents; index++)
    trig_at(now() + 2 + index, TRIG_L2A, fields[index]);
  drain();

  // sections kept and lost by the model
  for (int index = 0; index < PromptEvents; index++) begin
    if (ids[index] < 0) continue;
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (!prompt_member[link][index]) continue;
      key = ids[index] * NumLinks + link;
      closed = u_model.close_flags_of.exists(key);
      kept = closed && u_model.close_flags_of[key] == 0 &&
          u_model.close_length_of[key] == prompt_length[link][index];
      run = prompt_run_before(link, index);
      if (prompt_stray[link]) begin
        check(kept, $sformatf(
              "model check: %s, link %0d does not keep its section of event %0d", name, link, index
              ));
      end else if (closed && u_model.close_flags_of[key][FLAG_MISSING]) begin
        prompt_lost[run]++;
        $display("PROMPT: %s, link %0d loses its section of event %0d behind %0d events", name,
                 link, index, run);
      end
    end
  end
  prompt_events += PromptEvents;
endtask

// Sections of the mask behind each run length, and those that the model closes MISSING
task automatic prompt_report();
  longint counts[$];
  string margins;
  string names[3] = '{"nothing", "stray sections", "lost of nothing"};
  for (int row = 0; row < 3; row++) begin
    counts = {};
    for (int run = 0; run <= PromptRunMost + 1; run++) begin
      counts.push_back(row < 2 ? prompt_behind[row][run] : prompt_lost[run]);
    end
    $display("PROMPT: sections behind 0 to %0d events outside the mask, then first ones, %s:%s",
             PromptRunMost, names[row], prompt_list(counts, 0));
  end
  margins = "";
  for (int run = 1; run <= PromptRunMost; run++) begin
    if (prompt_margin[run] == PromptNoMargin) margins = {margins, " none"};
    else margins = $sformatf("%s %0d", margins, prompt_margin[run]);
  end
  $display("PROMPT: smallest margin behind 1 to %0d events on links that send nothing:%s",
           PromptRunMost, margins);
  $display(
      "PROMPT: %0d HEADERs of the mask in the first cycle after their L1A, %0d checks waited, %0d given up",
      prompt_at_once, u_model.holds_opened, u_model.holds_given_up);
endtask

task automatic prompt_expect_end();
  int violations;
  violations = 0;
  for (int code = 1; code < 14; code++) violations += u_model.viol_count[code];
  check(violations == 0, $sformatf("stimulus: %0d violations in the model", violations));
  check(u_model.l0_refused == 0, $sformatf("stimulus: %0d L0s refused", u_model.l0_refused));
  check(u_scoreboard.compared == prompt_events, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, prompt_events));
  check_counters();
endtask

task automatic prompt_setup();
  short_setup();
  prompt_behind = '{default: 0};
  prompt_lost = '{default: 0};
  prompt_margin = '{default: PromptNoMargin};
  prompt_at_once = 0;
  prompt_events = 0;
endtask

// THREE FIXED ROUNDS
// Five-word sections with every HEADER as early as it can be, and the L1A three cycles
// after its L0. Links 0 to 5 send stray sections outside their masks and links 6 to 11
// nothing, each with runs of one to six events outside its mask. The third round
// takes the first one's masks in reverse event order. Bit i is event i.
localparam int PromptFixedRounds = 3;
localparam logic [PromptEvents-1:0] PromptFixedMembers[PromptFixedRounds][NumLinks] = '{
    '{8'h55, 8'hC9, 8'h11, 8'hA1, 8'h82, 8'h81, 8'hFD, 8'hF3, 8'hE3, 8'h87, 8'hC1, 8'h81},
    '{8'h00, 8'hFF, 8'h86, 8'h83, 8'h24, 8'h41, 8'h00, 8'hFF, 8'hAF, 8'h82, 8'hC7, 8'h0F},
    '{8'hAA, 8'h93, 8'h88, 8'h85, 8'h41, 8'h81, 8'hBF, 8'hCF, 8'hC7, 8'hE1, 8'h83, 8'h81}
};
localparam link_mask_t PromptFixedStray = 12'h03F;
localparam int PromptFixedL1Delay = 3;

task automatic test_copy_prompt();
  prompt_setup();
  prompt_stray = PromptFixedStray;
  prompt_l1_delay = PromptFixedL1Delay;
  for (int round = 0; round < PromptFixedRounds; round++) begin
    for (int link = 0; link < int'(NumLinks); link++) begin
      prompt_member[link] = PromptFixedMembers[round][link];
      for (int index = 0; index < PromptEvents; index++) begin
        prompt_length[link][index] = 0;
        prompt_gap[link][index] = 0;
      end
    end
    prompt_round($sformatf("round %0d", round));
  end
  prompt_report();
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (!PromptFixedStray[link]) continue;
    expect_model_link(link, LINK_EV_MISSING, 0);
    expect_model_link(link, LINK_EV_NO_END, 0);
    expect_model_link(link, LINK_EV_TIMEOUT, 0);
  end
  prompt_expect_end();
endtask

// RANDOM ROUNDS
// Each link takes a random mask for every round and sends stray sections or nothing
// outside it. A quarter of the masks have a run of five or six events between two
// sections. Sections are five to eight words long, each HEADER zero to three cycles
// later than the first cycle after its L1A, and the L1A one, three or five cycles
// after its L0.
localparam int PromptRounds = 12;
localparam int PromptGapMost = 3;
localparam int PromptPayloadMost = 3;
localparam int PromptAtOnceLeast = 4;

function automatic logic [PromptEvents-1:0] prompt_pattern();
  logic [PromptEvents-1:0] member;
  int run;
  int first;
  int index;
  int group;
  int choice;
  choice = random_range(0, 7);
  case (choice)
    0: return '1;
    1: return '0;
    2, 3: begin
      run = random_range(5, PromptRunMost);
      first = random_range(0, PromptEvents - run - 2);
      member = PromptEvents'(random32());
      member[first] = 1'b1;
      for (int step = 1; step <= run; step++) member[first+step] = 1'b0;
      member[first+run+1] = 1'b1;
      return member;
    end
    default: begin
      member = '0;
      index  = random_range(0, 1);
      while (index < PromptEvents) begin
        group = random_range(1, 3);
        for (int step = 0; step < group && index < PromptEvents; step++) begin
          member[index] = 1'b1;
          index++;
        end
        index += random_range(1, 4);
      end
      return member;
    end
  endcase
endfunction

task automatic prompt_random_round();
  for (int link = 0; link < int'(NumLinks); link++) begin
    prompt_member[link] = prompt_pattern();
    prompt_stray[link]  = random_range(0, 1) == 1;
    for (int index = 0; index < PromptEvents; index++) begin
      prompt_length[link][index] = random_range(0, PromptPayloadMost);
      prompt_gap[link][index] = random_range(0, PromptGapMost);
    end
  end
  for (int index = 0; index < PromptEvents; index++) begin
    if (prompt_mask(index) == '0) prompt_member[random_range(0, NumLinks-1)][index] = 1'b1;
  end
  prompt_l1_delay = 1 + 2 * random_range(0, 2);
endtask

task automatic test_copy_prompt_random();
  prompt_setup();
  for (int round = 0; round < PromptRounds; round++) begin
    prompt_random_round();
    prompt_round($sformatf("round %0d, L1A at L0 + %0d", round, prompt_l1_delay));
  end
  prompt_report();
  check(prompt_at_once >= PromptAtOnceLeast, $sformatf(
        "stimulus: %0d HEADERs of the mask in the first cycle after their L1A", prompt_at_once));
  for (int run = 5; run <= PromptRunMost; run++) begin
    for (int kind = 0; kind < 2; kind++) begin
      check(prompt_behind[kind][run] > 0, $sformatf(
            "stimulus: no section behind a run of %0d events on a link that sends %s",
            run,
            kind == 1 ? "stray sections" : "nothing"
            ));
    end
  end
  prompt_expect_end();
endtask

// DISPATCH
function automatic bit prompt_test(string name);
  return name inside {"top_copy_prompt", "top_copy_prompt_random"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_copy_prompt": test_copy_prompt();
    "top_copy_prompt_random": test_copy_prompt_random();
    default: ;
  endcase
  if (prompt_test(test_name)) finish_test();
end
