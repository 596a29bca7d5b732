// Tests of tb_top, included in its body.

// HELPERS
task automatic wait_until_published(int count, int limit = 100000);
  int waited;
  waited = 0;
  while (u_model.exp_published < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (u_model.exp_published < count)
    fail($sformatf("model published %0d fragments, expected %0d", u_model.exp_published, count));
endtask

task automatic wait_events_complete(int limit = 200000);
  int waited;
  waited = 0;
  while ((u_model.order.size() > 0 || !links_idle() || !u_trig.idle()) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) fail("events never completed");
endtask

task automatic compare_words(int number, logic [31:0] expected[$]);
  logic [31:0] model_words[$];
  model_words = u_model.exp_words[u_model.published_ids[number]];
  if (model_words.size() != expected.size()) begin
    fail($sformatf(
         "model check: fragment %0d has %0d words, hand-computed %0d",
         number,
         model_words.size(),
         expected.size()
         ));
    return;
  end
  foreach (expected[index]) begin
    if (model_words[index] !== expected[index]) begin
      fail($sformatf(
           "model check: fragment %0d word %0d model %08h hand-computed %08h",
           number,
           index,
           model_words[index],
           expected[index]
           ));
      return;
    end
  end
endtask

task automatic expect_model_viol(viol_code_e code, int count);
  check(u_model.viol_count[code] == count, $sformatf(
        "model check: violation %0d counted %0d, hand-computed %0d",
        code,
        u_model.viol_count[code],
        count
        ));
endtask

task automatic expect_model_link(int link, int kind, int count);
  check(u_model.link_count[link][kind] == count, $sformatf(
        "model check: link %0d counter %0d is %0d, hand-computed %0d",
        link,
        kind,
        u_model.link_count[link][kind],
        count
        ));
endtask

task automatic read_pages(output int free, output int available);
  logic [31:0] value;
  apb_read(RegPages, value);
  free = value[9:0];
  available = $signed(value[31:16]);
endtask

// SMOKE: one link and one event, then twelve links
task automatic test_smoke();
  l0_fields_t fields;
  int lengths[12] = '{0, 1, 2, 3, 4, 5, 127, 128, 129, 255, 256, 257};
  boot();
  apb_write(RegLinkEn, 32'h001);
  start_run();
  fields = new_l0();
  plan_all(0);
  plan_mask = 12'h001;
  plan_length[0] = 50;
  send_event(fields, now() + 2, 100, TRIG_L1A, 1000, TRIG_L2A, 100);
  drain();
  check(u_scoreboard.compared == 1, "one-link event: no fragment compared");
  check_counters();

  apb_write(RegLinkEn, 32'hFFF);
  for (int event_index = 0; event_index < 4; event_index++) begin
    fields = new_l0();
    plan_all(0, 5 * event_index);
    for (int link = 0; link < int'(NumLinks); link++) begin
      plan_length[link] = event_index == 0 ? lengths[link] : random_range(0, 400);
    end
    send_event(fields, now() + 2, 100, TRIG_L1A, 1000, TRIG_L2A, 100);
    repeat (400) @(posedge clk);
  end
  drain();
  check(u_scoreboard.compared == 5, $sformatf(
        "%0d fragments compared, expected 5", u_scoreboard.compared));
  check_counters();
endtask

// MODEL CHECK: two events against fragments computed by hand
task automatic test_model_check();
  l0_fields_t fields;
  link_in_t words[$];
  logic [31:0] expected[$];
  longint start;
  boot();
  apb_write(RegLinkEn, 32'h001);
  start_run();

  fields = '{
      evt: 24'h0,
      bc: 12'h123,
      orbit: 32'h45,
      classes: {4'h4, 32'h3, 32'h2, 32'h1},
      cluster: 4'd3
  };
  next_evt = 24'h2;
  words = {control(16'h1000), data_word(16'h0000), data_word(16'h0123)};
  for (int index = 1; index <= 5; index++) words.push_back(data_word(16'(index)));
  words.push_back(control(EndWord));
  words.push_back(control(EndWord));
  start = now() + 2;
  trig_at(start, TRIG_L0, fields);
  trig_at(start + 100, TRIG_L1A, fields);
  trig_at(start + 1000, TRIG_L2A, fields);
  link_add(0, start + 200, words);
  wait_until_published(1);
  expected = {
    32'hA510_1403, 32'h0000_0000, 32'h0001_0123, 32'h0000_0045, 32'h1, 32'h2, 32'h3, 32'h4, 32'h5
  };
  repeat (11) expected.push_back(32'h0);
  expected = {
    expected,
    32'h0002_0001,
    32'h0004_0003,
    32'h0000_0005,
    32'h2000_2000,
    32'h9C1C_444C,
    32'h5A00_001C,
    32'h0,
    32'h2A14_EAFB
  };
  compare_words(0, expected);

  fields = '{
      evt: 24'h1,
      bc: 12'h124,
      orbit: 32'h45,
      classes: {4'h8, 32'h7, 32'h6, 32'h5},
      cluster: 4'd8
  };
  words = {
    control(16'h1000), data_word(16'h0001), data_word(16'h0125), control(EndWord), control(EndWord)
  };
  start = now() + 2;
  trig_at(start, TRIG_L0, fields);
  trig_at(start + 100, TRIG_L1A, fields);
  trig_at(start + 1000, TRIG_L2A, fields);
  link_add(0, start + 200, words);
  wait_until_published(2);
  expected = {
    32'hA510_1408,
    32'h0000_0001,
    32'h0001_0124,
    32'h0000_0045,
    32'h5,
    32'h6,
    32'h7,
    32'h8,
    32'h1000_0000
  };
  repeat (11) expected.push_back(32'h0);
  expected = {expected, 32'h2000_2000, 32'h2267_B934, 32'h5A00_0019, 32'h0, 32'h771F_0E56};
  compare_words(1, expected);

  // two links, each CRC word right after its END word; link 1 empty with a bunch
  // mismatch
  apb_write(RegLinkEn, 32'h003);
  repeat (4) @(posedge clk);
  fields = '{
      evt: 24'h2,
      bc: 12'h200,
      orbit: 32'h46,
      classes: {4'h1, 32'hA, 32'hB, 32'hC},
      cluster: 4'd1
  };
  next_evt = 24'h3;
  start = now() + 2;
  trig_at(start, TRIG_L0, fields);
  trig_at(start + 100, TRIG_L1A, fields);
  trig_at(start + 1000, TRIG_L2A, fields);
  words = {
    control(16'h1000),
    data_word(16'h0002),
    data_word(16'h0200),
    data_word(16'h1111),
    data_word(16'h2222),
    data_word(16'h3333),
    control(EndWord),
    control(EndWord)
  };
  link_add(0, start + 200, words);
  words = {
    control(16'h1000), data_word(16'h0002), data_word(16'h0201), control(EndWord), control(EndWord)
  };
  link_add(1, start + 200, words);
  wait_until_published(3);
  expected = {
    32'hA510_1401,
    32'h0000_0002,
    32'h0003_0200,
    32'h0000_0046,
    32'hC,
    32'hB,
    32'hA,
    32'h1,
    32'h0000_0003,
    32'h1000_0000
  };
  repeat (10) expected.push_back(32'h0);
  expected = {
    expected,
    32'h2222_1111,
    32'h0000_3333,
    32'h2000_2000,
    32'h1460_4871,
    32'h2000_2000,
    32'h2267_B934,
    32'h5A00_001D,
    32'h0,
    32'h4A63_181A
  };
  compare_words(2, expected);
  expect_model_link(0, LINK_EV_HDR_BC, 1);
  expect_model_link(1, LINK_EV_HDR_BC, 1);
  expect_model_link(0, LINK_EV_SECTION, 3);
  expect_model_viol(VIOL_EVT_SEQUENCE, 0);
  drain();
  check(u_scoreboard.compared == 3, "model check: three fragments expected");
  check_counters();
endtask

// RANDOM MIXES
task automatic pause_now_and_then(int times, int gap, int length);
  for (int index = 0; index < times && !traffic_stop; index++) begin
    repeat (gap) @(posedge clk);
    u_sink.set_pause(1);
    repeat (length) @(posedge clk);
    u_sink.set_pause(0);
  end
endtask

task automatic test_random_mix(bit with_errors);
  traffic_t traffic;
  boot();
  if (with_errors) apb_write(RegLinkTimeout, 1000);
  start_run();
  daq_backpressure(70, 2, 40);
  traffic = traffic_default();
  traffic.events = 40;
  traffic.l0_per_bunch = 0.0015;
  traffic.size_min = 0;
  traffic.size_max = 300;
  traffic.l1_accept_percent = 90;
  traffic.l2_accept_percent = 75;
  traffic.error_percent = with_errors ? 30 : 0;
  traffic.trig_error_percent = with_errors ? 25 : 0;
  fork
    run_traffic(traffic);
    pause_now_and_then(2, 20000, 3000);
  join
  if (!with_errors) begin
    // code errors alone, on stored words
    for (int event_index = 0; event_index < 6; event_index++) begin
      l0_fields_t fields;
      fields = new_l0();
      plan_all(0, 10);
      for (int link = 0; link < int'(NumLinks); link++) begin
        plan_length[link] = random_range(1, 200);
        if (random_range(0, 2) == 0)
          plan_opt[link].code_err_at = random_range(0, plan_length[link] - 1);
      end
      send_event(fields, now() + 2, 520, TRIG_L1A, 1600, event_index == 2 ? TRIG_L2R : TRIG_L2A,
                 80);
      while (!u_trig.quiet_for(200)) @(posedge clk);
      repeat (1500) @(posedge clk);
    end
  end
  drain();
  check_counters();
endtask

// CORNER: L2 reject while the event's data is still streaming in
task automatic test_corner_l2r_streaming();
  l0_fields_t first;
  l0_fields_t second;
  longint start;
  boot();
  start_run();
  first = new_l0();
  plan_all(0, 5);
  for (int link = 0; link < int'(NumLinks); link++) plan_length[link] = link % 2 == 0 ? 200 : 1000;
  start = now() + 2;
  send_event(first, start, 100, TRIG_L1A, 700, TRIG_L2R, 100);
  second = new_l0();
  plan_all(0, 5);
  for (int link = 0; link < int'(NumLinks); link++) plan_length[link] = 300 + link;
  send_event(second, start + 40, 100, TRIG_L1A, 2400, TRIG_L2A, 100);
  while (now() < start + 702) @(posedge clk);
  check(!g_link[1].u_bfm.idle() && !g_link[3].u_bfm.idle(),
        "stimulus: the reject did not meet streaming data");
  drain();
  check(u_scoreboard.compared == 1, $sformatf("%0d fragments, expected 1", u_scoreboard.compared));
  check(u_model.events_discarded == 1, "model check: one discard expected");
  check_counters();
endtask

// CORNER: an end marker never arrives
task automatic test_corner_no_end();
  l0_fields_t first;
  l0_fields_t second;
  longint start;
  boot();
  apb_write(RegLinkTimeout, 400);
  start_run();
  start = now() + 2;
  first = new_l0();
  plan_all(100, 0);
  for (int link = 0; link < 7; link++) plan_opt[link].end_words = 0;
  plan_opt[7].end_words = 1;
  send_event(first, start, 100, TRIG_L1A, 1000, TRIG_L2A, 100);

  // links 4 to 11 send the next header before the deadline, links 0 to 3 after it
  second = new_l0();
  plan_all(80, 0);
  plan_mask = 12'hFF0;
  send_event(second, start + 600, 100, TRIG_L1A, 1800, TRIG_L2A, 100);
  plan_mask = 12'h00F;
  send_sections(second, start + 1100);
  drain();
  check(u_scoreboard.compared == 2, $sformatf("%0d fragments, expected 2", u_scoreboard.compared));
  for (int link = 0; link < 4; link++) expect_model_link(link, LINK_EV_TIMEOUT, 1);
  for (int link = 4; link < 8; link++) expect_model_link(link, LINK_EV_NO_END, 1);
  check_counters();
endtask

// CORNER: free pages hit the reserve exactly as an L0 arrives
task automatic test_corner_reserve_exact();
  l0_fields_t fields;
  l0_fields_t refused;
  l0_fields_t taken[2];
  longint start;
  int free;
  int available;
  int hold;
  int pages;
  int event_count;
  logic [31:0] status;
  boot();
  set_reserve(0, DefaultClaim);
  apb_write(RegLinkTimeout, 8000);
  start_run();
  u_sink.set_pause(1);

  // sections that end at a page end leave exactly the claim plus the reserve
  hold = u_model.idle_free_pages - 2 * DefaultClaim;
  event_count = (hold + DefaultClaim - 1) / DefaultClaim;
  start = now() + 2;
  for (int event_index = 0; event_index < event_count; event_index++) begin
    fields = new_l0();
    plan_all(0, 0);
    for (int link = 0; link < int'(NumLinks); link++) begin
      pages = hold > 8 ? 8 : hold;
      hold -= pages;
      plan_length[link] = pages > 0 ? PageWords * pages - CloseLineWords : 0;
    end
    send_event(fields, start + 4 * event_index, 100, TRIG_L1A, 2400, TRIG_L2A, 100);
  end
  wait_events_complete();
  repeat (100) @(posedge clk);
  read_pages(free, available);
  check(available == 2 * DefaultClaim, $sformatf(
        "available pages %0d before the edge L0, expected %0d", available, 2 * DefaultClaim));
  check(free == 2 * DefaultClaim, $sformatf(
        "free pages %0d before the edge L0, expected %0d", free, 2 * DefaultClaim));
  check(!busy, "busy high with available pages equal to claim plus reserve");

  // L0 at the edge, one inside the reserve, one beyond it
  start = now() + 2;
  taken[0] = new_l0();
  taken[1] = new_l0();
  refused = new_l0();
  trig_at(start, TRIG_L0, taken[0]);
  trig_at(start + 6, TRIG_L0, taken[1]);
  trig_at(start + 12, TRIG_L0, refused);
  do
    @(posedge clk);
  while (!(trig_valid && trig_msg.kind == TRIG_L0 && trig_msg.evt == taken[0].evt));
  check(!busy, "busy high in the cycle of the L0 at the reserve edge");
  @(posedge clk);
  check(!busy, "busy high in the cycle after the L0 at the reserve edge (the port is registered)");
  @(posedge clk);
  check(busy, "busy low in the second cycle after the L0 that crossed the page threshold");
  repeat (20) @(posedge clk);
  apb_read(RegStatus, status);
  check(status[4+BUSY_PAGE], "busy cause page not set at the reserve");
  read_pages(free, available);
  check(available == 0, $sformatf("available pages %0d after the reserve L0, expected 0", available
        ));
  expect_model_viol(VIOL_L0_NO_RES, 1);

  start = now() + 2;
  plan_all(100, 0);
  for (int index = 0; index < 2; index++) begin
    trig_at(start + 4 * index, TRIG_L1A, taken[index]);
    trig_at(start + 1500 + 4 * index, TRIG_L2A, taken[index]);
    send_sections(taken[index], start + 200);
  end
  trig_at(start + 8, TRIG_L1A, refused);
  repeat (2000) @(posedge clk);
  u_sink.set_pause(0);
  drain();
  check(u_scoreboard.compared == event_count + 2, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, event_count + 2));
  expect_model_viol(VIOL_ORPHAN, 1);
  check_counters();
endtask

// CORNER: an L2 accept for an event never L1-accepted
task automatic test_corner_l2a_not_l1a();
  l0_fields_t fields[4];
  longint start;
  boot();
  apb_write(RegLinkEn, 32'h001);
  start_run();
  plan_all(40, 0);
  plan_mask = 12'h001;
  for (int index = 0; index < 4; index++) fields[index] = new_l0();
  start = now() + 2;
  trig_at(start + 40, TRIG_L2A, fields[0]);
  send_event(fields[0], start, 100, TRIG_L1A, 1000, TRIG_L2A, 100);
  send_event(fields[1], start + 2000, 100, TRIG_L1R, 300, TRIG_L2A, 100);
  trig_at(start + 4000, TRIG_L0, fields[2]);
  trig_at(start + 4040, TRIG_L2A, fields[2]);
  send_event(fields[3], start + 6000, 100, TRIG_L1A, 1000, TRIG_L2A, 100);
  drain();
  check(u_scoreboard.compared == 2, $sformatf("%0d fragments, expected 2", u_scoreboard.compared));
  expect_model_viol(VIOL_L2_NOT_L1A, 2);
  expect_model_viol(VIOL_ORPHAN, 1);
  expect_model_viol(VIOL_L1_TIMEOUT, 1);
  check_counters();
endtask

// CORNER: the DAQ pauses for several event times
bit pause_saw_busy;

task automatic long_pauses();
  for (int index = 0; index < 2; index++) begin
    repeat (8000) @(posedge clk);
    u_sink.set_pause(1);
    for (int waited = 0; waited < 15000; waited++) begin
      @(posedge clk);
      if (busy) pause_saw_busy = 1;
      if (u_sink.in_fragment == 0 && rdo_valid && rdo_word.first && waited > 4) begin
        fail("a fragment was presented during a pause");
      end
    end
    u_sink.set_pause(0);
  end
endtask

task automatic test_corner_daq_pause();
  traffic_t traffic;
  boot();
  start_run();
  traffic = traffic_default();
  traffic.events = 30;
  traffic.l0_per_bunch = 0.002;
  traffic.size_min = 64;
  traffic.size_max = 256;
  pause_saw_busy = 0;
  fork
    run_traffic(traffic);
    long_pauses();
  join
  check(pause_saw_busy, "busy never rose during a pause of several event times");
  drain();
  check_counters();
endtask

// R1: drain free pages to zero and refill, exact reserve
// Links 0 to 10 claim 17 pages each (the cap of 2048 words with the close line) and
// link 11 the remainder, so that whole events claim and fill exactly the free pages
// of the idle block.
link_mask_t r1_masks[$];

task automatic r1_plan();
  int whole;
  int remainder;
  whole = u_model.idle_free_pages / claim_pages(2048);
  remainder = u_model.idle_free_pages % claim_pages(2048);
  r1_masks = {};
  while (whole >= 11) begin
    r1_masks.push_back(12'h7FF);
    whole -= 11;
  end
  if (whole > 0) r1_masks.push_back(link_mask_t'((1 << whole) - 1));
  if (remainder > 0) r1_masks.push_back(12'h800);
  for (int link = 0; link < 11; link++) set_cap(link, 2048);
  set_cap(11, remainder > 0 ? PageWords * remainder - CloseLineWords : 2048);
endtask

task automatic r1_round();
  l0_fields_t fields[8];
  longint start;
  int free;
  int available;
  int count;
  logic [31:0] status;
  u_sink.set_pause(1);
  count = r1_masks.size();
  for (int index = 0; index <= count; index++) begin
    fields[index] = new_l0();
    apb_write(RegLinkEn, index < count ? r1_masks[index] : 12'hFFF);
    // busy follows a LINK_EN write after a latency that the model does not time
    repeat (12) @(posedge clk);
    start = now() + 2;
    trig_at(start, TRIG_L0, fields[index]);
    trig_at(start + 200, TRIG_L1A, fields[index]);
    trig_at(start + 3000, TRIG_L2A, fields[index]);
    if (index < count) begin
      plan_all(0, 0);
      plan_mask = r1_masks[index];
      for (int link = 0; link < int'(NumLinks); link++) plan_length[link] = tb_cap[link];
      send_sections(fields[index], start + 400);
    end

    // the L0 takes the mask before the next write
    while (now() < start + 4) @(posedge clk);
  end
  wait_events_complete(400000);
  repeat (100) @(posedge clk);
  read_pages(free, available);
  check(free == 0, $sformatf("free pages %0d with every page claimed and filled", free));
  check(available == 0, $sformatf(
        "available pages %0d with every page claimed and filled", available));
  apb_read(RegStatus, status);
  check(busy && status[4+BUSY_PAGE], "busy or its page cause low with no free page");
  u_sink.set_pause(0);
  drain(4_000_000);
  check_idle();
endtask

task automatic test_r1_page_drain();
  int claim;
  boot();
  apb_write(RegLinkTimeout, 12000);
  r1_plan();
  set_reserve(0, 0);
  start_run();
  r1_round();
  expect_model_viol(VIOL_L0_NO_RES, 1);
  r1_round();
  expect_model_viol(VIOL_L0_NO_RES, 2);
  check(u_scoreboard.compared == 2 * r1_masks.size(), $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, 2 * r1_masks.size()));

  // busy exactly at the reserve: available pages equal claim plus reserve, then one more
  claim = 0;
  for (int link = 0; link < int'(NumLinks); link++) claim += claim_pages(tb_cap[link]);
  set_reserve(0, u_model.idle_free_pages - claim);
  repeat (10) @(posedge clk);
  check(!busy, "busy high with available pages equal to claim plus reserve");
  set_reserve(0, u_model.idle_free_pages - claim + 1);
  repeat (10) @(posedge clk);
  check(busy, "busy low with available pages one below claim plus reserve");
  set_reserve(0, 0);
  repeat (10) @(posedge clk);
  check_counters();
endtask

// R2: eight one-line sections back to back on all twelve links
task automatic r2_round(int reject_index, int length_min, int length_max);
  l0_fields_t fields[8];
  link_in_t words[$];
  longint start;
  start = now() + 2;
  for (int index = 0; index < 8; index++) begin
    fields[index] = new_l0();
    trig_at(start + 4 * index, TRIG_L0, fields[index]);
    trig_at(start + 100 + 4 * index, TRIG_L1A, fields[index]);
    trig_at(start + 1000 + 4 * index, index == reject_index ? TRIG_L2R : TRIG_L2A, fields[index]);
  end
  for (int link = 0; link < int'(NumLinks); link++) begin
    words = {};
    for (int index = 0; index < 8; index++) begin
      build_section(words, fields[index].evt, aligned(fields[index].bc, link), random_range(
                    length_min, length_max), plain(0));
    end
    link_add(link, start + 200, words);
  end
  drain();
endtask

task automatic test_r2_one_line();
  boot();
  set_all_caps(128);
  set_reserve(0, DefaultClaim);
  start_run();
  r2_round(-1, 1, 4);
  r2_round(3, 1, 4);
  check(u_scoreboard.compared == 15, $sformatf("%0d fragments, expected 15", u_scoreboard.compared
        ));
  check_counters();
endtask

// R4: builder reset with a readout or a discard queued behind the fragment on the stream
task automatic r4_round(bit discard_next);
  l0_fields_t fields[4];
  longint start;
  int waited;
  daq_always_ready();
  start = now() + 2;
  for (int index = 0; index < 4; index++) begin
    fields[index] = new_l0();
    plan_all(index == 0 ? 1000 : 50, 0);
    send_event(fields[index], start + 4 * index, 100, TRIG_L1A, 1000,
               index == (discard_next ? 1 : 2) ? TRIG_L2R : TRIG_L2A, 100);
  end
  waited = 0;
  while (!(u_sink.in_fragment && u_sink.current.size() >= 100) && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(waited < 20000, "stimulus: the first fragment never started");
  daq_backpressure(0, 0, 1);
  wait_events_complete();
  repeat (50) @(posedge clk);
  apb_write(RegCmd, 32'h1 << CmdBuilderReset);
  repeat (20) @(posedge clk);
  daq_always_ready();
  drain();
endtask

task automatic test_r4_builder_reset();
  logic [31:0] value;
  boot();
  start_run();
  r4_round(0);
  r4_round(1);
  check(u_scoreboard.aborted == 2, $sformatf(
        "%0d aborted fragments, expected 2", u_scoreboard.aborted));
  check(u_scoreboard.compared == 6, $sformatf("%0d fragments, expected 6", u_scoreboard.compared));
  apb_read(RegIrqStatus, value);
  check(value[IrqBuilderResetDone], "IRQ_STATUS.BUILDER_RESET_DONE not set");
  check_counters();
endtask

// R6: one dead link under steady traffic
task automatic test_r6_dead_link();
  traffic_t traffic;
  logic [31:0] value;
  boot();
  apb_write(RegLinkTimeout, 200);
  start_run();
  link_set_dead(5, 1);
  traffic = traffic_default();
  traffic.events = 20;
  traffic.l0_per_bunch = 0.003;
  traffic.l1_delay = 100;
  traffic.l2_delay = 600;
  traffic.data_delay = 60;
  traffic.size_min = 50;
  traffic.size_max = 150;
  traffic.idle_percent = 5;
  run_traffic(traffic);
  drain();
  check(u_model.link_count[5][LINK_EV_MISSING] == u_model.link_count[0][LINK_EV_SECTION],
        "model check: the dead link must close every event as missing");
  apb_read(RegAcqMax, value);
  check(value <= 2 * 200 + 40, $sformatf(
        "ACQ_MAX %0d cycles, more than one link timeout (400 cycles)", value));
  check_counters();
endtask

// R7: sections that end one to four words past a page crossing (124 + 128k + 1 to
// 124 + 128k + 4 words) back to back on all twelve links
task automatic test_r7_page_cross();
  l0_fields_t fields;
  longint start;
  int waited;
  boot();
  set_all_caps(2048);
  set_reserve(0, 0);
  apb_write(RegLinkTimeout, 8000);
  start_run();
  for (int pair = 0; pair < 8; pair++) begin
    waited = 0;
    while ((u_model.in_flight > 0 || !u_trig.quiet_for(
        100
    )) && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    start = now() + 2;
    for (int half = 0; half < 2 && 2 * pair + half < 15; half++) begin
      fields = new_l0();
      plan_all(0, 0);
      for (int link = 0; link < int'(NumLinks); link++)
      plan_length[link] = FirstPageWords + PageWords * (2 * pair + half) + 1 + link % 4;
      send_event(fields, start + 4 * half, 100, TRIG_L1A, 3000, TRIG_L2A, 100 - 4 * half);
    end
    repeat (20) @(posedge clk);
  end
  drain(4_000_000);
  check(u_scoreboard.compared == 15, $sformatf("%0d fragments, expected 15", u_scoreboard.compared
        ));
  check_counters();
endtask

// RESET IN MID-TRAFFIC
task automatic test_reset_traffic();
  traffic_t traffic;
  l0_fields_t fields;
  logic [31:0] value;
  int waited;
  boot();
  start_run();
  daq_backpressure(50, 0, 1);
  traffic = traffic_default();
  traffic.events = 30;
  traffic.l0_per_bunch = 0.003;
  traffic.size_min = 100;
  traffic.size_max = 400;
  fork
    run_traffic(traffic);
    begin
      waited = 0;
      while (!(u_sink.fragments_done >= 2 && u_sink.in_fragment && !links_idle()) && waited < 400000) begin
        @(posedge clk);
        waited++;
      end
      traffic_stop = 1;
    end
  join
  check(u_sink.in_fragment && !links_idle(), "stimulus: no traffic at the reset");

  // reset with a fragment on the stream and link data arriving
  @(negedge clk);
  rst_n <= 1'b0;
  links_flush();
  u_trig.flush();
  repeat (6) @(negedge clk);
  rst_n <= 1'b1;
  busy_cycles = 0;
  @(posedge clk);
  @(posedge clk);

  // first cycle after reset: an APB write and an L0 (ignored during the fill)
  fields = new_l0();
  trig_at(now() + 1, TRIG_L0, fields);
  u_apb.write(RegCtrl, 32'h1 << CtrlRunEn, 0);
  fields = new_l0();
  trig_at(now() + 1, TRIG_L0, fields);
  u_apb.read(RegId, value, 0);
  check(value == IdValue, $sformatf("ID %08h right after reset", value));
  u_apb.read(RegLinkCap, value, 0);
  check(value == DefaultCap, $sformatf(
        "LINK_CAP[0] %0d after reset, expected its reset value", value));

  // first cycle after the fill: an L0 and an APB read
  waited = 0;
  while (busy && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  check(!busy, "busy never fell after the fill");
  fields = new_l0();
  plan_all(60, 0);
  send_event(fields, now() + 1, 100, TRIG_L1A, 1000, TRIG_L2A, 100);
  u_apb.read(RegStatus, value, 0);
  check(value[StatusFillDone], "STATUS.FILL_DONE low after busy fell");
  daq_always_ready();
  drain();
  check(u_model.l0_taken >= 1, "model check: the L0 after the fill was not taken");
  for (int code = 1; code < 14; code++) begin
    check(u_model.viol_count[code] == 0, $sformatf("model check: violation %0d after reset", code));
  end
  check_counters();
endtask

// RANDOM INITIAL STATE: a short mix after reset from random values
task automatic test_rand_init();
  traffic_t traffic;
  boot();
  start_run();
  daq_backpressure(80, 1, 30);
  traffic = traffic_default();
  traffic.events = 15;
  traffic.l0_per_bunch = 0.002;
  traffic.size_min = 0;
  traffic.size_max = 300;
  traffic.l2_accept_percent = 80;
  run_traffic(traffic);
  drain();
  check_counters();
endtask

// LINK RESET with a section open on link 3, the link quiet around the reset
task automatic test_link_reset();
  l0_fields_t first;
  l0_fields_t second;
  link_in_t words[$];
  link_in_t head[$];
  link_in_t rest[$];
  longint start;
  logic [31:0] value;
  int waited;
  boot();
  start_run();
  first  = new_l0();
  second = new_l0();
  start  = now() + 2;
  plan_all(80, 0);
  plan_mask = 12'hFF7;
  send_event(first, start, 100, TRIG_L1A, 3000, TRIG_L2A, 100);
  send_event(second, start + 40, 100, TRIG_L1A, 3000, TRIG_L2A, 1400);

  // link 3 sends the header and 50 words, then the rest after the reset
  words = {};
  build_section(words, first.evt, aligned(first.bc, 3), 80, plain(0));
  for (int index = 0; index < int'(words.size()); index++) begin
    if (index < 53) head.push_back(words[index]);
    else rest.push_back(words[index]);
  end
  link_add(3, start + 200, head);
  while (now() < start + 600) @(posedge clk);
  apb_write(RegLinkReset, 32'h1 << 3);
  waited = 0;
  do begin
    apb_read(RegStatus, value);
    waited++;
  end while (value[16+3] && waited < 200);
  check(!value[16+3], "STATUS.LINK_RESET_ACTIVE of link 3 never cleared");
  repeat (300) @(posedge clk);
  link_add(3, now() + 2, rest);
  words = {};
  build_section(words, second.evt, aligned(second.bc, 3), 80, plain(0));
  link_add(3, start + 1600, words);
  drain();
  check(u_scoreboard.compared == 2, $sformatf("%0d fragments, expected 2", u_scoreboard.compared));
  apb_read(RegIrqStatus, value);
  check(value[IrqLinkResetDone], "IRQ_STATUS.LINK_RESET_DONE not set");
  check_counters();
endtask

// TRIGGER SEQUENCE ERRORS
task automatic trig_event(l0_fields_t fields, longint at, int l1_bunches, int l2_bunches,
                          int l2_kind = TRIG_L2A);
  send_event(fields, at, 2 * l1_bunches, TRIG_L1A, 2 * l2_bunches, l2_kind, 60);
endtask

task automatic test_trig_errors();
  l0_fields_t fields[40];
  l0_fields_t other;
  l0_fields_t bad;
  longint start;
  logic [31:0] value;
  boot();
  apb_write(RegLinkEn, 32'h001);
  apb_write(RegL1Window, {16'd400, 16'd20});
  apb_write(RegL1Timeout, 200);
  apb_write(RegL2Window, {16'd1600, 16'd100});
  apb_write(RegL2Timeout, 1000);
  start_run();
  plan_all(10, 0);
  plan_mask = 12'h001;
  for (int index = 0; index < 40; index++) fields[index] = new_l0();

  // window violations, timeouts
  start = now() + 2;
  trig_event(fields[0], start, 10, 300);
  trig_event(fields[1], start + 1000, 50, 60);
  trig_at(start + 2000, TRIG_L0, fields[2]);
  send_event(fields[3], start + 3000, 100, TRIG_L1A, 0, NoDecision, 60);
  repeat (3000 + 2400) @(posedge clk);

  // duplicates, orphans, L2 before L1, mismatch, bad cluster
  start = now() + 2;
  trig_event(fields[4], start, 50, 300);
  trig_at(start + 120, TRIG_L1A, fields[4]);
  trig_at(start + 620, TRIG_L2A, fields[4]);
  other = fields[4];
  other.evt = 24'h00ABCD;
  trig_at(start + 700, TRIG_L1A, other);
  other.evt = 24'h00ABCE;
  trig_at(start + 710, TRIG_L2R, other);
  trig_at(start + 1000, TRIG_L0, fields[5]);
  trig_at(start + 1040, TRIG_L2A, fields[5]);
  bad = fields[5];
  bad.bc = fields[5].bc + 1;
  trig_at(start + 1080, TRIG_L1A, bad);
  bad = fields[5];
  bad.cluster = 4'd9;
  trig_at(start + 1090, TRIG_L1A, bad);
  trig_at(start + 1100, TRIG_L1A, fields[5]);
  send_sections(fields[5], start + 1160);
  trig_at(start + 1600, TRIG_L2A, fields[5]);
  repeat (2500) @(posedge clk);

  // event counter out of sequence after an L0 with cluster 0, bad types
  start = now() + 2;
  bad = fields[6];
  bad.evt = 24'h55_0000;
  bad.cluster = 4'd0;
  trig_at(start, TRIG_L0, bad);
  fields[7].evt = fields[6].evt + 5;
  trig_event(fields[7], start + 10, 50, 300);
  for (int kind = 5; kind < 8; kind++) trig_at(start + 20 + kind, kind, fields[7]);
  repeat (1500) @(posedge clk);
  next_evt = fields[7].evt + 1;
  for (int index = 8; index < 40; index++) fields[index] = new_l0();

  // L0 after REACTION_TIME bunches of forced busy
  apb_write(RegCtrl, 32'h3);
  repeat (2 * 60) @(posedge clk);
  start = now() + 2;
  trig_event(fields[8], start, 50, 300);
  repeat (10) @(posedge clk);
  apb_write(RegCtrl, 32'h1);
  repeat (1500) @(posedge clk);

  // nine L0s for eight slots
  start = now() + 2;
  for (int index = 9; index < 18; index++) begin
    trig_at(start + 4 * (index - 9), TRIG_L0, fields[index]);
    trig_at(start + 200 + 4 * (index - 9), TRIG_L1R, fields[index]);
  end
  repeat (1000) @(posedge clk);

  // lost L1 then lost L2 decisions, L0 every 80 bunches, decisions after 100
  start = now() + 2;
  for (int index = 18; index < 26; index++) begin
    if (index == 18) trig_at(start + 160 * (index - 18), TRIG_L0, fields[index]);
    else trig_event(fields[index], start + 160 * (index - 18), 100, 600);
  end
  repeat (2600) @(posedge clk);
  start = now() + 2;
  for (int index = 26; index < 30; index++) begin
    trig_event(fields[index], start + 160 * (index - 26), 100, 300,
               index == 26 ? NoDecision : TRIG_L2A);
  end
  repeat (3000) @(posedge clk);

  // halt on an orphan, messages processed while halted, halt clear
  apb_write(RegHaltMask, 32'h1 << VIOL_ORPHAN);
  other.evt = 24'h00BEEF;
  trig_at(now() + 2, TRIG_L1A, other);
  repeat (10) @(posedge clk);
  check(busy, "busy low after a halting violation");
  apb_read(RegStatus, value);
  check(value[StatusHalted] && value[4+BUSY_HALT], "STATUS.HALTED or busy cause halt not set");
  trig_event(fields[30], now() + 2, 50, 300);
  repeat (1000) @(posedge clk);
  apb_write(RegCmd, 32'h1 << CmdHaltClear);
  repeat (10) @(posedge clk);
  check(!busy, "busy high after the halt clear");
  drain();

  expect_model_viol(VIOL_L1_WINDOW, 1);
  expect_model_viol(VIOL_L2_WINDOW, 1);
  expect_model_viol(VIOL_L1_TIMEOUT, 2);
  expect_model_viol(VIOL_L2_TIMEOUT, 2);
  expect_model_viol(VIOL_DUPLICATE, 2);
  expect_model_viol(VIOL_ORPHAN, 4);
  expect_model_viol(VIOL_L2_NOT_L1A, 1);
  expect_model_viol(VIOL_MISMATCH, 1);
  expect_model_viol(VIOL_CLUSTER, 2);
  expect_model_viol(VIOL_EVT_SEQUENCE, 1);
  expect_model_viol(VIOL_L0_BUSY, 1);
  expect_model_viol(VIOL_L0_NO_RES, 1);
  expect_model_viol(VIOL_BAD_TYPE, 3);
  check(u_scoreboard.compared == 17, $sformatf("%0d fragments, expected 17", u_scoreboard.compared
        ));
  check_counters();
endtask

// LINK ERRORS, one kind per link
task automatic test_link_errors();
  l0_fields_t fields[4];
  longint start;
  boot();
  set_cap(3, 100);
  set_cap(4, 100);
  apb_write(RegBcOffset + 4 * 10, 3560);
  tb_bc_offset[10] = 3560;
  apb_write(RegBcOffset + 4 * 11, 5);
  tb_bc_offset[11] = 5;
  apb_write(RegLinkTimeout, 1500);
  start_run();
  for (int index = 0; index < 4; index++) fields[index] = new_l0();
  fields[1].bc = fields[0].bc + 3;
  start = now() + 2;

  // first event
  plan_all(60, 0);
  plan_length[3] = 150;
  plan_length[4] = 100;
  plan_opt[1].code_err_at = 3;
  plan_opt[2].unexp_at = 10;
  plan_opt[5].bc_shift = 12'd7;
  plan_opt[6].stray_before = 12;
  plan_opt[7].evt_flip = fields[0].evt ^ fields[1].evt;
  plan_opt[8].interrupt_header = 1;
  plan_opt[9].end_words = 0;
  plan_opt[10].junk_between_ends = 1;
  plan_opt[11].idle_in_header = 1;
  plan_opt[11].idle_percent = 30;
  send_event(fields[0], start, 100, TRIG_L1A, 1400, TRIG_L2A, 200);

  // second event, queued behind the first
  plan_all(30, 0);
  send_event(fields[1], start + 20, 120, TRIG_L1A, 1400, TRIG_L2A, 200);

  // third event without link 0, which sends a section anyway
  repeat (1600) @(posedge clk);
  apb_write(RegLinkEn, 32'hFFE);
  start = now() + 2;
  plan_all(20, 0);
  plan_mask = 12'hFFF;
  for (int kind = 1; kind < 4; kind++) begin
    plan_opt[kind].stray_before = 4;
    plan_opt[kind].stray_kind   = kind;
  end
  send_event(fields[2], start, 100, TRIG_L1A, 1000, TRIG_L2A, 100);
  drain();
  check(u_scoreboard.compared == 3, $sformatf("%0d fragments, expected 3", u_scoreboard.compared));
  expect_model_link(1, LINK_EV_CODE_ERR, 1);
  expect_model_link(3, LINK_EV_TRUNCATED, 1);
  expect_model_link(4, LINK_EV_TRUNCATED, 0);
  expect_model_link(5, LINK_EV_HDR_BC, 1);
  expect_model_link(6, LINK_EV_STRAY, 1 + 12 + 2);
  expect_model_link(7, LINK_EV_STRAY, 1 + 60 + 2);
  expect_model_link(7, LINK_EV_MISSING, 1);
  expect_model_link(8, LINK_EV_STRAY, 2);
  expect_model_link(9, LINK_EV_NO_END, 1);
  expect_model_link(0, LINK_EV_STRAY, 1 + 20 + 2);
  for (int kind = 1; kind < 4; kind++) expect_model_link(kind, LINK_EV_STRAY, 1 + 4 + 2);
  check_counters();
endtask

// REGISTERS
task automatic expect_read(logic [15:0] addr, logic [31:0] expected, string name);
  logic [31:0] value;
  u_apb.read(addr, value, 0);
  check(value === expected, $sformatf("%s reads %08h, expected %08h", name, value, expected));
endtask

task automatic test_regs();
  l0_fields_t fields;
  logic [31:0] value;
  reset_block();
  @(posedge clk);
  @(posedge clk);

  // reset values, from the first cycle after reset
  expect_read(RegId, IdValue, "ID");
  expect_read(RegVersion, VersionValue, "VERSION");
  expect_read(RegCtrl, 32'h0, "CTRL");
  expect_read(RegLinkEn, 32'hFFF, "LINK_EN");
  expect_read(RegOrbitLen, 3564, "ORBIT_LEN");
  expect_read(RegL1Window, 32'h0190_0000, "L1_WINDOW");
  expect_read(RegL1Timeout, 520, "L1_TIMEOUT");
  expect_read(RegL2Window, 32'h0640_0000, "L2_WINDOW");
  expect_read(RegL2Timeout, 4000, "L2_TIMEOUT");
  expect_read(RegLinkTimeout, 2000, "LINK_TIMEOUT");
  expect_read(RegReactionTime, 40, "REACTION_TIME");
  expect_read(RegReserve, 32'h006C_0001, "RESERVE");
  expect_read(RegHaltMask, 32'h0, "HALT_MASK");
  expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS");
  expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE");
  for (int link = 0; link < int'(NumLinks); link++) begin
    expect_read(RegLinkCap + 16'(4 * link), 1024, $sformatf("LINK_CAP[%0d]", link));
    expect_read(RegBcOffset + 16'(4 * link), 0, $sformatf("BC_OFFSET[%0d]", link));
  end
  wait_fill();
  expect_read(RegSlots, NumSlots, "SLOTS");
  expect_read(RegPages, {16'(u_model.idle_free_pages), 6'h0, 10'(u_model.idle_free_pages)},
              "PAGES");

  // refused accesses
  u_apb.read(16'h03C, value, 1);
  u_apb.read(16'h054, value, 1);
  u_apb.read(16'h098, value, 1);
  u_apb.read(16'h500, value, 1);
  u_apb.read(16'h002, value, 1);
  u_apb.write(16'h03C, 32'h1, 1);
  u_apb.write(RegId, 32'h1, 1);
  u_apb.write(RegStatus, 32'h1, 1);
  u_apb.write(RegViolCount + 4, 32'h1, 1);
  u_apb.write(RegLinkEn, 32'h00F, 1, 4'b0011);
  expect_read(RegLinkEn, 32'hFFF, "LINK_EN after a partial-strobe write");
  u_apb.write(RegLinkCap, 0, 1);
  u_apb.write(RegLinkCap, 2049, 1);
  expect_read(RegLinkCap, 1024, "LINK_CAP[0] after refused values");

  // writes and read-back
  u_apb.write(RegLinkCap + 4, 2048, 0);
  expect_read(RegLinkCap + 4, 2048, "LINK_CAP[1]");
  u_apb.write(RegLinkCap + 4, 1, 0);
  expect_read(RegLinkCap + 4, 1, "LINK_CAP[1]");
  u_apb.write(RegLinkCap + 4, 1024, 0);
  u_apb.write(RegBcOffset + 8, 17, 0);
  expect_read(RegBcOffset + 8, 17, "BC_OFFSET[2]");
  u_apb.write(RegBcOffset + 8, 0, 0);
  u_apb.write(RegReserve, 32'h0010_0002, 0);
  expect_read(RegReserve, 32'h0010_0002, "RESERVE");
  u_apb.write(RegReserve, 32'h006C_0001, 0);
  u_apb.write(RegHaltMask, 32'h0000_FFFF, 0);
  expect_read(RegHaltMask, 32'h0000_FFFF, "HALT_MASK");
  u_apb.write(RegHaltMask, 32'h0, 0);

  // RUN_EN of the cycle before the setup phase still locks
  u_apb.write(RegCtrl, 32'h1, 0);
  wait_busy_low();
  u_apb.write_pair(RegCtrl, 32'h0, 0, RegLinkCap, 512, 1);
  expect_read(RegLinkCap, 1024, "LINK_CAP[0] after a write in the first cycle without RUN_EN");
  u_apb.write(RegLinkCap, 512, 0);
  expect_read(RegLinkCap, 512, "LINK_CAP[0] after RUN_EN has been clear for two cycles");
  u_apb.write(RegLinkCap, 1024, 0);

  // locked registers while running and while not idle
  u_apb.write(RegCtrl, 32'h1, 0);
  wait_busy_low();
  u_apb.write(RegLinkCap, 512, 1);
  u_apb.write(RegOrbitLen, 100, 1);
  u_apb.write(RegL1Timeout, 100, 1);
  u_apb.write(RegBcOffset, 3, 1);
  expect_read(RegLinkCap, 1024, "LINK_CAP[0] after a write while running");
  fields = new_l0();
  trig_at(now() + 2, TRIG_L0, fields);
  repeat (10) @(posedge clk);
  u_apb.write(RegCtrl, 32'h0, 0);
  expect_read_bits(RegStatus, 32'h1 << StatusRunIdle, 32'h0,
                   "STATUS.RUN_IDLE with an event waiting for L1");
  u_apb.write(RegLinkCap, 512, 1);
  expect_read(RegLinkCap, 1024, "LINK_CAP[0] after a write with an event in flight");

  // the event times out at L1, then locked writes are taken
  repeat (2 * 600) @(posedge clk);
  u_apb.write(RegLinkCap, 512, 0);
  expect_read(RegLinkCap, 512, "LINK_CAP[0] once idle");
  u_apb.write(RegLinkCap, 1024, 0);

  // interrupts
  u_apb.write(RegIrqEnable, 32'h1F, 0);
  repeat (3) @(posedge clk);
  check(irq, "irq low with VIOLATION set and enabled");
  u_apb.write(RegIrqStatus, 32'h1, 0);
  repeat (3) @(posedge clk);
  check(!irq, "irq high after the write-one-to-clear");
  expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS after clear");

  // counter clear
  u_apb.write(RegCmd, 32'h1 << CmdCounterClear, 0);
  expect_read(RegViolCount + 4 * VIOL_L1_TIMEOUT, 0, "VIOL_COUNT[3] after counter clear");
  u_apb.read(RegDtTotal, value, 0);
  check(value < 10, $sformatf("DT_TOTAL %0d right after counter clear", value));
endtask

// Reads a register and compares the masked bits
task automatic expect_read_bits(logic [15:0] addr, logic [31:0] mask, logic [31:0] expected,
                                string name);
  logic [31:0] value;
  u_apb.read(addr, value, 0);
  check((value & mask) === (expected & mask), $sformatf(
        "%s reads %08h, expected %08h under mask %08h", name, value, expected, mask));
endtask

// TARGETS
// Mean fragment words for payloads uniform from low to high words on every link
function automatic real mean_fragment_words(int low, int high);
  real payload_words;
  payload_words = 0.0;
  for (int length = low; length <= high; length++) payload_words += real'((length + 1) / 2);
  payload_words = payload_words / real'(high - low + 1);
  return real'(HeaderWords + TrailerWords) + real'(NumLinks) * (payload_words + 2.0);
endfunction

task automatic print_target(string name, real measured, string unit, string target, bit pass,
                            string extra = "");
  $display("TARGET %s measured=%0.2f%s target=%s%s %s", name, measured, unit, target, extra,
           pass ? "PASS" : "MISS");
  if (!pass) fail($sformatf("target %s missed: %0.2f%s against %s", name, measured, unit, target));
endtask

// Dead time at workload 0.8, 2,000 events, against the model and two independent stages
task automatic test_target_dead_time();
  traffic_t traffic;
  real mean_words;
  real busy_fraction;
  real model_fraction;
  real rate;
  real stage_one;
  real stage_two;
  real mean_acquisition;
  real mean_pages;
  real mean_readout;
  real combined;
  int unsigned buffers_one;
  int unsigned buffers_two;
  longint start_busy;
  longint start_cycle;
  int events;
  bit pass;
  if (!$value$plusargs("EVENTS=%d", events)) events = 2000;
  boot();
  start_run();
  daq_always_ready();
  traffic = traffic_default();
  mean_words = mean_fragment_words(128, 1024);
  traffic.events = events;
  traffic.l0_per_bunch = 0.8 * 2.0 / mean_words;
  traffic.reaction_cycles = 76;  // 1 us less two bunches, clear of the REACTION_TIME edge
  rate = traffic.l0_per_bunch / 2.0;
  start_busy = busy_cycles;
  start_cycle = cycle;
  u_model.measure_start();
  u_model.stat_clear();
  run_traffic(traffic);
  u_model.measure_stop();
  busy_fraction  = real'(busy_cycles - start_busy) / real'(cycle - start_cycle);
  model_fraction = real'(u_model.meas_busy) / real'(u_model.meas_cycles);
  drain(4_000_000);

  // two independent stages, Multi-Event Buffering and Local Event Building for the
  // ALICE TRD, 3.1 and 7.5.1: acquisition (L0 to the last section close) and readout
  // (fragment words at one a cycle), each with the buffers that the reserves leave
  mean_acquisition = real'(u_model.stat_acquisition) / real'(u_model.stat_events);
  mean_readout = real'(u_model.stat_words) / real'(u_model.stat_events);
  mean_pages = real'(u_model.stat_pages) / real'(u_model.stat_events);
  buffers_one = NumSlots - DefaultSlotReserve;
  buffers_two =
      1 + int'($floor(real'(u_model.idle_free_pages - DefaultPageReserve - DefaultClaim) / mean_pages));
  if (buffers_two > buffers_one) buffers_two = buffers_one;
  stage_one = dead_time_rnd_const(rate * mean_acquisition, buffers_one);
  stage_two = dead_time_rnd_const(rate * mean_readout, buffers_two);
  combined  = 1.0 - (1.0 - stage_one) * (1.0 - stage_two);
  $display(
      "dead time: offered %0d L0, lost %0d, mean fragment %0.1f words (%0.1f expected), acquisition %0.1f cycles, %0.1f pages held",
      traffic_offered, traffic_lost, mean_readout, mean_words, mean_acquisition, mean_pages);
  $display("two stages: x1=%0.3f N1=%0d tau1=%0.2f%%, x2=%0.3f N2=%0d tau2=%0.2f%%",
           rate * mean_acquisition, buffers_one, 100.0 * stage_one, rate * mean_readout,
           buffers_two, 100.0 * stage_two);
  pass = busy_fraction < 0.10 && (busy_fraction - model_fraction) <= 0.01 && (model_fraction - busy_fraction) <= 0.01;
  print_target("dead_time", 100.0 * busy_fraction, "%", "<10.00%", pass, $sformatf(
               " model=%0.2f%% model_target=within_1.00pp two_stage=%0.2f%%",
               100.0 * model_fraction,
               100.0 * combined
               ));
  check_counters();
endtask

// Readout utilization over back-to-back accepted events without backpressure. A
// pause at the start fills the buffer. A gap between two fragments counts only when
// the model had the second event complete before the first fragment ended; other
// gaps wait for trigger or link data and are left out with their cycles.
longint publish_cycle[int];

always @(posedge clk) begin
  if (u_model.exp_published > 0 && !publish_cycle.exists(u_model.exp_published - 1))
    publish_cycle[u_model.exp_published-1] = cycle;
end

task automatic test_target_rdo_util();
  traffic_t traffic;
  longint words;
  longint cycles;
  longint excluded;
  real utilization;
  int pairs;
  int back_to_back;
  boot();
  start_run();
  daq_always_ready();
  traffic = traffic_default();
  traffic.events = 40;
  traffic.l0_per_bunch = 1.5 * 2.0 / mean_fragment_words(128, 1024);
  u_sink.set_pause(1);
  fork
    run_traffic(traffic);
    begin
      repeat (8000) @(posedge clk);
      u_sink.set_pause(0);
    end
  join
  drain(4_000_000);
  words = 0;
  cycles = 0;
  excluded = 0;
  pairs = 0;
  back_to_back = 0;
  for (int number = 0; number < u_sink.fragments_done; number++) begin
    words += u_sink.fragment_words[number];
    cycles += u_sink.fragment_end[number] - u_sink.fragment_start[number] + 1;
    if (number == 0) continue;
    pairs++;
    if (publish_cycle[number] < u_sink.fragment_end[number-1]) begin
      back_to_back++;
      cycles += u_sink.fragment_start[number] - u_sink.fragment_end[number-1] - 1;
    end else begin
      excluded += u_sink.fragment_start[number] - u_sink.fragment_end[number-1] - 1;
    end
  end
  utilization = real'(words) / real'(cycles);
  $display(
      "readout: %0d fragments, %0d of %0d gaps back to back, %0d words in %0d cycles (%0d cycles waiting for events left out)",
      u_sink.fragments_done, back_to_back, pairs, words, cycles, excluded);
  check(back_to_back >= pairs / 2, "stimulus: fewer than half of the fragments back to back");
  print_target("rdo_util", 100.0 * utilization, "%", ">=99.00%", utilization >= 0.99);
  check_counters();
endtask

// Page efficiency under the dead-time size mix. A section takes its pages from its
// link's spares, and the allocator replaces each with one grant, so from idle to
// idle the grants count the pages of the stored sections, close lines included.
// The gate-level build, the only one that defines FUNCTIONAL, has no allocator
// instance and leaves the probe out.
longint alloc_grants;
longint alloc_frees;

`ifndef FUNCTIONAL
always @(posedge clk) begin
  alloc_grants += $countones(u_dut.u_page_alloc.page_grant);
  if (u_dut.u_page_alloc.free_valid && u_dut.u_page_alloc.free_ready) alloc_frees++;
end
`endif

localparam int unsigned PageEffHeldEvents = 3;
localparam int unsigned PageEffSettle = 200;  // close lines and spare grants after the last word

// One event stored and undecided at a quiet point, where PAGES shows exactly the
// pages of its sections
task automatic page_eff_held_event(traffic_t traffic);
  l0_fields_t fields;
  longint at;
  longint decide_at;
  int unsigned expected;
  int free;
  int available;
  expected = 0;
  plan_mask = '1;
  for (int link = 0; link < int'(NumLinks); link++) begin
    plan_length[link] = random_range(traffic.size_min, traffic.size_max);
    plan_opt[link] = plain(traffic.idle_percent);
    expected += section_pages(plan_length[link]);
  end
  fields = new_l0();
  at = now() + 1;
  if (at % 2 == 0) at++;
  send_event(fields, at, traffic.l1_delay, TRIG_L1A, 0, NoDecision, traffic.data_delay);
  while (!links_idle()) @(posedge clk);
  repeat (PageEffSettle) @(posedge clk);
  read_pages(free, available);
  check(int'(u_model.idle_free_pages) - free == int'(expected), $sformatf(
        "PAGES free %0d with one event stored: %0d pages held, its sections take %0d",
        free,
        int'(u_model.idle_free_pages) - free,
        expected
        ));
  decide_at = at + 2 * ((now() - at) / 2 + 2);
  check(decide_at - at < 2 * DefaultL2Max, "stimulus: the L2 accept of a held event is late");
  trig_at(decide_at, TRIG_L2A, fields);
  drain(400_000);
endtask

task automatic test_target_page_eff();
  traffic_t traffic;
  longint grants;
  longint frees;
  real efficiency;
  int free;
  int available;
  boot();
  start_run();
  daq_always_ready();
  traffic = traffic_default();
  traffic.events = 145;
  traffic.l0_per_bunch = 0.8 * 2.0 / mean_fragment_words(128, 1024);
  grants = alloc_grants;
  frees = alloc_frees;
  run_traffic(traffic);
  drain(4_000_000);
  read_pages(free, available);
  grants = alloc_grants - grants;
  frees = alloc_frees - frees;

  // every page granted is back, so the grants are the pages of the stored sections
  check(free == int'(u_model.idle_free_pages), $sformatf(
        "PAGES free %0d after the drain, expected %0d", free, u_model.idle_free_pages));
  check(frees == grants, $sformatf("%0d pages granted and %0d freed", grants, frees));
  check(grants == u_scoreboard.spec_pages, $sformatf(
        "%0d pages granted for the stored sections, their lengths give %0d",
        grants,
        u_scoreboard.spec_pages
        ));
  efficiency = grants > 0 ? real'(u_scoreboard.payload_bytes) / real'(2 * PageWords * grants) : 0.0;
  $display("pages: %0d payload bytes in %0d pages granted for stored sections (%0d by the formula)",
           u_scoreboard.payload_bytes, grants, u_scoreboard.spec_pages);
  print_target("page_eff", 100.0 * efficiency, "%", ">=88.00%", efficiency >= 0.88);

  for (int round = 0; round < int'(PageEffHeldEvents); round++) page_eff_held_event(traffic);
  check_counters();
endtask

// R12: L0s one cycle either side of the reaction-time edge and of busy falling
// Six L0s one bunch apart leave two free slots with RESERVE.SLOT at 2, so busy rises
// in the second cycle after the sixth. L0s sit on bunch strobes (odd trigger cycles).
localparam int unsigned R12Reaction = 4;

task automatic r12_fill(output l0_fields_t fill[6], output longint last_l0);
  longint start;
  start = now() + 20;
  if (start % 2 == 0) start++;
  for (int index = 0; index < 6; index++) begin
    fill[index] = new_l0();
    trig_at(start + 2 * index, TRIG_L0, fill[index]);
  end
  last_l0 = start + 10;
endtask

// The probe event is L1-accepted with data on link 0, so its fragment carries the
// trigger status. The fill events end at L1.
task automatic r12_release(l0_fields_t fill[6], l0_fields_t probe, longint at);
  for (int index = 0; index < 6; index++) trig_at(at + 2 * index, TRIG_L1R, fill[index]);
  probe_accept(probe, at + 20);
endtask

task automatic probe_accept(l0_fields_t probe, longint at);
  plan_all(20, 0);
  plan_mask = 12'h001;
  trig_at(at, TRIG_L1A, probe);
  trig_at(at + 1200, TRIG_L2A, probe);
  send_sections(probe, at + 100);
endtask

// busy must read low in the cycles of the L0 and the next one, high in the one after
task automatic r12_watch_rise(evt_cnt_t evt);
  do @(posedge clk); while (!(trig_valid && trig_msg.kind == TRIG_L0 && trig_msg.evt == evt));
  check(!busy, "R12: busy high in the cycle of the L0 that crossed the slot threshold");
  @(posedge clk);
  check(!busy, "R12: busy high in the cycle after the crossing L0 (the port is registered)");
  @(posedge clk);
  check(busy, "R12: busy low in the second cycle after the crossing L0");
endtask

// busy must read high in the cycle after the freeing L1R and low in the one after
task automatic r12_watch_fall(evt_cnt_t evt);
  logic [5:0] trace;
  do @(posedge clk); while (!(trig_valid && trig_msg.kind == TRIG_L1R && trig_msg.evt == evt));
  for (int index = 0; index < 6; index++) begin
    @(posedge clk);
    trace[index] = busy;
  end
  check(trace[2:0] == 3'b011, $sformatf(
        "R12: busy in the six cycles after the freeing L1R %b (first on the right), expected xxx011",
        trace
        ));
endtask

task automatic r12_edge_round(int offset, int expected_busy_viol);
  l0_fields_t fill[6];
  l0_fields_t probe;
  longint last_l0;
  int count_before;
  count_before = u_model.viol_count[VIOL_L0_BUSY];
  r12_fill(fill, last_l0);
  probe = new_l0();
  trig_at(last_l0 + 2 + offset, TRIG_L0, probe);
  r12_watch_rise(fill[5].evt);
  r12_release(fill, probe, last_l0 + 200);
  drain();
  check(u_model.viol_count[VIOL_L0_BUSY] - count_before == expected_busy_viol, $sformatf(
        "model check: L0 %0d cycles after busy rose gave %0d L0_BUSY reports, hand-computed %0d",
        offset,
        u_model.viol_count[VIOL_L0_BUSY] - count_before,
        expected_busy_viol
        ));
endtask

// An L1R in cycle m frees a slot, so busy is low in m+3 only (the probe takes the slot)
task automatic r12_fall_round(int offset, int expected_busy_viol);
  l0_fields_t fill[6];
  l0_fields_t probe;
  longint last_l0;
  longint free_at;
  int count_before;
  count_before = u_model.viol_count[VIOL_L0_BUSY];
  r12_fill(fill, last_l0);
  probe   = new_l0();
  free_at = last_l0 + 2 + 4 * R12Reaction + 20;
  trig_at(free_at, TRIG_L1R, fill[0]);
  trig_at(free_at + offset, TRIG_L0, probe);
  for (int index = 1; index < 6; index++) trig_at(free_at + 200 + 2 * index, TRIG_L1R, fill[index]);
  probe_accept(probe, free_at + 220);
  r12_watch_fall(fill[0].evt);
  drain();
  check(u_model.viol_count[VIOL_L0_BUSY] - count_before == expected_busy_viol, $sformatf(
        "model check: L0 %0d cycles after the freeing L1R gave %0d L0_BUSY reports, hand-computed %0d",
        offset,
        u_model.viol_count[VIOL_L0_BUSY] - count_before,
        expected_busy_viol
        ));
endtask

task automatic test_r12_reaction();
  boot();
  apb_write(RegLinkEn, 32'h001);
  apb_write(RegReactionTime, R12Reaction);
  set_reserve(2, DefaultClaim);
  start_run();
  // busy age R at 2R cycles after the rise, R+1 one cycle later
  r12_edge_round(2 * R12Reaction, 0);
  r12_edge_round(2 * R12Reaction + 1, 1);
  r12_edge_round(0, 0);
  r12_edge_round(-1, 0);
  r12_fall_round(2, 1);
  r12_fall_round(3, 0);
  expect_model_viol(VIOL_L0_BUSY, 2);
  expect_model_viol(VIOL_L0_NO_RES, 0);
  expect_model_viol(VIOL_EVT_SEQUENCE, 0);
  check(u_model.l0_while_busy == 4, $sformatf(
        "model check: %0d L0s while busy, hand-computed 4", u_model.l0_while_busy));
  check(u_scoreboard.compared == 6, $sformatf("%0d fragments, expected 6", u_scoreboard.compared));
  check_counters();
endtask

// R10: eight events of empty sections back to back on all twelve links
task automatic test_r10_empty_sections();
  boot();
  set_all_caps(128);
  set_reserve(0, DefaultClaim);
  start_run();
  r2_round(-1, 0, 0);
  r2_round(5, 0, 0);
  r2_round(-1, 0, 1);
  check(u_scoreboard.compared == 23, $sformatf("%0d fragments, expected 23", u_scoreboard.compared
        ));
  for (int link = 0; link < int'(NumLinks); link++) expect_model_link(link, LINK_EV_SECTION, 24);
  check_counters();
endtask

// R10: eleven dead links beside one healthy link
task automatic test_r10_dead_links();
  traffic_t traffic;
  localparam int Healthy = 6;
  boot();
  apb_write(RegLinkTimeout, 200);
  start_run();
  for (int link = 0; link < int'(NumLinks); link++) if (link != Healthy) link_set_dead(link, 1);
  traffic = traffic_default();
  traffic.events = 24;
  traffic.l0_per_bunch = 0.003;
  traffic.l1_delay = 100;
  traffic.l2_delay = 600;
  traffic.data_delay = 60;
  traffic.size_min = 0;
  traffic.size_max = 150;
  traffic.idle_percent = 5;
  traffic.l2_accept_percent = 85;
  run_traffic(traffic);
  drain();
  for (int link = 0; link < int'(NumLinks); link++) begin
    if (link == Healthy) continue;
    check(u_model.link_count[link][LINK_EV_MISSING] == u_model.link_count[Healthy][LINK_EV_SECTION],
          $sformatf("model check: dead link %0d must close every event as missing", link));
  end
  check(u_model.link_count[Healthy][LINK_EV_MISSING] == 0,
        "model check: the healthy link closed an event as missing");
  check(u_scoreboard.compared + u_model.events_discarded == u_model.l0_taken, $sformatf(
        "%0d fragments and %0d discards for %0d events",
        u_scoreboard.compared,
        u_model.events_discarded,
        u_model.l0_taken
        ));
  check_counters();
endtask

// DATALESS CLOSES FOLLOWED BY A HEADER
// Link 5 closes a run of events without data, then the header of its next event
// arrives gap idle cycles after the last close. Link 0 carries data for every event.
localparam int unsigned DatalessLink = 5;
localparam link_mask_t DatalessMask = 12'h021;

// Events outside the mask of link 5 close as soon as the event before them does
task automatic dataless_masked_round(int count, int gap);
  l0_fields_t fields[8];
  link_in_t words[$];
  longint start;
  apb_write(RegLinkEn, DatalessMask);
  for (int index = 0; index <= count + 1; index++) begin
    if (index == 1) apb_write(RegLinkEn, 12'h001);
    if (index == count + 1) apb_write(RegLinkEn, DatalessMask);
    fields[index] = new_l0();
    trig_at(now() + 2, TRIG_L0, fields[index]);
    repeat (8) @(posedge clk);
  end
  start = now() + 2;
  plan_all(0, 0);
  plan_mask = 12'h001;
  for (int index = 0; index <= count + 1; index++) begin
    trig_at(start + 2 * index, TRIG_L1A, fields[index]);
    trig_at(start + 1000 + 2 * index, TRIG_L2A, fields[index]);
    plan_length[0] = 10 + index;
    send_sections(fields[index], start + 100);
  end
  words = {};
  build_section(words, fields[0].evt, aligned(fields[0].bc, DatalessLink), 30, plain(0));
  repeat (gap) words.push_back('0);
  build_section(words, fields[count+1].evt, aligned(fields[count+1].bc, DatalessLink), 17, plain(0
                ));
  link_add(DatalessLink, start + 150, words);
  drain();
endtask

// Events whose link deadline passes close as missing. The first count-3 go overdue
// early and are read out, so that the event with data finds a slot, and the last
// three close back to back just before its header.
task automatic dataless_overdue_round(int count, int gap, int timeout_cycles);
  l0_fields_t fields[9];
  link_in_t words[$];
  longint start;
  longint late;
  longint last_deadline;
  int early;
  early = count - 3;
  start = now() + 2;
  plan_all(0, 0);
  plan_mask = 12'h001;
  for (int index = 0; index < count; index++) begin
    fields[index] = new_l0();
    trig_at(start + 2 * index, TRIG_L0, fields[index]);
  end
  for (int index = 0; index < count; index++) begin
    late = index < early ? start + 100 : start + 600;
    trig_at(late + 2 * index, TRIG_L1A, fields[index]);
    trig_at(late + 2 * index + (index < early ? 300 : 1000), TRIG_L2A, fields[index]);
    plan_length[0] = 5 + index;
    send_sections(fields[index], late + 2 * index + 40);
  end

  // the deadline of the last L1A (cycle a) is seen about one cycle after a + timeout
  last_deadline = start + 600 + 2 * (count - 1) + timeout_cycles + 1;
  fields[count] = new_l0();
  trig_at(last_deadline - 180, TRIG_L0, fields[count]);
  trig_at(last_deadline - 150, TRIG_L1A, fields[count]);
  trig_at(last_deadline + 850, TRIG_L2A, fields[count]);
  plan_length[0] = 9;
  send_sections(fields[count], last_deadline - 100);
  words = {};
  build_section(words, fields[count].evt, aligned(fields[count].bc, DatalessLink), 13, plain(0));
  link_add(DatalessLink, last_deadline + 1 + gap, words);
  drain();
endtask

task automatic test_link_dataless_header();
  boot();
  set_all_caps(128);
  set_reserve(0, 0);
  start_run();
  for (int count = 4; count <= 6; count++) begin
    for (int gap = 0; gap <= 8; gap++) begin
      dataless_masked_round(count, gap);
    end
  end
  apb_write(RegCtrl, 32'h0);
  apb_write(RegLinkTimeout, 100);
  start_run();
  apb_write(RegLinkEn, DatalessMask);
  for (int count = 4; count <= 8; count++) begin
    for (int gap = 0; gap <= 8; gap++) begin
      dataless_overdue_round(count, gap, 200);
    end
  end
  expect_model_link(DatalessLink, LINK_EV_STRAY, 0);
  expect_model_link(DatalessLink, LINK_EV_NO_END, 0);
  expect_model_link(DatalessLink, LINK_EV_TIMEOUT, 0);
  expect_model_link(DatalessLink, LINK_EV_MISSING, 9 * (4 + 5 + 6 + 7 + 8));
  expect_model_link(DatalessLink, LINK_EV_SECTION, 9 * 3 * 2 + 9 * (5 + 6 + 7 + 8 + 9));
  check(u_model.events_discarded == 0, "model check: an event was discarded");
  check_counters();
endtask

// AHEAD-BY-ONE HEADER INTO AN EVENT OUTSIDE THE LINK MASK
// Event B is outside the mask of link 4. Its header on link 4 is stray, before the
// section of event A (which it follows) and after it, and so is every word after it.
// The section of event C follows once the link has been quiet. In the first round the
// header of B comes while A is expected. B is the event after the expected one, so
// the link fetches its copy for the check, and the fifth payload word ends the wait
// before that copy must be there. The header is then either ahead by one, so that A
// closes MISSING and its late section is stray, or given up with A still expected, so
// that the late section of A opens. The stray count of link 4, read once the link is
// quiet, tells the model which.
task automatic test_link_ahead_masked();
  l0_fields_t fields[3];
  link_in_t words[$];
  logic [31:0] value;
  longint start;
  int stray;
  int missing;
  int outcome;
  boot();
  start_run();
  stray = 0;
  missing = 0;
  for (int round = 0; round < 2; round++) begin
    apb_write(RegLinkEn, 12'hFFF);
    fields[0] = new_l0();
    trig_at(now() + 2, TRIG_L0, fields[0]);
    repeat (8) @(posedge clk);
    apb_write(RegLinkEn, 12'hFEF);
    fields[1] = new_l0();
    trig_at(now() + 2, TRIG_L0, fields[1]);
    repeat (8) @(posedge clk);
    apb_write(RegLinkEn, 12'hFFF);
    fields[2] = new_l0();
    trig_at(now() + 2, TRIG_L0, fields[2]);
    repeat (8) @(posedge clk);
    start = now() + 2;
    plan_all(40, 0);
    plan_mask = 12'hFEF;
    for (int index = 0; index < 3; index++) begin
      trig_at(start + 2 * index, TRIG_L1A, fields[index]);
      trig_at(start + 1600 + 2 * index, TRIG_L2A, fields[index]);
      send_sections(fields[index], start + 100 + 200 * index);
    end
    words = {};
    if (round == 1) build_section(words, fields[0].evt, aligned(fields[0].bc, 4), 40, plain(0));
    build_section(words, fields[1].evt, aligned(fields[1].bc, 4), 6 + round, plain(0));
    stray += 1 + 6 + round + 2;
    if (round == 0) build_section(words, fields[0].evt, aligned(fields[0].bc, 4), 40, plain(0));
    link_add(4, start + 150, words);

    // the open header decided once the link is quiet, then the section of C
    while (now() < start + 150 + words.size() + 40) @(posedge clk);
    if (round == 0) begin
      check(u_model.ahead[4].pending, "stimulus: the header of B is not left open");
      apb_read(RegLinkErr + 16'(32 * 4 + 4 * LINK_EV_STRAY), value);
      u_model.ahead_resolve(4, longint'(value), outcome);
      check(outcome inside {0, 1}, $sformatf(
            "link 4: stray count %0d after the header of B fits neither outcome, model %0d",
            value, u_model.stray_total(4)));
      $display("AHEAD: link 4, header of B %s", outcome == 1 ? "given up" : "ahead by one");
      if (outcome == 0) begin
        stray += 1 + 40 + 2;
        missing++;
      end
    end
    words = {};
    build_section(words, fields[2].evt, aligned(fields[2].bc, 4), 40, plain(0));
    link_add(4, now() + 2, words);
    drain();
  end
  expect_model_link(4, LINK_EV_STRAY, stray);
  expect_model_link(4, LINK_EV_MISSING, missing);
  expect_model_link(4, LINK_EV_SECTION, 4);
  check(u_scoreboard.compared == 6, $sformatf("%0d fragments, expected 6", u_scoreboard.compared));
  check_counters();
endtask

// RESIDUE WORST CASE
// Whole-page sections take every free page (as in the R1 test), and the readout
// returns them in link and chain order. Eight events of one-line sections then run
// on all twelve links at full rate, twice.
task automatic test_residue_worst();
  boot();
  apb_write(RegLinkTimeout, 12000);
  r1_plan();
  set_reserve(0, 0);
  start_run();
  r1_round();
  expect_model_viol(VIOL_L0_NO_RES, 1);
  apb_write(RegCtrl, 32'h0);
  set_all_caps(128);
  start_run();
  r2_round(-1, 1, 4);
  r2_round(2, 1, 4);
  check(u_scoreboard.compared == r1_masks.size() + 15, $sformatf(
        "%0d fragments, expected %0d", u_scoreboard.compared, r1_masks.size() + 15));
  check_counters();
endtask

// DISPATCH
// One process per test keeps the generated code of the tests apart.
`define TB_TOP_TEST(NAME, CALL) \
  initial begin \
    while (!test_started) @(test_start); \
    if (test_name == NAME) begin \
      CALL; \
      finish_test(); \
    end \
  end

`TB_TOP_TEST("top_smoke", test_smoke())
`TB_TOP_TEST("top_model_check", test_model_check())
`TB_TOP_TEST("top_random_mix", test_random_mix(0))
`TB_TOP_TEST("top_random_errors", test_random_mix(1))
`TB_TOP_TEST("top_corner_l2r_streaming", test_corner_l2r_streaming())
`TB_TOP_TEST("top_corner_no_end", test_corner_no_end())
`TB_TOP_TEST("top_corner_reserve_exact", test_corner_reserve_exact())
`TB_TOP_TEST("top_corner_l2a_not_l1a", test_corner_l2a_not_l1a())
`TB_TOP_TEST("top_corner_daq_pause", test_corner_daq_pause())
`TB_TOP_TEST("top_r1_page_drain", test_r1_page_drain())
`TB_TOP_TEST("top_r2_one_line", test_r2_one_line())
`TB_TOP_TEST("top_r4_builder_reset", test_r4_builder_reset())
`TB_TOP_TEST("top_r6_dead_link", test_r6_dead_link())
`TB_TOP_TEST("top_r7_page_cross", test_r7_page_cross())
`TB_TOP_TEST("top_reset_traffic", test_reset_traffic())
`TB_TOP_TEST("top_link_reset", test_link_reset())
`TB_TOP_TEST("top_rand_init", test_rand_init())
`TB_TOP_TEST("top_trig_errors", test_trig_errors())
`TB_TOP_TEST("top_link_errors", test_link_errors())
`TB_TOP_TEST("top_regs", test_regs())
`TB_TOP_TEST("top_target_dead_time", test_target_dead_time())
`TB_TOP_TEST("top_target_rdo_util", test_target_rdo_util())
`TB_TOP_TEST("top_target_page_eff", test_target_page_eff())
`TB_TOP_TEST("top_r12_reaction", test_r12_reaction())
`TB_TOP_TEST("top_r10_empty_sections", test_r10_empty_sections())
`TB_TOP_TEST("top_r10_dead_links", test_r10_dead_links())
`TB_TOP_TEST("top_link_dataless_header", test_link_dataless_header())
`TB_TOP_TEST("top_link_ahead_masked", test_link_ahead_masked())
`TB_TOP_TEST("top_residue_worst", test_residue_worst())
`include "tb_top_feature_tests.svh"

`undef TB_TOP_TEST

initial begin
  while (!test_started) @(test_start);
  #1;
  if (!known_test(test_name)) begin
    fail($sformatf("unknown test %s", test_name));
    finish_test();
  end
end

function automatic bit known_test(string name);
  bit grouped;
  grouped = feature_test(name) || cov_test(name) || probe_test(name) || limit_test(name) ||
      count_test(name) || close_test(name) || copy_test(name) || short_test(name) ||
      halt_test(name) || check_test(name) || rotation_test(name) || log_cycle_test(name) ||
      cut_test(name) || open_test(name) || prompt_test(name);
  return grouped || admit_test(name) || name inside {
      "top_smoke", "top_model_check", "top_random_mix", "top_random_errors",
      "top_corner_l2r_streaming", "top_corner_no_end", "top_corner_reserve_exact",
      "top_corner_l2a_not_l1a", "top_corner_daq_pause", "top_r1_page_drain", "top_r2_one_line",
      "top_r4_builder_reset", "top_r6_dead_link", "top_r7_page_cross", "top_reset_traffic",
      "top_link_reset", "top_rand_init", "top_trig_errors", "top_link_errors", "top_regs",
      "top_target_dead_time", "top_target_rdo_util", "top_target_page_eff", "top_r12_reaction",
      "top_r10_empty_sections", "top_r10_dead_links", "top_link_dataless_header",
      "top_link_ahead_masked", "top_residue_worst"
  };
endfunction
