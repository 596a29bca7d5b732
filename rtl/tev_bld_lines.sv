// Line fetch stage of the builder: chain walks from the close line, burst reads and page returns.
module tev_bld_lines #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault
) (
    input logic clk,
    input logic rst_n,
    input logic flush,  // builder reset: return the rest unread
    input logic start,
    input tev_pkg::link_mask_t start_mask,
    input tev_pkg::bld_sec_t secs[Cfg.NumLinks],
    output logic [Cfg.NumLinks-1:0] pending,  // links whose walk has not started
    // line reads
    output logic rd_valid,
    output tev_pkg::page_t rd_page,
    output tev_pkg::line_idx_t rd_line,
    input logic rd_ready,
    input logic line_pop,  // packer took a line
    // next pointers
    output logic next_valid,
    output tev_pkg::page_t next_page,
    input logic next_ready,
    input logic next_rsp_valid,
    input tev_pkg::page_t next_rsp_page,
    // page return
    output logic free_valid,
    output tev_pkg::page_t free_page,
    input logic free_ready,
    output logic done,
    output tev_pkg::fsm_state_t fsm
);

  import tev_pkg::*;

  localparam int unsigned PageLines = Cfg.PageLines;
  localparam int unsigned MaxLines = 1 + (Cfg.MaxCapWords + WordsPerLine - 1) / WordsPerLine;
  localparam int unsigned LinesWidth = $clog2(MaxLines + 1);
  localparam int unsigned SpanWidth = $clog2(PageLines + 1);
  localparam int unsigned CreditWidth = $clog2(Cfg.ReadDataDepth + 1);
  localparam int unsigned BurstWidth = $clog2(Cfg.ReadBurst + 1);
  localparam int unsigned LineShift = $clog2(WordsPerLine);

  typedef logic [LinesWidth-1:0] lines_t;
  typedef logic [SpanWidth-1:0] span_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [BurstWidth-1:0] burst_t;

  typedef enum logic [1:0] {
    NextNone,
    NextNeed,
    NextWait,
    NextKnown
  } next_state_e;

  logic                           active_q;
  logic        [Cfg.NumLinks-1:0] pending_q;
  logic                           link_busy_q;
  page_t                          page_q;
  line_idx_t                      line_q;
  lines_t                         lines_left_q;
  next_state_e                    next_q;
  page_t                          next_page_q;
  burst_t                         burst_left_q;
  credit_t                        credits_used_q;  // lines in flight or in the read-data FIFO
  logic                           free_valid_q;
  page_t                          free_page_q;

  function automatic link_id_t first_link(logic [Cfg.NumLinks-1:0] links);
    link_id_t index;
    index = '0;
    for (int link = Cfg.NumLinks - 1; link >= 0; link--) begin
      if (links[link]) begin
        index = link_id_t'(link);
      end
    end
    return index;
  endfunction

  // LINK SELECTION
  // A walk starts at the close line, line 0 of the first page, and goes on with the
  // payload lines. Links without data are not walked.
  link_id_t                    select_link;
  lines_t                      select_lines;
  logic                        select_step;
  logic     [Cfg.NumLinks-1:0] data_links;

  always_comb begin
    for (int unsigned link = 0; link < Cfg.NumLinks; link++) begin
      data_links[link] = secs[link].has_data;
    end
  end

  assign select_link = first_link(pending_q);
  assign select_lines = lines_t'(1 + ((32'(secs[select_link].len) + WordsPerLine - 1) >> LineShift));
  assign select_step = active_q && !link_busy_q && (pending_q != '0);
  assign pending = pending_q;

  // PAGE POSITION
  span_t  span;  // lines from line_q to the page end
  logic   page_last;  // last page of the section
  burst_t burst_len;
  logic   burst_ends_page;
  logic   in_burst;
  logic   burst_start;

  assign span = span_t'(PageLines) - span_t'(line_q);
  assign page_last = lines_left_q <= lines_t'(span);
  assign burst_len       = (lines_left_q < lines_t'(Cfg.ReadBurst)) ?
      burst_t'(lines_left_q) : burst_t'(Cfg.ReadBurst);
  assign burst_ends_page = (span_t'(burst_len) == span) || (lines_t'(burst_len) == lines_left_q);
  assign in_burst = burst_left_q != '0;

  // A burst starts only with credits for all its lines, so its reads go out back to
  // back. A burst that ends a page also needs the next pointer and the return slot.
  // A first read already offered stays on offer when a flush arrives.
  logic offer_q;

  assign burst_start = link_busy_q && !in_burst && (offer_q || (!flush &&
      ((32'(credits_used_q) + 32'(burst_len)) <= Cfg.ReadDataDepth) &&
      (!burst_ends_page || (!free_valid_q && (page_last || (next_q == NextKnown))))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= burst_start && !rd_ready;
    end
  end

  // LINE READS
  logic rd_fire;
  logic line_ends_page;
  logic line_ends_section;

  assign rd_valid          = in_burst || burst_start;
  assign rd_page           = page_q;
  assign rd_line           = line_q;
  assign rd_fire           = rd_valid && rd_ready;
  assign line_ends_section = lines_left_q == lines_t'(1);
  assign line_ends_page    = (line_q == line_idx_t'(PageLines - 1)) || line_ends_section;

  // FLUSH STEP
  // During a builder reset the rest of the chain is walked without reading lines.
  logic flush_step;

  assign flush_step = flush && link_busy_q && !in_burst && !offer_q && !free_valid_q &&
      (page_last || (next_q == NextKnown));

  // PAGE ADVANCE
  logic   page_done;
  logic   link_done;
  lines_t lines_after;

  assign page_done   = (rd_fire && line_ends_page) || flush_step;
  assign link_done   = page_done && page_last;
  assign lines_after = rd_fire ? lines_left_q - 1'b1 : lines_left_q - lines_t'(span);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      pending_q    <= '0;
      link_busy_q  <= 1'b0;
      line_q       <= '0;
      lines_left_q <= '0;
      next_q       <= NextNone;
      burst_left_q <= '0;
    end else begin
      if (start) begin
        active_q  <= 1'b1;
        pending_q <= start_mask[Cfg.NumLinks-1:0] & data_links;
      end else if (active_q && !link_busy_q && (pending_q == '0)) begin
        active_q <= 1'b0;
      end

      if (select_step) begin
        pending_q[select_link] <= 1'b0;
        link_busy_q            <= 1'b1;
        line_q                 <= '0;
        lines_left_q           <= select_lines;
        next_q                 <= (select_lines > lines_t'(PageLines)) ? NextNeed : NextNone;
      end

      // A burst offered is held to its end, also when a flush arrives.
      if (burst_start) begin
        burst_left_q <= burst_len - burst_t'(rd_fire);
      end else if (rd_fire) begin
        burst_left_q <= burst_left_q - 1'b1;
      end

      if (rd_fire) begin
        line_q       <= line_q + 1'b1;
        lines_left_q <= lines_left_q - 1'b1;
      end

      if (next_valid && next_ready) begin
        next_q <= NextWait;
      end
      if (next_rsp_valid) begin
        next_q <= NextKnown;
      end

      if (page_done) begin
        if (link_done) begin
          link_busy_q <= 1'b0;
          next_q      <= NextNone;
        end else begin
          line_q       <= '0;
          lines_left_q <= lines_after;
          next_q       <= (lines_after > lines_t'(PageLines)) ? NextNeed : NextNone;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_step) begin
      page_q <= secs[select_link].first_page;
    end else if (page_done && !link_done) begin
      page_q <= next_page_q;
    end
    if (next_rsp_valid) begin
      next_page_q <= next_rsp_page;
    end
  end

  // NEXT POINTER
  assign next_valid = link_busy_q && (next_q == NextNeed);
  assign next_page  = page_q;

  // READ CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used_q <= '0;
    end else if (rd_fire && !line_pop) begin
      credits_used_q <= credits_used_q + 1'b1;
    end else if (!rd_fire && line_pop) begin
      credits_used_q <= credits_used_q - 1'b1;
    end
  end

  // PAGE RETURN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else if (page_done) begin
      free_valid_q <= 1'b1;
    end else if (free_ready) begin
      free_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (page_done) begin
      free_page_q <= page_q;
    end
  end

  assign free_valid = free_valid_q;
  assign free_page = free_page_q;

  assign done = !active_q && !free_valid_q && (credits_used_q == '0);

  // STATE SNAPSHOT
  always_comb begin
    fsm = '0;
    if (link_busy_q) begin
      fsm[1:0] = flush ? 2'd3 : 2'd2;
    end else if (active_q) begin
      fsm[1:0] = 2'd1;
    end
    fsm[2] = (next_q == NextNeed) || (next_q == NextWait);
    fsm[3] = free_valid_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert ((PageLines % Cfg.ReadBurst) == 0)
    else $error("tev_bld_lines: bursts must not cross pages");
  end

  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_page) && $stable(rd_line))
  else $error("tev_bld_lines: line read dropped or changed");

  assert property (next_valid && !next_ready |=> next_valid && $stable(next_page))
  else $error("tev_bld_lines: next read dropped or changed");

  assert property (free_valid && !free_ready |=> free_valid && $stable(free_page))
  else $error("tev_bld_lines: page return dropped or changed");

  assert property (32'(credits_used_q) <= Cfg.ReadDataDepth)
  else $error("tev_bld_lines: read-data credits overrun");

  assert property (line_pop |-> credits_used_q != '0)
  else $error("tev_bld_lines: line taken without a read");

  assert property (rd_fire && line_ends_page |-> !free_valid_q &&
                   (line_ends_section || (next_q == NextKnown)))
  else $error("tev_bld_lines: page left before its next pointer or return slot");

  assert property (next_rsp_valid |-> next_q == NextWait)
  else $error("tev_bld_lines: next response not expected");

  assert property (start |-> done)
  else $error("tev_bld_lines: event started while the previous one runs");

  assert property (select_step |-> next_q == NextNone)
  else $error("tev_bld_lines: link started with a next read pending");

  // Pages of one readout are returned once each.
  logic [Cfg.NumPages-1:0] freed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= '0;
    end else if (start) begin
      freed_q <= '0;
    end else if (page_done) begin
      freed_q[page_q] <= 1'b1;
    end
  end

  assert property (page_done |-> !freed_q[page_q])
  else $error("tev_bld_lines: page %0d of a readout returned twice", page_q);

  assert property (rd_fire |-> !freed_q[page_q])
  else $error("tev_bld_lines: line read from returned page %0d", page_q);
`endif

endmodule
