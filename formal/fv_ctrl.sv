// Formal harness of the control path: its neighbours, the checkers and the lemmas of the retire proof.
module fv_ctrl
  import tev_pkg::*;
  import fv_pkg::*;
#(
    // 0: the builder takes commands and acknowledges whenever it likes. Otherwise it
    // takes a command and acknowledges it within this many cycles each, and the
    // retire bound is checked.
    parameter int unsigned BuilderBound = 0,
    localparam tev_cfg_t Cfg = FvCfg,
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

  localparam int unsigned SpareWidth = $clog2(Cfg.SparePages + 1);
  localparam int unsigned AvailWidth = PageCountWidth + 1;
  localparam int unsigned WaitWidth = 8;
  localparam int unsigned RetireBound = 2 * BuilderBound;

  // The retire bound does not depend on page traffic, so its proof runs without
  // any, which keeps it short.
  localparam bit PageTraffic = BuilderBound == 0;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [SpareWidth-1:0] spare_count_t;
  typedef logic [AvailWidth-1:0] avail_t;
  typedef logic [WaitWidth-1:0] wait_t;

  fv_reset_start u_start (.*);

  // REGISTERS
  // Windows and timeouts are locked while events are in flight and are held for the
  // whole run, like the caps.
  typedef struct packed {
    logic [2:0] l1_win_min;
    logic [2:0] l1_win_max;
    logic [2:0] l1_timeout;
    logic [2:0] l2_win_min;
    logic [2:0] l2_win_max;
    logic [2:0] l2_timeout;
    logic [2:0] link_timeout;
  } locked_t;

  locked_t                 locked;
  locked_t                 locked_held;
  tev_ctl_t                ctl_base;
  tev_ctl_t                ctl;
  claim_t   [NumLinks-1:0] link_claim;

  assign locked = '{
          l1_win_min: l1_win_min,
          l1_win_max: l1_win_max,
          l1_timeout: l1_timeout,
          l2_win_min: l2_win_min,
          l2_win_max: l2_win_max,
          l2_timeout: l2_timeout,
          link_timeout: link_timeout
      };

  always_ff @(posedge clk) begin
    locked_held <= locked;
  end

  assume property (@(posedge clk) !rst_n || locked == locked_held);

  fv_registers #(
      .NumLinks(NumLinks)
  ) u_registers (
      .ctl(ctl_base),
      .*
  );

  always_comb begin
    ctl              = ctl_base;
    ctl.orbit_len    = bc_cnt_t'(3564);
    ctl.l1_win_min   = bunch_time_t'(l1_win_min);
    ctl.l1_win_max   = bunch_time_t'(l1_win_max);
    ctl.l1_timeout   = bunch_time_t'(l1_timeout);
    ctl.l2_win_min   = bunch_time_t'(l2_win_min);
    ctl.l2_win_max   = bunch_time_t'(l2_win_max);
    ctl.l2_timeout   = bunch_time_t'(l2_timeout);
    ctl.link_timeout = bunch_time_t'(link_timeout);
    ctl.halt_mask    = halt_mask;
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
  link_pos_t   [NumLinks-1:0] link_pos;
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
  logic                       run_idle;
  logic                       all_free;

  fv_ctrl_wrap u_wrap (.*);

  // LINKS
  // A link advances over its expected event, may take spare pages for it within its
  // claim before, and closes it at once or later, once, returning the unused claim.
  // It holds at most one close and does not advance again before sending it.
  logic         [NumLinks-1:0] consume;
  logic         [NumLinks-1:0] close_wait;
  sec_done_t    [NumLinks-1:0] close_held;
  claim_t                      used       [NumLinks];
  spare_count_t [NumLinks-1:0] owed;

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    claim_t                   claim;
    claim_t                   used_next;
    sec_done_t                close_now;
    logic      [IndexWidth:0] at;  // queue position of the expected event
    logic                     exp_valid;
    slot_t                    exp_slot;

    // The link keeps its own queue position and asks for no copy.
    assign exp_valid = queue_pos_t'(at) != link_exp[link].tail;
    assign exp_slot  = link_exp[link].slots[at[IndexWidth-1:0]];

    always_comb begin
      link_pos[link]     = '0;
      link_pos[link].pos = queue_pos_t'(at);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        at <= '0;
      end else if (link_adv[link]) begin
        at <= at + 1'b1;
      end
    end

    assign claim = link_exp[link].enabled[exp_slot] ? link_claim[link] : '0;
    assign consume[link] = PageTraffic && consume_pick[link] && fill_done && exp_valid &&
        !close_wait[link] && used[link] < claim && owed[link] < spare_count_t'(Cfg.SparePages);
    assign used_next = used[link] + claim_t'(consume[link]);
    assign link_adv[link] = adv_pick[link] && exp_valid && !close_wait[link];

    always_comb begin
      close_now              = '0;
      close_now.slot         = exp_slot;
      close_now.claim_return = claim - used_next;
    end

    assign sec_done_valid[link] = close_pick[link] && (close_wait[link] || link_adv[link]);
    assign sec_done[link]       = close_wait[link] ? close_held[link] : close_now;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        close_wait[link] <= 1'b0;
        used[link]       <= '0;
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
      end
    end

    always_ff @(posedge clk) begin
      if (link_adv[link]) begin
        close_held[link] <= close_now;
      end
    end
  end

  // PAGES
  fv_page_pool #(
      .NumLinks  (NumLinks),
      .SparePages(Cfg.SparePages)
  ) u_pool (
      .*
  );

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

  // ACKNOWLEDGE SHADOW
  logic [NumSlots-1:0] acked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        acked_q[slot] <= ack_valid && ack.slot == slot_t'(slot);
      end
    end
  end

  // CHECKERS
  // The properties and their shadow state are those bound into the units in
  // simulation. Each proof keeps only its own group of them.
  link_exp_t link_exp_array[NumLinks];
  link_pos_t link_pos_array[NumLinks];
  sec_done_t sec_done_array[NumLinks];

  for (genvar link = 0; link < NumLinks; link++) begin : g_array
    assign link_exp_array[link] = link_exp[link];
    assign link_pos_array[link] = link_pos[link];
    assign sec_done_array[link] = sec_done[link];
  end

  tev_ctrl_sva #(
      .Cfg         (Cfg),
      .BuilderBound(BuilderBound)
  ) u_ctrl_check (
      .link_exp(link_exp_array),
      .link_pos(link_pos_array),
      .sec_done(sec_done_array),
      .*
  );

  tev_busy_sva #(
      .Cfg(Cfg)
  ) u_busy_check (
      .sec_done(sec_done_array),
      .*
  );

  // RETIRE LEMMAS
  // The timely builder is never late by the checker's measure, so the retire bound
  // holds for every event here. The other lemmas tie the checker's wait to the
  // builder's own counters.
  if (BuilderBound != 0) begin : g_retire
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
      logic  tracking;
      logic  queued;
      wait_t retire_wait;

      assign tracking    = u_ctrl_check.tracking[slot];
      assign queued      = u_ctrl_check.queued[slot];
      assign retire_wait = wait_t'(u_ctrl_check.retire_wait[slot]);

      assert property (@(posedge clk) !rst_n || !tracking || !u_ctrl_check.late[slot]);
      assert property (@(posedge clk) !rst_n || !tracking || !queued ||
          (cmd_valid && cmd.slot == slot_t'(slot) && cmd_wait == retire_wait));
      assert property (@(posedge clk) !rst_n || !tracking || !commanded[slot] ||
          retire_wait <= ack_wait[slot] + wait_t'(BuilderBound));
      assert property (@(posedge clk) !rst_n || !tracking || queued || commanded[slot] ||
          !slot_l2_done[slot]);
      assert property (@(posedge clk) !rst_n || !commanded[slot] ||
          ack_wait[slot] < wait_t'(BuilderBound));
      for (genvar other = 0; other < NumSlots; other++) begin : g_other
        if (other != slot) begin : g_pair
          assert property (@(posedge clk) !rst_n || !commanded[slot] || !commanded[other] ||
              ack_wait[slot] != ack_wait[other]);
        end
      end

      cover property (@(posedge clk) rst_n && tracking &&
          retire_wait == wait_t'(RetireBound) && !slot_l2_done[slot]);
    end

    assert property (@(posedge clk) !rst_n || cmd_wait < wait_t'(BuilderBound));
  end

  // REACHABILITY
  cover property (@(posedge clk) rst_n && cmd_take && 32'(u_ctrl_check.cmd_count) == NumSlots + 1);
  cover property (@(posedge clk) rst_n && l0_take && acked_q[index_t'(l0_slot)]);
  cover property (@(posedge clk) rst_n && fill_done && avail_pages == '0);

endmodule
