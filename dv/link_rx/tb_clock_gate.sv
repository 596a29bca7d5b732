// Unit testbench of the clock gate and the gated FIFO against flops on the core clock.
module tb_clock_gate;

  localparam int unsigned Depth = 4;
  localparam int unsigned Cycles = 20000;

  typedef logic [15:0] word_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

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

  // GATED REGISTER AND ITS REFERENCE
  logic  gated_clk;
  word_t gated_word;
  word_t enabled_word;

  tev_clock_gate u_gate (
      .clk      (clk),
      .enable   (enable),
      .gated_clk(gated_clk)
  );

  always_ff @(posedge gated_clk) begin
    gated_word <= count;
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      enabled_word <= count;
    end
  end

  // GATED FIFO
  logic                        out_valid;
  word_t                       out_data;
  logic  [$clog2(Depth+1)-1:0] level;

  tev_gated_fifo #(
      .Depth (Depth),
      .data_t(word_t)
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
  int unsigned errors;
  int unsigned pops;
  int unsigned captures;
  bit          started;

  always @(negedge clk) begin
    if (rst_n) begin
      if (started && gated_word !== enabled_word) begin
        errors++;
        if (errors < 10) $display("gated register %04h, expected %04h", gated_word, enabled_word);
      end
      if (enable) begin
        started = 1'b1;
        captures++;
      end
      if (out_valid !== (expected.size() != 0) || 32'(level) != expected.size()) begin
        errors++;
        if (errors < 10) $display("FIFO level %0d, expected %0d", level, expected.size());
      end else if (out_valid && pop_request) begin
        if (out_data !== expected[0]) begin
          errors++;
          if (errors < 10) $display("FIFO word %04h, expected %04h", out_data, expected[0]);
        end
        pops++;
      end
      if (out_valid && pop_request && expected.size() != 0) void'(expected.pop_front());
      if (push_request && in_ready) expected.push_back(push_word);
    end
  end

  // RUN
  string test_name;

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "clock_gate";
    errors = 0;
    pops = 0;
    captures = 0;
    started = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    if (captures < Cycles / 4 || pops < Cycles / 4) begin
      $display("FAIL %s: too little traffic (%0d captures, %0d pops)", test_name, captures, pops);
    end else if (errors != 0) begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
    end else begin
      $display("PASS %s", test_name);
    end
    $finish;
  end

endmodule
