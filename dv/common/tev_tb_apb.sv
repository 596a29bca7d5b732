// APB master tasks shared by the unit testbenches.
interface tev_tb_apb (
    input logic clk
);

  import tev_pkg::*;

  apb_req_t req;
  apb_rsp_t rsp;

  // Inputs change at the falling edge. Responses are sampled one time unit
  // before the rising edge, and the access phase waits for PREADY.
  task automatic setup(logic write, logic [ApbAddrWidth-1:0] addr, logic [31:0] data,
                       logic [3:0] strobe, logic [2:0] prot);
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.pwrite = write;
    req.paddr = addr;
    req.pwdata = data;
    req.pstrb = strobe;
    req.pprot = prot;
  endtask

  // First access cycle, up to its sample point
  task automatic enable();
    @(negedge clk);
    req.penable = 1'b1;
    #4;
  endtask

  task automatic wait_ready(output logic [31:0] read_data, output logic error);
    while (rsp.pready !== 1'b1) begin
      @(negedge clk);
      #4;
    end
    read_data = rsp.prdata;
    error = rsp.pslverr;
  endtask

  task automatic release_bus();
    @(posedge clk);
    #1;
    req.psel = 1'b0;
    req.penable = 1'b0;
  endtask

  task automatic finish(output logic [31:0] read_data, output logic error);
    enable();
    wait_ready(read_data, error);
    release_bus();
  endtask

endinterface
