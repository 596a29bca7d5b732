`timescale 1ns / 1ps

// Scoreboard: compares every collected fragment word with the reference model.
//
// It reaches the sink and the model through tb_top. Fragments are compared in the
// order they arrive, against the model's expected fragments in L1A order. A fragment
// that ends with an abort trailer must follow a builder reset and be a prefix of the
// expected fragment closed by a correct trailer.
module tev_scoreboard
  import tev_pkg::*;
  import tev_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  int next_fragment;
  int compared;
  int aborted;
  int skipped_at_reset;
  int errors;
  string first_error;
  realtime first_error_time;

  // SIZE STATISTICS FROM THE FRAGMENT HEADERS
  longint payload_bytes;
  longint page_bytes;
  longint fragment_words_total;

  task automatic report(string message);
    if (errors == 0) begin
      first_error = message;
      first_error_time = $realtime;
    end
    errors++;
    $display("ERROR %t: scoreboard: %s", $time, message);
  endtask

  // Name of a word position in a fragment laid out like the expected one
  function automatic string word_name(ref logic [31:0] words[$], input int index);
    int position;
    int length;
    link_mask_t mask;
    if (index < 0) return "?";
    if (index >= int'(words.size()) - 3 && index < int'(words.size()))
      return $sformatf("T%0d", index - (int'(words.size()) - 3));
    if (index < int'(HeaderWords)) return $sformatf("H%0d", index);
    mask = words[2][27:16];
    position = HeaderWords;
    for (int link = 0; link < 12; link++) begin
      if (!mask[link]) continue;
      length = words[8+link][11:0];
      if (index < position + (length + 1) / 2)
        return $sformatf("link %0d payload word %0d", link, index - position);
      if (index == position + (length + 1) / 2) return $sformatf("link %0d END word", link);
      position += (length + 1) / 2 + 1;
    end
    for (int link = 0; link < 12; link++) begin
      if (!mask[link]) continue;
      if (index == position) return $sformatf("CRC word of link %0d", link);
      position++;
    end
    return "beyond the expected layout";
  endfunction

  function automatic logic [31:0] fragment_crc(ref logic [31:0] words[$], input int count);
    logic [31:0] crc;
    crc = '1;
    for (int index = 0; index < count; index++) crc = crc_full(crc, words[index]);
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  task automatic size_statistics(ref logic [31:0] words[$]);
    link_mask_t mask;
    int length;
    if (words.size() < HeaderWords) return;
    mask = words[2][27:16];
    for (int link = 0; link < 12; link++) begin
      if (!mask[link]) continue;
      length = words[8+link][11:0];
      payload_bytes += 2 * length;
      page_bytes += 256 * pages_of(length);
    end
    fragment_words_total += words.size();
  endtask

  task automatic compare(int number, ref logic [31:0] seen[$], input int id);
    logic [31:0] expected[$];
    logic [31:0] trailer;
    int count;
    int sent;
    expected = tb_top.u_model.exp_words[id];
    count = seen.size();
    compared++;
    if (count < 3) begin
      report($sformatf("fragment %0d (evt %06h): only %0d words", number, expected[1][23:0], count
             ));
      return;
    end
    trailer = seen[count-3];

    // ABORTED FRAGMENT
    if (trailer[31:24] == 8'h5A && trailer[16]) begin
      sent = count - 3;
      if (tb_top.u_model.builder_resets <= aborted)
        report($sformatf(
               "fragment %0d (evt %06h): abort trailer without a builder reset",
               number,
               expected[1][23:0]
               ));
      aborted++;
      if (sent > int'(expected.size()) - 3)
        report($sformatf(
               "fragment %0d: aborted after %0d words, longer than the event", number, sent));
      for (int index = 0; index < sent && index < int'(expected.size()); index++) begin
        if (seen[index] !== expected[index]) begin
          report($sformatf(
                 "fragment %0d (evt %06h, aborted): word %0d (%s) expected %08h seen %08h",
                 number,
                 expected[1][23:0],
                 index,
                 word_name(
                     expected, index
                 ),
                 expected[index],
                 seen[index]
                 ));
          return;
        end
      end
      if (trailer !== {8'h5A, 7'h0, 1'b1, 16'(count)})
        report($sformatf(
               "fragment %0d: abort trailer T0 expected %08h seen %08h",
               number,
               {
                 8'h5A, 7'h0, 1'b1, 16'(count)
               },
               trailer
               ));
      if (seen[count-2][31:12] !== 20'h0)
        report($sformatf("fragment %0d: abort trailer T1 %08h", number, seen[count-2]));
      if (seen[count-1] !== fragment_crc(seen, count - 1))
        report($sformatf(
               "fragment %0d: abort trailer CRC expected %08h seen %08h",
               number,
               fragment_crc(
                   seen, count - 1
               ),
               seen[count-1]
               ));
      return;
    end

    for (int index = 0; index < count && index < int'(expected.size()); index++) begin
      if (seen[index] !== expected[index]) begin
        report($sformatf(
               "fragment %0d (evt %06h): word %0d (%s) expected %08h seen %08h",
               number,
               expected[1][23:0],
               index,
               word_name(
                   expected, index
               ),
               expected[index],
               seen[index]
               ));
        return;
      end
    end
    if (count != expected.size())
      report($sformatf(
             "fragment %0d (evt %06h): %0d words, expected %0d",
             number,
             expected[1][23:0],
             count,
             expected.size()
             ));
    size_statistics(seen);
  endtask

  // A fragment whose event counter is not the next expected one is reported once as
  // extra, or the expected fragments before its event as missing, so that one lost
  // or added fragment does not fail every later comparison.
  typedef enum int {
    ResyncCompare,
    ResyncSkipped,
    ResyncWait
  } resync_e;

  task automatic resynchronize(ref logic [31:0] seen[$], output resync_e action);
    int position;
    int id;
    logic [31:0] expected[$];
    action = ResyncCompare;
    if (seen.size() < 2) return;
    position = -1;
    foreach (tb_top.u_model.exp_ids[index]) begin
      id = tb_top.u_model.exp_ids[index];
      if (position < 0 && tb_top.u_model.exp_words[id][1][23:0] == seen[1][23:0]) position = index;
    end
    if (position == 0) return;
    if (position < 0) begin
      // not expected yet: wait if the model may still publish it, else it is extra
      if (tb_top.u_model.order.size() > 0) begin
        action = ResyncWait;
        return;
      end
      report($sformatf(
             "fragment %0d (evt %06h): the model expects no such fragment (next expected evt %06h)",
             next_fragment,
             seen[1][23:0],
             tb_top.u_model.exp_words[tb_top.u_model.exp_ids[0]][1][23:0]
             ));
      tb_top.u_sink.fragments.delete(next_fragment);
      next_fragment++;
      action = ResyncSkipped;
      return;
    end
    for (int index = 0; index < position; index++) begin
      id = tb_top.u_model.exp_ids.pop_front();
      expected = tb_top.u_model.exp_words[id];
      report($sformatf(
             "fragment for evt %06h missing: the design sent evt %06h after evt %06h's predecessor",
             expected[1][23:0],
             seen[1][23:0],
             expected[1][23:0]
             ));
      tb_top.u_model.exp_words.delete(id);
    end
  endtask

  // Compare on the falling edge, after the sink and the model have sampled
  always @(negedge clk) begin
    logic [31:0] seen[$];
    int id;
    resync_e action;
    if (!rst_n) begin
      skipped_at_reset += tb_top.u_sink.fragments_done - next_fragment;
      next_fragment = tb_top.u_sink.fragments_done;
    end else begin
      while (next_fragment < tb_top.u_sink.fragments_done && tb_top.u_model.exp_ids.size() > 0) begin
        seen = tb_top.u_sink.fragments[next_fragment];
        resynchronize(seen, action);
        if (action == ResyncWait || tb_top.u_model.exp_ids.size() == 0) break;
        if (action == ResyncSkipped) continue;
        id = tb_top.u_model.exp_ids.pop_front();
        compare(next_fragment, seen, id);
        tb_top.u_sink.fragments.delete(next_fragment);
        tb_top.u_model.exp_words.delete(id);
        next_fragment++;
      end
    end
  end

  initial begin
    next_fragment = 0;
    compared = 0;
    aborted = 0;
    skipped_at_reset = 0;
    errors = 0;
    first_error = "";
    payload_bytes = 0;
    page_bytes = 0;
    fragment_words_total = 0;
  end

endmodule
