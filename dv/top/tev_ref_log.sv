`timescale 1ns / 1ps

// Reference model of the trigger-message log: entries, write queue, ring, drops and
// the first violation. The main model reports every processed message and every
// violation in the cycle in which the design makes its entry. The log takes each entry
// in the cycle after it is made, together with the STATUS.HALTED and the counter clear
// of the cycle in which it was made, so the freeze of an entry is judged from the halt
// around its own cycle and a counter clear reaches the log one cycle after the main
// model's. The LOG_ROW_LO reads that take the ring RAM are taken from the APB bus in
// their first access cycle, which is not delayed. Every transfer is recorded with the
// value that the model holds for it in its first access cycle A1, and with exact_reads
// set a read of the log window or of IRQ_STATUS.LOG_OVERFLOW is checked against it.
module tev_ref_log
  import tev_pkg::*;
  import tev_tb_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input apb_req_t apb_req,
    input apb_rsp_t apb_rsp
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned Rows = 256;
  localparam int Slots = 8;
  localparam int WaitEntriesLast = 7;  // other timeout entries while one waits
  localparam logic [15:0] RowBase = 16'h2000;
  localparam logic [15:0] RowEnd = 16'h2800;

  typedef struct {
    logic [3:0]  code;
    logic [2:0]  kind;
    evt_cnt_t    evt;
    bc_cnt_t     bc;
    orbit_cnt_t  orbit;
    class_mask_t classes;
    cluster_t    cluster;
    longint      cycle;        // model cycle of the message or report
    longint      run_cycles;   // cycles with RUN_EN since the last reset or run clear
    longint      ready_cycle;  // a timeout report waits until this model cycle
    bit          frozen;       // arrives while the log is frozen
    int          id;           // model event of a timeout report
    int          slot;         // the model's slot of its event, -1 for a message
    logic [7:0]  slots;        // every slot its event may hold
    bit          order_sure;   // the rotation gives this timeout whatever the slots in doubt
  } entry_t;

  // ENTRIES
  entry_t entries[$];  // every entry made since reset, in arrival order
  int written[$];  // indices of entries written to the ring, in ring order
  int dropped_full;  // dropped with the queue full
  int frozen_out;
  int drops;  // LOG_DROPS since the last clear
  bit overflow;
  bit overflow_irq;  // IRQ_STATUS.LOG_OVERFLOW, until a W1C of bit 6

  // FIRST VIOLATION
  bit first_valid;
  entry_t first;
  int first_index;  // its entry

  // ROTATION OF THE TIMEOUT ENTRIES
  // The entry goes to the first waiting slot above the slot of the last timeout entry.
  // Where the slots of the events or of the last entry are in doubt, more than one
  // waiting timeout may be the one entered. The order is then open: from that entry on,
  // the design may have entered any timeout that was ready, until none of the timeouts
  // ready at an open entry waits any longer, and its choice is followed once a log row
  // or the first violation shows it.
  int rotation_pointer;  // slot of the last timeout entry, 7 after a reset or run clear
  logic [7:0] rotation_slots;  // every slot it may be
  bit open_order;
  int open_members[$];  // timeouts ready at an open entry
  logic [7:0] open_slots;  // every slot they may hold
  int unsure_entries;  // timeout entries whose order the slots leave open
  int timeout_entries;
  int rotation_entries;  // timeout entries made while another timeout waited

  // TIMEOUTS ENTERED WHILE OTHERS WAITED
  // Only entries whose order is open, for the spread of the busy bounds.
  typedef struct {
    int id;
    logic [3:0] code;
    longint cycle;
    longint ready;
    int slot;  // 1 if the entry freed the slot
  } entered_t;
  entered_t entered[$];
  int follows;  // timeouts the design entered in another order than the model
  int follows_halting;  // of those, pairs that differ in HALT_MASK
  int first_follows;  // first violations taken from a later timeout entry

  // HALT BY TIMEOUT ENTRIES
  longint halt_fall;  // last cycle in which the model's halt was cleared
  bit halt_by_timeout;  // the halt began with a timeout entry and no halting message followed
  entered_t halt_entries[$];  // timeout entries since the halt began

  // RING HISTORY
  // Every cycle of the last HistoryCycles with the ring state before it, the model's
  // halt after it and the busy bounds of the cycle. A halt that the design starts in
  // another cycle is replayed from here.
  localparam int unsigned HistoryCycles = 65536;
  typedef struct {
    longint       cycle;
    bit           read;
    int           arriving;
    bit           halted;
    int           written_before;
    int           queue_size;
    int           queue_head;
    int           queue_tail;
    int           frozen_out_before;
    int           dropped_full_before;
    int           drops_before;
    int           clears;
    int           main_clears;
    bit           busy;
    busy_causes_t causes_low;
    busy_causes_t causes_high;
  } ring_step_t;
  ring_step_t history[$];
  int clears;  // counter clears at the log since reset
  int main_clears;  // counter clears of the main model, one cycle ahead of the log's

  // ERRORS FOUND WHILE FOLLOWING THE DESIGN
  int errors;
  string first_error;
  realtime first_error_time;

  function automatic void error(string message);
    if (errors == 0) begin
      first_error = message;
      first_error_time = $realtime;
    end
    errors++;
    $display("ERROR cycle %0d: %s", tb_top.cycle, message);
  endfunction

  // MESSAGE IN PROGRESS
  bit message_open;
  longint run_count;
  entry_t message_entry;
  entry_t timeouts[$];

  // WRITE QUEUE AND FREEZE
  int queue[$];
  // STATUS.HALTED of the cycle after each of the last three cycles of the model; between
  // two cycles of the model, STATUS.HALTED of the present cycle, the one before and the
  // one before that. It is the halt cause of the model's cycle: the halt held at its
  // start or a halting entry made in it, so that a halt clear with its access phase in
  // A leaves STATUS.HALTED high through A + 1, as busy. The log is frozen in a cycle
  // if STATUS.HALTED was high in the two cycles before it.
  bit halted_before[3];
  bit model_halted_before;  // the model's halt after the cycle before
  int arriving_next;  // entry made in this cycle, which arrives at the log in the next
  bit clear_pending;  // a counter clear given in this cycle, which the log takes in the next
  int reads;  // LOG_ROW_LO reads that took the RAM
  bit access_seen;
  bit overflow_now;  // the drop of the cycle before sets IRQ_STATUS now, over a W1C
  bit overflow_pending;  // a drop in this cycle, which sets IRQ_STATUS in the next

  // WINDOW TIMING
  int window_waits[$];
  int window_wait;
  bit window_active;

  function automatic bit row_read_start();
    return apb_req.psel && apb_req.penable && !apb_req.pwrite && !access_seen &&
        apb_req.paddr >= RowBase && apb_req.paddr < RowEnd && apb_req.paddr[2:0] == 3'b000;
  endfunction

  // TRANSFERS AGAINST THE MODEL, CYCLE BY CYCLE
  // Every APB transfer is recorded in its first access cycle A1 with the value that the
  // model gives a read of the log window or of IRQ_STATUS there. The log takes a window
  // access in A1 and answers in A2: a LOG_ROW_LO read gets the row as the RAM holds it
  // before A1 (it sees every entry written before its cycle), and a read of LOG_STATUS,
  // LOG_DROPS or the first-violation registers gets what the log holds in A2, so it
  // sees the change of an entry or a clear at the log in A1 (seen from the cycle after
  // it). That is what makes a read back to back after a CMD.COUNTER_CLEAR write, with
  // its A1 in the cycle of the clear at the log, see LOG_DROPS cleared, as Register
  // access says of every counter. IRQ_STATUS is a register of the register file and
  // reads the value held in A1. With exact_reads set, PRDATA at PREADY is compared with
  // the value under its mask.
  localparam int unsigned TransfersKept = 256;
  typedef struct {
    longint      a1;
    bit          write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [31:0] expected;
    logic [31:0] mask;      // bits the model predicts, zero for a transfer it does not check
    logic [31:0] prdata;
    bit          done;
  } transfer_t;
  transfer_t transfers[$];
  int transfer_count;  // transfers recorded since the start
  bit exact_reads;
  int exact_checked;  // reads compared under a non-zero mask
  int exact_errors;
  logic [31:0] latched_high;  // bits 63:32 of the row of the last LOG_ROW_LO read
  bit latched_known;

  function automatic logic [31:0] first_word(logic [15:0] addr, output logic [31:0] mask);
    logic [63:0] row;
    mask = first_valid ? '1 : '0;
    if (!first_valid) begin
      // the registers are empty, and VALID reads zero
      mask = addr == 16'h2810 ? 32'h8000_0000 : '0;
      return '0;
    end
    case (addr)
      16'h2810: return {1'b1, 19'h0, first.cluster, 1'b0, first.kind, first.code};
      16'h2814: return 32'(first.evt);
      16'h2818: return 32'(first.bc);
      16'h281C: return first.orbit;
      16'h2820, 16'h2824, 16'h2828, 16'h282C:
      return 32'(first.classes >> (32 * ((addr - 16'h2820) / 4)));
      16'h2830: return 32'(21'(first.run_cycles));
      default: begin
        mask = '0;
        return '0;
      end
    endcase
  endfunction

  // The value of a read of LOG_STATUS, LOG_DROPS or the first-violation registers, after
  // the log's cycle
  function automatic bit held_late(logic [15:0] addr);
    return addr == 16'h2800 || addr == 16'h2804 || addr >= 16'h2810 && addr <= 16'h2830;
  endfunction

  function automatic transfer_t predicted(transfer_t transfer);
    int row;
    int index;
    logic [63:0] bits;
    transfer.expected = '0;
    transfer.mask = '0;
    if (transfer.write || transfer.addr[1:0] != 2'b00) return transfer;
    if (transfer.addr == RegIrqStatus) begin
      transfer.expected = 32'(overflow_irq) << 6;
      transfer.mask = 32'h40;
    end else if (transfer.addr >= RowBase && transfer.addr < RowEnd) begin
      row = int'(transfer.addr - RowBase) / 8;
      if (!transfer.addr[2]) begin
        index = entry_at_row(row);
        latched_known = index >= 0;
        if (index >= 0) begin
          bits = row_bits(entries[index], 21'(entries[index].run_cycles));
          transfer.expected = bits[31:0];
          transfer.mask = '1;
          latched_high = bits[63:32];
        end
      end else begin
        transfer.expected = latched_high;
        transfer.mask = latched_known ? '1 : '0;
      end
    end else if (transfer.addr == 16'h2800) begin
      // FROZEN as the log holds it in A2, from STATUS.HALTED of A1 and the cycle before
      transfer.expected = log_status();
      transfer.mask = '1;
    end else if (transfer.addr == 16'h2804) begin
      transfer.expected = 32'(drops);
      transfer.mask = '1;
    end else if (transfer.addr >= 16'h2810 && transfer.addr <= 16'h2830) begin
      transfer.expected = first_word(transfer.addr, transfer.mask);
    end
    return transfer;
  endfunction

  task automatic transfer_begin();
    transfer_t transfer;
    if (!(apb_req.psel && apb_req.penable && !access_seen)) return;
    transfer.a1 = tb_top.u_model.cycle;
    transfer.write = apb_req.pwrite;
    transfer.addr = apb_req.paddr;
    transfer.wdata = apb_req.pwdata;
    transfer.prdata = '0;
    transfer.expected = '0;
    transfer.mask = '0;
    transfer.done = 0;
    if (!held_late(transfer.addr)) transfer = predicted(transfer);
    transfers.push_back(transfer);
    transfer_count++;
    if (transfers.size() > TransfersKept) void'(transfers.pop_front());
  endtask

  // After the log's cycle: the read of a log register whose A1 is this cycle
  task automatic transfer_settle();
    int last;
    last = transfers.size() - 1;
    if (last < 0 || transfers[last].a1 != tb_top.u_model.cycle || transfers[last].done) return;
    if (held_late(transfers[last].addr)) transfers[last] = predicted(transfers[last]);
  endtask

  task automatic transfer_end();
    int last;
    if (!(apb_req.psel && apb_req.penable && apb_rsp.pready) || transfers.size() == 0) return;
    last = transfers.size() - 1;
    if (transfers[last].done) return;
    transfers[last].done   = 1;
    transfers[last].prdata = apb_rsp.prdata;
    if (transfers[last].write || transfers[last].mask == 0 || apb_rsp.pslverr) return;
    exact_checked++;
    if (exact_reads &&
        (apb_rsp.prdata & transfers[last].mask) !== (transfers[last].expected & transfers[last].mask)) begin
      exact_errors++;
      error($sformatf(
            "read of %04h with A1 in model cycle %0d: %08h, the model holds %08h under mask %08h",
            transfers[last].addr,
            transfers[last].a1,
            apb_rsp.prdata,
            transfers[last].expected,
            transfers[last].mask
            ));
    end
  endtask

  // The last transfer recorded, and whether it matched the model
  function automatic transfer_t last_transfer();
    return transfers[transfers.size()-1];
  endfunction

  // MODEL HOOKS
  task automatic message_begin(trig_msg_t message);
    message_open = 1;
    message_entry = '{
        code: 4'h0,
        kind: message.kind,
        evt: message.evt,
        bc: message.bc,
        orbit: message.orbit,
        classes: message.classes,
        cluster: message.cluster,
        cycle: tb_top.u_model.cycle,
        run_cycles: run_count,
        ready_cycle: tb_top.u_model.cycle,
        frozen: tb_top.u_model.halted,
        id: -1,
        slot: -1,
        slots: '0,
        order_sure: 1
    };
  endtask

  task automatic report(viol_code_e code, evt_cnt_t evt);
    if (message_open && message_entry.code == 4'h0) message_entry.code = code;
  endtask

  // A timeout found in cycle n waits from n + 2
  task automatic report_timeout(viol_code_e code, int id, evt_cnt_t evt, bc_cnt_t bc, longint ready,
                                int slot, logic [7:0] slots);
    timeouts.push_back('{code: code, kind: 3'd0, evt: evt, bc: bc, orbit: '0, classes: '0,
                       cluster: '0, cycle: tb_top.u_model.cycle, run_cycles: run_count,
                       ready_cycle: ready, frozen: tb_top.u_model.halted, id: id, slot: slot,
                       slots: slots, order_sure: 1});
  endtask

  // Called in cycle A + 6 of a run clear, before its entry
  task automatic run_clear_done();
    run_count = 0;
  endtask

  task automatic rotation_restart();
    rotation_pointer = Slots - 1;
    rotation_slots   = 8'h80;
  endtask

  // 0 for the slot above the pointer, up to 7 for the pointer's own slot
  function automatic int rotation_distance(int pointer, int slot);
    return (slot - pointer - 1 + 2 * Slots) % Slots;
  endfunction

  // Whether ready timeout candidate can be the one entered: for some slot of the last
  // entry and some slot of its event, no other ready timeout surely comes first
  function automatic bit may_come_first(int candidate, int ready);
    bit first;
    bit ahead;
    for (int pointer = 0; pointer < Slots; pointer++) begin
      if (!rotation_slots[pointer]) continue;
      for (int slot = 0; slot < Slots; slot++) begin
        if (!timeouts[candidate].slots[slot]) continue;
        first = 1;
        for (int other = 0; other < ready && first; other++) begin
          if (other == candidate) continue;
          ahead = 1;
          for (int held = 0; held < Slots; held++) begin
            if (timeouts[other].slots[held] && rotation_distance(
                    pointer, held
                ) >= rotation_distance(
                    pointer, slot
                ))
              ahead = 0;
          end
          if (ahead) first = 0;
        end
        if (first) return 1;
      end
    end
    return 0;
  endfunction

  function automatic int ready_count();
    int ready;
    ready = 0;
    while (ready < timeouts.size() && timeouts[ready].ready_cycle <= tb_top.u_model.cycle) ready++;
    return ready;
  endfunction

  // The ready timeout that the rotation enters with the model's slots, and every one it
  // can enter with the slots in doubt
  task automatic rotation_choice(output int chosen, output int choices[$]);
    int ready;
    int best;
    ready  = ready_count();
    chosen = 0;
    best   = Slots;
    for (int index = 0; index < ready; index++) begin
      if (rotation_distance(rotation_pointer, timeouts[index].slot) < best) begin
        best   = rotation_distance(rotation_pointer, timeouts[index].slot);
        chosen = index;
      end
    end
    choices = {chosen};
    for (int index = 0; index < ready; index++) begin
      if (index != chosen && may_come_first(index, ready)) choices.push_back(index);
    end
  endtask

  // The order is known again once no timeout that was ready at an open entry waits,
  // because both orders have then entered the same timeouts. The slot of the last entry
  // stays in doubt until a sure entry.
  task automatic open_close();
    bit waiting;
    waiting = 0;
    foreach (open_members[index]) begin
      foreach (timeouts[other]) if (timeouts[other].id == open_members[index]) waiting = 1;
    end
    if (!waiting) begin
      open_order = 0;
      open_members.delete();
      open_slots = '0;
    end
    tb_top.u_model.order_open_slots = open_slots;
  endtask

  // Entry of the timeout whose wait was longest in timeout entries, and how many
  // timeout entries were made while it waited
  task automatic longest_wait(output int longest, output int others);
    int count;
    longest = -1;
    others  = 0;
    foreach (entries[index]) begin
      if (entries[index].kind != 3'd0 || entries[index].id < 0) continue;
      count = 0;
      for (int other = index - 1; other >= 0; other--) begin
        if (entries[other].cycle < entries[index].ready_cycle) break;
        if (entries[other].kind == 3'd0 && entries[other].id >= 0) count++;
      end
      if (longest < 0 || count > others) begin
        longest = index;
        others  = count;
      end
    end
  endtask

  // The counter clear as the main model gives it, at the end of the cycle in which the
  // counters clear. The log takes it at the end of the next cycle.
  task automatic clear();
    clear_pending = 1;
    main_clears++;
  endtask

  task automatic clear_now();
    drops = 0;
    overflow = 0;
    first_valid = 0;
    clears++;
  endtask

  // STATUS.HALTED in the cycle after this one of the model
  function automatic bit halted_next();
    return tb_top.u_model.held_now.halted || tb_top.u_model.halt_now;
  endfunction

  // Whether the log is frozen in the present cycle, between two cycles of the model or
  // at the start of cycle_end
  function automatic bit frozen_now();
    return halted_before[1] && halted_before[2];
  endfunction

  function automatic bit halting(logic [3:0] code);
    return code != 4'h0 && tb_top.u_model.halt_mask[code];
  endfunction

  // One entry a cycle: the message, else the timeout that the rotation gives. The log
  // takes the entry made in the cycle before.
  task automatic cycle_end();
    entry_t entry;
    bit     made;
    bit     read;
    int     chosen;
    int     choices  [$];
    int     ready;
    bit     member;
    int     arriving;
    // a transfer whose first access cycle is this one sees the log as it is held in
    // this cycle
    transfer_begin();
    made = 0;
    if (message_open) begin
      entry = message_entry;
      made  = 1;
    end else if (timeouts.size() > 0 && timeouts[0].ready_cycle <= tb_top.u_model.cycle) begin
      rotation_choice(chosen, choices);
      ready = ready_count();
      timeout_entries++;
      if (ready > 1) rotation_entries++;
      if (choices.size() > 1) open_order = 1;
      if (open_order) begin
        for (int index = 0; index < ready; index++) begin
          member = 0;
          foreach (open_members[other]) if (open_members[other] == timeouts[index].id) member = 1;
          if (!member) open_members.push_back(timeouts[index].id);
          open_slots |= timeouts[index].slots;
        end
      end
      entry = timeouts[chosen];
      timeouts.delete(chosen);
      entry.cycle = tb_top.u_model.cycle;
      entry.run_cycles = run_count;
      entry.order_sure = !open_order;
      made = 1;
      rotation_pointer = entry.slot;
      rotation_slots = open_order ? open_slots : entry.slots;
      if (open_order) begin
        unsure_entries++;
        entered.push_back('{id: entry.id, code: entry.code, cycle: entry.cycle,
                          ready: entry.ready_cycle, slot: slot_of_timeout(entry.id, entry.code)});
        open_close();
      end
      tb_top.u_model.timeout_entered(viol_code_e'(entry.code), entry.id, entry.evt);
    end
    message_open = 0;
    // CTRL.RUN_EN as the register holds it in this cycle
    if (tb_top.u_model.held_now.run_en) run_count++;
    if (made) begin
      // it arrives in the next cycle, which is frozen if STATUS.HALTED was high in this
      // cycle and the one before
      entry.frozen = halted_before[1] && halted_before[0];
      entries.push_back(entry);
    end
    track_halt(made, entry);
    halted_before[2] = halted_before[1];
    halted_before[1] = halted_before[0];
    halted_before[0] = halted_next();
    model_halted_before = tb_top.u_model.halted;

    // the entry made in the cycle before arrives
    arriving = arriving_next;
    arriving_next = made ? entries.size() - 1 : -1;
    if (arriving >= 0 && entries[arriving].code != 4'h0 && !first_valid) begin
      first_valid = 1;
      first = entries[arriving];
      first_index = arriving;
    end
    read = row_read_start();
    if (read) reads++;
    overflow_now = overflow_pending;
    overflow_pending = 0;
    note_step(read, arriving);
    ring_cycle(read, arriving);
    if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready &&
        apb_req.paddr == RegIrqStatus && apb_req.pwdata[6] && !overflow_now)
      overflow_irq = 0;
    if (overflow_now) overflow_irq = 1;
    // the counter clear given in the cycle before, after the entry that arrives with it
    if (clear_pending) begin
      clear_now();
      clear_pending = 0;
    end
    transfer_settle();
    transfer_end();
    access_seen = apb_req.psel && apb_req.penable && !apb_rsp.pready;
  endtask

  // The halt of the model and the timeout entries that could be put off behind it
  task automatic track_halt(bit made, entry_t entry);
    if (!tb_top.u_model.halted) begin
      if (model_halted_before) halt_fall = tb_top.u_model.cycle;
      halt_by_timeout = 0;
      halt_entries.delete();
      return;
    end
    if (!model_halted_before) begin
      halt_by_timeout = made && entry.kind == 3'd0 && entry.id >= 0 && !entry.order_sure;
      halt_entries.delete();
    end else if (made && entry.id < 0 && halting(entry.code)) begin
      halt_by_timeout = 0;
    end
    if (made && entry.id >= 0)
      halt_entries.push_back('{id: entry.id, code: entry.code, cycle: entry.cycle,
                             ready: entry.ready_cycle, slot: 0});
  endtask

  task automatic note_step(bit read, int arriving);
    ring_step_t step;
    step.cycle = tb_top.u_model.cycle;
    step.read = read;
    step.arriving = arriving;
    step.halted = halted_next();
    step.written_before = written.size();
    step.queue_size = queue.size();
    step.queue_head = queue.size() > 0 ? queue[0] : -1;
    step.queue_tail = queue.size() > 1 ? queue[1] : -1;
    step.frozen_out_before = frozen_out;
    step.dropped_full_before = dropped_full;
    step.drops_before = drops;
    step.clears = clears;
    step.main_clears = main_clears;
    step.busy = tb_top.u_model.busy;
    step.causes_low = tb_top.u_model.causes_low;
    step.causes_high = tb_top.u_model.causes_high;
    history.push_back(step);
    if (history.size() > HistoryCycles) void'(history.pop_front());
  endtask

  // RING WRITES, ONE CYCLE OF THE LOG
  function automatic void ring_cycle(bit read, int arriving);
    if (arriving >= 0 && entries[arriving].frozen) begin
      frozen_out++;
      drops++;
      arriving = -1;
    end
    if (!read) begin
      if (queue.size() > 0) begin
        written.push_back(queue.pop_front());
        if (arriving >= 0) queue.push_back(arriving);
      end else if (arriving >= 0) begin
        written.push_back(arriving);
      end
    end else if (arriving >= 0) begin
      if (queue.size() < QueueDepth) begin
        queue.push_back(arriving);
      end else begin
        dropped_full++;
        drops++;
        overflow = 1;
        overflow_pending = 1;
      end
    end
  endfunction

  // ORDER OF TIMEOUTS THAT WAIT TOGETHER
  // Where the rotation leaves the order open, the design may enter any of the timeouts
  // that the slots in doubt allow. An entry frees the slot of its event if nothing else
  // holds it. The claim of an L1 timeout does not depend on the entry.
  function automatic int slot_of_timeout(int id, logic [3:0] code);
    return code == 4'(VIOL_L1_TIMEOUT) || !tb_top.u_model.events.exists(id) ? 1 : 0;
  endfunction

  function automatic int sum_of_most(int values[$], int count, bit largest);
    int total;
    values.sort();
    if (largest) values.reverse();
    total = 0;
    for (int index = 0; index < count && index < values.size(); index++) total += values[index];
    return total;
  endfunction

  // How far the free slots after this cycle can be above or below the model's, with
  // any timeout that waits now entered in place of one entered since it became ready
  task automatic order_spread(output int slots_up, output int slots_down);
    int slots[$];
    int slots_model;
    int count;
    slots_up   = 0;
    slots_down = 0;
    if (timeouts.size() == 0 || timeouts[0].ready_cycle > tb_top.u_model.cycle) begin
      entered.delete();
      return;
    end
    while (entered.size() > 0 && entered[0].cycle < timeouts[0].ready_cycle)
      void'(entered.pop_front());
    count = entered.size();
    if (count == 0) return;
    slots_model = 0;
    foreach (entered[index]) begin
      slots.push_back(entered[index].slot);
      slots_model += entered[index].slot;
    end
    foreach (timeouts[index]) begin
      if (timeouts[index].ready_cycle > tb_top.u_model.cycle) break;
      slots.push_back(slot_of_timeout(timeouts[index].id, timeouts[index].code));
    end
    slots_up   = sum_of_most(slots, count, 1) - slots_model;
    slots_down = slots_model - sum_of_most(slots, count, 0);
  endtask

  // Whether the design can be halted after this cycle where the model is not, or still
  // run where the model is halted, with the timeouts that wait now entered in place of
  // those the model entered since they became ready
  task automatic halt_spread(output bit may_halt, output bit may_run);
    longint now_cycle;
    longint ready[$];
    now_cycle = tb_top.u_model.cycle;
    may_halt  = 0;
    may_run   = 0;
    if (!tb_top.u_model.halted) begin
      foreach (timeouts[index]) begin
        if (timeouts[index].ready_cycle > now_cycle) break;
        if (!halting(timeouts[index].code)) continue;
        foreach (entered[other]) begin
          if (entered[other].cycle >= timeouts[index].ready_cycle && entered[other].cycle > halt_fall)
            may_halt = 1;
        end
      end
      return;
    end
    if (!halt_by_timeout) return;

    // every timeout entry since the halt must be replaceable by a timeout that does not
    // halt and was ready by its cycle
    foreach (halt_entries[index]) begin
      if (!halting(halt_entries[index].code)) ready.push_back(halt_entries[index].ready);
    end
    foreach (timeouts[index]) begin
      if (timeouts[index].ready_cycle > now_cycle) break;
      if (!halting(timeouts[index].code)) ready.push_back(timeouts[index].ready_cycle);
    end
    if (ready.size() < halt_entries.size()) return;
    ready.sort();
    foreach (halt_entries[index]) begin
      if (ready[index] > halt_entries[index].cycle) return;
    end
    may_run = 1;
  endtask

  function automatic int history_index(longint at);
    int index;
    if (history.size() == 0 || at < history[0].cycle) return -1;
    index = int'(at - history[0].cycle);
    if (index >= history.size() || history[index].cycle != at) return -1;
    return index;
  endfunction

  function automatic bit refuse(string why);
    $display("LOG MODEL: cannot follow the design's order of timeouts: %s", why);
    return 0;
  endfunction

  // The timeouts of entries position and actual differ in halting, so the design's
  // order starts the halt in another cycle. The freeze of the entries after it, the ring
  // writes, the drops and the busy bounds in between are made again for that order, and
  // busy at the port is checked against it.
  function automatic bit rehalt(int position, int actual);
    longint from;
    longint to;
    int base;
    int last;
    int index;
    int replay_from;
    bit halt_new;
    bit frozen;
    bit halt_cause;
    bit low;
    bit high;
    int dropped_before;
    bit halts[$];
    from = entries[position].cycle;
    to   = entries[actual].cycle;
    base = history_index(from - 2);
    last = history_index(to);
    if (base < 0 || last < 0) return refuse("the cycles of the entries are no longer held");
    for (int step = base + 1; step <= last + 1 && step < history.size(); step++) begin
      if (history[step-1].halted && !history[step].halted)
        return refuse("the halt was cleared between the two entries");
      if (history[step].clears != history[base].clears)
        return refuse("the counters were cleared between the two entries");
    end

    // the halt of each cycle in the design's order
    halt_new = history[base+1].halted;
    index = position;
    for (int step = base + 2; step <= last; step++) begin
      while (index < entries.size() && entries[index].cycle < history[step].cycle) index++;
      if (index < entries.size() && entries[index].cycle == history[step].cycle && halting(
              entries[index].code
          ))
        halt_new = 1;
      halts.push_back(halt_new);
    end
    if (halt_new != history[last].halted)
      return refuse("the two orders do not end in the same halt");
    foreach (halts[offset]) history[base+2+offset].halted = halts[offset];

    // freeze of the entries that follow
    replay_from = -1;
    for (
        index = position + 1; index < entries.size() && entries[index].cycle <= to + 1; index++
    ) begin
      int step;
      step = history_index(entries[index].cycle);
      if (step < 2) continue;
      frozen = history[step-1].halted && history[step-2].halted;
      if (frozen != entries[index].frozen) begin
        entries[index].frozen = frozen;
        if (replay_from < 0) replay_from = step;
      end
    end
    if (history.size() > 2) begin
      halted_before[0] = history[history.size()-1].halted;
      halted_before[1] = history[history.size()-2].halted;
      halted_before[2] = history[history.size()-3].halted;
      model_halted_before = halted_before[0];
    end

    // ring writes from the first entry whose freeze changed
    if (replay_from >= 0) begin
      dropped_before = dropped_full;
      while (written.size() > history[replay_from].written_before) void'(written.pop_back());
      queue.delete();
      if (history[replay_from].queue_size > 0) queue.push_back(history[replay_from].queue_head);
      if (history[replay_from].queue_size > 1) queue.push_back(history[replay_from].queue_tail);
      frozen_out = history[replay_from].frozen_out_before;
      dropped_full = history[replay_from].dropped_full_before;
      drops = history[replay_from].drops_before;
      for (int step = replay_from; step < history.size(); step++) begin
        if (step > replay_from && history[step].clears != history[step-1].clears) begin
          drops = 0;
          overflow = 0;
        end
        history[step].written_before = written.size();
        history[step].queue_size = queue.size();
        history[step].queue_head = queue.size() > 0 ? queue[0] : -1;
        history[step].queue_tail = queue.size() > 1 ? queue[1] : -1;
        history[step].frozen_out_before = frozen_out;
        history[step].dropped_full_before = dropped_full;
        history[step].drops_before = drops;
        ring_cycle(history[step].read, history[step].arriving);
      end
      if (dropped_full > dropped_before) begin
        overflow = 1;
        overflow_irq = 1;
      end
    end

    // busy in the cycles whose halt cause changed, and the dead-time bounds
    for (int step = base + 3; step <= last; step++) begin
      halt_cause = history[step-1].halted;
      low = |(history[step].causes_low & ~(busy_causes_t'(1) << BUSY_HALT)) || halt_cause;
      high = |(history[step].causes_high & ~(busy_causes_t'(1) << BUSY_HALT)) || halt_cause;
      if (history[step].busy && !high || !history[step].busy && low)
        error($sformatf(
              "busy %b in model cycle %0d, which the halt of the design's order of timeouts does not allow",
              history[step].busy,
              history[step].cycle
              ));
      if (main_clears == history[step].main_clears) begin
        tb_top.u_model.dt_low[BUSY_HALT] += longint'(halt_cause) - longint'(history[step].causes_low[BUSY_HALT]);
        tb_top.u_model.dt_high[BUSY_HALT] += longint'(halt_cause) - longint'(history[step].causes_high[BUSY_HALT]);
        tb_top.u_model.dt_low[NumBusyCauses] += longint'(low) - longint'(|history[step].causes_low);
        tb_top.u_model.dt_high[NumBusyCauses] += longint'(high) - longint'(|history[step].causes_high);
      end
      history[step].causes_low[BUSY_HALT]  = halt_cause;
      history[step].causes_high[BUSY_HALT] = halt_cause;
    end
    return 1;
  endfunction

  // The design entered the timeout of entry actual where the model has entry position.
  // That is allowed if the order was open at position and actual was ready by then.
  // The model then holds the design's order, and if the two differ in halting, the
  // halt of that order.
  function automatic bit follow(int position, int actual);
    entry_t moved;
    entry_t kept;
    int last;
    if (position == actual) return 1;
    if (actual < position || actual >= entries.size()) return 0;
    if (entries[position].kind != 3'd0 || entries[actual].kind != 3'd0) return 0;
    if (entries[position].id < 0 || entries[actual].id < 0) return 0;
    if (entries[actual].ready_cycle > entries[position].cycle) return 0;
    if (entries[position].order_sure) return 0;
    kept = entries[position];
    moved = entries[actual];
    entries[actual].code = entries[position].code;
    entries[actual].evt = entries[position].evt;
    entries[actual].bc = entries[position].bc;
    entries[actual].id = entries[position].id;
    entries[actual].ready_cycle = entries[position].ready_cycle;
    entries[actual].slot = entries[position].slot;
    entries[actual].slots = entries[position].slots;
    entries[position].code = moved.code;
    entries[position].evt = moved.evt;
    entries[position].bc = moved.bc;
    entries[position].id = moved.id;
    entries[position].ready_cycle = moved.ready_cycle;
    entries[position].slot = moved.slot;
    entries[position].slots = moved.slots;
    last = entries.size() - 1;
    while (last >= 0 && !(entries[last].kind == 3'd0 && entries[last].id >= 0)) last--;
    if (last == position || last == actual) begin
      rotation_pointer = entries[last].slot;
      rotation_slots |= entries[last].slots;
    end
    if (halting(kept.code) != halting(moved.code)) begin
      if (!rehalt(position, actual)) begin
        entries[position] = kept;
        entries[actual]   = moved;
        return 0;
      end
      follows_halting++;
    end
    if (first_valid && (first_index == position || first_index == actual))
      first = entries[first_index];
    follows++;
    return 1;
  endfunction

  // Entry of the first violation that the design shows instead of the model's, or -1
  function automatic int first_alternative(logic [3:0] code, evt_cnt_t evt);
    if (!first_valid || first.kind != 3'd0) return -1;
    foreach (entries[index]) begin
      if (index > first_index && entries[index].kind == 3'd0 && entries[index].code == code &&
          entries[index].evt == evt)
        return index;
    end
    return -1;
  endfunction

  // PREDICTIONS
  function automatic int written_count();
    return written.size();
  endfunction

  // LOG_STATUS as the log holds it in the present cycle
  function automatic logic [31:0] log_status();
    int count;
    count = written.size();
    return {6'h0, frozen_now(), overflow, 16'(count / Rows), 8'(count % Rows)};
  endfunction

  function automatic logic [63:0] row_bits(entry_t entry, logic [20:0] stamp);
    return {stamp, entry.bc, entry.evt, entry.kind, entry.code};
  endfunction

  // Entry last written to ring row r, or -1
  function automatic int entry_at_row(int row);
    int position;
    position = written.size() - 1;
    while (position >= 0 && position % Rows != row) position--;
    return position < 0 ? -1 : written[position];
  endfunction

  // SAMPLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries.delete();
      written.delete();
      halted_before = '{0, 0, 0};
      model_halted_before = 0;
      arriving_next = -1;
      clear_pending = 0;
      latched_high = '0;
      latched_known = 1;
      queue.delete();
      timeouts.delete();
      message_open = 0;
      run_count = 0;
      entered.delete();
      halt_entries.delete();
      halt_by_timeout = 0;
      halt_fall = -1;
      history.delete();
      open_order = 0;
      open_members.delete();
      open_slots = '0;
      rotation_restart();
      dropped_full = 0;
      frozen_out = 0;
      reads = 0;
      access_seen = 0;
      overflow_irq = 0;
      overflow_pending = 0;
      window_active = 0;
      clear_now();
    end else begin
      // window accesses: cycles from the first access phase cycle to PREADY
      if (apb_req.psel && apb_req.penable &&
          (apb_req.paddr >= RowBase && apb_req.paddr < 16'h3000 ||
           apb_req.paddr >= 16'h4000 && apb_req.paddr < 16'h7000)) begin
        if (!window_active) window_wait = 0;
        window_active = 1;
        if (apb_rsp.pready) begin
          window_waits.push_back(window_wait);
          window_active = 0;
        end else begin
          window_wait++;
        end
      end
    end
  end

  initial begin
    entries.delete();
    written.delete();
    window_waits.delete();
    first_valid = 0;
    first_index = -1;
    follows = 0;
    follows_halting = 0;
    errors = 0;
    first_follows = 0;
    unsure_entries = 0;
    timeout_entries = 0;
    rotation_entries = 0;
    open_order = 0;
    open_slots = '0;
    clears = 0;
    main_clears = 0;
    arriving_next = -1;
    clear_pending = 0;
    halted_before = '{0, 0, 0};
    model_halted_before = 0;
    latched_high = '0;
    latched_known = 1;
    exact_reads = 0;
    transfer_count = 0;
    exact_checked = 0;
    exact_errors = 0;
    rotation_restart();
    halt_fall = -1;
    halt_by_timeout = 0;
    overflow = 0;
    overflow_irq = 0;
    overflow_pending = 0;
    drops = 0;
    dropped_full = 0;
    frozen_out = 0;
    message_open = 0;
    access_seen = 0;
    window_active = 0;
    reads = 0;
  end

endmodule
