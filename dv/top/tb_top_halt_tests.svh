// Tests of timeouts that wait together while only one of their codes halts the run,
// included in the body of tb_top.

// SET-UP
// An event that is L1-accepted at once reaches its L2 timeout in the cycle in which a
// younger event reaches its L1 timeout, and the two wait together for their entries.
// The fillers are L0s of one link in every other cycle around that cycle, so that one
// message entry falls between the two timeout entries and the second of them comes
// two cycles after the first. If the halting timeout is entered first, the second one
// is then frozen out. The spare takes a slot ahead of the older event and is rejected
// before the younger L0, to give the younger event the lower slot. With the rotation
// starting from the slot of the last entry, the older event is entered first in the
// rounds without the spare and the younger one in the rounds with it.
localparam int unsigned HaltL1Timeout = 100;
localparam int unsigned HaltL2Timeout = 200;
localparam int unsigned HaltLinkTimeout = 150;
localparam int unsigned HaltReaction = 100;  // no filler L0 is an L0_BUSY violation
localparam int HaltFillers = 4;
localparam logic [31:0] HaltLinkEn = 32'h001;

typedef struct {
  l0_fields_t older;
  l0_fields_t younger;
  int first;  // model entry of the timeout entered first
  int second;
} halt_pair_t;

task automatic halt_setup(logic [15:0] mask);
  boot();
  apb_write(RegL1Timeout, HaltL1Timeout);
  apb_write(RegL2Timeout, HaltL2Timeout);
  apb_write(RegLinkTimeout, HaltLinkTimeout);
  apb_write(RegReactionTime, HaltReaction);
  apb_write(RegLinkEn, HaltLinkEn);
  apb_write(RegHaltMask, 32'(mask));
  set_reserve(0, DefaultPageReserve);
  start_run();
endtask

task automatic halt_pair(bit younger_low, bit fillers, output halt_pair_t pair);
  l0_fields_t spare;
  l0_fields_t filler[HaltFillers];
  longint at;
  longint base;
  at = now() + 4;
  if (younger_low) begin
    spare = new_l0();
    trig_at(at, TRIG_L0, spare);
    at += 4;
  end
  pair.older = new_l0();
  pair.younger = new_l0();
  for (int index = 0; index < HaltFillers && fillers; index++) filler[index] = new_l0();
  trig_at(at, TRIG_L0, pair.older);
  if (younger_low) trig_at(at + 2, TRIG_L1R, spare);
  trig_at(at + 4, TRIG_L1A, pair.older);
  trig_at(at + 2 * (longint'(HaltL2Timeout) - longint'(HaltL1Timeout)), TRIG_L0, pair.younger);
  base = at + 2 * longint'(HaltL2Timeout);
  for (int index = 0; index < HaltFillers; index++) begin
    if (!fillers) break;
    trig_at(base - 2 + 2 * index, TRIG_L0, filler[index]);
    trig_at(base + 60 + 2 * index, TRIG_L1R, filler[index]);
  end
  while (now() < base + 120) @(posedge clk);
  drain();

  // the model's entries of the two timeouts
  pair.first  = -1;
  pair.second = -1;
  foreach (u_ref_log.entries[index]) begin
    if (u_ref_log.entries[index].kind != 3'd0 || u_ref_log.entries[index].id < 0) continue;
    if (u_ref_log.entries[index].evt != pair.older.evt &&
        u_ref_log.entries[index].evt != pair.younger.evt)
      continue;
    if (pair.first < 0) pair.first = index;
    else pair.second = index;
  end
  if (pair.first < 0 || pair.second < 0) begin
    fail("stimulus: the two timeouts were not both entered");
    return;
  end
  check(u_ref_log.entries[pair.first].ready_cycle == u_ref_log.entries[pair.second].ready_cycle,
        "stimulus: the two timeouts were not found in one cycle");
  check(u_ref_log.entries[pair.second].cycle - u_ref_log.entries[pair.first].cycle ==
            (fillers ? 2 : 1) && pair.second - pair.first == (fillers ? 2 : 1),
        $sformatf("stimulus: the timeouts entered in cycles %0d and %0d, planned %0d apart",
                  u_ref_log.entries[pair.first].cycle, u_ref_log.entries[pair.second].cycle,
                  fillers ? 2 : 1));
endtask

function automatic string halt_order(halt_pair_t pair);
  return $sformatf(
      "evt %06h (code %0d) in cycle %0d, then evt %06h (code %0d) in cycle %0d%s",
      u_ref_log.entries[pair.first].evt,
      u_ref_log.entries[pair.first].code,
      u_ref_log.entries[pair.first].cycle,
      u_ref_log.entries[pair.second].evt,
      u_ref_log.entries[pair.second].code,
      u_ref_log.entries[pair.second].cycle,
      u_ref_log.entries[pair.second].frozen ? ", frozen out" : ""
  );
endfunction

// The outcome of the order the model now holds, as the specification gives it
task automatic halt_outcome(halt_pair_t pair, bit fillers, string when);
  bit first_halts;
  first_halts = u_ref_log.halting(u_ref_log.entries[pair.first].code);
  check(u_ref_log.first_valid && u_ref_log.first_index == pair.first, $sformatf(
        "model check %s: the first violation is not the timeout entered first", when));
  check(u_ref_log.entries[pair.second].frozen == (first_halts && fillers), $sformatf(
        "model check %s: the second timeout is %0sfrozen out", when,
        u_ref_log.entries[pair.second].frozen ? "" : "not "));
  check(!u_ref_log.entries[pair.first].frozen && !u_ref_log.entries[pair.first+1].frozen,
        $sformatf("model check %s: an entry up to the cycle after the halt is frozen out", when));
  check(u_model.halted, $sformatf("model check %s: the run is not halted", when));
endtask

task automatic halt_round_checks(halt_pair_t pair, bit fillers, string when);
  check_first_violation(when);
  check_log_status(when);
  check_ring(when);
  feature_expect(RegStatus, 32'h1 << StatusHalted, 32'h1 << StatusHalted, {
                 "STATUS.HALTED ", when});
  halt_outcome(pair, fillers, when);
  $display("HALT SPLIT %s: %s", when, halt_order(pair));
  check_counters();
endtask

// HALT_MASK on one of the two codes, each round with a message entry between the two
// timeout entries, and once more with the two entries back to back
task automatic test_timeout_halt_split(viol_code_e halting_code);
  halt_pair_t pair;
  string when;
  int halting_first;
  halting_first = 0;
  halt_setup(16'h1 << halting_code);
  for (int round = 0; round < 4; round++) begin
    when = $sformatf("in round %0d", round);
    halt_pair(round % 2 == 1, round < 2, pair);
    if (u_ref_log.halting(u_ref_log.entries[pair.first].code)) halting_first++;
    halt_round_checks(pair, round < 2, when);
    request_write(RegCmd, 32'h1 << CmdHaltClear, 0, "HALT_CLEAR");
    repeat (30) @(posedge clk);
    counter_clear();
    repeat (4) @(posedge clk);
  end
  check_log_status("at the end");
  check_counters();
  check(halting_first == 2, $sformatf(
        "stimulus: the halting timeout is entered first in %0d of 4 rounds, planned 2",
        halting_first));
  check(u_ref_log.unsure_entries == 0, $sformatf(
        "model check: the order of %0d timeout entries is left open", u_ref_log.unsure_entries));
endtask

// No halt. The first violation is read ahead of the rows in each round, and the
// rotation makes it the L2 timeout in the first round and the L1 timeout in the second.
task automatic test_timeout_first_alternative();
  halt_pair_t pair;
  string when;
  int l1_first;
  l1_first = 0;
  halt_setup(16'h0);
  for (int round = 0; round < 2; round++) begin
    when = $sformatf("in round %0d", round);
    halt_pair(round % 2 == 1, 0, pair);
    if (u_ref_log.entries[pair.first].code == 4'(VIOL_L1_TIMEOUT)) l1_first++;
    check_first_violation(when);
    check(u_ref_log.first_index == pair.first, $sformatf(
          "model check %s: the first violation is not the timeout entered first", when));
    check_log_status(when);
    check_ring(when);
    $display("FIRST ALTERNATIVE %s: %s", when, halt_order(pair));
    check_counters();
    counter_clear();
    repeat (4) @(posedge clk);
  end
  check_first_violation("at the end");
  check_counters();
  check(l1_first == 1, $sformatf(
        "stimulus: the L1 timeout is entered first in %0d of 2 rounds, planned 1", l1_first));
  check(u_ref_log.unsure_entries == 0, $sformatf(
        "model check: the order of %0d timeout entries is left open", u_ref_log.unsure_entries));
endtask

// DISPATCH
function automatic bit halt_test(string name);
  return name inside {"top_timeout_halt_split_1", "top_timeout_halt_split_2",
                      "top_timeout_first_alternative"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_timeout_halt_split_1": test_timeout_halt_split(VIOL_L1_TIMEOUT);
    "top_timeout_halt_split_2": test_timeout_halt_split(VIOL_L2_TIMEOUT);
    "top_timeout_first_alternative": test_timeout_first_alternative();
    default: ;
  endcase
  if (halt_test(test_name)) finish_test();
end
