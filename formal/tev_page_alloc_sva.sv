// Checker of the page allocator: no page granted twice, lost or freed twice, and chain pointers kept.
module tev_page_alloc_sva #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type next_wr_t = tev_pkg::next_wr_t,
    parameter type next_rd_req_t = tev_pkg::next_rd_req_t,
    parameter type next_rd_rsp_t = tev_pkg::next_rd_rsp_t,
    localparam int unsigned NumRegions = Cfg.NumBanks,
    localparam int unsigned RegionCountWidth = $clog2(Cfg.NumPages / Cfg.NumBanks + 1)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                 [    Cfg.NumLinks-1:0] page_req,
    input logic                 [    Cfg.NumLinks-1:0] page_grant,
    input tev_pkg::page_t                              grant_page,
    input logic                 [    Cfg.NumLinks-1:0] next_wr_valid,
    input next_wr_t                                    next_wr       [Cfg.NumLinks],
    input logic                 [    Cfg.NumLinks-1:0] next_wr_ready,
    input logic                                        next_rd_valid,
    input next_rd_req_t                                next_rd,
    input logic                                        next_rd_ready,
    input logic                                        next_rsp_valid,
    input next_rd_rsp_t                                next_rsp,
    input logic                                        free_valid,
    input tev_pkg::page_t                              free_page,
    input logic                                        free_ready,
    input logic                                        fill_done,
    input tev_pkg::page_count_t                        free_count,
    input logic                                        pop,
    input logic                                        push,
    input tev_pkg::fsm_state_t                         fsm,
    // state inside the allocator
    input logic                                        list_write,
    input tev_pkg::page_t                              list_wdata,
    input logic                                        fill_complete,
    input logic                                        list_issue,
    input logic                 [      NumRegions-1:0] region_pick,
    input logic                 [RegionCountWidth-1:0] region_count  [  NumRegions]
);

  import tev_pkg::*;

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumPages = Cfg.NumPages;
  localparam int unsigned ReadLatency = Cfg.NextReadLatency;

  logic        granted;
  int unsigned owned_count;

  assign granted = page_grant != '0;

  // OWNERSHIP SHADOW
  // owned: granted to a link and not yet freed by the builder. allocated: in the
  // allocator (free list, its pipeline or the prefetch queue).
  logic [NumPages-1:0] owned;
  logic [NumPages-1:0] allocated;

  assign owned_count = $countones(owned);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned     <= '0;
      allocated <= '0;
    end else begin
      if (push && 32'(free_page) < NumPages) begin
        owned[free_page] <= 1'b0;
      end
      if (granted && 32'(grant_page) < NumPages) begin
        owned[grant_page]     <= 1'b1;
        allocated[grant_page] <= 1'b0;
      end
      if (list_write && 32'(list_wdata) < NumPages) begin
        allocated[list_wdata] <= 1'b1;
      end
    end
  end

  // NEXT TABLE SHADOW
  page_t [   NumPages-1:0] next_model;
  logic  [   NumPages-1:0] next_known;
  logic  [ReadLatency-1:0] read_pipe;
  logic  [ReadLatency-1:0] read_pipe_known;
  page_t [ReadLatency-1:0] read_pipe_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_known      <= '0;
      read_pipe       <= '0;
      read_pipe_known <= '0;
    end else begin
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (next_wr_valid[link] && next_wr_ready[link] && 32'(next_wr[link].page) < NumPages) begin
          next_known[next_wr[link].page] <= 1'b1;
        end
      end
      read_pipe <= {read_pipe[ReadLatency-2:0], next_rd_valid && next_rd_ready};
      read_pipe_known <= {
        read_pipe_known[ReadLatency-2:0], 32'(next_rd.page) < NumPages && next_known[next_rd.page]
      };
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (next_wr_valid[link] && next_wr_ready[link] && 32'(next_wr[link].page) < NumPages) begin
        next_model[next_wr[link].page] <= next_wr[link].next;
      end
    end
    if (32'(next_rd.page) < NumPages) begin
      read_pipe_next[0] <= next_model[next_rd.page];
    end
    for (int unsigned stage = 1; stage < ReadLatency; stage++) begin
      read_pipe_next[stage] <= read_pipe_next[stage-1];
    end
  end

  // ROTATION SHADOW
  logic [NumRegions-1:0] region_full;
  logic [NumRegions-1:0] last_pick;
  logic                  picked;

  always_comb begin
    for (int unsigned region = 0; region < NumRegions; region++) begin
      region_full[region] = region_count[region] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked    <= 1'b0;
      last_pick <= '0;
    end else if (list_issue) begin
      picked    <= 1'b1;
      last_pick <= region_pick;
    end
  end

  // ASSERTIONS
  // Each one is a single expression, which both the formal proofs and the
  // simulation take.

  // GRANTS
  // One grant at a time, to a requesting link. A page granted to a link is not
  // granted again until the builder frees it.
  grant_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (page_grant & (page_grant - 1'b1)) == '0 && (page_grant & ~page_req) == '0)
  else $error("tev_page_alloc_sva: grants %b for requests %b", page_grant, page_req);

  grant_free_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      !granted || (32'(grant_page) < NumPages && !owned[grant_page]))
  else
    $error("tev_page_alloc_sva: page %0d granted while a link or the builder holds it", grant_page);

  // FREES
  // The builder frees only pages it holds, and no page enters the free list while
  // the allocator already holds it.
  free_held_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      !push || (32'(free_page) < NumPages && owned[free_page]))
  else $error("tev_page_alloc_sva: page %0d freed while it is free", free_page);

  list_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !list_write || (32'(list_wdata) < NumPages && !allocated[list_wdata]))
  else $error("tev_page_alloc_sva: page %0d written to the free list twice", list_wdata);

  list_write_unheld :
  assert property (@(posedge clk) disable iff (!rst_n)
      !list_write || (32'(list_wdata) < NumPages && (!owned[list_wdata] || push)))
  else $error("tev_page_alloc_sva: page %0d written to the free list while it is held", list_wdata);

  held_or_free :
  assert property (@(posedge clk) disable iff (!rst_n) (allocated & owned) == '0)
  else $error("tev_page_alloc_sva: a page is both free and held");

  // FILL STATE
  fill_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsm == (fill_done ? 4'd2 : fill_complete ? 4'd1 : 4'd0))
  else $error("tev_page_alloc_sva: snapshot state %0d disagrees with the fill", fsm);

  // CHAINS
  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    next_wr_t chain;

    assign chain = next_wr[link];

    chain_held_pages :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(next_wr_valid[link] && next_wr_ready[link]) ||
        (32'(chain.page) < NumPages && 32'(chain.next) < NumPages &&
         owned[chain.page] && owned[chain.next]))
    else
      $error(
          "tev_page_alloc_sva: link %0d chains page %0d to %0d, not both held",
          link,
          chain.page,
          chain.next
      );
  end

  // A read of a page that no one holds only returns a stale pointer, so only reads
  // of pages in the free list are flagged.
  read_unfree_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(next_rd_valid && next_rd_ready) ||
      (32'(next_rd.page) < NumPages && !allocated[next_rd.page]))
  else $error("tev_page_alloc_sva: next pointer of page %0d read while it is free", next_rd.page);

  // COUNTS
  // Pages held outside plus the free count make up every page once the fill is done.
  count_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fill_done || 32'(free_count) + owned_count == NumPages)
  else
    $error(
        "tev_page_alloc_sva: %0d free and %0d held of %0d pages", free_count, owned_count, NumPages
    );

  count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) + owned_count <= NumPages)
  else
    $error(
        "tev_page_alloc_sva: %0d free and %0d held of %0d pages", free_count, owned_count, NumPages
    );

  pop_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n) pop == (granted && fill_done))
  else $error("tev_page_alloc_sva: pop does not match the grants");

  push_on_free :
  assert property (@(posedge clk) disable iff (!rst_n) push == (free_valid && free_ready))
  else $error("tev_page_alloc_sva: push does not match the frees");

  // NEXT TABLE
  // A read returns after exactly NextReadLatency cycles the pointer last written.
  next_latency :
  assert property (@(posedge clk) disable iff (!rst_n) next_rsp_valid == read_pipe[ReadLatency-1])
  else $error("tev_page_alloc_sva: next pointer response not NextReadLatency after its read");

  next_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(next_rsp_valid && read_pipe_known[ReadLatency-1]) ||
      next_rsp.next == read_pipe_next[ReadLatency-1])
  else
    $error(
        "tev_page_alloc_sva: next pointer %0d read, %0d written",
        next_rsp.next,
        read_pipe_next[ReadLatency-1]
    );

  // RESIDUE ROTATION
  // A free-list read takes a region that holds pages. While every region holds
  // pages, each read takes the region after the one read last, so consecutive
  // grants cycle through the residues.
  rotation_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !list_issue || (region_pick & region_full) != '0)
  else $error("tev_page_alloc_sva: free list read from an empty region");

  rotation_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(list_issue && picked && region_full == '1) ||
      region_pick == {last_pick[NumRegions-2:0], last_pick[NumRegions-1]})
  else $error("tev_page_alloc_sva: free list read out of residue order");

endmodule

// The formal harness instantiates the checker itself, as Yosys reads it apart from
// the unit (and defines SYNTHESIS).
`ifndef SYNTHESIS
bind tev_page_alloc tev_page_alloc_sva #(.Cfg(Cfg)) u_page_alloc_sva (.*);
`endif
