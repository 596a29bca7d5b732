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
  // The register file, recovery controller, readout interface and trigger log run on
  // the power-on reset. Every other unit runs on the core reset, which a run clear
  // also pulses.
  logic rst_sync_n;
  logic core_rst_n;
  logic core_clear;
  logic core_released;

  tev_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .clear      (1'b0),
      .sync_rst_n (rst_sync_n),
      .released   ()
  );

  tev_reset_sync u_core_reset_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .clear      (core_clear),
      .sync_rst_n (core_rst_n),
      .released   (core_released)
  );

  // REGISTER FILE
  tev_ctl_t  ctl;
  tev_cmd_t  cmd;
  tev_rcv_t  rcv;
  tev_stat_t stat;
  tev_evt_t  events;
  tev_fsm_t  fsm;
  logic      log_valid;
  trig_log_t log_entry;
  trig_msg_t log_msg;
  logic      log_overflow;
  logic      counter_clear;
  link_ev_t  link_ev           [Cfg.NumLinks];
  logic      log_win_valid;
  win_req_t  log_win_req;
  logic      log_win_ready;
  logic      log_win_rsp_valid;
  win_rsp_t  log_win_rsp;
  logic      inj_win_valid;
  win_req_t  inj_win_req;
  logic      inj_win_ready;
  logic      inj_win_rsp_valid;
  win_rsp_t  inj_win_rsp;

  tev_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .apb_req          (apb_req),
      .apb_rsp          (apb_rsp),
      .ctl              (ctl),
      .cmd              (cmd),
      .rcv              (rcv),
      .stat             (stat),
      .log_valid        (log_valid),
      .log              (log_entry),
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

  // RECOVERY CONTROLLER
  logic       halt_clear;
  logic       builder_reset_req;
  logic       builder_reset_active;
  link_mask_t link_reset_req;
  link_mask_t link_reset_active_mask;
  logic       rdo_abort;
  logic       recovery_active;
  logic       fill_done;

  tev_recovery #(
      .Cfg(Cfg)
  ) u_recovery (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .req                 (cmd),
      .rcv                 (rcv),
      .halt_clear          (halt_clear),
      .builder_reset_req   (builder_reset_req),
      .builder_reset_active(builder_reset_active),
      .link_reset_req      (link_reset_req),
      .link_reset_active   (link_reset_active_mask),
      .core_clear          (core_clear),
      .core_rst_n          (core_released),
      .fill_done           (fill_done),
      .rdo_abort           (rdo_abort),
      .recovery_active     (recovery_active),
      .fsm                 (fsm.recovery)
  );

  // TRIGGER LOG
  tev_trig_log u_trig_log (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .log_valid    (log_valid),
      .log          (log_entry),
      .log_msg      (log_msg),
      .halted       (stat.halted),
      .clear        (counter_clear),
      .win_valid    (log_win_valid),
      .win_req      (log_win_req),
      .win_ready    (log_win_ready),
      .win_rsp_valid(log_win_rsp_valid),
      .win_rsp      (log_win_rsp),
      .overflow     (log_overflow)
  );

  // LINK RECEIVERS
  link_exp_t                         link_exp          [Cfg.NumLinks];
  link_pos_t                         link_pos          [Cfg.NumLinks];
  link_cur_t                         link_cur          [Cfg.NumLinks];
  logic         [  Cfg.NumLinks-1:0] link_reset_active;
  logic         [  Cfg.NumLinks-1:0] page_req;
  logic         [  Cfg.NumLinks-1:0] page_grant;
  page_t                             grant_page;
  logic         [  Cfg.NumLinks-1:0] next_wr_valid;
  next_wr_t                          next_wr           [Cfg.NumLinks];
  logic         [  Cfg.NumLinks-1:0] next_wr_ready;
  logic         [  Cfg.NumLinks-1:0] mem_wr_valid;
  mem_wr_req_t                       mem_wr            [Cfg.NumLinks];
  logic         [  Cfg.NumLinks-1:0] mem_wr_ready;
  logic         [FifoLevelWidth-1:0] fifo_level        [Cfg.NumLinks];
  mem_wr_line_t                      mem_line          [Cfg.NumLinks];
  logic         [  Cfg.NumLinks-1:0] close_valid;
  sec_close_t                        close             [Cfg.NumLinks];
  logic         [  Cfg.NumLinks-1:0] close_ready;

  // PATTERN INJECTOR
  link_in_t                          rx_in             [Cfg.NumLinks];

  tev_pattern_inj #(
      .Cfg(Cfg)
  ) u_pattern_inj (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .ctl          (ctl.inj),
      .exp          (link_cur),
      .ext_in       (link_in),
      .link_out     (rx_in),
      .win_valid    (inj_win_valid),
      .win_req      (inj_win_req),
      .win_ready    (inj_win_ready),
      .win_rsp_valid(inj_win_rsp_valid),
      .win_rsp      (inj_win_rsp),
      .fsm          (fsm.inject)
  );

  for (genvar link = 0; link < Cfg.NumLinks; link++) begin : g_link
    tev_link_rx #(
        .Cfg(Cfg)
    ) u_link_rx (
        .clk          (clk),
        .rst_n        (core_rst_n),
        .in_enable    (fill_done),
        .cap          (ctl.cap[link]),
        .bc_offset    (ctl.bc_offset[link]),
        .orbit_len    (ctl.orbit_len),
        .reset_req    (link_reset_req[link]),
        .reset_active (link_reset_active[link]),
        .link_in      (rx_in[link]),
        .exp          (link_exp[link]),
        .pos          (link_pos[link]),
        .cur          (link_cur[link]),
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
        .mem_line     (mem_line[link]),
        .close_valid  (close_valid[link]),
        .close        (close[link]),
        .close_ready  (close_ready[link]),
        .events       (link_ev[link]),
        .fsm          (fsm.link[link])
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
      .rst_n         (core_rst_n),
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
      .push          (page_push),
      .fsm           (fsm.alloc)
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
      .rst_n       (core_rst_n),
      .wr_valid    (mem_wr_valid),
      .wr_req      (mem_wr),
      .wr_ready    (mem_wr_ready),
      .fifo_level  (fifo_level),
      .wr_line     (mem_line),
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
      .rst_n        (core_rst_n),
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

  assign link_reset_active_mask = link_mask_t'(link_reset_active);

  tev_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (core_rst_n),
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
      .log            (log_entry),
      .log_msg        (log_msg),
      .slot_fsm       (fsm.slot),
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
      .cmd            (bld_cmd),
      .cmd_ready      (cmd_ready),
      .ack_valid      (ack_valid),
      .ack            (ack)
  );

  // EVENT BUILDER
  logic      builder_idle;
  logic      builder_abort;
  logic      out_valid;
  bld_word_t out_word;
  logic      out_ready;

  tev_builder #(
      .Cfg(Cfg)
  ) u_builder (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .reset_req     (builder_reset_req),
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
      .out_ready     (out_ready),
      .out_abort     (builder_abort),
      .fsm_fetch     (fsm.fetch),
      .fsm_lines     (fsm.lines),
      .fsm_pack      (fsm.pack)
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
      .pause    (pause),
      .abort    (rdo_abort || builder_abort),
      .fsm      (fsm.rdo)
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
    stat.link_reset_active    = link_reset_active_mask;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every copy of a link that its parser sees equals the event that the controller's
  // queue holds at the copy's position, the expected event or the one after it, with
  // the bunch counter aligned as the specification gives it.
  localparam int unsigned IndexWidth = $clog2(Cfg.NumSlots);

  for (genvar link = 0; link < Cfg.NumLinks; link++) begin : g_copy_check
    for (genvar copy = 0; copy < 2; copy++) begin : g_copy
      logic    [IndexWidth-1:0] index;
      slot_t                    slot;
      logic    [          12:0] bc_sum;
      bc_cnt_t                  bc_aligned;

      assign index = g_link[link].u_link_rx.at[IndexWidth-1:0] +
          IndexWidth'((copy == 1) != link_cur[link].copy);
      assign slot = link_exp[link].slots[index];
      assign bc_sum = {1'b0, u_ctrl.slot_bc[slot]} + {1'b0, ctl.bc_offset[link]};
      assign bc_aligned = (bc_sum >= {1'b0, ctl.orbit_len}) ?
          bc_cnt_t'(bc_sum - {1'b0, ctl.orbit_len}) : bc_cnt_t'(bc_sum);

      assert property (@(posedge clk) disable iff (!core_rst_n)
          link_cur[link].loaded[copy] |->
          link_cur[link].evt[copy] == u_ctrl.slot_evt[slot] &&
          link_cur[link].bc[copy] == bc_aligned)
      else $error("tev_top: copy %0d of link %0d differs from its queued event", copy, link);
    end
  end
`endif

endmodule
