// Unit testbench of tev_ctrl with link, page, descriptor-store and builder models.
module tb_ctrl;

  import tev_pkg::*;
  import tev_tb_report_pkg::*;

  localparam tev_cfg_t Cfg = TevCfgDefault;
  localparam int NumLinks = Cfg.NumLinks;
  localparam int NumSlots = Cfg.NumSlots;
  localparam int OrbitLen = 3564;
  localparam int FillCycles = 12;
  localparam int CloseLineWords = 4;  // a claim covers the cap and the close line

  // CLOCK, RESET AND DUT SIGNALS
  logic                            clk;
  logic                            rst_n = 1'b0;
  logic                            bc_strobe = 1'b0;
  logic                            trig_valid = 1'b0;
  trig_msg_t                       trig_msg = '0;
  tev_ctl_t                        ctl;
  logic                            halt_clear = 1'b0;
  logic                            recovery_active = 1'b0;
  logic                            busy;
  busy_causes_t                    busy_causes;
  logic                            halted;
  logic                            run_idle;
  logic         [     SlotWidth:0] free_slots;
  logic         [PageCountWidth:0] avail_pages;
  logic                            log_valid;
  trig_log_t                       log;
  trig_msg_t                       log_msg;
  slot_fsm_t                       slot_fsm;
  tev_evt_t                        events;
  link_exp_t                       link_exp               [NumLinks];
  link_pos_t                       link_pos               [NumLinks];
  logic         [    NumLinks-1:0] link_adv = '0;
  logic         [    NumLinks-1:0] sec_done_valid = '0;
  sec_done_t                       sec_done               [NumLinks];
  logic                            trig_wr_valid;
  trig_wr_t                        trig_wr;
  logic                            trig_wr_ready = 1'b0;
  logic                            fill_done = 1'b0;
  page_count_t                     free_count = '0;
  logic                            page_pop = 1'b0;
  logic                            page_push = 1'b0;
  logic                            cmd_valid;
  bld_cmd_t                        cmd;
  logic                            cmd_ready = 1'b0;
  logic                            ack_valid = 1'b0;
  bld_ack_t                        ack = '0;

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_watchdog #(.Cycles(400_000)) u_watchdog (.clk(clk));

  tev_ctrl #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .bc_strobe      (bc_strobe),
      .trig_valid     (trig_valid),
      .trig_msg       (trig_msg),
      .ctl            (ctl),
      .halt_clear     (halt_clear),
      .recovery_active(recovery_active),
      .busy           (busy),
      .busy_causes    (busy_causes),
      .halted         (halted),
      .run_idle       (run_idle),
      .free_slots     (free_slots),
      .avail_pages    (avail_pages),
      .log_valid      (log_valid),
      .log            (log),
      .log_msg        (log_msg),
      .slot_fsm       (slot_fsm),
      .events         (events),
      .link_exp       (link_exp),
      .link_pos       (link_pos),
      .sec_done_valid (sec_done_valid),
      .sec_done       (sec_done),
      .trig_wr_valid  (trig_wr_valid),
      .trig_wr        (trig_wr),
      .trig_wr_ready  (trig_wr_ready),
      .fill_done      (fill_done),
      .free_count     (free_count),
      .page_pop       (page_pop),
      .page_push      (page_push),
      .cmd_valid      (cmd_valid),
      .cmd            (cmd),
      .cmd_ready      (cmd_ready),
      .ack_valid      (ack_valid),
      .ack            (ack)
  );

  tb_ctrl_model #(
      .Cfg(Cfg)
  ) u_model (
      .clk            (clk),
      .rst_n          (rst_n),
      .bc_strobe      (bc_strobe),
      .trig_valid     (trig_valid),
      .trig_msg       (trig_msg),
      .ctl            (ctl),
      .halt_clear     (halt_clear),
      .recovery_active(recovery_active),
      .link_adv       (link_adv),
      .sec_done_valid (sec_done_valid),
      .sec_done       (sec_done),
      .trig_wr_ready  (trig_wr_ready),
      .fill_done      (fill_done),
      .free_count     (free_count),
      .page_pop       (page_pop),
      .page_push      (page_push),
      .cmd_ready      (cmd_ready),
      .ack_valid      (ack_valid),
      .ack            (ack)
  );

  // TEST STATE
  longint      cycle;
  bunch_time_t tb_now;
  longint      bunches;  // bunch count that does not wrap
  int          free_init;

  // model knobs
  int          adv_delay_max;
  int          slow_link;  // this link sometimes misses the link deadline
  int          slow_delay_max;
  bit          close_hold;  // links keep their closes
  bit          pages_unused;  // sections use no page of their claim
  int          close_delay_max;
  int          pop_pct;
  int          push_pct;
  int          wr_ready_pct;
  int          cmd_ready_pct;
  int          bld_delay_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_now <= '0;
    else if (bc_strobe) tb_now <= tb_now + 1'b1;
  end

  always @(posedge clk) if (bc_strobe) bunches <= bunches + 1;

  always @(posedge clk) cycle <= cycle + 1;

  // LINK, PAGE, DESCRIPTOR-STORE AND BUILDER MODELS
  typedef struct {
    int slot;
    int pops;
    int ret;
    int delay;
  } close_t;

  typedef struct {
    int slot;
    bit discard;
    int pages;
    int delay;
  } bld_job_t;

  typedef struct {
    bit           discard;
    int           slot;
    evt_cnt_t     evt;
    link_mask_t   mask;
    trig_status_t status;
  } cmd_log_t;

  close_t close_q[NumLinks][$];
  int adv_wait[NumLinks];
  int slot_pages[NumSlots];
  bld_job_t jobs[$];
  trig_rec_t desc_rec[NumSlots];
  cmd_log_t cmd_log[$];
  trig_log_t viol_log[$];
  trig_log_t log_seen[$];  // every entry, with its cycle below
  longint log_cycle[$];
  longint sent_cycle;  // cycle in which the last message was presented
  int l0_busy_count;
  longint viol_bunch[$];
  int pop_next;
  bit models_on;

  function automatic int claim_of_link(int l);
    return (int'(ctl.cap[l]) + CloseLineWords + WordsPerPage - 1) / WordsPerPage;
  endfunction

  // LINK COPIES
  // Each modelled link keeps its queue position and two copies as the receiver
  // does: copy j holds the position of parity j among the expected event and the
  // one after it, loaded from the bus and dropped when its event closes. One copy
  // loads a cycle, the asked-for event if the link can use it, else the accepted
  // one.
  localparam int unsigned PosCount = 2 * NumSlots;

  int link_at[NumLinks];
  bit copy_loaded[NumLinks][2];
  evt_cnt_t copy_evt[NumLinks][2];
  bc_cnt_t copy_bc[NumLinks][2];
  int copy_wait[NumLinks][2];  // cycles a needed copy has been missing
  int copy_wait_max;
  int copy_wait_limit;  // longest wait allowed in this test
  int copy_conflicts;  // cycles in which a link could load from both buses
  int copy_conflicts_min;  // fewest such cycles this test must reach
  int accept_copies_due;  // of them, with the accepted event still needed after
  logic [NumLinks-1:0] copy_conflict;  // the link can load from both buses now
  int accept_copy_pos[NumLinks];  // accepted event due on the bus, -1 none
  int accepts_while_waiting;  // accepted events sent while a link waited for a copy
  int adv_period;  // fewest cycles between closes, -1 for random delays
  int dead_link;  // this link closes only overdue events, -1 none
  int dead_closes;  // overdue events the dead link closed
  int dead_in_row;  // of them, closes in the cycle after the one before
  bit dead_adv_before;
  int dead_hold;  // cycles with an overdue event held
  int burst_links;  // links below this close in bursts up to the tail
  int burst_wait[NumLinks];  // cycles before the next burst, -1 until one is due
  int chase_links;  // links below this close in joint bursts to a depth of their own
  int chase_wait;  // cycles before the next joint burst
  int chase_depth[NumLinks];  // events left queued when the burst of the link stops
  int miss_links;  // links below this time their closes to miss a new accepted event
  int miss_step[NumLinks];  // 1 in the cycle after a timed close, else 0
  int miss_tries;  // closes timed to miss the next accepted event
  bit accept_wanted;  // a link asks the trigger for an L1A in this cycle
  longint accept_asked;  // cycle of the last such request
  evt_cnt_t l1_pool[$];  // events waiting for their L1A, in L0 order

  // accepted events a link at the tail or one event behind it must hold in time
  typedef struct {
    int     seq;
    longint due;
    bit     behind;  // one event behind the tail, else at the tail
  } accept_due_t;

  accept_due_t accept_due[NumLinks][$];
  int behind_accepts;  // accepts acted on with a link one event behind the tail

  function automatic bit view_valid(int l);
    return link_at[l] != int'(link_exp[l].tail);
  endfunction

  function automatic int view_slot(int l);
    return int'(link_exp[l].slots[link_at[l]%NumSlots]);
  endfunction

  function automatic bit view_next_valid(int l);
    return view_valid(l) && (link_at[l] + 1) % PosCount != int'(link_exp[l].tail);
  endfunction

  function automatic bit view_skip(int l, int offset);
    int s;
    s = int'(link_exp[l].slots[(link_at[l]+offset)%NumSlots]);
    return !link_exp[l].enabled[s] || link_exp[l].timed_out[s];
  endfunction

  // A copy is needed when the receiver would read it: the expected event unless it
  // closes at once, and the next event unless both close at once.
  function automatic bit copy_needed(int l, int copy);
    if (copy == link_at[l] % 2) return view_valid(l) && !view_skip(l, 0);
    return view_next_valid(l) && !(view_skip(l, 0) && view_skip(l, 1));
  endfunction

  // The modelled links ask for their expected event and the one after it.
  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      link_pos[l] = '0;
      link_pos[l].pos = queue_pos_t'(link_at[l]);
      link_pos[l].need_exp = !copy_loaded[l][link_at[l]%2] && copy_needed(l, link_at[l] % 2);
      link_pos[l].next_pos = queue_pos_t'(link_at[l] + 1);
      link_pos[l].need_next = !copy_loaded[l][(link_at[l]+1)%2] &&
          copy_needed(l, (link_at[l] + 1) % 2);
    end
  end

  function automatic bit bus_usable(int l);
    int ahead;
    ahead = (int'(link_exp[l].load_pos) - link_at[l] + PosCount) % PosCount;
    return link_exp[l].load_valid && ahead < 2 && !copy_loaded[l][int'(link_exp[l].load_pos)%2];
  endfunction

  function automatic int accept_position(int l);
    return (int'(link_exp[l].tail) + PosCount - 1) % PosCount;
  endfunction

  function automatic bit accept_usable(int l);
    int ahead;
    ahead = (accept_position(l) - link_at[l] + PosCount) % PosCount;
    return link_exp[l].accept_valid && ahead < 2 && !copy_loaded[l][accept_position(l)%2];
  endfunction

  always_comb begin
    for (int l = 0; l < NumLinks; l++) copy_conflict[l] = bus_usable(l) && accept_usable(l);
  end

  // A link that can load from the copy bus and the accept bus in one cycle
  cover property (@(posedge clk) disable iff (!rst_n) copy_conflict != '0);

  // copy that each link loaded at the last edge, for the checks after it
  int loaded_pos[NumLinks];  // -1 none
  bit loaded_from_bus[NumLinks];
  evt_cnt_t loaded_evt[NumLinks];
  bc_cnt_t loaded_bc[NumLinks];

  // values of the cycle before
  bit prior_valid;
  bit prior_accept_new;
  int prior_accept_seq;
  bit prior_model_accept;
  evt_cnt_t prior_model_evt;
  bc_cnt_t prior_model_bc;
  logic prior_accept_valid;
  evt_cnt_t prior_accept_evt;
  bc_cnt_t prior_accept_bc;
  int prior_bus_pos;  // -1 idle
  bit replaced_valid;  // an accept replaced an event on the accept bus in the cycle before
  int replaced_seq;
  evt_cnt_t replaced_evt;
  bc_cnt_t replaced_bc;
  bit prior_asked[PosCount];
  int prior_link_seq[NumLinks];
  link_pos_t prior_link_pos[NumLinks];
  bit prior_loaded[NumLinks][2];

  always @(posedge clk or negedge rst_n) begin
    for (int l = 0; l < NumLinks; l++) loaded_pos[l] = -1;
    if (!rst_n) begin
      for (int l = 0; l < NumLinks; l++) begin
        accept_copy_pos[l] <= -1;
        link_at[l] <= 0;
        for (int j = 0; j < 2; j++) begin
          copy_loaded[l][j] <= 0;
          copy_wait[l][j]   <= 0;
        end
      end
    end else begin
      for (int l = 0; l < NumLinks; l++) begin
        int accept_pos;
        bit bus_use;
        bit accept_use;
        int due_pos;
        bus_use = bus_usable(l);
        accept_use = accept_usable(l);
        accept_pos = accept_position(l);
        if (copy_conflict[l]) copy_conflicts++;

        // BOTH BUSES
        // A link that takes its expected event from the bus in the cycle in which the
        // accepted event goes out misses the accepted one. The accepted event stays
        // on the accept bus until the next accept, and an accept that replaces it
        // while a link asks for it sends it on the copy bus in the next cycle, so the
        // link has it in the next cycle either way (interface specification, Header
        // check).
        due_pos = accept_copy_pos[l];
        if (due_pos >= 0) begin
          bit in_view;
          bit present;
          in_view = (due_pos - link_at[l] + PosCount) % PosCount < 2;
          present = copy_loaded[l][due_pos%2] || (bus_use && int'(link_exp[l].load_pos) == due_pos) ||
              (!bus_use && accept_use && accept_pos == due_pos);
          if (in_view && copy_needed(l, due_pos % 2)) begin
            accept_copies_due++;
            if (!present) begin
              fail($sformatf(
                   "link %0d: accepted event at position %0d not on the bus after it was missed",
                   l,
                   due_pos
                   ));
            end
          end
        end
        accept_copy_pos[l] <= -1;
        if (copy_conflict[l]) accept_copy_pos[l] <= accept_pos;

        for (int j = 0; j < 2; j++) begin
          bit load;
          load = bus_use ? int'(link_exp[l].load_pos) % 2 == j : accept_use && accept_pos % 2 == j;
          if (load && bus_use) begin
            copy_evt[l][j] <= link_exp[l].load_evt;
            copy_bc[l][j]  <= link_exp[l].load_bc;
          end else if (load) begin
            copy_evt[l][j] <= link_exp[l].accept_evt;
            copy_bc[l][j]  <= link_exp[l].accept_bc;
          end
          if (load) begin
            loaded_pos[l] = bus_use ? int'(link_exp[l].load_pos) : accept_pos;
            loaded_from_bus[l] = bus_use;
            loaded_evt[l] = bus_use ? link_exp[l].load_evt : link_exp[l].accept_evt;
            loaded_bc[l] = bus_use ? link_exp[l].load_bc : link_exp[l].accept_bc;
          end
          copy_loaded[l][j] <= (copy_loaded[l][j] || load) && !(link_adv[l] && link_at[l] % 2 == j);
          if (copy_needed(l, j) && !copy_loaded[l][j] && !load) begin
            copy_wait[l][j] <= copy_wait[l][j] + 1;
            if (copy_wait[l][j] + 1 > copy_wait_max) copy_wait_max = copy_wait[l][j] + 1;
            if (copy_wait[l][j] + 1 > copy_wait_limit) begin
              fail($sformatf("link %0d waited %0d cycles for copy %0d", l, copy_wait[l][j] + 1, j));
            end
          end else begin
            copy_wait[l][j] <= 0;
          end
        end
        if (link_adv[l]) link_at[l] <= (link_at[l] + 1) % PosCount;
      end
      // first cycle of a new accepted event, as found after the edge before
      if (prior_valid && prior_accept_new) begin
        bit waiting;
        waiting = 0;
        for (int l = 0; l < NumLinks; l++) begin
          for (int j = 0; j < 2; j++) if (copy_wait[l][j] > 0) waiting = 1;
        end
        if (waiting) accepts_while_waiting++;
      end
    end
  end

  // ACCEPTED EVENT BOUND
  // A link with no expected event, or one event behind the tail, in the cycle in
  // which an L1 accept is acted on checks the words from the second cycle after it
  // with the copy of the accepted event (interface specification, Header check). The
  // copy must therefore be loaded by the end of that cycle. The position of the link
  // and the accepted event are taken from the model.
  always @(posedge clk) begin
    #1;
    if (!rst_n || !models_on) begin
      for (int l = 0; l < NumLinks; l++) accept_due[l].delete();
    end else begin
      for (int l = 0; l < NumLinks; l++) begin
        int at;
        while (accept_due[l].size() > 0 && accept_due[l][0].due <= cycle) begin
          accept_due_t entry;
          int ahead;
          bit missing;
          entry   = accept_due[l].pop_front();
          ahead   = entry.seq - u_model.link_seq[l];
          missing = copy_needed(l, entry.seq % 2) && !copy_loaded[l][entry.seq%2];
          if (ahead >= 0 && ahead < 2 && missing) begin
            fail($sformatf(
                 "cycle %0d: link %0d, %s at the accept, has no copy of accepted event %0d",
                 cycle,
                 l,
                 entry.behind ? "one event behind the tail" : "at the tail",
                 entry.seq
                 ));
          end
        end

        // position in the cycle of the accept, before its close of that cycle
        at = u_model.link_seq[l] - int'(link_adv[l]);
        if (u_model.last_accept_seq >= 0 && u_model.last_accept_seq - at inside {[0 : 1]}) begin
          accept_due_t entry;
          entry.seq = u_model.last_accept_seq;
          entry.due = cycle + 2;
          entry.behind = u_model.last_accept_seq - at == 1;
          accept_due[l].push_back(entry);
          if (entry.behind) behind_accepts++;
        end
      end
    end
  end

  // ACCEPT BUS, RESEND, LIVE AND COPY BUS BOUND
  // Checked just after every edge, for the cycle that the edge starts, against the
  // model. A check that spans two cycles keeps the values of the cycle before.
  typedef enum int {
    CoverAcceptNew,   // a new accepted event on the accept bus
    CoverAcceptLeft,  // the accept bus held after its event left the queue
    CoverResend,      // a resend due and seen
    CoverLiveAhead,   // live ahead of the queue head
    CoverLiveLate,    // live past an event still acquiring after its deadline
    CoverWaitLong,    // an asked-for position sent after half the rotation or more
    CoverWaitResend,  // one sent after a resend of another position meanwhile
    CoverMissHeld,    // a new accepted event missed for the copy bus, no accept next
    CoverMissResend,  // the same with the next accept at once
    NumCovers
  } cover_e;

  int cover_count[NumCovers];
  int cover_min  [NumCovers];  // fewest hits this test must reach

  function automatic string cover_name(cover_e item);
    case (item)
      CoverAcceptNew: return "new accepts";
      CoverAcceptLeft: return "accepts held after their event left";
      CoverResend: return "resends";
      CoverLiveAhead: return "live ahead of the head";
      CoverLiveLate: return "live past a late event";
      CoverWaitLong: return "long copy waits";
      CoverWaitResend: return "copy waits with a resend";
      CoverMissHeld: return "accepts missed for the copy bus";
      CoverMissResend: return "accepts missed for the copy bus before the next";
      default: return "?";
    endcase
  endfunction

  // new accepted event that a link missed for the copy bus
  int miss_seq[NumLinks];  // -1 none
  evt_cnt_t miss_evt[NumLinks];
  bc_cnt_t miss_bc[NumLinks];
  bit miss_next[NumLinks];  // the next accept followed at once
  int miss_wait[NumLinks];  // cycles left to load it
  int miss_from_accept;  // of the misses, loaded from the held accept bus
  int miss_from_resend;  // loaded in the cycle of the resend

  int request_wait[PosCount];  // cycles the position has been asked for
  int request_resends[PosCount];  // resends of other positions meanwhile
  int request_wait_max;

  function automatic bit link_asks(link_pos_t want, int pos);
    return (want.need_exp && int'(want.pos) == pos) || (want.need_next && int'(want.next_pos) == pos);
  endfunction

  always @(posedge clk) begin
    #1;
    if (!rst_n || !models_on) begin
      prior_valid = 0;
      replaced_valid = 0;
      for (int l = 0; l < NumLinks; l++) miss_seq[l] = -1;
      for (int p = 0; p < PosCount; p++) begin
        request_wait[p] = 0;
        request_resends[p] = 0;
      end
    end else begin
      link_exp_t bus;
      bit accept_new;
      int resend_pos;
      bit asked[PosCount];
      bus = link_exp[0];
      accept_new = u_model.last_accept_seq >= 0;
      resend_pos = -1;

      // SAME FOR EVERY LINK
      for (int l = 1; l < NumLinks; l++) begin
        if (link_exp[l].tail != bus.tail ||
            link_exp[l].load_valid != bus.load_valid ||
            (bus.load_valid && (link_exp[l].load_pos != bus.load_pos ||
                                link_exp[l].load_evt != bus.load_evt ||
                                link_exp[l].load_bc != bus.load_bc)) ||
            link_exp[l].accept_valid != bus.accept_valid ||
            (bus.accept_valid && (link_exp[l].accept_evt != bus.accept_evt ||
                                  link_exp[l].accept_bc != bus.accept_bc))) begin
          fail($sformatf("cycle %0d: buses of link %0d differ from those of link 0", cycle, l));
        end
      end

      // ACCEPT BUS
      compare("tail", 256'(bus.tail), 256'(u_model.tail_seq % PosCount));
      compare("accept_valid", 256'(bus.accept_valid), 256'(u_model.accept_valid));
      if (u_model.accept_valid) begin
        compare("accept_evt", 256'(bus.accept_evt), 256'(u_model.accept_evt));
        compare("accept_bc", 256'(bus.accept_bc), 256'(u_model.accept_bc));
      end
      if (prior_valid && !accept_new && (bus.accept_valid != prior_accept_valid ||
                                         (bus.accept_valid && (bus.accept_evt != prior_accept_evt ||
                                                               bus.accept_bc != prior_accept_bc)))) begin
        fail($sformatf(
             "cycle %0d: accept bus changed from %0h/%0h to %0h/%0h without an L1A acted on",
             cycle,
             prior_accept_evt,
             prior_accept_bc,
             bus.accept_evt,
             bus.accept_bc
             ));
      end
      if (accept_new) cover_count[CoverAcceptNew]++;
      if (u_model.accept_left) cover_count[CoverAcceptLeft]++;

      // RESEND
      // The event that an accept replaced on the accept bus in the cycle before goes
      // out on the copy bus now if a link asked for it then and the copy bus did not
      // carry it.
      if (prior_valid && replaced_valid) begin
        int pos;
        pos = replaced_seq % PosCount;
        if (prior_asked[pos] && prior_bus_pos != pos) begin
          cover_count[CoverResend]++;
          if (!bus.load_valid || int'(bus.load_pos) != pos || bus.load_evt != replaced_evt ||
              bus.load_bc != replaced_bc) begin
            fail($sformatf(
                 "cycle %0d: event %0h/%0h at position %0d replaced on the accept bus while a link asked for it, copy bus %0s %0d %0h/%0h",
                 cycle,
                 replaced_evt,
                 replaced_bc,
                 pos,
                 bus.load_valid ? "at" : "idle, last",
                 bus.load_pos,
                 bus.load_evt,
                 bus.load_bc
                 ));
          end
        end
        if (prior_asked[pos] && bus.load_valid && int'(bus.load_pos) == pos) resend_pos = pos;
      end
      replaced_valid = accept_new && prior_valid && prior_model_accept;
      replaced_seq = u_model.last_accept_seq - 1;
      replaced_evt = prior_model_evt;
      replaced_bc = prior_model_bc;

      // LIVE
      // The controller's own live, which decides the requests it drops
      compare("live", 256'(u_dut.u_mec.live), 256'(u_model.live_seq % PosCount));
      if (u_model.live_seq > u_model.evq_first_seq) cover_count[CoverLiveAhead]++;
      if (u_model.live_late > 0) cover_count[CoverLiveLate]++;

      // COPY BUS BOUND
      // Every asked-for position goes out within NumSlots cycles, plus one for every
      // resend of another position in that time.
      for (int p = 0; p < PosCount; p++) begin
        asked[p] = 0;
        for (int l = 0; l < NumLinks; l++) if (link_asks(link_pos[l], p)) asked[p] = 1;
      end
      for (int p = 0; p < PosCount; p++) begin
        if (bus.load_valid && int'(bus.load_pos) == p) begin
          if (request_wait[p] >= NumSlots / 2) cover_count[CoverWaitLong]++;
          if (request_resends[p] > 0) cover_count[CoverWaitResend]++;
          request_wait[p] = 0;
          request_resends[p] = 0;
        end else if (asked[p]) begin
          request_wait[p]++;
          if (resend_pos >= 0 && resend_pos != p) request_resends[p]++;
          if (request_wait[p] > request_wait_max) request_wait_max = request_wait[p];
          if (request_wait[p] > NumSlots + request_resends[p]) begin
            fail($sformatf(
                 "cycle %0d: position %0d asked for %0d cycles, %0d resends meanwhile, and not sent",
                 cycle,
                 p,
                 request_wait[p],
                 request_resends[p]
                 ));
          end
        end else begin
          request_wait[p] = 0;
          request_resends[p] = 0;
        end
      end

      // NEW ACCEPTED EVENT MISSED FOR THE COPY BUS
      // A link that loads a copy from the copy bus in the first cycle of a new
      // accepted event that it asks for loads that event in the next cycle from the
      // held accept bus. When the next accept follows at once, the resend brings it
      // in the cycle after that. The loads of the cycle before are known now, so
      // such a miss is found one cycle late and its copy looked for in the same way.
      for (int l = 0; l < NumLinks; l++) begin
        int seq;
        bit asks;
        if (miss_seq[l] >= 0 && !(miss_seq[l] - prior_link_seq[l] inside {[0 : 1]})) begin
          // closed without its copy
          miss_seq[l] = -1;
        end else if (miss_seq[l] >= 0) begin
          bit had;
          bit got;
          had = prior_loaded[l][miss_seq[l]%2];
          got = loaded_pos[l] == miss_seq[l] % PosCount;
          miss_wait[l]--;
          if (got && (loaded_evt[l] != miss_evt[l] || loaded_bc[l] != miss_bc[l])) begin
            fail($sformatf(
                 "cycle %0d: link %0d loaded %0h/%0h for accepted event %0h/%0h",
                 cycle - 1,
                 l,
                 loaded_evt[l],
                 loaded_bc[l],
                 miss_evt[l],
                 miss_bc[l]
                 ));
          end else if (got && miss_next[l] && !loaded_from_bus[l]) begin
            fail($sformatf(
                 "cycle %0d: link %0d loaded accepted event %0h from the accept bus after the next accept",
                 cycle - 1,
                 l,
                 miss_evt[l]
                 ));
          end else if (had || got) begin
            cover_count[miss_next[l]?CoverMissResend : CoverMissHeld]++;
            if (got && !loaded_from_bus[l]) miss_from_accept++;
            if (got && miss_wait[l] == 0 && miss_next[l]) miss_from_resend++;
            miss_seq[l] = -1;
          end else if (miss_wait[l] == 0) begin
            fail($sformatf(
                 "cycle %0d: link %0d has no copy of accepted event %0h at position %0d, which it missed for the copy bus%0s",
                 cycle - 1,
                 l,
                 miss_evt[l],
                 miss_seq[l] % PosCount,
                 miss_next[l] ? " before the next accept" : ""
                 ));
          end
        end

        seq  = prior_accept_seq;
        asks = link_asks(prior_link_pos[l], seq % PosCount);
        if (prior_valid && prior_accept_new && seq - prior_link_seq[l] inside {[0 : 1]} && asks &&
            loaded_pos[l] >= 0 && loaded_from_bus[l] && loaded_pos[l] != seq % PosCount) begin
          miss_seq[l]  = seq;
          miss_evt[l]  = prior_model_evt;
          miss_bc[l]   = prior_model_bc;
          miss_next[l] = accept_new;
          miss_wait[l] = accept_new ? 2 : 1;
        end
      end

      prior_valid = 1;
      prior_accept_new = accept_new;
      prior_accept_seq = u_model.last_accept_seq;
      prior_model_accept = u_model.accept_valid;
      prior_model_evt = u_model.accept_evt;
      prior_model_bc = u_model.accept_bc;
      prior_accept_valid = bus.accept_valid;
      prior_accept_evt = bus.accept_evt;
      prior_accept_bc = bus.accept_bc;
      prior_bus_pos = bus.load_valid ? int'(bus.load_pos) : -1;
      prior_asked = asked;
      for (int l = 0; l < NumLinks; l++) begin
        prior_link_seq[l] = u_model.link_seq[l];
        prior_link_pos[l] = link_pos[l];
        for (int j = 0; j < 2; j++) prior_loaded[l][j] = copy_loaded[l][j];
      end
    end
  end

  task automatic check_covers();
    string text;
    text = "";
    for (int k = 0; k < NumCovers; k++) begin
      text = {text, $sformatf("%s %0d, ", cover_name(cover_e'(k)), cover_count[k])};
    end
    $display("covers: %0slongest copy wait %0d", text, request_wait_max);
    for (int k = 0; k < NumCovers; k++) begin
      string name;
      name = cover_name(cover_e'(k));
      if (cover_count[k] < cover_min[k]) begin
        fail($sformatf("%0s reached %0d times, %0d needed", name, cover_count[k], cover_min[k]));
      end
    end
  endtask

  // Index that the copy bus is expected to carry in the next cycle, the first one
  // after its present index that a link asks for, -1 if it is idle. This is how
  // the rotation is seen to go, and only the timing of the stimulus relies on it.
  function automatic int rotation_guess();
    if (!link_exp[0].load_valid) return -1;
    for (int k = 1; k <= NumSlots; k++) begin
      int index;
      index = (int'(link_exp[0].load_pos) + k) % NumSlots;
      for (int l = 0; l < NumLinks; l++) begin
        if ((link_pos[l].need_exp && int'(link_pos[l].pos) % NumSlots == index) ||
            (link_pos[l].need_next && int'(link_pos[l].next_pos) % NumSlots == index)) begin
          return index;
        end
      end
    end
    return -1;
  endfunction

  // MISS LINK
  // The link stays three events behind the tail. When it lacks the copy of the event
  // after its expected one and the copy bus is expected to bring that event next, it
  // closes its expected event and asks for an L1A. In the next cycle the copy bus
  // brings its new expected event while the accept bus holds the event after it, and
  // the link loads the former and closes it at once. So in the cycle in which the L1A
  // puts a new event on the accept bus, the link lacks both that event and its new
  // expected one, which the copy bus is expected to bring. With that second close
  // the link asks for a further L1A half the time, so that the next accept follows
  // at once. Otherwise it closes events until three are left, or asks for an L1A.
  function automatic void miss_close(int l);
    int queued;
    int next;
    bit quiet;
    bit timed;
    queued = (int'(link_exp[l].tail) - link_at[l] + PosCount) % PosCount;
    next   = (link_at[l] + 1) % PosCount;
    quiet  = cycle - accept_asked > 2;
    timed  = copy_conflict[l] && int'(link_exp[l].load_pos) == link_at[l];
    if (miss_step[l] == 1) begin
      miss_step[l] = 0;
      if (timed && accept_position(l) == next) begin
        close_expected(l);
        miss_tries++;
        if (chance(50) && l1_pool.size() > 0) begin
          accept_wanted = 1;
          accept_asked  = cycle;
        end
      end
    end else if (queued > 3) begin
      close_expected(l);
    end else if (queued == 3 && !copy_loaded[l][next%2] && rotation_guess() == next % NumSlots &&
                 quiet && l1_pool.size() > 0) begin
      close_expected(l);
      accept_wanted = 1;
      accept_asked  = cycle;
      miss_step[l]  = 1;
    end else if ((queued < 3 || copy_loaded[l][next%2]) && quiet && l1_pool.size() > 0) begin
      accept_wanted = 1;
      accept_asked  = cycle;
    end
  endfunction

  // Closes the expected event of a link, with page use and close delay at random.
  function automatic void close_expected(int l);
    close_t job;
    int claim;
    claim = link_exp[l].enabled[view_slot(l)] ? claim_of_link(l) : 0;
    job.slot = view_slot(l);
    job.pops = pick(0, pages_unused ? 0 : claim);
    job.ret = claim - job.pops;
    job.delay = pick(0, close_delay_max);
    slot_pages[job.slot] += job.pops;
    close_q[l].push_back(job);
    link_adv[l] = 1;
  endfunction

  task automatic clear_models();
    for (int l = 0; l < NumLinks; l++) begin
      close_q[l].delete();
      adv_wait[l]    = -1;
      burst_wait[l]  = -1;
      chase_depth[l] = -1;
      miss_step[l]   = 0;
    end
    for (int s = 0; s < NumSlots; s++) slot_pages[s] = 0;
    jobs.delete();
    pop_next = 0;
    link_adv = '0;
    sec_done_valid = '0;
    for (int l = 0; l < NumLinks; l++) sec_done[l] = '0;
    page_pop = 0;
    page_push = 0;
    trig_wr_ready = 0;
    cmd_ready = 0;
    ack_valid = 0;
    ack = '0;
  endtask

  // free list count, registered like the allocator's
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= page_count_t'(free_init);
    end else begin
      if (int'(free_count) - int'(page_pop) + int'(page_push) < 0) fail("free count negative");
      free_count <= page_count_t'(int'(free_count) - int'(page_pop) + int'(page_push));
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      clear_models();
    end else if (models_on) begin
      accept_wanted = 0;

      // links advance and queue their closes
      for (int l = 0; l < NumLinks; l++) begin
        if (l == dead_link) dead_adv_before = link_adv[l];
        link_adv[l] = 0;
        sec_done_valid[l] = 0;
        if (l == dead_link) begin
          // Closes only overdue events, and holds them until a few are overdue or
          // the oldest has waited, then closes them one a cycle.
          int overdue;
          overdue = 0;
          for (int i = 0; i < NumSlots; i++) begin
            int at;
            at = (link_at[l] + i) % PosCount;
            if (at == int'(link_exp[l].tail)) break;
            if (link_exp[l].timed_out[link_exp[l].slots[at%NumSlots]]) overdue++;
          end
          if (overdue == 0) dead_hold = 0;
          else dead_hold++;
          if (overdue > 0 && (dead_adv_before || overdue >= 3 || dead_hold > 40)) begin
            close_t job;
            job.slot  = view_slot(l);
            job.pops  = 0;
            job.ret   = link_exp[l].enabled[view_slot(l)] ? claim_of_link(l) : 0;
            job.delay = 0;
            close_q[l].push_back(job);
            link_adv[l] = 1;
            if (u_model.exp_link[l].valid && u_model.exp_link[l].timed_out) dead_closes++;
            if (dead_adv_before) dead_in_row++;
          end
        end else if (l < miss_links) begin
          miss_close(l);
        end else if (l < chase_links) begin
          // Holds its place until the next joint burst, then closes one a cycle until
          // only its own depth of events is queued. The links stop at different depths,
          // so that in the next burst they ask for different events, and a link that
          // stops one event behind the tail can still wait for its expected event when
          // the next accept comes.
          int queued;
          queued = (int'(link_exp[l].tail) - link_at[l] + PosCount) % PosCount;
          if (chase_wait == 0) chase_depth[l] = chance(50) ? 1 : pick(2, 4);
          if (chase_depth[l] > 0 && queued > chase_depth[l]) begin
            close_expected(l);
          end else begin
            chase_depth[l] = -1;
          end
        end else if (l < burst_links) begin
          // Waits at the tail until three events are queued, then closes one a cycle
          // until its expected event is the last one queued. That event was accepted
          // two positions ahead, so its copy comes on the bus, possibly in the cycle
          // in which the next accepted event goes out.
          int queued;
          queued = (int'(link_exp[l].tail) - link_at[l] + PosCount) % PosCount;
          if (burst_wait[l] < 0 && queued >= 3) burst_wait[l] = pick(0, 3);
          if (burst_wait[l] > 0) begin
            burst_wait[l]--;
          end else if (burst_wait[l] == 0 && queued >= 2) begin
            close_expected(l);
          end else begin
            burst_wait[l] = -1;
          end
        end else if (view_valid(l)) begin
          if (adv_wait[l] < 0 && adv_period >= 0) begin
            adv_wait[l] = adv_period - 1 + pick(0, 3);
          end else if (adv_wait[l] < 0) begin
            adv_wait[l] = (l == slow_link && chance(20)) ? pick(0, slow_delay_max) :
                pick(0, adv_delay_max);
          end
          if (adv_wait[l] == 0) begin
            close_expected(l);
            adv_wait[l] = -1;
          end else begin
            adv_wait[l]--;
          end
        end
      end

      if (chase_links > 0) chase_wait = chase_wait > 0 ? chase_wait - 1 : pick(6, 24);

      // one refill grant a cycle
      page_pop = 0;
      if (chance(pop_pct)) begin
        for (int i = 0; i < NumLinks; i++) begin
          int l;
          l = (pop_next + i) % NumLinks;
          if (!page_pop && close_q[l].size() > 0 && close_q[l][0].pops > 0) begin
            page_pop = 1;
            close_q[l][0].pops--;
            pop_next = (l + 1) % NumLinks;
          end
        end
      end

      // closes after their pages
      for (int l = 0; l < NumLinks; l++) begin
        if (!close_hold && close_q[l].size() > 0 && close_q[l][0].pops == 0) begin
          if (close_q[l][0].delay == 0) begin
            sec_done_valid[l] = 1;
            sec_done[l].slot = slot_t'(close_q[l][0].slot);
            sec_done[l].claim_return = claim_t'(close_q[l][0].ret);
            void'(close_q[l].pop_front());
          end else begin
            close_q[l][0].delay--;
          end
        end
      end

      // descriptor store
      trig_wr_ready = chance(wr_ready_pct);

      // builder: pages back, readouts in order, discards may overtake
      page_push = 0;
      ack_valid = 0;
      begin
        int first_readout;
        int eligible[$];
        first_readout = -1;
        eligible.delete();
        foreach (jobs[i]) if (first_readout < 0 && !jobs[i].discard) first_readout = i;
        if (chance(push_pct)) begin
          foreach (jobs[i]) begin
            if (!page_push && jobs[i].pages > 0 && (jobs[i].discard || i == first_readout)) begin
              page_push = 1;
              jobs[i].pages--;
            end
          end
        end
        foreach (jobs[i]) begin
          if (jobs[i].pages == 0 && jobs[i].delay == 0 && (jobs[i].discard || i == first_readout)) begin
            eligible.push_back(i);
          end
        end
        if (eligible.size() > 0) begin
          int k;
          k = eligible[$urandom%eligible.size()];
          ack_valid = 1;
          ack.slot = slot_t'(jobs[k].slot);
          jobs.delete(k);
        end
        foreach (jobs[i]) if (jobs[i].delay > 0) jobs[i].delay--;
      end

      // builder commands
      cmd_ready = chance(cmd_ready_pct);
      if (cmd_valid && cmd_ready) begin
        bld_job_t job;
        cmd_log_t entry;
        job.slot = int'(cmd.slot);
        job.discard = cmd.op == BLD_DISCARD;
        job.pages = slot_pages[cmd.slot];
        job.delay = pick(0, bld_delay_max);
        slot_pages[cmd.slot] = 0;
        jobs.push_back(job);
        entry.discard = job.discard;
        entry.slot = job.slot;
        entry.evt = desc_rec[cmd.slot].evt;
        entry.mask = cmd.link_mask;
        entry.status = cmd.status;
        cmd_log.push_back(entry);
      end
    end
    bc_strobe = rst_n ? ~bc_strobe : 1'b0;
  end

  // CYCLE CHECK AGAINST THE MODEL
  task automatic compare(input string what, input logic [255:0] got, input logic [255:0] want);
    if (got !== want) begin
      fail($sformatf("cycle %0d %s: got %0h, expected %0h", cycle, what, got, want));
    end
  endtask

  // The log entry and the trigger record are driven in the cycle the message is
  // acted on, so they are sampled before the edge and compared with the model's
  // entries for that cycle.
  clocking sample_cb @(posedge clk);
    default input #1step;
    input log_valid, log, log_msg, slot_fsm, trig_wr_valid, trig_wr, trig_wr_ready;
  endclocking

  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      compare("log_valid", 256'(sample_cb.log_valid), 256'(u_model.log_valid));
      compare("trig_wr_valid", 256'(sample_cb.trig_wr_valid), 256'(u_model.trig_wr_valid));
      if (sample_cb.trig_wr_valid) begin
        compare("trig_wr", 256'(sample_cb.trig_wr), 256'(u_model.trig_wr));
        if (!sample_cb.trig_wr_ready) fail("trigger record sent while the store is not ready");
        desc_rec[sample_cb.trig_wr.slot] = sample_cb.trig_wr.rec;
      end
      if (sample_cb.log_valid) begin
        compare("log", 256'(sample_cb.log), 256'(u_model.log));
        compare("log_msg", 256'(sample_cb.log_msg), 256'(u_model.log_msg));
        log_seen.push_back(sample_cb.log);
        log_cycle.push_back(cycle - 1);
        if (sample_cb.log.code != VIOL_NONE) begin
          viol_log.push_back(sample_cb.log);
          viol_bunch.push_back(bunches);
        end
      end
    end
    if (rst_n) begin
      compare("busy", 256'(busy), 256'(u_model.busy));
      compare("busy_causes", 256'(busy_causes), 256'(u_model.causes));
      compare("halted", 256'(halted), 256'(u_model.halted));
      compare("run_idle", 256'(run_idle), 256'(u_model.exp_run_idle));
      compare("free_slots", 256'(free_slots), 256'(u_model.free_slots));
      if (int'(free_count) < u_model.outstanding) begin
        fail($sformatf(
             "cycle %0d: %0d pages free, %0d claimed", cycle, free_count, u_model.outstanding));
      end
      compare("avail_pages", 256'(avail_pages),
              256'(unsigned'((PageCountWidth + 1)'(int'(free_count) - u_model.outstanding))));
      for (int s = 0; s < NumSlots; s++) begin
        compare($sformatf("slot_fsm[%0d]", s), 256'(slot_fsm[s]), 256'(u_model.slot[s].state));
      end
      compare("events.l0_busy", 256'(events.l0_busy), 256'(u_model.events.l0_busy));
      if (events.l0_busy) l0_busy_count++;
      compare("events.acq_done", 256'(events.acq_done), 256'(u_model.events.acq_done));
      compare("events.rdo_done", 256'(events.rdo_done), 256'(u_model.events.rdo_done));
      compare("events.evt_read", 256'(events.evt_read), 256'(u_model.events.evt_read));
      compare("events.evt_discarded", 256'(events.evt_discarded),
              256'(u_model.events.evt_discarded));
      if (events.acq_done) begin
        compare("events.acq_cycles", 256'(events.acq_cycles), 256'(u_model.events.acq_cycles));
      end
      if (events.rdo_done) begin
        compare("events.rdo_cycles", 256'(events.rdo_cycles), 256'(u_model.events.rdo_cycles));
      end
      compare("cmd_valid", 256'(cmd_valid), 256'(u_model.exp_cmd_valid));
      if (cmd_valid) compare("cmd", 256'(cmd), 256'(u_model.exp_cmd));
      for (int l = 0; l < NumLinks; l++) begin
        // the model's expected event and the event after it
        struct packed {
          logic     valid;
          slot_t    slot;
          evt_cnt_t evt;
          bc_cnt_t  bc;
          logic     enabled;
          logic     timed_out;
          logic     rejected;
          logic     next_valid;
          evt_cnt_t next_evt;
          bc_cnt_t  next_bc;
        } want;
        want = u_model.exp_link[l];
        compare($sformatf("link %0d expected valid", l), 256'(view_valid(l)), 256'(want.valid));
        if (want.valid) begin
          int s;
          s = view_slot(l);
          compare($sformatf("link %0d expected slot", l), 256'(s), 256'(want.slot));
          compare($sformatf("link %0d enabled", l), 256'(link_exp[l].enabled[s]),
                  256'(want.enabled));
          compare($sformatf("link %0d timed out", l), 256'(link_exp[l].timed_out[s]),
                  256'(want.timed_out));
          compare($sformatf("link %0d rejected", l), 256'(link_exp[l].rejected[s]),
                  256'(want.rejected));
          compare($sformatf("link %0d next valid", l), 256'(view_next_valid(l)),
                  256'(want.next_valid));
          for (int j = 0; j < 2; j++) begin
            bit is_exp;
            is_exp = j == link_at[l] % 2;
            if (copy_loaded[l][j] && (is_exp || want.next_valid)) begin
              compare($sformatf("link %0d copy %0d event", l, j), 256'(copy_evt[l][j]),
                      256'(is_exp ? want.evt : want.next_evt));
              compare($sformatf("link %0d copy %0d bunch", l, j), 256'(copy_bc[l][j]),
                      256'(is_exp ? want.bc : want.next_bc));
            end else if (copy_loaded[l][j]) begin
              fail($sformatf("link %0d copy %0d loaded without a next event", l, j));
            end
          end
        end
      end
    end else begin
      // The counters run on the power-on reset, so a pulse during a core reset
      // (a run clear) would be counted.
      compare("events in reset", 256'(events), 256'(0));
    end
  end

  // TRIGGER MESSAGES
  function automatic bc_cnt_t bc_of(evt_cnt_t evt);
    return bc_cnt_t'(int'(evt) % OrbitLen);
  endfunction

  function automatic orbit_cnt_t orbit_of(evt_cnt_t evt);
    return orbit_cnt_t'(int'(evt) / OrbitLen + 32'h100);
  endfunction

  function automatic trig_msg_t make_msg(input logic [2:0] kind, input evt_cnt_t evt);
    trig_msg_t msg;
    msg.kind = kind;
    msg.evt = evt;
    msg.bc = bc_of(evt);
    msg.orbit = orbit_of(evt);
    msg.classes = {4'(evt), 32'(evt * 3), 32'(evt * 5), 32'(evt * 7)};
    msg.cluster = cluster_t'(1 + int'(evt) % 8);
    return msg;
  endfunction

  // Drives one message for the coming rising edge and returns the bunch time it sees.
  task automatic send_msg(input trig_msg_t msg, output bunch_time_t when);
    trig_valid = 1'b1;
    trig_msg = msg;
    when = tb_now;
    sent_cycle = cycle;
    @(negedge clk);
    #1;
    trig_valid = 1'b0;
  endtask

  task automatic send(input logic [2:0] kind, input evt_cnt_t evt);
    bunch_time_t when;
    send_msg(make_msg(kind, evt), when);
  endtask

  task automatic send_t(input logic [2:0] kind, input evt_cnt_t evt, output bunch_time_t when);
    send_msg(make_msg(kind, evt), when);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      #1;
    end
  endtask

  task automatic wait_strobes(input int strobes);
    bunch_time_t start;
    start = tb_now;
    while (bunch_time_t'(tb_now - start) < bunch_time_t'(strobes)) idle(1);
  endtask

  task automatic wait_age(input bunch_time_t origin, input int age);
    while (bunch_time_t'(tb_now - origin) < bunch_time_t'(age)) idle(1);
    if (bunch_time_t'(tb_now - origin) != bunch_time_t'(age)) fail("wait_age overshot");
  endtask

  task automatic send_at(input logic [2:0] kind, input evt_cnt_t evt, input bunch_time_t origin,
                         input int age);
    wait_age(origin, age);
    send(kind, evt);
  endtask

  // EXPECTATIONS
  typedef struct {
    logic [3:0] code;
    evt_cnt_t   evt;
  } viol_exp_t;

  function automatic viol_exp_t v(input logic [3:0] code, input evt_cnt_t evt);
    viol_exp_t e;
    e.code = code;
    e.evt  = evt;
    return e;
  endfunction

  task automatic settle();
    idle(4);
  endtask

  task automatic check_viols(input string step, input viol_exp_t want[$]);
    string got_text;
    got_text = "";
    foreach (viol_log[i])
      got_text = {got_text, $sformatf(" %0d/%0h", viol_log[i].code, viol_log[i].evt)};
    if (viol_log.size() != want.size()) begin
      fail($sformatf(
           "%s: %0d reports (%s), expected %0d", step, viol_log.size(), got_text, want.size()));
    end
    foreach (want[i]) begin
      if (viol_log[i].code != want[i].code || viol_log[i].evt != want[i].evt) begin
        fail($sformatf(
             "%s: report %0d is %0d/%0h, expected %0d/%0h (all:%s)",
             step,
             i,
             viol_log[i].code,
             viol_log[i].evt,
             want[i].code,
             want[i].evt,
             got_text
             ));
      end
    end
    viol_log.delete();
    viol_bunch.delete();
  endtask

  typedef struct {
    bit       discard;
    evt_cnt_t evt;
  } cmd_exp_t;

  function automatic cmd_exp_t c(input bit discard, input evt_cnt_t evt);
    cmd_exp_t e;
    e.discard = discard;
    e.evt = evt;
    return e;
  endfunction

  task automatic check_cmds(input string step, input cmd_exp_t want[$]);
    if (cmd_log.size() != want.size()) begin
      fail($sformatf("%s: %0d commands, expected %0d", step, cmd_log.size(), want.size()));
    end
    foreach (want[i]) begin
      if (cmd_log[i].discard != want[i].discard || cmd_log[i].evt != want[i].evt) begin
        fail($sformatf(
             "%s: command %0d is %s %0h, expected %s %0h",
             step,
             i,
             cmd_log[i].discard ? "discard" : "readout",
             cmd_log[i].evt,
             want[i].discard ? "discard" : "readout",
             want[i].evt
             ));
      end
    end
    cmd_log.delete();
  endtask

  // Waits until every event has left the block and every model is empty.
  task automatic drain(input int limit);
    int waited;
    bit quiet;
    waited = 0;
    do begin
      idle(1);
      waited++;
      quiet = run_idle && jobs.size() == 0 && !log_valid && !cmd_valid && !trig_wr_valid;
      for (int l = 0; l < NumLinks; l++) if (close_q[l].size() > 0) quiet = 0;
      for (int s = 0; s < NumSlots; s++) if (u_model.slot[s].report_wait) quiet = 0;
      if (waited > limit) fail("drain did not finish");
    end while (!quiet);
    idle(2);
    if (int'(free_count) != free_init) fail($sformatf("free count %0d after drain", free_count));
    if (avail_pages != (PageCountWidth + 1)'(free_init)) fail("available pages wrong after drain");
    if (free_slots != (SlotWidth + 1)'(NumSlots)) fail("slots not all free after drain");
  endtask

  // CONFIGURATION AND RESET
  task automatic set_defaults();
    ctl = '0;
    ctl.run_en = 1'b1;
    ctl.link_en = '1;
    ctl.orbit_len = bc_cnt_t'(OrbitLen);
    ctl.l1_win_min = 4;
    ctl.l1_win_max = 30;
    ctl.l1_timeout = 40;
    ctl.l2_win_min = 10;
    ctl.l2_win_max = 150;
    ctl.l2_timeout = 200;
    ctl.link_timeout = 100;
    ctl.reaction_time = 4;
    ctl.slot_reserve = 1;
    ctl.page_reserve = 24;
    ctl.halt_mask = '0;
    // two pages a link with the close line, 24 an event
    for (int l = 0; l < MaxLinks; l++) ctl.cap[l] = 252;
    free_init = 488;
    adv_delay_max = 6;
    slow_link = -1;
    slow_delay_max = 0;
    close_hold = 0;
    pages_unused = 0;
    close_delay_max = 6;
    pop_pct = 80;
    push_pct = 80;
    // the descriptor store of the block takes a record in every cycle; only the
    // random tests hold it off
    wr_ready_pct = 100;
    cmd_ready_pct = 70;
    bld_delay_max = 10;
    dead_link = -1;
    burst_links = 0;
    chase_links = 0;
    chase_wait = 0;
    miss_links = 0;
    accept_wanted = 0;
    accept_asked = 0;
    copy_wait_limit = NumSlots;
    copy_conflicts_min = 0;
    adv_period = -1;
  endtask

  // Resets the block and the models; fill_done rises FillCycles later.
  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    trig_valid = 1'b0;
    halt_clear = 1'b0;
    fill_done = 1'b0;
    models_on = 1'b0;
    viol_log.delete();
    viol_bunch.delete();
    cmd_log.delete();
    idle(3);
    rst_n = 1'b1;
    models_on = 1'b1;
  endtask

  task automatic fill();
    idle(FillCycles);
    fill_done = 1'b1;
    idle(1);
  endtask

  // Every message drained without a violation, then the commands of the step
  task automatic drain_and_check(input string step, input cmd_exp_t want[$]);
    drain(4000);
    check_viols(step, '{});
    check_cmds(step, want);
  endtask

  task automatic expect_busy(input string step, input bit want, input int cause);
    if (busy !== want) fail($sformatf("%s: busy %0b, expected %0b", step, busy, want));
    if (cause >= 0 && busy_causes[cause] !== want) begin
      fail($sformatf("%s: busy cause %0d is %0b", step, cause, busy_causes[cause]));
    end
  endtask

  // SCHEDULED MESSAGES
  typedef struct {
    longint    due;
    trig_msg_t msg;
  } plan_t;

  plan_t plan[$];

  // An L0, L1A and L2A for each of 600 events, an event every two bunches
  task automatic plan_dense(input evt_cnt_t first);
    longint   due;
    evt_cnt_t evt;
    due = bunches + 2;
    evt = first;
    for (int n = 0; n < 600; n++) begin
      plan_at(due, make_msg(TRIG_L0, evt));
      plan_at(due + longint'(ctl.l1_win_min), make_msg(TRIG_L1A, evt));
      plan_at(due + longint'(ctl.l2_win_min), make_msg(TRIG_L2A, evt));
      due += 2;
      evt = evt + 1'b1;
    end
  endtask

  task automatic plan_at(input longint due, input trig_msg_t msg);
    plan_t entry;
    int pos;
    entry.due = due;
    entry.msg = msg;
    pos = plan.size();
    while (pos > 0 && plan[pos-1].due > due) pos--;
    plan.insert(pos, entry);
  endtask

  // Sends due messages, one a cycle, until the plan is empty or the cycle limit.
  task automatic run_plan(input longint stop_cycle);
    while (plan.size() > 0 && cycle < stop_cycle) begin
      if (plan[0].due <= bunches) begin
        bunch_time_t when;
        plan_t entry;
        entry = plan.pop_front();
        send_msg(entry.msg, when);
      end else begin
        idle(1);
      end
    end
  endtask

  task automatic send_bc(input logic [2:0] kind, input evt_cnt_t evt, input bc_cnt_t bc,
                         input orbit_cnt_t orbit, output bunch_time_t when);
    trig_msg_t msg;
    msg = make_msg(kind, evt);
    msg.bc = bc;
    msg.orbit = orbit;
    send_msg(msg, when);
  endtask

  // EVERY VIOLATION CODE
  task automatic test_viol_codes();
    bunch_time_t t100;
    bunch_time_t t105;
    bunch_time_t t106;
    bunch_time_t when;
    trig_msg_t   msg;

    msg = make_msg(3'd5, 24'h50);
    send_msg(msg, when);
    msg = make_msg(TRIG_L0, 24'h51);
    msg.cluster = 0;
    send_msg(msg, when);
    msg = make_msg(TRIG_L1A, 24'h52);
    msg.cluster = 9;
    send_msg(msg, when);
    settle();
    check_viols("type and cluster",
                '{v(VIOL_BAD_TYPE, 24'h50), v(VIOL_CLUSTER, 24'h51), v(VIOL_CLUSTER, 24'h52)});

    // the refused L0 is no previous L0, so 100 is not checked
    send_t(TRIG_L0, 100, t100);
    send_t(TRIG_L0, 105, t105);
    send(TRIG_L1A, 100);
    settle();
    check_viols("sequence and early L1", '{v(VIOL_EVT_SEQUENCE, 105), v(VIOL_L1_WINDOW, 100)});

    msg = make_msg(TRIG_L1A, 105);
    msg.bc = msg.bc + 1'b1;
    send_msg(msg, when);
    msg = make_msg(TRIG_L1A, 105);
    msg.orbit = msg.orbit + 1;
    send_msg(msg, when);
    send_at(TRIG_L1A, 105, t105, 8);
    send(TRIG_L1A, 100);
    send(TRIG_L1A, 999);
    send_t(TRIG_L0, 106, t106);
    send(TRIG_L2A, 106);
    settle();
    check_viols("mismatch, duplicate, orphan, L2 before L1",
                '{
                    v(VIOL_MISMATCH, 105),
                    v(VIOL_MISMATCH, 105),
                    v(VIOL_DUPLICATE, 100),
                    v(VIOL_ORPHAN, 999),
                    v(VIOL_L2_NOT_L1A, 106)
                });

    wait_age(t106, 41);
    settle();
    check_viols("L1 timeout", '{v(VIOL_L1_TIMEOUT, 106)});

    send_at(TRIG_L2A, 100, t100, 160);
    wait_age(t105, 201);
    drain(4000);
    check_viols("late L2 and L2 timeout", '{v(VIOL_L2_WINDOW, 100), v(VIOL_L2_TIMEOUT, 105)});
    check_cmds("readout and discard", '{c(0, 100), c(1, 105)});
    if (cmd_log.size() != 0) fail("extra commands");

    // busy long enough for an L0 to be a violation
    ctl.force_busy = 1'b1;
    idle(1);
    wait_strobes(int'(ctl.reaction_time) + 2);
    send_t(TRIG_L0, 107, t100);
    ctl.force_busy = 1'b0;
    send_at(TRIG_L1R, 107, t100, 5);
    settle();
    check_viols("L0 while busy", '{v(VIOL_L0_BUSY, 107)});

    // nine L0s for eight slots: the last one is refused
    wr_ready_pct = 100;
    idle(2);
    for (int k = 0; k < 9; k++) send(TRIG_L0, evt_cnt_t'(108 + k));
    settle();
    check_viols("no slot", '{v(VIOL_L0_NO_RES, 116)});
    drain(4000);
    check_viols("timeouts of the filled slots",
                '{
                    v(VIOL_L1_TIMEOUT, 108),
                    v(VIOL_L1_TIMEOUT, 109),
                    v(VIOL_L1_TIMEOUT, 110),
                    v(VIOL_L1_TIMEOUT, 111),
                    v(VIOL_L1_TIMEOUT, 112),
                    v(VIOL_L1_TIMEOUT, 113),
                    v(VIOL_L1_TIMEOUT, 114),
                    v(VIOL_L1_TIMEOUT, 115)
                });
  endtask

  // INTERLEAVED SEQUENCES
  task automatic test_interleave();
    bunch_time_t t[9];

    send_t(TRIG_L0, 1, t[1]);
    wait_strobes(1);
    send_t(TRIG_L0, 2, t[2]);
    send_at(TRIG_L1A, 1, t[1], 8);
    send_at(TRIG_L1A, 2, t[2], 8);
    send_at(TRIG_L2R, 1, t[1], 40);
    send_at(TRIG_L2A, 2, t[2], 40);
    drain_and_check("L0 L0 L1A L1A L2R L2A", '{c(1, 1), c(0, 2)});

    send_t(TRIG_L0, 3, t[3]);
    wait_strobes(1);
    send_t(TRIG_L0, 4, t[4]);
    wait_strobes(1);
    send_t(TRIG_L0, 5, t[5]);
    send_at(TRIG_L1A, 3, t[3], 8);
    send_at(TRIG_L1R, 4, t[4], 8);
    send_at(TRIG_L1A, 5, t[5], 8);
    send_at(TRIG_L2R, 3, t[3], 40);
    send_at(TRIG_L2A, 5, t[5], 40);
    drain_and_check("with an L1 reject", '{c(1, 3), c(0, 5)});

    // the same in consecutive cycles
    send_t(TRIG_L0, 6, t[6]);
    send_t(TRIG_L0, 7, t[7]);
    send_t(TRIG_L0, 8, t[8]);
    wait_age(t[8], 6);
    send(TRIG_L1A, 6);
    send(TRIG_L1A, 7);
    send(TRIG_L1R, 8);
    wait_age(t[8], 20);
    send(TRIG_L2A, 6);
    send(TRIG_L2R, 7);
    drain_and_check("back to back", '{c(0, 6), c(1, 7)});
  endtask

  // TIMEOUTS RACING LATE DECISIONS
  task automatic test_timeout_race();
    bunch_time_t t20;
    bunch_time_t t21;
    bunch_time_t t22;

    send_t(TRIG_L0, 20, t20);
    send_t(TRIG_L0, 21, t21);
    send_at(TRIG_L1A, 20, t20, int'(ctl.l1_timeout) - 1);
    send_at(TRIG_L1A, 21, t21, int'(ctl.l1_timeout));
    settle();
    check_viols("L1 at and before the timeout",
                '{v(VIOL_L1_WINDOW, 20), v(VIOL_ORPHAN, 21), v(VIOL_L1_TIMEOUT, 21)});

    send_t(TRIG_L0, 22, t22);
    send_at(TRIG_L1A, 22, t22, 10);
    send_at(TRIG_L2A, 20, t20, int'(ctl.l2_timeout));
    send_at(TRIG_L2A, 22, t22, int'(ctl.l2_timeout) - 1);
    drain(4000);
    check_viols("L2 at and before the timeout",
                '{v(VIOL_DUPLICATE, 20), v(VIOL_L2_TIMEOUT, 20), v(VIOL_L2_WINDOW, 22)});
    check_cmds("L2 at and before the timeout", '{c(1, 20), c(0, 22)});

    send(TRIG_L2R, 20);
    send(TRIG_L1A, 21);
    settle();
    check_viols("decisions after the events ended", '{v(VIOL_ORPHAN, 20), v(VIOL_ORPHAN, 21)});
  endtask

  // DUPLICATES AND ORPHANS
  task automatic test_dup_orphan();
    bunch_time_t t30;
    bunch_time_t t31;
    bunch_time_t t32;

    send_t(TRIG_L0, 30, t30);
    send_at(TRIG_L1A, 30, t30, 8);
    send(TRIG_L1A, 30);
    send(TRIG_L1R, 30);
    send_at(TRIG_L2A, 30, t30, 20);
    send(TRIG_L2A, 30);
    send(TRIG_L2R, 30);
    send(TRIG_L1A, 24'h777);
    send(TRIG_L2A, 24'h778);
    settle();
    check_viols("duplicates and orphans",
                '{
                    v(VIOL_DUPLICATE, 30),
                    v(VIOL_DUPLICATE, 30),
                    v(VIOL_DUPLICATE, 30),
                    v(VIOL_DUPLICATE, 30),
                    v(VIOL_ORPHAN, 24'h777),
                    v(VIOL_ORPHAN, 24'h778)
                });

    send_t(TRIG_L0, 31, t31);
    send_at(TRIG_L2A, 31, t31, 5);
    send_at(TRIG_L1R, 31, t31, 6);
    send_at(TRIG_L2A, 31, t31, 7);
    send_t(TRIG_L0, 32, t32);
    wait_age(t32, int'(ctl.l1_timeout) + 1);
    send(TRIG_L2A, 32);
    drain(4000);
    check_viols(
        "L2 accept never L1-accepted",
        '{v(VIOL_L2_NOT_L1A, 31), v(VIOL_ORPHAN, 31), v(VIOL_L1_TIMEOUT, 32), v(VIOL_ORPHAN, 32)});
    check_cmds("duplicates and orphans", '{c(0, 30)});
  endtask

  // ONE LOST DECISION COSTS ONE EVENT
  task automatic test_lost_decision();
    longint start;
    longint time41;
    longint at;

    start = bunches + 2;
    for (int k = 0; k < 8; k++) begin
      evt_cnt_t evt;
      evt = evt_cnt_t'(40 + k);
      plan_at(start + 12 * k, make_msg(TRIG_L0, evt));
      if (evt != 41) plan_at(start + 12 * k + 25, make_msg(TRIG_L1A, evt));
      // the trigger still sends the L2 of 41, an orphan by then
      if (evt != 44) plan_at(start + 12 * k + 60, make_msg(TRIG_L2A, evt));
    end
    time41 = start + 12;
    run_plan(cycle + 20000);
    drain(4000);
    at = (viol_bunch.size() > 0) ? viol_bunch[0] : 0;
    check_viols("lost L1A and lost L2A",
                '{v(VIOL_L1_TIMEOUT, 41), v(VIOL_ORPHAN, 41), v(VIOL_L2_TIMEOUT, 44)});
    check_cmds("lost L1A and lost L2A",
               '{c(0, 40), c(0, 42), c(0, 43), c(1, 44), c(0, 45), c(0, 46), c(0, 47)});

    // the L1A of 42 timed out 41 at once, well before its own deadline
    if (at - time41 >= longint'(ctl.l1_timeout)) begin
      fail($sformatf("L1 timeout of 41 reported %0d bunches after its L0", at - time41));
    end
  endtask

  // COUNTER WRAPS
  task automatic test_wrap();
    bunch_time_t when;
    bunch_time_t t2;
    bunch_time_t t3;
    evt_cnt_t    evts [4];
    bc_cnt_t     bcs  [4];

    evts = '{24'hFFFFFE, 24'hFFFFFF, 24'h000000, 24'h000001};
    bcs  = '{12'(OrbitLen - 2), 12'(OrbitLen - 1), 12'd0, 12'd1};
    for (int k = 0; k < 4; k++) begin
      send_bc(TRIG_L0, evts[k], bcs[k], (k < 2) ? 32'hFFFF_FFFF : 32'h0, when);
      wait_strobes(1);
    end
    wait_strobes(8);
    for (int k = 0; k < 4; k++)
      send_bc(TRIG_L1A, evts[k], bcs[k], (k < 2) ? 32'hFFFF_FFFF : 32'h0, when);
    wait_strobes(20);
    for (int k = 0; k < 4; k++)
      send_bc(TRIG_L2A, evts[k], bcs[k], (k < 2) ? 32'hFFFF_FFFF : 32'h0, when);
    drain_and_check("event counter wrap",
                    '{c(0, evts[0]), c(0, evts[1]), c(0, evts[2]), c(0, evts[3])});

    // bunch time base wrap
    while (tb_now != 16'hFFF0) idle(1);
    send_t(TRIG_L0, 2, t2);
    wait_strobes(4);
    send_t(TRIG_L0, 3, t3);
    send_at(TRIG_L1A, 2, t2, 20);
    send_at(TRIG_L2A, 2, t2, 60);
    drain(4000);
    check_viols("time base wrap", '{v(VIOL_L1_TIMEOUT, 3)});
    check_cmds("time base wrap", '{c(0, 2)});
  endtask

  // SLOT THRESHOLD
  task automatic test_busy_slot();
    bunch_time_t t0;

    ctl.l1_timeout = 1000;
    ctl.l1_win_max = 900;
    wr_ready_pct   = 100;
    idle(2);
    expect_busy("before", 0, BUSY_SLOT);
    // busy rises in the second cycle after the L0 that leaves the reserve
    for (int k = 0; k < 9; k++) begin
      wait_strobes(1);
      expect_busy($sformatf("before L0 %0d", k), k >= 7, BUSY_SLOT);
      send_t(TRIG_L0, evt_cnt_t'(200 + k), t0);
      expect_busy($sformatf("one cycle after L0 %0d", k), k >= 7, BUSY_SLOT);
      idle(1);
      expect_busy($sformatf("two cycles after L0 %0d", k), k >= 6, BUSY_SLOT);
    end
    if (free_slots != 0) fail("the reserve slot was not used");
    settle();
    check_viols("slot threshold", '{v(VIOL_L0_NO_RES, 208)});

    for (int k = 0; k < 8; k++) send(TRIG_L1R, evt_cnt_t'(200 + k));
    settle();
    expect_busy("after the rejects", 0, BUSY_SLOT);
    drain_and_check("rejects", '{});
  endtask

  // PAGE THRESHOLD
  task automatic run_page_threshold(input int free_pages, input int busy_after, input int taken);
    bunch_time_t t0;

    free_init = free_pages;
    ctl.l1_timeout = 1000;
    ctl.l1_win_max = 900;
    reset_block();
    fill();
    wr_ready_pct = 100;
    idle(2);
    expect_busy("before", 0, BUSY_PAGE);
    for (int k = 0; k < 5; k++) begin
      wait_strobes(1);
      send_t(TRIG_L0, evt_cnt_t'(300 + k), t0);
      expect_busy($sformatf("one cycle after L0 %0d with %0d pages", k, free_pages), k > busy_after,
                  BUSY_PAGE);
      idle(1);
      expect_busy($sformatf("two cycles after L0 %0d with %0d pages", k, free_pages),
                  k >= busy_after, BUSY_PAGE);
    end
    settle();
    begin
      viol_exp_t refused [$];
      cmd_exp_t  readouts[$];
      for (int k = taken; k < 5; k++) refused.push_back(v(VIOL_L0_NO_RES, evt_cnt_t'(300 + k)));
      for (int k = 0; k < taken; k++) readouts.push_back(c(0, evt_cnt_t'(300 + k)));
      check_viols("page threshold", refused);
      if (avail_pages != (PageCountWidth + 1)'(free_pages - taken * 24)) fail("available pages");

      for (int k = 0; k < taken; k++) send(TRIG_L1A, evt_cnt_t'(300 + k));
      wait_strobes(12);
      for (int k = 0; k < taken; k++) send(TRIG_L2A, evt_cnt_t'(300 + k));
      drain(8000);
      check_viols("page threshold readout", '{});
      check_cmds("page threshold readout", readouts);
    end
  endtask

  task automatic test_busy_page();
    run_page_threshold(100, 2, 4);
    // available pages reach claim plus reserve exactly: not yet busy
    run_page_threshold(96, 2, 4);
    run_page_threshold(97, 2, 4);
    run_page_threshold(95, 1, 3);
  endtask

  // TRIGGER REACTION TIME
  task automatic test_reaction();
    bunch_time_t rise;
    bunch_time_t t0;

    ctl.reaction_time = 6;
    ctl.l1_timeout = 3000;
    ctl.l1_win_max = 2000;
    wr_ready_pct = 100;
    if (busy) fail("busy before it was forced");
    ctl.force_busy = 1'b1;
    idle(1);
    // forced in the previous cycle, so busy rose in this one
    if (!busy) fail("forced busy did not rise");
    rise = tb_now;
    wait_age(rise, 6);
    send_t(TRIG_L0, 400, t0);
    wait_age(rise, 7);
    send_t(TRIG_L0, 401, t0);
    settle();
    check_viols("reaction time", '{v(VIOL_L0_BUSY, 401)});

    ctl.halt_mask[VIOL_L0_BUSY] = 1'b1;
    send_t(TRIG_L0, 402, t0);
    if (halted) fail("halted before the L0 was acted on");
    idle(1);
    if (!halted || !busy_causes[BUSY_HALT]) fail("L0 while busy did not halt");
    settle();
    check_viols("halting L0 while busy", '{v(VIOL_L0_BUSY, 402)});
    ctl.force_busy = 1'b0;
    halt_clear = 1'b1;
    idle(1);
    halt_clear = 1'b0;
    if (halted) fail("halt not cleared");
    idle(1);
    if (busy) fail("busy after the halt clear");

    // a slot-threshold episode: the L0s inside the reaction time neither report nor halt
    for (int k = 0; k < 5; k++) begin
      wait_strobes(1);
      send(TRIG_L0, evt_cnt_t'(403 + k));
    end
    idle(1);
    if (free_slots != 0 || halted) fail("absorbed L0 halted the run");
    settle();
    check_viols("absorbed by the reserve", '{});
    for (int k = 0; k < 8; k++) send(TRIG_L1R, evt_cnt_t'(400 + k));
    drain(4000);
    check_viols("reaction cleanup", '{});
  endtask

  // HALT AND CLEAR
  task automatic test_halt();
    bunch_time_t t0;

    ctl.halt_mask[VIOL_ORPHAN] = 1'b1;
    halt_clear = 1'b1;
    idle(1);
    halt_clear = 1'b0;
    if (halted) fail("halted without a violation");

    send(TRIG_L1A, 24'h500);
    idle(1);
    if (!halted || !busy || !busy_causes[BUSY_HALT]) fail("orphan did not halt");

    // messages are processed during a halt
    send_t(TRIG_L0, 24'h501, t0);
    send_at(TRIG_L1A, 24'h501, t0, 8);
    send_at(TRIG_L2A, 24'h501, t0, 20);
    drain(4000);
    if (!halted) fail("halt ended by itself");
    check_cmds("readout during a halt", '{c(0, 24'h501)});

    halt_clear = 1'b1;
    idle(1);
    halt_clear = 1'b0;
    if (halted || busy_causes[BUSY_HALT]) fail("halt clear ignored");
    idle(1);
    if (busy) fail("busy after the halt clear");

    // a halting entry in the cycle of the clear keeps the halt; the entry is made in
    // the cycle after the message is presented
    send(TRIG_L2A, 24'h502);
    halt_clear = 1'b1;
    idle(1);
    halt_clear = 1'b0;
    if (!halted) fail("clear in the cycle of a halting entry ended the halt");
    halt_clear = 1'b1;
    idle(1);
    halt_clear = 1'b0;
    if (halted) fail("second clear ignored");
    settle();
    check_viols("halt", '{v(VIOL_ORPHAN, 24'h500), v(VIOL_ORPHAN, 24'h502)});
  endtask

  // SAME-CYCLE CLAIM RETURNS
  // Twelve closes return a whole claim in the cycle of an L0 that only fits with it.
  task automatic test_same_cycle();
    bunch_time_t t0;
    bunch_time_t t802;

    free_init = 60;
    ctl.page_reserve = 0;
    ctl.reaction_time = 200;
    reset_block();
    fill();
    wr_ready_pct = 100;
    close_delay_max = 0;
    pages_unused = 1;
    close_hold = 1;
    send_t(TRIG_L0, 800, t0);
    send(TRIG_L0, 801);
    send_at(TRIG_L1A, 800, t0, 6);
    idle(20);
    for (int l = 0; l < NumLinks; l++) begin
      if (close_q[l].size() != 1) fail("links did not advance over 800");
    end
    if (avail_pages != 12) fail("available pages before the closes");
    close_hold = 0;
    idle(1);
    if (sec_done_valid != '1) fail("closes not in one cycle");
    send_t(TRIG_L0, 802, t802);
    if (!trig_wr_valid || trig_wr.rec.evt != 802)
      fail("L0 not taken with the returns of its cycle");
    idle(1);
    if (avail_pages != 12) fail("available pages after the closes and the L0");
    send(TRIG_L1R, 801);
    send_at(TRIG_L1R, 802, t802, 6);
    send(TRIG_L2R, 800);
    drain_and_check("same-cycle returns", '{c(1, 800)});
  endtask

  // Drains the block and clears the halt and the logs between rounds of traffic.
  task automatic end_round();
    drain(20000);
    halt_clear = 1'b1;
    idle(1);
    halt_clear = 1'b0;
    viol_log.delete();
    cmd_log.delete();
  endtask

  // RANDOM TRAFFIC
  // Fixed trigger latencies keep decisions in L0 order; the faults break it now and then.
  task automatic plan_random(input int events, input int first_evt);
    longint   due;
    evt_cnt_t evt;
    int       spacing;
    int       base1;
    int       base2;
    due = bunches + 2;
    evt = evt_cnt_t'(first_evt);
    base1 = pick(6, 26);
    base2 = base1 + pick(20, 120);
    // about six events in flight, or an overload now and then
    spacing = chance(30) ? 4 : base2 / 3;
    for (int n = 0; n < events; n++) begin
      trig_msg_t msg;
      int lat1;
      int lat2;
      int roll;
      due += longint'(pick(0, spacing)) + 1;
      roll = pick(0, 99);
      msg  = make_msg(TRIG_L0, evt);
      if (roll < 2) msg.cluster = 0;
      else if (roll < 4) msg.evt = evt + 1;
      else if (roll < 5) msg.kind = 3'd6;
      plan_at(due, msg);

      lat1 = base1 + pick(0, 1);
      roll = pick(0, 99);
      if (roll < 3) lat1 = int'(ctl.l1_timeout) + pick(0, 4);
      else if (roll < 5) lat1 = pick(0, 3);
      else if (roll < 7) lat1 = pick(4, 30);
      msg = make_msg(chance(80) ? TRIG_L1A : TRIG_L1R, evt);
      if (roll >= 7 && roll < 10) begin
        // lost
      end else begin
        if (roll >= 10 && roll < 12) msg.bc = msg.bc ^ 12'h1;
        plan_at(due + longint'(lat1), msg);
        if (roll >= 12 && roll < 15) plan_at(due + longint'(lat1) + longint'(pick(0, 20)) + 1, msg);
      end

      lat2 = base2 + pick(0, 1);
      roll = pick(0, 99);
      if (roll < 2) lat2 = int'(ctl.l2_timeout) + pick(0, 4);
      else if (roll < 4) lat2 = lat1 + pick(8, 128);
      msg = make_msg(chance(75) ? TRIG_L2A : TRIG_L2R, evt);
      if (roll >= 4 && roll < 7) begin
        // lost
      end else begin
        if (roll >= 7 && roll < 9) msg.orbit = msg.orbit + 1;
        plan_at(due + longint'(lat2), msg);
        if (roll >= 9 && roll < 12) plan_at(due + longint'(lat2) + longint'(pick(0, 30)), msg);
      end
      if (chance(3)) begin
        plan_at(due + longint'(pick(0, 50)), make_msg(TRIG_L1A, evt_cnt_t'(32'hC00000 + n)));
      end
      if (chance(2)) plan_at(due + longint'(pick(0, 50)), make_msg(3'd7, evt));
      evt = evt + 1'b1;
    end
  endtask

  task automatic randomize_knobs();
    adv_delay_max = pick(0, 12);
    slow_link = chance(50) ? pick(0, NumLinks - 1) : -1;
    slow_delay_max = 2 * int'(ctl.link_timeout) + 100;
    close_delay_max = pick(0, 12);
    pop_pct = pick(30, 100);
    push_pct = pick(30, 100);
    wr_ready_pct = pick(20, 100);
    cmd_ready_pct = pick(20, 100);
    bld_delay_max = pick(0, 40);
  endtask

  // Random config of locked registers, only while idle after reset.
  task automatic randomize_config();
    for (int l = 0; l < MaxLinks; l++) ctl.cap[l] = sec_len_t'(pick(1, 512));
    ctl.reaction_time = bunch_time_t'(pick(0, 10));
    ctl.slot_reserve = (SlotWidth + 1)'(pick(0, 2));
    ctl.page_reserve = page_count_t'(pick(0, 60));
    ctl.link_timeout = bunch_time_t'(pick(20, 120));
    free_init = pick(120, 488);
  endtask

  task automatic random_side_inputs(input longint stop_cycle);
    while (cycle < stop_cycle && plan.size() > 0) begin
      idle(pick(1, 201));
      if (chance(20)) begin
        recovery_active = 1'b1;
        idle(pick(1, 31));
        recovery_active = 1'b0;
      end
      if (chance(10)) begin
        ctl.force_busy = 1'b1;
        idle(pick(1, 31));
        ctl.force_busy = 1'b0;
      end
      if (chance(20)) ctl.link_en = link_mask_t'($urandom);
      if (chance(10)) begin
        halt_clear = 1'b1;
        idle(1);
        halt_clear = 1'b0;
      end
    end
  endtask

  task automatic test_random();
    cover_min[CoverAcceptNew]  = 1;
    cover_min[CoverAcceptLeft] = 1;
    randomize_config();
    ctl.halt_mask = 16'h0;
    ctl.halt_mask[VIOL_MISMATCH] = chance(50);
    reset_block();
    fill();
    for (int round = 0; round < 6; round++) begin
      randomize_knobs();
      plan_random(300, round * 400);
      fork
        run_plan(cycle + 200000);
        random_side_inputs(cycle + 200000);
      join
      if (plan.size() != 0) fail("plan not finished");
      ctl.link_en = '1;
      end_round();
    end
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset();
    bunch_time_t t0;
    for (int round = 0; round < 4; round++) begin
      randomize_knobs();
      plan_random(200, round * 300);
      run_plan(cycle + longint'(pick(0, 2000)) + 200);
      plan.delete();
      reset_block();
      // the descriptor store is ready once out of reset
      wr_ready_pct = 100;
      // first cycle after reset: ignored while the free list fills
      send(TRIG_L0, 24'h600);
      if (log_valid) fail("message taken in the first cycle after reset");
      if (trig_wr_valid) fail("L0 taken in the first cycle after reset");
      idle(FillCycles - 1);
      fill_done = 1'b1;
      send_t(TRIG_L0, 24'h601, t0);
      if (!trig_wr_valid) fail("first L0 after the fill not taken");
      idle(1);
      send_at(TRIG_L1A, 24'h601, t0, 8);
      send_at(TRIG_L2A, 24'h601, t0, 20);
      drain(8000);
      // busy was forced through the fill for longer than the reaction time
      check_viols("after reset", '{v(VIOL_L0_BUSY, 24'h601)});
      check_cmds("after reset", '{c(0, 24'h601)});
    end
  endtask

  // RUN IDLE
  task automatic test_run_idle();
    bunch_time_t t0;

    if (!run_idle) fail("not idle after reset");
    send_t(TRIG_L0, 700, t0);
    idle(1);
    if (run_idle) fail("idle with an event waiting for L1");
    send_at(TRIG_L1R, 700, t0, 5);
    if (run_idle) fail("idle before the L1 reject was acted on");
    idle(1);
    if (run_idle) fail("idle before the claim of the L1 reject was returned");
    idle(1);
    if (!run_idle) fail("not idle after the L1 reject returned the claim");

    send_t(TRIG_L0, 701, t0);
    send_at(TRIG_L1A, 701, t0, 5);
    ctl.run_en = 1'b0;
    send(TRIG_L2A, 701);
    settle();
    check_viols("message while stopped", '{});
    if (run_idle) fail("idle with an event in flight");
    ctl.run_en = 1'b1;
    wait_age(t0, int'(ctl.l2_timeout) + 1);
    drain(4000);
    check_viols("timeout while stopped", '{v(VIOL_L2_TIMEOUT, 701)});
    check_cmds("timeout while stopped", '{c(1, 701)});
    if (!run_idle) fail("not idle after drain");
  endtask

  // REACTION TIME AND BUSY FALLING, ONE CYCLE EITHER SIDE
  // Every L0 is judged against busy and its age in the cycle it is presented. The
  // age is counted here from the tb's own bunch count, from the cycle in which busy
  // rises, which is the cycle after the one in which it was forced.
  task automatic test_reaction_edge();
    localparam int Reaction = 3;
    longint rise;
    int     pulses;

    ctl.reaction_time = Reaction;
    ctl.l1_timeout = 3000;
    ctl.l1_win_max = 2000;
    idle(2);
    if (busy) fail("busy before it was forced");
    ctl.force_busy = 1'b1;
    idle(1);
    rise = bunches;
    if (!busy) fail("forced busy did not rise");
    pulses = l0_busy_count;

    // the last cycle with age REACTION_TIME and the first one past it
    while (bunches - rise < Reaction) idle(1);
    idle(1);
    if (bunches - rise != Reaction) fail("not in the last cycle of the reaction time");
    send(TRIG_L0, 24'h900);
    if (bunches - rise != Reaction + 1) fail("not in the first cycle past the reaction time");
    send(TRIG_L0, 24'h901);
    settle();
    check_viols("reaction time boundary", '{v(VIOL_L0_BUSY, 24'h901)});
    if (l0_busy_count - pulses != 2) fail("L0s while busy not counted");

    // busy falls in the cycle after the force is cleared
    ctl.force_busy = 1'b0;
    send(TRIG_L0, 24'h902);
    if (busy) fail("busy still high two cycles after the force was cleared");
    send(TRIG_L0, 24'h903);
    settle();
    check_viols("busy falling", '{v(VIOL_L0_BUSY, 24'h902)});
    if (l0_busy_count - pulses != 3) fail("L0 after busy fell counted as while busy");

    for (int k = 0; k < 4; k++) send(TRIG_L1R, evt_cnt_t'(24'h900 + k));
    drain(4000);
    check_viols("reaction cleanup", '{});
  endtask

  // LOG ENTRIES
  // A message presented in cycle n makes its entry in cycle n+1. Timeouts wait for
  // cycles without a message entry, and their slots are not free until then.
  task automatic test_log_timing();
    bunch_time_t t0;
    int          first;
    int          stream;
    longint      stream_start;
    longint      last_sent;
    evt_cnt_t    timed_out    [$];

    ctl.l1_timeout = 20;
    ctl.l1_win_max = 15;
    send_t(TRIG_L0, 24'h950, t0);
    send(TRIG_L0, 24'h951);
    settle();
    first = log_seen.size();

    // a message in every cycle from before the timeouts to well after them
    wait_age(t0, 15);
    stream = 0;
    stream_start = cycle;
    while (bunch_time_t'(tb_now - t0) < 30) begin
      send(TRIG_L1A, evt_cnt_t'(24'hA00000 + stream));
      stream++;
    end
    last_sent = sent_cycle;
    if (free_slots != NumSlots - 2) fail("slot of a waiting timeout counted as free");
    settle();
    if (free_slots != NumSlots) fail("slots not free after the timeout entries");

    if (log_seen.size() - first != stream + 2) begin
      fail($sformatf("%0d entries, expected %0d", log_seen.size() - first, stream + 2));
    end
    for (int k = 0; k < stream; k++) begin
      trig_log_t entry;
      entry = log_seen[first+k];
      if (log_cycle[first+k] != stream_start + k + 1) fail("message entry not in the next cycle");
      if (entry.code != VIOL_ORPHAN || entry.kind != TRIG_L1A ||
          entry.evt != evt_cnt_t'(24'hA00000 + k))
        fail($sformatf("message entry %0d wrong", k));
    end
    for (int k = 0; k < 2; k++) begin
      trig_log_t entry;
      entry = log_seen[first+stream+k];
      if (log_cycle[first+stream+k] != last_sent + 2 + k) begin
        fail($sformatf(
             "timeout entry %0d in cycle %0d, expected %0d",
             k,
             log_cycle[first+stream+k],
             last_sent + 2 + k
             ));
      end
      if (entry.code != VIOL_L1_TIMEOUT || entry.kind != TRIG_L0) fail("timeout entry wrong");
      if (entry.bc != bc_of(entry.evt)) fail("timeout entry bunch counter");
      timed_out.push_back(entry.evt);
    end
    timed_out.sort();
    if (timed_out[0] != 24'h950 || timed_out[1] != 24'h951) fail("timeout entries of other events");
    if (log_seen[first+stream+1].stamp - log_seen[first].stamp != LogStampWidth'(stream + 1))
      fail("stamps do not count the cycles between entries");
    viol_log.delete();
    drain(4000);
  endtask

  // TIMEOUT ENTRIES IN ROTATION
  // Eight L0s fill slots 0 to 7, and every timeout waits behind a stream of orphan
  // L1As. Then each of four rounds gives three cycles without a message entry and a
  // burst of three L0s into the slots just entered, which time out again behind the
  // orphans. The order below follows the rotation of the specification (Log
  // entries): slot 7 is entered after the seven other slots, the most that the bound
  // allows. Lowest slot first would enter slots 0 to 2 in every round and hold the
  // other five back until the bursts stop.
  localparam int RotationRounds = 4;
  localparam int RotationBurst = 3;
  localparam int RotationEvents = NumSlots + RotationRounds * RotationBurst;

  // burst of an event, by its offset from the first event
  function automatic int rotation_burst_of(int offset);
    return offset < NumSlots ? 0 : 1 + (offset - NumSlots) / RotationBurst;
  endfunction

  task automatic rotation_spacer(input int messages, inout int orphans);
    repeat (messages) begin
      send(TRIG_L1A, evt_cnt_t'(24'hA00000 + orphans));
      orphans++;
    end
  endtask

  task automatic rotation_run(input string step, input int timeout, input evt_cnt_t base);
    int order[$];
    bit high_l2;  // the event of slot 7 is L1-accepted and reaches its L2 timeout
    int spacer;
    int orphans;
    int first;
    int round_start;
    evt_cnt_t evt;
    trig_log_t entries[$];

    // events as offsets from base, entered in slots 0 to 7, 0 to 7 and 0 to 3
    order = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 15, 16, 14, 17, 18, 19};
    high_l2 = timeout > 0;
    ctl.l1_timeout = bunch_time_t'(timeout);
    ctl.l2_timeout = high_l2 ? bunch_time_t'(timeout + 2) : '0;
    ctl.l1_win_min = '0;
    ctl.l1_win_max = high_l2 ? bunch_time_t'(timeout - 1) : '0;
    ctl.l2_win_min = '0;
    ctl.l2_win_max = high_l2 ? bunch_time_t'(timeout + 1) : '0;
    ctl.reaction_time = 1000;
    pages_unused = 1;
    reset_block();
    fill();
    first   = log_seen.size();
    // every event of a burst times out before the spacer behind it ends
    spacer  = 2 * int'(ctl.l2_timeout) + 4;
    orphans = 0;

    for (int k = 0; k < NumSlots; k++) send(TRIG_L0, base + evt_cnt_t'(k));
    if (high_l2) begin
      // times out the seven older events at once
      send(TRIG_L1A, base + evt_cnt_t'(NumSlots - 1));
      rotation_spacer(spacer - 1, orphans);
    end else begin
      rotation_spacer(spacer, orphans);
    end
    if (desc_rec[NumSlots-1].evt != base + evt_cnt_t'(NumSlots - 1)) begin
      fail($sformatf("%s: event %0h not in slot %0d", step, base + NumSlots - 1, NumSlots - 1));
    end

    evt = base + evt_cnt_t'(NumSlots);
    for (int round = 0; round < RotationRounds; round++) begin
      // one free cycle for every slot the burst refills
      idle(RotationBurst);
      for (int k = 0; k < RotationBurst; k++) begin
        send(TRIG_L0, evt);
        evt++;
      end
      rotation_spacer(spacer, orphans);
    end
    drain(4000);

    // every other entry is an L0, the L1A of slot 7 or an orphan
    for (int i = first; i < log_seen.size(); i++) begin
      if (log_seen[i].code == VIOL_L1_TIMEOUT || log_seen[i].code == VIOL_L2_TIMEOUT) begin
        entries.push_back(log_seen[i]);
      end else if (!(log_seen[i].code == VIOL_NONE ||
                     (log_seen[i].code == VIOL_ORPHAN && log_seen[i].kind == TRIG_L1A &&
                      log_seen[i].evt >= 24'hA00000))) begin
        fail($sformatf("%s: entry %0d/%0h", step, log_seen[i].code, log_seen[i].evt));
      end
    end
    if (entries.size() != RotationEvents) begin
      fail($sformatf("%s: %0d timeout entries, expected %0d", step, entries.size(), RotationEvents
           ));
    end

    for (int i = 0; i < RotationEvents; i++) begin
      logic [3:0] code;
      code = (high_l2 && order[i] == NumSlots - 1) ? VIOL_L2_TIMEOUT : VIOL_L1_TIMEOUT;
      if (entries[i].evt != base + evt_cnt_t'(order[i]) || entries[i].code != code) begin
        fail($sformatf(
             "%s: timeout entry %0d is %0d/%0h, expected %0d/%0h",
             step,
             i,
             entries[i].code,
             entries[i].evt,
             code,
             base + order[i]
             ));
      end
    end

    // Each round's entries start at position RotationBurst times the round, so an event
    // of burst b waits from position RotationBurst * b and is passed over by the
    // entries in front of its own. Slot 7 of the first burst is passed over by seven.
    for (int i = 0; i < RotationEvents; i++) begin
      int offset;
      offset = int'(entries[i].evt - base);
      round_start = RotationBurst * rotation_burst_of(offset);
      if (i - round_start > NumSlots - 1) begin
        fail($sformatf(
             "%s: event %0h passed over by %0d timeout entries",
             step,
             entries[i].evt,
             i - round_start
             ));
      end
    end
    viol_log.delete();
    viol_bunch.delete();
  endtask

  task automatic test_timeout_rotation();
    rotation_run("timeout 4", 4, 24'h600);
    rotation_run("timeout 0", 0, 24'h700);
  endtask

  // PREVIOUS L0 OF THE SEQUENCE CHECK
  // A refused L0 is the previous L0; one dropped for its cluster is not.
  task automatic test_seq_prev();
    trig_msg_t   msg;
    bunch_time_t when;

    ctl.l1_win_min = 0;
    ctl.l1_win_max = 2000;
    ctl.l1_timeout = 3000;
    // the slots stay short, and no L0 here is to be late
    ctl.reaction_time = 1000;
    for (int k = 0; k < 8; k++) send(TRIG_L0, evt_cnt_t'(24'h300 + k));
    send(TRIG_L0, 24'h308);
    send(TRIG_L1R, 24'h300);
    idle(2);
    send(TRIG_L0, 24'h309);
    msg = make_msg(TRIG_L0, 24'h30A);
    msg.cluster = 0;
    send_msg(msg, when);
    send_msg(make_msg(3'd5, 24'h30B), when);
    send(TRIG_L1R, 24'h301);
    idle(2);
    send(TRIG_L0, 24'h30A);
    send(TRIG_L1R, 24'h302);
    idle(2);
    send(TRIG_L0, 24'h30C);
    settle();
    check_viols("previous L0",
                '{
                    v(VIOL_L0_NO_RES, 24'h308),
                    v(VIOL_CLUSTER, 24'h30A),
                    v(VIOL_BAD_TYPE, 24'h30B),
                    v(VIOL_EVT_SEQUENCE, 24'h30C)
                });
    for (int k = 3; k < 8; k++) send(TRIG_L1R, evt_cnt_t'(24'h300 + k));
    send(TRIG_L1R, 24'h309);
    send(TRIG_L1R, 24'h30A);
    send(TRIG_L1R, 24'h30C);
    drain(4000);
    check_viols("previous L0 cleanup", '{});
  endtask

  // DEAD LINK
  // One link sends nothing and closes each event only once it is overdue, which
  // after a burst of L1 accepts is one event a cycle. The other links keep their
  // pace, and every link's copies are checked against the model with the wait
  // bound in force.
  task automatic test_dead_link();
    int others_wait;
    ctl.link_timeout = 30;
    reset_block();
    fill();
    dead_link = 5;
    dead_closes = 0;
    cover_min[CoverLiveAhead] = 1;
    cover_min[CoverLiveLate] = 1;
    dead_in_row = 0;
    copy_wait_max = 0;
    for (int round = 0; round < 4; round++) begin
      randomize_knobs();
      slow_link = -1;
      plan_random(300, round * 400);
      run_plan(cycle + 200000);
      if (plan.size() != 0) fail("plan not finished");
      end_round();
    end
    if (dead_closes < 200) fail($sformatf("dead link closed %0d overdue events", dead_closes));
    if (dead_in_row < 20) fail($sformatf("dead link closed %0d events back to back", dead_in_row));
    $display("dead link: %0d overdue closes, %0d of them back to back, copy wait at most %0d",
             dead_closes, dead_in_row, copy_wait_max);
  endtask

  // LINK TIMEOUT 0
  // The first deadline cycle is the cycle in which the L1A is acted on, so every
  // event is past its deadline from the first cycle in which a link sees it.
  bit late_at_sight;  // check every event a link sees
  int sightings;

  always @(posedge clk) begin
    if (rst_n && models_on && late_at_sight) begin
      for (int l = 0; l < NumLinks; l++) begin
        if (view_valid(l)) begin
          sightings++;
          if (!link_exp[l].timed_out[view_slot(l)]) begin
            fail($sformatf("link %0d sees slot %0d before its deadline", l, view_slot(l)));
          end
        end
      end
    end
  end

  task automatic test_link_timeout_zero();
    ctl.link_timeout = 0;
    reset_block();
    fill();
    sightings = 0;
    late_at_sight = 1;
    for (int n = 0; n < 40; n++) begin
      longint due;
      due = bunches + 1;
      plan_at(due, make_msg(TRIG_L0, evt_cnt_t'(n)));
      plan_at(due + longint'(ctl.l1_win_min) + longint'(n % 3), make_msg(TRIG_L1A, evt_cnt_t'(n)));
      plan_at(due + longint'(ctl.l2_win_min) + 2, make_msg(TRIG_L2A, evt_cnt_t'(n)));
      run_plan(cycle + 2000);
      idle(pick(0, 20));
    end
    drain(4000);
    late_at_sight = 0;
    check_viols("link timeout 0", '{});
    if (sightings < 40) fail($sformatf("links saw events in only %0d cycles", sightings));
  endtask

  // COPY BUS UNDER LOAD
  // Every link closes a short section every five to eight cycles at random, so the
  // links spread over the queue and the fast ones wait at the tail, while the trigger
  // sends an L0, L1A and L2A for every event as fast as the slots allow. Every
  // modelled link's wait for a copy is checked against the bound of the design
  // notes, NumSlots cycles.
  // Dense trigger with no backpressure and the copy-bus counts cleared
  task automatic copy_bus_setup();
    ctl.link_timeout = 1000;
    ctl.l1_timeout   = 400;
    ctl.l2_timeout   = 800;
    ctl.l2_win_max   = 700;
    reset_block();
    fill();
    copy_wait_max = 0;
    copy_conflicts = 0;
    accept_copies_due = 0;
    accepts_while_waiting = 0;
    behind_accepts = 0;
    pages_unused = 1;
    close_delay_max = 0;
    pop_pct = 100;
    push_pct = 100;
    cmd_ready_pct = 100;
    bld_delay_max = 0;
  endtask

  task automatic test_copy_worst();
    copy_bus_setup();
    copy_conflicts_min = 20;
    cover_min[CoverResend] = 1;
    cover_min[CoverWaitLong] = 1;
    cover_min[CoverWaitResend] = 1;
    adv_period = 5;
    for (int round = 0; round < 3; round++) begin
      plan_dense(evt_cnt_t'(round * 1000));
      run_plan(cycle + 200000);
      if (plan.size() != 0) fail("plan not finished");
      end_round();
    end

    // Four links close in bursts up to the tail while the others keep up with the
    // trigger, so that an accept can come in the cycle in which the bus picks the
    // expected event of a bursting link.
    adv_period  = 2;
    burst_links = 4;
    plan_dense(evt_cnt_t'(3000));
    run_plan(cycle + 200000);
    if (plan.size() != 0) fail("plan not finished");
    burst_links = 0;
    end_round();
    $display(
        "copy bus: wait at most %0d, %0d accepts while a link waited, %0d conflicts, %0d accepted events from the bus, %0d accepts with a link one event behind, %0d cycles",
        copy_wait_max, accepts_while_waiting, copy_conflicts, accept_copies_due, behind_accepts,
        cycle);
    if (accepts_while_waiting < 200) fail("too few accepts met a waiting link");
    if (copy_wait_max < NumSlots / 2) fail("the bus was never busy for long");
    if (copy_conflicts < copy_conflicts_min || accept_copies_due < copy_conflicts_min) begin
      fail($sformatf(
           "%0d cycles in which a link could load from both buses, %0d accepted events from the bus",
           copy_conflicts,
           accept_copies_due
           ));
    end
  endtask

  // ACCEPT BEHIND A WAITING LINK
  // Six links close in joint bursts, each down to a depth of its own, while the others
  // keep up with the trigger, so that accepts come with links at the tail and one
  // event behind it. Then four miss links (see MISS LINK) time their closes so that
  // they load a copy from the copy bus in the first cycle of a new accepted event
  // that they need. After half of these the next accept follows at once, so the
  // accept bus no longer carries the missed event in the next cycle.
  task automatic test_copy_behind();
    copy_bus_setup();
    adv_period = 2;
    for (int round = 0; round < 3; round++) begin
      chase_links = 6;
      plan_dense(evt_cnt_t'(round * 1000));
      run_plan(cycle + 200000);
      if (plan.size() != 0) fail("plan not finished");
      chase_links = 0;
      end_round();
    end

    ctl.l1_win_min = 0;
    ctl.l1_win_max = 300;
    ctl.l2_win_min = 0;
    adv_period = -1;
    adv_delay_max = 3;
    miss_tries = 0;
    miss_from_accept = 0;
    miss_from_resend = 0;
    cover_min[CoverMissHeld] = 20;
    cover_min[CoverMissResend] = 20;
    for (int round = 0; round < 3; round++) begin
      miss_links = 4;
      run_on_demand(300, evt_cnt_t'(4000 + round * 1000), cycle + 200000);
      end_round();
    end
    $display(
        "accepts behind a link: %0d, wait at most %0d, %0d conflicts, %0d timed closes, %0d and %0d missed accepts, %0d of them loaded from the accept bus and %0d from the resend, %0d cycles",
        behind_accepts, copy_wait_max, copy_conflicts, miss_tries, cover_count[CoverMissHeld],
        cover_count[CoverMissResend], miss_from_accept, miss_from_resend, cycle);
  endtask

  // L0s as slots allow, and an L1A for the oldest waiting event whenever a link asks
  // for one. The L2A follows a few cycles after its L1A. The links stop timing their
  // closes after the last L0, and the waiting events get their L1As then.
  task automatic run_on_demand(input int events, input evt_cnt_t first, input longint stop_cycle);
    evt_cnt_t next;
    int       left;
    evt_cnt_t l2_evt[$];
    longint   l2_due[$];
    next = first;
    left = events;
    l1_pool.delete();
    while ((left > 0 || l1_pool.size() > 0 || l2_evt.size() > 0) && cycle < stop_cycle) begin
      if (left == 0) miss_links = 0;
      if ((accept_wanted || miss_links == 0) && l1_pool.size() > 0) begin
        evt_cnt_t evt;
        evt = l1_pool.pop_front();
        send(TRIG_L1A, evt);
        l2_evt.push_back(evt);
        l2_due.push_back(cycle + 6);
      end else if (l2_evt.size() > 0 && l2_due[0] <= cycle) begin
        send(TRIG_L2A, l2_evt.pop_front());
        void'(l2_due.pop_front());
      end else if (left > 0 && l1_pool.size() < 2 && int'(free_slots) > 2) begin
        send(TRIG_L0, next);
        if (trig_wr_valid && trig_wr.rec.evt == next) l1_pool.push_back(next);
        next++;
        left--;
      end else begin
        idle(1);
      end
    end
    if (cycle >= stop_cycle) fail("on-demand trigger not finished");
  endtask

  initial begin
    start("random", "ctrl_");
    cycle = 0;
    bunches = 0;
    l0_busy_count = 0;
    models_on = 1'b0;
    set_defaults();
    clear_models();
    for (int k = 0; k < NumCovers; k++) begin
      cover_count[k] = 0;
      cover_min[k]   = 0;
    end
    request_wait_max = 0;
    reset_block();
    fill();
    case (test)
      "viol_codes": test_viol_codes();
      "interleave": test_interleave();
      "timeout_race": test_timeout_race();
      "dup_orphan": test_dup_orphan();
      "lost_decision": test_lost_decision();
      "wrap": test_wrap();
      "busy_slot": test_busy_slot();
      "busy_page": test_busy_page();
      "reaction": test_reaction();
      "halt": test_halt();
      "reset": test_reset();
      "run_idle": test_run_idle();
      "same_cycle": test_same_cycle();
      "reaction_edge": test_reaction_edge();
      "log_timing": test_log_timing();
      "timeout_rotation": test_timeout_rotation();
      "seq_prev": test_seq_prev();
      "random": test_random();
      "dead_link": test_dead_link();
      "copy_worst": test_copy_worst();
      "copy_behind": test_copy_behind();
      "link_timeout_zero": test_link_timeout_zero();
      default: fail($sformatf("unknown test %s", test));
    endcase
    check_covers();
    finish_test();
  end

endmodule
