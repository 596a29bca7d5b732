// Header checks that wait for the closes in front of their event, included in the
// body of tb_top.

// ROUNDS OF EIGHT EVENTS
// Events 0 to 6 are accepted in seven consecutive cycles from a cycle p, and link 5
// sends nothing for them, so they close MISSING on their link deadlines. With d the
// first deadline cycle of event 0 and no strobe in p, the others reach their deadlines
// in d, d + 2, d + 2, d + 4, d + 4 and d + 6, so the seven close back to back in d + 1 to
// d + 7 and a check that waits for them opens in d + 8. With a strobe in p they reach
// them in d + 2, d + 2, d + 4, d + 4, d + 6 and d + 6 and close in d + 1 and d + 3 to
// d + 8, and the check opens in d + 9. Event 7 is accepted 40 cycles after p and sends
// its header on link 5. Link 0 sends a short section for every event well before the
// deadlines, and every slot is taken.
localparam int CheckLink = 5;
localparam link_mask_t CheckMask = 12'h021;
localparam int unsigned CheckTimeout = 100;  // bunches
localparam int CheckEvents = 8;
localparam int CheckOwn = 7;  // event whose header waits
localparam longint CheckOwnL1a = 40;  // cycles after p
localparam int unsigned CheckSettle = 48 + 64 + 20 * 12 + 32;

// outcome of the waiting check in the model
localparam int CheckOpened = 0;
localparam int CheckGivenUp = 1;
localparam int CheckStrayAtOnce = 2;

typedef struct {
  int outcome;
  int stray;  // stray words of link 5 in the round
  int length;  // stored words of the waiting header's event on link 5
  logic [7:0] flags;
  longint close_after;  // its close cycle less d, -1 unchecked
} check_expect_t;

link_in_t check_body[$];

function automatic link_in_t check_payload();
  return data_word(16'(random32()));
endfunction

task automatic body_add(string pattern);
  foreach (pattern[index]) begin
    case (pattern[index])
      "P": check_body.push_back(check_payload());
      "U": check_body.push_back(control(16'h5000));
      "E": check_body.push_back(control(EndWord));
      "I": check_body.push_back('0);
      default: fail($sformatf("stimulus: body letter %s", pattern[index]));
    endcase
  end
endtask

// HEADER, the two header words and the body, the second header word in cycle second
task automatic check_section(l0_fields_t fields, longint second, longint offset);
  link_in_t words[$];
  words.push_back(control({4'h1, 4'h0, fields.evt[23:16]}));
  words.push_back(data_word(fields.evt[15:0]));
  words.push_back(data_word({4'h0, aligned(fields.bc, CheckLink)}));
  foreach (check_body[index]) words.push_back(check_body[index]);
  link_add(CheckLink, second - 2 - offset, words);
endtask

// Strobe of a model cycle, from the strobe just after the rising edge of cycle now
function automatic bit check_strobe(longint at);
  return bc_strobe ^ ((at - u_model.cycle) % 2 != 0);
endfunction

task automatic check_expect_event(int id, check_expect_t expect_value, longint check_first,
                                  string name);
  int key;
  key = id * NumLinks + CheckLink;
  check(u_model.close_cycle_of.exists(key), $sformatf(
        "model check: %s, link %0d has not closed the event", name, CheckLink));
  if (!u_model.close_cycle_of.exists(key)) return;
  check(
      u_model.close_length_of[key] == expect_value.length &&
            u_model.close_flags_of[key] == expect_value.flags,
      $sformatf(
      "model check: %s, link %0d closes %0d words with flags %02h, expected %0d words with %02h",
      name,
      CheckLink,
      u_model.close_length_of[key],
      u_model.close_flags_of[key],
      expect_value.length,
      expect_value.flags
      ));
  if (expect_value.close_after >= 0)
    check(u_model.close_cycle_of[id*NumLinks+CheckLink] == check_first + expect_value.close_after,
          $sformatf(
          "model check: %s, the section closes in cycle %0d, expected %0d",
          name,
          u_model.close_cycle_of[id*NumLinks+CheckLink],
          check_first + expect_value.close_after
          ));
endtask

task automatic check_outcome(int opened, int given_up, int outcome, string name);
  case (outcome)
    CheckOpened:
    check(opened == 1 && given_up == 0, $sformatf(
          "model check: %s, %0d checks opened and %0d given up, expected one opened",
          name,
          opened,
          given_up
          ));
    CheckGivenUp:
    check(opened == 0 && given_up == 1, $sformatf(
          "model check: %s, %0d checks opened and %0d given up, expected one given up",
          name,
          opened,
          given_up
          ));
    default:
    check(opened == 0 && given_up == 0, $sformatf(
          "model check: %s, %0d checks opened and %0d given up, expected a stray header with no wait",
          name,
          opened,
          given_up
          ));
  endcase
endtask

// The stray counter of link 5 against the model once every count has landed
task automatic check_stray(int start_count, int stray, string name);
  int model_stray;
  model_stray = u_model.link_count[CheckLink][LINK_EV_STRAY];
  check(model_stray - start_count == stray, $sformatf(
        "model check: %s, link %0d counts %0d stray words, hand-computed %0d",
        name,
        CheckLink,
        model_stray - start_count,
        stray
        ));
  expect_range(RegLinkErr + 16'(32 * CheckLink + 4 * LINK_EV_STRAY), model_stray, model_stray,
               $sformatf("LINK_ERR[%0d][6] after %s", CheckLink, name));
endtask

// Triggers and the sections of link 0 of one round
task automatic check_triggers(ref l0_fields_t fields[CheckEvents], ref int ids[CheckEvents],
                              input longint offset, input longint p, input bit reject_own);
  link_in_t words[$];
  longint first_l0;
  first_l0 = u_model.cycle + 10;
  for (int index = 0; index < CheckEvents; index++) begin
    fields[index] = new_l0();
    trig_at(first_l0 + 2 * index - offset, TRIG_L0, fields[index]);
  end
  for (int index = 0; index < CheckEvents - 1; index++)
    trig_at(p + index - offset, TRIG_L1A, fields[index]);
  trig_at(p + CheckOwnL1a - offset, TRIG_L1A, fields[CheckOwn]);

  // L2 decisions in L1A order, all known before the deadlines
  for (int index = 0; index < CheckEvents; index++)
    trig_at(p + CheckOwnL1a + 10 + index - offset,
            reject_own && index == CheckOwn ? TRIG_L2R : TRIG_L2A, fields[index]);
  words = {};
  for (int index = 0; index < CheckEvents; index++)
    build_section(words, fields[index].evt, aligned(fields[index].bc, 0), 2, plain(0));
  link_add(0, p + 10 - offset, words);
  probe_until(first_l0 + 2 * CheckEvents, "L0s of the round");
  for (int index = 0; index < CheckEvents; index++) ids[index] = probe_event_id(fields[index].evt);
endtask

// One round with the body in check_body after the second header word, which comes in
// d - 1 - early, and a strobe in p if strobe_first
task automatic check_round(string name, bit strobe_first, int early, check_expect_t expect_value,
                           bit reject_own = 0);
  l0_fields_t fields[CheckEvents];
  int ids[CheckEvents];
  longint offset;
  longint p;
  longint d;
  int stray;
  int opened;
  int given_up;
  repeat (CheckSettle) @(posedge clk);
  probe_align(offset);
  p = u_model.cycle + 150;
  if (check_strobe(p) != strobe_first) p++;
  d = p + 2 * CheckTimeout + (strobe_first ? 0 : 1);
  stray = u_model.link_count[CheckLink][LINK_EV_STRAY];
  opened = u_model.holds_opened;
  given_up = u_model.holds_given_up;
  check_triggers(fields, ids, offset, p, reject_own);
  check_section(fields[CheckOwn], d - 1 - early, offset);
  probe_until(d + 60, name);

  // the closes in front came as planned
  check(
      u_model.close_cycle_of[ids[0]*NumLinks+CheckLink] == d + 1 &&
            u_model.close_cycle_of[ids[CheckOwn-1]*NumLinks+CheckLink] == d + 7 + strobe_first,
      $sformatf(
      "stimulus: %s, the events in front close in cycles %0d and %0d, planned %0d and %0d",
      name,
      u_model.close_cycle_of[ids[0]*NumLinks+CheckLink],
      u_model.close_cycle_of[ids[CheckOwn-1]*NumLinks+CheckLink],
      d + 1,
      d + 7 + strobe_first
      ));
  check_outcome(u_model.holds_opened - opened, u_model.holds_given_up - given_up,
                expect_value.outcome, name);
  check_expect_event(ids[CheckOwn], expect_value, d, name);
  drain();
  check_stray(stray, expect_value.stray, name);
endtask

task automatic check_setup(int unsigned cap);
  boot();
  set_all_caps(124);
  set_cap(CheckLink, cap);
  set_reserve(0, 0);
  apb_write(RegLinkTimeout, CheckTimeout);
  apb_write(RegLinkEn, CheckMask);
  start_run();
  daq_always_ready();
endtask

// THE EIGHTH COUNTED WORD AT THE LINK DEADLINE
// Four payload words, two dropped control words and the END pair make eight counted
// words. The check in cycle t sees the deadlines of t - 1, so with the second header
// word in d - 1 or d - 2 the check finds event 0 before its deadline and the header
// is stray at once. With the second header word in d the check waits from d + 1. A
// word counts only if the check of the next cycle still waits, so with a strobe in p
// the check opens in d + 9 and a second END in d + 8 is only the seventh counted
// word. Eight counted words would need the second END in d + 9.
task automatic test_check_deadline_eighth();
  check_expect_t expect_value;
  check_setup(DefaultCap);

  check_body = {};
  body_add("PPPPUUEE");
  expect_value = '{
      outcome: CheckStrayAtOnce,
      stray: 9,
      length: 0,
      flags: 8'(1 << FLAG_MISSING),
      close_after: -1
  };
  check_round("check in d, second END in d + 7", 0, 0, expect_value);

  check_body = {};
  body_add("PPPPUUIEE");
  expect_value = '{
      outcome: CheckStrayAtOnce,
      stray: 9,
      length: 0,
      flags: 8'(1 << FLAG_MISSING),
      close_after: -1
  };
  check_round("check in d, second END in d + 8", 0, 0, expect_value);

  check_body = {};
  body_add("PPPPUUIEE");
  expect_value = '{
      outcome: CheckStrayAtOnce,
      stray: 9,
      length: 0,
      flags: 8'(1 << FLAG_MISSING),
      close_after: -1
  };
  check_round("check in d - 1", 0, 1, expect_value);

  check_body = {};
  body_add("PPPPUUEE");
  expect_value = '{
      outcome: CheckOpened,
      stray: 0,
      length: 4,
      flags: 8'(1 << FLAG_UNEXP_CTRL),
      close_after: 9
  };
  check_round("check from d + 1, second END in d + 8", 0, -1, expect_value);

  check_body = {};
  body_add("PPPPUUEE");
  expect_value = '{
      outcome: CheckOpened,
      stray: 0,
      length: 4,
      flags: 8'(1 << FLAG_UNEXP_CTRL),
      close_after: 9
  };
  check_round("check from d + 1 to d + 9, second END in d + 8", 1, -1, expect_value);

  check_body = {};
  body_add("PPPPUUIEE");
  expect_value = '{
      outcome: CheckOpened,
      stray: 0,
      length: 4,
      flags: 8'(1 << FLAG_UNEXP_CTRL),
      close_after: 10
  };
  check_round("check from d + 1 to d + 9, second END in d + 9", 1, -1, expect_value);

  check(u_model.holds_longest == 9, $sformatf(
        "model check: the longest wait is %0d cycles, expected 9", u_model.holds_longest));
  check_counters();
endtask

// THE EIGHTH COUNTED WORD PAST THE CAP, AND THE FIFTH PAYLOAD WORD
// The check waits from d + 1 to d + 9 (a strobe in p), so the words in d + 1 to d + 7
// count and the word in d + 8 goes to the section. With a cap of two words on link 5,
// payload words past the cap count toward the eight words but not toward the five.
// The eighth payload word in d + 8 does not give the header up, and the section is
// TRUNCATED at two words, as it is with an idle word in d + 8. At the full cap a fifth
// payload word in d + 8 or d + 9 is stored with the other four.
task automatic test_check_give_up_eighth();
  check_expect_t expect_value;
  check_setup(2);

  check_body = {};
  body_add("PPPPPPPPPPEE");
  expect_value = '{
      outcome: CheckOpened,
      stray: 0,
      length: 2,
      flags: 8'(1 << FLAG_TRUNCATED),
      close_after: -1
  };
  check_round("eighth payload word past the cap in d + 8", 1, -1, expect_value);

  check_body = {};
  body_add("PPPPPPPIPPPEE");
  expect_value = '{
      outcome: CheckOpened,
      stray: 0,
      length: 2,
      flags: 8'(1 << FLAG_TRUNCATED),
      close_after: -1
  };
  check_round("eighth payload word past the cap in d + 9", 1, -1, expect_value);

  apb_write(RegCtrl, 32'h0);
  set_cap(CheckLink, DefaultCap);
  start_run();
  check_body = {};
  body_add("IIIPPPPPEE");
  expect_value = '{outcome: CheckOpened, stray: 0, length: 5, flags: 8'(0), close_after: -1};
  check_round("fifth payload word in d + 8", 1, -1, expect_value);

  check_body = {};
  body_add("IIIIPPPPPEE");
  expect_value = '{outcome: CheckOpened, stray: 0, length: 5, flags: 8'(0), close_after: -1};
  check_round("fifth payload word in d + 9", 1, -1, expect_value);
  check_counters();
endtask

// THE FIFTH PAYLOAD WORD IN THE LAST COUNTED CYCLE
// Without a strobe in p the check waits from d + 1 to d + 7 and opens in d + 8, so the
// word in d + 6 is the last one that counts. With a strobe in p it opens in d + 9 and
// the word in d + 7 is the last. A fifth payload word in that cycle gives the header
// up, and the event closes MISSING at its own deadline.
task automatic test_check_give_up_fifth();
  check_expect_t expect_value;
  check_setup(DefaultCap);

  check_body = {};
  body_add("IPPPPPEE");
  expect_value = '{
      outcome: CheckGivenUp,
      stray: 8,
      length: 0,
      flags: 8'(1 << FLAG_MISSING),
      close_after: -1
  };
  check_round("fifth payload word in d + 6, check opening in d + 8", 0, -1, expect_value);

  check_body = {};
  body_add("IIPPPPPEE");
  check_round("fifth payload word in d + 7, check opening in d + 9", 1, -1, expect_value);
  check_counters();
endtask

// THE END PAIR HELD BY A WAITING CHECK
// The check waits from d + 1 to d + 7, and the section of the waiting header arrives
// by d + 7, so it closes in d + 8, the cycle of the check that opens it. In
// the third round its event is L2-rejected before the check, so nothing is stored, and
// its slot must not come back before d + 8.
task automatic test_check_end_pair_wait();
  check_expect_t expect_value;
  check_setup(DefaultCap);

  check_body = {};
  body_add("PEE");
  expect_value = '{outcome: CheckOpened, stray: 0, length: 1, flags: 8'(0), close_after: 8};
  check_round("END pair in d + 2 and d + 3", 0, -1, expect_value);

  check_body = {};
  body_add("PPPPUEE");
  expect_value = '{
      outcome: CheckOpened,
      stray: 0,
      length: 4,
      flags: 8'(1 << FLAG_UNEXP_CTRL),
      close_after: 8
  };
  check_round("END pair in d + 6 and d + 7", 0, -1, expect_value);

  check_body = {};
  body_add("PPEE");
  expect_value = '{outcome: CheckOpened, stray: 0, length: 0, flags: 8'(0), close_after: 8};
  check_round("END pair of a rejected event", 0, -1, expect_value, 1);
  check(u_model.events_discarded == 1, $sformatf(
        "model check: %0d events discarded, expected 1", u_model.events_discarded));
  check_counters();
endtask

// CLOSES HELD BY A LINK RESET
// A link reset of link 5 in idle measures its cycle D. Then events 0 to 6 become
// overdue on link 5 during the same reset, written in d - 1, and their closes wait
// until D + 1 to D + 7. The header of event 7 comes in D, the first cycle after the
// reset, so its check waits from D + 3 to D + 7 and opens in D + 8. The words in D + 3
// to D + 6 count, so a fifth payload word in D + 7 or D + 8 is stored.
task automatic check_reset_measure(output longint length);
  longint offset;
  longint access;
  longint fell;
  probe_align(offset);
  access = u_model.cycle + 10;
  probe_write_at(access, RegLinkReset, 32'h1 << CheckLink, offset);
  probe_until(access + 2, "busy rise");
  check(u_model.port_busy_before, "busy low in A + 2 of the link reset in idle");
  fell = -1;
  for (int waited = 0; waited < 200 && fell < 0; waited++) begin
    @(posedge clk);
    #1;
    if (!u_model.port_busy_before) fell = u_model.cycle;
  end
  check(fell >= 0, "busy did not fall after the link reset in idle");
  u_model.recovery_over();
  length = fell - 2 - access;
endtask

task automatic check_reset_round(string name, longint length, check_expect_t expect_value);
  l0_fields_t fields[CheckEvents];
  int ids[CheckEvents];
  longint offset;
  longint p;
  longint d;
  longint access;
  longint done;
  int stray;
  int opened;
  int given_up;
  logic [31:0] value;
  repeat (CheckSettle) @(posedge clk);
  probe_align(offset);
  p = u_model.cycle + 150;
  if (check_strobe(p)) p++;
  d = p + 1 + 2 * CheckTimeout;
  access = d - 1;
  done = access + length;
  stray = u_model.link_count[CheckLink][LINK_EV_STRAY];
  opened = u_model.holds_opened;
  given_up = u_model.holds_given_up;
  check_triggers(fields, ids, offset, p, 0);
  check_section(fields[CheckOwn], done + 2, offset);
  probe_write_at(access, RegLinkReset, 32'h1 << CheckLink, offset);

  // the model ends the reset where the design does, and STATUS in D shows it
  fork
    begin
      probe_until(done - 1, "link reset end");
      u_model.lk_in_reset[CheckLink] = 0;
      probe_until(done, "link reset end");
      u_model.recovery_over();
    end
    begin
      probe_read_at(done, ProbeRegStatus, value);
      check(!value[16+CheckLink] && value[ProbeStatusRecoveryBusy], $sformatf(
            "stimulus: %s, STATUS %08h in D, expected LINK_RESET_ACTIVE[%0d] 0 and RECOVERY_BUSY 1",
            name,
            value,
            CheckLink
            ));
    end
  join
  probe_until(done + 60, name);
  check(
      u_model.close_cycle_of[ids[0]*NumLinks+CheckLink] == done + 1 &&
            u_model.close_cycle_of[ids[CheckOwn-1]*NumLinks+CheckLink] == done + 7,
      $sformatf(
      "model check: %s, the overdue events close in cycles %0d and %0d, expected %0d and %0d",
      name,
      u_model.close_cycle_of[ids[0]*NumLinks+CheckLink],
      u_model.close_cycle_of[ids[CheckOwn-1]*NumLinks+CheckLink],
      done + 1,
      done + 7
      ));
  check_outcome(u_model.holds_opened - opened, u_model.holds_given_up - given_up,
                expect_value.outcome, name);
  check_expect_event(ids[CheckOwn], expect_value, done + 3, name);
  drain();
  check_stray(stray, expect_value.stray, name);
endtask

task automatic test_check_link_reset_closes();
  check_expect_t expect_value;
  longint length;
  check_setup(DefaultCap);
  check_reset_measure(length);
  check(length >= 3 && length <= 64, $sformatf(
        "the link reset in idle took %0d cycles, outside A + 3 to A + 64", length));

  check_body = {};
  body_add("PPPPPEE");
  expect_value = '{outcome: CheckOpened, stray: 0, length: 5, flags: 8'(0), close_after: -1};
  check_reset_round("fifth payload word in D + 7", length, expect_value);

  check_body = {};
  body_add("IPPPPPEE");
  expect_value = '{outcome: CheckOpened, stray: 0, length: 5, flags: 8'(0), close_after: -1};
  check_reset_round("fifth payload word in D + 8", length, expect_value);
  check_counters();
endtask

// HEADERS AHEAD BY ONE THAT TAKE EFFECT AT THEIR CHECK
// The first deadline cycle of an L1A presented in model cycle l1a, called just after a
// rising edge
function automatic longint check_deadline_cycle(longint l1a, int unsigned timeout);
  longint at;
  longint age;
  bit strobe;
  strobe = check_strobe(l1a);
  at = l1a;
  age = 0;
  while (age < longint'(timeout)) begin
    if (strobe) age++;
    strobe = !strobe;
    at++;
  end
  return at + 1;
endfunction

task automatic check_expect_close(int id, int link, int length, logic [7:0] flags, string name);
  int key;
  key = id * NumLinks + link;
  check(u_model.close_flags_of.exists(key), $sformatf(
        "model check: %s, link %0d has not closed event %0d", name, link, id));
  if (!u_model.close_flags_of.exists(key)) return;
  check(u_model.close_length_of[key] == length && u_model.close_flags_of[key] == flags,
        $sformatf(
        "model check: %s, link %0d closes event %0d with %0d words and flags %02h, expected %0d and %02h",
        name,
        link,
        id,
        u_model.close_length_of[key],
        u_model.close_flags_of[key],
        length,
        flags
        ));
endtask

// LINK RESET AROUND THE CHECK OF A HEADER AHEAD BY ONE
// Events B and C are L1-accepted five cycles apart, and every link skips B and sends
// the HEADER of C in h, its header words in h + 1 and h + 2 and 20 payload words from
// the check in h + 3. LINK_RESET of every link has its access phase A from h to h + 5.
// A reset in h to h + 2 drops the header, and B and C close MISSING at their
// deadlines. A reset in h + 3 meets the check, which closes B with MISSING and opens C,
// so C closes with RESET and no word in h + 4. A later reset closes C with the words
// stored from h + 3 up to A - 1.
localparam int unsigned AheadResetTimeout = 150;  // bunches
localparam int AheadResetPayload = 20;

task automatic check_ahead_reset_round(int delay);
  l0_fields_t fields[2];
  int ids[2];
  link_in_t words[$];
  longint offset;
  longint base;
  longint header;
  longint access;
  string name;
  name = $sformatf("link reset in h + %0d", delay);
  repeat (20) @(posedge clk);
  probe_align(offset);
  base = u_model.cycle + 20;
  header = base + 28;
  access = header + delay;
  for (int index = 0; index < 2; index++) begin
    fields[index] = new_l0();
    trig_at(base + 5 * index - offset, TRIG_L0, fields[index]);
    trig_at(base + 5 * index + 3 - offset, TRIG_L1A, fields[index]);
    trig_at(base + 60 + index - offset, TRIG_L2A, fields[index]);
  end
  for (int link = 0; link < int'(NumLinks); link++) begin
    words = {};
    build_section(words, fields[1].evt, aligned(fields[1].bc, link), AheadResetPayload, plain(0));
    link_add(link, header - offset, words);
  end
  probe_until(base + 10, name);
  for (int index = 0; index < 2; index++) ids[index] = probe_event_id(fields[index].evt);
  probe_write_at(access, RegLinkReset, 32'hFFF, offset);
  wait_recovery_idle(name);
  u_model.recovery_over();
  probe_until(check_deadline_cycle(base + 8, AheadResetTimeout) + 10, name);
  for (int link = 0; link < int'(NumLinks); link++) begin
    check_expect_close(ids[0], link, 0, 8'(1 << FLAG_MISSING), name);
    if (delay < 3) check_expect_close(ids[1], link, 0, 8'(1 << FLAG_MISSING), name);
    else check_expect_close(ids[1], link, delay - 3, 8'(1 << FLAG_RESET), name);
  end
  drain();
endtask

task automatic test_check_ahead_link_reset();
  boot();
  set_all_caps(300);
  apb_write(RegLinkTimeout, AheadResetTimeout);
  start_run();
  daq_always_ready();
  for (int delay = 0; delay <= 5; delay++) check_ahead_reset_round(delay);
  check(u_scoreboard.compared == 12, $sformatf(
        "%0d fragments, expected 12", u_scoreboard.compared));
  check_counters();
endtask

// THE DEADLINE SEEN BY THE CHECK OF A HEADER AHEAD BY ONE
// Events E0 and E1 are L1-accepted in p, without a strobe, and p + 1, so both have their
// first deadline cycle in d = p + 2 * LINK_TIMEOUT + 1. Link 1 skips E0 and sends the
// header of E1 with its second header word in d - 1 - early, followed by four payload
// words and the END pair. The check in d - early sees the deadlines of d - 1 - early:
// - early 1 and 0: neither event is past its deadline, so the check closes E0 with
//   MISSING and opens E1, which closes with TIMEOUT in d + 1 with the words stored
//   before d (one or none);
// - early -1: both are past it and close MISSING in d + 1 and d + 2, and the header,
//   whose words were under way in d, is stray once no expected event is left.
localparam int unsigned AheadDeadlineTimeout = 20;  // bunches
localparam int AheadDeadlineLink = 1;

task automatic check_ahead_deadline_round(int early);
  l0_fields_t fields[2];
  int ids[2];
  link_in_t words[$];
  longint offset;
  longint p;
  longint d;
  string name;
  name = $sformatf("second header word in d - %0d", 1 + early);
  repeat (20) @(posedge clk);
  probe_align(offset);
  p = u_model.cycle + 30;
  if (check_strobe(p)) p++;
  d = check_deadline_cycle(p, AheadDeadlineTimeout);
  check(d == p + 2 * AheadDeadlineTimeout + 1 && check_deadline_cycle(p + 1, AheadDeadlineTimeout) == d,
        $sformatf("stimulus: %s, the deadlines of the two events are not both in %0d", name, d));
  for (int index = 0; index < 2; index++) begin
    fields[index] = new_l0();
    trig_at(p - 10 + 4 * index - offset, TRIG_L0, fields[index]);
    trig_at(p + index - offset, TRIG_L1A, fields[index]);
    trig_at(d + 30 + index - offset, TRIG_L2A, fields[index]);
  end
  for (int link = 0; link < int'(NumLinks); link++) begin
    words = {};
    if (link == AheadDeadlineLink) begin
      ahead_header(words, fields[1], link);
      ahead_payload(words, 4);
      words.push_back(control(EndWord));
      words.push_back(control(EndWord));
      link_add(link, d - 3 - early - offset, words);
    end else begin
      for (int index = 0; index < 2; index++)
        build_section(words, fields[index].evt, aligned(fields[index].bc, link), 2, plain(0));
      link_add(link, p + 3 - offset, words);
    end
  end
  probe_until(p + 2, name);
  for (int index = 0; index < 2; index++) ids[index] = probe_event_id(fields[index].evt);
  probe_until(d + 20, name);
  check_expect_close(ids[0], AheadDeadlineLink, 0, 8'(1 << FLAG_MISSING), name);
  if (early >= 0) check_expect_close(ids[1], AheadDeadlineLink, early, 8'(1 << FLAG_TIMEOUT), name);
  else check_expect_close(ids[1], AheadDeadlineLink, 0, 8'(1 << FLAG_MISSING), name);
  drain();
endtask

task automatic test_check_ahead_deadline();
  boot();
  apb_write(RegLinkTimeout, AheadDeadlineTimeout);
  start_run();
  daq_always_ready();
  for (int early = 1; early >= -1; early--) check_ahead_deadline_round(early);
  check(u_scoreboard.compared == 6, $sformatf("%0d fragments, expected 6", u_scoreboard.compared));
  check_counters();
endtask

// STRAY COUNT OF A HEADER AHEAD BY ONE OUTSIDE THE MASK
// LINK_ERR[0][6] is read back to back while link 0 sends two stray headers, each with
// 60 data words and the END pair behind it. The first comes with no event in flight.
// The second is the header of E2, ahead by one of E1, whose link mask leaves out link
// 0, so the check finds the header stray either way: as ahead by one, which closes E1
// with MISSING and E2 without a section, or given up for the copy of E2, which link 0
// fetches for the check while the check waits. Every read of the first header must
// give the count that the words presented up to its setup phase less two make. The
// waiting check holds the second header's count and those of the words after it, and
// they are paid one a cycle behind the stray words that keep coming, so from its
// second header word up to the end of the catch-up after its END pair a read may lag
// that count by as many as the wait can hold, the header and eight words. A read after
// that gives the count exactly.
localparam int AheadStrayWords = 60;
localparam int AheadStrayLag = 1 + 8;

task automatic check_stray_reads(longint last_cycle, string name, longint lag_from = -1,
                                 longint lag_to = -1);
  logic [31:0] value;
  int reads;
  int lag;
  int most_lag;
  bit lagging;
  reads = 0;
  most_lag = 0;
  while (u_model.cycle < last_cycle) begin
    apb_read(RegLinkErr + 16'(4 * LINK_EV_STRAY), value);
    reads++;
    lag = u_model.read_link_count[0][LINK_EV_STRAY] - int'(value);
    lagging = u_model.read_cycle >= lag_from && u_model.read_cycle <= lag_to;
    if (lagging && lag > most_lag) most_lag = lag;
    check(lagging ? lag >= 0 && lag <= AheadStrayLag : lag == 0, $sformatf(
          "%s: LINK_ERR[0][6] = %0d in model cycle %0d, model %0d%s",
          name,
          value,
          u_model.read_cycle,
          u_model.read_link_count[0][LINK_EV_STRAY],
          lagging ? $sformatf(" less at most %0d", AheadStrayLag) : ""
          ));
  end
  $display("AHEAD: %s, %0d reads of the stray count, %0d behind at most", name, reads, most_lag);
endtask

task automatic check_stray_header(ref link_in_t words[$], input evt_cnt_t evt, input bc_cnt_t bc);
  words.push_back(control({4'h1, 4'h0, evt[23:16]}));
  words.push_back(data_word(evt[15:0]));
  words.push_back(data_word({4'h0, bc}));
  ahead_payload(words, AheadStrayWords);
  words.push_back(control(EndWord));
  words.push_back(control(EndWord));
endtask

task automatic test_check_ahead_stray_count();
  l0_fields_t fields[2];
  int ids[2];
  link_in_t words[$];
  logic [31:0] value;
  longint offset;
  longint start;
  int stray;
  int outcome;
  boot();
  start_run();
  daq_always_ready();

  // no event in flight
  probe_align(offset);
  start = u_model.cycle + 20;
  words = {};
  check_stray_header(words, 24'h00_5A5A, 12'h123);
  link_add(0, start - offset, words);
  stray = u_model.link_count[0][LINK_EV_STRAY];
  check_stray_reads(start + AheadStrayWords + 12, "stray header with no event in flight");
  probe_until(start + AheadStrayWords + 20, "stray header");
  check(u_model.link_count[0][LINK_EV_STRAY] - stray == AheadStrayWords + 3, $sformatf(
        "model check: %0d stray words of the first header, expected %0d",
        u_model.link_count[0][LINK_EV_STRAY] - stray, AheadStrayWords + 3));

  // a header ahead by one whose event leaves out link 0
  fields[0] = new_l0();
  fields[1] = new_l0();
  probe_align(offset);
  start = u_model.cycle + 20;
  trig_at(start - offset, TRIG_L0, fields[0]);
  trig_at(start + 10 - offset, TRIG_L0, fields[1]);
  trig_at(start + 13 - offset, TRIG_L1A, fields[0]);
  trig_at(start + 14 - offset, TRIG_L1A, fields[1]);
  for (int link = 1; link < int'(NumLinks); link++) begin
    words = {};
    for (int index = 0; index < 2; index++)
      build_section(words, fields[index].evt, aligned(fields[index].bc, link), 10, plain(0));
    link_add(link, start + 20 - offset, words);
  end
  words = {};
  check_stray_header(words, fields[1].evt, aligned(fields[1].bc, 0));
  link_add(0, start + 40 - offset, words);
  trig_at(start + 200 - offset, TRIG_L2A, fields[0]);
  trig_at(start + 201 - offset, TRIG_L2A, fields[1]);
  probe_write_at(start + 4, RegLinkEn, 32'hFFE, offset);
  probe_write_at(start + 12, RegLinkEn, 32'hFFF, offset);
  probe_until(start + 16, "header ahead by one");
  for (int index = 0; index < 2; index++) begin
    ids[index] = probe_event_id(fields[index].evt);
    check(ids[index] >= 0 && u_model.events[ids[index]].mask == (index == 0 ? 12'hFFF : 12'hFFE),
          $sformatf("stimulus: event E%0d is not taken with its mask", index + 1));
  end
  stray = u_model.link_count[0][LINK_EV_STRAY];
  check_stray_reads(start + 40 + AheadStrayWords + 12, "header ahead by one outside the mask",
                    start + 42, start + 44 + AheadStrayWords + 2 + AheadStrayLag + 2);
  probe_until(start + 44 + AheadStrayWords + 2 + AheadStrayLag + 4, "header ahead by one");
  check(u_model.link_count[0][LINK_EV_STRAY] - stray == AheadStrayWords + 3, $sformatf(
        "model check: %0d stray words of the header ahead by one, expected %0d",
        u_model.link_count[0][LINK_EV_STRAY] - stray, AheadStrayWords + 3));
  check_stray_reads(u_model.cycle + 1, "after the catch-up");

  // both outcomes leave the same count, and E1 closes MISSING in either
  check(u_model.ahead[0].pending, "stimulus: the header ahead by one is not left open");
  apb_read(RegLinkErr + 16'(4 * LINK_EV_STRAY), value);
  u_model.ahead_resolve(0, longint'(value), outcome);
  check(outcome == 0, $sformatf("stray count %0d after the header ahead by one, model %0d", value,
                                u_model.stray_total(0)));
  check_expect_close(ids[0], 0, 0, 8'(1 << FLAG_MISSING), "header ahead by one");
  drain();
  check(u_scoreboard.compared == 2, $sformatf("%0d fragments, expected 2", u_scoreboard.compared));
  check_counters();
endtask

// DISPATCH
function automatic bit check_test(string name);
  return name inside {"top_check_deadline_eighth", "top_check_give_up_eighth",
                      "top_check_give_up_fifth", "top_check_end_pair_wait",
                      "top_check_link_reset_closes", "top_check_ahead_link_reset",
                      "top_check_ahead_deadline", "top_check_ahead_stray_count"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_check_deadline_eighth": test_check_deadline_eighth();
    "top_check_give_up_eighth": test_check_give_up_eighth();
    "top_check_give_up_fifth": test_check_give_up_fifth();
    "top_check_end_pair_wait": test_check_end_pair_wait();
    "top_check_link_reset_closes": test_check_link_reset_closes();
    "top_check_ahead_link_reset": test_check_ahead_link_reset();
    "top_check_ahead_deadline": test_check_ahead_deadline();
    "top_check_ahead_stray_count": test_check_ahead_stray_count();
    default: ;
  endcase
  if (check_test(test_name)) finish_test();
end
