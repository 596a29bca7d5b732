// Unit testbench of the clock gate, the gated register and the gated FIFO.
module tb_clock_gate;

  import tev_tb_report_pkg::*;

  localparam int unsigned Depth = 4;
  localparam int unsigned Cycles = 20000;

  typedef logic [15:0] word_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  tev_tb_clock u_clock (.clk(clk));

  // STIMULUS
  // Every input comes from a flop on clk, so the gated flops sample values that
  // change at the same edge. A refused push keeps its word.
  word_t count;
  logic  enable;
  logic  push_request;
  word_t push_word;
  logic  pop_request;
  logic  in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count        <= '0;
      enable       <= 1'b0;
      push_request <= 1'b0;
      push_word    <= '0;
      pop_request  <= 1'b0;
    end else begin
      count       <= count + 1'b1;
      enable      <= 1'($urandom_range(0, 1));
      pop_request <= $urandom_range(0, 99) < 45;
      if (!push_request || in_ready) begin
        push_request <= $urandom_range(0, 99) < 55;
        push_word    <= count;
      end
    end
  end

  // The gate enable also pulses while clk is high, as a combinational enable may
  // before it settles. The latch must hide these pulses from the gated clock.
  logic        glitch;
  logic        gate_enable;
  int unsigned glitches;

  initial glitch = 1'b0;

  always @(posedge clk) begin
    if ($urandom_range(0, 3) == 0) begin
      #2 glitch = 1'b1;
      glitches++;
      #1 glitch = 1'b0;
    end
  end

  assign gate_enable = enable || glitch;

  // GATE, GATED REGISTER AND THEIR REFERENCE
  logic  gated_clk;
  word_t gated_word;
  word_t reg_word;
  word_t enabled_word;

  tev_clock_gate u_gate (
      .clk      (clk),
      .enable   (gate_enable),
      .gated_clk(gated_clk)
  );

  always_ff @(posedge gated_clk) begin
    gated_word <= count;
  end

  tev_gated_reg #(
      .data_t(word_t)
  ) u_reg (
      .clk   (clk),
      .enable(gate_enable),
      .d     (count),
      .q     (reg_word)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      enabled_word <= count;
    end
  end

  // Rising edges of the gated clocks in the current cycle
  int unsigned gate_edges;
  int unsigned reg_edges;
  logic        enable_before;

  always @(posedge gated_clk) gate_edges++;

`ifdef SYNTHESIS
  always @(posedge u_reg.gated_clk) reg_edges++;
`endif

  always @(posedge clk) enable_before = enable;

  // GATED FIFO
  logic                        out_valid;
  word_t                       out_data;
  logic  [$clog2(Depth+1)-1:0] level;

  tev_fifo #(
      .Depth       (Depth),
      .data_t      (word_t),
      .GatedEntries(1'b1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_request),
      .in_ready (in_ready),
      .in_data  (push_word),
      .out_valid(out_valid),
      .out_ready(pop_request),
      .out_data (out_data),
      .level    (level)
  );

  // CHECKS
  word_t       expected [$];
  int unsigned pops;
  int unsigned captures;
  int unsigned cycles;
  bit          started;

  task automatic check_edges(string what, int unsigned seen);
    if (seen != 32'(enable_before)) begin
      error($sformatf(
            "%s: %0d rising edges in cycle %0d, expected %0d", what, seen, cycles, enable_before));
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      cycles++;
      if (cycles > 2) begin
        check_edges("gated clock", gate_edges);
`ifdef SYNTHESIS
        check_edges("gated register clock", reg_edges);
`endif
      end
      if (started) begin
        check("gated word", gated_word, enabled_word);
        check("gated register", reg_word, enabled_word);
      end
      if (enable_before) begin
        started = 1'b1;
        captures++;
      end
      if (out_valid !== (expected.size() != 0) || 32'(level) != expected.size()) begin
        error($sformatf("FIFO level %0d, expected %0d", level, expected.size()));
      end else if (out_valid && pop_request) begin
        check("FIFO word", out_data, expected[0]);
        pops++;
      end
      if (out_valid && pop_request && expected.size() != 0) void'(expected.pop_front());
      if (push_request && in_ready) expected.push_back(push_word);
    end
    gate_edges = 0;
    reg_edges  = 0;
  end

  // RUN
  initial begin
    start("", "clock_gate");
    pops = 0;
    captures = 0;
    cycles = 0;
    glitches = 0;
    started = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    if (captures < Cycles / 4 || pops < Cycles / 4 || glitches < Cycles / 8) begin
      error(
          $sformatf(
          "too little traffic (%0d captures, %0d pops, %0d enable pulses)", captures, pops, glitches
          ));
    end
`ifdef SYNTHESIS
    $display("synthesis form: gated register and FIFO entries on the latch model");
`else
    $display("simulation form: gated register and FIFO entries as enable flops");
`endif
    finish_test();
  end

endmodule
