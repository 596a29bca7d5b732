// Checker of the control path: command order, slot ownership, page reserve and retire time.
module tev_ctrl_sva #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type link_exp_t = tev_pkg::link_exp_t,
    parameter type sec_done_t = tev_pkg::sec_done_t,
    parameter type bld_cmd_t = tev_pkg::bld_cmd_t,
    parameter type bld_ack_t = tev_pkg::bld_ack_t,
    // the retire bound is checked for events whose builder took the command and
    // acknowledged it within this many cycles each
    parameter int unsigned BuilderBound = 4
) (
    input logic                                             clk,
    input logic                                             rst_n,
    // only the link enables and caps, and not the command's trigger status, are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input tev_pkg::tev_ctl_t                                ctl,
    input logic                                             fill_done,
    input tev_pkg::page_count_t                             free_count,
    input logic                                             page_pop,
    input logic                 [     tev_pkg::SlotWidth:0] free_slots,
    input logic                 [tev_pkg::PageCountWidth:0] avail_pages,
    input logic                                             run_idle,
    input logic                                             all_free,
    input link_exp_t                                        link_exp      [Cfg.NumLinks],
    input logic                 [         Cfg.NumLinks-1:0] link_adv,
    input logic                 [         Cfg.NumLinks-1:0] sec_done_valid,
    input sec_done_t                                        sec_done      [Cfg.NumLinks],
    input logic                                             cmd_valid,
    input bld_cmd_t                                         cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             cmd_ready,
    input logic                                             ack_valid,
    input bld_ack_t                                         ack,
    // between the trigger checker and the controller
    input logic                                             l0_take,
    input tev_pkg::slot_t                                   l0_slot,
    input logic                                             l1_accept,
    input tev_pkg::slot_t                                   decision_slot,
    input logic                 [         Cfg.NumSlots-1:0] l1_drop,
    input logic                 [         Cfg.NumSlots-1:0] l2_decide,
    input logic                 [         Cfg.NumSlots-1:0] l2_reject,
    input logic                 [         Cfg.NumSlots-1:0] slot_l2_done
);

  import tev_pkg::*;

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned SeqWidth = SlotWidth + 2;
  localparam int unsigned ClaimShift = $clog2(WordsPerPage);
  localparam int unsigned AvailWidth = PageCountWidth + 1;
  localparam int unsigned WaitWidth = 16;
  localparam int unsigned RetireBound = 2 * BuilderBound;
  localparam logic [NumLinks-1:0] AllLinks = '1;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [AvailWidth-1:0] avail_t;
  typedef logic [WaitWidth-1:0] wait_t;

  logic cmd_take;

  assign cmd_take = cmd_valid && cmd_ready;

  // SLOT SHADOW
  // Occupied from the L0 to the L1 drop or the acknowledge; L1A sequence numbers,
  // closes, L2 decisions and the link mask of the occupancy.
  logic       [NumSlots-1:0] occupied;
  logic       [NumSlots-1:0] queued;  // L1-accepted, not yet commanded
  logic       [NumSlots-1:0] decided;
  logic       [NumSlots-1:0] rejected;
  seq_t                      l1a_seq                                   [NumSlots];
  logic       [NumLinks-1:0] closed                                    [NumSlots];
  link_mask_t                mask                                      [NumSlots];
  seq_t                      l1a_count;
  seq_t                      cmd_count;
  seq_t                      link_seq                                  [NumLinks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied  <= '0;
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
          queued[slot]  <= 1'b1;
          l1a_seq[slot] <= l1a_count;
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
  // An L0 is acted on in the cycle after it was presented, with the link mask of
  // that cycle.
  // The claim of an event that ends at L1 is returned one cycle after the drop.
  avail_t     slot_claim    [NumSlots];
  avail_t     outstanding;
  avail_t     event_claim;
  avail_t     returns;
  avail_t     drop_claims;
  avail_t     drop_claims_q;
  link_mask_t link_en_q;

  always_ff @(posedge clk) begin
    link_en_q <= ctl.link_en;
  end

  always_comb begin
    event_claim = '0;
    returns     = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (link_en_q[link]) begin
        event_claim = event_claim + avail_t'(ctl.cap[link] >> ClaimShift) +
            avail_t'(ctl.cap[link][ClaimShift-1:0] != '0);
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
      drop_claims_q <= '0;
    end else begin
      drop_claims_q <= drop_claims;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        slot_claim[slot] <= '0;
      end
    end else begin
      outstanding <= outstanding + (l0_take ? event_claim : '0) - returns - drop_claims_q -
          avail_t'(page_pop);
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (l0_take && l0_slot == slot_t'(slot)) begin
          slot_claim[slot] <= event_claim;
        end
      end
    end
  end

  // RETIRE SHADOW
  // From the cycle the oldest queued event has every link closed and its L2
  // decision. An event is late when the builder took longer than BuilderBound
  // cycles to take its command or to acknowledge it.
  logic  [NumSlots-1:0] retire_ready;
  logic  [NumSlots-1:0] tracking;
  logic  [NumSlots-1:0] taken;
  logic  [NumSlots-1:0] late;
  wait_t                retire_wait  [NumSlots];
  wait_t                take_wait    [NumSlots];

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      retire_ready[slot] = queued[slot] && l1a_seq[slot] == cmd_count &&
          closed[slot] == AllLinks && decided[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= '0;
      taken    <= '0;
      late     <= '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        retire_wait[slot] <= '0;
        take_wait[slot]   <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (tracking[slot]) begin
          if (!slot_l2_done[slot]) begin
            tracking[slot] <= 1'b0;
          end else if (retire_wait[slot] != '1) begin
            retire_wait[slot] <= retire_wait[slot] + 1'b1;
          end
          if (cmd_take && cmd.slot == slot_t'(slot)) begin
            taken[slot]     <= 1'b1;
            take_wait[slot] <= retire_wait[slot];
          end
          if (!taken[slot] && retire_wait[slot] >= wait_t'(BuilderBound)) begin
            late[slot] <= 1'b1;
          end
          if (taken[slot] && retire_wait[slot] - take_wait[slot] >= wait_t'(BuilderBound) &&
              !(ack_valid && ack.slot == slot_t'(slot))) begin
            late[slot] <= 1'b1;
          end
        end else if (retire_ready[slot]) begin
          tracking[slot]    <= 1'b1;
          retire_wait[slot] <= wait_t'(1);
          taken[slot]       <= cmd_take && cmd.slot == slot_t'(slot);
          take_wait[slot]   <= '0;
          late[slot]        <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // COMMANDS
  // A command goes to a slot that was L1-accepted in this occupancy and not yet
  // commanded, in L1A order, after its L2 decision and every close, as readout or
  // discard by that decision, with the link mask of its L0.
  assert property (cmd_take |-> 32'(cmd.slot) < NumSlots && queued[cmd.slot])
  else $error("tev_ctrl_sva: slot %0d commanded twice or without L1A", cmd.slot);

  assert property (cmd_take |-> l1a_seq[cmd.slot] == cmd_count)
  else $error("tev_ctrl_sva: command for slot %0d out of L1A order", cmd.slot);

  assert property (cmd_take |-> decided[cmd.slot] && cmd.op == rejected[cmd.slot])
  else $error("tev_ctrl_sva: command for slot %0d does not follow its L2 decision", cmd.slot);

  assert property (cmd_take |-> closed[cmd.slot] == AllLinks)
  else $error("tev_ctrl_sva: command for slot %0d before every close", cmd.slot);

  assert property (cmd_take |-> cmd.link_mask == mask[cmd.slot])
  else $error("tev_ctrl_sva: command for slot %0d with a wrong link mask", cmd.slot);

  // SLOTS
  assert property (l0_take |-> 32'(l0_slot) < NumSlots &&
                   (!occupied[l0_slot] || (ack_valid && ack.slot == l0_slot)))
  else $error("tev_ctrl_sva: L0 given slot %0d while it is occupied", l0_slot);

  assert property (l1_accept |-> 32'(decision_slot) < NumSlots && occupied[decision_slot] &&
                   !queued[decision_slot])
  else $error("tev_ctrl_sva: L1 accept for slot %0d not waiting for it", decision_slot);

  assert property (32'(free_slots) <= NumSlots)
  else $error("tev_ctrl_sva: %0d free slots", free_slots);

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    logic  expected_valid;
    slot_t expected_slot;

    assign expected_valid = link_exp[link].valid;
    assign expected_slot  = link_exp[link].slot;

    assert property (expected_valid |-> 32'(expected_slot) < NumSlots && occupied[expected_slot] &&
                     l1a_seq[expected_slot] == link_seq[link])
    else $error("tev_ctrl_sva: link %0d expects slot %0d out of L1A order", link, expected_slot);
  end

  // RESERVE
  assert property (avail_pages == avail_t'(free_count) - outstanding)
  else
    $error(
        "tev_ctrl_sva: %0d pages available, %0d free and %0d claimed",
        avail_pages,
        free_count,
        outstanding
    );

  assert property (fill_done |-> !avail_pages[AvailWidth-1])
  else $error("tev_ctrl_sva: page reserve negative");

  assert property (run_idle == (all_free && outstanding == '0))
  else $error("tev_ctrl_sva: run idle %0b with %0d pages claimed", run_idle, outstanding);

  // RETIRE TIME
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    assert property (retire_ready[slot] |-> cmd_valid && cmd.slot == slot_t'(slot))
    else $error("tev_ctrl_sva: slot %0d stored and decided at the head but not commanded", slot);

    assert property (tracking[slot] && !late[slot] |-> retire_wait[slot] <= wait_t'(RetireBound))
    else $error("tev_ctrl_sva: slot %0d not free %0d cycles after it was ready", slot, RetireBound);
  end

endmodule

bind tev_ctrl tev_ctrl_sva #(.Cfg(Cfg)) u_ctrl_sva (.*);
