module tb_log;

  import tev_pkg::*;
  import tev_tb_report_pkg::*;

  localparam int unsigned Rows = 256;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueWaitMax = 4;

  // WINDOW MAP (word addresses)
  localparam logic [WinAddrWidth-1:0] AddrStatus = 'h200;
  localparam logic [WinAddrWidth-1:0] AddrDrops = 'h201;
  localparam logic [WinAddrWidth-1:0] AddrFvInfo = 'h204;
  localparam logic [WinAddrWidth-1:0] AddrFvEvt = 'h205;
  localparam logic [WinAddrWidth-1:0] AddrFvBc = 'h206;
  localparam logic [WinAddrWidth-1:0] AddrFvOrbit = 'h207;
  localparam logic [WinAddrWidth-1:0] AddrFvClass = 'h208;
  localparam logic [WinAddrWidth-1:0] AddrFvStamp = 'h20C;

  // DUT
  logic      clk;
  logic      rst_n;
  logic      log_valid;
  trig_log_t log_entry;
  trig_msg_t log_msg;
  logic      halted;
  logic      clear;
  logic      win_valid;
  win_req_t  win_req;
  logic      win_ready;
  logic      win_rsp_valid;
  win_rsp_t  win_rsp;
  logic      overflow;

  tev_trig_log u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .log_valid    (log_valid),
      .log          (log_entry),
      .log_msg      (log_msg),
      .halted       (halted),
      .clear        (clear),
      .win_valid    (win_valid),
      .win_req      (win_req),
      .win_ready    (win_ready),
      .win_rsp_valid(win_rsp_valid),
      .win_rsp      (win_rsp),
      .overflow     (overflow)
  );

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_watchdog u_watchdog (.clk(clk));

  int unsigned cycle;

  // MODEL
  // Written from the write and drop rules of the specification: a row read always
  // gets the RAM, one entry is written in every other cycle, the oldest queued one
  // first, and an entry is dropped only when a read meets a full queue. The log takes
  // each entry in the cycle after the one in which it is made, with halted of the
  // cycle in which it was made, so the model holds the entry of the last cycle
  // (arriving_*) and the freeze of the last cycle. The clear comes from the register
  // file already a cycle late and acts in the cycle in which it is at the port.
  // overflow follows a drop by one cycle. Window accesses are not delayed. The
  // model's state after a cycle is what a read answered in the next cycle sees, and
  // LOG_STATUS.FROZEN is the freeze of the answer cycle.
  typedef struct {
    logic [63:0] row;
    int unsigned arrived;
  } queued_t;

  logic        [63:0] ring                                                [Rows];
  bit                 ring_written                                        [Rows];
  queued_t            queue                                               [   $];
  int unsigned        write_ptr;
  int unsigned        wrap_count;
  int unsigned        drops;
  bit                 overflow_seen;
  bit                 halted_before;  // halted two cycles ago
  bit                 halted_last;  // halted of the last cycle
  bit                 arriving_valid;  // the entry made in the last cycle
  trig_log_t          arriving_entry;
  trig_msg_t          arriving_msg;
  bit                 drop_full_last;  // a drop of the last cycle
  logic        [31:0] latched_high;
  bit                 latched_known;
  bit                 fv_valid;
  trig_log_t          fv_entry;
  trig_msg_t          fv_msg;

  // statistics
  int unsigned        entries_in;
  int unsigned        lost_in_reset;  // queued when the reset came
  int unsigned        entries_written;
  int unsigned        drops_full_total;
  int unsigned        drops_frozen_total;
  int unsigned        row_reads;
  int unsigned        rows_checked;
  int unsigned        fv_checked;

  // pending window access
  bit                 access_pending;
  logic        [11:0] access_addr;
  bit                 access_write;
  logic        [63:0] access_row;
  bit                 access_row_known;

  function automatic void model_reset();
    lost_in_reset += queue.size() + int'(arriving_valid);
    queue.delete();
    arriving_valid = 1'b0;
    drop_full_last = 1'b0;
    halted_last = 1'b0;
    write_ptr = 0;
    wrap_count = 0;
    drops = 0;
    overflow_seen = 1'b0;
    halted_before = 1'b0;
    latched_high = '0;
    latched_known = 1'b1;
    fv_valid = 1'b0;
    access_pending = 1'b0;
  endfunction

  function automatic void ring_write(logic [63:0] row);
    ring[write_ptr] = row;
    ring_written[write_ptr] = 1'b1;
    entries_written++;
    if (write_ptr == Rows - 1) begin
      write_ptr  = 0;
      wrap_count = (wrap_count + 1) % 65536;
    end else begin
      write_ptr++;
    end
  endfunction

  // Expected read data of a window register, from the model after the last cycle.
  function automatic bit expected_word(logic [11:0] addr, bit frozen_now, output logic [31:0] data);
    data = '0;
    if (addr < 12'h200) begin
      if (addr[0]) data = latched_high;
      return 1'b1;
    end
    case (addr)
      AddrStatus: data = {6'h0, frozen_now, overflow_seen, 16'(wrap_count), 8'(write_ptr)};
      AddrDrops: data = drops;
      AddrFvInfo:
      data = fv_valid ? {1'b1, 19'h0, fv_msg.cluster, 1'b0, fv_entry.kind, fv_entry.code} : '0;
      AddrFvEvt: data = fv_valid ? 32'(fv_entry.evt) : '0;
      AddrFvBc: data = fv_valid ? 32'(fv_entry.bc) : '0;
      AddrFvOrbit: data = fv_valid ? fv_msg.orbit : '0;
      AddrFvClass: data = fv_valid ? fv_msg.classes[31:0] : '0;
      AddrFvClass + 12'd1: data = fv_valid ? fv_msg.classes[63:32] : '0;
      AddrFvClass + 12'd2: data = fv_valid ? fv_msg.classes[95:64] : '0;
      AddrFvClass + 12'd3: data = fv_valid ? 32'(fv_msg.classes[99:96]) : '0;
      AddrFvStamp: data = fv_valid ? 32'(fv_entry.stamp) : '0;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // CLOCKED MODEL
  always @(posedge clk) begin
    if (rst_n) begin
      bit frozen;
      bit row_read;
      bit written;
      bit drop_full;
      bit accept;
      cycle++;
      // the freeze of this cycle: halted in the two cycles before, that is the second
      // cycle after halted rises to the cycle after its last cycle
      frozen = halted_last && halted_before;

      // answer of the access taken in the last cycle
      if (access_pending) begin
        logic [31:0] expected;
        bit          mapped;
        if (!win_rsp_valid) fail("window access not answered in the next cycle");
        if (access_write) begin
          if (!win_rsp.err) fail("write to the log window answered without error");
        end else if (access_addr < 12'h200 && !access_addr[0]) begin
          if (win_rsp.err) fail("LOG_ROW_LO answered with an error");
          if (access_row_known) begin
            if (win_rsp.rdata != access_row[31:0]) begin
              fail($sformatf(
                   "LOG_ROW_LO[%0d] %08h, model %08h",
                   access_addr[8:1],
                   win_rsp.rdata,
                   access_row[31:0]
                   ));
            end
            rows_checked++;
          end
          latched_high  = access_row[63:32];
          latched_known = access_row_known;
        end else begin
          mapped = expected_word(access_addr, frozen, expected);
          if (!mapped) begin
            if (!win_rsp.err) fail($sformatf("word %03h answered without error", access_addr));
            if (win_rsp.rdata != '0) begin
              fail($sformatf(
                   "word %03h reads %08h with an error, not zero", access_addr, win_rsp.rdata));
            end
          end else begin
            if (win_rsp.err) fail($sformatf("word %03h answered with an error", access_addr));
            if ((latched_known || access_addr >= 12'h200) && win_rsp.rdata != expected) begin
              fail($sformatf(
                   "word %03h reads %08h, model %08h", access_addr, win_rsp.rdata, expected));
            end
            if (access_addr >= AddrFvInfo && fv_valid) fv_checked++;
          end
        end
        access_pending = 1'b0;
      end else if (win_rsp_valid) begin
        fail("window response without an access");
      end

      if (!win_ready) fail("log window not ready");

      // access of this cycle
      row_read = 1'b0;
      if (win_valid) begin
        access_pending = 1'b1;
        access_addr    = win_req.addr;
        access_write   = win_req.write;
        if (!win_req.write && win_req.addr < 12'h200 && !win_req.addr[0]) begin
          row_read         = 1'b1;
          access_row       = ring[win_req.addr[8:1]];
          access_row_known = ring_written[win_req.addr[8:1]];
          row_reads++;
        end
      end

      // entry arriving in this cycle, made in the last one
      written = 1'b0;
      drop_full = 1'b0;
      accept = arriving_valid && !frozen;
      if (!row_read && queue.size() != 0) begin
        queued_t head;
        head = queue.pop_front();
        ring_write(head.row);
      end else if (!row_read && accept) begin
        ring_write(64'(arriving_entry));
        written = 1'b1;
      end
      if (accept && !written) begin
        if (row_read && queue.size() == QueueDepth) begin
          drop_full = 1'b1;
        end else begin
          queued_t fresh;
          fresh.row = 64'(arriving_entry);
          fresh.arrived = cycle;
          queue.push_back(fresh);
        end
      end
      if (queue.size() > QueueDepth) fail("model queue beyond its depth");
      foreach (queue[position]) begin
        if (cycle - queue[position].arrived >= QueueWaitMax) begin
          fail("a queued entry waited longer than the bound");
        end
      end

      if (overflow !== drop_full_last) begin
        fail($sformatf("overflow %0b, model drop of the last cycle %0b", overflow, drop_full_last));
      end
      drop_full_last = drop_full;
      if (drop_full) drops_full_total++;
      if (arriving_valid && frozen) drops_frozen_total++;

      // the clear at the port acts in its own cycle, the cycle of the clear
      if (clear) begin
        drops = 0;
        overflow_seen = 1'b0;
        fv_valid = 1'b0;
      end else begin
        if (drop_full || (arriving_valid && frozen)) drops++;
        if (drop_full) overflow_seen = 1'b1;
        if (arriving_valid && arriving_entry.code != 0 && !fv_valid) begin
          fv_valid = 1'b1;
          fv_entry = arriving_entry;
          fv_msg   = arriving_msg;
        end
      end

      // made in this cycle, taken by the log in the next
      if (log_valid) entries_in++;
      arriving_valid = log_valid;
      arriving_entry = log_entry;
      arriving_msg   = log_msg;
      halted_before  = halted_last;
      halted_last    = halted;
    end
  end

  // STIMULUS
  int unsigned rate_percent;  // entries per 100 cycles
  int unsigned code_percent;
  int unsigned clear_permille;
  bit          stimulus_on;
  bit          clear_request;

  function automatic trig_log_t random_entry(bit violation);
    trig_log_t entry;
    entry.code  = violation ? 4'(pick(1, 13)) : 4'h0;
    entry.kind  = chance(10) ? 3'h0 : 3'(pick(0, 4));
    entry.evt   = evt_cnt_t'($urandom);
    entry.bc    = bc_cnt_t'($urandom);
    entry.stamp = LogStampWidth'(cycle);
    return entry;
  endfunction

  function automatic trig_msg_t random_msg(trig_log_t entry);
    trig_msg_t message;
    message.kind = entry.kind;
    message.evt = entry.evt;
    message.bc = entry.bc;
    message.orbit = $urandom;
    message.classes = {4'($urandom), $urandom, $urandom, $urandom};
    message.cluster = 4'(pick(0, 15));
    return message;
  endfunction

  always @(posedge clk) begin
    if (stimulus_on) begin
      trig_log_t entry;
      bit        valid;
      valid = chance(rate_percent);
      entry = random_entry(chance(code_percent));
      log_valid <= valid;
      log_entry <= entry;
      log_msg   <= random_msg(entry);
      clear     <= (($urandom % 1000) < clear_permille) || clear_request;
      clear_request = 1'b0;
    end
  end

  task automatic window_read(logic [11:0] addr, bit write = 1'b0);
    win_valid     <= 1'b1;
    win_req.write <= write;
    win_req.addr  <= addr;
    win_req.wdata <= $urandom;
    @(posedge clk);
    win_valid <= 1'b0;
    win_req   <= '0;
    @(posedge clk);
  endtask

  // Software reads of the ring: a row low word first, then its high word.
  task automatic read_row(int unsigned row);
    window_read(12'(2 * row));
    window_read(12'(2 * row + 1));
  endtask

  function automatic int unsigned recent_row();
    int unsigned back;
    back = pick(1, 8);
    return (write_ptr + Rows - back) % Rows;
  endfunction

  task automatic reader(int unsigned cycles, int unsigned gap_max);
    int unsigned stop_cycle;
    stop_cycle = cycle + cycles;
    while (cycle < stop_cycle) begin
      int unsigned choice;
      choice = pick(0, 99);
      if (choice < 60) read_row(chance(70) ? recent_row() : pick(0, Rows - 1));
      else if (choice < 70) window_read(AddrStatus);
      else if (choice < 78) window_read(AddrDrops);
      else if (choice < 92) window_read(12'(pick(int'(AddrFvInfo), int'(AddrFvStamp))));
      else if (choice < 96) window_read(12'(pick(int'(AddrStatus), int'(AddrFvStamp) + 4)));
      else window_read(12'(pick(0, 'h3FF)), 1'b1);
      repeat (pick(0, gap_max)) @(posedge clk);
    end
  endtask

  task automatic halt_episodes(int unsigned cycles, int unsigned percent);
    int unsigned stop_cycle;
    stop_cycle = cycle + cycles;
    while (cycle < stop_cycle) begin
      repeat (pick(20, 400)) @(posedge clk);
      if (chance(percent)) begin
        halted <= 1'b1;
        repeat (pick(1, 300)) @(posedge clk);
        halted <= 1'b0;
      end
    end
  endtask

  task automatic check_final_status();
    // wait for the queue to drain and read the counters once more
    stimulus_on = 1'b0;
    log_valid <= 1'b0;
    clear <= 1'b0;
    halted <= 1'b0;
    repeat (8) @(posedge clk);
    window_read(AddrStatus);
    window_read(AddrDrops);
    for (int unsigned word = AddrFvInfo; word <= AddrFvStamp; word++) window_read(12'(word));
    if (entries_written + drops_full_total + drops_frozen_total + lost_in_reset != entries_in) begin
      fail($sformatf(
           "%0d entries in, %0d written, %0d dropped, %0d frozen out",
           entries_in,
           entries_written,
           drops_full_total,
           drops_frozen_total
           ));
    end
  endtask

  // A message in every cycle while software reads the ring: every row read after
  // the second one costs one entry.
  task automatic test_flood();
    int unsigned reads_before;
    int unsigned full_before;
    rate_percent = 100;
    code_percent = 5;
    stimulus_on  = 1'b1;
    repeat (4) @(posedge clk);
    reads_before = row_reads;
    full_before  = drops_full_total;
    reader(30_000, 0);
    if (drops_full_total - full_before != row_reads - reads_before - QueueDepth) begin
      fail($sformatf(
           "%0d drops in the flood for %0d row reads",
           drops_full_total - full_before,
           row_reads - reads_before
           ));
    end
    check_final_status();
  endtask

  task automatic test_random(int unsigned cycles);
    code_percent = 10;
    clear_permille = 2;
    stimulus_on = 1'b1;
    fork
      reader(cycles, 6);
      halt_episodes(cycles, 40);
      begin
        int unsigned stop_cycle;
        stop_cycle = cycle + cycles;
        while (cycle < stop_cycle) begin
          rate_percent = chance(30) ? 100 : pick(0, 100);
          repeat (pick(50, 2000)) @(posedge clk);
        end
      end
    join
    check_final_status();
  endtask

  // The halting entry is made in the cycle before halted rises, as the trigger
  // receiver raises STATUS.HALTED in the cycle after the entry.
  task automatic test_freeze();
    rate_percent = 60;
    code_percent = 0;
    stimulus_on  = 1'b1;
    repeat (20) begin
      repeat (pick(50, 300)) @(posedge clk);
      stimulus_on = 1'b0;
      log_valid <= 1'b1;
      log_entry <= random_entry(1'b1);
      @(posedge clk);
      halted <= 1'b1;
      stimulus_on = 1'b1;
      fork
        repeat (pick(20, 400)) @(posedge clk);
        reader(200, 3);
      join_any
      halted <= 1'b0;
    end
    repeat (20) @(posedge clk);
    if (drops_frozen_total == 0) fail("no entry frozen out");
    check_final_status();
  endtask

  task automatic test_first_violation();
    rate_percent   = 20;
    code_percent   = 2;
    clear_permille = 1;
    stimulus_on    = 1'b1;
    fork
      reader(60_000, 10);
      halt_episodes(60_000, 20);
    join
    if (fv_checked < 50) fail("too few first-violation reads");
    check_final_status();
  endtask

  // Clears in the cycle of a drop or of a first violation.
  task automatic test_clear();
    rate_percent = 100;
    code_percent = 20;
    clear_permille = 0;
    stimulus_on = 1'b1;
    fork
      reader(30_000, 0);
      begin
        repeat (3000) begin
          repeat (pick(2, 16)) @(posedge clk);
          clear_request = 1'b1;
        end
      end
    join
    check_final_status();
  endtask

  task automatic test_reset();
    rate_percent   = 80;
    code_percent   = 5;
    clear_permille = 1;
    repeat (8) begin
      stimulus_on = 1'b1;
      fork
        reader(pick(200, 2000), 2);
      join
      // reset in mid-traffic, then an access in the first cycle after it
      rst_n <= 1'b0;
      @(posedge clk);
      model_reset();
      stimulus_on = 1'b0;
      log_valid <= 1'b0;
      clear <= 1'b0;
      halted <= 1'b0;
      repeat (pick(1, 3)) @(posedge clk);
      @(negedge clk);
      rst_n <= 1'b1;
      win_valid <= 1'b1;
      win_req.write <= 1'b0;
      win_req.addr <= chance(50) ? AddrStatus : 12'(2 * recent_row());
      @(posedge clk);
      win_valid <= 1'b0;
      win_req   <= '0;
      @(posedge clk);
    end
    check_final_status();
  endtask

  // DIRECTED CASES
  // A case drives the ports cycle by cycle from a script, counted from its cycle 0,
  // and checks its outcome against values written down here from the specification,
  // besides the model, which checks every answer. "Made in k" is the cycle in which
  // the entry is at the port of the log; it arrives at the log in k+1. A clear given
  // in k is driven at the port in k+1, as the register file delays it, and acts in
  // k+1 (the cycle of the clear). A drop in k shows on overflow in k+1.
  localparam int unsigned StatusFrozenBit = 25;
  localparam int unsigned StatusOverflowBit = 24;

  typedef struct {
    bit          valid;
    trig_log_t   entry;
    trig_msg_t   msg;
    bit          clear;   // given in this cycle, at the port in the next
    bit          halted;
    bit          read;
    logic [11:0] addr;
  } step_t;

  step_t        script         [];
  logic  [31:0] script_answer  [];  // answer of the read taken in that cycle
  bit           script_overflow[];

  // Every cycle carries a fresh message, also without an entry, so a first-violation
  // record that takes the message of a cycle other than its entry's is caught.
  function automatic void script_new(int unsigned cycles);
    script = new[cycles];
    script_answer = new[cycles];
    script_overflow = new[cycles];
    foreach (script[k]) begin
      script[k].valid  = 1'b0;
      script[k].entry  = random_entry(1'b0);
      script[k].msg    = random_msg(script[k].entry);
      script[k].clear  = 1'b0;
      script[k].halted = 1'b0;
      script[k].read   = 1'b0;
      script[k].addr   = '0;
      script_answer[k] = 'x;
    end
  endfunction

  function automatic void script_entry(int unsigned k, logic [3:0] code);
    script[k].valid       = 1'b1;
    script[k].entry.code  = code;
    script[k].entry.stamp = LogStampWidth'($urandom);
  endfunction

  function automatic void script_read(int unsigned k, logic [11:0] addr);
    script[k].read = 1'b1;
    script[k].addr = addr;
  endfunction

  // Starts right after a rising edge and ends right after one. The ports of cycle k
  // are driven after the edge that starts it, and overflow and the answer are
  // sampled at the falling edge inside cycle k, and k+1 for the answer.
  task automatic script_run();
    stimulus_on = 1'b0;
    for (int unsigned k = 0; k <= script.size(); k++) begin
      clear <= k > 0 && script[k-1].clear;
      if (k < script.size()) begin
        log_valid     <= script[k].valid;
        log_entry     <= script[k].entry;
        log_msg       <= script[k].msg;
        halted        <= script[k].halted;
        win_valid     <= script[k].read;
        win_req.write <= 1'b0;
        win_req.addr  <= script[k].read ? script[k].addr : '0;
        win_req.wdata <= '0;
      end else begin
        log_valid <= 1'b0;
        halted    <= 1'b0;
        win_valid <= 1'b0;
        win_req   <= '0;
      end
      @(negedge clk);
      if (k < script.size()) script_overflow[k] = overflow;
      if (k > 0 && script[k-1].read) begin
        if (!win_rsp_valid) error($sformatf("no answer in cycle %0d of the case", k));
        script_answer[k-1] = win_rsp.rdata;
      end
      @(posedge clk);
    end
  endtask

  task automatic read_word(logic [11:0] addr, output logic [31:0] data);
    win_valid     <= 1'b1;
    win_req.write <= 1'b0;
    win_req.addr  <= addr;
    win_req.wdata <= '0;
    @(posedge clk);
    win_valid <= 1'b0;
    win_req   <= '0;
    @(negedge clk);
    data = win_rsp.rdata;
    @(posedge clk);
  endtask

  // no entry, clear or halt for a few cycles, so the queue is empty
  task automatic settle();
    stimulus_on = 1'b0;
    log_valid <= 1'b0;
    clear     <= 1'b0;
    halted    <= 1'b0;
    win_valid <= 1'b0;
    win_req   <= '0;
    repeat (8) @(posedge clk);
  endtask

  function automatic int unsigned status_written(logic [31:0] status);
    return 256 * int'(status[23:8]) + int'(status[7:0]);
  endfunction

  task automatic check_row(int unsigned row, trig_log_t expected, string what);
    logic [31:0] low;
    logic [31:0] high;
    read_word(12'(2 * (row % Rows)), low);
    read_word(12'(2 * (row % Rows) + 1), high);
    check($sformatf("row %0d (%s)", row % Rows, what), {high, low}, 64'(expected));
  endtask

  // All first-violation registers against an entry and its message, or empty.
  task automatic check_first_violation(bit valid, trig_log_t entry, trig_msg_t message,
                                       string what);
    logic [31:0] word;
    logic [31:0] info;
    info = valid ? {1'b1, 19'h0, message.cluster, 1'b0, entry.kind, entry.code} : '0;
    read_word(AddrFvInfo, word);
    check({what, ": FV_INFO"}, word, info);
    read_word(AddrFvEvt, word);
    check({what, ": FV_EVT"}, word, valid ? 32'(entry.evt) : '0);
    read_word(AddrFvBc, word);
    check({what, ": FV_BC"}, word, valid ? 32'(entry.bc) : '0);
    read_word(AddrFvOrbit, word);
    check({what, ": FV_ORBIT"}, word, valid ? message.orbit : '0);
    for (int unsigned part = 0; part < 4; part++) begin
      read_word(AddrFvClass + 12'(part), word);
      check($sformatf("%s: FV_CLASS[%0d]", what, part), word,
            valid ? 32'(message.classes >> (32 * part)) : '0);
    end
    read_word(AddrFvStamp, word);
    check({what, ": FV_STAMP"}, word, valid ? 32'(entry.stamp) : '0);
  endtask

  // An entry made in every cycle from cycle 4 to 43 while LOG_ROW_LO is read in every
  // other cycle from cycle 4 to 34, after a clear in cycle 0. The entries arrive from
  // cycle 5, so the read of cycle 4 meets no entry, the reads of cycles 6 and 8 fill
  // the queue, and each later read drops the entry arriving with it: 13 drops, in
  // cycles 10, 12, ..., 34, on overflow in cycles 11, 13, ..., 35.
  task automatic test_flood_rows();
    logic [31:0] status;
    logic [31:0] word;
    int unsigned written_before;
    int unsigned drop_count;
    settle();
    read_word(AddrStatus, status);
    written_before = status_written(status);
    script_new(50);
    script[0].clear = 1'b1;
    for (int unsigned k = 4; k <= 43; k++) script_entry(k, chance(10) ? 4'(pick(1, 13)) : 4'h0);
    // the read of cycle k >= 6 finds the row of the entry made in 4 + (k - 6) / 2 written
    for (int unsigned k = 4; k <= 34; k += 2) begin
      script_read(k, 12'(2 * ((written_before + (k >= 6 ? (k - 6) / 2 : 0)) % Rows)));
    end
    script_run();
    drop_count = 0;
    foreach (script_overflow[k]) begin
      bit expected;
      expected = k >= 11 && k <= 35 && k % 2 == 1;
      if (script_overflow[k] !== expected) begin
        error(
            $sformatf(
            "overflow %0b in cycle %0d of the flood, expected %0b", script_overflow[k], k, expected
            ));
      end
      drop_count += int'(script_overflow[k]);
    end
    settle();
    read_word(AddrDrops, word);
    check("LOG_DROPS after the flood", word, 13);
    read_word(AddrStatus, status);
    check("LOG_STATUS.OVERFLOW after the flood", status[StatusOverflowBit], 1);
    check("entries written in the flood", status_written(status) - written_before, 40 - 13);
    if (drop_count != 13) error($sformatf("%0d overflow pulses in the flood", drop_count));
    check_final_status();
  endtask

  // A halting entry made in cycle 10 among entries made in every cycle from 4, with
  // halted high from cycle 11 (h) to cycle L, as the trigger receiver raises it. The
  // log is frozen from h+2 to L+1: the entries made in 10 and 11 are written, those
  // made in 12 to L are frozen out, and the one made in L+1 is written. LOG_STATUS is
  // read in every other cycle, on both parities, and a read answered in cycle a shows
  // FROZEN for h+2 <= a <= L+1. A halt of one cycle freezes nothing.
  task automatic test_freeze_edges();
    int unsigned lengths[3] = '{1, 2, 7};
    foreach (lengths[i]) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        logic [31:0] status;
        logic [31:0] word;
        int unsigned written_before;
        int unsigned last;
        int unsigned frozen_out;
        trig_log_t halting;
        trig_log_t after_halting;
        trig_log_t after_halt;
        settle();
        read_word(AddrStatus, status);
        written_before = status_written(status);
        last = 11 + lengths[i] - 1;
        script_new(last + 12);
        script[0].clear = 1'b1;
        for (int unsigned k = 4; k <= last + 6; k++) script_entry(k, 4'h0);
        script_entry(10, 4'(pick(1, 13)));
        for (int unsigned k = 11; k <= last; k++) script[k].halted = 1'b1;
        for (int unsigned k = 6 + parity; k <= last + 5; k += 2) script_read(k, AddrStatus);
        halting       = script[10].entry;
        after_halting = script[11].entry;
        after_halt    = script[last+1].entry;
        script_run();
        foreach (script[k]) begin
          if (script[k].read) begin
            bit expected;
            expected = k + 1 >= 13 && k + 1 <= last + 1;
            if (script_answer[k][StatusFrozenBit] !== expected) begin
              error($sformatf(
                    "halt of %0d: LOG_STATUS.FROZEN %0b in cycle %0d, expected %0b",
                    lengths[i],
                    script_answer[k][StatusFrozenBit],
                    k + 1,
                    expected
                    ));
            end
          end
        end
        settle();
        frozen_out = last >= 12 ? last - 11 : 0;
        read_word(AddrDrops, word);
        check($sformatf("halt of %0d: LOG_DROPS", lengths[i]), word, frozen_out);
        read_word(AddrStatus, status);
        check($sformatf("halt of %0d: entries written", lengths[i]), status_written(status
              ) - written_before, last + 6 - 4 + 1 - frozen_out);
        check($sformatf("halt of %0d: LOG_STATUS.FROZEN after", lengths[i]),
              status[StatusFrozenBit], 0);
        check_row(written_before + 6, halting, "halting entry");
        check_row(written_before + 7, after_halting, "entry after the halting one");
        check_row(written_before + 8, frozen_out != 0 ? after_halt : script[12].entry,
                  "first entry after the freeze");
      end
    end
    check_final_status();
  endtask

  // A clear given in the cycle before the one in which an entry is made (it acts in the
  // cycle before the entry arrives), in the same cycle (the entry arrives in the cycle
  // of the clear) and in the cycle after. The entry is a violation frozen out, then
  // one dropped with the queue full.
  task automatic test_clear_edges();
    for (int offset = -1; offset <= 1; offset++) begin
      // frozen out: halted from cycle 0, so the log is frozen from cycle 2
      for (int unsigned parity = 0; parity < 2; parity++) begin
        logic      [31:0] word;
        logic      [31:0] status;
        trig_log_t        entry;
        trig_msg_t        message;
        bit               kept;
        settle();
        script_new(34);
        script[5].clear = 1'b1;
        foreach (script[k]) script[k].halted = 1'b1;
        script_entry(20, 4'(pick(1, 13)));
        script[20+offset].clear = 1'b1;
        for (int unsigned k = 16 + parity; k <= 27; k += 2) begin
          script_read(k, (k / 2) % 2 == 0 ? AddrDrops : AddrFvInfo);
        end
        entry   = script[20].entry;
        message = script[20].msg;
        script_run();
        settle();
        kept = offset == -1;
        read_word(AddrDrops, word);
        check($sformatf("clear at %0d, frozen out: LOG_DROPS", offset), word, kept);
        read_word(AddrStatus, status);
        check($sformatf("clear at %0d, frozen out: OVERFLOW", offset), status[StatusOverflowBit],
              0);
        check_first_violation(kept, entry, message, $sformatf("clear at %0d, frozen out", offset));
      end
      // dropped with the queue full: entries made in cycles 4 to 9, LOG_ROW_LO read in
      // cycles 4, 6, 8 and 10, so the entry made in 9 is dropped in cycle 10, and
      // overflow is high in 11 whatever the clear
      begin
        logic [31:0] word;
        logic [31:0] status;
        logic [31:0] first_status;
        bit          counted;
        settle();
        read_word(AddrStatus, first_status);
        script_new(20);
        script[0].clear = 1'b1;
        for (int unsigned k = 4; k <= 9; k++) script_entry(k, 4'h0);
        for (int unsigned k = 4; k <= 10; k += 2) script_read(k, 12'(2 * first_status[7:0]));
        script[9+offset].clear = 1'b1;
        script_run();
        foreach (script_overflow[k]) begin
          if (script_overflow[k] !== (k == 11)) begin
            error($sformatf("clear at %0d: overflow %0b in cycle %0d", offset, script_overflow[k], k
                  ));
          end
        end
        settle();
        counted = offset == -1;
        read_word(AddrDrops, word);
        check($sformatf("clear at %0d, queue full: LOG_DROPS", offset), word, counted);
        read_word(AddrStatus, status);
        check($sformatf("clear at %0d, queue full: OVERFLOW", offset), status[StatusOverflowBit],
              counted);
      end
    end
    check_final_status();
  endtask

  // First violations among entries made in every cycle from 15 to 30, non-violations
  // unless a case says otherwise. V0 is made in 10, before the entries.
  typedef enum int {
    FvThenNone,           // V1 in 20, none in 21: V1 kept with its own message
    FvThenFv,             // V1 in 20, V2 in 21: V1 kept
    FvInClearThenFv,      // V1 and a clear in 20, V2 in 21: V2 kept
    FvClearThenFv,        // V1 in 20, clear in 21, V2 in 22: V2 kept
    FvClearWithFv,        // V1 in 20, clear and V2 in 21: nothing kept
    FvClearNoneThenFv,    // V1 in 20, clear in 21, none in 22, V2 in 23: V2 kept
    KeptClearWithFvThen,  // V0 kept, clear and V1 in 20, V2 in 21: V2 kept
    KeptClearThenFv       // V0 kept, clear in 19, V1 in 20: V1 kept
  } fv_case_e;

  // The entry kept as first violation as a read answered in cycle a sees it, or -1.
  // An entry made in k arrives in k+1 and is seen from k+2; a clear given in c empties
  // the record in c+1, seen from c+2.
  function automatic int fv_seen(fv_case_e scenario, int answer);
    case (scenario)
      FvThenNone, FvThenFv: return answer >= 22 ? 20 : -1;
      FvInClearThenFv: return answer >= 23 ? 21 : -1;
      FvClearThenFv: return answer == 22 ? 20 : answer >= 24 ? 22 : -1;
      FvClearWithFv: return answer == 22 ? 20 : -1;
      FvClearNoneThenFv: return answer == 22 ? 20 : answer >= 25 ? 23 : -1;
      KeptClearWithFvThen: return answer >= 12 && answer <= 21 ? 10 : answer >= 23 ? 21 : -1;
      default: return answer >= 12 && answer <= 20 ? 10 : answer >= 22 ? 20 : -1;
    endcase
  endfunction

  task automatic test_fv_edges();
    for (int scenario = int'(FvThenNone); scenario <= int'(KeptClearThenFv); scenario++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        int kept;  // cycle of the entry kept, or -1
        settle();
        script_new(36);
        script[2].clear = 1'b1;
        for (int unsigned k = 15; k <= 30; k++) script_entry(k, 4'h0);
        case (fv_case_e'(scenario))
          FvThenNone: begin
            script_entry(20, 4'(pick(1, 13)));
            kept = 20;
          end
          FvThenFv: begin
            script_entry(20, 4'(pick(1, 13)));
            script_entry(21, 4'(pick(1, 13)));
            kept = 20;
          end
          FvInClearThenFv: begin
            script_entry(20, 4'(pick(1, 13)));
            script[20].clear = 1'b1;
            script_entry(21, 4'(pick(1, 13)));
            kept = 21;
          end
          FvClearThenFv: begin
            script_entry(20, 4'(pick(1, 13)));
            script[21].clear = 1'b1;
            script_entry(22, 4'(pick(1, 13)));
            kept = 22;
          end
          FvClearWithFv: begin
            script_entry(20, 4'(pick(1, 13)));
            script[21].clear = 1'b1;
            script_entry(21, 4'(pick(1, 13)));
            kept = -1;
          end
          FvClearNoneThenFv: begin
            script_entry(20, 4'(pick(1, 13)));
            script[21].clear = 1'b1;
            script_entry(23, 4'(pick(1, 13)));
            kept = 23;
          end
          KeptClearWithFvThen: begin
            script_entry(10, 4'(pick(1, 13)));
            script[20].clear = 1'b1;
            script_entry(20, 4'(pick(1, 13)));
            script_entry(21, 4'(pick(1, 13)));
            kept = 21;
          end
          default: begin
            script_entry(10, 4'(pick(1, 13)));
            script[19].clear = 1'b1;
            script_entry(20, 4'(pick(1, 13)));
            kept = 20;
          end
        endcase
        // FV_INFO answered in every cycle from 18 to 27 over both parities
        for (int unsigned k = 16 + parity; k <= 33; k += 2) begin
          script_read(k, k >= 17 && k <= 26 ? AddrFvInfo : 12'(pick(
                      int'(AddrFvEvt), int'(AddrFvStamp))));
        end
        script_run();
        foreach (script[k]) begin
          if (script[k].read && script[k].addr == AddrFvInfo) begin
            int          seen;
            logic [31:0] info;
            seen = fv_seen(fv_case_e'(scenario), k + 1);
            info = seen < 0 ? '0 : {1'b1, 19'h0, script[seen].msg.cluster, 1'b0,
                                    script[seen].entry.kind, script[seen].entry.code};
            check($sformatf("%s: FV_INFO answered in cycle %0d", fv_case_e'(scenario), k + 1),
                  script_answer[k], info);
          end
        end
        settle();
        check_first_violation(kept >= 0, kept >= 0 ? script[kept].entry : '0,
                              kept >= 0 ? script[kept].msg : '0, $sformatf(
                              "%s", fv_case_e'(scenario)));
      end
    end
    read_row(recent_row());
    check_final_status();
  endtask

  // SEQUENCE
  initial begin
    start("random", "log_");
    cycle = 0;
    entries_in = 0;
    lost_in_reset = 0;
    entries_written = 0;
    drops_full_total = 0;
    drops_frozen_total = 0;
    row_reads = 0;
    rows_checked = 0;
    fv_checked = 0;
    rate_percent = 0;
    code_percent = 0;
    clear_permille = 0;
    stimulus_on = 1'b0;
    clear_request = 1'b0;
    foreach (ring_written[row]) ring_written[row] = 1'b0;
    model_reset();
    log_valid = 1'b0;
    log_entry = '0;
    log_msg = '0;
    halted = 1'b0;
    clear = 1'b0;
    win_valid = 1'b0;
    win_req = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    case (test)
      "flood": test_flood();
      "random": test_random(80_000);
      "freeze": test_freeze();
      "first_violation": test_first_violation();
      "clear": test_clear();
      "reset": test_reset();
      "flood_rows": test_flood_rows();
      "freeze_edges": test_freeze_edges();
      "clear_edges": test_clear_edges();
      "fv_edges": test_fv_edges();
      default: fail({"unknown test ", test});
    endcase

    if (rows_checked == 0) fail("no row checked");
    $display(
        "%s: %0d entries, %0d written, %0d dropped with the queue full, %0d frozen out, %0d row reads, %0d rows checked, %0d first-violation reads",
        test_name, entries_in, entries_written, drops_full_total, drops_frozen_total, row_reads,
        rows_checked, fv_checked);
    finish_test();
  end

endmodule
