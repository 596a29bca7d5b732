// Control path: trigger checker, multi-event controller and busy unit.
module tev_ctrl #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type trig_msg_t = tev_pkg::trig_msg_t,
    parameter type trig_log_t = tev_pkg::trig_log_t,
    parameter type link_exp_t = tev_pkg::link_exp_t,
    parameter type link_pos_t = tev_pkg::link_pos_t,
    parameter type sec_done_t = tev_pkg::sec_done_t,
    parameter type trig_wr_t = tev_pkg::trig_wr_t,
    parameter type bld_cmd_t = tev_pkg::bld_cmd_t,
    parameter type bld_ack_t = tev_pkg::bld_ack_t
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              bc_strobe,
    input  logic                                              trig_valid,
    input  trig_msg_t                                         trig_msg,
    input  tev_pkg::tev_ctl_t                                 ctl,
    input  logic                                              halt_clear,
    input  logic                                              recovery_active,
    output logic                                              busy,
    output tev_pkg::busy_causes_t                             busy_causes,
    output logic                                              halted,
    output logic                                              run_idle,
    output logic                  [     tev_pkg::SlotWidth:0] free_slots,
    output logic                  [tev_pkg::PageCountWidth:0] avail_pages,
    output logic                                              log_valid,
    output trig_log_t                                         log,
    output trig_msg_t                                         log_msg,
    output tev_pkg::slot_fsm_t                                slot_fsm,
    output tev_pkg::tev_evt_t                                 events,
    output link_exp_t                                         link_exp       [Cfg.NumLinks],
    input  link_pos_t                                         link_pos       [Cfg.NumLinks],
    input  logic                  [         Cfg.NumLinks-1:0] sec_done_valid,
    input  sec_done_t                                         sec_done       [Cfg.NumLinks],
    output logic                                              trig_wr_valid,
    output trig_wr_t                                          trig_wr,
    input  logic                                              trig_wr_ready,
    input  logic                                              fill_done,
    input  tev_pkg::page_count_t                              free_count,
    input  logic                                              page_pop,
    input  logic                                              page_push,
    output logic                                              cmd_valid,
    output bld_cmd_t                                          cmd,
    input  logic                                              cmd_ready,
    input  logic                                              ack_valid,
    input  bld_ack_t                                          ack
);

  import tev_pkg::*;

  localparam int unsigned NumSlots = Cfg.NumSlots;

  // PORT REGISTER
  // The message is acted on in the cycle after it is presented, together with busy,
  // its age and the link mask of the cycle it was presented in.
  logic       msg_valid;
  trig_msg_t  msg;
  logic       msg_busy;
  logic       msg_late;
  link_mask_t msg_mask;
  logic       busy_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid <= 1'b0;
      msg_busy  <= 1'b1;
      msg_late  <= 1'b0;
    end else begin
      msg_valid <= trig_valid && ctl.run_en && fill_done;
      msg_busy  <= busy;
      msg_late  <= busy_late;
    end
  end

  always_ff @(posedge clk) begin
    msg      <= trig_msg;
    msg_mask <= ctl.link_en;
  end

  // TRIGGER CHECKER TO CONTROLLER
  logic                        l0_take;
  slot_t                       l0_slot;
  trig_status_t                l0_status;
  logic                        l0_while_busy;
  slot_t                       decision_slot;
  logic                        l1_accept;
  logic                        l1_window;
  logic         [NumSlots-1:0] l1_drop;
  logic                        l2_window;
  logic         [NumSlots-1:0] l2_decide;
  logic         [NumSlots-1:0] l2_reject;
  logic         [NumSlots-1:0] report_wait;
  evt_cnt_t                    slot_evt      [NumSlots];
  bc_cnt_t                     slot_bc       [NumSlots];
  bunch_time_t                 now;
  logic                        halt_next;

  // CONTROLLER TO TRIGGER CHECKER
  logic                        record_ready;
  logic         [NumSlots-1:0] slot_free;
  logic         [NumSlots-1:0] slot_wait_l1;
  logic         [NumSlots-1:0] slot_l1_done;
  logic         [NumSlots-1:0] slot_l2_done;
  logic                        all_free;

  // BUSY UNIT TO TRIGGER CHECKER
  logic                        pages_ok;

  tev_trig_rx #(
      .Cfg       (Cfg),
      .trig_msg_t(trig_msg_t),
      .trig_log_t(trig_log_t)
  ) u_trig_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .bc_strobe    (bc_strobe),
      .msg_valid    (msg_valid),
      .msg          (msg),
      .msg_busy     (msg_busy),
      .msg_late     (msg_late),
      .ctl          (ctl),
      .halt_clear   (halt_clear),
      .slot_free    (slot_free),
      .slot_wait_l1 (slot_wait_l1),
      .slot_l1_done (slot_l1_done),
      .slot_l2_done (slot_l2_done),
      .pages_ok     (pages_ok),
      .record_ready (record_ready),
      .l0_take      (l0_take),
      .l0_slot      (l0_slot),
      .l0_status    (l0_status),
      .decision_slot(decision_slot),
      .l1_accept    (l1_accept),
      .l1_window    (l1_window),
      .l1_drop      (l1_drop),
      .l2_window    (l2_window),
      .l2_decide    (l2_decide),
      .l2_reject    (l2_reject),
      .report_wait  (report_wait),
      .l0_while_busy(l0_while_busy),
      .slot_evt     (slot_evt),
      .slot_bc      (slot_bc),
      .now          (now),
      .log_valid    (log_valid),
      .log          (log),
      .log_msg      (log_msg),
      .halted       (halted),
      .halt_next    (halt_next)
  );

  tev_mec #(
      .Cfg       (Cfg),
      .trig_msg_t(trig_msg_t),
      .link_exp_t(link_exp_t),
      .link_pos_t(link_pos_t),
      .sec_done_t(sec_done_t),
      .trig_wr_t (trig_wr_t),
      .bld_cmd_t (bld_cmd_t),
      .bld_ack_t (bld_ack_t)
  ) u_mec (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl           (ctl),
      .now           (now),
      .slot_evt      (slot_evt),
      .slot_bc       (slot_bc),
      .l0_take       (l0_take),
      .l0_slot       (l0_slot),
      .l0_status     (l0_status),
      .l0_msg        (msg),
      .l0_mask       (msg_mask),
      .l0_while_busy (l0_while_busy),
      .decision_slot (decision_slot),
      .l1_accept     (l1_accept),
      .l1_window     (l1_window),
      .l1_drop       (l1_drop),
      .l2_window     (l2_window),
      .l2_decide     (l2_decide),
      .l2_reject     (l2_reject),
      .record_ready  (record_ready),
      .slot_free     (slot_free),
      .slot_wait_l1  (slot_wait_l1),
      .slot_l1_done  (slot_l1_done),
      .slot_l2_done  (slot_l2_done),
      .all_free      (all_free),
      .slot_fsm      (slot_fsm),
      .link_exp      (link_exp),
      .link_pos      (link_pos),
      .sec_done_valid(sec_done_valid),
      .sec_done      (sec_done),
      .trig_wr_valid (trig_wr_valid),
      .trig_wr       (trig_wr),
      .trig_wr_ready (trig_wr_ready),
      .cmd_valid     (cmd_valid),
      .cmd           (cmd),
      .cmd_ready     (cmd_ready),
      .ack_valid     (ack_valid),
      .ack           (ack),
      .events        (events)
  );

  tev_busy #(
      .Cfg       (Cfg),
      .sec_done_t(sec_done_t)
  ) u_busy (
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
      .slot_usable    (slot_free & ~report_wait),
      .all_free       (all_free),
      .sec_done_valid (sec_done_valid),
      .sec_done       (sec_done),
      .free_count     (free_count),
      .page_pop       (page_pop),
      .pages_ok       (pages_ok),
      .busy_late      (busy_late),
      .busy           (busy),
      .busy_causes    (busy_causes),
      .free_slots     (free_slots),
      .avail_pages    (avail_pages),
      .run_idle       (run_idle)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (halted == busy_causes[BUSY_HALT])
  else $error("tev_ctrl: halt and its busy cause disagree");

  assert property (cmd_valid |-> !run_idle)
  else $error("tev_ctrl: command while every slot is free");

  assert property (l0_take |=> !run_idle)
  else $error("tev_ctrl: idle after an L0 was taken");

  assert property (32'(free_slots) <= NumSlots)
  else $error("tev_ctrl: more free slots than slots");

  // Admission and busy read the free count without this cycle's push and pop.
  assert property (fill_done && $past(
      fill_done
  ) |-> free_count == $past(
      free_count
  ) + page_count_t'($past(
      page_push
  )) - page_count_t'($past(
      page_pop
  )))
  else $error("tev_ctrl: free count does not follow the pushes and pops");

  assert property (trig_valid && ctl.run_en && fill_done |=> log_valid)
  else $error("tev_ctrl: message taken at the port without a log entry");

`endif

endmodule
