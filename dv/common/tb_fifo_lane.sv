module tb_fifo_lane #(
    parameter int unsigned Depth = 4,
    parameter bit GatedEntries = 1'b0,
    parameter int unsigned Transfers = 2000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  import tev_tb_report_pkg::*;

  typedef struct packed {
    logic [3:0]  tag;
    logic [15:0] value;
  } item_t;

  localparam int unsigned LevelWidth = $clog2(Depth + 1);

  logic                   in_valid;
  logic                   in_ready;
  item_t                  in_data;
  logic                   out_valid;
  logic                   out_ready;
  item_t                  out_data;
  logic  [LevelWidth-1:0] level;

  tev_fifo #(
      .Depth       (Depth),
      .data_t      (item_t),
      .GatedEntries(GatedEntries)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (level)
  );

  // MODEL AND CHECKS
  item_t       model       [$];
  int unsigned popped;
  int unsigned full_cycles;
  int unsigned cycle;
  logic        in_taken;

  function automatic void lane_fail(string reason);
    fail($sformatf(
         "%s depth %0d, cycle %0d: %s", GatedEntries ? "gated" : "plain", Depth, cycle, reason));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      cycle <= 0;
      in_taken <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (int'(level) != model.size())
        lane_fail($sformatf("level %0d, model %0d", level, model.size()));
      if (in_ready != (model.size() < Depth)) lane_fail("in_ready wrong");
      if (out_valid != (model.size() > 0)) lane_fail("out_valid wrong");
      if (model.size() == Depth) full_cycles++;
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) begin
          lane_fail($sformatf("data %h, expected %h", out_data, model[0]));
        end
        void'(model.pop_front());
        popped++;
      end
      in_taken <= in_valid && in_ready;
      if (in_valid && in_ready) model.push_back(in_data);
    end
  end

  assign done = popped >= Transfers && full_cycles > 0;

  // STIMULUS
  // The producer keeps a word until it is taken. The phases fill, mix and drain.
  int unsigned in_percent;
  int unsigned out_percent;

  always_comb begin
    case (cycle[7:6])
      2'd0: begin
        in_percent  = 90;
        out_percent = 20;
      end
      2'd1: begin
        in_percent  = 50;
        out_percent = 50;
      end
      2'd2: begin
        in_percent  = 20;
        out_percent = 90;
      end
      default: begin
        in_percent  = 100;
        out_percent = 100;
      end
    endcase
  end

  initial begin
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    popped    = 0;
    full_cycles = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        in_valid  = 1'b0;
        out_ready = 1'b0;
      end else begin
        if (!in_valid || in_taken) begin
          in_valid = ($urandom_range(99) < in_percent);
          in_data  = item_t'($urandom);
        end
        out_ready = ($urandom_range(99) < out_percent);
      end
    end
  end

endmodule
