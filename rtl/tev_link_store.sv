// Link line packing, line FIFO, page write stage and section close queue.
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
    input  logic                                 close_push,
    input  tev_pkg::slot_t                       close_slot,
    input  tev_pkg::sec_len_t                    close_len,
    input  tev_pkg::crc_t                        close_crc,
    input  tev_pkg::sec_flags_t                  close_flags,
    input  logic                                 close_enabled,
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
  localparam int unsigned QueueDepth = Cfg.NumSlots;
  localparam int unsigned QueuePtrWidth = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam logic [QueuePtrWidth-1:0] QueueLast = QueuePtrWidth'(QueueDepth - 1);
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
  assign assembly_push = assembly_done && fifo_in_ready;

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
      end else if (close_push && assembly_count != '0) begin
        assembly_flushed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      if (assembly_count == '0 || assembly_push) begin
        assembly_word[0] <= word_data;
      end else begin
        assembly_word[assembly_count[LaneWidth-2:0]] <= word_data;
      end
    end
  end

  // LINE FIFO
  logic        head_valid;
  logic        head_taken;
  line_entry_t head;

  tev_fifo #(
      .Depth (Cfg.LineFifoDepth),
      .data_t(line_entry_t)
  ) u_line_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (assembly_done),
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
  next_wr_t   next_request;
  logic       crossing;
  logic       needs_spare;
  logic       line_accept;
  logic       sec_complete;
  logic       lines_complete;  // completion of a section with lines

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
  assign next_wr = next_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_active   <= 1'b0;
      sec_lines    <= '0;
      current_page <= '0;
      first_page   <= '0;
      next_pending <= 1'b0;
    end else begin
      if (line_accept) begin
        if (needs_spare) begin
          current_page <= spare_page[0];
        end
        if (head.first) begin
          sec_active <= 1'b1;
          sec_lines  <= SecLinesWidth'(1);
          first_page <= spare_page[0];
        end else begin
          sec_lines <= sec_lines + 1'b1;
        end
      end else if (lines_complete) begin
        sec_active <= 1'b0;
      end
      if (line_accept && crossing) begin
        next_pending <= 1'b1;
      end else if (next_wr_ready) begin
        next_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_accept && crossing) begin
      next_request.page <= current_page;
      next_request.next <= spare_page[0];
    end
  end

  // CLOSE QUEUE
  // Entries from tail to mid wait for their lines and chain write, entries from mid
  // to head for the descriptor write. Every entry is a different slot of the
  // event queue, so NumSlots entries never overflow.
  slot_t                            queue_slot      [QueueDepth];
  sec_len_t                         queue_len       [QueueDepth];
  crc_t                             queue_crc       [QueueDepth];
  sec_flags_t                       queue_flags     [QueueDepth];
  logic                             queue_enabled   [QueueDepth];
  page_t                            queue_first_page[QueueDepth];
  logic       [  QueuePtrWidth-1:0] tail_ptr;
  logic       [  QueuePtrWidth-1:0] mid_ptr;
  logic       [  QueuePtrWidth-1:0] head_ptr;
  logic       [QueueCountWidth-1:0] pending_count;
  logic       [QueueCountWidth-1:0] done_count;
  sec_len_t                         mid_len;
  sec_lines_t                       mid_lines;
  logic                             close_taken;

  assign mid_len = queue_len[mid_ptr];
  assign mid_lines = SecLinesWidth'((32'(mid_len) + WordsPerLine - 1) >> LineShift);
  assign sec_complete = pending_count != '0 && (mid_len == '0 ||
      (sec_active && sec_lines == mid_lines && !next_pending));
  assign lines_complete = sec_complete && mid_len != '0;
  assign close_taken = close_valid && close_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_ptr      <= '0;
      mid_ptr       <= '0;
      head_ptr      <= '0;
      pending_count <= '0;
      done_count    <= '0;
    end else begin
      if (close_push) begin
        tail_ptr <= (tail_ptr == QueueLast) ? '0 : tail_ptr + 1'b1;
      end
      if (sec_complete) begin
        mid_ptr <= (mid_ptr == QueueLast) ? '0 : mid_ptr + 1'b1;
      end
      if (close_taken) begin
        head_ptr <= (head_ptr == QueueLast) ? '0 : head_ptr + 1'b1;
      end
      if (close_push && !sec_complete) begin
        pending_count <= pending_count + 1'b1;
      end else if (sec_complete && !close_push) begin
        pending_count <= pending_count - 1'b1;
      end
      if (sec_complete && !close_taken) begin
        done_count <= done_count + 1'b1;
      end else if (close_taken && !sec_complete) begin
        done_count <= done_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_push) begin
      queue_slot[tail_ptr]    <= close_slot;
      queue_len[tail_ptr]     <= close_len;
      queue_crc[tail_ptr]     <= close_crc;
      queue_flags[tail_ptr]   <= close_flags;
      queue_enabled[tail_ptr] <= close_enabled;
    end
    if (sec_complete) begin
      queue_first_page[mid_ptr] <= first_page;
    end
  end

  // CLOSE OUTPUT
  claim_t cap_pages;
  claim_t len_pages;

  assign cap_pages = claim_t'((32'(cap) + WordsPerPage - 1) >> PageShift);
  assign len_pages = claim_t'((32'(queue_len[head_ptr]) + WordsPerPage - 1) >> PageShift);

  assign close_valid = done_count != '0;
  assign close.slot = queue_slot[head_ptr];
  assign close.desc.first_page = queue_first_page[head_ptr];
  assign close.desc.len = queue_len[head_ptr];
  assign close.desc.crc = queue_crc[head_ptr];
  assign close.desc.flags = queue_flags[head_ptr];
  assign close.claim_return = queue_enabled[head_ptr] ? cap_pages - len_pages : '0;

  assign idle = assembly_count == '0 && !head_valid && !sec_active && !next_pending &&
      pending_count == '0 && done_count == '0;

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

  assert property (!(word_valid && close_push))
  else $error("tev_link_store: word and close in one cycle");

  assert property (close_push |-> 32'(pending_count) + 32'(done_count) < QueueDepth)
  else $error("tev_link_store: close queue overflow");

  assert property (page_grant |-> page_req)
  else $error("tev_link_store: page granted without a request");

  assert property (line_accept && crossing |-> !next_pending)
  else $error("tev_link_store: page crossing before the previous chain write");

  assert property (line_accept && !head.first |-> sec_active)
  else $error("tev_link_store: line of no section");

  assert property (sec_complete && mid_len != '0 |-> !line_accept)
  else $error("tev_link_store: section completed while writing its lines");

  assert property (32'(sec_lines) * WordsPerLine < 32'(cap) + WordsPerLine)
  else $error("tev_link_store: section has more lines than the cap allows");

endmodule
