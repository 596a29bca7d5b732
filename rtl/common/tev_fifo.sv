// Flop FIFO with valid/ready on both sides, its entries on plain or gated clocks.
module tev_fifo #(
    parameter int unsigned Depth = 4,
    parameter type data_t = logic [7:0],
    parameter bit GatedEntries = 1'b0,  // each entry a tev_gated_reg
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  data_t                  in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output data_t                  out_data,
    output logic  [LevelWidth-1:0] level
);

  // A full FIFO does not accept a word in the cycle it sends one, so in_ready does
  // not depend on out_ready.

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(Depth - 1);

  data_t                  entries   [Depth];
  logic  [  PtrWidth-1:0] read_ptr;
  logic  [  PtrWidth-1:0] write_ptr;
  logic  [LevelWidth-1:0] count;
  logic                   push;
  logic                   pop;

  assign in_ready  = count != LevelWidth'(Depth);
  assign out_valid = count != '0;
  assign out_data  = entries[read_ptr];
  assign level     = count;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // STORAGE
  // A gated entry is clocked only in the cycle it is written, so its flops need no
  // write-enable multiplexer. Its gate is larger than the multiplexer of one bit.
  if (GatedEntries) begin : g_gated
    for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
      localparam logic [PtrWidth-1:0] Index = PtrWidth'(entry);

      tev_gated_reg #(
          .data_t(data_t)
      ) u_entry (
          .clk   (clk),
          .enable(push && write_ptr == Index),
          .d     (in_data),
          .q     (entries[entry])
      );
    end
  end else begin : g_plain
    always_ff @(posedge clk) begin
      if (push) begin
        entries[write_ptr] <= in_data;
      end
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LastEntry) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LastEntry) ? '0 : read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  int unsigned ptr_sum;
  assign ptr_sum = 32'(read_ptr) + 32'(count);

  assert property (32'(write_ptr) == ((ptr_sum >= Depth) ? ptr_sum - Depth : ptr_sum))
  else $error("tev_fifo: pointers and count disagree");

  assert property (32'(count) <= Depth)
  else $error("tev_fifo: overflow");

  assert property (pop |-> count != '0)
  else $error("tev_fifo: underflow");

  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data))
  else $error("tev_fifo: input dropped or changed before it was accepted");

  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("tev_fifo: output dropped or changed before it was taken");

  // The entry written in a cycle holds the pushed word from the next cycle on.
  assert property (push |=> entries[$past(write_ptr)] == $past(in_data))
  else $error("tev_fifo: pushed word not stored");

endmodule
