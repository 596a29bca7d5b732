// Twelve link receivers in phase on the page allocator and the memory arbiter.
module tb_link_burst;

  import tev_pkg::*;
  import tev_tb_report_pkg::*;

  localparam tev_cfg_t Cfg = TevCfgDefault;
  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumEvents = Cfg.NumSlots;
  localparam int unsigned NumMacros = 3;  // descriptor store macros, link mod 3
  localparam int unsigned LevelWidth = $clog2(Cfg.LineFifoDepth + 1);
  localparam int unsigned Cap = 124;  // claim of one page with the close line
  localparam int unsigned ReturnBound = 48;  // unused claim after the closing word
  localparam int unsigned PageLines = Cfg.PageLines;
  localparam logic [23:0] FirstEvt = 24'h3A_FFFC;  // crosses bits 23:16 in the burst
  localparam logic [11:0] FirstBc = 12'd3560;  // wraps at the orbit length

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic in_enable;

  tev_tb_clock u_clock (.clk(clk));

  // LINKS
  link_in_t                      link_in       [NumLinks];
  link_exp_t                     exp;
  link_pos_t    [  NumLinks-1:0] pos;
  link_cur_t                     cur           [NumLinks];
  logic         [  NumLinks-1:0] adv;
  logic         [  NumLinks-1:0] page_req;
  logic         [  NumLinks-1:0] page_grant;
  page_t                         grant_page;
  logic         [  NumLinks-1:0] next_wr_valid;
  next_wr_t                      next_wr       [NumLinks];
  logic         [  NumLinks-1:0] next_wr_ready;
  logic         [  NumLinks-1:0] mem_wr_valid;
  mem_wr_req_t                   mem_wr        [NumLinks];
  mem_wr_line_t                  mem_wr_line   [NumLinks];
  logic         [  NumLinks-1:0] mem_wr_ready;
  logic         [LevelWidth-1:0] fifo_level    [NumLinks];
  logic         [  NumLinks-1:0] close_valid;
  sec_close_t                    close         [NumLinks];
  logic         [  NumLinks-1:0] close_ready;
  logic         [  NumLinks-1:0] reset_active;
  link_ev_t                      events        [NumLinks];
  fsm_state_t                    fsm           [NumLinks];

  logic         [  NumLinks-1:0] assembly_used;

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    assign assembly_used[link] = u_link.u_store.assembly_count != '0;
    assign adv[link] = u_link.adv;

    tev_link_rx #(
        .Cfg(Cfg)
    ) u_link (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_enable    (in_enable),
        .cap          (sec_len_t'(Cap)),
        .bc_offset    ('0),
        .orbit_len    (bc_cnt_t'(3564)),
        .reset_req    (1'b0),
        .reset_active (reset_active[link]),
        .link_in      (link_in[link]),
        .exp          (exp),
        .pos          (pos[link]),
        .cur          (cur[link]),
        .page_req     (page_req[link]),
        .page_grant   (page_grant[link]),
        .grant_page   (grant_page),
        .next_wr_valid(next_wr_valid[link]),
        .next_wr      (next_wr[link]),
        .next_wr_ready(next_wr_ready[link]),
        .mem_wr_valid (mem_wr_valid[link]),
        .mem_wr       (mem_wr[link]),
        .mem_wr_ready (mem_wr_ready[link]),
        .fifo_level   (fifo_level[link]),
        .mem_line     (mem_wr_line[link]),
        .close_valid  (close_valid[link]),
        .close        (close[link]),
        .close_ready  (close_ready[link]),
        .events       (events[link]),
        .fsm          (fsm[link])
    );
  end

  // PAGE ALLOCATOR
  logic         free_valid;
  page_t        free_page;
  logic         free_ready;
  logic         fill_done;
  page_count_t  free_count;
  logic         next_rd_ready;
  logic         next_rsp_valid;
  next_rd_rsp_t next_rsp;
  logic         pop;
  logic         push;
  fsm_state_t   alloc_fsm;

  tev_page_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .page_req      (page_req),
      .page_grant    (page_grant),
      .grant_page    (grant_page),
      .next_wr_valid (next_wr_valid),
      .next_wr       (next_wr),
      .next_wr_ready (next_wr_ready),
      .next_rd_valid (1'b0),
      .next_rd       ('0),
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

  // MEMORY ARBITER
  // The read stream stands in for the builder: bursts of four lines at the readout
  // rate of half a line a cycle.
  logic        rd_valid;
  mem_rd_req_t rd_req;
  logic        rd_ready;
  logic        rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;

  tev_mem_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (mem_wr_valid),
      .wr_req      (mem_wr),
      .wr_ready    (mem_wr_ready),
      .fifo_level  (fifo_level),
      .wr_line     (mem_wr_line),
      .rd_valid    (rd_valid),
      .rd_req      (rd_req),
      .rd_ready    (rd_ready),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp      (rd_rsp)
  );

  int unsigned read_credit;
  bit          reads_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_req   <= '0;
      read_credit = 0;
    end else begin
      if (rd_valid && rd_ready) begin
        rd_req.line <= rd_req.line + 1'b1;
        if (rd_req.line[1:0] == 2'd3) rd_req.page <= page_t'($urandom % Cfg.NumPages);
      end
      if (reads_on && read_credit < 8) read_credit++;
      if (rd_valid && rd_ready) read_credit -= 2;
      rd_valid <= reads_on && (read_credit >= 2 || (rd_valid && !rd_ready));
    end
  end

  // EXPECTED EVENTS
  // Every event is queued in slot order before the burst, and the links load their
  // copies from the model's bus. Eight events fill the eight slots once, so no close
  // frees a slot.
  tb_link_exp #(
      .NumLinks(NumLinks)
  ) u_exp (
      .clk             (clk),
      .rst_n           (rst_n),
      .adv             (adv),
      .pos             (pos),
      .exp             (exp),
      .close_taken     (1'b0),
      .bus_busy_percent(0),
      .bus_busy_run    (0)
  );

  function automatic logic [23:0] evt_of(int unsigned index);
    return FirstEvt + 24'(index);
  endfunction

  function automatic logic [11:0] bc_of(int unsigned index);
    int unsigned sum;
    sum = (32'(FirstBc) + index * 7) % 3564;
    return 12'(sum);
  endfunction

  // Each loaded copy holds the link's expected event or the one after it.
  function automatic bit copy_ok(int unsigned link, int unsigned copy);
    int unsigned index;
    bit          evt_ok;
    bit          bc_ok;
    index  = u_exp.advanced[link] + ((copy == 32'(cur[link].copy)) ? 0 : 1);
    evt_ok = cur[link].evt[copy] == evt_of(index);
    bc_ok  = cur[link].bc[copy] == bc_of(index);
    return index < NumEvents && evt_ok && bc_ok;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned link = 0; link < NumLinks; link++) begin
        for (int unsigned copy = 0; copy < 2; copy++) begin
          if (cur[link].loaded[copy] && !copy_ok(link, copy))
            error($sformatf("link %0d: copy %0d differs from its event", link, copy));
        end
      end
    end
  end

  // LINK WORDS
  // All twelve links send the same word sequence in the same cycles: per event a
  // HEADER, the event and bunch counter words and one payload word, then the END pair
  // or, with NO_END, the next event's HEADER. The last section ends on its END pair.
  bit          no_end;
  int unsigned close_presented[NumLinks][NumEvents];  // cycle of the closing word
  int unsigned cycle;

  function automatic link_word_t payload_of(int unsigned link, int unsigned index);
    return {4'hA, 4'(link), 4'(index), 4'h5};
  endfunction

  // A word driven now is presented in cycle + 1.
  task automatic send_word(int unsigned event_index, bit ctrl, link_word_t data, bit payload);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      link_in[link].valid    = 1'b1;
      link_in[link].ctrl     = ctrl;
      link_in[link].code_err = 1'b0;
      link_in[link].data     = payload ? payload_of(link, event_index) : data;
    end
    @(negedge clk);
  endtask

  task automatic send_burst();
    for (int unsigned index = 0; index < NumEvents; index++) begin
      if (index != 0 && no_end) begin
        for (int unsigned link = 0; link < NumLinks; link++)
        close_presented[link][index-1] = cycle + 1;
      end
      send_word(index, 1'b1, {CTRL_HEADER, 4'h0, evt_of(index) [23:16]}, 1'b0);
      send_word(index, 1'b0, evt_of(index) [15:0], 1'b0);
      send_word(index, 1'b0, {4'h0, bc_of(index)}, 1'b0);
      send_word(index, 1'b0, '0, 1'b1);
      if (!no_end || index + 1 == NumEvents) begin
        send_word(index, 1'b1, EndWord, 1'b0);
        for (int unsigned link = 0; link < NumLinks; link++)
        close_presented[link][index] = cycle + 1;
        send_word(index, 1'b1, EndWord, 1'b0);
      end
    end
    for (int unsigned link = 0; link < NumLinks; link++) link_in[link] = '0;
  endtask

  // MEMORY SNOOP
  // Every line write that the arbiter takes, by page and line. The line follows its
  // request by one cycle and is recorded at the falling edge.
  line_data_t                 mem_line   [Cfg.NumPages] [PageLines];
  bit                         mem_written[Cfg.NumPages] [PageLines];
  int unsigned                mem_owner  [Cfg.NumPages];
  logic        [NumLinks-1:0] line_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_taken <= '0;
    end else begin
      line_taken <= mem_wr_valid & mem_wr_ready;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (line_taken[link]) begin
          if (mem_written[mem_wr_line[link].page][mem_wr_line[link].line])
            error($sformatf(
                  "link %0d: line %0d of page %0d written twice",
                  link,
                  mem_wr_line[link].line,
                  mem_wr_line[link].page
                  ));
          mem_line[mem_wr_line[link].page][mem_wr_line[link].line] = mem_wr_line[link].data;
          mem_written[mem_wr_line[link].page][mem_wr_line[link].line] = 1'b1;
          mem_owner[mem_wr_line[link].page] = link;
        end
      end
    end
  end

  // DESCRIPTOR STORE
  // Each macro takes one close a cycle, round robin over its four links.
  int unsigned macro_next[NumMacros];

  always_comb begin
    close_ready = '0;
    for (int unsigned macro = 0; macro < NumMacros; macro++) begin
      bit taken;
      taken = 1'b0;
      for (int unsigned step = 0; step < NumLinks / NumMacros; step++) begin
        int unsigned link;
        link = macro + NumMacros * ((macro_next[macro] + step) % (NumLinks / NumMacros));
        if (!taken && close_valid[link]) begin
          close_ready[link] = 1'b1;
          taken = 1'b1;
        end
      end
    end
  end

  // RECEIVED CLOSES
  int unsigned closes_checked;
  int unsigned closes_of                                                              [NumLinks];
  int unsigned free_queue                                                             [       $];
  int unsigned max_places;  // lines in the FIFO and the assembly register of one link
  int unsigned max_return;  // closing word to close taken
  int unsigned max_wait_link;

  function automatic logic [31:0] section_crc(link_word_t word);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    crc = tb_link_rx_pkg::ref_crc_byte(crc, word[7:0]);
    crc = tb_link_rx_pkg::ref_crc_byte(crc, word[15:8]);
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      crc = tb_link_rx_pkg::ref_crc_byte(crc, 8'h00);
      crc = tb_link_rx_pkg::ref_crc_byte(crc, 8'h20);
    end
    return ~crc;
  endfunction

  function automatic void check_close(int unsigned link, sec_close_t actual);
    int unsigned index;
    int unsigned page;
    int unsigned latency;
    close_line_t close_line;
    sec_flags_t  flags;
    string       name;
    index = closes_of[link];
    name  = $sformatf("link %0d close %0d", link, index);
    if (index >= NumEvents) begin
      error($sformatf("%s: more closes than events", name));
      return;
    end
    latency = cycle - close_presented[link][index];
    if (latency > max_return) begin
      max_return    = latency;
      max_wait_link = link;
    end
    if (latency > ReturnBound)
      error($sformatf("%s: taken %0d cycles after its closing word", name, latency));
    if (32'(actual.slot) != index) error($sformatf("%s: slot %0d", name, actual.slot));
    if (!actual.rec.has_data || actual.rec.flags != '0 || actual.claim_return != '0)
      error($sformatf(
            "%s: data %0d flags %02h claim %0d, expected 1, 00, 0",
            name,
            actual.rec.has_data,
            actual.rec.flags,
            actual.claim_return
            ));
    page = 32'(actual.rec.first_page);
    if (!mem_written[page][0] || !mem_written[page][1] || mem_owner[page] != link) begin
      error($sformatf("%s: page %0d holds no section of this link", name, page));
      return;
    end
    for (int unsigned line = 2; line < PageLines; line++) begin
      if (mem_written[page][line])
        error($sformatf("%s: line %0d of page %0d written", name, line, page));
    end
    if (mem_line[page][1] != line_data_t'(payload_of(link, index)))
      error($sformatf("%s: data line %016h", name, mem_line[page][1]));
    flags = '0;
    flags[FLAG_NO_END] = no_end && index + 1 < NumEvents;
    close_line = close_line_t'(mem_line[page][0]);
    if (close_line.zero != '0 || close_line.flags != flags || close_line.len != sec_len_t'(1) ||
        close_line.crc != section_crc(
            payload_of(link, index)
        ))
      error($sformatf("%s: close line %016h", name, mem_line[page][0]));
    for (int unsigned line = 0; line < PageLines; line++) mem_written[page][line] = 1'b0;
    free_queue.push_back(page);
    closes_of[link]++;
    closes_checked++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closes_checked = 0;
      max_places     = 0;
      max_return     = 0;
      max_wait_link  = 0;
      cycle          = 0;
      free_valid <= 1'b0;
      free_page  <= '0;
      for (int unsigned macro = 0; macro < NumMacros; macro++) macro_next[macro] = 0;
      for (int unsigned link = 0; link < NumLinks; link++) closes_of[link] = 0;
    end else begin
      cycle++;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        int unsigned places;
        places = 32'(fifo_level[link]) + 32'(assembly_used[link]);
        if (places > max_places) max_places = places;
        if (close_valid[link] && close_ready[link]) begin
          check_close(link, close[link]);
          macro_next[link%NumMacros] = link / NumMacros + 1;
        end
      end
      // checked pages go back to the free list, one a cycle
      if (!free_valid || free_ready) begin
        free_valid <= free_queue.size() != 0;
        if (free_queue.size() != 0) free_page <= page_t'(free_queue.pop_front());
      end
    end
  end

  // RUN
  initial begin
    start("end", "link_burst_");
    case (test)
      "end": no_end = 1'b0;
      "no_end": no_end = 1'b1;
      default: fail($sformatf("unknown test %s", test));
    endcase
    for (int unsigned index = 0; index < NumEvents; index++) begin
      void'(tb_link_rx_pkg::define_event(evt_of(index), bc_of(index), 1'b1));
    end
    tb_link_rx_pkg::ev_release = NumEvents;
    reads_on = 1'b0;
    in_enable = 1'b0;
    for (int unsigned link = 0; link < NumLinks; link++) link_in[link] = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_enable = 1'b1;
    wait (fill_done);
    repeat (10) @(negedge clk);
    if (page_req != '0) error("spare pages still owed after the fill");
    reads_on = 1'b1;
    repeat (20) @(negedge clk);
    if (tb_link_rx_pkg::ev_queued != NumEvents)
      error($sformatf("%0d events queued before the burst", tb_link_rx_pkg::ev_queued));

    send_burst();
    fork
      wait (closes_checked == NumLinks * NumEvents);
      begin
        repeat (watchdog_cycles(2000)) @(posedge clk);
        error($sformatf("watchdog: %0d of %0d closes", closes_checked, NumLinks * NumEvents));
      end
    join_any
    disable fork;
    reads_on = 1'b0;
    repeat (200) @(negedge clk);

    if (page_req != '0) error("spare pages not refilled at the end");
    if (free_queue.size() != 0 || free_count != page_count_t'(Cfg.NumPages - NumLinks * Cfg.SparePages))
      error($sformatf("%0d pages free at the end", free_count));
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (u_exp.advanced[link] != NumEvents || closes_of[link] != NumEvents)
        error($sformatf(
              "link %0d: %0d advances, %0d closes", link, u_exp.advanced[link], closes_of[link]));
    end
    $display(
        "%s: %0d closes, at most %0d lines held by one link, closes taken at most %0d cycles after the closing word (link %0d)",
        test, closes_checked, max_places, max_return, max_wait_link);
    finish_test();
  end

endmodule
