// Tests of recovery, run clear, pattern injector, trigger log and FSM snapshots,
// included in the body of tb_top.

// REGISTERS AND BITS
localparam logic [15:0] RegSnapshotBase = 16'h00A0;
localparam logic [15:0] RegSnapStatus = 16'h00B4;
localparam logic [15:0] RegInjCtrl = 16'h0280;
localparam logic [15:0] RegLogRow = 16'h2000;
localparam logic [15:0] RegLogStatus = 16'h2800;
localparam logic [15:0] RegLogDrops = 16'h2804;
localparam logic [15:0] RegFvInfo = 16'h2810;
localparam logic [15:0] RegFvEvt = 16'h2814;
localparam logic [15:0] RegFvBc = 16'h2818;
localparam logic [15:0] RegFvOrbit = 16'h281C;
localparam logic [15:0] RegFvClass = 16'h2820;
localparam logic [15:0] RegFvStamp = 16'h2830;
localparam logic [15:0] RegPattern = 16'h4000;
localparam int unsigned CmdBitRunClear = 3;
localparam int unsigned CmdBitSnapshot = 4;
localparam int unsigned StatusBitRunClearActive = 11;
localparam int unsigned StatusBitRecoveryBusy = 12;
localparam int unsigned StatusBitCauseRecovery = 4 + BUSY_RECOVERY;
localparam int unsigned IrqBitRunClearDone = 5;
localparam int unsigned IrqBitLogOverflow = 6;
localparam int unsigned WindowWait = 2;  // access phase cycles before PREADY in a RAM window
localparam int unsigned RunClearLimit = 800;  // free-list fill plus six cycles, with margin

// SLOT STATES OF THE SNAPSHOT
localparam logic [2:0] SlotFree = 3'd0;
localparam logic [2:0] SlotWaitL1 = 3'd1;
localparam logic [2:0] SlotAcquire = 3'd2;
localparam logic [2:0] SlotStored = 3'd3;
localparam logic [2:0] SlotReadout = 3'd4;
localparam logic [2:0] SlotDiscard = 3'd5;

// RECOVERY CONTROLLER, READOUT AND ALLOCATOR STATES
localparam logic [3:0] RecoveryIdle = 4'd0;
localparam logic [3:0] RecoveryRunFill = 4'd5;
localparam logic [2:0] ReadoutOpen = 3'd1;
localparam logic [3:0] AllocFill = 4'd0;
localparam logic [3:0] AllocReady = 4'd2;

// HELPERS
task automatic feature_expect(logic [15:0] addr, logic [31:0] mask, logic [31:0] expected,
                              string name);
  logic [31:0] value;
  apb_read(addr, value);
  check((value & mask) === (expected & mask), $sformatf(
        "%s reads %08h, expected %08h under mask %08h", name, value, expected, mask));
endtask

// A request write whose refusal the test states from the recovery rules; the model
// must agree, and the design must answer the same.
task automatic request_write(logic [15:0] addr, logic [31:0] data, bit refused, string name);
  bit model_refused;
  model_refused = u_model.write_refused(addr, data, 4'hF, 2);
  check(model_refused == refused, $sformatf(
        "model check: %s refused %b, expected %b", name, model_refused, refused));
  u_apb.write(addr, data, refused);
endtask

task automatic stimulus_flush();
  links_flush();
  u_trig.flush();
  trig_requests.delete();
endtask

function automatic bit all_links_open(link_mask_t mask);
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (mask[link] && u_model.lk_open[link] < 0) return 0;
  end
  return 1;
endfunction

// Waits for busy to rise and fall, and returns in the first cycle in which busy is low
task automatic busy_episode(string what, int rise_limit, int fall_limit, output longint length);
  longint start;
  start = cycle;
  while (!busy && cycle - start < rise_limit) @(posedge clk);
  check(busy, $sformatf("%s: busy did not rise within %0d cycles", what, rise_limit));
  while (busy && cycle - start < fall_limit) @(posedge clk);
  check(!busy, $sformatf("%s: busy still high after %0d cycles", what, fall_limit));
  length = cycle - start;
endtask

// STATUS.RECOVERY_BUSY against the model's window for the end of the request
task automatic check_recovery_status(logic [31:0] value, string what);
  if (value[StatusBitRecoveryBusy] && !u_model.read_recovery_high)
    fail($sformatf(
         "%s: STATUS.RECOVERY_BUSY high in model cycle %0d, after the latest end %0d",
         what,
         u_model.read_cycle,
         u_model.request_end_high
         ));
  if (!value[StatusBitRecoveryBusy] && u_model.read_recovery_low)
    fail($sformatf(
         "%s: STATUS.RECOVERY_BUSY low in model cycle %0d, before the earliest end %0d",
         what,
         u_model.read_cycle,
         u_model.request_end_low
         ));
endtask

task automatic wait_recovery_idle(string what, int limit = 4000);
  logic [31:0] value;
  longint start;
  start = cycle;
  do begin
    apb_read(RegStatus, value);
    check_recovery_status(value, what);
  end while (value[StatusBitRecoveryBusy] && cycle - start < limit);
  check(!value[StatusBitRecoveryBusy], $sformatf(
        "%s: STATUS.RECOVERY_BUSY still set after %0d cycles", what, limit));
endtask

// RUN CLEAR
longint run_clear_cycle;

task automatic run_clear_issue();
  apb_write(RegCmd, 32'h1 << CmdBitRunClear);
  run_clear_cycle = cycle;
  stimulus_flush();
endtask

task automatic check_during_run_clear();
  logic [31:0] value;
  repeat (6) @(posedge clk);
  apb_read(RegStatus, value);
  check(value[StatusBitRunClearActive], "STATUS.RUN_CLEAR_ACTIVE low during a run clear");
  check(value[StatusBitRecoveryBusy], "STATUS.RECOVERY_BUSY low during a run clear");
  check(value[StatusBitCauseRecovery], "busy cause recovery low during a run clear");
  check(value[StatusBusy], "STATUS.BUSY low during a run clear");
  check(!value[StatusFillDone], "STATUS.FILL_DONE high during a run clear");
endtask

// Returns in the first cycle after the run clear, with the model told of its end
task automatic run_clear_finish(int limit = RunClearLimit);
  longint length;
  busy_episode("run clear", 8, limit, length);
  busy_cycles = 0;
  $display("run clear: %0d cycles from the write to busy low", cycle - run_clear_cycle);
endtask

task automatic check_after_run_clear();
  logic [31:0] value;
  apb_read(RegStatus, value);
  check(!value[StatusBitRunClearActive], "STATUS.RUN_CLEAR_ACTIVE set after the run clear");
  check(!value[StatusBitRecoveryBusy], "STATUS.RECOVERY_BUSY set after the run clear");
  check(value[StatusFillDone], "STATUS.FILL_DONE low after the run clear");
  check(!value[StatusHalted], "STATUS.HALTED set after the run clear");
  apb_read(RegIrqStatus, value);
  check(value[IrqBitRunClearDone], "IRQ_STATUS.RUN_CLEAR_DONE not set after the run clear");
endtask

// TRAFFIC PIECES
task automatic events_long(ref l0_fields_t fields[$], input int count, input longint start,
                           input int spacing, input int low, input int high,
                           input link_mask_t mask = '1);
  for (int index = 0; index < count; index++) begin
    fields.push_back(new_l0());
    plan_all(0, 0);
    plan_mask = mask;
    for (int link = 0; link < int'(NumLinks); link++) plan_length[link] = random_range(low, high);
    send_event(fields[$], start + spacing * index, 100, TRIG_L1A, 2400, TRIG_L2A, 100);
  end
endtask

task automatic wait_mid_traffic(link_mask_t mask, bit need_fragment, int limit = 200000);
  longint start;
  start = cycle;
  while (!(all_links_open(
      mask
  ) && (!need_fragment || u_sink.in_fragment && u_sink.current.size() >= 40)) &&
      cycle - start < limit)
    @(posedge clk);
  check(all_links_open(mask), "stimulus: sections not open on every link");
  if (need_fragment) check(u_sink.in_fragment, "stimulus: no fragment on the stream");
endtask

task automatic short_run(int events, int low = 50, int high = 300);
  traffic_t traffic;
  traffic = traffic_default();
  traffic.events = events;
  traffic.l0_per_bunch = 0.003;
  traffic.size_min = low;
  traffic.size_max = high;
  traffic_stop = 0;
  run_traffic(traffic);
endtask

// RUN CLEAR UNDER TRAFFIC (R11)
task automatic test_run_clear_traffic();
  l0_fields_t fields[$];
  l0_fields_t late;
  link_in_t words[$];
  int compared;
  boot();
  start_run();
  daq_backpressure(60, 0, 1);
  events_long(fields, 5, now() + 2, 800, 300, 600);
  wait_mid_traffic('1, 1);
  daq_backpressure(0, 0, 1);
  repeat (2) @(posedge clk);
  run_clear_issue();
  check_during_run_clear();
  repeat (20) @(posedge clk);
  daq_always_ready();
  run_clear_finish();
  check_after_run_clear();
  check_counters();
  compared = u_scoreboard.compared;
  check(u_scoreboard.aborted == 1, $sformatf(
        "%0d aborted fragments after the run clear, expected 1", u_scoreboard.aborted));

  // late messages and data of the dropped events are orphans and stray words
  late = fields[1];
  trig_at(now() + 10, TRIG_L2A, late);
  trig_at(now() + 30, TRIG_L1A, fields[4]);
  build_section(words, fields[3].evt, aligned(fields[3].bc, 2), 20, plain(0));
  link_add(2, now() + 40, words);
  repeat (200) @(posedge clk);

  // Count the orphans before the next run. An L0 of that run can come inside the
  // reaction time and be refused, and its decisions are orphans as well.
  check(u_model.viol_count[VIOL_ORPHAN] == 2, $sformatf(
        "model check: %0d orphans after the run clear, expected 2", u_model.viol_count[VIOL_ORPHAN]
        ));

  // a full run, the first L0 out of sequence
  next_evt += 24'd100;
  daq_backpressure(80, 0, 1);
  short_run(20, 100, 500);
  drain();
  check(u_model.viol_count[VIOL_EVT_SEQUENCE] == 0,
        "model check: EVT_SEQUENCE after the run clear");
  check(u_scoreboard.compared > compared + 10, $sformatf(
        "%0d fragments after the run clear", u_scoreboard.compared - compared));
  check_counters();
endtask

// RUN CLEAR ALONE, THEN A MESSAGE, A LINK WORD AND AN APB ACCESS IN THE FIRST CYCLE
task automatic test_run_clear_alone();
  l0_fields_t fields[$];
  l0_fields_t first;
  link_in_t word[$];
  logic [31:0] value;
  int taken;
  boot();
  set_all_caps(512);
  start_run();
  events_long(fields, 3, now() + 2, 300, 200, 400);
  wait_mid_traffic('1, 0);
  run_clear_issue();
  check_during_run_clear();
  run_clear_finish();
  taken = u_model.l0_taken;

  // first cycle after the run clear
  first = new_l0();
  first.evt = fields[2].evt + 24'd9;
  next_evt = first.evt + 24'd1;
  trig_at(now() + 1, TRIG_L0, first);
  word = {data_word(16'h1234)};
  link_add(4, now() + 1, word);
  apb_read(RegStatus, value);
  check(!value[StatusBitRunClearActive] && !value[StatusBitRecoveryBusy] && value[StatusFillDone],
        $sformatf("STATUS %08h in the first cycles after the run clear", value));
  apb_read(RegIrqStatus, value);
  check(value[IrqBitRunClearDone], "IRQ_STATUS.RUN_CLEAR_DONE not set after the run clear");
  apb_write(RegIrqEnable, 32'h1 << IrqBitRunClearDone);
  repeat (3) @(posedge clk);
  check(irq, "irq low with IRQ_STATUS.RUN_CLEAR_DONE set and enabled");
  apb_write(RegIrqStatus, 32'h1 << IrqBitRunClearDone);
  repeat (3) @(posedge clk);
  check(!irq, "irq high after RUN_CLEAR_DONE was cleared");
  apb_write(RegIrqEnable, 32'h0);

  // the L0 is taken and its event completes
  trig_at(now() + 100, TRIG_L1A, first);
  trig_at(now() + 1000, TRIG_L2A, first);
  plan_all(150, 5);
  send_sections(first, now() + 200);
  drain();
  check(u_model.l0_taken == taken + 1, "model check: the L0 after the run clear was not taken");
  check(u_model.link_count[4][LINK_EV_STRAY] == 1, $sformatf(
        "model check: link 4 counts %0d stray words after the run clear, expected 1",
        u_model.link_count[4][LINK_EV_STRAY]
        ));
  check(u_model.viol_count[VIOL_EVT_SEQUENCE] == 0,
        "model check: EVT_SEQUENCE for the first L0 after the run clear");
  check_counters();
endtask

// LINK RESET ALONE
task automatic test_link_reset_alone();
  l0_fields_t fields[$];
  l0_fields_t later;
  link_in_t words[$];
  link_in_t head[$];
  logic [31:0] value;
  longint length;
  longint start;
  boot();
  set_all_caps(512);
  start_run();
  start = now() + 2;
  events_long(fields, 3, start, 60, 300, 450, 12'hFDF);
  build_section(words, fields[0].evt, aligned(fields[0].bc, 5), 300, plain(0));
  for (int index = 0; index < 103; index++) head.push_back(words[index]);
  link_add(5, start + 200, head);
  while (now() < start + 450) @(posedge clk);
  check(u_model.lk_open[5] >= 0, "stimulus: link 5 has no open section");

  request_write(RegLinkReset, 32'h1 << 5, 0, "LINK_RESET");
  busy_episode("link reset", 8, 2000, length);
  u_model.recovery_over();

  // first cycle after: the next section of link 5, an L0 and a read
  words = {};
  build_section(words, fields[1].evt, aligned(fields[1].bc, 5), 320, plain(0));
  link_add(5, now() + 1, words);
  later = new_l0();
  trig_at(now() + 1, TRIG_L0, later);
  apb_read(RegStatus, value);
  check(!value[StatusBitRecoveryBusy] && value[27:16] == 12'h0, $sformatf(
        "STATUS %08h in the first cycles after the link reset", value));
  apb_read(RegIrqStatus, value);
  check(value[IrqLinkResetDone], "IRQ_STATUS.LINK_RESET_DONE not set after the link reset");

  words = {};
  build_section(words, fields[2].evt, aligned(fields[2].bc, 5), 100, plain(0));
  link_add(5, now() + 400, words);
  trig_at(now() + 100, TRIG_L1A, later);
  trig_at(start + 2700, TRIG_L2A, later);
  plan_all(120, 0);
  send_sections(later, now() + 300);
  drain();
  check(u_scoreboard.compared == 4, $sformatf("%0d fragments, expected 4", u_scoreboard.compared));
  check_counters();
endtask

// BUILDER RESET ALONE
task automatic test_builder_reset_alone();
  l0_fields_t fields[$];
  l0_fields_t later;
  link_in_t words[$];
  logic [31:0] value;
  longint length;
  longint start;
  int waited;
  boot();
  set_all_caps(512);
  start_run();
  daq_backpressure(40, 0, 1);
  start = now() + 2;
  events_long(fields, 3, start, 60, 200, 500, 12'hFFE);
  plan_all(0, 0);
  plan_mask = 12'h001;
  plan_length[0] = 300;
  send_sections(fields[0], start + 300);
  send_sections(fields[1], start + 300);
  waited = 0;
  while (!(u_sink.in_fragment && u_sink.current.size() >= 200) && waited < 100000) begin
    @(posedge clk);
    waited++;
  end
  check(u_sink.in_fragment, "stimulus: the first fragment never started");

  request_write(RegCmd, 32'h1 << CmdBuilderReset, 0, "BUILDER_RESET");
  busy_episode("builder reset", 8, 4000, length);
  u_model.recovery_over();

  // first cycle after: link 0 of the third event, an L0 and a read
  words = {};
  build_section(words, fields[2].evt, aligned(fields[2].bc, 0), 250, plain(0));
  link_add(0, now() + 1, words);
  later = new_l0();
  trig_at(now() + 1, TRIG_L0, later);
  apb_read(RegStatus, value);
  check(!value[StatusBitRecoveryBusy] && !value[StatusBuilderResetActive], $sformatf(
        "STATUS %08h in the first cycles after the builder reset", value));
  apb_read(RegIrqStatus, value);
  check(value[IrqBuilderResetDone], "IRQ_STATUS.BUILDER_RESET_DONE not set");

  trig_at(now() + 100, TRIG_L1A, later);
  trig_at(now() + 1000, TRIG_L2A, later);
  plan_all(100, 0);
  send_sections(later, now() + 300);
  daq_always_ready();
  drain();
  check(u_scoreboard.aborted == 1, $sformatf(
        "%0d aborted fragments, expected 1", u_scoreboard.aborted));
  check(u_scoreboard.compared == 4, $sformatf("%0d fragments, expected 4", u_scoreboard.compared));
  check_counters();
endtask

// A big rejected event whose discard keeps a builder reset running
task automatic long_discard(output l0_fields_t fields);
  longint start;
  int id;
  set_all_caps(2048);
  set_reserve(1, 0);
  start_run();
  fields = new_l0();
  plan_all(2048, 0);
  start = now() + 2;
  send_event(fields, start, 100, TRIG_L1A, 0, NoDecision, 100);
  while (!(u_model.order.size() > 0 && u_model.events[u_model.order[0]].closed == '1) &&
         now() < start + 20000)
    @(posedge clk);
  check(u_model.order.size() > 0, "stimulus: the big event is gone");
  trig_at(now() + 1, TRIG_L2R, fields);
  while (!u_model.discard_active && now() < start + 30000) @(posedge clk);
  check(u_model.discard_active, "stimulus: the discard never started");
  repeat (20) @(posedge clk);
endtask

task automatic refused_requests(string during);
  logic [31:0] value;
  request_write(RegCmd, 32'h1 << CmdBitRunClear, 1, {"RUN_CLEAR during ", during});
  request_write(RegLinkReset, 32'h0000_0009, 1, {"LINK_RESET during ", during});
  request_write(RegCmd, 32'h1 << CmdHaltClear, 1, {"HALT_CLEAR during ", during});
  request_write(RegCmd, 32'h1 << CmdBuilderReset, 1, {"BUILDER_RESET during ", during});
  request_write(RegCmd, 32'h1 << CmdBuilderReset | 32'h1 << CmdCounterClear, 1, {
                "BUILDER_RESET with COUNTER_CLEAR during ", during});
  request_write(RegLinkReset, 32'h0, 0, {"empty LINK_RESET during ", during});
endtask

// RUN CLEAR REQUESTED DURING A BUILDER RESET
task automatic test_run_clear_during_builder_reset();
  l0_fields_t fields;
  logic [31:0] value;
  boot();
  long_discard(fields);
  request_write(RegCmd, 32'h1 << CmdBuilderReset, 0, "BUILDER_RESET");
  request_write(RegCmd, 32'h1 << CmdBitRunClear, 1, "RUN_CLEAR during the builder reset");
  apb_read(RegStatus, value);
  check(
      value[StatusBuilderResetActive] && value[StatusBitRecoveryBusy] &&
            !value[StatusBitRunClearActive],
      $sformatf("STATUS %08h during the builder reset after a refused run clear", value));
  wait_recovery_idle("builder reset");
  u_model.recovery_over();
  apb_read(RegIrqStatus, value);
  check(value[IrqBuilderResetDone] && !value[IrqBitRunClearDone], $sformatf(
        "IRQ_STATUS %08h after the builder reset", value));

  // now the run clear is taken
  request_write(RegCmd, 32'h1 << CmdBitRunClear, 0, "RUN_CLEAR after the builder reset");
  run_clear_cycle = cycle;
  check_during_run_clear();
  run_clear_finish();
  check_after_run_clear();
  check_idle();
  set_reserve(1, DefaultClaim);
  short_run(6);
  drain();
  check_counters();
endtask

// RUN CLEAR REQUESTED DURING A LINK RESET OF EVERY LINK
task automatic test_run_clear_during_link_reset();
  l0_fields_t fields[$];
  logic [31:0] value;
  boot();
  set_all_caps(512);
  start_run();
  events_long(fields, 2, now() + 2, 40, 400, 500);
  wait_mid_traffic('1, 0);
  request_write(RegLinkReset, 32'hFFF, 0, "LINK_RESET of every link");
  request_write(RegCmd, 32'h1 << CmdBitRunClear, 1, "RUN_CLEAR during the link reset");
  wait_recovery_idle("link reset");
  u_model.recovery_over();
  apb_read(RegIrqStatus, value);
  check(value[IrqLinkResetDone] && !value[IrqBitRunClearDone], $sformatf(
        "IRQ_STATUS %08h after the link reset", value));

  request_write(RegCmd, 32'h1 << CmdBitRunClear, 0, "RUN_CLEAR after the link reset");
  run_clear_cycle = cycle;
  stimulus_flush();
  run_clear_finish();
  check_after_run_clear();
  check_idle();
  short_run(6);
  drain();
  check_counters();
endtask

// RUN CLEAR WITH THE DAQ PAUSED AND NOT READY
task automatic test_run_clear_daq_paused();
  l0_fields_t fields[$];
  longint start;
  int aborted;
  boot();
  set_all_caps(512);
  start_run();
  daq_always_ready();
  events_long(fields, 3, now() + 2, 200, 300, 500);
  while (!(u_sink.in_fragment && u_sink.current.size() >= 100) && now() < 100000) @(posedge clk);
  check(u_sink.in_fragment, "stimulus: no fragment on the stream");
  daq_backpressure(0, 0, 1);
  u_sink.set_pause(1);
  repeat (4) @(posedge clk);
  start = cycle;
  run_clear_issue();
  run_clear_finish();
  check(cycle - start < RunClearLimit, "run clear waited for the readout stream");
  check(u_sink.in_fragment, "stimulus: the aborted fragment ended while the DAQ was stuck");
  check_after_run_clear();

  // new events queue behind the abort trailer
  short_run(3, 50, 100);
  wait_events_complete();
  repeat (500) @(posedge clk);
  check(u_sink.fragments_done == 0, "a fragment ended while the DAQ was stuck");
  daq_always_ready();
  repeat (200) @(posedge clk);
  u_sink.set_pause(0);
  drain();
  check(u_scoreboard.aborted == 1, $sformatf(
        "%0d aborted fragments, expected 1", u_scoreboard.aborted));
  check_counters();
endtask

// BUILDER RESET WITH THE DAQ STUCK
task automatic test_builder_reset_daq_stuck();
  l0_fields_t fields[$];
  logic [31:0] value;
  longint length;
  int free_pages;
  int available;
  int pages;
  boot();
  set_all_caps(512);
  start_run();
  daq_always_ready();
  events_long(fields, 3, now() + 2, 100, 200, 400);
  while (!(u_sink.in_fragment && u_sink.current.size() >= 300) && now() < 100000) @(posedge clk);
  check(u_sink.in_fragment, "stimulus: no fragment on the stream");
  daq_backpressure(0, 0, 1);
  wait_events_complete();
  repeat (50) @(posedge clk);

  check(u_model.read_active, "stimulus: no readout in the model at the builder reset");
  pages = 0;
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (u_model.events[u_model.read_id].mask[link])
      pages += section_pages(u_model.events[u_model.read_id].length[link]);
  end
  request_write(RegCmd, 32'h1 << CmdBuilderReset, 0, "BUILDER_RESET");
  busy_episode("builder reset with rdo_ready low", 8, 10000, length);
  $display("builder reset with rdo_ready low: busy for %0d cycles, bound %0d", length,
           200 + 20 * pages);
  check(length <= 200 + 20 * pages + 4, $sformatf(
        "builder reset took %0d cycles, more than 200 + 20 P with P = %0d", length, pages));
  u_model.recovery_over();
  apb_read(RegSlots, value);
  check(value[3:0] == NumSlots - u_model.in_flight, $sformatf(
        "SLOTS %0d after the builder reset, model %0d", value[3:0], NumSlots - u_model.in_flight));
  read_pages(free_pages, available);
  check(free_pages == u_model.free_pages && available == u_model.available_pages(), $sformatf(
        "PAGES free %0d available %0d after the builder reset, model %0d and %0d",
        free_pages,
        available,
        u_model.free_pages,
        u_model.available_pages()
        ));
  repeat (300) @(posedge clk);
  daq_always_ready();
  drain();
  check(u_scoreboard.aborted == 1, $sformatf(
        "%0d aborted fragments, expected 1", u_scoreboard.aborted));
  check(u_scoreboard.compared == 3, $sformatf("%0d fragments, expected 3", u_scoreboard.compared));
  check_counters();
endtask

// LINK RESET WHILE THE BUILDER READS THAT LINK'S SECTION OF AN EARLIER EVENT
task automatic test_link_reset_during_readout();
  l0_fields_t fields[$];
  l0_fields_t second;
  longint start;
  int first_word;
  int last_word;
  int id;
  boot();
  start_run();
  daq_backpressure(30, 0, 1);
  start = now() + 2;
  events_long(fields, 1, start, 0, 300, 400);
  while (!u_model.read_active && now() < start + 20000) @(posedge clk);
  check(u_model.read_active, "stimulus: the first readout never started");
  id = u_model.read_id;
  first_word = HeaderWords;
  for (int link = 0; link < 7; link++) first_word += (u_model.events[id].length[link] + 1) / 2 + 2;
  last_word = first_word + (u_model.events[id].length[7] + 1) / 2;

  // the next event streams into link 7 while the builder reads link 7 of the first
  while (u_model.read_active && u_model.read_word < first_word - 200) @(posedge clk);
  second = new_l0();
  plan_all(1000, 0);
  send_event(second, now() + 2, 100, TRIG_L1A, 2400, TRIG_L2A, 100);
  while (u_model.read_active && u_model.read_word < first_word + 20) @(posedge clk);
  check(u_model.read_active && u_model.read_word < last_word,
        "stimulus: the readout left the section of link 7");
  check(u_model.lk_open[7] >= 0, "stimulus: link 7 has no section open");
  request_write(RegLinkReset, 32'h1 << 7, 0, "LINK_RESET of link 7");
  wait_recovery_idle("link reset");
  u_model.recovery_over();
  daq_always_ready();
  drain();
  check(u_scoreboard.compared == 2, $sformatf("%0d fragments, expected 2", u_scoreboard.compared));
  check_counters();
endtask

// EVERY REQUEST IS REFUSED WHILE ANOTHER RUNS
task automatic test_recovery_refused();
  l0_fields_t fields;
  logic [31:0] value;
  boot();

  // more than one request in a write, at idle: refused and without effect
  apb_write(RegHaltMask, 32'h1 << VIOL_ORPHAN);
  start_run();
  fields = new_l0();
  trig_at(now() + 2, TRIG_L1A, fields);
  repeat (20) @(posedge clk);
  request_write(RegCmd, 32'h3 << CmdHaltClear | 32'h1 << CmdCounterClear, 1,
                "HALT_CLEAR with BUILDER_RESET");
  request_write(RegCmd, 32'h1 << CmdHaltClear | 32'h1 << CmdBitRunClear, 1,
                "HALT_CLEAR with RUN_CLEAR");
  request_write(RegCmd, 32'h1 << CmdBuilderReset | 32'h1 << CmdBitRunClear, 1,
                "BUILDER_RESET with RUN_CLEAR");
  apb_read(RegStatus, value);
  check(value[StatusHalted], "a refused write cleared the halt");
  feature_expect(RegViolCount + 16'(4 * VIOL_ORPHAN), 32'hFFFF, 32'h1,
                 "VIOL_COUNT[ORPHAN] after a refused counter clear");
  request_write(RegCmd, 32'h1 << CmdHaltClear, 0, "HALT_CLEAR alone");
  repeat (4) @(posedge clk);

  // during a run clear
  run_clear_issue();
  refused_requests("a run clear");
  request_write(RegCmd, 32'h1 << CmdCounterClear, 0, "COUNTER_CLEAR during a run clear");
  request_write(RegCmd, 32'h1 << CmdBitSnapshot, 0, "SNAPSHOT during a run clear");
  run_clear_finish();
  check_after_run_clear();

  // during a builder reset that waits for a discard
  apb_write(RegCtrl, 32'h0);
  long_discard(fields);
  request_write(RegCmd, 32'h1 << CmdBuilderReset, 0, "BUILDER_RESET");
  refused_requests("a builder reset");
  wait_recovery_idle("builder reset");
  u_model.recovery_over();

  // during a link reset of every link with sections open, once the discard has surely
  // returned its pages, so that the L0s do not depend on when it did
  while (u_model.windows.size() > 0) @(posedge clk);
  set_reserve(1, 0);
  begin
    l0_fields_t list[$];
    events_long(list, 2, now() + 2, 40, 1500, 2000);
    wait_mid_traffic('1, 0);
  end
  request_write(RegLinkReset, 32'hFFF, 0, "LINK_RESET of every link");
  request_write(RegCmd, 32'h1 << CmdBuilderReset, 1, "BUILDER_RESET during a link reset");
  wait_recovery_idle("link reset");
  u_model.recovery_over();
  drain();
  check_counters();
endtask

// PATTERN INJECTOR
task automatic pattern_fill(int link, int words);
  for (int index = 0; index < words; index++) begin
    apb_write(RegPattern + 16'(16'h0400 * link + 4 * index), random32());
  end
endtask

task automatic inject_control(int link, bit self_test, int length, int idle = 0, bit drop_end = 0,
                              bit bad_header = 0, bit code_err = 0);
  inj_ctl_t control;
  control = '{
      length: 12'(length),
      idle: 4'(idle),
      code_err: code_err,
      bad_header: bad_header,
      drop_end: drop_end,
      self_test: self_test
  };
  apb_write(RegInjCtrl + 16'(4 * link), 32'(control));
endtask

// Events with decisions only: the lanes play the link data
task automatic inject_events(int events, real l0_per_bunch, int l2_accept_percent = 100,
                             link_mask_t external = '0, int low = 100, int high = 300,
                             int min_gap = 0);
  traffic_t traffic;
  traffic = traffic_default();
  traffic.min_gap = min_gap;
  traffic.events = events;
  traffic.l0_per_bunch = l0_per_bunch;
  traffic.l1_delay = 100;
  traffic.l2_delay = 2000;
  traffic.data_mask = external;
  traffic.size_min = low;
  traffic.size_max = high;
  traffic.idle_percent = 5;
  traffic.l2_accept_percent = l2_accept_percent;
  traffic_stop = 0;
  run_traffic(traffic);
endtask

task automatic check_window_waits(string what);
  int slow;
  slow = 0;
  foreach (u_ref_log.window_waits[index]) if (u_ref_log.window_waits[index] != WindowWait) slow++;
  check(slow == 0, $sformatf(
        "%s: %0d of %0d window accesses not answered in %0d wait cycles",
        what,
        slow,
        u_ref_log.window_waits.size(),
        WindowWait
        ));
endtask

task automatic test_inject_all_links();
  boot();
  for (int link = 0; link < int'(NumLinks); link++) begin
    pattern_fill(link, 200);
    inject_control(link, 1, 120 + 7 * link, 0);
  end
  start_run();
  inject_events(24, 0.004);
  drain();
  for (int link = 0; link < int'(NumLinks); link++) begin
    check(u_ref_inject.sections_played[link] == u_model.link_count[link][LINK_EV_SECTION],
          $sformatf(
          "model check: link %0d played %0d sections, closed %0d",
          link,
          u_ref_inject.sections_played[link],
          u_model.link_count[link][LINK_EV_SECTION]
          ));
  end
  check(u_ref_inject.unwritten_plays == 0, "stimulus: a lane played an unwritten pattern word");
  check(u_scoreboard.compared >= 20, $sformatf("%0d fragments", u_scoreboard.compared));
  check_counters();

  // one-line sections that every lane plays and closes in the same cycles
  for (int link = 0; link < int'(NumLinks); link++) inject_control(link, 1, 4, 0);
  inject_events(16, 0.05, 100, '0, 0, 0, 400);
  drain();
  check_counters();
endtask

task automatic test_inject_mixed();
  boot();
  for (int link = 0; link < 6; link++) begin
    pattern_fill(link, 256);
    inject_control(link, 1, 60 + 40 * link, link % 3);
  end
  start_run();
  inject_events(16, 0.003, 80, 12'hFC0, 50, 400, 1200);
  drain();
  check_counters();

  // swap the roles: the lanes pass the external links again
  for (int link = 0; link < 6; link++) inject_control(link, 0, 0);
  for (int link = 6; link < int'(NumLinks); link++) begin
    pattern_fill(link, 64);
    inject_control(link, 1, 64, 1);
  end
  inject_events(8, 0.003, 100, 12'h03F, 50, 300);
  drain();
  check(u_ref_inject.unwritten_plays == 0, "stimulus: a lane played an unwritten pattern word");
  check_counters();
endtask

task automatic test_inject_faults();
  int events;
  events = 6;
  boot();
  apb_write(RegLinkTimeout, 300);
  set_cap(5, 100);
  for (int link = 0; link < int'(NumLinks); link++) pattern_fill(link, 160);
  inject_control(0, 1, 80, 0, 1, 0, 0);  // no END pair
  inject_control(1, 1, 80, 1, 0, 1, 0);  // bad header
  inject_control(2, 1, 80, 0, 0, 0, 1);  // code error
  inject_control(3, 1, 50, 0, 1, 1, 0);  // bad header without END pair
  inject_control(4, 1, 0, 0, 0, 0, 1);  // code error without payload
  inject_control(5, 1, 150, 0, 0, 0, 0);  // beyond the cap
  inject_control(6, 1, 80, 2, 1, 0, 1);  // code error without END pair
  for (int link = 7; link < int'(NumLinks); link++) inject_control(link, 1, 40 + link, 0);
  start_run();
  inject_events(events, 0.005, 100, '0, 100, 300, 1500);
  drain();

  // the model against the fault table
  expect_model_link(0, LINK_EV_TIMEOUT, events);
  expect_model_link(1, LINK_EV_MISSING, events);
  expect_model_link(1, LINK_EV_STRAY, events * (80 + 3));
  expect_model_link(2, LINK_EV_CODE_ERR, events);
  expect_model_link(3, LINK_EV_MISSING, events);
  expect_model_link(3, LINK_EV_STRAY, events * (50 + 1));
  expect_model_link(4, LINK_EV_CODE_ERR, 0);
  expect_model_link(5, LINK_EV_TRUNCATED, events);
  expect_model_link(6, LINK_EV_TIMEOUT, events);
  expect_model_link(6, LINK_EV_CODE_ERR, events);
  check(u_scoreboard.compared == events, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, events));
  check_counters();
endtask

task automatic test_inject_ram();
  logic [31:0] value;
  int link;
  int index;
  boot();

  // every word of every pattern RAM, upper bits ignored
  for (link = 0; link < int'(NumLinks); link++) pattern_fill(link, 256);
  for (link = 0; link < int'(NumLinks); link++) begin
    for (index = 0; index < 256; index++) begin
      apb_read(RegPattern + 16'(16'h0400 * link + 4 * index), value);
      check(value == u_ref_inject.pattern_value(link, index), $sformatf(
            "PATTERN[%0d][%0d] reads %08h, written %08h",
            link,
            index,
            value,
            u_ref_inject.pattern_value(
                link, index
            )
            ));
    end
  end
  for (link = 0; link < int'(NumLinks); link++) begin
    apb_write(RegInjCtrl + 16'(4 * link), 32'hFFFF_FFFE);
    feature_expect(RegInjCtrl + 16'(4 * link), 32'hFFFF_FFFF, 32'h000F_FFFE, $sformatf(
                   "INJ_CTRL[%0d]", link));
    apb_write(RegInjCtrl + 16'(4 * link), 32'h0);
  end
  check_window_waits("pattern window at idle");

  // reads and writes of a playing lane's RAM: the sections stay valid
  inject_control(3, 1, 256, 0);
  inject_control(8, 1, 200, 3);
  start_run();
  fork
    inject_events(6, 0.003);
    begin
      repeat (400) @(posedge clk);
      for (int round = 0; round < 600; round++) begin
        apb_read(RegPattern + 16'(16'h0400 * 3 + 4 * (round % 256)), value);
        check(value == u_ref_inject.pattern_value(3, round % 256), $sformatf(
              "PATTERN[3][%0d] reads %08h while the lane plays, written %08h",
              round % 256,
              value,
              u_ref_inject.pattern_value(
                  3, round % 256
              )
              ));
        apb_read(RegPattern + 16'(16'h0400 * 8 + 4 * (round % 256)), value);
      end
    end
  join
  drain();
  check_window_waits("pattern window while lanes play");
  check_counters();
endtask

// TRIGGER LOG
typedef struct {
  logic [3:0] code;
  logic [2:0] kind;
  evt_cnt_t   evt;
  bc_cnt_t    bc;
  logic [20:0] stamp;
} log_row_t;

function automatic log_row_t decode_row(logic [31:0] low, logic [31:0] high);
  logic [63:0] row;
  row = {high, low};
  return '{code: row[3:0], kind: row[6:4], evt: row[30:7], bc: row[42:31], stamp: row[63:43]};
endfunction

// Index of the model entry a row holds, or -1
function automatic int entry_of_row(log_row_t row);
  foreach (u_ref_log.entries[index]) begin
    if (u_ref_log.entries[index].evt == row.evt && u_ref_log.entries[index].kind == row.kind &&
        u_ref_log.entries[index].code == row.code && u_ref_log.entries[index].bc == row.bc)
      return index;
  end
  return -1;
endfunction

int stamp_errors;

task automatic check_stamp(int index, logic [20:0] stamp, string where);
  if (stamp != 21'(u_ref_log.entries[index].run_cycles)) begin
    if (stamp_errors < 5)
      fail($sformatf("%s: stamp %0d, model %0d", where, stamp,
                     21'(u_ref_log.entries[index].run_cycles)));
    stamp_errors++;
  end
endtask

task automatic read_row(int row, output log_row_t decoded);
  logic [31:0] low;
  logic [31:0] high;
  apb_read(RegLogRow + 16'(8 * row), low);
  apb_read(RegLogRow + 16'(8 * row + 4), high);
  decoded = decode_row(low, high);
endtask

task automatic check_log_status(string when);
  logic [31:0] value;
  apb_read(RegLogStatus, value);
  check(value == u_ref_log.log_status(), $sformatf(
        "LOG_STATUS %08h %s, model %08h", value, when, u_ref_log.log_status()));
  apb_read(RegLogDrops, value);
  check(value == u_ref_log.drops, $sformatf(
        "LOG_DROPS %0d %s, model %0d", value, when, u_ref_log.drops));
  apb_read(RegIrqStatus, value);
  check(value[IrqBitLogOverflow] == u_ref_log.overflow_irq, $sformatf(
        "IRQ_STATUS.LOG_OVERFLOW %b %s, model %b",
        value[IrqBitLogOverflow],
        when,
        u_ref_log.overflow_irq
        ));
endtask

task automatic check_first_violation(string when);
  logic [31:0] value;
  logic [3:0] code;
  logic [2:0] kind;
  cluster_t cluster;
  int alternative;
  logic [31:0] evt_value;

  // a timeout that waited with others may be the design's first entry in place of the
  // model's
  if (u_ref_log.first_valid && u_ref_log.first.kind == 3'd0) begin
    apb_read(RegFvInfo, value);
    apb_read(RegFvEvt, evt_value);
    alternative = u_ref_log.first_alternative(value[3:0], evt_value[23:0]);
    if (value[31] && alternative >= 0 && u_ref_log.follow(u_ref_log.first_index, alternative)) begin
      u_ref_log.first_follows++;
      $display("first violation %s: the design entered timeout %0d of evt %06h first", when,
               value[3:0], evt_value[23:0]);
    end
  end
  code = u_ref_log.first.code;
  kind = u_ref_log.first.kind;
  cluster = u_ref_log.first.cluster;
  apb_read(RegFvInfo, value);
  if (!u_ref_log.first_valid) begin
    check(value[31] == 1'b0, $sformatf("FV_INFO %08h %s, model holds no violation", value, when));
    return;
  end
  check(value == {1'b1, 19'h0, cluster, 1'b0, kind, code}, $sformatf(
        "FV_INFO %08h %s, model code %0d kind %0d cluster %0d", value, when, code, kind, cluster));
  feature_expect(RegFvEvt, '1, 32'(u_ref_log.first.evt), {"FV_EVT ", when});
  feature_expect(RegFvBc, '1, 32'(u_ref_log.first.bc), {"FV_BC ", when});
  feature_expect(RegFvOrbit, '1, u_ref_log.first.orbit, {"FV_ORBIT ", when});
  for (int word = 0; word < 4; word++) begin
    feature_expect(RegFvClass + 16'(4 * word), '1, 32'(u_ref_log.first.classes >> (32 * word)),
                   $sformatf("FV_CLASS[%0d] %s", word, when));
  end
  apb_read(RegFvStamp, value);
  check(value[31:21] == 0, $sformatf("FV_STAMP %08h has bits above 20", value));
  foreach (u_ref_log.entries[index]) begin
    if (u_ref_log.entries[index].evt == u_ref_log.first.evt && u_ref_log.entries[index].code == u_ref_log.first.code &&
        u_ref_log.entries[index].cycle == u_ref_log.first.cycle)
      check_stamp(index, value[20:0], {"FV_STAMP ", when});
  end
endtask

function automatic string entry_name(int index);
  if (u_ref_log.entries[index].kind == 3'd0 && u_ref_log.entries[index].id >= 0)
    return $sformatf("timeout %0d of evt %06h in slot %0d, waiting from model cycle %0d",
                     u_ref_log.entries[index].code, u_ref_log.entries[index].evt,
                     u_ref_log.entries[index].slot, u_ref_log.entries[index].ready_cycle);
  return $sformatf("message kind %0d code %0d evt %06h", u_ref_log.entries[index].kind,
                   u_ref_log.entries[index].code, u_ref_log.entries[index].evt);
endfunction

// While a timeout waits, at most seven other timeout entries are made
task automatic check_wait_bound(string when);
  int longest;
  int others;
  u_ref_log.longest_wait(longest, others);
  check(others <= u_ref_log.WaitEntriesLast, $sformatf(
        "%s: %0d timeout entries while the %s waited, at most %0d allowed", when, others,
        longest >= 0 ? entry_name(longest) : "", u_ref_log.WaitEntriesLast));
endtask

// Reads the rows written so far (up to 256), oldest first, and checks each against
// the model's entry for that row.
task automatic check_ring(string when);
  int count;
  int rows;
  int row;
  int index;
  int previous;
  log_row_t decoded;
  count = u_ref_log.written_count();
  rows = count < 256 ? count : 256;
  previous = -1;
  for (int age = rows; age >= 1; age--) begin
    row = (count - age) % 256;
    read_row(row, decoded);
    index = entry_of_row(decoded);
    if (index >= 0 && index != u_ref_log.written[count-age] &&
        u_ref_log.follow(u_ref_log.written[count-age], index)) begin
      $display("log row %0d %s: the design entered timeout %0d of evt %06h here", row, when,
               decoded.code, decoded.evt);
      // a halt in another cycle changes the rows written, so they are read again
      if (u_ref_log.written_count() != count) begin
        check_ring(when);
        return;
      end
      index = u_ref_log.written[count-age];
    end
    if (index < 0) begin
      fail($sformatf(
           "log row %0d %s holds no entry of the model (code %0d kind %0d evt %06h bc %03h)",
           row,
           when,
           decoded.code,
           decoded.kind,
           decoded.evt,
           decoded.bc
           ));
      return;
    end
    if (index <= previous) begin
      fail($sformatf("log row %0d %s is out of order", row, when));
      return;
    end
    if (index != u_ref_log.written[count-age]) begin
      fail($sformatf(
           "log row %0d %s holds entry %0d (%s) in model cycle %0d, the model enters %0d (%s)",
           row,
           when,
           index,
           entry_name(index),
           u_ref_log.entries[u_ref_log.written[count-age]].cycle,
           u_ref_log.written[count-age],
           entry_name(u_ref_log.written[count-age])
           ));
      return;
    end
    check_stamp(index, decoded.stamp, $sformatf("log row %0d %s", row, when));
    previous = index;
  end
  if (rows > 0)
    check(previous == u_ref_log.written[count-1], $sformatf(
          "newest log row %s holds entry %0d, model %0d", when, previous, u_ref_log.written[count-1]
          ));
  check_wait_bound({"log rows ", when});
endtask

function automatic l0_fields_t spare_fields(evt_cnt_t evt);
  l0_fields_t fields;
  fields.evt = evt;
  fields.bc = bc_cnt_t'(random_range(0, int'(tb_orbit_len) - 1));
  fields.orbit = random32();
  fields.classes = {random32(), random32(), random32(), random32()};
  fields.cluster = cluster_t'(random_range(1, 8));
  return fields;
endfunction

task automatic test_log_flood();
  localparam int unsigned FloodCycles = 3000;
  l0_fields_t fields;
  l0_fields_t other;
  longint start;
  int offset;
  int index;
  log_row_t decoded;
  int torn;
  int reads;
  boot();
  start_run();
  check_log_status("after reset");
  apb_write(RegIrqStatus, 32'h1 << IrqBitLogOverflow);

  // a message in every cycle: an L0 and its L1 reject every 70 cycles, and between
  // them decisions for no event, illegal kinds and L0s with cluster 0
  start = now() + 20;
  for (offset = 0; offset < int'(FloodCycles); offset++) begin
    case (offset % 70)
      0: begin
        fields = new_l0();
        trig_at(start + offset, TRIG_L0, fields);
      end
      1: trig_at(start + offset, TRIG_L1R, fields);
      default: begin
        other = spare_fields(24'hC0_0000 + 24'(offset));
        case (offset % 5)
          0: trig_at(start + offset, 5 + offset % 3, other);
          1: begin
            other.cluster = 4'd0;
            trig_at(start + offset, TRIG_L0, other);
          end
          default: trig_at(start + offset, 1 + offset % 4, other);
        endcase
      end
    endcase
  end

  // software reads rows while the flood runs, low word first
  torn  = 0;
  reads = 0;
  while (now() < start + 60) @(posedge clk);
  while (now() < start + int'(FloodCycles) - 40) begin
    index = u_ref_log.written_count() - 20 - random_range(0, 100);
    if (index < 0) index = 0;
    read_row(index % 256, decoded);
    reads++;
    if (entry_of_row(decoded) < 0) torn++;
  end
  check(torn == 0, $sformatf("%0d of %0d rows read during the flood match no entry", torn, reads));
  repeat (100) @(posedge clk);
  $display("log flood: %0d entries, %0d written, %0d dropped, %0d row reads",
           u_ref_log.entries.size(), u_ref_log.written_count(), u_ref_log.drops, u_ref_log.reads);
  check(u_ref_log.dropped_full > 10, "stimulus: the flood dropped too few entries");
  check_log_status("after the flood");
  check_first_violation("after the flood");
  check_ring("after the flood");
  check_window_waits("log window during the flood");

  // LOG_OVERFLOW drives irq like every other bit
  apb_write(RegIrqEnable, 32'h1 << IrqBitLogOverflow);
  repeat (3) @(posedge clk);
  check(irq, "irq low with IRQ_STATUS.LOG_OVERFLOW set and enabled");
  apb_write(RegIrqStatus, 32'h1 << IrqBitLogOverflow);
  repeat (3) @(posedge clk);
  check(!irq, "irq high after LOG_OVERFLOW was cleared");
  apb_write(RegIrqEnable, 32'h0);

  // a counter clear empties the first violation and the drops, not the ring
  counter_clear();
  check_log_status("after a counter clear");
  check_first_violation("after a counter clear");
  check_counters();
endtask

task automatic test_log_halt();
  l0_fields_t fields;
  l0_fields_t orphan;
  logic [31:0] value;
  boot();
  apb_write(RegHaltMask, 32'h1 << VIOL_ORPHAN);
  start_run();
  for (int pair = 0; pair < 4; pair++) begin
    fields = new_l0();
    trig_at(now() + 2, TRIG_L0, fields);
    trig_at(now() + 12, TRIG_L1R, fields);
    repeat (30) @(posedge clk);
  end

  // the orphan halts the run, its entry is written, the log freezes
  orphan = spare_fields(24'h77_0000);
  trig_at(now() + 2, TRIG_L1A, orphan);
  repeat (30) @(posedge clk);
  check(u_model.halted, "model check: the orphan did not halt the run");
  check_log_status("at the halt");
  repeat (200) @(posedge clk);
  feature_expect(RegLogStatus, 32'h1 << 25, 32'h1 << 25, "LOG_STATUS.FROZEN at the halt");
  check_first_violation("at the halt");
  feature_expect(RegSnapStatus, 32'h3, 32'h3, "SNAP_STATUS at the halt");

  // messages while halted are frozen out, without overflow
  for (int pair = 0; pair < 3; pair++) begin
    fields = new_l0();
    trig_at(now() + 2, TRIG_L0, fields);
    trig_at(now() + 12, TRIG_L1R, fields);
    repeat (200) @(posedge clk);
  end
  check_log_status("while halted");

  // a counter clear while halted, then a violation that never reaches the ring
  counter_clear();
  check_log_status("after a counter clear while halted");
  check_first_violation("after a counter clear while halted");
  trig_at(now() + 2, TRIG_L2A, spare_fields(24'h66_0000));
  repeat (30) @(posedge clk);
  check(u_ref_log.first_valid && u_ref_log.first.frozen,
        "model check: the frozen-out orphan is not the first violation");
  check_first_violation("after a frozen-out violation");
  check_log_status("after a frozen-out violation");

  // halt clear: the log runs again
  request_write(RegCmd, 32'h1 << CmdHaltClear, 0, "HALT_CLEAR");
  repeat (30) @(posedge clk);
  feature_expect(RegLogStatus, 32'h1 << 25, 32'h0, "LOG_STATUS.FROZEN after the halt clear");
  feature_expect(RegSnapStatus, 32'h2, 32'h0, "SNAP_STATUS.FROZEN after the halt clear");
  for (int pair = 0; pair < 2; pair++) begin
    fields = new_l0();
    trig_at(now() + 2, TRIG_L0, fields);
    trig_at(now() + 12, TRIG_L1R, fields);
    repeat (30) @(posedge clk);
  end

  // a timeout report is the first violation after a clear
  counter_clear();
  fields = new_l0();
  trig_at(now() + 2, TRIG_L0, fields);
  repeat (2 * DefaultL1Timeout + 100) @(posedge clk);
  check(u_ref_log.first_valid && u_ref_log.first.kind == 0,
        "model check: the L1 timeout is not the first violation");
  check_first_violation("after an L1 timeout");
  check_log_status("at the end");
  check_ring("at the end");
  check_counters();
endtask

// SNAPSHOTS
typedef logic [159:0] snapshot_t;

task automatic read_snapshot(output snapshot_t snapshot);
  logic [31:0] value;
  for (int word = 0; word < 5; word++) begin
    apb_read(RegSnapshotBase + 16'(4 * word), value);
    snapshot[32*word+:32] = value;
  end
endtask

function automatic logic [2:0] slot_field(snapshot_t snapshot, int slot);
  return snapshot[96+3*slot+:3];
endfunction

// Slot states as a count per state, since the slot numbers are not visible
task automatic check_slot_states(snapshot_t snapshot, int expected[6], string when);
  int seen[6];
  for (int state = 0; state < 6; state++) seen[state] = 0;
  for (int slot = 0; slot < int'(NumSlots); slot++) begin
    if (slot_field(snapshot, slot) < 6) seen[slot_field(snapshot, slot)]++;
    else
      fail($sformatf("snapshot %s: slot %0d in state %0d", when, slot, slot_field(snapshot, slot)));
  end
  for (int state = 0; state < 6; state++) begin
    check(seen[state] == expected[state], $sformatf(
          "snapshot %s: %0d slots in state %0d, expected %0d",
          when,
          seen[state],
          state,
          expected[state]
          ));
  end
endtask

// Slot states from the model: WAIT_L1, ACQUIRE, STORED, READOUT (one at most)
task automatic model_slot_states(output int expected[6]);
  int id;
  for (int state = 0; state < 6; state++) expected[state] = 0;
  foreach (u_model.events[id]) begin
    // level 0 of the model is waiting for L1
    if (int'(u_model.events[id].level) == 0) expected[SlotWaitL1]++;
    else if (u_model.read_active && id == u_model.read_id) expected[SlotReadout]++;
    else if (u_model.discard_active && id == u_model.discard_id) expected[SlotDiscard]++;
    else if (u_model.events[id].closed != '1) expected[SlotAcquire]++;
    else expected[SlotStored]++;
  end
  expected[SlotFree] = NumSlots - u_model.in_flight;
endtask

// Links and lanes wait between sections, the stream holds a fragment open with
// rdo_ready low, no request runs and the allocator is ready.
task automatic check_quiet_fields(snapshot_t snapshot, string when);
  check(snapshot[95:0] == 96'h0, $sformatf(
        "snapshot %s: links and lanes %024h", when, snapshot[95:0]));
  check(snapshot[134:132] == ReadoutOpen, $sformatf(
        "snapshot %s: readout state %0h", when, snapshot[135:132]));
  check(snapshot[143:136] == {AllocReady, RecoveryIdle}, $sformatf(
        "snapshot %s: allocator and recovery %02h", when, snapshot[143:136]));
endtask

// The builder fields while a fragment is held inside a long payload with no discard
// queued: fetch IDLE, line fetch READ, packer SECTION, readout OPEN
task automatic check_readout_fields(snapshot_t snapshot, string when);
  check(snapshot[123:120] == 4'd0, $sformatf(
        "snapshot %s: fetch state %0d, expected 0 (IDLE)", when, snapshot[123:120]));
  check(snapshot[125:124] == 2'd2, $sformatf(
        "snapshot %s: line fetch %0h, expected 2 (READ) in bits 1:0", when, snapshot[127:124]));
  check(snapshot[131:128] == 4'd2, $sformatf(
        "snapshot %s: packer %0h, expected 2 (SECTION) and bit 3 clear", when, snapshot[131:128]));
  check(snapshot[135:132] == 4'd1, $sformatf(
        "snapshot %s: readout %0h, expected 1 (OPEN) and bit 3 clear", when, snapshot[135:132]));
endtask

task automatic test_snapshot();
  l0_fields_t fields[4];
  link_in_t words[$];
  snapshot_t snapshot;
  snapshot_t halted_snapshot;
  logic [31:0] value;
  int expected[6];
  longint start;
  boot();

  // at idle
  feature_expect(RegSnapStatus, '1, 32'h0, "SNAP_STATUS after reset");
  apb_write(RegCmd, 32'h1 << CmdBitSnapshot);
  feature_expect(RegSnapStatus, '1, 32'h1, "SNAP_STATUS after a snapshot");
  read_snapshot(snapshot);
  check(snapshot == {16'h0, AllocReady, 140'h0}, $sformatf(
        "snapshot at idle %040h, expected every FSM idle and the allocator ready", snapshot));

  // events in known states: READOUT, STORED, ACQUIRE and WAIT_L1
  set_all_caps(512);
  start_run();
  daq_always_ready();
  start = now() + 2;
  for (int index = 0; index < 3; index++) begin
    fields[index] = new_l0();
    plan_all(index == 0 ? 500 : 100, 0);
    if (index == 2) plan_mask = 12'hFFE;
    send_event(fields[index], start + 40 * index, 100, TRIG_L1A, 1200, TRIG_L2A, 100);
  end
  while (!(u_sink.in_fragment && u_sink.current.size() >= 150) && now() < start + 20000)
    @(posedge clk);
  daq_backpressure(0, 0, 1);
  fields[3] = new_l0();
  trig_at(now() + 2, TRIG_L0, fields[3]);
  repeat (70) @(posedge clk);
  check(u_sink.current.size() + 64 <= HeaderWords +
            (u_model.exp_words[u_model.exp_ids[0]][8][11:0] + 1) / 2,
        "stimulus: the stream is not held 64 words before the END word of link 0");
  model_slot_states(expected);
  check(
      expected[SlotReadout] == 1 && expected[SlotStored] == 1 && expected[SlotAcquire] == 1 &&
            expected[SlotWaitL1] == 1,
      "stimulus: events not in the four states");
  apb_write(RegCmd, 32'h1 << CmdBitSnapshot);
  read_snapshot(snapshot);
  check_slot_states(snapshot, expected, "with four events");
  check_quiet_fields(snapshot, "with four events");
  check_readout_fields(snapshot, "with four events");

  // a halt captures and freezes; a later request is ignored without an error
  apb_write(RegHaltMask, 32'h1 << VIOL_ORPHAN);
  trig_at(now() + 2, TRIG_L2R, fields[0]);  // DUPLICATE, not halting
  trig_at(now() + 10, TRIG_L1A, spare_fields(24'h55_0000));
  repeat (40) @(posedge clk);
  feature_expect(RegSnapStatus, '1, 32'h3, "SNAP_STATUS after the halt");
  read_snapshot(halted_snapshot);
  check_slot_states(halted_snapshot, expected, "at the halt");
  check_quiet_fields(halted_snapshot, "at the halt");
  check_readout_fields(halted_snapshot, "at the halt");
  words = {};
  build_section(words, fields[2].evt, aligned(fields[2].bc, 0), 100, plain(0));
  link_add(0, now() + 2, words);
  trig_at(now() + 100, TRIG_L1A, fields[3]);
  repeat (400) @(posedge clk);
  apb_write(RegCmd, 32'h1 << CmdBitSnapshot);
  read_snapshot(snapshot);
  check(snapshot == halted_snapshot, "a snapshot request changed the frozen snapshot");

  // halt clear unfreezes
  request_write(RegCmd, 32'h1 << CmdHaltClear, 0, "HALT_CLEAR");
  repeat (4) @(posedge clk);
  feature_expect(RegSnapStatus, '1, 32'h1, "SNAP_STATUS after the halt clear");
  model_slot_states(expected);
  apb_write(RegCmd, 32'h1 << CmdBitSnapshot);
  read_snapshot(snapshot);
  check_slot_states(snapshot, expected, "after the halt clear");

  // during the fill of a run clear
  daq_always_ready();
  run_clear_issue();
  repeat (60) @(posedge clk);
  apb_write(RegCmd, 32'h1 << CmdBitSnapshot);
  read_snapshot(snapshot);
  check(snapshot[139:136] == RecoveryRunFill, $sformatf(
        "snapshot during the run clear fill: recovery state %0d", snapshot[139:136]));
  check(snapshot[143:140] == AllocFill, $sformatf(
        "snapshot during the run clear fill: allocator state %0d", snapshot[143:140]));
  check(snapshot[95:0] == 96'h0, $sformatf(
        "snapshot during the run clear fill: links and lanes %024h", snapshot[95:0]));
  expected = '{NumSlots, 0, 0, 0, 0, 0};
  check_slot_states(snapshot, expected, "during the run clear fill");
  run_clear_finish();
  check_after_run_clear();
  drain();
  check_counters();
endtask


// BUSY AND COUNTERS AROUND REGISTER WRITES
// Every cause set and cleared by a write, with the busy port checked against the
// model in every cycle and the dead-time counters read right after a counter clear.
task automatic test_busy_registers();
  l0_fields_t fields[$];
  l0_fields_t orphan;
  logic [31:0] value;
  boot();
  start_run();

  // forced
  apb_write(RegCtrl, 32'h1 << CtrlRunEn | 32'h1 << CtrlForceBusy);
  repeat (30) @(posedge clk);
  apb_write(RegCtrl, 32'h1 << CtrlRunEn);
  repeat (30) @(posedge clk);

  // a page reserve and a link mask that raise and clear the page cause at idle
  set_reserve(1, 400);
  repeat (20) @(posedge clk);
  apb_write(RegLinkEn, 32'h00F);
  repeat (20) @(posedge clk);
  apb_write(RegLinkEn, 32'hFFF);
  set_reserve(1, DefaultClaim);
  repeat (20) @(posedge clk);

  // a slot reserve of seven with one event in flight
  fields.push_back(new_l0());
  trig_at(now() + 2, TRIG_L0, fields[0]);
  repeat (20) @(posedge clk);
  set_reserve(7, DefaultClaim);
  repeat (20) @(posedge clk);
  set_reserve(6, DefaultClaim);
  repeat (20) @(posedge clk);
  trig_at(now() + 2, TRIG_L1R, fields[0]);
  repeat (20) @(posedge clk);
  set_reserve(1, DefaultClaim);

  // halt and halt clear
  apb_write(RegHaltMask, 32'h1 << VIOL_ORPHAN);
  orphan = spare_fields(24'h66_0000);
  trig_at(now() + 2, TRIG_L1A, orphan);
  repeat (30) @(posedge clk);
  check(u_model.halted, "model check: the orphan did not halt the run");
  request_write(RegCmd, 32'h1 << CmdHaltClear, 0, "HALT_CLEAR");
  repeat (20) @(posedge clk);
  apb_write(RegHaltMask, 32'h0);

  // a counter clear, then the counters read back to back and later
  counter_clear();
  check_dead_time();
  repeat (37) @(posedge clk);
  check_dead_time();
  apb_write(RegCtrl, 32'h0);
  repeat (25) @(posedge clk);
  check_dead_time();
  apb_write(RegCtrl, 32'h1 << CtrlRunEn);
  repeat (25) @(posedge clk);
  short_run(6);
  drain();
  check_counters();
endtask

// RESET, THEN A READ WHOSE SETUP PHASE IS THE LAST CYCLE OF RESET
// The first cycle after reset takes the place of its setup phase, with one more wait
// state, and the read returns STATUS of the second cycle after reset.
task automatic test_reset_first_access();
  logic [31:0] value;
  reset_block();
  u_apb.extra_waits = 1;
  u_apb.read(RegStatus, value, 0);
  u_apb.extra_waits = 0;
  check(u_model.read_cycle == u_model.first_cycle + 1, $sformatf(
        "stimulus: the read's access phase is model cycle %0d, first cycle after reset %0d",
        u_model.read_cycle, u_model.first_cycle));
  check(value[StatusFillDone] == 0 && value[StatusBusy] == 1, $sformatf(
        "STATUS %08h in the first cycle after reset", value));
  wait_fill();
  start_run();
  short_run(3);
  drain();
  check_counters();
endtask

// A PATTERN ACCESS HELD BY A RUN CLEAR, AT THE SPECIFICATION'S LONGEST WAIT
task automatic test_run_clear_pattern_wait();
  logic [31:0] value;
  int expected;
  boot();
  pattern_fill(7, 4);
  start_run();
  apb_write(RegCmd, 32'h1 << CmdBitRunClear);
  u_apb.read(RegPattern + 16'(16'h0400 * 7 + 4), value, 0);
  expected = int'(u_model.request_end_high + 3 - u_model.read_cycle);
  check(u_apb.last_waits == expected, $sformatf(
        "pattern read in a run clear: PREADY after %0d wait cycles, expected %0d",
        u_apb.last_waits, expected));
  check(u_apb.last_waits >= RunClearCycles - 4, $sformatf(
        "stimulus: the pattern read waited only %0d cycles", u_apb.last_waits));
  check(value == u_ref_inject.pattern_value(7, 1), $sformatf(
        "PATTERN[7][1] reads %08h after the run clear, written %08h", value,
        u_ref_inject.pattern_value(7, 1)));
  u_apb.write(RegPattern + 16'(16'h0400 * 7 + 8), 32'h0000_5A5A, 0);
  feature_expect(RegPattern + 16'(16'h0400 * 7 + 8), '1, 32'h0000_5A5A, "PATTERN[7][2]");
  short_run(3);
  drain();
  check_counters();
endtask

// PLAYED SECTIONS MET BY AN L2 REJECT AND BY THEIR LINK DEADLINE
// Lanes 0 to 5 play sections longer than the link timeout, lanes 6 to 11 shorter
// ones. Accepted events end with six TIMEOUT sections, rejected events are rejected
// while every lane plays. Payload words come every 16 cycles and the deadline falls
// near the middle of a gap, so the stored lengths do not depend on the lane's start.
task automatic test_inject_reject_deadline();
  l0_fields_t fields;
  longint start;
  int events;
  events = 6;
  boot();
  apb_write(RegLinkTimeout, 302);
  for (int link = 0; link < int'(NumLinks); link++) begin
    pattern_fill(link, 100);
    inject_control(link, 1, link < 6 ? 100 : 30, 15);
  end
  start_run();
  start = now() + 2;
  for (int index = 0; index < events; index++) begin
    fields = new_l0();
    trig_at(start + 2600 * index, TRIG_L0, fields);
    trig_at(start + 2600 * index + 100, TRIG_L1A, fields);
    if (index % 2 == 0) trig_at(start + 2600 * index + 1300, TRIG_L2A, fields);
    else trig_at(start + 2600 * index + 300, TRIG_L2R, fields);
  end
  drain();
  for (int link = 0; link < 6; link++) expect_model_link(link, LINK_EV_TIMEOUT, events);
  for (int link = 6; link < int'(NumLinks); link++) expect_model_link(link, LINK_EV_TIMEOUT, 0);
  check(u_model.link_count[0][LINK_EV_STRAY] > 0, "model check: no stray words after the deadlines");
  check(u_scoreboard.compared == events / 2, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, events / 2));
  check_counters();
endtask

// TIMEOUTS FOUND IN THE SAME CYCLE
// Two pairs of timeouts are found in one cycle and wait together for their entries,
// which the design may make in either order. In the first pair an L1 reject times out
// the two older events that wait for their L1 decision, whose claims are 108 and 54
// pages (LINK_EN is halved for the L0 of the second). Another event with a full claim
// stays in flight, and RESERVE.PAGE is set so that busy falls after the entry of the
// larger claim but not after that of the smaller one. In the second pair an L1 timeout
// and an L2 timeout are reached by age in the same cycle: the L1 timeout frees a slot
// at its entry and the L2 timeout does not, because its event has not yet been
// discarded, and RESERVE.SLOT is set so that the slot lowers busy. The model bounds
// busy for either order, and the log rows and the first violation are checked against
// the order the design took.
localparam int unsigned SameL1Timeout = 100;
localparam int unsigned SameL2Timeout = 200;
localparam int unsigned SameLinkTimeout = 150;
localparam int unsigned SamePageReserve = 160;  // 108 + 160 lies between 464 - 108 - 108 and 464 - 108 - 54
localparam int unsigned SameSlotReserve = 6;

task automatic same_cycle_pair(evt_cnt_t one, evt_cnt_t other, string what);
  int first;
  int second;
  first  = -1;
  second = -1;
  foreach (u_ref_log.entries[index]) begin
    if (u_ref_log.entries[index].kind != 3'd0) continue;
    if (u_ref_log.entries[index].evt == one) first = index;
    if (u_ref_log.entries[index].evt == other) second = index;
  end
  if (first < 0 || second < 0) begin
    fail($sformatf("stimulus: %s, evt %06h and %06h, not both entered", what, one, other));
    return;
  end
  check(u_ref_log.entries[first].ready_cycle == u_ref_log.entries[second].ready_cycle &&
            (u_ref_log.entries[first].cycle - u_ref_log.entries[second].cycle == 1 ||
             u_ref_log.entries[second].cycle - u_ref_log.entries[first].cycle == 1),
        $sformatf("stimulus: %s not found in one cycle and entered back to back", what));
  $display("SAME CYCLE: %s, evt %06h entered in cycle %0d and evt %06h in %0d", what, one,
           u_ref_log.entries[first].cycle, other, u_ref_log.entries[second].cycle);
endtask

task automatic test_timeout_same_cycle();
  l0_fields_t wide;
  l0_fields_t narrow;
  l0_fields_t decided;
  l0_fields_t holder;
  l0_fields_t older;
  l0_fields_t younger;
  longint at;
  boot();
  apb_write(RegL1Timeout, SameL1Timeout);
  apb_write(RegL2Timeout, SameL2Timeout);
  apb_write(RegLinkTimeout, SameLinkTimeout);
  start_run();

  // two L1 timeouts with different claims, found by one L1 reject
  set_reserve(DefaultSlotReserve, SamePageReserve);
  wide = new_l0();
  trig_at(now() + 2, TRIG_L0, wide);
  repeat (10) @(posedge clk);
  apb_write(RegLinkEn, 32'h03F);
  repeat (4) @(posedge clk);
  narrow = new_l0();
  trig_at(now() + 2, TRIG_L0, narrow);
  repeat (10) @(posedge clk);
  apb_write(RegLinkEn, 32'hFFF);
  repeat (4) @(posedge clk);
  decided = new_l0();
  holder = new_l0();
  at = now() + 2;
  trig_at(at, TRIG_L0, decided);
  trig_at(at + 2, TRIG_L0, holder);
  trig_at(at + 20, TRIG_L1R, decided);
  trig_at(at + 80, TRIG_L1R, holder);
  while (now() < at + 120) @(posedge clk);
  set_reserve(DefaultSlotReserve, DefaultPageReserve);

  // an L1 timeout and an L2 timeout reached by age in the same cycle
  set_reserve(SameSlotReserve, DefaultPageReserve);
  older = new_l0();
  younger = new_l0();
  at = now() + 2;
  trig_at(at, TRIG_L0, older);
  trig_at(at + 2, TRIG_L1A, older);
  trig_at(at + 2 * longint'(SameL2Timeout - SameL1Timeout), TRIG_L0, younger);
  while (now() < at + 2 * longint'(SameL2Timeout) + 100) @(posedge clk);
  set_reserve(DefaultSlotReserve, DefaultPageReserve);
  drain();

  same_cycle_pair(wide.evt, narrow.evt, "two L1 timeouts");
  same_cycle_pair(younger.evt, older.evt, "an L1 and an L2 timeout");
  check(u_model.viol_count[VIOL_L1_TIMEOUT] == 3 && u_model.viol_count[VIOL_L2_TIMEOUT] == 1,
        "stimulus: the model counts other timeouts than the two pairs");
  check_log_status("at the end");
  check_first_violation("at the end");
  check_ring("at the end");
  $display("SAME CYCLE: the design entered %0d timeout(s) in another order than the model",
           u_ref_log.follows);
  check_counters();
endtask

// LOG TIME STAMPS ACROSS A RUN CLEAR
// Entries before and after a run clear, with RUN_EN cleared for a while after it, so
// that the stamps after it count the cycles with RUN_EN set from cycle A + 6 of the
// run clear on. Each round holds an L0 with its L1 reject and an orphan decision.
localparam int LogClearRunOff = 50;  // cycles with RUN_EN clear after the run clear

task automatic log_clear_round();
  l0_fields_t fields;
  longint start;
  fields = new_l0();
  start = now() + 2;
  trig_at(start, TRIG_L0, fields);
  trig_at(start + 4, TRIG_L1R, fields);
  trig_at(start + 9, TRIG_L1A, spare_fields(24'hC1_0000 + 24'(random_range(0, 255))));
  while (now() < start + 20) @(posedge clk);
endtask

task automatic test_log_run_clear();
  int earlier;
  boot();
  start_run();
  repeat (3) log_clear_round();
  earlier = u_ref_log.entries.size();
  run_clear_issue();
  check_during_run_clear();
  run_clear_finish();
  check_after_run_clear();
  apb_write(RegCtrl, 32'h0);
  repeat (LogClearRunOff) @(posedge clk);
  apb_write(RegCtrl, 32'h1 << CtrlRunEn);
  wait_busy_low();
  repeat (3) log_clear_round();
  drain();
  check(u_ref_log.entries.size() == earlier + 9 && earlier == 9, $sformatf(
        "stimulus: %0d entries before the run clear and %0d after it, planned 9 and 9", earlier,
        u_ref_log.entries.size() - earlier));
  check_log_status("after the run clear");
  check_first_violation("after the run clear");
  check_ring("after the run clear");
  check_counters();
endtask

// DISPATCH
`TB_TOP_TEST("top_timeout_same_cycle", test_timeout_same_cycle())
`TB_TOP_TEST("top_busy_registers", test_busy_registers())
`TB_TOP_TEST("top_reset_first_access", test_reset_first_access())
`TB_TOP_TEST("top_run_clear_pattern_wait", test_run_clear_pattern_wait())
`TB_TOP_TEST("top_inject_reject_deadline", test_inject_reject_deadline())
`TB_TOP_TEST("top_run_clear_traffic", test_run_clear_traffic())
`TB_TOP_TEST("top_run_clear_alone", test_run_clear_alone())
`TB_TOP_TEST("top_link_reset_alone", test_link_reset_alone())
`TB_TOP_TEST("top_builder_reset_alone", test_builder_reset_alone())
`TB_TOP_TEST("top_run_clear_during_builder_reset", test_run_clear_during_builder_reset())
`TB_TOP_TEST("top_run_clear_during_link_reset", test_run_clear_during_link_reset())
`TB_TOP_TEST("top_run_clear_daq_paused", test_run_clear_daq_paused())
`TB_TOP_TEST("top_builder_reset_daq_stuck", test_builder_reset_daq_stuck())
`TB_TOP_TEST("top_link_reset_during_readout", test_link_reset_during_readout())
`TB_TOP_TEST("top_recovery_refused", test_recovery_refused())
`TB_TOP_TEST("top_inject_all_links", test_inject_all_links())
`TB_TOP_TEST("top_inject_mixed", test_inject_mixed())
`TB_TOP_TEST("top_inject_faults", test_inject_faults())
`TB_TOP_TEST("top_inject_ram", test_inject_ram())
`TB_TOP_TEST("top_log_flood", test_log_flood())
`TB_TOP_TEST("top_log_halt", test_log_halt())
`TB_TOP_TEST("top_log_run_clear", test_log_run_clear())
`TB_TOP_TEST("top_snapshot", test_snapshot())

function automatic bit feature_test(string name);
  return name inside {"top_busy_registers", "top_reset_first_access",
                      "top_run_clear_pattern_wait", "top_inject_reject_deadline",
                      "top_run_clear_traffic", "top_run_clear_alone", "top_link_reset_alone",
                      "top_builder_reset_alone", "top_run_clear_during_builder_reset",
                      "top_run_clear_during_link_reset", "top_run_clear_daq_paused",
                      "top_builder_reset_daq_stuck", "top_link_reset_during_readout",
                      "top_recovery_refused", "top_inject_all_links", "top_inject_mixed",
                      "top_inject_faults", "top_inject_ram", "top_log_flood", "top_log_halt",
                      "top_snapshot", "top_timeout_same_cycle", "top_log_run_clear"};
endfunction
