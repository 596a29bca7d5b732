// Shared state, random numbers and the reference model of the link receiver testbench.
package tb_link_rx_pkg;

  import tev_tb_report_pkg::error;

  localparam int unsigned MaxEvents = 4096;
  localparam int unsigned NumPages = 512;
  localparam int unsigned PageLines = 32;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned WordsPerPage = 128;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned NumStreams = 5;

  // RANDOM STREAMS (xorshift32, one per bus-functional model)
  localparam int unsigned StreamDriver = 0;
  localparam int unsigned StreamMem = 1;
  localparam int unsigned StreamDesc = 2;
  localparam int unsigned StreamTest = 3;
  localparam int unsigned StreamExp = 4;

  int unsigned rng_state[NumStreams];

  function automatic void rng_seed(int unsigned seed);
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      rng_state[stream] = (seed + 1) * 32'h9E37_79B9 + stream * 32'h85EB_CA6B;
      if (rng_state[stream] == 0) rng_state[stream] = 1;
    end
  endfunction

  function automatic int unsigned rng(int unsigned stream);
    int unsigned x;
    x = rng_state[stream];
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state[stream] = x;
    return x;
  endfunction

  function automatic int unsigned rng_range(int unsigned stream, int unsigned low,
                                            int unsigned high);
    return low + rng(stream) % (high - low + 1);
  endfunction

  function automatic bit rng_percent(int unsigned stream, int unsigned percent);
    return rng(stream) % 100 < percent;
  endfunction

  // CONFIGURATION OF THE RUN
  int unsigned cfg_cap;
  int unsigned cfg_bc_offset;
  int unsigned cfg_orbit_len;
  int unsigned cfg_gap_percent;  // chance of idle cycles before a word
  int unsigned cfg_gap_max;
  int unsigned cfg_idle_word_percent;  // idle cycle carries an IDLE control word
  int unsigned cfg_mem_ready_percent;
  int unsigned cfg_mem_stall_max;  // longest run of mem_wr_ready low
  int unsigned cfg_next_ready_percent;
  int unsigned cfg_desc_ready_percent;
  int unsigned cfg_desc_wait_max;  // longest wait of a close for the descriptor store
  int unsigned cfg_grant_delay_max;
  int unsigned cfg_initial_release;  // events that may enter the exp queue at first
  int unsigned cfg_bus_busy_percent;  // copy bus cycles given to other links
  int unsigned cfg_bus_busy_run;  // longest run of them
  bit cfg_bus_busy_blank;  // those cycles carry no event

  // EVENT TABLE
  // Written by the test (definition, timeout and reject flags) and by the exp queue
  // model (slot at queue entry).
  int unsigned ev_total;
  logic [23:0] ev_evt[MaxEvents];
  logic [11:0] ev_bc[MaxEvents];
  bit ev_enabled[MaxEvents];
  bit ev_timed_out[MaxEvents];
  bit ev_rejected[MaxEvents];
  int unsigned ev_slot[MaxEvents];
  // Exp queue model state: events [ev_advanced, ev_queued) are in the queue, and
  // only events below ev_release may enter it.
  int unsigned ev_queued;
  int unsigned ev_advanced;
  int unsigned ev_release;
  int unsigned timeout_next;  // every event below it is past its deadline from the next cycle

  // ACCEPT ON A COPY
  // Armed by the driver, the exp queue model lets the next event in, with
  // release_burst - 1 more behind it one a cycle, in the cycle in which the copy bus
  // brings release_copy to the link while the link asks for it, or once the link has
  // closed release_copy.
  bit release_armed;
  int unsigned release_copy;
  int unsigned release_burst;
  int unsigned release_fired;  // arms that released on the copy itself

  // ROUND MARKS
  // The driver counts a mark item here. The testbench checks the event counters of
  // the round that the mark ends.
  int unsigned marks;

  function automatic int unsigned define_event(logic [23:0] evt, logic [11:0] bc, bit enabled);
    ev_evt[ev_total] = evt;
    ev_bc[ev_total] = bc;
    ev_enabled[ev_total] = enabled;
    ev_timed_out[ev_total] = 1'b0;
    ev_rejected[ev_total] = 1'b0;
    ev_total++;
    return ev_total - 1;
  endfunction

  function automatic logic [11:0] aligned_bc(logic [11:0] bc);
    int unsigned sum;
    sum = 32'(bc) + cfg_bc_offset;
    if (sum >= cfg_orbit_len) sum -= cfg_orbit_len;
    return 12'(sum);
  endfunction

  // REFERENCE CRC (bit-serial, reflected IEEE 802.3)
  function automatic logic [31:0] ref_crc_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] value;
    value = crc;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (value[0] ^ data[bit_index]) value = (value >> 1) ^ 32'hEDB8_8320;
      else value = value >> 1;
    end
    return value;
  endfunction

  // EXPECTED CLOSES
  // Appended by the reference model, read in order by the descriptor store model.
  typedef struct {
    int unsigned event_index;
    int unsigned slot;
    int unsigned len;
    logic [31:0] crc;
    logic [7:0]  flags;
    int unsigned claim_return;
    int unsigned payload_offset;
  } close_t;

  close_t expected_close[$];
  logic [15:0] expected_payload[$];
  int unsigned model_events[8];

  // REFERENCE MODEL
  typedef enum {
    MOut,
    MHeader1,
    MHeader2,
    MBody,
    MEnd2
  } model_state_e;

  int unsigned ev_advanced_model;  // the model's own queue position
  int unsigned m_cycle;  // driver cycles, one a falling clock edge
  model_state_e m_state;
  bit m_storing;
  logic [7:0] m_evt_high;
  bit m_high_ok;
  logic [15:0] m_evt_low;
  logic [7:0] m_flags;
  logic [15:0] m_words[$];

  // HEADER AHEAD BY ONE INTO AN EVENT CLOSED WITHOUT A SECTION
  // The link fetches the copy of the header's event for the check, which is decided
  // fetch_cycles() after the first check that finds the header not of the expected
  // event. A word that ends the wait before then (a HEADER, a fifth payload word to be
  // stored, an eighth counted word) gives the header up: it is stray, and the expected
  // event stays expected. Otherwise the expected event closes with MISSING. Every word
  // after the header is stray either way, so the model treats them as such at once and
  // makes the close when the outcome is known.
  bit m_fetch;  // such a header waits for its copy
  int unsigned m_fetch_from;  // bunch word to first mismatch check, for the next one
  int unsigned m_fetch_due;  // first driver cycle whose word is checked with the copy
  int unsigned m_fetch_counted;  // words toward the eight
  int unsigned m_fetch_stored;  // payload words toward the five
  int unsigned m_fetch_ends;
  int unsigned fetch_decided;  // outcomes
  int unsigned fetch_given_up;

  // Cycles from that first check to the check that has the copy, when the copy bus
  // model gives a fixed delay: one cycle each to ask, to send and to load on an idle
  // bus, and the whole run of other links' cycles on a bus that is busy whenever the
  // rotation allows it. Zero where the delay is not fixed.
  function automatic int unsigned fetch_cycles();
    if (cfg_bus_busy_percent == 0) return 3;
    if (cfg_bus_busy_percent == 100) return 3 + cfg_bus_busy_run;
    return 0;
  endfunction

  // The last queued event stays on the accept bus, so its copy loads in the cycle in
  // which the link starts to fetch it, one cycle before the copy bus could bring it.
  function automatic int unsigned fetch_cycles_of(int unsigned index);
    if (index + 1 == ev_queued) return 2;
    return fetch_cycles();
  endfunction

  function automatic void model_reset_state();
    m_state   = MOut;
    m_storing = 1'b0;
    m_flags   = '0;
    m_words.delete();
    m_cycle = 0;
    m_fetch = 1'b0;
    m_fetch_from = 0;
    fetch_decided = 0;
    fetch_given_up = 0;
    ev_advanced_model = 0;
    expected_close.delete();
    expected_payload.delete();
    for (int index = 0; index < 8; index++) model_events[index] = 0;
  endfunction

  // Pages of a section with data, or of a claim: the payload and the four words of
  // the close line.
  function automatic int unsigned pages_of(int unsigned words);
    return (words + 4 + WordsPerPage - 1) / WordsPerPage;
  endfunction

  // Closes the expected event with the words in m_words and advances.
  function automatic void model_close(logic [7:0] flags, bit with_data);
    close_t             entry;
    logic        [31:0] crc;
    int unsigned        index;
    index = ev_advanced_model;
    entry.event_index = index;
    entry.slot = ev_slot[index];
    entry.len = with_data ? m_words.size() : 0;
    entry.flags = flags;
    entry.payload_offset = expected_payload.size();
    crc = 32'hFFFF_FFFF;
    for (int unsigned word = 0; word < entry.len; word++) begin
      crc = ref_crc_byte(crc, m_words[word][7:0]);
      crc = ref_crc_byte(crc, m_words[word][15:8]);
      expected_payload.push_back(m_words[word]);
    end
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      crc = ref_crc_byte(crc, 8'h00);
      crc = ref_crc_byte(crc, 8'h20);
    end
    entry.crc = ~crc;
    entry.claim_return = !ev_enabled[index] ?
        0 : (entry.len == 0) ? pages_of(cfg_cap) : pages_of(cfg_cap) - pages_of(entry.len);
    expected_close.push_back(entry);
    if (ev_enabled[index]) model_events[tev_pkg::LINK_EV_SECTION]++;
    if (flags[tev_pkg::FLAG_TRUNCATED]) model_events[tev_pkg::LINK_EV_TRUNCATED]++;
    if (flags[tev_pkg::FLAG_TIMEOUT]) model_events[tev_pkg::LINK_EV_TIMEOUT]++;
    if (flags[tev_pkg::FLAG_MISSING]) model_events[tev_pkg::LINK_EV_MISSING]++;
    if (flags[tev_pkg::FLAG_NO_END]) model_events[tev_pkg::LINK_EV_NO_END]++;
    m_words.delete();
    ev_advanced_model++;
  endfunction

  function automatic bit model_in_section();
    return m_state == MBody || m_state == MEnd2;
  endfunction

  function automatic void model_fetch_end(bit given_up);
    m_fetch = 1'b0;
    if (given_up) begin
      fetch_given_up++;
    end else begin
      fetch_decided++;
      model_close(8'h1 << tev_pkg::FLAG_MISSING, 1'b0);
    end
  endfunction

  // A word that arrives while the header waits for the fetched copy
  function automatic void model_fetch_word(bit ctrl, bit is_header, bit is_end);
    bit ends;
    ends = is_header;
    if (!is_header && m_fetch_ends < 2) begin
      m_fetch_counted++;
      if (m_fetch_counted == 8) ends = 1'b1;
      if (is_end) begin
        m_fetch_ends++;
      end else if (!ctrl && m_fetch_ends == 0 && m_fetch_stored < cfg_cap) begin
        if (m_fetch_stored == tev_pkg::WordsPerLine) ends = 1'b1;
        else m_fetch_stored++;
      end
    end
    if (ends) model_fetch_end(1'b1);
  endfunction

  // Applies what needs no input: events outside the mask, deadlines and rejects.
  function automatic void model_settle();
    int unsigned index;
    if (m_fetch && m_cycle >= m_fetch_due) model_fetch_end(1'b0);
    while (ev_advanced_model < ev_queued) begin
      index = ev_advanced_model;
      if (!ev_enabled[index]) begin
        if (model_in_section()) begin
          model_events[tev_pkg::LINK_EV_STRAY]++;  // header of an event outside the mask
          m_state = MOut;
        end
        model_close(8'h00, 1'b0);
      end else if (ev_timed_out[index]) begin
        if (model_in_section()) begin
          model_close(m_flags | (8'h1 << tev_pkg::FLAG_TIMEOUT), 1'b1);
          m_state = MOut;
        end else begin
          model_close(8'h1 << tev_pkg::FLAG_MISSING, 1'b0);
        end
      end else begin
        if (model_in_section() && ev_rejected[index]) m_storing = 1'b0;
        break;
      end
    end
  endfunction

  function automatic void model_start_section(bit bc_mismatch);
    m_state = MBody;
    m_words.delete();
    m_flags = '0;
    m_flags[tev_pkg::FLAG_BC_MISMATCH] = bc_mismatch;
    m_storing = !ev_rejected[ev_advanced_model];
    if (bc_mismatch) model_events[tev_pkg::LINK_EV_HDR_BC]++;
  endfunction

  function automatic void model_header_check(logic [15:0] bc_word);
    logic        [23:0] evt;
    int unsigned        index;
    bit                 bc_ok;
    bit                 have_expected;
    bit                 have_next;
    bit                 valid;
    evt = {m_evt_high, m_evt_low};
    index = ev_advanced_model;
    have_expected = index < ev_queued;
    have_next = index + 1 < ev_queued;
    // a bunch word with bits 15:12 set or a counter of ORBIT_LEN or more never matches
    valid = m_high_ok && bc_word[15:12] == 4'h0 && 32'(bc_word[11:0]) < cfg_orbit_len;
    if (valid && have_expected && evt == ev_evt[index]) begin
      bc_ok = bc_word == {4'h0, aligned_bc(ev_bc[index])};
      model_start_section(!bc_ok);
    end else if (valid && have_next && evt == ev_evt[index+1] && bc_word == {4'h0, aligned_bc(
            ev_bc[index+1]
        )}) begin
      // The following event may itself close at once: then the header is stray.
      if (!ev_enabled[index+1] || ev_timed_out[index+1]) begin
        if (fetch_cycles() == 0)
          error("header ahead by one into an event closed at once, on a bus without fixed delay");
        model_events[tev_pkg::LINK_EV_STRAY]++;
        m_state         = MOut;
        m_fetch         = 1'b1;
        m_fetch_due     = m_cycle + m_fetch_from + fetch_cycles_of(index + 1);
        m_fetch_counted = 0;
        m_fetch_stored  = 0;
        m_fetch_ends    = 0;
        m_fetch_from    = 0;
      end else begin
        model_close(8'h1 << tev_pkg::FLAG_MISSING, 1'b0);
        model_start_section(1'b0);
      end
    end else begin
      model_events[tev_pkg::LINK_EV_STRAY]++;
      m_state = MOut;
    end
  endfunction

  // First word of a HEADER
  function automatic void model_header_start(logic [15:0] data);
    m_evt_high = data[7:0];
    m_high_ok = data[11:8] == 4'h0;
    m_state = MHeader1;
  endfunction

  // One non-IDLE link word as it leaves the driver.
  function automatic void model_word(bit ctrl, bit code_err, logic [15:0] data);
    logic [3:0] kind;
    bit is_header;
    bit is_end;
    bit is_other;
    kind = data[15:12];
    if (ctrl && kind == tev_pkg::CTRL_IDLE) return;
    model_settle();
    is_header = ctrl && kind == tev_pkg::CTRL_HEADER;
    is_end = ctrl && kind == tev_pkg::CTRL_END;
    is_other = ctrl && !is_header && !is_end;
    if (m_fetch) model_fetch_word(ctrl, is_header, is_end);
    case (m_state)
      MOut: begin
        if (is_header) begin
          model_header_start(data);
        end else begin
          model_events[tev_pkg::LINK_EV_STRAY]++;
        end
      end
      MHeader1, MHeader2: begin
        if (is_header) begin
          model_events[tev_pkg::LINK_EV_STRAY]++;
          model_header_start(data);
        end else if (ctrl) begin
          // the abandoned header and the interrupting word
          model_events[tev_pkg::LINK_EV_STRAY] += 2;
          m_state = MOut;
        end else if (m_state == MHeader1) begin
          m_evt_low = data;
          m_state   = MHeader2;
        end else begin
          model_header_check(data);
          model_settle();
        end
      end
      MBody: begin
        if (is_header) begin
          model_close(m_flags | (8'h1 << tev_pkg::FLAG_NO_END), 1'b1);
          model_header_start(data);
        end else if (is_end) begin
          m_state = MEnd2;
        end else if (is_other) begin
          m_flags[tev_pkg::FLAG_UNEXP_CTRL] = 1'b1;
        end else if (m_storing) begin
          if (m_words.size() == cfg_cap) begin
            m_flags[tev_pkg::FLAG_TRUNCATED] = 1'b1;
            m_storing = 1'b0;
          end else begin
            m_words.push_back(data);
            if (code_err) begin
              m_flags[tev_pkg::FLAG_CODE_ERR] = 1'b1;
              model_events[tev_pkg::LINK_EV_CODE_ERR]++;
            end
          end
        end
      end
      MEnd2: begin
        if (is_header) begin
          model_close(m_flags | (8'h1 << tev_pkg::FLAG_NO_END), 1'b1);
          model_header_start(data);
        end else if (is_end) begin
          model_close(m_flags, 1'b1);
          m_state = MOut;
        end else begin
          m_flags[tev_pkg::FLAG_UNEXP_CTRL] = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  // A word discarded by a link reset: every word but IDLE is stray.
  function automatic void model_reset_word(bit ctrl, logic [15:0] data);
    if (ctrl && data[15:12] == tev_pkg::CTRL_IDLE) return;
    model_events[tev_pkg::LINK_EV_STRAY]++;
  endfunction

  // Link reset: an open section closes with flag RESET, a header in progress is lost.
  function automatic void model_link_reset();
    model_settle();
    if (m_fetch) model_fetch_end(1'b1);
    if (model_in_section()) begin
      model_close(m_flags | (8'h1 << tev_pkg::FLAG_RESET), 1'b1);
    end
    m_state = MOut;
  endfunction

  // TEST ITEMS FOR THE LINK DRIVER
  typedef enum {
    ItemWord,
    ItemQuiet,          // arg idle cycles, nothing else
    ItemTimeout,        // set the deadline flag of event arg
    ItemReject,         // set the reject flag of event arg
    ItemReset,          // link reset pulse
    ItemWaitQueued,     // wait until event arg is in the exp queue
    ItemWaitResetDone,  // wait for the end of the link reset, next word in its first cycle
    ItemRelease,        // events below arg may enter the exp queue
    ItemTimeoutBelow,   // set the deadline flag of every event below arg at once
    ItemResetWords,     // link reset with words: one before the request, arg - 1 after it
                        // (no_gap: the first word in the cycle after the last item)
    ItemWordDeadline,   // data word, parsed in the cycle the deadline of event arg is seen
    ItemResetHeader,    // link reset with the word of the item in every reset cycle
    ItemFetchFrom,      // the next header ahead by one into an event closed at once is
                        // first found not of the expected event arg cycles after its
                        // bunch word
    ItemReleaseOnCopy,  // let the next event in with the copy of event arg, data events
                        // back to back
    ItemTimeoutNext,    // set the deadline flag of every event below arg in the next cycle
    ItemMark            // end of a round
  } item_kind_e;

  typedef struct {
    item_kind_e  kind;
    bit          ctrl;
    bit          code_err;
    logic [15:0] data;
    int unsigned arg;
    bit          no_gap;    // sent in the cycle after the previous item
  } item_t;

  item_t items[$];

  // SHARED MEMORY MODEL STATE (written by the memory model only)
  typedef enum logic [1:0] {
    PageFree,
    PageSpare,
    PageUsed
  } page_state_e;

  page_state_e page_state[NumPages];
  logic [63:0] mem_line[NumPages][PageLines];
  bit mem_written[NumPages][PageLines];
  int unsigned mem_order[NumPages][PageLines];  // line writes before this one
  bit page_first[NumPages];  // first page of a section, its line 0 is the close line
  logic [8:0] next_page[NumPages];
  bit next_written[NumPages];

  // Pages handed back by the descriptor store model after a section is checked.
  int unsigned release_list[$];

endpackage
