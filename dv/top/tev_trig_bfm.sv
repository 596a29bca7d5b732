`timescale 1ns / 1ps

// Trigger message driver with a time-ordered message queue and a delayed view of busy.
module tev_trig_bfm
  import tev_pkg::*;
(
    input  logic      clk,
    input  logic      busy,
    output logic      trig_valid,
    output trig_msg_t trig_msg
);

  localparam int unsigned HistoryDepth = 1024;

  typedef struct {
    longint at;
    trig_msg_t message;
  } entry_t;

  entry_t queue[$];
  longint cycle;
  int unsigned reaction_cycles;
  logic busy_history[HistoryDepth];
  int sent;

  entry_t incoming[$];  // not yet sorted into the queue

  task automatic schedule(longint at, trig_msg_t message);
    incoming.push_back('{at: at, message: message});
  endtask

  function automatic bit idle();
    return queue.size() == 0 && incoming.size() == 0;
  endfunction

  task automatic sort_incoming();
    int position;
    while (incoming.size() > 0) begin
      position = queue.size();
      while (position > 0 && queue[position-1].at > incoming[0].at) position--;
      queue.insert(position, incoming.pop_front());
    end
  endtask

  // busy as it was reaction_cycles ago
  function automatic bit sees_busy();
    return busy_history[(cycle-longint'(reaction_cycles))%HistoryDepth];
  endfunction

  // busy low in every one of the last span cycles
  function automatic bit quiet_for(int unsigned span);
    for (int unsigned back = 0; back < span; back++) begin
      if (busy_history[(cycle-back)%HistoryDepth]) return 0;
    end
    return 1;
  endfunction

  task automatic flush();
    queue.delete();
    incoming.delete();
  endtask

  always @(posedge clk) busy_history[cycle%HistoryDepth] <= busy;

  // DRIVE ON THE FALLING EDGE
  always @(negedge clk) begin
    cycle++;
    sort_incoming();
    if (queue.size() > 0 && queue[0].at <= cycle) begin
      trig_valid <= 1'b1;
      trig_msg   <= queue[0].message;
      void'(queue.pop_front());
      sent++;
    end else begin
      trig_valid <= 1'b0;
      trig_msg   <= '0;
    end
  end

  initial begin
    queue.delete();
    incoming.delete();
    cycle = 0;
    sent = 0;
    reaction_cycles = 78;
    for (int index = 0; index < HistoryDepth; index++) busy_history[index] = 1'b1;
    trig_valid = 1'b0;
    trig_msg   = '0;
  end

endmodule
