// Tests of the event-time registers and of the counters that stop at their maximum,
// included in the body of tb_top.

localparam logic [31:0] LimitTop = 32'h0000_FFFF;  // a 16-bit figure stops here
localparam int unsigned LimitLongStall = 70_000;  // cycles, past 65,535
localparam int unsigned LimitSlack = 2;  // cycles either side of a spec bound
localparam int unsigned LimitCommandLag = 2;  // a message is registered, then acted on
localparam int unsigned LimitReadAhead = 64;  // fragment words the builder reads ahead
localparam int unsigned LimitAckLate = 32;  // slot return after the last word
localparam int unsigned LimitCloseLate = 48;  // close return after the closing word

// PORT MONITOR
// Times are rising edges counted here. Every input is sampled at the edge, so a
// difference of two of these times is a difference of port cycles.
longint limit_cycle;
longint limit_trig_at[string];  // kind and event counter
longint limit_word_at[NumLinks];  // last word other than IDLE
longint limit_transfer_at[$];  // every transfer of the current fragment

function automatic string limit_key(int kind, evt_cnt_t evt);
  return $sformatf("%0d %06h", kind, evt);
endfunction

initial begin
  while (!test_started) @(test_start);
  if (limit_test(test_name)) begin
    limit_cycle = 0;
    forever begin
      @(posedge clk);
      limit_cycle++;
      if (rst_n && trig_valid) limit_trig_at[limit_key(trig_msg.kind, trig_msg.evt)] = limit_cycle;
      for (int link = 0; link < int'(NumLinks); link++) begin
        if (link_in[link].valid && !(link_in[link].ctrl && link_in[link].data[15:12] == CTRL_IDLE))
          limit_word_at[link] = limit_cycle;
      end
      if (rdo_valid && rdo_ready) begin
        if (rdo_word.first) limit_transfer_at.delete();
        limit_transfer_at.push_back(limit_cycle);
      end
    end
  end
end

function automatic longint limit_message_at(int kind, evt_cnt_t evt);
  string key;
  key = limit_key(kind, evt);
  if (!limit_trig_at.exists(key)) return -1;
  return limit_trig_at[key];
endfunction

task automatic limit_measure(logic [15:0] addr, longint low, longint high, string name,
                             output logic [31:0] value);
  apb_read(addr, value);
  if (longint'(value) < low || longint'(value) > high)
    fail($sformatf("%s = %0d, expected %0d to %0d", name, value, low, high));
  else if (low != high) $display("%s = %0d, expected %0d to %0d", name, value, low, high);
endtask

task automatic limit_expect(logic [15:0] addr, longint low, longint high, string name);
  logic [31:0] value;
  limit_measure(addr, low, high, name, value);
endtask

task automatic limit_wait_fragments(int count, int limit = 200_000);
  int waited;
  waited = 0;
  while (u_sink.fragments_done < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (u_sink.fragments_done < count)
    fail($sformatf("%0d fragments on the stream, expected %0d", u_sink.fragments_done, count));
endtask

// READOUT TIME
// One event on link 0 with LimitRdoLength payload words. Its last page holds the last
// payload words, so the acknowledge cannot come before the transfer of the fragment
// word 64 words before the last payload word, and the slot is returned at the latest
// 32 cycles after the last word. The builder takes the command once the event is
// complete and at the latest when the first word is transferred.
localparam int unsigned LimitRdoLength = 1000;
localparam int unsigned LimitRdoStallAfter = 100;  // words transferred before the stall

// Returns the bounds of RDO_LAST for the readout just sent
task automatic limit_readout(int unsigned stall, output longint low, output longint high);
  l0_fields_t fields;
  longint l0_at;
  longint complete;
  int done;
  int last_payload;
  done   = u_sink.fragments_done;
  fields = new_l0();
  plan_all(0);
  plan_mask = 12'h001;
  plan_length[0] = LimitRdoLength;
  l0_at = now() + 2;
  send_event(fields, l0_at, 100, TRIG_L1A, 2000, TRIG_L2A, 100);

  // the DAQ holds the stream after the first words
  while (!(u_sink.in_fragment && u_sink.current.size() >= LimitRdoStallAfter) &&
         u_sink.fragments_done == done)
    @(posedge clk);
  if (stall > 0) begin
    daq_backpressure(0, 0, 1);
    repeat (stall) @(posedge clk);
    daq_always_ready();
  end
  limit_wait_fragments(done + 1);
  repeat (LimitAckLate + 8) @(posedge clk);

  check(limit_word_at[0] < limit_message_at(TRIG_L2A, fields.evt),
        "stimulus: the section closed after the L2 accept");
  complete = limit_message_at(TRIG_L2A, fields.evt) + 1;
  last_payload = HeaderWords + (LimitRdoLength + 1) / 2 - 1;
  check(limit_transfer_at.size() == HeaderWords + (LimitRdoLength + 1) / 2 + 1 + 1 + TrailerWords,
        $sformatf("stimulus: %0d transfers seen in the fragment", limit_transfer_at.size()));
  low  = limit_transfer_at[last_payload-LimitReadAhead] - limit_transfer_at[0] - LimitSlack;
  high = limit_transfer_at[$] + LimitAckLate - complete + LimitSlack;
  if (stall > 0) begin
    longint gap;
    gap = 0;
    for (int index = 1; index < limit_transfer_at.size(); index++)
    if (limit_transfer_at[index] - limit_transfer_at[index-1] > gap)
      gap = limit_transfer_at[index] - limit_transfer_at[index-1];
    check(gap >= stall, $sformatf("stimulus: longest gap %0d cycles, stall %0d", gap, stall));
  end
  if (low > longint'(LimitTop)) low = LimitTop;
  if (high > longint'(LimitTop)) high = LimitTop;
endtask

task automatic test_limit_rdo_time();
  longint low;
  longint high;
  logic [31:0] first_value;
  boot();
  apb_write(RegLinkEn, 32'h001);
  start_run();
  limit_expect(RegRdoLast, 0, 0, "RDO_LAST after reset");
  limit_expect(RegRdoMax, 0, 0, "RDO_MAX after reset");

  // a stall of 3,000 cycles, then none: the maximum keeps the first
  limit_readout(3000, low, high);
  limit_measure(RegRdoLast, low, high, "RDO_LAST after a 3,000-cycle stall", first_value);
  limit_expect(RegRdoMax, first_value, first_value, "RDO_MAX after one readout");
  limit_readout(0, low, high);
  limit_expect(RegRdoLast, low, high, "RDO_LAST without a stall");
  limit_expect(RegRdoMax, first_value, first_value, "RDO_MAX after a shorter readout");

  // a stall past 65,535 cycles stops both at 0xFFFF
  limit_readout(LimitLongStall, low, high);
  check(low == LimitTop, $sformatf("stimulus: lower bound %0d after the long stall", low));
  limit_expect(RegRdoLast, LimitTop, LimitTop, "RDO_LAST after a 70,000-cycle stall");
  limit_expect(RegRdoMax, LimitTop, LimitTop, "RDO_MAX after a 70,000-cycle stall");
  limit_readout(0, low, high);
  limit_expect(RegRdoLast, low, high, "RDO_LAST after the long stall");
  limit_expect(RegRdoMax, LimitTop, LimitTop, "RDO_MAX after a shorter readout");

  // cleared with the counters
  counter_clear();
  limit_expect(RegRdoLast, 0, 0, "RDO_LAST after COUNTER_CLEAR");
  limit_expect(RegRdoMax, 0, 0, "RDO_MAX after COUNTER_CLEAR");
  drain();
  check(u_scoreboard.compared == 4, $sformatf("%0d fragments, expected 4", u_scoreboard.compared));
  check_counters();
endtask

// ACQUISITION TIME
// Links 0 and 1, each section sent whole from its own start. The last section close
// comes no earlier than the word that closes it, and, like its unused claim, no
// later than 48 cycles after that word.
task automatic limit_acquire(int late, int kind, output longint low, output longint high);
  l0_fields_t fields;
  longint l0_at;
  longint l1a_at;
  longint close_at;
  int done;
  done   = u_sink.fragments_done;
  fields = new_l0();
  l0_at  = now() + 2;
  trig_at(l0_at, TRIG_L0, fields);
  trig_at(l0_at + 100, TRIG_L1A, fields);
  plan_all(0);
  plan_mask = 12'h001;
  plan_length[0] = 200;
  send_sections(fields, l0_at + 150);
  plan_mask = 12'h002;
  plan_length[1] = 60;
  send_sections(fields, l0_at + 100 + late);
  trig_at(l0_at + 2000, kind, fields);

  // the L2 decision is taken after both closes, then the builder takes the event
  while (!links_idle() || !u_trig.idle()) @(posedge clk);
  if (kind == TRIG_L2A) limit_wait_fragments(done + 1);
  repeat (300) @(posedge clk);
  l1a_at   = limit_message_at(TRIG_L1A, fields.evt);
  close_at = limit_word_at[0] > limit_word_at[1] ? limit_word_at[0] : limit_word_at[1];
  check(close_at < limit_message_at(kind, fields.evt) || late > 2000,
        "stimulus: a section closed after the L2 decision");
  low  = close_at - l1a_at - LimitCommandLag;
  high = close_at - l1a_at + LimitCloseLate + LimitSlack;
  if (low > longint'(LimitTop)) low = LimitTop;
  if (high > longint'(LimitTop)) high = LimitTop;
endtask

task automatic test_limit_acq_time();
  longint low;
  longint high;
  logic [31:0] largest;
  boot();
  apb_write(RegLinkEn, 32'h003);
  apb_write(RegLinkTimeout, 40_000);  // 80,000 cycles
  apb_write(RegL2Timeout, 50_000);
  start_run();
  limit_expect(RegAcqLast, 0, 0, "ACQ_LAST after reset");
  limit_expect(RegAcqMax, 0, 0, "ACQ_MAX after reset");

  // both links at once, then link 1 late by 3,000 cycles, then on time again
  limit_acquire(80, TRIG_L2A, low, high);
  limit_expect(RegAcqLast, low, high, "ACQ_LAST of an event on time");
  limit_acquire(3000, TRIG_L2A, low, high);
  limit_measure(RegAcqLast, low, high, "ACQ_LAST with link 1 late by 3,000 cycles", largest);
  limit_expect(RegAcqMax, largest, largest, "ACQ_MAX after the late event");
  limit_acquire(120, TRIG_L2A, low, high);
  limit_expect(RegAcqLast, low, high, "ACQ_LAST after the late event");
  limit_expect(RegAcqMax, largest, largest, "ACQ_MAX after an event on time");

  // a discarded event is also handed to the builder
  limit_acquire(1500, TRIG_L2R, low, high);
  limit_expect(RegAcqLast, low, high, "ACQ_LAST of a discarded event");

  // link 1 late by 70,000 cycles, inside its 80,000-cycle deadline
  limit_acquire(LimitLongStall, TRIG_L2A, low, high);
  check(low == LimitTop, $sformatf("stimulus: lower bound %0d for the late event", low));
  limit_expect(RegAcqLast, LimitTop, LimitTop, "ACQ_LAST with link 1 late by 70,000 cycles");
  limit_expect(RegAcqMax, LimitTop, LimitTop, "ACQ_MAX with link 1 late by 70,000 cycles");
  limit_acquire(80, TRIG_L2A, low, high);
  limit_expect(RegAcqLast, low, high, "ACQ_LAST after the 70,000-cycle event");
  limit_expect(RegAcqMax, LimitTop, LimitTop, "ACQ_MAX after an event on time");

  counter_clear();
  limit_expect(RegAcqLast, 0, 0, "ACQ_LAST after COUNTER_CLEAR");
  limit_expect(RegAcqMax, 0, 0, "ACQ_MAX after COUNTER_CLEAR");
  drain();
  check(u_scoreboard.compared == 5, $sformatf("%0d fragments, expected 5", u_scoreboard.compared));
  check_counters();
endtask

// SATURATING COUNTERS
// Every word on a link outside a section is a stray word, and every decision for no
// event in flight is an ORPHAN, one of each a cycle.
localparam int unsigned LimitCount = 66_000;

task automatic limit_orphans(int count, longint at);
  l0_fields_t fields;
  fields = new_l0();
  fields.evt = 24'h80_0000;
  for (int index = 0; index < count; index++) trig_at(at + index, TRIG_L1A, fields);
endtask

task automatic limit_strays(int count, longint at);
  link_in_t words[$];
  for (int index = 0; index < count; index++) words.push_back(data_word(16'(index)));
  for (int link = 0; link < int'(NumLinks); link++) link_add(link, at, words);
endtask

task automatic limit_expect_counts(logic [31:0] expected, string when);
  limit_expect(RegViolCount + 16'(4 * VIOL_ORPHAN), expected, expected, $sformatf(
               "VIOL_COUNT[ORPHAN] %s", when));
  for (int link = 0; link < int'(NumLinks); link++)
    limit_expect(RegLinkErr + 16'(32 * link + 4 * LINK_EV_STRAY), expected, expected, $sformatf(
                 "LINK_ERR[%0d][stray] %s", link, when));
endtask

task automatic limit_quiet();
  while (!links_idle() || !u_trig.idle()) @(posedge clk);
  repeat (40) @(posedge clk);
endtask

task automatic test_limit_counters();
  boot();
  start_run();

  // just short of the top, one more, then past it
  limit_orphans(int'(LimitTop) - 1, now() + 2);
  limit_strays(int'(LimitTop) - 1, now() + 2);
  limit_quiet();
  limit_expect_counts(LimitTop - 1, "one short of 0xFFFF");
  limit_orphans(1, now() + 2);
  limit_strays(1, now() + 2);
  limit_quiet();
  limit_expect_counts(LimitTop, "at 0xFFFF");
  limit_orphans(LimitCount - int'(LimitTop), now() + 2);
  limit_strays(LimitCount - int'(LimitTop), now() + 2);
  limit_quiet();
  limit_expect_counts(LimitTop, $sformatf("after %0d", LimitCount));
  check_counters();

  // a clear starts them again from zero
  counter_clear();
  limit_expect_counts(0, "after COUNTER_CLEAR");
  limit_orphans(3, now() + 2);
  limit_strays(3, now() + 2);
  limit_quiet();
  limit_expect_counts(3, "three after the clear");
  check_counters();
endtask

// CODE-ERROR WORDS
// Thirty-three sections of link 0 at its cap of 2,048 words, every payload word with
// code_err, each event rejected after its section closes.
localparam int unsigned LimitCodeEvents = 33;
localparam int unsigned LimitCodeLength = 2048;

task automatic test_limit_code_errors();
  l0_fields_t fields;
  link_in_t words[$];
  longint l0_at;
  boot();
  apb_write(RegLinkEn, 32'h001);
  set_cap(0, LimitCodeLength);
  start_run();
  l0_at = now() + 2;
  for (int index = 0; index < int'(LimitCodeEvents); index++) begin
    fields = new_l0();
    trig_at(l0_at, TRIG_L0, fields);
    trig_at(l0_at + 100, TRIG_L1A, fields);
    trig_at(l0_at + 2300, TRIG_L2R, fields);
    words = {};
    words.push_back(control({4'h1, 4'h0, fields.evt[23:16]}));
    words.push_back(data_word(fields.evt[15:0]));
    words.push_back(data_word({4'h0, aligned(fields.bc, 0)}));
    for (int word = 0; word < int'(LimitCodeLength); word++)
    words.push_back(data_word(16'(random32()), 1'b1));
    words.push_back(control(EndWord));
    words.push_back(control(EndWord));
    link_add(0, l0_at + 120, words);
    l0_at += LimitCodeLength + 40;
  end
  drain();
  limit_expect(RegLinkErr + 16'(4 * LINK_EV_CODE_ERR), LimitTop, LimitTop,
               "LINK_ERR[0][code error] after 67,584 words");
  limit_expect(RegLinkErr + 16'(4 * LINK_EV_SECTION), LimitCodeEvents, LimitCodeEvents,
               "LINK_ERR[0][sections]");
  limit_expect(RegEventsDiscarded, LimitCodeEvents, LimitCodeEvents, "EVENTS_DISCARDED");
  check_counters();
endtask

// DISPATCH
function automatic bit limit_test(string name);
  return name inside {"top_limit_rdo_time", "top_limit_acq_time", "top_limit_counters",
                      "top_limit_code_errors"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_limit_rdo_time": test_limit_rdo_time();
    "top_limit_acq_time": test_limit_acq_time();
    "top_limit_counters": test_limit_counters();
    "top_limit_code_errors": test_limit_code_errors();
    default: ;
  endcase
  if (limit_test(test_name)) finish_test();
end
