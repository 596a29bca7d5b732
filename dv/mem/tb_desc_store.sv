// Descriptor store testbench: random closes, trigger writes and reads against a model.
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
  localparam int ReadWaitBound = 8;  // aged after 4 cycles, plus a trigger write and a gap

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
  desc_rows_t       model_trig     [NumSlots];
  logic             trig_known     [NumSlots];
  sec_rec_t         model_rec      [NumSlots] [NumLinks];
  logic             desc_known     [NumSlots] [NumLinks];
  longint           read_cycle     [       $];
  desc_rows_t       read_expected  [       $];
  logic       [2:0] read_known     [       $];
  logic             done_expected  [NumLinks];
  sec_done_t        done_payload   [NumLinks];
  int               read_wait;
  int               max_read_wait;
  int               close_wait     [NumLinks];
  int               max_close_wait;
  int               reads_checked;
  int               closes_done;
  int               trig_writes;
  logic             held_valid;
  desc_rows_t       held_rows;
  logic       [2:0] held_known;
  longint           rows_held;

  task automatic clear_model();
    for (int slot = 0; slot < NumSlots; slot++) begin
      trig_known[slot] = 1'b0;
      for (int link = 0; link < NumLinks; link++) desc_known[slot][link] = 1'b0;
    end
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
    desc_rows_t       rows;
    logic       [2:0] known;
    int               link;
    cycle++;
    if (!rst_n) first_cycle = cycle + 1;
    if (rst_n) begin
      // Done follows each close by one cycle with its slot and claim.
      for (int index = 0; index < NumLinks; index++) begin
        if (done_valid[index] != done_expected[index]) fail($sformatf("done of link %0d", index));
        if (done_valid[index] && done[index] != done_payload[index]) begin
          fail($sformatf("done payload of link %0d", index));
        end
        done_expected[index] = close_valid[index] && close_ready[index];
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

      // Port order: trigger write first, then an aged read, then closes
      if (trig_wr_valid && !trig_wr_ready && cycle > first_cycle + 1) begin
        fail("trigger write not taken at once");
      end
      if (rd_valid && rd_ready && (trig_wr_valid || (close_valid != '0 && read_wait < 4))) begin
        fail("read taken ahead of a write");
      end
      if ((close_valid & close_ready) != '0 && (trig_wr_valid || (rd_valid && rd_ready))) begin
        fail("close taken beside a trigger write or read");
      end

      // Reads see every write transferred before them.
      if (rd_valid && rd_ready) begin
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
        read_wait = 0;
      end else if (rd_valid) begin
        read_wait++;
        if (read_wait > ReadWaitBound) fail("read starved");
      end
      if (trig_wr_valid && trig_wr_ready) begin
        model_trig[trig_wr.slot] = pack_trig_rec(trig_wr.rec);
        trig_known[trig_wr.slot] = 1'b1;
        trig_writes++;
      end
      for (int index = 0; index < NumLinks; index++) begin
        if (close_valid[index] && close_ready[index]) begin
          model_rec[close[index].slot][index]  = close[index].rec;
          desc_known[close[index].slot][index] = 1'b1;
          closes_done++;
          if (close_wait[index] > max_close_wait) max_close_wait = close_wait[index];
          close_wait[index] = 0;
        end else if (close_valid[index]) begin
          close_wait[index]++;
        end
      end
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

  logic                drivers_on;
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
    if (rst_n && request_all) begin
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
      if (!trig_wr_valid || trig_taken) begin
        trig_wr_valid = int'($urandom_range(99)) < trig_percent;
        trig_wr = random_trig();
      end
      for (int link = 0; link < NumLinks; link++) begin
        if (!close_valid[link] || close_taken[link]) begin
          close_valid[link] = int'($urandom_range(99)) < close_percent;
          close[link] = random_close();
        end
      end
      if (!rd_valid || read_taken) begin
        rd_valid = int'($urandom_range(99)) < read_percent;
        rd_req.slot = slot_t'($urandom_range(NumSlots - 1));
        rd_req.group = 3'($urandom_range(DescGroups - 1));
      end
    end
  end

  // SEQUENCE
  task automatic run(int cycles, int closes, int trigs, int reads);
    close_percent = closes;
    trig_percent  = trigs;
    read_percent  = reads;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    first_cycle = 0;
    drivers_on = 1'b0;
    request_all = 1'b0;
    max_read_wait = 0;
    max_close_wait = 0;
    reads_checked = 0;
    rows_held = 0;
    closes_done = 0;
    trig_writes = 0;
    for (int link = 0; link < NumLinks; link++) close[link] = '0;
    trig_wr = '0;
    rd_req  = '0;
    start("", "tb_desc_store");
    $display("%0d links", NumLinks);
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

    // Reset under traffic; every requester is already waiting in the first cycle
    // after it.
    @(posedge clk);
    #1 rst_n = 1'b0;
    drivers_on = 1'b0;
    repeat (2) @(posedge clk);
    clear_model();
    request_all = 1'b1;
    #1 rst_n = 1'b1;
    @(posedge clk);
    if (trig_wr_ready || rd_ready || close_ready != '0) fail("transfer in the first cycle");
    drivers_on = 1'b1;
    run(4000, 30, 5, 60);

    run(100, 0, 0, 0);
    if (reads_checked < 1000 || closes_done < 1000 || trig_writes < 100) fail("too little traffic");
    if (rows_held < 1000) fail("read rows checked for holding in too few cycles");
    $display("%0d reads, %0d closes, %0d trigger writes; longest read wait %0d, close wait %0d",
             reads_checked, closes_done, trig_writes, max_read_wait, max_close_wait);
    $display("read rows checked for holding in %0d cycles", rows_held);
    finish_test();
  end

endmodule
