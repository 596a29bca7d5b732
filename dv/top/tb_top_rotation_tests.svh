// Tests of the rotation of waiting timeout entries over the slots, included in the
// body of tb_top.

// SET-UP
// Eight L0s back to back fill slots 0 to 7, and every event times out at L1. In each
// later cycle without a message entry one timeout is entered and frees its slot, and
// an L0 presented in that cycle takes the slot again, so the lower slots keep timing
// out in the free cycles while the higher ones wait. After the first pass the L0 that
// takes slot 7 right after its entry is followed by orphan decisions, so that the next
// free cycle comes only once it waits together with slots 0 to 6. Seven other entries
// are then made while it waits, and it is entered in the eighth free cycle. A single
// event comes first and leaves the last entry in slot 0, and a run clear between it and
// the stream starts the rotation at slot 0 again.
localparam int unsigned RotationL1Timeout = 2;  // bunches
localparam int unsigned RotationL2Timeout = 6;
localparam int unsigned RotationLinkTimeout = 3;
localparam int unsigned RotationReaction = 1000;  // no L0 is an L0_BUSY violation
localparam int RotationPasses = 3;  // passes over the slots after the hold
localparam int RotationHold = 6;  // orphan decisions after the L0 that takes slot 7
localparam logic [31:0] RotationLinkEn = 32'h001;

typedef struct {
  evt_cnt_t first;  // event counters of the stream
  evt_cnt_t last;
  evt_cnt_t held;  // the event that takes slot 7 before the hold
} rotation_plan_t;

task automatic rotation_setup(int unsigned l1_timeout, int unsigned l2_timeout);
  boot();
  apb_write(RegL1Timeout, l1_timeout);
  apb_write(RegL2Timeout, l2_timeout);
  apb_write(RegLinkTimeout, RotationLinkTimeout);
  apb_write(RegReactionTime, RotationReaction);
  apb_write(RegLinkEn, RotationLinkEn);
  set_reserve(0, DefaultPageReserve);
  start_run();
endtask

task automatic rotation_stream(output rotation_plan_t plan);
  l0_fields_t fields;
  longint at;
  longint free_cycle;
  at = now() + 4;

  // fill: slots 0 to 7, message entries in every cycle
  for (int index = 0; index < int'(NumSlots); index++) begin
    fields = new_l0();
    if (index == 0) plan.first = fields.evt;
    trig_at(at + index, TRIG_L0, fields);
  end

  // first pass: an L0 in every free cycle
  free_cycle = at + NumSlots + 1;
  for (int index = 0; index < int'(NumSlots); index++) begin
    fields = new_l0();
    trig_at(free_cycle, TRIG_L0, fields);
    if (index == int'(NumSlots) - 1) plan.held = fields.evt;
    else free_cycle += 2;
  end

  // hold off the next free cycle until the event in slot 7 waits
  for (int index = 1; index <= RotationHold; index++)
    trig_at(free_cycle + index, TRIG_L1R, spare_fields(24'hC2_0000 + 24'(index)));
  free_cycle += RotationHold + 2;

  // later passes
  for (int index = 0; index < RotationPasses * int'(NumSlots); index++) begin
    fields = new_l0();
    trig_at(free_cycle, TRIG_L0, fields);
    free_cycle += 2;
  end
  plan.last = fields.evt;
  while (now() < free_cycle + 40) @(posedge clk);
endtask

// One L0 and an L1 accept in the next cycle, alone, so that the stamps of the three
// entries show the cycle in which the timeout is found. With L1_TIMEOUT at 0 the
// accept is an orphan, else the event reaches its L2 timeout.
task automatic rotation_alone();
  l0_fields_t fields;
  longint at;
  fields = new_l0();
  at = now() + 4;
  trig_at(at, TRIG_L0, fields);
  trig_at(at + 1, TRIG_L1A, fields);
  while (now() < at + 60) @(posedge clk);
endtask

function automatic bit rotation_event(evt_cnt_t evt, rotation_plan_t plan);
  return evt >= plan.first && evt <= plan.last;
endfunction

function automatic bit timeout_entry(int index);
  return u_ref_log.entries[index].kind == 3'd0 && u_ref_log.entries[index].id >= 0;
endfunction

// The model's order of the stream: a pass over the slots from slot 0, and the event
// held in slot 7 entered in the eighth free cycle after seven lower slots
task automatic rotation_model_checks(rotation_plan_t plan);
  int previous;
  int held;
  int others;
  int lower;
  int free_cycles;
  bit message_at;
  previous = -1;
  held = -1;
  foreach (u_ref_log.entries[index]) begin
    if (!timeout_entry(index) || !rotation_event(u_ref_log.entries[index].evt, plan)) continue;
    if (previous < 0)
      check(u_ref_log.entries[index].slot == 0, $sformatf(
            "model check: the first timeout entry is of slot %0d", u_ref_log.entries[index].slot));
    else
      check(u_ref_log.entries[index].slot == (previous + 1) % int'(NumSlots), $sformatf(
            "model check: the timeout of evt %06h in slot %0d follows one of slot %0d",
            u_ref_log.entries[index].evt, u_ref_log.entries[index].slot, previous));
    previous = u_ref_log.entries[index].slot;
    if (u_ref_log.entries[index].evt == plan.held) held = index;
  end
  check(u_ref_log.unsure_entries == 0, $sformatf(
        "model check: the order of %0d timeout entries is left open", u_ref_log.unsure_entries));
  if (held < 0) begin
    fail("stimulus: the event held in slot 7 has no timeout entry");
    return;
  end
  check(u_ref_log.entries[held].slot == int'(NumSlots) - 1, $sformatf(
        "stimulus: the held event is in slot %0d", u_ref_log.entries[held].slot));

  // entries and free cycles while it waited
  others = 0;
  lower  = 0;
  for (int index = held - 1; index >= 0; index--) begin
    if (u_ref_log.entries[index].cycle < u_ref_log.entries[held].ready_cycle) break;
    if (!timeout_entry(index)) continue;
    others++;
    if (u_ref_log.entries[index].slot < u_ref_log.entries[held].slot) lower++;
  end
  free_cycles = 0;
  for (longint at = u_ref_log.entries[held].ready_cycle; at <= u_ref_log.entries[held].cycle; at++) begin
    message_at = 0;
    foreach (u_ref_log.entries[index]) begin
      if (u_ref_log.entries[index].cycle == at && !timeout_entry(index)) message_at = 1;
    end
    if (!message_at) free_cycles++;
  end
  $display("ROTATION: evt %06h waited in slot 7 from model cycle %0d to %0d, %0d other entries, %0d free cycles",
           plan.held, u_ref_log.entries[held].ready_cycle, u_ref_log.entries[held].cycle, others,
           free_cycles);
  check(others == u_ref_log.WaitEntriesLast && lower == others, $sformatf(
        "stimulus: %0d timeout entries (%0d of lower slots) while slot 7 waited, planned 7 of lower slots",
        others, lower));
  check(free_cycles == u_ref_log.WaitEntriesLast + 1, $sformatf(
        "model check: slot 7 entered in free cycle %0d of its wait, the eighth at the latest",
        free_cycles));
endtask

task automatic rotation_design_checks(string when);
  check_first_violation(when);
  check_log_status(when);
  check_ring(when);
  check_counters();
endtask

task automatic test_timeout_rotation(int unsigned l1_timeout, int unsigned l2_timeout);
  rotation_plan_t plan;
  rotation_setup(l1_timeout, l2_timeout);
  rotation_alone();
  drain();
  check(u_ref_log.rotation_pointer == 0, $sformatf(
        "stimulus: the event alone was entered for slot %0d", u_ref_log.rotation_pointer));
  rotation_design_checks("after the event alone");

  run_clear_issue();
  check_during_run_clear();
  run_clear_finish();
  check_after_run_clear();
  repeat (20) @(posedge clk);
  rotation_stream(plan);
  drain();
  rotation_model_checks(plan);
  rotation_design_checks("after the stream");
endtask

// SLOTS IN DOUBT
// A short fragment is held on the stream with rdo_ready low, so that its slot may be
// back at any time. Two L0s taken meanwhile may hold that slot, and an L1 reject of a
// third event times both out in one cycle. The slots leave their order open, and the
// model bounds busy for both orders and follows the design's from the log rows.
localparam int unsigned DoubtL1Timeout = 200;
localparam int DoubtLength = 20;  // payload words of the held fragment
localparam longint DoubtPublishLimit = 2000;

function automatic int timeout_entry_of(evt_cnt_t evt);
  foreach (u_ref_log.entries[index]) begin
    if (timeout_entry(index) && u_ref_log.entries[index].evt == evt) return index;
  end
  return -1;
endfunction

task automatic test_timeout_rotation_doubt();
  l0_fields_t held;
  l0_fields_t older;
  l0_fields_t younger;
  l0_fields_t decided;
  longint at;
  int index;
  boot();
  apb_write(RegL1Timeout, DoubtL1Timeout);
  apb_write(RegLinkEn, RotationLinkEn);
  start_run();

  daq_backpressure(0, 0, 1);
  held = new_l0();
  plan_all(DoubtLength);
  plan_mask = RotationLinkEn[NumLinks-1:0];
  at = now() + 4;
  send_event(held, at, 20, TRIG_L1A, 100, TRIG_L2A, 10);
  while (u_model.exp_ids.size() == 0 && now() < at + DoubtPublishLimit) @(posedge clk);
  check(u_model.exp_ids.size() == 1, "stimulus: the held fragment is not complete in the model");

  older = new_l0();
  younger = new_l0();
  decided = new_l0();
  at = now() + 4;
  trig_at(at, TRIG_L0, older);
  trig_at(at + 2, TRIG_L0, younger);
  trig_at(at + 4, TRIG_L0, decided);
  trig_at(at + 10, TRIG_L1R, decided);
  while (now() < at + 60) @(posedge clk);
  index = timeout_entry_of(older.evt);
  check(index >= 0 && $countones(u_ref_log.entries[index].slots) == 2, $sformatf(
        "stimulus: the older event may hold slots %b",
        index >= 0 ? u_ref_log.entries[index].slots : 8'h0));
  check(u_ref_log.unsure_entries > 0, "stimulus: the slots in doubt left no order open");
  $display("DOUBT: %0d timeout entries in an open order, %0d followed", u_ref_log.unsure_entries,
           u_ref_log.follows);

  daq_always_ready();
  drain();
  rotation_design_checks("after the fragment");
endtask

// DISPATCH
function automatic bit rotation_test(string name);
  return name inside {"top_timeout_rotation", "top_timeout_rotation_zero",
                      "top_timeout_rotation_doubt"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_timeout_rotation": test_timeout_rotation(RotationL1Timeout, RotationL2Timeout);
    "top_timeout_rotation_zero": test_timeout_rotation(0, 0);
    "top_timeout_rotation_doubt": test_timeout_rotation_doubt();
    default: ;
  endcase
  if (rotation_test(test_name)) finish_test();
end
