// Link model: section words, line assembly, four-line FIFO and page write stage.
module tb_mem_link #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter int Link = 0,
    localparam int unsigned LevelWidth = $clog2(Cfg.LineFifoDepth + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // sections from the test
    input  logic                                   sec_valid,
    input  int                                     sec_len,
    input  int                                     sec_gap,
    input  logic                                   sec_planned,
    input  tev_pkg::page_t                         sec_plan_first,
    input  tev_pkg::page_t                         sec_plan_second,
    output logic                                   sec_ready,
    // allocator
    output logic                                   page_req,
    input  logic                                   page_grant,
    input  tev_pkg::page_t                         grant_page,
    output logic                                   next_wr_valid,
    output tev_pkg::next_wr_t                      next_wr,
    input  logic                                   next_wr_ready,
    // memory
    output logic                                   wr_valid,
    output tev_pkg::mem_wr_req_t                   wr_req,
    input  logic                                   wr_ready,
    output logic                  [LevelWidth-1:0] fifo_level,
    output tev_pkg::mem_wr_line_t                  wr_line,
    // monitors
    output tev_pkg::page_t                         wr_page,
    output tev_pkg::line_idx_t                     wr_page_line,
    output int                                     wr_sec,
    output int                                     wr_sec_line,
    output logic                                   close_valid,
    output int                                     close_sec,
    output int                                     close_len,
    output logic                                   overflow,
    output logic                                   idle,
    output int                                     spare_count,
    output int                                     max_level
);

  import tev_pkg::*;
  import tb_mem_pkg::*;
  import tev_tb_report_pkg::*;

  localparam int Depth = Cfg.LineFifoDepth;
  localparam int PageLines = Cfg.PageLines;

  typedef enum int {
    StreamIdle,
    StreamGap,
    StreamHeader,
    StreamPayload,
    StreamEnd
  } stream_e;

  // STREAM
  stream_e    stream;
  int         stream_count;
  int         next_sec_id;
  int         in_sec;
  int         in_len;
  int         in_index;
  logic       in_planned;
  page_t      in_plan_first;
  page_t      in_plan_second;

  // ASSEMBLY
  int         asm_count;
  logic       asm_flushed;
  logic       asm_first;
  int         asm_line;
  int         asm_sec;
  int         asm_len;
  logic       asm_planned;
  page_t      asm_plan_first;
  page_t      asm_plan_second;
  link_word_t asm_word        [             4];

  // LINE FIFO
  line_data_t fifo_data       [         Depth];
  logic       fifo_first      [         Depth];
  logic       fifo_last       [         Depth];
  int         fifo_line       [         Depth];
  int         fifo_sec        [         Depth];
  int         fifo_len        [         Depth];
  logic       fifo_planned    [         Depth];
  page_t      fifo_plan_first [         Depth];
  page_t      fifo_plan_second[         Depth];
  int         fifo_head;
  int         fifo_count;

  // WRITE STAGE
  logic       sec_active;
  page_t      current_page;
  logic       chain_pending;
  next_wr_t   chain;
  logic       close_wait;
  int         close_wait_sec;
  int         close_wait_len;
  page_t      spare           [Cfg.SparePages];
  int         spares;
  int         level_peak;

  function automatic logic head_crossing();
    return !fifo_first[fifo_head] && fifo_line[fifo_head] % PageLines == 0;
  endfunction

  function automatic logic head_ready();
    if (fifo_count == 0) return 1'b0;
    if (fifo_first[fifo_head]) begin
      return !sec_active && (fifo_planned[fifo_head] || spares != 0);
    end
    if (head_crossing()) begin
      return !chain_pending && (fifo_planned[fifo_head] || spares != 0);
    end
    return 1'b1;
  endfunction

  function automatic page_t head_page();
    if (fifo_first[fifo_head]) begin
      return fifo_planned[fifo_head] ? fifo_plan_first[fifo_head] : spare[0];
    end
    if (head_crossing()) begin
      return fifo_planned[fifo_head] ? fifo_plan_second[fifo_head] : spare[0];
    end
    return current_page;
  endfunction

  task automatic take_spare();
    for (int index = 1; index < Cfg.SparePages; index++) spare[index-1] = spare[index];
    spares--;
  endtask

  // OUTPUTS
  // The state changes at the rising edge and the outputs follow at the falling edge.
  logic closed;
  int closed_sec;
  int closed_len;
  logic lost;
  mem_wr_line_t presented;

  // The line presented with a request is driven one cycle later, whether or not it
  // was taken.
  always @(negedge clk or negedge rst_n) begin
    int head;
    head = fifo_head;
    sec_ready = rst_n && (stream == StreamIdle || (stream == StreamEnd && stream_count == 1));
    page_req = rst_n && spares < Cfg.SparePages;
    next_wr_valid = rst_n && chain_pending;
    next_wr = chain;
    wr_valid = rst_n && head_ready();
    wr_line = presented;
    wr_page = head_page();
    wr_page_line = line_idx_t'(fifo_line[head] % PageLines);
    wr_req.bank = bank_t'((int'(wr_page) + int'(wr_page_line)) % Cfg.NumBanks);
    presented.page = wr_page;
    presented.line = wr_page_line;
    presented.data = fifo_data[head];
    wr_sec = fifo_sec[head];
    wr_sec_line = fifo_line[head];
    fifo_level = LevelWidth'(fifo_count);
    close_valid = rst_n && closed;
    close_sec = closed_sec;
    close_len = closed_len;
    idle          = stream == StreamIdle && asm_count == 0 && fifo_count == 0 && !sec_active &&
        !chain_pending;
    spare_count = spares;
    max_level = level_peak;
    overflow = rst_n && lost;
  end

  always @(posedge clk or negedge rst_n) begin
    logic       pushed;
    logic       word;
    logic       flush;
    int         head;
    line_data_t line;
    if (!rst_n) begin
      stream = StreamIdle;
      stream_count = 0;
      next_sec_id = 0;
      asm_count = 0;
      asm_flushed = 1'b0;
      fifo_head = 0;
      fifo_count = 0;
      sec_active = 1'b0;
      chain_pending = 1'b0;
      close_wait = 1'b0;
      spares = 0;
      level_peak = 0;
      lost = 1'b0;
      closed = 1'b0;
    end else begin
      closed = 1'b0;
      closed_sec = 0;
      closed_len = 0;

      // LINE WRITE
      if (wr_valid && wr_ready) begin
        head = fifo_head;
        if (fifo_first[head]) begin
          sec_active   = 1'b1;
          current_page = head_page();
          if (!fifo_planned[head]) take_spare();
        end else if (head_crossing()) begin
          chain_pending = 1'b1;
          chain.page    = current_page;
          chain.next    = head_page();
          current_page  = chain.next;
          if (!fifo_planned[head]) take_spare();
        end
        if (fifo_last[head]) begin
          if (chain_pending) begin
            close_wait = 1'b1;
            close_wait_sec = fifo_sec[head];
            close_wait_len = fifo_len[head];
          end else begin
            closed = 1'b1;
            closed_sec = fifo_sec[head];
            closed_len = fifo_len[head];
            sec_active = 1'b0;
          end
        end
        fifo_head = (fifo_head + 1) % Depth;
        fifo_count--;
      end

      // CHAIN WRITE
      if (next_wr_valid && next_wr_ready) begin
        chain_pending = 1'b0;
        if (close_wait) begin
          close_wait = 1'b0;
          closed = 1'b1;
          closed_sec = close_wait_sec;
          closed_len = close_wait_len;
          sec_active = 1'b0;
        end
      end

      // SPARE REFILL
      if (page_grant) begin
        spare[spares] = grant_page;
        spares++;
      end

      // ASSEMBLY PUSH
      // The FIFO takes a line only while it is below its depth before this edge's pop.
      pushed = 1'b0;
      if ((asm_count == 4 || (asm_count != 0 && asm_flushed)) &&
          fifo_count + ((wr_valid && wr_ready) ? 1 : 0) < Depth) begin
        line = '0;
        for (int lane = 0; lane < asm_count; lane++) begin
          line[lane*LinkWordWidth+:LinkWordWidth] = asm_word[lane];
        end
        head = (fifo_head + fifo_count) % Depth;
        fifo_data[head] = line;
        fifo_first[head] = asm_first;
        fifo_line[head] = asm_line;
        fifo_last[head] = asm_line == lines_of(asm_len) - 1;
        fifo_sec[head] = asm_sec;
        fifo_len[head] = asm_len;
        fifo_planned[head] = asm_planned;
        fifo_plan_first[head] = asm_plan_first;
        fifo_plan_second[head] = asm_plan_second;
        fifo_count++;
        if (fifo_count > level_peak) level_peak = fifo_count;
        pushed = 1'b1;
      end

      // WORD STREAM
      word  = 1'b0;
      flush = 1'b0;
      case (stream)
        StreamGap: begin
          stream_count--;
          if (stream_count == 0) begin
            stream = StreamHeader;
            stream_count = 3;
          end
        end
        StreamHeader: begin
          stream_count--;
          if (stream_count == 0) stream = StreamPayload;
        end
        StreamPayload: begin
          word = 1'b1;
        end
        StreamEnd: begin
          if (stream_count == 2) flush = 1'b1;
          stream_count--;
          if (stream_count == 0) stream = StreamIdle;
        end
        default: ;
      endcase

      if (word) begin
        if ((asm_count == 4 || (asm_count != 0 && asm_flushed)) && !pushed) begin
          lost = 1'b1;
          error($sformatf("link %0d: line FIFO overflow", Link));
        end
        if (asm_count == 0 || pushed) begin
          asm_count = 1;
          asm_flushed = 1'b0;
          asm_first = in_index == 0;
          asm_line = in_index / WordsPerLine;
          asm_sec = in_sec;
          asm_len = in_len;
          asm_planned = in_planned;
          asm_plan_first = in_plan_first;
          asm_plan_second = in_plan_second;
          asm_word[0] = payload_word(Link, in_sec, in_index);
        end else begin
          asm_word[asm_count] = payload_word(Link, in_sec, in_index);
          asm_count++;
        end
        in_index++;
        if (in_index == in_len) begin
          stream = StreamEnd;
          stream_count = 2;
        end
      end else if (pushed) begin
        asm_count   = 0;
        asm_flushed = 1'b0;
      end else if (flush && asm_count != 0) begin
        asm_flushed = 1'b1;
      end

      // NEXT SECTION
      if (sec_valid && sec_ready) begin
        in_sec = next_sec_id;
        next_sec_id++;
        in_len = sec_len;
        in_index = 0;
        in_planned = sec_planned;
        in_plan_first = sec_plan_first;
        in_plan_second = sec_plan_second;
        if (sec_gap > 0) begin
          stream = StreamGap;
          stream_count = sec_gap;
        end else begin
          stream = StreamHeader;
          stream_count = 3;
        end
      end
    end
  end

endmodule
