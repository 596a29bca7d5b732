// Formal harness of the control path: command order, slot ownership, page reserve and retire time.
module fv_ctrl
  import tev_pkg::*;
  import fv_pkg::*;
#(
    // 0: the builder takes commands and acknowledges whenever it likes. Otherwise it
    // takes a command and acknowledges it within this many cycles each, and the
    // retire bound is checked.
    parameter int unsigned BuilderBound = 0,
    // property groups, so that each proof carries only its own
    parameter bit CheckOrder = 1'b1,
    parameter bit CheckReserve = 1'b1,
    localparam tev_cfg_t Cfg = FvCfgCtrl,
    localparam int unsigned NumLinks = Cfg.NumLinks,
    localparam int unsigned NumSlots = Cfg.NumSlots,
    localparam int unsigned IndexWidth = $clog2(Cfg.NumSlots)
) (
    input logic                             clk,
    input logic                             rst_n,
    // trigger messages, with small counters
    input logic                             bc_strobe,
    input logic                             trig_valid,
    input logic     [             2:0]      trig_kind,
    input logic     [             1:0]      trig_evt,
    input logic                             trig_bc,
    input logic                             trig_orbit,
    input cluster_t                         trig_cluster,
    // registers: locked ones are held, the others are free
    input logic                             run_en,
    input logic                             force_busy,
    input logic     [    NumLinks-1:0]      link_en,
    input logic     [             1:0]      slot_reserve,
    input logic     [             1:0]      page_reserve,
    input logic     [NumViolCodes-1:0]      halt_mask,
    input logic     [             2:0]      reaction_time,
    input logic     [             2:0]      l1_win_min,
    input logic     [             2:0]      l1_win_max,
    input logic     [             2:0]      l1_timeout,
    input logic     [             2:0]      l2_win_min,
    input logic     [             2:0]      l2_win_max,
    input logic     [             2:0]      l2_timeout,
    input logic     [             2:0]      link_timeout,
    input logic     [    NumLinks-1:0][1:0] cap_pick,
    input logic                             halt_clear,
    input logic                             recovery_active,
    // links
    input logic     [    NumLinks-1:0]      adv_pick,
    input logic     [    NumLinks-1:0]      close_pick,
    input logic     [    NumLinks-1:0]      consume_pick,     // a section takes a spare page
    // pages and descriptor store
    input logic                             fill_pick,
    input logic                             pop_pick,
    input logic                             push_pick,
    input logic                             trig_wr_ready,
    // builder
    input logic                             cmd_ready_pick,
    input logic                             ack_pick,
    input logic     [  IndexWidth-1:0]      ack_slot_pick
);

  localparam int unsigned SeqWidth = IndexWidth + 2;
  localparam int unsigned ClaimShift = $clog2(WordsPerPage);
  localparam int unsigned SpareWidth = $clog2(Cfg.SparePages + 1);
  localparam int unsigned EnvPages = 10;  // pages of the modelled allocator
  localparam int unsigned EnvSpares = NumLinks * Cfg.SparePages;
  localparam int unsigned FreeAtFill = EnvPages - EnvSpares;
  localparam int unsigned AvailWidth = PageCountWidth + 1;
  localparam int unsigned WaitWidth = 8;
  localparam int unsigned RetireBound = 2 * BuilderBound;
  localparam logic [NumLinks-1:0] AllLinks = '1;

  // The retire bound does not depend on page traffic, so its proof runs without
  // any, which keeps it short.
  localparam bit PageTraffic = BuilderBound == 0;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [SpareWidth-1:0] spare_count_t;
  typedef logic [AvailWidth-1:0] avail_t;
  typedef logic [WaitWidth-1:0] wait_t;

  // RESET
  // The run starts in reset; later resets are free.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

  // REGISTERS
  // Caps, windows and timeouts are locked while events are in flight and are held
  // for the whole run. Caps of 1, 128, 129 and 256 words give claims of one or two
  // pages on both sides of a page boundary.
  typedef struct packed {
    logic [2:0]               l1_win_min;
    logic [2:0]               l1_win_max;
    logic [2:0]               l1_timeout;
    logic [2:0]               l2_win_min;
    logic [2:0]               l2_win_max;
    logic [2:0]               l2_timeout;
    logic [2:0]               link_timeout;
    logic [NumLinks-1:0][1:0] cap_pick;
  } locked_t;

  locked_t  locked;
  locked_t  locked_held;
  tev_ctl_t ctl;
  claim_t   link_claim  [NumLinks];

  assign locked = '{
          l1_win_min: l1_win_min,
          l1_win_max: l1_win_max,
          l1_timeout: l1_timeout,
          l2_win_min: l2_win_min,
          l2_win_max: l2_win_max,
          l2_timeout: l2_timeout,
          link_timeout: link_timeout,
          cap_pick: cap_pick
      };

  always_ff @(posedge clk) begin
    locked_held <= locked;
  end

  assume property (@(posedge clk) !rst_n || locked == locked_held);

  always_comb begin
    ctl               = '0;
    ctl.run_en        = run_en;
    ctl.force_busy    = force_busy;
    ctl.link_en       = link_mask_t'(link_en);
    ctl.orbit_len     = bc_cnt_t'(3564);
    ctl.l1_win_min    = bunch_time_t'(l1_win_min);
    ctl.l1_win_max    = bunch_time_t'(l1_win_max);
    ctl.l1_timeout    = bunch_time_t'(l1_timeout);
    ctl.l2_win_min    = bunch_time_t'(l2_win_min);
    ctl.l2_win_max    = bunch_time_t'(l2_win_max);
    ctl.l2_timeout    = bunch_time_t'(l2_timeout);
    ctl.link_timeout  = bunch_time_t'(link_timeout);
    ctl.reaction_time = bunch_time_t'(reaction_time);
    ctl.slot_reserve  = (SlotWidth + 1)'(slot_reserve);
    ctl.page_reserve  = page_count_t'(page_reserve);
    ctl.halt_mask     = halt_mask;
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

  trig_msg_t trig_msg;

  always_comb begin
    trig_msg         = '0;
    trig_msg.kind    = trig_kind;
    trig_msg.evt     = evt_cnt_t'(trig_evt);
    trig_msg.bc      = bc_cnt_t'(trig_bc);
    trig_msg.orbit   = orbit_cnt_t'(trig_orbit);
    trig_msg.cluster = trig_cluster;
  end

  // UNIT
  logic        [ SlotWidth:0] free_slots;
  avail_t                     avail_pages;
  link_exp_t   [NumLinks-1:0] link_exp;
  logic        [NumLinks-1:0] link_adv;
  logic        [NumLinks-1:0] sec_done_valid;
  sec_done_t   [NumLinks-1:0] sec_done;
  logic                       fill_done;
  page_count_t                free_count;
  logic                       page_pop;
  logic                       page_push;
  logic                       cmd_valid;
  bld_cmd_t                   cmd;
  logic                       cmd_ready;
  logic                       ack_valid;
  bld_ack_t                   ack;
  logic                       l0_take;
  slot_t                      l0_slot;
  logic                       l1_accept;
  slot_t                      decision_slot;
  logic        [NumSlots-1:0] l1_drop;
  logic        [NumSlots-1:0] l2_decide;
  logic        [NumSlots-1:0] l2_reject;
  logic        [NumSlots-1:0] slot_l2_done;
  logic                       pages_ok;

  fv_ctrl_wrap u_wrap (
      .clk            (clk),
      .rst_n          (rst_n),
      .bc_strobe      (bc_strobe),
      .trig_valid     (trig_valid),
      .trig_msg       (trig_msg),
      .ctl            (ctl),
      .halt_clear     (halt_clear),
      .recovery_active(recovery_active),
      .free_slots     (free_slots),
      .avail_pages    (avail_pages),
      .link_exp       (link_exp),
      .link_adv       (link_adv),
      .sec_done_valid (sec_done_valid),
      .sec_done       (sec_done),
      .trig_wr_ready  (trig_wr_ready),
      .fill_done      (fill_done),
      .free_count     (free_count),
      .page_pop       (page_pop),
      .page_push      (page_push),
      .cmd_valid      (cmd_valid),
      .cmd            (cmd),
      .cmd_ready      (cmd_ready),
      .ack_valid      (ack_valid),
      .ack            (ack),
      .l0_take        (l0_take),
      .l0_slot        (l0_slot),
      .l1_accept      (l1_accept),
      .decision_slot  (decision_slot),
      .l1_drop        (l1_drop),
      .l2_decide      (l2_decide),
      .l2_reject      (l2_reject),
      .slot_l2_done   (slot_l2_done),
      .pages_ok       (pages_ok)
  );

  // LINKS
  // A link advances over its expected event, may take spare pages for it within its
  // claim before, and closes it at once or later, once, returning the unused claim.
  // It holds at most one close and does not advance again before sending it.
  logic         [NumLinks-1:0] consume;
  logic         [NumLinks-1:0] close_wait;
  sec_done_t    [NumLinks-1:0] close_held;
  claim_t                      used       [NumLinks];
  spare_count_t                owed       [NumLinks];  // spares used, refill not yet granted
  logic         [NumLinks-1:0] refill;

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    claim_t    claim;
    claim_t    used_next;
    sec_done_t close_now;

    assign claim = link_exp[link].enabled ? link_claim[link] : '0;
    assign consume[link] = PageTraffic && consume_pick[link] && fill_done && link_exp[link].valid &&
        !close_wait[link] && used[link] < claim && owed[link] < spare_count_t'(Cfg.SparePages);
    assign used_next = used[link] + claim_t'(consume[link]);
    assign link_adv[link] = adv_pick[link] && link_exp[link].valid && !close_wait[link];

    always_comb begin
      close_now              = '0;
      close_now.slot         = link_exp[link].slot;
      close_now.claim_return = claim - used_next;
    end

    assign sec_done_valid[link] = close_pick[link] && (close_wait[link] || link_adv[link]);
    assign sec_done[link]       = close_wait[link] ? close_held[link] : close_now;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        close_wait[link] <= 1'b0;
        used[link]       <= '0;
        owed[link]       <= '0;
      end else begin
        if (link_adv[link]) begin
          close_wait[link] <= !close_pick[link];
          used[link]       <= '0;
        end else begin
          used[link] <= used_next;
          if (close_pick[link]) begin
            close_wait[link] <= 1'b0;
          end
        end
        owed[link] <= owed[link] + spare_count_t'(consume[link]) - spare_count_t'(refill[link]);
      end
    end

    always_ff @(posedge clk) begin
      if (link_adv[link]) begin
        close_held[link] <= close_now;
      end
    end
  end

  // PAGES
  // The allocator holds EnvPages pages: free, spares of the links, or in chains that
  // the builder returns. A pop refills one used spare, lowest link first. The fill
  // is shortened to one step, as nothing is taken before it is done.
  page_count_t chains;
  logic        owed_any;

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
    end
  end

  // BUILDER
  logic   [NumSlots-1:0] commanded;
  wait_t                 ack_wait        [NumSlots];
  wait_t                 cmd_wait;
  logic                  cmd_take;
  logic                  ack_forced;
  index_t                ack_forced_slot;

  assign cmd_take = cmd_valid && cmd_ready;

  if (BuilderBound == 0) begin : g_free_builder
    assign cmd_ready = cmd_ready_pick;
    assign ack_forced = 1'b0;
    assign ack_forced_slot = '0;
  end else begin : g_timely_builder
    assign cmd_ready = cmd_ready_pick || cmd_wait == wait_t'(BuilderBound - 1);

    always_comb begin
      ack_forced      = 1'b0;
      ack_forced_slot = '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (commanded[slot] && ack_wait[slot] == wait_t'(BuilderBound - 1)) begin
          ack_forced      = 1'b1;
          ack_forced_slot = index_t'(slot);
        end
      end
    end
  end

  always_comb begin
    ack = '0;
    if (ack_forced) begin
      ack_valid = 1'b1;
      ack.slot  = slot_t'(ack_forced_slot);
    end else begin
      ack_valid = ack_pick && commanded[ack_slot_pick];
      ack.slot  = slot_t'(ack_slot_pick);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commanded <= '0;
      cmd_wait  <= '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        ack_wait[slot] <= '0;
      end
    end else begin
      cmd_wait <= (cmd_valid && !cmd_ready) ? cmd_wait + 1'b1 : '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (ack_valid && ack.slot == slot_t'(slot)) begin
          commanded[slot] <= 1'b0;
        end
        if (cmd_take && cmd.slot == slot_t'(slot)) begin
          commanded[slot] <= 1'b1;
        end
        ack_wait[slot] <= commanded[slot] ? ack_wait[slot] + 1'b1 : '0;
      end
    end
  end

  // SLOT SHADOW
  // Occupied from the L0 to the L1 drop or the acknowledge; L1 accept, L1A sequence
  // numbers, closes, L2 decisions and the link mask of the occupancy. An L0 is acted
  // on in the cycle after it is presented, with the link mask of that cycle.
  link_mask_t                link_en_q;
  logic       [NumSlots-1:0] acked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_en_q <= '0;
      acked_q   <= '0;
    end else begin
      link_en_q <= ctl.link_en;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        acked_q[slot] <= ack_valid && ack.slot == slot_t'(slot);
      end
    end
  end

  logic       [NumSlots-1:0] occupied;
  logic       [NumSlots-1:0] acquired;  // L1-accepted in this occupancy
  logic       [NumSlots-1:0] queued;  // L1-accepted, not yet commanded
  logic       [NumSlots-1:0] decided;
  logic       [NumSlots-1:0] rejected;
  seq_t                      l1a_seq                                    [NumSlots];
  logic       [NumLinks-1:0] closed                                     [NumSlots];
  link_mask_t                mask                                       [NumSlots];
  seq_t                      l1a_count;
  seq_t                      cmd_count;
  seq_t                      link_seq                                   [NumLinks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied  <= '0;
      acquired  <= '0;
      queued    <= '0;
      decided   <= '0;
      rejected  <= '0;
      l1a_count <= '0;
      cmd_count <= '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        l1a_seq[slot] <= '0;
        closed[slot]  <= '0;
        mask[slot]    <= '0;
      end
      for (int unsigned link = 0; link < NumLinks; link++) begin
        link_seq[link] <= '0;
      end
    end else begin
      if (l1_accept) begin
        l1a_count <= l1a_count + 1'b1;
      end
      if (cmd_take) begin
        cmd_count <= cmd_count + 1'b1;
      end
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (link_adv[link]) begin
          link_seq[link] <= link_seq[link] + 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (l1_drop[slot] || (ack_valid && ack.slot == slot_t'(slot))) begin
          occupied[slot] <= 1'b0;
        end
        if (l1_accept && decision_slot == slot_t'(slot)) begin
          acquired[slot] <= 1'b1;
          queued[slot]   <= 1'b1;
          l1a_seq[slot]  <= l1a_count;
        end
        if (cmd_take && cmd.slot == slot_t'(slot)) begin
          queued[slot] <= 1'b0;
        end
        if (l2_decide[slot]) begin
          decided[slot]  <= 1'b1;
          rejected[slot] <= l2_reject[slot];
        end
        for (int unsigned link = 0; link < NumLinks; link++) begin
          if (sec_done_valid[link] && sec_done[link].slot == slot_t'(slot)) begin
            closed[slot][link] <= 1'b1;
          end
        end
        if (l0_take && l0_slot == slot_t'(slot)) begin
          occupied[slot] <= 1'b1;
          acquired[slot] <= 1'b0;
          queued[slot]   <= 1'b0;
          decided[slot]  <= 1'b0;
          rejected[slot] <= 1'b0;
          closed[slot]   <= '0;
          mask[slot]     <= link_en_q;
        end
      end
    end
  end

  // RESERVE SHADOW
  // Claims taken at the L0, returned by the L1 drop and the closes, used by the pops.
  // The claim of an event that ends at L1 is returned one cycle after the drop.
  avail_t                slot_claim  [NumSlots];
  avail_t                outstanding;
  avail_t                event_claim;
  avail_t                returns;
  logic   [NumSlots-1:0] drop_q;

  always_comb begin
    event_claim = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (link_en_q[link]) begin
        event_claim = event_claim + avail_t'(link_claim[link]);
      end
    end
    returns = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (sec_done_valid[link]) begin
        returns = returns + avail_t'(sec_done[link].claim_return);
      end
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (drop_q[slot]) begin
        returns = returns + slot_claim[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      drop_q      <= '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        slot_claim[slot] <= '0;
      end
    end else begin
      outstanding <= outstanding + (l0_take ? event_claim : '0) - returns - avail_t'(page_pop);
      drop_q <= l1_drop;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (l0_take && l0_slot == slot_t'(slot)) begin
          slot_claim[slot] <= event_claim;
        end
      end
    end
  end

  // PROPERTY GROUPS
  index_t cmd_index;
  index_t l0_index;

  assign cmd_index = index_t'(cmd.slot);
  assign l0_index  = index_t'(l0_slot);

  if (CheckOrder) begin : g_order
    // COMMANDS
    // A command goes to a slot that was L1-accepted in this occupancy and not yet
    // commanded, so at most once per occupancy.
    assert property (@(posedge clk) !rst_n || !cmd_take ||
        (cmd.slot < NumSlots && queued[cmd_index]));

    // Commands leave in L1A order.
    assert property (@(posedge clk) !rst_n || !cmd_take || l1a_seq[cmd_index] == cmd_count);

    // Only after the L2 decision, as readout or discard by that decision, with every
    // link closed and the link mask of the L0.
    assert property (@(posedge clk) !rst_n || !cmd_take || decided[cmd_index]);
    assert property (@(posedge clk) !rst_n || !cmd_take || cmd.op == rejected[cmd_index]);
    assert property (@(posedge clk) !rst_n || !cmd_take || closed[cmd_index] == AllLinks);
    assert property (@(posedge clk) !rst_n || !cmd_take || cmd.link_mask == mask[cmd_index]);

    // SLOTS
    // An L0 takes a slot that is not occupied, or one acknowledged in that cycle.
    assert property (@(posedge clk) !rst_n || !l0_take ||
        (l0_slot < NumSlots && (!occupied[l0_index] || (ack_valid && ack.slot == l0_slot))));
    assert property (@(posedge clk) !rst_n || !l1_accept ||
        (decision_slot < NumSlots && occupied[index_t'(decision_slot)] &&
         !queued[index_t'(decision_slot)]));
    assert property (@(posedge clk) !rst_n || free_slots <= NumSlots);

    // What the busy unit proof takes from the trigger checker: an L0 only with the
    // pages, an L1 drop only of a slot still waiting for its L1.
    assert property (@(posedge clk) !rst_n || !l0_take || pages_ok);
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_drop
      assert property (@(posedge clk) !rst_n || !l1_drop[slot] ||
          (occupied[slot] && !acquired[slot]));
    end

    // Each link sees the L1-accepted events in L1A order.
    for (genvar link = 0; link < NumLinks; link++) begin : g_link_order
      assert property (@(posedge clk) !rst_n || !link_exp[link].valid ||
          (link_exp[link].slot < NumSlots &&
           l1a_seq[index_t'(link_exp[link].slot)] == link_seq[link] &&
           occupied[index_t'(link_exp[link].slot)]));
    end
  end

  // RESERVE
  // The available pages are the free pages less the unused claims, and never
  // negative once the fill is done.
  if (CheckReserve) begin : g_reserve
    assert property (@(posedge clk) !rst_n || avail_pages == avail_t'(free_count) - outstanding);
    assert property (@(posedge clk) !rst_n || !fill_done || !avail_pages[AvailWidth-1]);
  end

  // RETIRE TIME
  // From the cycle the oldest queued event has every link closed and its L2
  // decision, its slot leaves the acquisition within RetireBound cycles. The
  // lemmas tie the wait to the builder's own counters.
  if (BuilderBound != 0) begin : g_retire
    logic  [NumSlots-1:0] retire_ready;
    logic  [NumSlots-1:0] tracking;
    wait_t                retire_wait  [NumSlots];

    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
      assign retire_ready[slot] = queued[slot] && l1a_seq[slot] == cmd_count &&
          closed[slot] == AllLinks && decided[slot];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tracking[slot]    <= 1'b0;
          retire_wait[slot] <= '0;
        end else if (tracking[slot]) begin
          if (!slot_l2_done[slot]) begin
            tracking[slot] <= 1'b0;
          end else if (retire_wait[slot] != '1) begin
            retire_wait[slot] <= retire_wait[slot] + 1'b1;
          end
        end else if (retire_ready[slot]) begin
          tracking[slot]    <= 1'b1;
          retire_wait[slot] <= wait_t'(1);
        end
      end

      assert property (@(posedge clk) !rst_n || !retire_ready[slot] ||
          (cmd_valid && cmd.slot == slot_t'(slot)));
      assert property (@(posedge clk) !rst_n || !tracking[slot] ||
          retire_wait[slot] <= wait_t'(RetireBound));

      // Lemmas
      assert property (@(posedge clk) !rst_n || !tracking[slot] || !queued[slot] ||
          (cmd_valid && cmd.slot == slot_t'(slot) && cmd_wait == retire_wait[slot]));
      assert property (@(posedge clk) !rst_n || !tracking[slot] || !commanded[slot] ||
          retire_wait[slot] <= ack_wait[slot] + wait_t'(BuilderBound));
      assert property (@(posedge clk) !rst_n || !tracking[slot] || queued[slot] ||
          commanded[slot] || !slot_l2_done[slot]);
      assert property (@(posedge clk) !rst_n || !commanded[slot] ||
          ack_wait[slot] < wait_t'(BuilderBound));
      for (genvar other = 0; other < NumSlots; other++) begin : g_other
        if (other != slot) begin : g_pair
          assert property (@(posedge clk) !rst_n || !commanded[slot] || !commanded[other] ||
              ack_wait[slot] != ack_wait[other]);
        end
      end

      cover property (@(posedge clk) rst_n && tracking[slot] &&
          retire_wait[slot] == wait_t'(RetireBound) && !slot_l2_done[slot]);
    end

    assert property (@(posedge clk) !rst_n || cmd_wait < wait_t'(BuilderBound));
  end

  // REACHABILITY
  cover property (@(posedge clk) rst_n && cmd_take && cmd_count == seq_t'(NumSlots + 1));
  cover property (@(posedge clk) rst_n && l0_take && acked_q[l0_index]);
  cover property (@(posedge clk) rst_n && fill_done && avail_pages == '0);

endmodule
