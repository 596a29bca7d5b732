// Slot and page reserves, L0 admission and the busy output with its causes.
module tev_busy #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type sec_done_t = tev_pkg::sec_done_t,
    localparam int unsigned NumSlots = Cfg.NumSlots,
    localparam int unsigned NumLinks = Cfg.NumLinks
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              bc_strobe,
    // the unit uses a part of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  tev_pkg::tev_ctl_t                                 ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              fill_done,
    input  logic                                              recovery_active,
    input  logic                                              halt_next,
    // slot changes
    input  logic                                              l0_take,
    input  tev_pkg::slot_t                                    l0_slot,
    input  logic                  [             NumSlots-1:0] l1_drop,
    input  logic                  [             NumSlots-1:0] slot_free_next,
    input  logic                  [             NumSlots-1:0] report_wait_next,
    input  logic                                              all_free,
    // claim returns and pages
    input  logic                  [             NumLinks-1:0] sec_done_valid,
    input  sec_done_t                                         sec_done        [NumLinks],
    input  tev_pkg::page_count_t                              free_count,
    input  logic                                              page_pop,
    input  logic                                              page_push,
    // admission
    output logic                                              pages_ok,
    output logic                                              busy_late,
    // status
    output logic                                              busy,
    output tev_pkg::busy_causes_t                             busy_causes,
    output logic                  [     tev_pkg::SlotWidth:0] free_slots,
    output logic                  [tev_pkg::PageCountWidth:0] avail_pages,
    output logic                                              run_idle
);

  import tev_pkg::*;

  localparam int unsigned EventClaimWidth = $clog2(MaxLinks * PagesPerSecMax + 1);
  localparam int unsigned PageShift = $clog2(WordsPerPage);
  localparam int unsigned SumWidth = PageCountWidth + 4;  // signed page arithmetic
  localparam int unsigned AgeWidth = TimeWidth + 1;

  typedef logic [EventClaimWidth-1:0] event_claim_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [AgeWidth-1:0] age_t;

  // EVENT CLAIM
  claim_t       link_claim[NumLinks];
  event_claim_t claim;

  always_comb begin
    claim = '0;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      link_claim[l] = claim_t'(ctl.cap[l] >> PageShift) + claim_t'(ctl.cap[l][PageShift-1:0] != '0);
      if (ctl.link_en[l]) begin
        claim = claim + event_claim_t'(link_claim[l]);
      end
    end
  end

  // CLAIM RETURNS
  event_claim_t slot_claim[NumSlots];
  sum_t         returns;

  always_comb begin
    returns = '0;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      if (sec_done_valid[l]) begin
        returns = returns + sum_t'(sec_done[l].claim_return);
      end
    end
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (l1_drop[s]) begin
        returns = returns + sum_t'(slot_claim[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l0_take) begin
      slot_claim[l0_slot] <= claim;
    end
  end

  // PAGE COUNTS
  // The L0 sees the counts after this cycle's closes, frees and drops. A pop takes
  // one page from the free count and one from the outstanding claims, so it does
  // not change the available pages.
  page_count_t outstanding;
  sum_t        available_before;
  sum_t        outstanding_next;
  sum_t        available_next;

  assign available_before = sum_t'(free_count) + sum_t'(page_push) - sum_t'(outstanding) + returns;
  assign pages_ok = available_before >= sum_t'(claim);
  assign outstanding_next = sum_t'(outstanding) + (l0_take ? sum_t'(claim) : sum_t'(0)) -
      sum_t'(page_pop) - returns;
  assign available_next = sum_t'(free_count) + sum_t'(page_push) - sum_t'(page_pop) -
      outstanding_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= page_count_t'(outstanding_next);
    end
  end

  assign avail_pages = (PageCountWidth + 1)'(free_count) - (PageCountWidth + 1)'(outstanding);
  assign run_idle = all_free && outstanding == '0;

  // FREE SLOTS
  logic [NumSlots-1:0] usable_next;
  logic [ SlotWidth:0] free_slots_next;

  assign usable_next = slot_free_next & ~report_wait_next;

  always_comb begin
    free_slots_next = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      free_slots_next = free_slots_next + (SlotWidth + 1)'(usable_next[s]);
    end
  end

  // BUSY
  busy_causes_t causes_next;

  always_comb begin
    causes_next                = '0;
    causes_next[BUSY_SLOT]     = {1'b0, free_slots_next} < {1'b0, ctl.slot_reserve} + 1'b1;
    causes_next[BUSY_PAGE]     = available_next < sum_t'(claim) + sum_t'(ctl.page_reserve);
    causes_next[BUSY_HALT]     = halt_next;
    causes_next[BUSY_FORCED]   = ctl.force_busy || !ctl.run_en || !fill_done;
    causes_next[BUSY_RECOVERY] = recovery_active;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy                     <= 1'b1;
      busy_causes              <= '0;
      busy_causes[BUSY_FORCED] <= 1'b1;
      free_slots               <= (SlotWidth + 1)'(NumSlots);
    end else begin
      busy        <= causes_next != '0;
      busy_causes <= causes_next;
      free_slots  <= free_slots_next;
    end
  end

  // REACTION TIME
  // Bunches counted while busy; an L0 is late once more than the reaction time passed.
  age_t busy_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_age <= '0;
    end else if (!busy) begin
      busy_age <= '0;
    end else if (bc_strobe && busy_age != '1) begin
      busy_age <= busy_age + 1'b1;
    end
  end

  assign busy_late = busy && busy_age > age_t'(ctl.reaction_time);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (outstanding_next >= 0)
  else $error("tev_busy: outstanding claim underflow");

  assert property (outstanding_next < sum_t'(2 ** PageCountWidth))
  else $error("tev_busy: outstanding claim overflow");

  assert property (fill_done |-> available_next >= 0)
  else $error("tev_busy: page reserve negative");

  assert property (l0_take |-> pages_ok && available_next >= 0)
  else $error("tev_busy: L0 taken beyond the available pages");

  assert property (l0_take && (causes_next[BUSY_SLOT] || causes_next[BUSY_PAGE]) |=>
                   busy && (busy_causes[BUSY_SLOT] || busy_causes[BUSY_PAGE]))
  else $error("tev_busy: busy not high in the cycle after the crossing L0");

  assert property (busy == (busy_causes != '0))
  else $error("tev_busy: busy and its causes disagree");

  assert property (page_pop |-> outstanding != '0)
  else $error("tev_busy: page consumed without an outstanding claim");
`endif

endmodule
