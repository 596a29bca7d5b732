`timescale 1ns / 1ps

module tev_ref_model
  import tev_pkg::*;
  import tev_tb_pkg::*;
#(
    parameter int unsigned NumLinks = 12,
    parameter int unsigned NumSlots = 8,
    parameter int unsigned NumPages = 512
) (
    input logic      clk,
    input logic      rst_n,
    input logic      bc_strobe,
    input link_in_t  link_in   [NumLinks],
    input logic      trig_valid,
    input trig_msg_t trig_msg,
    input apb_req_t  apb_req,
    input logic      rdo_valid,
    input rdo_word_t rdo_word,
    input logic      rdo_ready,
    input logic      pause,
    input logic      busy
);

  // IDEALIZED BUILDER
  // The model's own builder sends one word a cycle while rdo_ready is high and walks a
  // discard in a fixed time per page. It sets the order of events, not the timing of
  // returns, which is bounded by the windows below.
  localparam int unsigned BuilderLatency = 12;  // cycles from complete event to first word
  localparam int unsigned DiscardCyclesPerPage = 3;

  // TIMING BOUNDS OF THE SPECIFICATION
  localparam int unsigned CloseReturnLimit = 48;  // unused claim after the closing word
  localparam int unsigned PageReturnLimit = 32;  // after the page's last word is sent
  localparam int unsigned SlotReturnLimit = 32;  // after the fragment's last word is sent
  localparam int unsigned ReadAhead = 64;  // fragment words the builder reads ahead
  localparam int unsigned DiscardFixed = 64;
  localparam int unsigned DiscardPerPage = 20;
  localparam int unsigned BuilderResetFixed = 200;
  localparam int unsigned BuilderResetPerPage = 20;
  localparam int unsigned LinkResetLimit = 64;  // access phase of the write to D
  localparam int unsigned HaltClearDelay = 0;  // cycles after A of the last one with the halt

  // CONFIGURATION
  logic run_en;
  logic force_busy;
  link_mask_t link_en;
  int unsigned orbit_len;
  int unsigned l1_min;
  int unsigned l1_max;
  int unsigned l1_timeout;
  int unsigned l2_min;
  int unsigned l2_max;
  int unsigned l2_timeout;
  int unsigned link_timeout;
  int unsigned reaction_time;
  int unsigned slot_reserve;
  int unsigned page_reserve;
  logic [15:0] halt_mask;
  logic [4:0] irq_enable;
  int unsigned cap[NumLinks];
  int unsigned bc_offset[NumLinks];

  // EVENTS
  typedef enum int {
    EvWaitL1,
    EvWaitL2,
    EvDecided
  } ev_level_e;

  typedef struct {
    evt_cnt_t evt;
    bc_cnt_t bc;
    orbit_cnt_t orbit;
    class_mask_t classes;
    cluster_t cluster;
    link_mask_t mask;
    trig_status_t status;
    longint l0_bunch;
    longint l1a_bunch;
    longint l0_cycle;
    longint l1a_cycle;
    longint ready_cycle;
    ev_level_e level;
    bit accept;
    link_mask_t closed;
    logic [NumLinks-1:0][11:0] length;
    logic [NumLinks-1:0][11:0] cap;
    logic [NumLinks-1:0][7:0] flags;
    logic [NumLinks-1:0][31:0] crc;
    logic [NumLinks-1:0][4:0] claim;
    logic [NumLinks-1:0][4:0] used;
    int pages_held;
    int claim_left;
    int fragment_words;
  } event_t;

  event_t events[int];
  logic [15:0] payload[int][$];  // key: id * NumLinks + link
  int next_id;

  // LINKS
  typedef enum int {
    LkWait,
    LkHdr1,
    LkHdr2,
    LkPay,
    LkEnd1,
    LkConsume,
    LkStray,
    LkDiscard,
    LkHold
  } link_state_e;

  link_state_e lk_state[NumLinks];
  int lk_queue[NumLinks][$];
  int lk_open[NumLinks];
  logic [7:0] lk_hdr_high[NumLinks];
  bit lk_hdr_valid[NumLinks];  // bits 11:8 of the HEADER word were zero
  logic [15:0] lk_hdr_low[NumLinks];
  int lk_stored[NumLinks];
  logic [7:0] lk_flags[NumLinks];
  logic [31:0] lk_crc[NumLinks];
  bit lk_end_seen[NumLinks];
  bit lk_rejected[NumLinks];
  bit lk_in_reset[NumLinks];
  bit lk_reset_seen[NumLinks];  // in reset in the link's cycle before
  int lk_reset_masked[NumLinks][$];  // events outside the mask accepted during a reset
  longint close_cycle_of[int];  // close cycle by id * NumLinks + link, as the check counts it
  int close_length_of[int];  // and the stored words and flags of that close
  logic [7:0] close_flags_of[int];

  // HEADER CHECKS THAT WAIT
  // A header whose check waits for the closes in front of its event holds the words
  // after its second header word until the check opens it, and is given up by a
  // HEADER, a fifth payload word to be stored or an eighth word other than IDLE or
  // HEADER ("Header check"). A section whose END pair is held closes in the cycle of
  // the check that opens it.
  localparam int HoldWordsLast = 8;
  localparam int HoldStoredLast = 5;

  typedef struct {
    evt_cnt_t evt;
    logic [15:0] bunch_word;
    int target;  // event the header would open, -1 for none
    int words;  // counted words after the second header word
    int payload;  // payload words to be stored
    int ends;
    longint start;  // cycle of the second header word
    link_in_t held[$];
  } hold_t;

  hold_t hold[NumLinks];
  longint lk_replay_close[NumLinks];  // check cycle while held words are run, or -1
  int holds_opened;
  int holds_given_up;
  int holds_longest;  // most cycles a check waited

  // CLOSE SEQUENCES SEEN BY THE COVER POINTS
  longint lk_ahead_close[NumLinks];  // cycle of a MISSING close by an ahead-by-one header
  longint lk_deadline_close[NumLinks];  // cycle of the last close by a deadline
  longint data_close_cycle;  // cycle of the last close of a section with data
  int double_advances;  // closes within 8 cycles after an ahead-by-one header
  int overdue_streaks;  // deadline closes back to back beside a close with data
  int reserve_l0s;  // L0s taken from the page reserve inside the reaction time

  // HEADERS AHEAD BY ONE NEAR THE CLOSE BEFORE THEM
  // A header ahead by one whose event became the event after the expected one by a
  // close may find its copy missing: if its HEADER comes no later than close + 3 and
  // the word that ends the wait no later than close + 8, the link may match it or give
  // it up ("Header check"). The model takes the match, which is also the outcome in
  // every other case, and keeps what it needs to switch to the stray outcome until a
  // test reads the design's stray count and calls ahead_resolve().
  // A header ahead by one into an event that the link closes without a section waits
  // for a copy that the link fetches from the first check c that finds the header not
  // of the expected event, and that serves the words presented from c + 9 on. A word
  // that ends the wait before then leaves the same two outcomes open, with the stray
  // one keeping the expected event expected. A later end decides the header as ahead
  // by one.
  localparam longint AheadHeaderLast = 3;  // last HEADER cycle after the close
  localparam longint AheadEndLast = 8;  // last cycle after the close that ends the wait
  localparam longint AheadFetchEndLast = 8;  // last cycle after the check that ends the wait
  localparam int AheadWordsLast = 8;  // counted words after the second header word
  localparam int AheadStoredLast = 5;  // payload words to be stored
  localparam longint AheadWatchLast = 10;  // watched for the cover points
  localparam int AheadWordsLimit = 64;  // words kept for a switch

  typedef struct {
    bit          saved;
    link_mask_t  closed;
    logic [11:0] length;
    logic [7:0]  flags;
    logic [31:0] crc;
    logic [4:0]  used;
    logic [15:0] words[$];
  } ahead_event_t;

  typedef struct {
    bit watching;  // the word that ends the wait has not come yet
    bit pending;  // undecided, the stray outcome can still be taken
    bit fetch;  // the header's event closes without a section, its copy is fetched
    longint close_cycle;
    longint header_cycle;
    longint check_cycle;
    int event_id;  // event of the header
    int words;  // counted words after the second header word
    int payload;  // payload words to be stored
    int ends;  // END words after the second header word
    // state before the check, for a switch
    link_state_e state;
    int queue[$];
    logic [7:0] hdr_high;
    bit hdr_valid;
    logic [15:0] hdr_low;
    longint since;
    bit since_close;
    link_in_t replay[$];  // words after the check
    int counts[8];  // link counts made since the check
    ahead_event_t touched[int];
  } ahead_t;

  ahead_t ahead[NumLinks];
  longint lk_since[NumLinks];  // cycle from which the expected event is the link's
  bit lk_since_close[NumLinks];  // and whether a close made it so
  longint lk_no_close[NumLinks];  // check of a header that can never match
  longint lk_header_cycle[NumLinks];  // cycle of the last HEADER word
  bit ahead_replay;  // words after a given-up header are run again
  int ahead_undecided;  // headers the specification leaves open
  int ahead_resolved;  // of them, decided by a read of the design's stray count
  int ahead_given_up;  // of them, given up by the design
  int ahead_late_header;  // decided: HEADER after close + 3, wait ended by close + 8
  int ahead_late_end;  // decided: HEADER by close + 3, wait ended in close + 9 or + 10
  int ahead_fetch_undecided;  // open ones whose event closes without a section
  int ahead_fetch_late;  // such headers decided, the wait not ended by check + 8

  // COUNTERS
  int link_count[NumLinks][8];
  int link_count_entry[NumLinks][8];  // at the start of this cycle
  int link_count_entry_before[NumLinks][8];  // and of the cycle before
  int read_link_count[NumLinks][8];  // as held in the access phase of the last read
  int word_count_now[NumLinks][2];  // stray and code-error words of this cycle
  int word_count_before[NumLinks][2];  // and of the cycle before
  int viol_count[16];
  int l0_while_busy;
  int events_read;
  int events_discarded;
  int events_aborted;
  int builder_resets;
  int l0_taken;
  int l0_refused;
  int l0_unsure;
  longint run_cycles;

  // TRIGGER STATE
  int l1_pending[$];
  int l2_pending[$];
  int timeout_claim[int];  // timed-out events whose log entry waits: claim held, -1 at L2
  longint timeout_claim_at[int];  // cycle in which an L1 timeout ends its event at L1
  bit slot_deferred[int];  // discarded before the entry of their L2 timeout
  int order[$];  // L1A order, not yet published
  int builder_queue[$];  // L1A order, not yet done by the builder
  bit first_l0;
  evt_cnt_t last_l0_evt;
  bit halted;
  bit halt_now;
  logic [4:0] irq_status;
  logic [4:0] irq_set_now;

  // SLOTS
  // An L0 gets the lowest free slot. A slot that the builder returns is free somewhere
  // in its return window, so an L0 taken while a lower slot may be back or not can hold
  // either, and the model keeps every slot that an event may hold. The rotation of the
  // timeout entries runs over these slots.
  localparam int SlotFree = 0;
  localparam int SlotMaybe = 1;
  localparam int SlotHeld = 2;
  int event_slot[int];  // the model's slot of an event that holds one, by id
  logic [NumSlots-1:0] event_slots[int];  // every slot the event may hold
  logic [NumSlots-1:0] order_open_slots;  // slots of timeouts while their order is open

  // RESOURCES
  int idle_free_pages;
  int free_pages;
  int claim_out;
  int in_flight;

  // BUILDER
  // Commands issue in queue order. A readout issues when the previous fragment has
  // been sent, a discard as soon as it is the oldest, and the next command waits until
  // a discard walk has ended. Readout and discard walk can therefore overlap. Pause
  // holds only the first word of a fragment, not the issue of the commands behind it.
  int issue_queue[$];  // L1A order, not yet issued
  bit read_active;
  int read_id;
  int read_word;
  int read_total;
  int read_wait;
  int read_free_at[$];  // words sent after which a page is free
  bit discard_active;
  int discard_id;
  int discard_wait;
  longint read_last_done;

  // RECOVERY REQUESTS AND RUN CLEAR
  localparam int unsigned CmdRunClearBit = 3;
  bit link_reset_now;  // a LINK_RESET write in this cycle, taken before the link words
  int run_clears;

  // EXPECTED FRAGMENTS
  int exp_ids[$];
  logic [31:0] exp_words[int][$];
  int exp_published;
  int published_ids[int];  // every published id by number

  // STATISTICS OF PUBLISHED EVENTS
  longint stat_events;
  longint stat_acquisition;  // L0 to the last section close, cycles
  longint stat_words;
  longint stat_pages;

  // BUSY
  // The nominal busy follows the idealized builder. busy_low and busy_high bound the
  // port: busy_low takes every return at the earliest cycle the specification allows
  // and busy_high at the latest, so the port must read high where busy_low is high and
  // low where busy_high is low.
  logic model_busy;
  busy_causes_t model_causes;
  logic busy_low;
  logic busy_high;
  busy_causes_t causes_low;
  busy_causes_t causes_high;
  int busy_free_slots;  // counts after the previous cycle
  int busy_available;
  int early_free_slots;
  int early_available;
  int late_free_slots;
  int late_available;
  int l0_claim_now;  // claim of the L0 taken in this cycle, or -1
  int l1_claim_now;  // claims returned by events that ended at L1 in this cycle
  int busy_errors;
  int busy_reports;

  // CONFIGURATION AND CAUSES AS HELD IN A CYCLE
  typedef struct {
    logic run_en;
    logic force_busy;
    link_mask_t link_en;
    int unsigned slot_reserve;
    int unsigned page_reserve;
    int unsigned claim;  // claim of link_en with the caps of the cycle
    logic [NumLinks-1:0][11:0] cap;
    bit halted;
    bit filled;
    bit recovery_low;
    bit recovery_high;
    bit unfilled_low;  // free-list fill surely not done
    bit unfilled_high;  // free-list fill possibly not done
  } held_t;
  held_t held_now;  // this cycle
  held_t held_before;  // the cycle before

  // TRIGGER PORT REGISTER
  // A message acts in the cycle after it is presented. An L0 is judged against busy
  // at the port in the cycle of presentation, which the busy check holds to the
  // model's bounds.
  bit held_valid;
  trig_msg_t held_msg;
  bit held_busy;
  int held_age;
  longint held_bunch;
  bit port_busy_before;
  int port_busy_bunches;
  bit meas_on;
  longint meas_cycles;
  longint meas_busy;

  // RETURN WINDOWS
  typedef int int_queue_t[$];

  // Every published event has a window for the return of its pages and slot by the
  // builder, and every section close one for its unused claim. The idealized builder
  // makes the nominal returns, and the windows say how far the design may be ahead of
  // or behind them.
  typedef struct {
    int id;
    bit readout;
    bit cut;  // cut by a builder reset
    longint created;
    longint taken;  // latest cycle in which the builder takes the command, -1 unknown
    int pages;
    int pages_nominal;  // returned by the idealized builder
    bit slot_nominal;
    int page_end[$];  // fragment words sent once each page has been read
    longint page_early[$];  // earliest return of each page, -1 not yet
    longint page_late[$];  // latest return of each page, -1 unknown
    int early_ptr;  // pages whose earliest return has passed
    int late_ptr;  // pages whose latest return has passed
    int port_ptr;  // pages whose last word has been sent
    longint slot_early;  // -1 not yet
    longint slot_late;
    int words;  // fragment words of a readout
  } window_t;
  window_t windows[$];

  typedef struct {
    int pages;
    longint late;
  } claim_window_t;
  claim_window_t claim_windows[$];

  int port_queue[$];  // published readouts in stream order, not yet started
  int port_id;  // event whose fragment is on the stream, -1 for none
  int port_words;

  // FRAGMENTS THAT A BUILDER RESET MAY CUT
  // A readout has started once the first word of its fragment is presented. The reset
  // acts from A + 1, so a first word presented by A + 2 may belong to the readout it
  // cuts, and every later fragment is sent whole. A fragment held back by pause in
  // those cycles may also be cut, since its first word is not presented there.
  localparam longint CutFirstWordLast = 2;  // cycles after A
  bit cut_allowed[int];  // events whose fragment may end with an abort trailer
  longint port_first_at[int];  // cycle of the transfer of the first word, by event
  longint port_last_at[int];  // and of the last word
  longint cut_watch_last;  // last cycle whose first word belongs to the cut readout
  bit pause_before;
  longint reset_end_high;  // latest end of the last builder reset

  // RECOVERY REQUEST IN PROGRESS
  typedef enum int {
    RqNone,
    RqLink,
    RqBuilder,
    RqRunClear
  } request_e;
  request_e request;
  longint request_start;  // cycle A of the write
  longint request_end_low;  // earliest cycle D
  longint request_end_high;  // latest cycle D
  link_mask_t request_links;
  bit recovery_hold;  // a link or builder reset ends only when a test calls recovery_over()
  bit request_ending;  // recovery_over() came before the earliest end
  longint fill_done_cycle;  // first cycle with STATUS.FILL_DONE
  longint first_cycle;  // first cycle after the last reset
  longint halt_clear_at;  // first cycle without the halt after a halt clear, or -1
  longint counter_clear_at;  // cycle at whose end the counters clear, or -1

  // DEAD-TIME COUNTERS, BOUNDS AS AT THE START OF THIS CYCLE
  localparam int unsigned DtTotal = NumBusyCauses;
  longint dt_low[NumBusyCauses+1];
  longint dt_high[NumBusyCauses+1];
  longint read_dt_low[NumBusyCauses+1];  // as held in the access phase of the last read
  longint read_dt_high[NumBusyCauses+1];
  longint read_run_cycles;
  longint read_cycle;
  bit read_filled;
  bit read_recovery_low;  // STATUS.RECOVERY_BUSY surely high
  bit read_recovery_high;  // STATUS.RECOVERY_BUSY possibly high
  bit apb_setup_before;

  // LOCK OF A WRITE, JUDGED IN ITS SETUP PHASE
  bit idle_surely;  // STATUS.RUN_IDLE of the next cycle at the latest returns
  bit idle_possibly;  // and at the earliest
  bit idle_nominal;
  bit lock_refused;  // the write in its setup phase finds the registers locked
  bit setup_refused;  // expected PSLVERR of that write
  bit setup_unsure;  // its lock depends on return timing
  int lock_unsure;

  bit debug;  // +MODEL_DEBUG prints the model's events

  // TIME
  localparam realtime ClockPeriod = 12.5ns;
  realtime last_step_time;
  longint cycle;
  longint bunch;
  longint strobes_before;  // bunch before this cycle's strobe
  bit sync_first;
  bit sync_second;
  bit filled;

  // HELPERS
  function automatic int unsigned claim_of_mask(link_mask_t mask);
    int unsigned total;
    total = 0;
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (mask[link]) total += claim_pages(cap[link]);
    end
    return total;
  endfunction

  function automatic int available_pages();
    return free_pages - claim_out;
  endfunction

  function automatic bc_cnt_t aligned_bc(int id, int link);
    int unsigned value;
    value = int'(events[id].bc) + bc_offset[link];
    if (value >= orbit_len) value -= orbit_len;
    return bc_cnt_t'(value);
  endfunction

  function automatic bit event_ready(int id);
    return events[id].level == EvDecided && events[id].closed == {NumLinks{1'b1}};
  endfunction

  function automatic bit run_idle();
    return in_flight == 0 && claim_out == 0;
  endfunction

  function automatic bit evt_in_list(evt_cnt_t evt, ref int list[$]);
    foreach (list[index]) if (events[list[index]].evt == evt) return 1;
    return 0;
  endfunction

  task automatic set_irq(int unsigned bit_index);
    irq_status[bit_index]  = 1'b1;
    irq_set_now[bit_index] = 1'b1;
  endtask

  task automatic count_link(int link, int unsigned kind, int amount);
    if (ahead[link].watching || ahead[link].pending) ahead[link].counts[kind] += amount;
    if (kind == LINK_EV_STRAY || kind == LINK_EV_CODE_ERR) begin
      word_count_now[link][kind-LINK_EV_STRAY] += amount;
    end else begin
      link_count[link][kind] += amount;
      if (link_count[link][kind] > 16'hFFFF) link_count[link][kind] = 16'hFFFF;
    end
    if (kind != LINK_EV_SECTION && amount > 0) set_irq(IrqLinkError);
  endtask

  // A stray or code-error word presented in cycle n is counted in n + 2, after the
  // clears of n + 1
  task automatic land_word_counts();
    int unsigned kind;
    for (int link = 0; link < int'(NumLinks); link++) begin
      for (int index = 0; index < 2; index++) begin
        kind = LINK_EV_STRAY + index;
        link_count[link][kind] += word_count_before[link][index];
        if (link_count[link][kind] > 16'hFFFF) link_count[link][kind] = 16'hFFFF;
        word_count_before[link][index] = word_count_now[link][index];
        word_count_now[link][index] = 0;
      end
    end
  endtask

  task automatic violation(viol_code_e code, evt_cnt_t evt = '0);
    tb_top.u_ref_log.report(code, evt);
    count_violation(code, evt);
  endtask

  task automatic count_violation(viol_code_e code, evt_cnt_t evt);
    if (debug) $display("MODEL cycle %0d: violation %0d evt %06h", cycle, code, evt);
    if (viol_count[code] < 16'hFFFF) viol_count[code]++;
    set_irq(IrqViolation);
    if (halt_mask[code]) begin
      halted   = 1'b1;
      halt_now = 1'b1;
      set_irq(IrqHalt);
    end
  endtask

  // RESET
  task automatic reset_config();
    run_en = 1'b0;
    force_busy = 1'b0;
    link_en = '1;
    orbit_len = DefaultOrbitLen;
    l1_min = 0;
    l1_max = DefaultL1Max;
    l1_timeout = DefaultL1Timeout;
    l2_min = 0;
    l2_max = DefaultL2Max;
    l2_timeout = DefaultL2Timeout;
    link_timeout = DefaultLinkTimeout;
    reaction_time = DefaultReaction;
    slot_reserve = DefaultSlotReserve;
    page_reserve = DefaultPageReserve;
    halt_mask = '0;
    irq_enable = '0;
    for (int link = 0; link < int'(NumLinks); link++) begin
      cap[link] = DefaultCap;
      bc_offset[link] = 0;
    end
  endtask

  task automatic clear_counters();
    tb_top.u_ref_log.clear();
    for (int link = 0; link < int'(NumLinks); link++) begin
      for (int kind = 0; kind < 8; kind++) link_count[link][kind] = 0;
    end
    for (int code = 0; code < 16; code++) viol_count[code] = 0;
    l0_while_busy = 0;
    events_read = 0;
    events_discarded = 0;
    run_cycles = 0;
    for (int index = 0; index <= int'(NumBusyCauses); index++) begin
      dt_low[index]  = 0;
      dt_high[index] = 0;
    end
  endtask

  task automatic reset_all();
    reset_config();
    clear_counters();
    for (int link = 0; link < int'(NumLinks); link++) begin
      word_count_now[link] = '{0, 0};
      word_count_before[link] = '{0, 0};
    end
    held_valid = 0;
    busy_free_slots = NumSlots;
    busy_available = 0;
    early_free_slots = NumSlots;
    early_available = 0;
    late_free_slots = NumSlots;
    late_available = 0;
    l0_claim_now = -1;
    l1_claim_now = 0;
    events.delete();
    payload.delete();
    close_cycle_of.delete();
    close_length_of.delete();
    close_flags_of.delete();
    for (int link = 0; link < int'(NumLinks); link++) begin
      lk_state[link] = LkWait;
      lk_queue[link].delete();
      lk_open[link] = -1;
      lk_stored[link] = 0;
      lk_flags[link] = '0;
      lk_crc[link] = '1;
      lk_end_seen[link] = 0;
      lk_rejected[link] = 0;
      lk_in_reset[link] = 0;
      lk_reset_seen[link] = 0;
      lk_reset_masked[link].delete();
      hold[link].held.delete();
      lk_replay_close[link] = -1;
      lk_ahead_close[link] = -1;
      lk_deadline_close[link] = -100;
      lk_since[link] = -100;
      lk_since_close[link] = 0;
      lk_no_close[link] = -100;
      lk_header_cycle[link] = -100;
      ahead_drop(link);
    end
    data_close_cycle = -100;
    l1_pending.delete();
    l2_pending.delete();
    timeout_claim.delete();
    timeout_claim_at.delete();
    slot_deferred.delete();
    clear_slots();
    order.delete();
    builder_queue.delete();
    issue_queue.delete();
    first_l0 = 1;
    last_l0_evt = '0;
    halted = 0;
    halt_clear_at = -1;
    counter_clear_at = -1;
    irq_status = '0;
    free_pages = idle_free_pages;
    claim_out = 0;
    in_flight = 0;
    read_active = 0;
    read_id = -1;
    read_free_at.delete();
    discard_active = 0;
    discard_id = -1;
    request = RqNone;
    request_ending = 0;
    exp_ids.delete();
    exp_words.delete();
    windows.delete();
    claim_windows.delete();
    port_queue.delete();
    port_id = -1;
    port_words = 0;
    cut_allowed.delete();
    port_first_at.delete();
    port_last_at.delete();
    cut_watch_last = -1;
    pause_before = 0;
    reset_end_high = -1;
    model_busy = 1'b1;
    model_causes = '0;
    model_causes[BUSY_FORCED] = 1'b1;
    causes_low = model_causes;
    causes_high = model_causes;
    busy_low = 1'b1;
    busy_high = 1'b1;
    port_busy_before = 1'b1;
    port_busy_bunches = 0;
    filled = 0;
    fill_done_cycle = -1;
    first_cycle = -1;
    apb_setup_before = 0;
    idle_nominal = 1;
    idle_possibly = 1;
    idle_surely = 1;
    capture_held();
    held_before = held_now;
  endtask

  // TEST INTERFACE
  task automatic stat_clear();
    stat_events = 0;
    stat_acquisition = 0;
    stat_words = 0;
    stat_pages = 0;
  endtask

  task automatic measure_start();
    meas_on = 1;
    meas_cycles = 0;
    meas_busy = 0;
  endtask

  task automatic measure_stop();
    meas_on = 0;
  endtask

  function automatic bit locked_register(logic [15:0] addr);
    if (addr inside {RegOrbitLen, RegL1Window, RegL1Timeout, RegL2Window, RegL2Timeout,
                     RegLinkTimeout})
      return 1;
    if (addr >= RegLinkCap && addr < RegLinkCap + 4 * NumLinks) return 1;
    return addr >= RegBcOffset && addr < RegBcOffset + 4 * NumLinks;
  endfunction

  // Expected PSLVERR of a write, from the register table and the lock rule. During the
  // transfer the lock is the one judged in its setup phase. With ahead set, a test
  // asks before the transfer, and the lock is guessed from the state of the call.
  function automatic bit write_refused(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                       int ahead = 0);
    if (strb != 4'hF) return 1;
    if (addr[1:0] != 2'b00) return 1;
    if ((addr == RegCmd || addr == RegLinkReset) && request_refused(addr, data, ahead)) return 1;
    if (feature_writable(addr)) return 0;
    if (locked_register(addr)) begin
      if (ahead == 0 ? lock_refused : run_en || !run_idle()) return 1;
      return addr >= RegLinkCap && addr < RegLinkCap + 4 * NumLinks && (data == 0 || data > 2048);
    end
    case (addr)
      RegCtrl, RegCmd, RegLinkReset, RegLinkEn, RegReactionTime, RegReserve, RegHaltMask,
      RegIrqStatus, RegIrqEnable:
      return 0;
      default: return 1;  // read-only or not listed
    endcase
  endfunction

  // The lock of a write with its setup phase in the next cycle, if no register changes
  function automatic bit lock_decided();
    return run_en || idle_surely == idle_possibly;
  endfunction

  // Refused if RUN_EN is set in S or S - 1, or if STATUS.RUN_IDLE is clear in S, which
  // shows the counts after S - 1
  task automatic judge_lock();
    bit running;
    running = held_now.run_en || held_before.run_en;
    lock_refused = running || !(idle_surely || idle_possibly && idle_nominal);
    setup_unsure = !running && idle_surely != idle_possibly;
    setup_refused = apb_req.pwrite && write_refused(apb_req.paddr, apb_req.pwdata, apb_req.pstrb);
    if (setup_unsure && apb_req.pwrite && locked_register(apb_req.paddr)) begin
      lock_unsure++;
      $display(
          "MODEL-UNSURE cycle %0d: the lock of a write to %03h depends on return timing (idle %b to %b)",
          cycle, apb_req.paddr, idle_surely, idle_possibly);
    end
  endtask

  function automatic bit read_refused(logic [15:0] addr);
    if (addr[1:0] != 2'b00) return 1;
    if (addr <= RegHaltMask) return 0;
    if (addr >= RegStatus && addr <= RegIrqEnable) return 0;
    if (addr >= RegDtTotal && addr <= RegEventsDiscarded) return 0;
    if (addr >= RegViolCount && addr < RegViolCount + 64) return 0;
    if (addr >= RegLinkCap && addr < RegLinkCap + 4 * NumLinks) return 0;
    if (addr >= RegBcOffset && addr < RegBcOffset + 4 * NumLinks) return 0;
    if (addr >= RegLinkErr && addr < RegLinkErr + 32 * NumLinks) return 0;
    if (feature_readable(addr)) return 0;
    return 1;
  endfunction

  // State summary for a failing test
  task automatic print_state();
    string line;
    $display(
        "MODEL state: in flight %0d, pending L1 %0d L2 %0d, unpublished %0d, builder queue %0d readout %b discard %b, free %0d claims %0d busy %b causes %b",
        in_flight, l1_pending.size(), l2_pending.size(), order.size(), builder_queue.size(),
        read_active, discard_active, free_pages, claim_out, model_busy, model_causes);
    foreach (order[index]) begin
      if (index > 3) break;
      $display("MODEL   event %06h level %0d accept %b closed %03h", events[order[index]].evt,
               events[order[index]].level, events[order[index]].accept,
               events[order[index]].closed);
    end
    line = "MODEL   link states:";
    for (int link = 0; link < int'(NumLinks); link++)
      line = {line, $sformatf(" %0d/%0d", lk_state[link], lk_queue[link].size())};
    $display("%s", line);
  endtask

  // APB WRITES
  task automatic apb_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    int index;
    if (write_refused(addr, data, strb)) return;
    case (addr)
      RegCtrl: begin
        if (data[CtrlRunEn] && !run_en) first_l0 = 1;
        run_en = data[CtrlRunEn];
        force_busy = data[CtrlForceBusy];
      end
      RegCmd: begin
        if (data[CmdHaltClear]) halt_clear_at = cycle + HaltClearDelay;
        if (data[CmdBuilderReset]) builder_reset();
        if (data[CmdCounterClear]) counter_clear_at = cycle + 1;
        if (data[CmdRunClearBit]) run_clear();
      end
      RegLinkReset: ;
      RegLinkEn: link_en = data[NumLinks-1:0];
      RegOrbitLen: orbit_len = data[11:0];
      RegL1Window: begin
        l1_min = data[15:0];
        l1_max = data[31:16];
      end
      RegL1Timeout: l1_timeout = data[15:0];
      RegL2Window: begin
        l2_min = data[15:0];
        l2_max = data[31:16];
      end
      RegL2Timeout: l2_timeout = data[15:0];
      RegLinkTimeout: link_timeout = data[15:0];
      RegReactionTime: reaction_time = data[15:0];
      RegReserve: begin
        slot_reserve = data[3:0];
        page_reserve = data[25:16];
      end
      RegHaltMask: halt_mask = data[15:0];
      RegIrqStatus: irq_status = irq_status & ~(data[4:0] & ~irq_set_now);
      RegIrqEnable: irq_enable = data[4:0];
      default: begin
        if (addr >= RegLinkCap && addr < RegLinkCap + 4 * NumLinks) begin
          index = (addr - RegLinkCap) >> 2;
          cap[index] = data[11:0];
        end
        if (addr >= RegBcOffset && addr < RegBcOffset + 4 * NumLinks) begin
          index = (addr - RegBcOffset) >> 2;
          bc_offset[index] = data[11:0];
        end
      end
    endcase
  endtask

  // SECTIONS
  // at is the cycle of the close as the header check counts it ("Header check")
  task automatic close_section(int link, int id, logic [7:0] flags, longint at);
    logic [31:0] crc;
    int length;
    int unused;
    ahead_touch(link, id);
    length = 0;
    crc = '1;
    if (lk_ahead_close[link] >= 0) begin
      if (cycle - lk_ahead_close[link] <= 8) double_advances++;
      lk_ahead_close[link] = -1;
    end
    if (lk_open[link] == id) begin
      length = lk_stored[link];
      crc = lk_crc[link];
    end
    crc = crc_half(crc_half(crc, EndWord), EndWord) ^ 32'hFFFF_FFFF;
    if (length > 0) data_close_cycle = cycle;
    events[id].length[link] = 12'(length);
    events[id].flags[link] = flags;
    events[id].crc[link] = crc;
    events[id].closed[link] = 1'b1;
    close_cycle_of[id*NumLinks+link] = at;
    close_length_of[id*NumLinks+link] = length;
    close_flags_of[id*NumLinks+link] = flags;
    unused = int'(events[id].claim[link]) - int'(events[id].used[link]);
    claim_out -= unused;
    events[id].claim_left -= unused;
    if (unused > 0) claim_windows.push_back('{pages: unused, late: cycle + CloseReturnLimit});
    if (debug && flags != 0)
      $display(
          "MODEL cycle %0d: link %0d closes evt %06h, %0d words, flags %02h%s",
          cycle,
          link,
          events[id].evt,
          length,
          flags,
          events[id].level == EvDecided && !events[id].accept ? " (rejected)" : ""
      );
    count_link(link, LINK_EV_SECTION, 1);
    if (flags[FLAG_TRUNCATED]) count_link(link, LINK_EV_TRUNCATED, 1);
    if (flags[FLAG_TIMEOUT]) count_link(link, LINK_EV_TIMEOUT, 1);
    if (flags[FLAG_MISSING]) count_link(link, LINK_EV_MISSING, 1);
    if (flags[FLAG_NO_END]) count_link(link, LINK_EV_NO_END, 1);
    if (lk_queue[link].size() == 0 || lk_queue[link][0] != id)
      $display("MODEL-INTERNAL: link %0d closes %0d out of order", link, id);
    else void'(lk_queue[link].pop_front());
    expected_after_close(link, id, at);
    lk_open[link]  = -1;
    lk_state[link] = LkWait;
    if (events[id].closed == {NumLinks{1'b1}}) events[id].ready_cycle = cycle;
  endtask

  task automatic open_section(int link, int id, bit bc_mismatch);
    ahead_touch(link, id);
    lk_open[link] = id;
    lk_stored[link] = 0;
    lk_flags[link] = '0;
    lk_crc[link] = '1;
    lk_end_seen[link] = 0;
    lk_rejected[link] = 0;
    payload[id*NumLinks+link] = {};
    if (bc_mismatch) begin
      lk_flags[link][FLAG_BC_MISMATCH] = 1'b1;
      count_link(link, LINK_EV_HDR_BC, 1);
    end
    if (events[id].level == EvDecided && !events[id].accept) begin
      lk_state[link] = LkConsume;
      lk_rejected[link] = 1;
    end else begin
      lk_state[link] = LkPay;
    end
  endtask

  task automatic header_check(int link, evt_cnt_t evt, logic [15:0] bunch_word, longint check);
    int expected;
    int following;
    bc_cnt_t bc;
    bit valid;
    bc = bunch_word[11:0];
    valid = lk_hdr_valid[link] && bunch_word[15:12] == 4'h0 && int'(bc) < int'(orbit_len);
    expected = lk_queue[link].size() > 0 ? lk_queue[link][0] : -1;
    // The event after the expected one is the next L1-accepted event, in the link's
    // mask or not ("Header check").
    following = -1;
    foreach (order[index]) begin
      if (order[index] == expected && index + 1 < order.size()) following = order[index+1];
    end
    if (!valid) begin
      lk_no_close[link] = cycle + 1;
      lk_state[link] = LkStray;
      lk_end_seen[link] = 0;
      count_link(link, LINK_EV_STRAY, 1);
    end else if (expected >= 0 && evt == events[expected].evt) begin
      open_section(link, expected, bc != aligned_bc(expected, link));
    end else if (following >= 0 && evt == events[following].evt && bc == aligned_bc(
            following, link
        )) begin
      ahead_watch_start(link, following, check);
      close_section(link, expected, 8'(1 << FLAG_MISSING), check);
      lk_ahead_close[link] = cycle;
      if (events[following].mask[link]) begin
        open_section(link, following, 0);
      end else begin
        lk_state[link] = LkStray;
        lk_end_seen[link] = 0;
        count_link(link, LINK_EV_STRAY, 1);
      end
    end else begin
      lk_state[link] = LkStray;
      lk_end_seen[link] = 0;
      count_link(link, LINK_EV_STRAY, 1);
    end
  endtask

  // HEADERS AHEAD BY ONE
  // The expected event after a close is the next one in the link's queue, once the
  // events outside the mask before it have closed, one a cycle
  task automatic expected_after_close(int link, int id, longint at);
    int closed_at;
    int next_at;
    lk_since_close[link] = 0;
    if (lk_queue[link].size() == 0) return;
    closed_at = -1;
    next_at   = -1;
    foreach (order[index]) begin
      if (order[index] == id) closed_at = index;
      if (order[index] == lk_queue[link][0]) next_at = index;
    end
    lk_since[link] = at;
    if (closed_at >= 0 && next_at > closed_at)
      repeat (next_at - closed_at - 1)
        lk_since[link] = close_without_section(link, lk_since[link] + 1);
    lk_since_close[link] = 1;
  endtask

  // No close without a section is made in the cycle in which a header that can never
  // match is checked
  function automatic longint close_without_section(int link, longint at);
    return at == lk_no_close[link] ? at + 1 : at;
  endfunction

  // The check of a header whose second word is in this cycle, once the closes in front
  // of its event are made
  function automatic longint check_cycle(int link);
    return lk_since_close[link] && lk_since[link] >= cycle + 1 ? lk_since[link] + 1 : cycle + 1;
  endfunction

  task automatic ahead_drop(int link);
    ahead[link].watching = 0;
    ahead[link].pending  = 0;
    ahead[link].touched.delete();
    ahead[link].replay.delete();
    ahead[link].queue.delete();
  endtask

  // Called before the header check changes anything. The event of a header ahead by
  // one is past its deadline only if the expected event is too, so a close without a
  // section here means an event outside the mask.
  task automatic ahead_watch_start(int link, int following, longint check);
    longint close_cycle;
    bit fetch;
    close_cycle = lk_since[link];
    fetch = !events[following].mask[link];
    if (!fetch) begin
      if (!lk_since_close[link] || events[following].l1a_cycle > close_cycle) return;
      if (lk_header_cycle[link] > close_cycle + AheadHeaderLast + 2) return;
      if (cycle > close_cycle + AheadWatchLast) return;
    end
    ahead_drop(link);
    ahead[link].watching = 1;
    ahead[link].fetch = fetch;
    ahead[link].close_cycle = close_cycle;
    ahead[link].header_cycle = lk_header_cycle[link];
    ahead[link].check_cycle = check;
    ahead[link].event_id = following;
    ahead[link].words = 0;
    ahead[link].payload = 0;
    ahead[link].ends = 0;
    ahead[link].state = lk_state[link];
    ahead[link].queue = lk_queue[link];
    ahead[link].hdr_high = lk_hdr_high[link];
    ahead[link].hdr_valid = lk_hdr_valid[link];
    ahead[link].hdr_low = lk_hdr_low[link];
    ahead[link].since = lk_since[link];
    ahead[link].since_close = lk_since_close[link];
    for (int kind = 0; kind < 8; kind++) ahead[link].counts[kind] = 0;
  endtask

  // The link fields of an event as they were at the check
  task automatic ahead_touch(int link, int id);
    ahead_event_t saved;
    if (!(ahead[link].watching || ahead[link].pending) || ahead[link].touched.exists(id)) return;
    saved.saved = 1;
    saved.closed = events[id].closed;
    saved.length = events[id].length[link];
    saved.flags = events[id].flags[link];
    saved.crc = events[id].crc[link];
    saved.used = events[id].used[link];
    saved.words = {};
    if (payload.exists(id * NumLinks + link)) saved.words = payload[id*NumLinks+link];
    ahead[link].touched[id] = saved;
  endtask

  // A payload word is stored below the cap and unless the event is rejected
  function automatic bit ahead_stores(int link);
    int id;
    id = ahead[link].event_id;
    if (!events.exists(id) || ahead[link].payload >= int'(events[id].cap[link])) return 0;
    return !(events[id].level == EvDecided && !events[id].accept);
  endfunction

  // Last cycle in which the word that ends the wait still matters
  function automatic longint ahead_watch_last(int link);
    if (ahead[link].fetch) return ahead[link].check_cycle + AheadFetchEndLast;
    return ahead[link].close_cycle + AheadWatchLast;
  endfunction

  // The word that ends the wait: a HEADER, a fifth payload word to be stored, or an
  // eighth word other than IDLE or HEADER after the second header word. The END words
  // count, and nothing after the END pair does.
  task automatic ahead_word(int link, link_in_t word);
    bit is_header;
    bit is_end;
    bit ending;
    if (!word.valid || (word.ctrl && word.data[15:12] == CTRL_IDLE)) begin
      if (ahead[link].watching && cycle > ahead_watch_last(link)) ahead_watch_end(link, 0);
      return;
    end
    if (ahead[link].watching) begin
      is_header = word.ctrl && word.data[15:12] == CTRL_HEADER;
      is_end = word.ctrl && word.data[15:12] == CTRL_END;
      ending = is_header;
      if (!is_header && ahead[link].ends < 2) begin
        ahead[link].words++;
        if (!word.ctrl && ahead[link].ends == 0 && ahead_stores(link)) ahead[link].payload++;
        if (is_end) ahead[link].ends++;
        ending = ahead[link].words == AheadWordsLast ||
            !word.ctrl && ahead[link].payload == AheadStoredLast && ahead[link].ends == 0;
      end
      if (cycle > ahead_watch_last(link)) ahead_watch_end(link, 0);
      else if (ending) ahead_watch_end(link, 1);
    end
    if (!(ahead[link].watching || ahead[link].pending)) return;
    if (ahead[link].replay.size() >= AheadWordsLimit) begin
      if (debug)
        $display(
            "MODEL cycle %0d: link %0d keeps its header ahead by one as matched, %0d words on",
            cycle,
            link,
            AheadWordsLimit
        );
      ahead_drop(link);
      return;
    end
    ahead[link].replay.push_back(word);
  endtask

  task automatic ahead_watch_end(int link, bit ended);
    longint close_cycle;
    longint header_cycle;
    close_cycle = ahead[link].close_cycle;
    header_cycle = ahead[link].header_cycle;
    ahead[link].watching = 0;
    if (ahead[link].fetch) begin
      if (ended) begin
        ahead[link].pending = 1;
        ahead_undecided++;
        ahead_fetch_undecided++;
        $display(
            "MODEL-UNSURE cycle %0d: link %0d may give up its header ahead by one into an event without a section (check %0d), taken as ahead by one",
            cycle, link, ahead[link].check_cycle);
        return;
      end
      ahead_fetch_late++;
      ahead_drop(link);
      return;
    end
    if (ended && header_cycle <= close_cycle + AheadHeaderLast &&
        cycle <= close_cycle + AheadEndLast) begin
      ahead[link].pending = 1;
      ahead_undecided++;
      $display(
          "MODEL-UNSURE cycle %0d: link %0d may give up its header ahead by one (close %0d, HEADER %0d, check %0d), taken as matched",
          cycle, link, close_cycle, header_cycle, ahead[link].check_cycle);
      return;
    end
    if (ended && header_cycle > close_cycle + AheadHeaderLast && cycle <= close_cycle + AheadEndLast)
      ahead_late_header++;
    if (ended && header_cycle <= close_cycle + AheadHeaderLast && cycle > close_cycle + AheadEndLast)
      ahead_late_end++;
    ahead_drop(link);
  endtask

  function automatic longint stray_total(int link);
    return longint'(link_count[link][LINK_EV_STRAY]) + word_count_now[link][0] +
        word_count_before[link][0];
  endfunction

  // A test that has read LINK_ERR[link][STRAY] with every count landed decides the
  // open header of the link: 0 matched, 1 given up, 2 neither, -1 none open
  task automatic ahead_resolve(int link, longint design_stray, output int outcome);
    string problem;
    outcome = -1;
    if (!ahead[link].pending) return;
    ahead_resolved++;
    outcome = 0;
    if (design_stray == stray_total(link)) begin
      ahead_drop(link);
      return;
    end
    ahead_switch(link, problem);
    if (problem != "") begin
      tb_top.fail($sformatf(
                  "model cannot give up the header ahead by one of link %0d: %s", link, problem));
      outcome = 2;
      return;
    end
    outcome = design_stray == stray_total(link) ? 1 : 2;
    if (outcome == 1) ahead_given_up++;
  endtask

  // Undo what the match did on this link since the check, then run the words after
  // the check with the header given up
  task automatic ahead_switch(int link, output string problem);
    int appended[$];
    int id;
    int key;
    int returned;
    int pages;
    ahead_event_t saved;
    link_in_t words[$];
    problem = "";
    foreach (ahead[link].touched[touched_id]) begin
      if (!events.exists(touched_id) || !(touched_id inside {order})) begin
        problem = $sformatf("event %0d has ended or been published", touched_id);
        return;
      end
    end
    foreach (ahead[link].touched[touched_id]) begin
      id = touched_id;
      saved = ahead[link].touched[id];
      key = id * NumLinks + link;
      pages = int'(events[id].used[link]) - int'(saved.used);
      if (events[id].closed[link] && !saved.closed[link])
        returned = int'(events[id].claim[link]) - int'(saved.used);
      else returned = pages;
      claim_out += returned;
      events[id].claim_left += returned;
      free_pages += pages;
      events[id].pages_held -= pages;
      events[id].used[link] = saved.used;
      events[id].closed[link] = saved.closed[link];
      events[id].length[link] = saved.length;
      events[id].flags[link] = saved.flags;
      events[id].crc[link] = saved.crc;
      if (saved.words.size() > 0) payload[key] = saved.words;
      else payload.delete(key);
    end
    for (int kind = 0; kind < 8; kind++) link_count[link][kind] -= ahead[link].counts[kind];

    // events L1-accepted since the check stay behind the restored queue
    foreach (lk_queue[link][index]) begin
      if (!(lk_queue[link][index] inside {ahead[link].queue}))
        appended.push_back(lk_queue[link][index]);
    end
    lk_queue[link] = ahead[link].queue;
    foreach (appended[index]) lk_queue[link].push_back(appended[index]);
    lk_open[link] = -1;
    lk_hdr_high[link] = ahead[link].hdr_high;
    lk_hdr_valid[link] = ahead[link].hdr_valid;
    lk_hdr_low[link] = ahead[link].hdr_low;
    lk_since[link] = ahead[link].since;
    lk_since_close[link] = ahead[link].since_close;
    words = ahead[link].replay;
    ahead_drop(link);

    // the header is stray with every word after it
    lk_state[link] = LkStray;
    lk_end_seen[link] = 0;
    count_link(link, LINK_EV_STRAY, 1);
    ahead_replay = 1;
    foreach (words[index]) link_word(link, words[index]);
    ahead_replay = 0;
  endtask

  task automatic store_word(int link, link_in_t word);
    int id;
    int key;
    id = lk_open[link];
    ahead_touch(link, id);
    if (lk_stored[link] >= int'(events[id].cap[link])) begin
      lk_flags[link][FLAG_TRUNCATED] = 1'b1;
      lk_state[link] = LkConsume;
      lk_end_seen[link] = 0;
      return;
    end
    // payload starts at line 1 of the first page, behind the close line
    if (lk_stored[link] == 0 || (lk_stored[link] + CloseLineWords) % PageWords == 0) begin
      events[id].used[link] += 1;
      events[id].pages_held++;
      events[id].claim_left--;
      free_pages--;
      claim_out--;
    end
    key = id * NumLinks + link;
    payload[key].push_back(word.data);
    lk_crc[link] = crc_half(lk_crc[link], word.data);
    lk_stored[link]++;
    if (word.code_err) begin
      lk_flags[link][FLAG_CODE_ERR] = 1'b1;
      count_link(link, LINK_EV_CODE_ERR, 1);
    end
  endtask

  task automatic header_word(int link, link_in_t word);
    if (lk_state[link] == LkHold) hold_give_up(link);
    case (lk_state[link])
      LkPay, LkEnd1, LkConsume:
      close_section(link, lk_open[link], lk_flags[link] | 8'(1 << FLAG_NO_END), cycle + 1);
      LkHdr1, LkHdr2: count_link(link, LINK_EV_STRAY, 1);
      default: ;
    endcase
    lk_state[link] = LkHdr1;
    lk_header_cycle[link] = cycle;
    lk_hdr_high[link] = word.data[7:0];
    lk_hdr_valid[link] = word.data[11:8] == 4'h0;
  endtask

  task automatic link_word(int link, link_in_t word);
    logic [3:0] kind;
    bit is_end;
    if (!word.valid) return;
    kind   = word.data[15:12];
    is_end = word.ctrl && kind == CTRL_END;
    if (word.ctrl && kind == CTRL_IDLE) return;

    // every other word a link in reset discards is stray
    if (lk_in_reset[link]) begin
      count_link(link, LINK_EV_STRAY, 1);
      return;
    end
    if (word.ctrl && kind == CTRL_HEADER) begin
      header_word(link, word);
      return;
    end
    case (lk_state[link])
      LkWait, LkDiscard: count_link(link, LINK_EV_STRAY, 1);
      LkHdr1, LkHdr2: begin
        // the abandoned HEADER and the interrupting word, discarded outside a section
        if (word.ctrl) begin
          count_link(link, LINK_EV_STRAY, 2);
          lk_state[link] = LkWait;
        end else if (lk_state[link] == LkHdr1) begin
          lk_hdr_low[link] = word.data;
          lk_state[link]   = LkHdr2;
        end else begin
          // the check is made in the next cycle with the deadlines seen in this one
          header_start(link, {lk_hdr_high[link], lk_hdr_low[link]}, word.data);
        end
      end
      LkPay: begin
        if (is_end) lk_state[link] = LkEnd1;
        else if (word.ctrl) lk_flags[link][FLAG_UNEXP_CTRL] = 1'b1;
        else store_word(link, word);
      end
      LkEnd1: begin
        if (is_end) close_section(link, lk_open[link], lk_flags[link], end_close_cycle(link));
        else lk_flags[link][FLAG_UNEXP_CTRL] = 1'b1;
      end
      LkConsume: begin
        if (is_end) begin
          if (lk_end_seen[link])
            close_section(link, lk_open[link], lk_flags[link], end_close_cycle(link));
          else lk_end_seen[link] = 1;
        end else if (!lk_rejected[link] && (word.ctrl || lk_end_seen[link])) begin
          lk_flags[link][FLAG_UNEXP_CTRL] = 1'b1;
        end
      end
      LkHold: hold_word(link, word);
      LkStray: begin
        count_link(link, LINK_EV_STRAY, 1);
        if (is_end) begin
          if (lk_end_seen[link]) lk_state[link] = LkWait;
          else lk_end_seen[link] = 1;
        end
      end
      default: ;
    endcase
  endtask

  // Seen from the cycle after the age since the L1A reaches the timeout. bunch less
  // l1a_bunch is that age in the cycle before, because l1a_bunch is taken a cycle
  // after the L1A and every two cycles hold one strobe.
  function automatic bit deadline_passed(int id);
    return bunch - events[id].l1a_bunch >= longint'(link_timeout);
  endfunction

  function automatic bit deadline_due(int link);
    if (lk_queue[link].size() == 0) return 0;
    return deadline_passed(lk_queue[link][0]);
  endfunction

  // First deadline cycle of an event whose deadline has passed
  function automatic longint first_deadline_cycle(int id);
    longint strobes;
    longint first;
    strobes = bunch - events[id].l1a_bunch - longint'(link_timeout);
    first   = cycle - 2 * strobes - longint'(!bc_strobe);
    return first < events[id].l1a_cycle ? events[id].l1a_cycle : first;
  endfunction

  // A HEADER or the second END wins over a deadline seen in the same cycle. Any other
  // word meets the closed section and is discarded as stray.
  function automatic bit word_wins_deadline(int link, link_in_t word);
    bit is_end;
    if (!word.valid || !word.ctrl || lk_in_reset[link]) return 0;
    if (word.data[15:12] == CTRL_HEADER) return 1;
    is_end = word.data[15:12] == CTRL_END;
    return is_end && (lk_state[link] == LkEnd1 || (lk_state[link] == LkConsume && lk_end_seen[link]));
  endfunction

  task automatic link_cycle(int link, link_in_t word);
    if (lk_reset_seen[link] && !lk_in_reset[link]) reset_over(link);
    lk_reset_seen[link] = lk_in_reset[link];
    if (ahead[link].watching || ahead[link].pending) ahead_word(link, word);

    // no close during a link reset after its RESET close
    if (lk_in_reset[link]) begin
      link_word(link, word);
      return;
    end
    // The check of the next cycle sees the deadlines of this one. If it opens, this
    // cycle's word is not held and goes to the section, and a header ahead by one
    // found by that check counts the word.
    if (lk_state[link] == LkHold) begin
      link_deadlines(link);
      if (!(lk_since_close[link] && lk_since[link] >= cycle + 1) && !hold_copy_wait(link)) begin
        hold_open(link);
        if (ahead[link].watching) ahead_word(link, word);
      end
    end
    if (deadline_due(link) && !word_wins_deadline(link, word)) begin
      link_deadlines(link);
      link_word(link, word);
    end else begin
      link_word(link, word);
      link_deadlines(link);
    end
  endtask

  // An event closes in the cycle after its first deadline cycle, or in the cycle after
  // the close before it if it was past its deadline by then
  task automatic link_deadlines(int link);
    int id;
    longint at;
    link_state_e previous_state;
    while (lk_queue[link].size() > 0) begin
      id = lk_queue[link][0];
      if (!deadline_passed(id)) break;
      previous_state = lk_state[link];
      if (cycle - lk_deadline_close[link] <= 2 && cycle - data_close_cycle <= 4) overdue_streaks++;
      lk_deadline_close[link] = cycle;
      at = first_deadline_cycle(id) + 1;
      if (lk_since[link] + 1 > at) at = lk_since[link] + 1;
      if (lk_open[link] == id) close_section(link, id, lk_flags[link] | 8'(1 << FLAG_TIMEOUT), at);
      else close_section(link, id, 8'(1 << FLAG_MISSING), close_without_section(link, at));
      // a header already under way belongs to a later event and is kept
      if (!(previous_state inside {LkStray, LkHdr1, LkHdr2, LkHold})) lk_state[link] = LkDiscard;
      else lk_state[link] = previous_state;
    end
  endtask

  task automatic link_reset(int link);
    ahead_drop(link);

    // a header whose check waits is stray with the words it held
    if (lk_state[link] == LkHold) begin
      count_link(link, LINK_EV_STRAY, 1 + hold[link].held.size());
      hold[link].held.delete();
    end
    if (lk_open[link] >= 0)
      close_section(link, lk_open[link], lk_flags[link] | 8'(1 << FLAG_RESET), cycle + 1);
    lk_state[link] = LkWait;
    lk_in_reset[link] = 1;
  endtask

  // The closes held by a link reset resume in the cycle after its bit of
  // STATUS.LINK_RESET_ACTIVE falls, which is this cycle. Events outside the mask come
  // first where they are older than the link's expected event.
  task automatic reset_over(int link);
    int head;
    int older;
    int id;
    if (lk_since[link] < cycle) lk_since[link] = cycle;
    head  = lk_queue[link].size() > 0 ? lk_queue[link][0] : -1;
    older = 0;
    foreach (lk_reset_masked[link][index]) begin
      id = lk_reset_masked[link][index];
      if (!events.exists(id)) continue;
      if (head < 0 || id < head) older++;
      events[id].closed[link] = 1'b1;
      close_cycle_of[id*NumLinks+link] = cycle + older;
      if (events[id].closed == {NumLinks{1'b1}}) events[id].ready_cycle = cycle;
    end
    lk_reset_masked[link].delete();
    lk_since[link] += older;
    if (older > 0) lk_since_close[link] = 1;
  endtask

  // END pair close: the cycle after the second END, or the check cycle for held words
  function automatic longint end_close_cycle(int link);
    return lk_replay_close[link] >= 0 ? lk_replay_close[link] : cycle + 1;
  endfunction

  // A valid header checked in the next cycle waits there while a close in front of
  // its event is still to come. A word counts toward the limits only if the check of
  // the cycle after it still waits.
  task automatic header_start(int link, evt_cnt_t evt, logic [15:0] bunch_word);
    bit valid;
    valid = lk_hdr_valid[link] && bunch_word[15:12] == 4'h0 &&
        int'(bunch_word[11:0]) < int'(orbit_len);
    if (ahead_replay || !valid || !(lk_since_close[link] && lk_since[link] >= cycle + 1)) begin
      header_check(link, evt, bunch_word, check_cycle(link));
      return;
    end
    // the events in front may still reach their deadlines, so the cap is that of the
    // queued event with the header's counter
    hold[link].evt = evt;
    hold[link].bunch_word = bunch_word;
    hold[link].target = -1;
    foreach (lk_queue[link][index]) begin
      if (hold[link].target < 0 && events[lk_queue[link][index]].evt == evt)
        hold[link].target = lk_queue[link][index];
    end
    hold[link].words = 0;
    hold[link].payload = 0;
    hold[link].ends = 0;
    hold[link].start = cycle;
    hold[link].held.delete();
    lk_state[link] = LkHold;
  endtask

  // A close in this cycle asks for the copy of the new event after the expected one,
  // and a word of the cycle of the close is never checked with it. The check of the
  // next cycle therefore keeps waiting, unless the header matches the expected event.
  function automatic bit hold_copy_wait(int link);
    int expected;
    if (!(lk_since_close[link] && lk_since[link] == cycle) || lk_queue[link].size() == 0) return 0;
    expected = lk_queue[link][0];
    if (events[expected].evt == hold[link].evt) return 0;
    foreach (order[index]) begin
      if (order[index] == expected && index + 1 < order.size()) return 1;
    end
    return 0;
  endfunction

  function automatic bit hold_stores(int link);
    int id;
    id = hold[link].target;
    if (id < 0 || !events.exists(id) || hold[link].payload >= int'(events[id].cap[link])) return 0;
    return !(events[id].level == EvDecided && !events[id].accept);
  endfunction

  // The END words count, and nothing after the END pair does
  task automatic hold_word(int link, link_in_t word);
    bit is_end;
    is_end = word.ctrl && word.data[15:12] == CTRL_END;
    hold[link].held.push_back(word);
    if (hold[link].ends >= 2) return;
    hold[link].words++;
    if (!word.ctrl && hold[link].ends == 0 && hold_stores(link)) hold[link].payload++;
    if (is_end) hold[link].ends++;
    if (hold[link].words == HoldWordsLast ||
        (!word.ctrl && hold[link].ends == 0 && hold[link].payload == HoldStoredLast))
      hold_give_up(link);
  endtask

  // The header is stray with every word after it
  task automatic hold_give_up(int link);
    link_in_t words[$];
    words = hold[link].held;
    hold[link].held.delete();
    holds_given_up++;
    if (debug)
      $display(
          "MODEL cycle %0d: link %0d gives up the header of evt %06h after %0d words",
          cycle,
          link,
          hold[link].evt,
          words.size()
      );
    lk_state[link] = LkStray;
    lk_end_seen[link] = 0;
    count_link(link, LINK_EV_STRAY, 1);
    foreach (words[index]) link_word(link, words[index]);
  endtask

  // The check opens in the next cycle, and the held words follow it
  task automatic hold_open(int link);
    link_in_t words[$];
    words = hold[link].held;
    hold[link].held.delete();
    holds_opened++;
    if (cycle + 1 - hold[link].start > holds_longest)
      holds_longest = int'(cycle + 1 - hold[link].start);
    if (debug)
      $display(
          "MODEL cycle %0d: link %0d opens the check of the header of evt %06h in cycle %0d after %0d words",
          cycle,
          link,
          hold[link].evt,
          cycle + 1,
          words.size()
      );
    lk_state[link] = LkHdr2;
    header_check(link, hold[link].evt, hold[link].bunch_word, cycle + 1);
    lk_replay_close[link] = cycle + 1;
    foreach (words[index]) begin
      if (ahead[link].watching || ahead[link].pending) ahead_word(link, words[index]);
      link_word(link, words[index]);
    end
    lk_replay_close[link] = -1;
  endtask

  // EVENT ENDS
  task automatic reject_event(int id);
    events[id].level  = EvDecided;
    events[id].accept = 0;
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (lk_open[link] == id && lk_state[link] inside {LkPay, LkEnd1}) begin
        lk_end_seen[link] = lk_state[link] == LkEnd1;
        lk_state[link] = LkConsume;
        lk_rejected[link] = 1;
      end
    end
  endtask

  task automatic end_at_l1(int id);
    release_at_l1(events[id].claim_left);
    events.delete(id);
  endtask

  task automatic release_at_l1(int claim);
    l1_claim_now += claim;
    claim_out -= claim;
    in_flight--;
  endtask

  // SLOT OF AN L0
  task automatic clear_slots();
    event_slot.delete();
    event_slots.delete();
    order_open_slots = '0;
  endtask

  // Whether an event still holds its slot after cycle at
  function automatic int slot_hold(int id, longint at);
    int index;
    if (timeout_claim.exists(id)) return SlotHeld;
    index = window_of(id);
    if (index < 0) return events.exists(id) ? SlotHeld : SlotFree;
    if (windows[index].slot_late >= 0 && windows[index].slot_late <= at) return SlotFree;
    if (windows[index].slot_early >= 0 && windows[index].slot_early <= at) return SlotMaybe;
    return SlotHeld;
  endfunction

  function automatic int slot_state(int slot, longint at);
    bit maybe;
    int hold;
    if (order_open_slots[slot]) return SlotMaybe;
    maybe = 0;
    foreach (event_slots[id]) begin
      if (!event_slots[id][slot]) continue;
      hold = slot_hold(id, at);
      if (hold == SlotHeld && $onehot(event_slots[id])) return SlotHeld;
      if (hold != SlotFree) maybe = 1;
    end
    return maybe ? SlotMaybe : SlotFree;
  endfunction

  // Against the counts after the cycle before this one, like the decision of the L0.
  // With no slot surely free the event can hold any slot that may be free.
  task automatic take_slot(int id);
    logic [NumSlots-1:0] maybe;
    int chosen;
    int state;
    int gone[$];
    foreach (event_slots[other]) if (slot_hold(other, cycle - 1) == SlotFree) gone.push_back(other);
    foreach (gone[index]) begin
      event_slot.delete(gone[index]);
      event_slots.delete(gone[index]);
    end
    chosen = -1;
    maybe  = '0;
    for (int slot = 0; slot < int'(NumSlots) && chosen < 0; slot++) begin
      state = slot_state(slot, cycle - 1);
      if (state == SlotFree) chosen = slot;
      else if (state == SlotMaybe) maybe[slot] = 1'b1;
    end
    if (chosen < 0) begin
      for (int slot = int'(NumSlots) - 1; slot >= 0; slot--) if (maybe[slot]) chosen = slot;
      if (chosen < 0) begin
        $display("MODEL-INTERNAL cycle %0d: an L0 is taken with every slot held", cycle);
        chosen = 0;
        maybe  = '1;
      end
    end
    event_slot[id]  = chosen;
    event_slots[id] = maybe | NumSlots'(1) << chosen;
    if (debug)
      $display(
          "MODEL cycle %0d: evt %06h gets slot %0d (may hold %b)",
          cycle,
          events[id].evt,
          chosen,
          event_slots[id]
      );
  endtask

  // A timeout counts, halts and frees its slot only when its log entry is made. An L1
  // timeout found in cycle f ends its event at L1 in f + 1 whenever it is entered.
  task automatic timeout_found(viol_code_e code, int id, longint found);
    if (!event_slot.exists(id)) begin
      $display("MODEL-INTERNAL cycle %0d: timeout of %0d without a slot", cycle, id);
      event_slot[id]  = 0;
      event_slots[id] = '1;
    end
    tb_top.u_ref_log.report_timeout(code, id, events[id].evt, events[id].bc, found + 2,
                                    event_slot[id], event_slots[id]);
    if (debug)
      $display("MODEL cycle %0d: timeout %0d of evt %06h found", cycle, code, events[id].evt);
    if (code == VIOL_L1_TIMEOUT) begin
      timeout_claim[id] = events[id].claim_left;
      timeout_claim_at[id] = found + 1;
      events.delete(id);
      if (found + 1 <= cycle) timeout_ends_at_l1(id);
    end else begin
      timeout_claim[id] = -1;
      reject_event(id);
    end
  endtask

  task automatic timeout_ends_at_l1(int id);
    l1_claim_now += timeout_claim[id];
    claim_out -= timeout_claim[id];
    timeout_claim[id] = 0;
    timeout_claim_at.delete(id);
  endtask

  task automatic timeouts_end_at_l1();
    int ending[$];
    foreach (timeout_claim_at[id]) if (timeout_claim_at[id] <= cycle) ending.push_back(id);
    foreach (ending[index]) timeout_ends_at_l1(ending[index]);
  endtask

  // Called by the log model in the cycle of the entry
  task automatic timeout_entered(viol_code_e code, int id, evt_cnt_t evt);
    int index;
    count_violation(code, evt);
    if (!timeout_claim.exists(id)) return;  // dropped by a run clear
    if (timeout_claim[id] >= 0) begin
      if (timeout_claim_at.exists(id)) begin
        $display("MODEL-INTERNAL: L1 timeout of %0d entered before its event ended", id);
        timeout_ends_at_l1(id);
      end
      in_flight--;
    end
    timeout_claim.delete(id);
    if (slot_deferred.exists(id)) begin
      slot_deferred.delete(id);
      in_flight--;
      index = window_of(id);
      if (index >= 0) windows[index].slot_nominal = 1;
    end
  endtask

  task automatic accept_l1(int id);
    events[id].level = EvWaitL2;
    events[id].l1a_bunch = bunch;
    events[id].l1a_cycle = cycle;
    l2_pending.push_back(id);
    order.push_back(id);
    builder_queue.push_back(id);
    issue_queue.push_back(id);
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (events[id].mask[link] && lk_queue[link].size() == 0) begin
        lk_since[link] = cycle;
        lk_since_close[link] = 0;
      end
      if (events[id].mask[link]) lk_queue[link].push_back(id);
      else if (lk_in_reset[link]) lk_reset_masked[link].push_back(id);
      else events[id].closed[link] = 1'b1;
    end
    if (events[id].closed == {NumLinks{1'b1}}) events[id].ready_cycle = cycle;
  endtask

  // TRIGGER MESSAGES
  function automatic bit l0_decision(int slots_free, int pages, int unsigned claim);
    return slots_free > 0 && pages >= int'(claim);
  endfunction

  task automatic l0_message(trig_msg_t message);
    trig_status_t status;
    int unsigned claim;
    int id;
    bit decision;
    link_mask_t mask;
    status = '0;
    if (!first_l0 && message.evt != evt_cnt_t'(last_l0_evt + 1)) status[TSTAT_EVT_SEQ] = 1'b1;
    first_l0 = 0;
    last_l0_evt = message.evt;
    if (held_busy) l0_while_busy++;
    if (held_busy && held_age > int'(reaction_time)) status[TSTAT_L0_BUSY] = 1'b1;
    mask = held_before.link_en;
    claim = held_before.claim;

    // taken against the counts after the cycle of presentation, at the latest returns;
    // the earliest returns must not change the decision
    decision = l0_decision(late_free_slots, late_available, claim);
    if (debug) begin
      string line;
      line = "";
      foreach (builder_queue[index])
      line = {line, $sformatf(" %06h", events[builder_queue[index]].evt)};
      $display(
          "MODEL cycle %0d: L0 evt %06h sees %0d in flight (L1 pending %0d, builder queue%s), available %0d to %0d",
          cycle, message.evt, in_flight, l1_pending.size(), line, late_available, early_available);
    end
    if (decision != l0_decision(early_free_slots, early_available, claim)) begin
      l0_unsure++;
      $display(
          "MODEL-UNSURE cycle %0d: L0 evt %06h decision depends on return timing (slots %0d to %0d, pages %0d to %0d, claim %0d)",
          cycle, message.evt, late_free_slots, early_free_slots, late_available, early_available,
          claim);
    end
    // one report per message: L0_NO_RES, then L0_BUSY, then EVT_SEQUENCE
    if (!decision) begin
      violation(VIOL_L0_NO_RES, message.evt);
      l0_refused++;
      return;
    end
    if (held_busy && !status[TSTAT_L0_BUSY] && late_available < int'(claim + held_now.page_reserve))
      reserve_l0s++;
    if (status[TSTAT_L0_BUSY]) violation(VIOL_L0_BUSY, message.evt);
    else if (status[TSTAT_EVT_SEQ]) violation(VIOL_EVT_SEQUENCE, message.evt);

    id = next_id++;
    events[id] = '{
        evt: message.evt,
        bc: message.bc,
        orbit: message.orbit,
        classes: message.classes,
        cluster: message.cluster,
        mask: mask,
        status: status,
        l0_bunch: held_bunch,
        l1a_bunch: 0,
        l0_cycle: cycle,
        l1a_cycle: 0,
        ready_cycle: 0,
        level: EvWaitL1,
        accept: 0,
        closed: '0,
        length: '0,
        cap: '0,
        flags: '0,
        crc: '0,
        claim: '0,
        used: '0,
        pages_held: 0,
        claim_left: claim,
        fragment_words: 0
    };
    for (int link = 0; link < int'(NumLinks); link++) begin
      events[id].cap[link] = held_before.cap[link];
      if (mask[link]) events[id].claim[link] = 5'(claim_pages(held_before.cap[link]));
    end
    take_slot(id);
    claim_out += claim;
    in_flight++;
    l0_taken++;
    l0_claim_now = int'(claim);
    l1_pending.push_back(id);
  endtask

  task automatic window_check(int id, bit level_two);
    longint delay;
    delay = held_bunch - events[id].l0_bunch;
    if (!level_two && (delay < longint'(l1_min) || delay > longint'(l1_max))) begin
      violation(VIOL_L1_WINDOW, events[id].evt);
      events[id].status[TSTAT_L1_WINDOW] = 1'b1;
    end
    if (level_two && (delay < longint'(l2_min) || delay > longint'(l2_max))) begin
      violation(VIOL_L2_WINDOW, events[id].evt);
      events[id].status[TSTAT_L2_WINDOW] = 1'b1;
    end
  endtask

  task automatic l1_message(trig_msg_t message);
    int found;
    int id;
    found = -1;
    foreach (l1_pending[index]) begin
      if (found < 0 && events[l1_pending[index]].evt == message.evt) found = index;
    end
    if (found < 0) begin
      if (evt_in_list(message.evt, builder_queue)) violation(VIOL_DUPLICATE, message.evt);
      else violation(VIOL_ORPHAN, message.evt);
      return;
    end
    id = l1_pending[found];
    if (events[id].bc != message.bc || events[id].orbit != message.orbit) begin
      violation(VIOL_MISMATCH, message.evt);
      return;
    end
    for (int older = 0; older < found; older++)
      timeout_found(VIOL_L1_TIMEOUT, l1_pending.pop_front(), cycle - 1);
    void'(l1_pending.pop_front());
    window_check(id, 0);
    if (message.kind == TRIG_L1A) accept_l1(id);
    else end_at_l1(id);
  endtask

  task automatic l2_message(trig_msg_t message);
    int found;
    int id;
    found = -1;
    foreach (l2_pending[index]) begin
      if (found < 0 && events[l2_pending[index]].evt == message.evt) found = index;
    end
    if (found < 0) begin
      if (evt_in_list(message.evt, l1_pending)) violation(VIOL_L2_NOT_L1A, message.evt);
      else if (evt_in_list(message.evt, builder_queue)) violation(VIOL_DUPLICATE, message.evt);
      else violation(VIOL_ORPHAN, message.evt);
      return;
    end
    id = l2_pending[found];
    if (events[id].bc != message.bc || events[id].orbit != message.orbit) begin
      violation(VIOL_MISMATCH, message.evt);
      return;
    end
    for (int older = 0; older < found; older++)
      timeout_found(VIOL_L2_TIMEOUT, l2_pending.pop_front(), cycle - 1);
    void'(l2_pending.pop_front());
    window_check(id, 1);
    if (message.kind == TRIG_L2A) begin
      events[id].level  = EvDecided;
      events[id].accept = 1;
    end else begin
      reject_event(id);
    end
  endtask

  task automatic trigger_message(trig_msg_t message);
    tb_top.u_ref_log.message_begin(message);
    if (debug)
      $display(
          "MODEL cycle %0d bunch %0d: message kind %0d evt %06h bc %03h cluster %0d",
          cycle,
          bunch,
          message.kind,
          message.evt,
          message.bc,
          message.cluster
      );
    if (message.kind > TRIG_L2R) begin
      violation(VIOL_BAD_TYPE, message.evt);
      return;
    end
    if (message.cluster == 0 || message.cluster > 8) begin
      violation(VIOL_CLUSTER, message.evt);
      return;
    end
    case (message.kind)
      TRIG_L0: l0_message(message);
      TRIG_L1A, TRIG_L1R: l1_message(message);
      default: l2_message(message);
    endcase
  endtask

  // Age in this cycle, bc_strobe cycles from the cycle of the L0 up to this one
  function automatic longint age_of(int id);
    return strobes_before - events[id].l0_bunch;
  endfunction

  // An event times out in the first cycle in which its age reaches the timeout, and a
  // decision presented in that cycle, which acts in the next one, finds it timed out
  task automatic trigger_timeouts();
    while (l1_pending.size() > 0) begin
      if (age_of(l1_pending[0]) < longint'(l1_timeout)) break;
      timeout_found(VIOL_L1_TIMEOUT, l1_pending.pop_front(), cycle);
    end
    while (l2_pending.size() > 0) begin
      if (age_of(l2_pending[0]) < longint'(l2_timeout)) break;
      timeout_found(VIOL_L2_TIMEOUT, l2_pending.pop_front(), cycle);
    end
  endtask

  // FRAGMENTS
  task automatic build_fragment(int id, ref logic [31:0] words[$]);
    logic [31:0] crc;
    int key;
    int length;
    event_t event_record;
    event_record = events[id];
    words = {};
    words.push_back({8'hA5, 4'h1, 4'h0, 8'd20, 4'h0, event_record.cluster});
    words.push_back({event_record.status, event_record.evt});
    words.push_back({4'h0, event_record.mask, 4'h0, event_record.bc});
    words.push_back(event_record.orbit);
    words.push_back(event_record.classes[31:0]);
    words.push_back(event_record.classes[63:32]);
    words.push_back(event_record.classes[95:64]);
    words.push_back({28'h0, event_record.classes[99:96]});
    for (int link = 0; link < 12; link++) begin
      if (link < int'(NumLinks) && event_record.mask[link])
        words.push_back({event_record.flags[link], 12'h000, event_record.length[link]});
      else words.push_back('0);
    end
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (!event_record.mask[link]) continue;
      key = id * NumLinks + link;
      length = event_record.length[link];
      for (int pair = 0; pair < (length + 1) / 2; pair++) begin
        words.push_back(
            {(2 * pair + 1 < length) ? payload[key][2*pair+1] : 16'h0000, payload[key][2*pair]});
      end
      words.push_back(EndPairWord);
      words.push_back(event_record.crc[link]);
    end
    words.push_back({8'h5A, 7'h0, 1'b0, 16'(words.size() + 3)});
    words.push_back('0);
    crc = '1;
    foreach (words[index]) crc = crc_full(crc, words[index]);
    words.push_back(crc ^ 32'hFFFF_FFFF);
  endtask

  task automatic publish();
    int id;
    logic [31:0] words[$];
    while (order.size() > 0) begin
      id = order[0];
      if (!event_ready(id)) break;
      if (events[id].accept) begin
        build_fragment(id, words);
        exp_words[id] = words;
        events[id].fragment_words = words.size();
        exp_ids.push_back(id);
        published_ids[exp_published] = id;
        exp_published++;
        stat_events++;
        stat_acquisition += events[id].ready_cycle - events[id].l0_cycle;
        stat_words += words.size();
        stat_pages += events[id].pages_held;
        if (debug)
          $display(
              "MODEL cycle %0d: publish evt %06h, %0d words, %0d pages, free %0d, claims %0d",
              cycle,
              events[id].evt,
              words.size(),
              events[id].pages_held,
              free_pages,
              claim_out
          );
        port_queue.push_back(id);
      end
      open_window(id);
      void'(order.pop_front());
    end
  endtask

  task automatic open_window(int id);
    window_t window;
    window.id = id;
    window.readout = events[id].accept;
    window.cut = 0;
    window.created = cycle;
    window.taken = -1;
    window.pages = events[id].pages_held;
    window.pages_nominal = 0;
    window.early_ptr = 0;
    window.late_ptr = 0;
    window.port_ptr = 0;
    window.slot_nominal = 0;
    window.slot_late = -1;
    window.words = events[id].fragment_words;
    window.slot_early = !window.readout || window.words <= int'(ReadAhead) ? cycle : -1;
    if (window.readout) window.page_end = page_ends(id);
    else for (int page = 0; page < window.pages; page++) window.page_end.push_back(0);
    foreach (window.page_end[page]) begin
      window.page_late.push_back(-1);
      window.page_early.push_back(window.page_end[page] <= int'(ReadAhead) ? cycle : -1);
    end
    windows.push_back(window);
  endtask

  // BUILDER TIMELINE
  function automatic int window_of(int id);
    foreach (windows[index]) if (windows[index].id == id) return index;
    return -1;
  endfunction

  task automatic free_page(int id);
    int index;
    events[id].pages_held--;
    free_pages++;
    index = window_of(id);
    if (index >= 0) windows[index].pages_nominal++;
  endtask

  task automatic retire(int id);
    int index;
    for (int link = 0; link < int'(NumLinks); link++) payload.delete(id * NumLinks + link);
    events.delete(id);
    foreach (builder_queue[index]) begin
      if (builder_queue[index] == id) begin
        builder_queue.delete(index);
        break;
      end
    end
    if (timeout_claim.exists(id)) begin
      slot_deferred[id] = 1;
      return;
    end
    in_flight--;
    index = window_of(id);
    if (index >= 0) windows[index].slot_nominal = 1;
  endtask

  // Fragment words sent once the last payload word of each page of an event has been
  // sent, in stream order. Page k of a section ends after payload word
  // FirstPageWords + k * PageWords, and the END and CRC words come from no page.
  function automatic int_queue_t page_ends(int id);
    int_queue_t ends;
    int offset;
    int length;
    int last;
    offset = HeaderWords;
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (!events[id].mask[link]) continue;
      length = events[id].length[link];
      for (int page = 0; page < int'(section_pages(length)); page++) begin
        last = FirstPageWords + page * PageWords;
        if (last > length) last = length;
        ends.push_back(offset + (last + 1) / 2);
      end
      offset += (length + 1) / 2 + 2;
    end
    return ends;
  endfunction

  task automatic start_readout(int id);
    read_active = 1;
    read_id = id;
    read_word = 0;
    read_total = events[id].fragment_words;
    read_wait = events[id].ready_cycle < read_last_done ? 0 : BuilderLatency;
    read_free_at = page_ends(id);
  endtask

  task automatic builder_step();
    int id;

    // readout engine, one word a cycle with rdo_ready
    if (read_active) begin
      if (read_wait > 0) read_wait--;
      else if (rdo_ready && !(read_word == 0 && pause)) begin
        read_word++;
        while (read_free_at.size() > 0 && read_free_at[0] <= read_word) begin
          void'(read_free_at.pop_front());
          free_page(read_id);
        end
        if (read_word == read_total) begin
          events_read++;
          retire(read_id);
          read_active = 0;
          read_last_done = cycle;
        end
      end
    end

    // discard walk
    if (discard_active) begin
      if (discard_wait > 0) discard_wait--;
      else begin
        while (events[discard_id].pages_held > 0) free_page(discard_id);
        events_discarded++;
        retire(discard_id);
        discard_active = 0;
      end
    end

    // issue in queue order
    if (!discard_active && issue_queue.size() > 0 && request != RqBuilder) begin
      id = issue_queue[0];
      if (event_ready(id)) begin
        if (!events[id].accept) begin
          discard_active = 1;
          discard_id = id;
          discard_wait = 2 + DiscardCyclesPerPage * events[id].pages_held;
          void'(issue_queue.pop_front());
        end else if (!read_active) begin
          start_readout(id);
          void'(issue_queue.pop_front());
        end
      end
    end
  endtask

  // The readout in progress is cut and returns everything by the end of the reset,
  // which comes within 200 + 20 P cycles of STATUS.BUILDER_RESET_ACTIVE rising in A + 2.
  task automatic builder_reset();
    int pages;
    int index;
    builder_resets++;
    cut_watch_last = cycle + CutFirstWordLast;
    if (port_id >= 0) cut_allowed[port_id] = 1;
    cut_watch();
    pages = 0;
    if (read_active) begin
      index = window_of(read_id);
      pages += windows[index].pages;
    end
    foreach (windows[index])
      if (!windows[index].readout && !window_done(index)) pages += windows[index].pages;
    start_request(RqBuilder, 4, 2 + BuilderResetFixed + BuilderResetPerPage * pages);
    reset_end_high = request_end_high;
    foreach (windows[index]) begin
      if (!windows[index].readout && windows[index].taken >= 0 && windows[index].taken <= cycle)
        windows[index].cut = 1;
    end
    if (read_active) begin
      index = window_of(read_id);
      windows[index].cut = 1;
      windows[index].taken = cycle;
      foreach (windows[index].page_late[page]) begin
        if (windows[index].page_late[page] < 0) windows[index].page_late[page] = request_end_high;
        if (windows[index].page_early[page] < 0) windows[index].page_early[page] = cycle;
      end
      if (windows[index].slot_late < 0) windows[index].slot_late = request_end_high;
      if (windows[index].slot_early < 0) windows[index].slot_early = cycle;
      while (events[read_id].pages_held > 0) free_page(read_id);
      events_aborted++;
      events_read++;  // a cut fragment counts as read
      retire(read_id);
      read_active = 0;
      read_last_done = cycle;
    end
    clamp_cut_windows(request_end_high);
  endtask

  // The fragment whose first word is presented in this cycle, or the next one while
  // pause holds it back
  task automatic cut_watch();
    if (port_id >= 0 || port_queue.size() == 0) return;
    if ((rdo_valid && rdo_word.first) || pause || pause_before) cut_allowed[port_queue[0]] = 1;
  endtask

  // REGISTERS OF THE NEW UNITS
  function automatic bit feature_writable(logic [15:0] addr);
    if (addr >= 16'h0280 && addr < 16'h0280 + 4 * NumLinks) return 1;
    return addr >= 16'h4000 && addr < 16'h4000 + 16'h0400 * NumLinks;
  endfunction

  function automatic bit feature_readable(logic [15:0] addr);
    if (addr >= 16'h00A0 && addr <= 16'h00B4) return 1;
    if (addr >= 16'h2000 && addr < 16'h2808) return 1;
    if (addr >= 16'h2810 && addr <= 16'h2830) return 1;
    return feature_writable(addr);
  endfunction

  // RECOVERY REQUESTS
  // STATUS.RECOVERY_BUSY, or as it will be in a cycle ahead where the end is known
  function automatic bit recovery_busy(int ahead = 0);
    if (request == RqNone) return 0;
    if (ahead == 0 || (recovery_hold && !request_ending && request != RqRunClear)) return 1;
    return current_cycle() + ahead <= request_end_high;
  endfunction

  // The cycle of a call from a test, which may run at a clock edge before this model
  function automatic longint current_cycle();
    return $realtime - last_step_time >= ClockPeriod ? cycle + 1 : cycle;
  endfunction

  function automatic bit request_refused(logic [15:0] addr, logic [31:0] data, int ahead = 0);
    logic [2:0] requests;
    if (addr == RegLinkReset) return |data[NumLinks-1:0] && recovery_busy(ahead);
    requests = {data[CmdRunClearBit], data[CmdBuilderReset], data[CmdHaltClear]};
    if ($countones(requests) > 1) return 1;
    return |requests && recovery_busy(ahead);
  endfunction

  // D is at least end_low and at most end_high cycles after the access phase A
  task automatic start_request(request_e kind, int unsigned end_low, int unsigned end_high);
    request = kind;
    request_start = cycle;
    request_end_low = cycle + end_low;
    request_end_high = cycle + end_high;
  endtask

  // The nominal end of a request, at its latest cycle or where a test saw it end
  task automatic request_done();
    case (request)
      RqLink: begin
        for (int link = 0; link < int'(NumLinks); link++) lk_in_reset[link] = 0;
        set_irq(IrqLinkResetDone);
      end
      RqBuilder: set_irq(IrqBuilderResetDone);
      RqRunClear: clear_counters();
      default: ;
    endcase
    request = RqNone;
    request_ending = 0;
  endtask

  // Called by a test that knows a link or builder reset has ended (a status read with
  // STATUS.RECOVERY_BUSY low, or busy low). The window of the end closes there, but
  // never before its earliest cycle. The busy and status checks hold the design to
  // the window.
  task automatic recovery_over();
    longint end_cycle;
    if (request != RqLink && request != RqBuilder) return;
    end_cycle = cycle < request_end_low ? request_end_low : cycle;
    if (end_cycle < request_end_high) request_end_high = end_cycle;
    if (request == RqBuilder) clamp_cut_windows(request_end_high);
    if (cycle >= request_end_low) request_done();
    else request_ending = 1;
  endtask

  // Everything a builder reset cuts or waits for is back by its end
  task automatic clamp_cut_windows(longint end_cycle);
    foreach (windows[index]) begin
      if (!windows[index].cut) continue;
      foreach (windows[index].page_late[page])
      if (windows[index].page_late[page] > end_cycle) windows[index].page_late[page] = end_cycle;
      if (windows[index].slot_late > end_cycle) windows[index].slot_late = end_cycle;
    end
    if (reset_end_high > end_cycle) reset_end_high = end_cycle;
  endtask

  // Kept for tests that end a run clear themselves; the model times it
  task automatic run_clear_over();
  endtask

  task automatic link_reset_request(link_mask_t mask);
    start_request(RqLink, 3, LinkResetLimit);
    request_links = mask;
    for (int link = 0; link < int'(NumLinks); link++) if (mask[link]) link_reset(link);
  endtask

  // Every event is dropped. A fragment that the builder has already issued keeps its
  // expected words, because the design closes it with an abort trailer or, if its
  // trailer is already queued, sends it whole.
  task automatic run_clear();
    int kept[$];
    int waiting[$];
    foreach (exp_ids[index]) begin
      if (!(exp_ids[index] inside {issue_queue})) begin
        kept.push_back(exp_ids[index]);
        cut_allowed[exp_ids[index]] = 1;
      end else begin
        exp_words.delete(exp_ids[index]);
      end
    end
    exp_ids = kept;
    foreach (port_queue[index])
      if (port_queue[index] inside {kept}) waiting.push_back(port_queue[index]);
    port_queue = waiting;
    builder_resets += kept.size();
    events_aborted += kept.size();
    run_clears++;
    start_request(RqRunClear, RunClearCycles, RunClearCycles);
    fill_done_cycle = request_end_high;
    events.delete();
    payload.delete();
    close_cycle_of.delete();
    close_length_of.delete();
    close_flags_of.delete();
    for (int link = 0; link < int'(NumLinks); link++) begin
      lk_state[link] = LkWait;
      lk_queue[link].delete();
      lk_open[link] = -1;
      lk_stored[link] = 0;
      lk_flags[link] = '0;
      lk_crc[link] = '1;
      lk_end_seen[link] = 0;
      lk_rejected[link] = 0;
      lk_in_reset[link] = 0;
      lk_reset_seen[link] = 0;
      lk_reset_masked[link].delete();
      hold[link].held.delete();
      lk_since_close[link] = 0;
      ahead_drop(link);
    end
    l1_pending.delete();
    l2_pending.delete();
    timeout_claim.delete();
    timeout_claim_at.delete();
    slot_deferred.delete();
    clear_slots();
    order.delete();
    builder_queue.delete();
    issue_queue.delete();
    read_active = 0;
    read_id = -1;
    read_free_at.delete();
    discard_active = 0;
    discard_id = -1;
    first_l0 = 1;
    halted = 0;
    free_pages = idle_free_pages;
    claim_out = 0;
    in_flight = 0;
    windows.delete();
    claim_windows.delete();
    filled = 0;
    tb_top.u_ref_inject.clear_lanes();
  endtask

  // RETURN WINDOWS
  // Page returns are bounded in stream order, so the bounds that have passed are a
  // prefix of the pages
  task automatic advance_window(int index);
    while (windows[index].early_ptr < windows[index].pages &&
           windows[index].page_early[windows[index].early_ptr] >= 0 &&
           windows[index].page_early[windows[index].early_ptr] <= cycle)
      windows[index].early_ptr++;
    while (windows[index].late_ptr < windows[index].pages &&
           windows[index].page_late[windows[index].late_ptr] >= 0 &&
           windows[index].page_late[windows[index].late_ptr] <= cycle)
      windows[index].late_ptr++;
  endtask

  function automatic bit window_done(int index);
    return windows[index].slot_late >= 0 && windows[index].slot_late <= cycle &&
        windows[index].late_ptr == windows[index].pages;
  endfunction

  // Latest returns of a discard: the builder takes its command once it has taken the
  // one before it, and a readout is taken no later than its first word leaves.
  task automatic time_discards();
    longint taken_before;
    longint late;
    taken_before = -1;
    foreach (windows[index]) begin
      if (!windows[index].readout && windows[index].taken < 0 && (index == 0 || taken_before >= 0)) begin
        late = windows[index].created + CloseReturnLimit;
        if (taken_before > late) late = taken_before;
        if (reset_end_high > late) late = reset_end_high;
        windows[index].taken = late;
        late += DiscardFixed + DiscardPerPage * windows[index].pages;
        foreach (windows[index].page_late[page]) windows[index].page_late[page] = late;
        windows[index].slot_late = late;
      end
      taken_before = windows[index].taken;
    end
  endtask

  // Fragment words at the port set the latest returns of the readout on the stream
  task automatic port_word();
    int index;
    if (!(rdo_valid && rdo_ready)) return;
    if (rdo_word.first) begin
      port_id = port_queue.size() > 0 ? port_queue.pop_front() : -1;
      port_words = 0;
      port_first_at[port_id] = cycle;
    end
    port_words++;
    if (rdo_word.last) port_last_at[port_id] = cycle;
    index = port_id >= 0 ? window_of(port_id) : -1;
    if (index >= 0 && !windows[index].cut) begin
      if (windows[index].taken < 0) windows[index].taken = cycle;
      while (windows[index].port_ptr < windows[index].pages &&
             (windows[index].page_end[windows[index].port_ptr] <= port_words || rdo_word.last)) begin
        windows[index].page_late[windows[index].port_ptr] = cycle + PageReturnLimit;
        windows[index].port_ptr++;
      end
      for (
          int page = windows[index].early_ptr;
          page < windows[index].pages &&
          windows[index].page_end[page] <= port_words + int'(ReadAhead);
          page++
      ) begin
        if (windows[index].page_early[page] < 0) windows[index].page_early[page] = cycle;
      end
      if (windows[index].slot_early < 0 && windows[index].words <= port_words + int'(ReadAhead))
        windows[index].slot_early = cycle;
      if (rdo_word.last) windows[index].slot_late = cycle + SlotReturnLimit;
    end
    if (rdo_word.last) port_id = -1;
  endtask

  // Counts after this cycle with every return at its earliest and at its latest cycle
  task automatic window_counts(output int early_slots, output int early_pages,
                               output int late_slots, output int late_pages);
    bit entry_waits;
    early_slots = NumSlots - in_flight;
    late_slots  = early_slots;
    early_pages = available_pages();
    late_pages  = early_pages;
    for (int index = int'(windows.size()) - 1; index >= 0; index--) begin
      advance_window(index);
      entry_waits = timeout_claim.exists(windows[index].id);
      early_slots += int'(!entry_waits && windows[index].slot_early >= 0 &&
                          windows[index].slot_early <= cycle) - int'(windows[index].slot_nominal);
      early_pages += windows[index].early_ptr - windows[index].pages_nominal;
      late_slots += int'(!entry_waits && windows[index].slot_late >= 0 &&
                         windows[index].slot_late <= cycle) - int'(windows[index].slot_nominal);
      late_pages += windows[index].late_ptr - windows[index].pages_nominal;
      if (window_done(
              index
          ) && windows[index].slot_nominal && windows[index].pages_nominal == windows[index].pages)
        windows.delete(index);
    end
    for (int index = int'(claim_windows.size()) - 1; index >= 0; index--) begin
      if (claim_windows[index].late > cycle) late_pages -= claim_windows[index].pages;
      else claim_windows.delete(index);
    end
  endtask

  // HELD STATE
  task automatic capture_held();
    held_now.run_en = run_en;
    held_now.force_busy = force_busy;
    held_now.link_en = link_en;
    held_now.slot_reserve = slot_reserve;
    held_now.page_reserve = page_reserve;
    held_now.claim = claim_of_mask(link_en);
    for (int link = 0; link < int'(NumLinks); link++) held_now.cap[link] = 12'(cap[link]);
    held_now.halted = halted;
    held_now.filled = filled;
    held_now.recovery_low = request != RqNone && cycle > request_start && cycle <= request_end_low;
    held_now.recovery_high = request != RqNone && cycle > request_start && cycle <= request_end_high;
    held_now.unfilled_low = !filled && !(request == RqRunClear && cycle < request_start + 6);
    held_now.unfilled_high = !filled && !(request == RqRunClear && cycle < request_start + 3);
  endtask

  // BUSY
  // Busy of the next cycle. The slot and page causes come from the counts after the
  // previous cycle less the L0 taken in this one, with the claim of LINK_EN of the
  // previous cycle and RESERVE of this one, and the other causes as they are in this
  // cycle. The claim of an
  // event that ended at L1 in this cycle counts only after the next one.
  function automatic busy_causes_t causes_of(int free_slots, int available, bit recovery,
                                             bit unfilled);
    busy_causes_t causes;
    int taken_slots;
    int taken_pages;
    taken_slots = l0_claim_now >= 0 ? 1 : 0;
    taken_pages = l0_claim_now >= 0 ? l0_claim_now : 0;
    causes = '0;
    causes[BUSY_SLOT] = free_slots - taken_slots < 1 + int'(held_now.slot_reserve);
    causes[BUSY_PAGE] = available - taken_pages < int'(held_before.claim + held_now.page_reserve);
    causes[BUSY_HALT] = held_now.halted || halt_now;  // a halting entry counts in its cycle
    causes[BUSY_FORCED] = !held_now.run_en || held_now.force_busy || unfilled;
    causes[BUSY_RECOVERY] = recovery;
    return causes;
  endfunction

  task automatic update_busy();
    int early_slots;
    int early_pages;
    int late_slots;
    int late_pages;
    int slots_up;
    int slots_down;
    bit halt_up;
    bit halt_down;
    model_causes =
        causes_of(busy_free_slots, busy_available, held_now.recovery_low, held_now.unfilled_low);
    causes_low =
        causes_of(early_free_slots, early_available, held_now.recovery_low, held_now.unfilled_low);
    causes_high =
        causes_of(late_free_slots, late_available, held_now.recovery_high, held_now.unfilled_high);
    // the available pages grow while the free list fills, in steps the specification
    // leaves open
    if (held_now.unfilled_high || held_before.unfilled_high) begin
      causes_low[BUSY_PAGE]  = 1'b0;
      causes_high[BUSY_PAGE] = 1'b1;
    end
    // timeouts that wait together and differ in HALT_MASK can halt in either order
    tb_top.u_ref_log.halt_spread(halt_up, halt_down);
    if (halt_up) causes_high[BUSY_HALT] = 1'b1;
    if (halt_down) causes_low[BUSY_HALT] = 1'b0;
    model_busy = |model_causes;
    busy_low   = |causes_low;
    busy_high  = |causes_high;
    window_counts(early_slots, early_pages, late_slots, late_pages);
    tb_top.u_ref_log.order_spread(slots_up, slots_down);
    early_slots += slots_up;
    late_slots -= slots_down;
    busy_free_slots = NumSlots - in_flight;
    busy_available = available_pages() - l1_claim_now;
    early_free_slots = early_slots;
    early_available = early_pages - l1_claim_now;
    late_free_slots = late_slots;
    late_available = late_pages - l1_claim_now;
    idle_nominal = in_flight == 0 && claim_out + l1_claim_now == 0;
    idle_possibly = early_slots == int'(NumSlots) && claim_out + l1_claim_now == 0;
    idle_surely = late_slots == int'(NumSlots) && claim_out + l1_claim_now == 0 &&
        claim_windows.size() == 0;
    l0_claim_now = -1;
    l1_claim_now = 0;
  endtask

  // The port against the bounds of this cycle
  task automatic check_busy();
    string expected;
    if (busy === busy_low || busy === busy_high) return;
    busy_errors++;
    expected = busy_low ? "high" : "low";
    if (busy_reports < 5) begin
      busy_reports++;
      tb_top.fail($sformatf(
                  "busy %b in model cycle %0d, the specification allows only %s (causes at the earliest returns %05b, at the latest %05b; request %0d from cycle %0d, D %0d to %0d)",
                  busy,
                  cycle,
                  expected,
                  causes_low,
                  causes_high,
                  request,
                  request_start,
                  request_end_low,
                  request_end_high
                  ));
    end
  endtask

  // DEAD-TIME COUNTERS
  task automatic count_dead_time();
    for (int cause = 0; cause < int'(NumBusyCauses); cause++) begin
      dt_low[cause] += longint'(causes_low[cause]);
      dt_high[cause] += longint'(causes_high[cause]);
    end
    dt_low[DtTotal] += longint'(busy_low);
    dt_high[DtTotal] += longint'(busy_high);
  endtask

  // A read returns the value held in its first access cycle. The counts that the
  // register has made up to S are those landed before the model's cycle A1 - 1.
  task automatic note_read();
    bit first_access;
    first_access = apb_req.psel && apb_req.penable && apb_setup_before;

    // a transfer whose setup phase fell in reset takes the first cycle after it as S
    apb_setup_before = apb_req.psel && (!apb_req.penable || cycle == first_cycle);
    if (apb_setup_before) judge_lock();
    if (!first_access || apb_req.pwrite) return;
    read_dt_low = dt_low;
    read_dt_high = dt_high;
    read_run_cycles = run_cycles;
    read_cycle = cycle;
    read_filled = filled;
    read_recovery_low = held_now.recovery_low;
    read_recovery_high = held_now.recovery_high;
    read_link_count = link_count_entry_before;
  endtask

  // CYCLE
  task automatic step();
    bit write_access;
    last_step_time = $realtime;
    strobes_before = bunch;
    if (bc_strobe) bunch++;
    if (fill_done_cycle < 0) begin
      first_cycle = cycle;
      fill_done_cycle = cycle + FillCycles;
    end
    if (request != RqRunClear || cycle == request_end_high) filled = cycle >= fill_done_cycle;
    if (request != RqNone && request != RqRunClear && cycle > request_end_high &&
        (!recovery_hold || request_ending))
      request_done();
    held_before = held_now;
    capture_held();
    // the log time stamp counts from A + 6 of a run clear, when the units leave reset
    if (request == RqRunClear && cycle == request_start + 6) tb_top.u_ref_log.run_clear_done();
    // and the rotation of the timeout entries starts again with the units' reset
    if (request == RqRunClear && cycle == request_start + 3) tb_top.u_ref_log.rotation_restart();
    irq_set_now = '0;
    halt_now = 0;
    link_count_entry_before = link_count_entry;
    link_count_entry = link_count;
    write_access = apb_req.psel && apb_req.penable && apb_setup_before && apb_req.pwrite;
    note_read();

    // busy at the port, its bounds and the dead-time counters of this cycle
    check_busy();
    if (debug && busy !== port_busy_before)
      $display(
          "MODEL cycle %0d: busy %b at the port, bounds %b %b", cycle, busy, busy_low, busy_high
      );
    if (busy && !port_busy_before) port_busy_bunches = 0;
    port_busy_before = busy;
    count_dead_time();
    if (held_now.run_en) run_cycles++;
    if (meas_on) begin
      meas_cycles++;
      if (model_busy) meas_busy++;
    end

    // a link reset acts on the word of its own access phase
    link_reset_now = write_access && apb_req.paddr == RegLinkReset && !write_refused(
        RegLinkReset, apb_req.pwdata, apb_req.pstrb) && |apb_req.pwdata[NumLinks-1:0];
    if (link_reset_now) link_reset_request(apb_req.pwdata[NumLinks-1:0]);
    if (filled) tb_top.u_ref_inject.step();
    if (filled) begin
      for (int link = 0; link < int'(NumLinks); link++) begin
        link_cycle(link, tb_top.u_ref_inject.word(link, link_in[link]));
      end
    end
    publish();
    if (cycle <= cut_watch_last) cut_watch();
    port_word();
    builder_step();
    time_discards();
    if (filled && held_valid) trigger_message(held_msg);
    if (filled) trigger_timeouts();
    timeouts_end_at_l1();
    held_valid = filled && held_now.run_en && trig_valid;
    held_msg   = trig_msg;
    held_busy  = busy;
    held_age   = port_busy_bunches;
    held_bunch = strobes_before;
    if (bc_strobe && busy) port_busy_bunches++;
    publish();
    if (write_access) begin
      if (debug) $display("MODEL cycle %0d: write %03h %08h", cycle, apb_req.paddr, apb_req.pwdata);
      apb_write(apb_req.paddr, apb_req.pwdata, apb_req.pstrb);
    end
    if (cycle == halt_clear_at) begin
      if (!halt_now) halted = 0;
      halt_clear_at = -1;
    end
    tb_top.u_ref_inject.apb_cycle();
    tb_top.u_ref_log.cycle_end();
    if (cycle == counter_clear_at) begin
      clear_counters();
      counter_clear_at = -1;
    end
    if (request == RqRunClear && cycle == request_end_high) request_done();
    land_word_counts();
    update_busy();
    pause_before = pause;
  endtask

  always @(posedge clk or negedge rst_n) begin
    bit was_active;
    if (!rst_n) begin
      sync_first  = 0;
      sync_second = 0;
      reset_all();
    end else begin
      cycle++;
      if (!sync_second) apb_setup_before = 0;
      was_active  = sync_second;
      sync_second = sync_first;
      sync_first  = 1;
      if (was_active) step();
    end
  end

  initial begin
    cycle = 0;
    last_step_time = 0;
    bunch = 0;
    next_id = 0;
    idle_free_pages = NumPages - LinkSparePages * NumLinks;
    debug = $test$plusargs("MODEL_DEBUG");
    exp_published = 0;
    events_aborted = 0;
    builder_resets = 0;
    run_clears = 0;
    l0_taken = 0;
    l0_refused = 0;
    l0_unsure = 0;
    lock_unsure = 0;
    busy_errors = 0;
    busy_reports = 0;
    recovery_hold = 0;
    double_advances = 0;
    overdue_streaks = 0;
    ahead_replay = 0;
    ahead_undecided = 0;
    ahead_resolved = 0;
    ahead_given_up = 0;
    ahead_late_header = 0;
    ahead_late_end = 0;
    ahead_fetch_undecided = 0;
    ahead_fetch_late = 0;
    holds_opened = 0;
    holds_given_up = 0;
    holds_longest = 0;
    reserve_l0s = 0;
    read_last_done = 0;
    read_cycle = -1;
    meas_on = 0;
    stat_clear();
    sync_first  = 0;
    sync_second = 0;
    reset_all();
  end

endmodule
