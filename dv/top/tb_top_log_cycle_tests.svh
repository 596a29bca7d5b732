// Tests of the cycle in which the trigger log takes an entry, the halt state and the
// counter clear, included in the body of tb_top.
//
// The log takes each entry in the cycle after it is made, and STATUS.HALTED and the
// counter clear one cycle late, while the window accesses are not delayed. Every test
// here sets u_ref_log.exact_reads, so that every read of the log window and of
// IRQ_STATUS.LOG_OVERFLOW is compared with the value the model gives it for its first
// access cycle A1: a row as the RAM holds it before A1, LOG_STATUS, LOG_DROPS and the
// first-violation registers as the log holds them in A2, with the changes of A1, and
// IRQ_STATUS as held in A1. The stimulus puts a message in every cycle around the edge
// under test, and the APB transfers at planned cycles, back to back where the edge
// needs it. The model's own cycle accounting is checked against the specification
// text at each edge ("model check").

localparam logic [15:0] LcRegLogStatus = 16'h2800;
localparam int unsigned LcFrozenBit = 25;
localparam int unsigned LcOverflowBit = 24;

// STIMULUS
// One message in every model cycle from first to first + count - 1. Every message is a
// decision for no event (ORPHAN, code 6), except that the message presented in cycle
// bad_at, if any, has kind 5 (BAD_TYPE, code 13). None of them makes an event.
evt_cnt_t lc_next_evt = 24'hD0_0000;
longint lc_stream_first;
longint lc_stream_count;
evt_cnt_t lc_stream_evt;  // event counter of the first message of the stream

task automatic lc_stream(longint first, int count, longint offset, longint bad_at = -1);
  l0_fields_t fields;
  lc_stream_first = first;
  lc_stream_count = count;
  lc_stream_evt   = lc_next_evt;
  if (first - offset <= now() + 1)
    fail($sformatf("stimulus: stream planned for model cycle %0d, now %0d", first, u_model.cycle));
  for (int index = 0; index < count; index++) begin
    fields = spare_fields(lc_next_evt);
    lc_next_evt++;
    if (first + index == bad_at) trig_at(first + index - offset, 5, fields);
    else trig_at(first + index - offset, TRIG_L1A + index % 4, fields);
  end
endtask

// Model entry of a message of the last stream, by its index in the stream
function automatic int lc_entry(int index);
  for (int entry = u_ref_log.entries.size() - 1; entry >= 0; entry--) begin
    if (u_ref_log.entries[entry].id < 0 && u_ref_log.entries[entry].evt == lc_stream_evt + 24'(index))
      return entry;
  end
  return -1;
endfunction

// Every message of the last stream made its entry in the cycle after the one planned
task automatic lc_check_stream(string when);
  int entry;
  for (int index = 0; index < lc_stream_count; index++) begin
    entry = lc_entry(index);
    if (entry < 0 || u_ref_log.entries[entry].cycle != lc_stream_first + index + 1) begin
      fail($sformatf("stimulus %s: message %0d of the stream made its entry in cycle %0d, planned %0d",
                     when, index, entry < 0 ? -1 : u_ref_log.entries[entry].cycle,
                     lc_stream_first + index + 1));
      return;
    end
  end
endtask

// A pattern of messages whose entries are made from first_made on, one character a
// cycle: 'V' a decision for no event (ORPHAN), 'B' kind 5 (BAD_TYPE), 'N' an L0 without
// violation, '-' none. Each L0 gets its L1 reject after the pattern. Returns the event
// counter of the first violation made from keep_from on, or -1 if there is none.
longint lc_pattern_first;

task automatic lc_pattern(longint first_made, string pattern, longint offset, longint keep_from);
  l0_fields_t fields;
  l0_fields_t taken[$];
  longint at;
  lc_pattern_first = -1;
  if (first_made - 1 - offset <= now() + 1)
    fail($sformatf("stimulus: pattern planned for model cycle %0d, now %0d", first_made, u_model.cycle));
  for (int index = 0; index < pattern.len(); index++) begin
    at = first_made - 1 + index;
    case (pattern[index])
      "V", "B": begin
        fields = spare_fields(lc_next_evt);
        lc_next_evt++;
        trig_at(at - offset, pattern[index] == "B" ? 5 : TRIG_L1A + index % 4, fields);
        if (at + 1 >= keep_from && lc_pattern_first < 0) lc_pattern_first = longint'(fields.evt);
      end
      "N": begin
        fields = new_l0();
        trig_at(at - offset, TRIG_L0, fields);
        taken.push_back(fields);
      end
      default: ;
    endcase
  end
  foreach (taken[index]) trig_at(first_made + pattern.len() + 10 + 2 * index - offset, TRIG_L1R, taken[index]);
endtask

// Model entry made in a given model cycle, or -1
function automatic int lc_entry_made(longint at);
  for (int entry = u_ref_log.entries.size() - 1; entry >= 0; entry--) begin
    if (u_ref_log.entries[entry].cycle == at) return entry;
    if (u_ref_log.entries[entry].cycle < at) break;
  end
  return -1;
endfunction

// APB TRANSFERS BACK TO BACK
typedef struct {
  bit write;
  logic [15:0] addr;
  logic [31:0] data;
} lc_op_t;

function automatic lc_op_t lc_rd(logic [15:0] addr);
  return '{write: 1'b0, addr: addr, data: 32'h0};
endfunction

function automatic lc_op_t lc_wr(logic [15:0] addr, logic [31:0] data);
  return '{write: 1'b1, addr: addr, data: data};
endfunction

function automatic lc_op_t lc_row(int row);
  return lc_rd(RegLogRow + 16'(8 * (row % 256)));
endfunction

// The transfers, each with its setup phase in the cycle after the last cycle of the one
// before, the first with its A1 in model cycle first_access (-1: as soon as possible).
// Returns the A1 of each as the log model recorded it, and what each read returned.
// Every read is compared with the model as it goes (exact_reads).
longint lc_a1[$];
logic [31:0] lc_data[$];
logic [31:0] lc_expected[$];  // the model's value of each read in its A1
logic [31:0] lc_mask[$];

task automatic lc_chain(longint first_access, lc_op_t ops[$]);
  int tickets[$];
  int count_before;
  int total;
  logic [31:0] value;
  if (first_access >= 0) probe_until(first_access - 2, "chain of transfers");
  check(u_apb.queue.size() == 0 && u_apb.completed == u_apb.issued,
        "stimulus: APB master busy before a chain of transfers");
  count_before = u_ref_log.transfer_count;
  foreach (ops[index]) begin
    tickets.push_back(u_apb.enqueue(
                      ops[index].write, ops[index].addr, ops[index].data,
                      ops[index].write ? 4'hF : 4'h0,
                      ops[index].write ? u_model.write_refused(ops[index].addr, ops[index].data, 4'hF, 2) :
                                         u_model.read_refused(ops[index].addr), 0, index > 0));
  end
  u_apb.wait_for(tickets[tickets.size()-1], value);
  lc_a1 = {};
  lc_data = {};
  lc_expected = {};
  lc_mask = {};
  total = u_ref_log.transfers.size();
  check(u_ref_log.transfer_count - count_before == ops.size(), $sformatf(
        "stimulus: the log model recorded %0d transfers of a chain of %0d",
        u_ref_log.transfer_count - count_before, ops.size()));
  foreach (ops[index]) begin
    lc_a1.push_back(u_ref_log.transfers[total-ops.size()+index].a1);
    lc_expected.push_back(u_ref_log.transfers[total-ops.size()+index].expected);
    lc_mask.push_back(u_ref_log.transfers[total-ops.size()+index].mask);
    if (index < ops.size() - 1) begin
      lc_data.push_back(u_apb.results[tickets[index]]);
      u_apb.results.delete(tickets[index]);
    end else begin
      lc_data.push_back(value);
    end
    if (index > 0 && lc_a1[index] - lc_a1[index-1] != (ops[index-1].write ? 2 :
        u_apb.in_window(ops[index-1].addr) ? 4 : 3))
      fail($sformatf("stimulus: transfer %0d of a chain has A1 in cycle %0d, %0d after the one before",
                     index, lc_a1[index], lc_a1[index] - lc_a1[index-1]));
  end
  if (first_access >= 0)
    check(lc_a1[0] == first_access, $sformatf(
          "stimulus: first transfer of a chain in cycle %0d, planned for %0d", lc_a1[0], first_access));
endtask

// What the model held for read index of the last chain, under a mask: the test's own
// statement of the specification checks the model, and exact_reads the design
task automatic lc_model_expect(int index, logic [31:0] mask, logic [31:0] expected, string what);
  check((lc_expected[index] & mask) == (expected & mask) && (lc_mask[index] & mask) == mask,
        $sformatf("model check: %s: the model holds %08h under mask %08h in cycle %0d, the specification %08h under %08h",
                  what, lc_expected[index], lc_mask[index], lc_a1[index], expected, mask));
endtask

task automatic lc_start(logic [15:0] halt_mask);
  boot();
  apb_write(RegHaltMask, 32'(halt_mask));
  start_run();
  u_ref_log.exact_reads = 1;
  apb_write(RegIrqStatus, 32'h1 << IrqBitLogOverflow);
endtask

task automatic lc_finish(string when);
  repeat (20) @(posedge clk);
  drain();
  check_log_status(when);
  check_first_violation(when);
  check_ring(when);
  check_counters();
  check(u_ref_log.exact_errors == 0, $sformatf("%0d reads differ from the model's cycle",
                                               u_ref_log.exact_errors));
  $display("LOG CYCLE %s: %0d entries, %0d written, %0d dropped with the queue full, %0d frozen out, %0d reads checked exactly",
           when, u_ref_log.entries.size(), u_ref_log.written_count(), u_ref_log.dropped_full,
           u_ref_log.frozen_out, u_ref_log.exact_checked);
endtask

// LOG_ROW_LO READS WHILE ENTRIES ARRIVE IN EVERY CYCLE
// After the ring is filled once, a message comes in every cycle while software reads
// rows around WRITE_PTR, LOG_ROW_HI, LOG_STATUS, LOG_DROPS and IRQ_STATUS in chains of
// one to four transfers, back to back or with gaps of up to three cycles. Each read is
// compared in its A1 with the model: the rows show which entries were written before
// it and which ones were dropped, and LOG_STATUS and LOG_DROPS the exact count.
task automatic test_log_cycle_reads();
  localparam int Fill = 300;
  localparam int Busy = 1400;
  longint offset;
  longint start;
  lc_op_t ops[$];
  int row_reads;
  int drops_seen;
  lc_start(16'h0);
  probe_align(offset);
  start = u_model.cycle + 40;
  lc_stream(start, Fill + Busy, offset);
  probe_until(start + Fill, "reads during the stream");
  row_reads = 0;
  while (u_model.cycle < start + Fill + Busy - 30) begin
    ops = {};
    repeat (random_range(1, 4)) begin
      case (random_range(0, 9))
        0, 1, 2, 3, 4: begin
          // rows from six behind WRITE_PTR to two ahead of it
          ops.push_back(lc_row(u_ref_log.written_count() + 256 + random_range(-6, 2)));
          row_reads++;
        end
        5: ops.push_back(lc_rd(RegLogRow + 16'h4));
        6: ops.push_back(lc_rd(LcRegLogStatus));
        7: ops.push_back(lc_rd(RegLogDrops));
        8: ops.push_back(lc_rd(RegIrqStatus));
        default: ops.push_back(lc_rd(RegFvEvt));
      endcase
    end
    lc_chain(-1, ops);
    repeat (random_range(0, 3)) @(posedge clk);
  end
  probe_until(start + Fill + Busy + 5, "end of the stream");
  lc_check_stream("of the reads");
  drops_seen = u_ref_log.dropped_full;
  check(drops_seen > 50, $sformatf("stimulus: %0d entries dropped with the queue full", drops_seen));
  check(row_reads > 100, $sformatf("stimulus: %0d row reads", row_reads));
  lc_finish("after the reads");
endtask

// HALT AT BOTH ENDS OF THE FREEZE
// The run halts on a BAD_TYPE message presented in cycle n within a message in every
// cycle: its entry is made in n + 1 and arrives in n + 2, and STATUS.HALTED rises in
// h = n + 2. The log is frozen from h + 2, so the entries made in n + 1 and n + 2 are
// written and the one made in n + 3 is the first frozen out. LOG_STATUS is read with A1
// in h - 1 to h + 3, one round each; it answers in A2, so FROZEN is first seen by the
// read with A1 in h + 1. The halt is then cleared by a write with A1 in A within
// another message in every cycle. The clear acts in A + 1, the last cycle of the halt L
// (busy keeps the halt through A + 1 as well), and the log is frozen to L + 1, so the
// entry made in L = A + 1 is the last frozen out and the one made in A + 2 is written.
// LOG_STATUS is read back to back before the write (A1 in A - 4, frozen) and after it
// (A1 in A + 2, answer in A + 3, no longer frozen), which is as close as the APB allows.
task automatic test_log_cycle_halt();
  longint offset;
  longint base;
  longint halting;
  longint rise;
  longint read_at;
  longint clear_at;
  int entry;
  int drops_before;
  lc_start(16'h1 << VIOL_BAD_TYPE);
  for (int round = 0; round < 5; round++) begin
    // the start of the freeze
    probe_align(offset);
    base = u_model.cycle + 40;
    halting = base + 20;
    rise = halting + 2;
    read_at = rise - 1 + round;
    drops_before = u_ref_log.frozen_out;
    lc_stream(base, 50, offset, halting);
    lc_chain(read_at, {lc_rd(LcRegLogStatus), lc_rd(RegLogDrops), lc_rd(LcRegLogStatus)});
    lc_model_expect(0, 32'h1 << LcFrozenBit, 32'((read_at + 1 >= rise + 2)) << LcFrozenBit,
                    $sformatf("LOG_STATUS.FROZEN %0d cycles after STATUS.HALTED rises", read_at - rise));
    lc_model_expect(2, 32'h1 << LcFrozenBit, 32'((lc_a1[2] + 1 >= rise + 2)) << LcFrozenBit,
                    $sformatf("LOG_STATUS.FROZEN %0d cycles after STATUS.HALTED rises", lc_a1[2] - rise));
    probe_until(base + 60, "end of the stream");
    lc_check_stream($sformatf("of halt round %0d", round));
    entry = lc_entry_made(halting + 1);
    check(entry >= 0 && u_ref_log.entries[entry].code == 4'(VIOL_BAD_TYPE), $sformatf(
          "stimulus: no halting entry in cycle %0d", halting + 1));
    check(u_model.halted, "model check: the BAD_TYPE message did not halt the run");
    for (longint at = halting; at <= halting + 4; at++) begin
      entry = lc_entry_made(at);
      check(entry >= 0 && u_ref_log.entries[entry].frozen == (at >= halting + 3), $sformatf(
            "model check: the entry made %0d cycles after the halting message is %0sfrozen out",
            at - halting, entry >= 0 && u_ref_log.entries[entry].frozen ? "" : "not "));
    end
    check(u_ref_log.frozen_out - drops_before == 50 - 22, $sformatf(
          "model check: %0d entries of the stream frozen out, expected %0d",
          u_ref_log.frozen_out - drops_before, 50 - 22));
    check_log_status($sformatf("in halt round %0d", round));
    check_first_violation($sformatf("in halt round %0d", round));
    check_ring($sformatf("in halt round %0d", round));

    // the end of the freeze, a message in every cycle around the halt clear
    probe_align(offset);
    base = u_model.cycle + 40;
    clear_at = base + 20;
    drops_before = u_ref_log.frozen_out;
    lc_stream(base, 40, offset);
    if (round % 2 == 0) begin
      lc_chain(clear_at - 4, {lc_rd(LcRegLogStatus), lc_wr(RegCmd, 32'h1 << CmdHaltClear),
                              lc_rd(LcRegLogStatus), lc_rd(RegLogDrops)});
      lc_model_expect(0, 32'h1 << LcFrozenBit, 32'h1 << LcFrozenBit, "LOG_STATUS.FROZEN in A - 4");
      lc_model_expect(2, 32'h1 << LcFrozenBit, 32'h0, "LOG_STATUS.FROZEN in A + 2");
    end else begin
      lc_chain(clear_at, {lc_wr(RegCmd, 32'h1 << CmdHaltClear), lc_rd(LcRegLogStatus),
                          lc_rd(LcRegLogStatus)});
      lc_model_expect(1, 32'h1 << LcFrozenBit, 32'h0, "LOG_STATUS.FROZEN in A + 2");
    end
    check(lc_a1[round % 2 == 0 ? 1 : 0] == clear_at, "stimulus: HALT_CLEAR not in its cycle");
    probe_until(base + 50, "end of the stream");
    lc_check_stream($sformatf("of halt clear round %0d", round));
    check(!u_model.halted, "model check: the halt was not cleared");
    for (longint at = clear_at - 1; at <= clear_at + 3; at++) begin
      entry = lc_entry_made(at);
      check(entry >= 0 && u_ref_log.entries[entry].frozen == (at <= clear_at + 1), $sformatf(
            "model check: the entry made in A + (%0d) of a halt clear is %0sfrozen out", at - clear_at,
            entry >= 0 && u_ref_log.entries[entry].frozen ? "" : "not "));
    end
    check(u_ref_log.frozen_out - drops_before == 21, $sformatf(
          "model check: %0d entries of the stream frozen out before the halt clear, expected 21",
          u_ref_log.frozen_out - drops_before));
    check_log_status($sformatf("after halt clear round %0d", round));
    check_ring($sformatf("after halt clear round %0d", round));
    counter_clear();
  end
  lc_finish("after the halts");
endtask

// COUNTER_CLEAR IN THE CYCLE OF AN ENTRY AND AROUND IT
// The clear of a write with A1 in cycle A is given in A + 1 and taken by the log in
// A + 2, together with the entry made in A + 1. So the entry made in A + 1 is neither
// counted nor kept as first violation, and the one made in A + 2 is; the registers
// show the clear from A + 3, which a read back to back after the write (A1 in A + 2,
// answer in A + 3) sees. Three parts, each repeated at several offsets:
// - a single violation made in A to A + 3, the older first violation read before the
//   write, and the first-violation registers read back to back after it and later;
// - while the run is halted, a message in every cycle frozen out around the clear, and
//   LOG_DROPS read before and back to back after the write;
// - with a message in every cycle and the write queue full, the one entry dropped by a
//   LOG_ROW_LO read with A1 in A - 4, A + 2 (the entry arriving with the clear) or A + 3,
//   and LOG_DROPS, LOG_STATUS.OVERFLOW and IRQ_STATUS.LOG_OVERFLOW read after it.
task automatic test_log_cycle_clear();
  longint offset;
  longint base;
  longint clear_at;
  longint drop_at;
  int entry;
  int count;
  int kept;
  lc_start(16'h1 << VIOL_BAD_TYPE);

  // first violation
  for (int made = 0; made < 4; made++) begin
    // an older violation is the first one before the clear
    counter_clear();
    repeat (10) @(posedge clk);
    probe_align(offset);
    lc_stream(u_model.cycle + 20, 1, offset);
    repeat (40) @(posedge clk);
    probe_align(offset);
    base = u_model.cycle + 40;
    clear_at = base + 10;
    lc_stream(clear_at + made - 1, 1, offset);
    lc_chain(clear_at - 4, {lc_rd(RegFvEvt), lc_wr(RegCmd, 32'h1 << CmdCounterClear), lc_rd(RegFvInfo),
                            lc_rd(RegFvInfo), lc_rd(RegFvEvt), lc_rd(RegFvInfo), lc_rd(RegFvStamp)});
    check(lc_expected[0] == 32'(lc_stream_evt - 24'd1) && lc_mask[0] == '1,
          "model check: FV_EVT in A - 4 of a counter clear is not the older violation");
    lc_model_expect(2, 32'h8000_0000, 32'h0,
                    $sformatf("FV_INFO.VALID in A + 2 with a violation made in A + %0d", made));
    lc_model_expect(3, 32'h8000_0000, 32'(made >= 2) << 31,
                    $sformatf("FV_INFO.VALID in A + 6 after a violation made in A + %0d", made));
    probe_until(clear_at + 30, "first violation");
    lc_check_stream($sformatf("of first violation round %0d", made));
    kept = made >= 2;
    check(u_ref_log.first_valid == kept && (!kept || u_ref_log.first.evt == lc_stream_evt), $sformatf(
          "model check: the violation made in A + %0d is %0skept as first violation", made,
          u_ref_log.first_valid ? "" : "not "));
    check_first_violation($sformatf("after a violation made in A + %0d of a counter clear", made));
  end
  // a message in every cycle across the clear: the one made in A + 2 is kept
  probe_align(offset);
  base = u_model.cycle + 40;
  clear_at = base + 10;
  lc_stream(base, 20, offset);
  lc_chain(clear_at, {lc_wr(RegCmd, 32'h1 << CmdCounterClear), lc_rd(RegFvEvt), lc_rd(RegFvEvt),
                      lc_rd(RegLogDrops), lc_rd(RegFvEvt)});
  probe_until(base + 30, "first violation");
  lc_check_stream("of the first violation across a clear");
  entry = lc_entry_made(clear_at + 2);
  check(u_ref_log.first_valid && u_ref_log.first_index == entry, $sformatf(
        "model check: the first violation after a clear in a stream is not the entry made in A + 2"));
  check_first_violation("after a clear within a stream");

  // violations and entries without violation in every cycle around the clear; the
  // first violation made from A + 2 on is kept, with its orbit, class mask and cluster
  for (int round = 0; round < 12; round++) begin
    string pattern;
    case (round)
      0: pattern = "--VNV";
      1: pattern = "---NV";
      2: pattern = "-VVN-";
      3: pattern = "N-VN-V";
      4: pattern = "VN--NV";
      5: pattern = "--VV-V";
      default: begin
        // at most two L0s, so that none is refused or met by busy
        int taken;
        pattern = "";
        taken = 0;
        repeat (8) begin
          if (taken < 2 && random_range(0, 2) == 0) begin
            pattern = {pattern, "N"};
            taken++;
          end else begin
            pattern = {pattern, random_range(0, 3) == 0 ? "-" : "V"};
          end
        end
      end
    endcase
    probe_align(offset);
    base = u_model.cycle + 40;
    clear_at = base + 10;
    // the pattern starts with the entry made in A - 1
    lc_pattern(clear_at - 1, pattern, offset, clear_at + 2);
    lc_chain(clear_at - 4, {lc_rd(RegFvInfo), lc_wr(RegCmd, 32'h1 << CmdCounterClear),
                            lc_rd(RegFvInfo), lc_rd(RegFvOrbit), lc_rd(RegFvClass),
                            lc_rd(RegFvInfo), lc_rd(RegFvEvt), lc_rd(RegFvClass + 16'h4),
                            lc_rd(RegFvBc), lc_rd(RegFvStamp)});
    probe_until(clear_at + 60, "pattern");
    check(lc_pattern_first < 0 ? !u_ref_log.first_valid :
          u_ref_log.first_valid && longint'(u_ref_log.first.evt) == lc_pattern_first, $sformatf(
          "model check: pattern %s from A - 1: the model keeps evt %06h as first violation (valid %b), the specification %06h",
          pattern, u_ref_log.first.evt, u_ref_log.first_valid, lc_pattern_first));
    check_first_violation($sformatf("after pattern %s from A - 1 of a counter clear", pattern));
  end

  // frozen-out entries around the clear
  probe_align(offset);
  lc_stream(u_model.cycle + 20, 1, offset, u_model.cycle + 20);
  repeat (40) @(posedge clk);
  check(u_model.halted, "model check: the BAD_TYPE message did not halt the run");
  for (int round = 0; round < 2; round++) begin
    probe_align(offset);
    base = u_model.cycle + 40;
    clear_at = base + 15;
    lc_stream(base, 30, offset);
    if (round == 0)
      lc_chain(clear_at - 4, {lc_rd(RegLogDrops), lc_wr(RegCmd, 32'h1 << CmdCounterClear),
                              lc_rd(RegLogDrops), lc_rd(RegLogDrops), lc_rd(LcRegLogStatus)});
    else
      lc_chain(clear_at, {lc_wr(RegCmd, 32'h1 << CmdCounterClear), lc_rd(RegLogDrops),
                          lc_rd(RegLogDrops), lc_rd(RegLogDrops)});
    probe_until(base + 40, "frozen-out stream");
    lc_check_stream($sformatf("of frozen-out round %0d", round));
    // counted: the entries made from A + 2 to the end of the stream
    count = int'(base + 30 - (clear_at + 2) + 1);
    check(u_ref_log.drops == count, $sformatf(
          "model check: LOG_DROPS %0d after a clear within frozen-out entries, expected %0d",
          u_ref_log.drops, count));
    check_log_status($sformatf("after a clear within frozen-out entries, round %0d", round));
    check_first_violation($sformatf("after a clear within frozen-out entries, round %0d", round));
  end
  request_write(RegCmd, 32'h1 << CmdHaltClear, 0, "HALT_CLEAR");
  repeat (10) @(posedge clk);

  // entries dropped with the queue full around the clear
  for (int round = 0; round < 3; round++) begin
    apb_write(RegIrqStatus, 32'h1 << IrqBitLogOverflow);
    counter_clear();
    repeat (10) @(posedge clk);
    probe_align(offset);
    base = u_model.cycle + 40;
    lc_stream(base, 60, offset);
    case (round)
      0: begin
        // the third row read drops in A - 4
        lc_chain(base + 10, {lc_row(0), lc_row(1), lc_row(2), lc_wr(RegCmd, 32'h1 << CmdCounterClear),
                             lc_rd(RegIrqStatus), lc_rd(LcRegLogStatus), lc_rd(RegLogDrops)});
        drop_at = lc_a1[2];
        clear_at = lc_a1[3];
      end
      1: begin
        // the third row read, back to back after the write, drops in A + 2
        lc_chain(base + 10, {lc_row(0), lc_row(1), lc_wr(RegCmd, 32'h1 << CmdCounterClear),
                             lc_row(2), lc_rd(RegIrqStatus), lc_rd(LcRegLogStatus),
                             lc_rd(RegLogDrops)});
        drop_at = lc_a1[3];
        clear_at = lc_a1[2];
      end
      default: begin
        // the third row read drops in A + 3
        lc_chain(base + 10, {lc_row(0), lc_row(1), lc_wr(RegCmd, 32'h1 << CmdCounterClear)});
        clear_at = lc_a1[2];
        lc_chain(clear_at + 3, {lc_row(2), lc_rd(RegIrqStatus), lc_rd(LcRegLogStatus),
                                lc_rd(RegLogDrops)});
        drop_at = lc_a1[0];
      end
    endcase
    check(drop_at - clear_at == (round == 0 ? -4 : round == 1 ? 2 : 3), $sformatf(
          "stimulus: drop %0d cycles after the clear", drop_at - clear_at));
    probe_until(base + 70, "overflow stream");
    lc_check_stream($sformatf("of overflow round %0d", round));
    check(u_ref_log.overflow_irq, "model check: no IRQ_STATUS.LOG_OVERFLOW after a drop");
    check(u_ref_log.drops == (round == 2) && u_ref_log.overflow == (round == 2), $sformatf(
          "model check: LOG_DROPS %0d and OVERFLOW %b after a drop %0d cycles after a counter clear",
          u_ref_log.drops, u_ref_log.overflow, drop_at - clear_at));
    check_log_status($sformatf("after a drop %0d cycles after a counter clear", drop_at - clear_at));
    check_ring($sformatf("after a drop %0d cycles after a counter clear", drop_at - clear_at));
  end
  lc_finish("after the counter clears");
endtask

// LOG_STATUS AND IRQ_STATUS AS EARLY AS THE APB ALLOWS AFTER AN OVERFLOW
// With a message in every cycle, two LOG_ROW_LO reads fill the write queue and a
// third one drops an entry in its A1. The next transfer back to back has its A1 four
// cycles later, the earliest an APB read can see the drop; LOG_STATUS (WRITE_PTR and
// OVERFLOW) and IRQ_STATUS are read there in turn, with IRQ_STATUS read just before
// the drop as well, and a W1C of LOG_OVERFLOW back to back after a drop.
task automatic test_log_cycle_overflow();
  longint offset;
  longint base;
  lc_start(16'h0);
  for (int round = 0; round < 6; round++) begin
    apb_write(RegIrqStatus, 32'h1 << IrqBitLogOverflow);
    counter_clear();
    repeat (round % 3) @(posedge clk);
    probe_align(offset);
    base = u_model.cycle + 40;
    lc_stream(base, 60, offset);
    case (round % 3)
      0: begin
        lc_chain(base + 5 + round, {lc_row(3), lc_row(4), lc_rd(RegIrqStatus), lc_row(5),
                                    lc_rd(RegIrqStatus), lc_rd(LcRegLogStatus), lc_rd(RegLogDrops)});
        lc_model_expect(2, 32'h40, 32'h0, "IRQ_STATUS.LOG_OVERFLOW before the drop");
        lc_model_expect(4, 32'h40, 32'h40, "IRQ_STATUS.LOG_OVERFLOW in the earliest read after the drop");
        lc_model_expect(5, 32'h1 << LcOverflowBit, 32'h1 << LcOverflowBit, "LOG_STATUS.OVERFLOW after the drop");
      end
      1: begin
        lc_chain(base + 5 + round, {lc_row(3), lc_row(4), lc_row(5), lc_rd(LcRegLogStatus),
                                    lc_rd(RegIrqStatus), lc_rd(RegLogDrops), lc_rd(LcRegLogStatus)});
        lc_model_expect(3, 32'h1 << LcOverflowBit, 32'h1 << LcOverflowBit,
                        "LOG_STATUS.OVERFLOW in the earliest read after the drop");
        lc_model_expect(4, 32'h40, 32'h40, "IRQ_STATUS.LOG_OVERFLOW after the drop");
        lc_model_expect(5, '1, 32'h1, "LOG_DROPS after one drop");
      end
      default: begin
        lc_chain(base + 5 + round, {lc_row(3), lc_row(4), lc_row(5),
                                    lc_wr(RegIrqStatus, 32'h1 << IrqBitLogOverflow),
                                    lc_rd(RegIrqStatus), lc_row(6), lc_rd(RegIrqStatus),
                                    lc_rd(LcRegLogStatus), lc_rd(RegLogDrops)});
        lc_model_expect(4, 32'h40, 32'h0, "IRQ_STATUS.LOG_OVERFLOW after its W1C");
        lc_model_expect(6, 32'h40, 32'h40, "IRQ_STATUS.LOG_OVERFLOW after a second drop");
        lc_model_expect(8, '1, 32'h2, "LOG_DROPS after two drops");
      end
    endcase
    probe_until(base + 70, "overflow stream");
    lc_check_stream($sformatf("of overflow round %0d", round));
    check_log_status($sformatf("after overflow round %0d", round));
    check_ring($sformatf("after overflow round %0d", round));
  end
  lc_finish("after the overflows");
endtask

// DISPATCH
function automatic bit log_cycle_test(string name);
  return name inside {"top_log_cycle_reads", "top_log_cycle_halt", "top_log_cycle_clear",
                      "top_log_cycle_overflow"};
endfunction

initial begin
  while (!test_started) @(test_start);
  case (test_name)
    "top_log_cycle_reads": test_log_cycle_reads();
    "top_log_cycle_halt": test_log_cycle_halt();
    "top_log_cycle_clear": test_log_cycle_clear();
    "top_log_cycle_overflow": test_log_cycle_overflow();
    default: ;
  endcase
  if (log_cycle_test(test_name)) finish_test();
end
