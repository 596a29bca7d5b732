// Fragment format constants and CRC-32 of the builder testbench reference model.
package tb_bld_ref_pkg;

  localparam int HeaderWords = 20;
  localparam int TrailerWords = 3;
  localparam logic [31:0] EndPair = 32'h2000_2000;
  localparam logic [15:0] EndHalf = 16'h2000;
  localparam logic [7:0] HeaderMarker = 8'hA5;
  localparam logic [7:0] TrailerMarker = 8'h5A;
  localparam int AbortBit = 16;

  // CRC-32 IEEE 802.3, reflected, bit by bit
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] value);
    logic [31:0] state;
    state = crc;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (state[0] ^ value[bit_index]) begin
        state = (state >> 1) ^ 32'hEDB8_8320;
      end else begin
        state = state >> 1;
      end
    end
    return state;
  endfunction

  function automatic logic [31:0] crc_half(logic [31:0] crc, logic [15:0] value);
    return crc_byte(crc_byte(crc, value[7:0]), value[15:8]);
  endfunction

  function automatic logic [31:0] crc_word(logic [31:0] crc, logic [31:0] value);
    logic [31:0] state;
    state = crc;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      state = crc_byte(state, value[8*byte_index+:8]);
    end
    return state;
  endfunction

  // CRC-32 of a list of 32-bit words, low byte first
  function automatic logic [31:0] crc_of_words(logic [31:0] words[$], int count);
    logic [31:0] state;
    state = 32'hFFFF_FFFF;
    for (int index = 0; index < count; index++) begin
      state = crc_word(state, words[index]);
    end
    return ~state;
  endfunction

endpackage
