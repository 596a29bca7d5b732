`timescale 1ns / 10ps

// Flop, clock gate and multiplexer cells of the netlist against their function.
module tb_gls_cells;

  localparam int unsigned Cycles = 400;
  localparam real Period = 10.0;
  localparam int unsigned Stages = 3;

  // SIGNALS
  logic              clk;
  logic              rst_n;
  logic              gate_direct;  // enable driven between clock edges
  logic              gate_flop_d;
  wire               gate_flop;  // enable from a flop on clk
  wire               gclk_direct;
  wire               gclk_flop;
  logic              shift_in;
  wire  [Stages-1:0] shift;
  wire  [  Stages:0] shift_chain;
  logic [       3:0] source_d;
  wire  [       3:0] source;
  wire  [       3:0] captured;
  logic              mux_a0;
  logic              mux_a1;
  logic              mux_s;
  wire               mux_x;

  // CELLS
  sg13g2_lgcp_1 u_gate_direct (
      .GCLK(gclk_direct),
      .CLK (clk),
      .GATE(gate_direct)
  );

  sg13g2_dfrbpq_1 u_gate_flop (
      .Q      (gate_flop),
      .CLK    (clk),
      .D      (gate_flop_d),
      .RESET_B(rst_n)
  );

  sg13g2_lgcp_1 u_gate_from_flop (
      .GCLK(gclk_flop),
      .CLK (clk),
      .GATE(gate_flop)
  );

  assign shift_chain = {shift, shift_in};

  for (genvar stage = 0; stage < Stages; stage++) begin : g_shift
    sg13g2_dfrbpq_1 u_flop (
        .Q      (shift[stage]),
        .CLK    (clk),
        .D      (shift_chain[stage]),
        .RESET_B(rst_n)
    );
  end

  // A register on the gated clock loads a register on clk, as in the netlist's gated FIFOs.
  for (genvar bit_index = 0; bit_index < 4; bit_index++) begin : g_capture
    sg13g2_dfrbpq_1 u_source (
        .Q      (source[bit_index]),
        .CLK    (clk),
        .D      (source_d[bit_index]),
        .RESET_B(rst_n)
    );
    sg13g2_dfrbpq_1 u_capture (
        .Q      (captured[bit_index]),
        .CLK    (gclk_flop),
        .D      (source[bit_index]),
        .RESET_B(rst_n)
    );
  end

  sg13g2_mux2_1 u_mux (
      .X (mux_x),
      .A0(mux_a0),
      .A1(mux_a1),
      .S (mux_s)
  );

  // RESULT
  int errors;
  int cycle;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t cycle %0d: %s", $realtime, cycle, message);
  endtask

  // CLOCK
  initial clk = 1'b0;
  always #(Period / 2) clk = ~clk;

  // GLITCH CHECK
  // A gated clock may change only at a clock edge (a multiple of half the period) and
  // only to the level of clk.
  int gclk_direct_rises;
  int gclk_flop_rises;

  function automatic bit at_clock_edge();
    return longint'($realtime * 100.0) % longint'(Period * 50.0) == 0;
  endfunction

  always @(gclk_direct) begin
    if (!at_clock_edge() || gclk_direct !== clk)
      fail($sformatf("gated clock (direct) changed to %b with clk %b", gclk_direct, clk));
    if (gclk_direct === 1'b1) gclk_direct_rises++;
  end

  always @(gclk_flop) begin
    if (!at_clock_edge() || gclk_flop !== clk)
      fail($sformatf("gated clock (flop) changed to %b with clk %b", gclk_flop, clk));
    if (gclk_flop === 1'b1) gclk_flop_rises++;
  end

  // REFERENCE
  // Register contents kept by the testbench, and the results that the next rising edge
  // must give, set in the low phase before it.
  logic              model_gate_flop;
  logic [Stages-1:0] model_shift;
  logic [       3:0] model_source;
  logic [       3:0] model_captured;
  logic              expect_pulse_direct;
  logic              expect_pulse_flop;
  logic [Stages-1:0] expect_shift;
  logic [       3:0] expect_captured;
  int                expect_rises_direct;
  int                expect_rises_flop;

  task automatic check_after_rise();
    if (gclk_direct !== expect_pulse_direct)
      fail($sformatf(
           "gated clock (direct) %b, enable before the edge %b", gclk_direct, expect_pulse_direct));
    if (gclk_flop !== expect_pulse_flop)
      fail($sformatf(
           "gated clock (flop) %b, enable before the edge %b", gclk_flop, expect_pulse_flop));
    if (shift !== expect_shift)
      fail($sformatf("shift register %b, expected %b", shift, expect_shift));
    if (captured !== expect_captured)
      fail($sformatf("gated register %h, expected %h", captured, expect_captured));
  endtask

  // MAIN
  initial begin
    errors = 0;
    cycle = 0;
    gclk_direct_rises = 0;
    gclk_flop_rises = 0;
    expect_rises_direct = 0;
    expect_rises_flop = 0;
    rst_n = 1'b0;
    gate_direct = 1'b0;
    gate_flop_d = 1'b0;
    shift_in = 1'b0;
    source_d = '0;
    mux_a0 = 1'b0;
    mux_a1 = 1'b0;
    mux_s = 1'b0;

    // Reset with the clock running
    repeat (3) @(negedge clk);
    if (shift !== '0 || captured !== '0 || gate_flop !== 1'b0 || source !== '0)
      fail("flops not cleared in reset");
    rst_n = 1'b1;
    model_gate_flop = 1'b0;
    model_shift = '0;
    model_source = '0;
    model_captured = '0;

    // Every cycle: new inputs early in the low phase, the enable of the direct gate
    // toggled twice while clk is high, and the outputs checked shortly after each edge.
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      #(Period / 10);
      gate_direct = $urandom_range(1);
      gate_flop_d = $urandom_range(1);
      shift_in = $urandom_range(1);
      source_d = $urandom;
      #(Period / 10);
      if (gclk_direct !== 1'b0 || gclk_flop !== 1'b0) fail("gated clock high while clk is low");
      if (gate_flop !== model_gate_flop || source !== model_source)
        fail($sformatf(
             "flop on clk: enable %b source %h, expected %b %h",
             gate_flop,
             source,
             model_gate_flop,
             model_source
             ));
      expect_pulse_direct = gate_direct;
      expect_pulse_flop = model_gate_flop;
      expect_shift = {model_shift[Stages-2:0], shift_in};
      expect_captured = model_gate_flop ? model_source : model_captured;
      expect_rises_direct += gate_direct;
      expect_rises_flop += model_gate_flop;
      model_gate_flop = gate_flop_d;
      model_shift = expect_shift;
      model_source = source_d;
      model_captured = expect_captured;

      @(posedge clk);
      #(Period / 20);
      check_after_rise();
      gate_direct = ~gate_direct;
      #(Period / 10);
      check_after_rise();
      gate_direct = $urandom_range(1);
      #(Period / 10);
      check_after_rise();
    end

    // Reset while the clock is high clears the flops at once
    expect_rises_direct += gate_direct;
    expect_rises_flop += model_gate_flop;
    @(posedge clk);
    #(Period / 10);
    gate_direct = 1'b0;
    rst_n = 1'b0;
    #(Period / 20);
    if (shift !== '0 || captured !== '0 || gate_flop !== 1'b0)
      fail($sformatf(
           "asynchronous reset: shift %b gated register %h enable %b", shift, captured, gate_flop));
    @(negedge clk);
    rst_n = 1'b1;

    if (gclk_direct_rises != expect_rises_direct)
      fail($sformatf(
           "gated clock (direct) rose %0d times, expected %0d",
           gclk_direct_rises,
           expect_rises_direct
           ));
    if (gclk_flop_rises != expect_rises_flop)
      fail($sformatf(
           "gated clock (flop) rose %0d times, expected %0d", gclk_flop_rises, expect_rises_flop));

    // Multiplexer, every input combination
    for (int pattern = 0; pattern < 8; pattern++) begin
      {mux_s, mux_a1, mux_a0} = 3'(pattern);
      #1;
      if (mux_x !== (mux_s ? mux_a1 : mux_a0))
        fail($sformatf("mux2 S %b A1 %b A0 %b gives %b", mux_s, mux_a1, mux_a0, mux_x));
    end

    $display("gated clock rises: direct %0d, from a flop %0d", gclk_direct_rises, gclk_flop_rises);
    if (errors == 0) begin
      $display("PASS gls_cells");
      $finish;
    end else begin
      $display("FAIL gls_cells: %0d errors", errors);
      $fatal(1, "FAIL gls_cells");
    end
  end

endmodule
