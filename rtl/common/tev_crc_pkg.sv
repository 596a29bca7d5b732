// CRC-32 (IEEE 802.3, reflected) update functions, low byte first.
package tev_crc_pkg;

  localparam logic [31:0] Crc32Poly = 32'hEDB8_8320;  // reflected 0x04C11DB7
  localparam logic [31:0] Crc32Init = 32'hFFFF_FFFF;
  localparam logic [31:0] Crc32FinalXor = 32'hFFFF_FFFF;

  function automatic logic [31:0] crc32_init();
    return Crc32Init;
  endfunction

  function automatic logic [31:0] crc32_final(logic [31:0] crc);
    return crc ^ Crc32FinalXor;
  endfunction

  // ONE BYTE, LEAST SIGNIFICANT BIT FIRST
  function automatic logic [31:0] crc32_update8(logic [31:0] crc, logic [7:0] data);
    logic [31:0] state;
    state = crc ^ {24'h0, data};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      state = state[0] ? ((state >> 1) ^ Crc32Poly) : (state >> 1);
    end
    return state;
  endfunction

  // WORDS
  function automatic logic [31:0] crc32_update16(logic [31:0] crc, logic [15:0] word);
    return crc32_update8(crc32_update8(crc, word[7:0]), word[15:8]);
  endfunction

  function automatic logic [31:0] crc32_update32(logic [31:0] crc, logic [31:0] word);
    return crc32_update16(crc32_update16(crc, word[15:0]), word[31:16]);
  endfunction

endpackage
