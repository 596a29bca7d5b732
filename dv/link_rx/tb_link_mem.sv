// Page allocator and event memory model: grants pages, records chain and line writes.
module tb_link_mem (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  page_req,
    output logic                  page_grant,
    output tev_pkg::page_t        grant_page,
    input  logic                  next_wr_valid,
    input  tev_pkg::next_wr_t     next_wr,
    output logic                  next_wr_ready,
    input  logic                  mem_wr_valid,
    input  tev_pkg::mem_wr_req_t  mem_wr,
    output logic                  mem_wr_ready,
    input  tev_pkg::mem_wr_line_t mem_wr_line,    // line of the request of the last cycle
    output int unsigned           spare_pages,    // granted and not yet written
    output int unsigned           used_pages      // written and not yet released
);

  import tb_link_rx_pkg::*;
  import tev_tb_report_pkg::*;

  int unsigned    free_list      [$];
  int unsigned    release_index;
  int unsigned    write_count;
  int unsigned    grant_wait;
  int unsigned    stall_run;
  logic           grant_armed;
  logic           line_requested;
  logic           line_taken;
  tev_pkg::bank_t requested_bank;

  // Grants follow the request in the same cycle, as the allocator's grant does.
  assign page_grant = page_req && grant_armed;

  // PAGE GRANTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_list.delete();
      for (int page = 0; page < NumPages; page++) begin
        free_list.push_back(page);
        page_state[page]   = PageFree;
        next_written[page] = 1'b0;
        for (int line = 0; line < PageLines; line++) mem_written[page][line] = 1'b0;
      end
      release_index = 0;
      write_count   = 0;
      spare_pages   = 0;
      used_pages    = 0;
      grant_wait    = 0;
      grant_armed   <= 1'b0;
      grant_page    <= '0;
      next_wr_ready <= 1'b0;
      mem_wr_ready  <= 1'b0;
      stall_run = 0;
      line_requested = 1'b0;
      line_taken = 1'b0;
    end else begin
      int unsigned pick;

      // grant of this cycle
      if (page_grant) begin
        if (page_state[grant_page] != PageFree)
          error($sformatf("page %0d granted twice", grant_page));
        page_state[grant_page] = PageSpare;
        spare_pages++;
        grant_wait = rng_range(StreamMem, 0, cfg_grant_delay_max);
      end else if (grant_wait != 0) begin
        grant_wait--;
      end
      if (page_grant || !grant_armed) begin
        if (grant_wait == 0 && free_list.size() != 0) begin
          pick = rng(StreamMem) % free_list.size();
          grant_page <= 9'(free_list[pick]);
          free_list.delete(pick);
          grant_armed <= 1'b1;
        end else begin
          grant_armed <= 1'b0;
        end
      end

      // chain writes
      if (next_wr_valid && next_wr_ready) begin
        if (page_state[next_wr.page] != PageUsed || !mem_written[next_wr.page][PageLines-1])
          error($sformatf("chain write from page %0d that is not full", next_wr.page));
        if (page_state[next_wr.next] != PageUsed || !mem_written[next_wr.next][0])
          error($sformatf("chain write to page %0d that is not started", next_wr.next));
        if (next_written[next_wr.page])
          error($sformatf("second chain write from page %0d", next_wr.page));
        next_page[next_wr.page] = next_wr.next;
        next_written[next_wr.page] = 1'b1;
      end

      // line writes
      // The line follows its request by one cycle and is checked at the falling edge.
      line_requested = mem_wr_valid;
      line_taken = mem_wr_valid && mem_wr_ready;
      requested_bank = mem_wr.bank;

      // pages of checked sections return
      while (release_index < release_list.size()) begin
        int unsigned page;
        page = release_list[release_index];
        if (page_state[page] != PageUsed) error($sformatf("page %0d released but not used", page));
        page_state[page]   = PageFree;
        next_written[page] = 1'b0;
        for (int line = 0; line < PageLines; line++) mem_written[page][line] = 1'b0;
        free_list.push_back(page);
        used_pages--;
        release_index++;
      end

      // ready with random stalls, never longer than cfg_mem_stall_max in a row
      if (stall_run >= cfg_mem_stall_max || rng_percent(StreamMem, cfg_mem_ready_percent)) begin
        mem_wr_ready <= 1'b1;
        stall_run = 0;
      end else begin
        mem_wr_ready <= 1'b0;
        stall_run++;
      end
      next_wr_ready <= rng_percent(StreamMem, cfg_next_ready_percent);
    end
  end

  // LINE WRITES
  always @(negedge clk) begin
    if (rst_n) begin
      // A line of page p at line l is stored in bank (p + l) mod 8, and a request
      // names that bank while it is valid, taken or not.
      if (line_requested &&
      int'(requested_bank) != (int'(mem_wr_line.page) + int'(mem_wr_line.line)) % NumBanks)
        error($sformatf(
              "line %0d of page %0d requested at bank %0d",
              mem_wr_line.line,
              mem_wr_line.page,
              requested_bank
              ));

      // A section starts at line 1 of a spare page, and a crossing at line 0. Line 0
      // of a first page is the close line, written after the last data line.
      if (line_taken) begin
        if (page_state[mem_wr_line.page] == PageSpare) begin
          if (mem_wr_line.line > 1)
            error($sformatf("line %0d written to spare page %0d", mem_wr_line.line, mem_wr_line.page
                  ));
          page_state[mem_wr_line.page] = PageUsed;
          page_first[mem_wr_line.page] = mem_wr_line.line == 1;
          spare_pages--;
          used_pages++;
        end else if (page_state[mem_wr_line.page] != PageUsed) begin
          error($sformatf("line %0d written to free page %0d", mem_wr_line.line, mem_wr_line.page));
        end else if (mem_wr_line.line == 0) begin
          if (!page_first[mem_wr_line.page])
            error($sformatf("close line written to page %0d, not a first page", mem_wr_line.page));
        end else if (!mem_written[mem_wr_line.page][mem_wr_line.line-1] ||
                   (page_first[mem_wr_line.page] && mem_written[mem_wr_line.page][0])) begin
          error($sformatf(
                "line %0d of page %0d written out of order", mem_wr_line.line, mem_wr_line.page));
        end
        if (mem_written[mem_wr_line.page][mem_wr_line.line])
          error($sformatf("line %0d of page %0d written twice", mem_wr_line.line, mem_wr_line.page
                ));
        mem_line[mem_wr_line.page][mem_wr_line.line] = mem_wr_line.data;
        mem_written[mem_wr_line.page][mem_wr_line.line] = 1'b1;
        mem_order[mem_wr_line.page][mem_wr_line.line] = write_count;
        write_count++;
      end
    end
  end

endmodule
