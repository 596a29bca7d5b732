// Register block behind an APB4 master, compared from a reset in the first cycle.
module tev_regs_apb
  import tev_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  apb_req_t  apb_req,
    output apb_rsp_t  apb_rsp,
    output tev_ctl_t  ctl,
    output tev_cmd_t  cmd,
    input  tev_rcv_t  rcv,
    input  tev_stat_t stat,
    input  logic      log_valid,
    input  trig_log_t log,
    input  logic      log_overflow,
    output logic      counter_clear,
    input  tev_fsm_t  fsm,
    input  link_ev_t  link_ev          [TevCfgDefault.NumLinks],
    input  tev_evt_t  events,
    output logic      log_win_valid,
    output win_req_t  log_win_req,
    input  logic      log_win_ready,
    input  logic      log_win_rsp_valid,
    input  win_rsp_t  log_win_rsp,
    output logic      inj_win_valid,
    output win_req_t  inj_win_req,
    input  logic      inj_win_ready,
    input  logic      inj_win_rsp_valid,
    input  win_rsp_t  inj_win_rsp,
    output logic      irq
);

  // RESET
  // Both flops start at their initial values in the proof only.
  logic reset_seen = 1'b0;
  logic proof_rst_n;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  assign proof_rst_n = rst_n && reset_seen;

  // APB MASTER
  // Every access phase follows a setup phase and lasts until PREADY, as in APB4.
  // The master is not reset with the block, so a setup phase may fall in reset.
  logic     in_transfer = 1'b0;
  apb_req_t master_req;

  always_comb begin
    master_req         = apb_req;
    master_req.psel    = apb_req.psel || in_transfer;
    master_req.penable = in_transfer;
  end

  always_ff @(posedge clk) begin
    in_transfer <= master_req.psel && (!master_req.penable || !apb_rsp.pready);
  end

  tev_regs u_regs (
      .clk              (clk),
      .rst_n            (proof_rst_n),
      .apb_req          (master_req),
      .apb_rsp          (apb_rsp),
      .ctl              (ctl),
      .cmd              (cmd),
      .rcv              (rcv),
      .stat             (stat),
      .log_valid        (log_valid),
      .log              (log),
      .log_overflow     (log_overflow),
      .counter_clear    (counter_clear),
      .fsm              (fsm),
      .link_ev          (link_ev),
      .events           (events),
      .log_win_valid    (log_win_valid),
      .log_win_req      (log_win_req),
      .log_win_ready    (log_win_ready),
      .log_win_rsp_valid(log_win_rsp_valid),
      .log_win_rsp      (log_win_rsp),
      .inj_win_valid    (inj_win_valid),
      .inj_win_req      (inj_win_req),
      .inj_win_ready    (inj_win_ready),
      .inj_win_rsp_valid(inj_win_rsp_valid),
      .inj_win_rsp      (inj_win_rsp),
      .irq              (irq)
  );

endmodule
