// Unit testbench of the event builder and the readout interface.
module tb_builder
  import tev_pkg::*;
#(
    parameter int unsigned OutFifoDepth = TevCfgDefault.OutFifoDepth,
    parameter int unsigned ReadDataDepth = TevCfgDefault.ReadDataDepth,
    parameter int unsigned WatchdogCycles = 1_000_000  // 2.5 times the longest test
);

  import tb_bld_ref_pkg::*;
  import tev_tb_report_pkg::*;

  function automatic tev_cfg_t bench_cfg();
    tev_cfg_t cfg;
    cfg               = TevCfgDefault;
    cfg.OutFifoDepth  = OutFifoDepth;
    cfg.ReadDataDepth = ReadDataDepth;
    return cfg;
  endfunction

  localparam tev_cfg_t Cfg = bench_cfg();
  localparam int NumLinks = Cfg.NumLinks;
  localparam int NumPages = Cfg.NumPages;
  localparam int NumSlots = Cfg.NumSlots;
  localparam int PageLines = Cfg.PageLines;
  localparam int PageWords = PageLines * 4;
  // a section with data also holds its close line, four words at line 0
  localparam int CloseWords = 4;
  localparam int MaxSecPages = (Cfg.MaxCapWords + CloseWords + PageWords - 1) / PageWords;
  localparam int DescLatency = Cfg.DescReadLatency;
  localparam int MemLatency = Cfg.MemReadLatency;
  localparam int NextLatency = Cfg.NextReadLatency;
  localparam int MaxEvents = 2048;
  localparam int Ring = 64;

  localparam int EvCreated = 1;
  localparam int EvTaken = 2;
  localparam int EvDone = 3;
  localparam int EvAbandoned = 4;
  localparam int OpReadout = 0;
  localparam int OpDiscard = 1;

  // CLOCK AND DUT SIGNALS
  logic         clk;
  logic         rst_n;  // power-on reset of both units
  logic         core_rst_n;  // run clear, builder only
  logic         bld_rst_n;  // builder: both resets
  logic         reset_req;
  logic         reset_active;
  logic         bld_idle;
  logic         cmd_valid;
  bld_cmd_t     cmd;
  logic         cmd_ready;
  logic         ack_valid;
  bld_ack_t     ack;
  logic         desc_rd_valid;
  desc_rd_req_t desc_rd;
  logic         desc_rd_ready;
  logic         desc_rsp_valid;
  desc_rd_rsp_t desc_rsp;
  logic         mem_rd_valid;
  mem_rd_req_t  mem_rd;
  logic         mem_rd_ready;
  logic         mem_rsp_valid;
  mem_rd_rsp_t  mem_rsp;
  logic         next_rd_valid;
  next_rd_req_t next_rd;
  logic         next_rd_ready;
  logic         next_rsp_valid;
  next_rd_rsp_t next_rsp;
  logic         free_valid;
  page_t        free_page;
  logic         free_ready;
  logic         out_valid;
  bld_word_t    out_word;
  logic         out_ready;
  logic         rdo_idle;
  logic         rdo_valid;
  rdo_word_t    rdo_word;
  logic         rdo_ready;
  logic         pause;
  logic         out_abort;
  logic         clear_abort;  // readout abort of a run clear
  fsm_state_t   fsm_fetch;
  fsm_state_t   fsm_lines;
  fsm_state_t   fsm_pack;
  fsm_state_t   fsm_rdo;

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_watchdog #(.Cycles(WatchdogCycles)) u_watchdog (.clk(clk));



  tev_builder #(
      .Cfg(Cfg)
  ) u_builder (
      .clk           (clk),
      .rst_n         (bld_rst_n),
      .reset_req     (reset_req),
      .reset_active  (reset_active),
      .idle          (bld_idle),
      .cmd_valid     (cmd_valid),
      .cmd           (cmd),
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
      .out_abort     (out_abort),
      .fsm_fetch     (fsm_fetch),
      .fsm_lines     (fsm_lines),
      .fsm_pack      (fsm_pack)
  );

  tev_rdo #(
      .Cfg(Cfg)
  ) u_rdo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_word  (out_word),
      .in_ready (out_ready),
      .idle     (rdo_idle),
      .rdo_valid(rdo_valid),
      .rdo_word (rdo_word),
      .rdo_ready(rdo_ready),
      .pause    (pause),
      .abort    (out_abort || clear_abort),
      .fsm      (fsm_rdo)
  );

  // TEST STATE
  longint cycle;

  // knobs
  int gen_remaining;
  int gen_discard_pct;
  int gen_force_op;  // operation of generated events, -1 for random
  int gen_len_min;
  int gen_len_max;
  int gen_zero_pct;
  int gen_mask_pct;
  int gen_corrupt_pct;
  bit gen_garbage_pad;
  int ready_desc_pct;
  int ready_mem_pct;
  bit mem_burst_mode;
  int ready_next_pct;
  int ready_free_pct;
  int ready_sink_pct;
  bit sink_hold;
  bit pause_random;
  bit pause_hold;
  int pause_on_min;
  int pause_on_max;
  int pause_off_min;
  int pause_off_max;
  bit mec_gate;
  bit measure_util;
  // Slowest grants of the ports at the top level, in cycles of waiting: the
  // descriptor store serves a read that has waited four cycles, the next table
  // grants round robin among thirteen requesters. Zero keeps the random ready.
  int wait_desc;
  int wait_next;
  int wait_mem;
  int pending_desc;
  int pending_next;
  int pending_mem;
  bit check_reset_bound;

  // Loop bounds kept in variables so that the simulator does not unroll the loops of
  // the models at every call site.
  int link_count;
  int header_link_count;
  int slot_count;

  // EVENT SET
  int ev_count;
  int ev_state[MaxEvents];
  int ev_op[MaxEvents];
  int ev_slot[MaxEvents];
  link_mask_t ev_mask[MaxEvents];
  trig_status_t ev_status[MaxEvents];
  trig_rec_t ev_rec[MaxEvents];
  int ev_len[MaxEvents][NumLinks];
  sec_flags_t ev_flags[MaxEvents][NumLinks];
  crc_t ev_crc[MaxEvents][NumLinks];
  int ev_npages[MaxEvents][NumLinks];
  int ev_page[MaxEvents][NumLinks][MaxSecPages];
  link_mask_t ev_mismatch[MaxEvents];
  int ev_pages_total[MaxEvents];
  int ev_pages_freed[MaxEvents];
  int ev_lines_total[MaxEvents];
  int ev_lines_read[MaxEvents];
  int ev_close_reads[MaxEvents];  // close lines read ahead of a readout or for a discard
  bit ev_reset_hit[MaxEvents];
  bit ev_eof_seen[MaxEvents];
  bit ev_aborted[MaxEvents];
  longint ev_ack_cycle[MaxEvents];
  longint ev_take_cycle[MaxEvents];
  logic [31:0] exp_frag[Ring][$];
  bit exp_used[Ring];

  // MODELS
  logic [63:0] mem[NumPages][PageLines];
  page_t next_table[NumPages];
  int page_owner[NumPages];
  int page_link[NumPages];
  int page_index[NumPages];
  int page_lines[NumPages];
  int page_lines_read[NumPages];
  int page_last_word[NumPages];  // fragment word holding the last payload word of the page
  int pool[$];
  int slot_event[NumSlots];
  trig_rec_t store_rec[NumSlots];
  sec_rec_t store_sec[NumSlots][NumLinks];
  int mec_queue[$];
  int readout_order[$];  // readouts in command order, for the sink
  int readouts_taken;
  int builder_eofs;
  int acked_count;
  int discard_ack_order[$];
  int readout_ack_order[$];

  logic desc_pipe_valid[DescLatency];
  desc_rd_rsp_t desc_pipe_data[DescLatency];
  logic mem_pipe_valid[MemLatency];
  mem_rd_rsp_t mem_pipe_data[MemLatency];
  logic next_pipe_valid[NextLatency];
  next_rd_rsp_t next_pipe_data[NextLatency];
  bit mem_burst_hold;

  // sink
  logic [31:0] sink_words[$];
  bit sink_offered;
  bit pause_sampled;  // pause at the last rising edge, the value that acts in this cycle
  bit held_last_edge;  // rst_n or the run clear held the builder at the last rising edge
  int fragments_ok;
  int fragments_aborted;
  int fragments_mismatch;
  int pause_count;
  longint pause_cycles;
  bit quiet_after_abort;
  longint util_first;
  longint util_last;
  longint util_words;
  bit util_started;
  longint reset_end_cycle;
  longint reset_req_cycle;
  bit reset_req_last;  // request at the last rising edge, which the builder acts on now
  int reset_pages;  // pages of the events in the builder at the reset
  bit reset_active_seen;
  longint reset_longest;

  // Builder reset bound of the specification
  localparam int ResetBoundBase = 200;
  localparam int ResetBoundPerPage = 20;

  // UTILITIES
  function automatic int urand(int range);
    if (range <= 1) return 0;
    return int'($urandom_range(range - 1));
  endfunction

  function automatic bit chance(int percent);
    return urand(100) < percent;
  endfunction

  // Ready for the next cycle: after exactly `wait_cycles` cycles of a pending request
  // when the wait is set, else at random.
  function automatic logic port_ready(logic valid, logic ready, int wait_cycles, int percent,
                                      ref int pending);
    if (wait_cycles == 0) return chance(percent);
    if (valid && !ready) pending++;
    else pending = 0;
    return pending >= wait_cycles;
  endfunction

  // CHAIN POSITIONS
  // Word w of a section's chain (the close line is words 0 to 3) sits in page
  // w / PageWords of the chain, line (w % PageWords) / 4, half w % 4.
  function automatic int chain_page(int event_id, int link, int position);
    return ev_page[event_id][link][position/PageWords];
  endfunction

  function automatic int chain_line(int position);
    return (position % PageWords) / 4;
  endfunction

  function automatic int section_pages(int len);
    return (len == 0) ? 0 : (len + CloseWords + PageWords - 1) / PageWords;
  endfunction

  // REFERENCE FRAGMENT
  // Built from the event set and the memory contents, following the fragment format.
  function automatic void build_expected(int event_id);
    logic [31:0] words[$];
    logic [31:0] crc;
    int slot_ring;
    trig_rec_t rec;
    rec = ev_rec[event_id];
    words.push_back({HeaderMarker, 4'h1, 4'h0, 8'd20, 4'h0, rec.cluster});
    words.push_back({ev_status[event_id], rec.evt});
    words.push_back({4'h0, ev_mask[event_id], 4'h0, rec.bc});
    words.push_back(rec.orbit);
    words.push_back(rec.classes[31:0]);
    words.push_back(rec.classes[63:32]);
    words.push_back(rec.classes[95:64]);
    words.push_back({28'h0, rec.classes[99:96]});
    for (int link = 0; link < header_link_count; link++) begin
      if (link < link_count && ev_mask[event_id][link]) begin
        words.push_back({ev_flags[event_id][link], 12'h000, 12'(ev_len[event_id][link])});
      end else begin
        words.push_back(32'h0);
      end
    end
    ev_mismatch[event_id] = '0;
    for (int link = 0; link < link_count; link++) begin
      if (ev_mask[event_id][link]) begin
        int len;
        logic [15:0] half[$];
        len = ev_len[event_id][link];
        crc = 32'hFFFF_FFFF;
        for (int index = 0; index < len; index++) begin
          int position;
          position = index + CloseWords;
          half.push_back(mem[chain_page(event_id, link, position)][chain_line(position
                         )][16*(index%4)+:16]);
          crc = crc_half(crc, half[index]);
        end
        crc = ~crc_half(crc_half(crc, EndHalf), EndHalf);
        ev_mismatch[event_id][link] = crc != ev_crc[event_id][link];
        for (int index = 0; index < len; index += 2) begin
          page_last_word[chain_page(event_id, link, index+CloseWords)] = words.size();
          if (index + 1 < len) begin
            page_last_word[chain_page(event_id, link, index+1+CloseWords)] = words.size();
          end
          words.push_back({(index + 1 < len) ? half[index+1] : 16'h0000, half[index]});
        end
        words.push_back(EndPair);
        words.push_back(ev_crc[event_id][link]);
      end
    end
    words.push_back({TrailerMarker, 7'h00, 1'b0, 16'(words.size() + TrailerWords)});
    words.push_back({20'h0, ev_mismatch[event_id]});
    words.push_back(crc_of_words(words, words.size()));
    slot_ring = event_id % Ring;
    if (exp_used[slot_ring]) begin
      error($sformatf("expected fragment ring overrun at event %0d", event_id));
    end
    exp_frag[slot_ring] = words;
    exp_used[slot_ring] = 1'b1;
  endfunction

  // EVENT CREATION
  // Returns the event number, or -1 when no slot or too few pages are free.
  function automatic int data_sections(int event_id);
    int count;
    count = 0;
    for (int link = 0; link < link_count; link++) begin
      if (ev_len[event_id][link] > 0) count++;
    end
    return count;
  endfunction

  function automatic int create_event(int op, link_mask_t mask, int lens[NumLinks], bit corrupt);
    int slot;
    int needed;
    int event_id;
    slot = -1;
    for (int index = 0; index < slot_count; index++) begin
      if (slot < 0 && slot_event[index] < 0) begin
        slot = index;
      end
    end
    needed = 0;
    for (int link = 0; link < link_count; link++) begin
      if (mask[link]) begin
        needed += section_pages(lens[link]);
      end
    end
    if (slot < 0 || needed > pool.size() || ev_count >= MaxEvents) begin
      return -1;
    end
    event_id = ev_count;
    ev_count++;
    slot_event[slot] = event_id;
    ev_state[event_id] = EvCreated;
    ev_op[event_id] = op;
    ev_slot[event_id] = slot;
    ev_mask[event_id] = mask;
    ev_status[event_id] = trig_status_t'($urandom());
    ev_rec[event_id].evt = evt_cnt_t'($urandom());
    ev_rec[event_id].bc = bc_cnt_t'($urandom());
    ev_rec[event_id].orbit = $urandom();
    ev_rec[event_id].classes = class_mask_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    ev_rec[event_id].cluster = cluster_t'(1 + urand(8));
    ev_pages_total[event_id] = 0;
    ev_pages_freed[event_id] = 0;
    ev_lines_total[event_id] = 0;
    ev_lines_read[event_id] = 0;
    ev_close_reads[event_id] = 0;
    ev_reset_hit[event_id] = 1'b0;
    ev_eof_seen[event_id] = 1'b0;
    ev_aborted[event_id] = 1'b0;
    store_rec[slot] = ev_rec[event_id];

    for (int link = 0; link < link_count; link++) begin
      ev_len[event_id][link] = mask[link] ? lens[link] : 0;
      ev_flags[event_id][link] = sec_flags_t'($urandom());
      ev_npages[event_id][link] = section_pages(ev_len[event_id][link]);
      if (mask[link]) begin
        int len;
        int lines;
        logic [31:0] crc;
        close_line_t close_line;
        len   = lens[link];
        lines = (len == 0) ? 0 : 1 + (len + 3) / 4;
        crc   = 32'hFFFF_FFFF;
        for (int page_number = 0; page_number < ev_npages[event_id][link]; page_number++) begin
          int pick;
          int page;
          pick = urand(pool.size());
          page = pool[pick];
          pool.delete(pick);
          ev_page[event_id][link][page_number] = page;
          page_owner[page] = event_id;
          page_link[page] = link;
          page_index[page] = page_number;
          page_lines[page] = (lines - page_number * PageLines > PageLines) ? PageLines :
              lines - page_number * PageLines;
          page_lines_read[page] = 0;
          // the last page keeps a stale next entry
          next_table[page] = page_t'($urandom());
          if (page_number > 0) begin
            next_table[ev_page[event_id][link][page_number-1]] = page_t'(page);
          end
        end
        for (int index = 0; index < lines * 4 - CloseWords; index++) begin
          int position;
          logic [15:0] value;
          position = index + CloseWords;
          if (index < len) begin
            value = 16'($urandom());
            crc   = crc_half(crc, value);
          end else begin
            value = gen_garbage_pad ? 16'($urandom()) : 16'h0000;
          end
          mem[chain_page(event_id, link, position)][chain_line(position)][16*(index%4)+:16] = value;
        end
        ev_crc[event_id][link] = ~crc_half(crc_half(crc, EndHalf), EndHalf);
        ev_pages_total[event_id] += ev_npages[event_id][link];
        ev_lines_total[event_id] += lines;
        // A section with data has its length, CRC and flags in its close line, a
        // section without data its flags in the record.
        store_sec[slot][link].has_data = len > 0;
        store_sec[slot][link].first_page = (len > 0) ? page_t'(ev_page[event_id][link][0]) :
            page_t'($urandom());
        store_sec[slot][link].flags = (len > 0) ? '0 : ev_flags[event_id][link];
        if (len > 0) begin
          close_line = '0;
          close_line.flags = ev_flags[event_id][link];
          close_line.len = sec_len_t'(len);
          close_line.crc = ev_crc[event_id][link];
          mem[ev_page[event_id][link][0]][0] = close_line;
        end
      end else begin
        // records of links outside the mask hold stale values
        store_sec[slot][link] = sec_rec_t'($urandom());
      end
    end

    // one flipped bit in a stored payload word
    if (corrupt) begin
      int candidates[$];
      for (int link = 0; link < link_count; link++) begin
        if (mask[link] && lens[link] > 0) candidates.push_back(link);
      end
      if (candidates.size() > 0) begin
        int link;
        int index;
        int page;
        int bit_index;
        link = candidates[urand(candidates.size())];
        index = urand(lens[link]);
        page = chain_page(event_id, link, index + CloseWords);
        bit_index = 16 * (index % 4) + urand(16);
        mem[page][chain_line(index+CloseWords)][bit_index] ^= 1'b1;
      end
    end

    if (op == OpReadout) begin
      build_expected(event_id);
    end
    mec_queue.push_back(event_id);
    return event_id;
  endfunction

  function automatic int pick_len();
    if (chance(gen_zero_pct)) return 0;
    return gen_len_min + urand(gen_len_max - gen_len_min + 1);
  endfunction

  function automatic int create_random_event();
    int lens[NumLinks];
    link_mask_t mask;
    mask = '0;
    for (int link = 0; link < link_count; link++) begin
      mask[link] = chance(gen_mask_pct);
      lens[link] = pick_len();
    end
    if (gen_force_op >= 0) begin
      return create_event(gen_force_op, mask, lens, chance(gen_corrupt_pct));
    end
    return create_event(
        chance(gen_discard_pct) ? OpDiscard : OpReadout, mask, lens, chance(gen_corrupt_pct)
    );
  endfunction

  // MODEL RESET
  // Pages, slots and port models, which both resets start over.
  function automatic void builder_side_reset();
    pool.delete();
    for (int page = 0; page < NumPages; page++) begin
      page_owner[page] = -1;
      pool.push_back(page);
    end
    for (int slot = 0; slot < slot_count; slot++) slot_event[slot] = -1;
    mec_queue.delete();
    for (int stage = 0; stage < DescLatency; stage++) desc_pipe_valid[stage] = 1'b0;
    for (int stage = 0; stage < MemLatency; stage++) mem_pipe_valid[stage] = 1'b0;
    for (int stage = 0; stage < NextLatency; stage++) next_pipe_valid[stage] = 1'b0;
    mem_burst_hold = 1'b0;
    pending_desc = 0;
    pending_next = 0;
    pending_mem = 0;
    reset_active_seen = 1'b0;
    reset_req_last = 1'b0;
  endfunction

  // MODEL RESET (rst_n)
  function automatic void models_reset();
    for (int event_id = 0; event_id < ev_count; event_id++) begin
      if (ev_state[event_id] == EvCreated || ev_state[event_id] == EvTaken) begin
        ev_state[event_id] = EvAbandoned;
        exp_used[event_id%Ring] = 1'b0;
      end
    end
    builder_side_reset();
    // A fragment still queued in the readout interface is lost, also when its event
    // was already acknowledged.
    foreach (readout_order[index]) exp_used[readout_order[index]%Ring] = 1'b0;
    readout_order.delete();
    sink_words.delete();
    readouts_taken = 0;
    builder_eofs = 0;
    sink_offered = 1'b0;
    quiet_after_abort = 1'b0;
  endfunction

  // MODEL RESET (run clear)
  // The builder side starts over. Readouts already taken keep their place in the
  // stream, because the readout interface closes the open fragment.
  function automatic void models_core_reset();
    for (int event_id = 0; event_id < ev_count; event_id++) begin
      if (ev_state[event_id] == EvCreated) begin
        ev_state[event_id] = EvAbandoned;
        exp_used[event_id%Ring] = 1'b0;
      end else if (ev_state[event_id] == EvTaken) begin
        ev_state[event_id] = EvAbandoned;
        ev_reset_hit[event_id] = 1'b1;
      end
    end
    builder_side_reset();
    builder_eofs = readouts_taken;
  endfunction

  // FRAGMENT CHECK
  function automatic void check_fragment();
    int event_id;
    int count;
    int ring_index;
    logic [31:0] expected[$];
    count = sink_words.size();
    if (readout_order.size() == 0) begin
      error("fragment without a readout command");
      return;
    end
    event_id = readout_order.pop_front();
    ring_index = event_id % Ring;
    expected = exp_frag[ring_index];
    exp_used[ring_index] = 1'b0;
    if (count >= 4 && sink_words[count-3][31:24] == TrailerMarker &&
        sink_words[count-3][AbortBit]) begin
      int prefix;
      logic [31:0] words[$];
      prefix = count - TrailerWords;
      if (!ev_reset_hit[event_id]) begin
        error($sformatf("event %0d aborted without a builder reset", event_id));
      end
      if (prefix > expected.size() - TrailerWords) begin
        error($sformatf("event %0d aborted fragment too long", event_id));
        return;
      end
      for (int index = 0; index < prefix; index++) begin
        if (sink_words[index] !== expected[index]) begin
          error($sformatf(
                "event %0d aborted word %0d is %08h, expected %08h",
                event_id,
                index,
                sink_words[index],
                expected[index]
                ));
          return;
        end
      end
      words = sink_words;
      if (sink_words[count-3] !== {TrailerMarker, 7'h00, 1'b1, 16'(count)}) begin
        error($sformatf("event %0d abort T0 %08h", event_id, sink_words[count-3]));
      end
      if (sink_words[count-2] !== 32'h0) begin
        error($sformatf("event %0d abort T1 %08h, expected zero", event_id, sink_words[count-2]));
      end
      if (sink_words[count-1] !== crc_of_words(words, count - 1)) begin
        error($sformatf("event %0d abort fragment CRC %08h", event_id, sink_words[count-1]));
      end
      fragments_aborted++;
      ev_aborted[event_id] = 1'b1;
      $display("[%0d] event %0d aborted after %0d of %0d words", cycle, event_id, prefix,
               expected.size() - TrailerWords);
    end else begin
      if (count != expected.size()) begin
        error($sformatf(
              "event %0d fragment has %0d words, expected %0d", event_id, count, expected.size()));
      end
      for (int index = 0; index < count && index < expected.size(); index++) begin
        if (sink_words[index] !== expected[index]) begin
          error($sformatf(
                "event %0d word %0d is %08h, expected %08h",
                event_id,
                index,
                sink_words[index],
                expected[index]
                ));
          break;
        end
      end
      fragments_ok++;
      if (ev_mismatch[event_id] != '0) fragments_mismatch++;
    end
  endfunction

  // CYCLE MODEL
  // All models sample the DUT before the clock edge and drive it with nonblocking
  // assignments, in one process so their order is fixed.
  task automatic model_step();
    // builder to readout interface
    if (out_valid && out_ready && out_word.eof) begin
      builder_eofs++;
    end

    // commands
    if (cmd_valid && cmd_ready && held_last_edge) begin
      error("command taken in the first cycle after reset");
    end
    if (cmd_valid && cmd_ready && mec_queue.size() == 0) begin
      error("command taken with none on offer");
    end else if (cmd_valid && cmd_ready) begin
      int event_id;
      event_id = mec_queue.pop_front();
      if (ev_state[event_id] != EvCreated) begin
        error($sformatf("event %0d taken twice", event_id));
      end
      if (cmd.slot != slot_t'(ev_slot[event_id])) error("command slot changed");
      if (reset_active) error("command taken during a builder reset");
      ev_state[event_id] = EvTaken;
      ev_take_cycle[event_id] = cycle;
      if (ev_op[event_id] == OpReadout) begin
        // a readout is taken only once the previous fragment is closed
        if (builder_eofs != readouts_taken) begin
          error($sformatf(
                "readout %0d taken with %0d fragments open", event_id, readouts_taken - builder_eofs
                ));
        end
        readouts_taken++;
        readout_order.push_back(event_id);
        // every close line is read before the first header word
        if (ev_close_reads[event_id] < data_sections(event_id)) begin
          error($sformatf(
                "readout %0d started after %0d close line reads for %0d sections with data",
                event_id,
                ev_close_reads[event_id],
                data_sections(
                    event_id
                )
                ));
        end
      end
    end

    // builder reset marks the events it can touch, from the cycle after the request
    if (reset_req) reset_req_cycle = cycle;
    if (reset_req_last) begin
      reset_pages = 0;
      for (int slot = 0; slot < slot_count; slot++) begin
        if (slot_event[slot] >= 0 && ev_state[slot_event[slot]] == EvTaken) begin
          ev_reset_hit[slot_event[slot]] = 1'b1;
          reset_pages += ev_pages_total[slot_event[slot]];
        end
      end
      // the readout in progress is cut, its fragment closed by the readout interface
      builder_eofs = readouts_taken;
    end
    reset_req_last = reset_req;

    // acknowledges
    if (ack_valid) begin
      int event_id;
      event_id = slot_event[ack.slot];
      if (event_id < 0 || ev_state[event_id] != EvTaken) begin
        error($sformatf("acknowledge of slot %0d without a command", ack.slot));
      end else begin
        if (ev_pages_freed[event_id] != ev_pages_total[event_id]) begin
          error($sformatf(
                "event %0d acknowledged with %0d of %0d pages returned",
                event_id,
                ev_pages_freed[event_id],
                ev_pages_total[event_id]
                ));
        end
        if (ev_op[event_id] == OpDiscard) begin
          if (ev_lines_read[event_id] != 0) error($sformatf("discard %0d read lines", event_id));
          if (!ev_reset_hit[event_id] && ev_close_reads[event_id] != data_sections(event_id)) begin
            error($sformatf(
                  "discard %0d read %0d close lines for %0d sections with data",
                  event_id,
                  ev_close_reads[event_id],
                  data_sections(
                      event_id
                  )
                  ));
          end
          discard_ack_order.push_back(event_id);
        end else begin
          if (!ev_reset_hit[event_id] && ev_lines_read[event_id] != ev_lines_total[event_id]) begin
            error($sformatf(
                  "readout %0d read %0d of %0d lines",
                  event_id,
                  ev_lines_read[event_id],
                  ev_lines_total[event_id]
                  ));
          end
          readout_ack_order.push_back(event_id);
        end
        ev_state[event_id] = EvDone;
        ev_ack_cycle[event_id] = cycle;
        slot_event[ack.slot] = -1;
        acked_count++;
      end
    end

    // builder reset end: every event it touched acknowledged with all its pages
    if (reset_active_seen && !reset_active) begin
      longint duration;
      longint bound;
      duration = cycle - reset_req_cycle;
      bound = longint'(ResetBoundBase + ResetBoundPerPage * reset_pages);
      if (duration > reset_longest) reset_longest = duration;
      if (check_reset_bound) begin
        $display("[%0d] builder reset took %0d cycles with %0d pages, bound %0d", cycle, duration,
                 reset_pages, bound);
        if (duration > bound) begin
          error($sformatf("builder reset took %0d cycles with %0d pages", duration, reset_pages));
        end
      end
      for (int slot = 0; slot < slot_count; slot++) begin
        if (slot_event[slot] >= 0 && ev_state[slot_event[slot]] == EvTaken &&
            ev_reset_hit[slot_event[slot]]) begin
          error($sformatf(
                "event %0d not acknowledged by the end of the builder reset", slot_event[slot]));
        end
      end
    end
    reset_active_seen = reset_active;

    // descriptor store
    for (int stage = DescLatency - 1; stage > 0; stage--) begin
      desc_pipe_valid[stage] = desc_pipe_valid[stage-1];
      desc_pipe_data[stage]  = desc_pipe_data[stage-1];
    end
    desc_pipe_valid[0] = desc_rd_valid && desc_rd_ready;
    desc_pipe_data[0]  = '0;
    if (desc_rd_valid && desc_rd_ready) begin
      if (slot_event[desc_rd.slot] < 0)
        error($sformatf("descriptor read of free slot %0d", desc_rd.slot));
      if (desc_rd.group == 0) begin
        desc_pipe_data[0].rows = pack_trig_rec(store_rec[desc_rd.slot]);
      end else if (desc_rd.group <= 4) begin
        for (int row = 0; row < 3; row++) begin
          desc_pipe_data[0].rows[row] =
              DescRowWidth'(store_sec[desc_rd.slot][3*(int'(desc_rd.group)-1)+row]);
        end
      end else begin
        error($sformatf("descriptor read of group %0d", desc_rd.group));
      end
    end
    // As at the macros, the rows change one cycle before the response is valid and
    // then hold until the next read.
    desc_rsp_valid <= desc_pipe_valid[DescLatency-1];
    if (desc_pipe_valid[DescLatency-2]) desc_rsp <= desc_pipe_data[DescLatency-2];
    // no read is granted in the cycle after a read, as at the descriptor store
    desc_rd_ready <= port_ready(
        desc_rd_valid, desc_rd_ready, wait_desc, ready_desc_pct, pending_desc
    ) && !(desc_rd_valid && desc_rd_ready);

    // event memory
    for (int stage = MemLatency - 1; stage > 0; stage--) begin
      mem_pipe_valid[stage] = mem_pipe_valid[stage-1];
      mem_pipe_data[stage]  = mem_pipe_data[stage-1];
    end
    mem_pipe_valid[0] = mem_rd_valid && mem_rd_ready;
    mem_pipe_data[0]  = '0;
    if (mem_rd_valid && mem_rd_ready) begin
      int page;
      int event_id;
      page = int'(mem_rd.page);
      event_id = page_owner[page];
      if (event_id < 0) begin
        error($sformatf("line read from free page %0d", page));
      end else if ((ev_state[event_id] == EvCreated && ev_op[event_id] == OpReadout) ||
                   (ev_state[event_id] == EvTaken && ev_op[event_id] == OpDiscard)) begin
        // the close line of a readout not yet started, or of a discard
        if (page_index[page] != 0 || mem_rd.line != '0) begin
          error($sformatf(
                "line %0d of page %0d read ahead of its readout or for a discard", mem_rd.line, page
                ));
        end
        ev_close_reads[event_id]++;
      end else if (ev_state[event_id] != EvTaken) begin
        error($sformatf("line read from page %0d of event %0d not in a command", page, event_id));
      end else if (int'(mem_rd.line) != page_lines_read[page] ||
                   page_lines_read[page] >= page_lines[page]) begin
        error($sformatf("line %0d of page %0d read out of order", mem_rd.line, page));
      end else begin
        page_lines_read[page]++;
        ev_lines_read[event_id]++;
      end
      mem_pipe_data[0].data = mem[mem_rd.page][mem_rd.line];
    end
    mem_rsp_valid <= mem_pipe_valid[MemLatency-1];
    mem_rsp <= mem_pipe_valid[MemLatency-1] ? mem_pipe_data[MemLatency-1] : mem_rd_rsp_t'('x);
    // in burst mode the lines after a granted one keep the bank, as at the arbiter
    mem_burst_hold = mem_burst_mode && mem_rd_valid && mem_rd_ready &&
        ((int'(mem_rd.line) % Cfg.ReadBurst) != Cfg.ReadBurst - 1);
    mem_rd_ready <= (wait_mem == 0) && mem_burst_hold || port_ready(
        mem_rd_valid, mem_rd_ready, wait_mem, ready_mem_pct, pending_mem
    );

    // next table
    for (int stage = NextLatency - 1; stage > 0; stage--) begin
      next_pipe_valid[stage] = next_pipe_valid[stage-1];
      next_pipe_data[stage]  = next_pipe_data[stage-1];
    end
    next_pipe_valid[0] = next_rd_valid && next_rd_ready;
    next_pipe_data[0]  = '0;
    if (next_rd_valid && next_rd_ready) begin
      int page;
      int event_id;
      page = int'(next_rd.page);
      event_id = page_owner[page];
      if (event_id < 0 || ev_state[event_id] != EvTaken) begin
        error($sformatf("next read of page %0d not owned by a running command", page));
      end else if (page_index[page] >= ev_npages[event_id][page_link[page]] - 1) begin
        error($sformatf("next read of last page %0d", page));
      end
      next_pipe_data[0].next = next_table[next_rd.page];
    end
    next_rsp_valid <= next_pipe_valid[NextLatency-1];
    next_rsp <= next_pipe_valid[NextLatency-1] ? next_pipe_data[NextLatency-1] : next_rd_rsp_t'('x);
    next_rd_ready <= port_ready(
        next_rd_valid, next_rd_ready, wait_next, ready_next_pct, pending_next
    );

    // page returns
    if (free_valid && free_ready) begin
      int page;
      int event_id;
      page = int'(free_page);
      event_id = page_owner[page];
      if (event_id < 0) begin
        error($sformatf("page %0d returned twice", page));
      end else begin
        if (ev_state[event_id] != EvTaken) begin
          error($sformatf("page %0d of event %0d returned outside its command", page, event_id));
        end
        if (ev_op[event_id] == OpReadout && !ev_reset_hit[event_id] &&
            page_lines_read[page] != page_lines[page]) begin
          error($sformatf(
                "page %0d returned after %0d of %0d lines",
                page,
                page_lines_read[page],
                page_lines[page]
                ));
        end
        // The builder reads at most 64 words ahead of the stream, payload only.
        if (ev_op[event_id] == OpReadout && !ev_reset_hit[event_id]) begin
          int sent;
          sent = 0;
          if (readout_order.size() > 0 && readout_order[0] == event_id) begin
            sent = sink_words.size() + ((rdo_valid && rdo_ready) ? 1 : 0);
          end
          if (sent < page_last_word[page] - 63) begin
            error($sformatf(
                  "page %0d returned after %0d words, its last payload word is word %0d",
                  page,
                  sent,
                  page_last_word[page]
                  ));
          end
        end
        page_owner[page] = -1;
        ev_pages_freed[event_id]++;
        pool.push_back(page);
      end
    end
    free_ready <= chance(ready_free_pct);

    // readout sink
    if (rdo_valid && rdo_ready) begin
      if (measure_util) begin
        if (!util_started) begin
          util_started = 1'b1;
          util_first   = cycle;
        end
        util_words++;
        util_last = cycle;
      end
      if (rdo_word.first && pause_sampled && !sink_offered) begin
        error("fragment started while pause was high");
      end
      if (rdo_word.first != (sink_words.size() == 0)) begin
        error("first flag out of place");
      end
      sink_words.push_back(rdo_word.data);
      if (rdo_word.last) begin
        check_fragment();
        if (reset_active && sink_words[sink_words.size()-3][AbortBit]) begin
          quiet_after_abort = 1'b1;
        end
        sink_words.delete();
      end
    end
    if (!reset_active) quiet_after_abort = 1'b0;
    if (quiet_after_abort && rdo_valid && !(rdo_word.last && rdo_ready)) begin
      error("readout valid after the abort trailer during the builder reset");
    end
    sink_offered = rdo_valid && !rdo_ready;
    rdo_ready <= !sink_hold && chance(ready_sink_pct);

    // DAQ pause in windows of several event times
    if (pause_random) begin
      if (pause_count > 0) begin
        pause_count--;
      end else begin
        pause_count = pause ? pause_off_min + urand(pause_off_max - pause_off_min + 1) :
            pause_on_min + urand(pause_on_max - pause_on_min + 1);
        pause <= !pause;
      end
    end else begin
      pause <= pause_hold;
    end
    if (pause) pause_cycles++;

    mec_step();
  endtask

  // Event generation and command offer. It also runs while rst_n is low, so that a
  // command can wait at the port for the first cycle after the reset.
  task automatic mec_step();
    if (gen_remaining > 0) begin
      if (create_random_event() >= 0) gen_remaining--;
    end

    // command offer, held until taken
    if (mec_queue.size() > 0 && (!mec_gate || (cmd_valid && !cmd_ready))) begin
      int event_id;
      event_id = mec_queue[0];
      cmd_valid     <= 1'b1;
      cmd.op        <= ev_op[event_id][0];
      cmd.slot      <= slot_t'(ev_slot[event_id]);
      cmd.link_mask <= ev_mask[event_id];
      cmd.status    <= ev_status[event_id];
    end else begin
      cmd_valid <= 1'b0;
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (desc_rd_valid || mem_rd_valid || next_rd_valid || free_valid || ack_valid ||
          out_valid || rdo_valid || reset_active || cmd_ready) begin
        error($sformatf(
              "a port is active during rst_n %b",
              {
                cmd_ready,
                desc_rd_valid,
                mem_rd_valid,
                next_rd_valid,
                free_valid,
                ack_valid,
                out_valid,
                rdo_valid,
                reset_active,
                bld_rst_n
              }
              ));
      end
      models_reset();
      desc_rsp_valid <= 1'b0;
      mem_rsp_valid  <= 1'b0;
      next_rsp_valid <= 1'b0;
      mec_step();
    end else if (!core_rst_n) begin
      if (desc_rd_valid || mem_rd_valid || next_rd_valid || free_valid || ack_valid ||
          out_valid || out_abort || reset_active || cmd_ready) begin
        error("a builder port is active during the run clear");
      end
      models_core_reset();
      model_step();
      desc_rsp_valid <= 1'b0;
      mem_rsp_valid  <= 1'b0;
      next_rsp_valid <= 1'b0;
    end else begin
      model_step();
    end
    pause_sampled  = pause;
    held_last_edge = !rst_n || !core_rst_n;
  end

  // SEQUENCING HELPERS
  function automatic bit all_done();
    for (int event_id = 0; event_id < ev_count; event_id++) begin
      if (ev_state[event_id] == EvCreated || ev_state[event_id] == EvTaken) return 1'b0;
    end
    return gen_remaining == 0 && readout_order.size() == 0 && bld_idle && rdo_idle &&
        !reset_active && sink_words.size() == 0;
  endfunction

  task automatic wait_done();
    do @(negedge clk); while (!all_done());
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic builder_reset();
    @(negedge clk);
    reset_req = 1'b1;
    @(negedge clk);
    reset_req = 1'b0;
  endtask

  task automatic wait_reset_end();
    do @(negedge clk); while (reset_active);
  endtask

  function automatic void default_knobs();
    gen_remaining     = 0;
    gen_discard_pct   = 0;
    gen_force_op      = -1;
    gen_len_min       = 1;
    gen_len_max       = 300;
    gen_zero_pct      = 0;
    gen_mask_pct      = 100;
    gen_corrupt_pct   = 0;
    gen_garbage_pad   = 1'b0;
    ready_desc_pct    = 100;
    ready_mem_pct     = 100;
    mem_burst_mode    = 1'b0;
    ready_next_pct    = 100;
    ready_free_pct    = 100;
    ready_sink_pct    = 100;
    sink_hold         = 1'b0;
    pause_random      = 1'b0;
    pause_hold        = 1'b0;
    pause_on_min      = 0;
    pause_on_max      = 0;
    pause_off_min     = 0;
    pause_off_max     = 0;
    mec_gate          = 1'b0;
    measure_util      = 1'b0;
    wait_desc         = 0;
    wait_next         = 0;
    wait_mem          = 0;
    check_reset_bound = 1'b0;
  endfunction

  function automatic void slowest_ports();
    wait_desc = 4;
    wait_next = 12;
    wait_mem  = 12;
  endfunction

  function automatic void random_ports(int percent);
    ready_desc_pct = percent;
    ready_mem_pct  = percent;
    ready_next_pct = percent;
    ready_free_pct = percent;
    ready_sink_pct = percent;
  endfunction

  // final bookkeeping: every page back, nothing pending
  task automatic final_checks();
    if (pool.size() != NumPages) begin
      error($sformatf("%0d of %0d pages returned", pool.size(), NumPages));
    end
    for (int ring_index = 0; ring_index < Ring; ring_index++) begin
      if (exp_used[ring_index]) error("expected fragment never received");
    end
    if (!bld_idle || !rdo_idle) error("builder or readout not idle at the end");
    $display("events %0d, fragments %0d, aborted %0d, with CRC mismatch %0d, acks %0d", ev_count,
             fragments_ok, fragments_aborted, fragments_mismatch, acked_count);
  endtask

  // TESTS
  task automatic run_single();
    int lens[NumLinks];
    for (int link = 0; link < link_count; link++) lens[link] = 1 + urand(300);
    @(negedge clk);
    void'(create_event(OpReadout, '1, lens, 1'b0));
    wait_done();
    if (fragments_ok != 1) error("single fragment not received");
  endtask

  task automatic run_odd_zero();
    int lens[NumLinks];
    int choices[$] = '{0, 1, 2, 3, 4, 5, 7, 127, 128, 129, 255, 256, 257, 511, 1023, 2047, 2048};
    gen_garbage_pad = 1'b1;
    random_ports(70);
    // a slow next table makes line fetch wait at page ends
    ready_next_pct = 2;
    for (int round = 0; round < 12; round++) begin
      link_mask_t mask;
      mask = (round < 4) ? '1 : link_mask_t'($urandom());
      for (int link = 0; link < link_count; link++) begin
        lens[link] = choices[urand(choices.size())];
        if (round == 0) lens[link] = (link % 2 == 0) ? 0 : 2 * link + 1;
        if (round == 1) lens[link] = 2 * urand(200) + 1;
        if (round == 2) lens[link] = 0;
      end
      do @(negedge clk); while (create_event(OpReadout, mask, lens, 1'b0) < 0);
    end
    wait_done();
    if (fragments_ok != 12) error("not every fragment received");
  endtask

  task automatic run_utilization();
    real utilization;
    gen_len_min    = 128;
    gen_len_max    = 1024;
    gen_remaining  = 40;
    mem_burst_mode = 1'b1;
    ready_mem_pct  = 60;
    measure_util   = 1'b1;
    wait_done();
    utilization = real'(util_words) / real'(util_last - util_first + 1);
    $display("utilization %0.3f%% (%0d words in %0d cycles)", 100.0 * utilization, util_words,
             util_last - util_first + 1);
    if (fragments_ok != 40) error("not every fragment received");
    if (utilization < 0.99) error($sformatf("utilization %0.3f%% below 99%%", 100.0 * utilization));
  endtask

  task automatic run_backpressure();
    gen_len_min     = 0;
    gen_len_max     = 700;
    gen_zero_pct    = 10;
    gen_mask_pct    = 80;
    gen_discard_pct = 30;
    gen_garbage_pad = 1'b1;
    gen_remaining   = 60;
    random_ports(60);
    mem_burst_mode = 1'b1;
    pause_random   = 1'b1;
    pause_on_min   = 2000;
    pause_on_max   = 8000;
    pause_off_min  = 500;
    pause_off_max  = 4000;
    wait_done();
    $display("pause high in %0d cycles", pause_cycles);
    if (pause_cycles < 5000) error("pause never held for several event times");
  endtask

  task automatic run_discard_behind();
    int lens[NumLinks];
    int readout_id;
    int discards[$];
    ready_sink_pct = 30;
    for (int link = 0; link < link_count; link++) lens[link] = 800 + urand(400);
    @(negedge clk);
    readout_id = create_event(OpReadout, '1, lens, 1'b0);
    for (int index = 0; index < 3; index++) begin
      for (int link = 0; link < link_count; link++) lens[link] = urand(600);
      discards.push_back(create_event(OpDiscard, link_mask_t'($urandom()) | 12'h001, lens, 1'b0));
    end
    wait_done();
    if (discard_ack_order.size() != 3 || readout_ack_order.size() != 1) begin
      error("acknowledges missing");
    end else begin
      foreach (discards[index]) begin
        if (ev_ack_cycle[discards[index]] >= ev_ack_cycle[readout_id]) begin
          error($sformatf("discard %0d did not finish before the readout", discards[index]));
        end
      end
    end
  endtask

  // The DAQ holds the stream in the header words of a started readout. A discard
  // behind it is still taken within 48 cycles of its completion, because the readout
  // before it was taken earlier.
  task automatic run_discard_hold();
    int lens[NumLinks];
    int readout_id;
    int discard_id;
    int words_before_hold;
    longint complete_cycle;
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      for (int link = 0; link < link_count; link++) lens[link] = 100 + urand(300);
      readout_id = create_event(OpReadout, '1, lens, 1'b0);
      if (readout_id < 0) begin
        error("readout not created");
        return;
      end
      words_before_hold = 1 + urand(4);
      do @(negedge clk); while (sink_words.size() < words_before_hold);
      sink_hold = 1'b1;
      wait_cycles(8 + urand(20));

      for (int link = 0; link < link_count; link++) lens[link] = urand(300);
      discard_id = create_event(OpDiscard, link_mask_t'($urandom()) | 12'h001, lens, 1'b0);
      complete_cycle = cycle;
      if (discard_id < 0) begin
        error("discard not created");
        return;
      end
      wait_cycles(60);
      if (ev_state[discard_id] == EvCreated) begin
        error($sformatf("discard %0d not taken 60 cycles after its completion", discard_id));
      end else if (ev_take_cycle[discard_id] > complete_cycle + 48) begin
        error($sformatf(
              "discard %0d taken %0d cycles after its completion",
              discard_id,
              ev_take_cycle[discard_id] - complete_cycle
              ));
      end
      if (ev_state[readout_id] == EvDone) error("readout done while the DAQ held it");
      sink_hold = 1'b0;
      wait_done();
    end
  endtask

  task automatic run_corrupt();
    gen_len_min     = 1;
    gen_len_max     = 400;
    gen_corrupt_pct = 100;
    gen_remaining   = 10;
    random_ports(80);
    wait_done();
    if (fragments_mismatch != 10) begin
      error($sformatf("%0d of 10 fragments flagged a CRC mismatch", fragments_mismatch));
    end
  endtask

  // Builder resets at random points of a mixed stream, with discards behind.
  task automatic run_reset_stream();
    gen_len_min     = 0;
    gen_len_max     = 900;
    gen_zero_pct    = 5;
    gen_mask_pct    = 85;
    gen_discard_pct = 35;
    gen_remaining   = 80;
    random_ports(75);
    mem_burst_mode = 1'b1;
    for (int round = 0; round < 16; round++) begin
      wait_cycles(200 + urand(3000));
      builder_reset();
      wait_reset_end();
    end
    wait_done();
    if (fragments_aborted == 0) error("no fragment was cut by a builder reset");
  endtask

  // Builder reset with commands queued behind the fragment, or with a discard walk
  // running.
  task automatic run_reset_discard();
    int lens[NumLinks];
    int streaming_id;
    int behind[$];
    for (int round = 0; round < 6; round++) begin
      ready_sink_pct = 50;
      ready_next_pct = (round < 3) ? 100 : 20;
      ready_free_pct = (round < 3) ? 100 : 30;
      behind.delete();
      mec_gate = 1'b1;
      @(negedge clk);
      for (int link = 0; link < link_count; link++) lens[link] = 300 + urand(700);
      streaming_id = create_event(OpReadout, '1, lens, 1'b0);
      if (round < 3) begin
        // a readout prepared ahead, then a discard and a readout behind it
        for (int link = 0; link < link_count; link++) lens[link] = urand(300);
        behind.push_back(create_event(OpReadout, '1, lens, 1'b0));
        for (int link = 0; link < link_count; link++) lens[link] = 200 + urand(800);
        behind.push_back(create_event(OpDiscard, '1, lens, 1'b0));
        for (int link = 0; link < link_count; link++) lens[link] = urand(300);
        behind.push_back(create_event(OpReadout, '1, lens, 1'b0));
        mec_gate = 1'b0;
        do @(negedge clk); while (ev_state[streaming_id] != EvTaken);
        wait_cycles(30 + urand(100));
        foreach (behind[index]) begin
          if (ev_state[behind[index]] != EvCreated) error("command behind the fragment taken");
        end
      end else begin
        // a long discard walk runs when the reset arrives
        for (int link = 0; link < link_count; link++) lens[link] = 1200 + urand(848);
        behind.push_back(create_event(OpDiscard, '1, lens, 1'b0));
        mec_gate = 1'b0;
        do @(negedge clk); while (ev_state[behind[0]] != EvTaken);
        wait_cycles(2 + urand(20));
        if (ev_state[behind[0]] != EvTaken) error("discard walk ended before the reset");
      end
      builder_reset();
      wait_reset_end();
      if (round >= 3 && ev_state[behind[0]] != EvDone) error("discard walk not finished first");
      wait_done();
      foreach (behind[index]) begin
        if (ev_reset_hit[behind[index]] && round < 3) error("reset hit a queued command");
      end
    end
    if (fragments_aborted < 3) error("fragments not cut by the builder reset");
  endtask

  // Line fetch has read all of event k, the DAQ stalls, event k+1 is queued.
  task automatic run_reset_case4();
    int lens[NumLinks];
    int first_id;
    int second_id;
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      for (int link = 0; link < link_count; link++) lens[link] = 1 + urand(12);
      first_id  = create_event(OpReadout, '1, lens, 1'b0);
      second_id = create_event(OpReadout, '1, lens, 1'b0);
      do
      @(negedge clk);
      while (ev_state[first_id] != EvTaken || ev_lines_read[first_id] != ev_lines_total[first_id]);
      sink_hold = 1'b1;
      wait_cycles(40 + 10 * round);
      if (ev_state[second_id] != EvCreated) error("second readout taken before the first closed");
      builder_reset();
      wait_cycles(20);
      sink_hold = 1'b0;
      wait_reset_end();
      wait_done();
      if (!ev_reset_hit[first_id] || ev_reset_hit[second_id]) error("reset hit the wrong event");
    end
    if (fragments_aborted != 4) error($sformatf("%0d of 4 fragments aborted", fragments_aborted));
    if (fragments_ok != 4) error("readouts behind the reset not sent");
  endtask

  // A command arrives in the first cycle after the builder leaves reset. The reset
  // of an idle builder always takes the same time, measured in the first round and
  // used to time the offer in rounds 2 and 3.
  task automatic run_reset_first_cycle();
    int lens[NumLinks];
    int event_id;
    int idle_reset_edges;
    idle_reset_edges = 0;
    for (int round = 0; round < 8; round++) begin
      int op;
      op = (round % 2 == 1) ? OpReadout : OpDiscard;
      for (int link = 0; link < link_count; link++) lens[link] = urand(500);
      if (round >= 4) begin
        // traffic in progress
        event_id = create_event(OpReadout, '1, lens, 1'b0);
        do @(negedge clk); while (ev_state[event_id] != EvTaken);
        wait_cycles(20 + urand(200));
      end
      mec_gate = 1'b1;
      builder_reset();
      if (round == 2 || round == 3) begin
        // offered so that it first shows in the first cycle after the reset
        wait_cycles(idle_reset_edges - 1);
        if (!reset_active) error("idle builder reset shorter than in round 0");
        event_id = create_event(op, '1, lens, 1'b0);
        mec_gate = 1'b0;
        @(negedge clk);
        if (reset_active) error("idle builder reset longer than in round 0");
        reset_end_cycle = cycle;
      end else begin
        // offered during the reset
        event_id = create_event(op, '1, lens, 1'b0);
        mec_gate = 1'b0;
        while (reset_active) begin
          @(negedge clk);
          if (round == 0) idle_reset_edges++;
        end
        reset_end_cycle = cycle;
      end
      wait_done();
      if (op == OpDiscard && ev_take_cycle[event_id] != reset_end_cycle + 1) begin
        error($sformatf(
              "discard taken %0d cycles after the reset", ev_take_cycle[event_id] - reset_end_cycle
              ));
      end
    end
  endtask

  // rst_n in mid-stream, with a command waiting from the last cycle of the reset.
  task automatic run_rst_mid_stream();
    int event_id;
    longint release_cycle;
    gen_len_min     = 0;
    gen_len_max     = 800;
    gen_discard_pct = 30;
    gen_mask_pct    = 90;
    random_ports(80);
    for (int round = 0; round < 6; round++) begin
      gen_remaining = 12;
      wait_cycles(500 + urand(4000));
      #3;
      rst_n = 1'b0;
      bld_rst_n = 1'b0;
      gen_remaining = 0;
      wait_cycles(3);
      // a command waits at the port from the last cycle of the reset
      gen_force_op  = (round % 2 == 1) ? OpReadout : OpDiscard;
      gen_remaining = 1;
      @(posedge clk);
      #1;
      rst_n = 1'b1;
      bld_rst_n = 1'b1;
      release_cycle = cycle;
      event_id = ev_count - 1;
      gen_force_op = -1;
      if (ev_state[event_id] != EvCreated) error("no command waiting after rst_n");
      wait_cycles(3);
      // no transfer in the first cycle after the reset, as at the other units
      if (ev_op[event_id] == OpDiscard && ev_take_cycle[event_id] != release_cycle + 2) begin
        error("discard not taken in the second cycle after rst_n");
      end
      if (ev_op[event_id] == OpReadout && ev_state[event_id] != EvCreated) begin
        error("readout taken before its record was read");
      end
    end
    gen_remaining = 10;
    wait_done();
  endtask

  // rst_n falls while an acknowledge is on its way to the port: the port must stay
  // quiet for the whole reset, which the port check at every rising edge sees.
  task automatic run_rst_ack();
    int races;
    gen_len_min     = 0;
    gen_len_max     = 300;
    gen_discard_pct = 50;
    gen_mask_pct    = 90;
    random_ports(80);
    races = 0;
    for (int round = 0; round < 8; round++) begin
      int tries;
      gen_remaining = 12;
      tries = 0;
      do begin
        @(negedge clk);
        #2;
        tries++;
      end while (!(u_builder.pack_ack_valid || u_builder.fetch_ack_valid) && tries < 50_000);
      if (u_builder.pack_ack_valid || u_builder.fetch_ack_valid) races++;
      #1;
      rst_n = 1'b0;
      bld_rst_n = 1'b0;
      gen_remaining = 0;
      wait_cycles(3);
      @(posedge clk);
      #1;
      rst_n = 1'b1;
      bld_rst_n = 1'b1;
    end
    gen_remaining = 10;
    wait_done();
    if (races != 8)
      error($sformatf("rst_n fell with an acknowledge pending in %0d of 8 rounds", races));
  endtask

  // Builder reset while the DAQ holds rdo_ready low, or pause high, with a discard
  // walk running and a readout queued behind. The ports answer as slowly as at the
  // top level. The reset must end within the bound without the DAQ, and the cut
  // fragment must close with an abort trailer once the DAQ takes words again.
  task automatic run_reset_stall(bit use_pause);
    int lens[NumLinks];
    int cut_id;
    int discard_id;
    int behind_id;
    int aborted_before;
    int ok_before;
    slowest_ports();
    check_reset_bound = 1'b1;
    for (int round = 0; round < 4; round++) begin
      aborted_before = fragments_aborted;
      ok_before = fragments_ok;
      if (use_pause) begin
        pause_hold = 1'b1;
        wait_cycles(3);
      end
      for (int link = 0; link < link_count; link++) lens[link] = 1536 + urand(513);
      cut_id = create_event(OpReadout, '1, lens, 1'b0);
      for (int link = 0; link < link_count; link++) lens[link] = 1536 + urand(513);
      discard_id = create_event(OpDiscard, '1, lens, 1'b0);
      for (int link = 0; link < link_count; link++) lens[link] = urand(200);
      behind_id = create_event(OpReadout, link_mask_t'($urandom()), lens, 1'b0);
      if (cut_id < 0 || discard_id < 0 || behind_id < 0) begin
        error("events not created");
        return;
      end
      do @(negedge clk); while (ev_state[cut_id] != EvTaken);
      if (!use_pause) begin
        // the fragment starts on the stream, then the DAQ stops taking words
        do @(negedge clk); while (sink_words.size() < 5 + urand(40));
        sink_hold = 1'b1;
      end
      do @(negedge clk); while (ev_state[discard_id] != EvTaken);
      wait_cycles(100 + urand(400));
      if (ev_state[discard_id] != EvTaken) error("discard walk ended before the reset");
      if (!out_valid || out_ready) error("builder not held by the readout interface");
      if (use_pause && fsm_rdo != 4'd9) begin
        error($sformatf("readout state %0d, expected 9 (open, first word held)", fsm_rdo));
      end
      if (!use_pause && fsm_pack != 4'd1 && fsm_pack != 4'd2) begin
        error($sformatf("packer state %0d, expected 1 or 2 (header or section)", fsm_pack));
      end
      builder_reset();
      wait_reset_end();
      if (ev_state[cut_id] != EvDone || ev_state[discard_id] != EvDone) begin
        error("builder reset ended before its acknowledges");
      end
      if (ev_state[behind_id] != EvCreated) error("readout behind the reset taken");
      if (fsm_fetch != 4'd0 || fsm_lines != 4'd0 || fsm_pack != 4'd0) begin
        error($sformatf("builder states %0d %0d %0d after the reset", fsm_fetch, fsm_lines, fsm_pack
              ));
      end
      if (use_pause && fsm_rdo != 4'd10) begin
        error($sformatf("readout state %0d, expected 10 (abort trailer, first word held)", fsm_rdo
              ));
      end
      // the DAQ still holds the stream
      wait_cycles(200);
      if (fragments_aborted != aborted_before) error("abort trailer sent while the DAQ held it");
      if (use_pause) begin
        if (sink_words.size() != 0) error("words sent during pause");
        pause_hold = 1'b0;
      end else begin
        sink_hold = 1'b0;
      end
      wait_done();
      if (fragments_aborted != aborted_before + 1) error("cut fragment not closed");
      if (fragments_ok != ok_before + 1) error("readout behind the reset not sent");
    end
    $display("longest builder reset %0d cycles", reset_longest);
  endtask

  // Run clear: the readout interface is told to abort in the cycle before the
  // builder enters reset, as the recovery controller does, at random points of a
  // mixed stream with pause and backpressure.
  task automatic run_run_clear();
    gen_len_min     = 0;
    gen_len_max     = 900;
    gen_zero_pct    = 5;
    gen_mask_pct    = 85;
    gen_discard_pct = 30;
    random_ports(75);
    mem_burst_mode = 1'b1;
    pause_random   = 1'b1;
    pause_on_min   = 50;
    pause_on_max   = 1500;
    pause_off_min  = 500;
    pause_off_max  = 3000;
    for (int round = 0; round < 16; round++) begin
      gen_remaining = 6;
      wait_cycles(200 + urand(3000));
      gen_remaining = 0;
      clear_abort   = 1'b1;
      @(posedge clk);
      #1;
      clear_abort = 1'b0;
      core_rst_n  = 1'b0;
      bld_rst_n   = 1'b0;
      wait_cycles(3);
      @(posedge clk);
      #1;
      core_rst_n = 1'b1;
      bld_rst_n  = 1'b1;
    end
    wait_done();
    $display("fragments cut by a run clear %0d", fragments_aborted);
    if (fragments_aborted == 0) error("no fragment was cut by a run clear");
  endtask

  // Builder reset whose hold begins around the cycle in which a queued readout would
  // start: the only event of an idle stream, or the second of three, taken as the
  // first fragment ends. A run without the reset gives the cycle of the take. A
  // readout whose first word would be taken in the first cycle of the hold or later
  // stays queued and is sent whole after the reset, and so is every event behind it.
  task automatic run_reset_start();
    int lens[NumLinks];
    int events;
    int target;
    int ids[$];
    longint base;
    longint take_offset;
    longint hold_cycle;
    for (int round = 0; round < 6; round++) begin
      events = (round % 2 == 0) ? 1 : 3;
      target = (events == 1) ? 0 : 1;
      for (int link = 0; link < link_count; link++) lens[link] = 20 + urand(101);

      // reference run
      wait_done();
      @(negedge clk);
      base = cycle;
      ids.delete();
      for (int index = 0; index < events; index++) begin
        ids.push_back(create_event(OpReadout, '1, lens, 1'b0));
      end
      wait_done();
      take_offset = ev_take_cycle[ids[target]] - base;

      // hold from two cycles ahead of the take to the cycle after it
      for (int offset = -2; offset <= 1; offset++) begin
        wait_done();
        @(negedge clk);
        base = cycle;
        ids.delete();
        for (int index = 0; index < events; index++) begin
          ids.push_back(create_event(OpReadout, '1, lens, 1'b0));
        end
        hold_cycle = base + take_offset + offset;
        if (cycle >= hold_cycle - 2) error("reset request placed too late");
        while (cycle < hold_cycle - 2) @(negedge clk);
        reset_req = 1'b1;
        @(negedge clk);
        reset_req = 1'b0;
        if (!reset_active) error("builder reset not holding in the cycle after the request");
        if (offset == 0 && !(u_builder.u_pack.out_valid_q && u_builder.u_pack.out_word_q.first &&
                             out_ready)) begin
          error("first word not on offer as the hold begins");
        end
        wait_reset_end();
        wait_done();
        for (int index = target; index < events; index++) begin
          if (index == target && offset > 0) continue;
          if (ev_reset_hit[ids[index]] || ev_aborted[ids[index]]) begin
            error($sformatf(
                  "event %0d cut, its readout had not started as the hold began", ids[index]));
          end else if (ev_take_cycle[ids[index]] <= hold_cycle) begin
            error($sformatf(
                  "event %0d taken in cycle %0d, the hold began in %0d",
                  ids[index],
                  ev_take_cycle[ids[index]],
                  hold_cycle
                  ));
          end
        end
      end
    end
  endtask

  task automatic run_random();
    gen_len_min     = 0;
    gen_len_max     = 2048;
    gen_zero_pct    = 10;
    gen_mask_pct    = 70;
    gen_discard_pct = 30;
    gen_corrupt_pct = 10;
    gen_garbage_pad = 1'b1;
    gen_remaining   = 120;
    random_ports(70);
    pause_random  = 1'b1;
    pause_on_min  = 100;
    pause_on_max  = 3000;
    pause_off_min = 1000;
    pause_off_max = 8000;
    for (int round = 0; round < 8; round++) begin
      wait_cycles(1000 + urand(10000));
      builder_reset();
      wait_reset_end();
    end
    wait_done();
  endtask

  initial begin
    start("single", "builder_");
    $display("readout FIFO %0d words, read-data FIFO %0d lines", Cfg.OutFifoDepth,
             Cfg.ReadDataDepth);
    cycle             = 0;
    link_count        = NumLinks;
    header_link_count = MaxLinks;
    slot_count        = NumSlots;
    default_knobs();
    ev_count = 0;
    acked_count = 0;
    fragments_ok = 0;
    fragments_aborted = 0;
    fragments_mismatch = 0;
    pause_count = 0;
    pause_cycles = 0;
    util_words = 0;
    util_started = 1'b0;
    for (int ring_index = 0; ring_index < Ring; ring_index++) exp_used[ring_index] = 1'b0;
    for (int page = 0; page < NumPages; page++) next_table[page] = page_t'($urandom());
    reset_req = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    desc_rd_ready = 1'b0;
    mem_rd_ready = 1'b0;
    next_rd_ready = 1'b0;
    free_ready = 1'b0;
    rdo_ready = 1'b0;
    pause = 1'b0;
    pause_sampled = 1'b0;
    held_last_edge = 1'b1;
    desc_rsp_valid = 1'b0;
    mem_rsp_valid = 1'b0;
    next_rsp_valid = 1'b0;
    desc_rsp = '0;
    mem_rsp = '0;
    next_rsp = '0;
    // a falling edge after time zero, so that every flop with reset takes it
    rst_n = 1'b1;
    bld_rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    bld_rst_n = 1'b0;
    core_rst_n = 1'b1;
    clear_abort = 1'b0;
    reset_longest = 0;
    models_reset();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    bld_rst_n = 1'b1;

    case (test)
      "single": run_single();
      "odd_zero": run_odd_zero();
      "utilization": run_utilization();
      "backpressure": run_backpressure();
      "discard_behind": run_discard_behind();
      "discard_hold": run_discard_hold();
      "corrupt": run_corrupt();
      "reset_stream": run_reset_stream();
      "reset_discard": run_reset_discard();
      "reset_case4": run_reset_case4();
      "reset_first_cycle": run_reset_first_cycle();
      "rst_mid_stream": run_rst_mid_stream();
      "rst_ack": run_rst_ack();
      "random": run_random();
      "reset_start": run_reset_start();
      "reset_stall_ready": run_reset_stall(1'b0);
      "reset_stall_pause": run_reset_stall(1'b1);
      "run_clear": run_run_clear();
      default: error($sformatf("unknown test %s", test));
    endcase
    final_checks();
    finish_test();
  end

endmodule
