// Page allocator at the formal configuration, elaborated without its concurrent assertions.
module fv_page_alloc_wrap
  import tev_pkg::*;
  import fv_pkg::*;
#(
    localparam tev_cfg_t Cfg = FvCfg,
    localparam int unsigned NumLinks = Cfg.NumLinks,
    localparam int unsigned NumPages = Cfg.NumPages,
    localparam int unsigned IndexWidth = $clog2(Cfg.NumPages),
    localparam int unsigned NumRegions = Cfg.NumBanks,
    localparam int unsigned EntryWidth = $clog2(Cfg.NumPages / Cfg.NumBanks),
    localparam int unsigned RegionCountWidth = $clog2(Cfg.NumPages / Cfg.NumBanks + 1),
    localparam int unsigned PrefetchDepth = 4,  // as in the unit
    localparam int unsigned PrefetchWidth = $clog2(PrefetchDepth),
    localparam int unsigned InitialWidth = $clog2(Cfg.NumLinks * Cfg.SparePages + 1)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic         [     NumLinks-1:0]                       page_req,
    output logic         [     NumLinks-1:0]                       page_grant,
    output page_t                                                  grant_page,
    input  logic         [     NumLinks-1:0]                       next_wr_valid,
    input  next_wr_t     [     NumLinks-1:0]                       next_wr,
    output logic         [     NumLinks-1:0]                       next_wr_ready,
    input  logic                                                   next_rd_valid,
    input  next_rd_req_t                                           next_rd,
    output logic                                                   next_rd_ready,
    output logic                                                   next_rsp_valid,
    output next_rd_rsp_t                                           next_rsp,
    input  logic                                                   free_valid,
    input  page_t                                                  free_page,
    output logic                                                   free_ready,
    output logic                                                   fill_done,
    output page_count_t                                            free_count,
    output logic                                                   pop,
    output logic                                                   push,
    output fsm_state_t                                             fsm,
    // free list writes, for the allocator-side double-free check
    output logic                                                   list_write,
    output page_t                                                  list_wdata,
    // internal state for the inductive invariants of the proof
    output logic                                                   active,
    output logic                                                   fill_complete,
    output page_t                                                  fill_page,
    output logic         [   NumRegions-1:0][      EntryWidth-1:0] region_head,
    output logic         [   NumRegions-1:0][RegionCountWidth-1:0] region_count,
    output logic                                                   list_issue,
    output logic         [   NumRegions-1:0]                       region_pick,
    output logic         [   NumRegions-1:0]                       region_priority,
    output logic                                                   list_pin_we,
    output logic         [   IndexWidth-1:0]                       list_pin_waddr,
    output page_t                                                  list_pin_wdata,
    output logic                                                   list_pin_re,
    output logic         [   IndexWidth-1:0]                       list_pin_raddr,
    output logic                                                   list_dout_valid,
    output page_t                                                  list_dout,
    output page_t        [     NumPages-1:0]                       list_memory,
    output logic         [PrefetchWidth-1:0]                       prefetch_read_ptr,
    output logic         [PrefetchWidth-1:0]                       prefetch_write_ptr,
    output logic         [  PrefetchWidth:0]                       prefetch_count,
    output page_t        [PrefetchDepth-1:0]                       prefetch_entries,
    output logic         [ InitialWidth-1:0]                       initial_count,
    output logic                                                   next_pin_en,
    output logic                                                   next_pin_we,
    output page_t                                                  next_pin_addr,
    output page_t                                                  next_pin_wdata,
    output logic                                                   next_pin_read,
    output logic                                                   next_macro_read,
    output page_t                                                  next_dout,
    output page_t        [     NumPages-1:0]                       next_memory
);

  // The unit's own concurrent assertions use implications that the Yosys frontend
  // does not take, so the unit is read here with assertions ignored and the harness
  // is read in a second pass with its own.

  next_wr_t next_wr_array[NumLinks];

  for (genvar link = 0; link < NumLinks; link++) begin : g_next_wr
    assign next_wr_array[link] = next_wr[link];
  end

  tev_page_alloc #(
      .Cfg(Cfg)
  ) u_dut (
      .next_wr(next_wr_array),
      .*
  );

  assign list_write         = u_dut.list_write;
  assign list_wdata         = u_dut.list_wdata;

  // INTERNAL STATE
  assign active             = u_dut.active;
  assign fill_complete      = u_dut.fill_complete;
  assign fill_page          = u_dut.fill_page;
  assign list_issue         = u_dut.list_issue;
  assign region_pick        = u_dut.region_pick;
  assign region_priority    = u_dut.u_region_arb.priority_mask;
  assign list_pin_we        = u_dut.list_pin_we;
  assign list_pin_waddr     = u_dut.list_pin_waddr;
  assign list_pin_wdata     = u_dut.list_pin_wdata;
  assign list_pin_re        = u_dut.list_pin_re;
  assign list_pin_raddr     = u_dut.list_pin_raddr;
  assign list_dout_valid    = u_dut.list_dout_valid;
  assign list_dout          = u_dut.list_dout;
  assign prefetch_read_ptr  = u_dut.u_prefetch.read_ptr;
  assign prefetch_write_ptr = u_dut.u_prefetch.write_ptr;
  assign prefetch_count     = u_dut.u_prefetch.count;
  assign initial_count      = u_dut.initial_count;
  assign next_pin_en        = u_dut.next_pin_en;
  assign next_pin_we        = u_dut.next_pin_we;
  assign next_pin_addr      = u_dut.next_pin_addr;
  assign next_pin_wdata     = u_dut.next_pin_wdata;
  assign next_pin_read      = u_dut.next_pin_read;
  assign next_macro_read    = u_dut.next_macro_read;
  assign next_dout          = u_dut.next_dout;

  for (genvar region = 0; region < NumRegions; region++) begin : g_region
    assign region_head[region]  = u_dut.region_head[region];
    assign region_count[region] = u_dut.region_count[region];
  end

  for (genvar page = 0; page < NumPages; page++) begin : g_memory
    assign list_memory[page] = u_dut.u_free_list.g_model.memory[page];
    assign next_memory[page] = u_dut.u_next_table.g_model.memory[page];
  end

  for (genvar entry = 0; entry < PrefetchDepth; entry++) begin : g_prefetch
    assign prefetch_entries[entry] = u_dut.u_prefetch.entries[entry];
  end

endmodule
