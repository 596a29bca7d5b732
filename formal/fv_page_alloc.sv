// Formal harness of the page allocator: contracts of its neighbours and inductive invariants.
module fv_page_alloc
  import tev_pkg::*;
  import fv_pkg::*;
#(
    localparam tev_cfg_t Cfg = FvCfg,
    localparam int unsigned NumLinks = Cfg.NumLinks,
    localparam int unsigned NumPages = Cfg.NumPages,
    localparam int unsigned IndexWidth = $clog2(Cfg.NumPages),
    localparam int unsigned NumRegions = Cfg.NumBanks,
    localparam int unsigned RegionPages = Cfg.NumPages / Cfg.NumBanks,
    localparam int unsigned RegionWidth = $clog2(Cfg.NumBanks),
    localparam int unsigned EntryWidth = $clog2(Cfg.NumPages / Cfg.NumBanks),
    localparam int unsigned RegionCountWidth = $clog2(Cfg.NumPages / Cfg.NumBanks + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    // links
    input logic         [NumLinks-1:0] consume,        // a spare page opens a chain
    input logic         [NumLinks-1:0] next_wr_valid,
    input next_wr_t     [NumLinks-1:0] next_wr,
    // builder
    input logic                        next_rd_valid,
    input next_rd_req_t                next_rd,
    input logic                        free_valid,
    input page_t                       free_page
);

  localparam int unsigned SpareWidth = $clog2(Cfg.SparePages + 1);
  localparam int unsigned ReadLatency = Cfg.NextReadLatency;
  localparam int unsigned InitialGrants = Cfg.NumLinks * Cfg.SparePages;
  localparam int unsigned InitialWidth = $clog2(InitialGrants + 1);
  localparam int unsigned PrefetchDepth = 4;  // as in the unit
  localparam int unsigned PrefetchWidth = $clog2(PrefetchDepth);
  localparam int unsigned PlaceWidth = 4;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [SpareWidth-1:0] spare_count_t;
  typedef logic [PrefetchWidth-1:0] prefetch_ptr_t;
  typedef logic [PlaceWidth-1:0] place_count_t;
  typedef logic [RegionWidth-1:0] region_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [RegionCountWidth-1:0] region_count_t;

  // UNIT
  logic          [     NumLinks-1:0] page_req;
  logic          [     NumLinks-1:0] page_grant;
  page_t                             grant_page;
  logic          [     NumLinks-1:0] next_wr_ready;
  logic                              next_rd_ready;
  logic                              next_rsp_valid;
  next_rd_rsp_t                      next_rsp;
  logic                              free_ready;
  logic                              fill_done;
  page_count_t                       free_count;
  logic                              pop;
  logic                              push;
  fsm_state_t                        fsm;
  logic                              list_write;
  page_t                             list_wdata;

  // internal state for the inductive invariants
  logic                              active;
  logic                              fill_complete;
  page_t                             fill_page;
  entry_t        [   NumRegions-1:0] region_head;
  region_count_t [   NumRegions-1:0] region_count;
  logic                              list_issue;
  logic          [   NumRegions-1:0] region_pick;
  logic          [   NumRegions-1:0] region_priority;
  logic                              list_pin_we;
  index_t                            list_pin_waddr;
  page_t                             list_pin_wdata;
  logic                              list_pin_re;
  index_t                            list_pin_raddr;
  logic                              list_dout_valid;
  page_t                             list_dout;
  page_t         [     NumPages-1:0] list_memory;
  prefetch_ptr_t                     prefetch_read_ptr;
  prefetch_ptr_t                     prefetch_write_ptr;
  logic          [  PrefetchWidth:0] prefetch_count;
  page_t         [PrefetchDepth-1:0] prefetch_entries;
  logic          [ InitialWidth-1:0] initial_count;
  logic                              next_pin_en;
  logic                              next_pin_we;
  page_t                             next_pin_addr;
  page_t                             next_pin_wdata;
  logic                              next_pin_read;
  logic                              next_macro_read;
  page_t                             next_dout;
  page_t         [     NumPages-1:0] next_memory;

  fv_page_alloc_wrap u_wrap (.*);

  fv_reset_start u_start (.*);

  // LINK SPARES
  // A link asks while it holds fewer than its spares and opens chains only once the
  // fill is done, as its input is ignored before.
  spare_count_t spares[NumLinks];

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    logic opens;

    assign page_req[link] = spares[link] < spare_count_t'(Cfg.SparePages);
    assign opens = consume[link] && fill_done && spares[link] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        spares[link] <= '0;
      end else begin
        spares[link] <= spares[link] + spare_count_t'(page_grant[link]) - spare_count_t'(opens);
      end
    end
  end

  // CHECKER
  // The properties and their shadow state are those bound into the unit in
  // simulation.
  next_wr_t      next_wr_array     [  NumLinks];
  region_count_t region_count_array[NumRegions];

  for (genvar link = 0; link < NumLinks; link++) begin : g_next_wr
    assign next_wr_array[link] = next_wr[link];
  end

  for (genvar region = 0; region < NumRegions; region++) begin : g_region_count
    assign region_count_array[region] = region_count[region];
  end

  tev_page_alloc_sva #(
      .Cfg(Cfg)
  ) u_check (
      .next_wr(next_wr_array),
      .region_count(region_count_array),
      .*
  );

  // HANDSHAKE HOLD
  logic                        free_wait;
  page_t                       free_held;
  logic                        read_wait;
  next_rd_req_t                read_held;
  logic         [NumLinks-1:0] chain_wait;
  next_wr_t     [NumLinks-1:0] chain_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_wait  <= 1'b0;
      read_wait  <= 1'b0;
      chain_wait <= '0;
    end else begin
      free_wait  <= free_valid && !free_ready;
      read_wait  <= next_rd_valid && !next_rd_ready;
      chain_wait <= next_wr_valid & ~next_wr_ready;
    end
  end

  always_ff @(posedge clk) begin
    free_held  <= free_page;
    read_held  <= next_rd;
    chain_held <= next_wr;
  end

  // BUILDER AND LINK CONTRACTS
  // The builder frees and reads only pages it holds, and a link chains only pages
  // it holds. The builder has no event, so no page, before the fill is done.
  // Requests stay valid and unchanged until taken.
  assume property (@(posedge clk) !free_valid || (free_page < NumPages && u_check.owned[index_t'(free_page)]));
  assume property (@(posedge clk) !free_valid || fill_done);
  assume property (@(posedge clk) !free_wait || (free_valid && free_page == free_held));
  assume property (@(posedge clk)
      !next_rd_valid || (next_rd.page < NumPages && u_check.owned[index_t'(next_rd.page)]));
  assume property (@(posedge clk) !read_wait || (next_rd_valid && next_rd == read_held));

  for (genvar link = 0; link < NumLinks; link++) begin : g_chain
    assume property (@(posedge clk) !next_wr_valid[link] ||
        (next_wr[link].page < NumPages && next_wr[link].next < NumPages &&
         u_check.owned[index_t'(next_wr[link].page)] &&
         u_check.owned[index_t'(next_wr[link].next)]));
    assume property (@(posedge clk) !chain_wait[link] ||
        (next_wr_valid[link] && next_wr[link] == chain_held[link]));
  end

  // INDUCTIVE INVARIANTS
  // Where each page sits inside the allocator: its residue region of the free list
  // between head and head + count (a write still in the pin flops counts as done),
  // the read in the pin flops, the read data register, the prefetch queue, or not
  // yet written by the fill. With the owned pages every page is in exactly one
  // place. These statements name the unit's internal state; they make the
  // properties above provable by induction.
  page_t       [    NumPages-1:0] list_view;
  page_t       [    NumPages-1:0] next_view;
  logic        [    NumPages-1:0] page_placed_once;
  logic        [    NumPages-1:0] page_inside;
  logic                           places_in_range;
  logic        [InitialWidth-1:0] spare_total;
  page_count_t                    region_total;
  region_t                        write_region;
  region_t                        read_region;

  always_comb begin
    for (int unsigned entry = 0; entry < NumPages; entry++) begin
      list_view[entry] = (list_pin_we && list_pin_waddr == index_t'(entry)) ? list_pin_wdata :
          list_memory[entry];
      next_view[entry] = (next_pin_en && next_pin_we && index_t'(next_pin_addr) == index_t'(entry)) ?
          next_pin_wdata : next_memory[entry];
    end
  end

  // Entry offset of region r, as a list address
  function automatic index_t region_entry(int unsigned region, entry_t head, int unsigned offset);
    return {region_t'(region), entry_t'(head + entry_t'(offset))};
  endfunction

  always_comb begin
    places_in_range = 1'b1;
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned offset = 0; offset < RegionPages; offset++) begin
        if (offset < region_count[region]) begin
          if (list_view[region_entry(
                  region, region_head[region], offset
              )] >= NumPages || region_t'(list_view[region_entry(
                  region, region_head[region], offset
              )]) != region_t'(region)) begin
            places_in_range = 1'b0;
          end
        end
      end
    end
    for (int unsigned offset = 0; offset < PrefetchDepth; offset++) begin
      if (offset < prefetch_count &&
          prefetch_entries[prefetch_read_ptr+prefetch_ptr_t'(offset)] >= NumPages) begin
        places_in_range = 1'b0;
      end
    end
    if (list_pin_re && list_memory[list_pin_raddr] >= NumPages) begin
      places_in_range = 1'b0;
    end
    if (list_dout_valid && list_dout >= NumPages) begin
      places_in_range = 1'b0;
    end
  end

  always_comb begin
    for (int unsigned page = 0; page < NumPages; page++) begin
      place_count_t places;
      places = '0;
      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned offset = 0; offset < RegionPages; offset++) begin
          if (offset < region_count[region] && list_view[region_entry(
                  region, region_head[region], offset
              )] == page_t'(page)) begin
            places = places + 1'b1;
          end
        end
      end
      for (int unsigned offset = 0; offset < PrefetchDepth; offset++) begin
        if (offset < prefetch_count &&
            prefetch_entries[prefetch_read_ptr+prefetch_ptr_t'(offset)] ==
            page_t'(page)) begin
          places = places + 1'b1;
        end
      end
      if (list_pin_re && list_memory[list_pin_raddr] == page_t'(page)) begin
        places = places + 1'b1;
      end
      if (list_dout_valid && list_dout == page_t'(page)) begin
        places = places + 1'b1;
      end
      page_inside[page] = places != '0;
      places = places + place_count_t'(u_check.owned[page]) +
          place_count_t'(!fill_complete && page_t'(page) >= fill_page);
      page_placed_once[page] = places == place_count_t'(1);
    end
  end

  always_comb begin
    spare_total = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      spare_total = spare_total + InitialWidth'(spares[link]);
    end
    region_total = '0;
    for (int unsigned region = 0; region < NumRegions; region++) begin
      region_total = region_total + page_count_t'(region_count[region]);
    end
  end

  assign write_region = region_t'(list_pin_wdata);
  assign read_region  = region_t'(list_pin_raddr >> EntryWidth);

  assert property (@(posedge clk) !rst_n || page_placed_once == '1);
  assert property (@(posedge clk) !rst_n || u_check.allocated == page_inside);
  assert property (@(posedge clk) !rst_n || fill_done || u_check.owned_count == 32'(initial_count));
  assert property (@(posedge clk) !rst_n || places_in_range);
  assert property (@(posedge clk) !rst_n ||
      free_count == region_total + page_count_t'(list_pin_re) + page_count_t'(list_dout_valid) +
      page_count_t'(prefetch_count));
  assert property (@(posedge clk) !rst_n ||
      32'(prefetch_count) + 32'(list_pin_re) + 32'(list_dout_valid) <= PrefetchDepth);
  assert property (@(posedge clk) !rst_n ||
      prefetch_write_ptr == prefetch_read_ptr + prefetch_ptr_t'(prefetch_count));
  assert property (@(posedge clk) !rst_n || !list_pin_we || (list_pin_wdata < NumPages &&
      list_pin_waddr == region_entry(
      write_region, region_head[write_region], 32'(region_count[write_region]) - 1
  )));
  assert property (@(posedge clk) !rst_n || !list_pin_re ||
      entry_t'(list_pin_raddr) == region_head[read_region] - 1'b1);
  assert property (@(posedge clk) !rst_n || fill_complete || fill_page <= NumPages);
  assert property (@(posedge clk) !rst_n || fill_complete || list_pin_we == (fill_page != '0));
  assert property (@(posedge clk) !rst_n || active || (fill_page == '0 && region_total == '0 &&
      !fill_complete && !list_pin_re && !list_dout_valid && prefetch_count == '0 &&
      initial_count == '0 && !fill_done && !next_pin_read && !next_macro_read));
  assert property (@(posedge clk) !rst_n || !fill_done || (fill_complete &&
      initial_count == InitialGrants));
  assert property (@(posedge clk) !rst_n || fill_done || initial_count == spare_total);

  assert property (@(posedge clk) !rst_n || u_check.picked || region_priority == '1);
  assert property (@(posedge clk) !rst_n || !u_check.picked ||
      (u_check.last_pick != '0 && (u_check.last_pick & (u_check.last_pick - 1'b1)) == '0 &&
       region_priority == ~(u_check.last_pick | (u_check.last_pick - 1'b1))));

  for (genvar region = 0; region < NumRegions; region++) begin : g_region_invariant
    assert property (@(posedge clk) !rst_n || region_count[region] <= RegionPages);
    assert property (@(posedge clk) !rst_n || active || region_count[region] == '0);
  end

  for (genvar link = 0; link < NumLinks; link++) begin : g_spare_invariant
    assert property (@(posedge clk) !rst_n || spares[link] <= Cfg.SparePages);
  end

  assert property (@(posedge clk) !rst_n ||
      !(list_pin_re && list_pin_we && list_pin_raddr == list_pin_waddr));

  // Next-table reads in the pin flops and at the macro output
  assert property (@(posedge clk) !rst_n || next_pin_read == u_check.read_pipe[0]);
  assert property (@(posedge clk) !rst_n || next_macro_read == u_check.read_pipe[1]);
  assert property (@(posedge clk) !rst_n || !next_pin_read || (next_pin_en && !next_pin_we));
  assert property (@(posedge clk) !rst_n || !next_pin_read || !u_check.read_pipe_known[0] ||
      next_memory[index_t'(next_pin_addr)] == u_check.read_pipe_next[0]);
  assert property (@(posedge clk) !rst_n || !next_macro_read || !u_check.read_pipe_known[1] ||
      next_dout == u_check.read_pipe_next[1]);

  for (genvar page = 0; page < NumPages; page++) begin : g_next_invariant
    assert property (@(posedge clk) !rst_n || !u_check.next_known[page] ||
        next_view[page] == u_check.next_model[page]);
  end

  // REACHABILITY
  cover property (@(posedge clk) rst_n && fill_done && push && pop);
  cover property (@(posedge clk) rst_n && fill_done && free_count == '0);
  cover property (@(posedge clk) rst_n && list_issue && u_check.picked && u_check.region_full == '1);
  cover property (@(posedge clk) rst_n && next_rsp_valid && u_check.read_pipe_known[ReadLatency-1]);

endmodule
