// Twelve-link multi-event buffer and local event builder.
module tev_top
  import tev_pkg::*;
#(
    parameter tev_cfg_t Cfg = TevCfgDefault
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      bc_strobe,
    input  link_in_t  link_in   [Cfg.NumLinks],
    input  logic      trig_valid,
    input  trig_msg_t trig_msg,
    input  apb_req_t  apb_req,
    output apb_rsp_t  apb_rsp,
    output logic      rdo_valid,
    output rdo_word_t rdo_word,
    input  logic      rdo_ready,
    input  logic      pause,
    output logic      busy,
    output logic      irq
);

  localparam int unsigned FifoLevelWidth = $clog2(Cfg.LineFifoDepth + 1);

  // RESET
  logic rst_sync_n;

  tev_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .sync_rst_n (rst_sync_n)
  );

  // REGISTER FILE
  tev_ctl_t  ctl;
  tev_cmd_t  cmd;
  tev_stat_t stat;
  tev_evt_t  events;
  logic      viol_valid;
  viol_rpt_t viol;
  link_ev_t  link_ev    [Cfg.NumLinks];

  tev_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .ctl       (ctl),
      .cmd       (cmd),
      .stat      (stat),
      .viol_valid(viol_valid),
      .viol      (viol),
      .link_ev   (link_ev),
      .events    (events),
      .irq       (irq)
  );

  // LINK RECEIVERS
  link_exp_t                        link_exp          [Cfg.NumLinks];
  logic        [  Cfg.NumLinks-1:0] link_adv;
  logic        [  Cfg.NumLinks-1:0] link_reset_active;
  logic        [  Cfg.NumLinks-1:0] page_req;
  logic        [  Cfg.NumLinks-1:0] page_grant;
  page_t                            grant_page;
  logic        [  Cfg.NumLinks-1:0] next_wr_valid;
  next_wr_t                         next_wr           [Cfg.NumLinks];
  logic        [  Cfg.NumLinks-1:0] next_wr_ready;
  logic        [  Cfg.NumLinks-1:0] mem_wr_valid;
  mem_wr_req_t                      mem_wr            [Cfg.NumLinks];
  logic        [  Cfg.NumLinks-1:0] mem_wr_ready;
  logic        [FifoLevelWidth-1:0] fifo_level        [Cfg.NumLinks];
  logic        [  Cfg.NumLinks-1:0] close_valid;
  sec_close_t                       close             [Cfg.NumLinks];
  logic        [  Cfg.NumLinks-1:0] close_ready;
  logic                             fill_done;

  for (genvar link = 0; link < Cfg.NumLinks; link++) begin : g_link
    tev_link_rx #(
        .Cfg(Cfg)
    ) u_link_rx (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .in_enable    (fill_done),
        .cap          (ctl.cap[link]),
        .bc_offset    (ctl.bc_offset[link]),
        .orbit_len    (ctl.orbit_len),
        .reset_req    (cmd.link_reset[link]),
        .reset_active (link_reset_active[link]),
        .link_in      (link_in[link]),
        .exp          (link_exp[link]),
        .adv          (link_adv[link]),
        .page_req     (page_req[link]),
        .page_grant   (page_grant[link]),
        .grant_page   (grant_page),
        .next_wr_valid(next_wr_valid[link]),
        .next_wr      (next_wr[link]),
        .next_wr_ready(next_wr_ready[link]),
        .mem_wr_valid (mem_wr_valid[link]),
        .mem_wr       (mem_wr[link]),
        .mem_wr_ready (mem_wr_ready[link]),
        .fifo_level   (fifo_level[link]),
        .close_valid  (close_valid[link]),
        .close        (close[link]),
        .close_ready  (close_ready[link]),
        .events       (link_ev[link])
    );
  end

  // PAGE ALLOCATOR
  logic         next_rd_valid;
  next_rd_req_t next_rd;
  logic         next_rd_ready;
  logic         next_rsp_valid;
  next_rd_rsp_t next_rsp;
  logic         free_valid;
  page_t        free_page;
  logic         free_ready;
  page_count_t  free_count;
  logic         page_pop;
  logic         page_push;

  tev_page_alloc #(
      .Cfg(Cfg)
  ) u_page_alloc (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .page_req      (page_req),
      .page_grant    (page_grant),
      .grant_page    (grant_page),
      .next_wr_valid (next_wr_valid),
      .next_wr       (next_wr),
      .next_wr_ready (next_wr_ready),
      .next_rd_valid (next_rd_valid),
      .next_rd       (next_rd),
      .next_rd_ready (next_rd_ready),
      .next_rsp_valid(next_rsp_valid),
      .next_rsp      (next_rsp),
      .free_valid    (free_valid),
      .free_page     (free_page),
      .free_ready    (free_ready),
      .fill_done     (fill_done),
      .free_count    (free_count),
      .pop           (page_pop),
      .push          (page_push)
  );

  // EVENT MEMORY
  logic        mem_rd_valid;
  mem_rd_req_t mem_rd;
  logic        mem_rd_ready;
  logic        mem_rsp_valid;
  mem_rd_rsp_t mem_rsp;

  tev_mem_arb #(
      .Cfg(Cfg)
  ) u_mem_arb (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .wr_valid    (mem_wr_valid),
      .wr_req      (mem_wr),
      .wr_ready    (mem_wr_ready),
      .fifo_level  (fifo_level),
      .rd_valid    (mem_rd_valid),
      .rd_req      (mem_rd),
      .rd_ready    (mem_rd_ready),
      .rd_rsp_valid(mem_rsp_valid),
      .rd_rsp      (mem_rsp)
  );

  // DESCRIPTOR STORE
  logic                            trig_wr_valid;
  trig_wr_t                        trig_wr;
  logic                            trig_wr_ready;
  logic         [Cfg.NumLinks-1:0] sec_done_valid;
  sec_done_t                       sec_done       [Cfg.NumLinks];
  logic                            desc_rd_valid;
  desc_rd_req_t                    desc_rd;
  logic                            desc_rd_ready;
  logic                            desc_rsp_valid;
  desc_rd_rsp_t                    desc_rsp;

  tev_desc_store #(
      .Cfg(Cfg)
  ) u_desc_store (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .trig_wr_valid(trig_wr_valid),
      .trig_wr      (trig_wr),
      .trig_wr_ready(trig_wr_ready),
      .close_valid  (close_valid),
      .close        (close),
      .close_ready  (close_ready),
      .done_valid   (sec_done_valid),
      .done         (sec_done),
      .rd_valid     (desc_rd_valid),
      .rd_req       (desc_rd),
      .rd_ready     (desc_rd_ready),
      .rd_rsp_valid (desc_rsp_valid),
      .rd_rsp       (desc_rsp)
  );

  // CONTROL PATH
  logic                            builder_reset_active;
  logic                            recovery_active;
  busy_causes_t                    busy_causes;
  logic                            halted;
  logic                            run_idle;
  logic         [     SlotWidth:0] free_slots;
  logic         [PageCountWidth:0] avail_pages;
  logic                            cmd_valid;
  bld_cmd_t                        bld_cmd;
  logic                            cmd_ready;
  logic                            ack_valid;
  bld_ack_t                        ack;

  assign recovery_active = builder_reset_active || (|link_reset_active);

  tev_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .bc_strobe      (bc_strobe),
      .trig_valid     (trig_valid),
      .trig_msg       (trig_msg),
      .ctl            (ctl),
      .halt_clear     (cmd.halt_clear),
      .recovery_active(recovery_active),
      .busy           (busy),
      .busy_causes    (busy_causes),
      .halted         (halted),
      .run_idle       (run_idle),
      .free_slots     (free_slots),
      .avail_pages    (avail_pages),
      .viol_valid     (viol_valid),
      .viol           (viol),
      .events         (events),
      .link_exp       (link_exp),
      .link_adv       (link_adv),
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
      .cmd            (bld_cmd),
      .cmd_ready      (cmd_ready),
      .ack_valid      (ack_valid),
      .ack            (ack)
  );

  // EVENT BUILDER
  logic      builder_idle;
  logic      out_valid;
  bld_word_t out_word;
  logic      out_ready;

  tev_builder #(
      .Cfg(Cfg)
  ) u_builder (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .reset_req     (cmd.builder_reset),
      .reset_active  (builder_reset_active),
      .idle          (builder_idle),
      .cmd_valid     (cmd_valid),
      .cmd           (bld_cmd),
      .cmd_ready     (cmd_ready),
      .ack_valid     (ack_valid),
      .ack           (ack),
      .desc_rd_valid (desc_rd_valid),
      .desc_rd       (desc_rd),
      .desc_rd_ready (desc_rd_ready),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp      (desc_rsp),
      .mem_rd_valid  (mem_rd_valid),
      .mem_rd        (mem_rd),
      .mem_rd_ready  (mem_rd_ready),
      .mem_rsp_valid (mem_rsp_valid),
      .mem_rsp       (mem_rsp),
      .next_rd_valid (next_rd_valid),
      .next_rd       (next_rd),
      .next_rd_ready (next_rd_ready),
      .next_rsp_valid(next_rsp_valid),
      .next_rsp      (next_rsp),
      .free_valid    (free_valid),
      .free_page     (free_page),
      .free_ready    (free_ready),
      .out_valid     (out_valid),
      .out_word      (out_word),
      .out_ready     (out_ready)
  );

  // READOUT INTERFACE
  logic rdo_idle;

  tev_rdo #(
      .Cfg(Cfg)
  ) u_rdo (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .in_valid (out_valid),
      .in_word  (out_word),
      .in_ready (out_ready),
      .idle     (rdo_idle),
      .rdo_valid(rdo_valid),
      .rdo_word (rdo_word),
      .rdo_ready(rdo_ready),
      .pause    (pause)
  );

  // STATUS
  always_comb begin
    stat                      = '0;
    stat.fill_done            = fill_done;
    stat.run_idle             = run_idle;
    stat.halted               = halted;
    stat.busy                 = busy;
    stat.busy_causes          = busy_causes;
    stat.free_slots           = free_slots;
    stat.free_pages           = free_count;
    stat.avail_pages          = avail_pages;
    stat.builder_idle         = builder_idle && rdo_idle;
    stat.builder_reset_active = builder_reset_active;
    stat.link_reset_active    = link_mask_t'(link_reset_active);
  end

endmodule
