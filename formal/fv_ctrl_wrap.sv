// Control path at the formal configuration, elaborated without its concurrent assertions.
module fv_ctrl_wrap
  import tev_pkg::*;
  import fv_pkg::*;
#(
    localparam tev_cfg_t Cfg = FvCfgCtrl,
    localparam int unsigned NumLinks = Cfg.NumLinks,
    localparam int unsigned NumSlots = Cfg.NumSlots
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           bc_strobe,
    input  logic                           trig_valid,
    input  trig_msg_t                      trig_msg,
    input  tev_ctl_t                       ctl,
    input  logic                           halt_clear,
    input  logic                           recovery_active,
    output logic        [     SlotWidth:0] free_slots,
    output logic        [PageCountWidth:0] avail_pages,
    output link_exp_t   [    NumLinks-1:0] link_exp,
    input  logic        [    NumLinks-1:0] link_adv,
    input  logic        [    NumLinks-1:0] sec_done_valid,
    input  sec_done_t   [    NumLinks-1:0] sec_done,
    input  logic                           trig_wr_ready,
    input  logic                           fill_done,
    input  page_count_t                    free_count,
    input  logic                           page_pop,
    input  logic                           page_push,
    output logic                           cmd_valid,
    output bld_cmd_t                       cmd,
    input  logic                           cmd_ready,
    input  logic                           ack_valid,
    input  bld_ack_t                       ack,
    // slot changes between the trigger checker and the controller
    output logic                           l0_take,
    output slot_t                          l0_slot,
    output logic                           l1_accept,
    output slot_t                          decision_slot,
    output logic        [    NumSlots-1:0] l1_drop,
    output logic        [    NumSlots-1:0] l2_decide,
    output logic        [    NumSlots-1:0] l2_reject,
    output logic        [    NumSlots-1:0] slot_l2_done,
    output logic                           pages_ok
);

  // The unit's own concurrent assertions use implications that the Yosys frontend
  // does not take, so the unit is read here with assertions ignored and the harness
  // is read in a second pass with its own.

  link_exp_t link_exp_array[NumLinks];
  sec_done_t sec_done_array[NumLinks];

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    assign link_exp[link]       = link_exp_array[link];
    assign sec_done_array[link] = sec_done[link];
  end

  // The outputs that no property reads are left open.
  `pragma diagnostic ignore="-Wempty-output-connection"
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
      .busy           (),
      .busy_causes    (),
      .halted         (),
      .run_idle       (),
      .free_slots     (free_slots),
      .avail_pages    (avail_pages),
      .log_valid      (),
      .log            (),
      .log_msg        (),
      .slot_fsm       (),
      .events         (),
      .link_exp       (link_exp_array),
      .link_adv       (link_adv),
      .sec_done_valid (sec_done_valid),
      .sec_done       (sec_done_array),
      .trig_wr_valid  (),
      .trig_wr        (),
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

  assign l0_take       = u_dut.l0_take;
  assign l0_slot       = u_dut.l0_slot;
  assign l1_accept     = u_dut.l1_accept;
  assign decision_slot = u_dut.decision_slot;
  assign l1_drop       = u_dut.l1_drop;
  assign l2_decide     = u_dut.l2_decide;
  assign l2_reject     = u_dut.l2_reject;
  assign slot_l2_done  = u_dut.slot_l2_done;
  assign pages_ok      = u_dut.pages_ok;

endmodule
