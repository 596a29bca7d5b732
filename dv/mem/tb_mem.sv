// Event memory testbench: tev_mem_arb and tev_page_alloc with link and builder models.
module tb_mem;

  import tev_pkg::*;
  import tb_mem_pkg::*;
  import tev_tb_report_pkg::*;

  localparam tev_cfg_t Cfg = TevCfgDefault;
  localparam int NumLinks = Cfg.NumLinks;
  localparam int NumPages = Cfg.NumPages;
  localparam int PageLines = Cfg.PageLines;
  localparam int LevelWidth = $clog2(Cfg.LineFifoDepth + 1);
  localparam int InitialSpares = Cfg.NumLinks * Cfg.SparePages;
  localparam int KeyBase = 100_000;

  // Allocator states of the specification
  localparam fsm_state_t AllocFill = 4'd0;
  localparam fsm_state_t AllocSpares = 4'd1;
  localparam fsm_state_t AllocReady = 4'd2;

  logic   clk;
  logic   rst_n;
  longint cycle;

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_watchdog #(.Cycles(400_000)) u_watchdog (.clk(clk));

  // DUT SIGNALS
  logic         [  NumLinks-1:0] page_req;
  logic         [  NumLinks-1:0] page_grant;
  page_t                         grant_page;
  logic         [  NumLinks-1:0] next_wr_valid;
  next_wr_t                      next_wr        [NumLinks];
  logic         [  NumLinks-1:0] next_wr_ready;
  logic                          next_rd_valid;
  next_rd_req_t                  next_rd;
  logic                          next_rd_ready;
  logic                          next_rsp_valid;
  next_rd_rsp_t                  next_rsp;
  logic                          free_valid;
  page_t                         free_page;
  logic                          free_ready;
  logic                          fill_done;
  page_count_t                   free_count;
  logic                          pop;
  logic                          push;
  fsm_state_t                    alloc_fsm;
  logic         [  NumLinks-1:0] wr_valid;
  mem_wr_req_t                   wr_req         [NumLinks];
  mem_wr_line_t                  wr_line        [NumLinks];
  logic         [  NumLinks-1:0] wr_ready;
  logic         [LevelWidth-1:0] fifo_level     [NumLinks];
  logic                          rd_valid;
  mem_rd_req_t                   rd_req;
  logic                          rd_ready;
  logic                          rd_rsp_valid;
  mem_rd_rsp_t                   rd_rsp;

  tev_page_alloc #(
      .Cfg(Cfg)
  ) u_page_alloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .page_req      (page_req),
      .page_grant    (page_grant),
      .grant_page    (grant_page),
      .next_wr_valid (next_wr_valid),
      .next_wr       (next_wr),
      .next_wr_ready (next_wr_ready),
      .next_rd_valid (next_rd_valid),
      .next_rd       (next_rd),
      .next_rd_ready (next_rd_ready),
      .next_rsp_valid(next_rsp_valid),
      .next_rsp      (next_rsp),
      .free_valid    (free_valid),
      .free_page     (free_page),
      .free_ready    (free_ready),
      .fill_done     (fill_done),
      .free_count    (free_count),
      .pop           (pop),
      .push          (push),
      .fsm           (alloc_fsm)
  );

  tev_mem_arb #(
      .Cfg(Cfg)
  ) u_mem_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (wr_valid),
      .wr_req      (wr_req),
      .wr_ready    (wr_ready),
      .fifo_level  (fifo_level),
      .wr_line     (wr_line),
      .rd_valid    (rd_valid),
      .rd_req      (rd_req),
      .rd_ready    (rd_ready),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp      (rd_rsp)
  );

  // LINK MODELS
  logic      [NumLinks-1:0] sec_valid;
  int                       sec_len        [NumLinks];
  int                       sec_gap        [NumLinks];
  logic      [NumLinks-1:0] sec_planned;
  page_t                    sec_plan_first [NumLinks];
  page_t                    sec_plan_second[NumLinks];
  logic      [NumLinks-1:0] sec_ready;
  page_t                    wr_page        [NumLinks];
  line_idx_t                wr_page_line   [NumLinks];
  int                       wr_sec         [NumLinks];
  int                       wr_sec_line    [NumLinks];
  logic      [NumLinks-1:0] close_valid;
  int                       close_sec      [NumLinks];
  int                       close_len      [NumLinks];
  logic      [NumLinks-1:0] overflow;
  logic      [NumLinks-1:0] link_idle;
  int                       spare_count    [NumLinks];
  int                       max_level      [NumLinks];

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    tb_mem_link #(
        .Cfg (Cfg),
        .Link(link)
    ) u_link (
        .clk            (clk),
        .rst_n          (rst_n),
        .sec_valid      (sec_valid[link]),
        .sec_len        (sec_len[link]),
        .sec_gap        (sec_gap[link]),
        .sec_planned    (sec_planned[link]),
        .sec_plan_first (sec_plan_first[link]),
        .sec_plan_second(sec_plan_second[link]),
        .sec_ready      (sec_ready[link]),
        .page_req       (page_req[link]),
        .page_grant     (page_grant[link]),
        .grant_page     (grant_page),
        .next_wr_valid  (next_wr_valid[link]),
        .next_wr        (next_wr[link]),
        .next_wr_ready  (next_wr_ready[link]),
        .wr_valid       (wr_valid[link]),
        .wr_req         (wr_req[link]),
        .wr_ready       (wr_ready[link]),
        .fifo_level     (fifo_level[link]),
        .wr_line        (wr_line[link]),
        .wr_page        (wr_page[link]),
        .wr_page_line   (wr_page_line[link]),
        .wr_sec         (wr_sec[link]),
        .wr_sec_line    (wr_sec_line[link]),
        .close_valid    (close_valid[link]),
        .close_sec      (close_sec[link]),
        .close_len      (close_len[link]),
        .overflow       (overflow[link]),
        .idle           (link_idle[link]),
        .spare_count    (spare_count[link]),
        .max_level      (max_level[link])
    );
  end

  // SECTION FEED
  // The test queues sections per link; a link takes the front one when it is ready.
  int    feed_len    [NumLinks][$];
  int    feed_gap    [NumLinks][$];
  logic  feed_planned[NumLinks][$];
  page_t feed_first  [NumLinks][$];
  page_t feed_second [NumLinks][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_valid <= '0;
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        if (sec_valid[link] && sec_ready[link]) begin
          void'(feed_len[link].pop_front());
          void'(feed_gap[link].pop_front());
          void'(feed_planned[link].pop_front());
          void'(feed_first[link].pop_front());
          void'(feed_second[link].pop_front());
        end
        sec_valid[link] <= feed_len[link].size() != 0;
        if (feed_len[link].size() != 0) begin
          sec_len[link]         <= feed_len[link][0];
          sec_gap[link]         <= feed_gap[link][0];
          sec_planned[link]     <= feed_planned[link][0];
          sec_plan_first[link]  <= feed_first[link][0];
          sec_plan_second[link] <= feed_second[link][0];
        end
      end
    end
  end

  task automatic feed(int link, int len, int gap);
    feed_len[link].push_back(len);
    feed_gap[link].push_back(gap);
    feed_planned[link].push_back(1'b0);
    feed_first[link].push_back('0);
    feed_second[link].push_back('0);
  endtask

  task automatic feed_planned_section(int link, int len, page_t first, page_t second);
    feed_len[link].push_back(len);
    feed_gap[link].push_back(0);
    feed_planned[link].push_back(1'b1);
    feed_first[link].push_back(first);
    feed_second[link].push_back(second);
  endtask

  function automatic int feed_pending();
    int pending;
    pending = 0;
    for (int link = 0; link < NumLinks; link++) pending += feed_len[link].size();
    return pending;
  endfunction

  // SCOREBOARD STATE
  // lines taken in the last cycle, whose data follows
  logic       [NumLinks-1:0] taken_line;
  page_t                     taken_page         [          NumLinks];
  line_idx_t                 taken_page_line    [          NumLinks];
  int                        owner              [          NumPages];
  page_t                     chain_next         [          NumPages];
  line_data_t                memory_model       [NumPages*PageLines];
  logic                      memory_written     [NumPages*PageLines];
  int                        section_first      [int];
  int                        section_len        [int];
  int                        closed_queue       [                 $];
  int                        grants_since_reset;
  int                        model_free;
  int                        sections_closed;
  int                        sections_read;
  int                        sections_discarded;
  int                        lines_checked;
  int                        max_chain_writes;
  int                        max_pending_links;

  // Residue rotation: grants of the last twelve cycles with a grant, and the last
  // cycle in which some residue had fewer than RotationFree free pages
  localparam int RotationFree = 6;
  localparam int RotationRun = 8;
  localparam int RotationLead = 4;
  longint     grant_history_cycle[$];
  int         grant_history_page [$];
  longint     rotation_bad_cycle;
  int         rotation_runs;

  // Reads and next reads in flight: cycle of the transfer and the expected value
  longint     read_cycle         [$];
  line_data_t read_expected      [$];
  int         read_address       [$];
  logic       read_checked       [$];
  longint     next_cycle         [$];
  page_t      next_expected      [$];
  logic       next_checked       [$];

  // Driven by the builder with each read: the line regenerated from its section
  line_data_t rd_expected;
  logic       rd_check;
  logic       next_check;
  page_t      next_rd_expected;

  // Read bursts: reads of the current burst still to come, and burst reads that met
  // a line FIFO of three or more lines at their bank
  int         read_burst_rest;
  int         burst_reads_held;

  function automatic int count_free();
    int count;
    count = 0;
    for (int page = 0; page < NumPages; page++) if (owner[page] == OwnerFree) count++;
    return count;
  endfunction

  task automatic reset_scoreboard();
    for (int page = 0; page < NumPages; page++) begin
      owner[page] = OwnerFree;
    end
    for (int index = 0; index < NumPages * PageLines; index++) memory_written[index] = 1'b0;
    taken_line = '0;
    section_first.delete();
    section_len.delete();
    closed_queue.delete();
    read_cycle.delete();
    read_expected.delete();
    read_address.delete();
    read_checked.delete();
    next_cycle.delete();
    next_expected.delete();
    next_checked.delete();
    grants_since_reset = 0;
    grant_history_cycle.delete();
    grant_history_page.delete();
    rotation_bad_cycle = cycle;
    model_free = NumPages;
    sections_closed = 0;
    sections_read = 0;
    sections_discarded = 0;
    read_burst_rest = 0;
  endtask

  function automatic int bank_of(page_t page, line_idx_t line);
    return (int'(page) + int'(line)) % Cfg.NumBanks;
  endfunction

  function automatic logic bank_writes(int bank);
    for (int link = 0; link < NumLinks; link++) begin
      if (wr_valid[link] && wr_ready[link] && bank_of(wr_page[link], wr_page_line[link]) == bank)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // MONITOR
  always @(posedge clk) begin
    int index;
    int read_bank;
    int write_bank;
    int key;
    int pending_links;
    int chain_writes;
    int residue_free[Cfg.NumBanks];
    logic [Cfg.NumBanks-1:0] residue_seen;
    cycle++;
    if (rst_n) begin
      if (overflow != '0) fail($sformatf("line FIFO overflow on links %b", overflow));

      // Free count is registered, so it matches the model of the previous edge.
      if (fill_done && int'(free_count) != model_free) begin
        fail($sformatf("free_count %0d, expected %0d", free_count, model_free));
      end

      // Residue rotation
      residue_free = '{default: 0};
      for (int page = 0; page < NumPages; page++) begin
        if (owner[page] == OwnerFree) residue_free[page%Cfg.NumBanks]++;
      end
      foreach (residue_free[residue]) begin
        if (residue_free[residue] < RotationFree) rotation_bad_cycle = cycle;
      end
      if (page_grant != '0) begin
        grant_history_cycle.push_back(cycle);
        grant_history_page.push_back(int'(grant_page));
        if (grant_history_cycle.size() > RotationRun + RotationLead - 1) begin
          void'(grant_history_cycle.pop_front());
          void'(grant_history_page.pop_front());
        end
        if (grant_history_cycle.size() == RotationRun + RotationLead - 1 &&
            rotation_bad_cycle < grant_history_cycle[0]) begin
          residue_seen = '0;
          for (int index = RotationLead - 1; index < RotationRun + RotationLead - 1; index++) begin
            residue_seen[grant_history_page[index]%Cfg.NumBanks] = 1'b1;
          end
          if (residue_seen != '1) begin
            fail($sformatf("eight grants cover residues %b only", residue_seen));
          end
          rotation_runs++;
        end
      end

      // Page grants
      if (page_grant != '0) begin
        for (int link = 0; link < NumLinks; link++) begin
          if (page_grant[link]) begin
            if (owner[grant_page] != OwnerFree) begin
              fail($sformatf(
                   "page %0d granted to link %0d while owned by %0d",
                   grant_page,
                   link,
                   owner[grant_page]
                   ));
            end
            owner[grant_page] = link;
          end
        end
        if (pop != (grants_since_reset >= InitialSpares)) fail("pop pulse wrong");
        grants_since_reset++;
        model_free--;
      end else if (pop) begin
        fail("pop without a grant");
      end

      // Line writes
      pending_links = 0;
      for (int link = 0; link < NumLinks; link++) begin
        if (page_req[link]) pending_links++;
        // The data of a line taken in the last cycle follows its request.
        if (taken_line[link]) begin
          if (wr_line[link].page != taken_page[link] || wr_line[link].line != taken_page_line[link])
          begin
            fail($sformatf(
                 "link %0d drives line %0d of page %0d after a request for line %0d of page %0d",
                 link,
                 wr_line[link].line,
                 wr_line[link].page,
                 taken_page_line[link],
                 taken_page[link]
                 ));
          end
          index = int'(wr_line[link].page) * PageLines + int'(wr_line[link].line);
          memory_model[index] = wr_line[link].data;
          memory_written[index] = 1'b1;
        end
        taken_line[link] = wr_valid[link] && wr_ready[link];
        if (wr_valid[link] && wr_ready[link]) begin
          if (owner[wr_page[link]] != link) begin
            fail($sformatf(
                 "link %0d writes page %0d owned by %0d", link, wr_page[link], owner[wr_page[link]]
                 ));
          end
          taken_page[link] = wr_page[link];
          taken_page_line[link] = wr_page_line[link];
          if (wr_sec_line[link] == 0) section_first[link*KeyBase+wr_sec[link]] = wr_page[link];
        end
      end
      if (pending_links > max_pending_links) max_pending_links = pending_links;

      // Chain writes
      chain_writes = 0;
      for (int link = 0; link < NumLinks; link++) begin
        if (next_wr_valid[link]) chain_writes++;
        if (next_wr_valid[link] && next_wr_ready[link]) begin
          if (owner[next_wr[link].page] != link || owner[next_wr[link].next] != link) begin
            fail($sformatf(
                 "link %0d chains pages %0d and %0d it does not own",
                 link,
                 next_wr[link].page,
                 next_wr[link].next
                 ));
          end
          chain_next[next_wr[link].page] = next_wr[link].next;
        end
      end
      if (chain_writes > max_chain_writes) max_chain_writes = chain_writes;

      // Section closes
      for (int link = 0; link < NumLinks; link++) begin
        if (close_valid[link]) begin
          key = link * KeyBase + close_sec[link];
          section_len[key] = close_len[link];
          closed_queue.push_back(key);
          sections_closed++;
        end
      end

      // Frees
      if (push != (free_valid && free_ready)) fail("push pulse wrong");
      if (free_valid && free_ready) begin
        if (owner[free_page] != OwnerBuilder) begin
          fail($sformatf("page %0d freed while owned by %0d", free_page, owner[free_page]));
        end
        owner[free_page] = OwnerFree;
        model_free++;
      end

      // Next-pointer reads
      if (next_rd_valid && next_rd_ready) begin
        if (next_check && owner[next_rd.page] != OwnerBuilder) begin
          fail($sformatf(
               "next pointer of page %0d read while owned by %0d", next_rd.page, owner[next_rd.page]
               ));
        end
        next_cycle.push_back(cycle);
        next_expected.push_back(next_rd_expected);
        next_checked.push_back(next_check);
      end
      if (next_rsp_valid) begin
        if (next_cycle.size() == 0) fail("next pointer response without a read");
        if (cycle - next_cycle[0] != Cfg.NextReadLatency) fail("next pointer latency");
        if (next_checked[0] && next_rsp.next !== next_expected[0]) begin
          fail($sformatf("next pointer %0d, expected %0d", next_rsp.next, next_expected[0]));
        end
        void'(next_cycle.pop_front());
        void'(next_expected.pop_front());
        void'(next_checked.pop_front());
      end

      // Reads never delay a line FIFO holding three or more lines
      if (rd_valid && rd_ready) begin
        for (int link = 0; link < NumLinks; link++) begin
          if (wr_valid[link] && fifo_level[link] >= 3 && bank_of(
                  wr_page[link], wr_page_line[link]
              ) == ((int'(rd_req.page) + int'(rd_req.line)) % Cfg.NumBanks)) begin
            fail($sformatf("read granted over link %0d holding %0d lines", link, fifo_level[link]));
          end
        end
      end

      // The rest of a burst keeps its bank only while no FIFO there holds three lines,
      // and a bank that the read does not take is written.
      read_bank = bank_of(rd_req.page, rd_req.line);
      if (rd_valid && read_burst_rest != 0) begin
        for (int link = 0; link < NumLinks; link++) begin
          write_bank = bank_of(wr_page[link], wr_page_line[link]);
          if (wr_valid[link] && fifo_level[link] >= 3 && write_bank == read_bank) begin
            burst_reads_held++;
            if (!bank_writes(read_bank)) begin
              fail($sformatf("bank of link %0d holding %0d lines idle", link, fifo_level[link]));
            end
          end
        end
      end
      if (!rd_valid) begin
        read_burst_rest = 0;
      end else if (rd_ready) begin
        read_burst_rest = (read_burst_rest == 0) ? Cfg.ReadBurst - 1 : read_burst_rest - 1;
      end

      // Line reads
      if (rd_valid && rd_ready) begin
        index = int'(rd_req.page) * PageLines + int'(rd_req.line);
        if (rd_check && !memory_written[index]) fail("read of a line never written");
        if (rd_check && memory_model[index] !== rd_expected) begin
          fail(
              $sformatf(
              "page %0d line %0d written with other data than its section", rd_req.page, rd_req.line
              ));
        end
        read_cycle.push_back(cycle);
        read_expected.push_back(rd_expected);
        read_address.push_back(index);
        read_checked.push_back(rd_check);
      end
      if (rd_rsp_valid) begin
        if (read_cycle.size() == 0) fail("read data without a read");
        if (cycle - read_cycle[0] != Cfg.MemReadLatency) fail("read latency");
        if (read_checked[0] && rd_rsp.data !== read_expected[0]) begin
          fail($sformatf(
               "page %0d line %0d read %h, expected %h",
               read_address[0] / PageLines,
               read_address[0] % PageLines,
               rd_rsp.data,
               read_expected[0]
               ));
        end
        if (read_checked[0]) lines_checked++;
        void'(read_cycle.pop_front());
        void'(read_expected.pop_front());
        void'(read_address.pop_front());
        void'(read_checked.pop_front());
      end
    end
  end

  // BUILDER MODEL
  logic  builder_enable;
  logic  builder_hoard;  // keep pages in the pool instead of freeing them
  logic  builder_abort;
  logic  builder_busy;
  int    discard_percent;
  int    read_gap;
  page_t pool                                                             [$];

  task automatic wait_cycle();
    @(posedge clk);
  endtask

  task automatic next_read(page_t page, page_t expected, logic check);
    @(negedge clk);
    next_rd_valid    = 1'b1;
    next_rd.page     = page;
    next_rd_expected = expected;
    next_check       = check;
    do wait_cycle(); while (!next_rd_ready && !builder_abort);
    @(negedge clk);
    next_rd_valid = 1'b0;
    if (builder_abort) return;
    // The monitor checks the value and the latency.
    repeat (Cfg.NextReadLatency) wait_cycle();
  endtask

  task automatic read_page_lines(int link, int sec, int len, page_t page, int page_index);
    int first_line;
    int last_line;
    int burst;
    first_line = page_index * PageLines;
    last_line  = lines_of(len) - 1;
    if (last_line > first_line + PageLines - 1) last_line = first_line + PageLines - 1;
    burst = 0;
    for (int line = first_line; line <= last_line; line++) begin
      @(negedge clk);
      rd_valid    = 1'b1;
      rd_req.page = page;
      rd_req.line = line_idx_t'(line % PageLines);
      rd_expected = payload_line(link, sec, len, line);
      rd_check    = 1'b1;
      do wait_cycle(); while (!rd_ready && !builder_abort);
      if (builder_abort) break;
      burst++;
      if (burst == Cfg.ReadBurst && read_gap > 0) begin
        @(negedge clk);
        rd_valid = 1'b0;
        repeat (read_gap) wait_cycle();
        burst = 0;
      end
    end
    @(negedge clk);
    rd_valid = 1'b0;
  endtask

  task automatic free_one(page_t page);
    @(negedge clk);
    free_valid = 1'b1;
    free_page  = page;
    do wait_cycle(); while (!free_ready && !builder_abort);
    @(negedge clk);
    free_valid = 1'b0;
  endtask

  task automatic build_section(int key);
    int    link;
    int    sec;
    int    len;
    int    pages_used;
    logic  discard;
    page_t pages[$];
    link = key / KeyBase;
    sec = key % KeyBase;
    len = section_len[key];
    pages_used = (lines_of(len) + PageLines - 1) / PageLines;
    pages.push_back(page_t'(section_first[key]));
    for (int index = 1; index < pages_used; index++) pages.push_back(chain_next[pages[index-1]]);
    foreach (pages[index]) begin
      if (owner[pages[index]] != link) begin
        fail($sformatf(
             "section page %0d owned by %0d, not link %0d", pages[index], owner[pages[index]], link
             ));
      end
      owner[pages[index]] = OwnerBuilder;
    end
    discard = !builder_hoard && ($urandom % 100) < discard_percent;
    for (int index = 0; index < pages_used; index++) begin
      fork
        if (index + 1 < pages_used) next_read(pages[index], pages[index+1], 1'b1);
        if (!discard) read_page_lines(link, sec, len, pages[index], index);
      join
      if (builder_abort) return;
      if (builder_hoard) begin
        owner[pages[index]] = OwnerPool;
        pool.push_back(pages[index]);
      end else begin
        free_one(pages[index]);
        if (builder_abort) return;
      end
    end
    if (discard) sections_discarded++;
    else sections_read++;
  endtask

  initial begin
    builder_busy = 1'b0;
    forever begin
      wait_cycle();
      if (!builder_abort && builder_enable && rst_n && closed_queue.size() != 0) begin
        builder_busy = 1'b1;
        build_section(closed_queue.pop_front());
        builder_busy = 1'b0;
      end
    end
  end

  task automatic free_pool();
    while (pool.size() != 0) begin
      page_t page;
      page = pool.pop_front();
      owner[page] = OwnerBuilder;
      free_one(page);
    end
  endtask

  // SEQUENCING
  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    builder_abort = 1'b1;
    for (int link = 0; link < NumLinks; link++) begin
      feed_len[link].delete();
      feed_gap[link].delete();
      feed_planned[link].delete();
      feed_first[link].delete();
      feed_second[link].delete();
    end
    repeat (3) wait_cycle();
    wait (!builder_busy);
    @(negedge clk);
    rd_valid = 1'b0;
    next_rd_valid = 1'b0;
    free_valid = 1'b0;
    reset_scoreboard();
    pool.delete();
    builder_abort = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_fill();
    while (!fill_done) begin
      if (alloc_fsm != AllocFill && alloc_fsm != AllocSpares) fail("allocator state in the fill");
      wait_cycle();
    end
    if (alloc_fsm != AllocReady) fail($sformatf("allocator state %0d after the fill", alloc_fsm));
    if (int'(free_count) != NumPages - InitialSpares) fail("free count after fill");
    for (int link = 0; link < NumLinks; link++) begin
      if (spare_count[link] != Cfg.SparePages) fail("initial spares missing");
    end
  endtask

  task automatic wait_idle();
    logic idle;
    do begin
      wait_cycle();
      idle = link_idle == '1 && feed_pending() == 0 && sec_valid == '0 && !builder_busy &&
          (closed_queue.size() == 0 || !builder_enable);
    end while (!idle);
    repeat (8) wait_cycle();
  endtask

  // Everything back: every page free or held as a spare
  task automatic final_checks();
    int spares;
    int held;
    wait_idle();
    free_pool();
    repeat (4) wait_cycle();
    spares = 0;
    held   = 0;
    for (int link = 0; link < NumLinks; link++) spares += spare_count[link];
    for (int page = 0; page < NumPages; page++) begin
      if (owner[page] != OwnerFree) held++;
      if (owner[page] != OwnerFree && (owner[page] < 0 || owner[page] >= NumLinks)) begin
        fail($sformatf("page %0d left with owner %0d", page, owner[page]));
      end
    end
    if (held != spares) fail($sformatf("%0d pages held by links, %0d spares", held, spares));
    if (int'(free_count) != NumPages - spares) fail("free count at the end");
    if (sections_read + sections_discarded != sections_closed) fail("sections not built");
  endtask

  // TESTS
  task automatic random_traffic(int rounds, int min_len, int max_len);
    for (int round = 0; round < rounds; round++) begin
      while (int'(free_count) < 150 || feed_pending() > NumLinks) wait_cycle();
      for (int link = 0; link < NumLinks; link++) begin
        feed(link, min_len + int'($urandom % (max_len - min_len + 1)), 0);
      end
    end
  endtask

  // PAGES BY BANK RESIDUE
  // Tests that plan the pages of a section sort the free pool by bank.
  page_t residue_pages[Cfg.NumBanks][$];

  // One-line sections on every link, whose pages the builder model keeps
  task automatic hoard_pages(int rounds);
    builder_hoard = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      wait_idle();
      for (int link = 0; link < NumLinks; link++) feed(link, 1, 0);
    end
    wait_idle();
  endtask

  function automatic void sort_pool();
    page_t page;
    while (pool.size() != 0) begin
      page = pool.pop_front();
      residue_pages[page%Cfg.NumBanks].push_back(page);
    end
  endfunction

  function automatic void return_residue_pages();
    for (int bank = 0; bank < Cfg.NumBanks; bank++) begin
      while (residue_pages[bank].size() != 0) pool.push_back(residue_pages[bank].pop_front());
    end
  endfunction

  // A page of either residue, chosen at random
  function automatic page_t take_page(int residue[2]);
    int choice;
    choice = int'($urandom % 2);
    if (residue_pages[residue[choice]].size() == 0) choice = 1 - choice;
    if (residue_pages[residue[choice]].size() == 0) fail("pool too small");
    return residue_pages[residue[choice]].pop_front();
  endfunction

  task automatic test_full_rate();
    discard_percent = 20;
    read_gap = 2;
    builder_enable = 1'b1;
    random_traffic(24, 200, 1024);
  endtask

  task automatic test_crossings();
    discard_percent = 10;
    read_gap = 2;
    builder_enable = 1'b1;
    for (int round = 0; round < 6; round++) begin
      wait_idle();
      for (int link = 0; link < NumLinks; link++) feed(link, 4 * PageLines * 2 + 40, 0);
    end
    wait_idle();
    $display("crossings: up to %0d chain writes and %0d refill requests waiting at once",
             max_chain_writes, max_pending_links);
  endtask

  task automatic test_short_sections();
    discard_percent = 0;
    read_gap = 0;
    builder_enable = 1'b1;
    for (int round = 0; round < 3; round++) begin
      wait_idle();
      for (int section = 0; section < 8; section++) begin
        for (int link = 0; link < NumLinks; link++) feed(link, WordsPerLine, 0);
      end
    end
  endtask

  task automatic test_r7();
    discard_percent = 10;
    read_gap = 1;
    builder_enable = 1'b1;
    for (int round = 0; round < 12; round++) begin
      while (int'(free_count) < 150 || feed_pending() > NumLinks) wait_cycle();
      for (int link = 0; link < NumLinks; link++) begin
        feed(link, WordsPerPage * (1 + int'($urandom % 3)) + 1 + int'($urandom % 4), 0);
      end
    end
  endtask

  // Twelve links in phase with first pages of one residue. At line 32 links 0 to 10
  // stay on that residue and link 11 moves to the bank of their line 34.
  task automatic test_staircase();
    page_t first;
    page_t second;
    int    residue;
    discard_percent = 0;
    read_gap = 4;
    builder_enable = 1'b1;
    hoard_pages(20);
    builder_hoard = 1'b0;
    sort_pool();

    for (int round = 0; round < 4; round++) begin
      residue = round % Cfg.NumBanks;
      if (residue_pages[residue].size() < 2 * NumLinks ||
          residue_pages[(residue+2)%Cfg.NumBanks].size() < 1) begin
        fail("pool too small");
      end
      wait_idle();
      for (int link = 0; link < NumLinks; link++) begin
        first = residue_pages[residue].pop_front();
        if (link == NumLinks - 1) second = residue_pages[(residue+2)%Cfg.NumBanks].pop_front();
        else second = residue_pages[residue].pop_front();
        owner[first]  = link;
        owner[second] = link;
        feed_planned_section(link, 48 * WordsPerLine, first, second);
      end
    end

    // Unused pages go back to the pool.
    return_residue_pages();
    wait_idle();
    $display("staircase: peak FIFO level of link %0d is %0d", NumLinks - 1, max_level[NumLinks-1]);
  endtask

  // Links in phase on planned pages of two residues only, so lines of many links
  // meet in one bank at the start and again after the page crossing.
  task automatic test_convoy();
    page_t first;
    page_t second;
    int    residue[2];
    discard_percent = 0;
    read_gap = 2;
    builder_enable = 1'b1;
    hoard_pages(30);
    sort_pool();
    for (int round = 0; round < 12; round++) begin
      residue[0] = int'($urandom % Cfg.NumBanks);
      residue[1] = int'($urandom % Cfg.NumBanks);
      wait_idle();
      for (int link = 0; link < NumLinks; link++) begin
        first = take_page(residue);
        second = take_page(residue);
        owner[first] = link;
        owner[second] = link;
        feed_planned_section(link, WordsPerPage + WordsPerLine * int'(1 + $urandom % 31), first,
                             second);
      end
      wait_idle();
      // Pages come back through the builder into the pool.
      sort_pool();
    end
    builder_hoard = 1'b0;
    return_residue_pages();
  endtask

  // Every free page hoarded, the free list refilled one residue after another, then
  // eight one-line sections back to back on all twelve links, three times.
  task automatic test_residue_refill();
    page_t page;
    int    drained;
    discard_percent = 0;
    read_gap = 0;
    builder_enable = 1'b1;
    builder_hoard = 1'b1;
    drained = NumPages - InitialSpares;
    // The drain runs below the grant rate, with a gap after every section.
    for (int round = 0; round < drained / NumLinks; round++) begin
      for (int link = 0; link < NumLinks; link++) feed(link, WordsPerLine, 8);
    end
    for (int link = 0; link < drained % NumLinks; link++) feed(link, WordsPerLine, 8);
    wait_idle();
    if (free_count != 0) fail($sformatf("free count %0d after the drain", free_count));
    if (pool.size() != drained) fail($sformatf("%0d pages hoarded", pool.size()));
    builder_hoard = 1'b0;

    sort_pool();
    for (int residue = 0; residue < Cfg.NumBanks; residue++) begin
      while (residue_pages[residue].size() != 0) begin
        page = residue_pages[residue].pop_front();
        owner[page] = OwnerBuilder;
        free_one(page);
      end
    end
    repeat (8) wait_cycle();
    if (int'(free_count) != drained) fail("free count after the refill");

    for (int round = 0; round < 3; round++) begin
      for (int section = 0; section < 8; section++) begin
        for (int link = 0; link < NumLinks; link++) feed(link, WordsPerLine, 0);
      end
      wait_idle();
    end
    if (sections_read != drained + 3 * 8 * NumLinks) fail("sections missing");
    $display("residue_refill: %0d runs of eight grants checked for rotation", rotation_runs);
    if (rotation_runs == 0) fail("no run of grants met the rotation rule");
  endtask

  // Free pages drained to exactly zero with four links still asking, then refilled.
  task automatic test_drain();
    int rounds;
    discard_percent = 0;
    read_gap = 0;
    builder_enable = 1'b0;
    rounds = (NumPages - InitialSpares) / NumLinks;
    for (int round = 0; round < rounds; round++) begin
      wait_idle();
      for (int link = 0; link < NumLinks; link++) feed(link, WordsPerPage, 0);
    end
    wait_idle();
    for (int link = 0; link < (NumPages - InitialSpares) % NumLinks; link++) begin
      feed(link, WordsPerPage, 0);
    end
    wait_idle();
    if (free_count != 0) fail($sformatf("free count %0d after the drain", free_count));
    for (int link = 0; link < 4; link++) feed(link, WordsPerPage, 0);
    wait_idle();
    repeat (200) begin
      wait_cycle();
      if (page_grant != '0) fail("page granted from an empty free list");
    end
    if (page_req[3:0] != 4'hf) fail("links not waiting for spares");
    builder_enable = 1'b1;
  endtask

  // Continuous reads of written lines at one bank until stream_stop.
  logic stream_stop;

  task automatic read_stream(int addresses[$]);
    int position;
    position = 0;
    while (!stream_stop) begin
      @(negedge clk);
      rd_valid    = 1'b1;
      rd_req.page = page_t'(addresses[position] / PageLines);
      rd_req.line = line_idx_t'(addresses[position] % PageLines);
      rd_expected = memory_model[addresses[position]];
      rd_check    = 1'b1;
      do wait_cycle(); while (!rd_ready);
      position = (position + 1) % addresses.size();
    end
    @(negedge clk);
    rd_valid = 1'b0;
  endtask

  // Burst reads at the bank of a write whose FIFO holds exactly three lines. All pages
  // but the spares are hoarded and link 0 has used its spares, so a three-line
  // section waits in its FIFO until the test frees a page of its choice, whose bank
  // the reads target. Each round frees the page one cycle later in the read bursts.
  task automatic test_read_vs_urgent();
    page_t page;
    int    bank;
    int    addresses[$];
    discard_percent = 0;
    read_gap = 0;
    builder_enable = 1'b1;
    builder_hoard = 1'b1;
    for (int round = 0; round < (NumPages - InitialSpares) / NumLinks; round++) begin
      for (int link = 0; link < NumLinks; link++) feed(link, WordsPerPage, 0);
    end
    for (int link = 0; link < (NumPages - InitialSpares) % NumLinks; link++) begin
      feed(link, WordsPerPage, 0);
    end
    wait_idle();
    if (free_count != 0) fail($sformatf("free count %0d after the drain", free_count));
    repeat (Cfg.SparePages) feed(0, 1, 0);
    wait_idle();
    if (spare_count[0] != 0 || page_req != NumLinks'(1)) fail("link 0 not alone without spares");

    for (int round = 0; round < 2 * Cfg.NumBanks; round++) begin
      builder_enable = 1'b0;
      feed(0, 3 * WordsPerLine, 0);
      while (fifo_level[0] != 3) wait_cycle();
      repeat (2) wait_cycle();
      if (wr_valid[0] || fifo_level[0] != 3) fail("link 0 wrote its section without a spare");
      page = pool.pop_front();
      bank = int'(page) % Cfg.NumBanks;
      addresses.delete();
      foreach (pool[index]) begin
        for (int line = 0; line < PageLines; line++) begin
          if ((int'(pool[index]) + line) % Cfg.NumBanks == bank &&
              memory_written[int'(pool[index])*PageLines+line]) begin
            addresses.push_back(int'(pool[index]) * PageLines + line);
          end
        end
        if (addresses.size() >= 64) break;
      end
      stream_stop = 1'b0;
      fork
        read_stream(addresses);
        begin
          repeat (round) wait_cycle();
          owner[page] = OwnerBuilder;
          free_one(page);
          while (fifo_level[0] != 0) wait_cycle();
          repeat (4) wait_cycle();
          stream_stop = 1'b1;
        end
      join
      builder_enable = 1'b1;
      wait_idle();
    end
    builder_hoard = 1'b0;
    $display("read_vs_urgent: %0d burst reads held off by a FIFO of three lines", burst_reads_held);
    if (burst_reads_held == 0) fail("no burst read met a FIFO of three lines at its bank");
  endtask

  // Reset under traffic, then a read and a next read in the first cycle after it
  // and a section start in the first cycle after fill_done.
  task automatic test_reset();
    discard_percent = 20;
    read_gap = 2;
    builder_enable = 1'b1;
    random_traffic(4, 200, 1024);
    repeat (300 + $urandom % 100) wait_cycle();
    do_reset();
    next_check    = 1'b0;
    rd_check      = 1'b0;
    rd_valid      = 1'b1;
    rd_req.page   = page_t'($urandom);
    rd_req.line   = line_idx_t'($urandom);
    next_rd_valid = 1'b1;
    next_rd.page  = page_t'($urandom);
    fork
      begin
        do wait_cycle(); while (!rd_ready);
        @(negedge clk);
        rd_valid = 1'b0;
      end
      begin
        do wait_cycle(); while (!next_rd_ready);
        @(negedge clk);
        next_rd_valid = 1'b0;
      end
    join
    while (!fill_done) wait_cycle();
    wait_fill();
    for (int link = 0; link < NumLinks; link++) feed(link, 300, 0);
    random_traffic(6, 100, 800);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    builder_enable = 1'b0;
    builder_hoard = 1'b0;
    builder_abort = 1'b0;
    lines_checked = 0;
    rotation_runs = 0;
    max_chain_writes = 0;
    max_pending_links = 0;
    burst_reads_held = 0;
    stream_stop = 1'b0;
    rd_valid = 1'b0;
    rd_check = 1'b1;
    next_check = 1'b1;
    next_rd_valid = 1'b0;
    free_valid = 1'b0;
    rd_req = '0;
    next_rd = '0;
    free_page = '0;
    start("full_rate", "mem_");
    reset_scoreboard();
    repeat (3) wait_cycle();
    @(negedge clk);
    rst_n = 1'b1;
    wait_fill();

    case (test)
      "full_rate": test_full_rate();
      "crossings": test_crossings();
      "short_sections": test_short_sections();
      "r7": test_r7();
      "staircase": test_staircase();
      "drain": test_drain();
      "convoy": test_convoy();
      "reset": test_reset();
      "read_vs_urgent": test_read_vs_urgent();
      "residue_refill": test_residue_refill();
      default: fail($sformatf("unknown test %s", test));
    endcase

    builder_enable = 1'b1;
    final_checks();
    if (lines_checked == 0 && test != "drain") fail("no line was read back");
    $display("%0d sections, %0d read, %0d discarded, %0d lines checked, peak FIFO levels:",
             sections_closed, sections_read, sections_discarded, lines_checked);
    for (int link = 0; link < NumLinks; link++) $write(" %0d", max_level[link]);
    $display("");
    finish_test();
  end

endmodule
