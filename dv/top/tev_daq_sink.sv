`timescale 1ns / 1ps

// DAQ sink: drives ready and pause, collects fragments and checks the stream rules.
module tev_daq_sink
  import tev_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      rdo_valid,
    input  rdo_word_t rdo_word,
    output logic      rdo_ready,
    output logic      pause
);

  // BEHAVIOUR
  int unsigned ready_percent;  // chance of ready in a cycle
  int unsigned stall_percent;  // chance per cycle of starting a stall
  int unsigned stall_max;  // longest stall, cycles
  bit pause_request;
  logic [31:0] random_state;

  // COLLECTED FRAGMENTS
  logic [31:0] fragments[int][$];
  longint fragment_end[int];
  longint fragment_start[int];
  int fragment_words[int];
  longint current_start;
  int fragments_done;
  logic [31:0] current[$];
  bit in_fragment;
  int dropped_partial;

  // STATISTICS
  longint transfers;
  longint first_transfer;
  longint last_transfer;
  longint cycle;

  // PROTOCOL CHECK STATE
  bit held_valid;
  rdo_word_t held_word;
  logic pause_sampled;
  longint pause_rose;
  int errors;
  string first_error;
  realtime first_error_time;

  int stall_left;
  realtime last_edge;

  // OUTPUTS CHANGE ONLY AT RISING EDGES
  always @(rdo_valid or rdo_word) begin
    if (rst_n && $realtime != last_edge && $realtime > 0)
      report($sformatf("rdo_valid or rdo_word changed between clock edges (valid %b)", rdo_valid));
  end

  function automatic logic [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  task automatic report(string message);
    if (errors == 0) begin
      first_error = message;
      first_error_time = $realtime;
    end
    errors++;
    $display("ERROR cycle %0d: sink: %s", cycle, message);
  endtask

  task automatic configure(int unsigned ready, int unsigned stall, int unsigned stall_length,
                           logic [31:0] seed);
    ready_percent = ready;
    stall_percent = stall;
    stall_max = stall_length;
    random_state = seed | 32'h1;
  endtask

  task automatic set_pause(bit value);
    pause_request = value;
  endtask

  function automatic bit busy_fragment();
    return in_fragment;
  endfunction

  task automatic reset_statistics();
    transfers = 0;
    first_transfer = -1;
    last_transfer = -1;
  endtask

  // SAMPLE ON THE RISING EDGE
  always @(posedge clk) begin
    last_edge = $realtime;
    cycle++;
    if (!rst_n) begin
      if (in_fragment) dropped_partial++;
      current.delete();
      in_fragment = 0;
      held_valid  = 0;
    end else begin
      if (held_valid && !rdo_valid) report("rdo_valid dropped before the transfer");
      if (held_valid && rdo_valid && rdo_word !== held_word)
        report("rdo_word changed before the transfer");
      if (rdo_valid && rdo_word.first && !held_valid && pause_sampled)
        report(
            $sformatf(
            "first word of a fragment presented while pause was high (since cycle %0d)", pause_rose
            ));
      if (rdo_valid && rdo_ready) begin
        transfers++;
        if (first_transfer < 0) first_transfer = cycle;
        last_transfer = cycle;
        if (rdo_word.first) begin
          if (in_fragment) report("first word inside a fragment");
          current.delete();
          in_fragment   = 1;
          current_start = cycle;
        end else if (!in_fragment) begin
          report($sformatf("word %08h outside a fragment", rdo_word.data));
        end
        if (in_fragment) current.push_back(rdo_word.data);
        if (rdo_word.last && in_fragment) begin
          fragments[fragments_done] = current;
          fragment_end[fragments_done] = cycle;
          fragment_start[fragments_done] = current_start;
          fragment_words[fragments_done] = current.size();
          fragments_done++;
          current.delete();
          in_fragment = 0;
        end
        held_valid = 0;
      end else begin
        held_valid = rdo_valid;
        held_word  = rdo_word;
      end
    end
    if (pause && !pause_sampled) pause_rose = cycle;
    pause_sampled = pause;
  end

  // DRIVE ON THE FALLING EDGE
  always @(negedge clk) begin
    if (stall_left > 0) begin
      stall_left--;
      rdo_ready <= 1'b0;
    end else if (stall_percent != 0 && next_random() % 100 < stall_percent) begin
      stall_left = 1 + next_random() % stall_max;
      rdo_ready <= 1'b0;
    end else begin
      rdo_ready <= (next_random() % 100) < ready_percent;
    end
    pause <= pause_request;
  end

  initial begin
    ready_percent = 100;
    stall_percent = 0;
    stall_max = 1;
    stall_left = 0;
    last_edge = 0;
    pause_request = 0;
    random_state = 32'h1234_5678;
    fragments_done = 0;
    in_fragment = 0;
    dropped_partial = 0;
    held_valid = 0;
    pause_sampled = 0;
    pause_rose = 0;
    errors = 0;
    first_error = "";
    cycle = 0;
    transfers = 0;
    first_transfer = -1;
    last_transfer = -1;
    rdo_ready = 1'b0;
    pause = 1'b0;
  end

endmodule
