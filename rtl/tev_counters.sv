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
    localparam int unsigned CounterIndexWidth = $clog2(NumRamCounters)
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
    output logic [CountWidth-1:0] busy_cycles,
    output logic [CountWidth-1:0] cause_cycles[tev_pkg::NumBusyCauses],
    output logic [CountWidth-1:0] run_cycles,
    output logic [CountWidth-1:0] l0_while_busy,
    output logic [CountWidth-1:0] events_read,
    output logic [CountWidth-1:0] events_discarded,
    output logic [TimeWidth-1:0] acq_last,
    output logic [TimeWidth-1:0] acq_max,
    output logic [TimeWidth-1:0] rdo_last,
    output logic [TimeWidth-1:0] rdo_max,
    // read in the setup phase and answered in the next cycle
    input logic count_read,
    input logic [CounterIndexWidth-1:0] count_read_index,
    output logic [SaturatingWidth-1:0] count_read_value
);

  // A clear wins over an increment or a capture in the same cycle, so a counter
  // reads zero after the clear whatever happened in that cycle.

  localparam int unsigned NumWrapping = tev_pkg::NumBusyCauses + 5;
  localparam int unsigned NumLinkCounters = Cfg.NumLinks * LinkEvents;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SaturatingWidth-1:0] saturating_t;

  localparam saturating_t SaturatingMax = '1;

  // WRAPPING COUNTERS
  logic   [NumWrapping-1:0] wrapping_increment;
  count_t [NumWrapping-1:0] wrapping_count;

  assign wrapping_increment = {
    events.evt_discarded, events.evt_read, events.l0_busy, run_en, busy, busy_causes
  };

  for (genvar index = 0; index < NumWrapping; index++) begin : g_wrapping
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wrapping_count[index] <= '0;
      end else if (clear) begin
        wrapping_count[index] <= '0;
      end else if (wrapping_increment[index]) begin
        wrapping_count[index] <= wrapping_count[index] + 1'b1;
      end
    end
  end

  for (genvar cause = 0; cause < tev_pkg::NumBusyCauses; cause++) begin : g_cause
    assign cause_cycles[cause] = wrapping_count[cause];
  end

  assign busy_cycles = wrapping_count[tev_pkg::NumBusyCauses];
  assign run_cycles = wrapping_count[tev_pkg::NumBusyCauses+1];
  assign l0_while_busy = wrapping_count[tev_pkg::NumBusyCauses+2];
  assign events_read = wrapping_count[tev_pkg::NumBusyCauses+3];
  assign events_discarded = wrapping_count[tev_pkg::NumBusyCauses+4];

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

  // SATURATING COUNTERS
  // Link counter l * LinkEvents + k and the violation counter of code c live in RAM
  // words, the latter at NumLinkCounters + c - 1. Every counter also has a
  // pending count of the increments not yet in the RAM, and a sweep adds the pending
  // count of one counter to its word in two cycles, a read and a write, visiting the
  // counters in turn. A counter reads as its word plus its pending count.
  //
  // A clear empties the pending counts and restarts the sweep at counter 0. Words at
  // or past the sweep index have not been written since the clear (or since reset)
  // and count as zero until the sweep reaches them, so the clear takes one cycle and
  // the RAM needs no clearing.
  //
  // An APB read takes the RAM port in its setup phase and the pending multiplexer in
  // the cycle after it. A sweep write that meets the read is done again from its own
  // read, so no sweep write falls in the cycle after an APB read. With at most one
  // read in three cycles a sweep takes at most 3 * 109 + 3 cycles, so a pending
  // count stays below 512.
  localparam int unsigned PendingWidth = 9;
  localparam int unsigned RamWords = 256;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);

  typedef logic [CounterIndexWidth-1:0] counter_index_t;
  typedef logic [PendingWidth-1:0] pending_t;

  logic [NumRamCounters-1:0] count_increment;
  pending_t [NumRamCounters-1:0] pending;
  counter_index_t sweep_index;
  logic sweep_loaded;  // the RAM output holds the word at sweep_index
  logic all_fresh;  // every word was written since the clear
  logic read_answer;  // the cycle after a count_read
  counter_index_t read_index;
  logic sweep_read;
  logic sweep_write;
  counter_index_t select_index;
  pending_t select_pending;
  logic select_fresh;
  saturating_t ram_rdata;
  saturating_t select_base;
  logic [SaturatingWidth:0] select_sum;
  saturating_t select_count;

  for (genvar link = 0; link < Cfg.NumLinks; link++) begin : g_link
    for (genvar kind = 0; kind < LinkEvents; kind++) begin : g_kind
      assign count_increment[link*LinkEvents+kind] = link_ev[link][kind];
    end
  end

  for (genvar code = 1; code <= int'(tev_pkg::VIOL_BAD_TYPE); code++) begin : g_viol
    assign count_increment[NumLinkCounters+code-1] = viol_valid && viol_code == 4'(unsigned'(code));
  end

  // RAM PORT
  assign sweep_read  = !count_read && !sweep_loaded;
  assign sweep_write = !count_read && sweep_loaded && !clear;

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

  // COUNT OF ONE COUNTER
  // The read and the sweep write share the pending multiplexer and the adder.
  assign select_index = read_answer ? read_index : sweep_index;
  assign select_pending = pending[select_index];
  assign select_fresh = all_fresh || select_index < sweep_index;
  assign select_base = select_fresh ? ram_rdata : '0;
  assign select_sum = (SaturatingWidth + 1)'(select_base) + (SaturatingWidth + 1)'(select_pending);
  assign select_count = select_sum[SaturatingWidth] ? SaturatingMax : select_sum[SaturatingWidth-1:0];
  assign count_read_value = select_count;

  // SWEEP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index  <= '0;
      sweep_loaded <= 1'b0;
      all_fresh    <= 1'b0;
      read_answer  <= 1'b0;
      read_index   <= '0;
    end else begin
      read_answer <= count_read;
      if (count_read) begin
        read_index <= count_read_index;
      end
      if (clear) begin
        sweep_index  <= '0;
        sweep_loaded <= 1'b0;
        all_fresh    <= 1'b0;
      end else if (sweep_write) begin
        sweep_loaded <= 1'b0;
        if (sweep_index == counter_index_t'(NumRamCounters - 1)) begin
          sweep_index <= '0;
          all_fresh   <= 1'b1;
        end else begin
          sweep_index <= sweep_index + 1'b1;
        end
      end else begin
        sweep_loaded <= sweep_read;
      end
    end
  end

  // PENDING COUNTS
  for (genvar index = 0; index < NumRamCounters; index++) begin : g_pending
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending[index] <= '0;
      end else if (clear) begin
        pending[index] <= '0;
      end else if (sweep_write && sweep_index == counter_index_t'(index)) begin
        pending[index] <= pending_t'(count_increment[index]);
      end else if (count_increment[index]) begin
        pending[index] <= pending[index] + 1'b1;
      end
    end
  end

  // ASSERTIONS
  // Yosys reads only single-expression assertions, so these are left out of synthesis.
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic saturating_t saturated(saturating_t count, logic increment);
    return (increment && count != SaturatingMax) ? count + 1'b1 : count;
  endfunction

  // Steps are checked after a cycle out of reset without a clear.
  logic counting;
  assign counting = rst_n && !clear;

  // Verible splits each $past call of a property body over three lines, so the
  // property is kept out of formatting.
  // verilog_format: off
  property wrapping_step(count, step);
    $past(counting) |-> count == $past(count) + count_t'($past(step));
  endproperty
  // verilog_format: on

  for (genvar index = 0; index < NumWrapping; index++) begin : g_wrapping_check
    assert property (wrapping_step(wrapping_count[index], wrapping_increment[index]))
    else $error("tev_counters: wrapping counter %0d stepped wrongly", index);
  end

  assert property ($past(clear) |-> wrapping_count == '0 && pending == '0)
  else $error("tev_counters: counters not cleared");

  assert property (read_answer |-> !sweep_loaded)
  else $error("tev_counters: sweep write in the cycle after a read");

  assert property (!(count_read && read_answer))
  else $error("tev_counters: link reads closer than three cycles");

  for (genvar index = 0; index < NumRamCounters; index++) begin : g_pending_check
    assert property (pending[index] != '1)
    else $error("tev_counters: pending count of counter %0d full", index);
  end

  // Every read answer is checked against plain saturating counters.
  saturating_t shadow[NumRamCounters];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '{default: '0};
    end else begin
      for (int unsigned index = 0; index < NumRamCounters; index++) begin
        shadow[index] <= clear ? '0 : saturated(shadow[index], count_increment[index]);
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
