// Checker of the control path: command order, slot ownership and retire time.
module tev_ctrl_sva #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type link_exp_t = tev_pkg::link_exp_t,
    parameter type link_pos_t = tev_pkg::link_pos_t,
    parameter type sec_done_t = tev_pkg::sec_done_t,
    parameter type bld_cmd_t = tev_pkg::bld_cmd_t,
    parameter type bld_ack_t = tev_pkg::bld_ack_t,
    // the retire bound is checked for events whose builder took the command and
    // acknowledged it within this many cycles each
    parameter int unsigned BuilderBound = 4
) (
    input logic                                     clk,
    input logic                                     rst_n,
    // only the link enables are read, and not the command's trigger status
    /* verilator lint_off UNUSEDSIGNAL */
    input tev_pkg::tev_ctl_t                        ctl,
    input link_exp_t                                link_exp      [Cfg.NumLinks],
    input link_pos_t                                link_pos      [Cfg.NumLinks],
    input logic              [    Cfg.NumLinks-1:0] sec_done_valid,
    input sec_done_t                                sec_done      [Cfg.NumLinks],
    input logic                                     cmd_valid,
    input bld_cmd_t                                 cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     cmd_ready,
    input logic                                     ack_valid,
    input bld_ack_t                                 ack,
    input logic              [tev_pkg::SlotWidth:0] free_slots,
    // between the trigger checker and the controller
    input logic                                     l0_take,
    input tev_pkg::slot_t                           l0_slot,
    input logic                                     pages_ok,
    input logic                                     l1_accept,
    input tev_pkg::slot_t                           decision_slot,
    input logic              [    Cfg.NumSlots-1:0] l1_drop,
    input logic              [    Cfg.NumSlots-1:0] l2_decide,
    input logic              [    Cfg.NumSlots-1:0] l2_reject,
    input logic              [    Cfg.NumSlots-1:0] slot_l2_done
);

  import tev_pkg::*;

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned SeqWidth = $clog2(Cfg.NumSlots) + 2;
  localparam int unsigned WaitWidth = $clog2(2 * BuilderBound + 2);  // passes RetireBound
  localparam int unsigned RetireBound = 2 * BuilderBound;
  localparam logic [NumLinks-1:0] AllLinks = '1;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [WaitWidth-1:0] wait_t;

  logic cmd_take;

  assign cmd_take = cmd_valid && cmd_ready;

  // SLOT SHADOW
  // Occupied from the L0 to the L1 drop or the acknowledge; L1 accept, L1A sequence
  // numbers, closes, L2 decisions and the link mask of the occupancy. An L0 is
  // acted on in the cycle after it was presented, with the link mask of that cycle.
  link_mask_t                              link_en_q;
  logic       [NumSlots-1:0]               occupied;
  logic       [NumSlots-1:0]               acquired;  // L1-accepted in this occupancy
  logic       [NumSlots-1:0]               queued;  // L1-accepted, not yet commanded
  logic       [NumSlots-1:0]               decided;
  logic       [NumSlots-1:0]               rejected;
  seq_t       [NumSlots-1:0]               l1a_seq;
  logic       [NumSlots-1:0][NumLinks-1:0] closed;
  link_mask_t [NumSlots-1:0]               mask;
  seq_t                                    l1a_count;
  seq_t                                    cmd_count;
  seq_t       [NumLinks-1:0]               link_seq;
  queue_pos_t [NumLinks-1:0]               link_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_en_q  <= '0;
      occupied   <= '0;
      acquired   <= '0;
      queued     <= '0;
      decided    <= '0;
      rejected   <= '0;
      l1a_seq    <= '0;
      closed     <= '0;
      mask       <= '0;
      l1a_count  <= '0;
      cmd_count  <= '0;
      link_seq   <= '0;
      link_pos_q <= '0;
    end else begin
      link_en_q <= ctl.link_en;
      l1a_count <= l1a_count + seq_t'(l1_accept);
      cmd_count <= cmd_count + seq_t'(cmd_take);
      for (int unsigned link = 0; link < NumLinks; link++) begin
        // a link moves one queue position when it closes its expected event
        link_seq[link]   <= link_seq[link] + seq_t'(link_pos[link].pos != link_pos_q[link]);
        link_pos_q[link] <= link_pos[link].pos;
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

  // RETIRE SHADOW
  // From the cycle the oldest queued event has every link closed and its L2
  // decision. An event is late when the builder took longer than BuilderBound
  // cycles to take its command or to acknowledge it. The wait saturates, which is
  // only after the event is late.
  logic  [NumSlots-1:0] retire_ready;
  logic  [NumSlots-1:0] tracking;
  logic  [NumSlots-1:0] taken;
  logic  [NumSlots-1:0] late;
  wait_t [NumSlots-1:0] retire_wait;
  wait_t [NumSlots-1:0] take_wait;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      retire_ready[slot] = queued[slot] && l1a_seq[slot] == cmd_count &&
          closed[slot] == AllLinks && decided[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking    <= '0;
      taken       <= '0;
      late        <= '0;
      retire_wait <= '0;
      take_wait   <= '0;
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
  // Each one is a single expression, which both the formal proofs and the
  // simulation take. The names of the retire-time group start with retire.

  // COMMANDS
  // A command goes to a slot that was L1-accepted in this occupancy and not yet
  // commanded, in L1A order, after its L2 decision and every close, as readout or
  // discard by that decision, with the link mask of its L0.
  cmd_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmd_take || (32'(cmd.slot) < NumSlots && queued[cmd.slot]))
  else $error("tev_ctrl_sva: slot %0d commanded twice or without L1A", cmd.slot);

  cmd_order :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_take || l1a_seq[cmd.slot] == cmd_count)
  else $error("tev_ctrl_sva: command for slot %0d out of L1A order", cmd.slot);

  cmd_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmd_take || (decided[cmd.slot] && cmd.op == rejected[cmd.slot]))
  else $error("tev_ctrl_sva: command for slot %0d does not follow its L2 decision", cmd.slot);

  cmd_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_take || closed[cmd.slot] == AllLinks)
  else $error("tev_ctrl_sva: command for slot %0d before every close", cmd.slot);

  cmd_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_take || cmd.link_mask == mask[cmd.slot])
  else $error("tev_ctrl_sva: command for slot %0d with a wrong link mask", cmd.slot);

  // SLOTS
  // The busy unit relies on the last two: an L0 only with the pages, and an L1 drop
  // only of a slot still waiting for its L1.
  slot_l0_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !l0_take || (32'(l0_slot) < NumSlots &&
                   (!occupied[l0_slot] || (ack_valid && ack.slot == l0_slot))))
  else $error("tev_ctrl_sva: L0 given slot %0d while it is occupied", l0_slot);

  slot_l1_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      !l1_accept || (32'(decision_slot) < NumSlots && occupied[decision_slot] &&
                     !queued[decision_slot]))
  else $error("tev_ctrl_sva: L1 accept for slot %0d not waiting for it", decision_slot);

  slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_slots) <= NumSlots)
  else $error("tev_ctrl_sva: %0d free slots", free_slots);

  slot_l0_pages :
  assert property (@(posedge clk) disable iff (!rst_n) !l0_take || pages_ok)
  else $error("tev_ctrl_sva: L0 taken into slot %0d without the pages", l0_slot);

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    slot_drop_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        !l1_drop[slot] || (occupied[slot] && !acquired[slot]))
    else $error("tev_ctrl_sva: L1 drop of slot %0d not waiting for its L1", slot);
  end

  // Each link sees the L1-accepted events in L1A order.
  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    logic  expected_valid;
    slot_t expected_slot;
    seq_t  link_seq_now;  // counts the close of the cycle before

    assign link_seq_now   = link_seq[link] + seq_t'(link_pos[link].pos != link_pos_q[link]);

    assign expected_valid = link_pos[link].pos != link_exp[link].tail;
    assign expected_slot  = link_exp[link].slots[link_pos[link].pos[$clog2(NumSlots)-1:0]];

    link_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !expected_valid || (32'(expected_slot) < NumSlots && occupied[expected_slot] &&
                            l1a_seq[expected_slot] == link_seq_now))
    else $error("tev_ctrl_sva: link %0d expects slot %0d out of L1A order", link, expected_slot);
  end

  // RETIRE TIME
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_retire
    retire_command :
    assert property (@(posedge clk) disable iff (!rst_n)
        !retire_ready[slot] || (cmd_valid && cmd.slot == slot_t'(slot)))
    else $error("tev_ctrl_sva: slot %0d stored and decided at the head but not commanded", slot);

    retire_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(tracking[slot] && !late[slot]) || retire_wait[slot] <= wait_t'(RetireBound))
    else $error("tev_ctrl_sva: slot %0d not free %0d cycles after it was ready", slot, RetireBound);
  end

endmodule

// The formal harness instantiates the checker itself, as Yosys reads it apart from
// the unit (and defines SYNTHESIS).
`ifndef SYNTHESIS
bind tev_ctrl tev_ctrl_sva #(.Cfg(Cfg)) u_ctrl_sva (.*);
`endif
