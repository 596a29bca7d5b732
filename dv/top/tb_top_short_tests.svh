// Tests of sections as short as five words in front of runs of events outside the
// mask, included in the body of tb_top.

// CONFIGURATION
localparam logic [31:0] ShortLinkTimeout = 400;  // bunches
localparam logic [31:0] ShortL1Timeout = 3000;
localparam logic [31:0] ShortL2Timeout = 6000;
localparam logic [31:0] ShortWindow = 32'hFFFF_0000;  // MIN 0, MAX 0xFFFF
localparam int ShortSectionWords = 5;  // HEADER, two header words and the END pair
localparam int ShortRunMost = 5;  // events outside the mask between two sections

task automatic short_setup();
  boot();
  apb_write(RegLinkTimeout, ShortLinkTimeout);
  apb_write(RegL1Timeout, ShortL1Timeout);
  apb_write(RegL2Timeout, ShortL2Timeout);
  apb_write(RegL1Window, ShortWindow);
  apb_write(RegL2Window, ShortWindow);
  set_all_caps(MaskedCap);
  start_run();
  daq_always_ready();
endtask

// CYCLES AT THE PORTS
// Counted from cycle 0, the first cycle after the block leaves reset
longint short_trig_at[int][$];  // by message kind
longint short_header_at[NumLinks][$];

initial begin
  while (!test_started) @(test_start);
  if (short_test(test_name)) begin
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n || u_model.first_cycle < 0) continue;
      if (trig_valid) short_trig_at[trig_msg.kind].push_back(u_model.cycle - u_model.first_cycle);
      for (int link = 0; link < int'(NumLinks); link++) begin
        if (link_in[link].valid && link_in[link].ctrl && link_in[link].data[15:12] == CTRL_HEADER)
          short_header_at[link].push_back(u_model.cycle - u_model.first_cycle);
      end
    end
  end
end

function automatic string short_list(longint cycles[$]);
  string text;
  text = "";
  foreach (cycles[index]) text = $sformatf("%s %0d", text, cycles[index]);
  return text;
endfunction

// The model counts a close for every event of the mask and no error
task automatic short_expect_clean(int sections[NumLinks], int events);
  for (int link = 0; link < int'(NumLinks); link++) begin
    expect_model_link(link, LINK_EV_SECTION, sections[link]);
    expect_model_link(link, LINK_EV_MISSING, 0);
    expect_model_link(link, LINK_EV_TIMEOUT, 0);
    expect_model_link(link, LINK_EV_NO_END, 0);
    expect_model_link(link, LINK_EV_STRAY, 0);
  end
  check(u_scoreboard.compared == events, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, events));
  check(u_model.l0_refused == 0, $sformatf("stimulus: %0d L0s refused", u_model.l0_refused));
  check_counters();
endtask

function automatic void short_count_sections(ref int sections[NumLinks]);
  for (int link = 0; link < int'(NumLinks); link++) begin
    for (int index = 0; index < masked_events; index++) begin
      sections[link] += int'(masked_mask[index][link]);
    end
  end
endfunction

// EIGHT EVENTS NINE CYCLES APART
// L0s in cycles 733 to 796, each L1A three cycles after its L0, and from cycle 803
// every link sends the sections of its mask back to back. Link 8 sends the second
// event in five words and the seventh right after it, behind a run of four events
// outside its mask, and link 10 has six such events between its two sections.
localparam longint ShortFirstL0 = 733;
localparam longint ShortFirstHeader = 803;
localparam int ShortL2aGap = 300;  // cycles from the last link word to the first L2A
localparam link_mask_t ShortMasks[MaskedMost] = '{
    12'hFFF,
    12'h960,
    12'h810,
    12'h280,
    12'h05F,
    12'h002,
    12'h14C,
    12'hFFF
};

// Payload words by link and event, 0 outside the mask
localparam int ShortLengths[NumLinks][MaskedMost] = '{
    '{0, 0, 0, 0, 1, 0, 0, 0},
    '{0, 0, 0, 0, 1, 1, 0, 1},
    '{0, 0, 0, 0, 1, 0, 0, 0},
    '{0, 0, 0, 0, 0, 0, 1, 1},
    '{0, 0, 1, 0, 0, 0, 0, 1},
    '{0, 0, 0, 0, 0, 0, 0, 1},
    '{1, 0, 0, 0, 1, 0, 0, 1},
    '{0, 0, 0, 1, 0, 0, 0, 1},
    '{1, 0, 0, 0, 0, 0, 1, 0},
    '{1, 0, 0, 1, 0, 0, 0, 0},
    '{1, 0, 0, 0, 0, 0, 0, 1},
    '{1, 0, 1, 0, 0, 0, 0, 0}
};

// The round takes its first L0 41 cycles after it is entered
localparam longint ShortRoundLead = 41;

task automatic test_copy_masked_short();
  int sections[NumLinks];
  longint planned[$];
  longint header;
  string seen;
  short_setup();
  masked_events  = MaskedMost;
  masked_stray   = '0;
  masked_l2a_gap = ShortL2aGap;
  foreach (ShortMasks[index]) masked_mask[index] = ShortMasks[index];
  for (int link = 0; link < int'(NumLinks); link++) begin
    masked_start[link] = int'(ShortFirstHeader - ShortFirstL0) - MaskedGap * (MaskedMost - 1) -
        MaskedL1Delay;
    for (int index = 0; index < masked_events; index++) begin
      masked_length[link][index] = ShortLengths[link][index];
    end
  end
  probe_until(u_model.first_cycle + ShortFirstL0 - ShortRoundLead, "the round");
  masked_round("eight events");

  // the exact cycles of the messages and of every HEADER
  $display("SHORT: L0 in cycles%s, L1A in%s, L2A in%s", short_list(short_trig_at[TRIG_L0]),
           short_list(short_trig_at[TRIG_L1A]), short_list(short_trig_at[TRIG_L2A]));
  $display("SHORT: HEADER of link 8 in cycles%s", short_list(short_header_at[8]));
  for (int index = 0; index < masked_events; index++)
    planned.push_back(ShortFirstL0 + MaskedGap * index);
  check(short_list(short_trig_at[TRIG_L0]) == short_list(planned),
        "stimulus: L0s not in the planned cycles");
  foreach (planned[index]) planned[index] += MaskedL1Delay;
  check(short_list(short_trig_at[TRIG_L1A]) == short_list(planned),
        "stimulus: L1As not in the planned cycles");
  for (int link = 0; link < int'(NumLinks); link++) begin
    planned = {};
    header  = ShortFirstHeader;
    for (int index = 0; index < masked_events; index++) begin
      if (!masked_mask[index][link]) continue;
      planned.push_back(header);
      header += ShortSectionWords + masked_length[link][index];
    end
    seen = short_list(short_header_at[link]);
    check(seen == short_list(planned), $sformatf(
          "stimulus: HEADERs of link %0d in cycles%s, planned%s", link, seen, short_list(planned)));
  end

  sections = '{default: 0};
  short_count_sections(sections);
  short_expect_clean(sections, masked_events);
endtask

// RANDOM ROUNDS
// Twelve rounds of eight events. A link is in the mask of groups of one or two
// events with runs of one to five events outside it in between, or in the mask of
// every event, and every event has a link. A section in front of a run has at most one
// payload word three times in four, a section behind a run half of the time, and any
// other section 0 to 6. A short section behind a run lets the next HEADER of the link
// end the wait of its check early. The links start together or spread over a few
// cycles, and the L2As go out after the last link word.
localparam int ShortRounds = 12;
localparam int ShortLengthMost = 6;

// Sections of at most one payload word in front of a run of k events outside the mask
int short_cases[2][ShortRunMost+1];

function automatic logic [MaskedMost-1:0] short_pattern();
  logic [MaskedMost-1:0] member;
  int index;
  int group;
  if (random_range(0, 5) == 0) return '1;
  member = '0;
  index  = random_range(0, 1);
  while (index < MaskedMost) begin
    group = random_range(1, 2);
    for (int step = 0; step < group && index < MaskedMost; step++) begin
      member[index] = 1'b1;
      index++;
    end
    index += random_range(1, ShortRunMost);
  end
  return member;
endfunction

// Events outside the mask between the section of event index and the next one of the link,
// 0 if there is none
function automatic int short_gap_after(int link, int index);
  for (int next = index + 1; next < masked_events; next++) begin
    if (masked_mask[next][link]) return next - index - 1;
  end
  return 0;
endfunction

task automatic short_random_round();
  logic [MaskedMost-1:0] member;
  int run;
  int previous;
  int base;
  int spread;
  for (int index = 0; index < masked_events; index++) masked_mask[index] = '0;
  for (int link = 0; link < int'(NumLinks); link++) begin
    member = short_pattern();
    for (int index = 0; index < masked_events; index++) masked_mask[index][link] = member[index];
  end
  for (int index = 0; index < masked_events; index++)
    if (masked_mask[index] == '0) masked_mask[index][random_range(0, NumLinks-1)] = 1'b1;

  base   = random_range(0, 6);
  spread = random_range(0, 1) ? 0 : random_range(1, 8);
  for (int link = 0; link < int'(NumLinks); link++) begin
    masked_start[link] = base + random_range(0, spread);
    previous = -1;
    for (int index = 0; index < masked_events; index++) begin
      masked_length[link][index] = random_range(0, ShortLengthMost);
      if (!masked_mask[index][link]) continue;
      run = short_gap_after(link, index);
      if (run > 0 && random_range(0, 3) != 0) masked_length[link][index] = random_range(0, 1);
      if (previous >= 0 && index > previous + 1 && random_range(0, 1) != 0)
        masked_length[link][index] = random_range(0, 1);
      if (run > 0 && masked_length[link][index] <= 1)
        short_cases[masked_length[link][index]][run]++;
      previous = index;
    end
  end
endtask

task automatic test_copy_masked_short_random();
  int sections[NumLinks];
  longint counts[$];
  short_setup();
  masked_events = MaskedMost;
  masked_stray = '0;
  sections = '{default: 0};
  short_cases = '{default: 0};
  for (int round = 0; round < ShortRounds; round++) begin
    short_random_round();
    short_count_sections(sections);
    masked_round($sformatf("round %0d", round));
  end
  for (int payload = 0; payload <= 1; payload++) begin
    counts = {};
    for (int run = 1; run <= ShortRunMost; run++) counts.push_back(short_cases[payload][run]);
    $display("SHORT: sections of %0d words in front of a run of k events, k = 1 to %0d:%s",
             ShortSectionWords + payload, ShortRunMost, short_list(counts));
  end
  for (int run = 1; run <= ShortRunMost; run++) begin
    check(short_cases[0][run] + short_cases[1][run] > 0, $sformatf(
          "stimulus: no short section in front of a run of %0d events", run));
  end
  short_expect_clean(sections, ShortRounds * MaskedMost);
endtask

// DISPATCH
function automatic bit short_test(string name);
  return name inside {"top_copy_masked_short", "top_copy_masked_short_random"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_copy_masked_short": test_copy_masked_short();
    "top_copy_masked_short_random": test_copy_masked_short_random();
    default: ;
  endcase
  if (short_test(test_name)) finish_test();
end
