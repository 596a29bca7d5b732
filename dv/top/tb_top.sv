`timescale 1ns / 1ps

module tb_top;

  import tev_pkg::*;
  import tev_tb_pkg::*;

  localparam int unsigned NumLinks = 12;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned NumPages = 512;
  localparam longint DefaultWatchdog = 3_000_000;

  // SIGNALS
  logic      clk;
  logic      rst_n;
  logic      bc_strobe;
  link_in_t  link_in                                                         [NumLinks];
  logic      trig_valid;
  trig_msg_t trig_msg;
  apb_req_t  apb_req;
  apb_rsp_t  apb_rsp;
  logic      rdo_valid;
  rdo_word_t rdo_word;
  logic      rdo_ready;
  logic      pause;
  logic      busy;
  logic      irq;

  // CLOCK, BUNCH STROBE AND CYCLE COUNT
  longint    cycle;
  longint    busy_cycles;  // busy high since the last reset or counter clear
  longint    watchdog_limit;

  always #6.25 clk = ~clk;

  always @(negedge clk) bc_strobe <= ~bc_strobe;

  always @(posedge clk) begin
    cycle++;
    if (u_model.sync_second && busy) busy_cycles++;
    if (cycle > watchdog_limit) begin
      fail($sformatf("watchdog: no end after %0d cycles", cycle));
      finish_test();
    end
  end

  // DESIGN
  tev_top u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .bc_strobe (bc_strobe),
      .link_in   (link_in),
      .trig_valid(trig_valid),
      .trig_msg  (trig_msg),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .rdo_valid (rdo_valid),
      .rdo_word  (rdo_word),
      .rdo_ready (rdo_ready),
      .pause     (pause),
      .busy      (busy),
      .irq       (irq)
  );

  // MODELS
  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    tev_link_bfm u_bfm (
        .clk (clk),
        .word(link_in[link])
    );
  end

  tev_trig_bfm u_trig (
      .clk       (clk),
      .busy      (busy),
      .trig_valid(trig_valid),
      .trig_msg  (trig_msg)
  );

  tev_daq_sink u_sink (
      .clk      (clk),
      .rst_n    (rst_n),
      .rdo_valid(rdo_valid),
      .rdo_word (rdo_word),
      .rdo_ready(rdo_ready),
      .pause    (pause)
  );

  tev_apb_master u_apb (
      .clk     (clk),
      .request (apb_req),
      .response(apb_rsp)
  );

  tev_ref_model #(
      .NumLinks(NumLinks),
      .NumSlots(NumSlots),
      .NumPages(NumPages)
  ) u_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .bc_strobe (bc_strobe),
      .link_in   (link_in),
      .trig_valid(trig_valid),
      .trig_msg  (trig_msg),
      .apb_req   (apb_req),
      .rdo_valid (rdo_valid),
      .rdo_word  (rdo_word),
      .rdo_ready (rdo_ready),
      .pause     (pause),
      .busy      (busy)
  );

  tev_scoreboard u_scoreboard (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // MODELS OF THE INJECTOR AND THE TRIGGER LOG
  tev_ref_inject #(
      .NumLinks(NumLinks)
  ) u_ref_inject (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp)
  );

  tev_ref_log u_ref_log (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp)
  );

  // COVER POINTS
  tev_cov #(
      .NumLinks(NumLinks),
      .NumSlots(NumSlots)
  ) u_cov (
      .clk      (clk),
      .rst_n    (rst_n),
      .busy     (busy),
      .apb_req  (apb_req),
      .apb_rsp  (apb_rsp),
      .rdo_valid(rdo_valid),
      .pause    (pause),
      .link_in  (link_in)
  );

  // RESULT
  string test_name;
  string print_name;
  int tb_errors;
  string tb_first_error;
  realtime tb_first_error_time;
  bit finished;

  task automatic fail(string message);
    if (tb_errors == 0) begin
      tb_first_error = message;
      tb_first_error_time = $realtime;
    end
    tb_errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic check(bit condition, string message);
    if (!condition) fail(message);
  endtask

  task automatic pick_reason(inout string reason, inout realtime reason_time, input string message,
                             input realtime message_time);
    if (reason == "" || message_time < reason_time) begin
      reason = message;
      reason_time = message_time;
    end
  endtask

  task automatic finish_test();
    string   reason;
    realtime reason_time;
    if (finished) return;
    finished = 1;
    reason = "";
    reason_time = 0;
    // an undecidable L0 explains any later difference, so it is named first; else the
    // earliest error of any checker
    if (u_model.l0_unsure > 0) begin
      reason = $sformatf("model cannot decide %0d L0(s) near a resource edge", u_model.l0_unsure);
    end else if (u_model.lock_unsure > 0) begin
      reason = $sformatf("model cannot decide the lock of %0d write(s)", u_model.lock_unsure);
    end else begin
      if (tb_errors > 0) pick_reason(reason, reason_time, tb_first_error, tb_first_error_time);
      if (u_scoreboard.errors > 0)
        pick_reason(reason, reason_time, u_scoreboard.first_error, u_scoreboard.first_error_time);
      if (u_sink.errors > 0)
        pick_reason(reason, reason_time, u_sink.first_error, u_sink.first_error_time);
      if (u_apb.errors > 0)
        pick_reason(reason, reason_time, u_apb.first_error, u_apb.first_error_time);
      if (u_ref_log.errors > 0)
        pick_reason(reason, reason_time, u_ref_log.first_error, u_ref_log.first_error_time);
    end
    if (reason != "" && u_model.ahead_undecided > u_model.ahead_resolved)
      reason = $sformatf(
          "%s (the model took %0d header(s) ahead by one that the specification leaves open as matched)",
          reason,
          u_model.ahead_undecided - u_model.ahead_resolved
      );
    if (reason != "") u_model.print_state();
    $display(
        "fragments compared %0d, aborted %0d, L0 taken %0d refused %0d, cycles %0d, busy outside its bounds %0d",
        u_scoreboard.compared, u_scoreboard.aborted, u_model.l0_taken, u_model.l0_refused, cycle,
        u_model.busy_errors);
    $display("timeout entries %0d, made while others waited %0d, in an order left open %0d",
             u_ref_log.timeout_entries, u_ref_log.rotation_entries, u_ref_log.unsure_entries);
    if (reason == "") begin
      $display("PASS %s", print_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", print_name, reason);
      $fatal(1, "FAIL %s", print_name);
    end
  endtask

  // RANDOM NUMBERS
  logic [31:0] random_state;

  function automatic logic [31:0] random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int random_range(int low, int high);
    if (high <= low) return low;
    return low + int'(random32() % (high - low + 1));
  endfunction

  function automatic real random_unit();
    return real'(random32()) / 4294967296.0;
  endfunction

  // LINK DISPATCH
  // Word sequences wait here and one process per link hands them to its driver, so
  // that callers stay small.
  link_in_t link_pending_words[NumLinks][$];
  int link_pending_count[NumLinks][$];
  longint link_pending_start[NumLinks][$];
  event link_kick;

  task automatic link_add(int link, longint start, ref link_in_t words[$]);
    foreach (words[index]) link_pending_words[link].push_back(words[index]);
    link_pending_count[link].push_back(words.size());
    link_pending_start[link].push_back(start);
    ->link_kick;
  endtask

  function automatic bit links_pending();
    for (int link = 0; link < int'(NumLinks); link++)
    if (link_pending_count[link].size() > 0) return 1;
    return 0;
  endfunction

  for (genvar link = 0; link < NumLinks; link++) begin : g_dispatch
    initial begin
      link_in_t burst[$];
      forever begin
        while (link_pending_count[link].size() == 0) @(link_kick);
        burst = {};
        repeat (link_pending_count[link][0]) burst.push_back(link_pending_words[link].pop_front());
        void'(link_pending_count[link].pop_front());
        g_link[link].u_bfm.add_words(link_pending_start[link].pop_front(), burst);
      end
    end
  end

  task automatic link_set_dead(int link, bit value);
    case (link)
      0: g_link[0].u_bfm.set_dead(value);
      1: g_link[1].u_bfm.set_dead(value);
      2: g_link[2].u_bfm.set_dead(value);
      3: g_link[3].u_bfm.set_dead(value);
      4: g_link[4].u_bfm.set_dead(value);
      5: g_link[5].u_bfm.set_dead(value);
      6: g_link[6].u_bfm.set_dead(value);
      7: g_link[7].u_bfm.set_dead(value);
      8: g_link[8].u_bfm.set_dead(value);
      9: g_link[9].u_bfm.set_dead(value);
      10: g_link[10].u_bfm.set_dead(value);
      11: g_link[11].u_bfm.set_dead(value);
      default: ;
    endcase
  endtask

  task automatic links_flush();
    for (int link = 0; link < int'(NumLinks); link++) begin
      link_busy_until[link] = 0;
      link_pending_words[link].delete();
      link_pending_count[link].delete();
      link_pending_start[link].delete();
    end
    g_link[0].u_bfm.flush();
    g_link[1].u_bfm.flush();
    g_link[2].u_bfm.flush();
    g_link[3].u_bfm.flush();
    g_link[4].u_bfm.flush();
    g_link[5].u_bfm.flush();
    g_link[6].u_bfm.flush();
    g_link[7].u_bfm.flush();
    g_link[8].u_bfm.flush();
    g_link[9].u_bfm.flush();
    g_link[10].u_bfm.flush();
    g_link[11].u_bfm.flush();
  endtask

  function automatic bit links_idle();
    return !links_pending() && g_link[0].u_bfm.idle() && g_link[1].u_bfm.idle() && g_link[2].u_bfm.idle() &&
        g_link[3].u_bfm.idle() && g_link[4].u_bfm.idle() && g_link[5].u_bfm.idle() &&
        g_link[6].u_bfm.idle() && g_link[7].u_bfm.idle() && g_link[8].u_bfm.idle() &&
        g_link[9].u_bfm.idle() && g_link[10].u_bfm.idle() && g_link[11].u_bfm.idle();
  endfunction

  // TESTBENCH COPY OF THE CONFIGURATION (for stimulus only)
  int unsigned tb_orbit_len;
  int unsigned tb_bc_offset[NumLinks];
  int unsigned tb_cap[NumLinks];
  int unsigned tb_link_timeout;
  longint link_busy_until[NumLinks];  // cycle at which a link's queued words are sent

  // SECTIONS
  typedef struct {
    int idle_percent;
    int code_err_at;  // payload index with a code error, -1 for none
    int unexp_at;  // payload index preceded by an unexpected control word, -1 for none
    logic [3:0] unexp_kind;
    int end_words;  // END words sent: 2, or fewer for a lost END
    bit junk_between_ends;  // a data word between the two END words
    bit interrupt_header;  // a HEADER cut by a control word before the real one
    bit idle_in_header;  // IDLE words between the header words
    evt_cnt_t evt_flip;  // event counter bits sent inverted
    bc_cnt_t bc_shift;  // added to the bunch counter sent
    int stray_before;  // payload words of a stray section sent first, -1 for none
    int stray_kind;  // 0 wrong event counter, 1 HEADER bits 11:8, 2 bunch word bits 15:12, 3 bunch >= ORBIT_LEN
    logic [3:0] header_bits;  // bits 11:8 of the HEADER word
    logic [3:0] bunch_bits;  // bits 15:12 of the bunch word
    int slip;  // cycles of silence before the section
  } section_opt_t;

  function automatic section_opt_t plain(int idle_percent = 0);
    section_opt_t opt;
    opt.idle_percent = idle_percent;
    opt.code_err_at = -1;
    opt.unexp_at = -1;
    opt.unexp_kind = 4'h5;
    opt.end_words = 2;
    opt.junk_between_ends = 0;
    opt.interrupt_header = 0;
    opt.idle_in_header = 0;
    opt.evt_flip = '0;
    opt.bc_shift = '0;
    opt.stray_before = -1;
    opt.stray_kind = 0;
    opt.header_bits = 4'h0;
    opt.bunch_bits = 4'h0;
    opt.slip = 0;
    return opt;
  endfunction

  function automatic link_in_t control(logic [15:0] data);
    return '{valid: 1'b1, ctrl: 1'b1, code_err: 1'b0, data: data};
  endfunction

  function automatic link_in_t data_word(logic [15:0] data, bit code_err = 0);
    return '{valid: 1'b1, ctrl: 1'b0, code_err: code_err, data: data};
  endfunction

  task automatic idle_words(ref link_in_t words[$], input int percent);
    while (percent > 0 && random_range(
        0, 99
    ) < percent) begin
      if (random32() & 1) words.push_back(control({4'h0, 12'(random32())}));
      else words.push_back('0);
    end
  endtask

  task automatic build_section(ref link_in_t words[$], input evt_cnt_t evt, input bc_cnt_t bc,
                               input int length, input section_opt_t opt);
    evt_cnt_t sent_evt;
    bc_cnt_t  sent_bc;
    sent_evt = evt ^ opt.evt_flip;
    sent_bc  = bc + opt.bc_shift;
    repeat (opt.slip) words.push_back('0);
    if (opt.stray_before >= 0) begin
      section_opt_t stray;
      stray = plain(opt.idle_percent);
      case (opt.stray_kind)
        1: stray.header_bits = 4'h2;
        2: stray.bunch_bits = 4'h8;
        3: stray.bc_shift = bc_cnt_t'(tb_orbit_len + 12'd5 - bc);
        default: stray.evt_flip = 24'h80_0000;
      endcase
      build_section(words, evt, bc, opt.stray_before, stray);
    end
    if (opt.interrupt_header) begin
      words.push_back(control({4'h1, 4'h0, sent_evt[23:16]}));
      words.push_back(control(EndWord));
    end
    words.push_back(control({4'h1, opt.header_bits, sent_evt[23:16]}));
    if (opt.idle_in_header) words.push_back(control(16'h0000));
    idle_words(words, opt.idle_percent);
    words.push_back(data_word(sent_evt[15:0]));
    if (opt.idle_in_header) words.push_back(control(16'h0ABC));
    idle_words(words, opt.idle_percent);
    words.push_back(data_word({opt.bunch_bits, sent_bc}));
    for (int index = 0; index < length; index++) begin
      idle_words(words, opt.idle_percent);
      if (index == opt.unexp_at) words.push_back(control({opt.unexp_kind, 12'h0}));
      words.push_back(data_word(16'(random32()), index == opt.code_err_at));
    end
    idle_words(words, opt.idle_percent);
    if (opt.end_words >= 1) words.push_back(control(EndWord));
    if (opt.junk_between_ends) words.push_back(data_word(16'(random32())));
    if (opt.end_words >= 2) words.push_back(control(EndWord));
  endtask

  function automatic bc_cnt_t aligned(bc_cnt_t bc, int link);
    int unsigned value;
    value = bc + tb_bc_offset[link];
    if (value >= tb_orbit_len) value -= tb_orbit_len;
    return bc_cnt_t'(value);
  endfunction

  // TRIGGERS
  typedef struct {
    evt_cnt_t evt;
    bc_cnt_t bc;
    orbit_cnt_t orbit;
    class_mask_t classes;
    cluster_t cluster;
  } l0_fields_t;

  evt_cnt_t next_evt;

  function automatic longint now();
    return u_trig.cycle;
  endfunction

  function automatic l0_fields_t new_l0();
    l0_fields_t fields;
    longint bunch;
    bunch = now() / 2;
    fields.evt = next_evt;
    next_evt++;
    fields.bc = bc_cnt_t'(bunch % tb_orbit_len);
    fields.orbit = orbit_cnt_t'(bunch / tb_orbit_len);
    fields.classes = {random32(), random32(), random32(), random32()};
    fields.cluster = cluster_t'(random_range(1, 8));
    return fields;
  endfunction

  function automatic trig_msg_t message(int kind, l0_fields_t fields);
    return
    '{
        kind: 3'(kind),
        evt: fields.evt,
        bc: fields.bc,
        orbit: fields.orbit,
        classes: fields.classes,
        cluster: fields.cluster
    }
    ;
  endfunction

  // Messages wait here and one process hands them to the trigger driver
  typedef struct {
    longint at;
    int kind;
    l0_fields_t fields;
  } trig_request_t;

  trig_request_t trig_requests[$];
  event trig_kick;

  task automatic trig_at(longint at, int kind, l0_fields_t fields);
    trig_requests.push_back('{at: at, kind: kind, fields: fields});
    ->trig_kick;
  endtask

  initial begin
    trig_request_t request;
    forever begin
      while (trig_requests.size() == 0) @(trig_kick);
      request = trig_requests.pop_front();
      u_trig.schedule(request.at, message(request.kind, request.fields));
    end
  end

  // EVENT PLANS
  // A test fills plan_length, plan_opt and plan_mask, then calls send_event.
  int plan_length[NumLinks];
  section_opt_t plan_opt[NumLinks];
  link_mask_t plan_mask;
  localparam int NoDecision = -1;
  localparam longint DeadlineMargin = 40;

  task automatic plan_all(int length, int idle_percent = 0);
    for (int link = 0; link < int'(NumLinks); link++) begin
      plan_length[link] = length;
      plan_opt[link] = plain(idle_percent);
    end
    plan_mask = '1;
  endtask

  // Given the event's link deadline (a cycle, 0 for none), a section that would
  // stream across it is held back until after it. The model times a deadline to
  // within a bunch or two, so random stimulus keeps data DeadlineMargin cycles away.
  task automatic send_sections(l0_fields_t fields, longint start, longint deadline = 0);
    link_in_t words [$];
    longint   first;
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (!plan_mask[link]) continue;
      first = start > link_busy_until[link] ? start : link_busy_until[link];
      words = {};
      build_section(words, fields.evt, aligned(fields.bc, link), plan_length[link], plan_opt[link]);
      if (deadline > 0 && first < deadline + DeadlineMargin &&
          first + words.size() > deadline - DeadlineMargin) begin
        repeat (deadline + DeadlineMargin - first) words.push_front('0);
        if (stimulus_debug)
          $display(
              "STIMULUS cycle %0d: link %0d section of evt %06h held past its deadline",
              cycle,
              link,
              fields.evt
          );
      end
      link_add(link, start, words);
      link_busy_until[link] = first + words.size();
    end
  endtask

  // L0 at the given cycle, decisions and link data after it (cycles)
  task automatic send_event(l0_fields_t fields, longint at, int l1_delay, int l1_kind, int l2_delay,
                            int l2_kind, int data_delay);
    trig_at(at, TRIG_L0, fields);
    if (l1_kind != NoDecision) trig_at(at + l1_delay, l1_kind, fields);
    if (l2_kind != NoDecision) trig_at(at + l2_delay, l2_kind, fields);
    if (l1_kind == TRIG_L1A)
      send_sections(fields, at + l1_delay + data_delay, at + l1_delay + 2 * tb_link_timeout);
  endtask

  // APB WITH THE MODEL'S EXPECTED PSLVERR
  localparam int unsigned LockSettleLimit = 20_000;

  // The lock of a write is known only in its setup phase, where the model judges it.
  task automatic apb_write(logic [15:0] addr, logic [31:0] data);
    bit refused;
    if (u_model.locked_register(addr)) begin
      // a lock that hangs on return timing cannot be decided, so the write waits it out
      for (int waited = 0; waited < LockSettleLimit && !u_model.lock_decided(); waited++) begin
        @(posedge clk);
      end
      u_apb.write_judged(addr, data, refused);
    end else begin
      refused = u_model.write_refused(addr, data, 4'hF, 2);
      u_apb.write(addr, data, refused);
    end
    if (addr == RegLinkTimeout && !refused) tb_link_timeout = data[15:0];
  endtask

  task automatic apb_read(logic [15:0] addr, output logic [31:0] data);
    u_apb.read(addr, data, u_model.read_refused(addr));
  endtask

  task automatic set_cap(int link, int unsigned words);
    apb_write(RegLinkCap + 16'(4 * link), words);
    tb_cap[link] = words;
  endtask

  task automatic set_all_caps(int unsigned words);
    for (int link = 0; link < int'(NumLinks); link++) set_cap(link, words);
  endtask

  task automatic set_reserve(int unsigned slots, int unsigned pages);
    apb_write(RegReserve, {6'h0, 10'(pages), 12'h0, 4'(slots)});
  endtask

  task automatic counter_clear();
    apb_write(RegCmd, 32'h1 << CmdCounterClear);
    busy_cycles = 0;
  endtask

  // START-UP
  task automatic reset_block(int cycles = 8);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
    busy_cycles = 0;
    tb_orbit_len = DefaultOrbitLen;
    tb_link_timeout = DefaultLinkTimeout;
    for (int link = 0; link < int'(NumLinks); link++) begin
      tb_bc_offset[link] = 0;
      tb_cap[link] = DefaultCap;
    end
  endtask

  task automatic wait_fill();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      u_apb.read(RegStatus, status, 0);
      check_fill_status(status);
      polls++;
    end while (!status[StatusFillDone] && polls < 2000);
    if (!status[StatusFillDone]) fail("STATUS.FILL_DONE never set");
    check_fill_pages();
  endtask

  // STATUS.FILL_DONE against the model's fill time, in the first access cycle of the read
  task automatic check_fill_status(logic [31:0] status);
    check(status[StatusFillDone] == u_model.read_filled, $sformatf(
          "STATUS.FILL_DONE %b in model cycle %0d, the model ends the fill in cycle %0d",
          status[StatusFillDone],
          u_model.read_cycle,
          u_model.fill_done_cycle
          ));
  endtask

  task automatic check_fill_pages();
    logic [31:0] value;
    u_apb.read(RegPages, value, 0);
    check(
        value[9:0] == 10'(u_model.idle_free_pages) && value[31:16] == 16'(u_model.idle_free_pages),
        $sformatf(
        "PAGES free %0d available %0d after the fill, expected %0d for both",
        value[9:0],
        $signed(
            value[31:16]
        ),
        u_model.idle_free_pages
        ));
  endtask

  task automatic wait_busy_low(int limit = 2000);
    int waited;
    waited = 0;
    while (busy && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (busy) fail($sformatf("busy still high %0d cycles after the run started", limit));
  endtask

  task automatic start_run();
    apb_write(RegCtrl, 32'h1 << CtrlRunEn);
    wait_busy_low();
    repeat (12) @(posedge clk);
  endtask

  task automatic boot();
    reset_block();
    repeat (2) @(posedge clk);
    wait_fill();
  endtask

  // DRAIN
  function automatic bit all_idle();
    return trig_requests.size() == 0 && u_trig.idle() && links_idle() && u_model.in_flight == 0 &&
        u_model.order.size() == 0 &&
        u_model.exp_ids.size() == 0 && !u_sink.in_fragment &&
        u_sink.fragments_done == u_scoreboard.next_fragment;
  endfunction

  task automatic drain(longint limit = 2_000_000);
    longint start;
    start = cycle;
    while (!all_idle()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        if (u_model.exp_ids.size() > 0)
          fail($sformatf(
               "drain: %0d expected fragment(s) never came, first evt %06h",
               u_model.exp_ids.size(),
               u_model.exp_words[u_model.exp_ids[0]][1][23:0]
               ));
        else if (u_sink.fragments_done != u_scoreboard.next_fragment)
          fail($sformatf(
               "drain: %0d fragment(s) from the design that the model did not predict, first evt %06h",
               u_sink.fragments_done - u_scoreboard.next_fragment,
               u_sink.fragments[u_scoreboard.next_fragment][1][23:0]
               ));
        else
          fail($sformatf(
               "drain: no idle after %0d cycles (model events in flight %0d)",
               limit,
               u_model.in_flight
               ));
        return;
      end
    end
    repeat (300) @(posedge clk);
    if (u_sink.fragments_done != u_scoreboard.next_fragment || u_sink.in_fragment)
      fail("drain: a fragment that the model did not predict");
  endtask

  // COUNTERS AGAINST THE MODEL
  task automatic expect_range(logic [15:0] addr, longint low, longint high, string name);
    logic [31:0] value;
    apb_read(addr, value);
    if (longint'(value) < low || longint'(value) > high) begin
      if (low == high) fail($sformatf("%s = %0d, model %0d", name, value, low));
      else fail($sformatf("%s = %0d, model %0d to %0d", name, value, low, high));
    end
  endtask

  // Dead-time counters as the model holds them in the first access cycle of the read
  task automatic check_dead_time();
    string names[6] = '{"DT_SLOT", "DT_PAGE", "DT_HALT", "DT_FORCED", "DT_RECOVERY", "DT_TOTAL"};
    logic [15:0] addr;
    logic [31:0] value;
    for (int index = 0; index <= int'(NumBusyCauses); index++) begin
      addr = index == int'(NumBusyCauses) ? RegDtTotal : RegDtSlot + 16'(4 * index);
      apb_read(addr, value);
      if (longint'(value) < u_model.read_dt_low[index] || longint'(value) > u_model.read_dt_high[index])
        fail($sformatf(
             "%s = %0d in model cycle %0d, model %0d to %0d",
             names[index],
             value,
             u_model.read_cycle,
             u_model.read_dt_low[index],
             u_model.read_dt_high[index]
             ));
    end
    apb_read(RegRunCycles, value);
    check(longint'(value) == u_model.read_run_cycles, $sformatf(
          "RUN_CYCLES = %0d in model cycle %0d, model %0d",
          value,
          u_model.read_cycle,
          u_model.read_run_cycles
          ));
  endtask

  task automatic check_counters(bit expect_idle = 1);
    logic [31:0] value;
    longint low;
    check_dead_time();
    for (int code = 1; code < 14; code++) begin
      expect_range(RegViolCount + 16'(4 * code), u_model.viol_count[code], u_model.viol_count[code],
                   $sformatf("VIOL_COUNT[%0d]", code));
    end
    for (int link = 0; link < int'(NumLinks); link++) begin
      for (int kind = 0; kind < 8; kind++) begin
        low = u_model.link_count[link][kind];
        expect_range(RegLinkErr + 16'(32 * link + 4 * kind), low, low, $sformatf(
                     "LINK_ERR[%0d][%0d]", link, kind));
      end
    end
    expect_range(RegEventsRead, u_model.events_read, u_model.events_read, "EVENTS_READ");
    expect_range(RegEventsDiscarded, u_model.events_discarded, u_model.events_discarded,
                 "EVENTS_DISCARDED");
    expect_range(RegL0WhileBusy, u_model.l0_while_busy, u_model.l0_while_busy, "L0_WHILE_BUSY");
    apb_read(RegIrqStatus, value);
    check(value[IrqViolation] == u_model.irq_status[IrqViolation], $sformatf(
          "IRQ_STATUS.VIOLATION %b, model %b", value[IrqViolation], u_model.irq_status[IrqViolation]
          ));
    check(
        value[IrqLinkError] == u_model.irq_status[IrqLinkError], $sformatf(
        "IRQ_STATUS.LINK_ERROR %b, model %b", value[IrqLinkError], u_model.irq_status[IrqLinkError]
        ));
    check(value[IrqHalt] == u_model.irq_status[IrqHalt], $sformatf(
          "IRQ_STATUS.HALT %b, model %b", value[IrqHalt], u_model.irq_status[IrqHalt]));
    check(irq == |(value[4:0] & u_model.irq_enable), $sformatf(
          "irq %b with IRQ_STATUS %05b and IRQ_ENABLE %05b", irq, value[4:0], u_model.irq_enable));
    if (expect_idle) check_idle();
  endtask

  task automatic check_idle();
    logic [31:0] value;
    apb_read(RegSlots, value);
    check(value[3:0] == NumSlots, $sformatf(
          "SLOTS = %0d at idle, expected %0d", value[3:0], NumSlots));
    apb_read(RegPages, value);
    check(
        value[9:0] == 10'(u_model.idle_free_pages) && value[31:16] == 16'(u_model.idle_free_pages),
        $sformatf(
        "PAGES free %0d available %0d at idle, expected %0d for both (as after the fill)",
        value[9:0],
        $signed(
            value[31:16]
        ),
        u_model.idle_free_pages
        ));
    apb_read(RegStatus, value);
    check(value[StatusFillDone], "STATUS.FILL_DONE low at idle");
    check(value[StatusRunIdle], "STATUS.RUN_IDLE low at idle");
    check(value[StatusBuilderIdle], "STATUS.BUILDER_IDLE low at idle");
    check(!value[StatusBuilderResetActive], "STATUS.BUILDER_RESET_ACTIVE high at idle");
    check(value[StatusHalted] == u_model.halted, $sformatf(
          "STATUS.HALTED %b, model %b", value[StatusHalted], u_model.halted));
  endtask

  // TRAFFIC
  typedef struct {
    int events;  // L0 messages sent
    real l0_per_bunch;  // Poisson chance of an L0 at a bunch
    int min_gap;  // cycles between L0s
    int l1_delay;  // cycles after the L0
    int l2_delay;
    int data_delay;  // cycles after the L1A
    int l1_accept_percent;
    int l2_accept_percent;
    int size_min;  // payload words per link
    int size_max;
    int idle_percent;
    int error_percent;  // chance of one error in a section
    int trig_error_percent;  // chance of one trigger protocol error for an event
    bit closed_loop;  // no L0 while busy is seen after the reaction time
    link_mask_t data_mask;
    int unsigned reaction_cycles;
  } traffic_t;

  longint traffic_offered;
  longint traffic_lost;
  longint traffic_first_l0;
  longint traffic_last_l0;
  bit traffic_stop;
  bit stimulus_debug;  // +STIMULUS_DEBUG lists the injected errors

  function automatic traffic_t traffic_default();
    traffic_t traffic;
    traffic.events = 20;
    traffic.l0_per_bunch = 0.001;
    traffic.min_gap = 0;
    traffic.l1_delay = 520;
    traffic.l2_delay = 1600;
    traffic.data_delay = 80;
    traffic.l1_accept_percent = 100;
    traffic.l2_accept_percent = 100;
    traffic.size_min = 128;
    traffic.size_max = 1024;
    traffic.idle_percent = 10;
    traffic.error_percent = 0;
    traffic.trig_error_percent = 0;
    traffic.closed_loop = 1;
    traffic.data_mask = '1;
    traffic.reaction_cycles = 76;
    return traffic;
  endfunction

  function automatic section_opt_t random_errors(int percent, int idle_percent, int length);
    section_opt_t opt;
    opt = plain(idle_percent);
    if (random_range(0, 99) >= percent) return opt;
    case (random_range(
        0, 8
    ))
      0: if (length > 0) opt.code_err_at = random_range(0, length - 1);
      1: begin
        opt.unexp_at   = random_range(0, length);
        opt.unexp_kind = 4'(random_range(3, 15));
      end
      2: opt.junk_between_ends = 1;
      3: opt.bc_shift = bc_cnt_t'(random_range(1, 5));
      4: opt.end_words = random_range(0, 1);
      5: opt.stray_before = random_range(0, 20);
      6: opt.interrupt_header = 1;
      7: opt.slip = random_range(100, 1500);
      default: opt.idle_in_header = 1;
    endcase
    return opt;
  endfunction

  // One event with a trigger protocol error
  task automatic trig_error(l0_fields_t fields, traffic_t traffic, int l1_kind, int l2_kind);
    l0_fields_t other;
    longint at;
    at = now() + 1;
    other = fields;
    case (random_range(
        0, 7
    ))
      0: trig_at(at, TRIG_L0, fields);  // lost L1 decision, no data either
      1:
      send_event(fields, at, traffic.l1_delay, TRIG_L1A, 0, NoDecision,
                 traffic.data_delay);  // lost L2
      2: begin  // duplicate decisions
        send_event(fields, at, traffic.l1_delay, TRIG_L1A, traffic.l2_delay, l2_kind,
                   traffic.data_delay);
        trig_at(at + traffic.l1_delay + 10, TRIG_L1A, fields);
        // a discard may end within cycles, after which the copy is an orphan
        if (l2_kind == TRIG_L2A) trig_at(at + traffic.l2_delay + 10, l2_kind, fields);
      end
      3: begin  // orphan decisions
        send_event(fields, at, traffic.l1_delay, l1_kind, traffic.l2_delay,
                   l1_kind == TRIG_L1A ? l2_kind : NoDecision, traffic.data_delay);
        other.evt = fields.evt ^ 24'h40_0000;
        trig_at(at + 30, TRIG_L1A, other);
        trig_at(at + 40, TRIG_L2R, other);
      end
      4: begin  // L2 accept for an event never L1-accepted
        send_event(fields, at, traffic.l1_delay, TRIG_L1R, 0, NoDecision, traffic.data_delay);
        trig_at(at + traffic.l2_delay, TRIG_L2A, fields);
      end
      5: begin  // bad cluster copy before the decision
        send_event(fields, at, traffic.l1_delay, TRIG_L1A, traffic.l2_delay, l2_kind,
                   traffic.data_delay);
        other.cluster = random_range(0, 1) ? 4'd0 : 4'(random_range(9, 15));
        trig_at(at + traffic.l1_delay - 4, TRIG_L1A, other);
      end
      6: begin  // bad type
        send_event(fields, at, traffic.l1_delay, TRIG_L1A, traffic.l2_delay, l2_kind,
                   traffic.data_delay);
        trig_at(at + traffic.l1_delay - 4, random_range(5, 7), fields);
      end
      default: begin  // counter mismatch copy before the decision
        send_event(fields, at, traffic.l1_delay, TRIG_L1A, traffic.l2_delay, l2_kind,
                   traffic.data_delay);
        other.orbit = fields.orbit + 1;
        trig_at(at + traffic.l2_delay - 4, l2_kind, other);
      end
    endcase
  endtask

  task automatic run_traffic(traffic_t traffic);
    int sent;
    longint last_l0;
    l0_fields_t fields;
    int l1_kind;
    int l2_kind;
    sent = 0;
    last_l0 = -1_000_000;
    u_trig.reaction_cycles = traffic.reaction_cycles;
    while (sent < traffic.events && !traffic_stop) begin
      @(posedge clk);
      if (!bc_strobe) continue;
      if (random_unit() >= traffic.l0_per_bunch) continue;
      traffic_offered++;
      if (traffic.closed_loop && u_trig.sees_busy()) begin
        traffic_lost++;
        continue;
      end
      if (now() - last_l0 < traffic.min_gap) begin
        traffic_lost++;
        continue;
      end
      fields = new_l0();
      l1_kind = random_range(0, 99) < traffic.l1_accept_percent ? TRIG_L1A : TRIG_L1R;
      l2_kind = random_range(0, 99) < traffic.l2_accept_percent ? TRIG_L2A : TRIG_L2R;
      plan_mask = traffic.data_mask;
      for (int link = 0; link < int'(NumLinks); link++) begin
        plan_length[link] = random_range(traffic.size_min, traffic.size_max);
        plan_opt[link] =
            random_errors(traffic.error_percent, traffic.idle_percent, plan_length[link]);
        if (stimulus_debug && plan_opt[link] != plain(traffic.idle_percent))
          $display(
              "STIMULUS cycle %0d: evt %06h link %0d, %0d words, %p",
              cycle,
              fields.evt,
              link,
              plan_length[link],
              plan_opt[link]
          );
      end
      if (sent == 0) traffic_first_l0 = cycle;
      traffic_last_l0 = cycle;
      if (random_range(0, 99) < traffic.trig_error_percent) begin
        trig_error(fields, traffic, l1_kind, l2_kind);
      end else begin
        send_event(fields, now() + 1, traffic.l1_delay, l1_kind, traffic.l2_delay,
                   l1_kind == TRIG_L1A ? l2_kind : NoDecision, traffic.data_delay);
      end
      sent++;
      last_l0 = now();
    end
  endtask

  // Sink behaviours
  task automatic daq_always_ready();
    u_sink.configure(100, 0, 1, random32());
  endtask

  task automatic daq_backpressure(int unsigned ready_percent, int unsigned stall_percent,
                                  int unsigned stall_max);
    u_sink.configure(ready_percent, stall_percent, stall_max, random32());
  endtask

  bit   test_started;  // set once the main process has read the plusargs
  event test_start;

  `include "tb_top_tests.svh"
  `include "tb_top_cov_tests.svh"
  `include "tb_top_probe_tests.svh"
  `include "tb_top_limit_tests.svh"
  `include "tb_top_count_tests.svh"
  `include "tb_top_close_tests.svh"
  `include "tb_top_copy_tests.svh"
  `include "tb_top_short_tests.svh"
  `include "tb_top_prompt_tests.svh"
  `include "tb_top_halt_tests.svh"
  `include "tb_top_check_tests.svh"
  `include "tb_top_rotation_tests.svh"
  `include "tb_top_log_cycle_tests.svh"
  `include "tb_top_admit_tests.svh"
  `include "tb_top_cut_tests.svh"
  `include "tb_top_open_tests.svh"

  // MAIN
  initial begin
    int seed;
    clk = 1'b0;
    bc_strobe = 1'b0;

    // rst_n falls before the first clock edge, or is low from time zero on request
    if ($test$plusargs("RESET_LOW_AT_START")) begin
      rst_n = 1'b0;
    end else begin
      rst_n = 1'b1;
      #1 rst_n = 1'b0;
    end
    cycle = 0;
    busy_cycles = 0;
    tb_errors = 0;
    tb_first_error = "";
    finished = 0;
    test_started = 0;
    next_evt = '0;
    traffic_offered = 0;
    traffic_lost = 0;
    traffic_first_l0 = 0;
    traffic_last_l0 = 0;
    traffic_stop = 0;
    stimulus_debug = $test$plusargs("STIMULUS_DEBUG");
    tb_orbit_len = DefaultOrbitLen;
    tb_link_timeout = DefaultLinkTimeout;
    for (int link = 0; link < int'(NumLinks); link++) begin
      tb_bc_offset[link] = 0;
      tb_cap[link] = DefaultCap;
      link_busy_until[link] = 0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("TEST_NAME=%s", print_name)) print_name = test_name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    random_state = 32'h9E37_79B9 ^ (32'(seed) * 32'h0101_0101);
    if (random_state == 0) random_state = 32'h1;
    if (!$value$plusargs("MAX_CYCLES=%d", watchdog_limit)) watchdog_limit = DefaultWatchdog;
    daq_always_ready();
    test_started = 1;
    ->test_start;
  end

endmodule
