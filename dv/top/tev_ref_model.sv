`timescale 1ns / 1ps

// Transaction-level reference model of the block, written from the interface specification.
//
// The model snoops the block's inputs only: clk, rst_n, bc_strobe, link_in,
// trig_valid/trig_msg, completed APB transfers and, for its readout timeline,
// rdo_ready and pause. It predicts every fragment word, the violation and link error
// counters, the event counters and a busy timeline.
//
// What the model abstracts:
// - Pages are counted at event level. Available pages change only at an L0, a section
//   close, an L1 end and a page free, so the moment a section takes a page from its
//   claim does not matter. Page frees and slot releases follow an idealized builder
//   that sends one word a cycle when rdo_ready is high, starts a fragment a fixed
//   latency after its event is complete (none when it was complete before the
//   previous fragment ended), frees a page once its last word is sent, and walks a
//   discard in a fixed time per page, which may overlap the fragment being sent.
//   An L0 whose acceptance could flip within that
//   uncertainty (frees or closes within a window of cycles around it) is counted in
//   l0_unsure; tests keep it at zero.
// - Link words act in the cycle they are sampled, trigger messages in the cycle after,
//   judged against busy as it was when they were sampled. Tests leave margins (tens
//   of cycles) between an L1A and its link data, and keep decisions, timeouts and
//   link deadlines clear of their exact bunch boundaries.
// - The fill of the free list is not timed. A test calls note_fill_done() once it
//   has seen STATUS.FILL_DONE or busy fall.
// - Recovery busy after a builder or link reset lasts a fixed time.
// - Busy is exact where it follows trigger messages. Where it follows the builder or
//   a register write, an L0 within two bunches of the reaction-time edge, or within
//   eight cycles of such a busy edge that could flip its L0_BUSY report, is counted
//   in l0_unsure as well, and L0_WHILE_BUSY is kept as a range around such edges.
// - The free pages at idle are 512 less two spares for each of the twelve links
//   (488), whatever LINK_EN says.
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
    input logic      rdo_ready,
    input logic      pause
);

  // MODEL PARAMETERS
  localparam int unsigned BuilderLatency = 12;  // cycles from complete event to first word
  localparam int unsigned DiscardCyclesPerPage = 3;
  localparam int unsigned RecoveryCycles = 64;
  localparam int unsigned UnsureWindow = 64;  // cycles around an L0 decision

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
    LkDiscard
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
  int lk_reset_timer[NumLinks];

  // COUNTERS
  int link_count[NumLinks][8];
  int viol_count[16];
  int l0_while_busy;
  int l0_while_busy_unsure;
  int events_read;
  int events_discarded;
  int events_aborted;
  int builder_resets;
  int l0_taken;
  int l0_refused;
  int l0_unsure;
  longint dt_total;
  longint run_cycles;

  // TRIGGER STATE
  int l1_pending[$];
  int l2_pending[$];
  int order[$];  // L1A order, not yet published
  int builder_queue[$];  // L1A order, not yet done by the builder
  bit first_l0;
  evt_cnt_t last_l0_evt;
  bit halted;
  bit halt_now;
  logic [4:0] irq_status;
  logic [4:0] irq_set_now;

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
  int recovery_timer;

  // RECOVERY REQUESTS AND RUN CLEAR
  localparam int unsigned CmdRunClearBit = 3;
  bit run_clear_active;  // from the CMD write until the test sees the fill done
  bit recovery_hold;  // reset timers wait for recovery_over()
  bit link_reset_now;  // a LINK_RESET write in this cycle, taken before the link words
  int run_clears;

  // EXPECTED FRAGMENTS
  int exp_ids[$];
  logic [31:0] exp_words[int][$];
  int exp_published;
  int published_ids[int];  // every published id by number, for the loop-back build

  // STATISTICS OF PUBLISHED EVENTS
  longint stat_events;
  longint stat_acquisition;  // L0 to the last section close, cycles
  longint stat_words;
  longint stat_pages;

  // BUSY
  logic model_busy;
  busy_causes_t model_causes;
  int busy_bunches;  // bunch strobes since busy rose, up to the cycle before
  longint busy_change_cycle;
  bit busy_change_exact;  // the last change came from a trigger message
  int busy_free_slots;  // counts after the previous cycle, for busy
  int busy_available;
  link_mask_t busy_link_en;
  int l0_claim_now;  // claim of the L0 taken in this cycle, or -1
  int l1_claim_now;  // claims returned by events that ended at L1 in this cycle
  bit trigger_acted_before;  // a trigger message acted in the previous cycle
  bit busy_rise_exact;
  int busy_age_at_fall;
  bit trigger_acted;

  // TRIGGER PORT REGISTER
  // A message acts in the cycle after it is presented and is judged against busy and
  // its age as they were in the cycle of presentation.
  bit held_valid;
  trig_msg_t held_msg;
  bit held_busy;
  int held_age;
  longint held_bunch;
  bit held_while_busy_unsure;
  bit held_l0_busy_unsure;
  bit now_busy;
  int now_age;
  longint now_bunch;
  bit now_while_busy_unsure;
  bit now_l0_busy_unsure;
  bit meas_on;
  longint meas_cycles;
  longint meas_busy;

  // RETURNS FOR THE UNSURE WINDOW
  typedef struct {
    longint cycle;
    int pages;
    int slots;
  } return_t;
  return_t recent[$];

  bit debug;  // +MODEL_DEBUG prints the model's events

  // TIME
  longint cycle;
  longint bunch;
  longint previous_bunch;  // bunch count of the cycle before
  bit sync_first;
  bit sync_second;
  bit filled;

  // HELPERS
  function automatic int unsigned claim_of_mask(link_mask_t mask);
    int unsigned total;
    total = 0;
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (mask[link]) total += pages_of(cap[link]);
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

  task automatic note_return(int pages, int slots);
    return_t entry;
    entry.cycle = cycle;
    entry.pages = pages;
    entry.slots = slots;
    if (pages != 0 || slots != 0) recent.push_back(entry);
  endtask

  task automatic set_irq(int unsigned bit_index);
    irq_status[bit_index]  = 1'b1;
    irq_set_now[bit_index] = 1'b1;
  endtask

  task automatic count_link(int link, int unsigned kind, int amount);
    link_count[link][kind] += amount;
    if (link_count[link][kind] > 16'hFFFF) link_count[link][kind] = 16'hFFFF;
    if (kind != LINK_EV_SECTION && amount > 0) set_irq(IrqLinkError);
  endtask

  task automatic violation(viol_code_e code, evt_cnt_t evt = '0);
    tb_top.u_ref_log.report(code, evt);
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
    l0_while_busy_unsure = 0;
    events_read = 0;
    events_discarded = 0;
    dt_total = 0;
    run_cycles = 0;
  endtask

  task automatic reset_all();
    reset_config();
    clear_counters();
    held_valid = 0;
    busy_free_slots = NumSlots;
    busy_available = 0;
    busy_link_en = '0;
    l0_claim_now = -1;
    l1_claim_now = 0;
    trigger_acted_before = 0;
    events.delete();
    payload.delete();
    for (int link = 0; link < int'(NumLinks); link++) begin
      lk_state[link] = LkWait;
      lk_queue[link].delete();
      lk_open[link] = -1;
      lk_stored[link] = 0;
      lk_flags[link] = '0;
      lk_crc[link] = '1;
      lk_end_seen[link] = 0;
      lk_rejected[link] = 0;
      lk_reset_timer[link] = 0;
    end
    l1_pending.delete();
    l2_pending.delete();
    order.delete();
    builder_queue.delete();
    issue_queue.delete();
    first_l0 = 1;
    last_l0_evt = '0;
    halted = 0;
    irq_status = '0;
    free_pages = idle_free_pages;
    claim_out = 0;
    in_flight = 0;
    issue_queue.delete();
    read_active = 0;
    read_id = -1;
    read_free_at.delete();
    discard_active = 0;
    discard_id = -1;
    recovery_timer = 0;
    run_clear_active = 0;
    exp_ids.delete();
    exp_words.delete();
    model_busy = 1'b1;
    model_causes = '0;
    model_causes[BUSY_FORCED] = 1'b1;
    busy_bunches = 0;
    recent.delete();
    filled = 0;
  endtask

  // TEST INTERFACE
  task automatic note_fill_done();
    filled = 1;
    update_busy();
    busy_change_exact = 1;
  endtask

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

  // Expected PSLVERR of a write, from the register table and the lock rule
  function automatic bit write_refused(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    if (strb != 4'hF) return 1;
    if (addr[1:0] != 2'b00) return 1;
    if ((addr == RegCmd || addr == RegLinkReset) && request_refused(addr, data)) return 1;
    if (feature_writable(addr)) return 0;
    case (addr)
      RegCtrl, RegCmd, RegLinkReset, RegLinkEn, RegReactionTime, RegReserve, RegHaltMask,
      RegIrqStatus, RegIrqEnable:
      return 0;
      RegOrbitLen, RegL1Window, RegL1Timeout, RegL2Window, RegL2Timeout, RegLinkTimeout:
      return run_en || !run_idle();
      default: ;
    endcase
    if (addr >= RegLinkCap && addr < RegLinkCap + 4 * NumLinks) begin
      if (run_en || !run_idle()) return 1;
      return data == 0 || data > 2048;
    end
    if (addr >= RegBcOffset && addr < RegBcOffset + 4 * NumLinks) return run_en || !run_idle();
    return 1;  // read-only or not listed
  endfunction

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

  // Register view of the model, used by the loop-back build without the design
  function automatic logic [31:0] register_value(logic [15:0] addr);
    logic [31:0] value;
    value = '0;
    case (addr)
      RegId: value = IdValue;
      RegVersion: value = VersionValue;
      RegCtrl: value = {30'h0, force_busy, run_en};
      RegLinkEn: value = {20'h0, link_en};
      RegOrbitLen: value = orbit_len;
      RegL1Window: value = {l1_max[15:0], l1_min[15:0]};
      RegL1Timeout: value = l1_timeout;
      RegL2Window: value = {l2_max[15:0], l2_min[15:0]};
      RegL2Timeout: value = l2_timeout;
      RegLinkTimeout: value = link_timeout;
      RegReactionTime: value = reaction_time;
      RegReserve: value = {6'h0, page_reserve[9:0], 12'h0, slot_reserve[3:0]};
      RegHaltMask: value = {16'h0, halt_mask};
      RegStatus: begin
        value[StatusFillDone] = filled;
        value[StatusRunIdle] = run_idle();
        value[StatusHalted] = halted;
        value[StatusBusy] = model_busy;
        value[8:4] = model_causes;
        value[StatusBuilderIdle] = !read_active && !discard_active;
        value[StatusBuilderResetActive] = recovery_timer > 0;
      end
      RegSlots: value = NumSlots - in_flight;
      RegPages: value = {16'(available_pages()), 6'h0, 10'(free_pages)};
      RegIrqStatus: value = {27'h0, irq_status};
      RegIrqEnable: value = {27'h0, irq_enable};
      RegDtTotal: value = 32'(dt_total);
      RegRunCycles: value = 32'(run_cycles);
      RegL0WhileBusy: value = l0_while_busy;
      RegEventsRead: value = events_read;
      RegEventsDiscarded: value = events_discarded;
      default: begin
        if (addr >= RegViolCount && addr < RegViolCount + 64)
          value = viol_count[(addr-RegViolCount)>>2];
        if (addr >= RegLinkCap && addr < RegLinkCap + 4 * NumLinks)
          value = cap[(addr-RegLinkCap)>>2];
        if (addr >= RegBcOffset && addr < RegBcOffset + 4 * NumLinks)
          value = bc_offset[(addr-RegBcOffset)>>2];
        if (addr >= RegLinkErr && addr < RegLinkErr + 32 * NumLinks)
          value = link_count[(addr-RegLinkErr)>>5][((addr-RegLinkErr)>>2)&7];
      end
    endcase
    return value;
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
        if (data[CmdHaltClear] && !halt_now) halted = 0;
        if (data[CmdBuilderReset]) builder_reset();
        if (data[CmdCounterClear]) clear_counters();
        if (data[CmdRunClearBit]) run_clear();
      end
      RegLinkReset: begin
        if (!link_reset_now) begin
          for (int link = 0; link < int'(NumLinks); link++) if (data[link]) link_reset(link);
        end
      end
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
  task automatic close_section(int link, int id, logic [7:0] flags);
    logic [31:0] crc;
    int length;
    int unused;
    length = 0;
    crc = '1;
    if (lk_open[link] == id) begin
      length = lk_stored[link];
      crc = lk_crc[link];
    end
    crc = crc_half(crc_half(crc, EndWord), EndWord) ^ 32'hFFFF_FFFF;
    events[id].length[link] = 12'(length);
    events[id].flags[link] = flags;
    events[id].crc[link] = crc;
    events[id].closed[link] = 1'b1;
    unused = int'(events[id].claim[link]) - int'(events[id].used[link]);
    claim_out -= unused;
    events[id].claim_left -= unused;
    note_return(unused, 0);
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
    lk_open[link]  = -1;
    lk_state[link] = LkWait;
    if (events[id].closed == {NumLinks{1'b1}}) events[id].ready_cycle = cycle;
  endtask

  task automatic open_section(int link, int id, bit bc_mismatch);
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

  task automatic header_check(int link, evt_cnt_t evt, logic [15:0] bunch_word);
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
      lk_state[link] = LkStray;
      lk_end_seen[link] = 0;
      count_link(link, LINK_EV_STRAY, 1);
    end else if (expected >= 0 && evt == events[expected].evt) begin
      open_section(link, expected, bc != aligned_bc(expected, link));
    end else if (following >= 0 && evt == events[following].evt && bc == aligned_bc(
            following, link
        )) begin
      close_section(link, expected, 8'(1 << FLAG_MISSING));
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

  task automatic store_word(int link, link_in_t word);
    int id;
    int key;
    id = lk_open[link];
    if (lk_stored[link] >= int'(events[id].cap[link])) begin
      lk_flags[link][FLAG_TRUNCATED] = 1'b1;
      lk_state[link] = LkConsume;
      lk_end_seen[link] = 0;
      return;
    end
    if (lk_stored[link] % PageWords == 0) begin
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
    case (lk_state[link])
      LkPay, LkEnd1, LkConsume:
      close_section(link, lk_open[link], lk_flags[link] | 8'(1 << FLAG_NO_END));
      LkHdr1, LkHdr2: count_link(link, LINK_EV_STRAY, 1);
      default: ;
    endcase
    lk_state[link] = LkHdr1;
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
    if (lk_reset_timer[link] > 0) begin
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
          header_check(link, {lk_hdr_high[link], lk_hdr_low[link]}, word.data);
        end
      end
      LkPay: begin
        if (is_end) lk_state[link] = LkEnd1;
        else if (word.ctrl) lk_flags[link][FLAG_UNEXP_CTRL] = 1'b1;
        else store_word(link, word);
      end
      LkEnd1: begin
        if (is_end) close_section(link, lk_open[link], lk_flags[link]);
        else lk_flags[link][FLAG_UNEXP_CTRL] = 1'b1;
      end
      LkConsume: begin
        if (is_end) begin
          if (lk_end_seen[link]) close_section(link, lk_open[link], lk_flags[link]);
          else lk_end_seen[link] = 1;
        end else if (!lk_rejected[link] && (word.ctrl || lk_end_seen[link])) begin
          lk_flags[link][FLAG_UNEXP_CTRL] = 1'b1;
        end
      end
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

  function automatic bit deadline_due(int link);
    if (lk_queue[link].size() == 0) return 0;
    return previous_bunch - events[lk_queue[link][0]].l1a_bunch >= longint'(link_timeout);
  endfunction

  // A HEADER or the second END wins over a deadline seen in the same cycle. Any other
  // word meets the closed section and is discarded as stray.
  function automatic bit word_wins_deadline(int link, link_in_t word);
    bit is_end;
    if (!word.valid || !word.ctrl || lk_reset_timer[link] > 0) return 0;
    if (word.data[15:12] == CTRL_HEADER) return 1;
    is_end = word.data[15:12] == CTRL_END;
    return is_end && (lk_state[link] == LkEnd1 || (lk_state[link] == LkConsume && lk_end_seen[link]));
  endfunction

  task automatic link_cycle(int link, link_in_t word);
    if (deadline_due(link) && !word_wins_deadline(link, word)) begin
      link_deadlines(link);
      link_word(link, word);
    end else begin
      link_word(link, word);
      link_deadlines(link);
    end
  endtask

  task automatic link_deadlines(int link);
    int id;
    link_state_e previous_state;
    while (lk_queue[link].size() > 0) begin
      id = lk_queue[link][0];
      if (previous_bunch - events[id].l1a_bunch < longint'(link_timeout)) break;
      previous_state = lk_state[link];
      if (lk_open[link] == id) close_section(link, id, lk_flags[link] | 8'(1 << FLAG_TIMEOUT));
      else close_section(link, id, 8'(1 << FLAG_MISSING));
      // a header already under way belongs to a later event and is kept
      if (!(previous_state inside {LkStray, LkHdr1, LkHdr2})) lk_state[link] = LkDiscard;
      else lk_state[link] = previous_state;
    end
  endtask

  task automatic link_reset(int link);
    if (lk_open[link] >= 0)
      close_section(link, lk_open[link], lk_flags[link] | 8'(1 << FLAG_RESET));
    lk_state[link] = LkWait;
    lk_reset_timer[link] = RecoveryCycles;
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
    l1_claim_now += events[id].claim_left;
    claim_out -= events[id].claim_left;
    note_return(events[id].claim_left, 1);
    in_flight--;
    events.delete(id);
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
      if (events[id].mask[link]) lk_queue[link].push_back(id);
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
    int recent_pages;
    int recent_slots;
    int soon_pages;
    int soon_slots;
    status = '0;
    if (!first_l0 && message.evt != evt_cnt_t'(last_l0_evt + 1)) status[TSTAT_EVT_SEQ] = 1'b1;
    first_l0 = 0;
    last_l0_evt = message.evt;
    if (held_busy) l0_while_busy++;
    if (held_while_busy_unsure) l0_while_busy_unsure++;
    if (held_busy && held_age > int'(reaction_time)) status[TSTAT_L0_BUSY] = 1'b1;
    claim = claim_of_mask(link_en);

    // decisions that frees or closes near this cycle could flip
    recent_pages = 0;
    recent_slots = 0;
    foreach (recent[index]) begin
      recent_pages += recent[index].pages;
      recent_slots += recent[index].slots;
    end
    soon_pages = 0;
    soon_slots = 0;
    if (read_active) begin
      foreach (read_free_at[index])
      if (read_free_at[index] < read_word + int'(UnsureWindow)) soon_pages++;
      if (read_total - read_word < int'(UnsureWindow)) soon_slots = 1;
    end
    if (discard_active && discard_wait < int'(UnsureWindow)) begin
      soon_pages += events[discard_id].pages_held;
      soon_slots++;
    end
    // taken against the counts after the cycle of presentation ("Reserves and busy")
    decision = l0_decision(busy_free_slots, busy_available, claim);
    if (debug) begin
      string line;
      line = "";
      foreach (builder_queue[index])
      line = {line, $sformatf(" %06h", events[builder_queue[index]].evt)};
      $display(
          "MODEL cycle %0d: L0 evt %06h sees %0d in flight (L1 pending %0d, builder queue%s), available %0d",
          cycle, message.evt, in_flight, l1_pending.size(), line, available_pages());
    end
    if (decision != l0_decision(
            NumSlots - in_flight - recent_slots, available_pages() - recent_pages, claim
        ) || decision != l0_decision(
            NumSlots - in_flight + soon_slots, available_pages() + soon_pages, claim
        )) begin
      l0_unsure++;
      $display(
          "MODEL-UNSURE cycle %0d: L0 evt %0d decision depends on timing (slots %0d pages %0d claim %0d)",
          cycle, message.evt, NumSlots - in_flight, available_pages(), claim);
    end
    // one report per message: L0_NO_RES, then L0_BUSY, then EVT_SEQUENCE
    if (!decision) begin
      violation(VIOL_L0_NO_RES, message.evt);
      l0_refused++;
      return;
    end
    if (status[TSTAT_L0_BUSY]) violation(VIOL_L0_BUSY, message.evt);
    else if (status[TSTAT_EVT_SEQ]) violation(VIOL_EVT_SEQUENCE, message.evt);
    if (held_l0_busy_unsure) begin
      l0_unsure++;
      $display("MODEL-UNSURE cycle %0d: L0 evt %0d after %0d bunches of busy, reaction time %0d",
               cycle, message.evt, held_age, reaction_time);
    end

    id = next_id++;
    events[id] = '{
        evt: message.evt,
        bc: message.bc,
        orbit: message.orbit,
        classes: message.classes,
        cluster: message.cluster,
        mask: link_en,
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
      events[id].cap[link] = 12'(cap[link]);
      if (link_en[link]) events[id].claim[link] = 5'(pages_of(cap[link]));
    end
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
    for (int older = 0; older < found; older++) begin
      violation(VIOL_L1_TIMEOUT, events[l1_pending[0]].evt);
      end_at_l1(l1_pending.pop_front());
    end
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
    for (int older = 0; older < found; older++) begin
      violation(VIOL_L2_TIMEOUT, events[l2_pending[0]].evt);
      reject_event(l2_pending.pop_front());
    end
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

  task automatic trigger_timeouts();
    while (l1_pending.size() > 0 && bunch - events[l1_pending[0]].l0_bunch >= longint'(l1_timeout)) begin
      violation(VIOL_L1_TIMEOUT, events[l1_pending[0]].evt);
      end_at_l1(l1_pending.pop_front());
    end
    while (l2_pending.size() > 0 && bunch - events[l2_pending[0]].l0_bunch >= longint'(l2_timeout)) begin
      violation(VIOL_L2_TIMEOUT, events[l2_pending[0]].evt);
      reject_event(l2_pending.pop_front());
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
    end
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (event_record.mask[link]) words.push_back(event_record.crc[link]);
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
      end
      void'(order.pop_front());
    end
  endtask

  // BUILDER TIMELINE
  task automatic free_page(int id);
    events[id].pages_held--;
    free_pages++;
    note_return(1, 0);
  endtask

  task automatic retire(int id);
    for (int link = 0; link < int'(NumLinks); link++) payload.delete(id * NumLinks + link);
    events.delete(id);
    foreach (builder_queue[index]) begin
      if (builder_queue[index] == id) begin
        builder_queue.delete(index);
        break;
      end
    end
    in_flight--;
    note_return(0, 1);
  endtask

  task automatic start_readout(int id);
    int offset;
    int length;
    read_active = 1;
    read_id = id;
    read_word = 0;
    read_total = events[id].fragment_words;
    read_wait = events[id].ready_cycle < read_last_done ? 0 : BuilderLatency;
    read_free_at.delete();
    offset = HeaderWords;
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (!events[id].mask[link]) continue;
      length = events[id].length[link];
      for (int page = 0; page < int'(pages_of(length)); page++) begin
        read_free_at.push_back(
            offset + ((page * PageWords + PageWords < length ?
                                         page * PageWords + PageWords : length) + 1) / 2);
      end
      offset += (length + 1) / 2 + 1;
    end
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
    if (!discard_active && issue_queue.size() > 0 && recovery_timer == 0) begin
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

  task automatic builder_reset();
    builder_resets++;
    recovery_timer = RecoveryCycles;
    if (read_active) begin
      while (events[read_id].pages_held > 0) free_page(read_id);
      events_aborted++;
      retire(read_id);
      read_active = 0;
      read_last_done = cycle;
    end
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

  // RECOVERY HOOKS
  function automatic bit recovery_busy();
    if (run_clear_active || recovery_timer > 0) return 1;
    for (int link = 0; link < int'(NumLinks); link++) if (lk_reset_timer[link] > 0) return 1;
    return 0;
  endfunction

  function automatic bit request_refused(logic [15:0] addr, logic [31:0] data);
    logic [2:0] requests;
    if (addr == RegLinkReset) return |data[NumLinks-1:0] && recovery_busy();
    requests = {data[CmdRunClearBit], data[CmdBuilderReset], data[CmdHaltClear]};
    if ($countones(requests) > 1) return 1;
    return |requests && recovery_busy();
  endfunction

  // Every event is dropped. A fragment that the builder has already issued keeps its
  // expected words, because the design closes it with an abort trailer or, if its
  // trailer is already queued, sends it whole.
  task automatic run_clear();
    int kept[$];
    foreach (exp_ids[index]) begin
      if (!(exp_ids[index] inside {issue_queue})) kept.push_back(exp_ids[index]);
      else exp_words.delete(exp_ids[index]);
    end
    exp_ids = kept;
    builder_resets += kept.size();
    events_aborted += kept.size();
    run_clears++;
    run_clear_active = 1;
    events.delete();
    payload.delete();
    for (int link = 0; link < int'(NumLinks); link++) begin
      lk_state[link] = LkWait;
      lk_queue[link].delete();
      lk_open[link] = -1;
      lk_stored[link] = 0;
      lk_flags[link] = '0;
      lk_crc[link] = '1;
      lk_end_seen[link] = 0;
      lk_rejected[link] = 0;
      lk_reset_timer[link] = 0;
    end
    l1_pending.delete();
    l2_pending.delete();
    order.delete();
    builder_queue.delete();
    issue_queue.delete();
    read_active = 0;
    read_id = -1;
    read_free_at.delete();
    discard_active = 0;
    discard_id = -1;
    recovery_timer = 0;
    first_l0 = 1;
    halted = 0;
    free_pages = idle_free_pages;
    claim_out = 0;
    in_flight = 0;
    recent.delete();
    filled = 0;
    tb_top.u_ref_inject.clear_lanes();
  endtask

  // Called by a test in the first cycle after the fill that ends a run clear
  task automatic run_clear_over();
    run_clear_active = 0;
    filled = 1;
    clear_counters();
    tb_top.u_ref_log.run_clear_done();
    update_busy();
    busy_change_exact = 1;  // the test saw busy fall in this cycle
  endtask

  // Called by a test at the end of a link or builder reset that it saw
  task automatic recovery_over();
    bit links_done;
    links_done = 0;
    if (recovery_timer > 0) set_irq(IrqBuilderResetDone);
    recovery_timer = 0;
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (lk_reset_timer[link] > 0) links_done = 1;
      lk_reset_timer[link] = 0;
    end
    if (links_done) set_irq(IrqLinkResetDone);
    update_busy();
    busy_change_exact = 1;  // the test saw the end in this cycle
  endtask

  // BUSY
  // Busy presented in the next cycle. The slot and page causes come from the counts
  // after the previous cycle less the L0 taken in this one, and the page threshold
  // from the LINK_EN of the previous cycle ("Reserves and busy"). The claim of an
  // event that ended at L1 in this cycle counts only after the next one.
  task automatic update_busy();
    int free_slots;
    int available;
    busy_causes_t causes;
    logic busy_next;
    free_slots = busy_free_slots - (l0_claim_now >= 0 ? 1 : 0);
    available = busy_available - (l0_claim_now >= 0 ? l0_claim_now : 0);
    causes = '0;
    causes[BUSY_SLOT] = free_slots < 1 + int'(slot_reserve);
    causes[BUSY_PAGE] = available < int'(claim_of_mask(busy_link_en) + page_reserve);
    causes[BUSY_HALT] = halted;
    causes[BUSY_FORCED] = !run_en || force_busy || !filled;
    causes[BUSY_RECOVERY] = recovery_timer > 0 || run_clear_active;
    for (int link = 0; link < int'(NumLinks); link++) begin
      if (lk_reset_timer[link] > 0) causes[BUSY_RECOVERY] = 1'b1;
    end
    busy_next = |causes;
    // the counts of the previous cycle carry its trigger message, this cycle's L0 too
    if (busy_next != model_busy) begin
      busy_change_cycle = cycle;
      busy_change_exact = trigger_acted || trigger_acted_before;
      if (busy_next) busy_rise_exact = trigger_acted || trigger_acted_before;
      else busy_age_at_fall = busy_bunches;
    end
    model_busy = busy_next;
    model_causes = causes;
    trigger_acted_before = trigger_acted;
    busy_free_slots = NumSlots - in_flight;
    busy_available = available_pages() - l1_claim_now;
    busy_link_en = link_en;
    l0_claim_now = -1;
    l1_claim_now = 0;
  endtask

  // Busy of this cycle as the port shows it, and whether the model can time it
  task automatic present_busy();
    bit near_change;
    near_change = !busy_change_exact && cycle - busy_change_cycle <= 8;
    now_busy = model_busy;
    now_age = busy_bunches;
    now_bunch = bunch;
    now_while_busy_unsure = near_change;
    now_l0_busy_unsure = (model_busy && !busy_rise_exact &&
                           (busy_bunches - int'(reaction_time)) inside {[-2 : 2]}) ||
        (near_change && !model_busy && busy_age_at_fall > int'(reaction_time));
  endtask

  // CYCLE
  task automatic step();
    previous_bunch = bunch;
    if (bc_strobe) bunch++;
    if (!model_busy) busy_bunches = 0;
    present_busy();
    if (bc_strobe && model_busy) busy_bunches++;
    trigger_acted = 0;
    irq_set_now = '0;
    halt_now = 0;
    while (recent.size() > 0 && cycle - recent[0].cycle > longint'(UnsureWindow))
      void'(recent.pop_front());
    if (model_busy) dt_total++;
    if (run_en) run_cycles++;
    if (meas_on) begin
      meas_cycles++;
      if (model_busy) meas_busy++;
    end

    // a link reset acts on the word of its own access phase
    link_reset_now = apb_req.psel && apb_req.penable && apb_req.pwrite &&
        apb_req.paddr == RegLinkReset && !write_refused(RegLinkReset, apb_req.pwdata,
                                                        apb_req.pstrb);
    if (link_reset_now) begin
      for (int link = 0; link < int'(NumLinks); link++) if (apb_req.pwdata[link]) link_reset(link);
    end
    if (filled) tb_top.u_ref_inject.step();
    if (filled) begin
      for (int link = 0; link < int'(NumLinks); link++) begin
        link_cycle(link, tb_top.u_ref_inject.word(link, link_in[link]));
        if (lk_reset_timer[link] > 0 && !recovery_hold) begin
          lk_reset_timer[link]--;
          if (lk_reset_timer[link] == 0) set_irq(IrqLinkResetDone);
        end
      end
    end
    publish();
    builder_step();
    if (recovery_timer > 0 && !recovery_hold) begin
      recovery_timer--;
      if (recovery_timer == 0) set_irq(IrqBuilderResetDone);
    end
    if (filled) trigger_timeouts();
    if (filled && held_valid) begin
      trigger_acted = 1;
      trigger_message(held_msg);
    end
    held_valid = filled && run_en && trig_valid;
    held_msg = trig_msg;
    held_busy = now_busy;
    held_age = now_age;
    held_bunch = now_bunch;
    held_while_busy_unsure = now_while_busy_unsure;
    held_l0_busy_unsure = now_l0_busy_unsure;
    publish();
    if (apb_req.psel && apb_req.penable && apb_req.pwrite) begin
      apb_write(apb_req.paddr, apb_req.pwdata, apb_req.pstrb);
    end
    tb_top.u_ref_inject.apb_cycle();
    tb_top.u_ref_log.cycle_end();
    update_busy();
  endtask

  always @(posedge clk or negedge rst_n) begin
    bit was_active;
    if (!rst_n) begin
      sync_first  = 0;
      sync_second = 0;
      reset_all();
    end else begin
      cycle++;
      was_active  = sync_second;
      sync_second = sync_first;
      sync_first  = 1;
      if (was_active) step();
    end
  end

  initial begin
    cycle = 0;
    bunch = 0;
    previous_bunch = 0;
    next_id = 0;
    idle_free_pages = NumPages - 2 * NumLinks;
    debug = $test$plusargs("MODEL_DEBUG");
    exp_published = 0;
    events_aborted = 0;
    builder_resets = 0;
    run_clears = 0;
    recovery_hold = 0;
    l0_taken = 0;
    l0_refused = 0;
    l0_unsure = 0;
    read_last_done = 0;
    busy_change_cycle = 0;
    busy_change_exact = 0;
    busy_rise_exact = 0;
    busy_age_at_fall = 0;
    trigger_acted = 0;
    meas_on = 0;
    stat_clear();
    sync_first  = 0;
    sync_second = 0;
    reset_all();
  end

endmodule
