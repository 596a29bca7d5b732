// Dead-time, event, violation and link error counters of the register file.
module tev_counters #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter int unsigned CountWidth = 32,  // wrapping counters
    parameter int unsigned SaturatingWidth = 16,  // violation and link counters
    localparam int unsigned TimeWidth = 16,  // acquisition and readout times
    localparam int unsigned LinkEvents = $bits(tev_pkg::link_ev_t),
    // link counters first, then the violation counters of codes 1 to BAD_TYPE
    localparam int unsigned NumRamCounters =
        Cfg.NumLinks * LinkEvents + 32'(tev_pkg::VIOL_BAD_TYPE),
    // then the upper halves of the wrapping counters: the busy causes, busy, run
    // cycles, L0 while busy, events read and events discarded
    localparam int unsigned NumWrapping = tev_pkg::NumBusyCauses + 5,
    localparam int unsigned NumSwept = NumRamCounters + NumWrapping,
    localparam int unsigned CounterIndexWidth = $clog2(NumSwept)
) (
    input logic clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear,
    input logic run_en,
    input logic busy,
    input tev_pkg::busy_causes_t busy_causes,
    input logic viol_valid,
    input logic [3:0] viol_code,
    input tev_pkg::link_ev_t link_ev[Cfg.NumLinks],
    input tev_pkg::tev_evt_t events,
    output logic [TimeWidth-1:0] acq_last,
    output logic [TimeWidth-1:0] acq_max,
    output logic [TimeWidth-1:0] rdo_last,
    output logic [TimeWidth-1:0] rdo_max,
    // read in the setup phase and answered in the next cycle
    input logic count_read,
    input logic [CounterIndexWidth-1:0] count_read_index,
    output logic [CountWidth-1:0] count_read_value
);

  // A clear wins over an increment or a capture in the same cycle, so a counter
  // reads zero after the clear whatever happened in that cycle.

  localparam int unsigned NumLinkCounters = Cfg.NumLinks * LinkEvents;
  localparam int unsigned HalfWidth = CountWidth / 2;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SaturatingWidth-1:0] saturating_t;
  typedef logic [HalfWidth-1:0] half_t;

  localparam saturating_t SaturatingMax = '1;

  if (HalfWidth != SaturatingWidth) begin : g_width_check
    $error("tev_counters: a RAM word must hold half a wrapping counter");
  end

  // WRAPPING COUNTERS
  // The lower half of each wrapping counter is a flop counter. Its upper half is a
  // RAM word that the sweep keeps like the saturating counters, with the carry out
  // of the lower half as its pending count. The lower half wraps at most once in
  // 65,536 cycles, so one bit holds the carry.
  logic  [NumWrapping-1:0] wrapping_increment;
  half_t                   low                [NumWrapping];
  logic  [NumWrapping-1:0] carry;

  assign wrapping_increment = {
    events.evt_discarded, events.evt_read, events.l0_busy, run_en, busy, busy_causes
  };

  for (genvar index = 0; index < NumWrapping; index++) begin : g_wrapping
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low[index] <= '0;
      end else if (clear) begin
        low[index] <= '0;
      end else if (wrapping_increment[index]) begin
        low[index] <= low[index] + 1'b1;
      end
    end

    assign carry[index] = wrapping_increment[index] && low[index] == '1;
  end

  // EVENT TIMES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_last <= '0;
      acq_max  <= '0;
      rdo_last <= '0;
      rdo_max  <= '0;
    end else if (clear) begin
      acq_last <= '0;
      acq_max  <= '0;
      rdo_last <= '0;
      rdo_max  <= '0;
    end else begin
      if (events.acq_done) begin
        acq_last <= events.acq_cycles;
        if (events.acq_cycles > acq_max) begin
          acq_max <= events.acq_cycles;
        end
      end
      if (events.rdo_done) begin
        rdo_last <= events.rdo_cycles;
        if (events.rdo_cycles > rdo_max) begin
          rdo_max <= events.rdo_cycles;
        end
      end
    end
  end

  // SWEPT COUNTERS
  // Link counter l * LinkEvents + k, the violation counter of code c and the upper
  // half of wrapping counter w live in RAM words, at index l * LinkEvents + k,
  // NumLinkCounters + c - 1 and NumRamCounters + w. Every one also has a pending
  // count of the increments not yet in the RAM. A sweep visits them in turn: it
  // takes the pending count of one into flush_amount, reads the word and writes
  // back their sum, saturated or wrapped. A counter reads as its word plus its
  // pending count, plus flush_amount while its flush is under way.
  //
  // A clear empties the pending counts and restarts the sweep at index 0. Words at
  // or past the sweep index have not been written since the clear (or since reset)
  // and count as zero until the sweep reaches them, so the clear takes one cycle and
  // the RAM needs no clearing.
  //
  // An APB read takes the RAM port in its setup phase and has priority. A read that
  // meets the sweep read delays it, and one that meets the sweep write makes the
  // sweep read its word again. The pending counts are taken in a cycle chosen by
  // flops alone, so the APB decode does not reach them. APB reads come at most one
  // in three cycles. When every one meets a sweep write, as reads four cycles apart
  // can, an index takes four cycles, so the sweep visits every index within
  // 4 * 119 + 4 = 480 cycles. An event that can come in every cycle (stray word,
  // code-error word, violation) needs 9 bits. An event that comes once per event and
  // link (the other link counters) comes at most 8 + 480 / 2 = 248 times in that
  // window: eight events in flight, and one L0 and one L1A message for every later
  // one.
  localparam int unsigned WordPendingWidth = 9;
  localparam int unsigned ClosePendingWidth = 8;
  localparam int unsigned RamWords = 256;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);

  typedef logic [CounterIndexWidth-1:0] counter_index_t;
  typedef logic [WordPendingWidth-1:0] pending_t;

  function automatic int unsigned pending_width(int unsigned index);
    if (index >= NumRamCounters) begin
      return 1;
    end else if (index < NumLinkCounters && index % LinkEvents < 32'(tev_pkg::LINK_EV_STRAY)) begin
      return ClosePendingWidth;
    end
    return WordPendingWidth;
  endfunction

  // INPUT STAGE
  // The violation code comes from the decision logic of the trigger checker late in
  // the cycle, so it is registered before it reaches the pending counts. A read adds
  // a staged violation of its counter.
  logic       viol_staged;
  logic [3:0] code_staged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      viol_staged <= 1'b0;
      code_staged <= '0;
    end else begin
      viol_staged <= viol_valid && !clear;
      code_staged <= viol_code;
    end
  end

  logic [NumSwept-1:0] count_increment;

  for (genvar link = 0; link < Cfg.NumLinks; link++) begin : g_link
    for (genvar kind = 0; kind < LinkEvents; kind++) begin : g_kind
      assign count_increment[link*LinkEvents+kind] = link_ev[link][kind];
    end
  end

  for (genvar code = 1; code <= int'(tev_pkg::VIOL_BAD_TYPE); code++) begin : g_viol
    assign count_increment[NumLinkCounters+code-1] =
        viol_staged && code_staged == 4'(unsigned'(code));
  end

  assign count_increment[NumSwept-1:NumRamCounters] = carry;

  // SWEEP
  logic           read_answer;  // the cycle after count_read
  counter_index_t read_index;
  counter_index_t sweep_index;
  logic           taken;  // flush_amount holds the pending count of sweep_index
  logic           sweep_loaded;  // the RAM output holds the word at sweep_index
  logic           all_fresh;  // every word was written since the clear
  pending_t       flush_amount;
  logic           sweep_read;
  logic           sweep_write;
  logic           take;

  // The read answer has the pending multiplexer in its cycle, so the take waits.
  assign take        = !taken && !clear && !read_answer;
  assign sweep_read  = !count_read && !sweep_loaded && !clear && (taken || take);
  assign sweep_write = !count_read && sweep_loaded && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index  <= '0;
      taken        <= 1'b0;
      sweep_loaded <= 1'b0;
      all_fresh    <= 1'b0;
    end else if (clear) begin
      sweep_index  <= '0;
      taken        <= 1'b0;
      sweep_loaded <= 1'b0;
      all_fresh    <= 1'b0;
    end else if (sweep_write) begin
      taken        <= 1'b0;
      sweep_loaded <= 1'b0;
      if (sweep_index == counter_index_t'(NumSwept - 1)) begin
        sweep_index <= '0;
        all_fresh   <= 1'b1;
      end else begin
        sweep_index <= sweep_index + 1'b1;
      end
    end else begin
      taken        <= taken || take;
      sweep_loaded <= sweep_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_answer <= 1'b0;
      read_index  <= '0;
    end else begin
      read_answer <= count_read;
      if (count_read) begin
        read_index <= count_read_index;
      end
    end
  end

  // PENDING COUNTS
  pending_t pending[NumSwept];

  for (genvar index = 0; index < NumSwept; index++) begin : g_pending
    localparam int unsigned Width = pending_width(index);

    logic [Width-1:0] count;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count <= '0;
      end else if (clear) begin
        count <= '0;
      end else if (take && sweep_index == counter_index_t'(index)) begin
        count <= count_increment[index] ? Width'(1) : '0;
      end else if (count_increment[index]) begin
        count <= count + 1'b1;
      end
    end

    assign pending[index] = pending_t'(count);
  end

  // COUNT OF ONE INDEX
  // The read answer and the sweep write share the pending multiplexer and the
  // adder. The read answer never meets a sweep write, because the read took the RAM
  // output in the cycle before. A sweep write adds flush_amount, a flop, to the RAM
  // output. A read answer adds the pending count, flush_amount while the index is
  // being flushed, and a staged violation of its counter, all summed from flops
  // while the RAM is read.
  localparam int unsigned WrapIndexWidth = $clog2(NumWrapping);
  localparam int unsigned ExtraWidth = WordPendingWidth + 2;

  counter_index_t                       select_index;
  pending_t                             select_pending;
  logic                                 select_fresh;
  logic                                 select_wrapping;
  logic                                 read_flushing;
  logic                                 read_staged;
  logic           [     ExtraWidth-1:0] read_extra;
  logic           [     ExtraWidth-1:0] select_extra;
  saturating_t                          ram_rdata;
  saturating_t                          select_base;
  logic           [SaturatingWidth+1:0] select_sum;
  saturating_t                          select_count;
  logic           [ WrapIndexWidth-1:0] read_wrap_index;

  assign select_index = read_answer ? read_index : sweep_index;
  assign select_pending = pending[select_index];
  assign select_fresh = all_fresh || (read_answer && read_index < sweep_index);
  assign select_wrapping = select_index >= counter_index_t'(NumRamCounters);

  assign read_flushing = taken && read_index == sweep_index;
  assign read_staged = viol_staged && code_staged != 4'(tev_pkg::VIOL_NONE)
      && code_staged <= 4'(tev_pkg::VIOL_BAD_TYPE)
      && read_index == counter_index_t'(NumLinkCounters + 32'(code_staged) - 1);
  assign read_extra = ExtraWidth'(select_pending)
                    + (read_flushing ? ExtraWidth'(flush_amount) : '0)
                    + ExtraWidth'(read_staged);
  assign select_extra = read_answer ? read_extra : ExtraWidth'(flush_amount);

  // The upper half of a wrapping counter wraps, every other word saturates.
  assign select_base = select_fresh ? ram_rdata : '0;
  assign select_sum = (SaturatingWidth + 2)'(select_base) + (SaturatingWidth + 2)'(select_extra);
  assign select_count = select_sum[SaturatingWidth+1:SaturatingWidth] != '0 && !select_wrapping
                      ? SaturatingMax : select_sum[SaturatingWidth-1:0];

  assign read_wrap_index = WrapIndexWidth'(read_index - counter_index_t'(NumRamCounters));
  assign count_read_value = select_wrapping ? {select_count, low[read_wrap_index]}
                                            : CountWidth'(select_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_amount <= '0;
    end else if (take) begin
      flush_amount <= select_pending;
    end
  end

  // RAM PORT
  tev_ram_sp #(
      .Words(RamWords),
      .Width(SaturatingWidth)
  ) u_ram (
      .clk  (clk),
      .en   (count_read || sweep_read || sweep_write),
      .we   (sweep_write),
      .addr (RamAddrWidth'(count_read ? count_read_index : sweep_index)),
      .wdata(select_count),
      .wmask('1),
      .rdata(ram_rdata)
  );

  // ASSERTIONS
  // Yosys reads only single-expression assertions, so these are left out of synthesis.
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic pending_empty;

  always_comb begin
    pending_empty = 1'b1;
    for (int unsigned index = 0; index < NumSwept; index++) begin
      if (pending[index] != '0) begin
        pending_empty = 1'b0;
      end
    end
  end

  assert property ($past(clear) |-> pending_empty && !viol_staged)
  else $error("tev_counters: counters not cleared");

  assert property (!(count_read && read_answer))
  else $error("tev_counters: link reads closer than three cycles");

  assert property (!(read_answer && sweep_write))
  else $error("tev_counters: sweep write in the cycle of a read answer");

  // The pending counts are sized for a sweep of at most 4 * NumSwept + 4 cycles.
  int unsigned sweep_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cycles <= 0;
    end else if (clear || (take && sweep_index == '0)) begin
      sweep_cycles <= 0;
    end else begin
      sweep_cycles <= sweep_cycles + 1;
    end
  end

  assert property (sweep_cycles <= 4 * NumSwept + 4)
  else $error("tev_counters: sweep longer than %0d cycles", 4 * NumSwept + 4);

  assert property (sweep_write |-> taken)
  else $error("tev_counters: sweep write before its pending count was taken");

  for (genvar index = 0; index < NumSwept; index++) begin : g_pending_check
    assert property (!(g_pending[index].count == '1 && count_increment[index] &&
                       !(take && sweep_index == counter_index_t'(index))))
    else $error("tev_counters: pending count of counter %0d overflows", index);
  end

  // Every read answer is checked against plain counters of the inputs.
  logic   [NumSwept-1:0] input_increment;
  count_t                shadow          [NumSwept];

  always_comb begin
    input_increment = count_increment;
    for (int unsigned code = 1; code <= 32'(tev_pkg::VIOL_BAD_TYPE); code++) begin
      input_increment[NumLinkCounters+code-1] = viol_valid && viol_code == 4'(code);
    end
    input_increment[NumSwept-1:NumRamCounters] = wrapping_increment;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '{default: '0};
    end else begin
      for (int unsigned index = 0; index < NumSwept; index++) begin
        if (clear) begin
          shadow[index] <= '0;
        end else if (index >= NumRamCounters) begin
          shadow[index] <= shadow[index] + count_t'(input_increment[index]);
        end else if (input_increment[index] && shadow[index] != count_t'(SaturatingMax)) begin
          shadow[index] <= shadow[index] + 1'b1;
        end
      end
    end
  end

  assert property (read_answer |-> count_read_value == shadow[read_index])
  else
    $error(
        "tev_counters: counter %0d read %0d, counted %0d",
        read_index,
        count_read_value,
        shadow[read_index]
    );
`endif

endmodule
