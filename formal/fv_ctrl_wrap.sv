// Control path at the formal configuration, elaborated without its concurrent assertions.
module fv_ctrl_wrap
  import tev_pkg::*;
  import fv_pkg::*;
#(
    localparam tev_cfg_t Cfg = FvCfg,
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
    input  link_pos_t   [    NumLinks-1:0] link_pos,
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
    output logic                           pages_ok,
    output logic                           run_idle,
    output logic                           all_free
);

  // The unit's own concurrent assertions use implications that the Yosys frontend
  // does not take, so the unit is read here with assertions ignored and the harness
  // is read in a second pass with its own.

  link_exp_t link_exp_array[NumLinks];
  link_pos_t link_pos_array[NumLinks];
  sec_done_t sec_done_array[NumLinks];

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    assign link_exp[link]       = link_exp_array[link];
    assign link_pos_array[link] = link_pos[link];
    assign sec_done_array[link] = sec_done[link];
  end

  // The outputs that no property reads are left open.
  tev_ctrl #(
      .Cfg(Cfg)
  ) u_dut (
      .busy         (),
      .busy_causes  (),
      .halted       (),
      .log_valid    (),
      .log          (),
      .log_msg      (),
      .slot_fsm     (),
      .events       (),
      .link_exp     (link_exp_array),
      .link_pos     (link_pos_array),
      .sec_done     (sec_done_array),
      .trig_wr_valid(),
      .trig_wr      (),
      .*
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
  assign all_free      = u_dut.all_free;

endmodule
