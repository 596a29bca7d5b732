// Corner cases and resets at exact cycles, included in the body of tb_top.

// CYCLES OF THE MODEL
// The model counts the rising edges out of reset and the drivers count falling edges
// from time zero. Just after a rising edge the difference maps a driver cycle to the
// model cycle in which its word or message is presented.
localparam logic [15:0] ProbeRegStatus = 16'h040;
localparam int unsigned ProbeStatusRunClearActive = 11;
localparam int unsigned ProbeStatusRecoveryBusy = 12;
localparam int unsigned ProbeCmdRunClear = 3;

task automatic probe_align(output longint offset);
  @(posedge clk);
  #1;
  offset = u_model.cycle - u_trig.cycle;
endtask

// Returns just after the rising edge that closes model cycle target
task automatic probe_until(longint target, string what);
  if (u_model.cycle >= target)
    fail($sformatf("stimulus: %s planned for cycle %0d, now %0d", what, target, u_model.cycle));
  while (u_model.cycle < target) begin
    @(posedge clk);
    #1;
  end
endtask

// Model cycles of the trigger messages, by kind and event counter
longint probe_message_at[string];

function automatic string probe_key(int kind, evt_cnt_t evt);
  return $sformatf("%0d %06h", kind, evt);
endfunction


task automatic probe_expect_message(int kind, evt_cnt_t evt, longint at);
  string key;
  key = probe_key(kind, evt);
  if (!probe_message_at.exists(key)) fail($sformatf("stimulus: message %s never presented", key));
  else
    check(probe_message_at[key] == at, $sformatf(
          "stimulus: message %s presented in cycle %0d, planned for %0d",
          key,
          probe_message_at[key],
          at
          ));
endtask

// Model cycle of the first non-idle word of a link after it is armed
bit probe_armed[NumLinks];
longint probe_word_at[NumLinks];

// Both monitors run in the tests of this file only
initial begin
  while (!test_started) @(test_start);
  if (probe_test(test_name)) begin
    forever begin
      @(posedge clk);
      #1;
      if (rst_n && trig_valid)
        probe_message_at[probe_key(trig_msg.kind, trig_msg.evt)] = u_model.cycle;
      for (int link = 0; link < int'(NumLinks); link++) begin
        if (probe_armed[link] && link_in[link].valid &&
            !(link_in[link].ctrl && link_in[link].data[15:12] == CTRL_IDLE)) begin
          probe_word_at[link] = u_model.cycle;
          probe_armed[link]   = 0;
        end
      end
    end
  end
end

task automatic probe_word(int link, longint at, link_in_t word, longint offset);
  link_in_t words[$];
  words = {word};
  probe_armed[link] = 1;
  probe_word_at[link] = -1;
  link_add(link, at - offset, words);
endtask

task automatic probe_expect_word(int link, longint at);
  check(probe_word_at[link] == at, $sformatf(
        "stimulus: word of link %0d presented in cycle %0d, planned for %0d",
        link,
        probe_word_at[link],
        at
        ));
endtask

// APB transfers with the first access cycle A1 in a given model cycle. A transfer
// issued just after a rising edge has its setup phase in the next cycle.
task automatic probe_read_at(longint first_access, logic [15:0] addr, output logic [31:0] value);
  probe_until(first_access - 2, "read");
  check(u_apb.queue.size() == 0 && u_apb.completed == u_apb.issued,
        "stimulus: APB master busy before a timed read");
  apb_read(addr, value);
  check(
      u_model.read_cycle == first_access, $sformatf(
      "stimulus: read of %03h in cycle %0d, planned for %0d", addr, u_model.read_cycle, first_access
      ));
endtask

task automatic probe_write_at(longint first_access, logic [15:0] addr, logic [31:0] data,
                              longint offset);
  probe_until(first_access - 2, "write");
  check(u_apb.queue.size() == 0 && u_apb.completed == u_apb.issued,
        "stimulus: APB master busy before a timed write");
  apb_write(addr, data);
  check(u_cov.last_access_at + offset == first_access, $sformatf(
        "stimulus: write of %03h in cycle %0d, planned for %0d",
        addr,
        u_cov.last_access_at + offset,
        first_access
        ));
endtask

// busy at the port in model cycles from to from + count - 1, first cycle in bit 0
task automatic probe_busy_trace(longint from, int count, output logic [15:0] trace);
  trace = '0;
  for (int index = 0; index < count; index++) begin
    probe_until(from + index, "busy trace");
    trace[index] = u_model.port_busy_before;
  end
endtask

function automatic int probe_event_id(evt_cnt_t evt);
  foreach (u_model.events[id]) if (u_model.events[id].evt == evt) return id;
  return -1;
endfunction

// Waits for an even driver cycle, so that repeated passes see the same bunch phase
task automatic probe_boot();
  @(posedge clk);
  while (u_trig.cycle % 2 != 0) @(posedge clk);
  boot();
endtask

// RESET OF THE BLOCK IN MID-TRAFFIC, THEN THE EDGES OF THE FILL
// An L0 and a link word in the first cycle after reset are ignored, and so are those
// of cycle 513. From cycle 514 the fill is done, so the L0 there is taken and a word
// with no section open counts as a stray word.
task automatic test_probe_power_edge();
  l0_fields_t fields[$];
  l0_fields_t ignored[2];
  l0_fields_t taken;
  logic [31:0] value;
  longint offset;
  longint first;
  int compared;
  int taken_before;
  boot();
  set_all_caps(512);
  start_run();
  daq_always_ready();
  events_long(fields, 5, now() + 2, 800, 300, 600);
  wait_mid_traffic('1, 1);
  daq_backpressure(0, 0, 1);
  repeat (10) @(posedge clk);
  check(u_sink.in_fragment && !links_idle(), "stimulus: no traffic at the reset");
  compared = u_scoreboard.compared;
  taken_before = u_model.l0_taken;

  stimulus_flush();
  reset_block(6);
  @(posedge clk);
  @(posedge clk);
  #1;
  first = u_model.cycle + 1;
  offset = u_model.cycle - u_trig.cycle;

  // cycle 0: an L0, a link word, DAQ ready and the setup phase of a write
  ignored[0] = new_l0();
  trig_at(first - offset, TRIG_L0, ignored[0]);
  probe_word(0, first, data_word(16'h0A0A), offset);
  ignored[1] = new_l0();
  taken = new_l0();
  trig_at(first + FillCycles - 1 - offset, TRIG_L0, ignored[1]);
  trig_at(first + FillCycles - offset, TRIG_L0, taken);
  daq_always_ready();
  apb_write(RegCtrl, 32'h1 << CtrlRunEn);
  check(
      u_cov.last_access_at + offset == first + 1, $sformatf(
      "stimulus: CTRL write in cycle %0d, planned for %0d", u_cov.last_access_at + offset, first + 1
      ));
  probe_expect_word(0, first);

  // the last cycle of the fill and the first one after it
  probe_word(2, first + FillCycles - 1, data_word(16'h0B0B), offset);
  probe_word(3, first + FillCycles, data_word(16'h0C0C), offset);
  probe_read_at(first + FillCycles - 4, ProbeRegStatus, value);
  check_fill_status(value);
  check(!value[StatusFillDone], "STATUS.FILL_DONE high in cycle 510");
  probe_read_at(first + FillCycles, ProbeRegStatus, value);
  check_fill_status(value);
  check(value[StatusFillDone], "STATUS.FILL_DONE low in cycle 514");
  probe_expect_word(2, first + FillCycles - 1);
  probe_expect_word(3, first + FillCycles);
  probe_expect_message(TRIG_L0, ignored[0].evt, first);
  probe_expect_message(TRIG_L0, ignored[1].evt, first + FillCycles - 1);
  probe_expect_message(TRIG_L0, taken.evt, first + FillCycles);

  // the decisions of the ignored L0 are orphans, the taken one is read out
  trig_at(now() + 100, TRIG_L1A, ignored[1]);
  trig_at(now() + 110, TRIG_L1A, taken);
  plan_all(60, 0);
  send_sections(taken, now() + 200);
  trig_at(now() + 1000, TRIG_L2A, taken);
  drain();
  check(
      u_model.l0_taken == taken_before + 1, $sformatf(
      "model check: %0d L0s taken after the reset, hand-computed 1", u_model.l0_taken - taken_before
      ));
  expect_model_viol(VIOL_ORPHAN, 1);
  expect_model_viol(VIOL_L0_BUSY, 1);
  expect_model_link(0, LINK_EV_STRAY, 0);
  expect_model_link(2, LINK_EV_STRAY, 0);
  expect_model_link(3, LINK_EV_STRAY, 1);
  check(u_scoreboard.compared == compared + 1, $sformatf(
        "%0d fragments after the reset, expected 1", u_scoreboard.compared - compared));
  check_counters();
endtask

// RUN CLEAR IN MID-TRAFFIC, THEN THE CYCLES AROUND ITS END D = A + 520
// Messages and link words of D - 1 are ignored and those of D are taken. STATUS read
// in D shows the fill done with the run clear still active, and the DAQ, held
// through the run clear, becomes ready in D + 1. The counters are cleared in D, so
// the links get a HEADER in D - 1 or D and the rest of a stray section from D + 2,
// which counts from the HEADER if it was taken. A stray header counts once for its
// three words, so the section counts 7 from a HEADER that was taken and 8 without it.
localparam int unsigned ProbeStrayTaken = 7;
localparam int unsigned ProbeStrayIgnored = 8;

task automatic probe_stray_section(int link, longint at, longint offset);
  link_in_t words[$];
  words = {control({4'h1, 4'h0, 8'hEE}), '0, '0, data_word(16'h1234), data_word(16'h0005)};
  repeat (4) words.push_back(data_word(16'(random32())));
  words = {words, control(EndWord), control(EndWord)};
  probe_armed[link] = 1;
  probe_word_at[link] = -1;
  link_add(link, at - offset, words);
endtask

task automatic test_probe_run_clear_edge();
  l0_fields_t fields[$];
  l0_fields_t ignored;
  l0_fields_t taken;
  logic [31:0] value;
  longint offset;
  longint done;
  int compared;
  int aborted;
  boot();
  set_all_caps(512);
  start_run();
  daq_always_ready();
  events_long(fields, 5, now() + 2, 800, 300, 600);
  wait_mid_traffic('1, 1);
  daq_backpressure(0, 0, 1);
  repeat (10) @(posedge clk);
  check(u_sink.in_fragment && !links_idle(), "stimulus: no traffic at the run clear");
  compared = u_scoreboard.compared;
  aborted  = u_scoreboard.aborted;

  run_clear_issue();
  done = u_model.request_start + RunClearCycles;
  probe_align(offset);
  ignored = new_l0();
  taken   = new_l0();
  trig_at(done - 1 - offset, TRIG_L0, ignored);
  trig_at(done - offset, TRIG_L0, taken);
  probe_stray_section(5, done - 1, offset);
  probe_stray_section(6, done, offset);
  fork
    probe_read_at(done, ProbeRegStatus, value);
    begin
      probe_until(done, "DAQ ready");
      daq_always_ready();
    end
  join
  check(value[StatusFillDone] && value[ProbeStatusRunClearActive] && value[ProbeStatusRecoveryBusy],
        $sformatf(
        "STATUS %08h in D of the run clear, expected FILL_DONE, RUN_CLEAR_ACTIVE and RECOVERY_BUSY",
        value
        ));
  apb_read(ProbeRegStatus, value);
  check(
      value[StatusFillDone] && !value[ProbeStatusRunClearActive] && !value[ProbeStatusRecoveryBusy],
      $sformatf("STATUS %08h after the run clear", value));
  probe_expect_message(TRIG_L0, ignored.evt, done - 1);
  probe_expect_message(TRIG_L0, taken.evt, done);
  probe_expect_word(5, done - 1);
  probe_expect_word(6, done);
  check_after_run_clear();

  trig_at(now() + 100, TRIG_L1A, ignored);
  trig_at(now() + 110, TRIG_L1A, taken);
  plan_all(80, 0);
  send_sections(taken, now() + 200);
  trig_at(now() + 1000, TRIG_L2A, taken);
  drain();
  expect_model_viol(VIOL_ORPHAN, 1);
  expect_model_viol(VIOL_EVT_SEQUENCE, 0);
  expect_model_viol(VIOL_L0_BUSY, 1);
  expect_model_link(5, LINK_EV_STRAY, ProbeStrayIgnored);
  expect_model_link(6, LINK_EV_STRAY, ProbeStrayTaken);
  check(u_scoreboard.aborted == aborted + 1, $sformatf(
        "%0d fragments cut by the run clear, expected 1", u_scoreboard.aborted - aborted));
  check(u_scoreboard.compared == compared + 2, $sformatf(
        "%0d fragments after the run clear, the cut one included, expected 2",
        u_scoreboard.compared - compared
        ));
  check_counters();
endtask

// HALT CLEAR IN CYCLE A, L0S IN A, A + 1 AND A + 2
// busy keeps the halt through A + 1, so the first two L0s are L0_BUSY violations, and
// the third finds busy low. All three are taken. The L0 in A + k lowers the available
// pages seen by busy in A + k + 2, and at the default cap the third leaves 140 pages
// against a threshold of 216, so the page cause raises busy again in A + 4.
localparam int unsigned HaltClearIdle = NumPages - LinkSparePages * NumLinks;

function automatic logic [5:0] halt_clear_trace();
  logic [5:0] trace;
  trace = 6'b000111;
  for (int index = 1; index < 3; index++)
  trace[index+3] = HaltClearIdle - (index + 1) * DefaultClaim < DefaultClaim + DefaultPageReserve;
  return trace;
endfunction

task automatic test_probe_halt_clear_edge();
  l0_fields_t orphan;
  l0_fields_t fields[3];
  logic [15:0] trace;
  longint offset;
  longint clear_at;
  longint start;
  int while_busy;
  boot();
  apb_write(RegHaltMask, 32'h1 << VIOL_ORPHAN);
  start_run();
  orphan = new_l0();
  trig_at(now() + 2, TRIG_L1A, orphan);
  repeat (2 * (DefaultReaction + 20)) @(posedge clk);
  check(busy && u_model.halted, "stimulus: the orphan did not halt the run");
  while_busy = u_model.l0_while_busy;

  probe_align(offset);
  clear_at = u_model.cycle + 6;
  for (int index = 0; index < 3; index++) begin
    fields[index] = new_l0();
    trig_at(clear_at + index - offset, TRIG_L0, fields[index]);
  end
  fork
    probe_write_at(clear_at, RegCmd, 32'h1 << CmdHaltClear, offset);
    probe_busy_trace(clear_at - 1, 6, trace);
  join
  check(trace[5:0] == halt_clear_trace(), $sformatf(
        "busy %06b in cycles A - 1 to A + 4 (A - 1 on the right), expected %06b",
        trace[5:0],
        halt_clear_trace()
        ));
  for (int index = 0; index < 3; index++)
    probe_expect_message(TRIG_L0, fields[index].evt, clear_at + index);

  start = now() + 2;
  plan_all(50, 0);
  for (int index = 0; index < 3; index++) begin
    trig_at(start + 100 + 4 * index, TRIG_L1A, fields[index]);
    trig_at(start + 1000 + 4 * index, TRIG_L2A, fields[index]);
    send_sections(fields[index], start + 200);
  end
  drain();
  expect_model_viol(VIOL_ORPHAN, 1);
  expect_model_viol(VIOL_L0_BUSY, 2);
  check(u_model.l0_while_busy - while_busy == 2, $sformatf(
        "model check: %0d L0s while busy around the halt clear, hand-computed 2",
        u_model.l0_while_busy - while_busy
        ));
  check(u_scoreboard.compared == 3, $sformatf("%0d fragments, expected 3", u_scoreboard.compared));
  check_counters();
endtask

// THE AVAILABLE PAGES REACH THE RESERVE AS AN L0 ARRIVES
// Four L0s leave 32 pages against a claim of 108 and a threshold of 140 (RESERVE.PAGE
// 32). The claim of an event rejected at L1 in cycle m is back after m + 2, so an L0
// in m + 1 is refused and one in m + 2 is taken. Without an L0 in m + 2, busy is low
// in m + 4 alone and the L0 in m + 3 is taken and raises it again. A slot of an event
// rejected at L1 in cycle s is free after s + 1, so with every slot taken an L0 in
// s + 1 is taken.
localparam int unsigned ProbeHeld = 4;
localparam int unsigned ProbeLeft = NumPages - LinkSparePages * NumLinks - ProbeHeld * DefaultClaim;

task automatic test_probe_reserve_return();
  l0_fields_t held[ProbeHeld];
  l0_fields_t refused;
  l0_fields_t taken[2];
  l0_fields_t slots[9];
  logic [15:0] trace;
  longint offset;
  longint start;
  longint m;
  int free;
  int available;
  int compared;
  boot();
  apb_write(RegReactionTime, 4000);
  set_reserve(0, ProbeLeft);
  start_run();
  start = now() + 2;
  for (int index = 0; index < int'(ProbeHeld); index++) begin
    held[index] = new_l0();
    trig_at(start + 2 * index, TRIG_L0, held[index]);
  end
  repeat (40) @(posedge clk);
  read_pages(free, available);
  check(available == ProbeLeft, $sformatf(
        "available pages %0d with four events waiting for L1, expected %0d", available, ProbeLeft));
  check(busy, "stimulus: busy low with 32 available pages against a threshold of 140");

  // L1R in m, L0s in m + 1 and m + 2
  probe_align(offset);
  m = u_model.cycle + 4;
  refused = new_l0();
  taken[0] = new_l0();
  trig_at(m - offset, TRIG_L1R, held[0]);
  trig_at(m + 1 - offset, TRIG_L0, refused);
  trig_at(m + 2 - offset, TRIG_L0, taken[0]);
  probe_busy_trace(m, 8, trace);
  check(trace[7:0] == 8'hFF, $sformatf(
        "busy %08b in cycles m to m + 7 (m on the right), expected high throughout", trace[7:0]));
  probe_expect_message(TRIG_L0, refused.evt, m + 1);
  probe_expect_message(TRIG_L0, taken[0].evt, m + 2);
  expect_model_viol(VIOL_L0_NO_RES, 1);

  // L1R in m, L0 in m + 3
  probe_align(offset);
  m = u_model.cycle + 4;
  taken[1] = new_l0();
  trig_at(m - offset, TRIG_L1R, held[1]);
  trig_at(m + 3 - offset, TRIG_L0, taken[1]);
  probe_busy_trace(m, 8, trace);
  check(trace[7:0] == 8'b1110_1111, $sformatf(
        "busy %08b in cycles m to m + 7 (m on the right), expected low in m + 4 only", trace[7:0]));
  probe_expect_message(TRIG_L0, taken[1].evt, m + 3);
  expect_model_viol(VIOL_L0_NO_RES, 1);
  read_pages(free, available);
  check(available == ProbeLeft, $sformatf(
        "available pages %0d after the two rounds, expected %0d", available, ProbeLeft));

  // the two taken events are read out, the others end at L1
  start = now() + 2;
  for (int index = 2; index < int'(ProbeHeld); index++)
    trig_at(start + 2 * index, TRIG_L1R, held[index]);
  plan_all(40, 0);
  for (int index = 0; index < 2; index++) begin
    trig_at(start + 20 + 2 * index, TRIG_L1A, taken[index]);
    trig_at(start + 1000 + 2 * index, TRIG_L2A, taken[index]);
    send_sections(taken[index], start + 100);
  end
  drain();
  compared = u_scoreboard.compared;
  check(compared == 2, $sformatf("%0d fragments, expected 2", compared));

  // eight events of one link take every slot, L1R in s and an L0 in s + 1
  apb_write(RegLinkEn, 32'h001);
  repeat (4) @(posedge clk);
  start = now() + 2;
  for (int index = 0; index < 8; index++) begin
    slots[index] = new_l0();
    trig_at(start + 2 * index, TRIG_L0, slots[index]);
  end
  repeat (40) @(posedge clk);
  check(u_model.in_flight == 8, "stimulus: the slots are not all taken");
  probe_align(offset);
  m = u_model.cycle + 4;
  slots[8] = new_l0();
  trig_at(m - offset, TRIG_L1R, slots[0]);
  trig_at(m + 1 - offset, TRIG_L0, slots[8]);
  repeat (10) @(posedge clk);
  probe_expect_message(TRIG_L0, slots[8].evt, m + 1);
  expect_model_viol(VIOL_L0_NO_RES, 1);
  start = now() + 2;
  for (int index = 1; index < 8; index++) trig_at(start + 2 * index, TRIG_L1R, slots[index]);
  trig_at(start + 20, TRIG_L1A, slots[8]);
  trig_at(start + 1000, TRIG_L2A, slots[8]);
  plan_all(40, 0);
  plan_mask = 12'h001;
  send_sections(slots[8], start + 100);
  drain();
  check(u_scoreboard.compared == 3, $sformatf("%0d fragments, expected 3", u_scoreboard.compared));
  check_counters();
endtask

// L2 ACCEPTS AROUND THE L1 DECISION
// An L2A one cycle before the L1A of its event, and one cycle after an L1A, an L1R
// and another L2A of its event.
task automatic test_probe_l2a_edges();
  l0_fields_t fields[5];
  longint offset;
  longint start;
  longint at;
  boot();
  apb_write(RegLinkEn, 32'h00F);
  start_run();
  plan_all(30, 0);
  plan_mask = 12'h00F;
  probe_align(offset);
  start = u_model.cycle + 10;
  for (int index = 0; index < 5; index++) begin
    fields[index] = new_l0();
    trig_at(start + 4 * index - offset, TRIG_L0, fields[index]);
  end

  // an L2A before the L1A is dropped, and the event is accepted by the next one
  at = start + 100;
  trig_at(at - 1 - offset, TRIG_L2A, fields[0]);
  trig_at(at - offset, TRIG_L1A, fields[0]);
  trig_at(at + 50 - offset, TRIG_L2A, fields[0]);
  send_sections(fields[0], at + 60 - offset);

  // an L2A in the cycle after the L1A
  at = start + 200;
  trig_at(at - offset, TRIG_L1A, fields[1]);
  trig_at(at + 1 - offset, TRIG_L2A, fields[1]);
  send_sections(fields[1], at + 60 - offset);

  // an L2A in the cycle after the L1R
  at = start + 300;
  trig_at(at - offset, TRIG_L1R, fields[2]);
  trig_at(at + 1 - offset, TRIG_L2A, fields[2]);

  // an L2R in the cycle after the L1A
  at = start + 400;
  trig_at(at - offset, TRIG_L1A, fields[3]);
  trig_at(at + 1 - offset, TRIG_L2R, fields[3]);
  send_sections(fields[3], at + 60 - offset);

  // a second L2A in the cycle after the first
  at = start + 500;
  trig_at(at - offset, TRIG_L1A, fields[4]);
  trig_at(at + 1 - offset, TRIG_L2A, fields[4]);
  trig_at(at + 2 - offset, TRIG_L2A, fields[4]);
  send_sections(fields[4], at + 60 - offset);
  drain();
  probe_expect_message(TRIG_L1A, fields[0].evt, start + 100);
  probe_expect_message(TRIG_L2A, fields[1].evt, start + 201);
  probe_expect_message(TRIG_L2A, fields[2].evt, start + 301);
  probe_expect_message(TRIG_L2R, fields[3].evt, start + 401);
  probe_expect_message(TRIG_L2A, fields[4].evt, start + 502);
  expect_model_viol(VIOL_L2_NOT_L1A, 1);
  expect_model_viol(VIOL_ORPHAN, 1);
  expect_model_viol(VIOL_DUPLICATE, 1);
  check(u_model.events_discarded == 1, $sformatf(
        "model check: %0d events discarded, hand-computed 1", u_model.events_discarded));
  check(u_scoreboard.compared == 3, $sformatf("%0d fragments, expected 3", u_scoreboard.compared));
  check_counters();
endtask

// L2 REJECT WHILE TEN LINKS ARE INSIDE THE SECTION OF ITS EVENT
// The reject is presented in cycle R. Links 0 and 1 send their header after it, link
// 2 its bunch word in R + 1, links 3, 4, 5, 9, 10 and 11 are inside the payload, link 6
// is between its END words and link 7 sends its second END in R + 1. Link 8 has
// closed before. The rejected sections are long enough that words stored after the
// reject would take more pages. The next event follows back to back on every link.
// Link 11 holds its END back, so the rejected event stays incomplete while PAGES is
// compared with the model.
task automatic test_probe_l2r_sections();
  l0_fields_t rejected;
  l0_fields_t accepted;
  link_in_t words[$];
  longint offset;
  longint start;
  longint reject_at;
  longint begin_at[NumLinks];
  int length[NumLinks];
  int id;
  int free;
  int available;
  int streaming;
  boot();
  start_run();
  daq_always_ready();
  rejected = new_l0();
  accepted = new_l0();
  probe_align(offset);
  start = u_model.cycle + 10;
  reject_at = start + 600;
  trig_at(start - offset, TRIG_L0, rejected);
  trig_at(start + 4 - offset, TRIG_L0, accepted);
  trig_at(start + 100 - offset, TRIG_L1A, rejected);
  trig_at(start + 104 - offset, TRIG_L1A, accepted);
  trig_at(reject_at - offset, TRIG_L2R, rejected);
  trig_at(start + 2800 - offset, TRIG_L2A, accepted);

  // word k of a section is presented in begin_at + k, payload word j is word j + 3
  for (int link = 0; link < 2; link++) begin
    length[link]   = 300;
    begin_at[link] = reject_at + 10;
  end
  length[2]   = 300;
  begin_at[2] = reject_at - 1;
  for (int link = 3; link < 6; link++) begin
    length[link]   = 300;
    begin_at[link] = reject_at + 1 - (3 + 50);
  end
  length[6]   = 200;
  begin_at[6] = reject_at + 1 - (3 + 200);
  length[7]   = 200;
  begin_at[7] = reject_at + 1 - (3 + 201);
  length[8]   = 100;
  begin_at[8] = reject_at - 400;
  length[9]   = 250;
  begin_at[9] = reject_at + 1 - (3 + 200);
  for (int link = 10; link < 12; link++) begin
    length[link]   = 600;
    begin_at[link] = reject_at + 1 - (3 + 20);
  end
  for (int link = 0; link < int'(NumLinks); link++) begin
    section_opt_t opt;
    opt = plain(0);
    if (link == 6 || link == 11) opt.end_words = 0;
    words = {};
    build_section(words, rejected.evt, aligned(rejected.bc, link), length[link], opt);
    if (link == 6) words = {words, control(EndWord), control(16'h0000), control(EndWord)};
    if (link == 11) begin
      repeat (1200) words.push_back('0);
      words = {words, control(EndWord), control(EndWord)};
    end
    build_section(words, accepted.evt, aligned(accepted.bc, link), 40 + link, plain(0));
    link_add(link, begin_at[link] - offset, words);
  end

  // the model after the reject has acted
  probe_until(reject_at + 1, "reject");
  probe_expect_message(TRIG_L2R, rejected.evt, reject_at);
  id = probe_event_id(rejected.evt);
  check(id >= 0, "stimulus: the rejected event is not in the model");
  if (id >= 0) begin
    streaming = 0;
    foreach (u_model.lk_open[link]) begin
      if (u_model.lk_open[link] == id && u_model.lk_rejected[link] && u_model.lk_stored[link] > 0)
        streaming++;
    end
    check(streaming == 7, $sformatf(
          "stimulus: %0d links inside the payload or between the END words at the reject, planned 7",
          streaming
          ));
    check(u_model.lk_open[0] < 0 && u_model.lk_open[1] < 0,
          "stimulus: links 0 and 1 opened their sections before the reject");
    check(u_model.lk_open[2] == id && u_model.lk_stored[2] == 0,
          "stimulus: link 2 has not taken its header in the cycle of the reject");
    check(u_model.lk_end_seen[6], "stimulus: link 6 is not between its END words");
    check(u_model.events[id].closed[7] && u_model.events[id].length[7] == 200,
          "stimulus: link 7 did not close its section as the reject acted");
  end

  // every link but 11 has closed both sections and returned its unused claims
  repeat (900) @(posedge clk);
  id = probe_event_id(accepted.evt);
  check(id >= 0 && u_model.events[id].closed == 12'h7FF,
        "stimulus: the accepted event is not closed on links 0 to 10 alone");
  read_pages(free, available);
  check(free == u_model.free_pages && available == u_model.available_pages(), $sformatf(
        "PAGES free %0d available %0d with the rejected event incomplete, model %0d and %0d",
        free,
        available,
        u_model.free_pages,
        u_model.available_pages()
        ));
  drain();
  check(u_model.events_discarded == 1, "model check: the rejected event was not discarded");
  for (int link = 0; link < int'(NumLinks); link++) expect_model_link(link, LINK_EV_STRAY, 0);
  check(u_scoreboard.compared == 1, $sformatf("%0d fragments, expected 1", u_scoreboard.compared));
  check_counters();
endtask

// THE DAQ PAUSES FOR TWENTY EVENT TIMES WHILE THE SLOTS FILL UP
// One accepted event every 600 cycles. With nothing read out, seven events in flight
// leave the slot reserve, the eighth is taken inside it and the ninth and tenth are
// refused.
task automatic test_probe_pause_slots();
  l0_fields_t fields;
  logic [31:0] value;
  longint start;
  int fragments;
  boot();
  start_run();
  daq_always_ready();
  u_sink.set_pause(1);
  repeat (4) @(posedge clk);
  start = now() + 2;
  for (int index = 0; index < 10; index++) begin
    fields = new_l0();
    plan_all(100, 0);
    send_event(fields, start + 600 * index, 100, TRIG_L1A, 1000, TRIG_L2A, 100);
  end
  fragments = u_sink.fragments_done;
  for (int waited = 0; waited < 12000; waited++) begin
    @(posedge clk);
    if (rdo_valid && rdo_word.first && u_sink.pause_sampled)
      fail("a first word was presented during the pause");
  end
  check(u_sink.fragments_done == fragments && !u_sink.in_fragment,
        "a fragment was sent during the pause");
  check(u_model.in_flight == 8 && u_model.exp_ids.size() == 8,
        "stimulus: the eight slots are not all holding accepted events");
  apb_read(RegSlots, value);
  check(value[3:0] == 0, $sformatf("SLOTS %0d with every slot waiting for the DAQ", value[3:0]));
  apb_read(ProbeRegStatus, value);
  check(value[StatusBusy] && value[4+BUSY_SLOT], $sformatf(
        "STATUS %08h with every slot waiting for the DAQ, expected busy with cause slot", value));
  u_sink.set_pause(0);
  drain();
  expect_model_viol(VIOL_L0_NO_RES, 2);
  check(u_scoreboard.compared == 8, $sformatf("%0d fragments, expected 8", u_scoreboard.compared));
  check_counters();
endtask

// LINK RESET IN MID-SECTION, THEN A HEADER IN THE FIRST CYCLE AFTER IT
// A link reset from the same state takes the same time, so a first pass measures the
// cycle D in which it is done (busy falls in D + 2), and the next passes repeat it
// with the header of the next event in D, where it is taken, and in D - 1, where it
// is discarded with the rest of its section. The model ends a link reset only where
// a test saw it end, after the words of that cycle, so the test ends the link's reset
// in the model just before D.
localparam int unsigned ProbeResetLink = 5;

task automatic probe_link_reset_pass(int pass, inout longint length);
  l0_fields_t first;
  l0_fields_t second;
  link_in_t head[$];
  link_in_t words[$];
  longint offset;
  longint start;
  longint access;
  longint header_at;
  longint done;
  longint fell;
  logic [31:0] value;
  int stray;
  int compared;
  probe_boot();
  set_all_caps(512);
  start_run();
  daq_always_ready();
  compared = u_scoreboard.compared;
  first = new_l0();
  second = new_l0();
  probe_align(offset);
  start = u_model.cycle + 10;
  if ((start - offset) % 2 != 0) start++;
  access = start + 300;
  trig_at(start - offset, TRIG_L0, first);
  trig_at(start + 4 - offset, TRIG_L0, second);
  trig_at(start + 100 - offset, TRIG_L1A, first);
  trig_at(start + 104 - offset, TRIG_L1A, second);
  trig_at(start + 1500 - offset, TRIG_L2A, first);
  trig_at(start + 1504 - offset, TRIG_L2A, second);
  plan_all(100, 0);
  plan_mask = ~(12'h1 << ProbeResetLink);
  send_sections(first, start + 200 - offset);
  plan_all(60, 0);
  plan_mask = ~(12'h1 << ProbeResetLink);
  send_sections(second, start + 200 - offset);

  // the link streams its first section through the reset, then the second section
  header_at = pass == 0 ? start + 700 : access + length - (pass == 2 ? 1 : 0);
  build_section(head, first.evt, aligned(first.bc, ProbeResetLink), 400, plain(0));
  while (head.size() > header_at - (start + 200)) void'(head.pop_back());
  while (head.size() < header_at - (start + 200)) head.push_back('0);
  build_section(words, second.evt, aligned(second.bc, ProbeResetLink), 60, plain(0));
  head = {head, words};
  if (pass == 2) begin
    repeat (200) head.push_back('0);
    build_section(head, second.evt, aligned(second.bc, ProbeResetLink), 60, plain(0));
  end
  link_add(ProbeResetLink, start + 200 - offset, head);

  probe_write_at(access, RegLinkReset, 32'h1 << ProbeResetLink, offset);

  // STATUS in D - 1 (second pass) and in D (third pass): the bit of the link falls in
  // D and RECOVERY_BUSY in D + 1
  if (pass > 0) begin
    done = access + length;
    fork
      begin
        probe_until(done - 1, "link reset end");
        u_model.lk_in_reset[ProbeResetLink] = 0;
        probe_until(done, "link reset end");
        u_model.recovery_over();
      end
      begin
        probe_read_at(done - 2 + pass, ProbeRegStatus, value);
        check(value[16+ProbeResetLink] == (pass == 1) && value[ProbeStatusRecoveryBusy], $sformatf(
              "STATUS %08h in D%s of the link reset, expected LINK_RESET_ACTIVE[%0d] %0d and RECOVERY_BUSY 1",
              value,
              pass == 1 ? " - 1" : "",
              ProbeResetLink,
              pass == 1
              ));
      end
    join
  end
  if (pass == 0) begin
    probe_until(access + 2, "busy rise");
    check(u_model.port_busy_before, "busy low in A + 2 of the link reset");
  end
  fell = -1;
  for (int waited = 0; waited < 100 && fell < 0; waited++) begin
    @(posedge clk);
    #1;
    if (!u_model.port_busy_before) fell = u_model.cycle;
  end
  check(fell >= 0, "busy did not fall after the link reset");
  if (pass == 0) length = fell - 2 - access;
  else
    check(fell - 2 - access == length, $sformatf(
          "stimulus: the link reset took %0d cycles in pass %0d, %0d in the first",
          fell - 2 - access,
          pass,
          length
          ));

  // the stray words once the section sent first has passed
  if (pass > 0) begin
    probe_until(header_at + 165, "stray count");
    stray = u_model.link_count[ProbeResetLink][LINK_EV_STRAY];
    expect_range(RegLinkErr + 16'(32 * ProbeResetLink + 4 * LINK_EV_STRAY), stray, stray, $sformatf(
                 "LINK_ERR[%0d][6] in pass %0d before a second section", ProbeResetLink, pass));
  end
  drain();

  // words of the first section from A to D - 1 (D - 2) are stray, and so is the
  // whole second section when it starts in D - 1
  stray = int'(header_at - access);
  if (pass == 2) stray += 3 + 60 + 2;
  if (pass > 0) expect_model_link(ProbeResetLink, LINK_EV_STRAY, stray);
  check(u_scoreboard.compared == compared + 2, $sformatf(
        "%0d fragments in pass %0d, expected 2", u_scoreboard.compared - compared, pass));
  check_counters();
endtask

task automatic test_probe_link_reset_edge();
  longint length;
  length = 0;
  for (int pass = 0; pass < 3; pass++) probe_link_reset_pass(pass, length);
  $display("link reset in mid-section: D is %0d cycles after A", length);
endtask

// BUILDER RESET WITH THE STREAM HELD INSIDE A FRAGMENT, THEN DAQ READY IN D + 1
// As for the link reset, a first pass measures D, and the second one raises rdo_ready
// and presents an L0 in D + 1. The word held on the stream since before the reset
// must be transferred in D + 1.
task automatic probe_builder_reset_pass(int pass, inout longint length);
  l0_fields_t fields[3];
  l0_fields_t later;
  longint offset;
  longint start;
  longint access;
  longint done;
  longint fell;
  int compared;
  int aborted;
  probe_boot();
  set_all_caps(512);
  start_run();
  daq_always_ready();
  compared = u_scoreboard.compared;
  aborted  = u_scoreboard.aborted;
  probe_align(offset);
  start = u_model.cycle + 10;
  if ((start - offset) % 2 != 0) start++;
  access = start + 2500;
  for (int index = 0; index < 3; index++) begin
    fields[index] = new_l0();
    plan_all(index == 0 ? 400 : 100, 0);
    send_event(fields[index], start + 4 * index - offset, 100, TRIG_L1A, 1000, TRIG_L2A, 100);
  end
  while (!(u_sink.in_fragment && u_sink.current.size() >= 100) && u_model.cycle < access - 100)
    @(posedge clk);
  check(u_sink.in_fragment, "stimulus: the first fragment is not on the stream");
  daq_backpressure(0, 0, 1);
  later = new_l0();
  probe_until(access - 3, "builder reset");
  check(u_model.read_active && u_model.exp_ids.size() == 3 && u_sink.in_fragment,
        "stimulus: the reset does not meet one fragment on the stream and two more waiting");
  probe_write_at(access, RegCmd, 32'h1 << CmdBuilderReset, offset);
  if (pass == 0) begin
    probe_until(access + 2, "busy rise");
    check(u_model.port_busy_before, "busy low in A + 2 of the builder reset");
  end else begin
    done = access + length;
    trig_at(done + 1 - offset, TRIG_L0, later);
    probe_until(done, "builder reset end");
    u_model.recovery_over();
    daq_always_ready();
    @(negedge clk);
    #1;
    check(rdo_valid && rdo_ready, $sformatf(
          "no transfer in D + 1 of the builder reset (rdo_valid %b, rdo_ready %b)",
          rdo_valid,
          rdo_ready
          ));
  end
  fell = -1;
  for (int waited = 0; waited < 10000 && fell < 0; waited++) begin
    @(posedge clk);
    #1;
    if (!u_model.port_busy_before) fell = u_model.cycle;
  end
  check(fell >= 0, "busy did not fall after the builder reset");
  if (pass == 0) begin
    length = fell - 2 - access;
    u_model.recovery_over();
    daq_always_ready();
  end else begin
    check(fell - 2 - access == length, $sformatf(
          "stimulus: the builder reset took %0d cycles in the second pass, %0d in the first",
          fell - 2 - access,
          length
          ));
    probe_expect_message(TRIG_L0, later.evt, done + 1);
    trig_at(now() + 100, TRIG_L1A, later);
    trig_at(now() + 1000, TRIG_L2A, later);
    plan_all(50, 0);
    send_sections(later, now() + 200);
  end
  drain();
  check(u_scoreboard.aborted == aborted + 1, $sformatf(
        "%0d fragments cut in pass %0d, expected 1", u_scoreboard.aborted - aborted, pass));
  check(u_scoreboard.compared == compared + 3 + pass, $sformatf(
        "%0d fragments in pass %0d, the cut one included, expected %0d",
        u_scoreboard.compared - compared,
        pass,
        3 + pass
        ));
  check_counters();
endtask

task automatic test_probe_builder_reset_edge();
  longint length;
  length = 0;
  for (int pass = 0; pass < 2; pass++) probe_builder_reset_pass(pass, length);
  $display("builder reset with the stream held: D is %0d cycles after A", length);
endtask

// LINK DEADLINE AND THE WORDS OF ITS CYCLE
// The sections of the first event lack their END pair (links 0, 2, 3 and 5) or their
// second END (links 1 and 4). In the first cycle c in which the links see its
// deadline, link 0 gets the next HEADER and link 1 its second END, which both win,
// and link 2 a data word, which is stray. In c + 1 link 3 gets the next HEADER and
// link 4 its second END, which is stray. Link 5 gets a data word in c - 1, which is
// stored.
localparam int unsigned ProbeLinkTimeout = 100;  // bunches

// First deadline cycle of an L1A presented in model cycle l1a: the cycle after the one
// in which the bc_strobe cycles from l1a, that one excluded, reach LINK_TIMEOUT.
// Called just after a rising edge, where bc_strobe is that of the cycle just closed.
function automatic longint probe_deadline_cycle(longint l1a);
  longint at;
  longint age;
  bit strobe;
  strobe = bc_strobe ^ ((u_model.cycle - l1a) % 2 != 0);
  at = l1a;
  age = 0;
  while (age < longint'(ProbeLinkTimeout)) begin
    if (strobe) age++;
    strobe = !strobe;
    at++;
  end
  return at + 1;
endfunction

task automatic probe_words_at(int link, longint at, link_in_t words[$], longint offset);
  link_add(link, at - offset, words);
endtask

task automatic test_probe_deadline_edge();
  l0_fields_t first;
  l0_fields_t second;
  link_in_t words[$];
  link_in_t next[NumLinks][$];
  section_opt_t opt;
  longint offset;
  longint start;
  longint deadline;
  int id;
  boot();
  apb_write(RegLinkEn, 32'h03F);
  apb_write(RegLinkTimeout, ProbeLinkTimeout);
  start_run();
  first  = new_l0();
  second = new_l0();
  probe_align(offset);
  start = u_model.cycle + 10;
  trig_at(start - offset, TRIG_L0, first);
  trig_at(start + 4 - offset, TRIG_L0, second);
  trig_at(start + 40 - offset, TRIG_L1A, first);
  trig_at(start + 120 - offset, TRIG_L1A, second);
  trig_at(start + 1000 - offset, TRIG_L2A, first);
  trig_at(start + 1004 - offset, TRIG_L2A, second);
  for (int link = 0; link < 6; link++) begin
    opt = plain(0);
    opt.end_words = link == 1 || link == 4 ? 1 : 0;
    words = {};
    build_section(words, first.evt, aligned(first.bc, link), 20, opt);
    probe_words_at(link, start + 60, words, offset);
    build_section(next[link], second.evt, aligned(second.bc, link), 10, plain(0));
  end

  probe_until(start + 50, "deadline");
  probe_expect_message(TRIG_L1A, first.evt, start + 40);
  id = probe_event_id(first.evt);
  check(id >= 0 && u_model.events[id].level != 0, "stimulus: the first event is not L1-accepted");
  if (id < 0) return;
  deadline = probe_deadline_cycle(start + 40);
  $display("first deadline cycle %0d, L1A in %0d", deadline, start + 40);
  probe_words_at(0, deadline, next[0], offset);
  words = {control(EndWord), '0, '0, '0, '0, next[1]};
  probe_words_at(1, deadline, words, offset);
  words = {data_word(16'h2222), '0, '0, '0, '0, next[2]};
  probe_words_at(2, deadline, words, offset);
  probe_words_at(3, deadline + 1, next[3], offset);
  words = {control(EndWord), '0, '0, '0, next[4]};
  probe_words_at(4, deadline + 1, words, offset);
  words = {data_word(16'h5555), '0, '0, '0, '0, '0, next[5]};
  probe_words_at(5, deadline - 1, words, offset);

  // the model closes the sections in c and not before
  probe_until(deadline - 1, "deadline");
  check(u_model.events[id].closed[5:0] == 6'h00, $sformatf(
        "stimulus: links %06b closed the first event before the deadline",
        u_model.events[id].closed[5:0]
        ));
  probe_until(deadline, "deadline");
  check(u_model.events[id].closed[5:0] == 6'h3F, $sformatf(
        "stimulus: links %06b closed the first event in the deadline cycle, planned all six",
        u_model.events[id].closed[5:0]
        ));
  drain();
  expect_model_link(0, LINK_EV_NO_END, 1);
  expect_model_link(0, LINK_EV_TIMEOUT, 0);
  expect_model_link(1, LINK_EV_TIMEOUT, 0);
  for (int link = 2; link < 6; link++) expect_model_link(link, LINK_EV_TIMEOUT, 1);
  expect_model_link(2, LINK_EV_STRAY, 1);
  expect_model_link(3, LINK_EV_STRAY, 0);
  expect_model_link(4, LINK_EV_STRAY, 1);
  expect_model_link(5, LINK_EV_STRAY, 0);
  check(u_scoreboard.compared == 2, $sformatf("%0d fragments, expected 2", u_scoreboard.compared));
  check_counters();
endtask

// DISPATCH
function automatic bit probe_test(string name);
  return name inside {"top_probe_power_edge", "top_probe_run_clear_edge",
                      "top_probe_halt_clear_edge", "top_probe_reserve_return",
                      "top_probe_l2a_edges", "top_probe_l2r_sections", "top_probe_pause_slots",
                      "top_probe_link_reset_edge", "top_probe_builder_reset_edge",
                      "top_probe_deadline_edge"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_probe_power_edge": test_probe_power_edge();
    "top_probe_run_clear_edge": test_probe_run_clear_edge();
    "top_probe_halt_clear_edge": test_probe_halt_clear_edge();
    "top_probe_reserve_return": test_probe_reserve_return();
    "top_probe_l2a_edges": test_probe_l2a_edges();
    "top_probe_l2r_sections": test_probe_l2r_sections();
    "top_probe_pause_slots": test_probe_pause_slots();
    "top_probe_link_reset_edge": test_probe_link_reset_edge();
    "top_probe_builder_reset_edge": test_probe_builder_reset_edge();
    "top_probe_deadline_edge": test_probe_deadline_edge();
    default: ;
  endcase
  if (probe_test(test_name)) finish_test();
end
