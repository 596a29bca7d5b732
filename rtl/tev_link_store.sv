// Link line packing, line FIFO, page write stage and ordered section closes.
module tev_link_store #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type mem_wr_req_t = tev_pkg::mem_wr_req_t,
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
    // section close
    output logic                                 close_valid,
    output sec_close_t                           close,
    input  logic                                 close_ready
);

  import tev_pkg::*;

  localparam int unsigned LaneWidth = $clog2(WordsPerLine + 1);
  localparam int unsigned SecLinesWidth = $clog2(TevCfgDefault.MaxCapWords / WordsPerLine + 1);
  localparam int unsigned SpareWidth = $clog2(Cfg.SparePages + 1);
  localparam int unsigned RecordDepth = Cfg.NumSlots;
  localparam int unsigned DataDepth = RecordDepth;  // closes with data waiting at once
  localparam int unsigned DataPtrWidth = $clog2(DataDepth);
  localparam int unsigned DataCountWidth = $clog2(DataDepth + 1);
  localparam int unsigned PageShift = $clog2(WordsPerPage);
  localparam int unsigned LineShift = $clog2(WordsPerLine);

  typedef logic [SecLinesWidth-1:0] sec_lines_t;

  typedef struct packed {
    logic       first;  // first line of a section
    line_data_t data;
  } line_entry_t;

  // ASSEMBLY REGISTER
  // One line of up to four words. A full or flushed line waits here while the FIFO
  // is full, so the register adds one line of buffering in front of the FIFO.
  link_word_t  [WordsPerLine-1:0] assembly_word;
  logic        [   LaneWidth-1:0] assembly_count;
  logic                           assembly_first;
  logic                           assembly_flushed;
  logic                           assembly_done;
  logic                           assembly_push;
  line_entry_t                    assembly_line;
  logic                           fifo_in_ready;

  assign assembly_done = assembly_count == LaneWidth'(WordsPerLine) ||
      (assembly_count != '0 && assembly_flushed);
  assign assembly_push = assembly_done && fifo_in_ready && !word_hold && !word_drop;

  // Unused lanes of a partial line are sent as zero.
  always_comb begin
    assembly_line.first = assembly_first;
    for (int unsigned lane = 0; lane < WordsPerLine; lane++) begin
      assembly_line.data[lane*LinkWordWidth+:LinkWordWidth] =
          (LaneWidth'(lane) < assembly_count) ? assembly_word[lane] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_count   <= '0;
      assembly_first   <= 1'b0;
      assembly_flushed <= 1'b0;
    end else if (word_drop) begin
      assembly_count   <= '0;
      assembly_flushed <= 1'b0;
    end else begin
      if (word_valid) begin
        if (assembly_count == '0 || assembly_push) begin
          assembly_count   <= LaneWidth'(1);
          assembly_first   <= word_first;
          assembly_flushed <= 1'b0;
        end else begin
          assembly_count <= assembly_count + 1'b1;
        end
      end else if (assembly_push) begin
        assembly_count   <= '0;
        assembly_flushed <= 1'b0;
      end else if (close_push && close_data && assembly_count != '0) begin
        assembly_flushed <= 1'b1;
      end
    end
  end

  // Each lane is clocked only when it takes a word.
  logic [LaneWidth-2:0] assembly_lane;

  assign assembly_lane = (assembly_count == '0 || assembly_push) ? '0
                                                                  : assembly_count[LaneWidth-2:0];

  for (genvar lane = 0; lane < WordsPerLine; lane++) begin : g_assembly_lane
    localparam logic [LaneWidth-2:0] Index = (LaneWidth - 1)'(lane);

    tev_gated_reg #(
        .data_t(link_word_t)
    ) u_lane (
        .clk   (clk),
        .enable(word_valid && assembly_lane == Index),
        .d     (word_data),
        .q     (assembly_word[lane])
    );
  end

  // LINE FIFO
  logic        head_valid;
  logic        head_taken;
  line_entry_t head;

  tev_gated_fifo #(
      .Depth (Cfg.LineFifoDepth),
      .data_t(line_entry_t)
  ) u_line_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (assembly_done && !word_hold && !word_drop),
      .in_ready (fifo_in_ready),
      .in_data  (assembly_line),
      .out_valid(head_valid),
      .out_ready(head_taken),
      .out_data (head),
      .level    (fifo_level)
  );

  // SPARE PAGES
  page_t                  spare_page  [Cfg.SparePages];
  logic  [SpareWidth-1:0] spare_count;
  logic                   spare_take;

  assign page_req = spare_count < SpareWidth'(Cfg.SparePages);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_count <= '0;
    end else if (spare_take && !page_grant) begin
      spare_count <= spare_count - 1'b1;
    end else if (page_grant && !spare_take) begin
      spare_count <= spare_count + 1'b1;
    end
  end

  // Spares shift down when one is taken and a grant fills the first empty entry.
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < Cfg.SparePages; index++) begin
      if (page_grant && SpareWidth'(index) == spare_count - SpareWidth'(spare_take)) begin
        spare_page[index] <= grant_page;
      end else if (spare_take && index + 1 < Cfg.SparePages) begin
        spare_page[index] <= spare_page[index+1];
      end
    end
  end

  // WRITE STAGE
  // A section starts at line 0 of a spare page. Its first line waits until the
  // previous section has completed, and a page crossing waits for the chain write
  // of the previous crossing.
  logic       sec_active;  // a section's lines are being written
  sec_lines_t sec_lines;  // lines written of that section
  page_t      current_page;
  page_t      first_page;
  logic       next_pending;
  page_t      previous_page;  // page left by the pending chain write
  logic       crossing;
  logic       needs_spare;
  logic       line_accept;
  logic       sec_complete;  // last line and chain write of a section done

  assign crossing = !head.first && sec_lines[LineIdxWidth-1:0] == '0;
  assign needs_spare = head.first || crossing;

  assign mem_wr_valid = head_valid && (head.first ? !sec_active : !(crossing && next_pending)) &&
      (!needs_spare || spare_count != '0);
  assign mem_wr.page = needs_spare ? spare_page[0] : current_page;
  assign mem_wr.line = head.first ? '0 : sec_lines[LineIdxWidth-1:0];
  assign mem_wr.data = head.data;

  assign line_accept = mem_wr_valid && mem_wr_ready;
  assign head_taken = line_accept;
  assign spare_take = line_accept && needs_spare;

  assign next_wr_valid = next_pending;
  // The page crossed to stays current until the chain write is taken, because the
  // next crossing and the next section both wait for it.
  assign next_wr.page = previous_page;
  assign next_wr.next = current_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_active   <= 1'b0;
      sec_lines    <= '0;
      next_pending <= 1'b0;
    end else begin
      if (line_accept) begin
        if (head.first) begin
          sec_active <= 1'b1;
          sec_lines  <= SecLinesWidth'(1);
        end else begin
          sec_lines <= sec_lines + 1'b1;
        end
      end else if (sec_complete) begin
        sec_active <= 1'b0;
      end
      if (line_accept && crossing) begin
        next_pending <= 1'b1;
      end else if (next_wr_ready) begin
        next_pending <= 1'b0;
      end
    end
  end

  // PAGE REGISTERS
  // The current and first pages are reset, so they stay on clk with an enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_page <= '0;
      first_page   <= '0;
    end else begin
      if (spare_take) begin
        current_page <= spare_page[0];
      end
      if (line_accept && head.first) begin
        first_page <= spare_page[0];
      end
    end
  end

  tev_gated_reg #(
      .data_t(page_t)
  ) u_previous_page (
      .clk   (clk),
      .enable(line_accept && crossing),
      .d     (current_page),
      .q     (previous_page)
  );

  // CLOSE RECORDS
  // Every close of the link keeps its order in the record FIFO. A record names a
  // distinct slot of the event queue, so NumSlots entries never overflow. Only a close
  // with data needs length, CRC and first page, which wait in a second FIFO: from
  // tail to mid for the last line and chain write of the section, from mid to head
  // for the descriptor store. The descriptor store gives no service rate that would
  // bound these below the record count, so both FIFOs have NumSlots entries.
  typedef struct packed {
    slot_t      slot;
    sec_flags_t flags;
    logic       enabled;
    logic       has_data;
  } close_rec_t;

  typedef struct packed {
    sec_len_t len;
    crc_t     crc;
  } data_tail_t;

  localparam crc_t EmptyCrc = tev_crc_pkg::crc32_final(
      tev_crc_pkg::crc32_update16(
          tev_crc_pkg::crc32_update16(tev_crc_pkg::Crc32Init, EndWord), EndWord)
  );

  close_rec_t                             record_in;
  logic                                   record_in_ready;
  logic                                   record_valid;
  close_rec_t                             record;
  logic       [$clog2(RecordDepth+1)-1:0] record_level;
  logic                                   close_taken;

  assign record_in.slot     = close_slot;
  assign record_in.flags    = close_flags;
  assign record_in.enabled  = close_enabled;
  assign record_in.has_data = close_data;

  tev_gated_fifo #(
      .Depth (RecordDepth),
      .data_t(close_rec_t)
  ) u_record_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (close_push),
      .in_ready (record_in_ready),
      .in_data  (record_in),
      .out_valid(record_valid),
      .out_ready(close_taken),
      .out_data (record),
      .level    (record_level)
  );

  // The data pointers wrap by overflow.
  if (DataDepth != 1 << DataPtrWidth) begin : g_depth_check
    $error("tev_link_store: NumSlots must be a power of two");
  end

  sec_len_t                        data_len_q                                   [DataDepth];
  crc_t                            data_crc_q                                   [DataDepth];
  page_t                           data_page_q                                  [DataDepth];
  logic       [  DataPtrWidth-1:0] data_tail;
  logic       [  DataPtrWidth-1:0] data_mid;
  logic       [  DataPtrWidth-1:0] data_head;
  logic       [DataCountWidth-1:0] data_waiting;  // behind their lines
  logic       [DataCountWidth-1:0] data_done;  // ready for the descriptor store
  sec_len_t                        mid_len;
  sec_lines_t                      mid_lines;
  logic                            data_taken;

  assign mid_len = data_len_q[data_mid];
  assign mid_lines = SecLinesWidth'((32'(mid_len) + WordsPerLine - 1) >> LineShift);
  assign sec_complete = data_waiting != '0 && sec_active && sec_lines == mid_lines && !next_pending;
  assign close_valid = record_valid && (!record.has_data || data_done != '0);
  assign close_taken = close_valid && close_ready;
  assign data_taken = close_taken && record.has_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_tail    <= '0;
      data_mid     <= '0;
      data_head    <= '0;
      data_waiting <= '0;
      data_done    <= '0;
    end else begin
      if (data_valid) begin
        data_tail <= data_tail + 1'b1;
      end
      if (sec_complete) begin
        data_mid <= data_mid + 1'b1;
      end
      if (data_taken) begin
        data_head <= data_head + 1'b1;
      end
      if (data_valid && !sec_complete) begin
        data_waiting <= data_waiting + 1'b1;
      end else if (sec_complete && !data_valid) begin
        data_waiting <= data_waiting - 1'b1;
      end
      if (sec_complete && !data_taken) begin
        data_done <= data_done + 1'b1;
      end else if (data_taken && !sec_complete) begin
        data_done <= data_done - 1'b1;
      end
    end
  end

  // Length and CRC are written at the tail, the first page at mid.
  for (genvar entry = 0; entry < DataDepth; entry++) begin : g_data_entry
    localparam logic [DataPtrWidth-1:0] Index = DataPtrWidth'(entry);

    tev_gated_reg #(
        .data_t(data_tail_t)
    ) u_tail (
        .clk   (clk),
        .enable(data_valid && data_tail == Index),
        .d     ({data_len, data_crc}),
        .q     ({data_len_q[entry], data_crc_q[entry]})
    );

    tev_gated_reg #(
        .data_t(page_t)
    ) u_mid (
        .clk   (clk),
        .enable(sec_complete && data_mid == Index),
        .d     (first_page),
        .q     (data_page_q[entry])
    );
  end

  // CLOSE OUTPUT
  claim_t   cap_pages;
  claim_t   len_pages;
  sec_len_t head_len;

  assign head_len = record.has_data ? data_len_q[data_head] : '0;
  assign cap_pages = claim_t'((32'(cap) + WordsPerPage - 1) >> PageShift);
  assign len_pages = claim_t'((32'(head_len) + WordsPerPage - 1) >> PageShift);

  assign close.slot = record.slot;
  assign close.desc.first_page = record.has_data ? data_page_q[data_head] : '0;
  assign close.desc.len = head_len;
  assign close.desc.crc = record.has_data ? data_crc_q[data_head] : EmptyCrc;
  assign close.desc.flags = record.flags;
  assign close.claim_return = record.enabled ? cap_pages - len_pages : '0;

  assign idle = assembly_count == '0 && !head_valid && !sec_active && !next_pending &&
      !record_valid && data_waiting == '0;

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (mem_wr_valid && !mem_wr_ready |=> mem_wr_valid && $stable(mem_wr))
  else $error("tev_link_store: line write dropped or changed before it was taken");

  assert property (next_wr_valid && !next_wr_ready |=> next_wr_valid && $stable(next_wr))
  else $error("tev_link_store: chain write dropped or changed before it was taken");

  assert property (close_valid && !close_ready |=> close_valid && $stable(close))
  else $error("tev_link_store: close dropped or changed before it was taken");

  assert property (word_valid |-> !assembly_done || fifo_in_ready)
  else $error("tev_link_store: line FIFO overflow, link word lost");

  assert property (word_valid && word_first |-> assembly_count == '0 || assembly_push)
  else $error("tev_link_store: section starts inside a line");

  // A close without data may come with a held word of a waiting header check.
  assert property (!(word_valid && close_push && close_data))
  else $error("tev_link_store: word and close with data in one cycle");

  // No close is ever dropped: both FIFOs have room for every slot.
  assert property (close_push |-> record_in_ready)
  else $error("tev_link_store: close record dropped");

  assert property (data_valid |-> 32'(data_waiting) + 32'(data_done) < DataDepth)
  else $error("tev_link_store: close with data dropped");

  assert property (32'(data_waiting) + 32'(data_done) <= 32'(record_level))
  else $error("tev_link_store: data entry without a close record");

  assert property (word_hold |-> !assembly_push)
  else $error("tev_link_store: held words written");

  assert property (page_grant |-> page_req)
  else $error("tev_link_store: page granted without a request");

  assert property (next_pending && !$past(line_accept) |-> $stable(current_page))
  else $error("tev_link_store: current page changed before its chain write");

  assert property (line_accept && crossing |-> !next_pending)
  else $error("tev_link_store: page crossing before the previous chain write");

  assert property (line_accept && !head.first |-> sec_active)
  else $error("tev_link_store: line of no section");

  assert property (sec_complete |-> !line_accept)
  else $error("tev_link_store: section completed while writing its lines");

  // The count of a finished section stays until the next one starts, and the cap may
  // have been lowered since.
  assert property (sec_active |-> 32'(sec_lines) * WordsPerLine < 32'(cap) + WordsPerLine)
  else $error("tev_link_store: section has more lines than the cap allows");

endmodule
