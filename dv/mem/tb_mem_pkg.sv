// Shared helpers of the event memory testbenches.
package tb_mem_pkg;

  import tev_pkg::*;

  // Page owners kept by the testbench
  localparam int OwnerFree = -1;
  localparam int OwnerBuilder = 100;
  localparam int OwnerPool = 101;

  // Payload word idx of section sec of a link
  function automatic link_word_t payload_word(int link, int sec, int idx);
    logic [31:0] mix;
    mix = {link[7:0], sec[11:0], idx[11:0]};
    mix = mix ^ (mix >> 13);
    mix = mix * 32'h5bd1_e995;
    mix = mix ^ (mix >> 15);
    return mix[15:0];
  endfunction

  // Line l of a section of len words, unused lanes zero
  function automatic line_data_t payload_line(int link, int sec, int len, int line);
    line_data_t data;
    data = '0;
    for (int lane = 0; lane < WordsPerLine; lane++) begin
      if (line * WordsPerLine + lane < len) begin
        data[lane*LinkWordWidth+:LinkWordWidth] =
            payload_word(link, sec, line * WordsPerLine + lane);
      end
    end
    return data;
  endfunction

  function automatic int lines_of(int len);
    return (len + WordsPerLine - 1) / WordsPerLine;
  endfunction

endpackage
