// RAM with one read and one write port on one clock, mapped to a two-port SG13G2 macro.
module tev_ram_1r1w #(
    parameter int unsigned Words = 512,
    parameter int unsigned Width = 16,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rd_data,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wr_data
);

  // A read returns its word on rd_data in the next cycle, and rd_data then holds
  // until the next read. The macro has no collision handling, so a read of the
  // address written in the same cycle returns X here and must not be relied on.
  // The write itself is carried out.

`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif

  // MACRO SELECTION
  localparam int unsigned MacroWidth =
      (Words == 512 && Width <= 16) ? 16 :
      (Words == 256 && Width <= 16) ? 16 : 0;
  localparam bit UseMacro = Synthesis && MacroWidth != 0;

  // Arrays of up to 4096 bits without a matching macro are built from flops.
  localparam int unsigned MaxFlopBits = 4096;
  if (Synthesis && !UseMacro && Words * Width > MaxFlopBits) begin : g_no_macro
    $error("tev_ram_1r1w: no SRAM macro for %0d x %0d bits", Words, Width);
  end

  if (UseMacro) begin : g_macro
    logic [MacroWidth-1:0] macro_din;
    logic [MacroWidth-1:0] macro_dout;
    logic [MacroWidth-1:0] write_port_dout;  // unused

    assign macro_din = MacroWidth'(wr_data);
    assign rd_data   = macro_dout[Width-1:0];

    // Port A writes and port B reads. BIST ports tied off, DLY tied high as the
    // datasheet requires.
    if (Words == 512) begin : g_512x16
      RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (wr_en),
          .A_WEN      (wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr),
          .A_DIN      (macro_din),
          .A_DLY      (1'b1),
          .A_DOUT     (write_port_dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (rd_en),
          .B_WEN      (1'b0),
          .B_REN      (rd_en),
          .B_ADDR     (rd_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (macro_dout),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end else begin : g_256x16
      RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (wr_en),
          .A_WEN      (wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr),
          .A_DIN      (macro_din),
          .A_DLY      (1'b1),
          .A_DOUT     (write_port_dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (rd_en),
          .B_WEN      (1'b0),
          .B_REN      (rd_en),
          .B_ADDR     (rd_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (macro_dout),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end

  end else begin : g_model
    logic [Width-1:0] memory[Words];

    // WRITE
    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory[wr_addr] <= wr_data;
      end
    end

    // READ
    always_ff @(posedge clk) begin
      if (rd_en && wr_en && rd_addr == wr_addr) begin
        rd_data <= 'x;
      end else if (rd_en) begin
        rd_data <= memory[rd_addr];
      end
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < Words)
  else $error("tev_ram_1r1w: read address %0d out of range", rd_addr);

  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < Words)
  else $error("tev_ram_1r1w: write address %0d out of range", wr_addr);

endmodule
