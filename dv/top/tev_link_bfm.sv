`timescale 1ns / 1ps

// Front-end link driver: sends queued word sequences, each not before its start cycle.
module tev_link_bfm
  import tev_pkg::*;
(
    input  logic     clk,
    output link_in_t word
);

  typedef struct {
    longint start;
    int count;
  } job_t;

  job_t jobs[$];
  link_in_t words[$];
  int remaining;
  longint cycle;
  bit dead;  // drives nothing and drops every queued job
  longint last_word_cycle;

  task automatic add_words(longint start, link_in_t burst[$]);
    job_t job;
    if (dead || burst.size() == 0) return;
    job.start = start;
    job.count = burst.size();
    jobs.push_back(job);
    foreach (burst[index]) words.push_back(burst[index]);
  endtask

  task automatic set_dead(bit value);
    dead = value;
    if (value) begin
      jobs.delete();
      words.delete();
      remaining = 0;
    end
  endtask

  task automatic flush();
    jobs.delete();
    words.delete();
    remaining = 0;
  endtask

  function automatic bit idle();
    return words.size() == 0;
  endfunction

  // Cycle at which the queue will be empty if nothing else is added
  function automatic longint free_from();
    longint at;
    at = cycle;
    at += remaining;
    foreach (jobs[index]) begin
      if (jobs[index].start > at) at = jobs[index].start;
      at += jobs[index].count;
    end
    return at;
  endfunction

  // DRIVE ON THE FALLING EDGE
  always @(negedge clk) begin
    cycle++;
    if (remaining == 0 && jobs.size() > 0 && jobs[0].start <= cycle) begin
      remaining = jobs[0].count;
      void'(jobs.pop_front());
    end
    if (remaining > 0) begin
      word <= words.pop_front();
      remaining--;
      last_word_cycle = cycle;
    end else begin
      word <= '0;
    end
  end

  initial begin
    jobs.delete();
    words.delete();
    remaining = 0;
    cycle = 0;
    dead = 0;
    last_word_cycle = 0;
    word = '0;
  end

endmodule
