// Multi-event controller: slots, ordered event queue, expected events and builder commands.
module tev_mec #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type trig_msg_t = tev_pkg::trig_msg_t,
    parameter type link_exp_t = tev_pkg::link_exp_t,
    parameter type link_pos_t = tev_pkg::link_pos_t,
    parameter type sec_done_t = tev_pkg::sec_done_t,
    parameter type trig_wr_t = tev_pkg::trig_wr_t,
    parameter type bld_cmd_t = tev_pkg::bld_cmd_t,
    parameter type bld_ack_t = tev_pkg::bld_ack_t,
    localparam int unsigned NumSlots = Cfg.NumSlots,
    localparam int unsigned NumLinks = Cfg.NumLinks
) (
    input logic clk,
    input logic rst_n,
    // only the link enables and the link timeout are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input tev_pkg::tev_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input tev_pkg::bunch_time_t now,
    input tev_pkg::evt_cnt_t slot_evt[NumSlots],
    input tev_pkg::bc_cnt_t slot_bc[NumSlots],
    // trigger side
    input logic l0_take,
    input tev_pkg::slot_t l0_slot,
    input tev_pkg::trig_status_t l0_status,
    // the message kind is not part of the trigger record
    /* verilator lint_off UNUSEDSIGNAL */
    input trig_msg_t l0_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input tev_pkg::link_mask_t l0_mask,
    input logic l0_while_busy,
    input tev_pkg::slot_t decision_slot,
    input logic l1_accept,
    input logic l1_window,
    input logic [NumSlots-1:0] l1_drop,
    input logic l2_window,
    input logic [NumSlots-1:0] l2_decide,
    input logic [NumSlots-1:0] l2_reject,
    output logic record_ready,
    // slot states
    output logic [NumSlots-1:0] slot_free,
    output logic [NumSlots-1:0] slot_wait_l1,
    output logic [NumSlots-1:0] slot_l1_done,
    output logic [NumSlots-1:0] slot_l2_done,
    output logic all_free,
    output tev_pkg::slot_fsm_t slot_fsm,
    // links
    output link_exp_t link_exp[NumLinks],
    input link_pos_t link_pos[NumLinks],
    input logic [NumLinks-1:0] sec_done_valid,
    input sec_done_t sec_done[NumLinks],
    // descriptor store
    output logic trig_wr_valid,
    output trig_wr_t trig_wr,
    input logic trig_wr_ready,
    // builder
    output logic cmd_valid,
    output bld_cmd_t cmd,
    input logic cmd_ready,
    input logic ack_valid,
    input bld_ack_t ack,
    output tev_pkg::tev_evt_t events
);

  import tev_pkg::*;

  localparam int unsigned IndexWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned PtrWidth = IndexWidth + 1;
  localparam int unsigned CycleWidth = 16;
  localparam logic [NumLinks-1:0] AllLinks = '1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CycleWidth-1:0] cycles_t;

  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_WAIT_L1 = 3'd1,
    SLOT_ACQUIRE = 3'd2,
    SLOT_STORED  = 3'd3,
    SLOT_READOUT = 3'd4,
    SLOT_DISCARD = 3'd5
  } slot_state_e;

  if ((NumSlots & (NumSlots - 1)) != 0) begin : gen_slots_check
    $error("tev_mec: NumSlots must be a power of two");
  end

  // SLOT STATE
  slot_state_e                 state                              [NumSlots];
  slot_state_e                 state_next                         [NumSlots];
  logic         [NumSlots-1:0] decided;
  logic         [NumSlots-1:0] rejected;
  logic         [NumSlots-1:0] link_late;  // link deadline passed
  logic         [NumLinks-1:0] closed                             [NumSlots];
  logic         [NumLinks-1:0] closed_next                        [NumSlots];
  link_mask_t                  link_mask                          [NumSlots];
  trig_status_t                status                             [NumSlots];
  bunch_time_t                 l1a_time                           [NumSlots];
  cycles_t                     cycles                             [NumSlots];

  // EVENT QUEUE
  index_t                      queue                              [NumSlots];
  ptr_t                        head;
  ptr_t                        tail;
  slot_t                       head_slot;
  logic                        queue_empty;

  assign queue_empty = head == tail;
  assign head_slot   = slot_t'(queue[head[IndexWidth-1:0]]);

  // BUILDER COMMAND
  logic cmd_take;
  logic ack_readout;

  assign cmd_valid = !queue_empty && state[head_slot] == SLOT_STORED && decided[head_slot];
  assign cmd_take = cmd_valid && cmd_ready;
  assign ack_readout = state[ack.slot] == SLOT_READOUT;

  always_comb begin
    cmd           = '0;
    cmd.op        = rejected[head_slot] ? BLD_DISCARD : BLD_READOUT;
    cmd.slot      = head_slot;
    cmd.link_mask = link_mask[head_slot];
    cmd.status    = status[head_slot];
  end

  // TRIGGER RECORDS
  // The record goes to the descriptor store from the port register in the cycle
  // the L0 is taken, without a copy here. The store takes a record in every cycle
  // once it is out of reset, and an L0 is refused while it is not ready.
  assign record_ready  = trig_wr_ready;
  assign trig_wr_valid = l0_take;

  always_comb begin
    trig_wr             = '0;
    trig_wr.slot        = l0_slot;
    trig_wr.rec.evt     = l0_msg.evt;
    trig_wr.rec.bc      = l0_msg.bc;
    trig_wr.rec.orbit   = l0_msg.orbit;
    trig_wr.rec.classes = l0_msg.classes;
    trig_wr.rec.cluster = l0_msg.cluster;
  end

  // SLOT TRANSITIONS
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      closed_next[s] = closed[s];
      for (int unsigned l = 0; l < NumLinks; l++) begin
        if (sec_done_valid[l] && sec_done[l].slot == slot_t'(s)) begin
          closed_next[s][l] = 1'b1;
        end
      end

      state_next[s] = state[s];
      case (state[s])
        SLOT_WAIT_L1: begin
          if (l1_accept && decision_slot == slot_t'(s)) begin
            state_next[s] = SLOT_ACQUIRE;
          end else if (l1_drop[s]) begin
            state_next[s] = SLOT_FREE;
          end
        end
        SLOT_ACQUIRE: begin
          if (closed_next[s] == AllLinks) begin
            state_next[s] = SLOT_STORED;
          end
        end
        SLOT_STORED: begin
          if (cmd_take && head_slot == slot_t'(s)) begin
            state_next[s] = rejected[s] ? SLOT_DISCARD : SLOT_READOUT;
          end
        end
        SLOT_READOUT, SLOT_DISCARD: begin
          if (ack_valid && ack.slot == slot_t'(s)) begin
            state_next[s] = SLOT_FREE;
          end
        end
        SLOT_FREE: state_next[s] = state[s];
        default:   state_next[s] = state[s];
      endcase

      // a slot acknowledged in this cycle can take the L0 at once
      if (l0_take && l0_slot == slot_t'(s)) begin
        state_next[s] = SLOT_WAIT_L1;
      end
    end
  end

  // SLOT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        state[s]     <= SLOT_FREE;
        decided[s]   <= 1'b0;
        rejected[s]  <= 1'b0;
        link_late[s] <= 1'b0;
        closed[s]    <= '0;
        link_mask[s] <= '0;
        status[s]    <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        state[s]  <= state_next[s];
        closed[s] <= closed_next[s];

        if (l0_take && l0_slot == slot_t'(s)) begin
          decided[s]   <= 1'b0;
          rejected[s]  <= 1'b0;
          link_late[s] <= 1'b0;
          closed[s]    <= '0;
          link_mask[s] <= l0_mask;
          status[s]    <= l0_status;
        end

        // The age since the L1A is 0 in the cycle of the accept, so with a link
        // timeout of 0 the links see the deadline from the first cycle they see
        // the event, and its header is stray.
        if (l1_accept && decision_slot == slot_t'(s)) begin
          status[s][TSTAT_L1_WINDOW] <= l1_window;
          link_late[s]               <= ctl.link_timeout == '0;
        end

        if (l2_decide[s]) begin
          decided[s]  <= 1'b1;
          rejected[s] <= l2_reject[s];
          if (l2_window && decision_slot == slot_t'(s)) begin
            status[s][TSTAT_L2_WINDOW] <= 1'b1;
          end
        end

        if (state[s] == SLOT_ACQUIRE && (now - l1a_time[s]) >= ctl.link_timeout) begin
          link_late[s] <= 1'b1;
        end
      end
    end
  end

  // TIMES
  // Acquisition cycles count from L1A to the last close and are held until the
  // command; the same counter then measures command to acknowledge. Both the time
  // and the count are loaded in every cycle of WAIT_L1, so the last load is the one
  // of the L1A cycle and the late L1 accept stays out of these flops.
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (state[s] == SLOT_WAIT_L1) begin
        l1a_time[s] <= now;
        cycles[s]   <= '0;
      end else if (cmd_take && head_slot == slot_t'(s)) begin
        cycles[s] <= cycles_t'(1);
      end else if (state[s] == SLOT_ACQUIRE || state[s] == SLOT_READOUT ||
                   state[s] == SLOT_DISCARD) begin
        if (cycles[s] != '1) begin
          cycles[s] <= cycles[s] + 1'b1;
        end
      end
    end
  end

  // QUEUE POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
    end else begin
      if (l1_accept) begin
        tail <= tail + 1'b1;
      end
      if (cmd_take) begin
        head <= head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l1_accept) begin
      queue[tail[IndexWidth-1:0]] <= index_t'(decision_slot);
    end
  end

  // EXPECTED EVENTS
  // The links select their slot and its state from the queue and per-slot vectors
  // themselves. Each cycle two events go out for the links to copy: the next event
  // in rotation that a link asks for, and the last event in the queue, which a link at
  // the tail needs at once. The last event stays out until the next accept, so a link
  // that loads a copy from the rotation in the cycle after an accept takes the
  // accepted one a cycle later. The accept never takes the rotation's cycle, so an
  // asked-for index waits behind at most NumSlots - 1 others. The event on the bus
  // is not asked for again.
  typedef logic [NumSlots-1:0] onehot_t;

  ptr_t     link_at                                                       [NumLinks];
  ptr_t     link_next                                                     [NumLinks];
  onehot_t  wanted;
  onehot_t  on_bus;
  onehot_t  pick;
  index_t   pick_index;
  index_t   rotation;
  ptr_t     load_pos;
  logic     load_valid;
  evt_cnt_t load_evt;
  bc_cnt_t  load_bc;
  logic     accept_valid;  // the event of the last L1 accept, at tail - 1
  logic     accept_new;  // that accept was acted on in the cycle before
  index_t   displaced;
  logic     resend;
  evt_cnt_t accept_evt;
  bc_cnt_t  accept_bc;

  typedef struct packed {
    evt_cnt_t evt;
    bc_cnt_t  bc;
  } accepted_t;

  accepted_t accept_next;
  accepted_t accepted;
  ptr_t      live;  // first acquiring event before its link deadline, or the tail

  // Every link asks for at most two queued positions.
  always_comb begin
    wanted = '0;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      link_at[l]   = ptr_t'(link_pos[l].pos);
      link_next[l] = ptr_t'(link_pos[l].next_pos);
      if (link_pos[l].need_exp) begin
        wanted[link_at[l][IndexWidth-1:0]] = 1'b1;
      end
      if (link_pos[l].need_next) begin
        wanted[link_next[l][IndexWidth-1:0]] = 1'b1;
      end
    end
  end

  // A link asks for its entries from flops, also for an event that has just passed its
  // deadline, which it closes without a section. Such requests are dropped here.
  onehot_t alive;

  always_comb begin
    for (int unsigned i = 0; i < NumSlots; i++) begin
      ptr_t position;
      position = {head[IndexWidth] ^ (index_t'(i) < head[IndexWidth-1:0]), index_t'(i)};
      alive[i] = position - live < tail - live;
    end
  end

  assign on_bus = load_valid ? onehot_t'(1) << load_pos[IndexWidth-1:0] : '0;

  // The event that a new accept replaced on the accept bus goes out next if a link
  // still asks for it, because a link misses it when the copy bus brings the link
  // another copy in its only cycle there. The rotation point stays.
  assign displaced = index_t'(tail[IndexWidth-1:0] - index_t'(2));
  assign resend    = accept_new && wanted[displaced] && alive[displaced] && !on_bus[displaced];

  // first wanted index at or after the rotation point
  always_comb begin
    onehot_t candidates;
    logic    found;
    candidates = wanted & alive & ~on_bus;
    pick       = '0;
    pick_index = '0;
    found      = resend;
    if (resend) begin
      pick[displaced] = 1'b1;
      pick_index      = displaced;
    end
    for (int unsigned i = 0; i < NumSlots; i++) begin
      index_t index;
      index = rotation + index_t'(i);
      if (!found && candidates[index]) begin
        found       = 1'b1;
        pick[index] = 1'b1;
        pick_index  = index;
      end
    end
  end

  // The slot of the event loaded next, and its position: an index behind the head
  // index belongs to the next turn of the position counter.
  ptr_t    next_load_pos;
  onehot_t next_load_slot;
  onehot_t accept_slot;

  always_comb begin
    next_load_pos = {head[IndexWidth] ^ (pick_index < head[IndexWidth-1:0]), pick_index};
    next_load_slot = '0;
    next_load_slot[queue[pick_index]] = 1'b1;
    accept_slot = '0;
    accept_slot[decision_slot[IndexWidth-1:0]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid   <= 1'b0;
      load_pos     <= '0;
      rotation     <= '0;
      accept_valid <= 1'b0;
      accept_new   <= 1'b0;
    end else begin
      load_valid   <= pick != '0;
      load_pos     <= next_load_pos;
      accept_valid <= accept_valid || l1_accept;
      accept_new   <= l1_accept;
      if (pick != '0 && !resend) begin
        rotation <= pick_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    evt_cnt_t evt;
    bc_cnt_t  bc;
    evt = '0;
    bc  = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      evt = evt | (slot_evt[s] & {$bits(evt_cnt_t) {next_load_slot[s]}});
      bc  = bc | (slot_bc[s] & {$bits(bc_cnt_t) {next_load_slot[s]}});
    end
    load_evt <= evt;
    load_bc  <= bc;
  end

  always_comb begin
    accept_next = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      accept_next.evt = accept_next.evt | (slot_evt[s] & {$bits(evt_cnt_t) {accept_slot[s]}});
      accept_next.bc  = accept_next.bc | (slot_bc[s] & {$bits(bc_cnt_t) {accept_slot[s]}});
    end
  end

  tev_gated_reg #(
      .data_t(accepted_t)
  ) u_accepted (
      .clk   (clk),
      .enable(l1_accept),
      .d     (accept_next),
      .q     (accepted)
  );

  assign accept_evt = accepted.evt;
  assign accept_bc  = accepted.bc;

  // The queue holds the events that every link has closed in front of those that some
  // link has not, and link deadlines pass in queue order, so the events in front of
  // live are counted.
  always_comb begin
    live = head;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      live = live + ptr_t'(state[s] == SLOT_STORED || (state[s] == SLOT_ACQUIRE && link_late[s]));
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      link_exp[l]              = '0;
      link_exp[l].tail         = queue_pos_t'(tail);
      link_exp[l].load_valid   = load_valid;
      link_exp[l].load_pos     = queue_pos_t'(load_pos);
      link_exp[l].load_evt     = load_evt;
      link_exp[l].load_bc      = load_bc;
      link_exp[l].accept_valid = accept_valid;
      link_exp[l].accept_evt   = accept_evt;
      link_exp[l].accept_bc    = accept_bc;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        link_exp[l].slots[s]     = slot_t'(queue[s]);
        link_exp[l].enabled[s]   = link_mask[s][l];
        link_exp[l].timed_out[s] = link_late[s];
        link_exp[l].rejected[s]  = rejected[s];
      end
    end
  end

  // SLOT STATE VECTORS
  always_comb begin
    all_free = 1'b1;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_free[s] = state[s] == SLOT_FREE;
      slot_wait_l1[s] = state[s] == SLOT_WAIT_L1;
      slot_l1_done[s]   = state[s] == SLOT_ACQUIRE || state[s] == SLOT_STORED ||
          state[s] == SLOT_READOUT || state[s] == SLOT_DISCARD;
      slot_l2_done[s] = slot_l1_done[s] && decided[s];
      if (state[s] != SLOT_FREE) begin
        all_free = 1'b0;
      end
    end
  end

  // SNAPSHOT
  always_comb begin
    slot_fsm = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_fsm[s] = state[s];
    end
  end

  // EVENT PULSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.l0_busy       <= l0_while_busy;
      events.acq_done      <= cmd_take;
      events.acq_cycles    <= cycles[head_slot];
      events.rdo_done      <= ack_valid && ack_readout;
      events.rdo_cycles    <= cycles[ack.slot];
      events.evt_read      <= ack_valid && ack_readout;
      events.evt_discarded <= ack_valid && !ack_readout;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // every slot in L1A order appears exactly once between head and tail
  logic queue_ok;
  logic decided_prefix_ok;
  ptr_t count;

  assign count = tail - head;

  always_comb begin
    queue_ok          = 1'b1;
    decided_prefix_ok = 1'b1;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      int unsigned seen;
      seen = 0;
      for (int unsigned i = 0; i < NumSlots; i++) begin
        if (ptr_t'(i) < count && queue[index_t'(head[IndexWidth-1:0] + index_t'(i))] ==
            index_t'(s)) begin
          seen++;
        end
      end
      if (seen != ((state[s] == SLOT_ACQUIRE || state[s] == SLOT_STORED) ? 1 : 0)) begin
        queue_ok = 1'b0;
      end
    end
    for (int unsigned i = 1; i < NumSlots; i++) begin
      index_t this_slot;
      index_t prior_slot;
      this_slot  = queue[index_t'(head[IndexWidth-1:0]+index_t'(i))];
      prior_slot = queue[index_t'(head[IndexWidth-1:0]+index_t'(i-1))];
      if (ptr_t'(i) < count && decided[this_slot] && !decided[prior_slot]) begin
        decided_prefix_ok = 1'b0;
      end
    end
  end

  assert property (queue_ok)
  else $error("tev_mec: event queue does not hold each acquiring slot exactly once");

  assert property (decided_prefix_ok)
  else $error("tev_mec: L2 decisions out of queue order");

  assert property (count <= ptr_t'(NumSlots))
  else $error("tev_mec: event queue overflow");

  // commands follow L1A order, checked against a count kept beside the queue
  ptr_t l1a_order [NumSlots];
  ptr_t l1a_count;
  ptr_t cmd_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1a_count <= '0;
      cmd_count <= '0;
    end else begin
      if (l1_accept) begin
        l1a_count <= l1a_count + 1'b1;
      end
      if (cmd_take) begin
        cmd_count <= cmd_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l1_accept) begin
      l1a_order[decision_slot] <= l1a_count;
    end
  end

  assert property (cmd_valid |-> l1a_order[cmd.slot] == cmd_count)
  else $error("tev_mec: command out of L1A order");

  for (genvar l = 0; l < NumLinks; l++) begin : gen_link_checks
    assert property (link_pos[l].need_exp |-> link_at[l] - head < count)
    else $error("tev_mec: link %0d asks for a window outside the queue", l);

    assert property (link_pos[l].need_next |-> link_next[l] - head < count)
    else $error("tev_mec: link %0d asks for a second event outside the queue", l);

    assert property (sec_done_valid[l] |->
                     state[sec_done[l].slot] == SLOT_ACQUIRE && !closed[sec_done[l].slot][l])
    else $error("tev_mec: link %0d closed a slot that is not acquiring, or twice", l);
  end

  // The event on the bus is that of a queued position, and a position a link asks
  // for is picked within NumSlots cycles, because the rotation passes at most
  // NumSlots - 1 other indices first, and one more for each resend meanwhile.
  localparam int unsigned LoadWaitBound = NumSlots;

  index_t load_index;
  int unsigned want_wait[NumSlots];
  int unsigned want_resends[NumSlots];

  assign load_index = load_pos[IndexWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumSlots; i++) begin
        want_wait[i]    <= 0;
        want_resends[i] <= 0;
      end
    end else begin
      for (int unsigned i = 0; i < NumSlots; i++) begin
        want_wait[i] <= (wanted[i] && alive[i] && !on_bus[i]) ? want_wait[i] + 1 : 0;
        want_resends[i] <= (wanted[i] && alive[i] && !on_bus[i]) ?
            want_resends[i] + ((resend && displaced != index_t'(i)) ? 1 : 0) : 0;
      end
    end
  end

  // live is the first acquiring event before its link deadline
  ptr_t live_found;

  always_comb begin
    logic found;
    found      = 1'b0;
    live_found = tail;
    for (int unsigned i = 0; i < NumSlots; i++) begin
      index_t index;
      index = head[IndexWidth-1:0] + index_t'(i);
      if (!found && ptr_t'(i) < count && state[queue[index]] == SLOT_ACQUIRE &&
          !link_late[queue[index]]) begin
        found      = 1'b1;
        live_found = head + ptr_t'(i);
      end
    end
  end

  assert property (live == live_found)
  else $error("tev_mec: events before their link deadline in front of closed or overdue ones");

  assert property (load_valid |-> load_pos - head < count)
  else $error("tev_mec: event on the bus is not queued");

  assert property (load_valid |-> load_evt == slot_evt[queue[load_index]] &&
                   load_bc == slot_bc[queue[load_index]])
  else $error("tev_mec: event on the bus differs from its slot");

  assert property (accept_valid && count != '0 |->
                   accept_evt == slot_evt[queue[index_t'(tail - 1'b1)]] &&
                   accept_bc == slot_bc[queue[index_t'(tail - 1'b1)]])
  else $error("tev_mec: accepted event on the bus differs from the tail's slot");

  for (genvar i = 0; i < NumSlots; i++) begin : gen_wait_checks
    assert property (want_wait[i] <= LoadWaitBound + want_resends[i])
    else $error("tev_mec: queue index %0d asked for %0d cycles", i, want_wait[i]);
  end

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot_checks
    assert property (state[s] inside {SLOT_FREE, SLOT_WAIT_L1, SLOT_ACQUIRE, SLOT_STORED,
                                      SLOT_READOUT, SLOT_DISCARD})
    else $error("tev_mec: slot %0d in no legal state", s);

    assert property (state[s] inside {SLOT_READOUT, SLOT_DISCARD} |-> decided[s])
    else $error("tev_mec: slot %0d commanded before its L2 decision", s);

    assert property (l2_decide[s] |-> state[s] inside {SLOT_ACQUIRE, SLOT_STORED} && !decided[s])
    else $error("tev_mec: L2 decision for slot %0d outside acquisition", s);
  end

  assert property (l0_take |-> state[l0_slot] == SLOT_FREE)
  else $error("tev_mec: L0 given a slot in use");

  assert property (l1_accept |-> state[decision_slot] == SLOT_WAIT_L1)
  else $error("tev_mec: L1 accept for a slot not waiting for L1");

  assert property (ack_valid |-> state[ack.slot] inside {SLOT_READOUT, SLOT_DISCARD})
  else $error("tev_mec: acknowledge for a slot without a command");

  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd))
  else $error("tev_mec: command dropped or changed before it was taken");

  assert property (trig_wr_valid |-> trig_wr_ready)
  else $error("tev_mec: trigger record sent to a store that is not ready");
`endif

endmodule
