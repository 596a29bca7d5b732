module tb_crc;
  import tev_crc_pkg::*;
  import tev_tb_report_pkg::*;

  // Expected values are zlib.crc32 of the little-endian byte stream of the words.
  localparam logic [31:0] CheckValue = 32'hCBF4_3926;  // "123456789"
  localparam logic [31:0] CheckState = ~CheckValue;
  localparam logic [31:0] SectionCrc = 32'hA01A_E709;  // 0001 BEEF 1234 2000 2000
  localparam logic [31:0] Words32Crc = 32'hD6A1_84EC;  // DEADBEEF 0 FFFFFFFF 12345678
  localparam logic [31:0] Lcg16Crc = 32'h8EBB_3C84;  // 64 LCG words, then 2000 2000
  localparam logic [31:0] Lcg32Crc = 32'hE9C1_6431;  // 32 LCG words

  initial begin
    logic [31:0] crc;
    logic [31:0] lcg;

    start("", "crc32_vectors");

    // EMPTY STREAM
    check("empty", crc32_final(crc32_init()), 32'h0000_0000);

    // CHECK STRING, 16-BIT WORDS AND ONE BYTE
    crc = crc32_init();
    crc = crc32_update16(crc, 16'h3231);
    crc = crc32_update16(crc, 16'h3433);
    crc = crc32_update16(crc, 16'h3635);
    crc = crc32_update16(crc, 16'h3837);
    crc = crc32_update8(crc, 8'h39);
    check("check string state", crc, CheckState);
    check("check string", crc32_final(crc), CheckValue);

    // SECTION WITH END WORDS
    crc = crc32_init();
    crc = crc32_update16(crc, 16'h0001);
    crc = crc32_update16(crc, 16'hBEEF);
    crc = crc32_update16(crc, 16'h1234);
    crc = crc32_update16(crc, 16'h2000);
    crc = crc32_update16(crc, 16'h2000);
    check("section", crc32_final(crc), SectionCrc);

    // 32-BIT WORDS
    crc = crc32_init();
    crc = crc32_update32(crc, 32'hDEAD_BEEF);
    crc = crc32_update32(crc, 32'h0000_0000);
    crc = crc32_update32(crc, 32'hFFFF_FFFF);
    crc = crc32_update32(crc, 32'h1234_5678);
    check("words32", crc32_final(crc), Words32Crc);

    // LONG 16-BIT STREAM
    crc = crc32_init();
    lcg = 32'd1;
    for (int i = 0; i < 64; i++) begin
      lcg = lcg * 32'd1103515245 + 32'd12345;
      crc = crc32_update16(crc, lcg[31:16]);
    end
    crc = crc32_update16(crc, 16'h2000);
    crc = crc32_update16(crc, 16'h2000);
    check("lcg16", crc32_final(crc), Lcg16Crc);

    // LONG 32-BIT STREAM
    crc = crc32_init();
    lcg = 32'd7;
    for (int i = 0; i < 32; i++) begin
      lcg = lcg * 32'd1664525 + 32'd1013904223;
      crc = crc32_update32(crc, lcg);
    end
    check("lcg32", crc32_final(crc), Lcg32Crc);

    finish_test();
  end

endmodule
