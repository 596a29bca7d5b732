`timescale 1ns / 1ps

// Gate-level reset test: from X, the netlist must leave reset with every control output known.
module tb_gls_reset;

  // NETLIST PORT WIDTHS
  localparam int unsigned LinkInWidth = 228;  // 12 links of valid, ctrl, code_err, 16 data bits
  localparam int unsigned TrigMsgWidth = 175;
  localparam int unsigned ApbReqWidth = 58;
  localparam int unsigned ApbRspWidth = 34;
  localparam int unsigned RdoWordWidth = 34;

  // REGISTER MAP
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegStatus = 16'h040;
  localparam logic [15:0] RegPages = 16'h048;
  localparam int unsigned StatusFillDone = 0;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned FillPolls = 2000;

  // SIGNALS
  logic                    clk;
  logic                    rst_n;
  logic                    bc_strobe;
  logic [ LinkInWidth-1:0] link_in;
  logic                    trig_valid;
  logic [TrigMsgWidth-1:0] trig_msg;
  logic [ ApbReqWidth-1:0] apb_req;
  wire  [ ApbRspWidth-1:0] apb_rsp;
  wire                     rdo_valid;
  wire  [RdoWordWidth-1:0] rdo_word;
  logic                    rdo_ready;
  logic                    pause;
  wire                     busy;
  wire                     irq;

  // APB request fields: psel, penable, pwrite, paddr, pwdata, pstrb, pprot
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [            15:0] paddr;
  logic [            31:0] pwdata;

  assign apb_req = {psel, penable, pwrite, paddr, pwdata, 4'hF, 3'b000};

  // Response fields: prdata, pready, pslverr; readout word fields: data, first, last
  wire [31:0] prdata = apb_rsp[33:2];
  wire pready = apb_rsp[1];
  wire pslverr = apb_rsp[0];
  wire [6:0] controls = {busy, irq, rdo_valid, rdo_word[1], rdo_word[0], pready, pslverr};

  tev_top_gates u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .bc_strobe (bc_strobe),
      .link_in   (link_in),
      .trig_valid(trig_valid),
      .trig_msg  (trig_msg),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .rdo_valid (rdo_valid),
      .rdo_word  (rdo_word),
      .rdo_ready (rdo_ready),
      .pause     (pause),
      .busy      (busy),
      .irq       (irq)
  );

  // CLOCK
  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  always @(negedge clk) bc_strobe <= ~bc_strobe;

  // RESULT
  int errors;
  int cycle;
  bit watching;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic string control_text();
    return $sformatf(
        "busy %b irq %b rdo_valid %b first %b last %b pready %b pslverr %b",
        busy,
        irq,
        rdo_valid,
        rdo_word[1],
        rdo_word[0],
        pready,
        pslverr
    );
  endfunction

  // CONTROL OUTPUTS FROM THE END OF RESET ON
  string control_names[7] = '{
      "busy",
      "irq",
      "rdo_valid",
      "rdo_first",
      "rdo_last",
      "pready",
      "pslverr"
  };
  int unknown_cycles[7];
  int first_unknown[7];

  logic [6:0] sampled;

  always @(negedge clk) begin
    cycle++;
    sampled = controls;
    if (watching) begin
      for (int index = 0; index < 7; index++) begin
        if (sampled[6-index] !== 1'b0 && sampled[6-index] !== 1'b1) begin
          if (unknown_cycles[index] == 0) first_unknown[index] = cycle;
          unknown_cycles[index]++;
        end
      end
    end
  end

  task automatic report_unknown();
    for (int index = 0; index < 7; index++) begin
      if (unknown_cycles[index] > 0) begin
        fail($sformatf(
             "%s unknown in %0d cycles after reset, first in cycle %0d",
             control_names[index],
             unknown_cycles[index],
             first_unknown[index]
             ));
      end
    end
  endtask

  // APB READ
  // The response is sampled shortly before the rising edge that ends each access cycle.
  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    #6;
    while (pready !== 1'b1 && waited < 16) begin
      @(negedge clk);
      waited++;
      #6;
    end
    if (pready !== 1'b1) fail($sformatf("no PREADY for a read of 0x%03h", address));
    if (pslverr !== 1'b0) fail($sformatf("PSLVERR %b on a read of 0x%03h", pslverr, address));
    data = prdata;
    if ($isunknown(data)) fail($sformatf("read data of 0x%03h unknown: %h", address, data));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // MAIN
  initial begin
    logic [31:0] status;
    logic [31:0] value;
    int polls;
    errors = 0;
    cycle = 0;
    watching = 0;
    rst_n = 1'b0;
    bc_strobe = 1'b0;
    link_in = '0;
    trig_valid = 1'b0;
    trig_msg = '0;
    rdo_ready = 1'b1;
    pause = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;

    // Reset from X, then release between clock edges
    repeat (ResetCycles) @(negedge clk);
    if ($isunknown(controls)) fail({"control output unknown in reset: ", control_text()});
    rst_n <= 1'b1;
    watching = 1;
    $display("reset released at cycle %0d: %s", cycle, control_text());

    // Free-list fill
    polls = 0;
    do begin
      apb_read(RegStatus, status);
      polls++;
    end while (status[StatusFillDone] !== 1'b1 && polls < FillPolls);
    if (status[StatusFillDone] !== 1'b1) fail("STATUS.FILL_DONE never set");
    $display("fill done after %0d polls at cycle %0d: %s", polls, cycle, control_text());

    repeat (16) @(negedge clk);
    $display("after the fill: %s", control_text());
    apb_read(RegId, value);
    $display("ID 0x%08h", value);
    apb_read(RegPages, value);
    $display("PAGES 0x%08h", value);

    report_unknown();
    if (errors == 0) begin
      $display("PASS gls_reset");
      $finish;
    end
    $display("FAIL gls_reset: %0d errors", errors);
    $fatal(1, "FAIL gls_reset");
  end

endmodule
