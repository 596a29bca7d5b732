// Tests for cover points that no other test reaches, included in the body of tb_top.

// CLOSE BOUND
// Eight events back to back on all twelve links, every section ending in the same
// cycle on every link. Sections with and without data alternate between links and
// events, and accepted and rejected events alternate, so that the builder reads
// descriptors for a readout or a discard walk while the closes arrive. In the
// shortest rounds a section is a header, at most one payload word and no END pair,
// so the next HEADER closes it with NO_END and every link closes every four cycles,
// three closes a cycle for the three descriptor macros. In the dead round no link
// sends anything and the eight L1As come in consecutive cycles, so every link closes
// its eight events at their deadlines, one a cycle.
localparam int unsigned CloseBoundEvents = 8;

typedef enum int {
  BoundParity,  // data where link and event differ in parity
  BoundEvents,  // whole events empty or with data
  BoundRandom,  // random lengths up to the span
  BoundAll,  // data on every link
  BoundLinks,  // data on even links, empty sections on odd links
  BoundDead  // no word on any link
} bound_pattern_e;

task automatic close_bound_section(ref link_in_t words[$], input l0_fields_t fields,
                                   input int link, input int length, input int span,
                                   input bit end_pair);
  words.push_back(control({4'h1, 4'h0, fields.evt[23:16]}));
  words.push_back(data_word(fields.evt[15:0]));
  words.push_back(data_word({4'h0, aligned(fields.bc, link)}));
  for (int index = 0; index < length; index++) words.push_back(data_word(16'(random32())));
  repeat (span - length) words.push_back(control(16'h0000));
  if (end_pair) begin
    words.push_back(control(EndWord));
    words.push_back(control(EndWord));
  end
endtask

task automatic close_bound_round(bound_pattern_e pattern, int l2_reject_every, int span,
                                 bit no_end = 0);
  l0_fields_t fields[CloseBoundEvents];
  link_in_t words[$];
  int lengths[CloseBoundEvents][NumLinks];
  longint start;
  longint data_start;
  int l1_spacing;
  l1_spacing = pattern == BoundDead ? 1 : 4;
  start = now() + 2;
  for (int index = 0; index < int'(CloseBoundEvents); index++) begin
    fields[index] = new_l0();
    trig_at(start + 4 * index, TRIG_L0, fields[index]);
    trig_at(start + 100 + l1_spacing * index, TRIG_L1A, fields[index]);
    trig_at(start + 160 + 4 * index,
            l2_reject_every > 0 && index % l2_reject_every == 1 ? TRIG_L2R : TRIG_L2A,
            fields[index]);
  end
  for (int index = 0; index < int'(CloseBoundEvents); index++) begin
    for (int link = 0; link < int'(NumLinks); link++) begin
      case (pattern)
        BoundParity: lengths[index][link] = (link + index) % 2 == 0 ? 0 : span;
        BoundEvents: lengths[index][link] = index % 2 == 0 ? 0 : span;
        BoundRandom: lengths[index][link] = random_range(0, span);
        BoundLinks: lengths[index][link] = link % 2 == 0 ? span : 0;
        default: lengths[index][link] = span;
      endcase
    end
  end
  data_start = start + 260;
  if (pattern != BoundDead) begin
    for (int link = 0; link < int'(NumLinks); link++) begin
      words = {};
      for (int index = 0; index < int'(CloseBoundEvents); index++) begin
        close_bound_section(words, fields[index], link, lengths[index][link], span,
                            !no_end || index == int'(CloseBoundEvents) - 1);
      end
      link_add(link, data_start, words);
    end
  end

  // a dead round has nothing queued on the links, so drain waits for the messages
  while (now() < start + 200) @(posedge clk);
  drain();
endtask

// Batches of four events, one every 500 cycles. Each batch closes on every link in
// four cycles after the last, one-word and empty sections closed by the next HEADER,
// while the L0s of the next batch come one a bunch, so that their trigger records
// and the builder's descriptor reads go before the closes at the descriptor macros.
localparam int unsigned PipelineEvents = 4;
localparam int unsigned PipelinePeriod = 500;

task automatic close_bound_pipeline(int batches);
  l0_fields_t fields[$];
  link_in_t words[$];
  longint start;
  longint batch_start;
  int first;
  start = now() + 2;
  for (int batch = 0; batch < batches; batch++) begin
    batch_start = start + PipelinePeriod * batch;
    first = fields.size();
    for (int index = 0; index < int'(PipelineEvents); index++) begin
      fields.push_back(new_l0());
      trig_at(batch_start + 2 * index, TRIG_L0, fields[$]);
      trig_at(batch_start + 100 + index, TRIG_L1A, fields[$]);
      trig_at(batch_start + 160 + 4 * index, index % 2 == 1 ? TRIG_L2R : TRIG_L2A, fields[$]);
    end
    for (int link = 0; link < int'(NumLinks); link++) begin
      words = {};
      for (int index = 0; index < int'(PipelineEvents); index++) begin
        close_bound_section(words, fields[first+index], link, (link + index) % 2, 1,
                            index == int'(PipelineEvents) - 1);
      end
      link_add(link, batch_start + PipelinePeriod, words);
    end
  end
  while (now() < start + PipelinePeriod * batches + 200) @(posedge clk);
  drain();
endtask

task automatic test_cov_close_bound();
  int expected;
  int rounds;
  boot();
  apb_write(RegLinkTimeout, 300);
  set_all_caps(64);
  start_run();
  expected = 0;
  rounds = 0;
  close_bound_round(BoundParity, 2, 4);
  expected += CloseBoundEvents / 2;
  close_bound_round(BoundEvents, 0, 4);
  expected += CloseBoundEvents;
  close_bound_round(BoundParity, 0, 1);
  expected += CloseBoundEvents;
  close_bound_round(BoundAll, 0, 1);
  expected += CloseBoundEvents;
  close_bound_round(BoundAll, 2, 1, 1);
  expected += CloseBoundEvents / 2;
  close_bound_round(BoundLinks, 0, 1, 1);
  expected += CloseBoundEvents;
  close_bound_round(BoundParity, 3, 1, 1);
  expected += CloseBoundEvents - 3;
  close_bound_round(BoundDead, 2, 0);
  expected += CloseBoundEvents / 2;
  rounds = 8;
  for (int round = 0; round < 3; round++) begin
    close_bound_round(BoundRandom, 3, 8);
    expected += CloseBoundEvents - 3;
  end
  rounds += 3;
  close_bound_pipeline(6);
  expected += 6 * PipelineEvents / 2;
  daq_backpressure(30, 0, 1);
  close_bound_round(BoundEvents, 2, 4);
  expected += CloseBoundEvents / 2;
  rounds++;
  check(u_scoreboard.compared == expected, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, expected));
  for (int link = 0; link < int'(NumLinks); link++) begin
    expect_model_link(link, LINK_EV_SECTION,
                      rounds * int'(CloseBoundEvents) + 6 * int'(PipelineEvents));
    expect_model_link(link, LINK_EV_MISSING, CloseBoundEvents);
    expect_model_link(link, LINK_EV_NO_END,
                      3 * (CloseBoundEvents - 1) + 6 * (PipelineEvents - 1));
  end
  check_counters();
endtask

// RECOVERY EDGES
// A request started in idle takes the same time every time, so a first request
// measures the cycle D in which it is done, and repeats of it place the next request
// in D, where it must be refused, and in D + 1, where it must be taken.
localparam int unsigned RequestLink = 0;
localparam int unsigned RequestBuilder = 1;
localparam int unsigned RequestRunClear = 2;

function automatic logic [15:0] request_address(int kind);
  return kind == RequestLink ? RegLinkReset : RegCmd;
endfunction

function automatic logic [31:0] request_data(int kind);
  case (kind)
    RequestLink: return 32'h0000_0842;
    RequestBuilder: return 32'h1 << CmdBuilderReset;
    default: return 32'h1 << CmdBitRunClear;
  endcase
endfunction

// The model holds a request until the test has seen its end
task automatic request_over(int kind);
  if (kind == RequestRunClear) begin
    u_model.run_clear_over();
    busy_cycles = 0;
  end else begin
    u_model.recovery_over();
  end
  u_model.recovery_hold = 0;
endtask

task automatic request_start(int kind);
  u_model.recovery_hold = 1;
  request_write(request_address(kind), request_data(kind), 0, "request in idle");
endtask

task automatic request_wait(int kind, int delay);
  logic [31:0] value;
  int polls;
  repeat (delay) @(posedge clk);
  polls = 0;
  do begin
    apb_read(RegStatus, value);
    polls++;
  end while (value[StatusBitRecoveryBusy] && polls < 2000);
  check(!value[StatusBitRecoveryBusy], "STATUS.RECOVERY_BUSY never fell");
  request_over(kind);
endtask

// An access issued just after a rising edge takes its access phase two edges later.
// A request of end_kind that the model still holds is ended just before.
task automatic access_at(longint target, logic [15:0] addr, logic [31:0] data, bit refused,
                         string name, int end_kind = -1);
  @(posedge clk);
  while (u_cov.edges < target - 2) @(posedge clk);
  check(u_cov.edges == target - 2, $sformatf("stimulus: %s planned too late", name));
  if (end_kind >= 0) begin
    request_over(end_kind);
    u_model.recovery_hold = 1;
  end
  request_write(addr, data, refused, name);
  check(u_cov.last_access_at == target, $sformatf(
        "stimulus: %s in cycle %0d, planned for %0d", name, u_cov.last_access_at, target));
endtask

task automatic measure_request(int kind);
  for (int delay = 0; delay < 6 && u_cov.idle_length[kind] < 0; delay++) begin
    request_start(kind);
    request_wait(kind, delay);
    repeat (20) @(posedge clk);
  end
  check(u_cov.idle_length[kind] >= 0, $sformatf(
        "no STATUS read saw request %0d done with RECOVERY_BUSY still set", kind));
  $display("request %0d from idle is done %0d cycles after its access phase", kind,
           u_cov.idle_length[kind]);
endtask

// The second request, in D and then in D + 1 of the first one
task automatic request_after(int first, int second);
  longint done;
  request_start(first);
  done = u_cov.request_at + u_cov.idle_length[first];
  access_at(done, request_address(second), request_data(second), 1, "request in D");
  request_wait(first, 0);
  repeat (20) @(posedge clk);

  request_start(first);
  done = u_cov.request_at + u_cov.idle_length[first];
  access_at(done + 1, request_address(second), request_data(second), 0, "request in D + 1",
            first);
  request_wait(second, 0);
  repeat (20) @(posedge clk);
endtask

task automatic test_cov_recovery_edges();
  l0_fields_t fields;
  logic [31:0] value;
  boot();
  start_run();
  measure_request(RequestLink);
  measure_request(RequestBuilder);
  measure_request(RequestRunClear);
  start_run();
  request_after(RequestLink, RequestBuilder);
  request_after(RequestBuilder, RequestRunClear);
  start_run();
  request_after(RequestRunClear, RequestLink);
  request_after(RequestLink, RequestRunClear);
  start_run();

  // the block still works after the requests
  apb_read(RegIrqStatus, value);
  check(value[IrqLinkResetDone] && value[IrqBuilderResetDone] && value[IrqBitRunClearDone],
        $sformatf("IRQ_STATUS %08h after every request was done", value));
  fields = new_l0();
  plan_all(200, 5);
  send_event(fields, now() + 2, 100, TRIG_L1A, 1000, TRIG_L2A, 100);
  drain();
  check(u_scoreboard.compared == 1, $sformatf("%0d fragments, expected 1", u_scoreboard.compared));
  counter_clear();
  check_counters();
endtask

// EVERY LINK EVENT ON EVERY LINK, CHAINS OF 1 TO 16 PAGES
// Small caps first (the default cap on link 0): a truncated section with a code error, a bunch mismatch and an
// unexpected control word, one cut by a stray header, an event without data closed
// as missing by the next header, and a section without END closed by the deadline.
// Then caps of 2048 words: sections of 1 to 16 whole pages and one truncated.
task automatic link_events_short();
  l0_fields_t fields[6];
  longint start;
  apb_write(RegLinkTimeout, 1000);
  set_all_caps(64);
  set_cap(0, DefaultCap);
  start_run();
  start = now() + 2;
  for (int index = 0; index < 6; index++) begin
    fields[index] = new_l0();
    plan_all(20, 0);
    case (index)
      0: begin
        for (int link = 0; link < int'(NumLinks); link++) begin
          plan_length[link] = 100;
          plan_opt[link].code_err_at = 3;
          plan_opt[link].bc_shift = 12'd1;
          plan_opt[link].unexp_at = 5;
          plan_opt[link].unexp_kind = 4'h7;
        end
        plan_length[0] = DefaultCap + 76;
      end
      1: for (int link = 0; link < int'(NumLinks); link++) plan_opt[link].end_words = 0;
      2: for (int link = 0; link < int'(NumLinks); link++) plan_opt[link].stray_before = 4;
      3: plan_mask = '0;
      4: for (int link = 0; link < int'(NumLinks); link++) plan_opt[link].end_words = 0;
      default: ;
    endcase
    send_event(fields[index], start + (index == 0 ? 0 : 1100 + 300 * index) +
               (index == 5 ? 2000 : 0), 100, TRIG_L1A, 2400, TRIG_L2A, 100);
  end
  drain();
  for (int link = 0; link < int'(NumLinks); link++) begin
    expect_model_link(link, LINK_EV_TRUNCATED, 1);
    expect_model_link(link, LINK_EV_CODE_ERR, 1);
    expect_model_link(link, LINK_EV_HDR_BC, 1);
    expect_model_link(link, LINK_EV_NO_END, 1);
    expect_model_link(link, LINK_EV_MISSING, 1);
    expect_model_link(link, LINK_EV_TIMEOUT, 1);
  end
  check_counters();
endtask

task automatic link_events_chains();
  l0_fields_t fields[2];
  longint start;
  apb_write(RegCtrl, 32'h0);
  apb_write(RegLinkTimeout, DefaultLinkTimeout);
  set_all_caps(2048);
  start_run();
  start = now() + 2;
  for (int index = 0; index < 2; index++) begin
    fields[index] = new_l0();
    plan_all(0, 0);
    for (int link = 0; link < int'(NumLinks); link++) begin
      plan_length[link] = 128 * (12 * index + link + 1);
    end
    if (index == 1) begin
      plan_mask = 12'h01F;
      plan_length[4] = 2100;
    end
    send_event(fields[index], start + 8 * index, 100, TRIG_L1A, 3000, TRIG_L2A, 100);
  end
  drain();
  expect_model_link(4, LINK_EV_TRUNCATED, 2);
  check_counters();
endtask

task automatic test_cov_link_events();
  boot();
  link_events_short();
  link_events_chains();
  check(u_scoreboard.compared == 8, $sformatf("%0d fragments, expected 8", u_scoreboard.compared));
endtask

// DISPATCH
function automatic bit cov_test(string name);
  return name inside {"top_cov_close_bound", "top_cov_recovery_edges", "top_cov_link_events"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_cov_close_bound": test_cov_close_bound();
    "top_cov_recovery_edges": test_cov_recovery_edges();
    "top_cov_link_events": test_cov_link_events();
    default: ;
  endcase
  if (cov_test(test_name)) finish_test();
end
