// Descriptor store testbench: random closes, trigger writes and reads against a model,
// and directed cases of a trigger write beside closes of every link and a waiting read.
module tb_desc_store #(
    parameter int unsigned Links = tev_pkg::TevCfgDefault.NumLinks
);

  import tev_pkg::*;
  import tev_tb_report_pkg::*;

  function automatic tev_cfg_t bench_cfg();
    tev_cfg_t cfg;
    cfg          = TevCfgDefault;
    cfg.NumLinks = Links;
    return cfg;
  endfunction

  localparam tev_cfg_t Cfg = bench_cfg();
  localparam int NumLinks = Cfg.NumLinks;
  localparam int NumSlots = Cfg.NumSlots;
  localparam int ReadWaitLimit = 4;  // a read goes ahead of closes after waiting 4 cycles

  logic   clk;
  logic   rst_n;
  longint cycle;
  longint first_cycle;  // first cycle after the last reset
  int     close_percent;
  int     trig_percent;
  int     read_percent;

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_watchdog #(.Cycles(200_000)) u_watchdog (.clk(clk));

  // DUT
  logic                        trig_wr_valid;
  trig_wr_t                    trig_wr;
  logic                        trig_wr_ready;
  logic         [NumLinks-1:0] close_valid;
  sec_close_t                  close         [NumLinks];
  logic         [NumLinks-1:0] close_ready;
  logic         [NumLinks-1:0] done_valid;
  sec_done_t                   done          [NumLinks];
  logic                        rd_valid;
  desc_rd_req_t                rd_req;
  logic                        rd_ready;
  logic                        rd_rsp_valid;
  desc_rd_rsp_t                rd_rsp;

  tev_desc_store #(
      .Cfg(Cfg)
  ) u_desc_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .trig_wr_valid(trig_wr_valid),
      .trig_wr      (trig_wr),
      .trig_wr_ready(trig_wr_ready),
      .close_valid  (close_valid),
      .close        (close),
      .close_ready  (close_ready),
      .done_valid   (done_valid),
      .done         (done),
      .rd_valid     (rd_valid),
      .rd_req       (rd_req),
      .rd_ready     (rd_ready),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp       (rd_rsp)
  );

  // MODEL
  // The model holds what the macros hold. A close taken in cycle t is written at
  // the end of cycle t+1. A trigger write taken in cycle t is registered in the
  // store, pending in cycle t+1, in which no close or read is taken, and written at
  // the end of cycle t+2. A reset drops every write not yet written and keeps the
  // macro contents. So a read taken in cycle t sees every close taken before t and
  // every trigger write taken before t, but not one taken in t.
  desc_rows_t model_trig[NumSlots];
  logic trig_known[NumSlots];
  sec_rec_t model_rec[NumSlots][NumLinks];
  logic desc_known[NumSlots][NumLinks];
  logic trig_reg_valid;  // the registered write, pending in this cycle
  trig_wr_t trig_reg;
  logic trig_pin_valid;  // the write pending in the last cycle
  trig_wr_t trig_pin;
  logic [NumLinks-1:0] close_pin_valid;  // the closes taken in the last cycle
  sec_close_t close_pin[NumLinks];
  logic read_last;  // a read taken in the last cycle
  int read_wait_free;  // cycles a read waited without a registered write
  longint read_cycle[$];
  desc_rows_t read_expected[$];
  logic [2:0] read_known[$];
  logic done_expected[NumLinks];
  sec_done_t done_payload[NumLinks];
  int read_wait;
  int max_read_wait;
  int close_wait[NumLinks];
  int max_close_wait;
  int reads_checked;
  int closes_done;
  int trig_writes;
  int all_at_once;  // trigger writes beside closes of every link and a read
  int all_at_once_runs;  // of those, in the cycle after another
  int dropped_writes;  // trigger writes dropped by a reset
  int ready_probes;
  logic held_valid;
  desc_rows_t held_rows;
  logic [2:0] held_known;
  longint rows_held;

  task automatic clear_contents();
    for (int slot = 0; slot < NumSlots; slot++) begin
      trig_known[slot] = 1'b0;
      for (int link = 0; link < NumLinks; link++) desc_known[slot][link] = 1'b0;
    end
  endtask

  // A reset drops the writes in flight, the reads and the dones, not the contents.
  task automatic clear_model();
    if (trig_reg_valid) dropped_writes++;
    if (trig_pin_valid) dropped_writes++;
    trig_reg_valid  = 1'b0;
    trig_pin_valid  = 1'b0;
    close_pin_valid = '0;
    read_last       = 1'b0;
    read_wait_free  = 0;
    for (int link = 0; link < NumLinks; link++) begin
      done_expected[link] = 1'b0;
      close_wait[link] = 0;
    end
    read_cycle.delete();
    read_expected.delete();
    read_known.delete();
    read_wait  = 0;
    held_valid = 1'b0;
  endtask

  // MONITOR
  always @(posedge clk) begin
    desc_rows_t                rows;
    logic       [         2:0] known;
    int                        link;
    logic                      pending;
    logic                      read_done;
    logic       [NumLinks-1:0] closes_done_now;
    cycle++;
    if (!rst_n) begin
      first_cycle = cycle + 1;
      clear_model();
    end
    if (rst_n) begin
      pending = trig_reg_valid;
      read_done = rd_valid && rd_ready;
      closes_done_now = close_valid & close_ready;

      // The writes that reach the macros at the end of this cycle
      if (trig_pin_valid) begin
        model_trig[trig_pin.slot] = pack_trig_rec(trig_pin.rec);
        trig_known[trig_pin.slot] = 1'b1;
      end
      for (int index = 0; index < NumLinks; index++) begin
        if (close_pin_valid[index]) begin
          model_rec[close_pin[index].slot][index]  = close_pin[index].rec;
          desc_known[close_pin[index].slot][index] = 1'b1;
        end
      end

      // Done follows each close by one cycle with its slot and claim.
      for (int index = 0; index < NumLinks; index++) begin
        if (done_valid[index] != done_expected[index]) fail($sformatf("done of link %0d", index));
        if (done_valid[index] && done[index] != done_payload[index]) begin
          fail($sformatf("done payload of link %0d", index));
        end
        done_expected[index] = closes_done_now[index];
        done_payload[index]  = '{slot: close[index].slot, claim_return: close[index].claim_return};
      end

      // The rows of a response stay on rd_rsp until the next read reaches the macros,
      // two cycles after that read is transferred. The builder reads the trigger
      // record from there.
      if (held_valid && (read_cycle.size() == 0 || cycle < read_cycle[0] + 2)) begin
        for (int row = 0; row < 3; row++) begin
          if (held_known[row] && rd_rsp.rows[row] !== held_rows[row]) begin
            fail($sformatf("read row %0d changed to %h before the next read", row, rd_rsp.rows[row]
                 ));
          end
        end
        rows_held++;
      end

      // Read responses, exactly DescReadLatency after the transfer
      if (rd_rsp_valid) begin
        held_valid = 1'b1;
        held_rows  = read_expected[0];
        held_known = read_known[0];
        if (read_cycle.size() == 0) fail("read data without a read");
        if (cycle - read_cycle[0] != Cfg.DescReadLatency) fail("read latency");
        for (int row = 0; row < 3; row++) begin
          if (read_known[0][row] && rd_rsp.rows[row] !== read_expected[0][row]) begin
            fail($sformatf(
                 "read row %0d is %h, expected %h", row, rd_rsp.rows[row], read_expected[0][row]));
          end
        end
        reads_checked++;
        void'(read_cycle.pop_front());
        void'(read_expected.pop_front());
        void'(read_known.pop_front());
      end

      // Port order. A trigger write is taken at once once the store is active, whatever
      // else waits. The registered write of this cycle has all three macros. Else an aged
      // read goes first, then closes, one per macro, then a new read, never in the
      // cycle after a read. The trigger write of the cycle holds back nothing.
      if (trig_wr_valid && trig_wr_ready != (cycle > first_cycle)) begin
        fail("trigger write not taken at once");
      end
      if (cycle == first_cycle && (read_done || closes_done_now != '0)) begin
        fail("transfer before the store is active");
      end
      if (pending && (read_done || closes_done_now != '0)) begin
        fail("close or read taken beside the registered trigger write");
      end
      if (read_done && (read_last || (close_valid != '0 && read_wait < ReadWaitLimit))) begin
        fail("read taken ahead of a close or after a read");
      end
      if (rd_valid && !rd_ready && cycle > first_cycle && !pending && !read_last &&
          (close_valid == '0 || read_wait >= ReadWaitLimit)) begin
        fail("read held back");
      end
      if (closes_done_now != '0 && read_done) fail("close taken beside a read");
      for (int macro = 0; macro < 3; macro++) begin
        int waiting;
        int taken;
        waiting = 0;
        taken   = 0;
        for (int index = macro; index < NumLinks; index += 3) begin
          waiting += int'(close_valid[index]);
          taken += int'(closes_done_now[index]);
        end
        if (taken > 1) fail($sformatf("two closes at macro %0d", macro));
        if (waiting > 0 && taken == 0 && cycle > first_cycle && !pending && !read_done) begin
          fail($sformatf("close at macro %0d held back", macro));
        end
      end
      if (trig_wr_valid && close_valid == '1 && rd_valid) begin
        all_at_once++;
        if (pending) all_at_once_runs++;
      end

      // Reads see every write transferred before them.
      if (read_done) begin
        for (int row = 0; row < 3; row++) begin
          if (rd_req.group == 0) begin
            rows[row]  = model_trig[rd_req.slot][row];
            known[row] = trig_known[rd_req.slot];
          end else begin
            // rows past the last link are padding and never written
            link = 3 * (int'(rd_req.group) - 1) + row;
            rows[row] = '0;
            known[row] = 1'b0;
            if (link < NumLinks) begin
              rows[row]  = DescRowWidth'(model_rec[rd_req.slot][link]);
              known[row] = desc_known[rd_req.slot][link];
            end
          end
        end
        read_cycle.push_back(cycle);
        read_expected.push_back(rows);
        read_known.push_back(known);
        if (read_wait > max_read_wait) max_read_wait = read_wait;
      end
      if (read_done || !rd_valid) begin
        read_wait = 0;
        read_wait_free = 0;
      end else begin
        read_wait++;
        if (!pending) read_wait_free++;
        if (read_wait_free > ReadWaitLimit + 1) fail("read starved");
      end
      read_last = read_done;

      // The writes taken in this cycle
      trig_pin_valid = trig_reg_valid;
      trig_pin = trig_reg;
      trig_reg_valid = trig_wr_valid && trig_wr_ready;
      trig_reg = trig_wr;
      if (trig_reg_valid) trig_writes++;
      close_pin_valid = closes_done_now;
      for (int index = 0; index < NumLinks; index++) begin
        close_pin[index] = close[index];
        if (closes_done_now[index]) begin
          closes_done++;
          if (close_wait[index] > max_close_wait) max_close_wait = close_wait[index];
          close_wait[index] = 0;
        end else if (close_valid[index]) begin
          close_wait[index]++;
        end
      end
    end
  end

  // READY PROBE
  // close_ready and rd_ready must not depend on the trigger write of the cycle. Late in
  // every cycle the trigger port is flipped and given another record, and the grants
  // must not move; then the port is put back.
  always @(negedge clk) begin
    logic                    valid_before;
    trig_wr_t                trig_before;
    logic     [NumLinks-1:0] close_ready_before;
    logic                    rd_ready_before;
    #2;
    if (rst_n) begin
      valid_before       = trig_wr_valid;
      trig_before        = trig_wr;
      close_ready_before = close_ready;
      rd_ready_before    = rd_ready;
      trig_wr_valid      = !valid_before;
      trig_wr            = random_trig();
      #1;
      if (close_ready !== close_ready_before || rd_ready !== rd_ready_before) begin
        fail("close_ready or rd_ready depends on the trigger write of the cycle");
      end
      trig_wr_valid = valid_before;
      trig_wr       = trig_before;
      #1;
      if (close_ready !== close_ready_before || rd_ready !== rd_ready_before) begin
        fail("grants not restored after the ready probe");
      end
      ready_probes++;
    end
  end

  // DRIVERS
  // Every requester keeps its request until it is taken, then draws a new one.
  function automatic sec_close_t random_close();
    sec_close_t value;
    value.slot = slot_t'($urandom_range(NumSlots - 1));
    value.rec.has_data = 1'($urandom);
    value.rec.first_page = page_t'($urandom);
    value.rec.flags = sec_flags_t'($urandom);
    value.claim_return = claim_t'($urandom);
    return value;
  endfunction

  function automatic trig_wr_t random_trig();
    trig_wr_t value;
    value.slot = slot_t'($urandom_range(NumSlots - 1));
    value.rec.evt = evt_cnt_t'($urandom);
    value.rec.bc = bc_cnt_t'($urandom);
    value.rec.orbit = $urandom;
    value.rec.classes = {$urandom, $urandom, $urandom, $urandom};
    value.rec.cluster = cluster_t'($urandom);
    return value;
  endfunction

  // A read of a trigger record is never transferred in the cycle its slot is written
  // (the store asserts it, and the control unit writes only the record of a free
  // slot), so a trigger write takes another slot than a trigger record read beside it.
  function automatic slot_t trig_slot(slot_t wanted);
    if (rd_valid && rd_req.group == '0 && rd_req.slot == wanted) begin
      return slot_t'((int'(wanted) + 1 + $urandom_range(NumSlots - 2)) % NumSlots);
    end
    return wanted;
  endfunction

  logic                drivers_on;
  logic                directed;  // the sequence drives the ports itself
  logic                request_all;  // every requester asks at the next falling edge
  logic                trig_taken;
  logic [NumLinks-1:0] close_taken;
  logic                read_taken;

  always @(posedge clk) begin
    trig_taken  = trig_wr_valid && trig_wr_ready;
    close_taken = close_valid & close_ready;
    read_taken  = rd_valid && rd_ready;
  end

  always @(negedge clk) begin
    if (directed) begin
      // driven by the sequence
    end else if (rst_n && request_all) begin
      request_all   = 1'b0;
      trig_wr_valid = 1'b1;
      trig_wr       = random_trig();
      close_valid   = '1;
      for (int link = 0; link < NumLinks; link++) close[link] = random_close();
      rd_valid     = 1'b1;
      rd_req.slot  = trig_wr.slot;
      rd_req.group = '0;
    end else if (!rst_n || !drivers_on) begin
      trig_wr_valid = 1'b0;
      close_valid   = '0;
      rd_valid      = 1'b0;
    end else begin
      if (!rd_valid || read_taken) begin
        rd_valid = int'($urandom_range(99)) < read_percent;
        rd_req.slot = slot_t'($urandom_range(NumSlots - 1));
        rd_req.group = 3'($urandom_range(DescGroups - 1));
      end
      if (!trig_wr_valid || trig_taken) begin
        trig_wr_valid = int'($urandom_range(99)) < trig_percent;
        trig_wr = random_trig();
        trig_wr.slot = trig_slot(trig_wr.slot);
      end
      for (int link = 0; link < NumLinks; link++) begin
        if (!close_valid[link] || close_taken[link]) begin
          close_valid[link] = int'($urandom_range(99)) < close_percent;
          close[link] = random_close();
        end
      end
    end
  end

  // DIRECTED STEPS
  // One cycle of the directed cases, driven at the falling edge: a trigger write to
  // tslot if trig is set; a new close of every link in new_closes whose last close was
  // taken or that had none; a new read if read is set and none waits.
  task automatic step(logic trig, slot_t tslot, logic [NumLinks-1:0] new_closes, logic read,
                      slot_t rslot, logic [2:0] rgroup);
    @(negedge clk);
    for (int link = 0; link < NumLinks; link++) begin
      if (!close_valid[link] || close_taken[link]) begin
        close_valid[link] = new_closes[link];
        close[link] = random_close();
      end
    end
    if (!rd_valid || read_taken) begin
      rd_valid     = read;
      rd_req.slot  = rslot;
      rd_req.group = rgroup;
    end
    trig_wr_valid = trig;
    trig_wr = random_trig();
    trig_wr.slot = tslot;
    if (trig && rd_valid && rd_req.group == '0 && rd_req.slot == tslot) begin
      fail("directed case writes the trigger record it reads");
    end
  endtask

  task automatic idle();
    step(1'b0, '0, '0, 1'b0, '0, '0);
  endtask

  // Every close and read waiting is taken, and every write has reached the macros.
  task automatic drain();
    int guard;
    guard = 0;
    do begin
      idle();
      guard++;
      if (guard > 100) fail("closes or read not taken");
    end while (close_valid != '0 || rd_valid);
    repeat (6) idle();
  endtask

  // Every row of every slot is read back and checked against the model.
  task automatic read_back();
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int group = 0; group < DescGroups; group++) begin
        step(1'b0, '0, '0, 1'b1, slot_t'(slot), 3'(group));
        while (rd_valid) idle();
      end
    end
    repeat (4) idle();
  endtask

  // A read waits, aged by age_cycles cycles of closes at one link of each macro, and
  // then trigger writes arrive in trigs consecutive cycles, each beside closes of every
  // link and a read (a new one once the last was taken). The read is of slot rslot,
  // which no trigger write of the case takes.
  task automatic trig_beside_all(int age_cycles, int trigs, slot_t rslot);
    logic [NumLinks-1:0] one_a_macro;
    one_a_macro = NumLinks'(3'b111);
    for (int cycle_index = 0; cycle_index < age_cycles; cycle_index++) begin
      step(1'b0, '0, one_a_macro, 1'b1, rslot, 3'($urandom_range(DescGroups - 1)));
    end
    for (int index = 0; index < trigs; index++) begin
      step(1'b1, slot_t'((int'(rslot) + 1 + index % (NumSlots - 1)) % NumSlots), '1, 1'b1, rslot,
           3'($urandom_range(DescGroups - 1)));
    end
    drain();
    read_back();
  endtask

  // SEQUENCE
  task automatic run(int cycles, int closes, int trigs, int reads);
    close_percent = closes;
    trig_percent  = trigs;
    read_percent  = reads;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int dropped_before;
    rst_n = 1'b0;
    cycle = 0;
    first_cycle = 0;
    drivers_on = 1'b0;
    directed = 1'b0;
    request_all = 1'b0;
    max_read_wait = 0;
    max_close_wait = 0;
    reads_checked = 0;
    rows_held = 0;
    closes_done = 0;
    trig_writes = 0;
    all_at_once = 0;
    all_at_once_runs = 0;
    dropped_writes = 0;
    ready_probes = 0;
    trig_reg_valid = 1'b0;
    trig_pin_valid = 1'b0;
    trig_wr_valid = 1'b0;
    close_valid = '0;
    rd_valid = 1'b0;
    for (int link = 0; link < NumLinks; link++) close[link] = '0;
    trig_wr = '0;
    rd_req  = '0;
    start("", "tb_desc_store");
    $display("%0d links", NumLinks);
    clear_contents();
    clear_model();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    drivers_on = 1'b1;

    // Light load, heavy closes, heavy reads, then everything at once
    run(4000, 5, 2, 20);
    run(4000, 40, 2, 10);
    run(4000, 5, 2, 80);
    run(4000, 30, 5, 60);

    // Trigger writes beside closes of every link and a waiting read, alone and in
    // consecutive cycles, with the read new, aged or in between
    // The waiting requests are kept until they are taken.
    @(posedge clk);
    directed = 1'b1;
    drain();
    for (int slot = 0; slot < NumSlots; slot++) step(1'b1, slot_t'(slot), '0, 1'b0, '0, '0);
    drain();
    for (int age = 0; age <= 5; age++) begin
      for (int trigs = 1; trigs <= 4; trigs++) begin
        trig_beside_all(age, trigs, slot_t'($urandom_range(NumSlots - 1)));
      end
    end

    // Reset with trigger writes in flight. The write taken three cycles before the
    // reset is in the macros; the two taken after it are dropped, so their slots read
    // back their records from before.
    step(1'b1, 0, '1, 1'b0, '0, '0);
    step(1'b1, 1, '0, 1'b0, '0, '0);
    step(1'b1, 2, '0, 1'b0, '0, '0);
    @(posedge clk);
    dropped_before = dropped_writes;
    #1 rst_n = 1'b0;
    trig_wr_valid = 1'b0;
    close_valid   = '0;
    rd_valid      = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    idle();
    if (dropped_writes - dropped_before != 2) fail("reset dropped other than two trigger writes");
    read_back();
    directed   = 1'b0;

    // Reset under traffic; every requester is already waiting in the first cycle
    // after it.
    drivers_on = 1'b1;
    run(1000, 30, 5, 60);
    @(posedge clk);
    #1 rst_n = 1'b0;
    drivers_on = 1'b0;
    repeat (2) @(posedge clk);
    request_all = 1'b1;
    #1 rst_n = 1'b1;
    @(posedge clk);
    if (trig_wr_ready || rd_ready || close_ready != '0) fail("transfer in the first cycle");
    drivers_on = 1'b1;
    run(4000, 30, 5, 60);

    run(100, 0, 0, 0);
    if (reads_checked < 1000 || closes_done < 1000 || trig_writes < 100) fail("too little traffic");
    if (rows_held < 1000) fail("read rows checked for holding in too few cycles");
    if (all_at_once < 24 || all_at_once_runs < 18) fail("too few trigger writes beside everything");
    if (ready_probes < 1000) fail("too few ready probes");
    $display("%0d reads, %0d closes, %0d trigger writes; longest read wait %0d, close wait %0d",
             reads_checked, closes_done, trig_writes, max_read_wait, max_close_wait);
    $display("%0d trigger writes beside closes of every link and a read, %0d of them in a run",
             all_at_once, all_at_once_runs);
    $display("read rows checked for holding in %0d cycles; %0d ready probes; %0d writes dropped",
             rows_held, ready_probes, dropped_writes);
    finish_test();
  end

endmodule
