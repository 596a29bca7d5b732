// Single-port RAM with a synchronous read, mapped to an SG13G2 SRAM macro in synthesis.
module tev_ram_sp #(
    parameter int unsigned Words = 2048,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    input  logic [    Width-1:0] wmask,  // 1 writes the bit
    output logic [    Width-1:0] rdata
);

  // A read returns its word on rdata in the next cycle, and rdata then holds until
  // the next read, so a write never changes rdata (the macro's write-through mode is
  // not used).

`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif

  // MACRO SELECTION
  // The narrowest listed macro of the same depth is taken, with unused bits masked.
  localparam int unsigned MacroWidth =
      (Words == 2048 && Width <= 64) ? 64 :
      (Words == 512 && Width <= 16) ? 16 :
      (Words == 256 && Width <= 16) ? 16 :
      (Words == 256 && Width <= 64) ? 64 :
      (Words == 64 && Width <= 64) ? 64 : 0;
  localparam bit UseMacro = Synthesis && MacroWidth != 0;

  // Arrays of up to 4096 bits without a matching macro are built from flops.
  localparam int unsigned MaxFlopBits = 4096;
  if (Synthesis && !UseMacro && Words * Width > MaxFlopBits) begin : g_no_macro
    $error("tev_ram_sp: no SRAM macro for %0d x %0d bits", Words, Width);
  end

  if (UseMacro) begin : g_macro
    logic [MacroWidth-1:0] macro_din;
    logic [MacroWidth-1:0] macro_mask;
    logic [MacroWidth-1:0] macro_dout;
    logic                  macro_wen;
    logic                  macro_ren;

    assign macro_din = MacroWidth'(wdata);
    assign macro_mask = MacroWidth'(wmask);
    assign macro_wen = en && we;
    assign macro_ren = en && !we;
    assign rdata = macro_dout[Width-1:0];

    // BIST port tied off, A_DLY tied high as the datasheet requires
    if (Words == 2048) begin : g_2048x64
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (macro_wen),
          .A_REN      (macro_ren),
          .A_ADDR     (addr),
          .A_DIN      (macro_din),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_dout),
          .A_BM       (macro_mask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Words == 512) begin : g_512x16
      RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (macro_wen),
          .A_REN      (macro_ren),
          .A_ADDR     (addr),
          .A_DIN      (macro_din),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_dout),
          .A_BM       (macro_mask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Words == 256 && MacroWidth == 16) begin : g_256x16
      RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (macro_wen),
          .A_REN      (macro_ren),
          .A_ADDR     (addr),
          .A_DIN      (macro_din),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_dout),
          .A_BM       (macro_mask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Words == 256) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (macro_wen),
          .A_REN      (macro_ren),
          .A_ADDR     (addr),
          .A_DIN      (macro_din),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_dout),
          .A_BM       (macro_mask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (macro_wen),
          .A_REN      (macro_ren),
          .A_ADDR     (addr),
          .A_DIN      (macro_din),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_dout),
          .A_BM       (macro_mask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end

  end else begin : g_model
    logic [Width-1:0] memory[Words];

    // WRITE
    always_ff @(posedge clk) begin
      if (en && we) begin
        for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
          if (wmask[bit_index]) begin
            memory[addr][bit_index] <= wdata[bit_index];
          end
        end
      end
    end

    // READ
    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= memory[addr];
      end
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("tev_ram_sp: unknown access");

  assert property (@(posedge clk) en |-> 32'(addr) < Words)
  else $error("tev_ram_sp: address %0d out of range", addr);

endmodule
