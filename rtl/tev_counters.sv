// Dead-time, event, violation and link error counters of the register file.
module tev_counters #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter int unsigned CountWidth = 32,  // wrapping counters
    parameter int unsigned SaturatingWidth = 16,  // violation and link counters
    localparam int unsigned TimeWidth = 16,  // acquisition and readout times
    localparam int unsigned LinkEvents = $bits(tev_pkg::link_ev_t)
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
    output logic [SaturatingWidth-1:0] viol_count[tev_pkg::NumViolCodes],
    output logic [SaturatingWidth-1:0] link_err[Cfg.NumLinks][LinkEvents]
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
  // Violation counters come first, then link l counter k at NumViolCodes + 8l + k.
  // Stray and code-error words can count in every cycle on every link, so each
  // counter has its own incrementer.
  localparam int unsigned NumSaturating = tev_pkg::NumViolCodes + NumLinkCounters;

  logic        [NumSaturating-1:0] saturating_increment;
  saturating_t [NumSaturating-1:0] saturating_count;

  for (genvar code = 0; code < tev_pkg::NumViolCodes; code++) begin : g_viol
    localparam bit Used = code > int'(tev_pkg::VIOL_NONE) && code <= int'(tev_pkg::VIOL_BAD_TYPE);
    assign saturating_increment[code] = Used && viol_valid && viol_code == 4'(unsigned'(code));
    assign viol_count[code] = saturating_count[code];
  end

  for (genvar link = 0; link < Cfg.NumLinks; link++) begin : g_link
    for (genvar kind = 0; kind < LinkEvents; kind++) begin : g_kind
      localparam int unsigned Index = tev_pkg::NumViolCodes + link * LinkEvents + kind;
      assign saturating_increment[Index] = link_ev[link][kind];
      assign link_err[link][kind] = saturating_count[Index];
    end
  end

  // Code 0 is no violation and codes past BAD_TYPE are never reported, so their
  // counters read zero without flops.
  for (genvar index = 0; index < NumSaturating; index++) begin : g_saturating
    if (index == int'(tev_pkg::VIOL_NONE)
        || (index > int'(tev_pkg::VIOL_BAD_TYPE) && index < tev_pkg::NumViolCodes)) begin : g_unused
      assign saturating_count[index] = '0;
    end else begin : g_count
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          saturating_count[index] <= '0;
        end else if (clear) begin
          saturating_count[index] <= '0;
        end else if (saturating_increment[index] && saturating_count[index] != SaturatingMax) begin
          saturating_count[index] <= saturating_count[index] + 1'b1;
        end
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

  // Verible splits each $past call of a property body over three lines, so the two
  // properties are kept out of formatting.
  // verilog_format: off
  property wrapping_step(count, increment);
    $past(counting) |-> count == $past(count) + count_t'($past(increment));
  endproperty

  property saturating_step(count, increment);
    $past(counting) |-> count == saturated($past(count), $past(increment));
  endproperty
  // verilog_format: on

  for (genvar index = 0; index < NumWrapping; index++) begin : g_wrapping_check
    assert property (wrapping_step(wrapping_count[index], wrapping_increment[index]))
    else $error("tev_counters: wrapping counter %0d stepped wrongly", index);
  end

  for (genvar index = 0; index < NumSaturating; index++) begin : g_saturating_check
    assert property (saturating_step(saturating_count[index], saturating_increment[index]))
    else $error("tev_counters: saturating counter %0d wrapped or stepped wrongly", index);
  end

  assert property ($past(clear) |-> wrapping_count == '0 && saturating_count == '0)
  else $error("tev_counters: counters not cleared");
`endif

endmodule
