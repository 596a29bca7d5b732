module tb_rr_arb;

  import tev_tb_report_pkg::*;

  localparam int unsigned N = 5;
  localparam int unsigned Cycles = 5000;

  logic                clk;
  logic                rst_n;
  logic        [N-1:0] req;
  logic                advance;
  logic        [N-1:0] grant;
  int unsigned         cycle;
  int unsigned         grants  [N];

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_watchdog #(.Cycles(2 * Cycles)) u_watchdog (.clk(clk));

  tev_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  // MODEL
  // The requester after the last accepted grant comes first.
  int unsigned next_first;

  function automatic logic [N-1:0] expected_grant(logic [N-1:0] requests);
    for (int unsigned offset = 0; offset < N; offset++) begin
      int unsigned index = (next_first + offset) % N;
      if (requests[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (grant !== expected_grant(req)) begin
        fail($sformatf("req %b, grant %b, expected %b", req, grant, expected_grant(req)));
      end
      if (advance) begin
        for (int unsigned index = 0; index < N; index++) begin
          if (grant[index]) begin
            next_first <= (index + 1) % N;
            grants[index]++;
          end
        end
      end
    end
  end

  // STIMULUS
  // Dense, sparse and all-on request phases, with grants not always accepted.
  initial begin
    start("", "rr_arb");
    cycle = 0;
    next_first = 0;
    req = '0;
    advance = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    repeat (Cycles) begin
      case (cycle / 500 % 3)
        0: req = N'($urandom);
        1: req = ($urandom_range(3) == 0) ? N'(1) << $urandom_range(N - 1) : '0;
        default: req = '1;
      endcase
      #1;
      advance = (grant != '0) && ($urandom_range(3) != 0);
      @(negedge clk);
    end

    for (int unsigned index = 0; index < N; index++) begin
      if (grants[index] < Cycles / (4 * N)) fail($sformatf("requester %0d starved", index));
    end
    finish_test();
  end

endmodule
