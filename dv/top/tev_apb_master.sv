`timescale 1ns / 1ps

module tev_apb_master
  import tev_pkg::*;
  import tev_tb_pkg::*;
(
    input  logic     clk,
    output apb_req_t request,
    input  apb_rsp_t response
);

  // A pattern access held by a run clear is the longest wait of the specification
  localparam int unsigned ReadyTimeout = RunClearCycles + 1;

  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    bit expect_error;
    bit judged;  // PSLVERR as the model judges the write in its setup phase
    bit back_to_back;  // setup phase right after the access phase before
  } access_t;

  access_t queue[$];
  logic [31:0] results[int];
  bit verdicts[int];  // expected PSLVERR of each judged transfer
  int issued;
  int completed;
  int errors;
  int last_waits;  // access cycles with PREADY low in the last transfer
  int extra_waits;  // one for a transfer whose setup phase falls in reset
  string first_error;
  realtime first_error_time;
  event kick;
  event done;  // a transfer has completed

  task automatic report(string message);
    if (errors == 0) begin
      first_error = message;
      first_error_time = $realtime;
    end
    errors++;
    $display("ERROR %t: apb: %s", $time, message);
  endtask

  function automatic int enqueue(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                                 bit expect_error, bit judged = 0, bit back_to_back = 0);
    access_t entry;
    entry.write = write;
    entry.addr = addr;
    entry.wdata = wdata;
    entry.strb = strb;
    entry.expect_error = expect_error;
    entry.judged = judged;
    entry.back_to_back = back_to_back;
    queue.push_back(entry);
    issued++;
    return issued - 1;
  endfunction

  task automatic wait_for(int ticket, output logic [31:0] rdata);
    ->kick;
    while (completed <= ticket) @(done);
    rdata = results[ticket];
    results.delete(ticket);
  endtask

  task automatic access (bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                         bit expect_error, output logic [31:0] rdata);
    wait_for(enqueue(write, addr, wdata, strb, expect_error), rdata);
  endtask

  task automatic write(logic [15:0] addr, logic [31:0] data, bit expect_error = 0,
                       logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    access (1, addr, data, strb, expect_error, unused);
  endtask

  // A write whose PSLVERR the model judges, and that judgment
  task automatic write_judged(logic [15:0] addr, logic [31:0] data, output bit refused);
    logic [31:0] unused;
    int ticket;
    ticket = enqueue(1, addr, data, 4'hF, 0, 1);
    wait_for(ticket, unused);
    refused = verdicts[ticket];
    verdicts.delete(ticket);
  endtask

  // Two writes back to back, the setup phase of the second in the cycle after the
  // access phase of the first
  task automatic write_pair(logic [15:0] first_addr, logic [31:0] first_data, bit first_error,
                            logic [15:0] second_addr, logic [31:0] second_data, bit second_error);
    logic [31:0] unused;
    void'(enqueue(1, first_addr, first_data, 4'hF, first_error));
    wait_for(enqueue(1, second_addr, second_data, 4'hF, second_error, 0, 1), unused);
  endtask

  task automatic read(logic [15:0] addr, output logic [31:0] data, input bit expect_error = 0);
    access (0, addr, 32'h0, 4'h0, expect_error, data);
  endtask

  function automatic bit in_window(logic [15:0] addr);
    return addr inside {[16'h2000 : 16'h2FFF], [16'h4000 : 16'h6FFF]};
  endfunction

  // TRANSFERS
  initial begin
    access_t entry;
    int waited;
    bit chained;
    errors = 0;
    extra_waits = 0;
    first_error = "";
    issued = 0;
    completed = 0;
    request = '0;
    chained = 0;
    forever begin
      while (queue.size() == 0) @(kick);
      entry = queue.pop_front();
      if (!chained) @(negedge clk);
      request <= '{
          psel: 1'b1,
          penable: 1'b0,
          pwrite: entry.write,
          paddr: entry.addr,
          pwdata: entry.write ? entry.wdata : 32'h0,
          pstrb: entry.write ? entry.strb : 4'h0,
          pprot: 3'b010
      };
      @(negedge clk);
      request.penable <= 1'b1;
      waited = 0;
      forever begin
        @(posedge clk);
        if (response.pready) break;
        waited++;
        if (waited > ReadyTimeout) begin
          report($sformatf("no PREADY at %03h", entry.addr));
          break;
        end
      end
      results[completed] = response.prdata;
      last_waits = waited;
      if (entry.judged) begin
        if (tb_top.u_model.setup_unsure)
          report($sformatf("write %03h: the model cannot decide its lock", entry.addr));
        entry.expect_error  = tb_top.u_model.setup_refused;
        verdicts[completed] = entry.expect_error;
      end

      // one wait state for a register read, none for a register write
      if (response.pready && !in_window(
              entry.addr
          ) && waited != (entry.write ? 0 : 1) + extra_waits) begin
        report($sformatf(
               "%s %03h: PREADY after %0d wait cycles, expected %0d",
               entry.write ? "write" : "read",
               entry.addr,
               waited,
               (entry.write ? 0 : 1) + extra_waits
               ));
      end
      if (response.pready && response.pslverr !== entry.expect_error) begin
        report($sformatf(
               "%s %03h: PSLVERR %b, expected %b",
               entry.write ? "write" : "read",
               entry.addr,
               response.pslverr,
               entry.expect_error
               ));
      end
      @(negedge clk);
      chained = queue.size() > 0 && queue[0].back_to_back;
      if (!chained) request <= '0;
      completed++;
      ->done;
    end
  end

endmodule
