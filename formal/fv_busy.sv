// Formal harness of the busy unit: its neighbours and the inductive invariants of its checker.
module fv_busy
  import tev_pkg::*;
  import fv_pkg::*;
#(
    localparam tev_cfg_t Cfg = FvCfg,
    localparam int unsigned NumLinks = Cfg.NumLinks,
    localparam int unsigned NumSlots = Cfg.NumSlots,
    localparam int unsigned IndexWidth = $clog2(Cfg.NumSlots)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    // registers: caps are locked and held, the others are free
    input logic                                  bc_strobe,
    input logic                                  run_en,
    input logic                                  force_busy,
    input logic [  NumLinks-1:0]                 link_en,
    input logic [  NumLinks-1:0][           1:0] cap_pick,
    input logic [           1:0]                 slot_reserve,
    input logic [           1:0]                 page_reserve,
    input logic [           2:0]                 reaction_time,
    input logic                                  halt_next,
    input logic                                  recovery_active,
    // trigger side and builder
    input logic                                  l0_pick,
    input logic [IndexWidth-1:0]                 l0_slot_pick,
    input logic [  NumSlots-1:0]                 accept_pick,
    input logic [  NumSlots-1:0]                 drop_pick,
    input logic [  NumSlots-1:0]                 ack_pick,
    input logic [  NumSlots-1:0]                 report_wait,
    // links
    input logic [  NumLinks-1:0]                 consume_pick,
    input logic [  NumLinks-1:0][IndexWidth-1:0] consume_slot_pick,
    input logic [  NumLinks-1:0]                 close_pick,
    input logic [  NumLinks-1:0][IndexWidth-1:0] close_slot_pick,
    // pages
    input logic                                  fill_pick,
    input logic                                  pop_pick,
    input logic                                  push_pick
);

  localparam int unsigned SpareWidth = $clog2(Cfg.SparePages + 1);
  localparam int unsigned AvailWidth = PageCountWidth + 1;
  localparam int unsigned EventClaimWidth = $clog2(MaxLinks * PagesPerSecMax + 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [SpareWidth-1:0] spare_count_t;
  typedef logic [AvailWidth-1:0] avail_t;
  typedef logic [EventClaimWidth-1:0] event_claim_t;

  typedef enum logic [1:0] {
    PHASE_FREE    = 2'd0,
    PHASE_WAIT_L1 = 2'd1,  // claim taken, waiting for L1
    PHASE_ACQUIRE = 2'd2,  // links take pages and close
    PHASE_DONE    = 2'd3   // every link closed, waiting for the builder
  } phase_e;

  fv_reset_start u_start (.*);

  // REGISTERS
  tev_ctl_t                ctl;
  claim_t   [NumLinks-1:0] link_claim;

  fv_registers #(.NumLinks(NumLinks)) u_registers (.*);

  // UNIT
  logic                                             fill_done;
  logic                                             l0_take;
  slot_t                                            l0_slot;
  logic         [NumSlots-1:0]                      l1_drop;
  logic         [NumSlots-1:0]                      slot_usable;
  logic                                             all_free;
  logic         [NumLinks-1:0]                      sec_done_valid;
  sec_done_t    [NumLinks-1:0]                      sec_done;
  page_count_t                                      free_count;
  logic                                             page_pop;
  logic                                             pages_ok;
  avail_t                                           avail_pages;
  logic                                             run_idle;
  avail_t                                           unit_open_claims;
  logic         [NumSlots-1:0]                      unit_drop_q;
  event_claim_t                                     unit_claim;
  logic         [NumSlots-1:0][EventClaimWidth-1:0] unit_slot_claim;

  fv_busy_wrap u_wrap (
      .open_claims(unit_open_claims),
      .claim(unit_claim),
      .drop_q(unit_drop_q),
      .slot_claim(unit_slot_claim),
      .*
  );

  // SLOTS
  // The trigger checker takes an L0 only into a slot that was free at the start of
  // the cycle and whose timeout entry is not waiting, and only when the unit reports
  // the pages; an L1 accept or drop ends the wait; the builder frees a slot once
  // every link has closed it. The L0 carries the link mask of the previous cycle, in
  // which it was presented, as the checker keeps it.
  phase_e                    phase      [NumSlots];
  phase_e                    phase_next [NumSlots];
  link_mask_t                mask       [NumSlots];
  logic       [NumLinks-1:0] closed     [NumSlots];
  logic       [NumLinks-1:0] closed_next[NumSlots];
  claim_t                    used       [NumSlots] [NumLinks];
  claim_t                    used_next  [NumSlots] [NumLinks];

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_usable[slot] = phase[slot] == PHASE_FREE && !report_wait[slot];
    end
  end

  assign l0_slot = slot_t'(l0_slot_pick);
  assign l0_take = l0_pick && fill_done && pages_ok && slot_usable[l0_slot_pick];

  // LINKS
  // A link takes spare pages for, and closes, any acquiring event it has not closed,
  // within its claim and its two spares. A pop refills one used spare.
  spare_count_t [NumLinks-1:0] owed;
  logic         [NumLinks-1:0] consume;

  always_comb begin
    for (int unsigned link = 0; link < NumLinks; link++) begin
      index_t consume_slot;
      index_t close_slot;
      claim_t claim;
      consume_slot = consume_slot_pick[link];
      close_slot = close_slot_pick[link];
      claim = mask[consume_slot][link] ? link_claim[link] : '0;
      consume[link] = consume_pick[link] && fill_done &&
          phase[consume_slot] == PHASE_ACQUIRE && !closed[consume_slot][link] &&
          used[consume_slot][link] < claim && owed[link] < spare_count_t'(Cfg.SparePages);
      sec_done_valid[link] = close_pick[link] && phase[close_slot] == PHASE_ACQUIRE &&
          !closed[close_slot][link];
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      closed_next[slot] = closed[slot];
      for (int unsigned link = 0; link < NumLinks; link++) begin
        used_next[slot][link] = used[slot][link] +
            claim_t'(consume[link] && consume_slot_pick[link] == index_t'(slot));
        if (sec_done_valid[link] && close_slot_pick[link] == index_t'(slot)) begin
          closed_next[slot][link] = 1'b1;
        end
      end
    end
    for (int unsigned link = 0; link < NumLinks; link++) begin
      index_t close_slot;
      claim_t claim;
      close_slot = close_slot_pick[link];
      claim = mask[close_slot][link] ? link_claim[link] : '0;
      sec_done[link] = '0;
      sec_done[link].slot = slot_t'(close_slot);
      sec_done[link].claim_return = claim - used_next[close_slot][link];
    end
  end

  // SLOT PHASES
  always_comb begin
    all_free = 1'b1;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      l1_drop[slot] = phase[slot] == PHASE_WAIT_L1 && drop_pick[slot] && !accept_pick[slot];
      phase_next[slot] = phase[slot];
      case (phase[slot])
        PHASE_WAIT_L1: begin
          if (accept_pick[slot]) begin
            phase_next[slot] = PHASE_ACQUIRE;
          end else if (drop_pick[slot]) begin
            phase_next[slot] = PHASE_FREE;
          end
        end
        PHASE_ACQUIRE: begin
          if (closed_next[slot] == '1) begin
            phase_next[slot] = PHASE_DONE;
          end
        end
        PHASE_DONE: begin
          if (ack_pick[slot]) begin
            phase_next[slot] = PHASE_FREE;
          end
        end
        PHASE_FREE: phase_next[slot] = phase[slot];
        default: phase_next[slot] = phase[slot];
      endcase
      if (l0_take && l0_slot_pick == index_t'(slot)) begin
        phase_next[slot] = PHASE_WAIT_L1;
      end
      if (phase[slot] != PHASE_FREE) begin
        all_free = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        phase[slot]  <= PHASE_FREE;
        mask[slot]   <= '0;
        closed[slot] <= '0;
        for (int unsigned link = 0; link < NumLinks; link++) begin
          used[slot][link] <= '0;
        end
      end
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        phase[slot]  <= phase_next[slot];
        closed[slot] <= closed_next[slot];
        for (int unsigned link = 0; link < NumLinks; link++) begin
          used[slot][link] <= used_next[slot][link];
        end
        if (l0_take && l0_slot_pick == index_t'(slot)) begin
          mask[slot]   <= u_check.link_en_q;
          closed[slot] <= '0;
          for (int unsigned link = 0; link < NumLinks; link++) begin
            used[slot][link] <= '0;
          end
        end
      end
    end
  end

  // PAGES
  fv_page_pool #(
      .NumLinks  (NumLinks),
      .SparePages(Cfg.SparePages)
  ) u_pool (
      .page_push(),
      .*
  );

  // CHECKER
  // The properties and their shadow state are those bound into the unit in
  // simulation.
  sec_done_t                sec_done_array[NumLinks];
  logic      [NumSlots-1:0] drop_q;

  for (genvar link = 0; link < NumLinks; link++) begin : g_sec_done
    assign sec_done_array[link] = sec_done[link];
  end

  tev_busy_sva #(
      .Cfg(Cfg)
  ) u_check (
      .sec_done(sec_done_array),
      .*
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
    end else begin
      drop_q <= l1_drop;
    end
  end

  // INDUCTIVE INVARIANTS
  // The claims not yet used or returned are those of slots waiting for L1, of
  // sections still open, of spares used but not yet refilled and of drops not yet
  // applied. The unit's own count and per-slot claims match the checker's.
  avail_t outstanding;
  avail_t claims_open;
  avail_t drops_pending;

  assign outstanding = u_check.outstanding;

  always_comb begin
    claims_open   = '0;
    drops_pending = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (phase[slot] == PHASE_WAIT_L1) begin
        claims_open = claims_open + u_check.slot_claim[slot];
      end
      if (drop_q[slot]) begin
        drops_pending = drops_pending + u_check.slot_claim[slot];
      end
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (phase[slot] == PHASE_ACQUIRE && mask[slot][link] && !closed[slot][link]) begin
          claims_open = claims_open + avail_t'(link_claim[link]) - avail_t'(used[slot][link]);
        end
      end
    end
    for (int unsigned link = 0; link < NumLinks; link++) begin
      claims_open = claims_open + avail_t'(owed[link]);
    end
    claims_open = claims_open + u_check.drop_claims_q;
  end

  assert property (@(posedge clk) !rst_n || unit_open_claims == outstanding);
  assert property (@(posedge clk) !rst_n || avail_t'(unit_claim) == u_check.event_claim);
  assert property (@(posedge clk) !rst_n || outstanding == claims_open);
  assert property (@(posedge clk) !rst_n || u_check.drop_claims_q == drops_pending);
  assert property (@(posedge clk) !rst_n || fill_done || (all_free && drop_q == '0));
  assert property (@(posedge clk) !rst_n || drop_q == unit_drop_q);

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    event_claim_t mask_claim;

    always_comb begin
      mask_claim = '0;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (mask[slot][link]) begin
          mask_claim = mask_claim + event_claim_t'(link_claim[link]);
        end
      end
    end

    assert property (@(posedge clk) !rst_n || phase[slot] != PHASE_WAIT_L1 ||
        (unit_slot_claim[slot] == mask_claim && u_check.slot_claim[slot] == avail_t'(mask_claim)));
    assert property (@(posedge clk) !rst_n || !drop_q[slot] || (phase[slot] == PHASE_FREE &&
        unit_slot_claim[slot] == mask_claim && u_check.slot_claim[slot] == avail_t'(mask_claim)));

    assert property (@(posedge clk) !rst_n || phase[slot] != PHASE_WAIT_L1 || closed[slot] == '0);

    for (genvar link = 0; link < NumLinks; link++) begin : g_slot_link
      assert property (@(posedge clk) !rst_n ||
          used[slot][link] <= (mask[slot][link] ? link_claim[link] : '0));
      assert property (@(posedge clk) !rst_n || phase[slot] != PHASE_WAIT_L1 ||
          used[slot][link] == '0);
    end
  end

  // REACHABILITY
  cover property (@(posedge clk) rst_n && fill_done && avail_pages == '0 && !all_free);
  cover property (@(posedge clk) rst_n && l0_take && sec_done_valid != '0 && page_pop);

endmodule
