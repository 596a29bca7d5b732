// Checker of the page reserve: exact page accounting, a reserve that never goes negative, and run idle.
module tev_busy_sva #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type sec_done_t = tev_pkg::sec_done_t
) (
    input logic                                             clk,
    input logic                                             rst_n,
    // only the link enables and caps are read
    /* verilator lint_off UNUSEDSIGNAL */
    input tev_pkg::tev_ctl_t                                ctl,
    input sec_done_t                                        sec_done      [Cfg.NumLinks],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             fill_done,
    input logic                                             l0_take,
    input tev_pkg::slot_t                                   l0_slot,
    input logic                 [         Cfg.NumSlots-1:0] l1_drop,
    input logic                                             all_free,
    input logic                 [         Cfg.NumLinks-1:0] sec_done_valid,
    input tev_pkg::page_count_t                             free_count,
    input logic                                             page_pop,
    input logic                 [tev_pkg::PageCountWidth:0] avail_pages,
    input logic                                             run_idle
);

  import tev_pkg::*;

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned ClaimShift = $clog2(WordsPerPage);
  localparam int unsigned AvailWidth = PageCountWidth + 1;
  localparam int unsigned CloseWords = 4;  // the close line at line 0 of the first page

  typedef logic [AvailWidth-1:0] avail_t;

  // RESERVE SHADOW
  // Claims taken at the L0, returned by the closes and by the L1 drop, used by the
  // pops. An L0 is acted on in the cycle after it was presented, with the link mask
  // of that cycle. The claim of an event that ends at L1 is returned one cycle after
  // the drop.
  link_mask_t                link_en_q;
  claim_t     [NumLinks-1:0] link_claim;
  avail_t                    event_claim;
  avail_t                    returns;
  avail_t                    drop_claims;
  avail_t                    drop_claims_q;
  avail_t                    outstanding;
  avail_t     [NumSlots-1:0] slot_claim;

  always_comb begin
    event_claim = '0;
    returns     = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      link_claim[link] = claim_t'((32'(ctl.cap[link]) + CloseWords + 32'(WordsPerPage) - 1) >>
                                  ClaimShift);
      if (link_en_q[link]) begin
        event_claim = event_claim + avail_t'(link_claim[link]);
      end
      if (sec_done_valid[link]) begin
        returns = returns + avail_t'(sec_done[link].claim_return);
      end
    end
    drop_claims = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (l1_drop[slot]) begin
        drop_claims = drop_claims + slot_claim[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_en_q     <= '0;
      drop_claims_q <= '0;
      outstanding   <= '0;
      slot_claim    <= '0;
    end else begin
      link_en_q <= ctl.link_en;
      drop_claims_q <= drop_claims;
      outstanding   <= outstanding + (l0_take ? event_claim : '0) - returns - drop_claims_q -
          avail_t'(page_pop);
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (l0_take && l0_slot == slot_t'(slot)) begin
          slot_claim[slot] <= event_claim;
        end
      end
    end
  end

  // ASSERTIONS
  // Each one is a single expression, which both the formal proofs and the
  // simulation take.

  // The available pages are the free pages less the unused claims, and never
  // negative once the fill is done. The run is idle exactly when every slot is free
  // and no claim is outstanding.
  reserve_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      avail_pages == avail_t'(free_count) - outstanding)
  else
    $error(
        "tev_busy_sva: %0d pages available, %0d free and %0d claimed",
        avail_pages,
        free_count,
        outstanding
    );

  reserve_positive :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_done || !avail_pages[AvailWidth-1])
  else $error("tev_busy_sva: page reserve negative");

  reserve_idle :
  assert property (@(posedge clk) disable iff (!rst_n) run_idle == (all_free && outstanding == '0))
  else $error("tev_busy_sva: run idle %0b with %0d pages claimed", run_idle, outstanding);

endmodule

// The formal harnesses instantiate the checker themselves, as Yosys reads it apart
// from the unit (and defines SYNTHESIS).
`ifndef SYNTHESIS
bind tev_busy tev_busy_sva #(.Cfg(Cfg)) u_busy_sva (.*);
`endif
