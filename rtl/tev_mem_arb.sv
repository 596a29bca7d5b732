// Event memory of eight single-port banks with a write-priority arbiter per bank.
module tev_mem_arb #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type mem_wr_req_t = tev_pkg::mem_wr_req_t,
    parameter type mem_wr_line_t = tev_pkg::mem_wr_line_t,
    parameter type mem_rd_req_t = tev_pkg::mem_rd_req_t,
    parameter type mem_rd_rsp_t = tev_pkg::mem_rd_rsp_t
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic         [               Cfg.NumLinks-1:0] wr_valid,
    input  mem_wr_req_t                                    wr_req      [Cfg.NumLinks],
    output logic         [               Cfg.NumLinks-1:0] wr_ready,
    input  logic         [$clog2(Cfg.LineFifoDepth+1)-1:0] fifo_level  [Cfg.NumLinks],
    input  mem_wr_line_t                                   wr_line     [Cfg.NumLinks],
    input  logic                                           rd_valid,
    input  mem_rd_req_t                                    rd_req,
    output logic                                           rd_ready,
    output logic                                           rd_rsp_valid,
    output mem_rd_rsp_t                                    rd_rsp
);

  import tev_pkg::*;

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned BankSelWidth = $clog2(Cfg.NumBanks);
  localparam int unsigned BankRowWidth = $clog2(Cfg.BankRows);
  localparam int unsigned PageRowsWidth = $clog2(Cfg.PageLines / Cfg.NumBanks);
  localparam int unsigned LevelWidth = $clog2(Cfg.LineFifoDepth + 1);
  localparam int unsigned BurstWidth = $clog2(Cfg.ReadBurst + 1);
  localparam int unsigned ReadWaitLimit = 2 * Cfg.ReadBurst;
  localparam int unsigned ReadWaitWidth = $clog2(ReadWaitLimit + 1);
  localparam int unsigned FullWaitLimit = 3;
  localparam int unsigned FullWaitWidth = $clog2(FullWaitLimit + 1);

  // A line FIFO at its high-water mark beats a read burst.
  localparam logic [LevelWidth-1:0] HighWater = LevelWidth'(Cfg.LineFifoDepth - 1);

  typedef logic [BankSelWidth-1:0] bank_sel_t;
  typedef logic [BankRowWidth-1:0] row_t;

  if (Cfg.NumBanks != (1 << BankSelWidth)) begin : g_banks_check
    $error("tev_mem_arb: NumBanks must be a power of two");
  end
  if (BankSelWidth > BankWidth) begin : g_bank_field_check
    $error("tev_mem_arb: the bank field of a write is narrower than the bank number");
  end
  if (Cfg.MemReadLatency != 4) begin : g_latency_check
    $error("tev_mem_arb: the bank pipeline gives a read latency of 4");
  end
  if (Cfg.NumPages * Cfg.PageLines != Cfg.NumBanks * Cfg.BankRows) begin : g_size_check
    $error("tev_mem_arb: pages do not fill the banks");
  end

  // Page p line l sits in bank (p + l) mod NumBanks at row p * PageLines / NumBanks
  // + l / NumBanks.
  function automatic row_t row_of(page_t page, line_idx_t line);
    return row_t'((32'(page) << PageRowsWidth) | (32'(line) >> BankSelWidth));
  endfunction

  // ACTIVE
  // No transfer is accepted in reset or in the first cycle after it.
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // REQUEST DECODE
  // The bank of a write comes from a register in its link, so the arbiters start from
  // flops.
  logic      [NumLinks-1:0] urgent;
  logic      [NumLinks-1:0] level_at_least[Cfg.LineFifoDepth+1];
  bank_sel_t                read_bank;

  always_comb begin
    for (int unsigned link = 0; link < NumLinks; link++) begin
      urgent[link] = fifo_level[link] >= HighWater;
      for (int unsigned level = 0; level <= Cfg.LineFifoDepth; level++) begin
        level_at_least[level][link] = 32'(fifo_level[link]) >= level;
      end
    end
  end

  assign read_bank = rd_req.page[BankSelWidth-1:0] + rd_req.line[BankSelWidth-1:0];

  // READ PRIORITY
  // The reads after a granted one form a burst that keeps its banks, and a read that
  // has waited ReadWaitLimit cycles gets the same rank. Both lose to urgent writes.
  logic [   BurstWidth-1:0] burst_left;
  logic [ReadWaitWidth-1:0] read_wait;
  logic                     read_ranked;
  logic                     read_taken;

  assign read_ranked = burst_left != '0 || read_wait == ReadWaitWidth'(ReadWaitLimit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_left <= '0;
      read_wait  <= '0;
    end else begin
      if (!rd_valid) begin
        burst_left <= '0;
      end else if (read_taken) begin
        burst_left <= (burst_left == '0) ? BurstWidth'(Cfg.ReadBurst - 1) : burst_left - 1'b1;
      end
      if (read_taken || !rd_valid) begin
        read_wait <= '0;
      end else if (read_wait != ReadWaitWidth'(ReadWaitLimit)) begin
        read_wait <= read_wait + 1'b1;
      end
    end
  end

  // BANK ARBITERS
  // Fullest line FIFO first, round robin among equals. A read goes ahead of the
  // writes when none targets its bank, or when it is ranked and no urgent write does.
  logic [NumLinks-1:0] bank_req     [NumBanks];
  logic [NumLinks-1:0] bank_eligible[NumBanks];
  logic [NumLinks-1:0] bank_pick    [NumBanks];
  logic [NumLinks-1:0] bank_grant   [NumBanks];
  logic [NumBanks-1:0] bank_read;
  logic [NumBanks-1:0] bank_write;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_arb
    always_comb begin
      for (int unsigned link = 0; link < NumLinks; link++) begin
        bank_req[bank][link] = wr_valid[link] && wr_req[link].bank == bank_t'(bank);
      end
      bank_eligible[bank] = bank_req[bank];
      for (int unsigned level = 2; level <= Cfg.LineFifoDepth; level++) begin
        if ((bank_req[bank] & level_at_least[level]) != '0) begin
          bank_eligible[bank] = bank_req[bank] & level_at_least[level];
        end
      end
    end

    tev_rr_arb #(
        .N(NumLinks)
    ) u_rr_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (bank_eligible[bank]),
        .advance(bank_write[bank]),
        .grant  (bank_pick[bank])
    );

    assign bank_read[bank] = active && rd_valid && read_bank == bank_sel_t'(bank) &&
        (bank_req[bank] == '0 || (read_ranked && (bank_req[bank] & urgent) == '0));
    assign bank_write[bank] = active && bank_req[bank] != '0 && !bank_read[bank];
    assign bank_grant[bank] = bank_write[bank] ? bank_pick[bank] : '0;
  end

  always_comb begin
    wr_ready = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      wr_ready = wr_ready | bank_grant[bank];
    end
  end

  assign rd_ready   = |bank_read;
  assign read_taken = rd_valid && rd_ready;

  // DECISIONS
  // Arbitration ends at these flops and the pins are selected from them in the next
  // cycle, when every link drives the line it presented. The hold repair of the link
  // inputs then lands on the short path into the pins and not on the arbiters.
  logic      [NumBanks-1:0] decided_read;
  logic      [NumBanks-1:0] decided_write;
  logic      [NumLinks-1:0] decided_grant     [NumBanks];
  row_t                     decided_read_row;
  bank_sel_t                decided_read_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_read  <= '0;
      decided_write <= '0;
    end else begin
      decided_read  <= bank_read;
      decided_write <= bank_write;
    end
  end

  always_ff @(posedge clk) begin
    decided_grant     <= bank_grant;
    decided_read_row  <= row_of(rd_req.page, rd_req.line);
    decided_read_bank <= read_bank;
  end

  // WRITE SELECT
  row_t       write_row [NumBanks];
  line_data_t write_data[NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_write_select
    always_comb begin
      write_row[bank]  = '0;
      write_data[bank] = '0;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (decided_grant[bank][link]) begin
          write_row[bank]  = write_row[bank] | row_of(wr_line[link].page, wr_line[link].line);
          write_data[bank] = write_data[bank] | wr_line[link].data;
        end
      end
    end
  end

  // MACRO PINS
  logic       [NumBanks-1:0] pin_en;
  logic       [NumBanks-1:0] pin_we;
  row_t                      pin_addr [NumBanks];
  line_data_t                pin_wdata[NumBanks];
  line_data_t                bank_dout[NumBanks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_en <= '0;
    end else begin
      pin_en <= decided_read | decided_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      pin_we[bank]    <= decided_write[bank];
      pin_addr[bank]  <= decided_read[bank] ? decided_read_row : write_row[bank];
      pin_wdata[bank] <= write_data[bank];
    end
  end

  // BANKS
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    tev_ram_sp #(
        .Words(Cfg.BankRows),
        .Width(LineWidth)
    ) u_ram (
        .clk  (clk),
        .en   (pin_en[bank]),
        .we   (pin_we[bank]),
        .addr (pin_addr[bank]),
        .wdata(pin_wdata[bank]),
        .wmask('1),
        .rdata(bank_dout[bank])
    );
  end

  // READ RETURN
  // DOUT is captured beside its bank, in a register clocked only in the cycle after
  // that bank was read, because the slow-corner clock to DOUT leaves no time to cross
  // the die first. The bank select follows the captures. Decision, pins, DOUT and
  // capture give the four cycles.
  logic       [NumBanks-1:0] pin_read;
  logic       [NumBanks-1:0] macro_read;
  bank_sel_t                 pin_read_bank;
  bank_sel_t                 macro_read_bank;
  bank_sel_t                 capture_bank;
  line_data_t                bank_capture    [NumBanks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_read     <= '0;
      macro_read   <= '0;
      rd_rsp_valid <= 1'b0;
    end else begin
      pin_read     <= decided_read;
      macro_read   <= pin_read;
      rd_rsp_valid <= macro_read != '0;
    end
  end

  always_ff @(posedge clk) begin
    pin_read_bank   <= decided_read_bank;
    macro_read_bank <= pin_read_bank;
    capture_bank    <= macro_read_bank;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_capture
    tev_gated_reg #(
        .data_t(line_data_t)
    ) u_capture (
        .clk   (clk),
        .enable(macro_read[bank]),
        .d     (bank_dout[bank]),
        .q     (bank_capture[bank])
    );
  end

  always_comb begin
    rd_rsp      = '0;
    rd_rsp.data = bank_capture[capture_bank];
  end

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // In Verilator the $stable history of a generate loop is shared by its iterations,
  // so the handshake checks below keep their own copies. They are
  // left out of synthesis.
`ifndef SYNTHESIS
  for (genvar link = 0; link < NumLinks; link++) begin : g_link_assert
    logic         [FullWaitWidth-1:0] full_wait;
    logic                             held_wait;
    logic                             line_held;  // held_wait of the cycle before
    logic                             presented;
    mem_wr_req_t                      link_req;
    mem_wr_req_t                      held_req;
    mem_wr_line_t                     link_line;
    mem_wr_line_t                     held_line;

    assign link_req  = wr_req[link];
    assign link_line = wr_line[link];

    always_ff @(posedge clk) begin
      held_req  <= link_req;
      held_line <= link_line;
    end

    // Cycles a link has spent at FIFO depth without a write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        full_wait <= '0;
        held_wait <= 1'b0;
        line_held <= 1'b0;
        presented <= 1'b0;
      end else begin
        held_wait <= wr_valid[link] && !wr_ready[link];
        line_held <= held_wait;
        presented <= wr_valid[link];
        if (!wr_valid[link] || wr_ready[link] || 32'(fifo_level[link]) != Cfg.LineFifoDepth) begin
          full_wait <= '0;
        end else if (full_wait != FullWaitWidth'(FullWaitLimit)) begin
          full_wait <= full_wait + 1'b1;
        end
      end
    end

    assert property (held_wait |-> wr_valid[link] && link_req == held_req)
    else $error("tev_mem_arb: link %0d write dropped or changed before it was taken", link);

    assert property (wr_valid[link] |-> fifo_level[link] != '0)
    else $error("tev_mem_arb: link %0d writes from an empty FIFO", link);

    assert property (line_held |-> link_line == held_line)
    else $error("tev_mem_arb: link %0d line changed before it was taken", link);

    assert property (presented |->
        32'(held_req.bank) == (32'(link_line.page) + 32'(link_line.line)) % NumBanks)
    else
      $error(
          "tev_mem_arb: link %0d requested bank %0d, not that of its page and line",
          link,
          held_req.bank
      );

    assert property (32'(fifo_level[link]) <= Cfg.LineFifoDepth)
    else $error("tev_mem_arb: link %0d FIFO level out of range", link);

    assert property (full_wait != FullWaitWidth'(FullWaitLimit))
    else
      $error(
          "tev_mem_arb: full line FIFO of link %0d not served in %0d cycles", link, FullWaitLimit
      );
  end
`endif

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_assert
    assert property ($onehot0(bank_grant[bank]))
    else $error("tev_mem_arb: bank %0d grant not one-hot", bank);

    assert property (!(bank_read[bank] && bank_write[bank]))
    else $error("tev_mem_arb: bank %0d read and write in one cycle", bank);

    assert property (bank_read[bank] |-> (bank_req[bank] & urgent) == '0)
    else $error("tev_mem_arb: read beat an urgent write at bank %0d", bank);

    assert property (bank_read[bank] && bank_req[bank] != '0 |-> read_ranked)
    else $error("tev_mem_arb: unranked read beat a write at bank %0d", bank);

    assert property (bank_write[bank] |-> (bank_grant[bank] & bank_eligible[bank]) != '0)
    else $error("tev_mem_arb: bank %0d wrote a line that was not among the fullest", bank);

    assert property (decided_write[bank] ? $onehot(decided_grant[bank]) : decided_grant[bank] == '0)
    else $error("tev_mem_arb: bank %0d selects write data without exactly one grant", bank);
  end

  assert property ($onehot0(bank_read))
  else $error("tev_mem_arb: read granted at two banks");

  assert property ($onehot0(macro_read))
  else $error("tev_mem_arb: two banks captured in one cycle");

  assert property (rd_rsp_valid |-> $past(macro_read) == NumBanks'(1'b1) << capture_bank)
  else $error("tev_mem_arb: read data selected from a bank that was not read");

  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_req))
  else $error("tev_mem_arb: read dropped or changed before it was taken");

  assert property (read_taken |-> ##4 rd_rsp_valid)
  else $error("tev_mem_arb: read data late");

  assert property (rd_rsp_valid |-> $past(read_taken, 4))
  else $error("tev_mem_arb: read data without a read");

endmodule
