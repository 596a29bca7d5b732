// Builder resets near the first and the last word of a fragment, included in the body
// of tb_top.

// BUILDER RESET AROUND THE START OF A READOUT
// Every pass starts from reset with the same events and section lengths, so the design
// reads them out in the same cycles after the first L0. A first pass without a reset
// finds the cycle F of the first word of the target fragment, and each later pass
// writes CMD.BUILDER_RESET with its access phase A at F - offset. Cycles are counted
// from the first L0 of the pass. The stream is idle and
// always ready. The model lets a fragment end with an abort trailer only if its first
// word is presented by A + 2, so a readout that had not started when the reset acted
// is sent whole after it. A fragment whose first word is transferred by A + 1 must be
// cut if more words are left of it in A + 1 than the builder can have queued.
localparam int CutCap = 300;
localparam int unsigned CutLinkTimeout = 3000;  // bunches
localparam int CutMostEvents = 3;
localparam int CutQueuedMost = 160;  // fragment words queued ahead of the stream, with margin

int cut_lengths[CutMostEvents][NumLinks];

typedef struct {
  longint first_at[CutMostEvents];  // cycle of the first word, -1 for none
  longint last_at[CutMostEvents];
  int words[CutMostEvents];  // words of the whole fragment
  bit cut[CutMostEvents];
} cut_result_t;

task automatic cut_pass(int events, longint access, string name, output cut_result_t result);
  l0_fields_t fields[CutMostEvents];
  int ids[CutMostEvents];
  longint offset;
  longint base;
  int aborted;
  probe_boot();
  set_all_caps(CutCap);
  apb_write(RegLinkTimeout, CutLinkTimeout);
  start_run();
  daq_always_ready();
  aborted = u_scoreboard.aborted_evts.size();
  probe_align(offset);
  base = u_model.cycle + 20;
  for (int index = 0; index < events; index++) begin
    fields[index] = new_l0();
    for (int link = 0; link < int'(NumLinks); link++) begin
      plan_length[link] = cut_lengths[index][link];
      plan_opt[link] = plain(0);
    end
    plan_mask = '1;
    send_event(fields[index], base + 10 * index - offset, 100, TRIG_L1A, 600 - 9 * index,
               TRIG_L2A, 20);
  end
  probe_until(base + 10 * events, name);
  for (int index = 0; index < events; index++) ids[index] = probe_event_id(fields[index].evt);
  if (access >= 0) begin
    probe_write_at(base + access, RegCmd, 32'h1 << CmdBuilderReset, offset);
    wait_recovery_idle(name);
    u_model.recovery_over();
  end
  drain();
  for (int index = 0; index < events; index++) begin
    result.first_at[index] = -1;
    result.last_at[index] = -1;
    result.words[index] = 0;
    result.cut[index] = 0;
    if (ids[index] < 0) continue;
    if (u_model.port_first_at.exists(ids[index]))
      result.first_at[index] = u_model.port_first_at[ids[index]] - base;
    if (u_model.port_last_at.exists(ids[index]))
      result.last_at[index] = u_model.port_last_at[ids[index]] - base;
    result.words[index] = 23;
    for (int link = 0; link < int'(NumLinks); link++)
      result.words[index] += (cut_lengths[index][link] + 1) / 2 + 2;
    for (int seen = aborted; seen < u_scoreboard.aborted_evts.size(); seen++)
      if (u_scoreboard.aborted_evts[seen] == fields[index].evt) result.cut[index] = 1;
  end
  check_counters();
endtask

// The target fragment of a pass against the pass without a reset
task automatic cut_expect(cut_result_t result, cut_result_t plain_pass, int target, longint access,
                          string name);
  longint left;
  if (result.first_at[target] >= 0 && result.first_at[target] <= access + 2)
    check(result.first_at[target] == plain_pass.first_at[target], $sformatf(
          "stimulus: %s, first word in cycle %0d, without the reset in %0d",
          name,
          result.first_at[target],
          plain_pass.first_at[target]
          ));
  if (result.first_at[target] >= 0 && result.first_at[target] <= access + 1) begin
    left = result.words[target] - (access + 2 - result.first_at[target]);
    if (left > CutQueuedMost)
      check(result.cut[target], $sformatf(
            "%s: the readout started in cycle %0d, before the reset, with %0d words left in A + 1, and is not cut",
            name,
            result.first_at[target],
            left
            ));
  end
  $display("CUT: %s, first word of the target in cycle %0d (A %0d), %s", name,
           result.first_at[target], access, result.cut[target] ? "cut" : "whole");
endtask

// One event, the reset from F - 6 to F + 3
task automatic test_cut_first_word();
  cut_result_t plain_pass;
  cut_result_t result;
  longint first;
  string name;
  for (int link = 0; link < int'(NumLinks); link++) cut_lengths[0][link] = random_range(20, 120);
  cut_pass(1, -1, "pass without a reset", plain_pass);
  first = plain_pass.first_at[0];
  check(first > 0, "stimulus: no fragment in the pass without a reset");
  for (int offset = 6; offset >= -3; offset--) begin
    name = $sformatf("reset in F %s %0d", offset < 0 ? "+" : "-", offset < 0 ? -offset : offset);
    cut_pass(1, first - offset, name, result);
    cut_expect(result, plain_pass, 0, first - offset, name);
  end
endtask

// Three events read out back to back, the reset from L - 5 to L + 2 with L the last
// word of the first fragment. The target is the second fragment, whose readout the
// builder takes while the first one ends.
task automatic test_cut_last_word();
  cut_result_t plain_pass;
  cut_result_t result;
  longint last;
  string name;
  for (int index = 0; index < CutMostEvents; index++)
    for (int link = 0; link < int'(NumLinks); link++)
      cut_lengths[index][link] = random_range(20, 120);
  cut_pass(CutMostEvents, -1, "pass without a reset", plain_pass);
  last = plain_pass.last_at[0];
  check(last > 0 && plain_pass.first_at[1] > last, "stimulus: the fragments are not in order");
  $display("CUT: last word of the first fragment in cycle %0d, first word of the second in %0d",
           last, plain_pass.first_at[1]);
  for (int offset = 5; offset >= -2; offset--) begin
    name = $sformatf("reset in L %s %0d", offset < 0 ? "+" : "-", offset < 0 ? -offset : offset);
    cut_pass(CutMostEvents, last - offset, name, result);
    cut_expect(result, plain_pass, 1, last - offset, name);
    check(!result.cut[2], $sformatf("%s: the third fragment is cut", name));
  end
endtask

// DISPATCH
function automatic bit cut_test(string name);
  return name inside {"top_cut_first_word", "top_cut_last_word"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_cut_first_word": test_cut_first_word();
    "top_cut_last_word": test_cut_last_word();
    default: ;
  endcase
  if (cut_test(test_name)) finish_test();
end
