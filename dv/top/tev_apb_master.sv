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
  } access_t;

  access_t queue[$];
  logic [31:0] results[int];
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

  task automatic access (bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                         bit expect_error, output logic [31:0] rdata);
    access_t entry;
    int ticket;
    entry.write = write;
    entry.addr = addr;
    entry.wdata = wdata;
    entry.strb = strb;
    entry.expect_error = expect_error;
    ticket = issued;
    issued++;
    queue.push_back(entry);
    ->kick;
    while (completed <= ticket) @(done);
    rdata = results[ticket];
    results.delete(ticket);
  endtask

  task automatic write(logic [15:0] addr, logic [31:0] data, bit expect_error = 0,
                       logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    access (1, addr, data, strb, expect_error, unused);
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
    errors = 0;
    extra_waits = 0;
    first_error = "";
    issued = 0;
    completed = 0;
    request = '0;
    forever begin
      while (queue.size() == 0) @(kick);
      entry = queue.pop_front();
      @(negedge clk);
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
      request <= '0;
      completed++;
      ->done;
    end
  end

endmodule
