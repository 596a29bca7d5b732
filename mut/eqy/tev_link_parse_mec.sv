// Link parser behind the expected-event rules that the MEC guarantees.
module tev_link_parse_mec
  import tev_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_enable,
    input  sec_len_t   cap,
    input  bc_cnt_t    orbit_len,
    input  logic       reset_req,
    output logic       reset_active,
    input  logic       store_idle,
    input  link_in_t   link_in,
    input  link_cur_t  exp,
    input  logic       adv_flip,
    output logic       adv,
    output logic       word_valid,
    output link_word_t word_data,
    output logic       word_first,
    output logic       word_hold,
    output logic       word_drop,
    output slot_t      close_slot,
    output sec_flags_t close_flags,
    output logic       close_enabled,
    output logic       close_data,
    output logic       data_valid,
    output sec_len_t   data_len,
    output crc_t       data_crc,
    output sec_flags_t data_flags,
    output link_ev_t   events,
    input  fsm_state_t fsm_flip,
    output fsm_state_t fsm
);

  // RESET
  // Both designs are compared from a reset in the first cycle. The flop starts at
  // its initial value in the proof only.
  logic reset_seen = 1'b0;
  logic proof_rst_n;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  assign proof_rst_n = rst_n && reset_seen;

  // OUTPUTS SEEN INSIDE
  // The state snapshot and adv leave through an XOR with a free input, so that a
  // port does not take the name of the state register or of the adv net that the
  // MEC rules read back. Both then stay inside the proof and are not cut. Ports
  // equal for every value of the free inputs mean equal outputs.
  fsm_state_t parse_fsm;
  logic       parse_adv;

  assign fsm = parse_fsm ^ fsm_flip;
  assign adv = parse_adv ^ adv_flip;

  // EXPECTED EVENT
  // The link pointer of the MEC moves only with adv and the queue tail only grows.
  // So the expected event stays valid until adv, the entry behind it becomes valid
  // with adv, and the reject flag, set once by the L2 decision of the slot, does not
  // fall before adv. The entry behind keeps its reject flag when adv makes it the
  // expected event. Inputs that break a rule are mapped onto ones that keep it.
  link_cur_t mec_exp;
  logic      mec_valid_held;
  logic      mec_rejected_held;

  always_comb begin
    mec_exp          = exp;
    mec_exp.valid    = exp.valid || mec_valid_held;
    mec_exp.rejected = exp.rejected || mec_rejected_held;
  end

  always_ff @(posedge clk or negedge proof_rst_n) begin
    if (!proof_rst_n) begin
      mec_valid_held    <= 1'b0;
      mec_rejected_held <= 1'b0;
    end else begin
      mec_valid_held <= mec_exp.valid && (!parse_adv || mec_exp.next_valid);
      mec_rejected_held <= mec_exp.valid &&
          (parse_adv ? mec_exp.next_valid && mec_exp.next_rejected : mec_exp.rejected);
    end
  end

  tev_link_parse u_parse (
      .clk          (clk),
      .rst_n        (proof_rst_n),
      .in_enable    (in_enable),
      .cap          (cap),
      .orbit_len    (orbit_len),
      .reset_req    (reset_req),
      .reset_active (reset_active),
      .store_idle   (store_idle),
      .link_in      (link_in),
      .exp          (mec_exp),
      .adv          (parse_adv),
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
      .fsm          (parse_fsm)
  );

endmodule
