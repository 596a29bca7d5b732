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
  // each entry in the cycle after the one in which it is made, with halted and the
  // clear of the cycle in which it was made, so the model holds the entry of the last
  // cycle (arriving_*) and the freeze of the last cycle. Window accesses are not
  // delayed. The model's state after a cycle is what a read answered in the next
  // cycle sees, and LOG_STATUS.FROZEN is the freeze of the answer cycle.
  typedef struct {
    logic [63:0] row;
    int unsigned arrived;
  } queued_t;

  logic        [63:0] ring                                                 [Rows];
  bit                 ring_written                                         [Rows];
  queued_t            queue                                                [   $];
  int unsigned        write_ptr;
  int unsigned        wrap_count;
  int unsigned        drops;
  bit                 overflow_seen;
  bit                 halted_before;  // halted two cycles ago
  bit                 halted_last;  // halted of the last cycle
  bit                 arriving_valid;  // the entry made in the last cycle
  trig_log_t          arriving_entry;
  trig_msg_t          arriving_msg;
  bit                 arriving_clear;  // the clear given in the last cycle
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
    arriving_clear = 1'b0;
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

      if (overflow !== drop_full) begin
        fail($sformatf("overflow %0b, model drop %0b", overflow, drop_full));
      end
      if (drop_full) drops_full_total++;
      if (arriving_valid && frozen) drops_frozen_total++;

      // the cycle of the clear is the cycle after the one in which it was given
      if (arriving_clear) begin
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
      arriving_clear = clear;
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

  // The halting entry arrives in the cycle in which halted rises.
  task automatic test_freeze();
    rate_percent = 60;
    code_percent = 0;
    stimulus_on  = 1'b1;
    repeat (20) begin
      repeat (pick(50, 300)) @(posedge clk);
      stimulus_on = 1'b0;
      log_valid <= 1'b1;
      log_entry <= random_entry(1'b1);
      halted    <= 1'b1;
      @(posedge clk);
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
