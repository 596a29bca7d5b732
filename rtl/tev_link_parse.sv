// Link word parser: header check, section state, CRC and flags of one link.
module tev_link_parse #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type link_in_t = tev_pkg::link_in_t,
    parameter type link_exp_t = tev_pkg::link_exp_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_enable,
    input  tev_pkg::sec_len_t   cap,
    input  tev_pkg::bc_cnt_t    bc_offset,
    input  tev_pkg::bc_cnt_t    orbit_len,
    input  logic                reset_req,
    output logic                reset_active,
    input  logic                store_idle,     // no line, chain write or close left
    input  link_in_t            link_in,
    input  link_exp_t           exp,
    output logic                adv,            // closes the expected event
    output logic                word_valid,
    output tev_pkg::link_word_t word_data,
    output logic                word_first,     // first stored word of a section
    output tev_pkg::slot_t      close_slot,     // close fields, valid with adv
    output tev_pkg::sec_len_t   close_len,
    output tev_pkg::crc_t       close_crc,
    output tev_pkg::sec_flags_t close_flags,
    output logic                close_enabled,
    output tev_pkg::link_ev_t   events
);

  import tev_pkg::*;

  typedef enum logic [2:0] {
    StOut,     // between sections, waiting for a HEADER
    StHeader1, // HEADER seen, waiting for event counter bits 15:0
    StHeader2, // waiting for the bunch counter word
    StBody,    // section open, payload
    StEnd2,    // section open, first END seen
    StReset    // link reset, draining the store
  } state_e;

  state_e            state;
  state_e            state_next;
  logic              in_valid;  // input register
  logic              in_ctrl;
  logic              in_code_err;
  link_word_t        in_data;
  logic              storing;  // open section still stores payload
  logic              storing_next;
  logic       [ 7:0] header_evt_high;
  logic              header_high_ok;  // HEADER bits 11:8 are zero
  logic       [15:0] header_evt_low;
  sec_len_t          sec_len;
  sec_len_t          sec_len_next;
  crc_t              sec_crc;
  crc_t              sec_crc_next;
  sec_flags_t        sec_flags;
  sec_flags_t        sec_flags_next;
  link_ev_t          events_next;
  logic              capture_header;
  logic              capture_evt_low;
  logic              start_section;
  crc_t              close_crc_base;

  // INPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= link_in.valid && in_enable && !reset_active;
    end
  end

  always_ff @(posedge clk) begin
    in_ctrl     <= link_in.ctrl;
    in_code_err <= link_in.code_err;
    in_data     <= link_in.data;
  end

  // WORD CLASS
  logic [3:0] kind;
  logic       word_header;
  logic       word_end;
  logic       word_unexpected;
  logic       word_payload;
  logic       word_control;  // any control word but IDLE

  assign kind            = in_data[15:12];
  assign word_control    = in_valid && in_ctrl && kind != CTRL_IDLE;
  assign word_header     = word_control && kind == CTRL_HEADER;
  assign word_end        = word_control && kind == CTRL_END;
  assign word_unexpected = word_control && !word_header && !word_end;
  assign word_payload    = in_valid && !in_ctrl;

  // HEADER CHECK
  // The header bunch counter is mapped back by the link offset and compared with the
  // trigger's. For counters below orbit_len this equals the forward rule
  // (trigger + offset, reduced once by orbit_len) and needs one subtractor.
  logic [23:0] header_evt;
  logic [11:0] header_bc;
  logic        header_bc_ok;
  logic [11:0] header_bc_back;
  logic        match_expected;
  logic        bc_matches_expected;
  logic        match_next;

  assign header_evt = {header_evt_high, header_evt_low};
  assign header_bc = in_data[11:0];
  assign header_bc_ok = in_data[15:12] == 4'h0 && header_bc < orbit_len;
  assign header_bc_back = (header_bc >= bc_offset) ? header_bc - bc_offset
                                                    : header_bc + (orbit_len - bc_offset);

  assign match_expected = exp.valid && header_high_ok && header_evt == exp.evt;
  assign bc_matches_expected = header_bc_ok && header_bc_back == exp.bc;
  assign match_next = exp.valid && exp.next_valid && header_high_ok &&
      header_evt == exp.next_evt && header_bc_ok && header_bc_back == exp.next_bc;

  // SECTION STATE
  logic in_section;
  logic expected_overdue;  // closes without waiting for the input

  assign in_section = state == StBody || state == StEnd2;
  assign expected_overdue = exp.valid && (!exp.enabled || exp.timed_out);

  always_comb begin
    state_next      = state;
    storing_next    = storing;
    sec_len_next    = sec_len;
    sec_crc_next    = sec_crc;
    sec_flags_next  = sec_flags;
    capture_header  = 1'b0;
    capture_evt_low = 1'b0;
    start_section   = 1'b0;
    adv             = 1'b0;
    close_len       = sec_len;
    close_crc_base  = sec_crc;
    close_flags     = sec_flags;
    close_enabled   = 1'b1;
    word_valid      = 1'b0;
    events_next     = '0;

    unique case (state)
      StReset: begin
        if (store_idle) begin
          state_next = StOut;
        end
      end

      StBody, StEnd2: begin
        if (!exp.enabled) begin
          // Only after an ahead-by-one header into an event outside the link mask,
          // whose header is then counted as stray.
          adv                        = 1'b1;
          close_len                  = '0;
          close_crc_base             = tev_crc_pkg::Crc32Init;
          close_flags                = '0;
          close_enabled              = 1'b0;
          events_next[LINK_EV_STRAY] = 1'b1;
          capture_header             = word_header && !reset_req;
          if (reset_req) begin
            state_next = StReset;
          end else begin
            state_next = word_header ? StHeader1 : StOut;
          end
        end else if (reset_req) begin
          adv = 1'b1;
          close_flags[FLAG_RESET] = 1'b1;
          state_next = StReset;
        end else if (word_header) begin
          adv = 1'b1;
          close_flags[FLAG_NO_END] = 1'b1;
          capture_header = 1'b1;
          state_next = StHeader1;
        end else if (state == StEnd2 && word_end) begin
          adv        = 1'b1;
          state_next = StOut;
        end else if (exp.timed_out) begin
          adv = 1'b1;
          close_flags[FLAG_TIMEOUT] = 1'b1;
          events_next[LINK_EV_STRAY] = word_payload || word_control;
          state_next = StOut;
        end else begin
          if (exp.rejected) begin
            storing_next = 1'b0;
          end
          if (state == StBody) begin
            if (word_payload && storing && !exp.rejected) begin
              if (sec_len == cap) begin
                sec_flags_next[FLAG_TRUNCATED] = 1'b1;
                storing_next = 1'b0;
              end else begin
                word_valid   = 1'b1;
                sec_len_next = sec_len + 1'b1;
                sec_crc_next = tev_crc_pkg::crc32_update16(sec_crc, in_data);
                if (in_code_err) begin
                  sec_flags_next[FLAG_CODE_ERR] = 1'b1;
                  events_next[LINK_EV_CODE_ERR] = 1'b1;
                end
              end
            end else if (word_end) begin
              state_next = StEnd2;
            end else if (word_unexpected) begin
              sec_flags_next[FLAG_UNEXP_CTRL] = 1'b1;
            end
          end else if (word_payload || word_unexpected) begin
            sec_flags_next[FLAG_UNEXP_CTRL] = 1'b1;
          end
        end
      end

      StOut, StHeader1, StHeader2: begin
        if (reset_req) begin
          state_next = StReset;
        end else begin
          if (expected_overdue) begin
            adv                       = 1'b1;
            close_len                 = '0;
            close_crc_base            = tev_crc_pkg::Crc32Init;
            close_flags               = '0;
            close_flags[FLAG_MISSING] = exp.enabled;
            close_enabled             = exp.enabled;
          end
          if (word_header) begin
            // A HEADER abandons a header in progress.
            events_next[LINK_EV_STRAY] = state != StOut;
            capture_header = 1'b1;
            state_next = StHeader1;
          end else if (word_control) begin
            events_next[LINK_EV_STRAY] = 1'b1;
            state_next = StOut;
          end else if (word_payload) begin
            if (state == StHeader1) begin
              capture_evt_low = 1'b1;
              state_next = StHeader2;
            end else if (state == StOut) begin
              events_next[LINK_EV_STRAY] = 1'b1;
            end else if (match_expected && !expected_overdue) begin
              start_section = 1'b1;
              sec_flags_next = '0;
              sec_flags_next[FLAG_BC_MISMATCH] = !bc_matches_expected;
              events_next[LINK_EV_HDR_BC] = !bc_matches_expected;
            end else if (match_next) begin
              // Ahead by one: the expected event closes empty unless it closes as
              // overdue in this same cycle.
              if (!expected_overdue) begin
                adv                       = 1'b1;
                close_len                 = '0;
                close_crc_base            = tev_crc_pkg::Crc32Init;
                close_flags               = '0;
                close_flags[FLAG_MISSING] = 1'b1;
              end
              start_section  = 1'b1;
              sec_flags_next = '0;
            end else begin
              events_next[LINK_EV_STRAY] = 1'b1;
              state_next = StOut;
            end
          end
        end
      end
    endcase

    // A reject is applied word by word. The header of a rejected event is still
    // matched, so its data is consumed rather than counted as stray, and its section
    // closes on the END pair with whatever was stored before the reject.
    if (start_section) begin
      state_next   = StBody;
      storing_next = 1'b1;
      sec_len_next = '0;
      sec_crc_next = tev_crc_pkg::Crc32Init;
    end

    if (adv) begin
      events_next[LINK_EV_SECTION]   = close_enabled;
      events_next[LINK_EV_TRUNCATED] = close_flags[FLAG_TRUNCATED];
      events_next[LINK_EV_TIMEOUT]   = close_flags[FLAG_TIMEOUT];
      events_next[LINK_EV_MISSING]   = close_flags[FLAG_MISSING];
      events_next[LINK_EV_NO_END]    = close_flags[FLAG_NO_END];
    end
  end

  // CLOSE FIELDS
  assign close_slot = exp.slot;
  assign close_crc = tev_crc_pkg::crc32_final(
      tev_crc_pkg::crc32_update16(tev_crc_pkg::crc32_update16(close_crc_base, EndWord), EndWord)
  );

  assign word_data = in_data;
  assign word_first = sec_len == '0;
  assign reset_active = state == StReset;

  // STATE REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= StOut;
      storing   <= 1'b0;
      sec_len   <= '0;
      sec_flags <= '0;
      events    <= '0;
    end else begin
      state     <= state_next;
      storing   <= storing_next;
      sec_len   <= sec_len_next;
      sec_flags <= sec_flags_next;
      events    <= events_next;
    end
  end

  always_ff @(posedge clk) begin
    sec_crc <= sec_crc_next;
    if (capture_header) begin
      header_evt_high <= in_data[7:0];
      header_high_ok  <= in_data[11:8] == 4'h0;
    end
    if (capture_evt_low) begin
      header_evt_low <= in_data;
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (adv |-> exp.valid)
  else $error("tev_link_parse: adv without an expected event");

  assert property (in_section |-> exp.valid)
  else $error("tev_link_parse: section open without an expected event");

  // In the cycle after adv the expected event is the next queue entry, so two
  // closes in a row never name one slot.
  assert property (adv ##1 adv |-> exp.slot != $past(exp.slot))
  else $error("tev_link_parse: two closes of one queue entry");

  assert property (cap != '0 && 32'(cap) <= Cfg.MaxCapWords)
  else $error("tev_link_parse: cap outside 1 to MaxCapWords");

  assert property (sec_len <= cap)
  else $error("tev_link_parse: section longer than the cap");

  assert property (!(word_valid && adv))
  else $error("tev_link_parse: word stored in the cycle of a close");

  assert property (reset_active |-> !word_valid && !adv)
  else $error("tev_link_parse: section activity during a link reset");

endmodule
