// APB4 register file: configuration, commands, status, counters, snapshots and interrupt.
module tev_regs #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type apb_req_t = tev_pkg::apb_req_t,
    parameter type apb_rsp_t = tev_pkg::apb_rsp_t,
    parameter type log_t = tev_pkg::trig_log_t,
    parameter type win_req_t = tev_pkg::win_req_t,
    parameter type win_rsp_t = tev_pkg::win_rsp_t
) (
    input  logic               clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  apb_req_t           apb_req,
    output apb_rsp_t           apb_rsp,
    output tev_pkg::tev_ctl_t  ctl,
    output tev_pkg::tev_cmd_t  cmd,                              // one-cycle pulses
    input  tev_pkg::tev_rcv_t  rcv,
    input  tev_pkg::tev_stat_t stat,
    input  logic               log_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  log_t               log,                              // only the code is counted here
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               log_overflow,                     // the trigger log dropped an entry
    output logic               counter_clear,                    // to the log, a cycle late
    input  tev_pkg::tev_fsm_t  fsm,
    input  tev_pkg::link_ev_t  link_ev          [Cfg.NumLinks],
    input  tev_pkg::tev_evt_t  events,
    output logic               log_win_valid,
    output win_req_t           log_win_req,
    input  logic               log_win_ready,
    input  logic               log_win_rsp_valid,
    input  win_rsp_t           log_win_rsp,
    output logic               inj_win_valid,
    output win_req_t           inj_win_req,
    input  logic               inj_win_ready,
    input  logic               inj_win_rsp_valid,
    input  win_rsp_t           inj_win_rsp,
    output logic               irq
);

  import tev_pkg::*;
  import tev_regs_pkg::*;

  localparam int unsigned CountWidth = 32;  // wrapping counters
  localparam int unsigned SaturatingWidth = 16;  // violation and link counters
  localparam int unsigned HalfWidth = 16;
  localparam int unsigned LinkEvents = $bits(link_ev_t);
  localparam int unsigned NumLinkCounters = Cfg.NumLinks * LinkEvents;
  localparam int unsigned NumRamCounters = NumLinkCounters + 32'(VIOL_BAD_TYPE);
  localparam int unsigned NumWrapping = NumBusyCauses + 5;
  localparam int unsigned CounterIndexWidth = $clog2(NumRamCounters + NumWrapping);

  // SIGNALS BETWEEN THE PARTS
  reg_code_t                          target;
  link_mask_t                         link_select;
  data_t                              write_data;
  logic                               write_enable;
  logic                               count_read;
  logic       [CounterIndexWidth-1:0] count_read_index;
  logic       [       CountWidth-1:0] count_read_value;
  logic                               violation;
  logic       [        HalfWidth-1:0] acq_last;
  logic       [        HalfWidth-1:0] acq_max;
  logic       [        HalfWidth-1:0] rdo_last;
  logic       [        HalfWidth-1:0] rdo_max;
  tev_fsm_t                           snapshot_fsm;
  logic                               snapshot_valid;
  logic                               snapshot_frozen;
  irq_bits_t                          irq_status;
  irq_bits_t                          irq_enable;
  logic                               clear;

  assign violation = log_valid && log.code != VIOL_NONE;

  // APB ACCESS
  tev_regs_access #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .win_req_t(win_req_t),
      .win_rsp_t(win_rsp_t)
  ) u_access (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_req          (apb_req),
      .apb_rsp          (apb_rsp),
      .target           (target),
      .link_select      (link_select),
      .write_data       (write_data),
      .write_enable     (write_enable),
      .count_read       (count_read),
      .count_read_index (count_read_index),
      .ctl              (ctl),
      .stat             (stat),
      .rcv              (rcv),
      .cmd              (cmd),
      .irq_status       (irq_status),
      .irq_enable       (irq_enable),
      .snapshot_fsm     (snapshot_fsm),
      .snapshot_valid   (snapshot_valid),
      .snapshot_frozen  (snapshot_frozen),
      .acq_last         (acq_last),
      .acq_max          (acq_max),
      .rdo_last         (rdo_last),
      .rdo_max          (rdo_max),
      .count_read_value (count_read_value),
      .log_win_valid    (log_win_valid),
      .log_win_req      (log_win_req),
      .log_win_ready    (log_win_ready),
      .log_win_rsp_valid(log_win_rsp_valid),
      .log_win_rsp      (log_win_rsp),
      .inj_win_valid    (inj_win_valid),
      .inj_win_req      (inj_win_req),
      .inj_win_ready    (inj_win_ready),
      .inj_win_rsp_valid(inj_win_rsp_valid),
      .inj_win_rsp      (inj_win_rsp)
  );

  // COUNTERS
  tev_counters #(
      .Cfg            (Cfg),
      .CountWidth     (CountWidth),
      .SaturatingWidth(SaturatingWidth)
  ) u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .run_en          (ctl.run_en),
      .busy            (stat.busy),
      .busy_causes     (stat.busy_causes),
      .viol_valid      (violation),
      .viol_code       (log.code),
      .link_ev         (link_ev),
      .events          (events),
      .acq_last        (acq_last),
      .acq_max         (acq_max),
      .rdo_last        (rdo_last),
      .rdo_max         (rdo_max),
      .count_read      (count_read),
      .count_read_index(count_read_index),
      .count_read_value(count_read_value)
  );

  // CONFIGURATION
  tev_regs_config #(
      .Cfg(Cfg)
  ) u_config (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(write_enable),
      .target      (target),
      .link_select (link_select),
      .write_data  (write_data),
      .ctl         (ctl)
  );

  // COMMANDS, SNAPSHOT AND INTERRUPT
  tev_regs_command #(
      .Cfg(Cfg)
  ) u_command (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_enable   (write_enable),
      .target         (target),
      .write_data     (write_data),
      .cmd            (cmd),
      .counter_clear  (clear),
      .rcv            (rcv),
      .halted         (stat.halted),
      .fsm            (fsm),
      .snapshot_fsm   (snapshot_fsm),
      .snapshot_valid (snapshot_valid),
      .snapshot_frozen(snapshot_frozen),
      .violation      (violation),
      .link_ev        (link_ev),
      .log_overflow   (log_overflow),
      .irq_status     (irq_status),
      .irq_enable     (irq_enable),
      .irq            (irq)
  );

  // LOG CLEAR
  // The trigger log takes its entries a cycle late, so it takes the clear a cycle
  // late as well, and from a flop here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_clear <= 1'b0;
    end else begin
      counter_clear <= clear;
    end
  end

  // ASSERTIONS
  // Yosys reads only single-expression assertions, so these are left out of synthesis.
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property ($past(rst_n) |-> counter_clear == $past(clear))
  else $error("tev_regs: log clear is not the counter clear of the cycle before");
`endif

endmodule
