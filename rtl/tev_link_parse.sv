// Link word parser: header check, section state, CRC and flags of one link.
module tev_link_parse #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type link_in_t = tev_pkg::link_in_t,
    parameter type link_cur_t = tev_pkg::link_cur_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_enable,
    input  tev_pkg::sec_len_t   cap,
    input  tev_pkg::bc_cnt_t    orbit_len,
    input  logic                reset_req,
    output logic                reset_active,
    input  logic                store_idle,     // no line, chain write or close left
    input  link_in_t            link_in,
    // the lane's start condition is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_cur_t           exp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                adv,            // closes the expected event
    output logic                next_wait,      // the check goes on waiting for the next copy
    output logic                word_valid,
    output tev_pkg::link_word_t word_data,
    output logic                word_first,     // first stored word of a section
    output logic                word_hold,      // held words of a waiting header check
    output logic                word_drop,      // discard the held words
    output tev_pkg::slot_t      close_slot,     // close fields, valid with adv
    output tev_pkg::sec_flags_t close_flags,
    output logic                close_enabled,
    output logic                close_data,     // the section stored words
    output logic                data_valid,     // close line of the last close with data
    output tev_pkg::sec_len_t   data_len,
    output tev_pkg::crc_t       data_crc,
    output tev_pkg::sec_flags_t data_flags,
    output tev_pkg::link_ev_t   events,
    output tev_pkg::fsm_state_t fsm
);

  import tev_pkg::*;

  localparam int unsigned HeldMax = WordsPerLine;  // words a waiting check can hold
  localparam int unsigned CheckWordsWidth = 3;
  localparam int unsigned DebtWidth = 4;

  typedef enum logic [2:0] {
    StOut     = 3'd0,  // between sections, waiting for a HEADER
    StHeader1 = 3'd1,  // HEADER seen, waiting for event counter bits 15:0
    StHeader2 = 3'd2,  // waiting for the bunch counter word
    StBody    = 3'd3,  // section open, payload
    StEnd2    = 3'd4,  // section open, first END seen
    StOwed    = 3'd5,  // END pair seen while the header check waits
    StReset   = 3'd6   // link reset, draining the store
  } state_e;

  typedef enum logic [1:0] {
    VerdictNone,
    VerdictWait,
    VerdictOpen,
    VerdictStray
  } verdict_e;

  typedef logic [CheckWordsWidth-1:0] check_words_t;
  typedef logic [DebtWidth-1:0] debt_t;

  typedef struct packed {
    logic [7:0] evt_high;
    logic       high_ok;
  } header_high_t;

  typedef struct packed {
    bc_cnt_t bunch;
    logic    ok;
  } header_bc_t;

  state_e              state;
  state_e              state_next;
  logic                check;  // header check waiting, section words held
  logic                check_next;
  logic                found;  // section close held back a cycle, or link reset drained
  logic                found_next;
  logic                storing;
  logic                storing_next;
  logic         [ 7:0] header_evt_high;
  logic                header_high_ok;  // HEADER bits 11:8 are zero
  logic         [15:0] header_evt_low;
  bc_cnt_t             header_bc;
  logic                header_bc_ok;
  sec_len_t            sec_len;
  sec_len_t            sec_len_next;
  crc_t                sec_crc;
  crc_t                sec_crc_next;
  sec_flags_t          sec_flags;
  sec_flags_t          sec_flags_next;
  check_words_t        check_words;  // words taken while the check waits
  check_words_t        check_words_next;
  check_words_t        held_code;  // held words with code_err
  check_words_t        held_code_next;
  debt_t               stray_debt;  // counts not yet pulsed
  debt_t               code_debt;
  logic         [ 1:0] finish;  // END words being added to the CRC of a close
  logic         [ 1:0] finish_next;
  link_ev_t            events_next;
  logic                capture_header;
  logic                capture_evt_low;
  logic                capture_bc;
  logic                hdr_bc_event;

  // INPUT REGISTER
  logic                in_valid;
  logic                in_ctrl;
  logic                in_code_err;
  link_word_t          in_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= link_in.valid && in_enable;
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
  logic       word_counted;  // any word but IDLE

  assign kind            = in_data[15:12];
  assign word_control    = in_valid && in_ctrl && kind != CTRL_IDLE;
  assign word_header     = word_control && kind == CTRL_HEADER;
  assign word_end        = word_control && kind == CTRL_END;
  assign word_unexpected = word_control && !word_header && !word_end;
  assign word_payload    = in_valid && !in_ctrl;
  assign word_counted    = word_control || word_payload;

  // HEADER CHECK
  // The header is compared with both copies, and the copy of the expected event
  // selects the results. The copies hold the bunch counter already aligned.
  bc_cnt_t        bunch_word;
  logic           bunch_ok;
  logic    [23:0] header_evt;
  bc_cnt_t        check_bc;
  logic           check_bc_ok;
  logic           header_ok;
  logic    [ 1:0] evt_match;
  logic    [ 1:0] bc_match;
  logic           exp_known;  // copy of the expected event loaded
  logic           next_known;
  logic           evt_is_expected;
  logic           evt_is_next;
  logic           bc_is_expected;
  logic           bc_is_next;
  logic           skip;  // the expected event closes without a section
  logic           open_rejected;  // the event of the section that the check opens

  assign bunch_word = in_data[11:0];
  assign bunch_ok = in_data[15:12] == 4'h0 && bunch_word < orbit_len;

  assign header_evt = {header_evt_high, header_evt_low};
  assign check_bc = (state == StHeader2) ? bunch_word : header_bc;
  assign check_bc_ok = (state == StHeader2) ? bunch_ok : header_bc_ok;
  assign header_ok = header_high_ok && check_bc_ok;

  for (genvar j = 0; j < 2; j++) begin : g_match
    assign evt_match[j] = header_evt == exp.evt[j];
    assign bc_match[j]  = check_bc == exp.bc[j];
  end

  assign exp_known = exp.loaded[exp.copy];
  assign next_known = exp.loaded[!exp.copy];
  assign evt_is_expected = evt_match[exp.copy];
  assign evt_is_next = exp.next_valid && evt_match[!exp.copy];
  assign bc_is_expected = bc_match[exp.copy];
  assign bc_is_next = bc_match[!exp.copy];
  assign skip = exp.valid && (!exp.enabled || exp.timed_out);

  // CRC
  // One 16-bit step serves the payload and, in the two cycles after a close with
  // data, the two END words. The next section stores no word before then.
  crc_t crc_step;

  assign crc_step = tev_crc_pkg::crc32_update16(sec_crc, (finish != '0) ? EndWord : in_data);

  // SECTION STATE
  verdict_e         verdict;
  logic             checking;
  logic             open_bc_mismatch;
  logic             skip_close;
  logic             missing_close;
  logic             ahead;  // header ahead by one, the next event's section opens
  logic             close_later;  // the opened section ends, and closes in the next cycle
  logic             section_end;
  logic             abandon;  // a waiting check gives up, its header is stray
  logic             wait_next;  // the verdict waits for the copy of the event after
  sec_len_t         base_len;  // section after the check of this cycle
  crc_t             base_crc;
  sec_flags_t       base_flags;
  logic             base_storing;
  logic       [4:0] stray_add;
  logic       [3:0] code_add;

  assign checking = check || (state == StHeader2 && word_payload);

  always_comb begin
    state_next       = state;
    check_next       = check;
    found_next       = state == StReset && store_idle && !found;
    storing_next     = storing;
    check_words_next = check_words;
    held_code_next   = held_code;
    finish_next      = (finish == 2'd1) ? 2'd2 : 2'd0;
    capture_header   = 1'b0;
    capture_evt_low  = 1'b0;
    capture_bc       = 1'b0;
    adv              = 1'b0;
    skip_close       = 1'b0;
    missing_close    = 1'b0;
    ahead            = 1'b0;
    close_later      = 1'b0;
    section_end      = 1'b0;
    abandon          = 1'b0;
    wait_next        = 1'b0;
    word_valid       = 1'b0;
    word_drop        = 1'b0;
    verdict          = VerdictNone;
    open_bc_mismatch = 1'b0;
    stray_add        = '0;
    code_add         = '0;
    hdr_bc_event     = 1'b0;
    base_len         = sec_len;
    base_crc         = sec_crc;
    base_flags       = sec_flags;
    base_storing     = storing;

    // CHECK
    // A header is compared with the first expected event that does not close at
    // once. Such events close one per cycle and need no copy, and the words that
    // arrive meanwhile are held in the line assembly until the check is made. The
    // check also waits while a copy it reads is still on its way.
    if (checking && !reset_req) begin
      if (!header_ok) begin
        verdict = VerdictStray;
      end else if (!exp.valid) begin
        verdict = VerdictStray;
      end else if (skip) begin
        skip_close = 1'b1;
        verdict    = exp.next_valid ? VerdictWait : VerdictStray;
      end else if (!exp_known) begin
        verdict = VerdictWait;
      end else if (evt_is_expected) begin
        verdict          = VerdictOpen;
        open_bc_mismatch = !bc_is_expected;
      end else if (exp.next_valid && !next_known) begin
        verdict   = VerdictWait;
        wait_next = 1'b1;
      end else if (evt_is_next && bc_is_next) begin
        // Ahead by one: the MISSING close is the close of this cycle, and the section
        // opens for the event that becomes expected. That event is never past its
        // deadline here, because deadlines come in queue order.
        missing_close = 1'b1;
        ahead         = 1'b1;
        verdict       = exp.next_enabled ? VerdictOpen : VerdictStray;
      end else begin
        verdict = VerdictStray;
      end
    end else if (!reset_req && skip && !found &&
                 (state == StOut || state == StHeader1 || state == StHeader2)) begin
      skip_close = 1'b1;
    end
    open_rejected = ahead ? exp.next_rejected : exp.rejected;

    // A confirmed check releases the held words, or drops them if the event is
    // already rejected, as if the reject had come before the header.
    if (check && verdict == VerdictOpen) begin
      if (open_rejected) begin
        word_drop                  = sec_len != '0;
        base_len                   = '0;
        base_crc                   = tev_crc_pkg::Crc32Init;
        base_flags[FLAG_CODE_ERR]  = 1'b0;
        base_flags[FLAG_TRUNCATED] = 1'b0;
        base_storing               = 1'b0;
      end else begin
        code_add = code_add + 4'(held_code);
      end
      base_flags[FLAG_BC_MISMATCH] = open_bc_mismatch;
    end
    if (verdict == VerdictOpen) begin
      hdr_bc_event = open_bc_mismatch;
    end
    sec_len_next   = base_len;
    sec_crc_next   = base_crc;
    sec_flags_next = base_flags;

    case (state)
      StReset: begin
        stray_add = stray_add + 5'(word_counted);
        if (found) begin
          state_next = StOut;
        end
      end

      StOut, StHeader1, StHeader2: begin
        if (reset_req) begin
          stray_add  = stray_add + 5'(word_counted);
          state_next = StReset;
        end else if (state == StHeader2 && word_payload) begin
          capture_bc = 1'b1;
          if (verdict == VerdictStray) begin
            stray_add  = stray_add + 5'd1;
            state_next = StOut;
          end else begin
            state_next                       = StBody;
            check_next                       = verdict == VerdictWait;
            storing_next                     = 1'b1;
            sec_len_next                     = '0;
            sec_crc_next                     = tev_crc_pkg::Crc32Init;
            sec_flags_next                   = '0;
            sec_flags_next[FLAG_BC_MISMATCH] = open_bc_mismatch;
            check_words_next                 = '0;
            held_code_next                   = '0;
          end
        end else if (word_header) begin
          // A HEADER abandons a header in progress.
          stray_add      = stray_add + 5'(state != StOut);
          capture_header = 1'b1;
          state_next     = StHeader1;
        end else if (word_control) begin
          // an interrupted header and the control word are both discarded
          stray_add  = stray_add + ((state != StOut) ? 5'd2 : 5'd1);
          state_next = StOut;
        end else if (word_payload) begin
          if (state == StHeader1) begin
            capture_evt_low = 1'b1;
            state_next      = StHeader2;
          end else begin
            stray_add = stray_add + 5'd1;
          end
        end
      end

      StBody, StEnd2, StOwed: begin
        if (reset_req) begin
          stray_add = stray_add + 5'(word_counted);
          if (check) begin
            abandon = 1'b1;
          end else begin
            adv                        = 1'b1;
            sec_flags_next[FLAG_RESET] = 1'b1;
          end
          check_next = 1'b0;
          state_next = StReset;
        end else if (check && verdict == VerdictStray) begin
          // The waiting check failed: the section was a stray header.
          abandon    = 1'b1;
          check_next = 1'b0;
          if (word_header) begin
            capture_header = 1'b1;
            state_next     = StHeader1;
          end else begin
            stray_add  = stray_add + 5'(word_counted);
            state_next = StOut;
          end
        end else if (check && verdict == VerdictWait) begin
          if (word_counted && !word_header && state != StOwed) begin
            check_words_next = check_words + 1'b1;
          end
          if (word_header || (word_counted && state != StOwed && check_words == '1)) begin
            abandon        = 1'b1;
            check_next     = 1'b0;
            stray_add      = stray_add + 5'(!word_header);
            capture_header = word_header;
            state_next     = word_header ? StHeader1 : StOut;
          end else if (state == StOwed) begin
            stray_add = stray_add + 5'(word_counted);
          end else if (state == StBody) begin
            if (word_payload && base_storing) begin
              if (sec_len == cap) begin
                sec_flags_next[FLAG_TRUNCATED] = 1'b1;
                storing_next = 1'b0;
              end else if (32'(sec_len) == HeldMax) begin
                abandon    = 1'b1;
                check_next = 1'b0;
                stray_add  = stray_add + 5'd1;
                state_next = StOut;
              end else begin
                word_valid   = 1'b1;
                sec_len_next = sec_len + 1'b1;
                sec_crc_next = crc_step;
                if (in_code_err) begin
                  sec_flags_next[FLAG_CODE_ERR] = 1'b1;
                  held_code_next = held_code + 1'b1;
                end
              end
            end else if (word_end) begin
              state_next = StEnd2;
            end else if (word_unexpected) begin
              sec_flags_next[FLAG_UNEXP_CTRL] = 1'b1;
            end
          end else if (word_end) begin
            state_next = StOwed;
          end else if (word_payload || word_unexpected) begin
            sec_flags_next[FLAG_UNEXP_CTRL] = 1'b1;
          end
        end else if (state == StOwed) begin
          // confirmed in this cycle: the section closes on its END pair
          section_end = 1'b1;
          check_next  = 1'b0;
          if (word_header) begin
            capture_header = 1'b1;
            state_next     = StHeader1;
          end else begin
            stray_add  = stray_add + 5'(word_counted);
            state_next = StOut;
          end
        end else begin
          check_next = 1'b0;
          if (open_rejected) begin
            storing_next = 1'b0;
          end
          if (word_header) begin
            section_end = 1'b1;
            sec_flags_next[FLAG_NO_END] = 1'b1;
            capture_header = 1'b1;
            state_next = StHeader1;
          end else if (state == StEnd2 && word_end) begin
            section_end = 1'b1;
            state_next  = StOut;
          end else if (exp.timed_out) begin
            // A word in the cycle of the deadline is not stored.
            adv = 1'b1;
            sec_flags_next[FLAG_TIMEOUT] = 1'b1;
            stray_add = stray_add + 5'(word_counted);
            state_next = StOut;
          end else if (state == StBody) begin
            // A rejected event is the only case in which the check has just cleared
            // the length, so the stored length is used here.
            if (word_payload && base_storing && !open_rejected) begin
              if (sec_len == cap) begin
                sec_flags_next[FLAG_TRUNCATED] = 1'b1;
                storing_next = 1'b0;
              end else begin
                word_valid   = 1'b1;
                sec_len_next = sec_len + 1'b1;
                sec_crc_next = crc_step;
                if (in_code_err) begin
                  sec_flags_next[FLAG_CODE_ERR] = 1'b1;
                  code_add = code_add + 4'd1;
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

      default: begin
        state_next = StOut;
      end
    endcase

    // The receiver fetches the copy of the event after the expected one for as long
    // as the check goes on waiting for it.
    next_wait = wait_next && check_next;

    // A section that the check opens for the event after the expected one cannot
    // close in the cycle of the MISSING close, so its close follows in the next cycle.
    // Its END words enter the CRC as if it had closed now, so that the close line is
    // out before a header right behind it can open a section.
    if (section_end) begin
      if (missing_close) begin
        close_later = 1'b1;
        found_next  = 1'b1;
      end else begin
        adv = 1'b1;
      end
    end
    if (found && state != StReset) begin
      adv = 1'b1;
    end

    // Dropped held words were one stray header and the words after it.
    if (abandon) begin
      word_drop = sec_len != '0;
      stray_add = stray_add + 5'd1 + 5'(check_words);
    end

    // A close with data adds the two END words to its CRC in the next two cycles,
    // while the following section is still in its header.
    if ((close_later || (adv && !found && !skip_close && !missing_close)) && sec_len_next != '0) begin
      finish_next = 2'd1;
    end
    if (finish == 2'd1) begin
      sec_crc_next = crc_step;
    end

    if (skip_close || missing_close) begin
      adv = 1'b1;
    end

  end

  // CLOSE FIELDS
  always_comb begin
    close_flags   = sec_flags_next;
    close_enabled = 1'b1;
    close_data    = sec_len_next != '0;
    if (skip_close || missing_close) begin
      close_flags               = '0;
      close_flags[FLAG_MISSING] = exp.enabled;
      close_enabled             = exp.enabled;
      close_data                = 1'b0;
    end
  end

  assign close_slot = exp.slot;
  assign data_valid = finish == 2'd2;
  assign data_len = sec_len;
  assign data_crc = tev_crc_pkg::crc32_final(crc_step);
  assign data_flags = sec_flags;

  assign word_data = in_data;
  assign word_first = sec_len == '0;
  // After a header ahead by one the held words stay where they are until a word
  // joins them, because the store flushes a partial line on a close while nothing is
  // held, and that is wanted only when the opened section ends at once.
  assign word_hold = check && sec_len != '0 &&
      (verdict != VerdictOpen || (ahead && !close_later && !word_valid));

  assign reset_active = state == StReset && !found;
  assign fsm = {check, state};

  // COUNTER PULSES
  // A waiting check that fails reports its header and words at once, so stray and
  // code-error counts can exceed one a cycle and are paid out from a small debt.
  logic [5:0] stray_total;
  logic [4:0] code_total;

  assign stray_total = 6'(stray_debt) + 6'(stray_add);
  assign code_total  = 5'(code_debt) + 5'(code_add);

  always_comb begin
    events_next                   = '0;
    events_next[LINK_EV_HDR_BC]   = hdr_bc_event;
    events_next[LINK_EV_STRAY]    = stray_total != '0;
    events_next[LINK_EV_CODE_ERR] = code_total != '0;
    if (adv) begin
      events_next[LINK_EV_SECTION]   = close_enabled;
      events_next[LINK_EV_TRUNCATED] = close_flags[FLAG_TRUNCATED];
      events_next[LINK_EV_TIMEOUT]   = close_flags[FLAG_TIMEOUT];
      events_next[LINK_EV_MISSING]   = close_flags[FLAG_MISSING];
      events_next[LINK_EV_NO_END]    = close_flags[FLAG_NO_END];
    end
  end

  // STATE REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= StOut;
      check       <= 1'b0;
      found       <= 1'b0;
      storing     <= 1'b0;
      sec_len     <= '0;
      sec_flags   <= '0;
      check_words <= '0;
      held_code   <= '0;
      stray_debt  <= '0;
      code_debt   <= '0;
      finish      <= '0;
      events      <= '0;
    end else begin
      state       <= state_next;
      check       <= check_next;
      found       <= found_next;
      storing     <= storing_next;
      sec_len     <= sec_len_next;
      sec_flags   <= sec_flags_next;
      check_words <= check_words_next;
      held_code   <= held_code_next;
      stray_debt  <= debt_t'(stray_total - 6'(stray_total != '0));
      code_debt   <= debt_t'(code_total - 5'(code_total != '0));
      finish      <= finish_next;
      events      <= events_next;
    end
  end

  always_ff @(posedge clk) begin
    sec_crc <= sec_crc_next;
  end

  // HEADER FIELDS
  // Each field is clocked when its word may be captured. The gate enables leave out
  // the header check and reset_req, so they come from the input register and the
  // state. A field loaded without a capture is loaded again before it is next used.
  logic header_load;
  logic evt_low_load;
  logic bc_load;

  assign header_load  = word_header && state != StReset;
  assign evt_low_load = word_payload && state == StHeader1;
  assign bc_load      = word_payload && state == StHeader2;

  tev_gated_reg #(
      .data_t(header_high_t)
  ) u_header (
      .clk   (clk),
      .enable(header_load),
      .d     ({in_data[7:0], in_data[11:8] == 4'h0}),
      .q     ({header_evt_high, header_high_ok})
  );

  tev_gated_reg #(
      .data_t(link_word_t)
  ) u_evt_low (
      .clk   (clk),
      .enable(evt_low_load),
      .d     (in_data),
      .q     (header_evt_low)
  );

  tev_gated_reg #(
      .data_t(header_bc_t)
  ) u_bc (
      .clk   (clk),
      .enable(bc_load),
      .d     ({bunch_word, bunch_ok}),
      .q     ({header_bc, header_bc_ok})
  );

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (adv |-> exp.valid)
  else $error("tev_link_parse: adv without an expected event");

  assert property ((state == StBody || state == StEnd2) && !check |-> exp.valid)
  else $error("tev_link_parse: section open without an expected event");

  // In the cycle after adv the expected event is the next queue entry, so two
  // closes in a row never name one slot.
  assert property (adv ##1 adv |-> exp.slot != $past(exp.slot))
  else $error("tev_link_parse: two closes of one queue entry");

  assert property (cap != '0 && 32'(cap) <= Cfg.MaxCapWords)
  else $error("tev_link_parse: cap outside 1 to MaxCapWords");

  // The length of a closed section stays until the next one starts, and the cap may
  // have been lowered since.
  assert property (state == StBody || state == StEnd2 || state == StOwed |-> sec_len <= cap)
  else $error("tev_link_parse: section longer than the cap");

  assert property (!(word_valid && adv && close_data))
  else $error("tev_link_parse: word stored in the cycle of a close with data");

  assert property (reset_active |-> !word_valid && !adv)
  else $error("tev_link_parse: section activity during a link reset");

  assert property (check |-> 32'(sec_len) <= HeldMax)
  else $error("tev_link_parse: waiting check holds more than a line");

  assert property (state == StOwed |-> check)
  else $error("tev_link_parse: END pair owed without a waiting check");

  assert property (!(word_drop && word_valid))
  else $error("tev_link_parse: held words dropped while a word is stored");

  // The next section stores its first word three cycles after a close at the
  // earliest, so the CRC unit is free for the two END words.
  assert property (finish != '0 |-> !word_valid)
  else $error("tev_link_parse: payload word while a close CRC is finished");

  assert property (finish == 2'd1 && !found |-> !adv || !close_data)
  else $error("tev_link_parse: close with data while a close CRC is finished");

  // A header ahead by one: one close a cycle, the next event's right after
  assert property (close_later |=> adv && found)
  else $error("tev_link_parse: section close held back by a MISSING close is lost");

  assert property (found && state != StReset |-> !skip_close && !missing_close && !check)
  else $error("tev_link_parse: second close in the cycle of a held-back close");

  assert property (capture_header |-> header_load)
  else $error("tev_link_parse: header word captured with its gate closed");

  assert property (capture_evt_low |-> evt_low_load)
  else $error("tev_link_parse: event counter word captured with its gate closed");

  assert property (capture_bc |-> bc_load)
  else $error("tev_link_parse: bunch counter word captured with its gate closed");

  // The close line takes the flags of the close with data two cycles before, or of
  // the held-back close of the cycle before.
  assert property (data_valid |-> ($past(
      adv && close_data, 2
  ) && data_flags == $past(
      close_flags, 2
  )) || ($past(
      found && adv && close_data
  ) && data_flags == $past(
      close_flags
  )))
  else $error("tev_link_parse: close line flags differ from the close");

  assert property (stray_total <= 6'((1 << DebtWidth) - 1) + 6'd1)
  else $error("tev_link_parse: stray count debt overflow");

  assert property (code_total <= 5'((1 << DebtWidth) - 1) + 5'd1)
  else $error("tev_link_parse: code-error count debt overflow");

  // Link reset edge
  // The reset is drained one cycle after the store is idle. The word of that cycle
  // is still discarded, and the parser leaves the reset in the next cycle.
  assert property (state == StReset && found |-> $past(state == StReset && store_idle))
  else $error("tev_link_parse: link reset drained before the store was idle");

  assert property ($fell(reset_active) |-> state == StReset ##1 state == StOut)
  else $error("tev_link_parse: reset_active fell without leaving the link reset");

  assert property (reset_active |=> state == StReset)
  else $error("tev_link_parse: link reset left while reset_active was high");

  assert property (state == StReset |-> !word_valid && !adv && !capture_header)
  else $error("tev_link_parse: word taken in the drained cycle of a link reset");

endmodule
