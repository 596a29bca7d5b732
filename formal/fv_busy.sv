// Formal harness of the busy unit: exact page accounting and a reserve that never goes negative.
module fv_busy
  import tev_pkg::*;
  import fv_pkg::*;
#(
    localparam tev_cfg_t Cfg = FvCfgCtrl,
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

  localparam int unsigned ClaimShift = $clog2(WordsPerPage);
  localparam int unsigned SpareWidth = $clog2(Cfg.SparePages + 1);
  localparam int unsigned EnvPages = 10;  // pages of the modelled allocator
  localparam int unsigned EnvSpares = NumLinks * Cfg.SparePages;
  localparam int unsigned FreeAtFill = EnvPages - EnvSpares;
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

  // RESET
  // The run starts in reset; later resets are free.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

  // REGISTERS
  // Caps of 1, 128, 129 and 256 words give claims of one or two pages on both sides
  // of a page boundary; they are locked while events are in flight.
  logic     [NumLinks-1:0][1:0] cap_held;
  tev_ctl_t                     ctl;
  claim_t                       link_claim[NumLinks];

  always_ff @(posedge clk) begin
    cap_held <= cap_pick;
  end

  assume property (@(posedge clk) !rst_n || cap_pick == cap_held);

  always_comb begin
    ctl               = '0;
    ctl.run_en        = run_en;
    ctl.force_busy    = force_busy;
    ctl.link_en       = link_mask_t'(link_en);
    ctl.reaction_time = bunch_time_t'(reaction_time);
    ctl.slot_reserve  = (SlotWidth + 1)'(slot_reserve);
    ctl.page_reserve  = page_count_t'(page_reserve);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      case (cap_pick[link])
        2'd0: ctl.cap[link] = sec_len_t'(1);
        2'd1: ctl.cap[link] = sec_len_t'(128);
        2'd2: ctl.cap[link] = sec_len_t'(129);
        default: ctl.cap[link] = sec_len_t'(256);
      endcase
      link_claim[link] = claim_t'(ctl.cap[link] >> ClaimShift) +
          claim_t'(ctl.cap[link][ClaimShift-1:0] != '0);
    end
  end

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
  logic                                             page_push;
  logic                                             pages_ok;
  avail_t                                           avail_pages;
  logic                                             run_idle;
  avail_t                                           unit_open_claims;
  logic         [NumSlots-1:0]                      unit_drop_q;
  event_claim_t                                     unit_claim;
  logic         [NumSlots-1:0][EventClaimWidth-1:0] unit_slot_claim;

  fv_busy_wrap u_wrap (
      .clk            (clk),
      .rst_n          (rst_n),
      .bc_strobe      (bc_strobe),
      .ctl            (ctl),
      .fill_done      (fill_done),
      .recovery_active(recovery_active),
      .halt_next      (halt_next),
      .l0_take        (l0_take),
      .l0_slot        (l0_slot),
      .l1_drop        (l1_drop),
      .slot_usable    (slot_usable),
      .all_free       (all_free),
      .sec_done_valid (sec_done_valid),
      .sec_done       (sec_done),
      .free_count     (free_count),
      .page_pop       (page_pop),
      .pages_ok       (pages_ok),
      .avail_pages    (avail_pages),
      .run_idle       (run_idle),
      .open_claims    (unit_open_claims),
      .claim          (unit_claim),
      .drop_q         (unit_drop_q),
      .slot_claim     (unit_slot_claim)
  );

  // SLOTS
  // The trigger checker takes an L0 only into a slot that was free at the start of
  // the cycle and whose timeout entry is not waiting, and only when the unit reports
  // the pages; an L1 accept or drop ends the wait; the builder frees a slot once
  // every link has closed it. The L0 carries the link mask and claim of the previous
  // cycle, in which it was presented.
  phase_e                    phase       [NumSlots];
  phase_e                    phase_next  [NumSlots];
  link_mask_t                mask        [NumSlots];
  avail_t                    slot_claim  [NumSlots];
  logic       [NumLinks-1:0] closed      [NumSlots];
  logic       [NumLinks-1:0] closed_next [NumSlots];
  claim_t                    used        [NumSlots] [NumLinks];
  claim_t                    used_next   [NumSlots] [NumLinks];
  avail_t                    event_claim;
  link_mask_t                link_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_en_q <= '0;
    end else begin
      link_en_q <= link_mask_t'(link_en);
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_usable[slot] = phase[slot] == PHASE_FREE && !report_wait[slot];
    end
  end

  assign l0_slot = slot_t'(l0_slot_pick);
  assign l0_take = l0_pick && fill_done && pages_ok && slot_usable[l0_slot_pick];

  always_comb begin
    event_claim = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (link_en_q[link]) begin
        event_claim = event_claim + avail_t'(link_claim[link]);
      end
    end
  end

  // LINKS
  // A link takes spare pages for, and closes, any acquiring event it has not closed,
  // within its claim and its two spares. A pop refills one used spare.
  spare_count_t [NumLinks-1:0] owed;
  logic         [NumLinks-1:0] consume;
  logic         [NumLinks-1:0] refill;
  logic                        owed_any;
  page_count_t                 chains;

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
        phase[slot]      <= PHASE_FREE;
        mask[slot]       <= '0;
        slot_claim[slot] <= '0;
        closed[slot]     <= '0;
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
          mask[slot]       <= link_en_q;
          slot_claim[slot] <= event_claim;
          closed[slot]     <= '0;
          for (int unsigned link = 0; link < NumLinks; link++) begin
            used[slot][link] <= '0;
          end
        end
      end
    end
  end

  // PAGES
  always_comb begin
    refill   = '0;
    owed_any = 1'b0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (owed[link] != '0 && !owed_any) begin
        refill[link] = page_pop;
        owed_any     = 1'b1;
      end
    end
  end

  assign page_pop  = pop_pick && fill_done && owed_any && free_count != '0;
  assign page_push = push_pick && fill_done && chains != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= '0;
      fill_done  <= 1'b0;
      chains     <= '0;
      owed       <= '0;
    end else begin
      if (!fill_done) begin
        if (fill_pick) begin
          fill_done  <= 1'b1;
          free_count <= page_count_t'(FreeAtFill);
        end
      end else begin
        free_count <= free_count + page_count_t'(page_push) - page_count_t'(page_pop);
      end
      chains <= chains - page_count_t'(page_push) + page_count_t'($countones(consume));
      for (int unsigned link = 0; link < NumLinks; link++) begin
        owed[link] <= owed[link] + spare_count_t'(consume[link]) - spare_count_t'(refill[link]);
      end
    end
  end

  // RESERVE SHADOW
  // Claims taken at the L0, returned by the closes and, one cycle after the L1 drop,
  // by the drop, used by the pops.
  avail_t                outstanding;
  avail_t                returns;
  avail_t                drop_claims;
  logic   [NumSlots-1:0] drop_q;

  always_comb begin
    returns     = '0;
    drop_claims = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (sec_done_valid[link]) begin
        returns = returns + avail_t'(sec_done[link].claim_return);
      end
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (drop_q[slot]) begin
        drop_claims = drop_claims + slot_claim[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      drop_q      <= '0;
    end else begin
      outstanding <= outstanding + (l0_take ? event_claim : '0) - returns - drop_claims -
          avail_t'(page_pop);
      drop_q <= l1_drop;
    end
  end

  // RESERVE
  // The available pages are the free pages less the unused claims, and never
  // negative once the fill is done; the run is idle exactly when every slot is free
  // and no claim is outstanding.
  assert property (@(posedge clk) !rst_n || avail_pages == avail_t'(free_count) - outstanding);
  assert property (@(posedge clk) !rst_n || !fill_done || !avail_pages[AvailWidth-1]);
  assert property (@(posedge clk) !rst_n || run_idle == (all_free && outstanding == '0));

  // INDUCTIVE INVARIANTS
  // The claims not yet used or returned are those of slots waiting for L1, of
  // sections still open and of spares used but not yet refilled. The unit's own
  // count and per-slot claims match the shadow.
  avail_t claims_open;
  avail_t spares_used;

  always_comb begin
    claims_open = '0;
    spares_used = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (phase[slot] == PHASE_WAIT_L1) begin
        claims_open = claims_open + slot_claim[slot];
      end
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (phase[slot] == PHASE_ACQUIRE && mask[slot][link] && !closed[slot][link]) begin
          claims_open = claims_open + avail_t'(link_claim[link]) - avail_t'(used[slot][link]);
        end
      end
    end
    for (int unsigned link = 0; link < NumLinks; link++) begin
      claims_open = claims_open + avail_t'(owed[link]);
      spares_used = spares_used + avail_t'(owed[link]);
    end
    claims_open = claims_open + drop_claims;
  end

  assert property (@(posedge clk) !rst_n || unit_open_claims == outstanding);
  assert property (@(posedge clk) !rst_n || avail_t'(unit_claim) == event_claim);
  assert property (@(posedge clk) !rst_n || outstanding == claims_open);
  assert property (@(posedge clk) !rst_n || fill_done ||
      (free_count == '0 && chains == '0 && spares_used == '0 && all_free && drop_q == '0));
  assert property (@(posedge clk) !rst_n || drop_q == unit_drop_q);
  assert property (@(posedge clk) !rst_n || !fill_done ||
      avail_t'(free_count) + avail_t'(chains) - spares_used == avail_t'(FreeAtFill));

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
        (unit_slot_claim[slot] == mask_claim && slot_claim[slot] == avail_t'(mask_claim)));
    assert property (@(posedge clk) !rst_n || !drop_q[slot] || (phase[slot] == PHASE_FREE &&
        unit_slot_claim[slot] == mask_claim && slot_claim[slot] == avail_t'(mask_claim)));

    assert property (@(posedge clk) !rst_n || phase[slot] != PHASE_WAIT_L1 || closed[slot] == '0);

    for (genvar link = 0; link < NumLinks; link++) begin : g_slot_link
      assert property (@(posedge clk) !rst_n ||
          used[slot][link] <= (mask[slot][link] ? link_claim[link] : '0));
      assert property (@(posedge clk) !rst_n || phase[slot] != PHASE_WAIT_L1 ||
          used[slot][link] == '0);
    end
  end

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    assert property (@(posedge clk) !rst_n || owed[link] <= Cfg.SparePages);
  end

  // REACHABILITY
  cover property (@(posedge clk) rst_n && fill_done && avail_pages == '0 && !all_free);
  cover property (@(posedge clk) rst_n && l0_take && sec_done_valid != '0 && page_pop);

endmodule
