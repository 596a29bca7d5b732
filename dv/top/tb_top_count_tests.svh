// Counter clears against link words at exact cycles, included in the body of tb_top.

// WORD MONITOR
// Model cycle of the first marked word of a link after it is armed: a data word
// equal to CountMarker, or any word with code_err.
localparam logic [15:0] CountMarker = 16'h5A5A;
bit count_armed[NumLinks];
longint count_word_at[NumLinks];
evt_cnt_t count_l0_evt;
longint count_l0_at;

initial begin
  while (!test_started) @(test_start);
  if (count_test(test_name)) begin
    forever begin
      @(posedge clk);
      #1;
      if (rst_n && trig_valid && trig_msg.kind == TRIG_L0 && trig_msg.evt == count_l0_evt)
        count_l0_at = u_model.cycle;
      for (int link = 0; link < int'(NumLinks); link++) begin
        if (count_armed[link] && link_in[link].valid &&
            (link_in[link].code_err || (!link_in[link].ctrl && link_in[link].data == CountMarker))) begin
          count_word_at[link] = u_model.cycle;
          count_armed[link]   = 0;
        end
      end
    end
  end
end

task automatic count_arm(int link);
  count_armed[link]   = 1;
  count_word_at[link] = -1;
endtask

task automatic count_expect_word(int link, longint at);
  check(count_word_at[link] == at, $sformatf(
        "stimulus: marked word of link %0d presented in cycle %0d, planned for %0d",
        link,
        count_word_at[link],
        at
        ));
endtask

// A lone data word on a link with no section open is a stray word
task automatic count_stray_word(int link, longint at, longint offset);
  link_in_t words[$];
  words = {data_word(CountMarker)};
  count_arm(link);
  link_add(link, at - offset, words);
endtask

// A section of the event whose code-error payload word is presented in cycle at
localparam int CountErrIndex = 10;

task automatic count_code_err_section(int link, l0_fields_t fields, longint at, longint offset);
  link_in_t words[$];
  section_opt_t opt;
  opt = plain(0);
  opt.code_err_at = CountErrIndex;
  build_section(words, fields.evt, aligned(fields.bc, link), 2 * CountErrIndex, opt);
  count_arm(link);
  link_add(link, at - 3 - CountErrIndex - offset, words);
endtask

// COUNTER_CLEAR WITH ITS ACCESS PHASE IN A1
// Links 0 to 3 get a stray word and links 4 to 7 a code-error payload word in A1 - 1,
// A1, A1 + 1 and A1 + 2. A word is counted two cycles after it is presented and the
// clear acts in A1 + 1, so only the words of A1 - 1 are cleared.
task automatic count_clear_register();
  l0_fields_t fields;
  longint offset;
  longint base;
  longint clear_at;
  probe_align(offset);
  base = u_model.cycle + 10;
  clear_at = base + 300;
  fields = new_l0();
  trig_at(base - offset, TRIG_L0, fields);
  trig_at(base + 100 - offset, TRIG_L1A, fields);
  trig_at(base + 1000 - offset, TRIG_L2A, fields);
  for (int index = 0; index < 4; index++) begin
    count_stray_word(index, clear_at - 1 + index, offset);
    count_code_err_section(4 + index, fields, clear_at - 1 + index, offset);
  end
  plan_all(20, 0);
  plan_mask = 12'hF0F;
  send_sections(fields, clear_at + 20 - offset);
  probe_write_at(clear_at, RegCmd, 32'h1 << CmdCounterClear, offset);
  busy_cycles = 0;
  drain();
  for (int index = 0; index < 4; index++) begin
    count_expect_word(index, clear_at - 1 + index);
    count_expect_word(4 + index, clear_at - 1 + index);
    expect_model_link(index, LINK_EV_STRAY, index == 0 ? 0 : 1);
    expect_model_link(4 + index, LINK_EV_CODE_ERR, index == 0 ? 0 : 1);
  end
  check(u_scoreboard.compared == 1, $sformatf("%0d fragments, expected 1", u_scoreboard.compared));
  check_counters();
endtask

// L0 OUT OF SEQUENCE IN A1 OR A1 + 1 OF A COUNTER_CLEAR
// A trigger message is counted in the cycle after it is presented, so the
// EVT_SEQUENCE violation of an L0 in A1 is cleared and that of an L0 in A1 + 1 is kept.
task automatic count_clear_trigger(int delay);
  l0_fields_t fields;
  longint offset;
  longint clear_at;
  probe_align(offset);
  clear_at = u_model.cycle + 20;
  next_evt += 24'd5;
  fields = new_l0();
  count_l0_evt = fields.evt;
  count_l0_at = -1;
  trig_at(clear_at + delay - offset, TRIG_L0, fields);
  trig_at(clear_at + 100 - offset, TRIG_L1R, fields);
  probe_write_at(clear_at, RegCmd, 32'h1 << CmdCounterClear, offset);
  busy_cycles = 0;
  drain();
  check(count_l0_at == clear_at + delay, $sformatf(
        "stimulus: L0 presented in cycle %0d, planned for %0d", count_l0_at, clear_at + delay));
  expect_model_viol(VIOL_EVT_SEQUENCE, delay);
  check_counters();
endtask

// RUN CLEAR WITH ITS END IN D
// Links 0 to 2 get a stray word in D - 1, D and D + 1. The word of D - 1 comes before
// the fill is done and is ignored, and the word of D is counted in D + 2, after the
// clear.
task automatic count_clear_run();
  longint offset;
  longint done;
  run_clear_issue();
  done = u_model.request_start + RunClearCycles;
  probe_align(offset);
  for (int index = 0; index < 3; index++) count_stray_word(index, done - 1 + index, offset);
  probe_until(done + 4, "run clear end");
  wait_busy_low();
  busy_cycles = 0;
  check_after_run_clear();
  drain();
  for (int index = 0; index < 3; index++) begin
    count_expect_word(index, done - 1 + index);
    expect_model_link(index, LINK_EV_STRAY, index == 0 ? 0 : 1);
  end
  check_counters();
endtask

task automatic test_count_clear_edges();
  boot();
  start_run();
  count_clear_register();
  count_clear_trigger(0);
  count_clear_trigger(1);
  count_clear_run();
endtask

function automatic bit count_test(string name);
  return name inside {"top_count_clear_edges"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_count_clear_edges": test_count_clear_edges();
    default: ;
  endcase
  if (count_test(test_name)) finish_test();
end
