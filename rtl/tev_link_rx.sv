// Front-end link receiver: checks sections and writes them into paged event memory.
module tev_link_rx #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type link_in_t = tev_pkg::link_in_t,
    parameter type link_exp_t = tev_pkg::link_exp_t,
    parameter type mem_wr_req_t = tev_pkg::mem_wr_req_t,
    parameter type next_wr_t = tev_pkg::next_wr_t,
    parameter type sec_close_t = tev_pkg::sec_close_t
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // configuration, stable while any event is in flight
    input  logic                                                  in_enable,
    input  tev_pkg::sec_len_t                                     cap,
    input  tev_pkg::bc_cnt_t                                      bc_offset,
    input  tev_pkg::bc_cnt_t                                      orbit_len,
    input  logic                                                  reset_req,
    output logic                                                  reset_active,
    // front-end link
    input  link_in_t                                              link_in,
    // expected event
    input  link_exp_t                                             exp,
    output logic                                                  adv,
    // spare refills
    output logic                                                  page_req,
    input  logic                                                  page_grant,
    input  tev_pkg::page_t                                        grant_page,
    // chain writes
    output logic                                                  next_wr_valid,
    output next_wr_t                                              next_wr,
    input  logic                                                  next_wr_ready,
    // line writes
    output logic                                                  mem_wr_valid,
    output mem_wr_req_t                                           mem_wr,
    input  logic                                                  mem_wr_ready,
    output logic                [$clog2(Cfg.LineFifoDepth+1)-1:0] fifo_level,
    // section close
    output logic                                                  close_valid,
    output sec_close_t                                            close,
    input  logic                                                  close_ready,
    // counter pulses
    output tev_pkg::link_ev_t                                     events,
    // state of the section FSM
    output tev_pkg::fsm_state_t                                   fsm
);

  logic                word_valid;
  tev_pkg::link_word_t word_data;
  logic                word_first;
  logic                word_hold;
  logic                word_drop;
  tev_pkg::slot_t      close_slot;
  tev_pkg::sec_flags_t close_flags;
  logic                close_enabled;
  logic                close_data;
  logic                data_valid;
  tev_pkg::sec_len_t   data_len;
  tev_pkg::crc_t       data_crc;
  tev_pkg::sec_flags_t data_flags;
  logic                store_idle;

  // PARSER
  tev_link_parse #(
      .Cfg       (Cfg),
      .link_in_t (link_in_t),
      .link_exp_t(link_exp_t)
  ) u_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_enable    (in_enable),
      .cap          (cap),
      .bc_offset    (bc_offset),
      .orbit_len    (orbit_len),
      .reset_req    (reset_req),
      .reset_active (reset_active),
      .store_idle   (store_idle),
      .link_in      (link_in),
      .exp          (exp),
      .adv          (adv),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .word_first   (word_first),
      .word_hold    (word_hold),
      .word_drop    (word_drop),
      .close_slot   (close_slot),
      .close_flags  (close_flags),
      .close_enabled(close_enabled),
      .close_data   (close_data),
      .data_valid   (data_valid),
      .data_len     (data_len),
      .data_crc     (data_crc),
      .data_flags   (data_flags),
      .events       (events),
      .fsm          (fsm)
  );

  // STORE
  tev_link_store #(
      .Cfg         (Cfg),
      .mem_wr_req_t(mem_wr_req_t),
      .next_wr_t   (next_wr_t),
      .sec_close_t (sec_close_t)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .cap          (cap),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .word_first   (word_first),
      .word_hold    (word_hold),
      .word_drop    (word_drop),
      .close_push   (adv),
      .close_slot   (close_slot),
      .close_flags  (close_flags),
      .close_enabled(close_enabled),
      .close_data   (close_data),
      .data_valid   (data_valid),
      .data_len     (data_len),
      .data_crc     (data_crc),
      .data_flags   (data_flags),
      .idle         (store_idle),
      .page_req     (page_req),
      .page_grant   (page_grant),
      .grant_page   (grant_page),
      .next_wr_valid(next_wr_valid),
      .next_wr      (next_wr),
      .next_wr_ready(next_wr_ready),
      .mem_wr_valid (mem_wr_valid),
      .mem_wr       (mem_wr),
      .mem_wr_ready (mem_wr_ready),
      .fifo_level   (fifo_level),
      .close_valid  (close_valid),
      .close        (close),
      .close_ready  (close_ready)
  );

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property ($fell(reset_active) |-> $past(store_idle))
  else $error("tev_link_rx: link reset ended with lines or closes left");

  assert property (reset_active |-> !adv)
  else $error("tev_link_rx: close during a link reset");

endmodule
