// Page allocator: next-pointer table, free list in residue rings and spare page grants.
module tev_page_alloc #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type next_wr_t = tev_pkg::next_wr_t,
    parameter type next_rd_req_t = tev_pkg::next_rd_req_t,
    parameter type next_rd_rsp_t = tev_pkg::next_rd_rsp_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                 [Cfg.NumLinks-1:0] page_req,
    output logic                 [Cfg.NumLinks-1:0] page_grant,
    output tev_pkg::page_t                          grant_page,
    input  logic                 [Cfg.NumLinks-1:0] next_wr_valid,
    input  next_wr_t                                next_wr       [Cfg.NumLinks],
    output logic                 [Cfg.NumLinks-1:0] next_wr_ready,
    input  logic                                    next_rd_valid,
    input  next_rd_req_t                            next_rd,
    output logic                                    next_rd_ready,
    output logic                                    next_rsp_valid,
    output next_rd_rsp_t                            next_rsp,
    input  logic                                    free_valid,
    input  tev_pkg::page_t                          free_page,
    output logic                                    free_ready,
    output logic                                    fill_done,
    output tev_pkg::page_count_t                    free_count,
    output logic                                    pop,
    output logic                                    push,
    output tev_pkg::fsm_state_t                     fsm
);

  import tev_pkg::*;

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumPages = Cfg.NumPages;
  localparam int unsigned ListPtrWidth = $clog2(Cfg.NumPages);
  localparam int unsigned NumRegions = Cfg.NumBanks;
  localparam int unsigned RegionWidth = $clog2(Cfg.NumBanks);
  localparam int unsigned RegionPages = Cfg.NumPages / Cfg.NumBanks;
  localparam int unsigned EntryWidth = $clog2(RegionPages);
  localparam int unsigned RegionCountWidth = $clog2(RegionPages + 1);
  localparam page_t PageLast = page_t'(Cfg.NumPages - 1);
  localparam int unsigned InitialGrants = Cfg.NumLinks * Cfg.SparePages;
  localparam int unsigned InitialWidth = $clog2(InitialGrants + 1);

  // Read issue to prefetch entry takes three cycles, so four entries keep one
  // grant a cycle going.
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchLevelWidth = $clog2(PrefetchDepth + 1);

  typedef logic [ListPtrWidth-1:0] list_ptr_t;
  typedef logic [RegionWidth-1:0] region_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [RegionCountWidth-1:0] region_count_t;

  if (RegionPages < 2 || Cfg.NumPages != (1 << ListPtrWidth) ||
      Cfg.NumPages != RegionPages * Cfg.NumBanks) begin : g_region_check
    $error("tev_page_alloc: pages must split into residue regions of two or more");
  end
  if (Cfg.NextReadLatency != 3) begin : g_latency_check
    $error("tev_page_alloc: the next-table pipeline gives a read latency of 3");
  end

  // ACTIVE
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // NEXT TABLE PORT
  // One access a cycle, round robin over the builder's read and the links' chain
  // writes. Every chain is closed before the builder reads it, so their order at
  // the port is free.
  logic  [NumLinks:0] next_req;
  logic  [NumLinks:0] next_grant;
  logic               next_access;
  logic               next_read;
  page_t              next_addr;
  page_t              next_wdata;

  assign next_req    = active ? {next_rd_valid, next_wr_valid} : '0;
  assign next_access = next_grant != '0;
  assign next_read   = next_grant[NumLinks];

  tev_rr_arb #(
      .N(NumLinks + 1)
  ) u_next_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (next_req),
      .advance(next_access),
      .grant  (next_grant)
  );

  assign next_wr_ready = next_grant[NumLinks-1:0];
  assign next_rd_ready = next_read;

  always_comb begin
    next_addr  = next_read ? next_rd.page : '0;
    next_wdata = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (next_grant[link]) begin
        next_addr  = next_addr | next_wr[link].page;
        next_wdata = next_wdata | next_wr[link].next;
      end
    end
  end

  // NEXT TABLE
  logic  next_pin_en;
  logic  next_pin_we;
  page_t next_pin_addr;
  page_t next_pin_wdata;
  page_t next_dout;
  logic  next_pin_read;
  logic  next_macro_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_pin_en     <= 1'b0;
      next_pin_read   <= 1'b0;
      next_macro_read <= 1'b0;
      next_rsp_valid  <= 1'b0;
    end else begin
      next_pin_en     <= next_access;
      next_pin_read   <= next_read;
      next_macro_read <= next_pin_read;
      next_rsp_valid  <= next_macro_read;
    end
  end

  always_ff @(posedge clk) begin
    next_pin_we    <= !next_read;
    next_pin_addr  <= next_addr;
    next_pin_wdata <= next_wdata;
    if (next_macro_read) begin
      next_rsp.next <= next_dout;
    end
  end

  tev_ram_sp #(
      .Words(NumPages),
      .Width(PageWidth)
  ) u_next_table (
      .clk  (clk),
      .en   (next_pin_en),
      .we   (next_pin_we),
      .addr (next_pin_addr[ListPtrWidth-1:0]),
      .wdata(next_pin_wdata),
      .wmask('1),
      .rdata(next_dout)
  );

  // FILL
  // After reset every page is written into the free list, one a cycle, while the
  // links already take their first spares from it.
  logic fill_complete;
  logic fill_write;
  page_t fill_page;
  logic [InitialWidth-1:0] initial_count;
  logic initial_done;

  assign fill_write = active && !fill_complete;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_complete <= 1'b0;
      fill_page     <= '0;
    end else if (fill_write) begin
      fill_page <= fill_page + 1'b1;
      if (fill_page == PageLast) begin
        fill_complete <= 1'b1;
      end
    end
  end

  // FREE LIST REGIONS
  // The list macro holds one ring of RegionPages entries for each residue (page mod
  // NumRegions). Each residue has exactly RegionPages pages, so no ring overflows.
  region_t                        write_region;
  entry_t                         write_entry;
  logic                           list_write;
  page_t                          list_wdata;
  logic                           list_issue;
  region_t                        issue_region;
  entry_t                         issue_entry;
  logic          [NumRegions-1:0] region_ready;
  logic          [NumRegions-1:0] region_pick;
  entry_t                         region_head  [NumRegions];
  region_count_t                  region_count [NumRegions];

  assign free_ready   = active && fill_complete;
  assign push         = free_valid && free_ready;
  assign list_write   = fill_write || push;
  assign list_wdata   = fill_complete ? free_page : fill_page;
  assign write_region = region_t'(list_wdata);

  always_comb begin
    write_entry  = '0;
    issue_region = '0;
    issue_entry  = '0;
    for (int unsigned region = 0; region < NumRegions; region++) begin
      region_ready[region] = region_count[region] != '0;
      if (write_region == region_t'(region)) begin
        write_entry = region_head[region] + entry_t'(region_count[region]);
      end
      if (region_pick[region]) begin
        issue_region = region_t'(region);
        issue_entry  = region_head[region];
      end
    end
  end

  for (genvar region = 0; region < NumRegions; region++) begin : g_region
    logic region_write;
    logic region_issue;

    assign region_write = list_write && write_region == region_t'(region);
    assign region_issue = list_issue && region_pick[region];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        region_head[region]  <= '0;
        region_count[region] <= '0;
      end else begin
        if (region_issue) begin
          region_head[region] <= region_head[region] + 1'b1;
        end
        if (region_write && !region_issue) begin
          region_count[region] <= region_count[region] + 1'b1;
        end else if (region_issue && !region_write) begin
          region_count[region] <= region_count[region] - 1'b1;
        end
      end
    end
  end

  // FREE LIST WRITE
  // Writes are decided here and reach the macro through the pin flops one cycle
  // later. The region count rises with the decision, so a read of that entry is
  // issued at the earliest one cycle later and reaches the macro after the write.
  logic      list_pin_we;
  list_ptr_t list_pin_waddr;
  page_t     list_pin_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_pin_we <= 1'b0;
    end else begin
      list_pin_we <= list_write;
    end
  end

  always_ff @(posedge clk) begin
    list_pin_waddr <= {write_region, write_entry};
    list_pin_wdata <= list_wdata;
  end

  // FREE LIST READ
  // Reads rotate over the regions that hold pages, so consecutive grants come from
  // different residues whenever more than one residue is free.
  logic                               list_pin_re;
  list_ptr_t                          list_pin_raddr;
  page_t                              list_dout;
  logic                               list_dout_valid;
  logic      [PrefetchLevelWidth-1:0] prefetch_level;
  logic      [PrefetchLevelWidth-1:0] prefetch_claimed;

  assign prefetch_claimed = prefetch_level + PrefetchLevelWidth'(list_pin_re) +
      PrefetchLevelWidth'(list_dout_valid);
  assign list_issue = region_ready != '0 && prefetch_claimed < PrefetchLevelWidth'(PrefetchDepth);

  tev_rr_arb #(
      .N(NumRegions)
  ) u_region_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (region_ready),
      .advance(list_issue),
      .grant  (region_pick)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_pin_re     <= 1'b0;
      list_dout_valid <= 1'b0;
    end else begin
      list_pin_re     <= list_issue;
      list_dout_valid <= list_pin_re;
    end
  end

  always_ff @(posedge clk) begin
    list_pin_raddr <= {issue_region, issue_entry};
  end

  tev_ram_1r1w #(
      .Words(NumPages),
      .Width(PageWidth)
  ) u_free_list (
      .clk    (clk),
      .rd_en  (list_pin_re),
      .rd_addr(list_pin_raddr),
      .rd_data(list_dout),
      .wr_en  (list_pin_we),
      .wr_addr(list_pin_waddr),
      .wr_data(list_pin_wdata)
  );

  // PREFETCH QUEUE
  // DOUT goes straight into the queue entries.
  logic  prefetch_valid;
  logic  prefetch_in_ready;
  logic  grant_any;
  page_t prefetch_page;

  tev_fifo #(
      .Depth (PrefetchDepth),
      .data_t(page_t)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (list_dout_valid),
      .in_ready (prefetch_in_ready),
      .in_data  (list_dout),
      .out_valid(prefetch_valid),
      .out_ready(grant_any),
      .out_data (prefetch_page),
      .level    (prefetch_level)
  );

  // GRANTS
  logic [NumLinks-1:0] grant_pick;

  tev_rr_arb #(
      .N(NumLinks)
  ) u_grant_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (page_req),
      .advance(grant_any),
      .grant  (grant_pick)
  );

  assign grant_any = active && prefetch_valid && page_req != '0;
  assign page_grant = grant_any ? grant_pick : '0;
  assign grant_page = prefetch_page;

  // INITIAL SPARES AND COUNTS
  // The first NumLinks * SparePages grants after reset are the initial spares, and
  // every later grant is a pop.
  assign pop = grant_any && initial_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initial_count <= '0;
    end else if (grant_any && !initial_done) begin
      initial_count <= initial_count + 1'b1;
    end
  end

  assign initial_done = initial_count == InitialWidth'(InitialGrants);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_done <= 1'b0;
    end else if (fill_complete && initial_done) begin
      fill_done <= 1'b1;
    end
  end

  // FILL STATE
  localparam fsm_state_t FsmFill = 4'd0;
  localparam fsm_state_t FsmSpares = 4'd1;
  localparam fsm_state_t FsmReady = 4'd2;

  assign fsm = fill_done ? FsmReady : fill_complete ? FsmSpares : FsmFill;

  // COUNT
  // Pages in the free list, on their way out of it and in the prefetch queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= '0;
    end else if (list_write && !grant_any) begin
      free_count <= free_count + 1'b1;
    end else if (grant_any && !list_write) begin
      free_count <= free_count - 1'b1;
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

`ifndef SYNTHESIS
  // Pages held by the allocator, for the ownership checks only
  logic [NumPages-1:0] page_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_free <= '0;
    end else begin
      if (list_write) begin
        page_free[list_wdata[ListPtrWidth-1:0]] <= 1'b1;
      end
      if (grant_any) begin
        page_free[grant_page[ListPtrWidth-1:0]] <= 1'b0;
      end
    end
  end

  assert property (list_write |-> !page_free[list_wdata[ListPtrWidth-1:0]])
  else $error("tev_page_alloc: page %0d freed twice", list_wdata);

  assert property (grant_any |-> page_free[grant_page[ListPtrWidth-1:0]])
  else $error("tev_page_alloc: page %0d granted while owned", grant_page);

  assert property (list_write |-> 32'(list_wdata) < NumPages)
  else $error("tev_page_alloc: page %0d out of range", list_wdata);

  assert property ($countones(page_free) == int'(free_count))
  else $error("tev_page_alloc: free count %0d disagrees with the pages held", free_count);

  // In Verilator the $stable history of a generate loop is shared by its iterations,
  // so the chain write checks keep their own copies.
  for (genvar link = 0; link < NumLinks; link++) begin : g_chain_assert
    next_wr_t link_next;
    next_wr_t held_next;
    logic     held_wait;

    assign link_next = next_wr[link];

    always_ff @(posedge clk) begin
      held_next <= link_next;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_wait <= 1'b0;
      end else begin
        held_wait <= next_wr_valid[link] && !next_wr_ready[link];
      end
    end

    assert property (next_wr_valid[link] && next_wr_ready[link] |->
        !page_free[link_next.page[ListPtrWidth-1:0]] &&
        !page_free[link_next.next[ListPtrWidth-1:0]])
    else $error("tev_page_alloc: link %0d chains a free page", link);

    assert property (held_wait |-> next_wr_valid[link] && link_next == held_next)
    else $error("tev_page_alloc: link %0d chain write dropped or changed", link);
  end

  assert property (next_rd_valid && next_rd_ready |-> !page_free[next_rd.page[ListPtrWidth-1:0]])
  else $error("tev_page_alloc: next pointer of free page %0d read", next_rd.page);

  // Region read last, for the rotation check
  logic [NumRegions-1:0] last_pick;
  logic                  picked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked    <= 1'b0;
      last_pick <= '0;
    end else if (list_issue) begin
      picked    <= 1'b1;
      last_pick <= region_pick;
    end
  end

  assert property (list_issue && picked && region_ready == '1 |->
      region_pick == {last_pick[NumRegions-2:0], last_pick[NumRegions-1]})
  else $error("tev_page_alloc: free list read out of residue order");
`endif

  assert property ($onehot0(page_grant))
  else $error("tev_page_alloc: grant not one-hot");

  assert property ((page_grant & ~page_req) == '0)
  else $error("tev_page_alloc: grant without a request");

  for (genvar region = 0; region < NumRegions; region++) begin : g_region_assert
    assert property (32'(region_count[region]) <= RegionPages)
    else $error("tev_page_alloc: free list region %0d overflow", region);

    assert property (g_region[region].region_write |-> 32'(region_count[region]) < RegionPages)
    else $error("tev_page_alloc: page pushed into the full region %0d", region);
  end

  assert property (list_issue |-> $onehot(region_pick) && (region_pick & region_ready) != '0)
  else $error("tev_page_alloc: free list read from an empty region");

  assert property (32'(free_count) <= NumPages)
  else $error("tev_page_alloc: free count overflow");

  assert property (list_dout_valid |-> prefetch_in_ready)
  else $error("tev_page_alloc: prefetch queue overflow");

  assert property (fill_done |=> fill_done)
  else $error("tev_page_alloc: fill_done fell");

  assert property (next_rd_valid && !next_rd_ready |=> next_rd_valid && $stable(next_rd))
  else $error("tev_page_alloc: next read dropped or changed before it was taken");

  assert property (free_valid && !free_ready |=> free_valid && $stable(free_page))
  else $error("tev_page_alloc: free dropped or changed before it was taken");

  assert property (next_rd_valid && next_rd_ready |-> ##3 next_rsp_valid)
  else $error("tev_page_alloc: next pointer late");

  assert property (next_rsp_valid |-> $past(next_rd_valid && next_rd_ready, 3))
  else $error("tev_page_alloc: next pointer without a read");

endmodule
