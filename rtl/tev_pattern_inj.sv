// Pattern injector: one self-test lane in front of every link receiver.
module tev_pattern_inj #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type link_in_t = tev_pkg::link_in_t,
    parameter type link_cur_t = tev_pkg::link_cur_t,
    parameter type win_req_t = tev_pkg::win_req_t,
    parameter type win_rsp_t = tev_pkg::win_rsp_t
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  tev_pkg::inj_ctl_t   [tev_pkg::MaxLinks-1:0] ctl,
    input  link_cur_t                                   exp          [Cfg.NumLinks],
    input  link_in_t                                    ext_in       [Cfg.NumLinks],
    output link_in_t                                    link_out     [Cfg.NumLinks],
    // pattern window
    input  logic                                        win_valid,
    input  win_req_t                                    win_req,
    output logic                                        win_ready,
    output logic                                        win_rsp_valid,
    output win_rsp_t                                    win_rsp,
    output tev_pkg::fsm_state_t [tev_pkg::MaxLinks-1:0] fsm
);

  import tev_pkg::*;

  localparam int unsigned PatternAddrWidth = 8;
  localparam int unsigned LaneSelWidth = WinAddrWidth - PatternAddrWidth;

  typedef logic [PatternAddrWidth-1:0] pattern_addr_t;
  typedef logic [LaneSelWidth-1:0] lane_sel_t;

  // WINDOW DECODE
  // The word address holds the lane in bits 11:8 and the RAM word in bits 7:0.
  logic          ready;
  logic          take;
  lane_sel_t     req_lane;
  pattern_addr_t req_word;
  logic          req_in_range;

  assign win_ready    = ready;
  assign take         = win_valid && ready;
  assign req_lane     = win_req.addr[WinAddrWidth-1:PatternAddrWidth];
  assign req_word     = win_req.addr[PatternAddrWidth-1:0];
  assign req_in_range = 32'(req_lane) < Cfg.NumLinks;

  // LANES
  link_word_t host_rdata[Cfg.NumLinks];

  for (genvar lane = 0; lane < Cfg.NumLinks; lane++) begin : g_lane
    tev_pattern_lane #(
        .link_in_t (link_in_t),
        .link_cur_t(link_cur_t)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .ctl       (ctl[lane]),
        .exp       (exp[lane]),
        .ext_in    (ext_in[lane]),
        .link_out  (link_out[lane]),
        .host_en   (take && req_in_range && req_lane == lane_sel_t'(lane)),
        .host_write(win_req.write),
        .host_addr (req_word),
        .host_wdata(win_req.wdata[LinkWordWidth-1:0]),
        .host_rdata(host_rdata[lane]),
        .fsm       (fsm[lane])
    );
  end

  for (genvar lane = Cfg.NumLinks; lane < MaxLinks; lane++) begin : g_unused
    assign fsm[lane] = '0;
  end

  // RESPONSE
  // Every access is answered in the cycle after it is taken, from the RAM output of
  // its lane.
  logic      rsp_read;
  logic      rsp_err;
  lane_sel_t rsp_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready         <= 1'b0;
      win_rsp_valid <= 1'b0;
      rsp_read      <= 1'b0;
      rsp_err       <= 1'b0;
      rsp_lane      <= '0;
    end else begin
      ready         <= 1'b1;
      win_rsp_valid <= take;
      if (take) begin
        rsp_read <= !win_req.write && req_in_range;
        rsp_err  <= !req_in_range;
        rsp_lane <= req_lane;
      end
    end
  end

  always_comb begin
    win_rsp     = '0;
    win_rsp.err = rsp_err;
    if (rsp_read) begin
      for (int unsigned lane = 0; lane < Cfg.NumLinks; lane++) begin
        if (rsp_lane == lane_sel_t'(lane)) begin
          win_rsp.rdata = 32'(host_rdata[lane]);
        end
      end
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (win_rsp_valid == $past(take))
  else $error("tev_pattern_inj: window access not answered in the next cycle");

  assert property (win_valid |-> !$isunknown(win_req))
  else $error("tev_pattern_inj: unknown window request");

  assert property (win_rsp_valid |-> !$isunknown(win_rsp.err))
  else $error("tev_pattern_inj: unknown window response");

endmodule
