`timescale 1ns / 10ps

// Stand-ins for the PDK's sequential primitives in the Verilator copy of the cell models.

// In Verilator 5.052 a sequential primitive becomes blocking assignments in one process
// per clock, so in a chain of flops on one clock a later flop can take the value that
// its neighbour took at the same edge. These modules keep the two primitives that
// the netlist uses, with nonblocking flop updates. The notifier and the X rows of the
// tables only matter in a four-state simulator with timing checks, so they are dropped.

// ihp_dff_r: rising-edge flop with an asynchronous active-high reset
module ihp_dff_r_model (
    output logic q,
    input  logic notifier,  // unused
    input  logic clk,
    input  logic d,
    input  logic reset,
    input  logic x_clear    // unused
);
  always_ff @(posedge clk or posedge reset) begin
    if (reset) begin
      q <= 1'b0;
    end else begin
      q <= d;
    end
  end
endmodule

// ihp_latch: transparent while enable is high
module ihp_latch_model (
    output logic q,
    input  logic notifier,  // unused
    input  logic enable,
    input  logic d
);
  always_latch begin
    if (enable) begin
      q = d;
    end
  end
endmodule
