// Header checks and played sections at the edges that the specification leaves open or
// that a lane meets, included in the body of tb_top.

// CYCLES SEEN AT THE PORTS
// Model cycles of the trigger messages, of the first HEADER of each link at its port
// and on the model's lane, and of the access phases of INJ_CTRL writes. An APB access
// is taken at the rising edge that closes its cycle, which is u_trig.cycle plus the
// offset of probe_align there.
longint open_message_at[string];
longint open_port_header_at[NumLinks];
longint open_lane_header_at[NumLinks];
longint open_inject_at[$];
longint open_offset;

initial begin
  while (!test_started) @(test_start);
  if (open_test(test_name)) begin
    for (int link = 0; link < int'(NumLinks); link++) begin
      open_port_header_at[link] = -1;
      open_lane_header_at[link] = -1;
    end
    forever begin
      @(posedge clk);
      if (rst_n && apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready &&
          apb_req.paddr >= RegInjCtrl && apb_req.paddr < RegInjCtrl + 16'(4 * NumLinks))
        open_inject_at.push_back(u_trig.cycle + open_offset);
      #1;
      if (rst_n && trig_valid)
        open_message_at[probe_key(trig_msg.kind, trig_msg.evt)] = u_model.cycle;
      for (int link = 0; link < int'(NumLinks); link++) begin
        if (open_port_header_at[link] < 0 && open_header_word(link_in[link]))
          open_port_header_at[link] = u_model.cycle;
        if (open_lane_header_at[link] < 0 && u_ref_inject.playing[link] &&
            open_header_word(u_ref_inject.lane_out[link]))
          open_lane_header_at[link] = u_model.cycle;
      end
    end
  end
end

function automatic bit open_header_word(link_in_t word);
  return word.valid && word.ctrl && word.data[15:12] == CTRL_HEADER;
endfunction

task automatic open_expect_message(int kind, evt_cnt_t evt, longint at, string what);
  string key;
  key = probe_key(kind, evt);
  check(open_message_at.exists(key) && open_message_at[key] == at, $sformatf(
        "stimulus: %s presented in cycle %0d, planned for %0d", what,
        open_message_at.exists(key) ? open_message_at[key] : -1, at));
endtask

// Writes with their access phases in first_access and every two cycles after it
task automatic open_write_chain(longint first_access, logic [15:0] addrs[$],
                                logic [31:0] values[$]);
  logic [31:0] unused;
  int ticket;
  int first;
  probe_until(first_access - 2, "timed writes");
  check(u_apb.queue.size() == 0 && u_apb.completed == u_apb.issued,
        "stimulus: APB master busy before timed writes");
  first = open_inject_at.size();
  foreach (addrs[index]) begin
    ticket = u_apb.enqueue(1, addrs[index], values[index], 4'hF,
                           u_model.write_refused(addrs[index], values[index], 4'hF, 2), 0,
                           index > 0);
  end
  u_apb.wait_for(ticket, unused);
  foreach (addrs[index]) begin
    check(open_inject_at.size() > first + index && open_inject_at[first+index] ==
              first_access + 2 * index, $sformatf(
          "stimulus: write %0d of %03h in cycle %0d, planned for %0d", index, addrs[index],
          open_inject_at.size() > first + index ? open_inject_at[first+index] : -1,
          first_access + 2 * index));
  end
endtask

// HEADER AHEAD BY ONE INTO AN EVENT OUTSIDE THE MASK, ENDED BEFORE ITS COPY
// Events E0, E1 and E2 are L1-accepted, E1 with links 0 to 4 outside its mask. Those
// links skip E0 and send the HEADER and header words of E1, whose check in c finds it
// ahead by one into an event that they close without a section. The link fetches the
// copy of E1 from c. It serves the words presented from c + 9 on, and on an idle copy
// bus from c + 2, so a word presented in c or c + 1 always ends the wait before it.
// The HEADER of E2 follows in c + gap, then its section with ten payload words:
// - gap 0 and 1 (links 0 and 1): the header of E1 is given up as stray and E0 stays
//   expected. The header of E2 is stray too, since it is neither E0 nor the event
//   after it, so E0 and E2 close MISSING at their link deadlines.
// - gap 2, 4 and 8 (links 2 to 4): the copy may or may not be there first. Ahead by
//   one, E0 closes MISSING and the section of E2 opens.
// The model takes every one as ahead by one. Once the links are quiet and before the
// deadlines, the test reads their stray counts and the model keeps that outcome or
// switches to the stray one. The other links send all three sections, and the L2As go
// out after the deadlines.
localparam int MaskedAheadLinks = 5;
localparam int MaskedAheadGaps[MaskedAheadLinks] = '{0, 1, 2, 4, 8};
localparam int MaskedAheadGivenUpGaps = 2;  // gaps below this are given up in every case
localparam int MaskedAheadPayload = 10;
localparam int unsigned MaskedAheadTimeout = 150;  // bunches
localparam int MaskedAheadRounds = 3;

task automatic masked_ahead_round(int round, ref int given_up);
  l0_fields_t fields[3];
  int ids[3];
  int outcomes[MaskedAheadLinks];
  link_in_t words[$];
  logic [31:0] value;
  longint offset;
  longint start;
  longint last;
  int outcome;
  string name;
  for (int index = 0; index < 3; index++) begin
    apb_write(RegLinkEn, index == 1 ? 32'hFFF & ~((32'h1 << MaskedAheadLinks) - 1) : 32'hFFF);
    fields[index] = new_l0();
    trig_at(now() + 2, TRIG_L0, fields[index]);
    repeat (8) @(posedge clk);
  end
  apb_write(RegLinkEn, 32'hFFF);
  probe_align(offset);
  start = u_model.cycle + 10;
  for (int index = 0; index < 3; index++) begin
    trig_at(start + 2 * index - offset, TRIG_L1A, fields[index]);
    trig_at(start + 2 * MaskedAheadTimeout + 200 + 2 * index - offset, TRIG_L2A, fields[index]);
  end
  last = start;
  for (int link = 0; link < int'(NumLinks); link++) begin
    words = {};
    if (link < MaskedAheadLinks) begin
      ahead_header(words, fields[1], link);
      repeat (MaskedAheadGaps[link]) words.push_back('0);
      build_section(words, fields[2].evt, aligned(fields[2].bc, link), MaskedAheadPayload,
                    plain(0));
    end else begin
      for (int index = 0; index < 3; index++)
        build_section(words, fields[index].evt, aligned(fields[index].bc, link),
                      MaskedAheadPayload, plain(0));
    end
    link_add(link, start + 40 - offset, words);
    if (start + 40 + words.size() > last) last = start + 40 + words.size();
  end
  probe_until(start + 10, "masked ahead round");
  for (int index = 0; index < 3; index++) begin
    ids[index] = probe_event_id(fields[index].evt);
    check(ids[index] >= 0 && u_model.events[ids[index]].mask == (index == 1 ? 12'hFE0 : 12'hFFF),
          $sformatf("stimulus: round %0d, event E%0d is not taken with its mask", round, index));
  end

  // each open header decided by the design's stray count
  probe_until(last + 30, "masked ahead round");
  check(last + 30 < start + 2 * MaskedAheadTimeout, "stimulus: the links end after the deadline");
  for (int link = 0; link < MaskedAheadLinks; link++) begin
    name = $sformatf("round %0d, link %0d with gap %0d", round, link, MaskedAheadGaps[link]);
    outcomes[link] = -1;
    check(u_model.ahead[link].pending && u_model.ahead[link].fetch, $sformatf(
          "stimulus: %s, the header of E1 is not left open", name));
    if (!u_model.ahead[link].pending) continue;
    apb_read(RegLinkErr + 16'(32 * link + 4 * LINK_EV_STRAY), value);
    u_model.ahead_resolve(link, longint'(value), outcome);
    check(outcome inside {0, 1}, $sformatf(
          "%s: stray count %0d fits neither outcome, model %0d", name, value,
          u_model.stray_total(link)));
    if (MaskedAheadGaps[link] < MaskedAheadGivenUpGaps)
      check(outcome == 1, $sformatf(
            "%s: the header of E1 is taken as ahead by one before its copy can be there", name));
    outcomes[link] = outcome;
    if (outcome == 1) given_up++;
    $display("AHEAD: %s: %s", name, outcome == 1 ? "given up" : "ahead by one");
  end

  // the closes once the deadlines have passed
  probe_until(start + 2 * MaskedAheadTimeout + 100, "masked ahead round");
  for (int link = 0; link < MaskedAheadLinks; link++) begin
    name = $sformatf("round %0d, link %0d", round, link);
    check_expect_close(ids[0], link, 0, 8'(1 << FLAG_MISSING), name);
    if (outcomes[link] == 1) check_expect_close(ids[2], link, 0, 8'(1 << FLAG_MISSING), name);
    else check_expect_close(ids[2], link, MaskedAheadPayload, 8'h00, name);
  end
  drain();
endtask

task automatic test_ahead_masked_given_up();
  int given_up;
  boot();
  apb_write(RegLinkTimeout, MaskedAheadTimeout);
  start_run();
  given_up = 0;
  for (int round = 0; round < MaskedAheadRounds; round++) masked_ahead_round(round, given_up);
  $display("AHEAD: %0d open headers ahead by one into an event without a section, %0d given up",
           u_model.ahead_fetch_undecided, given_up);
  check(u_model.ahead_fetch_undecided == MaskedAheadLinks * MaskedAheadRounds, $sformatf(
        "stimulus: %0d open headers, planned %0d", u_model.ahead_fetch_undecided,
        MaskedAheadLinks * MaskedAheadRounds));
  check(u_model.ahead_resolved == u_model.ahead_undecided, $sformatf(
        "%0d open headers ahead by one left unresolved",
        u_model.ahead_undecided - u_model.ahead_resolved));
  check(u_model.ahead_given_up == given_up, "model check: given-up headers miscounted");
  check(u_scoreboard.compared == 3 * MaskedAheadRounds, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, 3 * MaskedAheadRounds));
  check_counters();
endtask

// SELF-TEST SET WHILE A SECTION OF THE EXPECTED EVENT IS OPEN
// Every link sends its section of event 1, HEADER in 12926 and payload words back to
// back from 12929. SELF_TEST of links 0, 1, 7, 9 and 11 is written with access phases
// from 12954, two cycles apart, and cleared from 13023 on. A lane replaces its link
// input in the cycle after the access phase and samples INJ_CTRL there, so it sends the
// HEADER of event 1, which is still the link's expected event, one cycle later. That
// HEADER closes the open section with NO_END and the payload words of the link up to
// the access phase, and the played header is stray, since no other event is expected.
// The played section runs to its END pair after SELF_TEST is cleared.
localparam longint OpenSectionL0 = 12921;
localparam longint OpenSectionL1a = 12924;
localparam longint OpenSectionHeader = 12926;
localparam longint OpenSectionPayload = 12929;
localparam longint OpenSectionSet = 12954;  // first access phase setting SELF_TEST
localparam longint OpenSectionClear = 13023;  // first access phase clearing it
localparam longint OpenSectionL2a = 13300;
localparam int OpenSectionLanes = 5;
localparam int OpenSectionLane[OpenSectionLanes] = '{0, 1, 7, 9, 11};
localparam logic [31:0] OpenSectionControl = 32'h0000_8A21;  // SELF_TEST, IDLE 2, LENGTH 0x8A
localparam int OpenSectionLink0Payload = 196;

task automatic test_inject_open_section();
  l0_fields_t fields;
  link_in_t words[$];
  logic [15:0] addrs[$];
  logic [31:0] values[$];
  logic [31:0] unused;
  int lengths[NumLinks];
  int lane_of[NumLinks];
  int ticket;
  int id;
  longint access;
  // every pattern word while the free list fills, the writes chained to fit before
  // the L0
  reset_block();
  repeat (2) @(posedge clk);
  probe_align(open_offset);
  for (int link = 0; link < int'(NumLinks); link++) begin
    for (int index = 0; index < 256; index++) begin
      ticket = u_apb.enqueue(1, RegPattern + 16'(16'h0400 * link + 4 * index), random32(), 4'hF,
                             0, 0, link > 0 || index > 0);
    end
  end
  u_apb.wait_for(ticket, unused);
  wait_fill();
  apb_write(RegLinkTimeout, 2000);
  apb_write(RegL1Timeout, 4000);
  apb_write(RegL2Timeout, 8000);
  apb_write(RegL1Window, 32'hFFFF_0000);
  apb_write(RegL2Window, 32'hFFFF_0000);
  set_all_caps(300);
  for (int link = 0; link < int'(NumLinks); link++) inject_control(link, 0, 0);
  start_run();
  $display("OPEN: configured and running in cycle %0d", u_model.cycle);

  // event 1 and every link's section of it
  probe_until(OpenSectionL0 - 6, "L0");
  fields = new_l0();
  trig_at(OpenSectionL0 - open_offset, TRIG_L0, fields);
  trig_at(OpenSectionL1a - open_offset, TRIG_L1A, fields);
  trig_at(OpenSectionL2a - open_offset, TRIG_L2A, fields);
  for (int link = 0; link < int'(NumLinks); link++) begin
    lengths[link] = link == 0 ? OpenSectionLink0Payload : random_range(100, 199);
    lane_of[link] = -1;
    words = {};
    build_section(words, fields.evt, aligned(fields.bc, link), lengths[link], plain(0));
    link_add(link, OpenSectionHeader - open_offset, words);
  end
  addrs = {};
  values = {};
  for (int lane = 0; lane < OpenSectionLanes; lane++) begin
    lane_of[OpenSectionLane[lane]] = lane;
    addrs.push_back(RegInjCtrl + 16'(4 * OpenSectionLane[lane]));
    values.push_back(OpenSectionControl);
  end
  open_write_chain(OpenSectionSet, addrs, values);
  foreach (values[index]) values[index] = 32'h0;
  open_write_chain(OpenSectionClear, addrs, values);
  probe_until(OpenSectionL2a - 10, "L2A");
  id = probe_event_id(fields.evt);
  open_expect_message(TRIG_L0, fields.evt, OpenSectionL0, "L0");
  open_expect_message(TRIG_L1A, fields.evt, OpenSectionL1a, "L1A");

  // the closes of event 1 in the model, from the specification
  for (int link = 0; link < int'(NumLinks); link++) begin
    check(open_port_header_at[link] == OpenSectionHeader, $sformatf(
          "stimulus: HEADER of link %0d in cycle %0d, planned for %0d", link,
          open_port_header_at[link], OpenSectionHeader));
    if (id < 0) continue;
    if (lane_of[link] >= 0) begin
      access = OpenSectionSet + 2 * lane_of[link];
      check(open_lane_header_at[link] == access + 2, $sformatf(
            "model check: lane %0d sends its HEADER in cycle %0d, expected %0d", link,
            open_lane_header_at[link], access + 2));
      check(u_ref_inject.sections_played[link] == 1, $sformatf(
            "model check: lane %0d played %0d sections, expected 1", link,
            u_ref_inject.sections_played[link]));
      check_expect_close(id, link, int'(access - OpenSectionPayload + 1), 8'(1 << FLAG_NO_END),
                         "SELF_TEST over an open section");
    end else begin
      check(open_lane_header_at[link] < 0 && u_ref_inject.sections_played[link] == 0, $sformatf(
            "model check: lane %0d played a section", link));
      check_expect_close(id, link, lengths[link], 8'h00, "SELF_TEST over an open section");
    end
  end
  check(id >= 0, "stimulus: event 1 not in the model");
  check(u_ref_inject.unwritten_plays == 0, "stimulus: a lane played an unwritten pattern word");
  drain();
  check(u_scoreboard.compared == 1, $sformatf("%0d fragments, expected 1", u_scoreboard.compared));
  check_counters();
endtask

// DISPATCH
function automatic bit open_test(string name);
  return name inside {"top_ahead_masked_given_up", "top_inject_open_section"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_ahead_masked_given_up": test_ahead_masked_given_up();
    "top_inject_open_section": test_inject_open_section();
    default: ;
  endcase
  if (open_test(test_name)) finish_test();
end
