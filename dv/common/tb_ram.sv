module tb_ram;

  import tev_tb_report_pkg::*;

  localparam int unsigned SpWords = 64;
  localparam int unsigned SpWidth = 16;
  localparam int unsigned TpWords = 32;
  localparam int unsigned TpWidth = 12;
  localparam int unsigned Cycles = 20_000;

  logic                              clk;
  int unsigned                       cycle;

  // SINGLE PORT
  logic                              sp_en;
  logic                              sp_we;
  logic        [$clog2(SpWords)-1:0] sp_addr;
  logic        [        SpWidth-1:0] sp_wdata;
  logic        [        SpWidth-1:0] sp_wmask;
  logic        [        SpWidth-1:0] sp_rdata;
  logic        [        SpWidth-1:0] sp_model    [SpWords];
  logic        [        SpWidth-1:0] sp_expected;
  logic                              sp_known;

  // ONE READ, ONE WRITE
  logic                              tp_rd_en;
  logic        [$clog2(TpWords)-1:0] tp_rd_addr;
  logic        [        TpWidth-1:0] tp_rd_data;
  logic                              tp_wr_en;
  logic        [$clog2(TpWords)-1:0] tp_wr_addr;
  logic        [        TpWidth-1:0] tp_wr_data;
  logic        [        TpWidth-1:0] tp_model    [TpWords];
  logic        [        TpWidth-1:0] tp_expected;
  logic                              tp_known;

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_watchdog #(.Cycles(2 * Cycles)) u_watchdog (.clk(clk));

  tev_ram_sp #(
      .Words(SpWords),
      .Width(SpWidth)
  ) u_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .wmask(sp_wmask),
      .rdata(sp_rdata)
  );

  tev_ram_1r1w #(
      .Words(TpWords),
      .Width(TpWidth)
  ) u_1r1w (
      .clk    (clk),
      .rd_en  (tp_rd_en),
      .rd_addr(tp_rd_addr),
      .rd_data(tp_rd_data),
      .wr_en  (tp_wr_en),
      .wr_addr(tp_wr_addr),
      .wr_data(tp_wr_data)
  );

  // MODELS AND CHECKS
  // Read data holds until the next read. A read that meets a write of the same
  // address on the two-port RAM returns an undefined word, so it is not checked.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (sp_known && sp_rdata !== sp_expected) begin
      fail($sformatf("single port read %h, expected %h", sp_rdata, sp_expected));
    end
    if (tp_known && tp_rd_data !== tp_expected) begin
      fail($sformatf("two port read %h, expected %h", tp_rd_data, tp_expected));
    end

    if (sp_en && sp_we) begin
      sp_model[sp_addr] <= (sp_model[sp_addr] & ~sp_wmask) | (sp_wdata & sp_wmask);
    end else if (sp_en) begin
      sp_expected <= sp_model[sp_addr];
      sp_known    <= 1'b1;
    end

    if (tp_wr_en) tp_model[tp_wr_addr] <= tp_wr_data;
    if (tp_rd_en) begin
      tp_expected <= tp_model[tp_rd_addr];
      tp_known    <= !(tp_wr_en && tp_wr_addr == tp_rd_addr);
    end
  end

  // STIMULUS
  // Every word is written once with a full mask before random traffic starts.
  initial begin
    start("", "ram");
    cycle = 0;
    sp_known = 1'b0;
    tp_known = 1'b0;
    tp_rd_en = 1'b0;

    for (int unsigned index = 0; index < SpWords; index++) begin
      @(negedge clk);
      sp_en = 1'b1;
      sp_we = 1'b1;
      sp_addr = index[$clog2(SpWords)-1:0];
      sp_wdata = SpWidth'($urandom);
      sp_wmask = '1;
      tp_wr_en = index < TpWords;
      tp_wr_addr = index[$clog2(TpWords)-1:0];
      tp_wr_data = TpWidth'($urandom);
    end

    repeat (Cycles) begin
      @(negedge clk);
      sp_en = $urandom_range(3) != 0;
      sp_we = $urandom_range(1) != 0;
      sp_addr = $clog2(SpWords)'($urandom);
      sp_wdata = SpWidth'($urandom);
      sp_wmask = SpWidth'($urandom);
      tp_rd_en = $urandom_range(2) != 0;
      tp_rd_addr = $clog2(TpWords)'($urandom);
      tp_wr_en = $urandom_range(2) != 0;
      tp_wr_addr = ($urandom_range(7) == 0) ? tp_rd_addr : $clog2(TpWords)'($urandom);
      tp_wr_data = TpWidth'($urandom);
    end

    @(negedge clk);
    finish_test();
  end

endmodule
