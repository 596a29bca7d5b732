// Slot and page reserves, L0 admission and the busy output with its causes.
module tev_busy #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type sec_done_t = tev_pkg::sec_done_t,
    localparam int unsigned NumSlots = Cfg.NumSlots,
    localparam int unsigned NumLinks = Cfg.NumLinks
) (
    input logic clk,
    input logic rst_n,
    input logic bc_strobe,
    // the unit uses a part of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input tev_pkg::tev_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic fill_done,
    input logic recovery_active,
    input logic halt_next,
    // slot changes
    input logic l0_take,
    input tev_pkg::slot_t l0_slot,
    input logic [NumSlots-1:0] l1_drop,
    input logic [NumSlots-1:0] slot_usable,  // from flops
    input logic all_free,
    // claim returns and pages
    input logic [NumLinks-1:0] sec_done_valid,
    input sec_done_t sec_done[NumLinks],
    input tev_pkg::page_count_t free_count,
    input logic page_pop,
    // admission
    output logic pages_ok,
    output logic busy_late,
    // status
    output logic busy,
    output tev_pkg::busy_causes_t busy_causes,
    output logic [tev_pkg::SlotWidth:0] free_slots,
    output logic [tev_pkg::PageCountWidth:0] avail_pages,
    output logic run_idle
);

  import tev_pkg::*;

  localparam int unsigned EventClaimWidth = $clog2(MaxLinks * PagesPerSecMax + 1);
  localparam int unsigned SumWidth = PageCountWidth + 4;  // signed page arithmetic
  localparam int unsigned AgeWidth = TimeWidth + 1;

  typedef logic [EventClaimWidth-1:0] event_claim_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [AgeWidth-1:0] age_t;

  // EVENT CLAIM
  // Registered, so it is the claim of the link mask of the previous cycle, the one
  // in which the L0 now judged was presented. The caps are locked while events are
  // in flight. A link's claim covers its cap and the close line of its section.
  claim_t       link_claim[NumLinks];
  event_claim_t claim_sum;
  event_claim_t claim;

  always_comb begin
    claim_sum = '0;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      link_claim[l] = claim_of_cap(ctl.cap[l]);
      if (ctl.link_en[l]) begin
        claim_sum = claim_sum + event_claim_t'(link_claim[l]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim <= '0;
    end else begin
      claim <= claim_sum;
    end
  end

  // CLAIM RETURNS
  // The returns of the closes are summed in one cycle and applied in the next,
  // which keeps the sum out of the admission and busy paths. An L0 still sees every
  // close of earlier cycles. The claims of events that end at L1 are summed one
  // cycle after the drop, because the drop comes late from the decision match, and
  // go straight into the outstanding count. The slot may be taken again in that
  // cycle, and its claim register is still the old one then. Both sums are balanced
  // trees of narrow adders.
  localparam int unsigned LinkSumWidth = $clog2(MaxLinks * PagesPerSecMax + 1);
  localparam int unsigned DropSumWidth = PageCountWidth + 1;

  typedef logic [LinkSumWidth-1:0] link_sum_t;
  typedef logic [DropSumWidth-1:0] drop_sum_t;

  event_claim_t                slot_claim[  NumSlots];
  logic         [NumSlots-1:0] drop_q;
  link_sum_t                   returns;
  link_sum_t                   returns_q;
  drop_sum_t                   drop_sum;
  link_sum_t                   link_terms[2*NumLinks];
  drop_sum_t                   drop_terms[2*NumSlots];

  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      link_terms[NumLinks+l] = sec_done_valid[l] ? link_sum_t'(sec_done[l].claim_return) : '0;
    end
    link_terms[0] = '0;
    for (int unsigned n = NumLinks - 1; n >= 1; n--) begin
      link_terms[n] = link_terms[2*n] + link_terms[2*n+1];
    end
    returns = link_terms[1];

    for (int unsigned s = 0; s < NumSlots; s++) begin
      drop_terms[NumSlots+s] = drop_q[s] ? drop_sum_t'(slot_claim[s]) : '0;
    end
    drop_terms[0] = '0;
    for (int unsigned n = NumSlots - 1; n >= 1; n--) begin
      drop_terms[n] = drop_terms[2*n] + drop_terms[2*n+1];
    end
    drop_sum = drop_terms[1];
  end

  always_ff @(posedge clk) begin
    if (l0_take) begin
      slot_claim[l0_slot] <= claim;
    end
  end

  // PAGE COUNTS
  // outstanding still holds the close returns of the previous cycle. A pop takes one
  // page from the free count and one from the open claims, so it does not change the
  // available pages. The L0 of this cycle enters last.
  page_count_t outstanding;
  sum_t        open_claims;
  sum_t        available;
  sum_t        outstanding_kept;
  sum_t        outstanding_next;

  assign open_claims = sum_t'(outstanding) - sum_t'(returns_q);
  assign available = sum_t'(free_count) - open_claims;
  assign pages_ok = available >= sum_t'(claim);
  assign outstanding_kept = open_claims - sum_t'(page_pop) - sum_t'(drop_sum);
  assign outstanding_next = outstanding_kept + (l0_take ? sum_t'(claim) : sum_t'(0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      returns_q   <= '0;
      drop_q      <= '0;
    end else begin
      outstanding <= page_count_t'(outstanding_next);
      returns_q   <= returns;
      drop_q      <= l1_drop;
    end
  end

  assign avail_pages = (PageCountWidth + 1)'(available);
  assign run_idle = all_free && outstanding == page_count_t'(returns_q);

  // FREE SLOTS
  always_comb begin
    free_slots = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      free_slots = free_slots + (SlotWidth + 1)'(slot_usable[s]);
    end
  end

  // BUSY
  // Computed from the counts at the start of the cycle less this cycle's L0, the
  // only change that lowers them. The two page compares run beside the admission.
  sum_t         page_limit;
  logic         page_short_idle;
  logic         page_short_take;
  busy_causes_t causes_next;

  assign page_limit = sum_t'(claim) + sum_t'(ctl.page_reserve);
  assign page_short_idle = available < page_limit;
  assign page_short_take = available < page_limit + sum_t'(claim);

  always_comb begin
    causes_next = '0;
    causes_next[BUSY_SLOT]     = {1'b0, free_slots} < {1'b0, ctl.slot_reserve} + 1'b1 +
        (SlotWidth + 2)'(l0_take);
    causes_next[BUSY_PAGE] = l0_take ? page_short_take : page_short_idle;
    causes_next[BUSY_HALT] = halt_next;
    causes_next[BUSY_FORCED] = ctl.force_busy || !ctl.run_en || !fill_done;
    causes_next[BUSY_RECOVERY] = recovery_active;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy                     <= 1'b1;
      busy_causes              <= '0;
      busy_causes[BUSY_FORCED] <= 1'b1;
    end else begin
      busy        <= causes_next != '0;
      busy_causes <= causes_next;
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

  sum_t available_next;

  assign available_next = available - (l0_take ? sum_t'(claim) : sum_t'(0));

  assert property (outstanding_next >= sum_t'(0))
  else $error("tev_busy: outstanding claim underflow");

  assert property (outstanding_next < sum_t'(2 ** PageCountWidth))
  else $error("tev_busy: outstanding claim overflow");

  assert property (outstanding_next - sum_t'(returns) >= sum_t'(0))
  else $error("tev_busy: more claim returned or used than was taken");

  assert property (fill_done |-> available >= sum_t'(0) && available_next >= sum_t'(0))
  else $error("tev_busy: page reserve negative");

  assert property (l0_take |-> pages_ok && available_next >= sum_t'(0))
  else $error("tev_busy: L0 taken beyond the available pages");

  assert property (l0_take && (causes_next[BUSY_SLOT] || causes_next[BUSY_PAGE]) |=>
                   busy && (busy_causes[BUSY_SLOT] || busy_causes[BUSY_PAGE]))
  else $error("tev_busy: busy not high in the cycle after the crossing L0");

  assert property (busy == (busy_causes != '0))
  else $error("tev_busy: busy and its causes disagree");

  assert property (page_pop |-> open_claims != '0)
  else $error("tev_busy: page consumed without an outstanding claim");

  assert property (l0_take |-> slot_usable[l0_slot])
  else $error("tev_busy: L0 taken into a slot that is not usable");
`endif

endmodule
