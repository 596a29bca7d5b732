// Builder packer compared from a reset in the first cycle.
module tev_bld_pack_first_reset
  import tev_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         hold,
    input  logic         abort,
    input  logic         prepared,
    input  logic         record_valid,
    input  trig_rec_t    record,
    input  trig_status_t record_status,
    input  link_mask_t   record_mask,
    input  slot_t        record_slot,
    output logic         start,
    output logic         record_release,
    output logic         header_busy,
    input  bld_sec_t     secs          [TevCfgDefault.NumLinks],
    input  logic         lines_done,
    input  logic         rsp_valid,
    input  line_data_t   rsp_line,
    output logic         line_pop,
    output logic         out_valid,
    output bld_word_t    out_word,
    input  logic         out_ready,
    output logic         ack_valid,
    output slot_t        ack_slot,
    output logic         idle,
    input  fsm_state_t   fsm_flip,
    output fsm_state_t   fsm
);

  // RESET
  // The flop starts at its initial value in the proof only.
  logic reset_seen = 1'b0;
  logic proof_rst_n;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  assign proof_rst_n = rst_n && reset_seen;

  // STATE SNAPSHOT
  // The snapshot leaves through an XOR with a free input, so that its port does not
  // take the name of the state register. The register then stays inside the proof
  // and is not cut. Ports equal for every value of fsm_flip mean equal snapshots.
  fsm_state_t pack_fsm;

  assign fsm = pack_fsm ^ fsm_flip;

  tev_bld_pack u_pack (
      .clk           (clk),
      .rst_n         (proof_rst_n),
      .hold          (hold),
      .abort         (abort),
      .prepared      (prepared),
      .record_valid  (record_valid),
      .record        (record),
      .record_status (record_status),
      .record_mask   (record_mask),
      .record_slot   (record_slot),
      .start         (start),
      .record_release(record_release),
      .header_busy   (header_busy),
      .secs          (secs),
      .lines_done    (lines_done),
      .rsp_valid     (rsp_valid),
      .rsp_line      (rsp_line),
      .line_pop      (line_pop),
      .out_valid     (out_valid),
      .out_word      (out_word),
      .out_ready     (out_ready),
      .ack_valid     (ack_valid),
      .ack_slot      (ack_slot),
      .idle          (idle),
      .fsm           (pack_fsm)
  );

endmodule
