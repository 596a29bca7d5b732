// Cycle-level reference model of the control path, written from the specification.
module tb_ctrl_model #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    bc_strobe,
    input logic                                    trig_valid,
    input tev_pkg::trig_msg_t                      trig_msg,
    input tev_pkg::tev_ctl_t                       ctl,
    input logic                                    halt_clear,
    input logic                                    recovery_active,
    input logic                 [Cfg.NumLinks-1:0] link_adv,
    input logic                 [Cfg.NumLinks-1:0] sec_done_valid,
    input tev_pkg::sec_done_t                      sec_done       [Cfg.NumLinks],
    input logic                                    trig_wr_ready,
    input logic                                    fill_done,
    input tev_pkg::page_count_t                    free_count,
    input logic                                    page_pop,
    input logic                                    page_push,
    input logic                                    cmd_ready,
    input logic                                    ack_valid,
    input tev_pkg::bld_ack_t                       ack
);

  import tev_pkg::*;
  import tev_tb_report_pkg::*;

  localparam int NumSlots = Cfg.NumSlots;
  localparam int NumLinks = Cfg.NumLinks;
  localparam int CloseLineWords = 4;  // a claim covers the cap and the close line

  typedef enum int {
    FREE,
    WAIT_L1,
    ACQUIRE,
    STORED,
    READOUT,
    DISCARD
  } state_e;

  typedef struct {
    state_e       state;
    evt_cnt_t     evt;
    bc_cnt_t      bc;
    orbit_cnt_t   orbit;
    bunch_time_t  l0_time;
    bunch_time_t  l1a_time;
    link_mask_t   mask;
    link_mask_t   closed;
    bit           decided;
    bit           rejected;
    bit           link_late;
    bit           report_wait;
    bit           report_l2;
    trig_status_t status;
    int           claim;
    int           cycles;
  } slot_rec_t;

  // MODEL STATE
  slot_rec_t slot[NumSlots];
  int q1[$];  // waiting for L1, in L0 order
  int q2[$];  // waiting for L2, in L1A order
  int evq[$];  // event queue, L1A order, until the command
  int evq_first_seq;  // sequence number of evq[0]
  int link_seq[NumLinks];
  int outstanding;
  bit busy;
  busy_causes_t causes;
  int free_slots;
  int busy_age;
  bit halted;
  bit prev_valid;
  evt_cnt_t prev_evt;
  bunch_time_t now;
  logic [LogStampWidth-1:0] run_cycles;
  int report_start;  // first slot of the search for the next timeout entry
  tev_evt_t events;

  // PORT REGISTER
  // A message is acted on in the cycle after it is presented, with busy, its age,
  // the link mask and the claim of the cycle it was presented in.
  bit p_valid;
  trig_msg_t p_msg;
  bit p_busy;
  bit p_late;
  link_mask_t p_mask;
  int p_claim;
  bit p_strobe;  // the time base follows the strobe one cycle late
  int drop_claims;  // claims of events that ended at L1 in the previous cycle

  // LOG ENTRY AND TRIGGER RECORD OF THE CYCLE JUST MODELLED
  bit log_valid;
  trig_log_t log;
  trig_msg_t log_msg;
  bit trig_wr_valid;
  trig_wr_t trig_wr;

  // EXPECTED OUTPUTS DERIVED FROM THE STATE
  bit exp_cmd_valid;
  bld_cmd_t exp_cmd;
  bit exp_run_idle;
  // expected event of each link and the event after it, as the queue gives them
  typedef struct packed {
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
  } exp_view_t;

  exp_view_t exp_link[NumLinks];

  // last cycle's admission, for the testbench
  bit last_l0_taken;
  int last_l0_slot;
  int last_accept_seq;  // queue sequence number of last cycle's L1 accept, -1 none

  // last accepted event, kept from its accept to the next one
  bit accept_valid;
  int accept_slot;
  evt_cnt_t accept_evt;
  bc_cnt_t accept_bc;
  bit accept_left;  // its event has left the queue and its slot is free or taken again

  // queue sequence numbers of the tail and of the first event still acquiring
  // before its link deadline (the tail if none)
  int tail_seq;
  int live_seq;
  int live_late;  // events in front of it still acquiring, past their deadline

  function automatic int link_claim(int l);
    int cap;
    cap = int'(ctl.cap[l]);
    return (cap + CloseLineWords + WordsPerPage - 1) / WordsPerPage;
  endfunction

  function automatic int event_claim();
    int total;
    total = 0;
    for (int l = 0; l < NumLinks; l++) begin
      if (ctl.link_en[l]) total += link_claim(l);
    end
    return total;
  endfunction

  function automatic int usable_slots();
    int count;
    count = 0;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot[s].state == FREE && !slot[s].report_wait) count++;
    end
    return count;
  endfunction

  function automatic bunch_time_t age_of(int s);
    return bunch_time_t'(now - slot[s].l0_time);
  endfunction

  function automatic bit in_flight_l1(int s);
    return slot[s].state inside {ACQUIRE, STORED, READOUT, DISCARD};
  endfunction

  function automatic bit queue_has(ref int q[$], input int s);
    foreach (q[i]) if (q[i] == s) return 1;
    return 0;
  endfunction

  task automatic reset_model();
    for (int s = 0; s < NumSlots; s++) begin
      slot[s].state = FREE;
      slot[s].evt = '0;
      slot[s].bc = '0;
      slot[s].orbit = '0;
      slot[s].l0_time = '0;
      slot[s].l1a_time = '0;
      slot[s].mask = '0;
      slot[s].closed = '0;
      slot[s].decided = 0;
      slot[s].rejected = 0;
      slot[s].link_late = 0;
      slot[s].report_wait = 0;
      slot[s].report_l2 = 0;
      slot[s].status = '0;
      slot[s].claim = 0;
      slot[s].cycles = 0;
    end
    q1.delete();
    q2.delete();
    evq.delete();
    evq_first_seq = 0;
    for (int l = 0; l < NumLinks; l++) link_seq[l] = 0;
    trig_wr_valid = 0;
    trig_wr = '0;
    outstanding = 0;
    busy = 1;
    causes = '0;
    causes[BUSY_FORCED] = 1'b1;
    free_slots = NumSlots;
    busy_age = 0;
    halted = 0;
    prev_valid = 0;
    prev_evt = '0;
    now = '0;
    run_cycles = '0;
    report_start = 0;
    events = '0;
    p_valid = 0;
    p_msg = '0;
    p_busy = 1;
    p_late = 0;
    p_mask = '0;
    p_claim = 0;
    p_strobe = 0;
    drop_claims = 0;
    log_valid = 0;
    log = '0;
    log_msg = '0;
    last_l0_taken = 0;
    last_l0_slot = 0;
    last_accept_seq = -1;
    accept_valid = 0;
    accept_slot = 0;
    accept_evt = '0;
    accept_bc = '0;
    accept_left = 0;
    derive_outputs();
  endtask

  function automatic void derive_outputs();
    int count;
    exp_cmd_valid = 0;
    exp_cmd = '0;
    if (evq.size() > 0) begin
      int h;
      h = evq[0];
      exp_cmd_valid = slot[h].state == STORED && slot[h].decided;
      exp_cmd.op = slot[h].rejected ? BLD_DISCARD : BLD_READOUT;
      exp_cmd.slot = slot_t'(h);
      exp_cmd.link_mask = slot[h].mask;
      exp_cmd.status = slot[h].status;
    end
    exp_run_idle = outstanding == 0;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot[s].state != FREE) exp_run_idle = 0;
    end
    count = evq.size();
    tail_seq = evq_first_seq + count;
    live_seq = tail_seq;
    for (int i = count - 1; i >= 0; i--) begin
      if (slot[evq[i]].state == ACQUIRE && !slot[evq[i]].link_late) live_seq = evq_first_seq + i;
    end
    live_late = 0;
    for (int i = 0; i < live_seq - evq_first_seq; i++) begin
      if (slot[evq[i]].state == ACQUIRE) live_late++;
    end
    accept_left = accept_valid && slot[accept_slot].state inside {FREE, WAIT_L1};
    for (int l = 0; l < NumLinks; l++) begin
      int idx;
      idx = link_seq[l] - evq_first_seq;
      exp_link[l] = '0;
      if (idx < 0) begin
        fail($sformatf("model: link %0d behind the event queue head", l));
      end
      if (idx < count) begin
        int s;
        s = evq[idx];
        exp_link[l].valid = 1;
        exp_link[l].slot = slot_t'(s);
        exp_link[l].evt = slot[s].evt;
        exp_link[l].bc = slot[s].bc;
        exp_link[l].enabled = slot[s].mask[l];
        exp_link[l].timed_out = slot[s].link_late;
        exp_link[l].rejected = slot[s].rejected;
        if (idx + 1 < count) begin
          exp_link[l].next_valid = 1;
          exp_link[l].next_evt = slot[evq[idx+1]].evt;
          exp_link[l].next_bc = slot[evq[idx+1]].bc;
        end
      end
    end
  endfunction

  // ONE CYCLE
  task automatic step();
    bit taken;
    bit is_l0;
    bit is_l1;
    bit is_l2;
    bit reject;
    logic [3:0] code;
    int exp1[$];
    int exp2[$];
    int l1_drop[$];
    int l2_dec[$];
    int l2_rej[$];
    int timeouts[$];
    int l1a_slot;
    bit l1_win;
    int l2_win_slot;
    bit take;
    int take_slot;
    trig_wr_t record;
    int returns;
    int avail_before;
    int claim;
    bit send_timeout;
    int report_slot;
    trig_log_t report;
    trig_msg_t report_msg;
    bit c_busy;
    bit c_late;
    int free_now;
    int avail_now;
    bit halt_next;
    bit cmd_take;
    int head;
    bit acked_readout;
    int out_next;
    int free_next;
    busy_causes_t causes_next;
    tev_evt_t events_next;

    // busy and the counts at the start of the cycle
    c_busy = busy;
    c_late = busy && busy_age > int'(ctl.reaction_time);
    free_now = usable_slots();
    avail_now = int'(free_count) - outstanding;

    taken = p_valid;
    is_l0 = 0;
    is_l1 = 0;
    is_l2 = 0;
    reject = p_msg.kind == TRIG_L1R || p_msg.kind == TRIG_L2R;
    code = VIOL_NONE;
    l1a_slot = -1;
    l1_win = 0;
    l2_win_slot = -1;
    take = 0;
    take_slot = -1;
    claim = p_claim;

    // deadlines, counted from the L0
    foreach (q1[i]) if (age_of(q1[i]) >= ctl.l1_timeout) exp1.push_back(q1[i]);
    foreach (q2[i]) if (age_of(q2[i]) >= ctl.l2_timeout) exp2.push_back(q2[i]);
    foreach (exp1[i]) begin
      l1_drop.push_back(exp1[i]);
      timeouts.push_back(exp1[i]);
    end
    foreach (exp2[i]) begin
      l2_dec.push_back(exp2[i]);
      l2_rej.push_back(exp2[i]);
      timeouts.push_back(exp2[i]);
    end

    // message checks
    if (taken) begin
      if (p_msg.kind > 3'd4) begin
        code = VIOL_BAD_TYPE;
      end else if (p_msg.cluster == 0 || p_msg.cluster > 8) begin
        code = VIOL_CLUSTER;
      end else if (p_msg.kind == TRIG_L0) begin
        is_l0 = 1;
      end else if (p_msg.kind == TRIG_L1A || p_msg.kind == TRIG_L1R) begin
        is_l1 = 1;
      end else begin
        is_l2 = 1;
      end
    end

    if (is_l1 || is_l2) begin
      int live[$];
      int m;
      int pos;
      m   = -1;
      pos = -1;
      if (is_l1) begin
        foreach (q1[i]) if (!queue_has(exp1, q1[i])) live.push_back(q1[i]);
      end else begin
        foreach (q2[i]) if (!queue_has(exp2, q2[i])) live.push_back(q2[i]);
      end
      foreach (live[i]) begin
        if (m < 0 && slot[live[i]].evt == p_msg.evt) begin
          m   = live[i];
          pos = i;
        end
      end
      if (m >= 0) begin
        bunch_time_t age;
        bit outside;
        age = age_of(m);
        if (is_l1) outside = age < ctl.l1_win_min || age > ctl.l1_win_max;
        else outside = age < ctl.l2_win_min || age > ctl.l2_win_max;
        if (slot[m].bc != p_msg.bc || slot[m].orbit != p_msg.orbit) begin
          code = VIOL_MISMATCH;
        end else begin
          if (outside) code = is_l1 ? VIOL_L1_WINDOW : VIOL_L2_WINDOW;
          // every older live entry times out now
          for (int i = 0; i < pos; i++) begin
            timeouts.push_back(live[i]);
            if (is_l1) l1_drop.push_back(live[i]);
            else begin
              l2_dec.push_back(live[i]);
              l2_rej.push_back(live[i]);
            end
          end
          if (is_l1) begin
            if (reject) l1_drop.push_back(m);
            else begin
              l1a_slot = m;
              l1_win   = outside;
            end
          end else begin
            l2_dec.push_back(m);
            if (reject) l2_rej.push_back(m);
            if (outside) l2_win_slot = m;
          end
        end
      end else if (is_l1) begin
        code = VIOL_ORPHAN;
        for (int s = 0; s < NumSlots; s++) begin
          if (in_flight_l1(s) && slot[s].evt == p_msg.evt) code = VIOL_DUPLICATE;
        end
      end else begin
        bit not_l1a;
        bit dup;
        not_l1a = 0;
        dup = 0;
        foreach (q1[i]) begin
          if (!queue_has(exp1, q1[i]) && slot[q1[i]].evt == p_msg.evt) not_l1a = 1;
        end
        for (int s = 0; s < NumSlots; s++) begin
          if (((in_flight_l1(
                  s
              ) && slot[s].decided) || queue_has(
                  exp2, s
              )) && slot[s].evt == p_msg.evt)
            dup = 1;
        end
        code = not_l1a ? VIOL_L2_NOT_L1A : (dup ? VIOL_DUPLICATE : VIOL_ORPHAN);
      end
    end

    // claim returns of this cycle
    returns = 0;
    for (int l = 0; l < NumLinks; l++) begin
      if (sec_done_valid[l]) returns += int'(sec_done[l].claim_return);
    end
    // an event that ends at L1 returns its claim one cycle later
    returns += drop_claims;
    drop_claims = 0;
    foreach (l1_drop[i]) drop_claims += slot[l1_drop[i]].claim;

    // L0 admission: lowest usable slot and the pages, both as at the start of the
    // cycle, and a descriptor store ready for the record
    if (is_l0) begin
      bit seq_err;
      bit late;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (slot[s].state == FREE && !slot[s].report_wait) take_slot = s;
      end
      avail_before = avail_now;
      take = take_slot >= 0 && avail_before >= claim && trig_wr_ready;
      seq_err = prev_valid && p_msg.evt != prev_evt + 24'd1;
      late = p_late;
      if (!take) code = VIOL_L0_NO_RES;
      else if (late) code = VIOL_L0_BUSY;
      else if (seq_err) code = VIOL_EVT_SEQUENCE;
      if (take) begin
        trig_wr_t rec;
        rec = '0;
        rec.slot = slot_t'(take_slot);
        rec.rec.evt = p_msg.evt;
        rec.rec.bc = p_msg.bc;
        rec.rec.orbit = p_msg.orbit;
        rec.rec.classes = p_msg.classes;
        rec.rec.cluster = p_msg.cluster;
        last_l0_taken = 1;
        last_l0_slot = take_slot;
        record = rec;
        slot[take_slot].status = '0;
        slot[take_slot].status[TSTAT_EVT_SEQ] = seq_err;
        slot[take_slot].status[TSTAT_L0_BUSY] = late;
      end else begin
        last_l0_taken = 0;
      end
    end else begin
      last_l0_taken = 0;
    end

    // log entry: every message taken, else the first waiting timeout in rotation,
    // searched upwards from the slot after the last timeout entry
    send_timeout = 0;
    report_slot = -1;
    report = '0;
    report_msg = '0;
    report.stamp = run_cycles;
    if (taken) begin
      report.code = code;
      report.kind = p_msg.kind;
      report.evt  = p_msg.evt;
      report.bc   = p_msg.bc;
      report_msg  = p_msg;
    end else begin
      for (int k = 0; k < NumSlots && report_slot < 0; k++) begin
        int s;
        s = (report_start + k) % NumSlots;
        if (slot[s].report_wait) report_slot = s;
      end
      if (report_slot >= 0) begin
        send_timeout = 1;
        report.code = slot[report_slot].report_l2 ? VIOL_L2_TIMEOUT : VIOL_L1_TIMEOUT;
        report.kind = TRIG_L0;
        report.evt = slot[report_slot].evt;
        report.bc = slot[report_slot].bc;
        report_msg.evt = slot[report_slot].evt;
        report_msg.bc = slot[report_slot].bc;
      end
    end
    halt_next = ((taken || send_timeout) && report.code != VIOL_NONE &&
                 ctl.halt_mask[report.code]) || (halted && !halt_clear);

    // builder handshakes
    cmd_take = exp_cmd_valid && cmd_ready;
    head = (evq.size() > 0) ? evq[0] : -1;
    acked_readout = ack_valid && slot[ack.slot].state == READOUT;

    events_next = '0;
    events_next.l0_busy = is_l0 && p_busy;
    events_next.acq_done = cmd_take;
    events_next.acq_cycles = cmd_take ? 16'(slot[head].cycles) : 16'h0;
    events_next.rdo_done = acked_readout;
    events_next.rdo_cycles = acked_readout ? 16'(slot[ack.slot].cycles) : 16'h0;
    events_next.evt_read = acked_readout;
    events_next.evt_discarded = ack_valid && !acked_readout;

    // SLOT UPDATES
    // cycle counters and link deadlines use the state at the start of the cycle
    for (int s = 0; s < NumSlots; s++) begin
      if (slot[s].state inside {ACQUIRE, READOUT, DISCARD} && slot[s].cycles < 16'hFFFF) begin
        slot[s].cycles++;
      end
      if (slot[s].state == ACQUIRE && bunch_time_t'(now - slot[s].l1a_time) >= ctl.link_timeout) begin
        slot[s].link_late = 1;
      end
    end

    for (int l = 0; l < NumLinks; l++) begin
      if (sec_done_valid[l]) slot[sec_done[l].slot].closed[l] = 1'b1;
    end

    foreach (l1_drop[i]) slot[l1_drop[i]].state = FREE;
    if (l1a_slot >= 0) begin
      slot[l1a_slot].state = ACQUIRE;
      slot[l1a_slot].l1a_time = now;
      slot[l1a_slot].cycles = 0;
      slot[l1a_slot].link_late = ctl.link_timeout == 0;
      slot[l1a_slot].status[TSTAT_L1_WINDOW] = l1_win;
      evq.push_back(l1a_slot);
      accept_valid = 1;
      accept_slot = l1a_slot;
      accept_evt = slot[l1a_slot].evt;
      accept_bc = slot[l1a_slot].bc;
    end
    foreach (l2_dec[i]) begin
      slot[l2_dec[i]].decided  = 1;
      slot[l2_dec[i]].rejected = queue_has(l2_rej, l2_dec[i]);
    end
    if (l2_win_slot >= 0) slot[l2_win_slot].status[TSTAT_L2_WINDOW] = 1'b1;

    for (int s = 0; s < NumSlots; s++) begin
      if (slot[s].state == ACQUIRE && slot[s].closed[NumLinks-1:0] == '1) slot[s].state = STORED;
    end

    if (cmd_take) begin
      slot[head].state  = slot[head].rejected ? DISCARD : READOUT;
      slot[head].cycles = 1;
      void'(evq.pop_front());
      evq_first_seq++;
    end

    if (ack_valid) slot[ack.slot].state = FREE;
    last_accept_seq = l1a_slot >= 0 ? evq_first_seq + evq.size() - 1 : -1;

    if (take) begin
      slot[take_slot].state = WAIT_L1;
      slot[take_slot].evt = p_msg.evt;
      slot[take_slot].bc = p_msg.bc;
      slot[take_slot].orbit = p_msg.orbit;
      slot[take_slot].l0_time = now;
      slot[take_slot].mask = p_mask;
      slot[take_slot].closed = '0;
      slot[take_slot].decided = 0;
      slot[take_slot].rejected = 0;
      slot[take_slot].link_late = 0;
      slot[take_slot].claim = claim;
    end

    // timeout reports
    if (send_timeout) begin
      slot[report_slot].report_wait = 0;
      report_start = (report_slot + 1) % NumSlots;
    end
    foreach (timeouts[i]) begin
      if (slot[timeouts[i]].report_wait) begin
        fail($sformatf("model: second timeout report waiting for slot %0d", timeouts[i]));
      end
      slot[timeouts[i]].report_wait = 1;
      slot[timeouts[i]].report_l2 = queue_has(exp2, timeouts[i]) || queue_has(l2_dec, timeouts[i]);
    end

    // pending queues
    begin
      int keep[$];
      foreach (q1[i]) begin
        if (!queue_has(l1_drop, q1[i]) && q1[i] != l1a_slot) keep.push_back(q1[i]);
      end
      q1 = keep;
      keep.delete();
      foreach (q2[i]) if (!queue_has(l2_dec, q2[i])) keep.push_back(q2[i]);
      q2 = keep;
    end
    if (take) q1.push_back(take_slot);
    if (l1a_slot >= 0) q2.push_back(l1a_slot);

    for (int l = 0; l < NumLinks; l++) begin
      if (link_adv[l]) link_seq[l]++;
    end

    // COUNTS AND BUSY
    out_next = outstanding + (take ? claim : 0) - int'(page_pop) - returns;
    if (out_next < 0) begin
      fail("model: outstanding claim negative");
    end
    free_next = usable_slots();
    // busy from the counts at the start of the cycle less this cycle's L0
    causes_next = '0;
    causes_next[BUSY_SLOT] = free_now - int'(take) < 1 + int'(ctl.slot_reserve);
    causes_next[BUSY_PAGE] = avail_now - (take ? claim : 0) < claim + int'(ctl.page_reserve);
    causes_next[BUSY_HALT] = halt_next;
    causes_next[BUSY_FORCED] = ctl.force_busy || !ctl.run_en || !fill_done;
    causes_next[BUSY_RECOVERY] = recovery_active;

    if (!busy) busy_age = 0;
    else if (bc_strobe && busy_age < 2 ** (TimeWidth + 1) - 1) busy_age++;

    outstanding = out_next;
    free_slots = free_next;
    causes = causes_next;
    busy = causes_next != '0;
    halted = halt_next;
    log_valid = taken || send_timeout;
    log = log_valid ? report : '0;
    log_msg = log_valid ? report_msg : '0;
    trig_wr_valid = take;
    trig_wr = take ? record : '0;
    events = events_next;

    if (!ctl.run_en) prev_valid = 0;
    else if (is_l0) begin
      prev_valid = 1;
      prev_evt   = p_msg.evt;
    end
    if (p_strobe) now++;
    p_strobe = bc_strobe;
    if (ctl.run_en) run_cycles++;

    // port register
    p_valid = trig_valid && ctl.run_en && fill_done;
    p_msg   = trig_msg;
    p_busy  = c_busy;
    p_late  = c_late;
    p_mask  = ctl.link_en;
    p_claim = event_claim();

    derive_outputs();
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_model();
    else step();
  end

endmodule
