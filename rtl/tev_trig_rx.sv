// Trigger message checker with the pending L1 and L2 queues and the trigger log feed.
module tev_trig_rx #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type trig_msg_t = tev_pkg::trig_msg_t,
    parameter type trig_log_t = tev_pkg::trig_log_t,
    localparam int unsigned NumSlots = Cfg.NumSlots
) (
    input logic clk,
    input logic rst_n,
    input logic bc_strobe,
    // message from the port register, taken while the run was enabled and filled
    input logic msg_valid,
    input trig_msg_t msg,
    input logic msg_busy,  // busy in the cycle the message was presented
    input logic msg_late,  // and past the reaction time
    // the unit uses a part of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input tev_pkg::tev_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic halt_clear,
    // slot states from tev_mec, registered
    input logic [NumSlots-1:0] slot_free,
    input logic [NumSlots-1:0] slot_wait_l1,
    input logic [NumSlots-1:0] slot_l1_done,  // L1-accepted, in flight
    input logic [NumSlots-1:0] slot_l2_done,  // L2-decided, in flight
    // resources
    input logic pages_ok,  // pages cover the claim
    input logic record_ready,  // descriptor store takes the record
    // slot updates
    output logic l0_take,
    output tev_pkg::slot_t l0_slot,
    output tev_pkg::trig_status_t l0_status,
    output tev_pkg::slot_t decision_slot,
    output logic l1_accept,
    output logic l1_window,  // outside its window
    output logic [NumSlots-1:0] l1_drop,  // WAIT_L1 to FREE
    output logic l2_window,
    output logic [NumSlots-1:0] l2_decide,
    output logic [NumSlots-1:0] l2_reject,
    output logic [NumSlots-1:0] report_wait,  // timeout not yet logged
    output logic l0_while_busy,
    // per-slot trigger counters and time base
    output tev_pkg::evt_cnt_t slot_evt[NumSlots],
    output tev_pkg::bc_cnt_t slot_bc[NumSlots],
    output tev_pkg::bunch_time_t now,
    // log entries
    output logic log_valid,
    output trig_log_t log,
    output trig_msg_t log_msg,
    output logic halted,
    output logic halt_next
);

  import tev_pkg::*;

  function automatic slot_t lowest_slot(logic [NumSlots-1:0] bits);
    slot_t found;
    found = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (bits[s]) begin
        found = slot_t'(s);
      end
    end
    return found;
  endfunction

  // TIME BASE AND STAMP
  // The time base follows the strobe one cycle late, like the messages, so that
  // every age is the one of the cycle in which the message was presented.
  logic                     strobe_q;
  logic [LogStampWidth-1:0] stamp;  // cycles with the run enabled

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q <= 1'b0;
      now      <= '0;
      stamp    <= '0;
    end else begin
      strobe_q <= bc_strobe;
      if (strobe_q) begin
        now <= now + 1'b1;
      end
      if (ctl.run_en) begin
        stamp <= stamp + 1'b1;
      end
    end
  end

  // SLOT RECORDS
  orbit_cnt_t                 slot_orbit  [NumSlots];
  bunch_time_t                slot_l0_time[NumSlots];
  // older_than[s][t]: the L0 of slot t came before the L0 of slot s. Both pending
  // queues keep L0 order, because a decision times out every older entry of its
  // queue, so this one matrix orders both.
  logic        [NumSlots-1:0] older_than  [NumSlots];

  // MESSAGE DECODE
  logic                       taken;
  logic                       bad_type;
  logic                       bad_cluster;
  logic                       legal;
  logic                       is_l0;
  logic                       is_l1;
  logic                       is_l2;
  logic                       is_reject;

  assign taken = msg_valid;
  assign bad_type = msg.kind > TRIG_L2R;
  assign bad_cluster = (msg.cluster == '0) || (msg.cluster > 4'd8);
  assign legal = taken && !bad_type && !bad_cluster;
  assign is_l0 = legal && (msg.kind == TRIG_L0);
  assign is_l1 = legal && (msg.kind == TRIG_L1A || msg.kind == TRIG_L1R);
  assign is_l2 = legal && (msg.kind == TRIG_L2A || msg.kind == TRIG_L2R);
  assign is_reject = (msg.kind == TRIG_L1R) || (msg.kind == TRIG_L2R);

  // TIMEOUT FLAGS
  // The timeout compares of every slot are made one cycle ahead and kept in flops,
  // so a message meets single bits. The next age is the present age plus the
  // strobe, so the present age is compared with the timeout less the strobe, which
  // saves an adder per slot. A slot taken in this cycle has age 0 or 1 in the next
  // one.
  logic        [NumSlots-1:0] l1_due;  // age reached L1_TIMEOUT
  logic        [NumSlots-1:0] l2_due;
  bunch_time_t                fresh_age;
  bunch_time_t                l1_due_limit;
  bunch_time_t                l2_due_limit;
  logic                       l1_due_all;  // a zero timeout is due at any age
  logic                       l2_due_all;
  bunch_time_t                slot_age                                        [NumSlots];

  assign fresh_age    = bunch_time_t'(strobe_q);
  assign l1_due_limit = ctl.l1_timeout - bunch_time_t'(strobe_q);
  assign l2_due_limit = ctl.l2_timeout - bunch_time_t'(strobe_q);
  assign l1_due_all   = strobe_q && ctl.l1_timeout == '0;
  assign l2_due_all   = strobe_q && ctl.l2_timeout == '0;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_age[s] = now - slot_l0_time[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_due <= '0;
      l2_due <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (l0_take && l0_slot == slot_t'(s)) begin
          l1_due[s] <= fresh_age >= ctl.l1_timeout;
          l2_due[s] <= fresh_age >= ctl.l2_timeout;
        end else begin
          l1_due[s] <= l1_due_all || slot_age[s] >= l1_due_limit;
          l2_due[s] <= l2_due_all || slot_age[s] >= l2_due_limit;
        end
      end
    end
  end

  // PENDING QUEUES
  // Both queues keep L0 order and share one timeout each, so expired entries
  // always form a prefix of their queue. A rank is the position in the queue.
  logic [NumSlots-1:0] pending_l2;
  logic [NumSlots-1:0] expire_l1;
  logic [NumSlots-1:0] expire_l2;
  logic [NumSlots-1:0] evt_match;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      pending_l2[s] = slot_l1_done[s] && !slot_l2_done[s];
      expire_l1[s]  = slot_wait_l1[s] && l1_due[s];
      expire_l2[s]  = pending_l2[s] && l2_due[s];
      evt_match[s]  = slot_evt[s] == msg.evt;
    end
  end

  // DECISION MATCH
  // A decision goes to the oldest live entry of its queue with its event counter.
  // The selections are AND-OR terms of the one-hot match. The counters and the age
  // of the matched entry are selected first and compared once, not per slot.
  logic        [NumSlots-1:0] level_queue;
  logic        [NumSlots-1:0] candidate;
  logic        [NumSlots-1:0] first_candidate;
  logic        [NumSlots-1:0] older;
  logic        [NumSlots-1:0] hit_onehot;
  logic                       hit;
  logic                       counters_ok;
  logic                       apply;
  logic                       outside_window;
  bc_cnt_t                    hit_bc;
  orbit_cnt_t                 hit_orbit;
  bunch_time_t                hit_age;
  bunch_time_t                window_min;
  bunch_time_t                window_max;

  always_comb begin
    level_queue = is_l1 ? slot_wait_l1 : pending_l2;
    candidate   = is_l1 ? (slot_wait_l1 & ~expire_l1 & evt_match)
                        : (pending_l2 & ~expire_l2 & evt_match);
    for (int unsigned s = 0; s < NumSlots; s++) begin
      first_candidate[s] = candidate[s] && (candidate & older_than[s]) == '0;
    end
  end

  assign hit = (is_l1 || is_l2) && (candidate != '0);
  assign hit_onehot = first_candidate;
  assign window_min = is_l1 ? ctl.l1_win_min : ctl.l2_win_min;
  assign window_max = is_l1 ? ctl.l1_win_max : ctl.l2_win_max;
  assign counters_ok = hit_bc == msg.bc && hit_orbit == msg.orbit;
  assign apply = hit && counters_ok;
  assign outside_window = hit && (hit_age < window_min || hit_age > window_max);

  always_comb begin
    decision_slot = '0;
    hit_bc        = '0;
    hit_orbit     = '0;
    hit_age       = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      decision_slot = decision_slot | (slot_t'(s) & {SlotWidth{first_candidate[s]}});
      hit_bc        = hit_bc | (slot_bc[s] & {$bits(bc_cnt_t) {first_candidate[s]}});
      hit_orbit     = hit_orbit | (slot_orbit[s] & {$bits(orbit_cnt_t) {first_candidate[s]}});
      hit_age       = hit_age | (slot_age[s] & {TimeWidth{first_candidate[s]}});
    end
    older = '0;
    for (int unsigned t = 0; t < NumSlots; t++) begin
      if (first_candidate[t]) begin
        older = level_queue & older_than[t];
      end
    end
  end

  // QUEUE UPDATES
  logic [NumSlots-1:0] l1_timeouts;
  logic [NumSlots-1:0] l2_timeouts;
  logic [NumSlots-1:0] leave_l1;

  always_comb begin
    l1_timeouts = expire_l1;
    l2_timeouts = expire_l2;
    if (apply && is_l1) begin
      l1_timeouts = l1_timeouts | older;
    end
    if (apply && is_l2) begin
      l2_timeouts = l2_timeouts | older;
    end
  end

  assign l1_accept = apply && is_l1 && !is_reject;
  assign l1_window = apply && is_l1 && outside_window;
  assign l1_drop   = l1_timeouts | ((apply && is_l1 && is_reject) ? hit_onehot : '0);
  assign leave_l1  = l1_timeouts | ((apply && is_l1) ? hit_onehot : '0);
  assign l2_window = apply && is_l2 && outside_window;
  assign l2_decide = l2_timeouts | ((apply && is_l2) ? hit_onehot : '0);
  assign l2_reject = l2_timeouts | ((apply && is_l2 && is_reject) ? hit_onehot : '0);

  // L0 ADMISSION
  // A slot whose timeout entry has not been made yet is not reused, because the
  // entry is built from the slot's counters. Only flops feed the slot choice.
  logic     [NumSlots-1:0] allocatable;
  logic                    resources;
  logic                    prev_valid;
  evt_cnt_t                prev_evt;
  logic                    out_of_sequence;

  assign allocatable = slot_free & ~report_wait;
  assign l0_slot = lowest_slot(allocatable);
  assign resources = (allocatable != '0) && pages_ok && record_ready;
  assign l0_take = is_l0 && resources;
  assign out_of_sequence = prev_valid && (msg.evt != prev_evt + 1'b1);
  assign l0_while_busy = is_l0 && msg_busy;

  always_comb begin
    l0_status                = '0;
    l0_status[TSTAT_EVT_SEQ] = out_of_sequence;
    l0_status[TSTAT_L0_BUSY] = msg_late;
  end

  // The previous L0 is the last one that passed the type and cluster checks,
  // taken or refused.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_evt   <= '0;
    end else if (!ctl.run_en) begin
      prev_valid <= 1'b0;
    end else if (is_l0) begin
      prev_valid <= 1'b1;
      prev_evt   <= msg.evt;
    end
  end

  // SLOT RECORD AND ORDER
  // The record is loaded through a clock gate whose enable comes from the port
  // register and the slot states alone, so every legal L0 loads the slot it would
  // take. A refused L0 leaves that slot free, and the record of a free slot is never
  // read: a slot whose timeout entry waits is not allocatable.
  typedef struct packed {
    evt_cnt_t    evt;
    bc_cnt_t     bc;
    orbit_cnt_t  orbit;
    bunch_time_t l0_time;
  } slot_record_t;

  slot_record_t l0_record;

  assign l0_record = '{evt: msg.evt, bc: msg.bc, orbit: msg.orbit, l0_time: now};

  for (genvar s = 0; s < NumSlots; s++) begin : g_record
    slot_record_t record;

    tev_gated_reg #(
        .data_t(slot_record_t)
    ) u_record (
        .clk   (clk),
        .enable(is_l0 && l0_slot == slot_t'(s) && allocatable[s]),
        .d     (l0_record),
        .q     (record)
    );

    assign slot_evt[s]     = record.evt;
    assign slot_bc[s]      = record.bc;
    assign slot_orbit[s]   = record.orbit;
    assign slot_l0_time[s] = record.l0_time;
  end

  // A slot taken by an L0 is younger than every other slot. The order is kept for
  // the pairs s < t only, in pair_order[s][t], and the other half is its complement,
  // which is exact for every pair of occupied slots.
  logic [NumSlots-1:0] pair_order[NumSlots];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        pair_order[s] <= '0;
      end
    end else if (l0_take) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        for (int unsigned t = 0; t < NumSlots; t++) begin
          if (t <= s) begin
            pair_order[s][t] <= 1'b0;
          end else if (l0_slot == slot_t'(s)) begin
            pair_order[s][t] <= 1'b1;
          end else if (l0_slot == slot_t'(t)) begin
            pair_order[s][t] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      for (int unsigned t = 0; t < NumSlots; t++) begin
        if (s < t) begin
          older_than[s][t] = pair_order[s][t];
        end else if (s > t) begin
          older_than[s][t] = !pair_order[t][s];
        end else begin
          older_than[s][t] = 1'b0;
        end
      end
    end
  end

  // MESSAGE REPORT
  logic [3:0] message_code;

  always_comb begin
    message_code = VIOL_NONE;
    if (taken && bad_type) begin
      message_code = VIOL_BAD_TYPE;
    end else if (taken && bad_cluster) begin
      message_code = VIOL_CLUSTER;
    end else if (is_l0) begin
      if (!resources) begin
        message_code = VIOL_L0_NO_RES;
      end else if (msg_late) begin
        message_code = VIOL_L0_BUSY;
      end else if (out_of_sequence) begin
        message_code = VIOL_EVT_SEQUENCE;
      end
    end else if (hit) begin
      if (!counters_ok) begin
        message_code = VIOL_MISMATCH;
      end else if (outside_window) begin
        message_code = is_l1 ? VIOL_L1_WINDOW : VIOL_L2_WINDOW;
      end
    end else if (is_l1) begin
      message_code = ((slot_l1_done & evt_match) != '0) ? VIOL_DUPLICATE : VIOL_ORPHAN;
    end else if (is_l2) begin
      if ((slot_wait_l1 & ~expire_l1 & evt_match) != '0) begin
        message_code = VIOL_L2_NOT_L1A;
      end else if (((slot_l2_done | expire_l2) & evt_match) != '0) begin
        message_code = VIOL_DUPLICATE;
      end else begin
        message_code = VIOL_ORPHAN;
      end
    end
  end

  // TIMEOUT ENTRIES
  // Every message taken makes a log entry. Timeout entries wait beside their slots
  // and go out in cycles without a message, so no queue can overflow. They are
  // taken in rotation from the slot after the last entry, so a slot waits through
  // at most NumSlots-1 other entries. The arbiter requests are flops, which keeps
  // the choice off the message paths.
  logic     [NumSlots-1:0] report_is_l2;
  logic     [NumSlots-1:0] report_wait_next;
  logic     [NumSlots-1:0] report_grant;
  logic     [NumSlots-1:0] report_send;
  logic                    send_timeout;
  logic                    report_l2;
  evt_cnt_t                report_evt;
  bc_cnt_t                 report_bc;

  assign send_timeout = !taken && (report_wait != '0);

  tev_rr_arb #(
      .N(NumSlots)
  ) u_report_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (report_wait),
      .advance(send_timeout),
      .grant  (report_grant)
  );

  assign report_send = send_timeout ? report_grant : '0;
  assign report_l2   = (report_is_l2 & report_grant) != '0;

  always_comb begin
    report_evt = '0;
    report_bc  = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      report_evt = report_evt | (slot_evt[s] & {$bits(evt_cnt_t) {report_grant[s]}});
      report_bc  = report_bc | (slot_bc[s] & {$bits(bc_cnt_t) {report_grant[s]}});
    end
  end

  assign report_wait_next = (report_wait & ~report_send) | l1_timeouts | l2_timeouts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_wait  <= '0;
      report_is_l2 <= '0;
    end else begin
      report_wait  <= report_wait_next;
      report_is_l2 <= (report_is_l2 & ~l1_timeouts) | l2_timeouts;
    end
  end

  // LOG ENTRY
  // Driven in the cycle the message is acted on. Every field but the code comes
  // from flops.
  assign log_valid = taken || send_timeout;

  always_comb begin
    log       = '0;
    log.stamp = stamp;
    log_msg   = '0;
    if (taken) begin
      log.code = message_code;
      log.kind = msg.kind;
      log.evt  = msg.evt;
      log.bc   = msg.bc;
      log_msg  = msg;
    end else begin
      log.code    = report_l2 ? VIOL_L2_TIMEOUT : VIOL_L1_TIMEOUT;
      log.kind    = TRIG_L0;
      log.evt     = report_evt;
      log.bc      = report_bc;
      log_msg.evt = report_evt;
      log_msg.bc  = report_bc;
    end
  end

  // HALT
  // A halting entry in the cycle of a clear wins, so the run stays halted.
  assign halt_next = (log_valid && log.code != VIOL_NONE && ctl.halt_mask[log.code]) ||
      (halted && !halt_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted <= 1'b0;
    end else begin
      halted <= halt_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the order is a strict order on the slots of each queue
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (older_than[s][s]) begin
        order_ok = 1'b0;
      end
      for (int unsigned t = 0; t < NumSlots; t++) begin
        if (s != t && older_than[s][t] == older_than[t][s] &&
            ((slot_wait_l1[s] || pending_l2[s]) && (slot_wait_l1[t] || pending_l2[t]))) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // entries leave a queue only from its head
  logic prefix_ok;

  always_comb begin
    prefix_ok = 1'b1;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      for (int unsigned t = 0; t < NumSlots; t++) begin
        if (leave_l1[s] && slot_wait_l1[t] && older_than[s][t] && !leave_l1[t]) begin
          prefix_ok = 1'b0;
        end
        if (l2_decide[s] && pending_l2[t] && older_than[s][t] && !l2_decide[t]) begin
          prefix_ok = 1'b0;
        end
      end
    end
  end

  // every slot waiting for L2 is older than every slot waiting for L1
  logic queues_ok;

  always_comb begin
    queues_ok = 1'b1;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      for (int unsigned t = 0; t < NumSlots; t++) begin
        if (pending_l2[s] && slot_wait_l1[t] && !older_than[t][s]) begin
          queues_ok = 1'b0;
        end
      end
    end
  end

  assert property (order_ok)
  else $error("tev_trig_rx: slot order is not a strict order");

  assert property (queues_ok)
  else $error("tev_trig_rx: an L1-accepted event is younger than one waiting for L1");

  assert property (prefix_ok)
  else $error("tev_trig_rx: entries left a pending queue behind its head");

  assert property ((slot_wait_l1 & slot_l1_done) == '0)
  else $error("tev_trig_rx: slot in both pending queues");

  assert property (((l1_timeouts | l2_timeouts) & report_wait) == '0)
  else $error("tev_trig_rx: second timeout report for a slot, report lost");

  assert property ((l1_timeouts & l2_timeouts) == '0)
  else $error("tev_trig_rx: slot timed out at both levels");

  assert property (l0_take |-> allocatable[l0_slot] && pages_ok && record_ready)
  else $error("tev_trig_rx: L0 taken without resources");

  assert property (log_valid && !taken |-> log.code == VIOL_L1_TIMEOUT || log.code == VIOL_L2_TIMEOUT)
  else $error("tev_trig_rx: entry without a message that is no timeout");

  assert property (report_wait != '0 && !taken |-> log_valid)
  else $error("tev_trig_rx: timeout entry held back in a cycle without a message");

  assert property (!apply |-> !l1_accept && l1_drop == expire_l1 && l2_decide == expire_l2)
  else $error("tev_trig_rx: slot changed by a decision that was not applied");

  assert property (l1_accept |-> slot_wait_l1[decision_slot] && !expire_l1[decision_slot])
  else $error("tev_trig_rx: L1 accept for a slot not waiting for it");

  assert property ((l2_decide & ~pending_l2) == '0)
  else $error("tev_trig_rx: L2 decision for a slot not waiting for it");

  assert property ((l1_drop & ~slot_wait_l1) == '0)
  else $error("tev_trig_rx: L1 drop of a slot not waiting for L1");

  assert property ($onehot0(first_candidate))
  else $error("tev_trig_rx: decision matched two entries");

  for (genvar s = 0; s < NumSlots; s++) begin : gen_due_checks
    assert property (slot_wait_l1[s] || pending_l2[s] |->
                     l1_due[s] == (slot_age[s] >= ctl.l1_timeout) &&
                     l2_due[s] == (slot_age[s] >= ctl.l2_timeout))
    else $error("tev_trig_rx: timeout flags of slot %0d disagree with its age", s);
  end

  // rotation bound of the timeout entries
  for (genvar s = 0; s < NumSlots; s++) begin : gen_rotation_checks
    int unsigned passed;  // entries of other slots while this one waits

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed <= 0;
      end else if (!report_wait[s] || report_send[s]) begin
        passed <= 0;
      end else if (send_timeout) begin
        passed <= passed + 1;
      end
    end

    assert property (passed <= NumSlots - 1)
    else $error("tev_trig_rx: timeout of slot %0d passed over by %0d entries", s, passed);
  end
`endif

endmodule
