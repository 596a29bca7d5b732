// Link line packing, line FIFO, page write stage, close lines and ordered section closes.
module tev_link_store #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type mem_wr_req_t = tev_pkg::mem_wr_req_t,
    parameter type mem_wr_line_t = tev_pkg::mem_wr_line_t,
    parameter type next_wr_t = tev_pkg::next_wr_t,
    parameter type sec_close_t = tev_pkg::sec_close_t,
    localparam int unsigned LevelWidth = $clog2(Cfg.LineFifoDepth + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  tev_pkg::sec_len_t                    cap,
    // words and closes from the parser
    input  logic                                 word_valid,
    input  tev_pkg::link_word_t                  word_data,
    input  logic                                 word_first,
    input  logic                                 word_hold,
    input  logic                                 word_drop,
    input  logic                                 close_push,
    input  tev_pkg::slot_t                       close_slot,
    input  tev_pkg::sec_flags_t                  close_flags,
    input  logic                                 close_enabled,
    input  logic                                 close_data,
    input  logic                                 data_valid,
    input  tev_pkg::sec_len_t                    data_len,
    input  tev_pkg::crc_t                        data_crc,
    input  tev_pkg::sec_flags_t                  data_flags,
    output logic                                 idle,
    // spare refills
    output logic                                 page_req,
    input  logic                                 page_grant,
    input  tev_pkg::page_t                       grant_page,
    // chain writes
    output logic                                 next_wr_valid,
    output next_wr_t                             next_wr,
    input  logic                                 next_wr_ready,
    // line writes
    output logic                                 mem_wr_valid,
    output mem_wr_req_t                          mem_wr,
    input  logic                                 mem_wr_ready,
    output logic                [LevelWidth-1:0] fifo_level,
    output mem_wr_line_t                         mem_line,
    // section close
    output logic                                 close_valid,
    output sec_close_t                           close,
    input  logic                                 close_ready
);

  import tev_pkg::*;

  localparam int unsigned LaneWidth = $clog2(WordsPerLine + 1);
  // lines of a section at the largest cap, line 0 included
  localparam int unsigned SecLinesWidth = $clog2(TevCfgDefault.MaxCapWords / WordsPerLine + 2);
  localparam int unsigned LineDepth = Cfg.LineFifoDepth;
  localparam int unsigned LinePtrWidth = (LineDepth > 1) ? $clog2(LineDepth) : 1;
  localparam int unsigned SpareDepth = Cfg.SparePages;
  localparam int unsigned SparePtrWidth = (SpareDepth > 1) ? $clog2(SpareDepth) : 1;
  localparam int unsigned SpareWidth = $clog2(SpareDepth + 1);
  localparam int unsigned RecordDepth = Cfg.NumSlots;
  localparam int unsigned RecordPtrWidth = $clog2(RecordDepth);
  localparam int unsigned RecordCountWidth = $clog2(RecordDepth + 1);
  localparam int unsigned FlagsWidth = $bits(sec_flags_t);
  localparam int unsigned BankSelWidth = $clog2(Cfg.NumBanks);

  typedef logic [SecLinesWidth-1:0] sec_lines_t;
  typedef logic [BankSelWidth-1:0] bank_sel_t;

  typedef struct packed {
    logic       close;  // close line of a section, written to line 0 of its first page
    line_data_t data;
  } line_entry_t;

  if (RecordDepth != 1 << RecordPtrWidth) begin : g_depth_check
    $error("tev_link_store: NumSlots must be a power of two");
  end
  if (FlagsWidth + 1 > PageWidth) begin : g_field_check
    $error("tev_link_store: a record field holds a page or the flags and mask bit");
  end

  // ASSEMBLY REGISTER
  // One line of up to four words, or the close line of the section before. A finished
  // line waits here while the FIFO is full, one more line of buffering. A partial line
  // is flushed by a close with data, and also by a close while no word is held: a
  // section opened by a header ahead by one can end in the cycle of its MISSING close,
  // and its own close comes a cycle later.
  link_word_t  [WordsPerLine-1:0] assembly_word;
  logic        [   LaneWidth-1:0] assembly_count;
  logic                           assembly_flushed;  // last line of a section, partial
  logic                           assembly_close;
  logic                           assembly_done;
  logic                           assembly_push;
  logic                           assembly_take;  // the word goes into lane 0 of a new line
  line_entry_t                    assembly_line;
  close_line_t                    close_fields;
  line_data_t                     close_line;
  logic                           fifo_in_ready;

  assign assembly_done = assembly_count == LaneWidth'(WordsPerLine) ||
      (assembly_count != '0 && assembly_flushed);
  assign assembly_push = assembly_done && fifo_in_ready &&
      (assembly_close || (!word_hold && !word_drop));
  assign assembly_take = word_valid && (assembly_count == '0 || assembly_push);

  assign close_fields.zero = '0;
  assign close_fields.flags = data_flags;
  assign close_fields.len = data_len;
  assign close_fields.crc = data_crc;
  assign close_line = line_data_t'(close_fields);

  // Unused lanes of a partial line are sent as zero.
  always_comb begin
    assembly_line.close = assembly_close;
    for (int unsigned lane = 0; lane < WordsPerLine; lane++) begin
      assembly_line.data[lane*LinkWordWidth+:LinkWordWidth] =
          (LaneWidth'(lane) < assembly_count) ? assembly_word[lane] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_count   <= '0;
      assembly_flushed <= 1'b0;
      assembly_close   <= 1'b0;
    end else if (data_valid) begin
      assembly_count   <= LaneWidth'(WordsPerLine);
      assembly_flushed <= 1'b0;
      assembly_close   <= 1'b1;
    end else if (word_drop) begin
      assembly_count   <= '0;
      assembly_flushed <= 1'b0;
    end else if (word_valid) begin
      if (assembly_take) begin
        assembly_count   <= LaneWidth'(1);
        assembly_flushed <= 1'b0;
        assembly_close   <= 1'b0;
      end else begin
        assembly_count <= assembly_count + 1'b1;
      end
    end else if (assembly_push) begin
      assembly_count   <= '0;
      assembly_flushed <= 1'b0;
      assembly_close   <= 1'b0;
    end else if (close_push && (close_data || !word_hold) && assembly_count != '0) begin
      assembly_flushed <= 1'b1;
    end
  end

  // Lane enables come from flops only. A lane past the count holds no word, so it is
  // loaded in every cycle the next word could go there. Lane 0 of a finished line is
  // loaded early in the same way and keeps its word unless the line leaves.
  for (genvar lane = 0; lane < WordsPerLine; lane++) begin : g_assembly_lane
    localparam logic [LaneWidth-1:0] Index = LaneWidth'(lane);
    logic       lane_enable;
    link_word_t lane_word;

    if (lane == 0) begin : g_first
      assign lane_enable = data_valid || assembly_count == '0 || assembly_done;
      assign lane_word   = assembly_take ? word_data : assembly_word[0];
    end else begin : g_other
      assign lane_enable = data_valid || assembly_count == Index;
      assign lane_word   = word_data;
    end

    tev_gated_reg #(
        .data_t(link_word_t)
    ) u_lane (
        .clk   (clk),
        .enable(lane_enable),
        .d     (data_valid ? close_line[lane*LinkWordWidth+:LinkWordWidth] : lane_word),
        .q     (assembly_word[lane])
    );
  end

  // LINE FIFO
  // An entry is its line and the close mark. The tail entry is loaded whenever a
  // finished line waits in the assembly register, so its gate enable comes from
  // flops. The tail holds no line before the push, so a load without a push is lost
  // harmlessly.
  line_entry_t                    line_entry     [LineDepth];
  logic        [LinePtrWidth-1:0] line_read_ptr;
  logic        [LinePtrWidth-1:0] line_read_next;
  logic        [LinePtrWidth-1:0] line_write_ptr;
  logic        [  LevelWidth-1:0] line_count;
  logic                           head_valid;
  line_entry_t                    head;
  logic                           line_accept;

  assign fifo_in_ready = line_count != LevelWidth'(LineDepth);
  assign head_valid    = line_count != '0;
  assign fifo_level    = line_count;

  assign head = line_entry[line_read_ptr];
  assign line_read_next = (32'(line_read_ptr) == LineDepth - 1) ? '0 : line_read_ptr + 1'b1;

  for (genvar entry = 0; entry < LineDepth; entry++) begin : g_line_entry
    localparam logic [LinePtrWidth-1:0] Index = LinePtrWidth'(entry);

    tev_gated_reg #(
        .data_t(line_entry_t)
    ) u_entry (
        .clk   (clk),
        .enable(line_write_ptr == Index && fifo_in_ready && assembly_done),
        .d     (assembly_line),
        .q     (line_entry[entry])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_read_ptr  <= '0;
      line_write_ptr <= '0;
      line_count     <= '0;
    end else begin
      if (assembly_push) begin
        line_write_ptr <= (32'(line_write_ptr) == LineDepth - 1) ? '0 : line_write_ptr + 1'b1;
      end
      if (line_accept) begin
        line_read_ptr <= line_read_next;
      end
      if (assembly_push && !line_accept) begin
        line_count <= line_count + 1'b1;
      end else if (line_accept && !assembly_push) begin
        line_count <= line_count - 1'b1;
      end
    end
  end

  // SPARE PAGES
  // A ring of spares. The entry at the write pointer is free and is loaded in every
  // cycle the link asks for a page, because the grant comes too late in the cycle for
  // a gate enable. A grant moves the pointer.
  page_t                     spare_page      [SpareDepth];
  page_t                     spare_head;
  logic  [SparePtrWidth-1:0] spare_read_ptr;
  logic  [SparePtrWidth-1:0] spare_write_ptr;
  logic  [   SpareWidth-1:0] spare_count;
  logic                      spare_take;

  assign page_req   = spare_count != SpareWidth'(SpareDepth);
  assign spare_head = spare_page[spare_read_ptr];

  for (genvar entry = 0; entry < SpareDepth; entry++) begin : g_spare
    localparam logic [SparePtrWidth-1:0] Index = SparePtrWidth'(entry);

    tev_gated_reg #(
        .data_t(page_t)
    ) u_spare (
        .clk   (clk),
        .enable(page_req && spare_write_ptr == Index),
        .d     (grant_page),
        .q     (spare_page[entry])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_read_ptr  <= '0;
      spare_write_ptr <= '0;
      spare_count     <= '0;
    end else begin
      if (page_grant) begin
        spare_write_ptr <= (32'(spare_write_ptr) == SpareDepth - 1) ? '0 : spare_write_ptr + 1'b1;
      end
      if (spare_take) begin
        spare_read_ptr <= (32'(spare_read_ptr) == SpareDepth - 1) ? '0 : spare_read_ptr + 1'b1;
      end
      if (spare_take && !page_grant) begin
        spare_count <= spare_count - 1'b1;
      end else if (page_grant && !spare_take) begin
        spare_count <= spare_count + 1'b1;
      end
    end
  end

  // WRITE STAGE
  // The first data line of a section goes to line 1 of a spare page. Line 0 is kept
  // for the close line, which follows the last data line. The close line and a page
  // crossing both wait for the chain write of the previous crossing, so a written
  // close line also means a complete chain.
  logic       between;  // the next data line starts a section
  sec_lines_t sec_lines;  // lines of the open section, line 0 included
  claim_t     sec_pages;
  page_t      current_page;
  page_t      first_page;
  page_t      previous_page;  // page left by the pending chain write
  logic       next_pending;
  logic       head_first;
  logic       crossing;
  logic       needs_spare;
  logic       close_accept;

  assign head_first = !head.close && between;
  assign crossing = !head.close && !between && sec_lines[LineIdxWidth-1:0] == '0;
  assign needs_spare = head_first || crossing;
  assign sec_pages = claim_t'(sec_lines[SecLinesWidth-1:LineIdxWidth]) +
      claim_t'(sec_lines[LineIdxWidth-1:0] != '0);

  page_t     write_page;
  line_idx_t write_line;

  assign write_page = needs_spare ? spare_head : head.close ? first_page : current_page;
  assign write_line = head_first ? line_idx_t'(1) : head.close ? '0 : sec_lines[LineIdxWidth-1:0];

  assign line_accept = mem_wr_valid && mem_wr_ready;
  assign close_accept = line_accept && head.close;
  assign spare_take = line_accept && needs_spare;

  assign next_wr_valid = next_pending;
  assign next_wr.page = previous_page;
  assign next_wr.next = current_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      between      <= 1'b1;
      sec_lines    <= '0;
      next_pending <= 1'b0;
      current_page <= '0;
      first_page   <= '0;
    end else begin
      if (line_accept) begin
        if (head.close) begin
          between <= 1'b1;
        end else if (between) begin
          between   <= 1'b0;
          sec_lines <= SecLinesWidth'(2);
        end else begin
          sec_lines <= sec_lines + 1'b1;
        end
      end
      if (line_accept && crossing) begin
        next_pending <= 1'b1;
      end else if (next_wr_ready) begin
        next_pending <= 1'b0;
      end
      if (spare_take) begin
        current_page <= spare_head;
      end
      if (line_accept && head_first) begin
        first_page <= spare_head;
      end
    end
  end

  // HEAD REQUEST
  // The bank arbiters take the bank and valid of the head line from registers. Both
  // are computed for the next cycle twice, with the head line taken (step) and kept
  // (stay), and the arbiter's ready picks one at the register. A line that waits for
  // a spare while none is held takes the bank of the granted page, which comes late
  // and enters just before the class of the line.
  logic      write_valid;
  bank_sel_t write_bank;
  bank_sel_t spare_bank;
  bank_sel_t take_bank;  // line 0 of the spare that the next line would take
  bank_sel_t take_next_bank;
  logic      spares_left;
  logic      chain_wait;  // chain write still pending in the next cycle, without a crossing

  assign spare_bank     = spare_head[BankSelWidth-1:0];
  assign spares_left    = spare_count != '0;
  assign take_bank      = spares_left ? spare_bank : grant_page[BankSelWidth-1:0];
  assign take_next_bank = take_bank + 1'b1;
  assign chain_wait     = next_pending && !next_wr_ready;

  // Head kept, or a line pushed into the empty FIFO. Section state and pages change
  // only when a line is taken, so a data line within a page keeps the bank that the
  // last step left, also while the FIFO is empty.
  logic      stay_line;
  logic      stay_close;
  logic      stay_first;
  logic      stay_cross;
  logic      stay_valid;
  bank_sel_t stay_bank;

  assign stay_line = head_valid || assembly_push;
  assign stay_close = head_valid ? head.close : assembly_close;
  assign stay_first = !stay_close && between;
  assign stay_cross = !stay_close && !between && sec_lines[LineIdxWidth-1:0] == '0;
  assign stay_valid = stay_line && (!(stay_first || stay_cross) || spares_left || page_grant) &&
      !((stay_cross || stay_close) && chain_wait);

  always_comb begin
    if (stay_close) begin
      stay_bank = first_page[BankSelWidth-1:0];
    end else if (stay_first) begin
      stay_bank = take_next_bank;
    end else if (stay_cross) begin
      stay_bank = take_bank;
    end else begin
      stay_bank = write_bank;
    end
  end

  // Head taken. The next line of a page is in the next bank. A line that needs a
  // spare right after the head follows a head that took none, so the spare head stays.
  logic      step_line;
  logic      step_close;
  logic      step_first;
  logic      step_cross;
  logic      step_valid;
  bank_sel_t step_bank;

  assign step_line = line_count != LevelWidth'(1'b1) || assembly_push;
  assign step_close = (line_count != LevelWidth'(1'b1)) ? line_entry[line_read_next].close :
      assembly_close;
  assign step_first = !step_close && head.close;
  assign step_cross = !step_close && !head.close && !between &&
      sec_lines[LineIdxWidth-1:0] == LineIdxWidth'(Cfg.PageLines - 1);
  assign step_valid = step_line && (!(step_first || step_cross) || spares_left || page_grant) &&
      !((step_cross || step_close) && (crossing || chain_wait));

  always_comb begin
    if (step_close) begin
      step_bank = head_first ? spare_bank : first_page[BankSelWidth-1:0];
    end else if (step_first) begin
      step_bank = take_next_bank;
    end else if (step_cross) begin
      step_bank = take_bank;
    end else begin
      step_bank = write_bank + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_bank  <= '0;
    end else begin
      write_valid <= line_accept ? step_valid : stay_valid;
      write_bank  <= line_accept ? step_bank : stay_bank;
    end
  end

  assign mem_wr_valid = write_valid;
  assign mem_wr.bank  = bank_t'(write_bank);

  // PRESENTED LINE
  // The arbiter selects the data of a granted line one cycle after its request, so
  // the address and entry of the head line are kept every cycle, taken or not. While
  // a request is valid the FIFO is either full or has its write pointer elsewhere, so
  // the entry is not reloaded before the end of the next cycle.
  mem_wr_line_t                    head_line;
  logic         [LinePtrWidth-1:0] presented_ptr;
  page_t                           presented_page;
  line_idx_t                       presented_line;

  assign head_line.page = write_page;
  assign head_line.line = write_line;
  assign head_line.data = head.data;

  always_ff @(posedge clk) begin
    presented_ptr  <= line_read_ptr;
    presented_page <= write_page;
    presented_line <= write_line;
  end

  assign mem_line.page = presented_page;
  assign mem_line.line = presented_line;
  assign mem_line.data = line_entry[presented_ptr].data;

  // The register follows the current page while no chain write is pending, so at a
  // crossing it keeps the page left behind without an enable from the arbiter's ready.
  tev_gated_reg #(
      .data_t(page_t)
  ) u_previous_page (
      .clk   (clk),
      .enable(!next_pending),
      .d     (current_page),
      .q     (previous_page)
  );

  // CLOSE RECORDS
  // Every close keeps its order in the record FIFO. A record names a distinct slot of
  // the event queue, so NumSlots entries never overflow. A close with data is pending
  // until its close line is written. Its field then holds the first page, and the
  // pages used are kept beside it. A close without data keeps its mask bit and flags
  // in the same field.
  typedef struct packed {
    slot_t slot;
    logic  has_data;
  } record_key_t;

  typedef struct packed {
    page_t  field;  // first page with data, mask bit and flags without
    claim_t pages;  // pages used, with data
  } record_body_t;

  record_key_t                         record_key                          [RecordDepth];
  record_body_t                        record_body                         [RecordDepth];
  logic         [     RecordDepth-1:0] record_pending;
  logic         [  RecordPtrWidth-1:0] record_read_ptr;
  logic         [  RecordPtrWidth-1:0] record_write_ptr;
  logic         [     RecordDepth-1:0] data_pick;  // oldest pending record
  logic         [RecordCountWidth-1:0] record_count;
  logic                                record_free;
  logic                                record_push;
  logic                                record_pop;
  logic                                close_at_head;
  record_key_t                         record_in;

  assign record_free = record_count != RecordCountWidth'(RecordDepth);
  assign record_push = close_push && record_free;
  assign close_at_head = head_valid && head.close;
  assign record_in.slot = close_slot;
  assign record_in.has_data = close_data;

  // The oldest pending record is the first pending entry from the head on, found as
  // in a round-robin arbiter. It is used only while a close line is queued, so some
  // record is pending then.
  logic [RecordDepth-1:0] from_head;
  logic [RecordDepth-1:0] pending_ahead;

  assign from_head = ~((RecordDepth'(1'b1) << record_read_ptr) - 1'b1);
  assign pending_ahead = record_pending & from_head;
  assign data_pick = (pending_ahead != '0) ? pending_ahead & ~(pending_ahead - 1'b1) :
      record_pending & ~(record_pending - 1'b1);


  // The tail entry is loaded in every cycle while the FIFO has room, as in the line
  // FIFO. A pending record takes its first page and pages used while its close line
  // waits at the head of the line FIFO, when both are already final.
  for (genvar entry = 0; entry < RecordDepth; entry++) begin : g_record
    localparam logic [RecordPtrWidth-1:0] Index = RecordPtrWidth'(entry);
    logic tail_load;
    logic capture;

    assign tail_load = record_free && record_write_ptr == Index;
    assign capture   = close_at_head && data_pick[entry];

    tev_gated_reg #(
        .data_t(record_key_t)
    ) u_key (
        .clk   (clk),
        .enable(tail_load),
        .d     (record_in),
        .q     (record_key[entry])
    );

    // The page count loaded with a close without data is never read.
    record_body_t body_in;

    assign body_in.field = capture ? first_page : page_t'({close_enabled, close_flags});
    assign body_in.pages = sec_pages;

    tev_gated_reg #(
        .data_t(record_body_t)
    ) u_body (
        .clk   (clk),
        .enable(tail_load || capture),
        .d     (body_in),
        .q     (record_body[entry])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_read_ptr  <= '0;
      record_write_ptr <= '0;
      record_count     <= '0;
      record_pending   <= '0;
    end else begin
      if (record_push) begin
        record_write_ptr <= record_write_ptr + 1'b1;
      end
      if (record_pop) begin
        record_read_ptr <= record_read_ptr + 1'b1;
      end
      if (record_push && !record_pop) begin
        record_count <= record_count + 1'b1;
      end else if (record_pop && !record_push) begin
        record_count <= record_count - 1'b1;
      end
      for (int unsigned entry = 0; entry < RecordDepth; entry++) begin
        if (record_push && record_write_ptr == RecordPtrWidth'(entry)) begin
          record_pending[entry] <= close_data;
        end else if (close_accept && data_pick[entry]) begin
          record_pending[entry] <= 1'b0;
        end
      end
    end
  end

  // CLOSE OUTPUT
  record_key_t  head_key;
  record_body_t head_body;
  claim_t       cap_claim;

  assign head_key = record_key[record_read_ptr];
  assign head_body = record_body[record_read_ptr];

  assign cap_claim = claim_of_cap(cap);

  assign close_valid = record_count != '0 && !record_pending[record_read_ptr];
  assign record_pop = close_valid && close_ready;

  assign close.slot = head_key.slot;
  assign close.rec.has_data = head_key.has_data;
  assign close.rec.first_page = head_body.field;
  assign close.rec.flags = head_key.has_data ? '0 : head_body.field[FlagsWidth-1:0];
  assign close.claim_return = head_key.has_data ? cap_claim - head_body.pages :
      head_body.field[FlagsWidth] ? cap_claim : '0;

  assign idle = assembly_count == '0 && !head_valid && !next_pending && record_count == '0;

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (mem_wr_valid && !mem_wr_ready |=> mem_wr_valid && $stable({mem_wr, head_line}))
  else $error("tev_link_store: line write dropped or changed before it was taken");

  // The entry of a requested line keeps its data into the cycle after the request.
  assert property (mem_wr_valid |=> mem_line == $past(head_line))
  else $error("tev_link_store: presented line changed before the arbiter selected it");

  assert property (mem_wr_valid |-> 32'(write_bank) ==
                                    (32'(write_page) + 32'(write_line)) % Cfg.NumBanks)
  else $error("tev_link_store: registered bank differs from that of the head line");

  assert property (mem_wr_valid == (head_valid && (!needs_spare || spare_count != '0) &&
                                    !((crossing || head.close) && next_pending)))
  else $error("tev_link_store: registered write valid differs from the head line");

  assert property (next_wr_valid && !next_wr_ready |=> next_wr_valid && $stable(next_wr))
  else $error("tev_link_store: chain write dropped or changed before it was taken");

  assert property (close_valid && !close_ready |=> close_valid && $stable(close))
  else $error("tev_link_store: close dropped or changed before it was taken");

  // Overflow: a stored word or a close line finds the assembly register holding a
  // finished line that the FIFO cannot take.
  assert property (word_valid |-> !assembly_done || assembly_push)
  else $error("tev_link_store: line FIFO overflow, link word lost");

  assert property (data_valid |-> assembly_count == '0 || assembly_push)
  else $error("tev_link_store: line FIFO overflow, close line lost");

  assert property (word_valid && word_first |-> assembly_count == '0 || assembly_push)
  else $error("tev_link_store: section starts inside a line");

  // A close without data may come with a held word of a waiting header check.
  assert property (!(word_valid && close_push && close_data))
  else $error("tev_link_store: word and close with data in one cycle");

  assert property (data_valid |-> !word_valid && !word_drop && !(close_push && close_data))
  else $error("tev_link_store: close line in the cycle of a word or close");

  assert property (data_valid |-> record_pending != '0)
  else $error("tev_link_store: close line without its record");

  assert property (word_drop |-> !assembly_close)
  else $error("tev_link_store: close line dropped with held words");

  // No close is ever dropped: the record FIFO has room for every slot.
  assert property (close_push |-> record_free)
  else $error("tev_link_store: close record dropped");

  assert property (word_hold |-> !assembly_push)
  else $error("tev_link_store: held words written");

  assert property (page_grant |-> page_req)
  else $error("tev_link_store: page granted without a request");

  assert property (next_pending && !$past(line_accept) |-> $stable(current_page))
  else $error("tev_link_store: current page changed before its chain write");

  assert property (line_accept && crossing |-> !next_pending)
  else $error("tev_link_store: page crossing before the previous chain write");

  assert property (close_at_head |-> $onehot(data_pick))
  else $error("tev_link_store: close line without a pending record");

  assert property (close_accept |-> !between)
  else $error("tev_link_store: close line of a section without data lines");

  // The count of a finished section stays until the next one starts, and the cap may
  // have been lowered since.
  assert property (!between |-> 32'(sec_lines) * WordsPerLine < 32'(cap) + 2 * WordsPerLine)
  else $error("tev_link_store: section has more lines than the cap allows");

endmodule
