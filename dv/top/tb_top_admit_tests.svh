// Tests of L0 admission at the highest rate, with every link closing short sections
// and the builder reading back earlier events in the same cycles, included in the
// body of tb_top. The descriptor store keeps the trigger record of each slot, written
// when an L0 is taken, and a close record for each link, written when the link closes
// the event; the builder reads both back. None of this is seen at the ports, so the
// tests make the records differ from event to event and from message to message, and
// let the scoreboard compare every fragment with the reference model: event, bunch and
// orbit counters, class mask, cluster, trigger status, link mask and the length and
// flags of every link.
//
// One message is presented in each cycle at most, chosen one cycle ahead:
// - an L0 in every bunch (two cycles after the one before, now and then three, so
//   that both phases of bc_strobe are used) while the reference model has a slot and
//   the pages surely free at the latest returns, so that every L0 is taken;
// - otherwise the oldest due L1 decision or L2 decision, in turn.
// The L0 fields are drawn anew for each L0 (bunch counter, 32-bit orbit counter,
// 100-bit class mask, cluster), and every decision carries the counters of its L0
// but a class mask and cluster of its own, so that a trigger record taken from the
// message of the next cycle differs from the right one. The event counter skips now
// and then (trigger status bit 2), L1_WINDOW.MIN = 1 and L2_WINDOW.MIN = 4 bunches
// put some decisions outside their windows (bits 0 and 1), and REACTION_TIME = 1 with
// a slot reserve puts some L0s in the busy time (bit 3).
//
// The links have caps of 2 to 4 words (one page of claim each), so eight events fit
// the pages and some sections are truncated. Every L1-accepted event gets a section
// of 0 to 5 payload words on each link of its mask, from the cycle after the L1A on or
// right behind the link's previous section, often of one length on every link so that
// all of them close in one cycle. A few sections carry a code error, a bunch counter
// mismatch or an unexpected control word.

// SET-UP
localparam int unsigned AdmitOrbitLen = 300;
localparam int AdmitMaxLength = 5;
localparam int AdmitFlagPercent = 8;  // sections with one flag of their own
localparam int AdmitSameLengthPercent = 40;  // events with one length on every link
localparam int AdmitWatch = 48;  // cycles after a fragment in which its slot comes back

typedef enum int {
  AdmitRate,  // L1A while few events wait for the builder, else L1R at once
  AdmitReuse  // every event L1-accepted, one L0 for each slot that comes back
} admit_policy_e;

typedef struct {
  l0_fields_t fields;
  longint due;  // first cycle in which the decision may be presented
  int kind;
  link_mask_t mask;
} admit_decision_t;

admit_policy_e admit_policy;
admit_decision_t admit_l1[$];  // in L0 order
admit_decision_t admit_l2[$];  // in L1A order
bit admit_l2_turn;
bit admit_last_l2r;  // the last L2 decision planned is a reject
int admit_fated;  // L0s planned for an L1A
int admit_frags_base;  // fragments at the port before the traffic or the last run clear
link_mask_t admit_mask;  // LINK_EN for the L0s that are sent
int unsigned admit_claim;
int admit_target;  // L0s to send
int admit_accept_max;  // events L1-accepted and not yet done by the builder
int admit_l2r_percent;
bit admit_hold;  // no message at all
bit admit_l0_hold;  // no L0
bit admit_done;
bit admit_debug;  // +ADMIT_DEBUG lists the decision of every cycle
int admit_debug_frags;
longint admit_resume_at;  // cycle of the first L0 after a run clear, or 0
longint admit_resumed_at;  // cycle of the last L0 presented in cycle D
longint admit_last_l0;  // cycle in which the last L0 was presented
int admit_gap;  // cycles to the next L0
longint admit_l1a_at[$];  // cycles in which L1As were presented
bit admit_l0_at[longint];  // cycles in which L0s were presented

// COUNTS
int admit_sent;
int admit_two_cycles;  // L0s one bunch after the one before
int admit_l1a;
int admit_l1r;
int admit_l2a;
int admit_l2r;
int admit_resumed;  // L0s presented in cycle D of a run clear
int admit_close_cycles;  // cycles with link closes
int admit_full_closes;  // cycles in which every link closed a section
int admit_close_near_l0;  // cycles with closes up to three cycles after an L0
int admit_full_near_l0;
int admit_close_streaming;  // cycles with closes while a fragment is on the stream

// REUSE
// With RESERVE.SLOT = 1, busy is low only while two slots are free. Seven events are
// kept in flight and the eighth slot spare: once the builder acknowledges a readout in
// cycle n, busy is low in n + 2 and high again in n + 3 if an L0 is presented in
// n + 1, which takes the lowest free slot, the one just acknowledged. The test learns
// the cycles from a fragment's last word to the acknowledge from these dips and sends
// the next L0 for cycle n + 1; if busy shows the slot back before that L0, an L0 goes
// out at once in the cycle in which busy is low.
int admit_k;  // cycles from the last word of a fragment to its acknowledge, as learnt
longint admit_frag_end;  // cycle of the last word of the latest fragment, or -1
int admit_frags_seen;
longint admit_predict_at;  // cycle planned for the next L0, or -1
longint admit_ack;  // acknowledge seen before its L0 went out, or -1
bit admit_busy_before;  // busy of the cycle before the one decided
int admit_reuse_exact;  // L0s presented in the cycle after the acknowledge
int admit_reuse_next;  // in the second cycle after it
int admit_reuse_later;
int admit_reuse_early;  // L0s ahead of the acknowledge, into the spare slot
int admit_reuse_fill;  // events kept in flight

// HELPERS
function automatic int unsigned admit_claim_of(link_mask_t mask);
  int unsigned total;
  total = 0;
  for (int link = 0; link < int'(NumLinks); link++)
  if (mask[link]) total += claim_pages(tb_cap[link]);
  return total;
endfunction

function automatic l0_fields_t admit_l0_fields();
  l0_fields_t fields;
  if (random_range(0, 99) < 3) next_evt += evt_cnt_t'(random_range(1, 3));
  fields = new_l0();
  fields.bc = bc_cnt_t'(random_range(0, int'(tb_orbit_len) - 1));
  fields.orbit = random32();
  return fields;
endfunction

// A decision carries the counters of its L0 and a class mask and cluster of its own
function automatic l0_fields_t admit_other(l0_fields_t fields);
  fields.classes = {random32(), random32(), random32(), random32()};
  fields.cluster = cluster_t'(random_range(1, 8));
  return fields;
endfunction

function automatic section_opt_t admit_opt(bc_cnt_t bc, int length);
  section_opt_t opt;
  opt = plain(0);
  if (random_range(0, 99) >= AdmitFlagPercent) return opt;
  case (random_range(0, 3))
    0: begin
      if (length > 0) opt.code_err_at = random_range(0, length - 1);
      else opt.junk_between_ends = 1;
    end
    1: opt.bc_shift = int'(bc) + 3 < int'(tb_orbit_len) ? bc_cnt_t'(random_range(1, 3)) : 12'hFFF;
    2: begin
      if (length > 0) begin
        opt.unexp_at   = random_range(0, length - 1);
        opt.unexp_kind = 4'(random_range(3, 15));
      end else opt.junk_between_ends = 1;
    end
    default: opt.junk_between_ends = 1;
  endcase
  return opt;
endfunction

// Sections of an event whose L1A is presented in link cycle l1a, from the next cycle
// on or behind the link's previous section
task automatic admit_sections(l0_fields_t fields, link_mask_t mask, longint l1a);
  link_in_t words[$];
  longint start;
  longint first;
  int same;
  int length;
  same = random_range(0, 99) < AdmitSameLengthPercent ? random_range(0, AdmitMaxLength) : -1;
  start = l1a + 1;
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (!mask[link]) continue;
    length = same >= 0 ? same : random_range(0, AdmitMaxLength);
    words = {};
    build_section(words, fields.evt, aligned(fields.bc, link), length,
                  admit_opt(aligned(fields.bc, link), length));
    first = start > link_busy_until[link] ? start : link_busy_until[link];
    link_add(link, start, words);
    link_busy_until[link] = first + words.size();
  end
endtask

// A slot and the claim of an L0 presented in the next cycle are free at the latest
// returns, counting an L0 presented in this cycle that the model has not acted on
function automatic bit admit_room();
  int pending;
  pending = admit_last_l0 >= cycle ? 1 : 0;
  return u_model.late_free_slots - pending >= 1 &&
      u_model.late_available - pending * int'(admit_claim) >= int'(admit_claim);
endfunction

// Events L1-accepted or to be, and not yet read out or discarded at the port
function automatic int admit_accepted();
  int count;
  count = admit_fated - (u_sink.fragments_done - admit_frags_base) - admit_l2r;
  return count < 0 ? 0 : count;
endfunction

task automatic admit_present(longint at, int kind, l0_fields_t fields);
  u_trig.schedule(at, message(kind, fields));
endtask

// The L0 of the next cycle
task automatic admit_l0(longint next, longint at);
  admit_decision_t decision;
  decision.fields = admit_l0_fields();
  decision.mask = admit_mask;
  if (admit_policy == AdmitReuse ||
      (admit_accepted() < admit_accept_max && u_model.late_free_slots >= 3)) begin
    admit_fated++;
    decision.kind = TRIG_L1A;
    decision.due  = next + random_range(1, admit_policy == AdmitReuse ? 2 : 4);
  end else begin
    decision.kind = TRIG_L1R;
    decision.due  = next + 1;
  end
  admit_present(at, TRIG_L0, decision.fields);
  admit_l1.push_back(decision);
  if (next - admit_last_l0 == 2) admit_two_cycles++;
  admit_last_l0 = next;
  admit_l0_at[next] = 1;
  admit_sent++;
  admit_gap = random_range(0, 99) < 10 ? 3 : 2;
endtask

task automatic admit_decision(longint next, longint at);
  admit_decision_t decision;
  bit l1_due;
  bit l2_due;
  l1_due = admit_l1.size() > 0 && admit_l1[0].due <= next;
  l2_due = admit_l2.size() > 0 && admit_l2[0].due <= next;
  if (l1_due && (!l2_due || !admit_l2_turn)) begin
    decision = admit_l1.pop_front();
    admit_present(at, decision.kind, admit_other(decision.fields));
    admit_l2_turn = 1;
    if (decision.kind == TRIG_L1R) begin
      admit_l1r++;
      return;
    end
    admit_l1a++;
    admit_l1a_at.push_back(next);
    while (admit_l1a_at.size() > 0 && admit_l1a_at[0] < cycle) void'(admit_l1a_at.pop_front());
    admit_sections(decision.fields, decision.mask, at);
    decision.kind = !admit_last_l2r && random_range(0, 99) < admit_l2r_percent ? TRIG_L2R : TRIG_L2A;
    admit_last_l2r = decision.kind == TRIG_L2R;
    decision.due = next + random_range(1, 12);
    // a reject only once every section of the event has closed
    if (decision.kind == TRIG_L2R)
      for (int link = 0; link < int'(NumLinks); link++)
      if (decision.mask[link] && link_busy_until[link] + (cycle - u_trig.cycle) + 4 > decision.due)
        decision.due = link_busy_until[link] + (cycle - u_trig.cycle) + 4;
    admit_l2.push_back(decision);
  end else if (l2_due) begin
    decision = admit_l2.pop_front();
    admit_present(at, decision.kind, admit_other(decision.fields));
    admit_l2_turn = 0;
    if (decision.kind == TRIG_L2A) admit_l2a++;
    else admit_l2r++;
  end
endtask

// Whether the reuse policy sends an L0 in the next cycle. busy here is already the
// value of the next cycle.
function automatic bit admit_reuse_wants(longint next);
  if (admit_sent < admit_reuse_fill) return 1;
  if (admit_predict_at >= 0 && next >= admit_predict_at) return 1;
  // a slot came back before the planned cycle: busy low with no L0 in this cycle
  return !busy && admit_last_l0 < cycle;
endfunction

// Learns the acknowledge cycle from busy after the last word of a fragment
task automatic admit_reuse_watch(longint next);
  longint ack;
  if (u_sink.fragments_done > admit_frags_seen) begin
    admit_frags_seen = u_sink.fragments_done;
    admit_frag_end = cycle;
    admit_predict_at = cycle + admit_k + 1;
    admit_busy_before = busy;
    return;
  end
  if (admit_frag_end >= 0 && !busy && admit_busy_before) begin
    // busy low in cycle next = n + 2, so the acknowledge came in n
    ack = next - 2;
    if (ack >= admit_frag_end) begin
      admit_k = int'(ack - admit_frag_end);
      if (admit_last_l0 == ack + 1) admit_reuse_exact++;
      else begin
        admit_ack = ack;  // the L0 that busy now lets out is classified when it goes
        admit_predict_at = -1;
      end
      admit_frag_end = -1;
    end
  end
  admit_busy_before = busy;
  if (admit_frag_end >= 0 && cycle > admit_frag_end + AdmitWatch) begin
    // no dip: the planned L0 came before the acknowledge and took the spare slot
    admit_reuse_early++;
    if (admit_k < AdmitWatch) admit_k++;
    admit_frag_end = -1;
    admit_predict_at = -1;
  end
endtask

// One cycle: the message presented in the next one
task automatic admit_step();
  longint next;
  longint at;
  bit want;
  next = cycle + 1;
  at = u_trig.cycle + 1;
  if (admit_policy == AdmitReuse) admit_reuse_watch(next);
  if (admit_debug && u_sink.fragments_done > admit_debug_frags) begin
    logic [31:0] words[$];
    admit_debug_frags = u_sink.fragments_done;
    words = u_sink.fragments[admit_debug_frags-1];
    $display("ADMIT-DEBUG cycle %0d (model %0d): fragment %0d of evt %06h ends, %0d words",
             cycle, u_model.cycle, admit_debug_frags - 1, words[1][23:0], words.size());
  end
  if (admit_hold || (admit_resume_at > 0 && next < admit_resume_at)) return;
  if (admit_resume_at == next) begin
    admit_resume_at = 0;
    check(admit_room(), "stimulus: no room for the L0 in cycle D of the run clear");
    admit_resumed++;
    admit_resumed_at = next;
    admit_l0(next, at);
    return;
  end
  want = admit_sent < admit_target && !admit_l0_hold && next - admit_last_l0 >= admit_gap &&
      admit_l1.size() <= 2;
  if (admit_policy == AdmitReuse) want = want && admit_reuse_wants(next);
  if (admit_debug)
    $display("ADMIT-DEBUG cycle %0d: want %b room %b (late slots %0d pages %0d, claim %0d) l1 queue %0d l2 queue %0d hold %b/%b gap %0d accepted %0d",
             cycle, want, admit_room(), u_model.late_free_slots, u_model.late_available, admit_claim,
             admit_l1.size(), admit_l2.size(), admit_hold, admit_l0_hold, next - admit_last_l0, admit_accepted());
  if (want && admit_room()) begin
    if (admit_policy == AdmitReuse && admit_sent >= admit_reuse_fill) begin
      admit_predict_at = -1;
      if (admit_ack >= 0) begin
        if (next == admit_ack + 2) admit_reuse_next++;
        else admit_reuse_later++;
        admit_ack = -1;
      end
    end
    admit_l0(next, at);
    return;
  end
  admit_decision(next, at);
endtask

task automatic admit_run();
  while (!(admit_sent >= admit_target && admit_l1.size() == 0 && admit_l2.size() == 0 &&
           admit_resume_at == 0)) begin
    @(posedge clk);
    #1;
    admit_step();
  end
  admit_done = 1;
endtask

// Link closes of the model in each cycle, near the L0s and the stream
task automatic admit_monitor();
  int seen_count[NumLinks];
  int total;
  int now_count;
  bit near;
  for (int link = 0; link < int'(NumLinks); link++) seen_count[link] = 0;
  while (!admit_done) begin
    @(posedge clk);
    #2;
    total = 0;
    for (int link = 0; link < int'(NumLinks); link++) begin
      now_count = u_model.link_count[link][LINK_EV_SECTION];
      if (now_count > seen_count[link]) total += now_count - seen_count[link];
      seen_count[link] = now_count;
    end
    if (total == 0) continue;
    near = 0;
    for (longint back = 0; back <= 3; back++) if (admit_l0_at.exists(cycle - back)) near = 1;
    admit_close_cycles++;
    if (total >= int'(NumLinks)) admit_full_closes++;
    if (near) admit_close_near_l0++;
    if (near && total >= int'(NumLinks)) admit_full_near_l0++;
    if (u_sink.in_fragment || rdo_valid) admit_close_streaming++;
  end
endtask

task automatic admit_set_mask(link_mask_t mask);
  admit_l0_hold = 1;
  repeat (3) @(posedge clk);
  apb_write(RegLinkEn, 32'(mask));
  repeat (3) @(posedge clk);
  admit_mask  = mask;
  admit_claim = admit_claim_of(mask);
  admit_l0_hold = 0;
endtask

function automatic link_mask_t admit_random_mask();
  link_mask_t mask;
  if (random_range(0, 1) == 0) return '1;
  do mask = link_mask_t'(random32()); while ($countones(mask) < 4);
  return mask;
endfunction

task automatic admit_setup(int unsigned slot_reserve, admit_policy_e policy, int target);
  int unsigned offset;
  boot();
  tb_orbit_len = AdmitOrbitLen;
  apb_write(RegOrbitLen, AdmitOrbitLen);
  for (int link = 0; link < int'(NumLinks); link++) begin
    set_cap(link, 2 + link % 3);
    offset = random_range(0, int'(AdmitOrbitLen) - 1);
    apb_write(RegBcOffset + 16'(4 * link), offset);
    tb_bc_offset[link] = offset;
  end
  apb_write(RegL1Window, {16'(DefaultL1Max), 16'd1});
  apb_write(RegL2Window, {16'(DefaultL2Max), 16'd4});
  apb_write(RegReactionTime, 1);
  set_reserve(slot_reserve, 0);
  start_run();
  admit_policy = policy;
  admit_l1.delete();
  admit_l2.delete();
  admit_l2_turn = 0;
  admit_last_l2r = 0;
  admit_fated = 0;
  admit_frags_base = u_sink.fragments_done;
  admit_mask = '1;
  admit_claim = admit_claim_of(admit_mask);
  admit_target = target;
  admit_accept_max = 5;
  admit_l2r_percent = 15;
  admit_hold = 0;
  admit_l0_hold = 0;
  admit_done = 0;
  admit_debug = $test$plusargs("ADMIT_DEBUG");
  admit_resume_at = 0;
  admit_last_l0 = -100;
  admit_gap = 2;
  admit_sent = 0;
  admit_two_cycles = 0;
  admit_l1a = 0;
  admit_l1r = 0;
  admit_l2a = 0;
  admit_l2r = 0;
  admit_resumed = 0;
  admit_close_cycles = 0;
  admit_full_closes = 0;
  admit_close_near_l0 = 0;
  admit_full_near_l0 = 0;
  admit_close_streaming = 0;
  admit_k = 2;
  admit_frag_end = -1;
  admit_frags_seen = u_sink.fragments_done;
  admit_predict_at = -1;
  admit_ack = -1;
  admit_busy_before = 1;
  admit_reuse_exact = 0;
  admit_reuse_next = 0;
  admit_reuse_later = 0;
  admit_reuse_early = 0;
  admit_reuse_fill = 7;
endtask

task automatic admit_report(string what);
  if (admit_debug)
    foreach (u_sink.fragment_start[index])
      $display("ADMIT-DEBUG fragment %0d evt %06h: cycles %0d to %0d, %0d words", index,
               u_sink.fragments[index][1][23:0], u_sink.fragment_start[index],
               u_sink.fragment_end[index], u_sink.fragment_words[index]);
  $display(
      "ADMIT %s: %0d L0s, %0d one bunch after the one before; L1A %0d, L1R %0d, L2A %0d, L2R %0d; %0d fragments, %0d cut",
      what, admit_sent, admit_two_cycles, admit_l1a, admit_l1r, admit_l2a, admit_l2r,
      u_scoreboard.compared, u_scoreboard.aborted);
  $display(
      "ADMIT %s: cycles with closes %0d, every link %0d, up to three cycles after an L0 %0d (every link %0d), with a fragment on the stream %0d",
      what, admit_close_cycles, admit_full_closes, admit_close_near_l0, admit_full_near_l0,
      admit_close_streaming);
endtask

// Every L0 taken and decidable, the planned fragments read and the traffic as planned
task automatic admit_expect(int fragments);
  check(u_model.l0_refused == 0, $sformatf("stimulus: %0d L0s refused", u_model.l0_refused));
  check(u_model.l0_taken == admit_sent, $sformatf(
        "stimulus: the model took %0d L0s of %0d", u_model.l0_taken, admit_sent));
  if (fragments >= 0)
    check(u_scoreboard.compared == fragments, $sformatf(
          "%0d fragments, expected %0d", u_scoreboard.compared, fragments));
  check(u_model.ahead_undecided == 0, "stimulus: a header ahead by one");
  check(u_model.viol_count[VIOL_L1_TIMEOUT] == 0 && u_model.viol_count[VIOL_L2_TIMEOUT] == 0,
        "stimulus: an event timed out");
  check(u_model.viol_count[VIOL_EVT_SEQUENCE] > 0 && u_model.viol_count[VIOL_L1_WINDOW] > 0 &&
            u_model.viol_count[VIOL_L2_WINDOW] > 0 && u_model.viol_count[VIOL_L0_BUSY] > 0,
        $sformatf(
        "stimulus: trigger status bits not all used (EVT_SEQUENCE %0d, L1_WINDOW %0d, L2_WINDOW %0d, L0_BUSY %0d)",
        u_model.viol_count[VIOL_EVT_SEQUENCE], u_model.viol_count[VIOL_L1_WINDOW],
        u_model.viol_count[VIOL_L2_WINDOW], u_model.viol_count[VIOL_L0_BUSY]));
endtask

// HIGHEST L0 RATE
// L0s in every bunch that a slot allows. An event is L1-accepted while fewer than
// five events wait for the builder, else L1-rejected in the next cycle, which frees
// its slot for the L0 of the next bunch; 15% of the accepted events are L2-rejected.
// LINK_EN changes now and then between all links and a mask of four or more.
task automatic test_admit_rate(bit backpressure);
  int events;
  if (!$value$plusargs("EVENTS=%d", events)) events = 10000;
  admit_setup(2, AdmitRate, events);
  if (backpressure) daq_backpressure(60, 3, 40);
  else daq_always_ready();
  fork
    admit_run();
    admit_monitor();
    begin
      while (!admit_done) begin
        repeat (random_range(400, 1200)) @(posedge clk);
        if (!admit_done) admit_set_mask(admit_random_mask());
      end
    end
  join
  drain();
  admit_report(backpressure ? "rate, DAQ with backpressure" : "rate, DAQ always ready");
  admit_expect(admit_l2a);
  check(admit_two_cycles * 10 >= admit_sent * 6, $sformatf(
        "stimulus: %0d of %0d L0s one bunch after the one before", admit_two_cycles, admit_sent));
  check(admit_full_near_l0 >= 10 && admit_close_streaming >= 200, $sformatf(
        "stimulus: %0d cycles in which every link closed next to an L0, %0d cycles with closes and a fragment on the stream",
        admit_full_near_l0, admit_close_streaming));
  check_counters();
endtask

// SLOT REUSE
// Seven events in flight, every one L1-accepted and read out (10% discarded), and an
// L0 for each slot that the builder acknowledges, planned for the cycle after the
// acknowledge. The first half runs with the DAQ always ready, the second with
// backpressure.
task automatic test_admit_reuse();
  int events;
  if (!$value$plusargs("EVENTS=%d", events)) events = 300;
  admit_setup(1, AdmitReuse, events);
  admit_l2r_percent = 10;
  daq_always_ready();
  fork
    admit_run();
    admit_monitor();
    begin
      while (!admit_done && admit_sent < events / 2) @(posedge clk);
      daq_backpressure(70, 2, 30);
    end
  join
  drain();
  admit_report("reuse");
  $display(
      "ADMIT reuse: L0s in the first cycle after the acknowledge %0d, in the second %0d, later %0d, before it %0d; last acknowledge %0d cycles after the last word",
      admit_reuse_exact, admit_reuse_next, admit_reuse_later, admit_reuse_early, admit_k);
  admit_expect(admit_l2a);
  check(admit_reuse_exact + admit_reuse_next >= 5, $sformatf(
        "stimulus: %0d L0s in the first two cycles after the acknowledge of a slot",
        admit_reuse_exact + admit_reuse_next));
  check_counters();
endtask

// BUILDER RESETS AND RUN CLEARS
// The traffic of the rate test, with a builder reset while a fragment is on the
// stream, a run clear, a second builder reset and a second run clear. L0s go on in
// every bunch through each builder reset. Messages stop three cycles before the run
// clear write, and the first L0 of the new run is presented in cycle D, the first in
// which the block takes messages again, with a jump of the event counter.
task automatic admit_builder_reset();
  int waited;
  waited = 0;
  while (!(u_sink.in_fragment && u_sink.current.size() >= 4) && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(u_sink.in_fragment, "stimulus: no fragment on the stream at the builder reset");
  apb_write(RegCmd, 32'h1 << CmdBuilderReset);
  wait_recovery_idle("builder reset");
  u_model.recovery_over();
  if (admit_debug)
    repeat (20) begin
      logic [31:0] value;
      apb_read(RegStatus, value);
      $display("ADMIT-DEBUG model cycle %0d: STATUS %08h causes %05b, busy %b", u_model.read_cycle, value, value[8:4], busy);
      apb_read(RegSlots, value);
      $display("ADMIT-DEBUG model cycle %0d: SLOTS %0d, model slots %0d to %0d", u_model.read_cycle, value[3:0], u_model.late_free_slots, u_model.early_free_slots);
    end
endtask

task automatic admit_run_clear();
  int clears;
  longint d_cycle;
  admit_hold = 1;
  repeat (3) @(posedge clk);
  clears = u_model.run_clears;
  apb_write(RegCmd, 32'h1 << CmdBitRunClear);
  @(posedge clk);
  #1;
  check(u_model.run_clears == clears + 1, "stimulus: the run clear was not taken");
  d_cycle = u_model.request_end_high + (cycle - u_model.cycle);
  stimulus_flush();
  admit_l1.delete();
  admit_l2.delete();
  admit_l1a_at.delete();
  admit_fated = admit_l2r;  // the count starts again at zero
  admit_frags_base = u_sink.fragments_done + (u_sink.in_fragment ? 1 : 0);
  admit_last_l2r = 0;
  next_evt += evt_cnt_t'(random_range(5, 50));
  admit_resume_at = d_cycle;
  admit_hold = 0;
  while (cycle < d_cycle + 2) @(posedge clk);
  check(admit_resumed_at == d_cycle, $sformatf(
        "stimulus: the first L0 after the run clear in cycle %0d, D is %0d", admit_resumed_at, d_cycle
        ));
  busy_cycles = 0;
endtask

task automatic test_admit_recovery(bit backpressure);
  int events;
  int fragments;
  if (!$value$plusargs("EVENTS=%d", events)) events = 12000;
  admit_setup(2, AdmitRate, events);
  if (backpressure) daq_backpressure(60, 3, 40);
  else daq_always_ready();
  fork
    admit_run();
    admit_monitor();
    begin
      for (int round = 0; round < 4; round++) begin
        while (!admit_done && admit_sent < (round + 1) * events / 5) @(posedge clk);
        if (admit_done) break;
        if (round == 1) admit_set_mask(admit_random_mask());
        if (round % 2 == 0) admit_builder_reset();
        else admit_run_clear();
      end
    end
  join
  drain();
  admit_report(backpressure ? "recovery, DAQ with backpressure" : "recovery, DAQ always ready");
  admit_expect(-1);
  check(admit_resumed == 2, $sformatf("stimulus: %0d L0s in cycle D of a run clear, planned 2",
                                      admit_resumed));
  check(u_model.builder_resets >= 2, "stimulus: fewer than two builder resets");
  fragments = u_scoreboard.compared;
  check(fragments >= 100, $sformatf("stimulus: only %0d fragments", fragments));
  check(u_model.viol_count[VIOL_EVT_SEQUENCE] > 0, "stimulus: no event counter jump");
  check_counters();
endtask

// DISPATCH
function automatic bit admit_test(string name);
  return name inside {"top_admit_rate", "top_admit_rate_bp", "top_admit_reuse",
                      "top_admit_recovery", "top_admit_recovery_bp"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_admit_rate": test_admit_rate(0);
    "top_admit_rate_bp": test_admit_rate(1);
    "top_admit_reuse": test_admit_reuse();
    "top_admit_recovery": test_admit_recovery(0);
    "top_admit_recovery_bp": test_admit_recovery(1);
    default: ;
  endcase
  if (admit_test(test_name)) finish_test();
end
