// Descriptor store model: takes section closes with random ready and checks them.
module tb_link_desc (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                close_valid,
    input  tev_pkg::sec_close_t close,
    output logic                close_ready,
    output int unsigned         closes_checked
);

  import tb_link_rx_pkg::*;
  import tev_tb_report_pkg::*;

  bit          verbose;
  int unsigned wait_cycles;  // cycles a close has waited for ready

  initial verbose = $test$plusargs("VERBOSE");

  // SECTION CHECK
  // Reads the close line and the section back through its chain and hands its pages
  // back. The record of a close with data carries its first page, and the close line
  // at line 0 of that page carries flags, length and CRC.
  function automatic void check_close(tev_pkg::sec_close_t actual);
    close_t               expected;
    tev_pkg::close_line_t close_line;
    int unsigned          page;
    int unsigned          lines;
    int unsigned          pages;
    int unsigned          close_order;
    string                name;
    if (closes_checked >= expected_close.size()) begin
      error($sformatf(
            "unexpected close of slot %0d data %0d flags %02h",
            actual.slot,
            actual.rec.has_data,
            actual.rec.flags
            ));
      return;
    end
    expected = expected_close[closes_checked];
    name = $sformatf("close %0d (event %0d)", closes_checked, expected.event_index);
    if (verbose)
      $display(
          "%0t %s: slot %0d data %0d page %0d flags %02h claim %0d",
          $time,
          name,
          actual.slot,
          actual.rec.has_data,
          actual.rec.first_page,
          actual.rec.flags,
          actual.claim_return
      );
    if (32'(actual.slot) != expected.slot)
      error($sformatf("%s: slot %0d, expected %0d", name, actual.slot, expected.slot));
    if (32'(actual.claim_return) != expected.claim_return)
      error($sformatf(
            "%s: claim return %0d, expected %0d", name, actual.claim_return, expected.claim_return
            ));
    if (actual.rec.has_data != (expected.len != 0)) begin
      error($sformatf(
            "%s: has_data %0d, expected length %0d", name, actual.rec.has_data, expected.len));
      return;
    end
    if (expected.len == 0) begin
      if (actual.rec.flags != expected.flags)
        error($sformatf("%s: flags %02h, expected %02h", name, actual.rec.flags, expected.flags));
      return;
    end
    if (actual.rec.flags != '0)
      error($sformatf("%s: record flags %02h with data", name, actual.rec.flags));

    // close line
    page = 32'(actual.rec.first_page);
    if (page_state[page] != PageUsed || !page_first[page] || !mem_written[page][0]) begin
      error($sformatf("%s: no close line in page %0d", name, page));
      return;
    end
    close_line  = tev_pkg::close_line_t'(mem_line[page][0]);
    close_order = mem_order[page][0];
    if (close_line.zero != '0)
      error($sformatf("%s: close line bits 63:52 are %03h", name, close_line.zero));
    if (32'(close_line.len) != expected.len)
      error($sformatf("%s: len %0d, expected %0d", name, close_line.len, expected.len));
    if (close_line.flags != expected.flags)
      error($sformatf("%s: flags %02h, expected %02h", name, close_line.flags, expected.flags));
    if (close_line.crc != expected.crc)
      error($sformatf("%s: crc %08h, expected %08h", name, close_line.crc, expected.crc));

    // payload through the chain, from line 1 of the first page
    lines = 1 + (expected.len + 3) / 4;
    pages = (lines + PageLines - 1) / PageLines;
    for (int unsigned page_index = 0; page_index < pages; page_index++) begin
      if (page_state[page] != PageUsed) begin
        error($sformatf("%s: page %0d of the chain is not in use", name, page));
        return;
      end
      for (int unsigned line = (page_index == 0) ? 1 : 0; line < PageLines; line++) begin
        int unsigned line_index;
        line_index = page_index * PageLines + line;
        if (line_index < lines) begin
          if (!mem_written[page][line]) begin
            error($sformatf("%s: line %0d of page %0d not written", name, line, page));
            return;
          end
          if (mem_order[page][line] > close_order)
            error($sformatf(
                  "%s: line %0d of page %0d written after the close line", name, line, page));
          for (int unsigned lane = 0; lane < 4; lane++) begin
            int unsigned word;
            logic [15:0] value;
            word  = (line_index - 1) * 4 + lane;
            value = mem_line[page][line][16*lane+:16];
            if (word < expected.len) begin
              if (value != expected_payload[expected.payload_offset+word])
                error($sformatf(
                      "%s: word %0d is %04h, expected %04h",
                      name,
                      word,
                      value,
                      expected_payload[expected.payload_offset+word]
                      ));
            end else if (value != 16'h0000) begin
              error($sformatf("%s: unused lane %0d of the last line is %04h", name, lane, value));
            end
          end
        end else if (mem_written[page][line]) begin
          error($sformatf("%s: line %0d of page %0d written past the section", name, line, page));
        end
      end
      release_list.push_back(page);
      if (page_index + 1 < pages) begin
        if (!next_written[page]) begin
          error($sformatf("%s: no chain write from page %0d", name, page));
          return;
        end
        page = 32'(next_page[page]);
      end else if (next_written[page]) begin
        error($sformatf("%s: chain write from its last page %0d", name, page));
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closes_checked = 0;
      wait_cycles = 0;
      close_ready <= 1'b0;
    end else begin
      if (close_valid && close_ready) begin
        check_close(close);
        closes_checked++;
      end
      // The descriptor store takes a waiting close within cfg_desc_wait_max cycles.
      if (close_valid && !close_ready) wait_cycles++;
      else wait_cycles = 0;
      close_ready <= rng_percent(
          StreamDesc, cfg_desc_ready_percent
      ) || wait_cycles >= cfg_desc_wait_max;
    end
  end

endmodule
