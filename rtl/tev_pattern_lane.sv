// Pattern injector lane: plays the front end of one link from its pattern RAM.
module tev_pattern_lane #(
    parameter type link_in_t = tev_pkg::link_in_t,
    parameter type link_cur_t = tev_pkg::link_cur_t,
    localparam int unsigned PatternWords = 256,
    localparam int unsigned PatternAddrWidth = $clog2(PatternWords)
) (
    input logic clk,
    input logic rst_n,
    input tev_pkg::inj_ctl_t ctl,
    /* verilator lint_off UNUSEDSIGNAL */
    input link_cur_t exp,  // the lane plays only the expected event
    /* verilator lint_on UNUSEDSIGNAL */
    input link_in_t ext_in,
    output link_in_t link_out,
    // pattern RAM port of the register window, served in every cycle
    input logic host_en,
    input logic host_write,
    input logic [PatternAddrWidth-1:0] host_addr,
    input tev_pkg::link_word_t host_wdata,
    output tev_pkg::link_word_t host_rdata,
    output tev_pkg::fsm_state_t fsm
);

  import tev_pkg::*;

  typedef enum logic [FsmWidth-1:0] {
    StOut     = 4'd0,
    StHeader  = 4'd1,
    StEvent   = 4'd2,
    StBunch   = 4'd3,
    StPayload = 4'd4,
    StGap     = 4'd5,
    StEnd1    = 4'd6,
    StEnd2    = 4'd7
  } state_e;

  localparam logic [3:0] BadNibble = 4'hF;

  typedef logic [PatternAddrWidth-1:0] pattern_addr_t;

  state_e                             state;
  state_e                             state_next;
  logic          [InjLengthWidth-1:0] remaining;  // payload words still to send
  logic          [InjLengthWidth-1:0] remaining_next;
  pattern_addr_t                      word_index;  // next payload word, modulo 256
  pattern_addr_t                      word_index_next;
  logic          [  InjIdleWidth-1:0] idle_words;
  logic          [  InjIdleWidth-1:0] idle_left;
  logic          [  InjIdleWidth-1:0] idle_left_next;
  logic                               code_err_pending;
  logic                               bad_header;
  logic                               drop_end;
  logic                               played;
  slot_t                              played_slot;
  logic                               played_copy;  // copy select at the start
  logic                               data_ready;  // rdata holds word_index
  logic                               start;
  logic                               send_payload;
  link_word_t                         ram_rdata;

  // EVENT TRACKING
  // The expected event is identified by its slot. A slot cannot come back as the
  // expected event without the link first moving past it, so a change of slot or an
  // invalid cycle in between marks a new event.
  logic                               exp_played;
  logic                               exp_unchanged;

  assign exp_unchanged = exp.valid && exp.slot == played_slot;
  assign exp_played = played && exp_unchanged;
  assign start = state == StOut && ctl.self_test && exp.valid && exp.enabled &&
      !exp.timed_out && !exp_played && exp.ready;

  // BUNCH WORD GUARD
  // exp.valid and exp.slot come from the MEC queue through the receiver in the same
  // cycle, so the guard nibble is not taken from them. played holds whether the
  // expected event stayed the played one up to the cycle before, and a close in
  // that cycle shows as a change of exp.copy, which is a flop of the receiver.
  logic bunch_bad;

  assign bunch_bad = bad_header || !played || exp.copy != played_copy;

  // PLAYED EVENT
  // The link's copy of the expected event, with the bunch counter already aligned
  evt_cnt_t exp_evt;
  bc_cnt_t  exp_bc;

  assign exp_evt = exp.evt[exp.copy];
  assign exp_bc  = exp.bc[exp.copy];

  // SECTION SEQUENCE
  logic section_done;  // last payload word or idle word of the section

  always_comb begin
    state_next      = state;
    remaining_next  = remaining;
    word_index_next = word_index;
    idle_left_next  = idle_left;
    send_payload    = 1'b0;
    section_done    = 1'b0;

    case (state)
      StOut: begin
        if (start) begin
          state_next     = StHeader;
          remaining_next = ctl.length;
        end
      end
      StHeader: state_next = StEvent;
      StEvent:  state_next = StBunch;
      StBunch: begin
        section_done = remaining == '0;
        state_next   = StPayload;
      end
      StPayload: begin
        if (data_ready) begin
          send_payload    = 1'b1;
          remaining_next  = remaining - 1'b1;
          word_index_next = word_index + 1'b1;
          if (idle_words != '0) begin
            idle_left_next = idle_words;
            state_next     = StGap;
          end else begin
            section_done = remaining == InjLengthWidth'(1'b1);
          end
        end
      end
      StGap: begin
        idle_left_next = idle_left - 1'b1;
        if (idle_left == InjIdleWidth'(1'b1)) begin
          section_done = remaining == '0;
          state_next   = StPayload;
        end
      end
      StEnd1:   state_next = StEnd2;
      StEnd2:   state_next = StOut;
      default:  state_next = StOut;
    endcase

    if (section_done) begin
      state_next = drop_end ? StOut : StEnd1;
    end
  end

  // PATTERN RAM
  // The register window always gets the RAM. A payload read that meets it is
  // repeated in the next cycle, and the lane sends an IDLE word meanwhile.
  logic          lane_read;
  logic          ram_en;
  pattern_addr_t ram_addr;

  assign lane_read = state_next == StPayload && !host_en;
  assign ram_en    = host_en || lane_read;
  assign ram_addr  = host_en ? host_addr : word_index_next;

  tev_ram_sp #(
      .Words(PatternWords),
      .Width(LinkWordWidth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (host_en && host_write),
      .addr (ram_addr),
      .wdata(host_wdata),
      .wmask('1),
      .rdata(ram_rdata)
  );

  assign host_rdata = ram_rdata;

  // OUTPUT WORD
  always_comb begin
    link_out = '0;
    case (state)
      StOut: begin
        if (!ctl.self_test) begin
          link_out = ext_in;
        end
      end
      StHeader: begin
        link_out.valid = 1'b1;
        link_out.ctrl  = 1'b1;
        link_out.data  = {CTRL_HEADER, bad_header ? BadNibble : 4'h0, exp_evt[23:16]};
      end
      StEvent: begin
        link_out.valid = 1'b1;
        link_out.data  = exp_evt[15:0];
      end
      StBunch: begin
        link_out.valid = 1'b1;
        link_out.data  = {bunch_bad ? BadNibble : 4'h0, exp_bc};
      end
      StPayload: begin
        link_out.valid = 1'b1;
        if (data_ready) begin
          link_out.code_err = code_err_pending;
          link_out.data     = ram_rdata;
        end else begin
          link_out.ctrl = 1'b1;
        end
      end
      StGap: begin
        link_out.valid = 1'b1;
        link_out.ctrl  = 1'b1;
      end
      StEnd1, StEnd2: begin
        link_out.valid = 1'b1;
        link_out.ctrl  = 1'b1;
        link_out.data  = EndWord;
      end
      default: link_out = '0;
    endcase
  end

  assign fsm = state;

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= StOut;
      remaining        <= '0;
      word_index       <= '0;
      idle_words       <= '0;
      idle_left        <= '0;
      code_err_pending <= 1'b0;
      bad_header       <= 1'b0;
      drop_end         <= 1'b0;
      played           <= 1'b0;
      played_slot      <= '0;
      played_copy      <= 1'b0;
      data_ready       <= 1'b0;
    end else begin
      state      <= state_next;
      remaining  <= remaining_next;
      word_index <= word_index_next;
      idle_left  <= idle_left_next;
      data_ready <= lane_read;

      // section settings
      if (start) begin
        word_index       <= '0;
        idle_words       <= ctl.idle;
        code_err_pending <= ctl.code_err;
        bad_header       <= ctl.bad_header;
        drop_end         <= ctl.drop_end;
        played           <= 1'b1;
        played_slot      <= exp.slot;
        played_copy      <= exp.copy;
      end else begin
        if (send_payload) begin
          code_err_pending <= 1'b0;
        end
        if (!exp_unchanged) begin
          played <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (state inside {StOut, StHeader, StEvent, StBunch, StPayload, StGap, StEnd1,
                                 StEnd2})
  else $error("tev_pattern_lane: illegal state");

  assert property (state == StPayload |-> remaining != '0)
  else $error("tev_pattern_lane: payload state with no word left");

  assert property (state == StGap |-> idle_left != '0)
  else $error("tev_pattern_lane: gap state with no idle word left");

  assert property (data_ready |-> state == StPayload)
  else $error("tev_pattern_lane: RAM word read outside the payload");

  assert property (state != StOut |-> link_out.valid)
  else $error("tev_pattern_lane: gap in a played section");

  assert property (state != StOut |-> !link_out.ctrl || link_out.data[15:12] != 4'(CTRL_HEADER) ||
                   state == StHeader)
  else $error("tev_pattern_lane: HEADER word inside a played section");

  assert property (state == StPayload && !data_ready |=> data_ready || $past(host_en))
  else $error("tev_pattern_lane: payload read not retried");

  assert property (start |=> state == StHeader ##1 state == StEvent ##1 state == StBunch)
  else $error("tev_pattern_lane: header words not sent back to back");

  // The header words of the played event come from a loaded copy.
  assert property (state inside {StHeader, StEvent, StBunch} && exp_unchanged |->
                   exp.loaded[exp.copy])
  else $error("tev_pattern_lane: header word sent without the copy of its event");

  assert property (state == StOut && ctl.self_test |-> !link_out.valid)
  else $error("tev_pattern_lane: link input passed through in self-test");

  // The guard of the bunch word is decided in the cycle before it, except for a
  // close in that cycle, and still follows the expected event of its own cycle.
  assert property (state == StEvent && (bad_header || !exp_unchanged) |=> bunch_bad)
  else $error("tev_pattern_lane: bunch guard not decided in the cycle before");

  assert property (state == StEvent && exp_unchanged && !bad_header |=> $changed(
      exp.copy
  ) == bunch_bad)
  else $error("tev_pattern_lane: bunch guard set without a close");

  assert property (state == StBunch |-> bunch_bad == (bad_header || !exp_unchanged))
  else $error("tev_pattern_lane: bunch guard differs from the expected event");

endmodule
